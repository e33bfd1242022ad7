// Ratio normalisation of one leg side for the ratio build. Quantities are
// divided by the absolute ratio and prices multiplied by the signed ratio over
// two cycles, and levels whose quantity divides down to zero are squeezed out
// so that the walk never meets a hole. A leg with ratio 0 comes out empty and
// the walk leaves it out.
module rft_syst_norm
  import rft_pkg::*;
#(
    parameter int unsigned LEVELS = RFT_LEVELS_MAX,
    localparam int unsigned LEVEL_W = RFT_IPRICE_W + RFT_QTY_W,
    localparam int unsigned POSITION_W = $clog2(LEVELS + 1)
) (
    input logic clk,

    input rft_level_t [     LEVELS-1:0] side,
    input logic       [RFT_RATIO_W-1:0] ratio,

    // Two cycles later, the ladder from the flops of the second stage
    output logic [     LEVELS-1:0][LEVEL_W-1:0] ladder,
    output logic [RFT_PRICE_W-1:0]              front_price
);

  localparam int unsigned HALF_W = RFT_QTY_W / 2;

  // Division by 3 in radix 4, two quotient bits per step
  function automatic logic [HALF_W+1:0] divide_by_three(input logic [1:0] remainder_in,
                                                        input logic [HALF_W-1:0] digits);
    logic [HALF_W-1:0] quotient;
    logic [       1:0] remainder;
    logic [       3:0] partial;
    remainder = remainder_in;
    for (int i = HALF_W / 2 - 1; i >= 0; i--) begin
      partial = {remainder, digits[2*i+:2]};
      case (partial)
        4'd0, 4'd1, 4'd2: quotient[2*i+:2] = 2'd0;
        4'd3, 4'd4, 4'd5: quotient[2*i+:2] = 2'd1;
        4'd6, 4'd7, 4'd8: quotient[2*i+:2] = 2'd2;
        default: quotient[2*i+:2] = 2'd3;
      endcase
      case (partial)
        4'd0, 4'd3, 4'd6, 4'd9: remainder = 2'd0;
        4'd1, 4'd4, 4'd7, 4'd10: remainder = 2'd1;
        default: remainder = 2'd2;
      endcase
    end
    return {remainder, quotient};
  endfunction

  logic       [            2:0]                   magnitude;
  logic                                           negative;
  logic                                           used;
  logic       [     LEVELS-1:0]                   keep;
  logic       [     LEVELS-1:0][  POSITION_W-1:0] position;
  logic       [     LEVELS-1:0][RFT_IPRICE_W-1:0] scaled;
  logic       [     LEVELS-1:0][   RFT_QTY_W-1:0] shifted;
  logic       [     LEVELS-1:0][      HALF_W+1:0] upper;
  logic       [RFT_PRICE_W-1:0]                   front;

  // The side comes from the mirror ports. It is registered before the first stage, so that
  // no path runs from a port through the multiply and the division, and the ladder leaves
  // the second stage without a flop of its own to keep the latency.
  rft_level_t [     LEVELS-1:0]                   side_q;
  logic       [RFT_RATIO_W-1:0]                   ratio_q;

  always_ff @(posedge clk) begin
    side_q  <= side;
    ratio_q <= ratio;
  end

  // Scale, keep flags and upper half of the division
  always_comb begin
    negative = ratio_q[RFT_RATIO_W-1];
    magnitude = negative ? 3'(-$signed(ratio_q)) : ratio_q;
    used = (ratio_q != '0);

    for (int unsigned l = 0; l < LEVELS; l++) begin
      keep[l] = used && (side_q[l].quantity != '0) && (side_q[l].quantity >= RFT_QTY_W'(magnitude));
      case (magnitude)
        3'd2: scaled[l] = RFT_IPRICE_W'($signed(side_q[l].price)) <<< 1;
        3'd3:
        scaled[l] = RFT_IPRICE_W'($signed(side_q[l].price)) +
            (RFT_IPRICE_W'($signed(side_q[l].price)) <<< 1);
        3'd4: scaled[l] = RFT_IPRICE_W'($signed(side_q[l].price)) <<< 2;
        default: scaled[l] = RFT_IPRICE_W'($signed(side_q[l].price));
      endcase
      case (magnitude)
        3'd2: shifted[l] = side_q[l].quantity >> 1;
        3'd4: shifted[l] = side_q[l].quantity >> 2;
        default: shifted[l] = side_q[l].quantity;
      endcase
      upper[l] = divide_by_three(2'd0, side_q[l].quantity[RFT_QTY_W-1:HALF_W]);
    end

    for (int unsigned l = 0; l < LEVELS; l++) begin
      position[l] = '0;
      for (int unsigned i = 0; i < l; i++) position[l] = position[l] + POSITION_W'(keep[i]);
    end

    front = '0;
    for (int i = LEVELS - 1; i >= 0; i--) begin
      if (keep[i]) front = side_q[i].price;
    end
  end

  logic [     LEVELS-1:0]                   keep_q;
  logic [     LEVELS-1:0][  POSITION_W-1:0] position_q;
  logic [     LEVELS-1:0][RFT_IPRICE_W-1:0] scaled_q;
  logic [     LEVELS-1:0][   RFT_QTY_W-1:0] shifted_q;
  logic [     LEVELS-1:0][      HALF_W+1:0] upper_q;
  logic                                     thirds_q;
  logic                                     negative_q;
  logic [RFT_PRICE_W-1:0]                   front_q;

  always_ff @(posedge clk) begin
    keep_q     <= keep;
    position_q <= position;
    scaled_q   <= scaled;
    shifted_q  <= shifted;
    upper_q    <= upper;
    thirds_q   <= (magnitude == 3'd3);
    negative_q <= negative;
    front_q    <= front;
  end

  // Lower half of the division, sign and squeeze
  logic [LEVELS-1:0][RFT_QTY_W-1:0] quantity;
  logic [LEVELS-1:0][   HALF_W-1:0] lower;
  logic [LEVELS-1:0][          1:0] unused_remainder;
  logic [LEVELS-1:0][  LEVEL_W-1:0] level;
  logic [LEVELS-1:0][  LEVEL_W-1:0] squeezed;

  always_comb begin
    for (int unsigned l = 0; l < LEVELS; l++) begin
      {unused_remainder[l], lower[l]} =
          divide_by_three(upper_q[l][HALF_W+1:HALF_W], shifted_q[l][HALF_W-1:0]);
      quantity[l] = thirds_q ? {upper_q[l][HALF_W-1:0], lower[l]} : shifted_q[l];
      level[l] = {negative_q ? -scaled_q[l] : scaled_q[l], quantity[l]};
    end

    for (int unsigned i = 0; i < LEVELS; i++) begin
      squeezed[i] = '0;
      for (int unsigned l = i; l < LEVELS; l++) begin
        if (keep_q[l] && (position_q[l] == POSITION_W'(i))) squeezed[i] = squeezed[i] | level[l];
      end
    end
  end

  assign ladder = squeezed;
  assign front_price = front_q;

endmodule
