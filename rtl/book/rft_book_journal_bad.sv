// Bad frame ends of the undo journal, which wait here until their rollback starts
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

  logic [1:0]                          bad_push;
  logic [1:0]                          bad_pop;
  logic [1:0]                          bad_empty;
  logic [1:0]                          bad_full;
  logic [1:0][          RFT_TAG_W-1:0] bad_tag;
  // Only the empty and full flags of the bad-end FIFOs are used
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0][$clog2(BAD_DEPTH+1)-1:0] bad_count;
  /* verilator lint_on UNUSEDSIGNAL */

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

  // Line A goes first
  assign waiting = bad_empty != 2'b11;
  assign start_line = bad_empty[RFT_LINE_A];
  assign start_tag = bad_tag[start_line];

  always_comb begin
    bad_pop = '0;
    bad_pop[start_line] = start_pop;
  end

`ifndef SYNTHESIS
  property bad_end_kept;
    @(posedge clk) disable iff (!rst_n) (bad_push & bad_full) == '0;
  endproperty
  assert property (bad_end_kept);
`endif

endmodule
