// Walk output order: inputs ordered one way for a whole window give a ladder ordered the same way
module rft_syst_walk_check
  import rft_pkg::*;
  import rft_order_check_pkg::*;
#(
    parameter int unsigned LEVELS = RFT_LEVELS_MAX,
    parameter int unsigned INPUTS = 2,
    parameter int unsigned PRICE_W = RFT_PRICE_W,
    parameter logic [INPUTS-1:0] NEGATE = '0,
    localparam int unsigned LEVEL_W = PRICE_W + RFT_QTY_W
) (
    input logic                                                    clk,
    input logic                                                    rst_n,
    input logic              [INPUTS-1:0][LEVELS-1:0][LEVEL_W-1:0] ladders,
    input logic              [INPUTS-1:0]                          active,
    input rft_ladder_level_t [LEVELS-1:0]                          ladder
);

  // Every stage of the walk fits in this many cycles
  localparam int unsigned WINDOW = 2 * LEVELS + 4;

  // Widen to the shared forms
  rft_check_legs_t                    legs;
  rft_ladder_t                        out;
  logic            [RFT_LEGS_MAX-1:0] used;
  logic            [RFT_LEGS_MAX-1:0] negate;

  always_comb begin
    legs = '0;
    out  = '0;
    for (int unsigned i = 0; i < INPUTS; i++) begin
      for (int unsigned j = 0; j < LEVELS; j++) begin
        legs[i][j].price = RFT_IPRICE_W'($signed(ladders[i][j][LEVEL_W-1:RFT_QTY_W]));
        legs[i][j].quantity = ladders[i][j][RFT_QTY_W-1:0];
      end
    end
    for (int unsigned j = 0; j < LEVELS; j++) out[j] = ladder[j];
  end

  assign used   = RFT_LEGS_MAX'(active);
  assign negate = RFT_LEGS_MAX'(NEGATE);

  // Inputs ordered in every cycle of the window, either way
  logic [WINDOW-1:0] bid_history_q;
  logic [WINDOW-1:0] ask_history_q;
  logic              bid_window;
  logic              ask_window;
  logic              bid_ordered;
  logic              ask_ordered;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bid_history_q <= '0;
      ask_history_q <= '0;
    end else begin
      bid_history_q <= {bid_history_q[WINDOW-2:0], inputs_formed(1'b0, legs, used, negate)};
      ask_history_q <= {ask_history_q[WINDOW-2:0], inputs_formed(1'b1, legs, used, negate)};
    end
  end

  assign bid_window  = &bid_history_q;
  assign ask_window  = &ask_history_q;
  assign bid_ordered = ladder_formed(1'b0, out);
  assign ask_ordered = ladder_formed(1'b1, out);

`ifndef SYNTHESIS
  walk_bid_ordered_a :
  assert property (@(posedge clk) disable iff (!rst_n) bid_window |-> bid_ordered);
  walk_ask_ordered_a :
  assert property (@(posedge clk) disable iff (!rst_n) ask_window |-> ask_ordered);
`endif

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      walk_bid_ordered : assert (!bid_window || bid_ordered);
      walk_ask_ordered : assert (!ask_window || ask_ordered);
    end
  end
`endif

endmodule
