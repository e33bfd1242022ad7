// Receiver of one market-data or snapshot line. Every beat is registered and the header is
// checked as it passes. A frame that passes takes the line's next tag, and each 32-byte
// message is realigned from the last five beats, checked against the receiver's own copy of
// the instrument table and sent two cycles after the beat that completes it. The verdict
// follows two cycles after tlast, or after the cycle in which the duration limit ran out.
module rft_rx
  import rft_pkg::*;
#(
    parameter rft_cfg_t CFG = RFT_CFG_CALENDAR,
    parameter bit SNAPSHOT = 1'b0,
    parameter type table_req_t = rft_table_req_t
) (
    input  logic                          clk,
    // The assertions' disable iff reads rst_n synchronously
    /* verilator lint_off SYNCASYNCNET */
    input  logic                          rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  rft_rx_ctrl_t                  ctrl,
    input  logic                          table_req_valid,
    input  table_req_t                    table_req,
    input  logic         [RFT_AXIS_W-1:0] s_axis_tdata,
    input  logic         [RFT_KEEP_W-1:0] s_axis_tkeep,
    input  logic                          s_axis_tvalid,
    output logic                          s_axis_tready,
    input  logic                          s_axis_tlast,
    input  logic                          s_axis_tuser,

    output logic             msg_valid,
    output rft_rx_msg_t      msg,
    output logic             start_valid,
    output rft_frame_start_t start,
    output logic             end_valid,
    output rft_frame_end_t   frame_end,
    output rft_rx_counts_t   counts
);

  localparam int unsigned INDEX_W = 8;
  localparam int unsigned AGE_W = 16;
  localparam int unsigned HISTORY = 4;
  localparam int unsigned WINDOW = HISTORY + 1;
  localparam int unsigned TAG_W = CFG.tag_width;

  localparam logic [INDEX_W-1:0] HEADER_BEAT = INDEX_W'(5);
  localparam logic [INDEX_W-1:0] FIRST_MESSAGE_BEAT = INDEX_W'(9);
  localparam logic [1:0] MESSAGE_PHASE = 2'd1;

  // Bytes of the beat that ends the header or a message: 42 or 46 modulo 8
  localparam logic [RFT_KEEP_W-1:0] HEAD_KEEP = 8'h03;
  localparam logic [RFT_KEEP_W-1:0] HEAD_KEEP_VLAN = 8'h3f;

  localparam logic [TAG_W-1:0] TAG_FIRST = TAG_W'(1);
  localparam logic [TAG_W-1:0] TAG_LAST = '1;

  typedef enum logic [1:0] {
    RX_IDLE,
    RX_HEADER,
    RX_BODY,
    RX_DROP
  } rx_state_e;

  // Input register
  logic                                                  beat_valid;
  logic            [     RFT_AXIS_W-1:0]                 beat_data;
  logic            [     RFT_KEEP_W-1:0]                 beat_keep;
  logic                                                  beat_last;
  logic                                                  beat_user;
  logic            [        HISTORY-1:0][RFT_AXIS_W-1:0] history;
  logic            [     RFT_AXIS_W-1:0]                 previous_beat;
  logic            [        HISTORY-2:0][RFT_AXIS_W-1:0] older_beats;

  // Frame state
  rx_state_e                                             state_q;
  rx_state_e                                             state_next;
  logic            [        INDEX_W-1:0]                 beat_index;
  logic            [          AGE_W-1:0]                 age_q;
  logic            [          AGE_W-1:0]                 age_next;
  logic                                                  limit_reached_q;
  logic                                                  partial_q;
  logic                                                  partial_beat;
  logic            [          TAG_W-1:0]                 next_tag_q;
  logic            [          TAG_W-1:0]                 frame_tag_q;
  logic            [  RFT_CHANNEL_W-1:0]                 frame_channel_q;

  // Instrument table copy
  rft_inst_entry_t [CFG.instruments-1:0]                 instruments;

  // Header and payload units
  logic                                                  vlan;
  logic                                                  header_ok;
  logic            [  RFT_CHANNEL_W-1:0]                 header_channel;
  logic            [        INDEX_W-1:0]                 end_beat;
  logic                                                  checksum_zero;
  logic                                                  checksum_ok;
  rft_msg_t                                              message;
  logic                                                  well_formed;

  // Events of the current beat
  logic                                                  in_frame;
  logic                                                  first_beat;
  logic                                                  expired;
  logic            [     RFT_KEEP_W-1:0]                 head_keep;
  logic                                                  head_complete;
  logic                                                  header_beat;
  logic                                                  header_pass;
  logic                                                  header_drop;
  logic                                                  body_beat;
  logic                                                  message_slot;
  logic                                                  frame_done;
  logic                                                  end_now;
  rft_end_cause_e                                        cause;
  logic                                                  truncated;
  logic                                                  too_long;

  // Instrument table copy
  rft_inst_table #(
      .CFG(CFG),
      .table_req_t(table_req_t)
  ) u_instruments (
      .clk(clk),
      .rst_n(rst_n),
      .table_req_valid(table_req_valid),
      .table_req(table_req),
      .entries(instruments),
      // Only the owner answers reads, so the decode is not needed here
      /* verilator lint_off PINCONNECTEMPTY */
      .access(),
      .in_range(),
      .write(),
      .index(),
      .old_entry(),
      .new_entry()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Input register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axis_tready <= 1'b0;
      beat_valid <= 1'b0;
      beat_keep <= '0;
      beat_last <= 1'b0;
      beat_user <= 1'b0;
    end else begin
      s_axis_tready <= 1'b1;
      beat_valid <= s_axis_tvalid && s_axis_tready;
      if (s_axis_tvalid && s_axis_tready) begin
        beat_keep <= s_axis_tkeep;
        beat_last <= s_axis_tlast;
        beat_user <= s_axis_tuser;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s_axis_tvalid && s_axis_tready) beat_data <= s_axis_tdata;
    if (beat_valid) older_beats <= history[HISTORY-1:1];
  end

  // The header parse reads the previous beat while the first beat after reset is in the input
  // register. It is reset so that the netlist's IPv4 sum, which does not mask the unused
  // fields of that beat, starts known.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_beat <= '0;
    end else if (beat_valid) begin
      previous_beat <= beat_data;
    end
  end

  assign history = {previous_beat, older_beats};

  // Position in the frame, zero between frames
  assign in_frame = (state_q == RX_HEADER) || (state_q == RX_BODY);
  assign first_beat = beat_valid && (state_q == RX_IDLE);
  assign partial_beat = beat_valid && !beat_last && (beat_keep != '1);

  // The beat in the cycle that the limit runs out is already discarded
  assign expired = (in_frame || first_beat) && limit_reached_q;

  assign head_keep = vlan ? HEAD_KEEP_VLAN : HEAD_KEEP;
  assign head_complete = ((beat_keep & head_keep) == head_keep);

  // Header
  assign header_beat = beat_valid && !expired && ((state_q == RX_IDLE) || (state_q == RX_HEADER));
  assign header_pass = header_beat && (beat_index == HEADER_BEAT) && header_ok
      && (!beat_last || head_complete);
  assign header_drop = (expired && (state_q != RX_BODY))
      || (header_beat && beat_last && (beat_index < HEADER_BEAT))
      || (header_beat && (beat_index == HEADER_BEAT) && !header_pass);

  // Messages
  assign body_beat = beat_valid && !expired && (state_q == RX_BODY);
  assign message_slot = body_beat && (beat_index >= FIRST_MESSAGE_BEAT)
      && (beat_index[1:0] == MESSAGE_PHASE) && (beat_index <= end_beat) && !partial_q
      && head_complete;

  // Verdict
  assign frame_done = (body_beat || header_pass) && beat_last;
  assign end_now = frame_done || (expired && (state_q == RX_BODY));
  assign truncated = partial_q || (beat_index < end_beat)
      || ((beat_index == end_beat) && !head_complete);
  assign too_long = (beat_index > end_beat)
      || ((beat_index == end_beat) && ((beat_keep & ~head_keep) != '0));

  always_comb begin
    if (expired) begin
      cause = RFT_END_DURATION;
    end else if (beat_user) begin
      cause = RFT_END_MAC_BAD;
    end else if (truncated) begin
      cause = RFT_END_TRUNCATED;
    end else if (too_long) begin
      cause = RFT_END_LENGTH;
    end else if (!checksum_zero && !checksum_ok) begin
      cause = RFT_END_CHECKSUM;
    end else begin
      cause = RFT_END_GOOD;
    end
  end

  // Cycles since the first beat, compared with the limit a cycle ahead
  always_comb begin
    if (beat_valid && beat_last) begin
      age_next = '0;
    end else if (state_q != RX_IDLE || beat_valid) begin
      age_next = (age_q == '1) ? age_q : age_q + 1'b1;
    end else begin
      age_next = '0;
    end
  end

  // Next state
  always_comb begin
    state_next = state_q;
    if (expired) begin
      state_next = (beat_valid && beat_last) ? RX_IDLE : RX_DROP;
    end else if (beat_valid) begin
      if (beat_last) begin
        state_next = RX_IDLE;
      end else if (state_q == RX_IDLE) begin
        state_next = RX_HEADER;
      end else if (header_pass) begin
        state_next = RX_BODY;
      end else if (header_drop) begin
        state_next = RX_DROP;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= RX_IDLE;
      beat_index <= '0;
      age_q <= '0;
      limit_reached_q <= 1'b0;
      partial_q <= 1'b0;
      next_tag_q <= TAG_FIRST;
      frame_tag_q <= '0;
      frame_channel_q <= '0;
    end else begin
      state_q <= state_next;
      if (beat_valid) begin
        if (beat_last) begin
          beat_index <= '0;
        end else if (beat_index != '1) begin
          beat_index <= beat_index + 1'b1;
        end
        partial_q <= (partial_q && !first_beat) || partial_beat;
      end
      age_q <= age_next;
      limit_reached_q <= (age_next >= ctrl.duration_limit);
      if (header_pass) begin
        frame_tag_q <= next_tag_q;
        frame_channel_q <= header_channel;
        next_tag_q <= (next_tag_q == TAG_LAST) ? TAG_FIRST : next_tag_q + 1'b1;
      end
    end
  end

  // Outputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msg_valid <= 1'b0;
      msg <= '0;
      start_valid <= 1'b0;
      start <= '0;
      end_valid <= 1'b0;
      frame_end <= '0;
      counts <= '0;
    end else begin
      msg_valid <= message_slot && well_formed;
      if (message_slot) begin
        msg.msg <= message;
        msg.channel <= frame_channel_q;
        msg.tag <= RFT_TAG_W'(frame_tag_q);
      end

      start_valid <= header_pass;
      if (header_pass) begin
        start.channel <= header_channel;
        start.tag <= RFT_TAG_W'(next_tag_q);
      end

      end_valid <= end_now;
      if (end_now) begin
        frame_end.channel <= header_pass ? header_channel : frame_channel_q;
        frame_end.tag <= RFT_TAG_W'(header_pass ? next_tag_q : frame_tag_q);
        frame_end.good <= (cause == RFT_END_GOOD);
        frame_end.cause <= cause;
      end

      counts.frame_good  <= end_now && (cause == RFT_END_GOOD);
      counts.frame_bad   <= end_now && (cause != RFT_END_GOOD);
      counts.header_drop <= header_drop;
      counts.malformed   <= message_slot && !well_formed;
    end
  end

  rft_rx_header #(
      .CFG(CFG),
      .SNAPSHOT(SNAPSHOT),
      .INDEX_W(INDEX_W)
  ) u_header (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl(ctrl),
      .beat_valid(beat_valid),
      .beat_index(beat_index),
      .beat_data(beat_data),
      .previous_data(history[HISTORY-1]),
      .vlan(vlan),
      .header_ok(header_ok),
      .channel(header_channel),
      .end_beat(end_beat),
      .checksum_zero(checksum_zero)
  );

  rft_rx_checksum #(
      .INDEX_W(INDEX_W)
  ) u_checksum (
      .clk(clk),
      .rst_n(rst_n),
      .beat_valid(beat_valid),
      .beat_index(beat_index),
      .beat_last(beat_last),
      .vlan(vlan),
      .beat_data(beat_data),
      .beat_keep(beat_keep),
      .checksum_ok(checksum_ok)
  );

  rft_rx_message #(
      .CFG(CFG),
      .SNAPSHOT(SNAPSHOT),
      .WINDOW(WINDOW)
  ) u_message (
      .instruments(instruments),
      .vlan(vlan),
      .channel(frame_channel_q),
      .window({beat_data, history}),
      .message(message),
      .well_formed(well_formed)
  );

`ifndef SYNTHESIS
  // Frame bookkeeping for the checks below
  logic                     open_q;
  logic [    RFT_TAG_W-1:0] open_tag_q;
  logic [RFT_CHANNEL_W-1:0] open_channel_q;
  logic [        TAG_W-1:0] expected_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_tag_q <= TAG_FIRST;
    end else if (start_valid) begin
      expected_tag_q <= (expected_tag_q == TAG_LAST) ? TAG_FIRST : expected_tag_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      open_tag_q <= '0;
      open_channel_q <= '0;
    end else if (end_valid) begin
      open_q <= 1'b0;
    end else if (start_valid) begin
      open_q <= 1'b1;
      open_tag_q <= start.tag;
      open_channel_q <= start.channel;
    end
  end

  a_ready_stays_high :
  assert property (@(posedge clk) disable iff (!rst_n) s_axis_tready |=> s_axis_tready);

  a_message_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      msg_valid |=> !msg_valid ##1 !msg_valid ##1 !msg_valid);

  a_start_tag_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid |-> start.tag != '0);

  a_end_tag_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) end_valid |-> frame_end.tag != '0);

  a_message_tag_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) msg_valid |-> msg.tag != '0);

  a_start_between_frames :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid |-> !open_q);

  a_message_inside_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      msg_valid |-> open_q && msg.tag == open_tag_q && msg.channel == open_channel_q);

  a_end_closes_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_valid |-> (open_q && frame_end.tag == open_tag_q)
          || (start_valid && frame_end.tag == start.tag));

  a_end_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_valid |-> frame_end.good == (frame_end.cause == RFT_END_GOOD));

  a_end_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      (counts.frame_good || counts.frame_bad) == end_valid);

  a_start_without_drop :
  assert property (@(posedge clk) disable iff (!rst_n) !(start_valid && counts.header_drop));

  a_start_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_valid |=> !start_valid ##1 !start_valid ##1 !start_valid ##1 !start_valid);

  a_tag_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_valid |-> start.tag == RFT_TAG_W'(expected_tag_q));

  a_message_instrument_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      msg_valid |-> 32'(msg.msg.instrument) < CFG.instruments);

  a_message_in_body :
  assert property (@(posedge clk) disable iff (!rst_n) message_slot |-> state_q == RX_BODY);

  a_next_tag_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) next_tag_q != '0);
`endif

endmodule
