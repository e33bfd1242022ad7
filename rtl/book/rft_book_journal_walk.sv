// Ring pointers and rollback walk of the undo journal. In normal operation
// the entries are read from the head ahead of retirement. A waiting bad end
// first lets the pipeline drain, then the walk reads back from the newest
// entry to the frame's oldest apply-class entry for the undo, and forward
// over the same range for the redo, which allocates the range again from its
// start.
module rft_book_journal_walk
  import rft_pkg::*;
  import rft_book_pkg::*;
#(
    parameter rft_cfg_t CFG = RFT_CFG_CALENDAR,
    localparam int unsigned IDX_W = rft_clog2(CFG.journal_depth),
    localparam int unsigned COUNT_W = $clog2(CFG.journal_depth + 1),
    localparam int unsigned TAGS = 2 ** CFG.tag_width,
    localparam int unsigned PREFETCH = 4,
    localparam int unsigned PREFETCH_W = $clog2(PREFETCH + 1)
) (
    input logic clk,
    // The assertions' disable iff also samples the reset
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Allocation and entry write
    input  logic                     alloc_valid,
    input  logic                     alloc_apply,
    input  rft_src_e                 alloc_source,
    input  logic                     alloc_line,
    input  logic     [RFT_TAG_W-1:0] alloc_tag,
    input  logic                     write_valid,
    output logic                     full,
    output logic                     spare,
    output logic     [    IDX_W-1:0] alloc_index,
    output logic     [    IDX_W-1:0] write_index,

    // Frame ends and verdicts; the cause of an end is not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                           a_end_valid,
    input rft_frame_end_t                 a_end,
    input logic                           b_end_valid,
    input rft_frame_end_t                 b_end,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic           [1:0][TAGS-1:0] ended,
    input logic           [1:0][TAGS-1:0] good,

    // Next bad end to roll back
    input logic                 bad_waiting,
    input logic                 start_line,
    input logic [RFT_TAG_W-1:0] start_tag,

    // Reads and the prefetch
    input  logic                  scan_issue,
    input  logic [PREFETCH_W-1:0] prefetch_count,
    input  logic [     IDX_W-1:0] front_index,
    input  logic                  retire_now,
    output logic                  issue,
    output logic [     IDX_W-1:0] read_index,
    output logic                  inflight,
    output logic [     IDX_W-1:0] inflight_index,
    output logic [     IDX_W-1:0] head_index,
    input  logic                  pop,

    // Walk
    input  logic                      cls_pending,
    input  logic                      pipe_idle,
    output rft_walk_e                 state,
    output logic                      normal,
    output logic                      hold,
    output logic                      rollback_start,
    output logic                      start_walk,
    output logic      [  COUNT_W-1:0] first_offset,
    output logic                      walk_line,
    output logic      [RFT_TAG_W-1:0] walk_tag
);

  localparam int unsigned DEPTH = CFG.journal_depth;

  function automatic logic [IDX_W-1:0] advance(input logic [IDX_W-1:0] index);
    return (index == IDX_W'(DEPTH - 1)) ? '0 : index + 1'b1;
  endfunction

  function automatic logic [IDX_W-1:0] retreat(input logic [IDX_W-1:0] index);
    return (index == '0) ? IDX_W'(DEPTH - 1) : index - 1'b1;
  endfunction

  // Distance from a to b going forward around the ring
  function automatic logic [COUNT_W-1:0] distance(input logic [IDX_W-1:0] a,
                                                  input logic [IDX_W-1:0] b);
    return (b >= a) ? COUNT_W'(b - a) : COUNT_W'(DEPTH - 32'(a) + 32'(b));
  endfunction

  function automatic logic [CFG.tag_width-1:0] tag_index(input logic [RFT_TAG_W-1:0] tag);
    return tag[CFG.tag_width-1:0];
  endfunction

  // Tags run from 1 to the largest value and then wrap to 1
  function automatic logic [CFG.tag_width-1:0] next_tag(input logic [RFT_TAG_W-1:0] tag);
    return (tag_index(tag) == '1) ? CFG.tag_width'(1) : tag_index(tag) + 1'b1;
  endfunction

  logic [COUNT_W-1:0]                used;
  logic [COUNT_W-1:0]                written;
  logic [  IDX_W-1:0]                walk_first;
  logic [COUNT_W-1:0]                walk_span;
  logic [COUNT_W-1:0]                reads_left;
  logic [COUNT_W-1:0]                pops_left;

  // Per line, the oldest apply-class entry of the youngest frame with one
  logic [        1:0][    IDX_W-1:0] first_index;
  logic [        1:0][RFT_TAG_W-1:0] first_tag;
  logic [        1:0]                first_valid;

  assign full   = used == COUNT_W'(DEPTH);
  assign spare  = used + 1'b1 < COUNT_W'(DEPTH);
  assign normal = (state == WALK_IDLE) && !bad_waiting;
  assign hold   = (state == WALK_BACK) || (state == WALK_SETTLE);

  // Reads run ahead of their use through a small FIFO, from the head in
  // normal operation and along the walk during a rollback. The replay scan
  // takes the port first.
  always_comb begin
    issue = 1'b0;
    if (32'(prefetch_count) + 32'(inflight) <= PREFETCH - 2) begin
      if (normal) issue = 32'(written) > 32'(prefetch_count) + 32'(inflight);
      else if (state == WALK_BACK || state == WALK_FORWARD) issue = reads_left != '0;
    end
    if (scan_issue) issue = 1'b0;
  end

  // Walk range of the next rollback
  logic [  IDX_W-1:0] start_first;
  logic [COUNT_W-1:0] start_span;
  logic               drained;

  assign start_walk = first_valid[start_line] && (first_tag[start_line] == start_tag);
  assign start_first = first_index[start_line];
  assign start_span = (alloc_index == start_first) ? COUNT_W'(DEPTH) : distance(
      start_first, alloc_index
  );
  assign first_offset = distance(head_index, start_first);
  assign drained = (!cls_pending || full) && pipe_idle && !inflight;
  assign rollback_start = (state == WALK_DRAIN) && drained;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state       <= WALK_IDLE;
      walk_line   <= 1'b0;
      walk_tag    <= '0;
      walk_first  <= '0;
      walk_span   <= '0;
      reads_left  <= '0;
      pops_left   <= '0;
      used        <= '0;
      written     <= '0;
      alloc_index <= '0;
      write_index <= '0;
      read_index  <= '0;
      head_index  <= '0;
    end else begin
      used    <= used + COUNT_W'(alloc_valid) - COUNT_W'(retire_now);
      written <= written + COUNT_W'(write_valid) - COUNT_W'(retire_now);
      if (alloc_valid) alloc_index <= advance(alloc_index);
      if (write_valid) write_index <= advance(write_index);
      if (retire_now) head_index <= advance(head_index);
      if (issue) begin
        read_index <= (state == WALK_BACK) ? retreat(read_index) : advance(read_index);
        reads_left <= reads_left - COUNT_W'(state == WALK_BACK || state == WALK_FORWARD);
      end
      if (pop && state inside {WALK_BACK, WALK_FORWARD}) pops_left <= pops_left - 1'b1;

      unique case (state)
        WALK_IDLE: begin
          if (bad_waiting) state <= WALK_DRAIN;
        end
        WALK_DRAIN: begin
          if (drained) begin
            walk_line <= start_line;
            walk_tag  <= start_tag;
            if (start_walk) begin
              state      <= WALK_BACK;
              walk_first <= start_first;
              walk_span  <= start_span;
              reads_left <= start_span;
              pops_left  <= start_span;
              read_index <= retreat(alloc_index);
            end else begin
              state <= WALK_FINISH;
            end
          end
        end
        WALK_BACK: begin
          if (pops_left == COUNT_W'(1) && pop) state <= WALK_SETTLE;
        end
        WALK_SETTLE: begin
          // The undo writes have landed, so the range is allocated again from its start
          if (pipe_idle) begin
            state       <= WALK_FORWARD;
            alloc_index <= walk_first;
            write_index <= walk_first;
            read_index  <= walk_first;
            used        <= used - walk_span;
            written     <= written - walk_span;
            reads_left  <= walk_span;
            pops_left   <= walk_span;
          end
        end
        WALK_FORWARD: begin
          if (pops_left == COUNT_W'(1) && pop) state <= WALK_FINISH;
        end
        WALK_FINISH: begin
          if (!cls_pending) begin
            state      <= WALK_IDLE;
            read_index <= head_index;
          end
        end
        default: state <= WALK_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight       <= 1'b0;
      inflight_index <= '0;
    end else begin
      inflight       <= issue;
      inflight_index <= read_index;
    end
  end

  // First apply-class entry of each line's youngest frame
  logic [1:0] end_good;
  logic [1:0][RFT_TAG_W-1:0] end_tag;

  logic [1:0] end_valid;
  logic [1:0] ended_good_now;

  assign end_valid = {b_end_valid, a_end_valid};
  assign end_good  = {b_end_valid && b_end.good, a_end_valid && a_end.good};
  assign end_tag   = {b_end.tag, a_end.tag};

  // Whether the allocated entry's frame has already ended good, counting an end in this
  // cycle and the clearing of a tag's old verdict by the end of the frame before it
  always_comb begin
    for (int unsigned line = 0; line < 2; line++) begin
      ended_good_now[line] = ended[line][tag_index(alloc_tag)] && good[line][tag_index(alloc_tag)];
      if (end_valid[line] && next_tag(end_tag[line]) == tag_index(alloc_tag)) begin
        ended_good_now[line] = 1'b0;
      end
      if (end_good[line] && end_tag[line] == alloc_tag) ended_good_now[line] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_index <= '0;
      first_tag   <= '0;
      first_valid <= '0;
    end else begin
      for (int unsigned line = 0; line < 2; line++) begin
        if (end_good[line] && first_tag[line] == end_tag[line]) first_valid[line] <= 1'b0;
        // The walk moves the other line's entries, so their first is found again on redo
        if (rollback_start && start_walk && (line != 32'(start_line)) && (distance(
                head_index, first_index[line]
            ) >= first_offset)) begin
          first_valid[line] <= 1'b0;
        end
        if (state == WALK_FINISH && !cls_pending && walk_line == 1'(line) &&
            first_tag[line] == walk_tag) begin
          first_valid[line] <= 1'b0;
        end
        // A new frame's first entry wins over the end of the previous one in the same cycle
        if (alloc_valid && alloc_apply && (alloc_source != RFT_SRC_DRAIN) &&
            (alloc_line == 1'(line)) && (!first_valid[line] || first_tag[line] != alloc_tag) &&
            !ended_good_now[line]) begin
          first_index[line] <= alloc_index;
          first_tag[line]   <= alloc_tag;
          first_valid[line] <= 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  property no_alloc_when_full;
    @(posedge clk) disable iff (!rst_n) !(alloc_valid && full);
  endproperty
  property writes_follow_allocation;
    @(posedge clk) disable iff (!rst_n) written <= used;
  endproperty
  property retire_in_order;
    @(posedge clk) disable iff (!rst_n) retire_now |-> front_index == head_index;
  endproperty
  property used_in_range;
    @(posedge clk) disable iff (!rst_n) 32'(used) <= DEPTH;
  endproperty
  property no_classifier_during_undo;
    @(posedge clk) disable iff (!rst_n) hold |-> !alloc_valid;
  endproperty
  assert property (no_alloc_when_full);
  assert property (writes_follow_allocation);
  assert property (retire_in_order);
  assert property (used_in_range);
  assert property (no_classifier_during_undo);

  // A counted bad end comes with tag 0, and its line never has a first entry
  // by then, because the line's kept end of the same run has cleared it
  property first_tag_nonzero;
    @(posedge clk) disable iff (!rst_n)
        (!first_valid[RFT_LINE_A] || first_tag[RFT_LINE_A] != '0) &&
        (!first_valid[RFT_LINE_B] || first_tag[RFT_LINE_B] != '0);
  endproperty
  property counted_end_not_walked;
    @(posedge clk) disable iff (!rst_n)
        rollback_start && (start_tag == '0) |-> !first_valid[start_line];
  endproperty
  assert property (first_tag_nonzero);
  assert property (counted_end_not_walked);
`endif

endmodule
