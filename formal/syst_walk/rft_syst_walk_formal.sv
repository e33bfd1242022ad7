// Proof harness of the walk and merge of one implied ladder, every input free after a reset
module rft_syst_walk_formal
  import rft_pkg::*;
  import rft_order_check_pkg::*;
#(
    parameter int unsigned LEVELS = 3,
    parameter int unsigned INPUTS = 2,
    parameter int unsigned PRICE_W = RFT_PRICE_W,
    parameter logic [INPUTS-1:0] NEGATE = 2'b10,
    parameter logic ASK = 1'b0,
    localparam int unsigned LEVEL_W = PRICE_W + RFT_QTY_W
) (
    input logic                                             clk,
    input logic       [INPUTS-1:0][LEVELS-1:0][LEVEL_W-1:0] ladders,
    input logic       [INPUTS-1:0]                          active,
    input rft_level_t [LEVELS-1:0]                          listed
);

  // Reset in the first cycle only, the pipeline itself starts from any state
  logic rst_n = 1'b0;
  always_ff @(posedge clk) rst_n <= 1'b1;

  rft_ladder_level_t [LEVELS-1:0] steps;
  rft_ladder_level_t              head;
  rft_ladder_level_t [LEVELS-1:0] implied;
  rft_ladder_level_t [LEVELS-1:0] consolidated;

  rft_syst_walk #(
      .LEVELS (LEVELS),
      .INPUTS (INPUTS),
      .PRICE_W(PRICE_W),
      .NEGATE (NEGATE)
  ) u_walk (
      .clk(clk),
      .ladders(ladders),
      .active(active),
      .step_level(steps),
      .head_level(head),
      .ladder(implied)
  );

  rft_syst_merge #(
      .LEVELS(LEVELS),
      .ASK(ASK)
  ) u_merge (
      .clk(clk),
      .listed(listed),
      .step_level(steps),
      .ladder(consolidated)
  );

  rft_syst_walk_check #(
      .LEVELS (LEVELS),
      .INPUTS (INPUTS),
      .PRICE_W(PRICE_W),
      .NEGATE (NEGATE)
  ) u_walk_check (
      .clk(clk),
      .rst_n(rst_n),
      .ladders(ladders),
      .active(active),
      .ladder(implied)
  );

  rft_syst_cons_check #(
      .LEVELS(LEVELS),
      .INPUTS(INPUTS),
      .PRICE_W(PRICE_W),
      .NEGATE(NEGATE),
      .ASK(ASK)
  ) u_cons_check (
      .clk(clk),
      .rst_n(rst_n),
      .ladders(ladders),
      .active(active),
      .listed(listed),
      .ladder(consolidated)
  );

  // Helper assertions for the induction, one set per walk cell and merge step. Each looks
  // only two cycles back, so no step has to add up more than one cell's legs. Only the
  // proof uses them.
`ifdef FORMAL
  localparam int unsigned WINDOW = 2 * LEVELS + 4;

  function automatic int unsigned emitted_offset(input int unsigned k);
    return k * (k + 1) / 2;
  endfunction

  function automatic int unsigned queue_depth(input int unsigned m);
    return (m + 1 < LEVELS - m) ? m + 1 : LEVELS - m;
  endfunction

  function automatic int unsigned queue_offset(input int unsigned m);
    int unsigned offset;
    offset = 0;
    for (int unsigned i = 0; i < m; i++) offset += queue_depth(i);
    return offset;
  endfunction

  function automatic int unsigned listed_offset(input int unsigned m);
    return m * LEVELS - m * (m - 1) / 2;
  endfunction

  function automatic int unsigned merged_offset(input int unsigned m);
    return m * (m - 1) / 2;
  endfunction

  // Either nothing to compare or a strictly ahead of b
  function automatic logic leads(input logic ask, input rft_ladder_level_t a,
                                 input rft_ladder_level_t b);
    return b.quantity == '0 || (a.quantity != '0 && ahead_of(ask, a.price, b.price));
  endfunction

  logic [       1:0][WINDOW-1:0] walk_history;
  logic [WINDOW-1:0]             cons_history;

  assign walk_history = {u_walk_check.ask_history_q, u_walk_check.bid_history_q};
  assign cons_history = u_cons_check.history_q;

  // The consolidated window implies the walk window on the same side
  always_comb begin
    if (rst_n) cons_implies_walk : assert ((cons_history & ~walk_history[ASK]) == '0);
  end

  // Walk: front of cell k formed, its level behind the one before, levels so far formed
  rft_ladder_level_t [LEVELS-1:0] step_q;
  always_ff @(posedge clk) step_q <= steps;

  for (genvar side = 0; side < 2; side++) begin : g_side
    for (genvar k = 1; k < LEVELS; k++) begin : g_cell
      localparam int unsigned DEPTH = LEVELS - k;

      logic            [INPUTS-1:0][DEPTH-1:0][LEVEL_W-1:0] front;
      logic            [INPUTS-1:0]                         active_in;
      rft_check_legs_t                                      front_legs;
      rft_ladder_t                                          emitted_so_far;
      logic                                                 front_formed;

      assign front = u_walk.g_cell[k].front;
      assign active_in = u_walk.g_cell[k].active_in;

      always_comb begin
        front_legs = '0;
        for (int unsigned i = 0; i < INPUTS; i++) begin
          for (int unsigned j = 0; j < DEPTH; j++) begin
            front_legs[i][j].price = RFT_IPRICE_W'($signed(front[i][j][LEVEL_W-1:RFT_QTY_W]));
            front_legs[i][j].quantity = front[i][j][RFT_QTY_W-1:0];
          end
        end
        emitted_so_far = '0;
        for (int unsigned j = 0; j < k; j++) begin
          emitted_so_far[j] = u_walk.emitted[emitted_offset(k-1)+j];
        end
      end

      assign front_formed = inputs_formed(
          1'(side), front_legs, RFT_LEGS_MAX'(active_in), RFT_LEGS_MAX'(NEGATE)
      );

      always_comb begin
        if (rst_n && walk_history[side][2*k-1]) begin
          cell_front_formed : assert (u_walk.g_cell[k].done_in || front_formed);
          cell_level_behind : assert (leads(1'(side), step_q[k-1], u_walk.g_cell[k].level));
          cell_emitted_formed : assert (ladder_formed(1'(side), emitted_so_far));
        end
      end
    end
  end

  // Merge: implied queue and listed rest formed, the queue ahead of the next implied
  // level, and the levels merged so far formed and ahead of both fronts
  for (genvar m = 0; m < LEVELS; m++) begin : g_step
    localparam int unsigned QUEUE_DEPTH = queue_depth(m);
    localparam int unsigned LISTED_DEPTH = LEVELS - m;

    rft_ladder_t       queue_ladder;
    rft_ladder_t       listed_ladder;
    rft_ladder_t       merged_ladder;
    logic              queue_ahead;
    logic              queue_prefix;

    // Next implied level, the walk's cell m + 1 in this cycle
    rft_ladder_level_t next_level;
    if (m + 1 < LEVELS) begin : g_next
      assign next_level = u_walk.g_cell[m+1].level;
    end else begin : g_last
      assign next_level = '0;
    end

    always_comb begin
      queue_ladder = '0;
      queue_prefix = 1'b1;
      for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
        if (u_merge.queue_valid[queue_offset(m)+i]) begin
          queue_ladder[i] = u_merge.queue[queue_offset(m)+i];
        end
        if (i > 0 && u_merge.queue_valid[queue_offset(m)+i]) begin
          queue_prefix = queue_prefix && u_merge.queue_valid[queue_offset(m)+i-1];
        end
      end
      listed_ladder = '0;
      for (int unsigned i = 0; i < LISTED_DEPTH; i++) begin
        listed_ladder[i].price =
            RFT_IPRICE_W'($signed(u_merge.listed_left[listed_offset(m)+i].price));
        listed_ladder[i].quantity = u_merge.listed_left[listed_offset(m)+i].quantity;
      end
      merged_ladder = '0;
      for (int unsigned i = 0; i < m; i++) merged_ladder[i] = u_merge.merged[merged_offset(m)+i];
      queue_ahead = 1'b1;
      for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
        if (u_merge.queue_valid[queue_offset(m)+i]) begin
          queue_ahead = queue_ahead && leads(ASK, queue_ladder[i], next_level);
        end
      end
    end

    always_comb begin
      if (rst_n) step_queue_prefix : assert (queue_prefix);
      if (rst_n && cons_history[2*m+1]) begin
        step_queue_formed : assert (ladder_formed(ASK, queue_ladder));
        step_listed_formed : assert (ladder_formed(ASK, listed_ladder));
        step_queue_ahead : assert (queue_ahead);
        if (m > 0) begin
          step_merged_formed : assert (ladder_formed(ASK, merged_ladder));
          step_merged_before_queue : assert (leads(ASK, merged_ladder[m-1], queue_ladder[0]));
          step_merged_before_listed : assert (leads(ASK, merged_ladder[m-1], listed_ladder[0]));
        end
      end
    end
  end
`endif

endmodule
