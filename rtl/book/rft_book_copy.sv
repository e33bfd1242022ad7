// One copy of the books, a bid RAM and an ask RAM of one row per instrument
module rft_book_copy
  import rft_pkg::*;
#(
    parameter rft_cfg_t CFG = RFT_CFG_CALENDAR,
    parameter type code_row_t = rft_code_t[CFG.levels-1:0],
    localparam int unsigned ADDR_W = rft_clog2(CFG.instruments)
) (
    input  logic                   clk,
    input  logic                   write_bid,
    input  logic                   write_ask,
    input  logic      [ADDR_W-1:0] write_addr,
    input  code_row_t              write_bid_code,
    input  code_row_t              write_ask_code,
    input  logic                   read_enable,
    input  logic      [ADDR_W-1:0] read_addr,
    output code_row_t              read_bid_code,
    output code_row_t              read_ask_code
);

  localparam int unsigned WIDTH = $bits(code_row_t);

  rft_ram_1r1w #(
      .DEPTH(CFG.instruments),
      .WIDTH(WIDTH)
  ) u_bid (
      .clk(clk),
      .write_enable(write_bid),
      .write_addr(write_addr),
      .write_data(write_bid_code),
      .read_enable(read_enable),
      .read_addr(read_addr),
      .read_data(read_bid_code)
  );

  rft_ram_1r1w #(
      .DEPTH(CFG.instruments),
      .WIDTH(WIDTH)
  ) u_ask (
      .clk(clk),
      .write_enable(write_ask),
      .write_addr(write_addr),
      .write_data(write_ask_code),
      .read_enable(read_enable),
      .read_addr(read_addr),
      .read_data(read_ask_code)
  );

endmodule
