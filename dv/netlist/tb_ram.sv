// Random reads and writes on one RAM shape, one line of read data per cycle
module tb_ram;
  parameter int unsigned DEPTH = 256;
  parameter int unsigned WIDTH = 100;
  localparam int unsigned ADDR_W = (DEPTH <= 1) ? 1 : $clog2(DEPTH);

  logic              clk = 1'b0;
  logic              write_enable;
  logic [ADDR_W-1:0] write_addr;
  logic [ WIDTH-1:0] write_data;
  logic              read_enable;
  logic [ADDR_W-1:0] read_addr;
  logic [ WIDTH-1:0] read_data;

  rft_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk(clk),
      .write_enable(write_enable),
      .write_addr(write_addr),
      .write_data(write_data),
      .read_enable(read_enable),
      .read_addr(read_addr),
      .read_data(read_data)
  );

  always #1 clk = ~clk;

  // Fill every word first, then mix reads and writes, some to the same address
  initial begin
    @(negedge clk);
    write_enable = 1'b1;
    read_enable = 1'b0;
    read_addr = '0;
    for (int unsigned address = 0; address < DEPTH; address++) begin
      write_addr = ADDR_W'(address);
      write_data = {4{$urandom}};
      @(negedge clk);
    end
    for (int cycle = 0; cycle < 4000; cycle++) begin
      write_enable = $urandom_range(1);
      read_enable = $urandom_range(3) != 0;
      write_addr = ADDR_W'($urandom_range(DEPTH - 1));
      read_addr = ($urandom_range(3) == 0) ? write_addr : ADDR_W'($urandom_range(DEPTH - 1));
      write_data = {4{$urandom}};
      @(negedge clk);
      $display("%0d %h", cycle, read_data);
    end
    $finish;
  end
endmodule
