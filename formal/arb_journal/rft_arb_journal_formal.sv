// Proof harness of rft_arb with the undo journal and the frame kills, one channel
module rft_arb_journal_formal
  import rft_pkg::*;
  import rft_book_pkg::*;
#(
    parameter rft_cfg_t CFG = '{
        instruments: 4,
        levels: 3,
        spreads: 2,
        channels: 1,
        legs: 2,
        ratio_build: 1'b0,
        book_copies: 4,
        journal_depth: 4,
        pool_depth: 4,
        window_depth: 4,
        staging_depth: 4,
        line_queue_depth: 4,
        decision_queue_depth: 4,
        tag_width: 3,
        seq_width: 4
    },
    parameter bit SNAPSHOT = 1'b0
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input rft_arb_ctrl_t                           ctrl,
    input logic              [                1:0] start_want,
    input logic              [                1:0] msg_want,
    input rft_msg_t          [                1:0] msg_body,
    input logic              [                1:0] end_want,
    input logic              [                1:0] end_good,
    input rft_journal_kind_e                       apply_kind,
    input rft_level_t                              saved,
    input logic                                    other_op,
    input logic              [CFG.instruments-1:0] stale,
    input logic                                    snapshot_want,
    input logic              [  CFG.seq_width-1:0] snapshot_seq
);

  localparam int unsigned TAG_W = CFG.tag_width;

  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb if (!started) assume (!rst_n);

  // Receivers: a frame opens with the line's next tag, carries messages at most every fourth
  // cycle and ends good or bad. Frames start at least ten cycles apart, as the shortest frame
  // with one message and its gap take that long on the line. Faster frames would reuse a tag
  // within one rollback, which no real line can do with the full tag width.
  localparam int unsigned FRAME_CYCLES = 10;

  logic             [1:0][      3:0] since_start_q;
  logic             [1:0]            open_q;
  logic             [1:0][TAG_W-1:0] tag_q;
  logic             [1:0][      1:0] spacing_q;
  logic             [1:0]            rx_start_valid;
  rft_frame_start_t [1:0]            rx_start;
  logic             [1:0]            rx_msg_valid;
  rft_rx_msg_t      [1:0]            rx_msg;
  logic             [1:0]            rx_end_valid;
  rft_frame_end_t   [1:0]            rx_end;
  logic             [1:0][TAG_W-1:0] next_tag;

  always_comb begin
    for (int unsigned line = 0; line < 2; line++) begin
      next_tag[line] = (tag_q[line] == '1) ? TAG_W'(1) : tag_q[line] + 1'b1;
      rx_start_valid[line] = start_want[line] && !open_q[line] && since_start_q[line] == '0;
      rx_start[line] = '{channel: '0, tag: RFT_TAG_W'(next_tag[line])};
      rx_msg_valid[line] = msg_want[line] && open_q[line] && spacing_q[line] == '0 &&
          !end_want[line];
      rx_msg[line] = '{msg: msg_body[line], channel: '0, tag: RFT_TAG_W'(tag_q[line])};
      rx_end_valid[line] = end_want[line] && open_q[line];
      rx_end[line] = '{
          channel: '0,
          tag: RFT_TAG_W'(tag_q[line]),
          good: end_good[line],
          cause: end_good[line] ? RFT_END_GOOD : RFT_END_CHECKSUM
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_start_q <= '0;
      open_q        <= '0;
      tag_q         <= '0;
      spacing_q     <= '0;
    end else begin
      for (int unsigned line = 0; line < 2; line++) begin
        if (rx_start_valid[line]) since_start_q[line] <= 4'(FRAME_CYCLES - 1);
        else if (since_start_q[line] != '0) since_start_q[line] <= since_start_q[line] - 1'b1;
        if (rx_start_valid[line]) begin
          open_q[line] <= 1'b1;
          tag_q[line]  <= next_tag[line];
        end else if (rx_end_valid[line]) begin
          open_q[line] <= 1'b0;
        end
        if (rx_msg_valid[line]) spacing_q[line] <= 2'd3;
        else if (spacing_q[line] != '0) spacing_q[line] <= spacing_q[line] - 1'b1;
      end
    end
  end

  // Frame kills
  logic                           kill_valid;
  logic                           kill_full;
  logic                           kill_line;
  logic           [RFT_TAG_W-1:0] kill_tag;
  logic                           oldest_open;
  logic                           oldest_line;
  logic           [RFT_TAG_W-1:0] oldest_tag;
  logic                           reuse_held;
  logic           [          1:0] line_msg_valid;
  logic           [          1:0] line_end_valid;
  rft_frame_end_t [          1:0] line_end;

  for (genvar line = 0; line < 2; line++) begin : g_kill
    rft_frame_kill u_kill (
        .clk(clk),
        .rst_n(rst_n),
        .rx_msg_valid(rx_msg_valid[line]),
        .rx_msg_tag(rx_msg[line].tag),
        .rx_start_valid(rx_start_valid[line]),
        .rx_start(rx_start[line]),
        .rx_end_valid(rx_end_valid[line]),
        .rx_end(rx_end[line]),
        .kill_valid(kill_valid && kill_line == 1'(line)),
        .kill_tag(kill_tag),
        .msg_valid(line_msg_valid[line]),
        .end_valid(line_end_valid[line]),
        .frame_end(line_end[line])
    );
  end

  // Arbiter
  logic                                      cls_valid;
  logic                                      cls_ready;
  rft_cls_t                                  cls;
  logic                                      journal_free;
  logic                                      journal_spare;
  logic               [                 1:0] line_hold;
  logic                                      ahead_valid;
  rft_cls_t                                  ahead;
  logic                                      drain_ready;
  logic                                      redo_valid;
  rft_cls_t                                  redo;
  logic                                      retire_valid;
  rft_seq_event_t                            retire;
  logic                                      rewind_valid;
  rft_seq_event_t                            rewind;
  logic                                      rollback_active;
  logic                                      expiry_valid;
  logic               [   RFT_CHANNEL_W-1:0] expiry_channel;
  rft_channel_state_t [RFT_CHANNELS_MAX-1:0] channel_state;
  rft_arb_counts_t                           arb_counts;

  // Snapshot side: only a channel start, when the task enables it, and only while the
  // channel has not started, as rft_recov offers it. A start lets the first frames apply at
  // once, without a good frame to start the channel.
  logic                                      start_valid;
  rft_seq_event_t                            start;

  assign start_valid = SNAPSHOT && snapshot_want && !channel_state[0].started;
  assign start = '{channel: '0, seq: RFT_SEQ_W'(snapshot_seq)};

  rft_arb #(
      .CFG(CFG)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl(ctrl),
      .a_msg_valid(line_msg_valid[RFT_LINE_A]),
      .a_msg(rx_msg[RFT_LINE_A]),
      .a_end_valid(line_end_valid[RFT_LINE_A]),
      .a_end(line_end[RFT_LINE_A]),
      .b_msg_valid(line_msg_valid[RFT_LINE_B]),
      .b_msg(rx_msg[RFT_LINE_B]),
      .b_end_valid(line_end_valid[RFT_LINE_B]),
      .b_end(line_end[RFT_LINE_B]),
      .cls_valid(cls_valid),
      .cls_ready(cls_ready),
      .cls(cls),
      .journal_free(journal_free),
      .journal_spare(journal_spare),
      .line_hold(line_hold),
      .ahead_valid(ahead_valid),
      .ahead(ahead),
      .head_instrument(),
      .queue_instrument(),
      .head_few_spreads('0),
      .head_spread_queued('0),
      .queue_few_spreads('0),
      .queue_spread_queued('0),
      .line_few_spreads('0),
      .line_spread_queued('0),
      .drain_valid(1'b0),
      .drain_ready(drain_ready),
      .drain('0),
      .redo_valid(redo_valid),
      .redo(redo),
      .oldest_open(oldest_open),
      .oldest_line(oldest_line),
      .oldest_tag(oldest_tag),
      .reuse_held(reuse_held),
      .kill_valid(kill_valid),
      .kill_full(kill_full),
      .kill_line(kill_line),
      .kill_tag(kill_tag),
      .retire_valid(retire_valid),
      .retire(retire),
      .rewind_valid(rewind_valid),
      .rewind(rewind),
      .rollback_active(rollback_active),
      .start_valid(start_valid),
      .start(start),
      .floor_raise_valid(1'b0),
      .floor_raise_channel('0),
      .floor_raise_seq('0),
      .expiry_valid(expiry_valid),
      .expiry_channel(expiry_channel),
      .channel_state(channel_state),
      .counts(arb_counts)
  );

  // Book pipeline stand-in: a transfer reaches the journal three cycles later, and an undo
  // keeps the pipeline busy for as long
  logic                     journal_full;
  logic                     journal_hold;
  logic                     take;
  logic                     undo_valid;
  rft_journal_entry_t       undo_entry;
  logic               [2:0] busy_q;
  logic               [2:0] write_q;
  rft_cls_t           [2:0] write_cls_q;
  rft_journal_entry_t       write_entry;
  logic                     pipe_idle;

  assign cls_ready = !journal_full && !journal_hold;
  assign journal_free = !journal_full;
  assign take = cls_valid && cls_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q  <= '0;
      write_q <= '0;
    end else begin
      busy_q  <= {busy_q[1:0], take || undo_valid || (other_op && !rollback_active)};
      write_q <= {write_q[1:0], take};
    end
  end

  always_ff @(posedge clk) write_cls_q <= {write_cls_q[1:0], cls};

  always_comb begin
    write_entry.cls   = write_cls_q[2];
    write_entry.kind  = (write_cls_q[2].cls == RFT_CLS_APPLY) ? apply_kind : RFT_JOURNAL_SHADOW;
    write_entry.saved = saved;
  end

  assign pipe_idle = !take && !undo_valid && busy_q == '0;

  always_comb begin
    assume (apply_kind inside {RFT_JOURNAL_APPLIED, RFT_JOURNAL_BUFFERED, RFT_JOURNAL_FAILED,
                               RFT_JOURNAL_HELD});
  end

  logic                            pool_push_valid;
  rft_cls_t                        pool_push;
  rft_tags_t                       spec_tags;
  logic      [CFG.instruments-1:0] journal_applied;
  logic                            rollback_start;
  logic                            touch_valid;
  rft_cls_t                        touch;

  // Replay into the journal stays idle, since no snapshot arrives
  logic                            unfail_valid;
  logic      [     RFT_INST_W-1:0] unfail_instrument;
  logic                            scan_start;
  logic                            scan_finish;
  logic                            scan_done;
  logic                            convert_valid;
  rft_msg_t                        convert;
  logic      [                1:0] convert_index;
  logic                            undo_converted_valid;
  logic      [     RFT_INST_W-1:0] undo_converted_instrument;

  rft_book_journal #(
      .CFG(CFG)
  ) u_journal (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_valid(take),
      .alloc_apply(cls.cls == RFT_CLS_APPLY),
      .alloc_source(cls.source),
      .alloc_line(cls.line),
      .alloc_tag(cls.tag),
      .full(journal_full),
      .spare(journal_spare),
      .a_start_valid(rx_start_valid[RFT_LINE_A]),
      .a_start(rx_start[RFT_LINE_A]),
      .b_start_valid(rx_start_valid[RFT_LINE_B]),
      .b_start(rx_start[RFT_LINE_B]),
      .line_hold(line_hold),
      .oldest_open(oldest_open),
      .oldest_line(oldest_line),
      .oldest_tag(oldest_tag),
      .reuse_held(reuse_held),
      .write_valid(write_q[2]),
      .write_entry(write_entry),
      .a_end_valid(line_end_valid[RFT_LINE_A]),
      .a_end(line_end[RFT_LINE_A]),
      .b_end_valid(line_end_valid[RFT_LINE_B]),
      .b_end(line_end[RFT_LINE_B]),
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
      .redo_ready(!cls_valid || cls_ready),
      .redo(redo),
      .scan_valid(1'b0),
      .scan_instrument('0),
      .scan_channel('0),
      .scan_seq('0),
      .scan_pipe_busy(1'b0),
      .scan_stopped(1'b0),
      .scan_start(scan_start),
      .scan_finish(scan_finish),
      .scan_done(scan_done),
      .convert_valid(convert_valid),
      .convert_ready(1'b0),
      .convert(convert),
      .convert_index(convert_index),
      .converted_valid(1'b0),
      .converted_index('0),
      .converted_applied(1'b0),
      .converted_instrument('0),
      .converted_saved('0),
      .undo_converted_valid(undo_converted_valid),
      .undo_converted_instrument(undo_converted_instrument),
      .pool_closing(1'b0)
  );

  rft_arb_chain_check #(
      .CHANNELS(CFG.channels),
      .SEQ_W(CFG.seq_width)
  ) u_check (
      .clk(clk),
      .rst_n(rst_n),
      .cls_valid(cls_valid),
      .cls_ready(cls_ready),
      .cls(cls),
      .rewind_valid(rewind_valid),
      .rewind(rewind),
      .start_valid(start_valid),
      .start(start),
      .expiry_valid(expiry_valid),
      .expiry_channel(expiry_channel),
      .channel_state(channel_state)
  );

  rft_spec_tag_check #(
      .CFG(CFG)
  ) u_spec_tag_check (
      .clk(clk),
      .rst_n(rst_n),
      .a_start_valid(rx_start_valid[RFT_LINE_A]),
      .a_start(rx_start[RFT_LINE_A]),
      .b_start_valid(rx_start_valid[RFT_LINE_B]),
      .b_start(rx_start[RFT_LINE_B]),
      .a_end_valid(line_end_valid[RFT_LINE_A]),
      .a_end(line_end[RFT_LINE_A]),
      .b_end_valid(line_end_valid[RFT_LINE_B]),
      .b_end(line_end[RFT_LINE_B]),
      .alloc_valid(take),
      .alloc_apply(cls.cls == RFT_CLS_APPLY),
      .alloc_source(cls.source),
      .alloc_line(cls.line),
      .alloc_tag(cls.tag),
      .redo_valid(redo_valid),
      .redo_ready(!cls_valid || cls_ready),
      .redo(redo),
      .spec_tags(spec_tags)
  );

  // Reach: an apply taken again after a rollback rewound the channel
`ifdef FORMAL
  logic rewound_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rewound_q <= 1'b0;
    else if (rewind_valid) rewound_q <= 1'b1;
  end

  always_comb begin
    if (rst_n) apply_after_rewind : cover (rewound_q && take && cls.cls == RFT_CLS_APPLY);
  end
`endif

endmodule
