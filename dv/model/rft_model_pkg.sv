// Transaction-level reference model of rft, written from the interface
// specification. The testbench feeds it the frames and the port events in the
// order the block sees them, and it answers with the expected books, sequence
// state, ladders, decisions, retracts and counters.
//
// Work that the block spreads over many cycles (window drain, rollback walks,
// snapshot replay, spread jobs) is done here at once, at the event that starts
// it. Outcomes that depend on that timing are marked "timing-sensitive" below.
package rft_model_pkg;
  import rft_pkg::*;

  typedef struct packed {
    logic [RFT_SPREAD_W-1:0]  spread;
    logic                     direction;
    logic [RFT_IPRICE_W-1:0]  price;
    logic [RFT_DEC_QTY_W-1:0] quantity;
    rft_tags_t                tags;
    logic [RFT_DECNUM_W-1:0]  number;
    logic [31:0]              job;
    logic [31:0]              event_id;
    logic [1:0][31:0]         source_frame;
    logic [63:0]              made;
    logic [31:0]              choice;
    logic [31:0]              option;
    logic [1:0][31:0]         tag_frame;
  } rft_model_decision_t;

  // A retract cancels the decisions numbered from first_decision up to, not including,
  // end_decision. Later decisions can carry the same tag once the line reuses it.
  typedef struct packed {
    logic                    line;
    logic [RFT_TAG_W-1:0]    tag;
    logic [RFT_DECNUM_W-1:0] first_decision;
    logic [RFT_DECNUM_W-1:0] end_decision;
  } rft_model_retract_t;

  // Frame as checked by a receiver
  class rft_model_frame;
    bit             header_ok;
    int             channel;
    int             tag;
    rft_msg_t       msgs      [$];
    int             msg_last  [$];
    bit             late      [$];
    int             malformed;
    bit             good;
    rft_end_cause_e cause;
    int             ip_offset;
  endclass

  typedef rft_model_frame rft_model_frame_t;
  typedef rft_model_frame rft_frame_info;

  // Journal entry kinds
  localparam int KIND_APPLIED = 0;
  localparam int KIND_BUFFERED = 1;
  localparam int KIND_SHADOW = 2;
  localparam int KIND_FAILED = 3;
  localparam int KIND_HELD = 4;

  // Cycles from the last beat of an ahead message to the expiry pulse, on
  // top of GAP_TIMEOUT, so that model expiry lands in the block's cycle
  localparam longint GAP_DELAY = 5;

  // Message sources at the classifier
  localparam int SOURCE_LINE = 0;
  localparam int SOURCE_DRAIN = 1;
  localparam int SOURCE_REDO = 2;

  typedef struct {
    rft_msg_t msg;
    int       channel;
    int       line;
    int       tag;
    int       frame;
    int       kind;
    rft_row_t saved;
    bit       set_stale;
    bit       converted;
    bit       open_at_cls;
    bit       event_before;
  } rft_model_entry_t;

  // Staged, windowed and pooled messages
  typedef struct {
    rft_msg_t msg;
    int       channel;
    int       line;
    int       tag;
    int       frame;
    bit       consumed;
    longint   staged_at;
  } rft_model_item_t;

  // Staged message of a good frame on its way into the window
  typedef struct {
    rft_model_item_t item;
    longint          ready;
  } rft_model_waiting_t;

  typedef struct {
    int        line;
    int        tag;
    int        channel;
    bit        ended;
    bit        good;
    bit        dead;
    bit [31:0] decision_base;
    bit        has_seq;
    bit [31:0] max_seq;
    int        counted[4];
    longint    start_time;
    longint    end_time;
    longint    killed_at;
    bit        speculative;
  } rft_model_frame_rec_t;

  typedef struct {
    longint start;
    longint price;
    longint quantity;
  } rft_model_level_t;

  // Decisions of another timing of the window entries, with the frames that were speculative
  // only there
  class rft_model_option;
    rft_model_decision_t decisions[$];
    bit cancelled[$];
    int speculative[$];
    longint merged;
  endclass

  class rft_model;
    rft_cfg_t cfg;

    // Registers and counters
    bit [31:0] rw_regs[int];
    bit [31:0] counters[RFT_CNT_COUNT];
    bit [31:0] taken_back[RFT_CNT_COUNT];

    // Books and staleness
    rft_row_t rows[RFT_INSTRUMENTS_MAX][2];
    bit stale[RFT_INSTRUMENTS_MAX];
    bit snap_held[RFT_INSTRUMENTS_MAX];
    bit sticky[RFT_INSTRUMENTS_MAX];
    bit [31:0] snap_seq[RFT_INSTRUMENTS_MAX];

    // Channel sequencing
    bit [31:0] ch_e[RFT_CHANNELS_MAX];
    bit [31:0] ch_c[RFT_CHANNELS_MAX];
    bit [31:0] ch_f[RFT_CHANNELS_MAX];
    bit [31:0] ch_r[RFT_CHANNELS_MAX];
    bit ch_started[RFT_CHANNELS_MAX];
    bit gap_running[RFT_CHANNELS_MAX];
    bit in_event[RFT_CHANNELS_MAX];
    int event_frame[RFT_CHANNELS_MAX][2];
    longint unsigned gap_timer[RFT_CHANNELS_MAX];
    bit has_high[RFT_CHANNELS_MAX];
    bit [31:0] high_good[RFT_CHANNELS_MAX];

    // Frames, journal, staging, windows and pool
    rft_model_frame_rec_t frames[int];
    int cur_frame[3];
    int next_frame_id;
    int next_tag[3];
    rft_model_entry_t journal[$];
    rft_model_item_t staged[$];
    rft_model_item_t window[$];
    rft_model_item_t pool[$];
    rft_model_item_t pending[$];
    bit late_flags[3][$];
    bit late_drop;
    longint unsigned now;
    longint unsigned deadline[3];
    bit timed[3];

    // Events, jobs and results
    bit event_mask[RFT_CHANNELS_MAX][RFT_SPREADS_MAX];
    bit deferred[RFT_SPREADS_MAX];
    bit in_rollback;
    int unsigned version[RFT_SPREADS_MAX];
    bit [RFT_KINDS-1:0] pub_valid[RFT_SPREADS_MAX];
    rft_ladder_t pub_ladder[RFT_SPREADS_MAX][RFT_KINDS];
    rft_tags_t pub_tags[RFT_SPREADS_MAX];
    logic [1:0][RFT_LEGS_MAX-1:0][RFT_PRICE_W-1:0] pub_leg_price[RFT_SPREADS_MAX];
    int pub_leg[RFT_SPREADS_MAX][RFT_LEGS_MAX];
    int pub_ratio[RFT_SPREADS_MAX][RFT_LEGS_MAX];
    int pub_listed[RFT_SPREADS_MAX];
    bit pub_listed_on[RFT_SPREADS_MAX];
    rft_model_decision_t decisions[$];
    rft_model_retract_t retracts[$];
    bit [31:0] decision_number;
    int unsigned job_serial;
    int unsigned event_serial;
    int job_source[2];

    // Open frames that delivered the events of a job held back by a rollback, and those whose
    // entries the running replay converted
    int deferred_source[RFT_SPREADS_MAX][2];
    int replay_source[2];

    // Staged messages of good frames waiting to enter the window, per line, and the model time
    // from which the next one may enter
    rft_model_waiting_t entering[2][$];
    longint entry_free;
    int entry_line;

    // A shadow entry that line messages have been let ahead of at the classifier, the cycle of
    // the last line message, and the end of the tick in progress (-1 outside a tick)
    rft_model_item_t behind_lines[$];
    longint line_cycle;
    longint tick_stop;

    // E of each channel at the end of the last cycle and of the one before
    bit [31:0] e_last[RFT_CHANNELS_MAX];
    bit [31:0] e_settled[RFT_CHANNELS_MAX];

    // Other timings of the window entries. A tentative world has not taken the entry of the
    // cycle before, and it is kept only if a bad end comes in this cycle. The worlds take every
    // input and are merged back once their state equals the main model's, and their decisions
    // are then kept as the options of a choice.
    rft_model worlds[$];
    rft_model tentative;
    bit forks;
    bit [31:0] fork_number;
    longint fork_time;
    int choice;
    bit [31:0] choice_number;
    longint choice_time;
    int choices;
    int forced_merges;
    rft_model_option options[int][$];
    bit [31:0] choice_first[int];
    bit trace;

    function new(rft_cfg_t build);
      cfg = build;
      late_drop = 1;
      forks = 1;
      reset();
    endfunction

    function void reset();
      rw_regs.delete();
      foreach (counters[k]) counters[k] = 0;
      foreach (taken_back[k]) taken_back[k] = 0;
      for (int i = 0; i < RFT_INSTRUMENTS_MAX; i++) begin
        rows[i][0] = '0;
        rows[i][1] = '0;
        stale[i] = 1'b1;
        snap_held[i] = 1'b0;
        sticky[i] = 1'b0;
        snap_seq[i] = 0;
      end
      for (int c = 0; c < RFT_CHANNELS_MAX; c++) begin
        ch_e[c] = 0;
        ch_c[c] = 0;
        ch_f[c] = 0;
        ch_r[c] = 0;
        ch_started[c] = 0;
        gap_running[c] = 0;
        in_event[c] = 0;
        event_frame[c] = '{-1, -1};
        gap_timer[c] = 0;
        e_last[c] = 0;
        e_settled[c] = 0;
        has_high[c] = 0;
        high_good[c] = 0;
        for (int s = 0; s < RFT_SPREADS_MAX; s++) event_mask[c][s] = 0;
      end
      frames.delete();
      for (int l = 0; l < 3; l++) begin
        cur_frame[l] = -1;
        next_tag[l]  = 1;
      end
      next_frame_id = 0;
      now = 0;
      for (int l = 0; l < 3; l++) begin
        late_flags[l].delete();
        timed[l] = 0;
        deadline[l] = 0;
      end
      journal.delete();
      staged.delete();
      window.delete();
      pool.delete();
      pending.delete();
      for (int s = 0; s < RFT_SPREADS_MAX; s++) begin
        deferred[s] = 0;
        deferred_source[s] = '{-1, -1};
        version[s] = 0;
        pub_valid[s] = '0;
        pub_tags[s] = '0;
        pub_leg_price[s] = '0;
        for (int k = 0; k < RFT_LEGS_MAX; k++) begin
          pub_leg[s][k] = 0;
          pub_ratio[s][k] = 0;
        end
        pub_listed[s] = 0;
        pub_listed_on[s] = 0;
        for (int k = 0; k < RFT_KINDS; k++) pub_ladder[s][k] = '0;
      end
      in_rollback = 0;
      decisions.delete();
      retracts.delete();
      decision_number = 0;
      job_serial = 0;
      event_serial = 0;
      job_source = '{-1, -1};
      replay_source = '{-1, -1};
      for (int l = 0; l < 2; l++) entering[l].delete();
      entry_free = 0;
      entry_line = 1;
      behind_lines.delete();
      line_cycle = -1;
      tick_stop = -1;
      worlds.delete();
      tentative = null;
      choice = 0;
      choices = 0;
      forced_merges = 0;
      options.delete();
      choice_first.delete();
    endfunction

    // ------------------------------------------------------------------
    // Serial sequence arithmetic

    function bit seq_lt(bit [31:0] a, bit [31:0] b);
      return rft_seq_lt(a, b, cfg.seq_width);
    endfunction

    function bit seq_le(bit [31:0] a, bit [31:0] b);
      return rft_seq_le(a, b, cfg.seq_width);
    endfunction

    function bit [31:0] seq_max(bit [31:0] a, bit [31:0] b);
      return seq_lt(a, b) ? b : a;
    endfunction

    // ------------------------------------------------------------------
    // Registers

    function bit [31:0] rw_mask(bit [15:0] addr);
      int a = int'(addr);
      if (a == 'h08) return 32'h1;
      if (a == 'h10) return 32'hFFFF_FFFF;
      if (a == 'h14) return 32'h0000_FFFF;
      if (a == 'h18) return 32'h0000_01FF;
      if (a >= 'h40 && a < 'h40 + 16 * int'(cfg.channels)) begin
        case (a % 16)
          0: return 32'h1;
          4, 8: return 32'hFFFF_FFFF;
          default: return 0;
        endcase
      end
      if (a >= 'h400 && a < 'h400 + 4 * int'(cfg.instruments)) return 32'h0000_0103;
      if (a >= 'h800 && a < 'h800 + 32 * int'(cfg.spreads)) begin
        case (a % 32)
          0: return 32'h3;
          4: return 32'hFFFF_FFFF;
          8: return 32'h0000_0777;
          default: return 0;
        endcase
      end
      if (a >= 'h1000 && a < 'h1000 + 64 * int'(cfg.spreads)) begin
        case (a % 32)
          0: return 32'h1;
          4: return 32'hFFFF_FFFF;
          8: return 32'hF;
          12, 16: return 32'h0007_FFFF;
          default: return 0;
        endcase
      end
      return 0;
    endfunction

    function bit [31:0] rw_value(int addr);
      if (rw_regs.exists(addr)) return rw_regs[addr];
      if (addr == 'h10) return 4096;
      if (addr == 'h14) return 256;
      return 0;
    endfunction

    function void reg_write(bit [15:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
      bit [15:0] aligned = addr & 16'hFFFC;
      bit [31:0] mask = rw_mask(aligned);
      bit [31:0] value = rw_value(int'(aligned));
      bit [31:0] previous = value;
      foreach (worlds[w]) worlds[w].reg_write(addr, data, strb);
      flush();
      if (mask == 0) return;
      for (int b = 0; b < 4; b++) begin
        if (strb[b]) value[8*b+:8] = data[8*b+:8];
      end
      rw_regs[int'(aligned)] = value & mask;
      table_written(aligned, previous);
    endfunction

    function bit [31:0] reg_read(bit [15:0] addr);
      int a = int'(addr) & 'hFFFC;
      flush();
      if (a == 'h00) return RFT_ID_VALUE;
      if (a == 'h04) return (cfg.legs & 32'hF) | (32'(cfg.ratio_build) << 8);
      if (a == 'h0C) return 0;
      if (a == 'h1C || a == 'h20) begin
        bit [31:0] sel = rw_value('h18);
        rft_level_t top = rows[sel[7:0]][sel[8]][0];
        return (a == 'h1C) ? top.price : top.quantity;
      end
      if (a >= 'h100 && a < 'h100 + 16 * int'(cfg.channels)) begin
        int c = (a - 'h100) / 16;
        case (a % 16)
          0: return ch_e[c];
          4: return ch_c[c];
          8: return ch_f[c];
          default: return ch_r[c];
        endcase
      end
      if (a >= 'h200 && a < 'h200 + 4 * int'(RFT_CNT_COUNT)) return counters[(a-'h200)/4];
      if (a >= 'h300 && a < 'h300 + 4 * ((int'(cfg.instruments) + 31) / 32)) begin
        bit [31:0] word = 0;
        int w = (a - 'h300) / 4;
        for (int b = 0; b < 32; b++) begin
          if (32 * w + b < int'(cfg.instruments)) word[b] = stale[32*w+b];
        end
        return word;
      end
      if (a == 'h320) begin
        bit [31:0] word = 0;
        for (int c = 0; c < int'(cfg.channels); c++) begin
          word[c]   = ch_started[c];
          word[4+c] = gap_running[c];
        end
        return word;
      end
      return rw_value(a);
    endfunction

    // Register fields
    function bit channel_enable(int c);
      return (rw_value('h40 + 16 * c) & 1) != 0;
    endfunction

    function bit [15:0] incr_port(int c);
      return 16'(rw_value('h44 + 16 * c));
    endfunction

    function bit [15:0] snap_port(int c);
      return 16'(rw_value('h44 + 16 * c) >> 16);
    endfunction

    function bit [31:0] group_addr(int c);
      return rw_value('h48 + 16 * c);
    endfunction

    function bit inst_enable(int i);
      return (rw_value('h400 + 4 * i) & 'h100) != 0;
    endfunction

    function int inst_channel(int i);
      return int'(rw_value('h400 + 4 * i) & 3);
    endfunction

    function bit spread_enable(int s);
      return (rw_value('h800 + 32 * s) & 1) != 0;
    endfunction

    function bit listed_enable(int s);
      return (rw_value('h800 + 32 * s) & 2) != 0;
    endfunction

    function int leg_instrument(int s, int k);
      return int'((rw_value('h804 + 32 * s) >> (8 * k)) & 'hFF);
    endfunction

    function int listed_instrument(int s);
      return int'(rw_value('h804 + 32 * s) >> 24);
    endfunction

    // Signed ratio of a leg, fixed at +1 and -1 in the calendar build
    function int leg_ratio(int s, int k);
      bit [2:0] field;
      if (k >= int'(cfg.legs)) return 0;
      if (!cfg.ratio_build) return (k == 0) ? 1 : ((k == 1) ? -1 : 0);
      field = 3'((rw_value('h808 + 32 * s) >> (4 * k)) & 7);
      return int'($signed(field));
    endfunction

    function bit [31:0] gap_timeout();
      return rw_value('h10);
    endfunction

    function bit decisions_enable();
      return (rw_value('h08) & 1) != 0;
    endfunction

    function void threshold(int s, int d, output bit enable, output longint limit,
                            output longint min_quantity, output longint max_quantity);
      int base = 'h1000 + 64 * s + 32 * d;
      bit [35:0] raw;
      enable = (rw_value(base) & 1) != 0;
      raw = {4'(rw_value(base + 8)), rw_value(base + 4)};
      limit = longint'($signed(raw));
      min_quantity = longint'(rw_value(base + 12));
      max_quantity = longint'(rw_value(base + 16));
    endfunction

    // ------------------------------------------------------------------
    // Receiver checks

    function int unsigned sum16(byte unsigned bytes[$], int first, int count);
      int unsigned sum = 0;
      for (int j = 0; j < count; j += 2) begin
        int unsigned word = int'(bytes[first+j]) << 8;
        if (j + 1 < count) word |= int'(bytes[first+j+1]);
        sum += word;
      end
      return sum;
    endfunction

    function bit [15:0] fold16(int unsigned sum);
      while (sum >> 16 != 0) sum = (sum & 'hFFFF) + (sum >> 16);
      return 16'(sum);
    endfunction

    function int unsigned be16(byte unsigned bytes[$], int at);
      return (int'(bytes[at]) << 8) | int'(bytes[at+1]);
    endfunction

    function bit [31:0] be32(byte unsigned bytes[$], int at);
      return {bytes[at], bytes[at+1], bytes[at+2], bytes[at+3]};
    endfunction

    // Header checks, setting channel and ip_offset
    function bit header_pass(int line, byte unsigned bytes[$], rft_model_frame_t f);
      int len = bytes.size();
      int h = 14;
      int unsigned ether;
      int unsigned total;
      int unsigned udp_length;
      int unsigned port;
      int payload;
      int channel = -1;
      if (len < 14) return 0;
      ether = be16(bytes, 12);
      if (ether == 'h8100) begin
        if (len < 18) return 0;
        ether = be16(bytes, 16);
        h = 18;
      end
      if (ether != 'h0800) return 0;
      f.ip_offset = h;
      if (len < h + 28) return 0;
      if (bytes[h] != 8'h45) return 0;
      if ((bytes[h+6] & 8'h20) != 0) return 0;
      if ((((int'(bytes[h+6]) & 'h1F) << 8) | int'(bytes[h+7])) != 0) return 0;
      if (bytes[h+9] != 8'd17) return 0;
      if (fold16(sum16(bytes, h, 20)) != 16'hFFFF) return 0;
      total = be16(bytes, h + 2);
      port = be16(bytes, h + 22);
      udp_length = be16(bytes, h + 24);
      for (int c = 0; c < int'(cfg.channels); c++) begin
        if (channel < 0 && channel_enable(c)) begin
          if ((line < 2 && incr_port(c) == port[15:0]) || (line == 2 && snap_port(c) == port[15:0]))
            channel = c;
        end
      end
      if (channel < 0) return 0;
      if (group_addr(channel) != 0 && group_addr(channel) != be32(bytes, h + 16)) return 0;
      if (int'(udp_length) != int'(total) - 20) return 0;
      payload = int'(udp_length) - 8;
      if (payload < 32 || payload > 1472 || payload % 32 != 0) return 0;
      f.channel = channel;
      return 1;
    endfunction

    function bit udp_checksum_ok(byte unsigned bytes[$], int h);
      int unsigned udp_length = be16(bytes, h + 24);
      int unsigned sum;
      if (be16(bytes, h + 26) == 0) return 1;
      sum = sum16(bytes, h + 12, 8) + 17 + udp_length;
      sum += sum16(bytes, h + 20, int'(udp_length));
      return fold16(sum) == 16'hFFFF;
    endfunction

    function bit message_ok(int line, int channel, rft_msg_t m, byte unsigned type_byte,
                            byte unsigned level_byte);
      int i = int'(m.instrument);
      if (line < 2 && (type_byte < 1 || type_byte > 3)) return 0;
      if (line == 2 && (type_byte < 4 || type_byte > 5)) return 0;
      if (int'(level_byte) >= int'(cfg.levels)) return 0;
      if (i >= int'(cfg.instruments)) return 0;
      if (!inst_enable(i) || inst_channel(i) != channel) return 0;
      return 1;
    endfunction

    // Called in the cycle of the frame's first beat, because a duration cut is
    // timed from it. Only messages completed before the cut reach message().
    function rft_model_frame_t check_frame(int line, byte unsigned bytes[$], bit mac_bad,
                                           bit timed_out = 0);
      rft_model_frame_t f = new();
      int len = bytes.size();
      int h;
      int total;
      int count;
      foreach (worlds[w]) void'(worlds[w].check_frame(line, bytes, mac_bad, timed_out));
      f.header_ok = 0;
      f.channel = 0;
      f.tag = 0;
      f.malformed = 0;
      f.good = 0;
      f.cause = RFT_END_GOOD;
      f.ip_offset = 14;
      if (!header_pass(line, bytes, f)) begin
        counters[RFT_CNT_HEADER_DROP_A+line]++;
        return f;
      end
      f.header_ok = 1;
      f.tag = next_tag[line];
      next_tag[line] = (next_tag[line] >= (1 << cfg.tag_width) - 1) ? 1 : next_tag[line] + 1;
      h = f.ip_offset;
      total = int'(be16(bytes, h + 2));
      count = (total - 28) / 32;

      // Messages as they complete
      for (int k = 0; k < count; k++) begin
        int base = h + 28 + 32 * k;
        rft_msg_t m;
        if (base + 31 >= len) break;
        m.op = rft_op_e'(bytes[base][2:0]);
        m.end_of_event = bytes[base+1][0];
        m.side = bytes[base+1][1];
        m.level = bytes[base+2][3:0];
        m.instrument = 16'(be16(bytes, base + 4));
        m.seq = be32(bytes, base + 8);
        m.price = be32(bytes, base + 12);
        m.quantity = be32(bytes, base + 16);
        if (message_ok(line, f.channel, m, bytes[base], bytes[base+2])) begin
          f.msgs.push_back(m);
          f.msg_last.push_back(base + 31);
        end else begin
          f.malformed++;
        end
      end
      counters[RFT_CNT_MALFORMED_A+line] += f.malformed;

      // Verdict
      if (timed_out) f.cause = RFT_END_DURATION;
      else if (mac_bad) f.cause = RFT_END_MAC_BAD;
      else if (len < h + total) f.cause = RFT_END_TRUNCATED;
      else if (len > h + total) f.cause = RFT_END_LENGTH;
      else if (!udp_checksum_ok(bytes, h)) f.cause = RFT_END_CHECKSUM;
      else f.cause = RFT_END_GOOD;
      f.good = (f.cause == RFT_END_GOOD);

      // The verdict of a bad frame reaches the classifier before a message
      // from the last two beats, so the block never classifies that message
      foreach (f.msg_last[j]) begin
        f.late.push_back(!f.good && !timed_out && f.msg_last[j] / 8 + 1 >= (len - 1) / 8);
      end
      late_flags[line] = f.late;

      // A frame cut by the duration limit ends in cycle first beat + limit
      timed[line] = timed_out;
      deadline[line] = now + longint'(rw_value('h14));
      if (f.good) counters[RFT_CNT_FRAME_GOOD_A+line]++;
      else counters[RFT_CNT_FRAME_BAD_A+line]++;
      return f;
    endfunction

    // ------------------------------------------------------------------
    // Books

    function bit better(bit [31:0] a, bit [31:0] b, bit side);
      return (side == RFT_SIDE_BID) ? ($signed(a) > $signed(b)) : ($signed(a) < $signed(b));
    endfunction

    function int depth(rft_row_t row);
      int n = 0;
      while (n < int'(cfg.levels) && row[n].quantity != 0) n++;
      return n;
    endfunction

    // Shifting add, change and delete, returning 0 on an integrity failure
    function bit book_op(int i, rft_msg_t m);
      rft_row_t row = rows[i][m.side];
      int n = depth(row);
      int k = int'(m.level);
      int last = int'(cfg.levels) - 1;
      rft_level_t word;
      word.price = m.price;
      word.quantity = m.quantity;
      if (k > last) return 0;
      case (m.op)
        RFT_OP_ADD: begin
          if (k > n || m.quantity == 0) return 0;
          if (k > 0 && !better(row[k-1].price, m.price, m.side)) return 0;
          if (k < n && !better(m.price, row[k].price, m.side)) return 0;
          for (int j = last; j > k; j--) row[j] = row[j-1];
          row[k] = word;
        end
        RFT_OP_CHANGE: begin
          if (k >= n || m.quantity == 0) return 0;
          if (k > 0 && !better(row[k-1].price, m.price, m.side)) return 0;
          if (k + 1 < n && !better(m.price, row[k+1].price, m.side)) return 0;
          row[k] = word;
        end
        RFT_OP_DELETE: begin
          if (k >= n) return 0;
          for (int j = k; j < last; j++) row[j] = row[j+1];
          row[last] = '0;
        end
        default: return 0;
      endcase
      rows[i][m.side] = row;
      return 1;
    endfunction

    function rft_row_t book(int instrument, bit side);
      flush();
      return rows[instrument][side];
    endfunction

    function bit is_stale(int instrument);
      flush();
      return stale[instrument];
    endfunction

    // Test hook: load a side directly
    function void load_book(int instrument, bit side, rft_row_t row);
      foreach (worlds[w]) worlds[w].load_book(instrument, side, row);
      rows[instrument][side] = row;
    endfunction

    // Test hook: force the stale mark without side effects
    function void force_stale(int instrument, bit value);
      foreach (worlds[w]) worlds[w].force_stale(instrument, value);
      stale[instrument] = value;
    endfunction

    // ------------------------------------------------------------------
    // Staleness

    function void make_stale(int i, bit raise_floor);
      int c = inst_channel(i);
      if (stale[i]) return;
      stale[i] = 1;
      if (raise_floor && ch_started[c]) ch_f[c] = seq_max(ch_f[c], ch_c[c] - 1);
      queue_spreads_of(i);
    endfunction

    function void make_valid(int i);
      if (!stale[i]) return;
      stale[i]  = 0;
      sticky[i] = 0;
      queue_spreads_of(i);
    endfunction

    // The block has read a row of the instrument with a flipped bit.
    // Timing-sensitive: the block counts once per read that finds the error.
    function void ecc_corrected(int instrument);
      foreach (worlds[w]) worlds[w].ecc_corrected(instrument);
      flush();
      if (!stale[instrument]) counters[RFT_CNT_ECC_CORRECTED]++;
    endfunction

    function void ecc_uncorrectable(int instrument);
      foreach (worlds[w]) worlds[w].ecc_uncorrectable(instrument);
      flush();
      if (stale[instrument]) return;
      counters[RFT_CNT_ECC_UNCORRECTED]++;
      make_stale(instrument, 1);
      sticky[instrument] = 1;
    endfunction

    // ------------------------------------------------------------------
    // Sequencing

    function void start_channel(int c, bit [31:0] e, bit [31:0] floor);
      ch_started[c] = 1;
      e_last[c] = e;
      e_settled[c] = e;
      ch_e[c] = e;
      ch_c[c] = e;
      ch_f[c] = floor;
      ch_r[c] = floor;
    endfunction

    function void set_commit(int c, bit [31:0] value);
      bit [31:0] bound;
      ch_c[c] = seq_max(ch_c[c], value);
      value   = ch_c[c];
      bound   = value - 32'h4000_0000;
      if (seq_lt(ch_f[c], bound)) ch_f[c] = bound;
      if (seq_lt(ch_r[c], bound)) ch_r[c] = bound;
      discard_behind(c);
      for (int i = 0; i < int'(cfg.instruments); i++) begin
        if (snap_held[i] && inst_channel(i) == c && seq_lt(snap_seq[i], value)) snap_held[i] = 0;
      end
    endfunction

    // Pool entries more than 2^30 behind C can never be replayed, because F is at least
    // C - 2^30, so they are dropped and counted like any other discard
    function void discard_behind(int c);
      bit [31:0] bound = ch_c[c] - 32'h4000_0000;
      int kept = 0;
      foreach (pool[j]) begin
        if (pool[j].channel == c && seq_lt(pool[j].msg.seq, bound))
          counters[RFT_CNT_POOL_DISCARD]++;
        else pool[kept++] = pool[j];
      end
      while (pool.size() > kept) void'(pool.pop_back());
    endfunction

    function int lookup_frame(int line, int tag, int channel);
      int id = cur_frame[line];
      if (id >= 0 && frames.exists(id) && frames[id].tag == tag) return id;
      open_frame(line, tag, channel);
      return cur_frame[line];
    endfunction

    function bit frame_good(int id);
      return frames[id].ended && frames[id].good;
    endfunction

    // Makes room for one journal entry. Entries of frames that ended good retire first, which
    // matters in the middle of a rollback's redo, and only then is a frame treated as bad.
    function bit journal_reserve();
      if (journal.size() < int'(cfg.journal_depth)) return 0;
      retire();
      if (journal.size() < int'(cfg.journal_depth)) return 0;
      counters[RFT_CNT_JOURNAL_FULL]++;
      kill_frame(journal[0].frame);
      return 1;
    endfunction

    // Counters 12 to 15 are also kept per frame, so that a bad end can tell how many of them
    // it takes back
    function void count_class(int k, int frame);
      counters[k]++;
      frames[frame].counted[k-RFT_CNT_APPLIED]++;
    endfunction

    // A rollback walked back over a classification of another frame's entry
    function void take_back_entry(rft_model_entry_t e);
      int k = (e.kind == KIND_SHADOW) ? RFT_CNT_SHADOW : RFT_CNT_APPLIED;
      taken_back[k]++;
      frames[e.frame].counted[k-RFT_CNT_APPLIED]--;
    endfunction

    function void classify(rft_model_item_t it, int source);
      bit [31:0] s = it.msg.seq;
      int c = it.channel;

      // Until its first good frame a channel stages every message as ahead
      if (!ch_started[c]) begin
        count_class(RFT_CNT_AHEAD, it.frame);
        it.staged_at = now;
        staged.push_back(it);
        return;
      end

      // A full journal first rolls back the frame of its oldest entry. A line message waits for
      // that rollback, and a window that its redo made ready drains ahead of it.
      while (seq_le(ch_c[c], s) && seq_le(s, ch_e[c]) && journal_reserve()) begin
        if (frames[it.frame].dead) return;
        if (source == SOURCE_LINE) drain();
      end
      if (frames[it.frame].dead) return;

      if (s == ch_e[c]) begin
        count_class(RFT_CNT_APPLIED, it.frame);
        ch_e[c] = s + 1;
        gap_timer[c] = 0;
        book_stage(it);
      end else if (seq_le(ch_c[c], s) && seq_lt(s, ch_e[c])) begin
        rft_model_entry_t e;
        count_class(RFT_CNT_SHADOW, it.frame);
        e = new_entry(it, KIND_SHADOW);
        journal.push_back(e);
      end else if (seq_lt(s, ch_c[c])) begin
        count_class(RFT_CNT_DUPLICATE, it.frame);
      end else begin
        count_class(RFT_CNT_AHEAD, it.frame);
        it.staged_at = now;
        if (frame_good(it.frame)) window_insert(it);
        else staged.push_back(it);
      end
    endfunction

    function rft_model_entry_t new_entry(rft_model_item_t it, int kind);
      rft_model_entry_t e;
      e.msg = it.msg;
      e.channel = it.channel;
      e.line = it.line;
      e.tag = it.tag;
      e.frame = it.frame;
      e.kind = kind;
      e.saved = '0;
      e.set_stale = 0;
      e.converted = 0;
      e.open_at_cls = !frames[it.frame].ended;
      e.event_before = in_event[it.channel];
      return e;
    endfunction

    // Book stage of an apply
    function void book_stage(rft_model_item_t it);
      int i = int'(it.msg.instrument);
      rft_model_entry_t e = new_entry(it, KIND_APPLIED);
      if (stale[i]) begin
        e.kind = KIND_BUFFERED;
      end else if (snap_held[i] && seq_le(it.msg.seq, snap_seq[i])) begin
        e.kind = KIND_HELD;
      end else begin
        e.saved = rows[i][it.msg.side];
        if (!book_op(i, it.msg)) begin
          e.kind = KIND_FAILED;
          e.set_stale = 1;
          counters[RFT_CNT_INTEGRITY_FAIL]++;
        end
      end
      journal.push_back(e);
      if (e.open_at_cls) begin
        frames[it.frame].speculative = 1;
        if (it.line < 2) event_frame[it.channel][it.line] = it.frame;
      end
      if (e.set_stale) make_stale(i, 1);
      mark_spreads(it.channel, i);
      in_event[it.channel] = !it.msg.end_of_event;
      if (it.msg.end_of_event) end_event(it.channel);
    endfunction

    // The window is indexed by sequence, so a newer entry replaces the one in
    // its slot. Entries below E stay, because a rollback can rewind E to them.
    function void window_insert(rft_model_item_t it);
      int c = it.channel;
      bit [31:0] s = it.msg.seq;
      if (seq_lt(ch_e[c], s) && s - ch_e[c] >= cfg.window_depth) begin
        counters[RFT_CNT_WINDOW_DROP]++;
        return;
      end
      window = window.find(x) with (x.channel != c || (x.msg.seq - s) % cfg.window_depth != 0);
      window.push_back(it);
    endfunction

    // Drain every reorder window in order
    function void drain();
      bit progress = 1;
      while (progress) begin
        progress = 0;
        for (int j = 0; j < window.size(); j++) begin
          if (window[j].msg.seq == ch_e[window[j].channel]) begin
            rft_model_item_t it = window[j];
            window.delete(j);
            classify(it, SOURCE_DRAIN);
            progress = 1;
            break;
          end
        end
      end
    endfunction

    // The gap timer runs here while the channel holds staged or windowed messages above E.
    // The block's timer also runs for ahead messages that the window dropped or whose frame
    // ended bad, until an apply reaches the highest of them.
    // Timing-sensitive: expiry time, the gap count and CHANNEL_STATE bits.
    function void update_gap(int c);
      bit waiting = 0;
      if (!ch_started[c]) return;
      foreach (staged[j])
      if (staged[j].channel == c && seq_lt(ch_e[c], staged[j].msg.seq)) waiting = 1;
      foreach (window[j])
      if (window[j].channel == c && seq_lt(ch_e[c], window[j].msg.seq)) waiting = 1;
      foreach (entering[l, j])
      if (entering[l][j].item.channel == c && seq_lt(ch_e[c], entering[l][j].item.msg.seq))
        waiting = 1;
      if (waiting && !gap_running[c]) begin
        gap_running[c] = 1;
        gap_timer[c]   = 0;
        counters[RFT_CNT_GAP]++;
      end else if (!waiting) begin
        gap_running[c] = 0;
        gap_timer[c]   = 0;
      end
    endfunction

    function void update_gaps();
      for (int c = 0; c < int'(cfg.channels); c++) update_gap(c);
    endfunction

    // F, R and C only rise here, and E never moves back. Staged messages of
    // open frames stay.
    function void expire(int c);
      bit [31:0] high = high_good[c];
      if (!has_high[c] || seq_lt(high, ch_e[c])) begin
        gap_timer[c] = 0;
        return;
      end
      counters[RFT_CNT_EXPIRY]++;
      ch_f[c] = seq_max(ch_f[c], high);
      ch_r[c] = seq_max(ch_r[c], high);
      ch_c[c] = seq_max(ch_c[c], high);
      ch_e[c] = seq_max(ch_e[c], high + 1);
      discard_behind(c);
      window = window.find(x) with (x.channel != c);
      for (int l = 0; l < 2; l++) begin
        rft_model_waiting_t kept[$];
        foreach (entering[l][j]) if (entering[l][j].item.channel != c) kept.push_back(entering[l][j]);
        entering[l] = kept;
      end
      gap_running[c] = 0;
      gap_timer[c] = 0;
      for (int i = 0; i < int'(cfg.instruments); i++) begin
        if (inst_enable(i) && inst_channel(i) == c) begin
          make_stale(i, 0);
          sticky[i] = 1;
        end
      end
      update_gap(c);
    endfunction

    // Staged messages of good frames enter the window in the cycles that they wait for. An
    // entry at model time d is classified in the block's cycle d + 3, with the line messages
    // completed in cycle d, and the line messages go first.
    function void tick(int cycles = 1);
      longint stop = now + longint'(cycles);
      if (cycles > 0 && tentative != null) drop_tentative();
      foreach (worlds[w]) worlds[w].tick(cycles);
      if (cycles > 0) flush();

      // A held shadow is classified in the first cycle that brings no line message
      if (behind_lines.size() > 0 && (line_cycle != now || cycles > 1)) release_shadows();

      tick_stop = stop;
      while (cycles > 0) begin
        longint at;
        int line = next_entry(stop, at);
        if (line < 0) break;
        if (at > now) advance(at - now);

        // A bad end in the next cycle meets this entry in the classifier's cycle
        if (forks && at == stop - 1) make_tentative(stop);
        enter(line);
      end
      tick_stop = -1;
      advance(stop - now);
      if (forks) try_merge();
    endfunction

    function void advance(longint cycles);
      for (int c = 0; c < RFT_CHANNELS_MAX && cycles > 0; c++) begin
        e_settled[c] = (cycles == 1) ? e_last[c] : ch_e[c];
        e_last[c] = ch_e[c];
      end
      now += cycles;
      for (int c = 0; c < int'(cfg.channels); c++) begin
        if (gap_running[c]) begin
          gap_timer[c] += cycles;
          if (gap_timer[c] >= longint'(gap_timeout()) + GAP_DELAY) expire(c);
        end
      end
    endfunction

    // ------------------------------------------------------------------
    // Window entry

    // The line whose head enters next before the given model time, -1 if none. The lines take
    // turns when both are ready.
    function int next_entry(longint limit, output longint at);
      int pick = -1;
      at = 0;
      for (int l = 0; l < 2; l++) begin
        longint ready;
        if (entering[l].size() == 0) continue;
        ready = entering[l][0].ready;
        if (ready < entry_free) ready = entry_free;
        if (pick < 0 || ready < at || (ready == at && l != entry_line)) begin
          pick = l;
          at   = ready;
        end
      end
      if (pick >= 0 && at >= limit) pick = -1;
      return pick;
    endfunction

    // E may have reached the entry through the other line's copy, which can still be rolled
    // back, so such an entry goes back to the classifier, at most one per two cycles. An entry
    // sees the classifications of two or more cycles before it. For those of the last two
    // cycles the outcome is free, and the entry goes into the window, from which a drain takes
    // it at once if E has reached it. So a frame whose entries E keeps pace with drains at one
    // per cycle.
    function bit entry_returns(rft_model_item_t it);
      int c = it.channel;
      return ch_started[c] && seq_le(it.msg.seq, ch_e[c]) && seq_le(it.msg.seq, e_settled[c]);
    endfunction

    // An entry below C is counted as a duplicate as it enters. It takes no turn at the
    // classifier, so the next entry may follow in the next cycle.
    function void enter(int line);
      rft_model_waiting_t head = entering[line].pop_front();
      bit back = entry_returns(head.item);
      bit final_copy = back && seq_lt(head.item.msg.seq, ch_c[head.item.channel]);
      bit shadow = back && !final_copy && head.item.msg.seq != ch_e[head.item.channel];
      if (behind_lines.size() > 0) release_shadows();
      if (forks && shadow && choice == 0 && now == tick_stop - 1) hold_shadow(head.item, line);
      if (trace)
        $display("[model %0d] line %0d entry %0d %s", now, line, head.item.msg.seq,
                 final_copy ? "is a duplicate" :
                 back ? "goes back to the classifier" : "enters the window");
      if (final_copy) count_class(RFT_CNT_DUPLICATE, head.item.frame);
      else if (back) classify(head.item, SOURCE_DRAIN);
      else window_insert(head.item);
      entry_free = now + ((back && !final_copy) ? 2 : 1);
      entry_line = line;
      drain();
      retire();
      update_gaps();
    endfunction

    // A shadow entry holds no line back, so the line messages of the next cycles may be classified
    // ahead of it, which puts a line copy of the same sequence ahead of it in the journal. A world
    // takes it only in the first cycle without a line message, and its decisions become an option.
    function void hold_shadow(rft_model_item_t it, int line);
      rft_model w = copy_world();
      w.fork_number = decision_number;
      w.fork_time = now;
      w.behind_lines.push_back(it);
      w.entry_free = now + 2;
      w.entry_line = line;
      w.advance(tick_stop - now);
      worlds.push_back(w);
      open_choice(w);
      if (trace)
        $display("[model %0d] choice %0d from decision %0d: shadow entry %0d behind the line messages",
                 now, choice, choice_number, it.msg.seq);
    endfunction

    function void release_shadows();
      while (behind_lines.size() > 0) begin
        rft_model_item_t it = behind_lines.pop_front();
        if (trace) $display("[model %0d] held shadow entry %0d classified", now, it.msg.seq);
        classify(it, SOURCE_DRAIN);
      end
      drain();
      retire();
      update_gaps();
    endfunction

    // Entries that waited out a rollback enter right after it, ahead of the line messages
    function void enter_all();
      longint at;
      int line = next_entry(64'h7FFF_FFFF_FFFF_FFFF, at);
      while (line >= 0) begin
        enter(line);
        line = next_entry(64'h7FFF_FFFF_FFFF_FFFF, at);
      end
    endfunction

    // ------------------------------------------------------------------
    // Worlds and choices

    function rft_model copy_world();
      rft_model w = new this;
      w.worlds.delete();
      w.tentative = null;
      w.forks = 0;
      w.trace = 0;
      w.choice = 0;
      w.options.delete();
      w.choice_first.delete();
      return w;
    endfunction

    function void make_tentative(longint stop);
      rft_model w = copy_world();
      w.fork_number = decision_number;
      w.fork_time = now;
      w.advance(stop - now);
      tentative = w;
      worlds.push_back(w);
    endfunction

    function void drop_tentative();
      worlds = worlds.find(x) with (x != tentative);
      tentative = null;
    endfunction

    // The tentative world took the bad end before the entry, so it becomes an option
    function void keep_tentative();
      open_choice(tentative);
      if (trace)
        $display("[model %0d] choice %0d from decision %0d: the entry of cycle %0d after the rollback",
                 now, choice, choice_number, tentative.fork_time);
      tentative = null;
    endfunction

    function void open_choice(rft_model w);
      if (choice != 0) return;
      choices++;
      choice = choices;
      choice_number = w.fork_number;
      choice_time = w.fork_time;
      choice_first[choice] = choice_number;
      foreach (decisions[j])
      if (!seq_lt(decisions[j].number, choice_number)) decisions[j].choice = 32'(choice);
    endfunction

    function bit same_state(rft_model w);
      if (w.journal.size() != journal.size() || w.window.size() != window.size() ||
          w.staged.size() != staged.size() || w.pending.size() != pending.size())
        return 0;
      for (int l = 0; l < 2; l++) if (w.entering[l].size() != 0 || entering[l].size() != 0) return 0;
      if (w.behind_lines.size() != 0) return 0;
      foreach (journal[j]) begin
        if (w.journal[j].msg != journal[j].msg || w.journal[j].kind != journal[j].kind ||
            w.journal[j].frame != journal[j].frame)
          return 0;
      end
      foreach (window[j]) if (w.window[j].msg != window[j].msg) return 0;
      for (int c = 0; c < RFT_CHANNELS_MAX; c++) begin
        if (w.ch_e[c] != ch_e[c] || w.ch_c[c] != ch_c[c] || w.ch_f[c] != ch_f[c] ||
            w.ch_r[c] != ch_r[c] || w.ch_started[c] != ch_started[c] || w.in_event[c] != in_event[c])
          return 0;
        for (int s = 0; s < RFT_SPREADS_MAX; s++) if (w.event_mask[c][s] != event_mask[c][s]) return 0;
      end
      for (int i = 0; i < RFT_INSTRUMENTS_MAX; i++) begin
        if (w.stale[i] != stale[i] || w.rows[i][0] != rows[i][0] || w.rows[i][1] != rows[i][1])
          return 0;
      end
      for (int s = 0; s < RFT_SPREADS_MAX; s++) if (w.pub_tags[s] != pub_tags[s]) return 0;
      return 1;
    endfunction

    // Worlds whose state has become the main model's are merged, and so is every world after a
    // long time, which is counted
    function void try_merge();
      bit equal = 1;
      if (choice == 0) return;
      for (int l = 0; l < 2; l++) if (entering[l].size() != 0) return;
      foreach (worlds[w]) if (worlds[w] != tentative && !same_state(worlds[w])) equal = 0;
      if (!equal && now - choice_time < 20000) return;
      if (!equal) forced_merges++;
      if (trace) $display("[model %0d] choice %0d merged, %0s", now, choice, equal ? "equal" : "by time");
      foreach (worlds[w]) begin
        rft_model_option o;
        if (worlds[w] == tentative) continue;
        o = new;
        o.merged = now;
        foreach (worlds[w].decisions[j]) begin
          rft_model_decision_t d = worlds[w].decisions[j];
          if (seq_lt(d.number, choice_number)) continue;
          d.choice = 32'(choice);
          d.option = 32'(options[choice].size() + 1);
          for (int l = 0; l < 2; l++)
            d.tag_frame[l] = 32'(worlds[w].named_frame(l, int'(l ? d.tags.tag_b : d.tags.tag_a),
                                                       longint'(d.made)));
          o.decisions.push_back(d);
          o.cancelled.push_back(worlds[w].retracted(d));
        end
        foreach (worlds[w].frames[id])
        if (worlds[w].frames[id].speculative && frames.exists(id) && !frames[id].speculative)
          o.speculative.push_back(id);
        options[choice].push_back(o);
      end
      worlds = worlds.find(x) with (x == tentative);
      choice = 0;
    endfunction

    // The frame of a line that a tag named when a decision was made, -1 for tag 0
    function int named_frame(int line, int tag, longint made);
      int found = -1;
      if (tag == 0) return -1;
      foreach (frames[id]) begin
        if (frames[id].line == line && frames[id].tag == tag && frames[id].start_time <= made)
          found = id;
      end
      return found;
    endfunction

    function bit retracted(rft_model_decision_t d);
      foreach (retracts[r]) begin
        int tag = int'(retracts[r].line ? d.tags.tag_b : d.tags.tag_a);
        if (tag == int'(retracts[r].tag) && !seq_lt(d.number, retracts[r].first_decision) &&
            seq_lt(d.number, retracts[r].end_decision))
          return 1;
      end
      return 0;
    endfunction

    // Oldest entries retire once their frame has ended good
    function void retire();
      while (journal.size() > 0) begin
        rft_model_entry_t e;
        int i;
        if (!frame_good(journal[0].frame)) break;
        e = journal.pop_front();
        i = int'(e.msg.instrument);
        case (e.kind)
          KIND_APPLIED: begin
            set_commit(e.channel, e.msg.seq + 1);
            if (stale[i]) pool_push(e);
          end
          KIND_BUFFERED, KIND_FAILED: begin
            set_commit(e.channel, e.msg.seq + 1);
            pool_push(e);
          end
          KIND_HELD: begin
            set_commit(e.channel, e.msg.seq + 1);
            if (stale[i]) pool_push(e);
          end
          default: ;
        endcase
      end
    endfunction

    function void pool_push(rft_model_entry_t e);
      rft_model_item_t it;
      if (pool.size() >= int'(cfg.pool_depth)) begin
        rft_model_item_t old = pool.pop_front();
        counters[RFT_CNT_POOL_DISCARD]++;
        if (!old.consumed) ch_f[old.channel] = seq_max(ch_f[old.channel], old.msg.seq);
      end
      it.msg = e.msg;
      it.channel = e.channel;
      it.line = e.line;
      it.tag = e.tag;
      it.frame = e.frame;
      it.consumed = 0;
      pool.push_back(it);
    endfunction

    // ------------------------------------------------------------------
    // Frame events

    function void frame_start(int line, int tag, int channel);
      foreach (worlds[w]) worlds[w].frame_start(line, tag, channel);
      open_frame(line, tag, channel);
    endfunction

    function void open_frame(int line, int tag, int channel);
      rft_model_frame_rec_t r;
      bit held = 1;
      flush();

      // A tag still held in the journal first costs the oldest frame
      while (line < 2 && held) begin
        held = 0;
        foreach (journal[j]) if (journal[j].line == line && journal[j].tag == tag) held = 1;
        if (held) begin
          kill_frame(journal[0].frame);
          retire();
          enter_all();
        end
      end
      drain();
      update_gaps();

      r.line = line;
      r.tag = tag;
      r.channel = channel;
      r.ended = 0;
      r.good = 0;
      r.dead = 0;
      r.decision_base = decision_number;
      r.has_seq = 0;
      r.max_seq = 0;
      foreach (r.counted[k]) r.counted[k] = 0;
      r.start_time = longint'(now);
      r.end_time = -1;
      r.killed_at = -1;
      r.speculative = 0;
      frames[next_frame_id] = r;
      cur_frame[line] = next_frame_id;
      next_frame_id++;
    endfunction

    // Messages are classified in call order. The block merges messages that
    // complete in the same cycle older first, so they must be called that way.
    function void message(int line, int tag, int channel, rft_msg_t msg);
      rft_model_item_t it;
      int id;
      foreach (worlds[w]) worlds[w].message(line, tag, channel, msg);
      if (line > 1) return;
      id = lookup_frame(line, tag, channel);
      if (late_flags[line].size() > 0 && late_flags[line].pop_front() && late_drop) return;
      if (timed[line] && now + 1 >= deadline[line] && late_drop) return;
      if (frames[id].dead || frames[id].ended) return;
      if (!frames[id].has_seq || seq_lt(frames[id].max_seq, msg.seq)) frames[id].max_seq = msg.seq;
      frames[id].has_seq = 1;
      it.msg = msg;
      it.channel = channel;
      it.line = line;
      it.tag = tag;
      it.frame = id;
      it.consumed = 0;
      it.staged_at = now;
      pending.push_back(it);
      line_cycle = now;
    endfunction

    // Classifies the line messages of the current cycle. A bad end in the
    // same cycle rolls back first, because its verdict reaches the classifier
    // ahead of them.
    function void flush();
      foreach (worlds[w]) worlds[w].flush();
      while (pending.size() > 0) begin
        rft_model_item_t it = pending.pop_front();
        if (frames[it.frame].dead) continue;
        classify(it, SOURCE_LINE);
        drain();
        retire();
        update_gaps();
      end
    endfunction

    function void frame_end(int line, int tag, bit good);
      bit [31:0] rollbacks = counters[RFT_CNT_ROLLBACK];
      foreach (worlds[w]) worlds[w].frame_end(line, tag, good);
      if (good) flush();
      end_of_frame(line, tag, good);
      flush();
      if (tentative != null && counters[RFT_CNT_ROLLBACK] != rollbacks) keep_tentative();
      if (forks) try_merge();
    endfunction

    function void end_of_frame(int line, int tag, bit good);
      int id = lookup_frame(line, tag, 0);
      int c = frames[id].channel;
      if (frames[id].ended) return;
      frames[id].ended = 1;
      frames[id].good  = good;
      frames[id].end_time = longint'(now);
      if (frames[id].dead) return;
      if (good) begin
        rft_model_item_t mine[$] = staged.find(x) with (x.frame == id);
        bit was_started = ch_started[c];
        staged = staged.find(x) with (x.frame != id);
        if (!ch_started[c] && mine.size() > 0) begin
          bit [31:0] lowest = mine[0].msg.seq;
          foreach (mine[j]) if (seq_lt(mine[j].msg.seq, lowest)) lowest = mine[j].msg.seq;
          start_channel(c, lowest, lowest - 1);
        end
        if (frames[id].has_seq) begin
          if (!has_high[c] || seq_lt(high_good[c], frames[id].max_seq))
            high_good[c] = frames[id].max_seq;
          has_high[c] = 1;
        end

        // On a started channel the messages wait for their turn, 4 cycles after the tlast beat
        // or 3 after their own classification (model times now + 1 and staged_at + 3). The
        // first good frame starts the channel and its messages are taken at once.
        foreach (mine[j]) begin
          if (was_started) begin
            rft_model_waiting_t waiting;
            waiting.item  = mine[j];
            waiting.ready = now + 1;
            if (mine[j].staged_at + 3 > waiting.ready) waiting.ready = mine[j].staged_at + 3;
            entering[line].push_back(waiting);
          end else if (seq_le(mine[j].msg.seq, ch_e[c])) begin
            classify(mine[j], SOURCE_DRAIN);
          end else begin
            window_insert(mine[j]);
          end
        end
      end else if (line < 2) begin
        kill_frame(id);
        enter_all();
      end
      drain();
      retire();
      update_gaps();
    endfunction

    // Retract, then roll back a bad frame and queue the jobs it held back
    function void kill_frame(int id);
      rft_model_retract_t r;
      int line = frames[id].line;
      int tag = frames[id].tag;
      if (behind_lines.size() > 0) release_shadows();
      frames[id].dead = 1;
      frames[id].killed_at = longint'(now);
      if (trace) $display("[model %0d] line %0d tag %0d rolled back", now, line, tag);
      r.line = 1'(line);
      r.tag = RFT_TAG_W'(tag);
      r.first_decision = frames[id].decision_base;
      r.end_decision = decision_number;
      retracts.push_back(r);
      counters[RFT_CNT_RETRACT]++;
      counters[RFT_CNT_ROLLBACK]++;
      foreach (frames[id].counted[k]) begin
        taken_back[RFT_CNT_APPLIED+k] += 32'(frames[id].counted[k]);
        frames[id].counted[k] = 0;
      end

      // Spreads whose latest job carried the tag are made again
      for (int s = 0; s < int'(cfg.spreads); s++) begin
        int carried = (line == 0) ? int'(pub_tags[s].tag_a) : int'(pub_tags[s].tag_b);
        if (version[s] != 0 && carried == tag) deferred[s] = 1;
      end

      in_rollback = 1;
      rollback(id);
      in_rollback = 0;

      // A channel left inside an event takes its spreads back into its mask
      for (int s = 0; s < RFT_SPREADS_MAX; s++) begin
        bit masked = 0;
        if (!deferred[s]) continue;
        deferred[s] = 0;
        for (int c = 0; c < int'(cfg.channels); c++) begin
          if (in_event[c] && spread_on_channel(s, c)) begin
            event_mask[c][s] = 1;
            masked = 1;
          end
        end
        if (!masked) begin
          int saved[2] = job_source;
          job_source = deferred_source[s];
          run_job(s);
          job_source = saved;
        end
        deferred_source[s] = '{-1, -1};
      end
    endfunction

    function void rollback(int id);
      int first = -1;
      bit walk = 0;
      bit has_oldest[RFT_CHANNELS_MAX];
      bit [31:0] oldest[RFT_CHANNELS_MAX];
      rft_model_entry_t range[$];
      staged = staged.find(x) with (x.frame != id);
      foreach (journal[j]) begin
        if (journal[j].frame == id) begin
          if (first < 0) first = j;
          if (journal[j].kind != KIND_SHADOW) walk = 1;
        end
      end
      if (first < 0) return;
      if (!walk) begin
        journal = journal.find(x) with (x.frame != id);
        return;
      end

      // Backward walk
      foreach (has_oldest[c]) has_oldest[c] = 0;
      for (int j = journal.size() - 1; j >= first; j--) begin
        rft_model_entry_t e = journal[j];
        int i = int'(e.msg.instrument);
        if (e.frame != id) take_back_entry(e);
        if (e.kind == KIND_APPLIED) begin
          rows[i][e.msg.side] = e.saved;
          mark_spreads(e.channel, i);
          if (e.converted) make_stale(i, 1);
        end
        if (e.kind == KIND_FAILED && e.set_stale && !sticky[i]) make_valid(i);
        if (e.kind != KIND_SHADOW) begin
          in_event[e.channel] = e.event_before;
          if (!has_oldest[e.channel] || seq_lt(e.msg.seq, oldest[e.channel]))
            oldest[e.channel] = e.msg.seq;
          has_oldest[e.channel] = 1;
        end
      end
      for (int c = 0; c < RFT_CHANNELS_MAX; c++) begin
        if (has_oldest[c]) ch_e[c] = seq_max(oldest[c], ch_r[c] + 1);
      end

      // Forward walk
      while (journal.size() > first) range.push_front(journal.pop_back());
      foreach (range[j]) begin
        rft_model_item_t it;
        if (range[j].frame == id) continue;
        it.msg = range[j].msg;
        it.channel = range[j].channel;
        it.line = range[j].line;
        it.tag = range[j].tag;
        it.frame = range[j].frame;
        it.consumed = 0;
        classify(it, SOURCE_REDO);
      end
    endfunction

    // ------------------------------------------------------------------
    // Snapshots

    function void snapshot_frame(int tag, int channel, rft_msg_t msgs[$], bit good);
      int at = 0;
      foreach (worlds[w]) worlds[w].snapshot_frame(tag, channel, msgs, good);
      flush();
      if (!good) return;
      while (at < msgs.size()) begin
        rft_msg_t head = msgs[at];
        int bids;
        int asks;
        bit broken = 0;
        rft_row_t bid_row = '0;
        rft_row_t ask_row = '0;
        if (head.op != RFT_OP_SNAP_HEADER) begin
          while (at < msgs.size() && msgs[at].op != RFT_OP_SNAP_HEADER) at++;
          counters[RFT_CNT_SNAP_MALFORMED]++;
          continue;
        end
        at++;
        bids = int'(head.quantity[15:8]);
        asks = int'(head.quantity[7:0]);
        if (bids > int'(cfg.levels) || asks > int'(cfg.levels)) broken = 1;
        if (head.end_of_event != (bids + asks == 0)) broken = 1;
        for (int j = 0; !broken && j < bids + asks; j++) begin
          rft_msg_t m;
          bit side = (j >= bids);
          int level = side ? j - bids : j;
          if (at >= msgs.size() || msgs[at].op != RFT_OP_SNAP_LEVEL) begin
            broken = 1;
            break;
          end
          m = msgs[at];
          at++;
          if (m.instrument != head.instrument || m.seq != head.seq || m.side != side) broken = 1;
          if (int'(m.level) != level || m.quantity == 0) broken = 1;
          if (m.end_of_event != (j == bids + asks - 1)) broken = 1;
          if (level > 0) begin
            rft_level_t prev = side ? ask_row[level-1] : bid_row[level-1];
            if (!better(prev.price, m.price, side)) broken = 1;
          end
          if (!broken) begin
            if (side) ask_row[level] = '{price: m.price, quantity: m.quantity};
            else bid_row[level] = '{price: m.price, quantity: m.quantity};
          end
        end
        if (broken) begin
          while (at < msgs.size() && msgs[at].op != RFT_OP_SNAP_HEADER) at++;
          counters[RFT_CNT_SNAP_MALFORMED]++;
          continue;
        end
        snapshot_commit(channel, int'(head.instrument), head.seq, bid_row, ask_row);
      end
      drain();
      retire();
      update_gaps();
    endfunction

    function bit journal_has_applied(int i);
      foreach (journal[j]) begin
        if ((journal[j].kind == KIND_APPLIED || journal[j].kind == KIND_HELD ||
             journal[j].kind == KIND_FAILED) && int'(journal[j].msg.instrument) == i)
          return 1;
      end
      return 0;
    endfunction

    function void snapshot_commit(int c, int i, bit [31:0] s, rft_row_t bid_row, rft_row_t ask_row);
      if (!ch_started[c]) begin
        start_channel(c, s + 1, s);
      end else if (!stale[i]) begin
        counters[RFT_CNT_SNAP_IGNORED]++;
        return;
      end else if (seq_lt(s, ch_f[c])) begin
        counters[RFT_CNT_SNAP_REJECTED_OLD]++;
        return;
      end else if (seq_le(ch_e[c], s)) begin
        counters[RFT_CNT_SNAP_REJECTED_AHEAD]++;
        return;
      end else if (journal_has_applied(i)) begin
        counters[RFT_CNT_SNAP_REJECTED_JOURNAL]++;
        return;
      end
      counters[RFT_CNT_SNAP_APPLIED]++;
      rows[i][RFT_SIDE_BID] = bid_row;
      rows[i][RFT_SIDE_ASK] = ask_row;
      snap_held[i] = seq_le(ch_c[c], s);
      snap_seq[i] = s;
      replay_source = '{-1, -1};
      if (replay(i, s)) begin
        job_source = replay_source;
        make_valid(i);
        job_source = '{-1, -1};
      end
    endfunction

    // Replays buffered incrementals above S, pool first and then journal.
    // Timing-sensitive: the block takes hundreds of cycles, and a rollback,
    // expiry or pool discard that lands meanwhile abandons it.
    function bit replay(int i, bit [31:0] s);
      foreach (pool[j]) begin
        if (int'(pool[j].msg.instrument) == i && !pool[j].consumed) begin
          pool[j].consumed = 1;
          if (seq_le(pool[j].msg.seq, s)) continue;
          if (!book_op(i, pool[j].msg)) begin
            counters[RFT_CNT_INTEGRITY_FAIL]++;
            abandon(i);
            return 0;
          end
        end
      end
      foreach (journal[j]) begin
        if (int'(journal[j].msg.instrument) == i &&
            (journal[j].kind == KIND_BUFFERED || journal[j].kind == KIND_FAILED)) begin
          rft_row_t saved = rows[i][journal[j].msg.side];
          if (seq_le(journal[j].msg.seq, s)) continue;
          if (book_op(i, journal[j].msg)) begin
            journal[j].kind = KIND_APPLIED;
            journal[j].saved = saved;
            journal[j].converted = 1;
            journal[j].set_stale = 0;
            if (journal[j].line < 2 && journal[j].open_at_cls && !frames[journal[j].frame].ended)
              replay_source[journal[j].line] = journal[j].frame;
          end else begin
            journal[j].kind = KIND_FAILED;
            journal[j].set_stale = 0;
            counters[RFT_CNT_INTEGRITY_FAIL]++;
            abandon(i);
            return 0;
          end
        end
      end
      return 1;
    endfunction

    function void abandon(int i);
      int c = inst_channel(i);
      if (ch_started[c]) ch_f[c] = seq_max(ch_f[c], ch_c[c] - 1);
    endfunction

    // ------------------------------------------------------------------
    // Spreads, events and jobs

    function bit leg_used(int s, int k);
      return leg_ratio(s, k) != 0;
    endfunction

    function bit spread_uses(int s, int i);
      if (!spread_enable(s)) return 0;
      for (int k = 0; k < int'(cfg.legs); k++) begin
        if (leg_used(s, k) && leg_instrument(s, k) == i) return 1;
      end
      return listed_enable(s) && listed_instrument(s) == i;
    endfunction

    function bit spread_on_channel(int s, int c);
      if (!spread_enable(s)) return 0;
      for (int k = 0; k < int'(cfg.legs); k++) begin
        if (leg_used(s, k) && inst_channel(leg_instrument(s, k)) == c) return 1;
      end
      return listed_enable(s) && inst_channel(listed_instrument(s)) == c;
    endfunction

    function void mark_spreads(int c, int i);
      for (int s = 0; s < int'(cfg.spreads); s++) begin
        if (spread_uses(s, i)) event_mask[c][s] = 1;
      end
    endfunction

    function void queue_spreads_of(int i);
      for (int s = 0; s < int'(cfg.spreads); s++) begin
        bit held = 0;
        for (int c = 0; c < RFT_CHANNELS_MAX; c++) held |= event_mask[c][s];
        if (spread_uses(s, i) && !held) run_job(s);
      end
    endfunction

    // The jobs of an event end remember, per line, the open frame that delivered the event's
    // latest message from that line
    function void end_event(int c);
      event_serial++;
      job_source = event_frame[c];
      event_frame[c] = '{-1, -1};
      for (int s = 0; s < int'(cfg.spreads); s++) begin
        if (event_mask[c][s]) begin
          event_mask[c][s] = 0;
          run_job(s);
        end
      end
      job_source = '{-1, -1};
    endfunction

    // Speculative tag of a line, from the youngest open-frame apply
    function bit [RFT_TAG_W-1:0] spec_tag(int line);
      for (int j = journal.size() - 1; j >= 0; j--) begin
        if (journal[j].line == line && journal[j].open_at_cls && journal[j].kind != KIND_SHADOW)
          return RFT_TAG_W'(journal[j].tag);
      end
      return 0;
    endfunction

    function rft_tags_t spec_tags();
      rft_tags_t t;
      t.tag_a = spec_tag(0);
      t.tag_b = spec_tag(1);
      return t;
    endfunction

    // One job, done at once. Timing-sensitive: the block coalesces jobs of a
    // spread that is already queued, so job counts and versions can differ.
    function void run_job(int s);
      rft_ladder_t ladders[RFT_KINDS];
      bit [RFT_KINDS-1:0] valid;
      if (in_rollback) begin
        deferred[s] = 1;
        for (int l = 0; l < 2; l++) if (job_source[l] >= 0) deferred_source[s][l] = job_source[l];
        return;
      end
      job_serial++;
      counters[RFT_CNT_JOB]++;
      for (int k = 0; k < RFT_KINDS; k++) begin
        bit v;
        ladders[k] = build_ladder(s, rft_kind_e'(k), v);
        valid[k]   = v;
      end
      version[s] = (version[s] + 1) & 'hFFFF;
      pub_valid[s] = valid;
      pub_tags[s] = spec_tags();
      pub_leg_price[s][0] = leg_prices(s, RFT_SIDE_BID);
      pub_leg_price[s][1] = leg_prices(s, RFT_SIDE_ASK);
      for (int k = 0; k < RFT_KINDS; k++) pub_ladder[s][k] = ladders[k];
      keep_definition(s);
      if (decisions_enable()) begin
        decide(s, RFT_DIR_BUY, ladders[RFT_KIND_IN_ASK], valid[RFT_KIND_IN_ASK]);
        decide(s, RFT_DIR_SELL, ladders[RFT_KIND_IN_BID], valid[RFT_KIND_IN_BID]);
      end
    endfunction

    function void decide(int s, bit direction, rft_ladder_t lad, bit valid);
      bit enable;
      longint limit;
      longint min_quantity;
      longint max_quantity;
      longint price = longint'($signed(lad[0].price));
      longint quantity = longint'(lad[0].quantity);
      rft_model_decision_t d;
      threshold(s, int'(direction), enable, limit, min_quantity, max_quantity);
      if (!enable || !valid || quantity == 0 || max_quantity == 0) return;
      if (min_quantity == 0) min_quantity = 1;
      if (quantity < min_quantity) return;
      if (direction == RFT_DIR_BUY && price > limit) return;
      if (direction == RFT_DIR_SELL && price < limit) return;
      d.spread = RFT_SPREAD_W'(s);
      d.direction = direction;
      d.price = lad[0].price;
      d.quantity = RFT_DEC_QTY_W'((quantity < max_quantity) ? quantity : max_quantity);
      d.tags = spec_tags();
      d.number = decision_number;
      d.job = job_serial;
      d.event_id = event_serial;
      for (int l = 0; l < 2; l++) d.source_frame[l] = 32'(job_source[l]);
      d.made = 64'(now);
      d.choice = 32'(choice);
      d.option = 0;
      d.tag_frame = '1;
      decision_number++;
      counters[RFT_CNT_DECISION]++;
      decisions.push_back(d);
    endfunction

    // ------------------------------------------------------------------
    // Ladders by enumeration

    // Implied levels of up to three legs, each given as a side row and a ratio
    function rft_ladder_t combine(rft_row_t leg_rows[RFT_LEGS_MAX], int ratios[RFT_LEGS_MAX],
                                  int legs);
      longint price[RFT_LEGS_MAX][RFT_LEVELS_MAX];
      longint first[RFT_LEGS_MAX][RFT_LEVELS_MAX];
      longint last[RFT_LEGS_MAX][RFT_LEVELS_MAX];
      int count[RFT_LEGS_MAX];
      int index[RFT_LEGS_MAX];
      rft_model_level_t found[$];
      rft_ladder_t result = '0;
      int used = 0;

      // Normalised intervals per used leg
      for (int k = 0; k < legs; k++) begin
        longint position = 0;
        longint magnitude;
        if (ratios[k] == 0) continue;
        magnitude = longint'(ratios[k]);
        if (magnitude < 0) magnitude = -magnitude;
        count[used] = 0;
        for (int l = 0; l < int'(cfg.levels); l++) begin
          longint q = longint'(leg_rows[k][l].quantity) / magnitude;
          if (leg_rows[k][l].quantity == 0) break;
          if (q == 0) continue;
          price[used][count[used]] = longint'(ratios[k]) * longint'($signed(leg_rows[k][l].price));
          first[used][count[used]] = position;
          last[used][count[used]]  = position + q;
          position += q;
          count[used]++;
        end
        used++;
      end
      if (used == 0) return result;
      for (int u = 0; u < used; u++) begin
        if (count[u] == 0) return result;
        index[u] = 0;
      end

      // Every combination of one level per leg
      forever begin
        longint start = 0;
        longint stop = 64'h7FFF_FFFF_FFFF_FFFF;
        longint sum = 0;
        int u;
        for (u = 0; u < used; u++) begin
          if (first[u][index[u]] > start) start = first[u][index[u]];
          if (last[u][index[u]] < stop) stop = last[u][index[u]];
          sum += price[u][index[u]];
        end
        if (stop > start) found.push_back('{start: start, price: sum, quantity: stop - start});
        u = 0;
        while (u < used) begin
          index[u]++;
          if (index[u] < count[u]) break;
          index[u] = 0;
          u++;
        end
        if (u == used) break;
      end

      // Ordered by position, first levels kept
      for (int l = 0; l < int'(cfg.levels) && found.size() > 0; l++) begin
        int best = 0;
        foreach (found[j]) if (found[j].start < found[best].start) best = j;
        result[l].price = RFT_IPRICE_W'(found[best].price);
        result[l].quantity = RFT_QTY_W'(found[best].quantity);
        found.delete(best);
      end
      return result;
    endfunction

    // Implied ladder with equal prices summed into the listed side
    function rft_ladder_t merge(rft_ladder_t implied, rft_row_t listed, bit side);
      rft_ladder_t result = '0;
      int a = 0;
      int b = 0;
      int n = 0;
      int levels = int'(cfg.levels);
      while (n < levels) begin
        bit have_a = a < levels && implied[a].quantity != 0;
        bit have_b = b < levels && listed[b].quantity != 0;
        longint price_a = have_a ? longint'($signed(implied[a].price)) : 0;
        longint price_b = have_b ? longint'($signed(listed[b].price)) : 0;
        longint quantity;
        if (!have_a && !have_b) break;
        if (have_a && have_b && price_a == price_b) begin
          quantity = longint'(implied[a].quantity) + longint'(listed[b].quantity);
          if (quantity > 64'hFFFF_FFFF) quantity = 64'hFFFF_FFFF;
          result[n].price = RFT_IPRICE_W'(price_a);
          result[n].quantity = RFT_QTY_W'(quantity);
          a++;
          b++;
        end else if (have_a && (!have_b || (side == RFT_SIDE_BID ? price_a > price_b : price_a < price_b))) begin
          result[n] = implied[a];
          a++;
        end else begin
          result[n].price = RFT_IPRICE_W'(price_b);
          result[n].quantity = listed[b].quantity;
          b++;
        end
        n++;
      end
      return result;
    endfunction

    function rft_ladder_t implied_in(int s, bit side);
      rft_row_t leg_rows[RFT_LEGS_MAX];
      int ratios[RFT_LEGS_MAX];
      for (int k = 0; k < RFT_LEGS_MAX; k++) begin
        ratios[k]   = leg_ratio(s, k);
        leg_rows[k] = '0;
        if (ratios[k] != 0) begin
          bit leg_side = (ratios[k] > 0) ? side : !side;
          leg_rows[k] = rows[leg_instrument(s, k)][leg_side];
        end
      end
      return combine(leg_rows, ratios, int'(cfg.legs));
    endfunction

    function rft_ladder_t pair(rft_row_t row0, int ratio0, rft_row_t row1, int ratio1);
      rft_row_t leg_rows[RFT_LEGS_MAX];
      int ratios[RFT_LEGS_MAX];
      leg_rows[0] = row0;
      leg_rows[1] = row1;
      leg_rows[2] = '0;
      ratios[0]   = ratio0;
      ratios[1]   = ratio1;
      ratios[2]   = 0;
      return combine(leg_rows, ratios, 2);
    endfunction

    // A ladder from the current books, with its validity now
    function rft_ladder_t ladder(int spread, rft_kind_e kind, output bit valid);
      flush();
      return build_ladder(spread, kind, valid);
    endfunction

    function rft_ladder_t build_ladder(int spread, rft_kind_e kind, output bit valid);
      int s = spread;
      int leg0 = leg_instrument(s, 0);
      int leg1 = leg_instrument(s, 1);
      bit legs_valid = 1;
      bit listed_valid = listed_enable(s) && !stale[listed_instrument(s)];
      rft_row_t listed_bid = '0;
      rft_row_t listed_ask = '0;

      // A disabled listed spread counts as an empty book
      if (listed_enable(s)) begin
        listed_bid = rows[listed_instrument(s)][RFT_SIDE_BID];
        listed_ask = rows[listed_instrument(s)][RFT_SIDE_ASK];
      end
      // A spread without a used leg has no valid ladder
      legs_valid = 0;
      for (int k = 0; k < int'(cfg.legs); k++) begin
        if (leg_used(s, k)) legs_valid = 1;
      end
      for (int k = 0; k < int'(cfg.legs); k++) begin
        if (leg_used(s, k) && stale[leg_instrument(s, k)]) legs_valid = 0;
      end

      valid = 0;
      case (kind)
        RFT_KIND_IN_BID, RFT_KIND_IN_ASK: begin
          valid = legs_valid;
          return implied_in(s, kind[0]);
        end
        RFT_KIND_CONS_BID: begin
          valid = legs_valid && listed_valid;
          return merge(implied_in(s, RFT_SIDE_BID), listed_bid, RFT_SIDE_BID);
        end
        RFT_KIND_CONS_ASK: begin
          valid = legs_valid && listed_valid;
          return merge(implied_in(s, RFT_SIDE_ASK), listed_ask, RFT_SIDE_ASK);
        end
        default: ;
      endcase
      if (cfg.ratio_build) return '0;
      case (kind)
        RFT_KIND_OUT0_BID: begin
          valid = listed_valid && !stale[leg1];
          return pair(listed_bid, 1, rows[leg1][RFT_SIDE_BID], 1);
        end
        RFT_KIND_OUT0_ASK: begin
          valid = listed_valid && !stale[leg1];
          return pair(listed_ask, 1, rows[leg1][RFT_SIDE_ASK], 1);
        end
        RFT_KIND_OUT1_BID: begin
          valid = listed_valid && !stale[leg0];
          return pair(rows[leg0][RFT_SIDE_BID], 1, listed_ask, -1);
        end
        default: begin
          valid = listed_valid && !stale[leg0];
          return pair(rows[leg0][RFT_SIDE_ASK], 1, listed_bid, -1);
        end
      endcase
    endfunction

    // Leg prices behind level 0 of an implied-in side, zero for unused legs
    // and for an empty ladder
    function logic [RFT_LEGS_MAX-1:0][RFT_PRICE_W-1:0] leg_prices(int spread, bit side);
      logic [RFT_LEGS_MAX-1:0][RFT_PRICE_W-1:0] prices = '0;
      for (int k = 0; k < int'(cfg.legs); k++) begin
        int ratio = leg_ratio(spread, k);
        int magnitude = (ratio < 0) ? -ratio : ratio;
        bit found = 0;
        rft_row_t row;
        if (ratio == 0) continue;
        row = rows[leg_instrument(spread, k)][(ratio>0)?side : !side];
        for (int l = 0; l < int'(cfg.levels) && row[l].quantity != 0; l++) begin
          if (longint'(row[l].quantity) >= longint'(magnitude)) begin
            prices[k] = row[l].price;
            found = 1;
            break;
          end
        end
        if (!found) return '0;
      end
      return prices;
    endfunction

    // Last published row of a spread, as the read port returns it now
    function rft_ladder_t published(int spread, rft_kind_e kind, output bit valid,
                                    output int unsigned row_version);
      flush();
      row_version = version[spread];
      valid = pub_valid[spread][kind] && !row_has_stale(spread, kind);
      return pub_ladder[spread][kind];
    endfunction

    // Validity bits and version of the latest row, as a notification carries them
    function bit [RFT_KINDS-1:0] published_validity(int spread);
      flush();
      return pub_valid[spread];
    endfunction

    function int unsigned published_version(int spread);
      flush();
      return version[spread];
    endfunction

    function rft_tags_t published_tags(int spread);
      flush();
      return pub_tags[spread];
    endfunction

    function logic [RFT_LEGS_MAX-1:0][RFT_PRICE_W-1:0] published_leg_prices(int spread, bit side);
      flush();
      return pub_leg_price[spread][side];
    endfunction

    // ------------------------------------------------------------------
    // Tables

    // Side effects of a register write that has been answered
    function void table_written(bit [15:0] addr, bit [31:0] previous);
      int a = int'(addr);
      if (a >= 'h400 && a < 'h400 + 4 * int'(cfg.instruments)) begin
        int i = (a - 'h400) / 4;
        if (inst_enable(i) != previous[8] || inst_channel(i) != int'(previous[1:0]))
          withdraw_instrument(i);
      end
      if (a >= 'h800 && a < 'h800 + 32 * int'(cfg.spreads) && a % 32 < 12) begin
        int s = (a - 'h800) / 32;
        if (spread_enable(s)) queue_spread(s);
      end
    endfunction

    // Enable or channel changed, in either direction. F rises on the channel that the instrument
    // has now, also when the instrument was disabled or stale already. The model replays at once,
    // so there is never a replay left to abandon.
    function void withdraw_instrument(int i);
      int c = inst_channel(i);
      if (ch_started[c]) ch_f[c] = seq_max(ch_f[c], ch_c[c] - 1);
      make_stale(i, 0);
      sticky[i] = 1;
    endfunction

    // Queued like a change of one of its instruments between stale and valid
    function void queue_spread(int s);
      bit held = 0;
      for (int c = 0; c < RFT_CHANNELS_MAX; c++) held |= event_mask[c][s];
      if (!held) run_job(s);
    endfunction

    function void keep_definition(int s);
      for (int k = 0; k < RFT_LEGS_MAX; k++) begin
        pub_leg[s][k] = leg_instrument(s, k);
        pub_ratio[s][k] = leg_ratio(s, k);
      end
      pub_listed[s] = listed_instrument(s);
      pub_listed_on[s] = listed_enable(s);
    endfunction

    // Whether an instrument of the definition that the row was built from is stale now
    function bit row_has_stale(int s, rft_kind_e kind);
      bit legs_stale = 0;
      bit listed_stale = pub_listed_on[s] && stale[pub_listed[s]];
      for (int k = 0; k < int'(cfg.legs); k++) begin
        if (pub_ratio[s][k] != 0 && stale[pub_leg[s][k]]) legs_stale = 1;
      end
      case (kind)
        RFT_KIND_IN_BID, RFT_KIND_IN_ASK: return legs_stale;
        RFT_KIND_CONS_BID, RFT_KIND_CONS_ASK: return legs_stale || listed_stale;
        RFT_KIND_OUT0_BID, RFT_KIND_OUT0_ASK: return listed_stale || stale[pub_leg[s][1]];
        default: return listed_stale || stale[pub_leg[s][0]];
      endcase
    endfunction

    // Instruments of the definition behind the published row
    function int published_leg(int s, int k);
      flush();
      return pub_leg[s][k];
    endfunction

    // ------------------------------------------------------------------
    // Observation

    function void seq_state(int channel, output bit [31:0] e, output bit [31:0] c,
                            output bit [31:0] f, output bit [31:0] r);
      flush();
      e = ch_e[channel];
      c = ch_c[channel];
      f = ch_f[channel];
      r = ch_r[channel];
    endfunction

    function bit channel_started(int channel);
      flush();
      return ch_started[channel];
    endfunction

    function int journal_size();
      flush();
      return journal.size();
    endfunction

    function int pool_size();
      flush();
      return pool.size();
    endfunction

    // Counters 0 to 15, 20 to 32 and 37 follow from the calls alone.
    // Timing-sensitive: 16 and 17 (gap timing), 18, 19 and 39 (always 0 here, because queue
    // and buffer room depend on how long the block's rollbacks take),
    // 33 and 34 (jobs and coalescing), 35 (decisions made, from those jobs),
    // 36 (queue drops under backpressure) and 38 (notifications).
    function bit [31:0] counter(int k);
      flush();
      return counters[k];
    endfunction

    // Frames by id, for the tags of a decision
    function int frame_tag(int id);
      return frames[id].tag;
    endfunction

    function bit frame_bad(int id);
      return frames[id].dead || (frames[id].ended && !frames[id].good);
    endfunction

    // Cycle of the frame's tlast beat, or -1 while it has not ended
    function longint frame_end_time(int id);
      return frames[id].end_time;
    endfunction

    // Whether a frame of the line with this tag had an apply or buffered message classified while
    // it was open, taking the latest such frame that started before the first cycle and any that
    // started from then up to the last. A frame that starts in the cycle of a tag-reuse kill is
    // recorded after the kill's jobs, so it counts as starting after them.
    function bit frame_speculative(int line, int tag, longint first, longint last,
                                   int choice_id = 0, int option = 0);
      int older = -1;
      foreach (frames[id]) begin
        if (frames[id].line != line || frames[id].tag != tag) continue;
        if (frames[id].start_time < first) older = id;
        else if (frames[id].start_time <= last && speculative_in(id, choice_id, option)) return 1;
      end
      return older >= 0 && speculative_in(older, choice_id, option);
    endfunction

    function bit speculative_in(int id, int choice_id, int option);
      if (frames[id].speculative) return 1;
      if (choice_id == 0 || option == 0) return 0;
      foreach (options[choice_id][option-1].speculative[j])
      if (options[choice_id][option-1].speculative[j] == id) return 1;
      return 0;
    endfunction

    // Choices between timings of the window entries, each with the main model's decisions as
    // option 0 and the other timings' as options 1 and up
    function int choice_count();
      flush();
      return choices;
    endfunction

    function int option_count(int choice_id);
      if (!options.exists(choice_id)) return 0;
      return options[choice_id].size();
    endfunction

    // Number of the first decision that a choice covers
    function bit [31:0] choice_start(int choice_id);
      return choice_first[choice_id];
    endfunction

    function int merges_forced();
      return forced_merges;
    endfunction

    // The decisions of an option that order entry keeps. Retracts up to the merge were taken in
    // the option's own world, and a later one cancels a decision whose tag names its frame.
    function void option_decisions(int choice_id, int option, ref rft_model_decision_t kept[$]);
      rft_model_option o = options[choice_id][option-1];
      kept.delete();
      foreach (o.decisions[j]) begin
        bit gone = o.cancelled[j];
        for (int l = 0; l < 2; l++) begin
          int id = int'(o.decisions[j].tag_frame[l]);
          if (id >= 0 && frames.exists(id) && frames[id].dead && frames[id].killed_at >= o.merged)
            gone = 1;
        end
        if (!gone) kept.push_back(o.decisions[j]);
      end
    endfunction

    // The part of counter k (12 to 15) that a later bad end took back
    function bit [31:0] counter_taken_back(int k);
      flush();
      return taken_back[k];
    endfunction

    // Decisions since the last call, as decision beats
    function void take_decisions(ref bit [RFT_AXIS_W-1:0] q[$]);
      flush();
      q.delete();
      foreach (decisions[j]) q.push_back(decision_beat(decisions[j]));
      decisions.delete();
    endfunction

    // The same decisions with their tags, numbers, jobs and events
    function void take_decision_records(ref rft_model_decision_t q[$]);
      flush();
      q = decisions;
      decisions.delete();
    endfunction

    function void take_retracts(ref rft_model_retract_t q[$]);
      flush();
      q = retracts;
      retracts.delete();
    endfunction

    function void take_retract_beats(ref bit [RFT_AXIS_W-1:0] q[$]);
      flush();
      q.delete();
      foreach (retracts[j]) q.push_back(retract_beat(retracts[j]));
      retracts.delete();
    endfunction

    function bit [RFT_AXIS_W-1:0] decision_beat(rft_model_decision_t d);
      rft_decision_beat_t beat;
      beat.beat = RFT_BEAT_DECISION;
      beat.spread = d.spread;
      beat.direction = d.direction;
      beat.price = d.price;
      beat.quantity = d.quantity;
      return beat;
    endfunction

    function bit [RFT_AXIS_W-1:0] retract_beat(rft_model_retract_t r);
      rft_retract_beat_t beat;
      beat.beat = RFT_BEAT_RETRACT;
      beat.line = r.line;
      beat.tag = r.tag;
      beat.reserved = '0;
      beat.first_decision = r.first_decision;
      return beat;
    endfunction

  endclass

endpackage
