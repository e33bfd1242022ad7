// Book unit: a master and one mirror per job slot of every instrument's bid
// and ask rows. The operation pipeline writes every copy at a fixed latency
// after entry, the journal logs every classified transfer for undo and
// replay, and the mirror reads, error requests and top-of-book reads are
// served alongside.
module rft_book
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
    parameter type mirror_rsp_t = struct packed {
      row_t bid;
      row_t ask;
      logic uncorrectable;
    },
    parameter type table_req_t = rft_table_req_t,
    localparam int unsigned SLOTS = CFG.legs + 1
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input rft_channel_state_t [RFT_CHANNELS_MAX-1:0] channel_state,

    // Table writes, for the instrument channel copy
    input logic       table_req_valid,
    input table_req_t table_req,

    // Classified stream
    input  logic     cls_valid,
    output logic     cls_ready,
    input  rft_cls_t cls,
    output logic     journal_free,
    output logic     journal_spare,

    // Oldest entry and held tags for the frame kill in rft_arb
    input  logic                             a_start_valid,
    input  rft_frame_start_t                 a_start,
    input  logic                             b_start_valid,
    input  rft_frame_start_t                 b_start,
    output logic             [          1:0] line_hold,
    output logic                             oldest_open,
    output logic                             oldest_line,
    output logic             [RFT_TAG_W-1:0] oldest_tag,
    output logic                             reuse_held,
    input  logic                             kill_full,

    // Frame ends
    input logic           a_end_valid,
    input rft_frame_end_t a_end,
    input logic           b_end_valid,
    input rft_frame_end_t b_end,

    // Sequencing
    output logic           retire_valid,
    output rft_seq_event_t retire,
    output logic           rewind_valid,
    output rft_seq_event_t rewind,
    output logic           redo_valid,
    output rft_cls_t       redo,
    output logic           rollback_active,
    output rft_tags_t      spec_tags,

    // Staleness and recovery
    input  logic           [CFG.instruments-1:0] stale,
    output logic                                 stale_req_valid,
    output rft_stale_req_t                       stale_req,
    output logic           [CFG.instruments-1:0] journal_applied,
    input  logic                                 snap_write_valid,
    output logic                                 snap_write_ready,
    input  snap_write_t                          snap_write,
    input  logic                                 replay_valid,
    output logic                                 replay_ready,
    input  rft_cls_t                             replay,
    output logic                                 pool_push_valid,
    output rft_cls_t                             pool_push,
    input  logic                                 pool_closing,
    input  logic                                 scan_valid,
    input  logic           [     RFT_INST_W-1:0] scan_instrument,
    input  logic           [  RFT_CHANNEL_W-1:0] scan_channel,
    input  logic           [      RFT_SEQ_W-1:0] scan_seq,
    output logic                                 scan_done,
    output logic                                 touch_valid,
    output rft_cls_t                             touch,
    output logic                                 unfail_valid,
    output logic           [     RFT_INST_W-1:0] unfail_instrument,

    // Job reads of the mirrors
    input  logic        [SLOTS-1:0]                 mirror_read,
    input  logic        [SLOTS-1:0][RFT_INST_W-1:0] mirror_instrument,
    output mirror_rsp_t [SLOTS-1:0]                 mirror_rsp,

    // Top of book
    input  logic                        tob_req_valid,
    input  logic       [RFT_INST_W-1:0] tob_req_instrument,
    input  logic                        tob_req_side,
    output logic                        tob_rsp_valid,
    output rft_level_t                  tob_rsp,

    output rft_book_counts_t counts
);

  localparam int unsigned INST_ADDR_W = rft_clog2(CFG.instruments);
  localparam int unsigned COPIES = CFG.book_copies;
  localparam int unsigned JOURNAL_INDEX_W = rft_clog2(CFG.journal_depth);

  logic                                                      journal_full;
  logic                                                      journal_hold;
  logic                                                      undo_valid;
  rft_journal_entry_t                                        undo_entry;
  logic                                                      pipe_idle;
  logic                                                      rollback_start;
  logic                                                      take_journal;
  logic                                                      take_scrub;
  logic                                                      scrub_any;
  logic               [    INST_ADDR_W-1:0]                  scrub_pick;
  logic                                                      convert_valid;
  logic                                                      convert_ready;
  rft_msg_t                                                  convert;
  logic               [JOURNAL_INDEX_W-1:0]                  convert_index;
  logic                                                      scan_start;
  logic                                                      scan_finish;
  logic                                                      scan_stopped;
  logic                                                      scan_pipe_busy;

  // ---------------------------------------------------------------------
  // Book copies: copy 0 is the master, copy k + 1 serves job slot k

  logic                                                      master_read;
  logic               [    INST_ADDR_W-1:0]                  master_read_addr;
  logic               [                1:0]                  master_write;
  logic               [    INST_ADDR_W-1:0]                  master_write_addr;
  code_row_t          [                1:0]                  write_code;
  logic               [         COPIES-1:0]                  copy_read;
  logic               [         COPIES-1:0][INST_ADDR_W-1:0] copy_read_addr;
  code_row_t          [         COPIES-1:0][            1:0] copy_code;

  always_comb begin
    copy_read = '0;
    copy_read_addr = '0;
    copy_read[0] = master_read;
    copy_read_addr[0] = master_read_addr;
    for (int unsigned k = 0; k < SLOTS; k++) begin
      if (k + 1 < COPIES) begin
        copy_read[k+1] = mirror_read[k];
        copy_read_addr[k+1] = mirror_instrument[k][INST_ADDR_W-1:0];
      end
    end
  end

  for (genvar c = 0; c < COPIES; c++) begin : g_copy
    rft_book_copy #(
        .CFG(CFG),
        .code_row_t(code_row_t)
    ) u_copy (
        .clk(clk),
        .write_bid(master_write[RFT_SIDE_BID]),
        .write_ask(master_write[RFT_SIDE_ASK]),
        .write_addr(master_write_addr),
        .write_bid_code(write_code[RFT_SIDE_BID]),
        .write_ask_code(write_code[RFT_SIDE_ASK]),
        .read_enable(copy_read[c]),
        .read_addr(copy_read_addr[c]),
        .read_bid_code(copy_code[c][RFT_SIDE_BID]),
        .read_ask_code(copy_code[c][RFT_SIDE_ASK])
    );
  end

  // ---------------------------------------------------------------------
  // Operation pipeline

  logic                                     stale_ecc;
  logic                                     stale_integrity;
  logic                                     pipe_scrub;
  logic               [                1:0] corrected_count;
  logic                                     journal_write_valid;
  rft_journal_entry_t                       journal_write_entry;
  logic                                     converted_valid;
  logic               [JOURNAL_INDEX_W-1:0] converted_index;
  logic                                     converted_applied;

  rft_book_update #(
      .CFG(CFG),
      .row_t(row_t),
      .code_row_t(code_row_t),
      .snap_write_t(snap_write_t),
      .table_req_t(table_req_t)
  ) u_update (
      .clk(clk),
      .rst_n(rst_n),
      .channel_state(channel_state),
      .stale(stale),
      .table_req_valid(table_req_valid),
      .table_req(table_req),
      .cls_valid(cls_valid),
      .cls_ready(cls_ready),
      .cls(cls),
      .take_journal(take_journal),
      .snap_write_valid(snap_write_valid),
      .snap_write_ready(snap_write_ready),
      .snap_write(snap_write),
      .replay_valid(replay_valid),
      .replay_ready(replay_ready),
      .replay(replay),
      .convert_valid(convert_valid),
      .convert_ready(convert_ready),
      .convert(convert),
      .convert_index(convert_index),
      .undo_valid(undo_valid),
      .undo_entry(undo_entry),
      .scrub_any(scrub_any),
      .scrub_pick(scrub_pick),
      .scrub_taken(take_scrub),
      .journal_full(journal_full),
      .journal_hold(journal_hold),
      .rollback_active(rollback_active),
      .pipe_idle(pipe_idle),
      .scan_start(scan_start),
      .scan_finish(scan_finish),
      .scan_done(scan_done),
      .scan_instrument(scan_instrument),
      .scan_stopped(scan_stopped),
      .scan_pipe_busy(scan_pipe_busy),
      .master_read(master_read),
      .master_read_addr(master_read_addr),
      .master_code(copy_code[0]),
      .write(master_write),
      .write_addr(master_write_addr),
      .write_code(write_code),
      .journal_write_valid(journal_write_valid),
      .journal_write_entry(journal_write_entry),
      .converted_valid(converted_valid),
      .converted_index(converted_index),
      .converted_applied(converted_applied),
      .stale_ecc(stale_ecc),
      .stale_integrity(stale_integrity),
      .scrub(pipe_scrub),
      .corrected_count(corrected_count)
  );

  // ---------------------------------------------------------------------
  // Journal

  logic                  redo_ready;
  logic                  undo_converted_valid;
  // The upper id bits are unused when CFG has fewer than 256 instruments
  /* verilator lint_off UNUSEDSIGNAL */
  logic [RFT_INST_W-1:0] undo_converted_instrument;
  /* verilator lint_on UNUSEDSIGNAL */

  // rft_arb takes a redo entry in every cycle in which its cls register is
  // free, so the handshake is formed here from cls and no path runs from
  // cls_ready through rft_arb and back.
  assign redo_ready   = !cls_valid || cls_ready;

  // Room in the journal is sent for both cases, one free entry and one
  // behind the entry on cls, and rft_arb picks with its own cls_valid. Only
  // the journal's count reaches these outputs.
  assign journal_free = !journal_full;

  rft_book_journal #(
      .CFG(CFG)
  ) u_journal (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_valid(take_journal),
      .alloc_apply(cls.cls == RFT_CLS_APPLY),
      .alloc_source(cls.source),
      .alloc_line(cls.line),
      .alloc_tag(cls.tag),
      .full(journal_full),
      .spare(journal_spare),
      .a_start_valid(a_start_valid),
      .a_start(a_start),
      .b_start_valid(b_start_valid),
      .b_start(b_start),
      .line_hold(line_hold),
      .oldest_open(oldest_open),
      .oldest_line(oldest_line),
      .oldest_tag(oldest_tag),
      .reuse_held(reuse_held),
      .write_valid(journal_write_valid),
      .write_entry(journal_write_entry),
      .a_end_valid(a_end_valid),
      .a_end(a_end),
      .b_end_valid(b_end_valid),
      .b_end(b_end),
      .stale(stale),
      .retire_valid(retire_valid),
      .retire(retire),
      .pool_push_valid(pool_push_valid),
      .pool_push(pool_push),
      .spec_tags(spec_tags),
      .journal_applied(journal_applied),
      .cls_pending(cls_valid),
      .pipe_idle(pipe_idle),
      .hold(journal_hold),
      .rollback_active(rollback_active),
      .rollback_start(rollback_start),
      .undo_valid(undo_valid),
      .undo_entry(undo_entry),
      .rewind_valid(rewind_valid),
      .rewind(rewind),
      .touch_valid(touch_valid),
      .touch(touch),
      .unfail_valid(unfail_valid),
      .unfail_instrument(unfail_instrument),
      .redo_valid(redo_valid),
      .redo_ready(redo_ready),
      .redo(redo),
      .scan_valid(scan_valid),
      .scan_instrument(scan_instrument),
      .scan_channel(scan_channel),
      .scan_seq(scan_seq),
      .scan_pipe_busy(scan_pipe_busy),
      .scan_stopped(scan_stopped),
      .scan_start(scan_start),
      .scan_finish(scan_finish),
      .scan_done(scan_done),
      .convert_valid(convert_valid),
      .convert_ready(convert_ready),
      .convert(convert),
      .convert_index(convert_index),
      .converted_valid(converted_valid),
      .converted_index(converted_index),
      .converted_applied(converted_applied),
      .converted_instrument(RFT_INST_W'(master_write_addr)),
      .converted_saved(journal_write_entry.saved),
      .undo_converted_valid(undo_converted_valid),
      .undo_converted_instrument(undo_converted_instrument),
      .pool_closing(pool_closing)
  );

  // An apply of the scanned instrument still on its way to the journal
  // keeps the scan from finishing

  // ---------------------------------------------------------------------
  // Mirror reads for jobs

  logic [SLOTS-1:0]                  mirror_stale;
  logic [SLOTS-1:0]                  mirror_scrub;
  logic [SLOTS-1:0][            1:0] mirror_corrected;
  logic [SLOTS-1:0][INST_ADDR_W-1:0] mirror_event_instrument;

  for (genvar k = 0; k < SLOTS; k++) begin : g_mirror
    rft_book_mirror #(
        .CFG(CFG),
        .HAS_COPY(k + 1 < COPIES),
        .row_t(row_t),
        .code_row_t(code_row_t),
        .mirror_rsp_t(mirror_rsp_t)
    ) u_mirror (
        .clk(clk),
        .rst_n(rst_n),
        .read(mirror_read[k]),
        .instrument(mirror_instrument[k][INST_ADDR_W-1:0]),
        .code(copy_code[(k+1<COPIES)?k+1 : 0]),
        .stale(stale),
        .rsp(mirror_rsp[k]),
        .stale_event(mirror_stale[k]),
        .scrub_event(mirror_scrub[k]),
        .corrected_event(mirror_corrected[k]),
        .event_instrument(mirror_event_instrument[k])
    );
  end

  // ---------------------------------------------------------------------
  // Stale requests, scrubs and counters

  logic                   ecc_corrected;
  logic                   ecc_uncorrected;
  logic                   tob_corrected;
  logic                   tob_uncorrectable;
  logic [INST_ADDR_W-1:0] tob_instrument;
  logic                   tob_scrub;
  logic [INST_ADDR_W-1:0] tob_scrub_instrument;

  rft_book_errors #(
      .CFG(CFG)
  ) u_errors (
      .clk(clk),
      .rst_n(rst_n),
      .pipe_stale_ecc(stale_ecc),
      .pipe_stale_integrity(stale_integrity),
      .pipe_scrub(pipe_scrub),
      .pipe_corrected_count(corrected_count),
      .pipe_instrument(master_write_addr),
      .undo_converted_valid(undo_converted_valid),
      .undo_converted_instrument(undo_converted_instrument[INST_ADDR_W-1:0]),
      .mirror_stale(mirror_stale),
      .mirror_scrub(mirror_scrub),
      .mirror_corrected(mirror_corrected),
      .mirror_instrument(mirror_event_instrument),
      .tob_corrected(tob_corrected),
      .tob_uncorrectable(tob_uncorrectable),
      .tob_instrument(tob_instrument),
      .tob_scrub(tob_scrub),
      .tob_scrub_instrument(tob_scrub_instrument),
      .scrub_taken(take_scrub),
      .scrub_any(scrub_any),
      .scrub_pick(scrub_pick),
      .stale_req_valid(stale_req_valid),
      .stale_req(stale_req),
      .ecc_corrected(ecc_corrected),
      .ecc_uncorrected(ecc_uncorrected)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counts <= '0;
    end else begin
      counts.ecc_corrected   <= ecc_corrected;
      counts.ecc_uncorrected <= ecc_uncorrected;
      counts.integrity_fail  <= stale_integrity;
      counts.rollback        <= rollback_start;
      counts.journal_full    <= kill_full;
    end
  end

  // ---------------------------------------------------------------------
  // Top of book

  rft_book_tob #(
      .CFG(CFG)
  ) u_tob (
      .clk(clk),
      .rst_n(rst_n),
      .stale(stale),
      .write_bid(master_write[RFT_SIDE_BID]),
      .write_ask(master_write[RFT_SIDE_ASK]),
      .write_addr(master_write_addr),
      .write_bid_code(write_code[RFT_SIDE_BID][0]),
      .write_ask_code(write_code[RFT_SIDE_ASK][0]),
      .req_valid(tob_req_valid),
      .req_instrument(tob_req_instrument),
      .req_side(tob_req_side),
      .rsp_valid(tob_rsp_valid),
      .rsp(tob_rsp),
      .corrected_event(tob_corrected),
      .uncorrectable_event(tob_uncorrectable),
      .event_instrument(tob_instrument),
      .scrub_event(tob_scrub),
      .scrub_instrument(tob_scrub_instrument)
  );


endmodule
