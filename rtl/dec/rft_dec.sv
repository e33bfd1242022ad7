// Decision unit: thresholds at the array head, the retract path, the ladder result rows and
// the output arbiter. The thresholds of a job are fetched from its issued spread by
// rft_dec_thresholds, so the head is compared with registered values in the cycle it arrives,
// and the decisions are numbered in the next, where the first one can go straight to the
// output register while the rest wait in the decision queue. A bad frame end sends a
// retract at once and marks its tag bad, so that every decision carrying that tag is
// squashed until a new frame of the line takes the tag again.
module rft_dec
  import rft_pkg::*;
#(
    parameter rft_cfg_t CFG = RFT_CFG_CALENDAR,
    parameter type ladder_t = rft_ladder_level_t[CFG.levels-1:0],
    parameter type tail_t = struct packed {
      logic [RFT_SPREAD_W-1:0] spread;
      rft_tags_t tags;
      logic kill;
      rft_spread_def_t definition;
      logic [RFT_KINDS-1:0] ladder_valid;
      ladder_t [RFT_KINDS-1:0] ladders;
      logic [1:0][RFT_LEGS_MAX-1:0][RFT_PRICE_W-1:0] leg_price;
    },
    parameter type table_req_t = rft_table_req_t,
    parameter type table_rsp_t = rft_table_rsp_t,
    parameter type ladder_req_t = rft_ladder_req_t,
    parameter type ladder_rsp_t = rft_ladder_rsp_t
) (
    input logic clk,
    // The assertions sample the reset in disable iff, which is not a synchronous reset
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input rft_dec_ctrl_t                       ctrl,
    input logic          [CFG.instruments-1:0] stale,

    // Table access port, threshold table
    input  logic       table_req_valid,
    input  table_req_t table_req,
    output logic       table_rsp_valid,
    output table_rsp_t table_rsp,

    // Frame events of lines A and B. The channel and cause play no part here.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic             a_start_valid,
    input rft_frame_start_t a_start,
    input logic             a_end_valid,
    input rft_frame_end_t   a_end,
    input logic             b_start_valid,
    input rft_frame_start_t b_start,
    input logic             b_end_valid,
    input rft_frame_end_t   b_end,
    /* verilator lint_on UNUSEDSIGNAL */

    // Array
    // The issue arrives a cycle late, and its pulse is only compared with the head in an
    // assertion
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                         issue_valid_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [RFT_SPREAD_W-1:0] issue_spread_q,
    input logic                         head_valid,
    input rft_head_t                    head,
    input logic                         tail_valid,
    input tail_t                        tail,

    // Output stream
    output logic [    RFT_AXIS_W-1:0] m_axis_tdata,
    output logic [RFT_DEC_USER_W-1:0] m_axis_tuser,
    output logic [    RFT_KEEP_W-1:0] m_axis_tkeep,
    output logic                      m_axis_tvalid,
    input  logic                      m_axis_tready,
    output logic                      m_axis_tlast,

    // Ladder read port
    input  logic        ladder_req_valid,
    output logic        ladder_req_ready,
    input  ladder_req_t ladder_req,
    output logic        ladder_rsp_valid,
    input  logic        ladder_rsp_ready,
    output ladder_rsp_t ladder_rsp,

    output rft_dec_counts_t counts
);

  localparam int unsigned QUEUE_DEPTH = CFG.decision_queue_depth;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned HELD_W = QUEUE_COUNT_W + 1;
  // A retract that no sent decision needs waits only in an empty queue, and at most one
  // needed retract per line can wait, because a decision leaves only when both queues
  // are empty and a line has one frame without a verdict at a time.
  localparam int unsigned RETRACT_DEPTH = 2;
  localparam int unsigned RETRACT_COUNT_W = $clog2(RETRACT_DEPTH + 1);
  localparam int unsigned LINES = 2;
  localparam int unsigned TAGS = 2 ** CFG.tag_width;
  localparam int unsigned ISSUE_TO_HEAD = rft_issue_to_head(CFG);

  typedef struct packed {
    logic [RFT_SPREAD_W-1:0]  spread;
    logic                     direction;
    logic [RFT_IPRICE_W-1:0]  price;
    logic [RFT_DEC_QTY_W-1:0] quantity;
    logic [RFT_DECNUM_W-1:0]  number;
  } decision_t;

  typedef struct packed {
    logic [RFT_TAG_W-1:0]    tag;
    logic [RFT_DECNUM_W-1:0] first_decision;
  } retract_t;

  // Threshold fetch
  rft_threshold_t     [              1:0]                      fetch_threshold;

  // Threshold stage
  rft_threshold_t                                              buy_threshold;
  rft_threshold_t                                              sell_threshold;
  logic                                                        buy_fire;
  logic                                                        sell_fire;
  logic               [RFT_DEC_QTY_W-1:0]                      buy_quantity;
  logic               [RFT_DEC_QTY_W-1:0]                      sell_quantity;

  // Candidate stage
  logic               [              1:0]                      candidate_fire;
  logic               [ RFT_SPREAD_W-1:0]                      candidate_spread;
  rft_tags_t                                                   candidate_tags;
  logic               [              1:0][   RFT_IPRICE_W-1:0] candidate_price;
  logic               [              1:0][  RFT_DEC_QTY_W-1:0] candidate_quantity;
  logic               [ RFT_DECNUM_W-1:0]                      next_number;
  decision_t          [              1:0]                      candidate;
  logic               [              1:0]                      candidate_live;
  logic               [              1:0]                      made_count;
  decision_t          [              1:0]                      ordered;
  logic               [              1:0]                      ordered_valid;

  // Bad tags per line
  logic               [        LINES-1:0]                      bad_end;
  logic               [        LINES-1:0][      RFT_TAG_W-1:0] end_tag;
  logic               [        LINES-1:0][           TAGS-1:0] bad_tags;
  logic               [        LINES-1:0]                      squash_valid;
  logic               [        LINES-1:0][      RFT_TAG_W-1:0] squash_tag;
  logic               [        LINES-1:0][      RFT_TAG_W-1:0] head_tag;
  logic               [        LINES-1:0]                      head_bad;
  logic                                                        candidate_squashed;

  // Decision queue
  logic               [              1:0]                      push_valid;
  logic                                                        queue_head_valid;
  logic                                                        queue_head_dead;
  decision_t                                                   queue_head_data;
  rft_tags_t                                                   queue_head_tags;
  logic                                                        queue_pop;
  logic               [QUEUE_COUNT_W-1:0]                      queue_live;
  logic               [       HELD_W-1:0]                      held_base;
  logic               [              1:0]                      admitted;
  logic                                                        bypass;
  logic                                                        out_holds_decision;

  // Retracts
  logic               [        LINES-1:0][   RFT_DECNUM_W-1:0] first_decision;
  logic               [        LINES-1:0]                      start_now;
  logic               [        LINES-1:0][      RFT_TAG_W-1:0] start_tag;
  logic               [        LINES-1:0][      RFT_TAG_W-1:0] frame_tag;
  logic               [        LINES-1:0]                      frame_sent;
  logic               [        LINES-1:0][      RFT_TAG_W-1:0] frame_tag_now;
  logic               [        LINES-1:0]                      frame_sent_now;
  logic               [        LINES-1:0][      RFT_TAG_W-1:0] out_line_tag;
  logic               [        LINES-1:0]                      retract_needed;
  logic               [        LINES-1:0][RETRACT_COUNT_W-1:0] retract_count;
  retract_t           [        LINES-1:0]                      retract_in;
  retract_t           [        LINES-1:0]                      retract_head;
  retract_t           [        LINES-1:0]                      retract_pick;
  logic               [        LINES-1:0]                      retract_empty;
  logic               [        LINES-1:0]                      retract_push;
  logic               [        LINES-1:0]                      retract_pop;
  logic               [        LINES-1:0]                      retract_avail;
  logic               [        LINES-1:0]                      take_retract;

  // Notifications
  logic                                                        notify_valid;
  logic               [ RFT_SPREAD_W-1:0]                      notify_spread;
  logic               [RFT_VERSION_W-1:0]                      notify_version;
  logic               [    RFT_KINDS-1:0]                      notify_ladder_valid;
  rft_tags_t                                                   notify_tags;
  logic                                                        notify_take;

  // Output register
  logic                                                        out_free;
  logic                                                        decision_avail;
  logic                                                        take_decision;
  decision_t                                                   out_decision;
  rft_tags_t                                                   out_decision_tags;
  logic                                                        out_transfer;
  rft_beat_e                                                   out_beat;
  rft_decision_beat_t                                          decision_beat;
  rft_retract_beat_t                                           retract_beat;
  rft_notify_beat_t                                            notify_beat;
  logic                                                        retract_line;

  // Threshold table and fetch
  rft_dec_thresholds #(
      .CFG(CFG),
      .table_req_t(table_req_t),
      .table_rsp_t(table_rsp_t)
  ) u_thresholds (
      .clk(clk),
      .rst_n(rst_n),
      .table_req_valid(table_req_valid),
      .table_req(table_req),
      .table_rsp_valid(table_rsp_valid),
      .table_rsp(table_rsp),
      .issue_spread_q(issue_spread_q),
      .threshold(fetch_threshold)
  );

  assign buy_threshold  = fetch_threshold[RFT_DIR_BUY];
  assign sell_threshold = fetch_threshold[RFT_DIR_SELL];

  always_comb begin
    logic job_ok;
    job_ok = head_valid && !head.kill && ctrl.decisions_enable;

    buy_fire = job_ok && buy_threshold.enable && head.ask_valid && (head.ask.quantity != '0) &&
        ($signed(head.ask.price) <= $signed(buy_threshold.limit)) &&
        (head.ask.quantity >= RFT_QTY_W'(buy_threshold.min_quantity)) &&
        (buy_threshold.max_quantity != '0);
    sell_fire = job_ok && sell_threshold.enable && head.bid_valid && (head.bid.quantity != '0) &&
        ($signed(head.bid.price) >= $signed(sell_threshold.limit)) &&
        (head.bid.quantity >= RFT_QTY_W'(sell_threshold.min_quantity)) &&
        (sell_threshold.max_quantity != '0);

    buy_quantity = (head.ask.quantity < RFT_QTY_W'(buy_threshold.max_quantity)) ?
        RFT_DEC_QTY_W'(head.ask.quantity) : buy_threshold.max_quantity;
    sell_quantity = (head.bid.quantity < RFT_QTY_W'(sell_threshold.max_quantity)) ?
        RFT_DEC_QTY_W'(head.bid.quantity) : sell_threshold.max_quantity;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      candidate_fire <= '0;
    end else begin
      candidate_fire[RFT_DIR_BUY]  <= buy_fire;
      candidate_fire[RFT_DIR_SELL] <= sell_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (head_valid) begin
      candidate_spread <= head.spread;
      candidate_tags <= head.tags;
      candidate_price[RFT_DIR_BUY] <= head.ask.price;
      candidate_price[RFT_DIR_SELL] <= head.bid.price;
      candidate_quantity[RFT_DIR_BUY] <= buy_quantity;
      candidate_quantity[RFT_DIR_SELL] <= sell_quantity;
    end
  end

  // Numbering, buy before sell
  assign made_count = 2'(candidate_fire[RFT_DIR_BUY]) + 2'(candidate_fire[RFT_DIR_SELL]);

  always_comb begin
    for (int d = 0; d < 2; d++) begin
      candidate[d].spread = candidate_spread;
      candidate[d].direction = 1'(d);
      candidate[d].price = candidate_price[d];
      candidate[d].quantity = candidate_quantity[d];
    end
    candidate[RFT_DIR_BUY].number  = next_number;
    candidate[RFT_DIR_SELL].number = next_number + RFT_DECNUM_W'(candidate_fire[RFT_DIR_BUY]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) next_number <= '0;
    else next_number <= next_number + RFT_DECNUM_W'(made_count);
  end

  // Bad tags
  assign bad_end[RFT_LINE_A] = a_end_valid && !a_end.good;
  assign bad_end[RFT_LINE_B] = b_end_valid && !b_end.good;
  assign end_tag[RFT_LINE_A] = a_end.tag;
  assign end_tag[RFT_LINE_B] = b_end.tag;

  function automatic logic [CFG.tag_width-1:0] tag_index(input logic [RFT_TAG_W-1:0] tag);
    return tag[CFG.tag_width-1:0];
  endfunction

  // A bad end marks its tag and the next frame start with that tag clears it. A frame
  // that starts and ends bad in one cycle keeps its mark. Tag 0 is never marked.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bad_tags <= '0;
    end else begin
      for (int line = 0; line < LINES; line++) begin
        for (int unsigned t = 1; t < TAGS; t++) begin
          logic marked;
          logic cleared;
          marked  = bad_end[line] && (tag_index(end_tag[line]) == t[CFG.tag_width-1:0]);
          cleared = start_now[line] && (tag_index(start_tag[line]) == t[CFG.tag_width-1:0]);
          if (marked) bad_tags[line][t] <= 1'b1;
          else if (cleared) bad_tags[line][t] <= 1'b0;
        end
      end
    end
  end

  // The queue kills its entries of a bad tag a cycle after the bad end, once per end
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      squash_valid <= '0;
      squash_tag   <= '0;
    end else begin
      squash_valid <= bad_end;
      squash_tag   <= end_tag;
    end
  end

  // The head's tags are looked up in the cycle it arrives, together with a bad end of that
  // cycle, so the candidate stage only reads a register. A start is not bypassed here. A
  // tag that a start clears belonged to a frame that ended bad and was rolled back, so no
  // job carries it again before the new frame has been classified.
  assign head_tag[RFT_LINE_A] = head.tags.tag_a;
  assign head_tag[RFT_LINE_B] = head.tags.tag_b;

  always_comb begin
    for (int line = 0; line < LINES; line++) begin
      head_bad[line] = bad_tags[line][tag_index(head_tag[line])] ||
          (bad_end[line] && (end_tag[line] == head_tag[line]));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) candidate_squashed <= 1'b0;
    else candidate_squashed <= |head_bad;
  end

  assign candidate_live = candidate_squashed ? 2'b00 : candidate_fire;

  // Live candidates packed in order, buy first
  always_comb begin
    ordered = candidate;
    ordered_valid = 2'b00;
    if (candidate_live[RFT_DIR_BUY]) begin
      ordered_valid[0] = 1'b1;
      ordered_valid[1] = candidate_live[RFT_DIR_SELL];
    end else if (candidate_live[RFT_DIR_SELL]) begin
      ordered[0] = candidate[RFT_DIR_SELL];
      ordered_valid[0] = 1'b1;
    end
  end

  // Decision admission. Only live queue entries and a decision waiting in the output
  // register count, so squashed entries never cost a live decision its place.
  assign out_free = !m_axis_tvalid || m_axis_tready;
  assign out_holds_decision = m_axis_tvalid && (out_beat == RFT_BEAT_DECISION);
  assign decision_avail = queue_head_valid ? !queue_head_dead : ordered_valid[0];
  assign take_decision = out_free && !(|retract_avail) && decision_avail;
  assign bypass = take_decision && !queue_head_valid;
  assign queue_pop = queue_head_valid && (queue_head_dead || take_decision);
  assign held_base = HELD_W'(queue_live) + HELD_W'(out_holds_decision && !m_axis_tready);

  always_comb begin
    logic [HELD_W-1:0] held;
    held = held_base;
    for (int i = 0; i < 2; i++) begin
      admitted[i] = ordered_valid[i] && (held < HELD_W'(QUEUE_DEPTH));
      if (admitted[i]) held = held + 1'b1;
    end
  end

  // The bypassed decision takes the output register and leaves its loaded slot free
  assign push_valid[0] = admitted[0] && !bypass;
  assign push_valid[1] = admitted[1];

  rft_dec_queue #(
      .data_t(decision_t),
      .DEPTH (QUEUE_DEPTH)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .load_valid(ordered_valid),
      .push_valid(push_valid),
      .push_data(ordered),
      .push_tags(candidate_tags),
      .squash_valid(squash_valid),
      .squash_tag(squash_tag),
      .reuse_valid(start_now),
      .reuse_tag(start_tag),
      .head_valid(queue_head_valid),
      .head_dead(queue_head_dead),
      .head_data(queue_head_data),
      .head_tags(queue_head_tags),
      .pop(queue_pop),
      .live_count(queue_live)
  );

  assign out_decision          = queue_head_valid ? queue_head_data : ordered[0];
  assign out_decision_tags     = queue_head_valid ? queue_head_tags : candidate_tags;

  // Frame starts record the next decision number for a later retract. A frame that
  // ends in the beat that completes its header starts and ends in one cycle.
  assign start_now[RFT_LINE_A] = a_start_valid;
  assign start_now[RFT_LINE_B] = b_start_valid;
  assign start_tag[RFT_LINE_A] = a_start.tag;
  assign start_tag[RFT_LINE_B] = b_start.tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_decision <= '0;
    end else begin
      for (int line = 0; line < LINES; line++) begin
        if (start_now[line]) first_decision[line] <= next_number;
      end
    end
  end

  // Sent decisions of the open frame. A frame needs its retract only when a decision
  // carrying its tag has reached the output register since the frame took the tag,
  // because every later one is squashed. A decision in flight from an older frame with
  // the same tag also counts, which only costs a retract.
  assign out_line_tag[RFT_LINE_A] = out_decision_tags.tag_a;
  assign out_line_tag[RFT_LINE_B] = out_decision_tags.tag_b;

  always_comb begin
    for (int line = 0; line < LINES; line++) begin
      frame_tag_now[line]  = start_now[line] ? start_tag[line] : frame_tag[line];
      frame_sent_now[line] = !start_now[line] && frame_sent[line];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_tag  <= '0;
      frame_sent <= '0;
    end else begin
      for (int line = 0; line < LINES; line++) begin
        frame_tag[line] <= frame_tag_now[line];
        frame_sent[line] <= frame_sent_now[line] ||
            (take_decision && (out_line_tag[line] == frame_tag_now[line]));
      end
    end
  end

  // An end that is not the open frame's cannot happen; it is treated as needed
  always_comb begin
    for (int line = 0; line < LINES; line++) begin
      retract_needed[line] = frame_sent_now[line] || (end_tag[line] != frame_tag_now[line]);
    end
  end

  // Retract queues, one per line, bypassed when empty. A retract that is not needed
  // only enters an empty queue and is otherwise left out, which bounds the queue.
  for (genvar line = 0; line < LINES; line++) begin : g_retract
    assign retract_in[line].tag = end_tag[line];
    assign retract_in[line].first_decision = start_now[line] ? next_number : first_decision[line];
    assign retract_avail[line] = !retract_empty[line] || bad_end[line];
    assign retract_pick[line] = retract_empty[line] ? retract_in[line] : retract_head[line];
    assign retract_push[line] = bad_end[line] && !(retract_empty[line] && take_retract[line]) &&
        (retract_needed[line] || retract_empty[line]);
    assign retract_pop[line] = take_retract[line] && !retract_empty[line];

    rft_fifo #(
        .data_t(retract_t),
        .DEPTH (RETRACT_DEPTH)
    ) u_retract_fifo (
        .clk(clk),
        .rst_n(rst_n),
        .flush(1'b0),
        .push(retract_push[line]),
        .push_data(retract_in[line]),
        // The bound is checked on the count below
        /* verilator lint_off PINCONNECTEMPTY */
        .full(),
        /* verilator lint_on PINCONNECTEMPTY */
        .pop(retract_pop[line]),
        .pop_data(retract_head[line]),
        .empty(retract_empty[line]),
        .count(retract_count[line])
    );
  end

  assign take_retract[RFT_LINE_A] = out_free && retract_avail[RFT_LINE_A];
  assign take_retract[RFT_LINE_B] = out_free && retract_avail[RFT_LINE_B] &&
      !retract_avail[RFT_LINE_A];
  assign retract_line = take_retract[RFT_LINE_B];
  assign notify_take = out_free && !(|retract_avail) && !decision_avail && notify_valid;

  rft_dec_result #(
      .CFG(CFG),
      .ladder_t(ladder_t),
      .tail_t(tail_t),
      .ladder_req_t(ladder_req_t),
      .ladder_rsp_t(ladder_rsp_t)
  ) u_result (
      .clk(clk),
      .rst_n(rst_n),
      .stale(stale),
      .issue_spread_q(issue_spread_q),
      .tail_valid(tail_valid),
      .tail(tail),
      .ladder_req_valid(ladder_req_valid),
      .ladder_req_ready(ladder_req_ready),
      .ladder_req(ladder_req),
      .ladder_rsp_valid(ladder_rsp_valid),
      .ladder_rsp_ready(ladder_rsp_ready),
      .ladder_rsp(ladder_rsp),
      .notify_valid(notify_valid),
      .notify_spread(notify_spread),
      .notify_version(notify_version),
      .notify_ladder_valid(notify_ladder_valid),
      .notify_tags(notify_tags),
      .notify_take(notify_take)
  );

  // Output beats
  always_comb begin
    decision_beat.beat = RFT_BEAT_DECISION;
    decision_beat.spread = out_decision.spread;
    decision_beat.direction = out_decision.direction;
    decision_beat.price = out_decision.price;
    decision_beat.quantity = out_decision.quantity;

    retract_beat.beat = RFT_BEAT_RETRACT;
    retract_beat.line = retract_line;
    retract_beat.tag = retract_pick[retract_line].tag;
    retract_beat.reserved = '0;
    retract_beat.first_decision = retract_pick[retract_line].first_decision;

    notify_beat.beat = RFT_BEAT_NOTIFY;
    notify_beat.spread = notify_spread;
    notify_beat.version = notify_version;
    notify_beat.ladder_valid = notify_ladder_valid;
    notify_beat.reserved = '0;
  end

  // Output register, retracts then decisions then notifications
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axis_tvalid <= 1'b0;
      m_axis_tdata  <= '0;
      m_axis_tuser  <= '0;
    end else if (out_free) begin
      m_axis_tvalid <= (|take_retract) || take_decision || notify_take;
      if (|take_retract) begin
        m_axis_tdata <= retract_beat;
        m_axis_tuser <= '0;
      end else if (take_decision) begin
        m_axis_tdata <= decision_beat;
        m_axis_tuser <= {out_decision_tags, out_decision.number};
      end else if (notify_take) begin
        m_axis_tdata <= notify_beat;
        m_axis_tuser <= {notify_tags, RFT_DECNUM_W'(0)};
      end
    end
  end

  assign out_beat = rft_beat_e'(m_axis_tdata[RFT_AXIS_W-1-:2]);
  assign m_axis_tkeep = '1;
  assign m_axis_tlast = 1'b1;
  assign out_transfer = m_axis_tvalid && m_axis_tready;

  // Counters. The transfers and the admission depend on m_axis_tready, so every count is
  // registered here and the counters move a cycle after the event. The decisions made wait
  // with them, so both counts of a candidate stage land in the same cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counts <= '0;
    end else begin
      counts.decision <= made_count;
      counts.decision_dropped <= 2'(ordered_valid[0] && !admitted[0]) +
          2'(ordered_valid[1] && !admitted[1]);
      counts.retract <= out_transfer && (out_beat == RFT_BEAT_RETRACT);
      counts.notification <= out_transfer && (out_beat == RFT_BEAT_NOTIFY);
    end
  end

  // Stream handshake, queue bounds and retract latency
`ifndef SYNTHESIS
  property out_held;
    @(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid;
  endproperty
  property out_stable;
    @(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready |=> $stable(
        m_axis_tdata
    ) && $stable(
        m_axis_tuser
    );
  endproperty
  property decisions_bounded;
    @(posedge clk) disable iff (!rst_n)
        HELD_W'(queue_live) + HELD_W'(out_holds_decision) <= HELD_W'(QUEUE_DEPTH);
  endproperty
  property retract_bound(logic line);
    @(posedge clk) disable iff (!rst_n)
        retract_push[line] |-> (retract_count[line] < RETRACT_COUNT_W'(RETRACT_DEPTH)) &&
        (retract_needed[line] || retract_empty[line]);
  endproperty
  property end_tag_marked(logic line);
    @(posedge clk) disable iff (!rst_n)
        bad_end[line] |-> (end_tag[line] != '0) ##1 bad_tags[line][tag_index(
        $past(end_tag[line])
    )];
  endproperty
  // A tag that a start clears is carried by no job in the head or candidate stage
  logic [LINES-1:0][RFT_TAG_W-1:0] candidate_line_tag;
  assign candidate_line_tag[RFT_LINE_A] = candidate_tags.tag_a;
  assign candidate_line_tag[RFT_LINE_B] = candidate_tags.tag_b;
  property cleared_tag_idle(logic line);
    @(posedge clk) disable iff (!rst_n) start_now[line] && bad_tags[line][tag_index(
        start_tag[line]
    )] |-> !(head_valid && (head_tag[line] == start_tag[line])) &&
        !((candidate_fire != '0) && (candidate_line_tag[line] == start_tag[line]));
  endproperty
  property end_of_open_frame(logic line);
    @(posedge clk) disable iff (!rst_n) bad_end[line] |-> end_tag[line] == frame_tag_now[line];
  endproperty
  property retract_latency_a;
    @(posedge clk) disable iff (!rst_n)
        bad_end[RFT_LINE_A] && (&retract_empty) && m_axis_tready |=>
        m_axis_tvalid && (out_beat == RFT_BEAT_RETRACT) && (m_axis_tdata[61] == RFT_LINE_A);
  endproperty
  property retract_latency_b;
    @(posedge clk) disable iff (!rst_n)
        bad_end[RFT_LINE_B] && (&retract_empty) && m_axis_tready ##1 m_axis_tready |=>
        $past(
        m_axis_tvalid && (out_beat == RFT_BEAT_RETRACT) && (m_axis_tdata[61] == RFT_LINE_B)
    ) || (m_axis_tvalid && (out_beat == RFT_BEAT_RETRACT) && (m_axis_tdata[61] == RFT_LINE_B));
  endproperty
  // Fetched thresholds belong to the head's job. The issue arrives registered, so both
  // histories are a stage shorter than the distance from issue to head.
  logic [ISSUE_TO_HEAD-2:0]                   issue_history;
  logic [ISSUE_TO_HEAD-2:0][RFT_SPREAD_W-1:0] issue_spread_history;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_history <= '0;
      issue_spread_history <= '0;
    end else begin
      issue_history <= {issue_history[ISSUE_TO_HEAD-3:0], issue_valid_q};
      issue_spread_history <= {issue_spread_history[ISSUE_TO_HEAD-3:0], issue_spread_q};
    end
  end
  property threshold_aligned;
    @(posedge clk) disable iff (!rst_n)
        head_valid |-> issue_history[ISSUE_TO_HEAD-2] &&
        (issue_spread_history[ISSUE_TO_HEAD-2] == head.spread);
  endproperty
  property beat_known;
    @(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> (out_beat != rft_beat_e'(2'd0));
  endproperty
  assert property (out_held);
  assert property (out_stable);
  assert property (decisions_bounded);
  assert property (retract_bound(RFT_LINE_A));
  assert property (retract_bound(RFT_LINE_B));
  assert property (end_tag_marked(RFT_LINE_A));
  assert property (end_tag_marked(RFT_LINE_B));
  assert property (cleared_tag_idle(RFT_LINE_A));
  assert property (cleared_tag_idle(RFT_LINE_B));
  assert property (end_of_open_frame(RFT_LINE_A));
  assert property (end_of_open_frame(RFT_LINE_B));
  assert property (retract_latency_a);
  assert property (retract_latency_b);
  assert property (beat_known);
  assert property (threshold_aligned);
`endif

endmodule
