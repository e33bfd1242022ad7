// Proof harness of the ready output of both kinds of receiver
module rft_rx_formal
  import rft_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input rft_rx_ctrl_t                    ctrl,
    input logic                            table_req_valid,
    input rft_table_req_t                  table_req,
    input logic           [RFT_AXIS_W-1:0] s_axis_tdata,
    input logic           [RFT_KEEP_W-1:0] s_axis_tkeep,
    input logic                            s_axis_tvalid,
    input logic                            s_axis_tlast,
    input logic                            s_axis_tuser
);

  localparam rft_cfg_t CFG = '{
      instruments: 4,
      levels: 3,
      spreads: 2,
      channels: 2,
      legs: 2,
      ratio_build: 1'b0,
      book_copies: 4,
      journal_depth: 8,
      pool_depth: 4,
      window_depth: 4,
      staging_depth: 4,
      line_queue_depth: 8,
      decision_queue_depth: 4,
      tag_width: 3,
      seq_width: 32
  };

  // Start in reset
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb if (!started) assume (!rst_n);

  for (genvar line = 0; line < 2; line++) begin : g_line
    logic             tready;
    logic             msg_valid;
    rft_rx_msg_t      msg;
    logic             start_valid;
    rft_frame_start_t start;
    logic             end_valid;
    rft_frame_end_t   frame_end;
    rft_rx_counts_t   counts;

    rft_rx #(
        .CFG(CFG),
        .SNAPSHOT(line == 1)
    ) u_rx (
        .clk(clk),
        .rst_n(rst_n),
        .ctrl(ctrl),
        .table_req_valid(table_req_valid),
        .table_req(table_req),
        .s_axis_tdata(s_axis_tdata),
        .s_axis_tkeep(s_axis_tkeep),
        .s_axis_tvalid(s_axis_tvalid),
        .s_axis_tready(tready),
        .s_axis_tlast(s_axis_tlast),
        .s_axis_tuser(s_axis_tuser),
        .msg_valid(msg_valid),
        .msg(msg),
        .start_valid(start_valid),
        .start(start),
        .end_valid(end_valid),
        .frame_end(frame_end),
        .counts(counts)
    );

    rft_ready_check u_check (
        .clk  (clk),
        .rst_n(rst_n),
        .ready(tready)
    );
  end

endmodule
