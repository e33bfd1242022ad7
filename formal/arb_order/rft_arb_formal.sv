// Proof harness of rft_arb with one channel and 4-bit sequences, so sequences wrap
// within the depth of the proof. Every input is free apart from its channel.
module rft_arb_formal
  import rft_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    input rft_arb_ctrl_t                         ctrl,
    input logic                                  a_msg_valid,
    input rft_rx_msg_t                           a_msg,
    input logic                                  a_end_valid,
    input rft_frame_end_t                        a_end,
    input logic                                  b_msg_valid,
    input rft_rx_msg_t                           b_msg,
    input logic                                  b_end_valid,
    input rft_frame_end_t                        b_end,
    input logic                                  cls_ready,
    input logic                                  drain_valid,
    input rft_cls_t                              drain,
    input logic           [RFT_CHANNELS_MAX-1:0] drain_next,
    input logic                                  drain_pending,
    input logic                                  redo_valid,
    input rft_cls_t                              redo,
    input logic                                  retire_valid,
    input rft_seq_event_t                        retire,
    input logic                                  rewind_valid,
    input rft_seq_event_t                        rewind,
    input logic                                  rollback_active,
    input logic                                  start_valid,
    input rft_seq_event_t                        start,
    input logic                                  floor_raise_valid,
    input logic           [   RFT_CHANNEL_W-1:0] floor_raise_channel,
    input logic           [       RFT_SEQ_W-1:0] floor_raise_seq,
    input logic                                  journal_free,
    input logic                                  journal_spare,
    input logic           [                 1:0] line_hold,
    input logic                                  oldest_open,
    input logic                                  oldest_line,
    input logic           [       RFT_TAG_W-1:0] oldest_tag,
    input logic                                  reuse_held,
    input logic           [                 1:0] head_few_spreads,
    input logic           [                 1:0] head_spread_queued,
    input logic           [                 1:0] queue_few_spreads,
    input logic           [                 1:0] queue_spread_queued,
    input logic           [                 1:0] line_few_spreads,
    input logic           [                 1:0] line_spread_queued
);

  localparam rft_cfg_t CFG = '{
      instruments: 4,
      levels: 3,
      spreads: 2,
      channels: 1,
      legs: 2,
      ratio_build: 1'b0,
      book_copies: 4,
      journal_depth: 8,
      pool_depth: 4,
      window_depth: 4,
      staging_depth: 4,
      line_queue_depth: 4,
      decision_queue_depth: 4,
      tag_width: 2,
      seq_width: 4
  };

  logic                                      cls_valid;
  logic                                      kill_valid;
  logic                                      kill_full;
  logic                                      kill_line;
  logic               [       RFT_TAG_W-1:0] kill_tag;
  rft_cls_t                                  cls;
  logic                                      ahead_valid;
  rft_cls_t                                  ahead;
  logic                                      drain_ready;
  logic                                      expiry_valid;
  logic               [   RFT_CHANNEL_W-1:0] expiry_channel;
  rft_channel_state_t [RFT_CHANNELS_MAX-1:0] channel_state;
  rft_arb_counts_t                           counts;

  // Start in reset, one channel only
  logic                                      started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
    assume (a_msg.channel == '0);
    assume (b_msg.channel == '0);
    assume (a_end.channel == '0);
    assume (b_end.channel == '0);
    assume (drain.channel == '0);
    assume (redo.channel == '0);
    assume (retire.channel == '0);
    assume (rewind.channel == '0);
    assume (start.channel == '0);
    assume (floor_raise_channel == '0);
  end

  rft_arb #(
      .CFG(CFG)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl(ctrl),
      .a_msg_valid(a_msg_valid),
      .a_msg(a_msg),
      .a_end_valid(a_end_valid),
      .a_end(a_end),
      .b_msg_valid(b_msg_valid),
      .b_msg(b_msg),
      .b_end_valid(b_end_valid),
      .b_end(b_end),
      .cls_valid(cls_valid),
      .cls_ready(cls_ready),
      .cls(cls),
      .ahead_valid(ahead_valid),
      .ahead(ahead),
      .head_instrument(),
      .queue_instrument(),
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
      .journal_free(journal_free),
      .journal_spare(journal_spare),
      .line_hold(line_hold),
      .expiry_valid(expiry_valid),
      .expiry_channel(expiry_channel),
      .channel_state(channel_state),
      .counts(counts)
  );

  rft_arb_order_check #(
      .CHANNELS(CFG.channels),
      .SEQ_W(CFG.seq_width)
  ) u_check (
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

endmodule
