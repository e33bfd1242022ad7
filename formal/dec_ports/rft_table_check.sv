// Answers of one table owner: a single response pulse for every request addressed to its
// table, one to three cycles after the request, with zero data for a write
module rft_table_check #(
    parameter int unsigned DATA_W = 32
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              req_hit,
    input  logic              req_write,
    input  logic              rsp_valid,
    input  logic [DATA_W-1:0] rsp_data,
    output logic              open
);

  localparam int unsigned LATENCY_MAX = 3;

  logic [1:0] age;
  logic       open_write;

  // Age counts the cycles since the request, from one in the cycle after it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open       <= 1'b0;
      age        <= '0;
      open_write <= 1'b0;
    end else if (req_hit) begin
      open       <= 1'b1;
      age        <= 2'd1;
      open_write <= req_write;
    end else if (rsp_valid) begin
      open <= 1'b0;
    end else if (open && (age != 2'(LATENCY_MAX))) begin
      age <= age + 1'b1;
    end
  end

  logic asked_ok;
  logic in_time_ok;
  logic write_data_ok;

  assign asked_ok      = !rsp_valid || open;
  assign in_time_ok    = !(open && (age == 2'(LATENCY_MAX))) || rsp_valid;
  assign write_data_ok = !(rsp_valid && open_write) || (rsp_data == '0);

`ifndef SYNTHESIS
  response_asked_a :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> open);
  response_in_time_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      open && (age == 2'(LATENCY_MAX)) |-> rsp_valid);
  write_data_zero_a :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid && open_write |-> rsp_data == '0);
  valid_low_in_reset_a :
  assert property (@(posedge clk) !rst_n |-> !rsp_valid);
`endif

`ifdef FORMAL
  always_comb begin
    valid_low_in_reset : assert (rst_n || !rsp_valid);
    if (rst_n) begin
      response_asked : assert (asked_ok);
      response_in_time : assert (in_time_ok);
      write_data_zero : assert (write_data_ok);
    end
  end
`endif

endmodule
