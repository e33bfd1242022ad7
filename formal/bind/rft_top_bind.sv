// Handshake and ordering properties of the input lines, the register port, the decision unit
// and the classifier, bound in for simulation
bind rft_rx rft_ready_check u_ready_check (
    .clk  (clk),
    .rst_n(rst_n),
    .ready(s_axis_tready)
);

bind rft_csr rft_axil_check u_axil_check (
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

bind rft_dec rft_stream_check #(
    .DATA_W(RFT_AXIS_W + RFT_DEC_USER_W + RFT_KEEP_W + 1)
) u_axis_check (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(m_axis_tvalid),
    .ready(m_axis_tready),
    .data ({m_axis_tdata, m_axis_tuser, m_axis_tkeep, m_axis_tlast})
);

bind rft_dec rft_stream_check #(
    .DATA_W($bits(ladder_rsp))
) u_rsp_check (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(ladder_rsp_valid),
    .ready(ladder_rsp_ready),
    .data (ladder_rsp)
);

bind rft_dec rft_reqrsp_check u_ladder_check (
    .clk(clk),
    .rst_n(rst_n),
    .req_valid(ladder_req_valid),
    .req_ready(ladder_req_ready),
    .rsp_valid(ladder_rsp_valid),
    .rsp_ready(ladder_rsp_ready)
);

bind rft_arb rft_arb_order_check #(
    .CHANNELS(CFG.channels),
    .SEQ_W(CFG.seq_width)
) u_order_check (
    .clk(clk),
    .rst_n(rst_n),
    .cls_valid(cls_valid),
    .cls_ready(cls_ready),
    .cls(cls),
    .rewind_valid(rewind_valid),
    .rewind(rewind),
    .start_valid(start_valid),
    .start(start),
    .expiry_valid(expiry_valid),
    .expiry_channel(expiry_channel),
    .channel_state(channel_state)
);

bind rft_arb rft_arb_chain_check #(
    .CHANNELS(CFG.channels),
    .SEQ_W(CFG.seq_width)
) u_chain_check (
    .clk(clk),
    .rst_n(rst_n),
    .cls_valid(cls_valid),
    .cls_ready(cls_ready),
    .cls(cls),
    .rewind_valid(rewind_valid),
    .rewind(rewind),
    .start_valid(start_valid),
    .start(start),
    .expiry_valid(expiry_valid),
    .expiry_channel(expiry_channel),
    .channel_state(channel_state)
);
