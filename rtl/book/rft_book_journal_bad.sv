// Bad frame ends of the undo journal. They wait here until their rollback
// starts and are rolled back in the order in which they arrived, line A's
// first when both lines end bad in the same cycle.
module rft_book_journal_bad
  import rft_pkg::*;
(
    input logic clk,
    // The assertions' disable iff also samples the reset
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Only the tag and verdict of a frame end are needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input logic           a_end_valid,
    input rft_frame_end_t a_end,
    input logic           b_end_valid,
    input rft_frame_end_t b_end,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic                 waiting,
    output logic                 start_line,
    output logic [RFT_TAG_W-1:0] start_tag,
    input  logic                 start_pop
);

  localparam int unsigned BAD_DEPTH = 2;
  localparam int unsigned ORDER_DEPTH = 2 * BAD_DEPTH;
  localparam int unsigned ORDER_IDX_W = $clog2(ORDER_DEPTH);
  localparam int unsigned ORDER_W = $clog2(ORDER_DEPTH + 1);
  localparam int unsigned BAD_COUNT_W = $clog2(BAD_DEPTH + 1);

  logic [1:0]                  bad_push;
  logic [1:0]                  bad_kept;
  logic [1:0]                  bad_pop;
  logic [1:0]                  bad_empty;
  logic [1:0]                  bad_full;
  logic [1:0][  RFT_TAG_W-1:0] bad_tag;
  logic [1:0][BAD_COUNT_W-1:0] bad_count;

  assign bad_push = {b_end_valid && !b_end.good, a_end_valid && !a_end.good};

  for (genvar line = 0; line < 2; line++) begin : g_bad
    rft_fifo #(
        .data_t(logic [RFT_TAG_W-1:0]),
        .DEPTH (BAD_DEPTH)
    ) u_bad (
        .clk(clk),
        .rst_n(rst_n),
        .flush(1'b0),
        .push(bad_push[line]),
        .push_data((line == 0) ? a_end.tag : b_end.tag),
        .full(bad_full[line]),
        .pop(bad_pop[line]),
        .pop_data(bad_tag[line]),
        .empty(bad_empty[line]),
        .count(bad_count[line])
    );
  end

  // Arrival order of the waiting ends
  // The line of each waiting end is queued with the oldest in bit 0, and the
  // line FIFOs hold the tags. Ends of both lines in one cycle are queued A
  // first, and a pop and pushes in one cycle shift before they append.
  logic [ORDER_DEPTH-1:0] order;
  logic [    ORDER_W-1:0] order_count;
  logic [ORDER_DEPTH-1:0] order_next;
  logic [    ORDER_W-1:0] order_count_next;

  assign bad_kept = bad_push & ~bad_full;

  always_comb begin
    order_next = order;
    order_count_next = order_count;
    if (start_pop) begin
      order_next = order >> 1;
      order_count_next = order_count - 1'b1;
    end
    for (int unsigned line = 0; line < 2; line++) begin
      if (bad_kept[line]) begin
        order_next[order_count_next[ORDER_IDX_W-1:0]] = 1'(line);
        order_count_next = order_count_next + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order       <= '0;
      order_count <= '0;
    end else begin
      order       <= order_next;
      order_count <= order_count_next;
    end
  end

  assign waiting = bad_empty != 2'b11;
  assign start_line = order[0];
  assign start_tag = bad_tag[start_line];

  always_comb begin
    bad_pop = '0;
    bad_pop[start_line] = start_pop;
  end

`ifndef SYNTHESIS
  property bad_end_kept;
    @(posedge clk) disable iff (!rst_n) (bad_push & bad_full) == '0;
  endproperty
  property order_matches_fifos;
    @(posedge clk) disable iff (!rst_n)
        32'(order_count) == 32'(bad_count[RFT_LINE_A]) + 32'(bad_count[RFT_LINE_B]);
  endproperty
  property pop_when_waiting;
    @(posedge clk) disable iff (!rst_n) start_pop |-> waiting;
  endproperty
  assert property (bad_end_kept);
  assert property (order_matches_fifos);
  assert property (pop_when_waiting);

  // Rollback order
  // Each waiting end carries the cycle of its arrival, kept apart from the
  // order queue. The end that starts a rollback must be the oldest waiting,
  // and of two from one cycle, line A's.
  logic [31:0] now;
  logic [1:0][BAD_DEPTH-1:0][31:0] arrival;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now     <= '0;
      arrival <= '0;
    end else begin
      now <= now + 1'b1;
      for (int unsigned line = 0; line < 2; line++) begin
        if (bad_pop[line]) arrival[line][0] <= arrival[line][1];
        if (bad_kept[line]) begin
          if (bad_count[line] == BAD_COUNT_W'(bad_pop[line])) arrival[line][0] <= now;
          else arrival[line][1] <= now;
        end
      end
    end
  end

  property oldest_end_first;
    @(posedge clk) disable iff (!rst_n)
        start_pop && (bad_empty == 2'b00) |->
        ((start_line == RFT_LINE_A) ? (arrival[RFT_LINE_A][0] <= arrival[RFT_LINE_B][0]) :
         (arrival[RFT_LINE_B][0] < arrival[RFT_LINE_A][0]));
  endproperty
  assert property (oldest_end_first);
`endif

endmodule
