// Proof harness of the rft_dec output stream, ladder read port and table access port,
// every input free and reset at any time
module rft_dec_formal
  import rft_pkg::*;
#(
    parameter rft_cfg_t CFG = '{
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
    },
    parameter type ladder_t = rft_ladder_level_t[CFG.levels-1:0],
    parameter type tail_t = struct packed {
      logic [RFT_SPREAD_W-1:0] spread;
      rft_tags_t tags;
      logic kill;
      rft_spread_def_t definition;
      logic [RFT_KINDS-1:0] ladder_valid;
      ladder_t [RFT_KINDS-1:0] ladders;
      logic [1:0][RFT_LEGS_MAX-1:0][RFT_PRICE_W-1:0] leg_price;
    }
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input rft_dec_ctrl_t                          ctrl,
    input logic             [CFG.instruments-1:0] stale,
    input logic                                   table_req_valid,
    input rft_table_req_t                         table_req,
    input logic                                   a_start_valid,
    input rft_frame_start_t                       a_start,
    input logic                                   a_end_valid,
    input rft_frame_end_t                         a_end,
    input logic                                   b_start_valid,
    input rft_frame_start_t                       b_start,
    input logic                                   b_end_valid,
    input rft_frame_end_t                         b_end,
    input logic                                   issue_valid_q,
    input logic             [   RFT_SPREAD_W-1:0] issue_spread_q,
    input logic                                   head_valid,
    input rft_head_t                              head,
    input logic                                   tail_valid,
    input tail_t                                  tail,
    input logic                                   m_axis_tready,
    input logic                                   ladder_req_valid,
    input rft_ladder_req_t                        ladder_req,
    input logic                                   ladder_rsp_ready
);

  logic            [    RFT_AXIS_W-1:0] m_axis_tdata;
  logic            [RFT_DEC_USER_W-1:0] m_axis_tuser;
  logic            [    RFT_KEEP_W-1:0] m_axis_tkeep;
  logic                                 m_axis_tvalid;
  logic                                 m_axis_tlast;
  logic                                 ladder_req_ready;
  logic                                 ladder_rsp_valid;
  rft_ladder_rsp_t                      ladder_rsp;
  rft_dec_counts_t                      counts;
  logic                                 table_rsp_valid;
  rft_table_rsp_t                       table_rsp;
  logic                                 table_open;

  // Start in reset
  logic                                 started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb if (!started) assume (!rst_n);

  // One table access at a time, as rft_csr sends them
  always_comb if (rst_n && table_open) assume (!table_req_valid);

  rft_dec #(
      .CFG(CFG),
      .ladder_t(ladder_t),
      .tail_t(tail_t)
  ) u_dec (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl(ctrl),
      .stale(stale),
      .table_req_valid(table_req_valid),
      .table_req(table_req),
      .table_rsp_valid(table_rsp_valid),
      .table_rsp(table_rsp),
      .a_start_valid(a_start_valid),
      .a_start(a_start),
      .a_end_valid(a_end_valid),
      .a_end(a_end),
      .b_start_valid(b_start_valid),
      .b_start(b_start),
      .b_end_valid(b_end_valid),
      .b_end(b_end),
      .issue_valid_q(issue_valid_q),
      .issue_spread_q(issue_spread_q),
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

  logic table_hit;
  assign table_hit = table_req_valid && (table_req.target == RFT_TABLE_THRESHOLD);

  rft_table_check u_table_check (
      .clk(clk),
      .rst_n(rst_n),
      .req_hit(table_hit),
      .req_write(table_req.write),
      .rsp_valid(table_rsp_valid),
      .rsp_data(table_rsp.data),
      .open(table_open)
  );

endmodule
