// Operation pipeline of the books. One operation enters per cycle (apply,
// replay, undo, snapshot write or scrub), reads the master row, is forwarded
// the writes still in flight, checked and applied, and writes every copy
// exactly RFT_BOOK_WRITE_LAT cycles after entry. Every classified transfer
// leaves a journal entry three cycles after it was taken.
module rft_book_update
  import rft_pkg::*;
  import rft_book_pkg::*;
#(
    parameter rft_cfg_t CFG = RFT_CFG_CALENDAR,
    parameter type row_t = rft_level_t[CFG.levels-1:0],
    parameter type code_row_t = rft_code_t[CFG.levels-1:0],
    parameter type snap_write_t = struct packed {
      logic [RFT_INST_W-1:0] instrument;
      logic [RFT_SEQ_W-1:0]  seq;
      row_t                  bid;
      row_t                  ask;
    },
    parameter type table_req_t = rft_table_req_t,
    localparam int unsigned INST_ADDR_W = rft_clog2(CFG.instruments),
    localparam int unsigned JOURNAL_INDEX_W = rft_clog2(CFG.journal_depth)
) (
    input logic                                      clk,
    // The assertions' disable iff also samples the reset
    /* verilator lint_off SYNCASYNCNET */
    input logic                                      rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // Only the commit points are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input rft_channel_state_t [RFT_CHANNELS_MAX-1:0] channel_state,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic               [ CFG.instruments-1:0] stale,
    input logic                                      table_req_valid,
    input table_req_t                                table_req,

    // Sources
    input  logic                                     cls_valid,
    output logic                                     cls_ready,
    input  rft_cls_t                                 cls,
    output logic                                     take_journal,
    input  logic                                     snap_write_valid,
    output logic                                     snap_write_ready,
    input  snap_write_t                              snap_write,
    input  logic                                     replay_valid,
    output logic                                     replay_ready,
    input  rft_cls_t                                 replay,
    input  logic                                     convert_valid,
    output logic                                     convert_ready,
    input  rft_msg_t                                 convert,
    input  logic               [JOURNAL_INDEX_W-1:0] convert_index,
    input  logic                                     undo_valid,
    // Every undone entry is an applied one, so its kind is not read
    /* verilator lint_off UNUSEDSIGNAL */
    input  rft_journal_entry_t                       undo_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                     scrub_any,
    input  logic               [    INST_ADDR_W-1:0] scrub_pick,
    output logic                                     scrub_taken,

    // Journal state
    input  logic journal_full,
    input  logic journal_hold,
    input  logic rollback_active,
    output logic pipe_idle,

    // Journal scan
    input  logic                  scan_start,
    input  logic                  scan_finish,
    input  logic                  scan_done,
    input  logic [RFT_INST_W-1:0] scan_instrument,
    output logic                  scan_stopped,
    output logic                  scan_pipe_busy,

    // Master read and the write of every copy
    output logic                        master_read,
    output logic      [INST_ADDR_W-1:0] master_read_addr,
    input  code_row_t [            1:0] master_code,
    output logic      [            1:0] write,
    output logic      [INST_ADDR_W-1:0] write_addr,
    output code_row_t [            1:0] write_code,

    // Journal writes and replay conversions
    output logic                                     journal_write_valid,
    output rft_journal_entry_t                       journal_write_entry,
    output logic                                     converted_valid,
    output logic               [JOURNAL_INDEX_W-1:0] converted_index,
    output logic                                     converted_applied,

    // Error events, with the instrument of the write
    output logic       stale_ecc,
    output logic       stale_integrity,
    output logic       scrub,
    output logic [1:0] corrected_count
);


  typedef enum logic [2:0] {
    OP_IDLE,
    OP_APPLY,
    OP_REPLAY,
    OP_SNAP,
    OP_SCRUB,
    OP_UNDO
  } op_kind_e;

  // A replay that converts a journal entry carries the entry's index
  typedef struct packed {
    logic [INST_ADDR_W-1:0]     instrument;
    logic                       stale;
    logic                       convert;
    logic [JOURNAL_INDEX_W-1:0] index;
    rft_op_e                    op;
    logic                       side;
    logic [RFT_LEVEL_W-1:0]     level;
    rft_level_t                 word;
  } stage_op_t;

  // A row write in flight or just done, both sides
  typedef struct packed {
    logic [INST_ADDR_W-1:0] instrument;
    row_t [1:0]             row;
  } row_write_t;

  // ---------------------------------------------------------------------
  // Entry, one operation per cycle

  logic            take_apply;
  logic            take_replay;
  logic            take_snap;
  logic            take_scrub;
  logic            snap_busy;
  op_kind_e        entry_kind;
  op_kind_e        s1_kind;
  op_kind_e        s2_kind;
  stage_op_t       entry;
  stage_op_t       s1_op;
  stage_op_t       s2_op;
  row_t      [1:0] snap_hold;
  // The sequence and the end-of-event flag of a replayed message are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  rft_msg_t        replay_msg;
  /* verilator lint_on UNUSEDSIGNAL */

  // During a rollback only the classifier and the undo walk enter
  assign cls_ready = !journal_full && !journal_hold;
  assign take_journal = cls_valid && cls_ready;
  assign take_apply = take_journal && (cls.cls == RFT_CLS_APPLY);

  // Snapshot writes and replays
  // Their ready flags come from flops only, because the port budget leaves
  // no time for a path from cls to them. A transfer that meets a live apply
  // waits in a holding register and enters in the next slot that the
  // applies leave, so the order of entry is the same as with a ready that
  // waited for the slot. A snapshot write goes ahead of the replay, so that
  // decisions never wait for a long replay.
  logic                       snap_accept;
  logic                       snap_waiting;
  logic                       snap_offer;
  logic     [INST_ADDR_W-1:0] snap_wait_instrument;
  logic     [  RFT_SEQ_W-1:0] snap_wait_seq;
  logic     [INST_ADDR_W-1:0] snap_instrument;
  logic     [  RFT_SEQ_W-1:0] snap_seq;
  logic                       replay_accept;
  logic                       replay_waiting;
  logic                       replay_offer;
  logic                       replay_slot;
  /* verilator lint_off UNUSEDSIGNAL */
  rft_msg_t                   replay_wait_msg;
  /* verilator lint_on UNUSEDSIGNAL */

  assign snap_busy = (s1_kind == OP_SNAP) || (s2_kind == OP_SNAP);
  assign snap_write_ready = !snap_waiting && !snap_busy && !rollback_active;
  assign snap_accept = snap_write_valid && snap_write_ready;
  assign snap_offer = snap_waiting || snap_accept;
  assign snap_instrument = snap_waiting ? snap_wait_instrument :
      snap_write.instrument[INST_ADDR_W-1:0];
  assign snap_seq = snap_waiting ? snap_wait_seq : snap_write.seq;
  assign take_snap = snap_offer && !take_apply && !rollback_active;

  // The pool and the journal scan never replay at the same time, and a
  // waiting pool replay goes first
  assign replay_ready = !replay_waiting && !rollback_active;
  assign replay_accept = replay_valid && replay_ready;
  assign replay_offer = replay_waiting || replay_accept;
  assign replay_slot = !take_apply && !take_snap && !rollback_active;
  assign take_replay = (replay_offer || convert_valid) && replay_slot;
  assign convert_ready = replay_slot && !replay_offer;

  always_comb begin
    replay_msg = convert;
    if (replay_waiting) replay_msg = replay_wait_msg;
    else if (replay_accept) replay_msg = replay.msg;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_waiting   <= 1'b0;
      replay_waiting <= 1'b0;
    end else begin
      snap_waiting   <= snap_offer && !take_snap;
      replay_waiting <= replay_offer && !take_replay;
    end
  end

  always_ff @(posedge clk) begin
    if (snap_accept) begin
      snap_wait_instrument <= snap_write.instrument[INST_ADDR_W-1:0];
      snap_wait_seq <= snap_write.seq;
    end
    if (replay_accept) replay_wait_msg <= replay.msg;
  end

  // The instrument that a replay is about to turn valid is valid here from
  // the cycle in which the journal scan finishes, so that no live apply
  // entering meanwhile is buffered behind the replay
  function automatic logic stale_at_entry(input logic [INST_ADDR_W-1:0] instrument);
    return stale[instrument] && !((scan_finish || scan_done) &&
                                  scan_instrument[INST_ADDR_W-1:0] == instrument);
  endfunction
  assign take_scrub = scrub_any && !take_apply && !take_replay && !take_snap && !rollback_active;

  always_comb begin
    entry_kind = OP_IDLE;
    entry = '0;
    if (take_apply) begin
      entry_kind = OP_APPLY;
      entry = '{
          instrument: cls.msg.instrument[INST_ADDR_W-1:0],
          stale: stale_at_entry(cls.msg.instrument[INST_ADDR_W-1:0]),
          convert: 1'b0,
          index: '0,
          op: cls.msg.op,
          side: cls.msg.side,
          level: cls.msg.level,
          word: '{price: cls.msg.price, quantity: cls.msg.quantity}
      };
    end else if (take_replay) begin
      entry_kind = OP_REPLAY;
      entry = '{
          instrument: replay_msg.instrument[INST_ADDR_W-1:0],
          stale: 1'b0,
          convert: !replay_offer,
          index: convert_index,
          op: replay_msg.op,
          side: replay_msg.side,
          level: replay_msg.level,
          word: '{price: replay_msg.price, quantity: replay_msg.quantity}
      };
    end else if (undo_valid) begin
      entry_kind = OP_UNDO;
      entry = '{
          instrument: undo_entry.cls.msg.instrument[INST_ADDR_W-1:0],
          stale: 1'b0,
          convert: 1'b0,
          index: '0,
          op: undo_entry.cls.msg.op,
          side: undo_entry.cls.msg.side,
          level: undo_entry.cls.msg.level,
          word: undo_entry.saved
      };
    end else if (take_snap) begin
      entry_kind = OP_SNAP;
      entry.instrument = snap_instrument;
    end else if (take_scrub) begin
      entry_kind = OP_SCRUB;
      entry.instrument = scrub_pick;
      entry.stale = stale[scrub_pick];
    end
  end

  assign scrub_taken = take_scrub;
  assign master_read = entry_kind != OP_IDLE;
  assign master_read_addr = entry.instrument;

  // ---------------------------------------------------------------------
  // Stage 1: master data back, decode, forwarding candidates

  logic           s1_journal;
  rft_cls_t       s1_cls;
  row_t     [1:0] s1_row;
  logic     [1:0] s1_corrected;
  logic     [1:0] s1_uncorrectable;

  for (genvar side = 0; side < 2; side++) begin : g_master_dec
    rft_book_row_dec #(
        .CFG(CFG),
        .row_t(row_t),
        .code_row_t(code_row_t)
    ) u_dec (
        .code(master_code[side]),
        .row(s1_row[side]),
        .corrected(s1_corrected[side]),
        .uncorrectable(s1_uncorrectable[side])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_kind <= OP_IDLE;
      s1_journal <= 1'b0;
    end else begin
      s1_kind <= entry_kind;
      s1_journal <= take_journal;
    end
  end

  // Kept snapshot sequences
  logic s2_held;

  rft_book_kept #(
      .CFG(CFG),
      .table_req_t(table_req_t)
  ) u_kept (
      .clk(clk),
      .rst_n(rst_n),
      .channel_state(channel_state),
      .table_req_valid(table_req_valid),
      .table_req(table_req),
      .apply_valid(take_apply),
      .apply_instrument(entry.instrument),
      .apply_seq(cls.msg.seq),
      .snap_valid(take_snap),
      .snap_instrument(snap_instrument),
      .snap_seq(snap_seq),
      .held(s2_held)
  );

  always_ff @(posedge clk) begin
    s1_op  <= entry;
    s1_cls <= cls;
    if (snap_accept) begin
      snap_hold[RFT_SIDE_BID] <= snap_write.bid;
      snap_hold[RFT_SIDE_ASK] <= snap_write.ask;
    end
  end

  // ---------------------------------------------------------------------
  // Stage 2: forwarding, operation and integrity check

  logic             s2_journal;
  rft_cls_t         s2_cls;
  row_t       [1:0] s2_base_row;
  logic       [1:0] s2_base_forwarded;
  logic       [1:0] s2_corrected;
  logic       [1:0] s2_uncorrectable;
  logic             s2_match_stage3;
  logic             s3_valid;
  logic       [1:0] s3_we;
  logic       [1:0] write1_we;
  row_write_t       s3_write;
  row_write_t       write1;
  logic             s1_match_stage3;
  logic             s1_match_write1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_kind <= OP_IDLE;
      s2_journal <= 1'b0;
    end else begin
      s2_kind <= s1_kind;
      s2_journal <= s1_journal;
    end
  end

  // Older writes in flight
  // Stage 3 and the write of the last cycle become the two written rows of
  // the next cycle, so we pick among them here and register the winner. Only
  // the operation now in stage 2 is left to forward in stage 2 itself.
  assign s1_match_stage3 = s3_valid && (s3_write.instrument == s1_op.instrument);
  assign s1_match_write1 = (write1_we != '0) && (write1.instrument == s1_op.instrument);

  always_ff @(posedge clk) begin
    s2_op            <= s1_op;
    s2_cls           <= s1_cls;
    s2_corrected     <= s1_corrected;
    s2_uncorrectable <= s1_uncorrectable;
    s2_match_stage3  <= (s2_kind != OP_IDLE) && (s2_op.instrument == s1_op.instrument);
    for (int unsigned side = 0; side < 2; side++) begin
      s2_base_forwarded[side] <= 1'b1;
      if (s1_match_stage3 && s3_we[side]) s2_base_row[side] <= s3_write.row[side];
      else if (s1_match_write1 && write1_we[side]) s2_base_row[side] <= write1.row[side];
      else begin
        s2_base_row[side] <= s1_row[side];
        s2_base_forwarded[side] <= 1'b0;
      end
    end
  end

  // Youngest write wins
  row_t [1:0] current_row;
  logic [1:0] forward_stage3;
  logic [1:0] corrected;
  logic [1:0] uncorrectable;

  always_comb begin
    for (int unsigned side = 0; side < 2; side++) begin
      forward_stage3[side] = s2_match_stage3 && s3_we[side];
      current_row[side] = forward_stage3[side] ? s3_write.row[side] : s2_base_row[side];
      corrected[side] = s2_corrected[side] && !forward_stage3[side] && !s2_base_forwarded[side];
      uncorrectable[side] = s2_uncorrectable[side] && !forward_stage3[side] &&
          !s2_base_forwarded[side];
    end
  end

  // Operation on both candidate rows
  // The operation runs on the row of stage 3 and on the older row at once,
  // and the write enable of stage 3 picks the outcome. This keeps the select
  // of the row out of the integrity check, which closes the loop from one
  // operation to the next on the same row within one cycle.
  row_t       [1:0] candidate_result;
  rft_level_t [1:0] candidate_saved;
  logic       [1:0] candidate_ok;
  row_t             op_result;
  rft_level_t       op_saved;
  logic             op_ok;

  rft_book_ops #(
      .CFG  (CFG),
      .row_t(row_t)
  ) u_ops (
      .op(s2_op.op),
      .undo(s2_kind == OP_UNDO),
      .side(s2_op.side),
      .level(s2_op.level),
      .word(s2_op.word),
      .row(s2_base_row[s2_op.side]),
      .result(candidate_result[0]),
      .saved(candidate_saved[0]),
      .ok(candidate_ok[0])
  );

  rft_book_ops #(
      .CFG  (CFG),
      .row_t(row_t)
  ) u_ops_forward (
      .op(s2_op.op),
      .undo(s2_kind == OP_UNDO),
      .side(s2_op.side),
      .level(s2_op.level),
      .word(s2_op.word),
      .row(s3_write.row[s2_op.side]),
      .result(candidate_result[1]),
      .saved(candidate_saved[1]),
      .ok(candidate_ok[1])
  );

  assign op_result = candidate_result[forward_stage3[s2_op.side]];
  assign op_saved = candidate_saved[forward_stage3[s2_op.side]];
  assign op_ok = candidate_ok[forward_stage3[s2_op.side]];

  // Outcome of the operation
  row_write_t              s2_write;
  logic              [1:0] s2_we;
  rft_journal_kind_e       s2_journal_kind;
  logic                    s2_stale_ecc;
  logic                    s2_stale_integrity;
  logic                    s2_scrub;
  logic              [1:0] s2_corrected_count;
  logic                    any_uncorrectable;
  logic                    report_errors;

  assign any_uncorrectable = |uncorrectable;

  // Replay conversions
  // The first conversion that fails stops the scan, and a conversion already
  // behind it in the pipeline leaves its entry buffered and the book alone.
  logic s2_convert;
  logic s2_converted;
  logic s2_convert_failed;

  assign s2_convert = s2_kind == OP_REPLAY && s2_op.convert && !scan_stopped;
  assign s2_converted = s2_convert && !any_uncorrectable && op_ok;
  assign s2_convert_failed = s2_convert && !any_uncorrectable && !op_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) scan_stopped <= 1'b0;
    else if (scan_start) scan_stopped <= 1'b0;
    else if (s2_convert && !s2_converted) scan_stopped <= 1'b1;
  end

  // Rows to write
  // The operated side carries the new row whatever the outcome, and only the
  // write enables depend on the integrity check. A row is never used without
  // its enable, in a copy or in forwarding.
  always_comb begin
    s2_write.instrument = s2_op.instrument;
    s2_write.row = current_row;
    if (s2_kind == OP_SNAP) s2_write.row = snap_hold;
    else if (s2_kind == OP_APPLY || s2_kind == OP_REPLAY || s2_kind == OP_UNDO) begin
      s2_write.row[s2_op.side] = op_result;
    end
  end

  always_comb begin
    s2_we              = '0;
    s2_journal_kind    = RFT_JOURNAL_SHADOW;
    s2_stale_ecc       = 1'b0;
    s2_stale_integrity = 1'b0;
    report_errors      = 1'b0;

    unique case (s2_kind)
      OP_REPLAY: begin
        if (s2_op.convert && scan_stopped) begin
          s2_journal_kind = RFT_JOURNAL_BUFFERED;
        end else begin
          report_errors = 1'b1;
          if (any_uncorrectable) begin
            s2_journal_kind = RFT_JOURNAL_BUFFERED;
            s2_stale_ecc    = 1'b1;
          end else if (!op_ok) begin
            s2_journal_kind    = RFT_JOURNAL_FAILED;
            s2_stale_integrity = 1'b1;
          end else begin
            s2_journal_kind   = RFT_JOURNAL_APPLIED;
            s2_we[s2_op.side] = 1'b1;
          end
        end
      end
      OP_APPLY: begin
        report_errors = !s2_op.stale;
        if (s2_op.stale) begin
          s2_journal_kind = RFT_JOURNAL_BUFFERED;
        end else if (any_uncorrectable) begin
          s2_journal_kind = RFT_JOURNAL_BUFFERED;
          s2_stale_ecc    = 1'b1;
        end else if (s2_held) begin
          s2_journal_kind = RFT_JOURNAL_HELD;
        end else if (!op_ok) begin
          s2_journal_kind    = RFT_JOURNAL_FAILED;
          s2_stale_integrity = 1'b1;
        end else begin
          s2_journal_kind   = RFT_JOURNAL_APPLIED;
          s2_we[s2_op.side] = 1'b1;
        end
      end
      OP_UNDO: begin
        // An undo restores the word whatever the instrument's state, unless the row is unreadable
        if (uncorrectable[s2_op.side]) begin
          s2_stale_ecc  = 1'b1;
          report_errors = 1'b1;
        end else begin
          s2_we[s2_op.side] = 1'b1;
        end
      end
      OP_SNAP: begin
        s2_we = 2'b11;
      end
      OP_SCRUB: begin
        if (!s2_op.stale) begin
          if (any_uncorrectable) begin
            s2_stale_ecc  = 1'b1;
            report_errors = 1'b1;
          end else begin
            s2_we = 2'b11;
          end
        end
      end
      default: begin
      end
    endcase

    // A corrected side that the operation does not rewrite is scrubbed later
    s2_scrub = report_errors && !any_uncorrectable &&
        ((corrected[0] && !s2_we[0]) || (corrected[1] && !s2_we[1]));
    s2_corrected_count = '0;
    if (report_errors && s2_kind != OP_SCRUB) begin
      s2_corrected_count = 2'(corrected[0]) + 2'(corrected[1]);
    end
  end

  // ---------------------------------------------------------------------
  // Stage 3: encode and write every copy

  logic                                     s3_journal;
  rft_journal_entry_t                       s3_entry;
  logic                                     s3_stale_ecc;
  logic                                     s3_stale_integrity;
  logic                                     s3_scrub;
  logic               [                1:0] s3_corrected_count;
  logic                                     s3_convert;
  logic                                     s3_converted;
  logic               [JOURNAL_INDEX_W-1:0] s3_convert_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid           <= 1'b0;
      s3_we              <= '0;
      s3_journal         <= 1'b0;
      s3_stale_ecc       <= 1'b0;
      s3_stale_integrity <= 1'b0;
      s3_scrub           <= 1'b0;
      s3_corrected_count <= '0;
      s3_convert         <= 1'b0;
      s3_converted       <= 1'b0;
      write1_we          <= '0;
    end else begin
      s3_valid           <= s2_kind != OP_IDLE;
      s3_we              <= s2_we;
      s3_journal         <= s2_journal;
      s3_stale_ecc       <= s2_stale_ecc;
      s3_stale_integrity <= s2_stale_integrity;
      s3_scrub           <= s2_scrub;
      s3_corrected_count <= s2_corrected_count;
      s3_convert         <= s2_converted || s2_convert_failed;
      s3_converted       <= s2_converted;
      write1_we          <= s3_we;
    end
  end

  always_ff @(posedge clk) begin
    s3_write.instrument <= s2_write.instrument;
    s3_write.row        <= s2_write.row;
    s3_entry.cls        <= s2_cls;
    s3_entry.kind       <= (s2_cls.cls == RFT_CLS_APPLY) ? s2_journal_kind : RFT_JOURNAL_SHADOW;
    s3_entry.saved      <= op_saved;
    s3_convert_index    <= s2_op.index;
    write1.instrument   <= s3_write.instrument;
    write1.row          <= s3_write.row;
  end

  for (genvar side = 0; side < 2; side++) begin : g_enc
    rft_book_row_enc #(
        .CFG(CFG),
        .row_t(row_t),
        .code_row_t(code_row_t)
    ) u_enc (
        .row (s3_write.row[side]),
        .code(write_code[side])
    );
  end

  assign write = s3_we;
  assign write_addr = s3_write.instrument;

  assign journal_write_valid = s3_journal;
  assign journal_write_entry = s3_entry;
  assign converted_valid = s3_convert;
  assign converted_index = s3_convert_index;
  assign converted_applied = s3_converted;
  assign stale_ecc = s3_stale_ecc;
  assign stale_integrity = s3_stale_integrity;
  assign scrub = s3_scrub;
  assign corrected_count = s3_corrected_count;

  // ---------------------------------------------------------------------
  // Journal scan and idle

  // An apply of the scanned instrument still on its way to the journal
  // keeps the scan from finishing
  function automatic logic scanned_apply(input logic journal, input rft_cls_e kind,
                                         input logic [RFT_INST_W-1:0] instrument);
    return journal && kind == RFT_CLS_APPLY && instrument == scan_instrument;
  endfunction

  assign scan_pipe_busy = scanned_apply(
      s1_journal, s1_cls.cls, s1_cls.msg.instrument[RFT_INST_W-1:0]
  ) || scanned_apply(
      s2_journal, s2_cls.cls, s2_cls.msg.instrument[RFT_INST_W-1:0]
  ) || scanned_apply(
      s3_journal, s3_entry.cls.cls, s3_entry.cls.msg.instrument[RFT_INST_W-1:0]
  );

  assign pipe_idle = (entry_kind == OP_IDLE) && (s1_kind == OP_IDLE) && (s2_kind == OP_IDLE) &&
      !s3_valid && !s1_journal && !s2_journal && !s3_journal;

  // ---------------------------------------------------------------------
  // Assertions

`ifndef SYNTHESIS
  logic [RFT_BOOK_WRITE_LAT-1:0] entered;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) entered <= '0;
    else entered <= {entered[RFT_BOOK_WRITE_LAT-2:0], entry_kind != OP_IDLE};
  end

  property one_entry_per_cycle;
    @(posedge clk) disable iff (!rst_n) $onehot0(
        {take_apply, take_replay, undo_valid, take_snap, take_scrub}
    );
  endproperty
  property write_at_fixed_latency;
    @(posedge clk) disable iff (!rst_n) (write != '0) |-> entered[RFT_BOOK_WRITE_LAT-1];
  endproperty
  property stage3_at_fixed_latency;
    @(posedge clk) disable iff (!rst_n) s3_valid == entered[RFT_BOOK_WRITE_LAT-1];
  endproperty
  property journal_with_its_apply;
    @(posedge clk) disable iff (!rst_n)
        (s2_journal && s2_cls.cls == RFT_CLS_APPLY) == (s2_kind == OP_APPLY);
  endproperty
  property only_apply_and_shadow;
    @(posedge clk) disable iff (!rst_n)
        cls_valid |-> (cls.cls == RFT_CLS_APPLY) || (cls.cls == RFT_CLS_SHADOW);
  endproperty
  property snap_write_stable;
    @(posedge clk) disable iff (!rst_n)
        snap_write_valid && !snap_write_ready |=> snap_write_valid && $stable(
        snap_write
    );
  endproperty
  property replay_stable;
    @(posedge clk) disable iff (!rst_n) replay_valid && !replay_ready |=> replay_valid && $stable(
        replay
    );
  endproperty
  assert property (one_entry_per_cycle);
  assert property (write_at_fixed_latency);
  assert property (stage3_at_fixed_latency);
  assert property (journal_with_its_apply);
  assert property (only_apply_and_shadow);
  assert property (snap_write_stable);
  assert property (replay_stable);
`endif

endmodule
