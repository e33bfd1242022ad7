// Consolidated order: walk inputs and the listed ladder ordered on one side for a whole window
// give a consolidated ladder ordered on that side
module rft_syst_cons_check
  import rft_pkg::*;
  import rft_order_check_pkg::*;
#(
    parameter int unsigned LEVELS = RFT_LEVELS_MAX,
    parameter int unsigned INPUTS = 2,
    parameter int unsigned PRICE_W = RFT_PRICE_W,
    parameter logic [INPUTS-1:0] NEGATE = '0,
    parameter logic ASK = 1'b0,
    localparam int unsigned LEVEL_W = PRICE_W + RFT_QTY_W
) (
    input logic                                                    clk,
    input logic                                                    rst_n,
    input logic              [INPUTS-1:0][LEVELS-1:0][LEVEL_W-1:0] ladders,
    input logic              [INPUTS-1:0]                          active,
    input rft_level_t        [LEVELS-1:0]                          listed,
    input rft_ladder_level_t [LEVELS-1:0]                          ladder
);

  // Every stage of the walk and the merge fits in this many cycles
  localparam int unsigned WINDOW = 2 * LEVELS + 4;

  // Widen to the shared forms
  rft_check_legs_t                    legs;
  rft_ladder_t                        listed_ladder;
  rft_ladder_t                        out;
  logic            [RFT_LEGS_MAX-1:0] used;
  logic            [RFT_LEGS_MAX-1:0] negate;

  always_comb begin
    legs = '0;
    listed_ladder = '0;
    out = '0;
    for (int unsigned i = 0; i < INPUTS; i++) begin
      for (int unsigned j = 0; j < LEVELS; j++) begin
        legs[i][j].price = RFT_IPRICE_W'($signed(ladders[i][j][LEVEL_W-1:RFT_QTY_W]));
        legs[i][j].quantity = ladders[i][j][RFT_QTY_W-1:0];
      end
    end
    for (int unsigned j = 0; j < LEVELS; j++) begin
      listed_ladder[j].price = RFT_IPRICE_W'($signed(listed[j].price));
      listed_ladder[j].quantity = listed[j].quantity;
      out[j] = ladder[j];
    end
  end

  assign used   = RFT_LEGS_MAX'(active);
  assign negate = RFT_LEGS_MAX'(NEGATE);

  // Inputs ordered on the merge's side in every cycle of the window
  logic [WINDOW-1:0] history_q;
  logic              window;
  logic              ordered;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) history_q <= '0;
    else
      history_q <= {
        history_q[WINDOW-2:0],
        inputs_formed(ASK, legs, used, negate) && ladder_formed(ASK, listed_ladder)
      };
  end

  assign window  = &history_q;
  assign ordered = ladder_formed(ASK, out);

`ifndef SYNTHESIS
  consolidated_ordered_a :
  assert property (@(posedge clk) disable iff (!rst_n) window |-> ordered);
`endif

`ifdef FORMAL
  always_comb begin
    if (rst_n) consolidated_ordered : assert (!window || ordered);
  end
`endif

endmodule
