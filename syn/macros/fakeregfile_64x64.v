// Simulation model of the ASAP7 register-file macro fakeregfile_64x64
module fakeregfile_64x64 (
    input  wire          rclk,
    input  wire          wclk,
    input  wire          ren_in,
    input  wire          wen_in,
    input  wire [5:0]    raddr_in,
    input  wire [5:0]    waddr_in,
    input  wire [63:0]   wdata_in,
    input  wire [63:0]   wmask_in,
    output reg  [63:0]   rdata_out
);

  reg [63:0] mem[0:63];

  // Registered read that holds while ren_in is low, old data on a read that meets a write
  always @(posedge rclk) begin
    if (ren_in) rdata_out <= mem[raddr_in];
  end

  always @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

endmodule
