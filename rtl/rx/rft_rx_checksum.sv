// UDP checksum accumulator of one receive line
//
// We never fold the end-around carry while the frame runs. The wide sum is
// only reduced modulo 65535 by the final compare, which checks the low half
// against the complement of the high half, so a beat costs one carry-save
// tree and one adder and the verdict cycle needs no second adder.
module rft_rx_checksum
  import rft_pkg::*;
#(
    parameter int unsigned INDEX_W = 8
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  beat_valid,
    input  logic [   INDEX_W-1:0] beat_index,
    input  logic                  beat_last,
    input  logic                  vlan,
    input  logic [RFT_AXIS_W-1:0] beat_data,
    input  logic [RFT_KEEP_W-1:0] beat_keep,
    output logic                  checksum_ok
);

  localparam int unsigned WORDS = RFT_AXIS_W / 16;
  // Enough for the longest good frame; a longer one wraps, but it ends bad on length first
  localparam int unsigned SUM_W = 27;
  localparam logic [SUM_W-1:0] PSEUDO_PROTOCOL = SUM_W'(17);

  // First counted byte is the IPv4 source address at h + 12
  localparam logic [INDEX_W-1:0] SOURCE_BEAT = INDEX_W'(3);
  localparam int unsigned SOURCE_BYTE = 2;
  localparam int unsigned SOURCE_BYTE_VLAN = 6;

  // The UDP length word is counted twice, once for the pseudo-header
  localparam logic [INDEX_W-1:0] LENGTH_BEAT = INDEX_W'(4);
  localparam logic [INDEX_W-1:0] LENGTH_BEAT_VLAN = INDEX_W'(5);
  localparam int unsigned LENGTH_WORD = 3;
  localparam int unsigned LENGTH_WORD_VLAN = 1;

  logic first_q;
  logic [RFT_KEEP_W-1:0] used_q;
  logic [WORDS-1:0] twice_q;
  logic [RFT_KEEP_W-1:0] used_next;
  logic [WORDS-1:0] twice_next;
  logic [RFT_KEEP_W-1:0] byte_used;
  logic [WORDS-1:0][16:0] operand;
  logic [SUM_W-1:0] sum_q;
  logic [SUM_W-1:0] sum;

  // Counted bytes and doubled word of the next beat
  always_comb begin
    used_next  = '0;
    twice_next = '0;
    if (!beat_last) begin
      if (beat_index >= SOURCE_BEAT) begin
        used_next = '1;
      end else if (beat_index == SOURCE_BEAT - 1'b1) begin
        for (int b = 0; b < RFT_KEEP_W; b++) begin
          used_next[b] = (b >= (vlan ? SOURCE_BYTE_VLAN : SOURCE_BYTE));
        end
      end
      if (vlan) begin
        twice_next[LENGTH_WORD_VLAN] = (beat_index == LENGTH_BEAT_VLAN - 1'b1);
      end else begin
        twice_next[LENGTH_WORD] = (beat_index == LENGTH_BEAT - 1'b1);
      end
    end
  end

  // Decoded a cycle ahead, so neither the position nor vlan is on the adder path
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q <= 1'b1;
      used_q  <= '0;
      twice_q <= '0;
    end else if (beat_valid) begin
      first_q <= beat_last;
      used_q  <= used_next;
      twice_q <= twice_next;
    end
  end

  assign byte_used = used_q & beat_keep;

  // Big-endian words
  always_comb begin
    for (int w = 0; w < WORDS; w++) begin
      logic [15:0] word;
      word[15:8] = byte_used[2*w] ? beat_data[16*w+:8] : 8'h00;
      word[7:0]  = byte_used[2*w+1] ? beat_data[16*w+8+:8] : 8'h00;
      operand[w] = twice_q[w] ? {word, 1'b0} : {1'b0, word};
    end
  end

  always_comb begin
    sum = first_q ? PSEUDO_PROTOCOL : sum_q;
    for (int w = 0; w < WORDS; w++) begin
      sum = sum + SUM_W'(operand[w]);
    end
  end

  // Reset although the first beat never reads it: a gate netlist can merge the
  // first-beat select into the adder and would carry an unknown sum into every verdict
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sum_q <= '0;
    else if (beat_valid) sum_q <= sum;
  end

  // Sum modulo 65535 is zero
  assign checksum_ok = (sum[15:0] == ~16'(sum[SUM_W-1:16]));

endmodule
