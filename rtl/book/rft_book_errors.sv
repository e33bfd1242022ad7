// Stale requests, scrub requests and ECC counter increments of the book unit.
// Several errors can be found in one cycle (the update pipeline, every mirror
// slot and the top-of-book read), so requests are kept as one bit per
// instrument and issued one per cycle, and counter increments wait in a small
// backlog.
module rft_book_errors
  import rft_pkg::*;
#(
    parameter rft_cfg_t CFG = RFT_CFG_CALENDAR,
    localparam int unsigned SLOTS = CFG.legs + 1,
    localparam int unsigned INST_ADDR_W = rft_clog2(CFG.instruments)
) (
    input logic clk,
    // The assertions' disable iff also samples the reset
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Events of the update pipeline
    input logic                   pipe_stale_ecc,
    input logic                   pipe_stale_integrity,
    input logic                   pipe_scrub,
    input logic [            1:0] pipe_corrected_count,
    input logic [INST_ADDR_W-1:0] pipe_instrument,

    // A rollback undid an entry that a replay had converted
    input logic                   undo_converted_valid,
    input logic [INST_ADDR_W-1:0] undo_converted_instrument,

    // Events of the mirror slots
    input logic [SLOTS-1:0]                  mirror_stale,
    input logic [SLOTS-1:0]                  mirror_scrub,
    input logic [SLOTS-1:0][            1:0] mirror_corrected,
    input logic [SLOTS-1:0][INST_ADDR_W-1:0] mirror_instrument,

    // Events of the top-of-book read
    input logic                   tob_corrected,
    input logic                   tob_uncorrectable,
    input logic [INST_ADDR_W-1:0] tob_instrument,
    input logic                   tob_scrub,
    input logic [INST_ADDR_W-1:0] tob_scrub_instrument,

    // Scrubs enter the pipeline when it has a free slot
    input  logic                   scrub_taken,
    output logic                   scrub_any,
    output logic [INST_ADDR_W-1:0] scrub_pick,

    output logic           stale_req_valid,
    output rft_stale_req_t stale_req,
    output logic           ecc_corrected,
    output logic           ecc_uncorrected
);

  localparam int unsigned INSTRUMENTS = CFG.instruments;
  localparam int unsigned EVENT_W = 8;

  localparam int unsigned GROUP = 16;
  localparam int unsigned GROUPS = (INSTRUMENTS + GROUP - 1) / GROUP;
  localparam int unsigned GROUP_W = rft_clog2(GROUP);

  // Lowest set bit of an instrument bitmap
  // We search in groups of 16 and then among the groups, so that no priority
  // chain runs across all instruments.
  function automatic logic [INST_ADDR_W-1:0] lowest(input logic [INSTRUMENTS-1:0] bits);
    logic        [GROUPS*GROUP-1:0]              padded;
    logic        [      GROUPS-1:0]              group_any;
    logic        [      GROUPS-1:0][GROUP_W-1:0] group_index;
    int unsigned                                 group;
    padded = '0;
    padded[INSTRUMENTS-1:0] = bits;
    group = 0;
    for (int g = GROUPS - 1; g >= 0; g--) begin
      group_any[g]   = padded[g*GROUP+:GROUP] != '0;
      group_index[g] = '0;
      for (int i = GROUP - 1; i >= 0; i--) begin
        if (padded[g*GROUP+i]) group_index[g] = GROUP_W'(i);
      end
      if (group_any[g]) group = g;
    end
    return INST_ADDR_W'(group * GROUP + 32'(group_index[group]));
  endfunction

  // Requests
  logic [INSTRUMENTS-1:0] pending_ecc;
  logic [INSTRUMENTS-1:0] pending_integrity;
  logic [INSTRUMENTS-1:0] pending_scrub;
  logic [INSTRUMENTS-1:0] next_ecc;
  logic [INSTRUMENTS-1:0] next_integrity;
  logic [INSTRUMENTS-1:0] next_scrub;
  logic [INST_ADDR_W-1:0] ecc_pick;
  logic [INST_ADDR_W-1:0] integrity_pick;

  assign ecc_pick = lowest(pending_ecc);
  assign integrity_pick = lowest(pending_integrity);

  // Scrub pick
  // The pick is registered so that the priority search stays off the path
  // into the master read address. A pick whose bit was cleared by the scrub
  // taken in the last cycle is not offered again.
  logic scrub_found;

  assign scrub_any = scrub_found && pending_scrub[scrub_pick];

  always_comb begin
    next_ecc       = pending_ecc;
    next_integrity = pending_integrity;
    next_scrub     = pending_scrub;
    if (pending_ecc != '0) next_ecc[ecc_pick] = 1'b0;
    else if (pending_integrity != '0) next_integrity[integrity_pick] = 1'b0;
    if (scrub_taken) next_scrub[scrub_pick] = 1'b0;

    if (pipe_stale_ecc) next_ecc[pipe_instrument] = 1'b1;
    if (pipe_stale_integrity) next_integrity[pipe_instrument] = 1'b1;
    if (undo_converted_valid) next_integrity[undo_converted_instrument] = 1'b1;
    if (pipe_scrub) next_scrub[pipe_instrument] = 1'b1;
    for (int unsigned k = 0; k < SLOTS; k++) begin
      if (mirror_stale[k]) next_ecc[mirror_instrument[k]] = 1'b1;
      if (mirror_scrub[k]) next_scrub[mirror_instrument[k]] = 1'b1;
    end
    if (tob_uncorrectable) next_ecc[tob_instrument] = 1'b1;
    if (tob_scrub) next_scrub[tob_scrub_instrument] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_ecc       <= '0;
      pending_integrity <= '0;
      pending_scrub     <= '0;
      scrub_found       <= 1'b0;
      scrub_pick        <= '0;
    end else begin
      scrub_found       <= pending_scrub != '0;
      scrub_pick        <= lowest(pending_scrub);
      pending_ecc       <= next_ecc;
      pending_integrity <= next_integrity;
      pending_scrub     <= next_scrub;
    end
  end

  // The request goes out straight from the pending bits, and rft_recov
  // registers it. rft_recov shows it on the stale map in the cycle after,
  // which leaves no path from this port to the map there.
  always_comb begin
    stale_req_valid = (pending_ecc != '0) || (pending_integrity != '0);
    if (pending_ecc != '0) begin
      stale_req = '{instrument: RFT_INST_W'(ecc_pick), cause: RFT_STALE_ECC};
    end else begin
      stale_req = '{instrument: RFT_INST_W'(integrity_pick), cause: RFT_STALE_INTEGRITY};
    end
  end

  // Counter backlog
  logic [EVENT_W-1:0] corrected_backlog;
  logic [EVENT_W-1:0] uncorrectable_backlog;
  logic [EVENT_W-1:0] corrected_events;
  logic [EVENT_W-1:0] uncorrectable_events;

  always_comb begin
    corrected_events = EVENT_W'(pipe_corrected_count) + EVENT_W'(tob_corrected);
    uncorrectable_events = EVENT_W'(pipe_stale_ecc) + EVENT_W'(tob_uncorrectable);
    for (int unsigned k = 0; k < SLOTS; k++) begin
      corrected_events = corrected_events + EVENT_W'(mirror_corrected[k][0]) +
          EVENT_W'(mirror_corrected[k][1]);
      uncorrectable_events = uncorrectable_events + EVENT_W'(mirror_stale[k]);
    end
  end

  assign ecc_corrected   = corrected_backlog != '0;
  assign ecc_uncorrected = uncorrectable_backlog != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corrected_backlog     <= '0;
      uncorrectable_backlog <= '0;
    end else begin
      corrected_backlog <= corrected_backlog + corrected_events - EVENT_W'(ecc_corrected);
      uncorrectable_backlog <= uncorrectable_backlog + uncorrectable_events -
          EVENT_W'(ecc_uncorrected);
    end
  end

`ifndef SYNTHESIS
  property no_backlog_overflow;
    @(posedge clk) disable iff (!rst_n) (corrected_backlog != '1) && (uncorrectable_backlog != '1);
  endproperty
  property one_request_per_cycle;
    @(posedge clk) disable iff (!rst_n) stale_req_valid |-> 32'(stale_req.instrument) < INSTRUMENTS;
  endproperty
  assert property (no_backlog_overflow);
  assert property (one_request_per_cycle);
`endif

endmodule
