// Proof harness of the rft_csr AXI4-Lite port and table port, every input free and reset at
// any time, with table owners that answer after one to three cycles
module rft_csr_formal
  import rft_pkg::*;
(
    input logic                                      clk,
    input logic                                      rst_n,
    input logic               [                15:0] s_axil_awaddr,
    input logic               [                 2:0] s_axil_awprot,
    input logic                                      s_axil_awvalid,
    input logic               [                31:0] s_axil_wdata,
    input logic               [                 3:0] s_axil_wstrb,
    input logic                                      s_axil_wvalid,
    input logic                                      s_axil_bready,
    input logic               [                15:0] s_axil_araddr,
    input logic               [                 2:0] s_axil_arprot,
    input logic                                      s_axil_arvalid,
    input logic                                      s_axil_rready,
    input logic                                      rollback_active,
    input rft_channel_state_t [RFT_CHANNELS_MAX-1:0] channel_state,
    input logic               [                 3:0] stale,
    input logic                                      answer_early,
    input logic               [                31:0] answer_data,
    input logic                                      tob_rsp_valid,
    input rft_level_t                                tob_rsp,
    input rft_rx_counts_t                            rx_a_counts,
    input rft_rx_counts_t                            rx_b_counts,
    input rft_rx_counts_t                            rx_s_counts,
    input rft_arb_counts_t                           arb_counts,
    input rft_book_counts_t                          book_counts,
    input rft_recov_counts_t                         recov_counts,
    input rft_syst_counts_t                          syst_counts,
    input rft_dec_counts_t                           dec_counts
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

  logic                            s_axil_awready;
  logic                            s_axil_wready;
  logic           [           1:0] s_axil_bresp;
  logic                            s_axil_bvalid;
  logic                            s_axil_arready;
  logic           [          31:0] s_axil_rdata;
  logic           [           1:0] s_axil_rresp;
  logic                            s_axil_rvalid;
  rft_rx_ctrl_t                    rx_ctrl;
  rft_arb_ctrl_t                   arb_ctrl;
  rft_dec_ctrl_t                   dec_ctrl;
  logic                            table_req_valid;
  rft_table_req_t                  table_req;
  logic           [RFT_TABLES-1:0] table_rsp_valid;
  rft_table_rsp_t [RFT_TABLES-1:0] table_rsp;
  logic                            tob_req_valid;
  logic           [RFT_INST_W-1:0] tob_req_instrument;
  logic                            tob_req_side;

  // Start in reset
  logic                            started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb if (!started) assume (!rst_n);

  // Table owners. Only the addressed one answers, when the solver picks or at the third
  // cycle at the latest.
  logic             table_open;
  rft_table_e       table_target;
  logic       [1:0] table_age;
  logic             table_answer;

  assign table_answer = table_open && (answer_early || (table_age == 2'd3));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_open <= 1'b0;
      table_target <= RFT_TABLE_INSTRUMENT;
      table_age <= '0;
    end else if (table_req_valid) begin
      table_open <= 1'b1;
      table_target <= table_req.target;
      table_age <= 2'd1;
    end else if (table_answer) begin
      table_open <= 1'b0;
    end else if (table_open) begin
      table_age <= table_age + 1'b1;
    end
  end

  always_comb begin
    table_rsp_valid = '0;
    table_rsp = '0;
    if (table_answer) table_rsp_valid[table_target] = 1'b1;
    for (int t = 0; t < RFT_TABLES; t++) table_rsp[t].data = answer_data;
  end

  rft_csr #(
      .CFG(CFG)
  ) u_csr (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .rx_ctrl(rx_ctrl),
      .arb_ctrl(arb_ctrl),
      .dec_ctrl(dec_ctrl),
      .table_req_valid(table_req_valid),
      .table_req(table_req),
      .table_rsp_valid(table_rsp_valid),
      .table_rsp(table_rsp),
      .rollback_active(rollback_active),
      .channel_state(channel_state),
      .stale(stale),
      .tob_req_valid(tob_req_valid),
      .tob_req_instrument(tob_req_instrument),
      .tob_req_side(tob_req_side),
      .tob_rsp_valid(tob_rsp_valid),
      .tob_rsp(tob_rsp),
      .rx_a_counts(rx_a_counts),
      .rx_b_counts(rx_b_counts),
      .rx_s_counts(rx_s_counts),
      .arb_counts(arb_counts),
      .book_counts(book_counts),
      .recov_counts(recov_counts),
      .syst_counts(syst_counts),
      .dec_counts(dec_counts)
  );

  rft_axil_check u_check (
      .clk(clk),
      .rst_n(rst_n),
      .awvalid(s_axil_awvalid),
      .awready(s_axil_awready),
      .wvalid(s_axil_wvalid),
      .wready(s_axil_wready),
      .bvalid(s_axil_bvalid),
      .bready(s_axil_bready),
      .bresp(s_axil_bresp),
      .arvalid(s_axil_arvalid),
      .arready(s_axil_arready),
      .rvalid(s_axil_rvalid),
      .rready(s_axil_rready),
      .rdata(s_axil_rdata),
      .rresp(s_axil_rresp)
  );

  rft_table_port_check #(
      .INSTRUMENTS(CFG.instruments),
      .SPREADS(CFG.spreads)
  ) u_table_check (
      .clk(clk),
      .rst_n(rst_n),
      .awvalid(s_axil_awvalid),
      .awready(s_axil_awready),
      .awaddr(s_axil_awaddr),
      .wvalid(s_axil_wvalid),
      .wready(s_axil_wready),
      .wdata(s_axil_wdata),
      .wstrb(s_axil_wstrb),
      .bvalid(s_axil_bvalid),
      .bready(s_axil_bready),
      .arvalid(s_axil_arvalid),
      .arready(s_axil_arready),
      .araddr(s_axil_araddr),
      .rvalid(s_axil_rvalid),
      .rready(s_axil_rready),
      .table_req_valid(table_req_valid),
      .table_req(table_req),
      .table_open(table_open)
  );

endmodule
