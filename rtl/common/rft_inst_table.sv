// One copy of the instrument table, written from the table access port. rft_recov keeps the
// copy that answers reads, and rft_rx, rft_book_kept and rft_syst keep their own, so that every
// copy takes each write in the same cycle. The decoded access and the entry before and after the
// write come out too, which lets the owner answer reads and see enable and channel changes.
module rft_inst_table
  import rft_pkg::*;
#(
    parameter rft_cfg_t CFG = RFT_CFG_CALENDAR,
    parameter type table_req_t = rft_table_req_t,
    localparam int unsigned INDEX_W = rft_clog2(CFG.instruments)
) (
    input logic clk,
    input logic rst_n,

    input logic       table_req_valid,
    input table_req_t table_req,

    // The table as it stands after every write up to the last cycle
    output rft_inst_entry_t [CFG.instruments-1:0] entries,

    // Decode of this cycle's request
    output logic access,  // addressed to the instrument table, read or write
    output logic in_range,  // index below the instrument count, word 0
    output logic write,  // a write that lands at the end of this cycle
    output logic [INDEX_W-1:0] index,  // the entry addressed, valid with in_range
    output rft_inst_entry_t old_entry,  // that entry now
    output rft_inst_entry_t new_entry  // that entry after the write
);

  assign access = table_req_valid && (table_req.target == RFT_TABLE_INSTRUMENT);
  assign in_range = (RFT_TABLE_INDEX_W + 1)'(table_req.index) <
      (RFT_TABLE_INDEX_W + 1)'(CFG.instruments) && (table_req.word == '0);
  assign write = access && table_req.write && in_range;
  assign index = table_req.index[INDEX_W-1:0];
  assign old_entry = entries[index];
  assign new_entry = rft_inst_write(old_entry, table_req.data, table_req.strobe);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entries <= '0;
    end else if (write) begin
      entries[index] <= new_entry;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  property request_known;
    @(posedge clk) disable iff (!rst_n) table_req_valid |-> !$isunknown(
        {table_req.target, table_req.write, table_req.index}
    );
  endproperty
  assert property (request_known);
`endif

endmodule
