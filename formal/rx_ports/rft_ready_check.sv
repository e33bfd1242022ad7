// A line that is never back-pressured: ready low in reset and high from the first edge after it
module rft_ready_check (
    input logic clk,
    input logic rst_n,
    input logic ready
);

  logic past_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) past_ok <= 1'b0;
    else past_ok <= 1'b1;
  end

`ifndef SYNTHESIS
  ready_low_in_reset_a :
  assert property (@(posedge clk) !rst_n |-> !ready);
  ready_high_after_reset_a :
  assert property (@(posedge clk) disable iff (!rst_n) past_ok |-> ready);
`endif

`ifdef FORMAL
  always_comb begin
    ready_low_in_reset : assert (rst_n || !ready);
    if (rst_n) ready_high_after_reset : assert (!past_ok || ready);
  end
`endif

endmodule
