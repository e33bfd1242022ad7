// Kept snapshot sequences. An accepted snapshot keeps its S for its
// instrument, and a later apply at or below that S is held. The sequence RAM
// is read for every entering apply, and in the other cycles by a sweep that
// drops a kept S once C has passed it, so that no comparison ever spans more
// than 2^31. The sweep takes each instrument's channel from our own copy of
// the instrument table, written from the table access port.
module rft_book_kept
  import rft_pkg::*;
#(
    parameter rft_cfg_t CFG = RFT_CFG_CALENDAR,
    parameter type table_req_t = rft_table_req_t,
    localparam int unsigned INST_ADDR_W = rft_clog2(CFG.instruments)
) (
    input logic clk,
    input logic rst_n,

    // Only the commit points are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input rft_channel_state_t [RFT_CHANNELS_MAX-1:0] channel_state,
    /* verilator lint_on UNUSEDSIGNAL */

    // Instrument table writes, for the channel copy
    input logic       table_req_valid,
    input table_req_t table_req,

    input logic                   apply_valid,
    input logic [INST_ADDR_W-1:0] apply_instrument,
    input logic [  RFT_SEQ_W-1:0] apply_seq,

    input logic                   snap_valid,
    input logic [INST_ADDR_W-1:0] snap_instrument,
    input logic [  RFT_SEQ_W-1:0] snap_seq,

    // Two cycles after the apply entered
    output logic held
);

  localparam int unsigned INSTRUMENTS = CFG.instruments;

  logic [  INSTRUMENTS-1:0] kept;
  logic [  INST_ADDR_W-1:0] read_addr;
  logic [    RFT_SEQ_W-1:0] kept_seq;
  logic [  INST_ADDR_W-1:0] sweep_index;
  logic                     s1_sweep;
  logic [  INST_ADDR_W-1:0] s1_sweep_index;
  logic [RFT_CHANNEL_W-1:0] s1_sweep_channel;
  logic                     s1_sweep_overwritten;
  logic                     s1_kept;
  logic [    RFT_SEQ_W-1:0] s1_seq;
  logic                     s1_held;
  logic                     sweep_clear;

  assign read_addr = apply_valid ? apply_instrument : sweep_index;

  // Instrument table copy
  rft_inst_entry_t [INSTRUMENTS-1:0] instruments;

  rft_inst_table #(
      .CFG(CFG),
      .table_req_t(table_req_t)
  ) u_instruments (
      .clk(clk),
      .rst_n(rst_n),
      .table_req_valid(table_req_valid),
      .table_req(table_req),
      .entries(instruments),
      // Only the owner answers reads, so the decode is not needed here
      /* verilator lint_off PINCONNECTEMPTY */
      .access(),
      .in_range(),
      .write(),
      .index(),
      .old_entry(),
      .new_entry()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  rft_ram_1r1w #(
      .DEPTH(INSTRUMENTS),
      .WIDTH(RFT_SEQ_W)
  ) u_seq (
      .clk(clk),
      .write_enable(snap_valid),
      .write_addr(snap_instrument),
      .write_data(snap_seq),
      .read_enable(1'b1),
      .read_addr(read_addr),
      .read_data(kept_seq)
  );

  assign s1_held = s1_kept && rft_seq_le(s1_seq, kept_seq, CFG.seq_width);
  assign sweep_clear = s1_sweep && !s1_sweep_overwritten && rft_seq_lt(
      kept_seq, channel_state[s1_sweep_channel].commit, CFG.seq_width
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept <= '0;
      sweep_index <= '0;
      s1_sweep <= 1'b0;
      s1_sweep_index <= '0;
      s1_sweep_overwritten <= 1'b0;
      s1_kept <= 1'b0;
      held <= 1'b0;
    end else begin
      s1_sweep <= !apply_valid;
      s1_sweep_index <= sweep_index;
      s1_sweep_overwritten <= snap_valid && snap_instrument == sweep_index;
      s1_kept <= kept[apply_instrument];
      held <= s1_held;
      if (!apply_valid) begin
        sweep_index <= (32'(sweep_index) == INSTRUMENTS - 1) ? '0 : sweep_index + 1'b1;
      end
      if (sweep_clear) kept[s1_sweep_index] <= 1'b0;
      if (snap_valid) kept[snap_instrument] <= 1'b1;
    end
  end

  // The channel of the swept instrument is looked up a cycle ahead, with the
  // RAM read, to keep the table search off the compare with C.
  always_ff @(posedge clk) begin
    s1_seq <= apply_seq;
    s1_sweep_channel <= instruments[sweep_index].channel;
  end

endmodule
