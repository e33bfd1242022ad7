// Recovery unit. It owns the stale map, decides every snapshot that
// rft_recov_snap has checked against the channel state as soon as it comes,
// writes accepted ones to the books and queues their replays. A replay walks
// the instrument's pool list and then has the book convert its buffered
// entries still in the journal, and the instrument turns valid once that scan
// has passed the newest of them. It also keeps the instrument table, and a
// write that takes an enabled instrument off its channel makes it stale.
module rft_recov
  import rft_pkg::*;
#(
    parameter rft_cfg_t CFG = RFT_CFG_CALENDAR,
    parameter type row_t = rft_level_t[CFG.levels-1:0],
    parameter type snap_write_t = struct packed {
      logic [RFT_INST_W-1:0] instrument;
      logic [RFT_SEQ_W-1:0]  seq;
      row_t                  bid;
      row_t                  ask;
    },
    parameter type table_req_t = rft_table_req_t,
    parameter type table_rsp_t = rft_table_rsp_t
) (
    input logic clk,
    input logic rst_n,

    input  logic       table_req_valid,
    input  table_req_t table_req,
    output logic       table_rsp_valid,
    output table_rsp_t table_rsp,

    input logic           snap_msg_valid,
    input rft_rx_msg_t    snap_msg,
    input logic           snap_end_valid,
    input rft_frame_end_t snap_end,
    input logic           a_end_valid,
    input rft_frame_end_t a_end,
    input logic           b_end_valid,
    input rft_frame_end_t b_end,

    input  logic                            ahead_valid,
    input  rft_cls_t                        ahead,
    output logic                            drain_valid,
    input  logic                            drain_ready,
    output rft_cls_t                        drain,
    output logic     [RFT_CHANNELS_MAX-1:0] drain_next,
    output logic                            drain_pending,

    input  rft_channel_state_t [RFT_CHANNELS_MAX-1:0] channel_state,
    output logic                                      start_valid,
    output rft_seq_event_t                            start,
    output logic                                      floor_raise_valid,
    output logic               [   RFT_CHANNEL_W-1:0] floor_raise_channel,
    output logic               [       RFT_SEQ_W-1:0] floor_raise_seq,
    input  logic                                      expiry_valid,
    input  logic               [   RFT_CHANNEL_W-1:0] expiry_channel,
    input  logic                                      rollback_active,

    output logic             [CFG.instruments-1:0] stale,
    input  logic                                   stale_req_valid,
    input  rft_stale_req_t                         stale_req,
    output logic                                   stale_event_valid,
    output rft_stale_event_t                       stale_event,
    input  logic             [CFG.instruments-1:0] journal_applied,
    input  logic                                   unfail_valid,
    input  logic             [     RFT_INST_W-1:0] unfail_instrument,

    output logic                            snap_write_valid,
    input  logic                            snap_write_ready,
    output snap_write_t                     snap_write,
    output logic                            replay_valid,
    input  logic                            replay_ready,
    output rft_cls_t                        replay,
    input  logic                            pool_push_valid,
    input  rft_cls_t                        pool_push,
    output logic                            pool_closing,
    output logic                            scan_valid,
    output logic        [   RFT_INST_W-1:0] scan_instrument,
    output logic        [RFT_CHANNEL_W-1:0] scan_channel,
    output logic        [    RFT_SEQ_W-1:0] scan_seq,
    input  logic                            scan_done,

    output rft_recov_counts_t counts
);

  localparam int unsigned INSTRUMENTS = CFG.instruments;
  localparam int unsigned CHANNELS = CFG.channels;
  localparam int unsigned SEQ_W = CFG.seq_width;
  localparam int unsigned INST_INDEX_W = rft_clog2(INSTRUMENTS);

  // Decisions stop for at most one rollback, which walks the journal back and
  // forward in about twice its depth in cycles. The snapshot line delivers a
  // message every four cycles at most, so half the journal depth plus room
  // for frame ends and the write wait is enough, rounded up to a power of two.
  localparam int unsigned SNAP_DEPTH = 2 ** $clog2(CFG.journal_depth / 2 + 32);

  typedef enum logic [1:0] {
    ACCEPT_IDLE,
    ACCEPT_START,
    ACCEPT_WRITE
  } accept_state_e;

  typedef enum logic [1:0] {
    REPLAY_IDLE,
    REPLAY_POOL,
    REPLAY_JOURNAL
  } replay_state_e;

  function automatic logic seq_lt(input logic [RFT_SEQ_W-1:0] a, input logic [RFT_SEQ_W-1:0] b);
    return rft_seq_lt(a, b, SEQ_W);
  endfunction

  // Snapshot ingest
  logic                     done_valid;
  logic                     done_ready;
  logic [   RFT_INST_W-1:0] done_instrument;
  logic [    RFT_SEQ_W-1:0] done_seq;
  logic [RFT_CHANNEL_W-1:0] done_channel;
  row_t                     done_bid;
  row_t                     done_ask;
  logic                     snap_malformed;
  logic                     snap_no_room;

  rft_recov_snap #(
      .CFG  (CFG),
      .row_t(row_t),
      .DEPTH(SNAP_DEPTH)
  ) u_snap (
      .clk(clk),
      .rst_n(rst_n),
      .snap_msg_valid(snap_msg_valid),
      .snap_msg(snap_msg),
      .snap_end_valid(snap_end_valid),
      .snap_end(snap_end),
      .done_valid(done_valid),
      .done_ready(done_ready),
      .done_instrument(done_instrument),
      .done_seq(done_seq),
      .done_channel(done_channel),
      .done_bid(done_bid),
      .done_ask(done_ask),
      .malformed(snap_malformed),
      .no_room(snap_no_room)
  );

  // Instrument table
  // Every INSTRUMENT access is answered in the next cycle. A write that changes
  // the enable or the channel, either way, is registered as a move, which a
  // cycle later acts like an integrity failure on the channel that the
  // instrument has after the write. An instrument enabled again has missed its
  // channel's messages while it was disabled, so it needs a snapshot newer than
  // them.
  rft_inst_entry_t [  INSTRUMENTS-1:0] inst_table;
  logic                                table_access;
  logic                                table_in_range;
  logic            [ INST_INDEX_W-1:0] table_index;
  rft_inst_entry_t                     table_old;
  rft_inst_entry_t                     table_new;
  logic                                table_write;
  logic                                move_valid;
  logic            [   RFT_INST_W-1:0] move_instrument;
  logic            [RFT_CHANNEL_W-1:0] move_channel;

  rft_inst_table #(
      .CFG(CFG),
      .table_req_t(table_req_t)
  ) u_inst_table (
      .clk(clk),
      .rst_n(rst_n),
      .table_req_valid(table_req_valid),
      .table_req(table_req),
      .entries(inst_table),
      .access(table_access),
      .in_range(table_in_range),
      .write(table_write),
      .index(table_index),
      .old_entry(table_old),
      .new_entry(table_new)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_rsp_valid <= 1'b0;
      table_rsp <= '0;
      move_valid <= 1'b0;
      move_instrument <= '0;
      move_channel <= '0;
    end else begin
      table_rsp_valid <= table_access;
      table_rsp.data <= (table_access && !table_req.write && table_in_range) ? rft_inst_read(
          table_old
      ) : '0;
      move_valid <= table_write && (table_new.enable != table_old.enable ||
          table_new.channel != table_old.channel);
      move_instrument <= RFT_INST_W'(table_index);
      move_channel <= table_new.channel;
    end
  end

  // Stale requests
  // rft_book sends each request a cycle ahead, straight from its pending
  // bits, and every use here reads this register.
  logic           stale_request_valid;
  rft_stale_req_t stale_request;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_request_valid <= 1'b0;
      stale_request <= '0;
    end else begin
      stale_request_valid <= stale_req_valid;
      stale_request <= stale_req;
    end
  end

  // Channel of an instrument, and its enable, from the table
  function automatic logic [RFT_CHANNEL_W-1:0] channel_of(input logic [RFT_INST_W-1:0] instrument);
    return inst_table[instrument[INST_INDEX_W-1:0]].channel;
  endfunction

  function automatic logic expires(input int unsigned instrument);
    return expiry_valid && inst_table[instrument].enable &&
        inst_table[instrument].channel == expiry_channel;
  endfunction

  // Snapshot acceptance
  accept_state_e                   accept_state;
  logic                            snap_started;
  logic                            snap_foreign;
  logic          [  RFT_SEQ_W-1:0] snap_floor;
  logic          [  RFT_SEQ_W-1:0] snap_expected;
  logic                            snap_stale;
  logic                            snap_replaying;
  logic                            snap_cancelled;
  logic                            decide;
  logic                            take_start;
  logic                            take_ignore;
  logic                            take_old;
  logic                            take_ahead;
  logic                            take_journal;
  logic                            take_accept;
  logic                            start_refused;
  logic                            snap_written;
  logic                            write_lost_now;
  logic                            accept_lost;
  logic                            write_lost;
  logic                            queue_full;

  // One bit per instrument while its replay is queued or running, and one
  // while such a replay has been cancelled but not yet taken off the queue
  logic          [INSTRUMENTS-1:0] replaying;
  logic          [INSTRUMENTS-1:0] cancelled;

  assign snap_started = channel_state[done_channel].started;
  assign snap_floor = channel_state[done_channel].floor;
  assign snap_expected = channel_state[done_channel].expected;
  assign snap_stale = stale[done_instrument[INST_INDEX_W-1:0]];
  assign snap_replaying = replaying[done_instrument[INST_INDEX_W-1:0]];

  // A snapshot taken on a channel that the instrument has left, or for an
  // instrument disabled since, is ignored
  assign snap_foreign = !inst_table[done_instrument[INST_INDEX_W-1:0]].enable || channel_of(
      done_instrument
  ) != done_channel;
  assign snap_cancelled = cancelled[done_instrument[INST_INDEX_W-1:0]];

  // Decisions wait out a rollback, because E is being rewound during it. A
  // snapshot for an instrument whose cancelled replay is still queued waits
  // for that entry to leave, so that the queue never holds two of them.
  assign decide = accept_state == ACCEPT_IDLE && done_valid && !rollback_active && !queue_full &&
      !(snap_replaying && snap_cancelled);

  always_comb begin
    take_start = 1'b0;
    take_ignore = 1'b0;
    take_old = 1'b0;
    take_ahead = 1'b0;
    take_journal = 1'b0;
    take_accept = 1'b0;
    if (decide) begin
      if (snap_foreign) take_ignore = 1'b1;
      else if (!snap_started) take_start = 1'b1;
      else if (!snap_stale || snap_replaying) take_ignore = 1'b1;
      else if (seq_lt(done_seq, snap_floor)) take_old = 1'b1;
      else if (!seq_lt(done_seq, snap_expected)) take_ahead = 1'b1;
      else if (journal_applied[done_instrument[INST_INDEX_W-1:0]]) take_journal = 1'b1;
      else take_accept = 1'b1;
    end
  end

  // A start is only asked for. The channel may have been started by its
  // first good frame in the cycle of the decision, and rft_arb drops the start
  // then. Both units read the same started bit in the cycle of start_valid, so
  // a refused start goes back to idle and the snapshot is decided again.
  assign start_refused = accept_state == ACCEPT_START && snap_started;
  assign snap_written  = snap_write_valid && snap_write_ready;
  assign done_ready    = (decide && !take_start && !take_accept) || snap_written;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_state <= ACCEPT_IDLE;
      start_valid <= 1'b0;
      start <= '0;
    end else begin
      start_valid <= take_start;
      start.channel <= done_channel;
      start.seq <= done_seq;
      case (accept_state)
        ACCEPT_IDLE: begin
          if (take_start) accept_state <= ACCEPT_START;
          else if (take_accept) accept_state <= ACCEPT_WRITE;
        end
        ACCEPT_START: accept_state <= start_refused ? ACCEPT_IDLE : ACCEPT_WRITE;
        default: if (snap_written) accept_state <= ACCEPT_IDLE;
      endcase
    end
  end

  assign snap_write_valid = accept_state == ACCEPT_WRITE;
  assign snap_write.instrument = done_instrument;
  assign snap_write.seq = done_seq;
  assign snap_write.bid = done_bid;
  assign snap_write.ask = done_ask;

  // A gap expiry on the instrument's channel, a new stale request for it or
  // its move cancels the recovery at any step. During the write the handshake
  // has to finish first, so the loss is remembered and no replay is queued.
  function automatic logic lost_for(input logic [RFT_INST_W-1:0] instrument);
    return expires(int'(instrument[INST_INDEX_W-1:0])) ||
        (stale_request_valid && stale_request.instrument == instrument) ||
        (move_valid && move_instrument == instrument);
  endfunction

  assign write_lost_now = lost_for(done_instrument);
  assign write_lost = snap_written && (accept_lost || write_lost_now);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) accept_lost <= 1'b0;
    else if (snap_written || start_refused) accept_lost <= 1'b0;
    else if (write_lost_now && (take_start || take_accept || accept_state != ACCEPT_IDLE)) begin
      accept_lost <= 1'b1;
    end
  end

  // Replay queue
  // Written snapshots wait here for their replay in arrival order. An
  // instrument is queued at most once, so a queue as deep as the instrument
  // count never holds a decision back.
  typedef struct packed {
    logic [RFT_INST_W-1:0] instrument;
    logic [RFT_SEQ_W-1:0]  seq;
  } replay_job_t;

  logic        queue_push;
  replay_job_t queue_job;
  logic        queue_valid;
  logic        queue_pop;
  replay_job_t queue_head;

  assign queue_push = snap_written && !write_lost;
  assign queue_job  = '{instrument: done_instrument, seq: done_seq};

  rft_recov_frame_fifo #(
      .data_t(replay_job_t),
      .DEPTH (INSTRUMENTS)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(queue_push),
      .push_data(queue_job),
      .full(queue_full),
      .commit(queue_push),
      .discard(1'b0),
      .flush(1'b0),
      .out_valid(queue_valid),
      .out_ready(queue_pop),
      .out_data(queue_head)
  );

  // Replay of one instrument at a time, from the pool and then from the journal
  replay_state_e                     replay_state;
  logic          [   RFT_INST_W-1:0] replay_instrument;
  logic          [RFT_CHANNEL_W-1:0] replay_channel;
  logic          [    RFT_SEQ_W-1:0] replay_seq;
  logic                              scan_lost;
  logic                              replay_begin;
  logic                              replay_skip;
  logic                              walk_abandon;
  logic                              walk_done;
  logic                              walk_lost;
  logic                              replay_end;
  logic                              scan_finished;
  logic          [  INSTRUMENTS-1:0] replay_clear;
  logic          [  INSTRUMENTS-1:0] cancel_set;
  logic                              discard_valid;
  logic          [RFT_CHANNEL_W-1:0] discard_channel;
  logic          [    RFT_SEQ_W-1:0] discard_seq;

  assign queue_pop = replay_state == REPLAY_IDLE && queue_valid;
  assign replay_skip = queue_pop && (cancelled[queue_head.instrument[INST_INDEX_W-1:0]] || lost_for(
      queue_head.instrument
  ));
  assign replay_begin = queue_pop && !replay_skip;
  assign walk_abandon = replay_state == REPLAY_POOL && lost_for(replay_instrument);
  assign scan_lost = replay_state == REPLAY_JOURNAL && lost_for(replay_instrument);
  assign scan_finished = replay_state == REPLAY_JOURNAL && scan_done;
  assign replay_end = walk_lost || scan_finished || scan_lost;

  // The scan stops one cycle after the expiry or stale request that cancels
  // it, so that neither reaches the journal in its own cycle. A scan_done in
  // that cycle finds the replay gone and is ignored.
  assign scan_valid = replay_state == REPLAY_JOURNAL;
  assign scan_instrument = replay_instrument;
  assign scan_channel = replay_channel;
  assign scan_seq = replay_seq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_state <= REPLAY_IDLE;
      replay_instrument <= '0;
      replay_channel <= '0;
      replay_seq <= '0;
    end else begin
      if (queue_pop) begin
        replay_instrument <= queue_head.instrument;
        replay_channel <= channel_of(queue_head.instrument);
        replay_seq <= queue_head.seq;
      end
      case (replay_state)
        REPLAY_IDLE: if (replay_begin) replay_state <= REPLAY_POOL;
        REPLAY_POOL: begin
          if (walk_lost) replay_state <= REPLAY_IDLE;
          else if (walk_done) replay_state <= REPLAY_JOURNAL;
        end
        default: if (scan_finished || scan_lost) replay_state <= REPLAY_IDLE;
      endcase
    end
  end

  // A queued replay whose cause of loss arrives is marked, and dropped when it
  // reaches the head of the queue
  always_comb begin
    replay_clear = '0;
    cancel_set   = '0;
    if (replay_skip) replay_clear[queue_head.instrument[INST_INDEX_W-1:0]] = 1'b1;
    if (replay_end) replay_clear[replay_instrument[INST_INDEX_W-1:0]] = 1'b1;
    for (int unsigned i = 0; i < INSTRUMENTS; i++) begin
      if (expires(i)) cancel_set[i] = 1'b1;
    end
    if (stale_request_valid) cancel_set[stale_request.instrument[INST_INDEX_W-1:0]] = 1'b1;
    if (move_valid) cancel_set[move_instrument[INST_INDEX_W-1:0]] = 1'b1;
    cancel_set = cancel_set & replaying;
    if (replay_state != REPLAY_IDLE) cancel_set[replay_instrument[INST_INDEX_W-1:0]] = 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replaying <= '0;
      cancelled <= '0;
    end else begin
      replaying <= replaying & ~replay_clear;
      cancelled <= (cancelled | cancel_set) & ~replay_clear;
      if (queue_push) replaying[done_instrument[INST_INDEX_W-1:0]] <= 1'b1;
    end
  end

  logic [RFT_CHANNELS_MAX-1:0][RFT_SEQ_W-1:0] pool_commit;
  logic                                       pool_discard_count;

  always_comb begin
    for (int unsigned c = 0; c < RFT_CHANNELS_MAX; c++) pool_commit[c] = channel_state[c].commit;
  end

  // A walk passes over the entries that were classified on a channel other
  // than the instrument's channel at the walk's start
  rft_recov_pool #(
      .CFG(CFG)
  ) u_pool (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(pool_push_valid),
      .push(pool_push),
      .walk_start(replay_begin),
      .walk_instrument(queue_head.instrument),
      .walk_channel(channel_of(queue_head.instrument)),
      .walk_seq(queue_head.seq),
      .walk_abandon(walk_abandon),
      .walk_closing(pool_closing),
      .walk_done(walk_done),
      .walk_lost(walk_lost),
      .replay_valid(replay_valid),
      .replay_ready(replay_ready),
      .replay(replay),
      .commit(pool_commit),
      .discard_count(pool_discard_count),
      .discard_valid(discard_valid),
      .discard_channel(discard_channel),
      .discard_seq(discard_seq)
  );

  // Staging and reorder windows
  logic window_drop;
  logic window_duplicate;

  rft_recov_window #(
      .CFG(CFG)
  ) u_window (
      .clk(clk),
      .rst_n(rst_n),
      .ahead_valid(ahead_valid),
      .ahead(ahead),
      .a_end_valid(a_end_valid),
      .a_end(a_end),
      .b_end_valid(b_end_valid),
      .b_end(b_end),
      .channel_state(channel_state),
      .expiry_valid(expiry_valid),
      .expiry_channel(expiry_channel),
      .rollback_active(rollback_active),
      .drain_valid(drain_valid),
      .drain_ready(drain_ready),
      .drain(drain),
      .drain_next(drain_next),
      .drain_pending(drain_pending),
      .window_drop(window_drop),
      .window_duplicate(window_duplicate)
  );

  // Stale map
  logic [ INSTRUMENTS-1:0] stale_map;
  logic [ INSTRUMENTS-1:0] sticky;
  logic [ INSTRUMENTS-1:0] set_mask;
  logic [ INSTRUMENTS-1:0] clear_mask;
  logic [ INSTRUMENTS-1:0] stale_next;
  logic [ INSTRUMENTS-1:0] unreported;
  logic [ INSTRUMENTS-1:0] report_mask;
  logic [INST_INDEX_W-1:0] report_index;

  always_comb begin
    set_mask   = '0;
    clear_mask = '0;
    for (int unsigned i = 0; i < INSTRUMENTS; i++) begin
      if (expires(i)) set_mask[i] = 1'b1;
    end
    if (stale_request_valid) set_mask[stale_request.instrument[INST_INDEX_W-1:0]] = 1'b1;
    if (move_valid) set_mask[move_instrument[INST_INDEX_W-1:0]] = 1'b1;
    if (scan_finished) clear_mask[replay_instrument[INST_INDEX_W-1:0]] = 1'b1;
    if (unfail_valid && !sticky[unfail_instrument[INST_INDEX_W-1:0]]) begin
      clear_mask[unfail_instrument[INST_INDEX_W-1:0]] = 1'b1;
    end
  end

  // Stale marks that a rollback must leave alone
  // An undone integrity failure clears its own mark, unless an expiry, a
  // double-bit error or a move has made the instrument stale since.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sticky <= '0;
    end else begin
      for (int unsigned i = 0; i < INSTRUMENTS; i++) begin
        if (expires(i)) sticky[i] <= 1'b1;
        else if (move_valid && move_instrument[INST_INDEX_W-1:0] == INST_INDEX_W'(i))
          sticky[i] <= 1'b1;
        else if (stale_request_valid && stale_request.cause == RFT_STALE_ECC &&
                 stale_request.instrument[INST_INDEX_W-1:0] == INST_INDEX_W'(i))
          sticky[i] <= 1'b1;
        else if (clear_mask[i]) sticky[i] <= 1'b0;
      end
    end
  end

  // Every change is reported, one per cycle, from a bitmap of unreported ones.
  // A set and a clear of one instrument in the same cycle leave it stale.
  assign stale_next = (stale_map & ~clear_mask) | set_mask;

  always_comb begin
    report_index = '0;
    report_mask  = '0;
    for (int i = INSTRUMENTS - 1; i >= 0; i--) begin
      if (unreported[i]) report_index = INST_INDEX_W'(i);
    end
    if (unreported != '0) report_mask[report_index] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_map <= '1;
      unreported <= '0;
      stale_event_valid <= 1'b0;
      stale_event <= '0;
    end else begin
      stale_map <= stale_next;
      unreported <= (unreported & ~report_mask) | (stale_next ^ stale_map);
      stale_event_valid <= unreported != '0;
      stale_event.instrument <= RFT_INST_W'(report_index);
      stale_event.stale <= stale_map[report_index];
    end
  end

  // A stale request or a move shows on the map in its own cycle, one cycle
  // ahead of the register, so that jobs issued meanwhile already see it.
  always_comb begin
    stale = stale_map;
    if (stale_request_valid) stale[stale_request.instrument[INST_INDEX_W-1:0]] = 1'b1;
    if (move_valid) stale[move_instrument[INST_INDEX_W-1:0]] = 1'b1;
  end

  // Floor raises, one channel per cycle
  // A stale request or a move raises F to C - 1 and a dropped pool entry raises it to
  // that entry's sequence. Raises that wait for their turn merge into the
  // highest one of their channel. An abandoned replay needs no raise of its
  // own, because its cause raises F already.
  // The causes and C of every channel are registered first, so that no input
  // reaches the merge compares. The merge of the next cycle then feeds the
  // output register directly, which keeps floor_raise two cycles after its
  // cause, and the pending raises hold the merge of the cycle before.
  logic [     CHANNELS-1:0]                raise_cause;
  logic [     CHANNELS-1:0][RFT_SEQ_W-1:0] raise_commit;
  logic [     CHANNELS-1:0][RFT_SEQ_W-1:0] raise_limit;
  logic                                    raise_discard_valid;
  logic [RFT_CHANNEL_W-1:0]                raise_discard_channel;
  logic [    RFT_SEQ_W-1:0]                raise_discard_seq;
  logic [     CHANNELS-1:0]                raise_pending;
  logic [     CHANNELS-1:0][RFT_SEQ_W-1:0] raise_seq;
  logic [     CHANNELS-1:0]                raise_set;
  logic [     CHANNELS-1:0]                raise_pending_next;
  logic [     CHANNELS-1:0][RFT_SEQ_W-1:0] raise_seq_next;
  logic [     CHANNELS-1:0]                raise_mask;
  logic [     CHANNELS-1:0]                issue_mask;
  logic [RFT_CHANNEL_W-1:0]                issue_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      raise_cause <= '0;
      raise_commit <= '0;
      raise_discard_valid <= 1'b0;
      raise_discard_channel <= '0;
      raise_discard_seq <= '0;
    end else begin
      for (int unsigned c = 0; c < CHANNELS; c++) begin
        raise_cause[c] <= (stale_request_valid && channel_of(
            stale_request.instrument
        ) == RFT_CHANNEL_W'(c)) || (move_valid && move_channel == RFT_CHANNEL_W'(c));
        raise_commit[c] <= channel_state[c].commit;
      end
      raise_discard_valid <= discard_valid;
      raise_discard_channel <= discard_channel;
      raise_discard_seq <= discard_seq;
    end
  end

  // Lowest pending channel, before and after the merge
  always_comb begin
    raise_mask = '0;
    for (int c = CHANNELS - 1; c >= 0; c--) begin
      if (raise_pending[c]) begin
        raise_mask = '0;
        raise_mask[c] = 1'b1;
      end
    end
  end

  always_comb begin
    issue_index = '0;
    issue_mask  = '0;
    for (int c = CHANNELS - 1; c >= 0; c--) begin
      if (raise_pending_next[c]) begin
        issue_index = RFT_CHANNEL_W'(c);
        issue_mask = '0;
        issue_mask[c] = 1'b1;
      end
    end
  end

  // Merge
  // The three compares run side by side. A new cause takes the place of a
  // raise just issued, a dropped entry wins over a stale cause only when it
  // is higher, and a raise still waiting stays when it is higher still.
  always_comb begin
    for (int unsigned c = 0; c < CHANNELS; c++) begin
      logic discard_here;
      logic take_discard;
      logic below_waiting;
      raise_limit[c] = raise_commit[c] - 1'b1;
      discard_here = raise_discard_valid && raise_discard_channel == RFT_CHANNEL_W'(c);
      take_discard = discard_here && (!raise_cause[c] || seq_lt(raise_limit[c], raise_discard_seq));
      raise_set[c] = raise_cause[c] || discard_here;
      if (take_discard) begin
        raise_seq_next[c] = raise_discard_seq;
        below_waiting = seq_lt(raise_discard_seq, raise_seq[c]);
      end else if (raise_cause[c]) begin
        raise_seq_next[c] = raise_limit[c];
        below_waiting = seq_lt(raise_limit[c], raise_seq[c]);
      end else begin
        raise_seq_next[c] = raise_mask[c] ? '0 : raise_seq[c];
        below_waiting = 1'b0;
      end
      if (raise_pending[c] && !raise_mask[c] && below_waiting) raise_seq_next[c] = raise_seq[c];
    end
    raise_pending_next = (raise_pending & ~raise_mask) | raise_set;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      raise_pending <= '0;
      raise_seq <= '0;
      floor_raise_valid <= 1'b0;
      floor_raise_channel <= '0;
      floor_raise_seq <= '0;
    end else begin
      raise_pending <= raise_pending_next;
      raise_seq <= raise_seq_next;
      floor_raise_valid <= raise_pending_next != '0;
      floor_raise_channel <= issue_index;
      for (int unsigned c = 0; c < CHANNELS; c++) begin
        if (issue_mask[c]) floor_raise_seq <= raise_seq_next[c];
      end
    end
  end

  // Counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counts <= '0;
    end else begin
      counts.snap_applied <= snap_written;
      counts.snap_rejected_old <= take_old;
      counts.snap_rejected_ahead <= take_ahead;
      counts.snap_rejected_journal <= take_journal;
      counts.snap_ignored <= take_ignore;
      counts.snap_malformed <= snap_malformed;
      counts.snap_no_room <= snap_no_room;
      counts.pool_discard <= pool_discard_count;
      counts.window_drop <= window_drop;
      counts.duplicate <= window_duplicate;
    end
  end

  // Handshakes and stale reporting
`ifndef SYNTHESIS
  property snap_write_held;
    @(posedge clk) disable iff (!rst_n)
        snap_write_valid && !snap_write_ready |=> snap_write_valid && $stable(
        snap_write
    );
  endproperty
  property one_outcome;
    @(posedge clk) disable iff (!rst_n) decide |-> $onehot(
        {take_start, take_ignore, take_old, take_ahead, take_journal, take_accept}
    );
  endproperty
  property change_reported;
    @(posedge clk) disable iff (!rst_n) stale_map != stale_next |=> unreported != '0;
  endproperty
  property start_asked;
    @(posedge clk) disable iff (!rst_n) start_valid |-> accept_state == ACCEPT_START &&
        start.channel == done_channel;
  endproperty
  property refused_unwritten;
    @(posedge clk) disable iff (!rst_n) start_refused |=> accept_state == ACCEPT_IDLE && done_valid;
  endproperty
  assert property (snap_write_held);
  assert property (start_asked);
  assert property (refused_unwritten);
  assert property (one_outcome);
  assert property (change_reported);

  // A request on the port is on the stale map in the next cycle
  property request_marked;
    @(posedge clk) disable iff (!rst_n) stale_req_valid |=> stale[$past(
        stale_req.instrument[INST_INDEX_W-1:0]
    )];
  endproperty
  assert property (request_marked);
`endif

endmodule
