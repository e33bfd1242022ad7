// Valid ladders use no stale instrument, and every job leaves the tail once
module rft_syst_stale_check
  import rft_pkg::*;
#(
    parameter rft_cfg_t CFG = RFT_CFG_CALENDAR
) (
    input logic                                clk,
    input logic                                rst_n,
    input rft_regs_t                           regs,
    input logic      [RFT_INSTRUMENTS_MAX-1:0] stale,
    input logic                                issue_valid,
    input logic      [       RFT_SPREAD_W-1:0] issue_spread,
    input logic                                tail_valid,
    input rft_tail_t                           tail
);

  // Cycles from issue to the rows at the first cell, and to the tail
  localparam int unsigned ROWS_DELAY = RFT_JOB_READ_DELAY + RFT_MIRROR_LAT;
  localparam int unsigned TAIL_DELAY = ROWS_DELAY + (CFG.ratio_build ? 2 : 0) + 2 * CFG.levels + 1;

  // Kinds that an instrument map rules out for one definition
  function automatic logic [RFT_KINDS-1:0] ruled_out(input rft_spread_def_t definition,
                                                     input logic [RFT_INSTRUMENTS_MAX-1:0] map);
    logic [RFT_LEGS_MAX-1:0] used;
    logic                    legs_stale;
    logic                    listed_stale;
    logic [   RFT_KINDS-1:0] kinds;
    for (int unsigned k = 0; k < RFT_LEGS_MAX; k++) begin
      used[k] = k < CFG.legs && (!CFG.ratio_build || definition.ratio[k] != '0);
    end
    legs_stale = 1'b0;
    for (int unsigned k = 0; k < RFT_LEGS_MAX; k++) begin
      legs_stale = legs_stale || (used[k] && map[definition.leg[k]]);
    end
    listed_stale = map[definition.listed];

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
      kinds[RFT_KIND_OUT0_BID] = listed_stale || map[definition.leg[1]];
      kinds[RFT_KIND_OUT0_ASK] = listed_stale || map[definition.leg[1]];
      kinds[RFT_KIND_OUT1_BID] = listed_stale || map[definition.leg[0]];
      kinds[RFT_KIND_OUT1_ASK] = listed_stale || map[definition.leg[0]];
    end
    return kinds;
  endfunction

  // Jobs in flight, one slot per cycle since issue
  logic            [RFT_INSTRUMENTS_MAX-1:0]                stale_q;
  logic            [         TAIL_DELAY-1:0]                job_q;
  rft_spread_def_t [         TAIL_DELAY-1:0]                definition_q;
  logic            [         TAIL_DELAY-1:0][RFT_KINDS-1:0] banned_q;
  logic            [          RFT_KINDS-1:0]                banned_late;

  assign banned_late = ruled_out(definition_q[ROWS_DELAY-1], stale);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) job_q <= '0;
    else job_q <= {job_q[TAIL_DELAY-2:0], issue_valid};
  end

  always_ff @(posedge clk) begin
    stale_q <= stale;
    definition_q[0] <= regs.spreads[issue_spread];
    banned_q[0] <= ruled_out(regs.spreads[issue_spread], stale_q);
    for (int unsigned d = 1; d < TAIL_DELAY; d++) begin
      definition_q[d] <= definition_q[d-1];
      banned_q[d] <= banned_q[d-1];
    end
    banned_q[ROWS_DELAY] <= banned_q[ROWS_DELAY-1] | banned_late;
  end

  logic tail_expected;
  logic stale_unused;

  assign tail_expected = tail_valid == job_q[TAIL_DELAY-1];
  assign stale_unused  = (tail.ladder_valid & banned_q[TAIL_DELAY-1]) == '0;

`ifndef SYNTHESIS
  tail_follows_issue_a :
  assert property (@(posedge clk) disable iff (!rst_n) tail_expected);
  no_stale_instrument_a :
  assert property (@(posedge clk) disable iff (!rst_n) tail_valid |-> stale_unused);
`endif

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      tail_follows_issue : assert (tail_expected);
      no_stale_instrument : assert (!tail_valid || stale_unused);
    end
  end
`endif

endmodule
