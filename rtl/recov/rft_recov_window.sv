// Staging of ahead messages and the per-channel reorder windows. An ahead
// message waits in its line's staging FIFO until its frame ends good, then
// goes to the window slot given by its sequence. One that E has reached by
// then is dropped as a duplicate when it is below C, and otherwise goes back
// to rft_arb to be classified again. When a channel's E reaches a filled
// slot, the drain engine reads the window in order at one entry per cycle and
// hands the entries to rft_arb through a small FIFO.
module rft_recov_window
  import rft_pkg::*;
#(
    parameter rft_cfg_t CFG = RFT_CFG_CALENDAR
) (
    input logic clk,
    input logic rst_n,

    input logic     ahead_valid,
    input rft_cls_t ahead,

    input logic           a_end_valid,
    input rft_frame_end_t a_end,
    input logic           b_end_valid,
    input rft_frame_end_t b_end,

    input rft_channel_state_t [RFT_CHANNELS_MAX-1:0] channel_state,
    input logic                                      expiry_valid,
    input logic               [   RFT_CHANNEL_W-1:0] expiry_channel,
    input logic                                      rollback_active,

    output logic                            drain_valid,
    input  logic                            drain_ready,
    output rft_cls_t                        drain,
    output logic     [RFT_CHANNELS_MAX-1:0] drain_next,
    output logic                            drain_pending,

    output logic window_drop,
    output logic window_duplicate
);

  localparam int unsigned SEQ_W = CFG.seq_width;
  localparam int unsigned CHANNELS = CFG.channels;
  localparam int unsigned CHANNEL_INDEX_W = rft_clog2(CHANNELS);
  localparam int unsigned DEPTH = CFG.window_depth;
  localparam int unsigned SLOT_W = $clog2(DEPTH);
  localparam int unsigned RAM_DEPTH = (2 ** CHANNEL_INDEX_W) * DEPTH;
  localparam int unsigned TAG_W = CFG.tag_width;
  localparam int unsigned TAGS = 2 ** TAG_W;
  localparam int unsigned DRAIN_DEPTH = 4;
  localparam int unsigned COUNT_W = $clog2(DRAIN_DEPTH + 1);

  // Entries of the drain FIFO that hold the line heads
  typedef struct packed {
    rft_cls_t entry;
    logic     hold;
  } drain_item_t;

  // A slot keeps the lap of its sequence beside its full flag. E - C never
  // exceeds the journal depth, so with this many lap bits a slot that the
  // flags take for E holds E itself or an entry below C.
  localparam int unsigned LAP_W = $clog2(CFG.journal_depth / DEPTH + 2);

  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [CHANNEL_INDEX_W-1:0] channel_index_t;
  typedef logic [LAP_W-1:0] lap_t;
  typedef logic [SLOT_W+LAP_W-1:0] place_t;

  function automatic logic seq_lt(input seq_t a, input seq_t b);
    return rft_seq_lt(RFT_SEQ_W'(a), RFT_SEQ_W'(b), SEQ_W);
  endfunction

  function automatic logic [TAG_W-1:0] next_tag(input logic [TAG_W-1:0] tag);
    return (tag == TAG_W'(TAGS - 1)) ? TAG_W'(1) : tag + 1'b1;
  endfunction

  // Frame verdicts per line
  // Tags are handed out in order and every tagged frame ends once, so the
  // open frame of a line is the one after the last that ended.
  logic           [1:0]            end_valid;
  rft_frame_end_t [1:0]            frame_end;
  logic           [1:0][TAG_W-1:0] last_end;
  logic           [1:0][ TAGS-1:0] ended_good;

  assign end_valid = {b_end_valid, a_end_valid};
  assign frame_end = {b_end, a_end};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_end   <= '0;
      ended_good <= '0;
    end else begin
      for (int unsigned line = 0; line < 2; line++) begin
        if (end_valid[line]) begin
          last_end[line] <= frame_end[line].tag[TAG_W-1:0];
          ended_good[line][frame_end[line].tag[TAG_W-1:0]] <= frame_end[line].good;
        end
      end
    end
  end

  // Staging
  // A line message, or a redone one of the line's open frame, waits in its
  // line's FIFO for the frame's verdict. A line message whose frame has
  // already ended good is pushed and committed at once, even beside a bad
  // end of the line's next frame. That frame has staged nothing yet, because
  // rft_arb classifies a line's messages in arrival order.
  logic     [1:0] stage_push;
  logic     [1:0] stage_commit;
  logic     [1:0] stage_discard;
  logic     [1:0] stage_full;
  logic     [1:0] stage_valid;
  logic     [1:0] stage_ready;
  rft_cls_t [1:0] stage_out;
  logic           ahead_open;
  logic           ahead_good;
  logic           ahead_staged;
  logic           ahead_settled;
  logic           stage_overflow;

  // A drained entry's frame ended good long ago, so its tag can be the
  // line's open tag again after a wrap. A redone line message keeps its
  // tag in the journal, which a line never hands out again meanwhile.
  assign ahead_open = ahead.source != RFT_SRC_DRAIN &&
      ahead.tag[TAG_W-1:0] == next_tag(last_end[ahead.line]);
  assign ahead_good = ended_good[ahead.line][ahead.tag[TAG_W-1:0]];
  assign ahead_staged = ahead_open || (ahead.source == RFT_SRC_LINE && ahead_good);
  assign ahead_settled = ahead_valid && ahead.source != RFT_SRC_LINE && !ahead_open;

  always_comb begin
    for (int unsigned line = 0; line < 2; line++) begin
      logic mine;
      mine = ahead_valid && ahead.line == line[0];
      stage_discard[line] = end_valid[line] && !frame_end[line].good;
      stage_push[line] = mine && ahead_staged && !stage_full[line] &&
          !(stage_discard[line] && ahead_open);
      stage_commit[line] = (end_valid[line] && frame_end[line].good) ||
          (stage_push[line] && !ahead_open);
    end
    stage_overflow = ahead_valid && ahead_staged && stage_full[ahead.line];
  end

  for (genvar line = 0; line < 2; line++) begin : g_stage
    rft_recov_frame_fifo #(
        .data_t(rft_cls_t),
        .DEPTH (CFG.staging_depth)
    ) u_stage (
        .clk(clk),
        .rst_n(rst_n),
        .push(stage_push[line]),
        .push_data(ahead),
        .full(stage_full[line]),
        .commit(stage_commit[line]),
        .discard(stage_discard[line]),
        .flush(1'b0),
        .out_valid(stage_valid[line]),
        .out_ready(stage_ready[line]),
        .out_data(stage_out[line])
    );
  end

  // Redone and drained entries of ended frames
  // These wait a cycle in their own register and take the insert ahead of
  // the FIFOs. rft_arb sends at most one ahead entry per cycle, so the
  // register is always free again when the next one comes.
  logic     settled_valid;
  rft_cls_t settled_entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) settled_valid <= 1'b0;
    else settled_valid <= ahead_settled;
  end

  always_ff @(posedge clk) begin
    if (ahead_settled) settled_entry <= ahead;
  end

  // Window insertion, one entry per cycle, staged lines taken in turn
  // A staged entry waits while its channel has not started, because the
  // start from the first good frame reaches channel_state a cycle after the
  // commit. It is compared with E again at the insert, so it also waits out
  // a rollback, to meet the E that the redo leaves, and while an earlier one
  // is still in the reclassify register. A line message can reach the
  // classifier a cycle or two after its frame's good end, but it belongs to
  // the frame as much as the ones before it.
  logic       direct_valid;
  logic [1:0] stage_go;

  for (genvar line = 0; line < 2; line++) begin : g_go
    assign stage_go[line] = stage_valid[line] && !settled_valid &&
        channel_state[stage_out[line].channel].started && !rollback_active && !direct_valid;
  end

  logic           turn_b;
  logic           insert;
  logic           insert_recheck;
  rft_cls_t       insert_entry;
  channel_index_t insert_channel;
  seq_t           insert_seq;
  logic           insert_write;
  logic           insert_far;
  logic           insert_passed;
  logic           insert_direct;
  logic           insert_final;
  logic           insert_duplicate;

  always_comb begin
    stage_ready = '0;
    if (stage_go[1] && (turn_b || !stage_go[0])) stage_ready[1] = 1'b1;
    else if (stage_go[0]) stage_ready[0] = 1'b1;
  end

  assign insert = settled_valid || stage_ready != '0;
  assign insert_recheck = !settled_valid;
  assign insert_entry = settled_valid ? settled_entry :
      (stage_ready[1] ? stage_out[1] : stage_out[0]);
  assign insert_channel = channel_index_t'(insert_entry.channel);
  assign insert_seq = insert_entry.msg.seq[SEQ_W-1:0];

  // Compares of the three candidates
  // Each candidate is compared with E and C of its own channel, side by side,
  // and the pick, which waits for started and rollback_active, only selects
  // the results. That keeps the pick and the sequence compares in parallel
  // behind channel_state. The window range (0 <= s - E < DEPTH) is taken from
  // equalities of the upper bits, with the decrement on the side of s.
  localparam int unsigned CANDIDATES = 3;
  localparam int unsigned SETTLED = 2;
  localparam int unsigned HIGH_W = SEQ_W - SLOT_W;

  rft_cls_t [CANDIDATES-1:0] candidate;
  logic     [CANDIDATES-1:0] pick;
  logic     [CANDIDATES-1:0] candidate_passed;
  logic     [CANDIDATES-1:0] candidate_far;
  logic     [CANDIDATES-1:0] candidate_final;
  logic     [CANDIDATES-1:0] candidate_expiring;
  logic     [CANDIDATES-1:0] candidate_direct;
  logic     [CANDIDATES-1:0] candidate_write;

  assign candidate = {settled_entry, stage_out[1], stage_out[0]};
  assign pick = {settled_valid, stage_ready};

  always_comb begin
    for (int unsigned k = 0; k < CANDIDATES; k++) begin
      seq_t              seq;
      seq_t              expected;
      seq_t              commit;
      logic [HIGH_W-1:0] seq_high_less;
      logic              same;
      logic              in_window;
      seq = candidate[k].msg.seq[SEQ_W-1:0];
      expected = channel_state[candidate[k].channel].expected[SEQ_W-1:0];
      commit = channel_state[candidate[k].channel].commit[SEQ_W-1:0];
      seq_high_less = seq[SEQ_W-1:SLOT_W] - 1'b1;
      same = seq == expected;
      in_window = (seq[SEQ_W-1:SLOT_W] == expected[SEQ_W-1:SLOT_W] &&
          seq[SLOT_W-1:0] >= expected[SLOT_W-1:0]) || (seq_high_less == expected[SEQ_W-1:SLOT_W] &&
          seq[SLOT_W-1:0] < expected[SLOT_W-1:0]);
      candidate_passed[k] = seq_lt(seq, expected);
      candidate_far[k] = !candidate_passed[k] && !in_window;
      candidate_final[k] = seq_lt(seq, commit);
      candidate_expiring[k] = expiry_valid && expiry_channel == candidate[k].channel;

      // A staged entry that E has reached goes back to the classifier, because
      // the copy that moved E can still be rolled back. A redone or drained
      // entry of a frame that had ended good was ahead of E when it was
      // classified, so it is written to its slot even when E has passed it
      // since. A rollback that rewinds E to it then drains it.
      if (k == SETTLED) begin
        candidate_direct[k] = 1'b0;
        candidate_write[k]  = !candidate_far[k] && !candidate_expiring[k];
      end else begin
        candidate_direct[k] = (candidate_passed[k] || same) && !candidate_expiring[k];
        candidate_write[k]  = in_window && !same && !candidate_expiring[k];
      end
    end
  end

  assign insert_passed = (pick & candidate_passed) != '0;
  assign insert_far = (pick & candidate_far) != '0;
  assign insert_final = (pick & candidate_final) != '0;
  assign insert_direct = (pick & candidate_direct) != '0;
  assign insert_write = (pick & candidate_write) != '0;

  // C never moves back on a started channel, so an entry below C is a
  // duplicate wherever it is classified. It is counted and dropped here, and
  // the C compare only feeds flops, to keep it off the window write path.
  assign insert_duplicate = insert_direct && insert_final;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) turn_b <= 1'b0;
    else if (stage_ready != '0) turn_b <= !stage_ready[1];
  end

  // Slot flags and drain engine
  logic           [(2**CHANNEL_INDEX_W)-1:0][DEPTH-1:0] slot_full;
  lap_t           [(2**CHANNEL_INDEX_W)-1:0][DEPTH-1:0] slot_lap;
  logic                                                 drain_active;
  channel_index_t                                       drain_channel;
  seq_t                                                 drain_seq;
  logic                                                 drain_slot_full;
  logic                                                 drain_issue;
  logic                                                 drain_stop;
  logic                                                 drain_begin;
  channel_index_t                                       begin_channel;
  logic                                                 inflight;
  channel_index_t                                       inflight_channel;
  seq_t                                                 inflight_seq;
  logic           [             COUNT_W-1:0]            drain_count;
  logic                                                 drain_room;
  logic                                                 drain_expired;
  rft_cls_t                                             read_entry;
  logic           [    $bits(rft_cls_t)-1:0]            read_data;
  logic                                                 read_match;

  function automatic logic slot_holds(input channel_index_t channel, input place_t seq);
    logic [SLOT_W-1:0] slot;
    slot = seq[SLOT_W-1:0];
    return slot_full[channel][slot] && slot_lap[channel][slot] == seq[SLOT_W+:LAP_W];
  endfunction

  assign drain_slot_full = slot_holds(drain_channel, drain_seq[SLOT_W+LAP_W-1:0]);
  assign drain_room = (COUNT_W'(drain_count) + COUNT_W'(inflight)) < COUNT_W'(DRAIN_DEPTH - 1);
  assign drain_expired = expiry_valid && channel_index_t'(expiry_channel) == drain_channel;
  assign drain_issue = drain_active && drain_slot_full && drain_room && !rollback_active &&
      !drain_expired && !direct_valid;
  assign drain_stop = drain_active && !drain_issue &&
      (!drain_slot_full || rollback_active || drain_expired);

  // A channel is ready to drain when its window holds E, and it is next when
  // the window holds E + 1, so that an apply of E closes its gap. The next
  // flag leaves out the lap to keep its path from channel_state short. A slot
  // of an older lap costs the lines one cycle's hold at most.
  // drain_next is registered, because the port budget leaves no time for a
  // path from channel_state to an output. It tells rft_arb whether the window
  // held E + 1 in the cycle before, and rft_arb pairs it with the channel of
  // the apply that it took in that cycle.
  logic [CHANNELS-1:0] channel_ready;
  logic [CHANNELS-1:0] channel_next;
  logic                drain_wanted;

  always_comb begin
    for (int unsigned c = 0; c < CHANNELS; c++) begin
      logic [SLOT_W-1:0] after;
      after = channel_state[c].expected[SLOT_W-1:0] + 1'b1;
      channel_ready[c] = channel_state[c].started &&
          slot_holds(channel_index_t'(c), channel_state[c].expected[SLOT_W+LAP_W-1:0]);
      channel_next[c] = channel_state[c].started && slot_full[c][after];
    end
    drain_wanted = channel_ready != '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) drain_next <= '0;
    else drain_next <= RFT_CHANNELS_MAX'(channel_next);
  end

  always_comb begin
    drain_begin   = 1'b0;
    begin_channel = '0;
    if (!drain_active && !rollback_active) begin
      for (int c = CHANNELS - 1; c >= 0; c--) begin
        if (channel_ready[c]) begin
          drain_begin   = 1'b1;
          begin_channel = channel_index_t'(c);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_active <= 1'b0;
      drain_channel <= '0;
      drain_seq <= '0;
      inflight <= 1'b0;
      inflight_channel <= '0;
      inflight_seq <= '0;
    end else begin
      if (drain_begin) begin
        drain_active <= 1'b1;
        drain_channel <= begin_channel;
        drain_seq <= channel_state[begin_channel].expected[SEQ_W-1:0];
      end else if (drain_stop) begin
        drain_active <= 1'b0;
      end else if (drain_issue) begin
        drain_seq <= drain_seq + 1'b1;
      end
      inflight <= drain_issue;
      inflight_channel <= drain_channel;
      inflight_seq <= drain_seq;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_full <= '0;
    end else begin
      if (drain_issue) slot_full[drain_channel][drain_seq[SLOT_W-1:0]] <= 1'b0;
      if (insert_write) slot_full[insert_channel][insert_seq[SLOT_W-1:0]] <= 1'b1;
      if (expiry_valid) slot_full[channel_index_t'(expiry_channel)] <= '0;
    end
  end

  // Laps are read only beside a full flag
  always_ff @(posedge clk) begin
    if (insert_write) begin
      slot_lap[insert_channel][insert_seq[SLOT_W-1:0]] <= insert_seq[SLOT_W+:LAP_W];
    end
  end

  rft_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH($bits(rft_cls_t))
  ) u_window (
      .clk(clk),
      .write_enable(insert_write),
      .write_addr({insert_channel, insert_seq[SLOT_W-1:0]}),
      .write_data(insert_entry),
      .read_enable(drain_issue),
      .read_addr({drain_channel, drain_seq[SLOT_W-1:0]}),
      .read_data(read_data)
  );

  // A slot whose lap bits wrapped holds an entry below C, which is dropped
  always_comb begin
    read_entry = rft_cls_t'(read_data);
    read_entry.source = RFT_SRC_DRAIN;
    read_match = inflight && read_entry.msg.seq[SEQ_W-1:0] == inflight_seq &&
        channel_index_t'(read_entry.channel) == inflight_channel;
  end

  // Reclassified entries
  // An entry that goes back to the classifier waits in a register and enters
  // the drain FIFO in a cycle without a window read, which it holds off. Only
  // an entry at E holds the line heads on its way, because a line copy of E
  // or E + 1 classified before it would take another class. An entry below E
  // keeps its class whatever the lines do meanwhile, so they are left free.
  logic        drain_empty;
  logic        drain_full;
  rft_cls_t    direct;
  logic        direct_hold;
  logic        direct_push;
  drain_item_t drain_in;
  drain_item_t drain_out;
  logic        drain_pop;

  assign direct_push = direct_valid && !inflight && !drain_full;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) direct_valid <= 1'b0;
    else if (insert_direct && !insert_final) direct_valid <= 1'b1;
    else if (direct_push) direct_valid <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (insert_direct) begin
      direct <= insert_entry;
      direct.source <= RFT_SRC_DRAIN;
      direct_hold <= !insert_passed;
    end
  end

  assign drain_in = direct_push ?
      '{entry: direct, hold: direct_hold} :
      '{entry: read_entry, hold: 1'b1};
  assign drain_pop = drain_valid && drain_ready;

  rft_fifo #(
      .data_t(drain_item_t),
      .DEPTH (DRAIN_DEPTH)
  ) u_drain (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .push(read_match || direct_push),
      .push_data(drain_in),
      .full(drain_full),
      .pop(drain_pop),
      .pop_data(drain_out),
      .empty(drain_empty),
      .count(drain_count)
  );

  assign drain_valid = !drain_empty;
  assign drain = drain_out.entry;

  // Held entries in the drain FIFO
  logic [COUNT_W-1:0] held_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) held_count <= '0;
    else begin
      held_count <= held_count + COUNT_W'((read_match || direct_push) && drain_in.hold) -
          COUNT_W'(drain_pop && drain_out.hold);
    end
  end

  // Drain pending
  // Raised a cycle after a window holds its channel's E and kept until the last
  // entry of the drain has gone to rft_arb, which holds its line heads meanwhile.
  // rft_arb covers the cycle after a gap-closing apply itself. Reclassified
  // entries below E are left out, and rft_arb takes them in turn with the lines.
  logic drain_wanted_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) drain_wanted_seen <= 1'b0;
    else drain_wanted_seen <= drain_wanted;
  end

  assign drain_pending = drain_wanted_seen || drain_active || inflight ||
      (direct_valid && direct_hold) || held_count != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_drop <= 1'b0;
      window_duplicate <= 1'b0;
    end else begin
      window_drop <= stage_overflow || (insert && insert_far);
      window_duplicate <= insert_duplicate;
    end
  end

  // Drain flow control
`ifndef SYNTHESIS
  property drain_fifo_room;
    @(posedge clk) disable iff (!rst_n) read_match |-> !drain_full;
  endproperty
  property drain_held;
    @(posedge clk) disable iff (!rst_n) drain_valid && !drain_ready |=> drain_valid && $stable(
        drain
    );
  endproperty
  property one_stage_pop;
    @(posedge clk) disable iff (!rst_n) !(stage_ready[0] && stage_ready[1]);
  endproperty
  assert property (drain_fifo_room);
  assert property (drain_held);
  assert property (one_stage_pop);

  // Entries of ended frames stay out of the staging FIFOs and are never held
  property staged_line_or_open;
    @(posedge clk) disable iff (!rst_n)
        stage_push != '0 |-> ahead.source == RFT_SRC_LINE || ahead_open;
  endproperty
  property settled_on_started;
    @(posedge clk) disable iff (!rst_n)
        settled_valid |-> channel_state[settled_entry.channel].started && stage_ready == '0;
  endproperty
  assert property (staged_line_or_open);
  assert property (settled_on_started);

  // Reclassified entries: checked outside rollbacks, one at a time, and
  // never pushed beside a window read
  property recheck_after_rollback;
    @(posedge clk) disable iff (!rst_n) insert && insert_recheck |-> !rollback_active;
  endproperty
  property direct_held;
    @(posedge clk) disable iff (!rst_n) direct_valid && !direct_push |=> direct_valid && $stable(
        direct
    );
  endproperty
  property direct_single;
    @(posedge clk) disable iff (!rst_n) direct_valid |-> !insert_direct && !drain_issue;
  endproperty
  property one_drain_push;
    @(posedge clk) disable iff (!rst_n) !(read_match && direct_push);
  endproperty
  assert property (recheck_after_rollback);
  assert property (direct_held);
  assert property (direct_single);
  assert property (one_drain_push);

  // Duplicates dropped at the insert stay below C, and only entries below E
  // pass the lines on their way to the classifier
  property duplicate_final;
    @(posedge clk) disable iff (!rst_n) insert_duplicate |=> seq_lt(
        $past(insert_seq), channel_state[$past(insert_channel)].commit[SEQ_W-1:0]
    );
  endproperty
  property free_below_expected;
    @(posedge clk) disable iff (!rst_n) insert_direct && insert_passed |=> !direct_valid ||
        !direct_hold;
  endproperty
  property held_counted;
    @(posedge clk) disable iff (!rst_n) held_count <= drain_count;
  endproperty
  property held_pending;
    @(posedge clk) disable iff (!rst_n) drain_valid && drain_out.hold |-> drain_pending;
  endproperty
  assert property (duplicate_final);
  assert property (free_below_expected);
  assert property (held_counted);
  assert property (held_pending);

  // A read that finds another sequence in the slot holds an entry below C
  property stale_read_final;
    @(posedge clk) disable iff (!rst_n) inflight && !read_match |-> seq_lt(
        read_entry.msg.seq[SEQ_W-1:0], channel_state[inflight_channel].commit[SEQ_W-1:0]
    );
  endproperty
  assert property (stale_read_final);

  // The candidate compares give the outcome of the selected entry's own compare
  seq_t check_expected;
  seq_t check_distance;
  logic check_passed;
  logic check_reached;
  logic check_far;
  logic check_expiring;
  logic check_direct;
  logic check_write;

  assign check_expected = channel_state[insert_entry.channel].expected[SEQ_W-1:0];
  assign check_distance = insert_seq - check_expected;
  assign check_passed = seq_lt(insert_seq, check_expected);
  assign check_reached = check_passed || check_distance == '0;
  assign check_far = !check_passed && check_distance >= seq_t'(DEPTH);
  assign check_expiring = expiry_valid && expiry_channel == insert_entry.channel;
  assign check_direct = insert && insert_recheck && check_reached && !check_expiring;
  assign check_write = insert && !check_direct && !check_far && !check_expiring;

  property candidate_outcome;
    @(posedge clk) disable iff (!rst_n) insert |-> insert_direct == check_direct &&
        insert_write == check_write && insert_far == check_far && insert_passed == check_passed &&
        insert_final == seq_lt(
        insert_seq, channel_state[insert_entry.channel].commit[SEQ_W-1:0]
    );
  endproperty
  property no_pick_no_insert;
    @(posedge clk) disable iff (!rst_n) !insert |-> !insert_direct && !insert_write;
  endproperty
  assert property (candidate_outcome);
  assert property (no_pick_no_insert);

  // drain_next reports the slot flags of E + 1 from the cycle before
  property next_registered;
    @(posedge clk) disable iff (!rst_n) drain_next == RFT_CHANNELS_MAX'($past(
        channel_next
    ));
  endproperty
  assert property (next_registered);
`endif

endmodule
