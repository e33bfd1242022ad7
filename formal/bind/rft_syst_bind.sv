// Ladder order and stale properties of rft_syst, bound in for simulation
`ifdef RFT_RATIO

bind rft_syst rft_syst_walk_check #(
    .LEVELS (CFG.levels),
    .INPUTS (RFT_LEGS_MAX),
    .PRICE_W(RFT_IPRICE_W),
    .NEGATE ('0)
) u_in_bid_check (
    .clk(clk),
    .rst_n(rst_n),
    .ladders(g_ratio.bid_legs),
    .active(g_ratio.active),
    .ladder(g_ratio.in_bid)
);

bind rft_syst rft_syst_walk_check #(
    .LEVELS (CFG.levels),
    .INPUTS (RFT_LEGS_MAX),
    .PRICE_W(RFT_IPRICE_W),
    .NEGATE ('0)
) u_in_ask_check (
    .clk(clk),
    .rst_n(rst_n),
    .ladders(g_ratio.ask_legs),
    .active(g_ratio.active),
    .ladder(g_ratio.in_ask)
);

bind rft_syst rft_syst_cons_check #(
    .LEVELS (CFG.levels),
    .INPUTS (RFT_LEGS_MAX),
    .PRICE_W(RFT_IPRICE_W),
    .NEGATE ('0),
    .ASK    (1'b0)
) u_cons_bid_check (
    .clk(clk),
    .rst_n(rst_n),
    .ladders(g_ratio.bid_legs),
    .active(g_ratio.active),
    .listed(g_ratio.listed_bid_qq),
    .ladder(g_ratio.cons_bid)
);

bind rft_syst rft_syst_cons_check #(
    .LEVELS (CFG.levels),
    .INPUTS (RFT_LEGS_MAX),
    .PRICE_W(RFT_IPRICE_W),
    .NEGATE ('0),
    .ASK    (1'b1)
) u_cons_ask_check (
    .clk(clk),
    .rst_n(rst_n),
    .ladders(g_ratio.ask_legs),
    .active(g_ratio.active),
    .listed(g_ratio.listed_ask_qq),
    .ladder(g_ratio.cons_ask)
);

`else

bind rft_syst rft_syst_walk_check #(
    .LEVELS(CFG.levels),
    .NEGATE(2'b10)
) u_in_bid_check (
    .clk(clk),
    .rst_n(rst_n),
    .ladders({g_calendar.leg1_ask, g_calendar.leg0_bid}),
    .active(2'b11),
    .ladder(g_calendar.in_bid)
);

bind rft_syst rft_syst_walk_check #(
    .LEVELS(CFG.levels),
    .NEGATE(2'b10)
) u_in_ask_check (
    .clk(clk),
    .rst_n(rst_n),
    .ladders({g_calendar.leg1_bid, g_calendar.leg0_ask}),
    .active(2'b11),
    .ladder(g_calendar.in_ask)
);

bind rft_syst rft_syst_walk_check #(
    .LEVELS(CFG.levels),
    .NEGATE(2'b00)
) u_out0_bid_check (
    .clk(clk),
    .rst_n(rst_n),
    .ladders({g_calendar.leg1_bid, g_calendar.listed_bid}),
    .active(2'b11),
    .ladder(g_calendar.out0_bid)
);

bind rft_syst rft_syst_walk_check #(
    .LEVELS(CFG.levels),
    .NEGATE(2'b00)
) u_out0_ask_check (
    .clk(clk),
    .rst_n(rst_n),
    .ladders({g_calendar.leg1_ask, g_calendar.listed_ask}),
    .active(2'b11),
    .ladder(g_calendar.out0_ask)
);

bind rft_syst rft_syst_walk_check #(
    .LEVELS(CFG.levels),
    .NEGATE(2'b10)
) u_out1_bid_check (
    .clk(clk),
    .rst_n(rst_n),
    .ladders({g_calendar.listed_ask, g_calendar.leg0_bid}),
    .active(2'b11),
    .ladder(g_calendar.out1_bid)
);

bind rft_syst rft_syst_walk_check #(
    .LEVELS(CFG.levels),
    .NEGATE(2'b10)
) u_out1_ask_check (
    .clk(clk),
    .rst_n(rst_n),
    .ladders({g_calendar.listed_bid, g_calendar.leg0_ask}),
    .active(2'b11),
    .ladder(g_calendar.out1_ask)
);

bind rft_syst rft_syst_cons_check #(
    .LEVELS(CFG.levels),
    .NEGATE(2'b10),
    .ASK   (1'b0)
) u_cons_bid_check (
    .clk(clk),
    .rst_n(rst_n),
    .ladders({g_calendar.leg1_ask, g_calendar.leg0_bid}),
    .active(2'b11),
    .listed(g_calendar.listed_bid),
    .ladder(g_calendar.cons_bid)
);

bind rft_syst rft_syst_cons_check #(
    .LEVELS(CFG.levels),
    .NEGATE(2'b10),
    .ASK   (1'b1)
) u_cons_ask_check (
    .clk(clk),
    .rst_n(rst_n),
    .ladders({g_calendar.leg1_bid, g_calendar.leg0_ask}),
    .active(2'b11),
    .listed(g_calendar.listed_ask),
    .ladder(g_calendar.cons_ask)
);

`endif

bind rft_syst rft_syst_stale_check #(
    .CFG(CFG)
) u_stale_check (
    .clk(clk),
    .rst_n(rst_n),
    .spreads(spreads),
    .stale(stale),
    .issue_valid(issue_valid),
    .issue_spread(issue_spread),
    .tail_valid(tail_valid),
    .tail_definition(tail.definition),
    .tail_ladder_valid(tail.ladder_valid)
);
