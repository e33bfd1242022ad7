// Line queue of rft_arb, a RAM FIFO whose read register holds the oldest entry
module rft_arb_queue #(
    parameter type data_t = logic [63:0],
    parameter int unsigned DEPTH = 128
) (
    input logic clk,
    input logic rst_n,

    input  logic  write,
    input  logic  push,
    input  logic  discard,
    input  data_t push_data,
    output logic  full,
    output logic  idle,

    output logic  out_valid,
    input  logic  out_ready,
    output data_t out_data
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned PTR_W = ADDR_W + 1;
  localparam int unsigned WIDTH = $bits(data_t);

  // Pointers carry one extra lap bit
  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W-1:0] read_ptr;
  logic [PTR_W-1:0] used;
  logic             do_write;
  logic             do_push;
  logic [PTR_W-1:0] write_next;
  logic             do_read;
  logic [WIDTH-1:0] read_data;

  assign used = write_ptr - read_ptr;
  assign full = used == PTR_W'(DEPTH);
  assign idle = used == '0 && !out_valid;
  assign do_write = write && !full;
  assign do_push = push && !full;
  assign do_read = used != '0 && (!out_valid || out_ready);

  // Next pointers as an explicit carry, so that synthesis cannot fold the late
  // push and read selects into the adders
  function automatic logic [PTR_W-1:0] plus_one(input logic [PTR_W-1:0] value);
    logic [PTR_W-1:0] carry;
    carry[0] = 1'b1;
    for (int i = 1; i < PTR_W; i++) carry[i] = carry[i-1] && value[i-1];
    return value ^ carry;
  endfunction

  // Every offered entry is written at the write pointer, and only a push moves
  // the pointer, so the late push select stays off the RAM write enable. An
  // entry that is not pushed lands in the free slot that the next write takes
  // again. A discarded entry is written the same way, and the discard picks
  // the pointer's next value ahead of the push.
  assign write_next = discard ? write_ptr : plus_one(write_ptr);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      out_valid <= 1'b0;
    end else begin
      if (do_push) write_ptr <= write_next;
      if (do_read) read_ptr <= plus_one(read_ptr);
      if (do_read) out_valid <= 1'b1;
      else if (out_ready) out_valid <= 1'b0;
    end
  end

  // The RAM's read register is the output register and holds while no read is issued
  rft_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk(clk),
      .write_enable(do_write),
      .write_addr(write_ptr[ADDR_W-1:0]),
      .write_data(push_data),
      .read_enable(do_read),
      .read_addr(read_ptr[ADDR_W-1:0]),
      .read_data(read_data)
  );

  assign out_data = data_t'(read_data);

  // Occupancy and handshake
`ifndef SYNTHESIS
  initial assert ((DEPTH & (DEPTH - 1)) == 0);
  property used_in_range;
    @(posedge clk) disable iff (!rst_n) used <= PTR_W'(DEPTH);
  endproperty
  property out_held;
    @(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid && $stable(
        out_data
    );
  endproperty
  property no_push_when_full;
    @(posedge clk) disable iff (!rst_n) !(push && full);
  endproperty
  property push_written;
    @(posedge clk) disable iff (!rst_n) push |-> write;
  endproperty
  assert property (used_in_range);
  assert property (push_written);
  assert property (out_held);
  assert property (no_push_when_full);
`endif

endmodule
