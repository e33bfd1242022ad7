// rft implied spread book engine. Two redundant market-data lines and a
// snapshot line feed 256 ten-level books; every spread that uses a changed
// instrument is recomputed in the systolic array, and decisions leave on a
// one-beat stream before the frame that caused them has ended. A frame that
// ends bad is rolled back and its decisions are retracted.
module rft_top
  import rft_pkg::*;
#(
    parameter rft_cfg_t CFG = RFT_CFG_DEFAULT,
    parameter type ladder_req_t = rft_ladder_req_t,
    parameter type ladder_rsp_t = rft_ladder_rsp_t
) (
    input logic clk,
    input logic rst_n,

    // Line A
    input  logic [RFT_AXIS_W-1:0] s_axis_a_tdata,
    input  logic [RFT_KEEP_W-1:0] s_axis_a_tkeep,
    input  logic                  s_axis_a_tvalid,
    output logic                  s_axis_a_tready,
    input  logic                  s_axis_a_tlast,
    input  logic                  s_axis_a_tuser,

    // Line B
    input  logic [RFT_AXIS_W-1:0] s_axis_b_tdata,
    input  logic [RFT_KEEP_W-1:0] s_axis_b_tkeep,
    input  logic                  s_axis_b_tvalid,
    output logic                  s_axis_b_tready,
    input  logic                  s_axis_b_tlast,
    input  logic                  s_axis_b_tuser,

    // Snapshot line
    input  logic [RFT_AXIS_W-1:0] s_axis_snap_tdata,
    input  logic [RFT_KEEP_W-1:0] s_axis_snap_tkeep,
    input  logic                  s_axis_snap_tvalid,
    output logic                  s_axis_snap_tready,
    input  logic                  s_axis_snap_tlast,
    input  logic                  s_axis_snap_tuser,

    // Decisions, retracts and notifications
    output logic [    RFT_AXIS_W-1:0] m_axis_dec_tdata,
    output logic [RFT_DEC_USER_W-1:0] m_axis_dec_tuser,
    output logic [    RFT_KEEP_W-1:0] m_axis_dec_tkeep,
    output logic                      m_axis_dec_tvalid,
    input  logic                      m_axis_dec_tready,
    output logic                      m_axis_dec_tlast,

    // Ladder read port
    input  logic        ladder_req_valid,
    output logic        ladder_req_ready,
    input  ladder_req_t ladder_req,
    output logic        ladder_rsp_valid,
    input  logic        ladder_rsp_ready,
    output ladder_rsp_t ladder_rsp,

    // Register file
    input  logic [15:0] s_axil_awaddr,
    input  logic [ 2:0] s_axil_awprot,
    input  logic        s_axil_awvalid,
    output logic        s_axil_awready,
    input  logic [31:0] s_axil_wdata,
    input  logic [ 3:0] s_axil_wstrb,
    input  logic        s_axil_wvalid,
    output logic        s_axil_wready,
    output logic [ 1:0] s_axil_bresp,
    output logic        s_axil_bvalid,
    input  logic        s_axil_bready,
    input  logic [15:0] s_axil_araddr,
    input  logic [ 2:0] s_axil_arprot,
    input  logic        s_axil_arvalid,
    output logic        s_axil_arready,
    output logic [31:0] s_axil_rdata,
    output logic [ 1:0] s_axil_rresp,
    output logic        s_axil_rvalid,
    input  logic        s_axil_rready
);

  localparam int unsigned SLOTS = CFG.legs + 1;

  // Rows, ladders and the structs that carry them, sized by the configuration
  typedef rft_level_t [CFG.levels-1:0] row_t;
  typedef rft_code_t [CFG.levels-1:0] code_row_t;
  typedef rft_ladder_level_t [CFG.levels-1:0] ladder_t;

  typedef struct packed {
    logic [RFT_INST_W-1:0] instrument;
    logic [RFT_SEQ_W-1:0]  seq;
    row_t                  bid;
    row_t                  ask;
  } snap_write_t;

  typedef struct packed {
    row_t bid;
    row_t ask;
    logic uncorrectable;
  } mirror_rsp_t;

  typedef struct packed {
    logic [RFT_SPREAD_W-1:0]                       spread;
    rft_tags_t                                     tags;
    logic                                          kill;
    rft_spread_def_t                               definition;
    logic [RFT_KINDS-1:0]                          ladder_valid;
    ladder_t [RFT_KINDS-1:0]                       ladders;
    logic [1:0][RFT_LEGS_MAX-1:0][RFT_PRICE_W-1:0] leg_price;
  } tail_t;

  typedef rft_table_req_t table_req_t;
  typedef rft_table_rsp_t table_rsp_t;

  // Unit control, table port and counters
  rft_rx_ctrl_t                                              rx_ctrl;
  rft_arb_ctrl_t                                             arb_ctrl;
  rft_dec_ctrl_t                                             dec_ctrl;
  logic                                                      table_req_valid;
  table_req_t                                                table_req;
  logic               [      RFT_TABLES-1:0]                 table_rsp_valid;
  table_rsp_t         [      RFT_TABLES-1:0]                 table_rsp;
  rft_rx_counts_t                                            rx_a_counts;
  rft_rx_counts_t                                            rx_b_counts;
  rft_rx_counts_t                                            rx_s_counts;
  rft_arb_counts_t                                           arb_counts;
  rft_book_counts_t                                          book_counts;
  rft_recov_counts_t                                         recov_counts;
  rft_syst_counts_t                                          syst_counts;
  rft_dec_counts_t                                           dec_counts;
  rft_channel_state_t [RFT_CHANNELS_MAX-1:0]                 channel_state;

  // Receivers
  logic                                                      rx_a_msg_valid;
  rft_rx_msg_t                                               rx_a_msg;
  logic                                                      rx_a_start_valid;
  rft_frame_start_t                                          rx_a_start;
  logic                                                      rx_a_end_valid;
  rft_frame_end_t                                            rx_a_end;
  logic                                                      rx_b_msg_valid;
  rft_rx_msg_t                                               rx_b_msg;
  logic                                                      rx_b_start_valid;
  rft_frame_start_t                                          rx_b_start;
  logic                                                      rx_b_end_valid;
  rft_frame_end_t                                            rx_b_end;
  logic                                                      rx_s_msg_valid;
  rft_rx_msg_t                                               rx_s_msg;
  // Snapshot frames need no start event, because they are committed whole at their end
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                      rx_s_start_valid;
  rft_frame_start_t                                          rx_s_start;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                      rx_s_end_valid;
  rft_frame_end_t                                            rx_s_end;

  // Line events after frame kills
  logic                                                      line_a_msg_valid;
  logic                                                      line_a_end_valid;
  rft_frame_end_t                                            line_a_end;
  logic                                                      line_b_msg_valid;
  logic                                                      line_b_end_valid;
  rft_frame_end_t                                            line_b_end;
  logic                                                      kill_valid;
  logic                                                      kill_full;
  logic                                                      kill_line;
  logic               [       RFT_TAG_W-1:0]                 kill_tag;
  logic               [                 1:0]                 line_hold;
  logic                                                      oldest_open;
  logic                                                      oldest_line;
  logic               [       RFT_TAG_W-1:0]                 oldest_tag;
  logic                                                      reuse_held;

  // Line heads and the spreads that hold them
  logic               [                 1:0][RFT_INST_W-1:0] head_instrument;
  logic               [                 1:0][RFT_INST_W-1:0] queue_instrument;
  logic               [                 1:0][RFT_INST_W-1:0] line_instrument;
  logic               [                 1:0]                 head_few_spreads;
  logic               [                 1:0]                 head_spread_queued;
  logic               [                 1:0]                 queue_few_spreads;
  logic               [                 1:0]                 queue_spread_queued;
  logic               [                 1:0]                 line_few_spreads;
  logic               [                 1:0]                 line_spread_queued;

  // Classifier stream and sequencing
  logic                                                      cls_valid;
  logic                                                      cls_ready;
  rft_cls_t                                                  cls;
  logic                                                      journal_free;
  logic                                                      journal_spare;
  logic                                                      ahead_valid;
  rft_cls_t                                                  ahead;
  logic                                                      drain_valid;
  logic                                                      drain_ready;
  rft_cls_t                                                  drain;
  logic               [RFT_CHANNELS_MAX-1:0]                 drain_next;
  logic                                                      drain_pending;
  logic                                                      redo_valid;
  rft_cls_t                                                  redo;
  logic                                                      retire_valid;
  rft_seq_event_t                                            retire;
  logic                                                      rewind_valid;
  rft_seq_event_t                                            rewind;
  logic                                                      start_valid;
  rft_seq_event_t                                            start;
  logic                                                      floor_raise_valid;
  logic               [   RFT_CHANNEL_W-1:0]                 floor_raise_channel;
  logic               [       RFT_SEQ_W-1:0]                 floor_raise_seq;
  logic                                                      expiry_valid;
  logic               [   RFT_CHANNEL_W-1:0]                 expiry_channel;
  logic                                                      rollback_active;

  // Books, staleness and recovery
  logic               [ CFG.instruments-1:0]                 stale;
  logic               [ CFG.instruments-1:0]                 journal_applied;
  logic                                                      stale_req_valid;
  rft_stale_req_t                                            stale_req;
  logic                                                      stale_event_valid;
  rft_stale_event_t                                          stale_event;
  logic                                                      snap_write_valid;
  logic                                                      snap_write_ready;
  snap_write_t                                               snap_write;
  logic                                                      replay_valid;
  logic                                                      replay_ready;
  rft_cls_t                                                  replay;
  logic                                                      pool_push_valid;
  rft_cls_t                                                  pool_push;
  logic                                                      touch_valid;
  logic                                                      unfail_valid;
  logic                                                      pool_closing;
  logic                                                      scan_valid;
  logic               [      RFT_INST_W-1:0]                 scan_instrument;
  logic               [   RFT_CHANNEL_W-1:0]                 scan_channel;
  logic               [       RFT_SEQ_W-1:0]                 scan_seq;
  logic                                                      scan_done;
  logic               [      RFT_INST_W-1:0]                 unfail_instrument;
  rft_cls_t                                                  touch;
  rft_tags_t                                                 spec_tags;

  // Jobs
  logic               [           SLOTS-1:0]                 mirror_read;
  logic               [           SLOTS-1:0][RFT_INST_W-1:0] mirror_instrument;
  mirror_rsp_t        [           SLOTS-1:0]                 mirror_rsp;
  logic                                                      issue_valid_q;
  logic               [    RFT_SPREAD_W-1:0]                 issue_spread_q;
  logic                                                      head_valid;
  rft_head_t                                                 head;
  logic                                                      tail_valid;
  tail_t                                                     tail;

  // Top-of-book readout
  logic                                                      tob_req_valid;
  logic               [      RFT_INST_W-1:0]                 tob_req_instrument;
  logic                                                      tob_req_side;
  logic                                                      tob_rsp_valid;
  rft_level_t                                                tob_rsp;

  rft_rx #(
      .CFG(CFG),
      .SNAPSHOT(1'b0),
      .table_req_t(table_req_t)
  ) u_rx_a (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl(rx_ctrl),
      .table_req_valid(table_req_valid),
      .table_req(table_req),
      .s_axis_tdata(s_axis_a_tdata),
      .s_axis_tkeep(s_axis_a_tkeep),
      .s_axis_tvalid(s_axis_a_tvalid),
      .s_axis_tready(s_axis_a_tready),
      .s_axis_tlast(s_axis_a_tlast),
      .s_axis_tuser(s_axis_a_tuser),
      .msg_valid(rx_a_msg_valid),
      .msg(rx_a_msg),
      .start_valid(rx_a_start_valid),
      .start(rx_a_start),
      .end_valid(rx_a_end_valid),
      .frame_end(rx_a_end),
      .counts(rx_a_counts)
  );

  rft_rx #(
      .CFG(CFG),
      .SNAPSHOT(1'b0),
      .table_req_t(table_req_t)
  ) u_rx_b (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl(rx_ctrl),
      .table_req_valid(table_req_valid),
      .table_req(table_req),
      .s_axis_tdata(s_axis_b_tdata),
      .s_axis_tkeep(s_axis_b_tkeep),
      .s_axis_tvalid(s_axis_b_tvalid),
      .s_axis_tready(s_axis_b_tready),
      .s_axis_tlast(s_axis_b_tlast),
      .s_axis_tuser(s_axis_b_tuser),
      .msg_valid(rx_b_msg_valid),
      .msg(rx_b_msg),
      .start_valid(rx_b_start_valid),
      .start(rx_b_start),
      .end_valid(rx_b_end_valid),
      .frame_end(rx_b_end),
      .counts(rx_b_counts)
  );

  rft_rx #(
      .CFG(CFG),
      .SNAPSHOT(1'b1),
      .table_req_t(table_req_t)
  ) u_rx_s (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl(rx_ctrl),
      .table_req_valid(table_req_valid),
      .table_req(table_req),
      .s_axis_tdata(s_axis_snap_tdata),
      .s_axis_tkeep(s_axis_snap_tkeep),
      .s_axis_tvalid(s_axis_snap_tvalid),
      .s_axis_tready(s_axis_snap_tready),
      .s_axis_tlast(s_axis_snap_tlast),
      .s_axis_tuser(s_axis_snap_tuser),
      .msg_valid(rx_s_msg_valid),
      .msg(rx_s_msg),
      .start_valid(rx_s_start_valid),
      .start(rx_s_start),
      .end_valid(rx_s_end_valid),
      .frame_end(rx_s_end),
      .counts(rx_s_counts)
  );

  // A frame that the arbiter kills ends bad here, and its real end and later
  // messages are dropped before any unit sees them
  rft_frame_kill u_kill_a (
      .clk(clk),
      .rst_n(rst_n),
      .rx_msg_valid(rx_a_msg_valid),
      .rx_msg_tag(rx_a_msg.tag),
      .rx_start_valid(rx_a_start_valid),
      .rx_start(rx_a_start),
      .rx_end_valid(rx_a_end_valid),
      .rx_end(rx_a_end),
      .kill_valid(kill_valid && kill_line == RFT_LINE_A),
      .kill_tag(kill_tag),
      .msg_valid(line_a_msg_valid),
      .end_valid(line_a_end_valid),
      .frame_end(line_a_end)
  );

  rft_frame_kill u_kill_b (
      .clk(clk),
      .rst_n(rst_n),
      .rx_msg_valid(rx_b_msg_valid),
      .rx_msg_tag(rx_b_msg.tag),
      .rx_start_valid(rx_b_start_valid),
      .rx_start(rx_b_start),
      .rx_end_valid(rx_b_end_valid),
      .rx_end(rx_b_end),
      .kill_valid(kill_valid && kill_line == RFT_LINE_B),
      .kill_tag(kill_tag),
      .msg_valid(line_b_msg_valid),
      .end_valid(line_b_end_valid),
      .frame_end(line_b_end)
  );

  // The line's instrument goes to rft_syst from the receiver register, not through rft_arb
  assign line_instrument[RFT_LINE_A] = rx_a_msg.msg.instrument[RFT_INST_W-1:0];
  assign line_instrument[RFT_LINE_B] = rx_b_msg.msg.instrument[RFT_INST_W-1:0];

  rft_arb #(
      .CFG(CFG)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl(arb_ctrl),
      .a_msg_valid(line_a_msg_valid),
      .a_msg(rx_a_msg),
      .a_end_valid(line_a_end_valid),
      .a_end(line_a_end),
      .b_msg_valid(line_b_msg_valid),
      .b_msg(rx_b_msg),
      .b_end_valid(line_b_end_valid),
      .b_end(line_b_end),
      .cls_valid(cls_valid),
      .cls_ready(cls_ready),
      .cls(cls),
      .journal_free(journal_free),
      .journal_spare(journal_spare),
      .line_hold(line_hold),
      .ahead_valid(ahead_valid),
      .ahead(ahead),
      .head_instrument(head_instrument),
      .queue_instrument(queue_instrument),
      .head_few_spreads(head_few_spreads),
      .head_spread_queued(head_spread_queued),
      .queue_few_spreads(queue_few_spreads),
      .queue_spread_queued(queue_spread_queued),
      .line_few_spreads(line_few_spreads),
      .line_spread_queued(line_spread_queued),
      .drain_valid(drain_valid),
      .drain_ready(drain_ready),
      .drain(drain),
      .drain_next(drain_next),
      .drain_pending(drain_pending),
      .redo_valid(redo_valid),
      .redo(redo),
      .oldest_open(oldest_open),
      .oldest_line(oldest_line),
      .oldest_tag(oldest_tag),
      .reuse_held(reuse_held),
      .kill_valid(kill_valid),
      .kill_full(kill_full),
      .kill_line(kill_line),
      .kill_tag(kill_tag),
      .retire_valid(retire_valid),
      .retire(retire),
      .rewind_valid(rewind_valid),
      .rewind(rewind),
      .rollback_active(rollback_active),
      .start_valid(start_valid),
      .start(start),
      .floor_raise_valid(floor_raise_valid),
      .floor_raise_channel(floor_raise_channel),
      .floor_raise_seq(floor_raise_seq),
      .expiry_valid(expiry_valid),
      .expiry_channel(expiry_channel),
      .channel_state(channel_state),
      .counts(arb_counts)
  );

  rft_book #(
      .CFG(CFG),
      .row_t(row_t),
      .code_row_t(code_row_t),
      .snap_write_t(snap_write_t),
      .mirror_rsp_t(mirror_rsp_t),
      .table_req_t(table_req_t)
  ) u_book (
      .clk(clk),
      .rst_n(rst_n),
      .table_req_valid(table_req_valid),
      .table_req(table_req),
      .channel_state(channel_state),
      .cls_valid(cls_valid),
      .cls_ready(cls_ready),
      .cls(cls),
      .journal_free(journal_free),
      .journal_spare(journal_spare),
      .a_start_valid(rx_a_start_valid),
      .a_start(rx_a_start),
      .b_start_valid(rx_b_start_valid),
      .b_start(rx_b_start),
      .line_hold(line_hold),
      .oldest_open(oldest_open),
      .oldest_line(oldest_line),
      .oldest_tag(oldest_tag),
      .reuse_held(reuse_held),
      .kill_full(kill_full),
      .a_end_valid(line_a_end_valid),
      .a_end(line_a_end),
      .b_end_valid(line_b_end_valid),
      .b_end(line_b_end),
      .retire_valid(retire_valid),
      .retire(retire),
      .rewind_valid(rewind_valid),
      .rewind(rewind),
      .redo_valid(redo_valid),
      .redo(redo),
      .rollback_active(rollback_active),
      .spec_tags(spec_tags),
      .stale(stale),
      .stale_req_valid(stale_req_valid),
      .stale_req(stale_req),
      .journal_applied(journal_applied),
      .snap_write_valid(snap_write_valid),
      .snap_write_ready(snap_write_ready),
      .snap_write(snap_write),
      .replay_valid(replay_valid),
      .replay_ready(replay_ready),
      .replay(replay),
      .pool_push_valid(pool_push_valid),
      .pool_push(pool_push),
      .touch_valid(touch_valid),
      .touch(touch),
      .unfail_valid(unfail_valid),
      .unfail_instrument(unfail_instrument),
      .pool_closing(pool_closing),
      .scan_valid(scan_valid),
      .scan_instrument(scan_instrument),
      .scan_channel(scan_channel),
      .scan_seq(scan_seq),
      .scan_done(scan_done),
      .mirror_read(mirror_read),
      .mirror_instrument(mirror_instrument),
      .mirror_rsp(mirror_rsp),
      .tob_req_valid(tob_req_valid),
      .tob_req_instrument(tob_req_instrument),
      .tob_req_side(tob_req_side),
      .tob_rsp_valid(tob_rsp_valid),
      .tob_rsp(tob_rsp),
      .counts(book_counts)
  );

  rft_recov #(
      .CFG(CFG),
      .row_t(row_t),
      .snap_write_t(snap_write_t),
      .table_req_t(table_req_t),
      .table_rsp_t(table_rsp_t)
  ) u_recov (
      .clk(clk),
      .rst_n(rst_n),
      .table_req_valid(table_req_valid),
      .table_req(table_req),
      .table_rsp_valid(table_rsp_valid[RFT_TABLE_INSTRUMENT]),
      .table_rsp(table_rsp[RFT_TABLE_INSTRUMENT]),
      .snap_msg_valid(rx_s_msg_valid),
      .snap_msg(rx_s_msg),
      .snap_end_valid(rx_s_end_valid),
      .snap_end(rx_s_end),
      .a_end_valid(line_a_end_valid),
      .a_end(line_a_end),
      .b_end_valid(line_b_end_valid),
      .b_end(line_b_end),
      .ahead_valid(ahead_valid),
      .ahead(ahead),
      .drain_valid(drain_valid),
      .drain_ready(drain_ready),
      .drain(drain),
      .drain_next(drain_next),
      .drain_pending(drain_pending),
      .channel_state(channel_state),
      .start_valid(start_valid),
      .start(start),
      .floor_raise_valid(floor_raise_valid),
      .floor_raise_channel(floor_raise_channel),
      .floor_raise_seq(floor_raise_seq),
      .expiry_valid(expiry_valid),
      .expiry_channel(expiry_channel),
      .rollback_active(rollback_active),
      .stale(stale),
      .stale_req_valid(stale_req_valid),
      .stale_req(stale_req),
      .stale_event_valid(stale_event_valid),
      .stale_event(stale_event),
      .journal_applied(journal_applied),
      .unfail_valid(unfail_valid),
      .unfail_instrument(unfail_instrument),
      .snap_write_valid(snap_write_valid),
      .snap_write_ready(snap_write_ready),
      .snap_write(snap_write),
      .replay_valid(replay_valid),
      .replay_ready(replay_ready),
      .replay(replay),
      .pool_push_valid(pool_push_valid),
      .pool_push(pool_push),
      .pool_closing(pool_closing),
      .scan_valid(scan_valid),
      .scan_instrument(scan_instrument),
      .scan_channel(scan_channel),
      .scan_seq(scan_seq),
      .scan_done(scan_done),
      .counts(recov_counts)
  );

  rft_syst #(
      .CFG(CFG),
      .row_t(row_t),
      .ladder_t(ladder_t),
      .mirror_rsp_t(mirror_rsp_t),
      .tail_t(tail_t),
      .table_req_t(table_req_t),
      .table_rsp_t(table_rsp_t)
  ) u_syst (
      .clk(clk),
      .rst_n(rst_n),
      .table_req_valid(table_req_valid),
      .table_req(table_req),
      .table_rsp_valid(table_rsp_valid[RFT_TABLE_SPREAD]),
      .table_rsp(table_rsp[RFT_TABLE_SPREAD]),
      .cls_valid(cls_valid && cls_ready),
      .cls(cls),
      .touch_valid(touch_valid),
      .touch(touch),
      .stale(stale),
      .stale_event_valid(stale_event_valid),
      .stale_event(stale_event),
      .rollback_active(rollback_active),
      .a_end_valid(line_a_end_valid),
      .a_end(line_a_end),
      .b_end_valid(line_b_end_valid),
      .b_end(line_b_end),
      .spec_tags(spec_tags),
      .mirror_read(mirror_read),
      .mirror_instrument(mirror_instrument),
      .mirror_rsp(mirror_rsp),
      .head_instrument(head_instrument),
      .queue_instrument(queue_instrument),
      .line_instrument(line_instrument),
      .head_few_spreads(head_few_spreads),
      .head_spread_queued(head_spread_queued),
      .queue_few_spreads(queue_few_spreads),
      .queue_spread_queued(queue_spread_queued),
      .line_few_spreads(line_few_spreads),
      .line_spread_queued(line_spread_queued),
      .issue_valid_q(issue_valid_q),
      .issue_spread_q(issue_spread_q),
      .head_valid(head_valid),
      .head(head),
      .tail_valid(tail_valid),
      .tail(tail),
      .counts(syst_counts)
  );

  rft_dec #(
      .CFG(CFG),
      .ladder_t(ladder_t),
      .tail_t(tail_t),
      .table_req_t(table_req_t),
      .table_rsp_t(table_rsp_t),
      .ladder_req_t(ladder_req_t),
      .ladder_rsp_t(ladder_rsp_t)
  ) u_dec (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl(dec_ctrl),
      .table_req_valid(table_req_valid),
      .table_req(table_req),
      .table_rsp_valid(table_rsp_valid[RFT_TABLE_THRESHOLD]),
      .table_rsp(table_rsp[RFT_TABLE_THRESHOLD]),
      .stale(stale),
      .a_start_valid(rx_a_start_valid),
      .a_start(rx_a_start),
      .a_end_valid(line_a_end_valid),
      .a_end(line_a_end),
      .b_start_valid(rx_b_start_valid),
      .b_start(rx_b_start),
      .b_end_valid(line_b_end_valid),
      .b_end(line_b_end),
      .issue_valid_q(issue_valid_q),
      .issue_spread_q(issue_spread_q),
      .head_valid(head_valid),
      .head(head),
      .tail_valid(tail_valid),
      .tail(tail),
      .m_axis_tdata(m_axis_dec_tdata),
      .m_axis_tuser(m_axis_dec_tuser),
      .m_axis_tkeep(m_axis_dec_tkeep),
      .m_axis_tvalid(m_axis_dec_tvalid),
      .m_axis_tready(m_axis_dec_tready),
      .m_axis_tlast(m_axis_dec_tlast),
      .ladder_req_valid(ladder_req_valid),
      .ladder_req_ready(ladder_req_ready),
      .ladder_req(ladder_req),
      .ladder_rsp_valid(ladder_rsp_valid),
      .ladder_rsp_ready(ladder_rsp_ready),
      .ladder_rsp(ladder_rsp),
      .counts(dec_counts)
  );

  rft_csr #(
      .CFG(CFG),
      .table_req_t(table_req_t),
      .table_rsp_t(table_rsp_t)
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

endmodule
