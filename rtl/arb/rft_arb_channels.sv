// Sequencing state of every channel: E, C, F and R, the gap timers and
// expiry. It takes each classification of rft_arb together with the retire,
// rewind, start and floor events. It also follows the lowest and highest
// sequence of each line's open frame, so that the first good frame can start
// its channel and an expiry can restart a channel past the gap.
module rft_arb_channels
  import rft_pkg::*;
#(
    parameter rft_cfg_t CFG = RFT_CFG_CALENDAR,
    localparam int unsigned SEQ_W = CFG.seq_width,
    localparam int unsigned CHANNELS = CFG.channels
) (
    input logic        clk,
    input logic        rst_n,
    input logic [31:0] gap_timeout,

    input logic           [1:0] line_valid,
    input rft_rx_msg_t    [1:0] line_msg,
    input logic           [1:0] end_valid,
    input rft_frame_end_t [1:0] frame_end,

    input logic                     take,
    input logic [RFT_CHANNEL_W-1:0] pick_channel,
    input logic [        SEQ_W-1:0] pick_seq,
    input logic                     is_apply,
    input logic                     is_ahead,

    input logic                               retire_valid,
    input rft_seq_event_t                     retire,
    input logic                               rewind_valid,
    input rft_seq_event_t                     rewind,
    input logic                               start_valid,
    input rft_seq_event_t                     start,
    input logic                               floor_raise_valid,
    input logic           [RFT_CHANNEL_W-1:0] floor_raise_channel,
    // Smaller builds use the low bits of the sequence
    /* verilator lint_off UNUSEDSIGNAL */
    input logic           [    RFT_SEQ_W-1:0] floor_raise_seq,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic [CHANNELS-1:0][SEQ_W-1:0] expected,
    output logic [CHANNELS-1:0][SEQ_W-1:0] commit,
    output logic [CHANNELS-1:0]            started,
    output logic [CHANNELS-1:0]            expected_stepped,
    output logic [CHANNELS-1:0]            commit_retired,
    output logic [CHANNELS-1:0]            disturbed,

    output logic                                      expiry_now,
    output logic                                      gap_start,
    output logic                                      expiry_valid,
    output logic               [   RFT_CHANNEL_W-1:0] expiry_channel,
    output rft_channel_state_t [RFT_CHANNELS_MAX-1:0] channel_state
);

  typedef logic [SEQ_W-1:0] seq_t;
  localparam seq_t DRAG_DISTANCE = seq_t'(1) << (SEQ_W - 2);

  function automatic logic seq_lt(input seq_t a, input seq_t b);
    return rft_seq_lt(RFT_SEQ_W'(a), RFT_SEQ_W'(b), SEQ_W);
  endfunction

  // Plus one as an explicit carry. Synthesis turns "select ? x + 1 : x" into
  // x + select, which puts the whole carry chain behind a late select, so the
  // increments below are formed from their register alone and then selected.
  function automatic logic [31:0] plus_one(input logic [31:0] value);
    logic [31:0] carry;
    carry[0] = 1'b1;
    for (int i = 1; i < 32; i++) carry[i] = carry[i-1] && value[i-1];
    return value ^ carry;
  endfunction

  seq_t           [CHANNELS-1:0]                    floor;
  seq_t           [CHANNELS-1:0]                    rewind_floor;

  // Highest sequence of a good frame
  // Frame ends are delayed one cycle so that every message of the frame has
  // been folded into the line's running maximum first.
  logic           [         1:0]                    line_end_valid;
  rft_frame_end_t [         1:0]                    line_end;
  logic           [         1:0]                    frame_open;
  logic           [         1:0][    RFT_TAG_W-1:0] frame_tag;
  logic           [         1:0][RFT_CHANNEL_W-1:0] frame_channel;
  seq_t           [         1:0]                    frame_max;
  seq_t           [         1:0]                    frame_min;
  logic           [CHANNELS-1:0]                    good_seen;
  seq_t           [CHANNELS-1:0]                    good_max;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_end_valid <= '0;
      line_end <= '0;
    end else begin
      line_end_valid <= end_valid;
      line_end <= frame_end;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_open <= '0;
      frame_tag <= '0;
      frame_channel <= '0;
      frame_max <= '0;
      frame_min <= '0;
    end else begin
      for (int unsigned line = 0; line < 2; line++) begin
        if (line_end_valid[line] && line_end[line].tag == frame_tag[line]) begin
          frame_open[line] <= 1'b0;
        end
        if (line_valid[line]) begin
          if (!frame_open[line] || line_msg[line].tag != frame_tag[line]) begin
            frame_open[line] <= 1'b1;
            frame_tag[line] <= line_msg[line].tag;
            frame_channel[line] <= line_msg[line].channel;
            frame_max[line] <= line_msg[line].msg.seq[SEQ_W-1:0];
            frame_min[line] <= line_msg[line].msg.seq[SEQ_W-1:0];
          end else begin
            if (seq_lt(frame_max[line], line_msg[line].msg.seq[SEQ_W-1:0])) begin
              frame_max[line] <= line_msg[line].msg.seq[SEQ_W-1:0];
            end
            if (seq_lt(line_msg[line].msg.seq[SEQ_W-1:0], frame_min[line])) begin
              frame_min[line] <= line_msg[line].msg.seq[SEQ_W-1:0];
            end
          end
        end
      end
    end
  end

  logic [CHANNELS-1:0]      good_seen_next;
  seq_t [CHANNELS-1:0]      good_max_next;
  logic [CHANNELS-1:0]      first_good;
  seq_t [CHANNELS-1:0]      first_seq;
  logic [CHANNELS-1:0]      start_here;
  logic [CHANNELS-1:0]      snapshot_start;

  // A channel starts from the lowest sequence of its first frame that ends
  // good. Its messages were classified ahead, and the reorder window brings
  // them back in order from that sequence. Both lines are compared at once.
  logic [CHANNELS-1:0][1:0] good_end;
  logic                     min_b_first;
  logic                     max_b_higher;

  assign min_b_first  = seq_lt(frame_min[1], frame_min[0]);
  assign max_b_higher = seq_lt(frame_max[0], frame_max[1]);

  always_comb begin
    for (int unsigned c = 0; c < CHANNELS; c++) begin
      for (int unsigned line = 0; line < 2; line++) begin
        good_end[c][line] = line_end_valid[line] && line_end[line].good && frame_open[line] &&
            line_end[line].tag == frame_tag[line] && frame_channel[line] == RFT_CHANNEL_W'(c);
      end
    end
  end

  // Exactly one start per channel. A snapshot start is dropped on a channel
  // that its first good frame started a cycle earlier, and rft_recov sees the
  // same started bit in that cycle and decides the snapshot again. A first
  // good frame that ends in the cycle of a snapshot start leaves it alone.
  always_comb begin
    for (int unsigned c = 0; c < CHANNELS; c++) begin
      start_here[c] = start_valid && start.channel == RFT_CHANNEL_W'(c);
      snapshot_start[c] = start_here[c] && !started[c];
      first_good[c] = !started[c] && (good_end[c] != '0) && !start_here[c];
      first_seq[c] = (good_end[c][1] && (!good_end[c][0] || min_b_first)) ? frame_min[1] :
          frame_min[0];
    end
  end

  // Line A's frame is folded in first, then line B's, as one step
  always_comb begin
    for (int unsigned c = 0; c < CHANNELS; c++) begin
      logic [1:0] above;
      logic       a_raises;
      for (int unsigned line = 0; line < 2; line++) begin
        above[line] = seq_lt(good_max[c], frame_max[line]);
      end
      a_raises = good_end[c][0] && (!good_seen[c] || above[0]);
      good_max_next[c] = good_max[c];
      if (good_end[c][0] && good_end[c][1]) begin
        if (a_raises) good_max_next[c] = max_b_higher ? frame_max[1] : frame_max[0];
        else if (above[1]) good_max_next[c] = frame_max[1];
      end else if (a_raises) begin
        good_max_next[c] = frame_max[0];
      end else if (good_end[c][1] && (!good_seen[c] || above[1])) begin
        good_max_next[c] = frame_max[1];
      end
      good_seen_next[c] = good_seen[c] || (good_end[c] != '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      good_seen <= '0;
      good_max  <= '0;
    end else begin
      good_seen <= good_seen_next;
      good_max  <= good_max_next;
    end
  end

  // Gap timers
  logic [CHANNELS-1:0]       gap_running;
  logic [CHANNELS-1:0]       ahead_pending;
  seq_t [CHANNELS-1:0]       ahead_max;
  logic [CHANNELS-1:0][31:0] gap_timer;
  logic [CHANNELS-1:0]       timer_due;
  logic [CHANNELS-1:0]       channel_busy;
  logic [CHANNELS-1:0]       expire;
  logic [CHANNELS-1:0]       expire_useful;

  // The timeout register is taken a cycle late, so the compare starts from a flop
  logic [        31:0]       timeout;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) timeout <= '1;
    else timeout <= gap_timeout;
  end

  // An expiry waits a cycle when any other update meets its channel, so the
  // expiry only ever works from registered state.
  always_comb begin
    expire = '0;
    for (int unsigned c = 0; c < CHANNELS; c++) begin
      channel_busy[c] = (take && pick_channel == RFT_CHANNEL_W'(c)) ||
          snapshot_start[c] ||
          (retire_valid && retire.channel == RFT_CHANNEL_W'(c)) ||
          (rewind_valid && rewind.channel == RFT_CHANNEL_W'(c)) ||
          (floor_raise_valid && floor_raise_channel == RFT_CHANNEL_W'(c));
      timer_due[c] = gap_running[c] && (gap_timer[c] >= timeout);
      expire_useful[c] = good_seen[c] && !seq_lt(good_max[c], expected[c]);
    end
    for (int unsigned c = 0; c < CHANNELS; c++) begin
      if (timer_due[c] && expire_useful[c] && !channel_busy[c] && expire == '0) expire[c] = 1'b1;
    end
  end

  // Highest ahead sequence
  // An ahead message is folded into ahead_max a cycle after it was taken, so
  // the picked sequence never meets a compare in its own cycle. Until then
  // the fold register stands for the new maximum.
  logic                     fold_valid;
  logic [RFT_CHANNEL_W-1:0] fold_channel;
  seq_t                     fold_seq;
  logic                     fold_replace;
  logic [     CHANNELS-1:0] fold_raises;
  logic [     CHANNELS-1:0] fold_set;
  logic [     CHANNELS-1:0] expected_reaches;

  always_comb begin
    for (int unsigned c = 0; c < CHANNELS; c++) begin
      fold_raises[c] = fold_valid && fold_channel == RFT_CHANNEL_W'(c) &&
          (fold_replace || seq_lt(ahead_max[c], fold_seq));
      expected_reaches[c] = fold_raises[c] ? !seq_lt(expected[c], fold_seq) :
          !seq_lt(expected[c], ahead_max[c]);
    end
  end

  logic [CHANNELS-1:0]       picked;
  logic [CHANNELS-1:0]       gap_running_next;
  logic [CHANNELS-1:0]       ahead_pending_next;
  seq_t [CHANNELS-1:0]       ahead_max_next;
  logic [CHANNELS-1:0][31:0] gap_timer_next;

  // An apply carries s = E, so E stands for the picked sequence
  always_comb begin
    for (int unsigned c = 0; c < CHANNELS; c++) begin
      picked[c] = take && pick_channel == RFT_CHANNEL_W'(c);
      gap_running_next[c] = gap_running[c];
      ahead_pending_next[c] = ahead_pending[c];
      ahead_max_next[c] = fold_raises[c] ? fold_seq : ahead_max[c];
      gap_timer_next[c] = gap_timer[c];
      fold_set[c] = 1'b0;
      if (expire[c]) begin
        gap_running_next[c] = 1'b0;
        ahead_pending_next[c] = 1'b0;
        gap_timer_next[c] = '0;
      end else if (timer_due[c] && !expire_useful[c]) begin
        gap_timer_next[c] = '0;
      end else if (picked[c] && is_ahead && started[c]) begin
        ahead_pending_next[c] = 1'b1;
        fold_set[c] = 1'b1;
        gap_running_next[c] = 1'b1;
        gap_timer_next[c] = gap_running[c] ? plus_one(gap_timer[c]) : '0;
      end else if (picked[c] && is_apply) begin
        gap_timer_next[c] = '0;
        if (!ahead_pending[c] || expected_reaches[c]) begin
          ahead_pending_next[c] = 1'b0;
          gap_running_next[c]   = 1'b0;
        end
      end else if (gap_running[c] && !timer_due[c]) begin
        gap_timer_next[c] = plus_one(gap_timer[c]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_running <= '0;
      ahead_pending <= '0;
      ahead_max <= '0;
      gap_timer <= '0;
      fold_valid <= 1'b0;
      fold_channel <= '0;
      fold_seq <= '0;
      fold_replace <= 1'b0;
    end else begin
      gap_running <= gap_running_next;
      ahead_pending <= ahead_pending_next;
      ahead_max <= ahead_max_next;
      gap_timer <= gap_timer_next;
      fold_valid <= fold_set != '0;
      fold_channel <= pick_channel;
      fold_seq <= pick_seq;
      fold_replace <= 1'b1;
      for (int unsigned c = 0; c < CHANNELS; c++) begin
        if (pick_channel == RFT_CHANNEL_W'(c)) fold_replace <= !ahead_pending[c];
      end
    end
  end

  always_comb begin
    gap_start = 1'b0;
    for (int unsigned c = 0; c < CHANNELS; c++) begin
      if (take && is_ahead && pick_channel == RFT_CHANNEL_W'(c) && started[c] && !gap_running[c]) begin
        gap_start = 1'b1;
      end
    end
  end

  // Retirement, C < retire.seq + 1 taken from one difference
  logic [CHANNELS-1:0] retire_moves;

  always_comb begin
    for (int unsigned c = 0; c < CHANNELS; c++) begin
      seq_t ahead_of_commit;
      ahead_of_commit = retire.seq[SEQ_W-1:0] - commit[c];
      retire_moves[c] = retire_valid && retire.channel == RFT_CHANNEL_W'(c) &&
          !ahead_of_commit[SEQ_W-1] && (ahead_of_commit != {1'b0, {(SEQ_W - 1) {1'b1}}});
    end
  end

  // Sequence state updates
  seq_t [CHANNELS-1:0] expected_next;
  seq_t [CHANNELS-1:0] commit_next;
  seq_t [CHANNELS-1:0] floor_next;
  seq_t [CHANNELS-1:0] rewind_floor_next;
  logic [CHANNELS-1:0] started_next;

  always_comb begin
    for (int unsigned c = 0; c < CHANNELS; c++) begin
      seq_t e_next;
      seq_t c_next;
      seq_t f_next;
      seq_t r_next;
      logic s_next;
      seq_t drag_limit;
      logic floors_written;
      e_next = expected[c];
      c_next = commit[c];
      f_next = floor[c];
      r_next = rewind_floor[c];
      s_next = started[c];
      drag_limit = commit[c] - DRAG_DISTANCE;
      floors_written = first_good[c] || snapshot_start[c] ||
            (floor_raise_valid && floor_raise_channel == RFT_CHANNEL_W'(c)) || expire[c];

      // Apply, or the first frame that ended good
      if (take && pick_channel == RFT_CHANNEL_W'(c) && is_apply)
        e_next = seq_t'(plus_one(32'(expected[c])));
      if (first_good[c]) begin
        s_next = 1'b1;
        c_next = first_seq[c];
        e_next = first_seq[c];
        f_next = first_seq[c] - 1'b1;
        r_next = first_seq[c] - 1'b1;
      end

      // Snapshot start
      if (snapshot_start[c]) begin
        s_next = 1'b1;
        c_next = start.seq[SEQ_W-1:0] + 1'b1;
        e_next = start.seq[SEQ_W-1:0] + 1'b1;
        f_next = start.seq[SEQ_W-1:0];
        r_next = start.seq[SEQ_W-1:0];
      end

      // Retirement moves C forward only
      if (retire_moves[c]) c_next = retire.seq[SEQ_W-1:0] + 1'b1;

      // Rollback, never below R + 1
      if (rewind_valid && rewind.channel == RFT_CHANNEL_W'(c)) begin
        e_next = seq_lt(rewind.seq[SEQ_W-1:0], rewind_floor[c] + 1'b1) ? rewind_floor[c] + 1'b1 :
            rewind.seq[SEQ_W-1:0];
      end

      // Stale instrument or a dropped pool entry, never past C - 1
      if (floor_raise_valid && floor_raise_channel == RFT_CHANNEL_W'(c)) begin
        if (seq_lt(commit[c] - 1'b1, floor_raise_seq[SEQ_W-1:0])) begin
          if (seq_lt(floor[c], commit[c] - 1'b1)) f_next = commit[c] - 1'b1;
        end else if (seq_lt(floor[c], floor_raise_seq[SEQ_W-1:0])) begin
          f_next = floor_raise_seq[SEQ_W-1:0];
        end
      end

      // Gap expiry
      // C follows F up to the highest good sequence, so F and R never pass C.
      // E is never moved back, because it may already be past that sequence
      // on a frame that has not ended yet.
      if (expire[c] && good_seen[c]) begin
        if (seq_lt(floor[c], good_max[c])) f_next = good_max[c];
        if (seq_lt(rewind_floor[c], good_max[c])) r_next = good_max[c];
        if (seq_lt(commit[c], good_max[c])) c_next = good_max[c];
        if (seq_lt(expected[c], good_max[c] + 1'b1)) e_next = good_max[c] + 1'b1;
      end

      // Drag F and R behind C
      // This works from the registered C, so it can lag a retirement by a
      // cycle, and it gives way to every other write of F and R.
      if (started[c] && !floors_written) begin
        if (seq_lt(floor[c], drag_limit)) f_next = drag_limit;
        if (seq_lt(rewind_floor[c], drag_limit)) r_next = drag_limit;
      end

      expected_next[c] = e_next;
      commit_next[c] = c_next;
      floor_next[c] = f_next;
      rewind_floor_next[c] = r_next;
      started_next[c] = s_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected <= '0;
      commit <= '0;
      floor <= '0;
      rewind_floor <= '0;
      started <= '0;
    end else begin
      expected <= expected_next;
      commit <= commit_next;
      floor <= floor_next;
      rewind_floor <= rewind_floor_next;
      started <= started_next;
    end
  end

  // What the line heads must know of this cycle's updates: E moved on by an
  // apply, C moved by a retirement, or any other change of E, C or started
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_stepped <= '0;
      commit_retired <= '0;
      disturbed <= '0;
    end else begin
      for (int unsigned c = 0; c < CHANNELS; c++) begin
        expected_stepped[c] <= picked[c] && is_apply;
        commit_retired[c] <= retire_moves[c];
        disturbed[c] <= first_good[c] || expire[c] || snapshot_start[c] ||
            (rewind_valid && rewind.channel == RFT_CHANNEL_W'(c));
      end
    end
  end

  // Expiry pulse
  assign expiry_now = expire != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expiry_valid   <= 1'b0;
      expiry_channel <= '0;
    end else begin
      expiry_valid   <= expiry_now;
      expiry_channel <= '0;
      for (int unsigned c = 0; c < CHANNELS; c++) begin
        if (expire[c]) expiry_channel <= RFT_CHANNEL_W'(c);
      end
    end
  end

  // Channel state out
  always_comb begin
    channel_state = '0;
    for (int unsigned c = 0; c < CHANNELS; c++) begin
      channel_state[c].expected = RFT_SEQ_W'(expected[c]);
      channel_state[c].commit = RFT_SEQ_W'(commit[c]);
      channel_state[c].floor = RFT_SEQ_W'(floor[c]);
      channel_state[c].rewind_floor = RFT_SEQ_W'(rewind_floor[c]);
      channel_state[c].started = started[c];
      channel_state[c].gap_running = gap_running[c];
    end
  end

  // Sequencing invariants
`ifndef SYNTHESIS
  for (genvar c = 0; c < CHANNELS; c++) begin : g_channel_checks
    property commit_not_past_expected;
      @(posedge clk) disable iff (!rst_n) started[c] |-> !seq_lt(
          expected[c], commit[c]
      );
    endproperty
    property floors_not_past_commit;
      @(posedge clk) disable iff (!rst_n) started[c] |-> !seq_lt(
          commit[c], floor[c]
      ) && !seq_lt(
          commit[c], rewind_floor[c]
      );
    endproperty
    property commit_forward;
      @(posedge clk) disable iff (!rst_n) started[c] |=> !seq_lt(
          commit[c], $past(commit[c])
      );
    endproperty
    property start_unstarted;
      @(posedge clk) disable iff (!rst_n) snapshot_start[c] |-> !started[c] && !first_good[c];
    endproperty
    property start_once;
      @(posedge clk) disable iff (!rst_n) started[c] |-> !first_good[c] && !snapshot_start[c];
    endproperty
    property started_kept;
      @(posedge clk) disable iff (!rst_n) started[c] |=> started[c];
    endproperty
    assert property (commit_not_past_expected);
    assert property (start_unstarted);
    assert property (start_once);
    assert property (started_kept);
    assert property (floors_not_past_commit);
    assert property (commit_forward);
  end
`endif

endmodule
