// Message FIFO that releases a frame's entries only when the frame commits
module rft_recov_frame_fifo #(
    parameter type data_t = logic [63:0],
    parameter int unsigned DEPTH = 64
) (
    input logic clk,
    input logic rst_n,

    input  logic  push,
    input  data_t push_data,
    output logic  full,
    input  logic  commit,
    input  logic  discard,
    input  logic  flush,

    output logic  out_valid,
    input  logic  out_ready,
    output data_t out_data
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned PTR_W = ADDR_W + 1;
  localparam int unsigned WIDTH = $bits(data_t);

  // Pointers carry one extra lap bit
  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W-1:0] commit_ptr;
  logic [PTR_W-1:0] read_ptr;
  logic [PTR_W-1:0] base_ptr;
  logic [PTR_W-1:0] used;
  logic             do_push;
  logic             do_read;
  logic [WIDTH-1:0] read_data;

  assign used = write_ptr - read_ptr;
  assign full = used == PTR_W'(DEPTH);

  // A discard rewinds to the commit pointer first, so a push beside it lands
  // at the discarded frame's place. Only a push that commits at once may come
  // with a discard, and the frame that ends then has pushed nothing.
  assign base_ptr = discard ? commit_ptr : write_ptr;
  assign do_push = push && !full && !flush && (!discard || commit);
  assign do_read = (read_ptr != commit_ptr) && (!out_valid || out_ready) && !flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr  <= '0;
      commit_ptr <= '0;
      read_ptr   <= '0;
    end else if (flush) begin
      write_ptr  <= '0;
      commit_ptr <= '0;
      read_ptr   <= '0;
    end else begin
      write_ptr <= base_ptr + PTR_W'(do_push);
      if (commit) commit_ptr <= base_ptr + PTR_W'(do_push);
      if (do_read) read_ptr <= read_ptr + 1'b1;
    end
  end

  // Output register is the RAM's read register, which holds while no read is issued
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_valid <= 1'b0;
    else if (flush) out_valid <= 1'b0;
    else if (do_read) out_valid <= 1'b1;
    else if (out_ready) out_valid <= 1'b0;
  end

  rft_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk(clk),
      .write_enable(do_push),
      .write_addr(write_ptr[ADDR_W-1:0]),
      .write_data(push_data),
      .read_enable(do_read),
      .read_addr(read_ptr[ADDR_W-1:0]),
      .read_data(read_data)
  );

  assign out_data = data_t'(read_data);

  // Pointer order and handshake
`ifndef SYNTHESIS
  initial assert ((DEPTH & (DEPTH - 1)) == 0);
  property pointers_ordered;
    @(posedge clk) disable iff (!rst_n)
        (commit_ptr - read_ptr) <= (write_ptr - read_ptr) && used <= PTR_W'(DEPTH);
  endproperty
  property out_held;
    @(posedge clk) disable iff (!rst_n) out_valid && !out_ready && !flush |=> out_valid && $stable(
        out_data
    );
  endproperty
  property push_beside_discard;
    @(posedge clk) disable iff (!rst_n) push && discard |-> commit && write_ptr == commit_ptr;
  endproperty
  assert property (pointers_ordered);
  assert property (out_held);
  assert property (push_beside_discard);
`endif

endmodule
