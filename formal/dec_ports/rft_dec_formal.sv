// Proof harness of the rft_dec output stream and ladder read port, every input free
// and reset at any time
module rft_dec_formal
  import rft_pkg::*;
(
    input logic                                       clk,
    input logic                                       rst_n,
    input rft_regs_t                                  regs,
    input logic             [RFT_INSTRUMENTS_MAX-1:0] stale,
    input logic                                       a_start_valid,
    input rft_frame_start_t                           a_start,
    input logic                                       a_end_valid,
    input rft_frame_end_t                             a_end,
    input logic                                       b_start_valid,
    input rft_frame_start_t                           b_start,
    input logic                                       b_end_valid,
    input rft_frame_end_t                             b_end,
    input logic                                       issue_valid,
    input logic             [       RFT_SPREAD_W-1:0] issue_spread,
    input logic                                       head_valid,
    input rft_head_t                                  head,
    input logic                                       tail_valid,
    input rft_tail_t                                  tail,
    input logic                                       m_axis_tready,
    input logic                                       ladder_req_valid,
    input rft_ladder_req_t                            ladder_req,
    input logic                                       ladder_rsp_ready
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

  logic            [    RFT_AXIS_W-1:0] m_axis_tdata;
  logic            [RFT_DEC_USER_W-1:0] m_axis_tuser;
  logic            [    RFT_KEEP_W-1:0] m_axis_tkeep;
  logic                                 m_axis_tvalid;
  logic                                 m_axis_tlast;
  logic                                 ladder_req_ready;
  logic                                 ladder_rsp_valid;
  rft_ladder_rsp_t                      ladder_rsp;
  rft_dec_counts_t                      counts;

  // Start in reset
  logic                                 started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb if (!started) assume (!rst_n);

  rft_dec #(
      .CFG(CFG)
  ) u_dec (
      .clk(clk),
      .rst_n(rst_n),
      .regs(regs),
      .stale(stale),
      .a_start_valid(a_start_valid),
      .a_start(a_start),
      .a_end_valid(a_end_valid),
      .a_end(a_end),
      .b_start_valid(b_start_valid),
      .b_start(b_start),
      .b_end_valid(b_end_valid),
      .b_end(b_end),
      .issue_valid(issue_valid),
      .issue_spread(issue_spread),
      .head_valid(head_valid),
      .head(head),
      .tail_valid(tail_valid),
      .tail(tail),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tuser(m_axis_tuser),
      .m_axis_tkeep(m_axis_tkeep),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast(m_axis_tlast),
      .ladder_req_valid(ladder_req_valid),
      .ladder_req_ready(ladder_req_ready),
      .ladder_req(ladder_req),
      .ladder_rsp_valid(ladder_rsp_valid),
      .ladder_rsp_ready(ladder_rsp_ready),
      .ladder_rsp(ladder_rsp),
      .counts(counts)
  );

  rft_stream_check #(
      .DATA_W(RFT_AXIS_W + RFT_DEC_USER_W + RFT_KEEP_W + 1)
  ) u_axis_check (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_axis_tvalid),
      .ready(m_axis_tready),
      .data ({m_axis_tdata, m_axis_tuser, m_axis_tkeep, m_axis_tlast})
  );

  rft_stream_check #(
      .DATA_W($bits(rft_ladder_rsp_t))
  ) u_rsp_check (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(ladder_rsp_valid),
      .ready(ladder_rsp_ready),
      .data (ladder_rsp)
  );

  rft_reqrsp_check u_ladder_check (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(ladder_req_valid),
      .req_ready(ladder_req_ready),
      .rsp_valid(ladder_rsp_valid),
      .rsp_ready(ladder_rsp_ready)
  );

endmodule
