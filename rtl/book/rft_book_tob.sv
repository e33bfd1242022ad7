// Top-of-book copy: level 0 of every side, written with every row write and read by the
// register file. A read is decoded like every other copy. A corrected word is counted and
// written back, and an uncorrectable one is counted, reads as zero and makes the instrument
// stale. Errors of a stale instrument are ignored.
module rft_book_tob
  import rft_pkg::*;
#(
    parameter rft_cfg_t CFG = RFT_CFG_CALENDAR,
    localparam int unsigned INST_ADDR_W = rft_clog2(CFG.instruments)
) (
    input logic clk,
    // The assertions' disable iff also samples the reset
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic [CFG.instruments-1:0] stale,

    input logic                        write_bid,
    input logic                        write_ask,
    input logic      [INST_ADDR_W-1:0] write_addr,
    input rft_code_t                   write_bid_code,
    input rft_code_t                   write_ask_code,

    input  logic                        req_valid,
    // The upper id bits are unused when CFG has fewer than 256 instruments
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic       [RFT_INST_W-1:0] req_instrument,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                        req_side,
    output logic                        rsp_valid,
    output rft_level_t                  rsp,

    // Error events. A write-back that loses the port asks the pipeline for a scrub a cycle
    // later.
    output logic                   corrected_event,
    output logic                   uncorrectable_event,
    output logic [INST_ADDR_W-1:0] event_instrument,
    output logic                   scrub_event,
    output logic [INST_ADDR_W-1:0] scrub_instrument
);

  rft_code_t                                    code_bid;
  rft_code_t                                    code_ask;
  logic                                         pending;
  logic                                         pending_side;
  logic      [INST_ADDR_W-1:0]                  pending_instrument;
  logic      [            1:0]                  pending_overwritten;
  logic      [ RFT_WORD_W-1:0]                  data;
  logic                                         corrected;
  logic                                         uncorrectable;
  logic                                         checked;
  logic                                         fix_found;
  logic      [            1:0]                  row_write;
  logic      [            1:0]                  fix;
  rft_code_t                                    fix_code;
  logic      [            1:0]                  fix_write;
  logic      [            1:0]                  fix_blocked;
  logic      [            1:0]                  ram_write;
  logic      [            1:0][INST_ADDR_W-1:0] ram_addr;
  rft_code_t [            1:0]                  ram_code;

  // Write port. A row write always wins, because it carries the newest word and the
  // pipeline cannot wait. The write-back of a corrected word takes the port in the cycle
  // after the decode if it is free, and only when no row write has reached the word since
  // it was read. If a row write of another instrument holds the port, the pipeline scrubs
  // the row instead, which rewrites every copy from the master in order with the row writes.
  assign row_write[RFT_SIDE_BID] = write_bid;
  assign row_write[RFT_SIDE_ASK] = write_ask;

  always_comb begin
    for (int unsigned side = 0; side < 2; side++) begin
      fix_write[side] = fix[side] && !row_write[side];
      fix_blocked[side] = fix[side] && row_write[side] && (write_addr != event_instrument);
      ram_write[side] = row_write[side] || fix_write[side];
      ram_addr[side] = row_write[side] ? write_addr : event_instrument;
    end
    ram_code[RFT_SIDE_BID] = row_write[RFT_SIDE_BID] ? write_bid_code : fix_code;
    ram_code[RFT_SIDE_ASK] = row_write[RFT_SIDE_ASK] ? write_ask_code : fix_code;
  end

  rft_ram_1r1w #(
      .DEPTH(CFG.instruments),
      .WIDTH(RFT_CODE_W)
  ) u_bid (
      .clk(clk),
      .write_enable(ram_write[RFT_SIDE_BID]),
      .write_addr(ram_addr[RFT_SIDE_BID]),
      .write_data(ram_code[RFT_SIDE_BID]),
      .read_enable(req_valid),
      .read_addr(req_instrument[INST_ADDR_W-1:0]),
      .read_data(code_bid)
  );

  rft_ram_1r1w #(
      .DEPTH(CFG.instruments),
      .WIDTH(RFT_CODE_W)
  ) u_ask (
      .clk(clk),
      .write_enable(ram_write[RFT_SIDE_ASK]),
      .write_addr(ram_addr[RFT_SIDE_ASK]),
      .write_data(ram_code[RFT_SIDE_ASK]),
      .read_enable(req_valid),
      .read_addr(req_instrument[INST_ADDR_W-1:0]),
      .read_data(code_ask)
  );

  rft_secded_dec u_dec (
      .code(pending_side ? code_ask : code_bid),
      .data(data),
      .corrected(corrected),
      .uncorrectable(uncorrectable)
  );

  // The response holds the corrected word
  rft_secded_enc u_enc (
      .data(rsp),
      .code(fix_code)
  );

  // A read that meets a row write of its word returns the old word, and a row write in the
  // decode cycle replaces it too. Either makes the write-back unnecessary.
  assign checked = pending && !stale[pending_instrument];
  assign fix_found = checked && corrected && !pending_overwritten[pending_side] &&
      !(row_write[pending_side] && (write_addr == pending_instrument));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending             <= 1'b0;
      rsp_valid           <= 1'b0;
      corrected_event     <= 1'b0;
      uncorrectable_event <= 1'b0;
      fix                 <= '0;
      scrub_event         <= 1'b0;
    end else begin
      pending <= req_valid;
      rsp_valid <= pending;
      corrected_event <= checked && corrected;
      uncorrectable_event <= checked && uncorrectable;
      fix[RFT_SIDE_BID] <= fix_found && (pending_side == RFT_SIDE_BID);
      fix[RFT_SIDE_ASK] <= fix_found && (pending_side == RFT_SIDE_ASK);
      scrub_event <= fix_blocked != '0;
    end
  end

  // An uncorrectable word reads as zero
  always_ff @(posedge clk) begin
    pending_side        <= req_side;
    pending_instrument  <= req_instrument[INST_ADDR_W-1:0];
    pending_overwritten <= row_write & {2{write_addr == req_instrument[INST_ADDR_W-1:0]}};
    rsp                 <= uncorrectable ? '0 : data;
    event_instrument    <= pending_instrument;
    scrub_instrument    <= event_instrument;
  end

  // Responses in order, events only with a checked response, and the write-back only on a
  // free port
`ifndef SYNTHESIS
  property response_after_request;
    @(posedge clk) disable iff (!rst_n) rsp_valid |-> $past(
        req_valid, 2
    );
  endproperty
  property events_with_response;
    @(posedge clk) disable iff (!rst_n) (corrected_event || uncorrectable_event) |-> rsp_valid;
  endproperty
  property one_event;
    @(posedge clk) disable iff (!rst_n) !(corrected_event && uncorrectable_event);
  endproperty
  property uncorrectable_reads_zero;
    @(posedge clk) disable iff (!rst_n) uncorrectable_event |-> rsp == '0;
  endproperty
  property fix_after_corrected;
    @(posedge clk) disable iff (!rst_n) (fix != '0) |-> corrected_event && $onehot(
        fix
    );
  endproperty
  property fix_on_free_port(logic side);
    @(posedge clk) disable iff (!rst_n) fix_write[side] |-> !row_write[side];
  endproperty
  property scrub_after_blocked_fix;
    @(posedge clk) disable iff (!rst_n) scrub_event |-> $past(
        fix_blocked != '0
    );
  endproperty
  assert property (response_after_request);
  assert property (events_with_response);
  assert property (one_event);
  assert property (uncorrectable_reads_zero);
  assert property (fix_after_corrected);
  assert property (fix_on_free_port(RFT_SIDE_BID));
  assert property (fix_on_free_port(RFT_SIDE_ASK));
  assert property (scrub_after_blocked_fix);
`endif

endmodule
