// Frame builder, line queues and generator books of the top-level testbench
package rft_tb_pkg;
  import rft_pkg::*;

  typedef byte unsigned bytes_t[$];

  // One cycle on an input line, idle when valid is low
  typedef struct {
    bit        valid;
    bit [63:0] data;
    bit [7:0]  keep;
    bit        last;
    bit        user;
    int        frame;
    int        index;
  } beat_t;

  // UDP checksum modes
  localparam int CSUM_ZERO = 0;
  localparam int CSUM_GOOD = 1;
  localparam int CSUM_BAD = 2;

  function automatic rft_msg_t make_msg(rft_op_e op, bit side, int level, int instrument,
                                        bit [31:0] seq, bit [31:0] price, bit [31:0] quantity,
                                        bit end_of_event);
    rft_msg_t msg;
    msg.op = op;
    msg.side = side;
    msg.level = RFT_LEVEL_W'(level);
    msg.instrument = RFT_INST_ID_W'(instrument);
    msg.seq = seq;
    msg.price = price;
    msg.quantity = quantity;
    msg.end_of_event = end_of_event;
    return msg;
  endfunction

  // Message layout on the wire, big-endian fields
  function automatic void put_msg(ref bytes_t q, input rft_msg_t msg,
                                  input byte unsigned flags_extra,
                                  input byte unsigned reserved_fill);
    byte unsigned b[32];
    foreach (b[i]) b[i] = 0;
    b[0] = 8'(msg.op);
    b[1] = {6'd0, msg.side, msg.end_of_event} | flags_extra;
    b[2] = 8'(msg.level);
    b[3] = reserved_fill;
    b[4] = msg.instrument[15:8];
    b[5] = msg.instrument[7:0];
    b[6] = reserved_fill;
    b[7] = reserved_fill;
    for (int i = 0; i < 4; i++) begin
      b[8+i]  = msg.seq[31-8*i-:8];
      b[12+i] = msg.price[31-8*i-:8];
      b[16+i] = msg.quantity[31-8*i-:8];
    end
    for (int i = 20; i < 32; i++) b[i] = reserved_fill;
    foreach (b[i]) q.push_back(b[i]);
  endfunction

  function automatic bit [15:0] fold16(bit [31:0] sum);
    while (sum[31:16] != 0) sum = {16'd0, sum[15:0]} + {16'd0, sum[31:16]};
    return sum[15:0];
  endfunction

  function automatic bit [31:0] sum16(const ref bytes_t q, input int first, input int count);
    bit [31:0] sum = 0;
    for (int i = 0; i < count; i += 2) begin
      bit [15:0] word;
      word[15:8] = q[first+i];
      word[7:0]  = (i + 1 < count) ? q[first+i+1] : 8'd0;
      sum += {16'd0, word};
    end
    return sum;
  endfunction

  // Ethernet II, optional 802.1Q, IPv4 and UDP around a message payload
  class rft_tb_frame;
    bit vlan = 0;
    bit [15:0] vlan_tci = 16'h0064;
    bit [15:0] outer_type = 16'h8100;
    bit [15:0] ether_type = 16'h0800;
    bit [7:0] version_ihl = 8'h45;
    bit [15:0] flags_fragment = 16'h4000;
    bit [7:0] protocol = 8'd17;
    bit ip_checksum_bad = 0;
    bit [31:0] src_ip = 32'h0a00_0001;
    bit [31:0] dst_ip = 32'hef01_0001;
    bit [15:0] src_port = 16'd4000;
    bit [15:0] dst_port = 16'd5000;
    int total_length_delta = 0;
    int udp_length_delta = 0;
    int checksum_mode = CSUM_GOOD;
    bytes_t payload;
    int extra_bytes = 0;
    int cut_at = -1;
    byte unsigned reserved_fill = 0;
    rft_msg_t msgs[$];

    function void add(rft_msg_t msg);
      msgs.push_back(msg);
      put_msg(payload, msg, 0, reserved_fill);
    endfunction

    function int header_bytes();
      return vlan ? 46 : 42;
    endfunction

    function void build(ref bytes_t q);
      int ip;
      int udp;
      int udp_length;
      int total_length;
      bit [15:0] csum;
      q.delete();
      for (int i = 0; i < 6; i++) q.push_back(8'h01 + 8'(i));
      for (int i = 0; i < 6; i++) q.push_back(8'h20 + 8'(i));
      if (vlan) begin
        q.push_back(outer_type[15:8]);
        q.push_back(outer_type[7:0]);
        q.push_back(vlan_tci[15:8]);
        q.push_back(vlan_tci[7:0]);
      end
      q.push_back(ether_type[15:8]);
      q.push_back(ether_type[7:0]);

      // IPv4
      ip = q.size();
      udp_length = 8 + payload.size() + udp_length_delta;
      total_length = 20 + 8 + payload.size() + total_length_delta;
      q.push_back(version_ihl);
      q.push_back(8'h00);
      q.push_back(8'(total_length >> 8));
      q.push_back(8'(total_length));
      q.push_back(8'h12);
      q.push_back(8'h34);
      q.push_back(flags_fragment[15:8]);
      q.push_back(flags_fragment[7:0]);
      q.push_back(8'd64);
      q.push_back(protocol);
      q.push_back(8'h00);
      q.push_back(8'h00);
      for (int i = 0; i < 4; i++) q.push_back(src_ip[31-8*i-:8]);
      for (int i = 0; i < 4; i++) q.push_back(dst_ip[31-8*i-:8]);
      csum = ~fold16(sum16(q, ip, 20));
      if (ip_checksum_bad) csum = csum ^ 16'h0101;
      q[ip+10] = csum[15:8];
      q[ip+11] = csum[7:0];

      // UDP
      udp = q.size();
      q.push_back(src_port[15:8]);
      q.push_back(src_port[7:0]);
      q.push_back(dst_port[15:8]);
      q.push_back(dst_port[7:0]);
      q.push_back(8'(udp_length >> 8));
      q.push_back(8'(udp_length));
      q.push_back(8'h00);
      q.push_back(8'h00);
      foreach (payload[i]) q.push_back(payload[i]);
      if (checksum_mode != CSUM_ZERO) begin
        bit [31:0] sum;
        sum = sum16(q, udp, 8 + payload.size());
        sum += {16'd0, src_ip[31:16]} + {16'd0, src_ip[15:0]};
        sum += {16'd0, dst_ip[31:16]} + {16'd0, dst_ip[15:0]};
        sum += 32'd17 + 32'(8 + payload.size());
        csum = ~fold16(sum);
        if (csum == 0) csum = 16'hffff;
        if (checksum_mode == CSUM_BAD) csum = csum ^ 16'h8001;
        q[udp+6] = csum[15:8];
        q[udp+7] = csum[7:0];
      end

      // Length and truncation faults
      for (int i = 0; i < extra_bytes; i++) q.push_back(8'hee);
      if (cut_at >= 0) while (q.size() > cut_at) void'(q.pop_back());
    endfunction
  endclass

  // Split a frame into beats, with idle cycles after the listed beats
  function automatic void frame_beats(ref beat_t beats[$], input bytes_t q, input int frame,
                                      input bit mac_bad, input int gap_after[int]);
    int count;
    count = (q.size() + 7) / 8;
    for (int i = 0; i < count; i++) begin
      beat_t beat;
      beat.valid = 1;
      beat.data  = 0;
      beat.keep  = 0;
      for (int j = 0; j < 8; j++) begin
        if (8 * i + j < q.size()) begin
          beat.data[8*j+:8] = q[8*i+j];
          beat.keep[j] = 1;
        end
      end
      beat.last  = (i == count - 1);
      beat.user  = beat.last && mac_bad;
      beat.frame = frame;
      beat.index = i;
      beats.push_back(beat);
      if (gap_after.exists(i)) begin
        for (int k = 0; k < gap_after[i]; k++) begin
          beat_t idle;
          idle.valid = 0;
          idle.data  = 0;
          idle.keep  = 0;
          idle.last  = 0;
          idle.user  = 0;
          idle.frame = -1;
          idle.index = -1;
          beats.push_back(idle);
        end
      end
    end
  endfunction

  localparam int LINES = 3;
  localparam int LINE_SNAP = 2;
  localparam int USED_INSTRUMENTS = 16;
  localparam int GEN_INSTRUMENTS = 32;
  localparam int INCR_PORT = 5000;
  localparam int SNAP_PORT = 6000;

  function automatic int urand(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic beat_t idle_beat();
    beat_t beat;
    beat.valid = 0;
    beat.data  = 0;
    beat.keep  = 0;
    beat.last  = 0;
    beat.user  = 0;
    beat.frame = -1;
    beat.index = -1;
    return beat;
  endfunction

  // A frame as sent, with what the model made of it
  class rft_tb_sent;
    int line;
    bytes_t bytes;
    bit mac_bad;
    bit timed_out;
    bit started;
    bit ended;
    longint first_cycle;
    bit header_ok;
    bit good;
    int channel;
    int tag;
    rft_msg_t msgs[$];
    int msg_last[$];
    int next_msg;
    bit start_sent;
    int ip_offset;
  endclass

  typedef struct {
    int count;
    int price[10];
    int quantity[10];
  } gen_side_t;

  // Line queues and generator books. The generator book is the intended book of every used
  // instrument, so that the random operations it makes are allowed ones.
  class rft_tb_stim;
    beat_t line_q[LINES][$];
    rft_tb_sent sent[int];
    int sent_count = 0;
    bit [31:0] duration_limit = 256;
    int inst_channel[RFT_INSTRUMENTS_MAX];
    gen_side_t gen_book[GEN_INSTRUMENTS][2];
    bit [31:0] next_seq[RFT_CHANNELS_MAX];
    int levels = RFT_LEVELS_MAX;
    int errors = 0;
    string first_error = "";

    function void error(string reason);
      if (errors == 0) first_error = reason;
      errors++;
      $display("ERROR %s", reason);
    endfunction

    function void pad_line(int line, int length);
      while (line_q[line].size() < length) line_q[line].push_back(idle_beat());
    endfunction

    function void align_lines();
      int length;
      length = line_q[0].size();
      if (line_q[1].size() > length) length = line_q[1].size();
      pad_line(0, length);
      pad_line(1, length);
    endfunction

    function rft_tb_frame incr_frame(int channel);
      rft_tb_frame frame;
      frame = new;
      frame.dst_port = 16'(INCR_PORT + channel);
      frame.vlan = $urandom % 2;
      frame.checksum_mode = ($urandom % 4 == 0) ? CSUM_ZERO : CSUM_GOOD;
      return frame;
    endfunction

    // The same frame on A and B, B delayed by skew cycles (A when negative)
    function void queue_pair(rft_tb_frame frame, int skew = 0, bit bad_a = 0, bit bad_b = 0);
      align_lines();
      if (skew > 0) pad_line(1, line_q[1].size() + skew);
      if (skew < 0) pad_line(0, line_q[0].size() - skew);
      void'(queue_frame(0, frame, bad_a));
      void'(queue_frame(1, frame, bad_b));
    endfunction

    function int leg_base(int instrument);
      return (instrument % 4 == 2) ? 0 : 1000 + 10 * (instrument % 4);
    endfunction

    function void gen_fill(int instrument, int bid_count, int ask_count);
      int price;
      // Builds with fewer levels get books that fit them
      if (bid_count > levels) bid_count = levels;
      if (ask_count > levels) ask_count = levels;
      price = leg_base(instrument) - 1;
      gen_book[instrument][0].count = bid_count;
      for (int k = 0; k < 10; k++) begin
        gen_book[instrument][0].price[k] = price;
        gen_book[instrument][0].quantity[k] = (k < bid_count) ? urand(1, 40) : 0;
        price -= urand(2, 4);
      end
      price = leg_base(instrument) + 1;
      gen_book[instrument][1].count = ask_count;
      for (int k = 0; k < 10; k++) begin
        gen_book[instrument][1].price[k] = price;
        gen_book[instrument][1].quantity[k] = (k < ask_count) ? urand(1, 40) : 0;
        price += urand(2, 4);
      end
    endfunction

    // One snapshot as one frame on the snapshot line
    function void queue_snapshot(int instrument, bit [31:0] seq, int gap_before = 0,
                                 bit mac_bad = 0);
      rft_tb_frame frame;
      int channel;
      int bids;
      int asks;
      channel = inst_channel[instrument];
      bids = gen_book[instrument][0].count;
      asks = gen_book[instrument][1].count;
      frame = new;
      frame.dst_port = 16'(SNAP_PORT + channel);
      frame.vlan = $urandom % 2;
      frame.add(make_msg(
                RFT_OP_SNAP_HEADER,
                0,
                0,
                instrument,
                seq,
                0,
                {
                  16'd0, 8'(bids), 8'(asks)
                },
                bids + asks == 0
                ));
      for (int k = 0; k < bids; k++)
      frame.add(make_msg(
                RFT_OP_SNAP_LEVEL,
                0,
                k,
                instrument,
                seq,
                gen_book[instrument][0].price[k],
                gen_book[instrument][0].quantity[k],
                asks == 0 && k == bids - 1
                ));
      for (int k = 0; k < asks; k++)
      frame.add(make_msg(
                RFT_OP_SNAP_LEVEL,
                1,
                k,
                instrument,
                seq,
                gen_book[instrument][1].price[k],
                gen_book[instrument][1].quantity[k],
                k == asks - 1
                ));
      void'(queue_frame(LINE_SNAP, frame, mac_bad, gap_before));
    endfunction

    // Apply an operation to the generator book, return 0 when it is not allowed
    function bit gen_apply(rft_msg_t msg);
      gen_side_t side;
      int k;
      int price;
      bit bid;
      if (int'(msg.instrument) >= GEN_INSTRUMENTS) return 0;
      side = gen_book[msg.instrument][msg.side];
      k = int'(msg.level);
      price = int'(msg.price);
      bid = (msg.side == 0);
      case (msg.op)
        RFT_OP_ADD: begin
          if (k > side.count || msg.quantity == 0) return 0;
          if (k > 0 && !(bid ? price < side.price[k-1] : price > side.price[k-1])) return 0;
          if (k < side.count && !(bid ? price > side.price[k] : price < side.price[k])) return 0;
          for (int j = levels - 1; j > k; j--) begin
            side.price[j] = side.price[j-1];
            side.quantity[j] = side.quantity[j-1];
          end
          side.price[k] = price;
          side.quantity[k] = int'(msg.quantity);
          if (side.count < levels) side.count++;
        end
        RFT_OP_CHANGE: begin
          if (k >= side.count || msg.quantity == 0) return 0;
          if (k > 0 && !(bid ? price < side.price[k-1] : price > side.price[k-1])) return 0;
          if (k + 1 < side.count && !(bid ? price > side.price[k+1] : price < side.price[k+1]))
            return 0;
          side.price[k] = price;
          side.quantity[k] = int'(msg.quantity);
        end
        RFT_OP_DELETE: begin
          if (k >= side.count) return 0;
          for (int j = k; j < levels - 1; j++) begin
            side.price[j] = side.price[j+1];
            side.quantity[j] = side.quantity[j+1];
          end
          side.quantity[levels-1] = 0;
          side.count--;
        end
        default: return 0;
      endcase
      gen_book[msg.instrument][msg.side] = side;
      return 1;
    endfunction

    // A random allowed operation on an instrument, applied to the generator book
    function rft_msg_t gen_random_op(int instrument, bit end_of_event);
      rft_msg_t msg;
      gen_side_t side;
      bit side_bit;
      int k;
      int choice;
      int price;
      int step;
      for (int attempt = 0; attempt < 50; attempt++) begin
        side_bit = $urandom % 2;
        side = gen_book[instrument][side_bit];
        step = side_bit ? 1 : -1;
        choice = urand(0, 9);
        if (side.count == 0 || (choice < 4 && side.count < levels)) begin
          k = urand(0, side.count);
          if (k == 0)
            price = (side.count == 0) ? leg_base(instrument) - step : side.price[0] - step;
          else price = side.price[k-1] + step * urand(1, 2);
          msg = make_msg(
              RFT_OP_ADD,
              side_bit,
              k,
              instrument,
              next_seq[inst_channel[instrument]],
              price,
              urand(
                  1, 40
              ),
              end_of_event
          );
        end else if (choice < 8) begin
          k = urand(0, side.count - 1);
          msg = make_msg(
              RFT_OP_CHANGE,
              side_bit,
              k,
              instrument,
              next_seq[inst_channel[instrument]],
              side.price[k],
              urand(
                  1, 40
              ),
              end_of_event
          );
        end else begin
          k = urand(0, side.count - 1);
          msg = make_msg(
              RFT_OP_DELETE,
              side_bit,
              k,
              instrument,
              next_seq[inst_channel[instrument]],
              side.price[k],
              0,
              end_of_event
          );
        end
        if (gen_apply(msg)) begin
          next_seq[inst_channel[instrument]]++;
          return msg;
        end
      end
      error($sformatf("no allowed operation found for instrument %0d", instrument));
      return msg;
    endfunction

    function rft_msg_t op_msg(rft_op_e op, int instrument, bit side, int level, int price,
                              int quantity, bit end_of_event);
      rft_msg_t msg;
      msg = make_msg(
          op,
          side,
          level,
          instrument,
          next_seq[inst_channel[instrument]],
          price,
          quantity,
          end_of_event
      );
      next_seq[inst_channel[instrument]]++;
      void'(gen_apply(msg));
      return msg;
    endfunction

    // An event of random operations on instruments of one channel, as one frame on both lines
    function void queue_event(int channel, int count, int skew = 0);
      rft_tb_frame frame;
      frame = incr_frame(channel);
      for (int i = 0; i < count; i++)
      frame.add(gen_random_op(4 * channel + urand(0, 3), i == count - 1));
      queue_pair(frame, skew);
    endfunction

    // Queue one frame on a line, returns its record
    function rft_tb_sent queue_frame(int line, rft_tb_frame frame, bit mac_bad = 0,
                                     int gap_before = 0, int inner_gaps = 0, int hold = 0);
      rft_tb_sent rec;
      int gaps[int];
      int beats;
      int span;
      rec = new;
      rec.line = line;
      rec.mac_bad = mac_bad;
      frame.build(rec.bytes);
      rec.ip_offset = frame.vlan ? 18 : 14;
      beats = (rec.bytes.size() + 7) / 8;
      span = beats;
      for (int i = 0; i < beats - 1; i++) begin
        if (inner_gaps > 0 && urand(0, 3) == 0) begin
          gaps[i] = urand(1, inner_gaps);
          span += gaps[i];
        end
      end
      if (hold > 0) begin
        gaps[beats-2] = hold;
        span += hold;
      end
      rec.timed_out = (span - 1 >= int'(duration_limit[15:0]));
      for (int i = 0; i < gap_before; i++) line_q[line].push_back(idle_beat());
      sent[sent_count] = rec;
      frame_beats(line_q[line], rec.bytes, sent_count, mac_bad, gaps);
      sent_count++;
      return rec;
    endfunction

    // Price for an add at level k that keeps the order, or the best level when there is no room
    function int add_price(int instrument, bit side, ref int level);
      gen_side_t book;
      int step;
      book = gen_book[instrument][side];
      step = side ? 1 : -1;
      if (book.count == 0) return leg_base(instrument) - step;
      if (level >= book.count) return book.price[book.count-1] + 3 * step;
      if (level == 0) return book.price[0] - 3 * step;
      if ((book.price[level-1] - book.price[level]) * (-step) >= 2)
        return (book.price[level-1] + book.price[level]) / 2;
      level = 0;
      return book.price[0] - 3 * step;
    endfunction
  endclass

endpackage
