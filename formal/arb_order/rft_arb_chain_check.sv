// Applies less rewinds form one unbroken run of sequences per channel
module rft_arb_chain_check
  import rft_pkg::*;
#(
    parameter int unsigned CHANNELS = RFT_CHANNELS_MAX,
    parameter int unsigned SEQ_W = RFT_SEQ_W
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      cls_valid,
    input logic                                      cls_ready,
    input rft_cls_t                                  cls,
    input logic                                      rewind_valid,
    input rft_seq_event_t                            rewind,
    input logic                                      start_valid,
    input rft_seq_event_t                            start,
    input logic                                      expiry_valid,
    input logic               [   RFT_CHANNEL_W-1:0] expiry_channel,
    input rft_channel_state_t [RFT_CHANNELS_MAX-1:0] channel_state
);

  // The rollback walk sends one rewind per undone apply, newest first. It can reach back past
  // the start of the run, and those rewinds are left alone, since E never goes below R + 1.
  localparam int unsigned COUNT_W = 16;

  logic taken;
  assign taken = cls_valid && cls_ready && cls.cls == RFT_CLS_APPLY;

  logic [CHANNELS-1:0]              restart;
  logic [CHANNELS-1:0]              restart_q;
  logic [CHANNELS-1:0]              known_q;
  logic [CHANNELS-1:0][  SEQ_W-1:0] top_q;
  logic [CHANNELS-1:0][COUNT_W-1:0] length_q;
  logic [CHANNELS-1:0]              apply_ok;
  logic [CHANNELS-1:0]              rewind_ok;

  // A snapshot start, an expiry or a rewind held at R + 1 moves E on purpose, so the run
  // starts again. An apply taken in the cycle after such an event was classified against the
  // old E, so it does not continue the run either.
  logic [CHANNELS-1:0][  SEQ_W-1:0] below_floor;

  always_comb begin
    for (int unsigned c = 0; c < CHANNELS; c++) begin
      below_floor[c] = rewind.seq[SEQ_W-1:0] - channel_state[c].rewind_floor[SEQ_W-1:0] - 1'b1;
      restart[c] = (start_valid && 32'(start.channel) == c) ||
          (expiry_valid && 32'(expiry_channel) == c) || !channel_state[c].started ||
          (rewind_valid && 32'(rewind.channel) == c && below_floor[c][SEQ_W-1]);
      apply_ok[c] = !(taken && 32'(cls.channel) == c && known_q[c]) ||
          cls.msg.seq[SEQ_W-1:0] == top_q[c] + 1'b1;
      rewind_ok[c] = !(rewind_valid && 32'(rewind.channel) == c && known_q[c] &&
                       length_q[c] != '0) ||
          rewind.seq[SEQ_W-1:0] == top_q[c];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_q <= '0;
      known_q   <= '0;
      top_q     <= '0;
      length_q  <= '0;
    end else begin
      restart_q <= restart;
      for (int unsigned c = 0; c < CHANNELS; c++) begin
        if (taken && 32'(cls.channel) == c) begin
          known_q[c]  <= !restart[c] && !restart_q[c];
          top_q[c]    <= cls.msg.seq[SEQ_W-1:0];
          length_q[c] <= known_q[c] ? length_q[c] + 1'b1 : COUNT_W'(1);
        end else if (restart[c]) begin
          known_q[c]  <= 1'b0;
          length_q[c] <= '0;
        end else if (rewind_valid && 32'(rewind.channel) == c && length_q[c] != '0) begin
          top_q[c]    <= rewind.seq[SEQ_W-1:0] - 1'b1;
          length_q[c] <= length_q[c] - 1'b1;
        end
      end
    end
  end

  logic in_run;
  logic newest_undone;
  assign in_run        = &apply_ok;
  assign newest_undone = &rewind_ok;

`ifndef SYNTHESIS
  applied_once_a :
  assert property (@(posedge clk) disable iff (!rst_n) taken |-> in_run);
  undone_newest_first_a :
  assert property (@(posedge clk) disable iff (!rst_n) rewind_valid |-> newest_undone);
`endif

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      applied_once : assert (!taken || in_run);
      undone_newest_first : assert (!rewind_valid || newest_undone);
    end
  end
`endif

endmodule
