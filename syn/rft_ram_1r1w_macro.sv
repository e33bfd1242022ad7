// RAM wrapper for layout: ASAP7 register-file macros, or flops for a small array
module rft_ram_1r1w #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH <= 1) ? 1 : $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              write_enable,
    input  logic [ADDR_W-1:0] write_addr,
    input  logic [ WIDTH-1:0] write_data,
    input  logic              read_enable,
    input  logic [ADDR_W-1:0] read_addr,
    output logic [ WIDTH-1:0] read_data
);

  // Arrays up to this size stay in flops, by default the limit of the flow's memory check. A
  // reduced layout can lower it with RFT_FLOP_BITS_MAX, because its shrunken arrays would
  // otherwise fall into flops and outgrow the full-size unit.
`ifdef RFT_FLOP_BITS_MAX
  localparam int unsigned FLOP_BITS_MAX = `RFT_FLOP_BITS_MAX;
`else
  localparam int unsigned FLOP_BITS_MAX = 4096;
`endif

  // Macro shape
  localparam int unsigned MACRO_DEPTH = (DEPTH > 64) ? 128 : (DEPTH > 32) ? 64 : 32;
  localparam int unsigned MACRO_WIDTH = (MACRO_DEPTH == 32) ? 46 : 64;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned BANK_W = (BANKS <= 1) ? 1 : $clog2(BANKS);
  localparam int unsigned PADDED_W = COLUMNS * MACRO_WIDTH;
  localparam int unsigned WIDE_ADDR_W = MACRO_ADDR_W + BANK_W;

  if (DEPTH * WIDTH <= FLOP_BITS_MAX) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (read_enable) read_data <= mem[read_addr];
    end

    always_ff @(posedge clk) begin
      if (write_enable) mem[write_addr] <= write_data;
    end

  end else begin : g_macros
    logic [WIDE_ADDR_W-1:0] wide_read_addr;
    logic [WIDE_ADDR_W-1:0] wide_write_addr;
    logic [     BANK_W-1:0] read_bank;
    logic [     BANK_W-1:0] write_bank;
    logic [     BANK_W-1:0] data_bank;
    logic [   PADDED_W-1:0] padded_write_data;
    logic [   PADDED_W-1:0] bank_read_data    [BANKS];

    assign wide_read_addr = WIDE_ADDR_W'(read_addr);
    assign wide_write_addr = WIDE_ADDR_W'(write_addr);
    assign read_bank = wide_read_addr[MACRO_ADDR_W+:BANK_W];
    assign write_bank = wide_write_addr[MACRO_ADDR_W+:BANK_W];
    assign padded_write_data = PADDED_W'(write_data);

    // Read bank follows the macro read register
    always_ff @(posedge clk) begin
      if (read_enable) data_bank <= read_bank;
    end

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      logic                   bank_read_enable;
      logic                   bank_write_enable;
      logic [MACRO_WIDTH-1:0] bank_write_mask;

      assign bank_read_enable  = read_enable && (BANKS == 1 || read_bank == BANK_W'(bank));
      assign bank_write_enable = write_enable && (BANKS == 1 || write_bank == BANK_W'(bank));

      // Whole-word writes
      // wen_in gates every write, so the mask can be tied high. A unit with
      // RFT_MACRO_WHOLE_WORDS does so, because a write enable that also drives the 64 mask pins
      // of each macro was buffered as one long chain along the macro pins.
`ifdef RFT_MACRO_WHOLE_WORDS
      assign bank_write_mask = '1;
`else
      assign bank_write_mask = {MACRO_WIDTH{bank_write_enable}};
`endif

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        if (MACRO_DEPTH == 128) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk(clk),
              .wclk(clk),
              .ren_in(bank_read_enable),
              .wen_in(bank_write_enable),
              .raddr_in(wide_read_addr[MACRO_ADDR_W-1:0]),
              .waddr_in(wide_write_addr[MACRO_ADDR_W-1:0]),
              .wdata_in(padded_write_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in(bank_write_mask),
              .rdata_out(bank_read_data[bank][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO_DEPTH == 64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk(clk),
              .wclk(clk),
              .ren_in(bank_read_enable),
              .wen_in(bank_write_enable),
              .raddr_in(wide_read_addr[MACRO_ADDR_W-1:0]),
              .waddr_in(wide_write_addr[MACRO_ADDR_W-1:0]),
              .wdata_in(padded_write_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in(bank_write_mask),
              .rdata_out(bank_read_data[bank][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk(clk),
              .wclk(clk),
              .ren_in(bank_read_enable),
              .wen_in(bank_write_enable),
              .raddr_in(wide_read_addr[MACRO_ADDR_W-1:0]),
              .waddr_in(wide_write_addr[MACRO_ADDR_W-1:0]),
              .wdata_in(padded_write_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in(bank_write_mask),
              .rdata_out(bank_read_data[bank][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

    assign read_data = bank_read_data[data_bank][WIDTH-1:0];
  end

endmodule
