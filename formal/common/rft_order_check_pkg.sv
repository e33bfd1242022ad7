// Ladder order rules shared by the walk and merge checkers
package rft_order_check_pkg;
  import rft_pkg::*;

  // Leg ladders widened to implied prices, unused legs and levels left empty
  typedef rft_ladder_t [RFT_LEGS_MAX-1:0] rft_check_legs_t;

  // The ratio build scales prices by at most 3, so a leg price fits in two bits less
  localparam int unsigned RANGE_W = RFT_IPRICE_W - 2;

  function automatic logic in_range(input logic [RFT_IPRICE_W-1:0] price);
    return (price[RFT_IPRICE_W-1:RANGE_W-1] == '0) || (price[RFT_IPRICE_W-1:RANGE_W-1] == '1);
  endfunction

  function automatic logic ahead_of(input logic ask, input logic [RFT_IPRICE_W-1:0] a,
                                    input logic [RFT_IPRICE_W-1:0] b);
    return ask ? ($signed(a) < $signed(b)) : ($signed(a) > $signed(b));
  endfunction

  // Filled levels first and strictly ordered, then empty ones
  function automatic logic ladder_formed(input logic ask, input rft_ladder_t ladder);
    logic formed;
    formed = 1'b1;
    for (int unsigned j = 1; j < RFT_LEVELS_MAX; j++) begin
      if (ladder[j].quantity != '0) begin
        formed = formed && ladder[j-1].quantity != '0 &&
            ahead_of(ask, ladder[j-1].price, ladder[j].price);
      end
    end
    return formed;
  endfunction

  // Every used leg formed on one side after its negation, and every price in range
  function automatic logic inputs_formed(input logic ask, input rft_check_legs_t legs,
                                         input logic [RFT_LEGS_MAX-1:0] used,
                                         input logic [RFT_LEGS_MAX-1:0] negate);
    logic        formed;
    rft_ladder_t leg;
    formed = 1'b1;
    for (int unsigned i = 0; i < RFT_LEGS_MAX; i++) begin
      leg = legs[i];
      for (int unsigned j = 0; j < RFT_LEVELS_MAX; j++) begin
        if (negate[i]) leg[j].price = -legs[i][j].price;
      end
      if (used[i]) begin
        for (int unsigned j = 0; j < RFT_LEVELS_MAX; j++) begin
          formed = formed && in_range(leg[j].price);
        end
        formed = formed && ladder_formed(ask, leg);
      end
    end
    return formed;
  endfunction

endpackage
