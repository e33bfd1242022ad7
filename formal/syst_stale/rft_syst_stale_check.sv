// Valid ladders use no stale instrument of the definition that their job took at issue,
// and every job leaves the tail once with that definition
module rft_syst_stale_check
  import rft_pkg::*;
#(
    parameter rft_cfg_t CFG = RFT_CFG_CALENDAR
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input rft_spread_def_t [    CFG.spreads-1:0] spreads,
    input logic            [CFG.instruments-1:0] stale,
    input logic                                  issue_valid,
    input logic            [   RFT_SPREAD_W-1:0] issue_spread,
    input logic                                  tail_valid,
    input rft_spread_def_t                       tail_definition,
    input logic            [      RFT_KINDS-1:0] tail_ladder_valid
);

  // Cycles from issue to the rows at the first cell, and to the tail
  localparam int unsigned ROWS_DELAY = RFT_JOB_READ_DELAY + RFT_MIRROR_LAT;
  localparam int unsigned TAIL_DELAY = ROWS_DELAY + (CFG.ratio_build ? 2 : 0) + 2 * CFG.levels + 1;
  localparam int unsigned SPREAD_INDEX_W = rft_clog2(CFG.spreads);
  localparam int unsigned INST_INDEX_W = rft_clog2(CFG.instruments);

  // An id beyond the instrument table counts as stale
  function automatic logic stale_in(input logic [CFG.instruments-1:0] map,
                                    input logic [RFT_INST_W-1:0] instrument);
    return (32'(instrument) >= CFG.instruments) || map[INST_INDEX_W'(instrument)];
  endfunction

  // Kinds that an instrument map rules out for one definition
  function automatic logic [RFT_KINDS-1:0] ruled_out(input rft_spread_def_t definition,
                                                     input logic [CFG.instruments-1:0] map);
    logic [RFT_LEGS_MAX-1:0] used;
    logic                    legs_stale;
    logic                    listed_stale;
    logic [   RFT_KINDS-1:0] kinds;
    for (int unsigned k = 0; k < RFT_LEGS_MAX; k++) begin
      used[k] = k < CFG.legs && (!CFG.ratio_build || definition.ratio[k] != '0);
    end
    legs_stale = 1'b0;
    for (int unsigned k = 0; k < RFT_LEGS_MAX; k++) begin
      legs_stale = legs_stale || (used[k] && stale_in(map, definition.leg[k]));
    end
    listed_stale = stale_in(map, definition.listed);

    kinds = '0;
    kinds[RFT_KIND_IN_BID] = legs_stale || used == '0;
    kinds[RFT_KIND_IN_ASK] = legs_stale || used == '0;
    kinds[RFT_KIND_CONS_BID] = legs_stale || used == '0 || listed_stale;
    kinds[RFT_KIND_CONS_ASK] = legs_stale || used == '0 || listed_stale;
    if (CFG.ratio_build) begin
      kinds[RFT_KIND_OUT0_BID] = 1'b1;
      kinds[RFT_KIND_OUT0_ASK] = 1'b1;
      kinds[RFT_KIND_OUT1_BID] = 1'b1;
      kinds[RFT_KIND_OUT1_ASK] = 1'b1;
    end else begin
      kinds[RFT_KIND_OUT0_BID] = listed_stale || stale_in(map, definition.leg[1]);
      kinds[RFT_KIND_OUT0_ASK] = listed_stale || stale_in(map, definition.leg[1]);
      kinds[RFT_KIND_OUT1_BID] = listed_stale || stale_in(map, definition.leg[0]);
      kinds[RFT_KIND_OUT1_ASK] = listed_stale || stale_in(map, definition.leg[0]);
    end
    return kinds;
  endfunction

  // The calendar build takes leg 0 minus leg 1 whatever the ratio registers hold
  function automatic rft_spread_def_t in_force(input rft_spread_def_t definition);
    rft_spread_def_t used;
    used = definition;
    if (!CFG.ratio_build) begin
      used.ratio[0] = RFT_RATIO_W'(1);
      used.ratio[1] = RFT_RATIO_W'(-1);
      used.ratio[2] = '0;
    end
    return used;
  endfunction

  // Jobs in flight, one slot per cycle since issue
  rft_spread_def_t                                      issued;
  logic            [CFG.instruments-1:0]                stale_q;
  logic            [     TAIL_DELAY-1:0]                job_q;
  rft_spread_def_t [     TAIL_DELAY-1:0]                definition_q;
  logic            [     TAIL_DELAY-1:0][RFT_KINDS-1:0] banned_q;
  logic            [      RFT_KINDS-1:0]                banned_late;

  assign issued = in_force(spreads[SPREAD_INDEX_W'(issue_spread)]);
  assign banned_late = ruled_out(definition_q[ROWS_DELAY-1], stale);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) job_q <= '0;
    else job_q <= {job_q[TAIL_DELAY-2:0], issue_valid};
  end

  always_ff @(posedge clk) begin
    stale_q <= stale;
    definition_q[0] <= issued;
    banned_q[0] <= ruled_out(issued, stale_q);
    for (int unsigned d = 1; d < TAIL_DELAY; d++) begin
      definition_q[d] <= definition_q[d-1];
      banned_q[d] <= banned_q[d-1];
    end
    banned_q[ROWS_DELAY] <= banned_q[ROWS_DELAY-1] | banned_late;
  end

  logic tail_expected;
  logic stale_unused;
  logic definition_kept;

  assign tail_expected = tail_valid == job_q[TAIL_DELAY-1];
  assign stale_unused = (tail_ladder_valid & banned_q[TAIL_DELAY-1]) == '0;
  assign definition_kept = tail_definition == definition_q[TAIL_DELAY-1];

`ifndef SYNTHESIS
  tail_follows_issue_a :
  assert property (@(posedge clk) disable iff (!rst_n) tail_expected);
  no_stale_instrument_a :
  assert property (@(posedge clk) disable iff (!rst_n) tail_valid |-> stale_unused);
  definition_at_issue_a :
  assert property (@(posedge clk) disable iff (!rst_n) tail_valid |-> definition_kept);
`endif

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      tail_follows_issue : assert (tail_expected);
      no_stale_instrument : assert (!tail_valid || stale_unused);
      definition_at_issue : assert (!tail_valid || definition_kept);
    end
  end
`endif

endmodule
