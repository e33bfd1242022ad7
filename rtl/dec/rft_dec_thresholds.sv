// Threshold table of the decision unit, with its table port and the fetch for the array head.
// A write reaches the flops WRITE_DELAY cycles after its request, the distance from a job's
// issue to its fetch, so every job compares with the thresholds in force in its issue cycle.
// A read is answered two cycles after its request and merges the writes still on their way.
module rft_dec_thresholds
  import rft_pkg::*;
#(
    parameter rft_cfg_t CFG = RFT_CFG_CALENDAR,
    parameter type table_req_t = rft_table_req_t,
    parameter type table_rsp_t = rft_table_rsp_t
) (
    input logic clk,
    // The assertions sample the reset in disable iff, which is not a synchronous reset
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input  logic       table_req_valid,
    input  table_req_t table_req,
    output logic       table_rsp_valid,
    output table_rsp_t table_rsp,

    // Issued spread a cycle after its issue, and both its directions registered in the cycle
    // its job reaches the head
    input  logic           [RFT_SPREAD_W-1:0] issue_spread_q,
    output rft_threshold_t [             1:0] threshold
);

  localparam int unsigned SPREADS = CFG.spreads;
  localparam int unsigned SPREAD_DELAY = rft_issue_to_head(CFG) - 3;
  // Entries {spread, direction}
  localparam int unsigned ENTRIES = 2 * SPREADS;
  localparam int unsigned ENTRY_W = rft_clog2(ENTRIES);
  // The issue reaches this unit a cycle late, so the writes keep the full distance from issue
  // to fetch while the spread line is a stage shorter
  localparam int unsigned WRITE_DELAY = rft_issue_to_head(CFG) - 1;

  typedef logic [RFT_TABLE_WORD_W-1:0] table_word_t;

  typedef struct packed {
    logic [ENTRY_W-1:0] entry;
    table_word_t        word;
    logic [31:0]        data;
    logic [3:0]         strobe;
  } table_write_t;

  // Table
  rft_threshold_t [     SPREADS-1:0][             1:0] thresholds;
  logic                                                table_hit;
  logic                                                table_in_range;
  logic           [ WRITE_DELAY-1:0]                   pending_valid;
  table_write_t   [ WRITE_DELAY-1:0]                   pending;
  table_write_t                                        applied;
  logic                                                access_valid;
  logic                                                access_write;
  logic                                                access_in_range;
  logic           [     ENTRY_W-1:0]                   access_entry;
  table_word_t                                         access_word;
  logic           [     SPREADS-1:0]                   access_select;
  logic           [            31:0]                   access_value;

  // Fetch
  logic           [SPREAD_DELAY-1:0][RFT_SPREAD_W-1:0] fetch_spread;
  logic           [     SPREADS-1:0]                   fetch_select;

  // Write delay line
  assign table_hit = table_req_valid && (table_req.target == RFT_TABLE_THRESHOLD);
  assign table_in_range = (32'(table_req.index) < ENTRIES);
  assign applied = pending[WRITE_DELAY-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_valid <= '0;
    end else begin
      pending_valid <= {
        pending_valid[WRITE_DELAY-2:0], table_hit && table_req.write && table_in_range
      };
    end
  end

  always_ff @(posedge clk) begin
    pending[0].entry  <= ENTRY_W'(table_req.index);
    pending[0].word   <= table_req.word;
    pending[0].data   <= table_req.data;
    pending[0].strobe <= table_req.strobe;
    for (int unsigned d = 1; d < WRITE_DELAY; d++) pending[d] <= pending[d-1];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned s = 0; s < SPREADS; s++) thresholds[s] <= '0;
    end else if (pending_valid[WRITE_DELAY-1]) begin
      for (int unsigned s = 0; s < SPREADS; s++) begin
        for (int unsigned d = 0; d < 2; d++) begin
          if (32'(applied.entry) == 2 * s + d) begin
            thresholds[s][d] <=
                rft_threshold_write(thresholds[s][d], applied.word, applied.data, applied.strobe);
          end
        end
      end
    end
  end

  // Reads and write answers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_valid    <= 1'b0;
      table_rsp_valid <= 1'b0;
    end else begin
      access_valid    <= table_hit;
      table_rsp_valid <= access_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (table_hit) begin
      access_write <= table_req.write;
      access_in_range <= table_in_range;
      access_entry <= ENTRY_W'(table_req.index);
      access_word <= table_req.word;
      for (int unsigned s = 0; s < SPREADS; s++) begin
        access_select[s] <= (32'(table_req.index[RFT_TABLE_INDEX_W-1:1]) == s);
      end
    end
  end

  always_comb begin
    rft_threshold_t [ 1:0] picked;
    rft_threshold_t        entry;
    logic           [31:0] value;
    picked = '0;
    for (int unsigned s = 0; s < SPREADS; s++) begin
      picked = picked | ({$bits(picked) {access_select[s]}} & thresholds[s]);
    end
    entry = picked[access_entry[0]];
    value = rft_threshold_read(entry, access_word);
    // Oldest first, so that the newest write of a byte wins
    for (int d = WRITE_DELAY - 1; d >= 0; d--) begin
      if (pending_valid[d] && access_in_range && (pending[d].entry == access_entry) &&
          (pending[d].word == access_word)) begin
        value = rft_merge_bytes(value, pending[d].data, pending[d].strobe);
      end
    end
    access_value =
        rft_threshold_read(rft_threshold_write(entry, access_word, value, 4'hF), access_word);
  end

  always_ff @(posedge clk) begin
    if (access_valid) begin
      table_rsp <= '0;
      if (!access_write) table_rsp.data <= access_value;
    end
  end

  // Fetch. The issued spread rides along until two cycles before the head, is decoded to
  // one-hot a cycle later and selects the thresholds into a register, so the 64-way select
  // never meets the compares and no select net drives every entry.
  always_ff @(posedge clk) begin
    fetch_spread[0] <= issue_spread_q;
    for (int unsigned d = 1; d < SPREAD_DELAY; d++) fetch_spread[d] <= fetch_spread[d-1];
    for (int unsigned s = 0; s < SPREADS; s++) begin
      fetch_select[s] <= (32'(fetch_spread[SPREAD_DELAY-1]) == s);
    end
  end

  always_ff @(posedge clk) begin
    rft_threshold_t [1:0] picked;
    picked = '0;
    for (int unsigned s = 0; s < SPREADS; s++) begin
      picked = picked | ({$bits(picked) {fetch_select[s]}} & thresholds[s]);
    end
    threshold <= picked;
  end

  // Every access answered two cycles later
`ifndef SYNTHESIS
  property table_answered;
    @(posedge clk) disable iff (!rst_n) table_hit |-> ##2 table_rsp_valid;
  endproperty
  property table_answer_asked;
    @(posedge clk) disable iff (!rst_n) table_rsp_valid |-> $past(
        table_hit, 2
    );
  endproperty
  assert property (table_answered);
  assert property (table_answer_asked);

  initial begin
    assert (SPREAD_DELAY >= 1)
    else $error("rft_dec_thresholds needs at least four cycles from issue to head");
  end
`endif

endmodule
