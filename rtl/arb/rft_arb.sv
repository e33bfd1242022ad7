// Line arbitration and per-channel sequencing. Messages from lines A and B
// wait in one queue per line, stamped with their arrival cycle, and the older
// head goes first (A on a tie) after the redo and drain streams. A head is
// compared with its channel's E and C as it loads, so the classifier of the
// next cycle only picks among flags and a message leaves on cls two cycles
// after it was on the line. E, C, F, R and the gap timers live in rft_arb_channels.
module rft_arb
  import rft_pkg::*;
#(
    parameter rft_cfg_t CFG = RFT_CFG_CALENDAR
) (
    input logic          clk,
    input logic          rst_n,
    input rft_arb_ctrl_t ctrl,

    input logic           a_msg_valid,
    input rft_rx_msg_t    a_msg,
    input logic           a_end_valid,
    input rft_frame_end_t a_end,
    input logic           b_msg_valid,
    input rft_rx_msg_t    b_msg,
    input logic           b_end_valid,
    input rft_frame_end_t b_end,

    output logic           cls_valid,
    input  logic           cls_ready,
    output rft_cls_t       cls,
    input  logic           journal_free,
    input  logic           journal_spare,
    input  logic     [1:0] line_hold,
    output logic           ahead_valid,
    output rft_cls_t       ahead,

    output logic [1:0][RFT_INST_W-1:0] head_instrument,
    output logic [1:0][RFT_INST_W-1:0] queue_instrument,
    input  logic [1:0]                 head_few_spreads,
    input  logic [1:0]                 head_spread_queued,
    input  logic [1:0]                 queue_few_spreads,
    input  logic [1:0]                 queue_spread_queued,
    input  logic [1:0]                 line_few_spreads,
    input  logic [1:0]                 line_spread_queued,

    input  logic                            drain_valid,
    output logic                            drain_ready,
    input  rft_cls_t                        drain,
    input  logic     [RFT_CHANNELS_MAX-1:0] drain_next,
    input  logic                            drain_pending,
    input  logic                            redo_valid,
    input  rft_cls_t                        redo,

    input  logic                 oldest_open,
    input  logic                 oldest_line,
    input  logic [RFT_TAG_W-1:0] oldest_tag,
    input  logic                 reuse_held,
    output logic                 kill_valid,
    output logic                 kill_full,
    output logic                 kill_line,
    output logic [RFT_TAG_W-1:0] kill_tag,

    input logic                               retire_valid,
    input rft_seq_event_t                     retire,
    input logic                               rewind_valid,
    input rft_seq_event_t                     rewind,
    input logic                               rollback_active,
    input logic                               start_valid,
    input rft_seq_event_t                     start,
    input logic                               floor_raise_valid,
    input logic           [RFT_CHANNEL_W-1:0] floor_raise_channel,
    input logic           [    RFT_SEQ_W-1:0] floor_raise_seq,

    output logic                                      expiry_valid,
    output logic               [   RFT_CHANNEL_W-1:0] expiry_channel,
    output rft_channel_state_t [RFT_CHANNELS_MAX-1:0] channel_state,
    output rft_arb_counts_t                           counts
);

  localparam int unsigned SEQ_W = CFG.seq_width;
  localparam int unsigned CHANNELS = CFG.channels;
  localparam int unsigned TAG_W = CFG.tag_width;
  localparam int unsigned TAGS = 2 ** TAG_W;
  localparam int unsigned STAMP_W = 16;
  localparam int unsigned QUEUE_DEPTH = CFG.line_queue_depth;

  typedef logic [SEQ_W-1:0] seq_t;

  typedef struct packed {
    rft_rx_msg_t        msg;
    logic [STAMP_W-1:0] stamp;
  } queue_entry_t;

  localparam int unsigned SOURCES = 4;
  localparam int unsigned SOURCE_REDO = 0;
  localparam int unsigned SOURCE_DRAIN = 1;
  localparam int unsigned SOURCE_A = 2;
  localparam int unsigned SOURCE_B = 3;

  function automatic logic seq_lt(input seq_t a, input seq_t b);
    return rft_seq_lt(RFT_SEQ_W'(a), RFT_SEQ_W'(b), SEQ_W);
  endfunction

  function automatic logic stamp_le(input logic [STAMP_W-1:0] a, input logic [STAMP_W-1:0] b);
    return rft_seq_le(RFT_SEQ_W'(a), RFT_SEQ_W'(b), STAMP_W);
  endfunction

  // Arrival stamps
  // The two heads are compared serially, which holds while neither has
  // waited 2^15 cycles longer than the other.
  logic [STAMP_W-1:0] now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) now <= '0;
    else now <= now + 1'b1;
  end

  // Head compares
  // Flags of a message against its channel's E, C and started bit, and against
  // E + 1 and the retirement of this cycle, so that they still hold a cycle
  // later after one apply or one retirement on the channel.
  typedef struct packed {
    logic started;
    logic at_expected;
    logic at_next;
    logic below_expected;
    logic below_next;
    logic below_commit;
    logic below_retired;
  } head_flags_t;

  function automatic head_flags_t compare_head(
      input seq_t s, input logic [RFT_CHANNEL_W-1:0] channel,
      input seq_t [CHANNELS-1:0] expected_now, input seq_t [CHANNELS-1:0] commit_now,
      input logic [CHANNELS-1:0] started_now, input seq_t retired);
    head_flags_t flags;
    seq_t        e;
    seq_t        c;
    seq_t        to_expected;
    seq_t        to_commit;
    seq_t        to_retired;
    e = '0;
    c = '0;
    flags = '0;
    for (int unsigned ch = 0; ch < CHANNELS; ch++) begin
      if (channel == RFT_CHANNEL_W'(ch)) begin
        e = expected_now[ch];
        c = commit_now[ch];
        flags.started = started_now[ch];
      end
    end

    // Serial differences, s is before x when s - x has its top bit set and is not half the range
    to_expected = s - e;
    to_commit = s - c;
    to_retired = s - retired;
    flags.at_expected = to_expected == '0;
    flags.at_next = to_expected == seq_t'(1);
    flags.below_expected = to_expected[SEQ_W-1] && (to_expected[SEQ_W-2:0] != '0);
    flags.below_next = (to_expected == '0) ||
        (to_expected[SEQ_W-1] && (to_expected[SEQ_W-2:1] != '0));
    flags.below_commit = to_commit[SEQ_W-1] && (to_commit[SEQ_W-2:0] != '0);
    flags.below_retired = (to_retired == '0) ||
        (to_retired[SEQ_W-1] && (to_retired[SEQ_W-2:1] != '0));
    return flags;
  endfunction

  // Line queues
  // Each line has a head register in front of its queue. A message that finds
  // the line empty goes straight into the head, and it is classified from
  // there in the next cycle, so the classifier never starts from a RAM read.
  logic         [         1:0]               line_valid;
  rft_rx_msg_t  [         1:0]               line_msg;
  logic         [         1:0]               head_valid;
  queue_entry_t [         1:0]               head;
  head_flags_t  [         1:0]               head_flags;
  logic         [         1:0][CHANNELS-1:0] head_channel;
  logic         [         1:0]               head_dead_mark;
  logic         [         1:0]               head_dead;
  logic         [         1:0]               head_used;
  logic         [         1:0]               head_free;
  logic         [         1:0]               arrival_valid;
  queue_entry_t [         1:0]               arrival;
  logic         [         1:0]               bypass;
  logic         [         1:0]               refill;
  logic         [         1:0]               queue_push;
  logic         [         1:0]               queue_full;
  logic         [         1:0]               queue_idle;
  logic         [         1:0]               queue_out_valid;
  logic         [         1:0]               overflow;
  logic         [         1:0]               final_copy;
  logic         [         1:0]               entry_duplicate;
  queue_entry_t [         1:0]               queue_out;

  // Channel state
  seq_t         [CHANNELS-1:0]               expected;
  seq_t         [CHANNELS-1:0]               commit;
  logic         [CHANNELS-1:0]               started;
  logic         [CHANNELS-1:0]               expected_stepped;
  logic         [CHANNELS-1:0]               commit_retired;
  logic         [CHANNELS-1:0]               disturbed;

  assign line_valid = {b_msg_valid, a_msg_valid};
  assign line_msg   = {b_msg, a_msg};

  // Dead frames
  // A bad end marks its tag dead and queued messages with that tag are popped
  // unclassified. The mark is cleared when the tag comes back 255 frames later,
  // by which time no message of the old frame can still be queued.
  logic           [1:0][TAGS-1:0] dead;
  logic           [1:0][TAGS-1:0] dead_next;
  logic           [1:0]           end_valid;
  rft_frame_end_t [1:0]           frame_end;

  assign end_valid = {b_end_valid, a_end_valid};
  assign frame_end = {b_end, a_end};

  always_comb begin
    dead_next = dead;
    for (int unsigned line = 0; line < 2; line++) begin
      if (line_valid[line]) dead_next[line][line_msg[line].tag[TAG_W-1:0]] = 1'b0;
      if (end_valid[line] && !frame_end[line].good) begin
        dead_next[line][frame_end[line].tag[TAG_W-1:0]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) dead <= '0;
    else dead <= dead_next;
  end

  for (genvar line = 0; line < 2; line++) begin : g_line
    head_flags_t arrival_flags;
    head_flags_t held_flags;

    // A message from the line goes to the head only when its queue is empty,
    // so the next head does not depend on whether this one is taken
    assign head_free[line] = !head_valid[line] || head_used[line];
    assign arrival_valid[line] = queue_out_valid[line] || (line_valid[line] && queue_idle[line]);
    assign arrival[line] = queue_out_valid[line] ? queue_out[line] : '{
            msg: line_msg[line],
            stamp: now
        };
    assign bypass[line] = line_valid[line] && head_free[line] && queue_idle[line];
    assign refill[line] = head_free[line] && queue_out_valid[line];
    assign queue_push[line] = line_valid[line] && !bypass[line] && !queue_full[line];
    assign overflow[line] = line_valid[line] && !bypass[line] && !final_copy[line] &&
        queue_full[line];

    rft_arb_queue #(
        .data_t(queue_entry_t),
        .DEPTH (QUEUE_DEPTH)
    ) u_queue (
        .clk(clk),
        .rst_n(rst_n),
        .write(line_valid[line]),
        .push(queue_push[line]),
        .discard(final_copy[line]),
        .push_data('{msg: line_msg[line], stamp: now}),
        .full(queue_full[line]),
        .idle(queue_idle[line]),
        .out_valid(queue_out_valid[line]),
        .out_ready(refill[line]),
        .out_data(queue_out[line])
    );

    // The queue output and the line are compared apart and the flags chosen
    // after, because the choice fans out to the whole head register
    head_flags_t queued_flags;
    head_flags_t line_flags;
    logic        arrival_dead;

    assign queued_flags = compare_head(
        queue_out[line].msg.msg.seq[SEQ_W-1:0],
        queue_out[line].msg.channel,
        expected,
        commit,
        started,
        retire.seq[SEQ_W-1:0]
    );
    assign line_flags = compare_head(
        line_msg[line].msg.seq[SEQ_W-1:0],
        line_msg[line].channel,
        expected,
        commit,
        started,
        retire.seq[SEQ_W-1:0]
    );
    assign arrival_flags = queue_out_valid[line] ? queued_flags : line_flags;

    // Copies of final messages
    // A message below C is counted as a duplicate on arrival and takes no queue
    // room, because C never moves back on a started channel.
    assign final_copy[line] = line_flags.started && line_flags.below_commit;
    assign entry_duplicate[line] = line_valid[line] && !bypass[line] && final_copy[line];
    assign arrival_dead = queue_out_valid[line] ?
        dead_next[line][queue_out[line].msg.tag[TAG_W-1:0]] :
        dead_next[line][line_msg[line].tag[TAG_W-1:0]];
    assign held_flags = compare_head(
        head[line].msg.msg.seq[SEQ_W-1:0],
        head[line].msg.channel,
        expected,
        commit,
        started,
        retire.seq[SEQ_W-1:0]
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_valid[line] <= 1'b0;
        head[line] <= '0;
        head_flags[line] <= '0;
        head_channel[line] <= '0;
        head_dead_mark[line] <= 1'b0;
      end else if (head_free[line]) begin
        head_valid[line] <= arrival_valid[line];
        head[line] <= arrival[line];
        for (int unsigned ch = 0; ch < CHANNELS; ch++) begin
          head_channel[line][ch] <= arrival[line].msg.channel == RFT_CHANNEL_W'(ch);
        end
        head_flags[line] <= arrival_flags;
        head_dead_mark[line] <= arrival_dead;
      end else begin
        head_flags[line] <= held_flags;
        head_dead_mark[line] <= head_dead[line];
      end
    end
  end

  // The verdict is also compared with the heads in its own cycle, so the
  // message just ahead of the bad frame's last one is not classified either.
  for (genvar line = 0; line < 2; line++) begin : g_dead
    assign head_dead[line] = head_valid[line] && (head_dead_mark[line] ||
        (end_valid[line] && !frame_end[line].good &&
         frame_end[line].tag[TAG_W-1:0] == head[line].msg.tag[TAG_W-1:0]));
  end

  // Head order, decided a cycle ahead for whichever pair of heads comes next
  logic [1:0][1:0] stamp_order;
  logic            a_older;
  logic            a_older_next;

  always_comb begin
    for (int unsigned a_new = 0; a_new < 2; a_new++) begin
      for (int unsigned b_new = 0; b_new < 2; b_new++) begin
        stamp_order[a_new][b_new] = stamp_le(
          a_new != 0 ? arrival[0].stamp : head[0].stamp,
          b_new != 0 ? arrival[1].stamp : head[1].stamp
        );
      end
    end
    a_older_next = stamp_order[head_free[0]][head_free[1]];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) a_older <= 1'b0;
    else a_older <= a_older_next;
  end

  // Drain buffer
  // Window entries wait in two registers before they are classified, so drain_ready comes
  // from a flop. The entry to classify is always in the first register, which keeps a
  // pointer select with a wide fanout out of the drain compare.
  logic     [1:0] drain_held;
  rft_cls_t [1:0] drain_slot;
  logic           drain_push;
  logic           drain_empty;
  logic           drain_pop;
  rft_cls_t       drain_entry;

  assign drain_ready = !drain_held[1];
  assign drain_push  = drain_valid && drain_ready;
  assign drain_empty = !drain_held[0];
  assign drain_entry = drain_slot[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_held <= '0;
    end else begin
      unique case ({
        drain_push, drain_pop
      })
        2'b10:   drain_held <= {drain_held[0], 1'b1};
        2'b01:   drain_held <= {1'b0, drain_held[1]};
        default: drain_held <= drain_held;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (drain_pop || !drain_held[0]) begin
      drain_slot[0] <= (drain_pop && drain_held[1]) ? drain_slot[1] : drain;
    end
    if (drain_push) drain_slot[1] <= drain;
  end

  // Sources, each classified in parallel against its own channel
  rft_cls_t [SOURCES-1:0] source;
  logic     [SOURCES-1:0] source_apply;
  logic     [SOURCES-1:0] source_shadow;
  logic     [SOURCES-1:0] source_drop;
  logic     [SOURCES-1:0] source_ahead;
  logic     [        1:0] head_disturbed;

  always_comb begin
    source = '0;
    source[SOURCE_REDO] = redo;
    source[SOURCE_DRAIN] = drain_entry;
    source[SOURCE_DRAIN].source = RFT_SRC_DRAIN;
    for (int unsigned line = 0; line < 2; line++) begin
      source[SOURCE_A+line].msg = head[line].msg.msg;
      source[SOURCE_A+line].channel = head[line].msg.channel;
      source[SOURCE_A+line].tag = head[line].msg.tag;
      source[SOURCE_A+line].line = line[0];
      source[SOURCE_A+line].source = RFT_SRC_LINE;
    end
  end

  // Redo and buffered drain entries are compared in the cycle they are picked
  always_comb begin
    for (int unsigned k = SOURCE_REDO; k <= SOURCE_DRAIN; k++) begin
      seq_t s;
      seq_t e;
      seq_t c;
      logic st;
      s  = source[k].msg.seq[SEQ_W-1:0];
      e  = '0;
      c  = '0;
      st = 1'b0;
      for (int unsigned ch = 0; ch < CHANNELS; ch++) begin
        if (source[k].channel == RFT_CHANNEL_W'(ch)) begin
          e  = expected[ch];
          c  = commit[ch];
          st = started[ch];
        end
      end
      // A channel that has not started stages everything as ahead
      source_apply[k]  = st && s == e;
      source_drop[k]   = st && !source_apply[k] && seq_lt(s, c);
      source_shadow[k] = st && !source_apply[k] && !seq_lt(s, c) && seq_lt(s, e);
      source_ahead[k]  = !st || (!source_apply[k] && !seq_lt(s, e));
    end

    // Line heads use their flags, moved on by one apply or one retirement of
    // the cycle before. Any other change to the channel holds both lines for a
    // cycle while the flags are taken again, so that the older head still goes first.
    for (int unsigned line = 0; line < 2; line++) begin
      logic stepped;
      logic retired;
      logic at_expected;
      logic below_expected;
      logic below_commit;
      head_flags_t flags;
      flags = head_flags[line];
      stepped = 1'b0;
      retired = 1'b0;
      head_disturbed[line] = 1'b0;
      stepped = (head_channel[line] & expected_stepped) != '0;
      retired = (head_channel[line] & commit_retired) != '0;
      head_disturbed[line] = (head_channel[line] & disturbed) != '0;
      at_expected = stepped ? flags.at_next : flags.at_expected;
      below_expected = stepped ? flags.below_next : flags.below_expected;
      below_commit = retired ? flags.below_retired : flags.below_commit;
      source_apply[SOURCE_A+line] = flags.started && at_expected;
      source_drop[SOURCE_A+line] = flags.started && !at_expected && below_commit;
      source_shadow[SOURCE_A+line] = flags.started && !at_expected && !below_commit &&
          below_expected;
      source_ahead[SOURCE_A+line] = !flags.started || (!at_expected && !below_expected);
    end
  end

  // Gap close
  // An apply of E on a channel whose window holds E + 1 holds both lines in the
  // next cycle, and drain_pending holds them from then until the drain has
  // passed every consecutive entry, so the window drains before any line head.
  logic [SOURCES-1:0] source_next;
  logic               apply_closes;
  logic               gap_closed;
  logic               drain_wait;

  always_comb begin
    source_next = '0;
    for (int unsigned k = 0; k < SOURCES; k++) begin
      for (int unsigned ch = 0; ch < CHANNELS; ch++) begin
        if (source[k].channel == RFT_CHANNEL_W'(ch)) source_next[k] = drain_next[ch];
      end
    end
  end

  assign drain_wait = gap_closed || drain_pending;

  // Spread hold
  // A line apply on an instrument of at most three spreads waits while one of them is queued
  // and not started, so that the job is not coalesced. rft_syst registers the answers for the
  // head in place, the queue output and the line, which it takes from rft_rx so that no input
  // of this unit reaches an output. The registered load picks the answer for the message now
  // in the head. An event end on cls queues spreads that rft_syst has not seen yet, so it
  // holds those applies for its own cycle as well.
  // Nothing is held in the cycle of a bad frame end. A head held then would wait out the
  // rollback, and the jobs that the rollback queues again would read the books without it.
  logic [1:0] head_loaded;
  logic [1:0] loaded_from_queue;
  logic [1:0] few_spreads;
  logic [1:0] spread_queued;
  logic       event_end_on_cls;
  logic       bad_end_now;
  logic [1:0] spread_hold;

  for (genvar line = 0; line < 2; line++) begin : g_hold_instrument
    assign head_instrument[line]  = head[line].msg.msg.instrument[RFT_INST_W-1:0];
    assign queue_instrument[line] = queue_out[line].msg.msg.instrument[RFT_INST_W-1:0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_loaded       <= '0;
      loaded_from_queue <= '0;
    end else begin
      head_loaded       <= head_free;
      loaded_from_queue <= queue_out_valid;
    end
  end

  assign event_end_on_cls = cls_valid && cls.cls == RFT_CLS_APPLY && cls.msg.end_of_event;
  assign bad_end_now = (a_end_valid && !a_end.good) || (b_end_valid && !b_end.good);

  always_comb begin
    for (int unsigned line = 0; line < 2; line++) begin
      if (!head_loaded[line]) begin
        few_spreads[line]   = head_few_spreads[line];
        spread_queued[line] = head_spread_queued[line];
      end else if (loaded_from_queue[line]) begin
        few_spreads[line]   = queue_few_spreads[line];
        spread_queued[line] = queue_spread_queued[line];
      end else begin
        few_spreads[line]   = line_few_spreads[line];
        spread_queued[line] = line_spread_queued[line];
      end
      spread_hold[line] = source_apply[SOURCE_A+line] && few_spreads[line] &&
          (spread_queued[line] || event_end_on_cls) && !bad_end_now;
    end
  end

  // Selection: redo, then drain, then the older line head with A on a tie
  logic     [        1:0] head_live;
  logic                   line_stall;
  logic                   a_first;
  logic     [SOURCES-1:0] pick;
  rft_cls_t               candidate;
  logic                   load;
  logic                   take;
  logic                   blocked;

  assign head_live = head_valid & ~head_dead & ~line_hold;
  assign line_stall = (head_live & head_disturbed) != '0;
  assign a_first = head_live[0] && (!head_live[1] || a_older);
  assign load = !cls_valid || cls_ready;

  // Room for a message behind the one on cls, if any
  logic journal_room;

  assign journal_room = cls_valid ? journal_spare : journal_free;

  always_comb begin
    pick = '0;
    if (redo_valid) pick[SOURCE_REDO] = 1'b1;
    else if (!rollback_active) begin
      if (!drain_empty) pick[SOURCE_DRAIN] = 1'b1;
      else if (!line_stall && !drain_wait) begin
        if (a_first) pick[SOURCE_A] = !spread_hold[0];
        else if (head_live[1]) pick[SOURCE_B] = !spread_hold[1];
      end
    end
  end

  always_comb begin
    candidate = '0;
    for (int unsigned k = 0; k < SOURCES; k++) begin
      if (pick[k]) candidate = candidate | source[k];
    end
  end

  // A line or window message that the journal has no room for stays where it is
  // while the book rolls back the oldest frame, and is classified again afterwards.
  // Each source is blocked on its own class, so that the redo and drain compares
  // stay out of the head register enables.
  logic [SOURCES-1:0] source_blocked;

  assign source_blocked = journal_room ? '0 :
      ((source_apply | source_shadow) & ~(SOURCES'(1) << SOURCE_REDO));
  assign blocked = (pick & source_blocked) != '0;
  assign take = load && (pick != '0) && !blocked;
  assign drain_pop = load && pick[SOURCE_DRAIN] && !source_blocked[SOURCE_DRAIN];

  // A head killed by a verdict of this cycle is popped in the next, so that
  // the verdict compare stays off the head register enables. A marked head
  // never stays, so a held head only needs the verdicts of its own cycle.
  assign head_used[0] = (head_valid[0] && head_dead_mark[0]) ||
      (load && pick[SOURCE_A] && !source_blocked[SOURCE_A]);
  assign head_used[1] = (head_valid[1] && head_dead_mark[1]) ||
      (load && pick[SOURCE_B] && !source_blocked[SOURCE_B]);

  // Frame kill
  // A message that finds no room, or a line that waits for a tag the journal
  // still holds, kills the frame of the oldest journal entry. The decision is
  // taken here and not in rft_book, because the wait depends on this cycle's
  // verdicts and line holds, and rft_book only sends state. An end of that
  // frame in this cycle wins, and the registered kill keeps a second one from
  // following before the bad end is back.
  logic oldest_end_now;
  logic kill_now;

  assign oldest_end_now = (oldest_line == RFT_LINE_A) ?
      (a_end_valid && a_end.tag == oldest_tag) : (b_end_valid && b_end.tag == oldest_tag);
  assign kill_now = (blocked || reuse_held) && oldest_open && !oldest_end_now && !kill_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kill_valid <= 1'b0;
      kill_full  <= 1'b0;
      kill_line  <= 1'b0;
      kill_tag   <= '0;
    end else begin
      kill_valid <= kill_now;
      kill_full  <= kill_now && blocked;
      if (kill_now) begin
        kill_line <= oldest_line;
        kill_tag  <= oldest_tag;
      end
    end
  end

  // Classifier
  logic [RFT_CHANNEL_W-1:0] pick_channel;
  seq_t                     pick_seq;
  logic                     is_apply;
  logic                     is_shadow;
  logic                     is_drop;
  logic                     is_ahead;

  assign pick_channel = candidate.channel;
  assign pick_seq = candidate.msg.seq[SEQ_W-1:0];
  assign is_apply = (pick & source_apply) != '0;
  assign is_shadow = (pick & source_shadow) != '0;
  assign is_drop = (pick & source_drop) != '0;
  assign is_ahead = (pick & source_ahead) != '0;
  assign apply_closes = (pick & source_apply & source_next) != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) gap_closed <= 1'b0;
    else gap_closed <= take && apply_closes;
  end

  // Classified outputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cls_valid   <= 1'b0;
      ahead_valid <= 1'b0;
    end else begin
      if (take) cls_valid <= is_apply || is_shadow;
      else if (cls_ready) cls_valid <= 1'b0;
      ahead_valid <= take && is_ahead;
    end
  end

  // Loaded whenever the slot is free, so that take does not fan out to the payload
  always_ff @(posedge clk) begin
    if (load) begin
      cls     <= candidate;
      cls.cls <= is_apply ? RFT_CLS_APPLY : RFT_CLS_SHADOW;
    end
    ahead     <= candidate;
    ahead.cls <= RFT_CLS_AHEAD;
  end

  // Channel state, gap timers and expiry
  logic expiry_now;
  logic gap_start;

  rft_arb_channels #(
      .CFG(CFG)
  ) u_channels (
      .clk(clk),
      .rst_n(rst_n),
      .gap_timeout(ctrl.gap_timeout),
      .line_valid(line_valid),
      .line_msg(line_msg),
      .end_valid(end_valid),
      .frame_end(frame_end),
      .take(take),
      .pick_channel(pick_channel),
      .pick_seq(pick_seq),
      .is_apply(is_apply),
      .is_ahead(is_ahead),
      .retire_valid(retire_valid),
      .retire(retire),
      .rewind_valid(rewind_valid),
      .rewind(rewind),
      .start_valid(start_valid),
      .start(start),
      .floor_raise_valid(floor_raise_valid),
      .floor_raise_channel(floor_raise_channel),
      .floor_raise_seq(floor_raise_seq),
      .expected(expected),
      .commit(commit),
      .started(started),
      .expected_stepped(expected_stepped),
      .commit_retired(commit_retired),
      .disturbed(disturbed),
      .expiry_now(expiry_now),
      .gap_start(gap_start),
      .expiry_valid(expiry_valid),
      .expiry_channel(expiry_channel),
      .channel_state(channel_state)
  );

  // Counters
  // Duplicates are summed a cycle late, so that the adder stays off the take
  // and bypass selects.
  logic [2:0] duplicate_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      duplicate_seen <= '0;
      counts <= '0;
    end else begin
      duplicate_seen <= {entry_duplicate, take && is_drop};
      counts.applied <= take && is_apply;
      counts.shadow <= take && is_shadow;
      counts.duplicate <= 2'(duplicate_seen[0]) + 2'(duplicate_seen[1]) + 2'(duplicate_seen[2]);
      counts.ahead <= take && is_ahead;
      counts.gap <= gap_start;
      counts.expiry <= expiry_now;
      counts.overflow_a <= overflow[0];
      counts.overflow_b <= overflow[1];
    end
  end

  // Handshakes and sequencing invariants
`ifndef SYNTHESIS
  property cls_held;
    @(posedge clk) disable iff (!rst_n) cls_valid && !cls_ready |=> cls_valid && $stable(
        cls
    );
  endproperty
  property one_class;
    @(posedge clk) disable iff (!rst_n) pick != '0 |-> $onehot(
        {is_apply, is_shadow, is_drop, is_ahead}
    );
  endproperty
  property cls_kind;
    @(posedge clk) disable iff (!rst_n)
        cls_valid |-> cls.cls == RFT_CLS_APPLY || cls.cls == RFT_CLS_SHADOW;
  endproperty
  property redo_first;
    @(posedge clk) disable iff (!rst_n) redo_valid |-> !drain_pop &&
        (!head_used[0] || head_dead[0]) && (!head_used[1] || head_dead[1]);
  endproperty
  // The flags of a head that may be picked give the class of a direct compare
  logic [1:0][3:0] head_direct;

  always_comb begin
    for (int unsigned line = 0; line < 2; line++) begin
      seq_t s;
      seq_t e;
      seq_t c;
      logic st;
      logic at;
      s  = head[line].msg.msg.seq[SEQ_W-1:0];
      e  = '0;
      c  = '0;
      st = 1'b0;
      for (int unsigned ch = 0; ch < CHANNELS; ch++) begin
        if (head[line].msg.channel == RFT_CHANNEL_W'(ch)) begin
          e  = expected[ch];
          c  = commit[ch];
          st = started[ch];
        end
      end
      at = st && s == e;
      head_direct[line] = {
        at,
        st && !at && !seq_lt(s, c) && seq_lt(s, e),
        st && !at && seq_lt(s, c),
        !st || (!at && !seq_lt(s, e))
      };
    end
  end

  for (genvar line = 0; line < 2; line++) begin : g_flag_checks
    property flags_match;
      @(posedge clk) disable iff (!rst_n) head_live[line] && !head_disturbed[line] |->
          head_direct[line] == {source_apply[SOURCE_A+line], source_shadow[SOURCE_A+line],
                                source_drop[SOURCE_A+line], source_ahead[SOURCE_A+line]};
    endproperty
    assert property (flags_match);
  end

  // No line message is classified while a closed gap waits for its drain
  logic line_take;

  assign line_take = take && (pick[SOURCE_A] || pick[SOURCE_B]);

  property drain_after_close;
    @(posedge clk) disable iff (!rst_n) take && apply_closes |=> !line_take;
  endproperty
  property drain_before_lines;
    @(posedge clk) disable iff (!rst_n) drain_pending || !drain_empty |-> !line_take;
  endproperty

  // A kill follows a message without room or a held tag one cycle earlier
  logic kill_reason;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) kill_reason <= 1'b0;
    else kill_reason <= !journal_room || reuse_held;
  end

  property kill_for_a_reason;
    @(posedge clk) disable iff (!rst_n) kill_valid |-> kill_reason;
  endproperty

  // A held apply goes within a lap of the scheduler, with room for a few jobs queued again
  localparam int unsigned HOLD_LIMIT = 4 * CFG.spreads;
  logic        line_held;
  int unsigned held_cycles;

  assign line_held = !redo_valid && !rollback_active && drain_empty && !line_stall &&
      !drain_wait && (a_first ? spread_hold[0] : (head_live[1] && spread_hold[1]));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) held_cycles <= 0;
    else held_cycles <= line_held ? held_cycles + 1 : 0;
  end

  property hold_released;
    @(posedge clk) disable iff (!rst_n) held_cycles < HOLD_LIMIT;
  endproperty

  assert property (hold_released);
  assert property (kill_for_a_reason);
  assert property (drain_after_close);
  assert property (drain_before_lines);
  assert property (cls_held);
  assert property (one_class);
  assert property (cls_kind);
  assert property (redo_first);
  assert property (@(posedge clk) disable iff (!rst_n) !(drain_pop && drain_empty));
  assert property (@(posedge clk) disable iff (!rst_n) !(drain_held[1] && !drain_held[0]));

`endif

endmodule
