// Quantity-aligned walk of two or three ladders through the array, one level
// per cell and two stages per cell. Stage 1 takes the minimum of the front
// quantities, the price sum and every remainder in parallel. Stage 2 advances
// every input whose front is used up. A cell only carries the levels that
// the remaining cells can still reach, so cell k holds LEVELS - k of them.
// The first cell registers the input ladders and runs both of its stages in
// the next cycle, so every output keeps the timing of a cell that registers
// after stage 1.
module rft_syst_walk
  import rft_pkg::*;
#(
    parameter int unsigned LEVELS = RFT_LEVELS_MAX,
    parameter int unsigned INPUTS = 2,
    parameter int unsigned PRICE_W = RFT_PRICE_W,
    parameter logic [INPUTS-1:0] NEGATE = '0,
    localparam int unsigned LEVEL_W = PRICE_W + RFT_QTY_W
) (
    input logic clk,

    // Input ladders in the first cell, price above quantity in each level, and the inputs in use
    input logic [INPUTS-1:0][LEVELS-1:0][LEVEL_W-1:0] ladders,
    input logic [INPUTS-1:0]                          active,

    // Level k from stage 1 of cell k, level 0 after cell 0, and the whole ladder
    output rft_ladder_level_t [LEVELS-1:0] step_level,
    output rft_ladder_level_t              head_level,
    output rft_ladder_level_t [LEVELS-1:0] ladder
);

  // Levels carried from cell k to cell k + 1, and levels emitted up to cell k
  localparam int unsigned CARRY_TOTAL = LEVELS * (LEVELS - 1) / 2;
  localparam int unsigned EMITTED_TOTAL = LEVELS * (LEVELS + 1) / 2;

  function automatic int unsigned carry_offset(input int unsigned k);
    return k * (LEVELS - 1) - k * (k - 1) / 2;
  endfunction

  function automatic int unsigned emitted_offset(input int unsigned k);
    return k * (k + 1) / 2;
  endfunction

  logic              [       INPUTS-1:0][CARRY_TOTAL-1:0][LEVEL_W-1:0] carry;
  logic              [       LEVELS-2:0]                               carry_done;
  logic              [       LEVELS-2:0][     INPUTS-1:0]              carry_active;
  rft_ladder_level_t [EMITTED_TOTAL-1:0]                               emitted;

  for (genvar k = 0; k < LEVELS; k++) begin : g_cell
    localparam int unsigned DEPTH = LEVELS - k;

    logic              [      INPUTS-1:0][    DEPTH-1:0][LEVEL_W-1:0] front;
    logic                                                             done_in;
    logic              [      INPUTS-1:0]                             active_in;
    logic              [      INPUTS-1:0][RFT_QTY_W-1:0]              quantity;
    logic              [      INPUTS-1:0]                             at_min;
    logic              [      INPUTS-1:0]                             min_pick;
    logic              [   RFT_QTY_W-1:0]                             min_quantity;
    logic              [      INPUTS-1:0][RFT_QTY_W-1:0]              remainder;
    logic signed       [RFT_IPRICE_W-1:0]                             price;
    logic                                                             emit;
    rft_ladder_level_t                                                level;
    rft_ladder_level_t                                                stage_level;

    // The inputs come from ports of the unit in the calendar build. Registering them before
    // the compare leaves no path from a port through logic, so hold buffers on those inputs
    // cost no setup slack.
    if (k == 0) begin : g_entry
      logic [INPUTS-1:0][LEVELS-1:0][LEVEL_W-1:0] ladders_q;
      logic [INPUTS-1:0]                          active_q;

      always_ff @(posedge clk) begin
        ladders_q <= ladders;
        active_q  <= active;
      end

      assign front     = ladders_q;
      assign done_in   = 1'b0;
      assign active_in = active_q;
    end else begin : g_link
      for (genvar i = 0; i < INPUTS; i++) begin : g_input
        assign front[i] = carry[i][carry_offset(k-1)+:DEPTH];
      end
      assign done_in   = carry_done[k-1];
      assign active_in = carry_active[k-1];
    end

    // Minimum, remainders and price over the active inputs
    always_comb begin
      for (int unsigned i = 0; i < INPUTS; i++) quantity[i] = front[i][0][RFT_QTY_W-1:0];

      for (int unsigned i = 0; i < INPUTS; i++) begin
        at_min[i] = active_in[i];
        for (int unsigned j = 0; j < INPUTS; j++) begin
          if (j != i) at_min[i] = at_min[i] && (!active_in[j] || (quantity[i] <= quantity[j]));
        end
      end
      min_pick = at_min & ~(at_min - 1'b1);

      min_quantity = '0;
      for (int unsigned i = 0; i < INPUTS; i++) begin
        if (min_pick[i]) min_quantity = min_quantity | quantity[i];
      end

      for (int unsigned i = 0; i < INPUTS; i++) begin
        remainder[i] = '0;
        for (int unsigned j = 0; j < INPUTS; j++) begin
          if ((j != i) && min_pick[j]) remainder[i] = remainder[i] | (quantity[i] - quantity[j]);
        end
      end

      price = '0;
      for (int unsigned i = 0; i < INPUTS; i++) begin
        if (active_in[i] && NEGATE[i]) begin
          price = price - RFT_IPRICE_W'($signed(front[i][0][LEVEL_W-1:RFT_QTY_W]));
        end else if (active_in[i]) begin
          price = price + RFT_IPRICE_W'($signed(front[i][0][LEVEL_W-1:RFT_QTY_W]));
        end
      end

      emit = !done_in && (active_in != '0);
      for (int unsigned i = 0; i < INPUTS; i++)
      emit = emit && (!active_in[i] || (quantity[i] != '0));
      level = emit ? '{price: price, quantity: min_quantity} : '0;
    end

    // Stage 1 results, in the same cycle in the first cell
    if (k == 0) begin : g_level_now
      assign stage_level = level;
    end else begin : g_level_q
      always_ff @(posedge clk) stage_level <= level;
    end
    assign step_level[k] = stage_level;

    // Emitted levels so far
    if (k == 0) begin : g_first_emit
      rft_ladder_level_t emitted_q;
      always_ff @(posedge clk) emitted_q <= stage_level;
      assign emitted[0] = emitted_q;
    end else begin : g_emit
      rft_ladder_level_t [k-1:0] before_q;
      rft_ladder_level_t [  k:0] emitted_q;
      always_ff @(posedge clk) begin
        before_q  <= emitted[emitted_offset(k-1)+:k];
        emitted_q <= {stage_level, before_q};
      end
      assign emitted[emitted_offset(k)+:k+1] = emitted_q;
    end

    // Advance every input at the minimum
    if (k < LEVELS - 1) begin : g_advance
      logic [INPUTS-1:0][DEPTH-1:0][LEVEL_W-1:0] rest;
      logic [INPUTS-1:0][DEPTH-1:0][LEVEL_W-1:0] stage_rest;
      logic [INPUTS-1:0]                         stage_advance;
      logic                                      stage_done;
      logic [INPUTS-1:0]                         stage_active;

      always_comb begin
        for (int unsigned i = 0; i < INPUTS; i++) begin
          rest[i] = front[i];
          rest[i][0][RFT_QTY_W-1:0] = remainder[i];
        end
      end

      if (k == 0) begin : g_stage_now
        assign stage_rest    = rest;
        assign stage_advance = at_min;
        assign stage_done    = !emit;
        assign stage_active  = active_in;
      end else begin : g_stage_q
        always_ff @(posedge clk) begin
          stage_rest    <= rest;
          stage_advance <= at_min;
          stage_done    <= !emit;
          stage_active  <= active_in;
        end
      end

      logic [INPUTS-1:0][DEPTH-2:0][LEVEL_W-1:0] next_q;
      logic                                      next_done_q;
      logic [INPUTS-1:0]                         next_active_q;

      always_ff @(posedge clk) begin
        for (int unsigned i = 0; i < INPUTS; i++) begin
          for (int unsigned l = 0; l + 1 < DEPTH; l++) begin
            next_q[i][l] <= stage_advance[i] ? stage_rest[i][l+1] : stage_rest[i][l];
          end
        end
        next_done_q   <= stage_done;
        next_active_q <= stage_active;
      end

      for (genvar i = 0; i < INPUTS; i++) begin : g_carry
        assign carry[i][carry_offset(k)+:DEPTH-1] = next_q[i];
      end
      assign carry_done[k]   = next_done_q;
      assign carry_active[k] = next_active_q;
    end
  end

  assign head_level = emitted[0];
  assign ladder = emitted[emitted_offset(LEVELS-1)+:LEVELS];

`ifndef SYNTHESIS
  initial begin
    assert (LEVELS >= 2 && INPUTS >= 2 && INPUTS <= RFT_LEGS_MAX)
    else $error("rft_syst_walk needs at least two levels and two or three inputs");
  end
`endif

endmodule
