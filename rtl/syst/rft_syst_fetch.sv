// Job pipeline from issue to the mirror responses. The job copies its spread
// definition, tags and ladder validity when it issues, reads every operand
// slot exactly RFT_JOB_READ_DELAY cycles later, and meets the corrected rows
// RFT_MIRROR_LAT cycles after that. The read delay equals the book write
// latency, which is why the job needs no forwarding from the update pipeline.
module rft_syst_fetch
  import rft_pkg::*;
#(
    parameter rft_cfg_t CFG = RFT_CFG_CALENDAR,
    parameter type row_t = rft_level_t[CFG.levels-1:0],
    parameter type mirror_rsp_t = struct packed {
      row_t bid;
      row_t ask;
      logic uncorrectable;
    },
    localparam int unsigned SLOTS = CFG.legs + 1
) (
    input logic clk,
    // The assertions' disable iff also samples the reset
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input rft_spread_def_t [CFG.spreads-1:0] spreads,

    input logic                    issue_valid,
    input logic [ CFG.spreads-1:0] issue_onehot,
    input logic [RFT_SPREAD_W-1:0] issue_spread,

    input logic      [CFG.instruments-1:0] stale,
    input rft_tags_t                       spec_tags,

    // Mirror reads
    output logic        [SLOTS-1:0]                 mirror_read,
    output logic        [SLOTS-1:0][RFT_INST_W-1:0] mirror_instrument,
    input  mirror_rsp_t [SLOTS-1:0]                 mirror_rsp,

    // Job at the first cell, in the cycle of the mirror responses
    output logic                               job_valid,
    output logic            [RFT_SPREAD_W-1:0] job_spread,
    output rft_tags_t                          job_tags,
    output logic            [   RFT_KINDS-1:0] job_ladder_valid,
    output logic                               job_kill,
    output rft_spread_def_t                    job_definition,

    // Validity at the second look, a cycle after the job reaches the first cell
    output logic [RFT_KINDS-1:0] job_late_valid
);

  localparam int unsigned FIRST_DEPTH = RFT_JOB_READ_DELAY;
  localparam int unsigned DEPTH = RFT_JOB_READ_DELAY + RFT_MIRROR_LAT;
  localparam int unsigned INST_INDEX_W = rft_clog2(CFG.instruments);

  typedef struct packed {
    logic [RFT_SPREAD_W-1:0] spread;
    rft_tags_t               tags;
    rft_spread_def_t         definition;
    logic [RFT_KINDS-1:0]    ladder_valid;
    logic [SLOTS-1:0]        slot_checked;
  } job_t;

  logic            [          DEPTH-1:0] valid_q;
  job_t            [          DEPTH-1:0] job_q;
  job_t                                  job_issue;
  logic            [CFG.instruments-1:0] stale_q;
  logic            [CFG.instruments-1:0] stale_before_q;
  logic            [CFG.instruments-1:0] stale_late_q;
  rft_spread_def_t                       definition_late_q;
  logic            [          SLOTS-1:0] unused_late_checked;
  logic            [      RFT_KINDS-1:0] ladder_valid;
  logic            [          SLOTS-1:0] slot_checked;
  logic            [          SLOTS-1:0] slot_error;

  // Copy at issue, with the ratios that the build puts in force
  always_comb begin
    job_issue = '0;
    job_issue.spread = issue_spread;
    job_issue.tags = spec_tags;
    for (int unsigned s = 0; s < CFG.spreads; s++) begin
      if (issue_onehot[s]) job_issue.definition = job_issue.definition | spreads[s];
    end
    job_issue.definition = rft_spread_in_force(job_issue.definition, CFG.ratio_build);
  end

  // An id beyond the instrument table has no book and counts as stale
  function automatic logic stale_in(input logic [CFG.instruments-1:0] map,
                                    input logic [RFT_INST_W-1:0] instrument);
    return (32'(instrument) >= CFG.instruments) || map[INST_INDEX_W'(instrument)];
  endfunction

  // Ladder validity and checked slots of a definition against a stale map. The enable bit
  // is the scheduler's business and goes unread here.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [RFT_KINDS+SLOTS-1:0] validity(input rft_spread_def_t definition,
                                                          input logic [CFG.instruments-1:0] map);
    logic [RFT_LEGS_MAX-1:0] leg_ok;
    logic [RFT_LEGS_MAX-1:0] leg_used;
    logic                    listed_ok;
    logic                    legs_ok;
    logic [   RFT_KINDS-1:0] kinds;
    logic [       SLOTS-1:0] checked;
    leg_ok   = '1;
    leg_used = '0;
    for (int unsigned k = 0; k < CFG.legs; k++) begin
      leg_used[k] = !CFG.ratio_build || (definition.ratio[k] != '0);
      leg_ok[k]   = !leg_used[k] || !stale_in(map, definition.leg[k]);
    end
    listed_ok = definition.listed_enable && !stale_in(map, definition.listed);
    legs_ok = &leg_ok && (|leg_used);

    kinds = '0;
    kinds[RFT_KIND_IN_BID] = legs_ok;
    kinds[RFT_KIND_IN_ASK] = legs_ok;
    kinds[RFT_KIND_CONS_BID] = legs_ok && listed_ok;
    kinds[RFT_KIND_CONS_ASK] = legs_ok && listed_ok;
    if (!CFG.ratio_build) begin
      kinds[RFT_KIND_OUT0_BID] = listed_ok && leg_ok[1];
      kinds[RFT_KIND_OUT0_ASK] = listed_ok && leg_ok[1];
      kinds[RFT_KIND_OUT1_BID] = listed_ok && leg_ok[0];
      kinds[RFT_KIND_OUT1_ASK] = listed_ok && leg_ok[0];
    end

    // Errors on the rows of a stale instrument are ignored
    for (int unsigned k = 0; k < CFG.legs; k++) checked[k] = leg_used[k] && leg_ok[k];
    checked[SLOTS-1] = listed_ok;
    return {kinds, checked};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Validity from the stale map as it stood at the start of the issue cycle. A change
  // bypassed into the issue cycle itself counts from the next job, because a replay write
  // entering in that cycle lands after this job's read.
  assign {ladder_valid, slot_checked} = validity(job_q[0].definition, stale_q);

  // A leg can also go stale while the job runs, when the message before the job fails its
  // integrity check. So the map is looked at again as the rows arrive, and a ladder must be
  // valid both times.
  always_ff @(posedge clk) begin
    stale_late_q <= stale;
    definition_late_q <= job_q[DEPTH-1].definition;
  end

  assign {job_late_valid, unused_late_checked} = validity(definition_late_q, stale_late_q);

  // Delay line
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_q <= '0;
    else valid_q <= {valid_q[DEPTH-2:0], issue_valid};
  end

  always_ff @(posedge clk) begin
    stale_before_q <= stale;
    if (issue_valid) stale_q <= stale_before_q;
    job_q[0] <= job_issue;
    job_q[1] <= job_q[0];
    job_q[1].ladder_valid <= ladder_valid;
    job_q[1].slot_checked <= slot_checked;
    for (int unsigned d = 2; d < DEPTH; d++) job_q[d] <= job_q[d-1];
  end

  // Operand reads, legs in slot order and then the listed spread
  always_comb begin
    for (int unsigned k = 0; k < CFG.legs; k++) begin
      mirror_read[k] = valid_q[FIRST_DEPTH-1];
      mirror_instrument[k] = job_q[FIRST_DEPTH-1].definition.leg[k];
    end
    mirror_read[SLOTS-1] = valid_q[FIRST_DEPTH-1] && job_q[FIRST_DEPTH-1].definition.listed_enable;
    mirror_instrument[SLOTS-1] = job_q[FIRST_DEPTH-1].definition.listed;
  end

  // Job at the first cell
  always_comb begin
    for (int unsigned k = 0; k < SLOTS; k++) begin
      slot_error[k] = mirror_rsp[k].uncorrectable && job_q[DEPTH-1].slot_checked[k];
    end
    job_valid = valid_q[DEPTH-1];
    job_spread = job_q[DEPTH-1].spread;
    job_tags = job_q[DEPTH-1].tags;
    job_ladder_valid = job_q[DEPTH-1].ladder_valid;
    job_kill = |slot_error;
    job_definition = job_q[DEPTH-1].definition;
  end

`ifndef SYNTHESIS
  // Every slot of a job is read in the same cycle
  reads_together_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      mirror_read[SLOTS-1] |-> &mirror_read[SLOTS-2:0]);
`endif

endmodule
