// Ethernet, IPv4 and UDP header checks of one receive line
//
// Fields are read from a view shifted back by four bytes when the frame has
// an 802.1Q tag, so both header lengths are parsed by the same code. That
// view of beat k needs beat k + 1, so the parse runs one beat behind. The
// IPv4 checksum and group address are settled with beat 4, and beat 5 adds
// only the port and UDP length compares to the verdict.
module rft_rx_header
  import rft_pkg::*;
#(
    parameter rft_cfg_t CFG = RFT_CFG_CALENDAR,
    parameter bit SNAPSHOT = 1'b0,
    parameter int unsigned INDEX_W = 8
) (
    input  logic                             clk,
    input  logic                             rst_n,
    // Only the channel fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  rft_rx_ctrl_t                     ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                             beat_valid,
    input  logic         [      INDEX_W-1:0] beat_index,
    // The top two bytes of a beat are only read one beat later, as previous_data
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         [   RFT_AXIS_W-1:0] beat_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [   RFT_AXIS_W-1:0] previous_data,
    output logic                             vlan,
    output logic                             header_ok,
    output logic         [RFT_CHANNEL_W-1:0] channel,
    output logic         [      INDEX_W-1:0] end_beat,
    output logic                             checksum_zero
);

  localparam int unsigned WORDS = RFT_AXIS_W / 16;
  localparam int unsigned IP_SUM_W = 20;

  // Beat in the input register when each aligned header beat is parsed
  localparam logic [INDEX_W-1:0] TAG_BEAT = INDEX_W'(1);
  localparam logic [INDEX_W-1:0] TYPE_BEAT = INDEX_W'(2);
  localparam logic [INDEX_W-1:0] LENGTH_BEAT = INDEX_W'(3);
  localparam logic [INDEX_W-1:0] ADDRESS_BEAT = INDEX_W'(4);
  localparam logic [INDEX_W-1:0] CHECKSUM_BEAT = INDEX_W'(6);

  localparam logic [15:0] ETHERTYPE_IPV4 = 16'h0800;
  localparam logic [15:0] ETHERTYPE_VLAN = 16'h8100;
  localparam logic [7:0] VERSION_IHL = 8'h45;
  localparam logic [7:0] PROTOCOL_UDP = 8'd17;
  localparam logic [15:0] FRAGMENT_MASK = 16'h3fff;
  localparam int unsigned IP_UDP_HEADERS = 28;
  localparam int unsigned IP_HEADER = 20;
  localparam logic [15:0] MIN_TOTAL_LENGTH = 16'(IP_UDP_HEADERS + RFT_MSG_BYTES);
  localparam logic [15:0] MAX_TOTAL_LENGTH =
      16'(IP_UDP_HEADERS + RFT_MSG_BYTES * RFT_MSGS_PER_FRAME_MAX);
  localparam logic [4:0] TOTAL_LENGTH_REMAINDER = 5'(IP_UDP_HEADERS % RFT_MSG_BYTES);

  // Last message beat is 5 + 4n for n messages, for either header length
  localparam logic [INDEX_W-1:0] FIRST_PAYLOAD_BEAT = INDEX_W'(5);

  logic [RFT_AXIS_W-1:0] aligned_data;
  logic [RFT_KEEP_W-1:0][7:0] field;
  logic [15:0] next_word;
  logic [WORDS:0][15:0] ip_word;
  logic [IP_SUM_W-1:0] ip_sum_q;
  logic [IP_SUM_W-1:0] ip_sum;
  logic ip_ok_q;
  logic fields_ok_q;
  logic [15:0] total_length;
  logic total_length_ok;
  logic [15:0] udp_length_q;
  logic [31:0] destination;
  logic [15:0] port;
  logic [RFT_CHANNELS_MAX-1:0] port_hit;
  logic [RFT_CHANNELS_MAX-1:0] group_hit_q;

  assign aligned_data = vlan ? {beat_data[31:0], previous_data[63:32]} : previous_data;
  assign field = aligned_data;

  // First word of the next aligned beat, already in the current beat
  assign next_word = vlan ? {beat_data[39:32], beat_data[47:40]}
      : {beat_data[7:0], beat_data[15:8]};

  // IPv4 header sum, complete with the last word of the destination address
  always_comb begin
    ip_word = '0;
    if (beat_index == TYPE_BEAT) begin
      ip_word[3] = {field[6], field[7]};
    end else if (beat_index == LENGTH_BEAT || beat_index == ADDRESS_BEAT) begin
      for (int w = 0; w < WORDS; w++) ip_word[w] = {field[2*w], field[2*w+1]};
    end
    if (beat_index == ADDRESS_BEAT) ip_word[WORDS] = next_word;
  end

  always_comb begin
    ip_sum = (beat_index == TYPE_BEAT) ? '0 : ip_sum_q;
    for (int w = 0; w <= WORDS; w++) ip_sum = ip_sum + IP_SUM_W'(ip_word[w]);
  end

  // Total length
  assign total_length = {field[0], field[1]};
  assign total_length_ok = (total_length[4:0] == TOTAL_LENGTH_REMAINDER)
      && (total_length >= MIN_TOTAL_LENGTH) && (total_length <= MAX_TOTAL_LENGTH);

  assign destination = {field[6], field[7], next_word};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vlan <= 1'b0;
      fields_ok_q <= 1'b0;
      // The type beat clears the sum, but the netlist folds that clear into the adder's XOR
      // and majority cells, which pass on an unknown sum in a gate-level run from X
      ip_sum_q <= '0;
      ip_ok_q <= 1'b0;
      group_hit_q <= '0;
      checksum_zero <= 1'b0;
    end else if (beat_valid) begin
      ip_sum_q <= ip_sum;
      if (beat_index == TAG_BEAT) begin
        vlan <= ({beat_data[39:32], beat_data[47:40]} == ETHERTYPE_VLAN);
      end
      if (beat_index == TYPE_BEAT) begin
        fields_ok_q <= ({field[4], field[5]} == ETHERTYPE_IPV4) && (field[6] == VERSION_IHL);
      end
      if (beat_index == LENGTH_BEAT) begin
        fields_ok_q <= fields_ok_q && total_length_ok && (field[7] == PROTOCOL_UDP)
            && (({field[4], field[5]} & FRAGMENT_MASK) == '0);
      end
      if (beat_index == ADDRESS_BEAT) begin
        ip_ok_q <= (ip_sum[15:0] == ~16'(ip_sum[IP_SUM_W-1:16]));
        for (int c = 0; c < CFG.channels; c++) begin
          group_hit_q[c] <= (ctrl.group_addr[c] == '0) || (ctrl.group_addr[c] == destination);
        end
      end
      if (beat_index == CHECKSUM_BEAT) begin
        checksum_zero <= ({field[0], field[1]} == '0);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      if (beat_index == LENGTH_BEAT) begin
        udp_length_q <= total_length - 16'(IP_HEADER);
        end_beat <= FIRST_PAYLOAD_BEAT + INDEX_W'((total_length - 16'(IP_UDP_HEADERS)) >> 3);
      end
    end
  end

  // Channel match
  assign port = {field[4], field[5]};

  always_comb begin
    port_hit = '0;
    for (int c = 0; c < CFG.channels; c++) begin
      port_hit[c] = ctrl.channel_enable[c]
          && (port == (SNAPSHOT ? ctrl.snap_port[c] : ctrl.incr_port[c]));
    end
  end

  always_comb begin
    channel = '0;
    for (int c = CFG.channels - 1; c >= 0; c--) begin
      if (port_hit[c]) channel = RFT_CHANNEL_W'(c);
    end
  end

  // Verdict, valid while beat 5 is in the input register
  assign header_ok = fields_ok_q && ip_ok_q && (|port_hit) && group_hit_q[channel]
      && ({field[6], field[7]} == udp_length_q);

endmodule
