// Top-of-book copy: level 0 of every side, written with every row write
module rft_book_tob
  import rft_pkg::*;
#(
    parameter rft_cfg_t CFG = RFT_CFG_CALENDAR,
    localparam int unsigned INST_ADDR_W = rft_clog2(CFG.instruments)
) (
    input logic clk,
    input logic rst_n,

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
    output rft_level_t                  rsp
);

  rft_code_t                  code_bid;
  rft_code_t                  code_ask;
  logic                       pending;
  logic                       pending_side;
  logic      [RFT_WORD_W-1:0] data;

  rft_ram_1r1w #(
      .DEPTH(CFG.instruments),
      .WIDTH(RFT_CODE_W)
  ) u_bid (
      .clk(clk),
      .write_enable(write_bid),
      .write_addr(write_addr),
      .write_data(write_bid_code),
      .read_enable(req_valid),
      .read_addr(req_instrument[INST_ADDR_W-1:0]),
      .read_data(code_bid)
  );

  rft_ram_1r1w #(
      .DEPTH(CFG.instruments),
      .WIDTH(RFT_CODE_W)
  ) u_ask (
      .clk(clk),
      .write_enable(write_ask),
      .write_addr(write_addr),
      .write_data(write_ask_code),
      .read_enable(req_valid),
      .read_addr(req_instrument[INST_ADDR_W-1:0]),
      .read_data(code_ask)
  );

  // Errors in this copy are corrected but not reported, because it only serves software
  /* verilator lint_off UNUSEDSIGNAL */
  logic corrected;
  logic uncorrectable;
  /* verilator lint_on UNUSEDSIGNAL */

  rft_secded_dec u_dec (
      .code(pending_side ? code_ask : code_bid),
      .data(data),
      .corrected(corrected),
      .uncorrectable(uncorrectable)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending   <= 1'b0;
      rsp_valid <= 1'b0;
    end else begin
      pending   <= req_valid;
      rsp_valid <= pending;
    end
  end

  always_ff @(posedge clk) begin
    pending_side <= req_side;
    rsp          <= data;
  end

endmodule
