// Unit testbench of rft_book against a behavioural book and journal model
// Levels of the testbench configuration, also run with 4
`ifndef TB_BOOK_LEVELS
`define TB_BOOK_LEVELS 10
`endif

module tb_book;
  import rft_pkg::*;
  import rft_book_pkg::*;

  localparam rft_cfg_t CFG = '{
      instruments: 8,
      levels: `TB_BOOK_LEVELS,
      spreads: 4,
      channels: 4,
      legs: 2,
      ratio_build: 1'b0,
      book_copies: 4,
      journal_depth: 16,
      pool_depth: 16,
      window_depth: 8,
      staging_depth: 8,
      line_queue_depth: 8,
      decision_queue_depth: 4,
      tag_width: 8,
      seq_width: 32
  };
  localparam int SLOTS = CFG.legs + 1;
  localparam int COPIES = CFG.book_copies;
  localparam int N = CFG.instruments;
  localparam int L = CFG.levels;
  localparam int JOURNAL = CFG.journal_depth;
  localparam int BID = 0;
  localparam int ASK = 1;

  // Row types as the top builds them from CFG
  typedef rft_level_t [CFG.levels-1:0] row_t;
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

  // ---------------------------------------------------------------------
  // DUT

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  rft_channel_state_t [RFT_CHANNELS_MAX-1:0] channel_state = '0;
  logic table_req_valid = 1'b0;
  rft_table_req_t table_req = '0;
  logic cls_valid = 1'b0;
  logic cls_ready;
  rft_cls_t cls = '0;
  logic a_end_valid = 1'b0;
  rft_frame_end_t a_end = '0;
  logic b_end_valid = 1'b0;
  rft_frame_end_t b_end = '0;
  logic retire_valid;
  rft_seq_event_t retire;
  logic rewind_valid;
  rft_seq_event_t rewind;
  logic redo_valid;
  rft_cls_t redo;
  logic rollback_active;
  rft_tags_t spec_tags;
  logic [N-1:0] stale = '0;
  logic stale_req_valid;
  rft_stale_req_t stale_req;
  logic [N-1:0] journal_applied;
  logic snap_write_valid = 1'b0;
  logic snap_write_ready;
  snap_write_t snap_write = '0;
  logic replay_valid = 1'b0;
  logic replay_ready;
  rft_cls_t replay = '0;
  logic pool_push_valid;
  rft_cls_t pool_push;
  logic touch_valid;
  rft_cls_t touch;
  logic unfail_valid;
  logic [RFT_INST_W-1:0] unfail_instrument;
  logic scan_valid = 1'b0;
  logic [RFT_INST_W-1:0] scan_instrument = '0;
  logic [RFT_CHANNEL_W-1:0] scan_channel = '0;
  logic [31:0] scan_seq = '0;
  logic scan_done;
  logic [SLOTS-1:0] mirror_read = '0;
  logic [SLOTS-1:0][RFT_INST_W-1:0] mirror_instrument = '0;
  mirror_rsp_t [SLOTS-1:0] mirror_rsp;
  logic tob_req_valid = 1'b0;
  logic [RFT_INST_W-1:0] tob_req_instrument = '0;
  logic tob_req_side = 1'b0;
  logic tob_rsp_valid;
  rft_level_t tob_rsp;
  rft_book_counts_t counts;

  always #5 clk = ~clk;

  rft_book #(
      .CFG(CFG),
      .row_t(row_t),
      .snap_write_t(snap_write_t),
      .mirror_rsp_t(mirror_rsp_t)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .channel_state(channel_state),
      .table_req_valid(table_req_valid),
      .table_req(table_req),
      .cls_valid(cls_valid),
      .cls_ready(cls_ready),
      .cls(cls),
      .journal_free(),
      .journal_spare(),
      .a_start_valid(1'b0),
      .a_start('0),
      .b_start_valid(1'b0),
      .b_start('0),
      .line_hold(),
      .oldest_open(),
      .oldest_line(),
      .oldest_tag(),
      .reuse_held(),
      .kill_full(1'b0),
      .a_end_valid(a_end_valid),
      .a_end(a_end),
      .b_end_valid(b_end_valid),
      .b_end(b_end),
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
      .pool_closing(1'b0),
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
      .counts(counts)
  );

  // ---------------------------------------------------------------------
  // Behavioural model

  // Book as the operations have been applied in entry order
  row_t book[N][2];
  // Book as a read sampled in the current cycle sees it
  row_t visible[N][2];
  // Snapshot sequences kept per instrument
  bit kept[N];
  bit [31:0] kept_seq[N];
  // Injected error state per copy, instrument and side: 0, 1 or 2 flipped bits
  int error_bits[COPIES][N][2];
  // The same for the top-of-book copy, and the counts that its reads should give
  int tob_error_bits[N][2];
  int tob_corrected_expected = 0;
  int tob_uncorrected_expected = 0;

  typedef struct {
    longint   cycle;
    int       instrument;
    bit [1:0] write;
    row_t bid;
    row_t ask;
  } pending_write_t;
  pending_write_t pending[$];

  typedef struct {
    rft_cls_t          entry;
    rft_journal_kind_e kind;
    row_t          row_before;
    bit                converted;
  } journal_item_t;
  journal_item_t journal[$];

  longint cycle = 0;
  logic [N-1:0] stale_seen = '0;
  int errors = 0;
  string test_name;
  string first_error;

  // Monitor tallies
  int stale_ecc_seen[N];
  int stale_integrity_seen[N];
  int count_corrected = 0;
  int count_uncorrected = 0;
  int count_integrity = 0;
  int retired = 0;
  int pool_pushes = 0;
  int mirror_checks = 0;

  // Per line frame state
  bit [7:0] open_tag[2];
  longint ended_at[2][256];
  // Edge of each frame's end, good or bad
  longint closed_at[2][256];
  logic [7:0] spec_model[2];
  int spec_serial[2];
  int serial = 0;
  int journal_serial[$];

  // Rollback expectations
  rft_seq_event_t expect_rewind[$];
  rft_cls_t expect_touch[$];
  int expect_unfail[$];
  rft_cls_t expect_redo[$];
  rft_cls_t redo_cls_queue[$];
  bit [7:0] bad_tags[2][$];
  bit frame_bad[2][256];
  logic [7:0] spec_clear[2][$];
  bit redo_promote = 0;
  int count_rollback = 0;
  int rollback_lines[$];
  int scans_done = 0;
  int conversions = 0;
  int converted_seqs[$];
  int redo_count = 0;
  int rewind_count = 0;
  int touch_count = 0;
  int applied_count = 0;
  bit rollback_seen = 0;

  function automatic void fail(string what);
    if (errors == 0) first_error = what;
    errors++;
    if (errors <= 5) $display("  [%0d] %s: %s", cycle, test_name, what);
  endfunction

  // The frame's end reached the book before the given edge
  function automatic bit frame_closed(int line, bit [7:0] tag, longint edge_p);
    return closed_at[line][tag] >= 0 && closed_at[line][tag] < edge_p;
  endfunction

  function automatic rft_level_t level_word(int price, int quantity);
    rft_level_t word;
    word.price = 32'(price);
    word.quantity = 32'(quantity);
    return word;
  endfunction

  function automatic bit has_applied(int instrument);
    foreach (journal[j]) begin
      if (journal[j].kind == RFT_JOURNAL_APPLIED && journal[j].entry.msg.instrument == instrument)
        return 1;
    end
    foreach (cls_queue[j]) begin
      if (!cls_queue[j].idle && cls_queue[j].entry.msg.instrument == instrument) return 1;
    end
    return 0;
  endfunction

  function automatic int filled(row_t row);
    int n = 0;
    for (int j = 0; j < L; j++) if (row[j].quantity != 0) n++;
    return n;
  endfunction

  // Operation table of the specification, on a list of the non-empty levels
  function automatic bit model_operation(ref row_t row, input rft_op_e op, input bit side,
                                         input int k, input rft_level_t word,
                                         output rft_level_t saved);
    rft_level_t levels[$];
    int n;
    saved = '0;
    for (int j = 0; j < L; j++) if (row[j].quantity != 0) levels.push_back(row[j]);
    n = levels.size();
    if (k >= L) return 0;
    case (op)
      RFT_OP_ADD: begin
        if (k > n || word.quantity == 0) return 0;
        saved = row[L-1];
        levels.insert(k, word);
        while (levels.size() > L) void'(levels.pop_back());
      end
      RFT_OP_CHANGE: begin
        if (k >= n || word.quantity == 0) return 0;
        saved = row[k];
        levels[k] = word;
      end
      RFT_OP_DELETE: begin
        if (k >= n) return 0;
        saved = row[k];
        levels.delete(k);
      end
      default: return 0;
    endcase
    for (int j = 1; j < levels.size(); j++) begin
      if (side == RFT_SIDE_BID && !($signed(levels[j-1].price) > $signed(levels[j].price)))
        return 0;
      if (side == RFT_SIDE_ASK && !($signed(levels[j-1].price) < $signed(levels[j].price)))
        return 0;
    end
    row = '0;
    foreach (levels[j]) row[j] = levels[j];
    return 1;
  endfunction

  function automatic void push_write(longint entry_cycle, int instrument, bit [1:0] write);
    pending_write_t item;
    item.cycle = entry_cycle;
    item.instrument = instrument;
    item.write = write;
    item.bid = book[instrument][BID];
    item.ask = book[instrument][ASK];
    pending.push_back(item);
    for (int c = 0; c < COPIES; c++) begin
      for (int s = 0; s < 2; s++) if (write[s]) error_bits[c][instrument][s] = 0;
    end
  endfunction

  // A read sampled at edge p sees the operations that entered at p - 4 or earlier
  function automatic void advance_visible(longint read_edge);
    while (pending.size() > 0 && pending[0].cycle + 4 <= read_edge) begin
      pending_write_t item = pending.pop_front();
      if (item.write[BID]) visible[item.instrument][BID] = item.bid;
      if (item.write[ASK]) visible[item.instrument][ASK] = item.ask;
      for (int s = 0; s < 2; s++) if (item.write[s]) tob_error_bits[item.instrument][s] = 0;
    end
  endfunction

  // An apply or replay that enters at edge p
  function automatic rft_journal_kind_e model_update(rft_msg_t msg, bit is_replay, longint edge_p);
    int i = int'(msg.instrument);
    int s = int'(msg.side);
    rft_level_t saved;
    row_t row;
    bit is_stale = stale[i] && !is_replay;
    int worst;
    if (is_stale) return RFT_JOURNAL_BUFFERED;
    worst = (error_bits[0][i][0] > error_bits[0][i][1]) ? error_bits[0][i][0] : error_bits[0][i][1];
    if (worst >= 2) return RFT_JOURNAL_BUFFERED;
    if (!is_replay && kept[i] && rft_seq_le(msg.seq, kept_seq[i], 32)) return RFT_JOURNAL_HELD;
    row = book[i][s];
    if (!model_operation(
            row,
            msg.op,
            msg.side,
            int'(msg.level),
            level_word(
                int'(msg.price), int'(msg.quantity)
            ),
            saved
        )) begin
      return RFT_JOURNAL_FAILED;
    end
    book[i][s] = row;
    push_write(edge_p, i, (s == BID) ? 2'b01 : 2'b10);
    return RFT_JOURNAL_APPLIED;
  endfunction

  // The walk of one bad frame: undo from the newest entry back to the frame's
  // oldest apply-class entry, then redo every other entry of that range
  function automatic void model_rollback(int line, bit [7:0] tag);
    int first = -1;
    for (int j = 0; j < journal.size(); j++) begin
      if (journal[j].kind != RFT_JOURNAL_SHADOW && journal[j].entry.line == line &&
          journal[j].entry.tag == tag && journal[j].entry.source != RFT_SRC_DRAIN) begin
        first = j;
        break;
      end
    end
    foreach (bad_tags[line][j]) begin
      if (bad_tags[line][j] == tag) begin
        bad_tags[line].delete(j);
        break;
      end
    end
    spec_clear[line].push_back(tag);
    if (first < 0) return;
    for (int j = journal.size() - 1; j >= first; j--) begin
      journal_item_t item = journal[j];
      int i = int'(item.entry.msg.instrument);
      int s = int'(item.entry.msg.side);
      if (item.kind != RFT_JOURNAL_SHADOW) begin
        rft_seq_event_t e;
        e.channel = item.entry.channel;
        e.seq = item.entry.msg.seq;
        expect_rewind.push_back(e);
      end
      if (item.kind == RFT_JOURNAL_FAILED) expect_unfail.push_back(i);
      if (item.kind == RFT_JOURNAL_APPLIED) begin
        expect_touch.push_back(item.entry);
        book[i][s] = item.row_before;
        push_write(cycle, i, (s == BID) ? 2'b01 : 2'b10);
      end
    end
    for (int j = first; j < journal.size(); j++) begin
      rft_cls_t c = journal[j].entry;
      if (c.line == line && c.tag == tag && c.source != RFT_SRC_DRAIN) continue;
      if (c.source == RFT_SRC_LINE) c.source = RFT_SRC_REDO;
      expect_redo.push_back(c);
    end
    while (journal.size() > first) begin
      void'(journal.pop_back());
      void'(journal_serial.pop_back());
    end
  endfunction

  // ---------------------------------------------------------------------
  // Stimulus queues, driven at the falling edge

  typedef struct {
    bit       idle;
    rft_cls_t entry;
  } cls_item_t;
  cls_item_t cls_queue[$];
  rft_cls_t replay_queue[$];
  snap_write_t snap_queue[$];

  // A snapshot write or replay that the book has taken but that has not found a free slot yet.
  // The ready flags come from flops, so a transfer that meets a live apply (and a replay that
  // meets a snapshot write) waits in the book and enters at the next free slot.
  bit snap_held;
  snap_write_t snap_held_write;
  bit replay_held;
  rft_cls_t replay_held_cls;
  rft_frame_end_t end_queue[2][$];

  typedef struct {
    longint   due;
    int       slot;
    int       instrument;
    row_t bid;
    row_t ask;
    bit       uncorrectable;
    bit       check_rows;
  } mirror_expect_t;
  mirror_expect_t mirror_expect[$];

  typedef struct {
    longint     due;
    rft_level_t word;
  } tob_expect_t;
  tob_expect_t tob_expect[$];

  bit random_mirrors = 0;
  // A stalled classifier ends the open frames, as the lines would
  bit auto_end = 1;
  int mirror_percent = 100;
  bit [SLOTS-1:0] manual_read = '0;
  int manual_instrument[SLOTS];
  bit manual_tob = 0;
  int tob_instrument = 0;
  int tob_side = 0;
  bit random_stale_reaction = 0;
  int stale_delay[N];

  // Outputs registered at edge `cycle` are checked first
  task automatic monitor();
    // Mirror responses
    while (mirror_expect.size() > 0 && mirror_expect[0].due == cycle) begin
      mirror_expect_t e = mirror_expect.pop_front();
      mirror_checks++;
      if (mirror_rsp[e.slot].uncorrectable !== e.uncorrectable)
        fail($sformatf(
             "slot %0d instrument %0d uncorrectable %0b, expected %0b",
             e.slot,
             e.instrument,
             mirror_rsp[e.slot].uncorrectable,
             e.uncorrectable
             ));
      if (e.check_rows && mirror_rsp[e.slot].bid !== e.bid)
        fail($sformatf(
             "slot %0d instrument %0d bid row %h, expected %h",
             e.slot,
             e.instrument,
             mirror_rsp[e.slot].bid,
             e.bid
             ));
      if (e.check_rows && mirror_rsp[e.slot].ask !== e.ask)
        fail($sformatf(
             "slot %0d instrument %0d ask row %h, expected %h",
             e.slot,
             e.instrument,
             mirror_rsp[e.slot].ask,
             e.ask
             ));
    end
    if (mirror_expect.size() > 0 && mirror_expect[0].due < cycle) fail("mirror response lost");

    // Top of book
    while (tob_expect.size() > 0 && tob_expect[0].due == cycle) begin
      tob_expect_t e = tob_expect.pop_front();
      if (!tob_rsp_valid) fail("tob_rsp_valid missing");
      else if (tob_rsp !== e.word) fail($sformatf("tob %h, expected %h", tob_rsp, e.word));
    end

    // Stale requests
    if (stale_req_valid) begin
      int i = int'(stale_req.instrument);
      if (i >= N) fail("stale_req out of range");
      else if (stale_req.cause == RFT_STALE_ECC) stale_ecc_seen[i]++;
      else if (stale_req.cause == RFT_STALE_INTEGRITY) stale_integrity_seen[i]++;
      else fail("stale_req cause");
      if (random_stale_reaction && i < N) stale_delay[i] = 1 + $urandom_range(0, 6);
    end
    if (counts.ecc_corrected) count_corrected++;
    if (counts.ecc_uncorrected) count_uncorrected++;
    if (counts.integrity_fail) count_integrity++;

    // Retirement in order, and only after the frame ended
    if (retire_valid) begin
      journal_item_t item;
      while (journal.size() > 0 && journal[0].kind == RFT_JOURNAL_SHADOW) begin
        void'(journal.pop_front());
        void'(journal_serial.pop_front());
      end
      if (journal.size() == 0) begin
        fail("retire with an empty journal model");
      end else begin
        int id;
        bit to_pool;
        item = journal.pop_front();
        id   = journal_serial.pop_front();
        retired++;
        if (retire.channel !== item.entry.channel || retire.seq !== item.entry.msg.seq)
          fail($sformatf(
               "retire ch %0d seq %0d, expected ch %0d seq %0d",
               retire.channel,
               retire.seq,
               item.entry.channel,
               item.entry.msg.seq
               ));
        if (item.entry.source != RFT_SRC_DRAIN) begin
          longint at = ended_at[item.entry.line][item.entry.tag];
          if (at < 0 || at >= cycle)
            fail($sformatf(
                 "seq %0d line %0d tag %0d retired before its frame ended (%0d)",
                 item.entry.msg.seq,
                 item.entry.line,
                 item.entry.tag,
                 at
                 ));
        end
        // A converted entry retires as final while its replay still runs
        to_pool = item.kind == RFT_JOURNAL_BUFFERED || item.kind == RFT_JOURNAL_FAILED ||
            ((item.kind == RFT_JOURNAL_APPLIED || item.kind == RFT_JOURNAL_HELD) &&
             !(item.converted && scan_valid && item.entry.msg.instrument == scan_instrument) &&
             stale_seen[item.entry.msg.instrument[RFT_INST_W-1:0]]);
        if (pool_push_valid !== to_pool)
          fail($sformatf(
               "seq %0d pool_push_valid %0b, expected %0b (kind %s)",
               item.entry.msg.seq,
               pool_push_valid,
               to_pool,
               item.kind.name()
               ));
        else if (to_pool && pool_push !== item.entry) fail("pool_push payload");
        if (pool_push_valid) pool_pushes++;
        for (int line = 0; line < 2; line++) begin
          if (spec_serial[line] == id) spec_model[line] = 0;
        end
      end
    end else if (pool_push_valid) begin
      fail("pool_push without retire");
    end

    // The journal scan of a replay converts the instrument's buffered entries above S that
    // were classified on the replay's channel, in order
    if (scan_done) begin
      int i = int'(scan_instrument);
      scans_done++;
      foreach (journal[j]) begin
        rft_level_t saved;
        row_t row;
        if (journal[j].kind != RFT_JOURNAL_BUFFERED || int'(journal[j].entry.msg.instrument) != i ||
            journal[j].entry.channel != scan_channel ||
            !rft_seq_lt(scan_seq, journal[j].entry.msg.seq, 32))
          continue;
        row = book[i][journal[j].entry.msg.side];
        if (!model_operation(
                row,
                journal[j].entry.msg.op,
                journal[j].entry.msg.side,
                int'(journal[j].entry.msg.level),
                level_word(
                    int'(journal[j].entry.msg.price), int'(journal[j].entry.msg.quantity)
                ),
                saved
            )) begin
          fail("a converted entry failed in the model");
          break;
        end
        journal[j].row_before = book[i][journal[j].entry.msg.side];
        journal[j].kind = RFT_JOURNAL_APPLIED;
        journal[j].converted = 1;
        book[i][journal[j].entry.msg.side] = row;
        push_write(cycle, i, (journal[j].entry.msg.side == RFT_SIDE_BID) ? 2'b01 : 2'b10);
        conversions++;
      end
    end

    // Rollback: the walk that starts now, then its outputs
    if (counts.rollback) begin
      count_rollback++;
      rollback_lines.push_back(int'(dut.u_journal.walk_line));
      model_rollback(int'(dut.u_journal.walk_line), dut.u_journal.walk_tag);
    end
    rewind_count += int'(rewind_valid);
    touch_count += int'(touch_valid);
    if (rewind_valid) begin
      if (expect_rewind.size() == 0) fail("unexpected rewind");
      else begin
        rft_seq_event_t e = expect_rewind.pop_front();
        if (rewind !== e)
          fail($sformatf(
               "rewind ch %0d seq %0d, expected ch %0d seq %0d",
               rewind.channel,
               rewind.seq,
               e.channel,
               e.seq
               ));
      end
    end
    if (unfail_valid) begin
      if (expect_unfail.size() == 0) fail("unexpected undo of a failed entry");
      else if (int'(unfail_instrument) != expect_unfail.pop_front())
        fail("undone failed entry names the wrong instrument");
    end
    if (touch_valid) begin
      if (expect_touch.size() == 0) fail("unexpected touch");
      else if (touch !== expect_touch.pop_front()) fail("touch payload");
    end
    if (rollback_active) rollback_seen = 1;
    else if (rollback_seen) begin
      // Tags of rolled-back frames are cleared once the walk has finished
      rollback_seen = 0;
      for (int line = 0; line < 2; line++) begin
        while (spec_clear[line].size() > 0) begin
          if (spec_model[line] == spec_clear[line].pop_front()) spec_model[line] = 0;
        end
      end
      while (expect_redo.size() > 0 && expect_redo[0].source != RFT_SRC_DRAIN &&
             frame_bad[expect_redo[0].line][expect_redo[0].tag])
      void'(expect_redo.pop_front());
      if (expect_unfail.size() != 0) fail("undo of a failed entry missing");
      if (expect_rewind.size() != 0 || expect_touch.size() != 0 || expect_redo.size() != 0)
        fail($sformatf(
             "rollback ended with %0d rewinds, %0d touches, %0d redos missing",
             expect_rewind.size(),
             expect_touch.size(),
             expect_redo.size()
             ));
    end
    if (!rollback_active &&
        (spec_tags.tag_a !== spec_model[0] || spec_tags.tag_b !== spec_model[1]))
      fail($sformatf(
           "spec_tags %0d %0d, expected %0d %0d",
           spec_tags.tag_a,
           spec_tags.tag_b,
           spec_model[0],
           spec_model[1]
           ));
  endtask

  // The arbiter drops the queued messages of a frame that ended bad
  function automatic void drop_frame(int line, bit [7:0] tag);
    cls_item_t kept[$];
    foreach (cls_queue[j]) begin
      if (cls_queue[j].idle || cls_queue[j].entry.line != line || cls_queue[j].entry.tag != tag ||
          cls_queue[j].entry.source != RFT_SRC_LINE)
        kept.push_back(cls_queue[j]);
    end
    cls_queue = kept;
  endfunction

  task automatic drive();
    longint edge_p = cycle + 1;
    bit apply_taken;
    bit snap_taken;
    cls_valid = 1'b0;
    replay_valid = 1'b0;
    snap_write_valid = 1'b0;
    a_end_valid = 1'b0;
    b_end_valid = 1'b0;
    mirror_read = '0;
    tob_req_valid = 1'b0;

    // Stale reaction of the recovery unit
    for (int i = 0; i < N; i++) begin
      if (stale_delay[i] > 0) begin
        stale_delay[i]--;
        if (stale_delay[i] == 0) stale[i] = 1'b1;
      end
    end

    if (end_queue[0].size() > 0) begin
      a_end_valid = 1'b1;
      a_end = end_queue[0].pop_front();
      ended_at[0][a_end.tag] = a_end.good ? edge_p : -1;
      closed_at[0][a_end.tag] = edge_p;
      if (!a_end.good) begin
        frame_bad[0][a_end.tag] = 1;
        bad_tags[0].push_back(a_end.tag);
        drop_frame(0, a_end.tag);
      end
    end
    if (end_queue[1].size() > 0) begin
      b_end_valid = 1'b1;
      b_end = end_queue[1].pop_front();
      ended_at[1][b_end.tag] = b_end.good ? edge_p : -1;
      closed_at[1][b_end.tag] = edge_p;
      if (!b_end.good) begin
        frame_bad[1][b_end.tag] = 1;
        bad_tags[1].push_back(b_end.tag);
        drop_frame(1, b_end.tag);
      end
    end

    if (redo_cls_queue.size() > 0) begin
      cls_valid = 1'b1;
      cls = redo_cls_queue[0];
    end else if (cls_queue.size() > 0 && !rollback_active) begin
      if (cls_queue[0].idle) void'(cls_queue.pop_front());
      else begin
        cls_valid = 1'b1;
        cls = cls_queue[0].entry;
      end
    end
    if (replay_queue.size() > 0) begin
      replay_valid = 1'b1;
      replay = replay_queue[0];
    end
    if (snap_queue.size() > 0) begin
      snap_write_valid = 1'b1;
      snap_write = snap_queue[0];
    end
    #1;
    stale_seen = stale;
    if (auto_end && cls_valid && !cls_ready && end_queue[0].size() == 0 &&
        end_queue[1].size() == 0) begin
      end_frame(0);
      end_frame(1);
    end

    // Redo handshake, passed back on the classifier stream as the arbiter would. The
    // arbiter takes a redo entry whenever its cls register is free.
    if (redo_valid && (!cls_valid || cls_ready)) begin
      rft_cls_t r = redo;
      // Entries of any frame that ended bad may be dropped instead of redone
      while (expect_redo.size() > 0 && expect_redo[0] !== r && expect_redo[0].source != RFT_SRC_DRAIN
             && frame_bad[expect_redo[0].line][expect_redo[0].tag])
      void'(expect_redo.pop_front());
      if (expect_redo.size() == 0) fail("unexpected redo");
      else if (r !== expect_redo.pop_front()) fail($sformatf("redo seq %0d payload", r.msg.seq));
      if (redo_promote) r.cls = RFT_CLS_APPLY;
      redo_count++;
      redo_cls_queue.push_back(r);
    end

    // Transfers at the coming edge, in the pipeline's priority order
    if (cls_valid && cls_ready) begin
      journal_item_t item;
      item.entry = cls;
      item.row_before = book[cls.msg.instrument[RFT_INST_W-1:0]][cls.msg.side];
      item.converted = 0;
      if (cls.cls == RFT_CLS_APPLY) item.kind = model_update(cls.msg, 0, edge_p);
      else item.kind = RFT_JOURNAL_SHADOW;
      journal.push_back(item);
      applied_count += int'(item.kind == RFT_JOURNAL_APPLIED);
      journal_serial.push_back(serial);
      // A redo is classified again, so it gives its line the tag of a frame that has not
      // ended, and the tag of an ended frame stays with the frame's moved entry. An end at
      // the same edge as the transfer comes after it.
      if (cls.cls == RFT_CLS_APPLY && cls.source != RFT_SRC_DRAIN) begin
        bit redo_open;
        redo_open = cls.source == RFT_SRC_REDO && !frame_closed(cls.line, cls.tag, edge_p);
        if (cls.source == RFT_SRC_LINE || redo_open || spec_model[cls.line] == cls.tag) begin
          spec_model[cls.line]  = cls.tag;
          spec_serial[cls.line] = serial;
        end
      end
      serial++;
      if (redo_cls_queue.size() > 0) void'(redo_cls_queue.pop_front());
      else void'(cls_queue.pop_front());
    end
    if (replay_valid && replay_ready) begin
      replay_held = 1;
      replay_held_cls = replay;
      void'(replay_queue.pop_front());
    end
    if (snap_write_valid && snap_write_ready) begin
      snap_held = 1;
      snap_held_write = snap_write;
      void'(snap_queue.pop_front());
    end
    apply_taken = cls_valid && cls_ready && cls.cls == RFT_CLS_APPLY;
    snap_taken = snap_held && !apply_taken && !rollback_active;
    if (snap_taken) begin
      int i = int'(snap_held_write.instrument);
      book[i][BID] = snap_held_write.bid;
      book[i][ASK] = snap_held_write.ask;
      kept[i] = 1;
      kept_seq[i] = snap_held_write.seq;
      push_write(edge_p, i, 2'b11);
      snap_held = 0;
    end
    if (replay_held && !apply_taken && !snap_taken && !rollback_active) begin
      void'(model_update(replay_held_cls.msg, 1, edge_p));
      replay_held = 0;
    end

    // Mirror reads
    advance_visible(edge_p);
    for (int k = 0; k < SLOTS; k++) begin
      int i = -1;
      if (rollback_active) i = -1;
      else if (manual_read[k]) i = manual_instrument[k];
      else if (random_mirrors && $urandom_range(0, 99) < mirror_percent)
        i = $urandom_range(0, N - 1);
      if (i >= 0) begin
        mirror_expect_t e;
        int worst;
        mirror_read[k] = 1'b1;
        mirror_instrument[k] = RFT_INST_W'(i);
        worst = (error_bits[k+1][i][0] > error_bits[k+1][i][1]) ? error_bits[k+1][i][0] :
            error_bits[k+1][i][1];
        e.due = edge_p + 1;
        e.slot = k;
        e.instrument = i;
        e.bid = visible[i][BID];
        e.ask = visible[i][ASK];
        e.uncorrectable = worst >= 2 && !stale[i];
        e.check_rows = worst < 2;
        mirror_expect.push_back(e);
      end
    end
    manual_read = '0;

    if (manual_tob && !rollback_active) begin
      tob_expect_t e;
      tob_req_valid = 1'b1;
      tob_req_instrument = RFT_INST_W'(tob_instrument);
      tob_req_side = 1'(tob_side);
      e.due = edge_p + 1;
      e.word = (tob_error_bits[tob_instrument][tob_side] >= 2) ? '0 :
          visible[tob_instrument][tob_side][0];
      tob_expect.push_back(e);
      // A corrected word is rewritten before the next read
      if (!stale[tob_instrument] && tob_error_bits[tob_instrument][tob_side] == 1) begin
        tob_corrected_expected++;
        tob_error_bits[tob_instrument][tob_side] = 0;
      end
      if (!stale[tob_instrument] && tob_error_bits[tob_instrument][tob_side] >= 2)
        tob_uncorrected_expected++;
      manual_tob = 0;
    end
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  // Conversions that the book takes, in order
  always @(posedge clk) begin
    if (rst_n && dut.convert_valid && dut.convert_ready) begin
      converted_seqs.push_back(int'(dut.convert.seq));
    end
  end

  always @(negedge clk) begin
    if (rst_n) begin
      monitor();
      drive();
    end
  end

  // ---------------------------------------------------------------------
  // Helpers for the tests

  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic wait_idle();
    int guard = 0;
    while ((cls_queue.size() > 0 || replay_queue.size() > 0 || snap_queue.size() > 0 ||
            snap_held || replay_held ||
            end_queue[0].size() > 0 || end_queue[1].size() > 0 || rollback_active ||
            redo_cls_queue.size() > 0) && guard < 5000) begin
      @(negedge clk);
      guard++;
    end
    if (guard >= 5000) fail("stimulus stuck");
    wait_cycles(8);
  endtask

  function automatic rft_cls_t make_cls(rft_op_e op, int instrument, int side, int level, int price,
                                        int quantity, rft_cls_e kind = RFT_CLS_APPLY, int line = 0,
                                        rft_src_e source = RFT_SRC_LINE);
    static int next_seq = 1000;
    rft_cls_t  c;
    c = '0;
    c.msg.op = op;
    c.msg.side = 1'(side);
    c.msg.level = RFT_LEVEL_W'(level);
    c.msg.instrument = RFT_INST_ID_W'(instrument);
    c.msg.seq = 32'(next_seq);
    c.msg.price = 32'(price);
    c.msg.quantity = 32'(quantity);
    c.msg.end_of_event = 1'b1;
    c.channel = RFT_CHANNEL_W'(instrument % 4);
    c.line = 1'(line);
    c.tag = open_tag[line];
    c.source = source;
    c.cls = kind;
    next_seq++;
    return c;
  endfunction

  task automatic send(rft_cls_t c);
    cls_item_t item;
    item.idle  = 0;
    item.entry = c;
    cls_queue.push_back(item);
  endtask

  task automatic gap(int n);
    cls_item_t item;
    item.idle  = 1;
    item.entry = '0;
    repeat (n) cls_queue.push_back(item);
  endtask

  task automatic apply(rft_op_e op, int instrument, int side, int level, int price, int quantity);
    send(make_cls(op, instrument, side, level, price, quantity));
  endtask

  task automatic end_frame(int line, bit good = 1);
    rft_frame_end_t e;
    e = '0;
    e.channel = '0;
    e.tag = open_tag[line];
    e.good = good;
    e.cause = good ? RFT_END_GOOD : RFT_END_MAC_BAD;
    end_queue[line].push_back(e);
    open_tag[line] = (open_tag[line] == 8'd255) ? 8'd1 : open_tag[line] + 8'd1;
    ended_at[line][open_tag[line]] = -1;
    closed_at[line][open_tag[line]] = -1;
    frame_bad[line][open_tag[line]] = 0;
  endtask

  task automatic snapshot(int instrument, row_t bid, row_t ask, int seq = 0);
    snap_write_t s;
    s = '0;
    s.instrument = RFT_INST_W'(instrument);
    s.seq = 32'(seq);
    s.bid = bid;
    s.ask = ask;
    snap_queue.push_back(s);
  endtask

  // A full ordered side starting at base, best first
  function automatic row_t ladder(int side, int base, int count, int step = 2);
    row_t row = '0;
    for (int j = 0; j < count && j < L; j++) begin
      row[j] = level_word(side == BID ? base - step * j : base + step * j, 10 + j);
    end
    return row;
  endfunction

  // Instruments with an applied or failed entry in the journal
  task automatic check_journal_applied();
    logic [N-1:0] expected = '0;
    foreach (journal[j]) begin
      if (journal[j].kind inside {RFT_JOURNAL_APPLIED, RFT_JOURNAL_FAILED, RFT_JOURNAL_HELD})
        expected[journal[j].entry.msg.instrument[RFT_INST_W-1:0]] = 1'b1;
    end
    if (journal_applied !== expected)
      fail($sformatf("journal_applied %h, expected %h", journal_applied, expected));
  endtask

  task automatic check_all_mirrors();
    wait_idle();
    check_journal_applied();
    for (int i = 0; i < N; i++) begin
      for (int k = 0; k < SLOTS; k++) begin
        manual_read[k] = 1;
        manual_instrument[k] = i;
      end
      @(negedge clk);
    end
    wait_cycles(4);
  endtask

  task automatic check_master();
    // The master itself, decoded through a peek of the RAM
    for (int i = 0; i < N; i++) begin
      for (int s = 0; s < 2; s++) begin
        logic [L*RFT_CODE_W-1:0] code;
        if (error_bits[0][i][s] != 0) continue;
        code = (s == BID) ? dut.g_copy[0].u_copy.u_bid.peek(RFT_INST_W'(i)) :
            dut.g_copy[0].u_copy.u_ask.peek(RFT_INST_W'(i));
        for (int j = 0; j < L; j++) begin
          if (code[j*RFT_CODE_W+:RFT_WORD_W] !== book[i][s][j])
            fail($sformatf(
                 "master %0d side %0d level %0d %h, expected %h",
                 i,
                 s,
                 j,
                 code[j*RFT_CODE_W+:RFT_WORD_W],
                 book[i][s][j]
                 ));
        end
      end
    end
  endtask

  task automatic flip(int copy, int instrument, int side, int word_index, int bit_index);
    int position = word_index * RFT_CODE_W + bit_index;
    case (copy)
      0:
      if (side == BID) dut.g_copy[0].u_copy.u_bid.flip(RFT_INST_W'(instrument), position);
      else dut.g_copy[0].u_copy.u_ask.flip(RFT_INST_W'(instrument), position);
      1:
      if (side == BID) dut.g_copy[1].u_copy.u_bid.flip(RFT_INST_W'(instrument), position);
      else dut.g_copy[1].u_copy.u_ask.flip(RFT_INST_W'(instrument), position);
      2:
      if (side == BID) dut.g_copy[2].u_copy.u_bid.flip(RFT_INST_W'(instrument), position);
      else dut.g_copy[2].u_copy.u_ask.flip(RFT_INST_W'(instrument), position);
      default:
      if (side == BID) dut.g_copy[3].u_copy.u_bid.flip(RFT_INST_W'(instrument), position);
      else dut.g_copy[3].u_copy.u_ask.flip(RFT_INST_W'(instrument), position);
    endcase
    error_bits[copy][instrument][side]++;
  endtask

  task automatic flip_tob(int instrument, int side, int bit_index);
    if (side == BID) dut.u_tob.u_bid.flip(RFT_INST_W'(instrument), bit_index);
    else dut.u_tob.u_ask.flip(RFT_INST_W'(instrument), bit_index);
    tob_error_bits[instrument][side]++;
  endtask

  // The top-of-book copy holds the master's level 0 code word
  task automatic check_tob();
    for (int i = 0; i < N; i++) begin
      for (int s = 0; s < 2; s++) begin
        logic [L*RFT_CODE_W-1:0] master;
        rft_code_t top;
        if (error_bits[0][i][s] != 0 || tob_error_bits[i][s] != 0) continue;
        master = (s == BID) ? dut.g_copy[0].u_copy.u_bid.peek(RFT_INST_W'(i)) :
            dut.g_copy[0].u_copy.u_ask.peek(RFT_INST_W'(i));
        top = (s == BID) ? dut.u_tob.u_bid.peek(RFT_INST_W'(i)) :
            dut.u_tob.u_ask.peek(RFT_INST_W'(i));
        if (top !== master[RFT_CODE_W-1:0] || top[RFT_WORD_W-1:0] !== book[i][s][0])
          fail($sformatf(
               "top of book %0d side %0d %h, master level 0 %h, model %h",
               i,
               s,
               top,
               master[RFT_CODE_W-1:0],
               book[i][s][0]
               ));
      end
    end
  endtask

  task automatic read_tob(int instrument, int side);
    tob_instrument = instrument;
    tob_side = side;
    manual_tob = 1;
    wait_cycles(4);
  endtask

  task automatic clear_tallies();
    foreach (stale_ecc_seen[i]) begin
      stale_ecc_seen[i] = 0;
      stale_integrity_seen[i] = 0;
    end
    count_corrected   = 0;
    count_uncorrected = 0;
    count_integrity   = 0;
    tob_corrected_expected = 0;
    tob_uncorrected_expected = 0;
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    cls_valid = 1'b0;
    replay_valid = 1'b0;
    snap_write_valid = 1'b0;
    a_end_valid = 1'b0;
    b_end_valid = 1'b0;
    mirror_read = '0;
    tob_req_valid = 1'b0;
    cls_queue.delete();
    replay_queue.delete();
    snap_queue.delete();
    snap_held = 0;
    replay_held = 0;
    end_queue[0].delete();
    end_queue[1].delete();
    mirror_expect.delete();
    tob_expect.delete();
    pending.delete();
    journal.delete();
    journal_serial.delete();
    expect_rewind.delete();
    expect_touch.delete();
    expect_unfail.delete();
    expect_redo.delete();
    redo_cls_queue.delete();
    redo_promote = 0;
    rollback_seen = 0;
    count_rollback = 0;
    rollback_lines.delete();
    redo_count = 0;
    rewind_count = 0;
    touch_count = 0;
    applied_count = 0;
    mirror_checks = 0;
    stale = '0;
    random_mirrors = 0;
    random_stale_reaction = 0;
    auto_end = 1;
    for (int line = 0; line < 2; line++) begin
      bad_tags[line].delete();
      spec_clear[line].delete();
      open_tag[line] = 8'd1;
      spec_model[line] = 0;
      spec_serial[line] = -1;
      for (int t = 0; t < 256; t++) begin
        ended_at[line][t]  = -1;
        closed_at[line][t] = -1;
        frame_bad[line][t] = 0;
      end
    end
    for (int i = 0; i < N; i++) begin
      stale_delay[i] = 0;
      kept[i] = 0;
      for (int c = 0; c < COPIES; c++) begin
        error_bits[c][i][0] = 0;
        error_bits[c][i][1] = 0;
      end
      tob_error_bits[i][0] = 0;
      tob_error_bits[i][1] = 0;
    end
    clear_tallies();
    scans_done = 0;
    conversions = 0;
    converted_seqs.delete();
    retired = 0;
    pool_pushes = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    // Every row starts from an empty snapshot, because RAM contents are not reset
    for (int i = 0; i < N; i++) snapshot(i, '0, '0);
    wait_idle();
    for (int i = 0; i < N; i++) begin
      visible[i][0] = book[i][0];
      visible[i][1] = book[i][1];
    end
  endtask

  task automatic finish_test();
    check_all_mirrors();
    check_master();
    check_tob();
    for (int line = 0; line < 2; line++) end_frame(line);
    wait_idle();
    wait_cycles(JOURNAL + 8);
    for (int j = 0; j < journal.size(); j++) begin
      if (journal[j].kind != RFT_JOURNAL_SHADOW) begin
        fail($sformatf("%0d entries never retired", journal.size()));
        break;
      end
    end
    if (dut.u_journal.u_walk.used != 0) fail("journal not empty at the end");
    if (journal_applied != '0) fail("journal_applied set with an empty journal");
    if (mirror_expect.size() != 0) fail("mirror responses outstanding");
  endtask

  int passed = 0;
  int failed = 0;

  task automatic begin_test(string name);
    test_name = name;
    errors = 0;
    first_error = "";
    reset_dut();
  endtask

  task automatic end_test();
    finish_test();
    if (errors == 0) begin
      $display("PASS %s", test_name);
      $display("  %0d cycles, %0d applied, %0d retired, %0d pool pushes, %0d mirror reads checked",
               cycle, applied_count, retired, pool_pushes, mirror_checks);
      $display("  %0d rollbacks, %0d rewinds, %0d touches, %0d redos, %0d integrity failures",
               count_rollback, rewind_count, touch_count, redo_count, count_integrity);
      passed++;
    end else begin
      $display("FAIL %s: %s", test_name, first_error);
      failed++;
    end
  endtask

  // ---------------------------------------------------------------------
  // Tests

  // Add, change and delete at every level of full, partial and empty sides
  task automatic expect_applied(string what);
    if (journal.size() == 0 || journal[journal.size()-1].kind != RFT_JOURNAL_APPLIED)
      fail($sformatf("%s was not applied by the model", what));
  endtask

  task automatic read_back(int instrument);
    for (int k = 0; k < SLOTS; k++) begin
      manual_read[k] = 1;
      manual_instrument[k] = instrument;
    end
    wait_cycles(4);
  endtask

  task automatic test_ops_every_level();
    begin_test("ops_every_level");
    for (int s = 0; s < 2; s++) begin
      int sign = (s == BID) ? -1 : 1;
      int i = s;
      row_t full_bid = ladder(BID, 100, L, 4);
      row_t full_ask = ladder(ASK, 100, L, 4);
      // Full side: an add at every level loses the last level
      for (int k = 0; k < L; k++) begin
        snapshot(i, full_bid, full_ask);
        wait_idle();
        apply(RFT_OP_ADD, i, s, k, 100 + sign * (4 * k - 2), 50 + k);
        wait_idle();
        expect_applied($sformatf("add at %0d on a full side", k));
        read_back(i);
      end
      // Full side: change and delete at every level
      for (int k = 0; k < L; k++) begin
        snapshot(i, full_bid, full_ask);
        wait_idle();
        apply(RFT_OP_CHANGE, i, s, k, 100 + sign * (4 * k + 1), 60 + k);
        wait_idle();
        expect_applied($sformatf("change at %0d", k));
        apply(RFT_OP_DELETE, i, s, k, 0, 0);
        wait_idle();
        expect_applied($sformatf("delete at %0d", k));
        read_back(i);
      end
      // Empty side: adds at the end up to full, then deletes at the front down to empty
      snapshot(i, '0, '0);
      wait_idle();
      for (int j = 0; j < L; j++) begin
        apply(RFT_OP_ADD, i, s, j, -20 + sign * 5 * j, 3 + j);
        wait_idle();
        expect_applied($sformatf("add at the end %0d", j));
      end
      read_back(i);
      for (int j = 0; j < L; j++) apply(RFT_OP_DELETE, i, s, 0, 0, 0);
      wait_idle();
      expect_applied("delete of the last level");
      if (filled(book[i][s]) != 0) fail("model side not empty");
      read_back(i);
      // Partial side, then the top of book
      for (int j = 0; j < 4; j++) apply(RFT_OP_ADD, i, s, 0, 7 - sign * 2 * j, 3);
      apply(RFT_OP_CHANGE, i, s, 2, int'($signed(book[i][s][2].price)), 4);
      apply(RFT_OP_DELETE, i, s, 1, 0, 0);
      wait_idle();
      apply(RFT_OP_ADD, i, s, 3, int'($signed(book[i][s][2].price)) + sign * 30, 6);
      wait_idle();
      expect_applied("add after the last level");
      tob_instrument = i;
      tob_side = s;
      manual_tob = 1;
      wait_cycles(4);
    end
    end_test();
  endtask

  // Every way that the integrity check can fail
  task automatic test_integrity();
    begin_test("integrity");
    snapshot(2, ladder(BID, 100, 4), ladder(ASK, 110, 4));
    wait_idle();
    clear_tallies();
    for (int s = 0; s < 2; s++) begin
      int sign = (s == BID) ? -1 : 1;
      apply(RFT_OP_ADD, 2, s, 5, 100, 1);  // k > n
      apply(RFT_OP_CHANGE, 2, s, 4, 100, 1);  // k = n
      apply(RFT_OP_DELETE, 2, s, 4, 0, 0);  // k = n
      apply(RFT_OP_ADD, 2, s, 1, 100 + sign * 3, 0);  // quantity zero
      apply(RFT_OP_CHANGE, 2, s, 1, 100 + sign * 2, 0);
      apply(RFT_OP_ADD, 2, s, 1, 100 + sign * 2 + (s == BID ? 0 : 110 - 100), 1);  // equal price
      apply(RFT_OP_ADD, 2, s, 0, (s == BID ? 100 : 110), 1);  // equal to level 0
      apply(RFT_OP_ADD, 2, s, 2, (s == BID ? 101 : 109), 1);  // ahead of previous
      apply(RFT_OP_CHANGE, 2, s, 1, (s == BID ? 95 : 115), 1);  // behind next
      apply(RFT_OP_CHANGE, 2, s, 3, (s == BID ? 97 : 113), 1);  // ahead of previous
      apply(RFT_OP_DELETE, 3, s, 0, 0, 0);  // empty side
      apply(RFT_OP_CHANGE, 3, s, 0, 5, 5);
      apply(RFT_OP_ADD, 3, s, 1, 5, 5);
    end
    wait_idle();
    wait_cycles(20);
    if (count_integrity != 26)
      fail($sformatf("integrity_fail counted %0d, expected 26", count_integrity));
    if (stale_integrity_seen[2] == 0 || stale_integrity_seen[3] == 0)
      fail("stale_req for integrity missing");
    foreach (journal[j])
      if (journal[j].kind != RFT_JOURNAL_FAILED) fail("model accepted a failing operation");
    end_test();
  endtask

  // Operations on one row at distances 1 to 4, both sides and mixed sources
  task automatic test_back_to_back();
    begin_test("back_to_back");
    for (int distance = 1; distance <= 4; distance++) begin
      int i = distance % N;
      for (int n = 0; n < 12; n++) begin
        apply(RFT_OP_ADD, i, BID, 0, 100 + n * 3 + distance, 1 + n);
        if (distance > 1) gap(distance - 1);
      end
      wait_idle();
      for (int n = 0; n < 6; n++) begin
        apply(RFT_OP_CHANGE, i, BID, n % 3, int'($signed(book[i][BID][n%3].price)), 20 + n);
        if (distance > 1) gap(distance - 1);
      end
      wait_idle();
      // Adds and deletes chained on values written one cycle before
      apply(RFT_OP_ADD, i, ASK, 0, 400, 1);
      for (int n = 0; n < 8; n++) begin
        apply(RFT_OP_ADD, i, ASK, 0, 300 - n, 2);
        apply(RFT_OP_DELETE, i, ASK, 1, 0, 0);
        if (distance > 1) gap(distance - 1);
      end
      // Mix with a snapshot and a replay on the same row
      snapshot(i, ladder(BID, 50, 3), ladder(ASK, 60, 3));
      replay_queue.push_back(make_cls(RFT_OP_ADD, i, BID, 0, 52, 9));
      apply(RFT_OP_DELETE, i, ASK, 0, 0, 0);
      apply(RFT_OP_DELETE, i, ASK, 0, 0, 0);
      wait_idle();
    end
    // Two rows interleaved at distance 1
    for (int n = 0; n < 20; n++) begin
      apply(RFT_OP_ADD, 5 + (n % 2), (n / 2) % 2, 0, ((n / 2) % 2) ? 1000 - n : 1000 + n, 1);
    end
    end_test();
  endtask

  // Snapshot writes racing applies, replays and mirror reads
  task automatic test_snapshots();
    begin_test("snapshots");
    random_mirrors = 1;
    for (int n = 0; n < 40; n++) begin
      int i = $urandom_range(0, N - 1);
      int count_bid = $urandom_range(0, L);
      int count_ask = $urandom_range(0, L);
      snapshot(i, ladder(BID, 500 - n, count_bid, 1 + n % 3), ladder(ASK, 600 + n, count_ask, 2));
      if (n % 3 == 0) apply(RFT_OP_ADD, i, ASK, 0, 10, 1);
      if (n % 5 == 0) replay_queue.push_back(make_cls(RFT_OP_DELETE, i, BID, 0, 0, 0));
      if (n % 7 == 0) wait_idle();
    end
    wait_idle();
    random_mirrors = 0;
    end_test();
  endtask

  // Single and double bit errors in the master and in the mirrors
  task automatic test_ecc();
    begin_test("ecc");
    for (int i = 0; i < N; i++) snapshot(i, ladder(BID, 100, 5), ladder(ASK, 120, 5));
    wait_idle();
    clear_tallies();

    // Master single error on the written side: corrected and rewritten
    flip(0, 1, BID, 3, 17);
    apply(RFT_OP_CHANGE, 1, BID, 0, 101, 3);
    wait_idle();
    if (count_corrected != 1) fail($sformatf("corrected %0d, expected 1", count_corrected));
    check_master();

    // Master single error on the other side: corrected by a scrub
    flip(0, 2, ASK, 0, 70);
    apply(RFT_OP_CHANGE, 2, BID, 0, 101, 3);
    wait_idle();
    error_bits[0][2][ASK] = 0;
    if (count_corrected != 2) fail($sformatf("corrected %0d, expected 2", count_corrected));
    check_master();

    // Master double error: no effect, stale request, buffered
    flip(0, 3, BID, 2, 5);
    flip(0, 3, BID, 2, 6);
    apply(RFT_OP_CHANGE, 3, BID, 0, 101, 3);
    wait_idle();
    if (count_uncorrected != 1) fail($sformatf("uncorrected %0d, expected 1", count_uncorrected));
    if (stale_ecc_seen[3] == 0) fail("stale_req for a double error missing");
    if (journal[journal.size()-1].kind != RFT_JOURNAL_BUFFERED) fail("model kind");
    stale[3] = 1'b1;
    // Errors of a stale instrument are ignored, and the snapshot rewrites the rows
    clear_tallies();
    apply(RFT_OP_CHANGE, 3, BID, 0, 101, 3);
    manual_read[0] = 1;
    manual_instrument[0] = 3;
    wait_idle();
    if (count_uncorrected != 0 || stale_ecc_seen[3] != 0) fail("error on a stale instrument");
    snapshot(3, ladder(BID, 90, 2), ladder(ASK, 95, 2));
    wait_idle();
    stale[3] = 1'b0;

    // Mirror single error: corrected response, counted, scrubbed from the master
    clear_tallies();
    flip(2, 4, ASK, L - 1, 63);
    manual_read[1] = 1;
    manual_instrument[1] = 4;
    wait_idle();
    if (count_corrected != 1) fail($sformatf("mirror corrected %0d, expected 1", count_corrected));
    error_bits[2][4][ASK] = 0;
    manual_read[1] = 1;
    manual_instrument[1] = 4;
    wait_idle();
    if (count_corrected != 1) fail("mirror row was not scrubbed");

    // Mirror double error: uncorrectable response and stale request
    clear_tallies();
    flip(3, 5, BID, 0, 0);
    flip(3, 5, BID, 0, 71);
    manual_read[2] = 1;
    manual_instrument[2] = 5;
    wait_idle();
    if (count_uncorrected != 1) fail($sformatf("mirror uncorrected %0d", count_uncorrected));
    if (stale_ecc_seen[5] == 0) fail("mirror stale_req missing");

    // Several mirror double errors in one cycle all reach stale_req
    clear_tallies();
    for (int k = 0; k < SLOTS; k++) begin
      flip(k + 1, 6 - k + 1, ASK, 1, 1);
      flip(k + 1, 6 - k + 1, ASK, 1, 2);
      manual_read[k] = 1;
      manual_instrument[k] = 6 - k + 1;
    end
    wait_idle();
    for (int k = 0; k < SLOTS; k++) begin
      if (stale_ecc_seen[6-k+1] == 0)
        fail($sformatf("stale_req of instrument %0d lost", 6 - k + 1));
    end
    if (count_uncorrected != SLOTS) fail($sformatf("uncorrected %0d", count_uncorrected));
    // Repair by snapshot before the final checks
    for (int i = 4; i < N; i++) snapshot(i, ladder(BID, 70, 1), ladder(ASK, 80, 1));
    wait_idle();
    end_test();
  endtask

  // A scrub requested by a mirror read that meets a double error in the master row
  task automatic test_scrub_double();
    begin_test("scrub_double");
    for (int i = 0; i < N; i++) snapshot(i, ladder(BID, 100, 5), ladder(ASK, 120, 5));
    wait_idle();
    clear_tallies();

    flip(2, 4, ASK, L - 1, 63);
    flip(0, 4, ASK, 1, 3);
    flip(0, 4, ASK, 1, 4);
    manual_read[1] = 1;
    manual_instrument[1] = 4;
    wait_idle();
    wait_cycles(40);
    if (count_corrected != 1) fail($sformatf("mirror corrected %0d, expected 1", count_corrected));
    if (count_uncorrected != 1)
      fail($sformatf("scrub uncorrected %0d, expected 1", count_uncorrected));
    if (stale_ecc_seen[4] == 0) fail("stale_req for a double error found by a scrub missing");

    // Repair by snapshot
    stale[4] = 1'b1;
    snapshot(4, ladder(BID, 90, 2), ladder(ASK, 95, 2));
    wait_idle();
    stale[4] = 1'b0;
    end_test();
  endtask

  // Outcomes of the top-of-book write-back
  int tob_writebacks = 0;
  int tob_blocked = 0;
  int tob_overtaken = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.u_tob.fix_write != '0) tob_writebacks++;
      if (dut.u_tob.fix_blocked != '0) tob_blocked++;
      if (dut.u_tob.checked && dut.u_tob.corrected && !dut.u_tob.fix_found) tob_overtaken++;
    end
  end

  task automatic check_tob_counts(string what);
    if (count_corrected != tob_corrected_expected)
      fail($sformatf("%s: corrected %0d, expected %0d", what, count_corrected,
                     tob_corrected_expected));
    if (count_uncorrected != tob_uncorrected_expected)
      fail($sformatf("%s: uncorrected %0d, expected %0d", what, count_uncorrected,
                     tob_uncorrected_expected));
  endtask

  // Single and double bit errors in the top-of-book copy, and its write-back among row writes
  task automatic test_tob_ecc();
    begin_test("tob_ecc");
    for (int i = 0; i < N; i++) snapshot(i, ladder(BID, 100, 5), ladder(ASK, 120, 5));
    wait_idle();
    clear_tallies();

    // Single error: corrected read, counted, rewritten
    flip_tob(1, BID, 17);
    read_tob(1, BID);
    wait_idle();
    check_tob_counts("single error");
    if (tob_corrected_expected != 1) fail("single error not seen by the model");
    if (stale_ecc_seen[1] != 0) fail("stale_req for a single error");
    check_tob();
    read_tob(1, BID);
    wait_idle();
    if (count_corrected != 1) fail("tob word was not rewritten");

    // A second upset elsewhere in the rewritten word is corrected again
    flip_tob(1, BID, 70);
    read_tob(1, BID);
    wait_idle();
    check_tob_counts("second single error");
    check_tob();

    // Double error: reads zero, counted, stale request
    clear_tallies();
    flip_tob(2, ASK, 3);
    flip_tob(2, ASK, 40);
    read_tob(2, ASK);
    wait_idle();
    check_tob_counts("double error");
    if (tob_uncorrected_expected != 1) fail("double error not seen by the model");
    if (stale_ecc_seen[2] == 0) fail("stale_req for a tob double error missing");

    // Errors of a stale instrument are ignored, and a snapshot rewrites the word
    stale[2] = 1'b1;
    flip_tob(3, BID, 9);
    stale[3] = 1'b1;
    clear_tallies();
    read_tob(2, ASK);
    read_tob(3, BID);
    wait_idle();
    if (count_uncorrected != 0 || count_corrected != 0 || stale_ecc_seen[2] != 0)
      fail("tob error on a stale instrument");
    snapshot(2, ladder(BID, 90, 2), ladder(ASK, 95, 2));
    snapshot(3, ladder(BID, 100, 5), ladder(ASK, 120, 5));
    wait_idle();
    stale[2] = 1'b0;
    stale[3] = 1'b0;
    check_tob();
    read_tob(2, ASK);
    read_tob(3, BID);
    wait_idle();
    if (count_uncorrected != 0 || count_corrected != 0) fail("snapshot left a tob error");

    // A corrected read of instrument 4 meets a row write of the same word or of another
    // instrument on the same side, from before the read to after the write-back. The row
    // write must never be overwritten, and the word must end rewritten either way.
    tob_writebacks = 0;
    tob_blocked = 0;
    tob_overtaken = 0;
    for (int other = 0; other < 2; other++) begin
      for (int lead = 0; lead < 7; lead++) begin
        string what = $sformatf("%s write %0d cycles ahead", other ? "other" : "same", lead);
        clear_tallies();
        flip_tob(4, BID, 5 * lead + other);
        apply(RFT_OP_CHANGE, other ? 5 : 4, BID, 0, 101 + lead, 20 + lead + 8 * other);
        wait_cycles(lead);
        tob_instrument = 4;
        tob_side = BID;
        manual_tob = 1;
        end_frame(0);
        wait_idle();
        check_tob_counts(what);
        check_tob();
        read_tob(4, BID);
        wait_idle();
        if (count_corrected != tob_corrected_expected) fail($sformatf("%s: not rewritten", what));
      end
    end
    $display("  %0d write-backs, %0d blocked, %0d overtaken by a row write", tob_writebacks,
             tob_blocked, tob_overtaken);
    if (tob_writebacks == 0 || tob_blocked == 0 || tob_overtaken == 0)
      fail($sformatf(
           "%0d write-backs, %0d blocked, %0d overtaken by a row write",
           tob_writebacks,
           tob_blocked,
           tob_overtaken
           ));
    end_test();
  endtask

  // Retirement in order after frame ends, drained entries, journal full
  task automatic test_journal();
    begin_test("journal");
    // Entries of line A wait for the frame end
    for (int n = 0; n < 6; n++) apply(RFT_OP_ADD, 0, BID, 0, 100 + n, 1);
    wait_idle();
    wait_cycles(10);
    if (retired != 0) fail("retired before the frame ended");
    end_frame(0);
    wait_idle();
    if (journal.size() != 0) fail("entries left after the frame ended");

    // Interleaved lines, shadows and drained entries
    for (int n = 0; n < 12; n++) begin
      send(make_cls(RFT_OP_ADD, 1, BID, 0, 200 + n, 1, RFT_CLS_APPLY, n % 2));
      send(make_cls(RFT_OP_ADD, 1, BID, 0, 0, 1, RFT_CLS_SHADOW, (n + 1) % 2));
    end
    send(make_cls(RFT_OP_ADD, 1, ASK, 0, 500, 1, RFT_CLS_APPLY, 0, RFT_SRC_DRAIN));
    wait_idle();
    end_frame(1);
    wait_cycles(12);
    end_frame(0);
    wait_idle();

    // Fill the journal; the classifier stalls until the frame ends
    auto_end = 0;
    for (int n = 0; n < JOURNAL + 6; n++) apply(RFT_OP_CHANGE, 2, ASK, 0, 7, 1);
    wait_cycles(JOURNAL + 12);
    if (cls_ready) fail("cls_ready with a full journal");
    end_frame(0);
    wait_cycles(4);
    end_frame(0);
    wait_idle();
    auto_end = 1;

    // Entries of a drained message retire at once
    for (int n = 0; n < 4; n++)
      send(make_cls(RFT_OP_ADD, 3, ASK, 0, 40 - n, 1, RFT_CLS_APPLY, 1, RFT_SRC_DRAIN));
    wait_idle();
    if (journal.size() != 0) fail("drained entries did not retire");

    // Buffered entries and applied entries of a stale instrument go to the pool
    stale[4] = 1'b1;
    apply(RFT_OP_ADD, 4, BID, 0, 9, 9);
    wait_idle();
    stale[4] = 1'b0;
    apply(RFT_OP_ADD, 5, BID, 0, 9, 9);
    apply(RFT_OP_ADD, 4, BID, 0, 9, 9);
    wait_idle();
    stale[5] = 1'b1;
    if (!journal_applied[5] || !journal_applied[4]) fail("journal_applied not set");
    check_journal_applied();
    end_frame(0);
    wait_idle();
    if (journal_applied[5]) fail("journal_applied still set");
    stale[5] = 1'b0;

    // A bad frame end retires like a good one until the rollback exists
    apply(RFT_OP_ADD, 6, ASK, 0, 9, 9);
    wait_idle();
    end_frame(0, 0);
    wait_idle();
    end_test();
  endtask

  // Bad frames: undo, rewind, touch and redo of the other frames' entries
  task automatic test_rollback();
    int redos_before;
    begin_test("rollback");
    for (int i = 0; i < N; i++) snapshot(i, ladder(BID, 100, 6), ladder(ASK, 120, 6));
    wait_idle();
    redo_promote = 1;

    // Line A applies, line B's copies arrive as shadows and take over after the rollback
    for (int n = 0; n < 6; n++) begin
      send(make_cls(RFT_OP_ADD, n % 3, BID, 0, 101 + n, 5, RFT_CLS_APPLY, 0));
      send(make_cls(RFT_OP_DELETE, 3 + n % 2, ASK, 1, 0, 0, RFT_CLS_APPLY, 0));
      send(make_cls(RFT_OP_CHANGE, n % 3, ASK, 0, 120, 9, RFT_CLS_SHADOW, 1));
    end
    wait_idle();
    end_frame(0, 0);
    wait_idle();
    if (count_rollback != 1) fail("rollback not counted");
    end_frame(1);
    wait_idle();
    check_all_mirrors();
    check_master();

    // Another line's applied entries inside the range are undone and redone
    redo_promote = 0;
    for (int n = 0; n < 8; n++) begin
      send(make_cls(RFT_OP_ADD, 5, n % 2, 0, (n % 2) ? 119 - n : 101 + n, 2, RFT_CLS_APPLY, n % 2));
      if (n == 3) send(make_cls(RFT_OP_DELETE, 6, BID, 0, 0, 0, RFT_CLS_APPLY, 0, RFT_SRC_DRAIN));
    end
    send(make_cls(RFT_OP_ADD, 7, BID, L - 1, 1, 1, RFT_CLS_APPLY, 1));
    wait_idle();
    end_frame(0, 0);
    wait_idle();
    check_all_mirrors();
    end_frame(1);
    wait_idle();

    // A frame with only shadows, and one with nothing in the journal
    send(make_cls(RFT_OP_ADD, 2, BID, 0, 1, 1, RFT_CLS_SHADOW, 0));
    send(make_cls(RFT_OP_ADD, 2, BID, 0, 150, 1, RFT_CLS_APPLY, 1));
    wait_idle();
    end_frame(0, 0);
    end_frame(1, 0);
    wait_idle();
    end_frame(0, 0);
    wait_idle();

    // A shadow of a frame that already ended bad is dropped by a later walk, not redone
    redos_before = redo_count;
    redo_promote = 1;
    send(make_cls(RFT_OP_ADD, 1, BID, 0, 130, 1, RFT_CLS_APPLY, 0));
    send(make_cls(RFT_OP_ADD, 1, BID, 0, 131, 1, RFT_CLS_SHADOW, 1));
    send(make_cls(RFT_OP_ADD, 2, ASK, 0, 90, 1, RFT_CLS_APPLY, 0));
    wait_idle();
    end_frame(1, 0);
    wait_idle();
    end_frame(0, 0);
    wait_idle();
    if (redo_count != redos_before) fail("an entry of a bad frame was redone");
    redo_promote = 0;
    check_all_mirrors();

    // Undo on full sides brings back the level that an add shifted out
    snapshot(6, ladder(BID, 100, L), ladder(ASK, 120, L));
    wait_idle();
    apply(RFT_OP_ADD, 6, BID, 0, 101, 4);
    apply(RFT_OP_ADD, 6, ASK, 3, 125, 4);
    apply(RFT_OP_DELETE, 6, BID, L - 1, 0, 0);
    apply(RFT_OP_CHANGE, 6, ASK, L - 1, 139, 7);
    apply(RFT_OP_ADD, 6, BID, L - 1, 81, 3);
    wait_idle();
    end_frame(0, 0);
    wait_idle();
    check_all_mirrors();
    check_master();

    // Bad ends on both lines back to back, with interleaved entries
    for (int n = 0; n < 10; n++) begin
      send(make_cls(RFT_OP_CHANGE, n % 4, ASK, 0, 120, 1 + n, RFT_CLS_APPLY, n % 2));
      send(make_cls(RFT_OP_ADD, 4, BID, 0, 0, 1, RFT_CLS_SHADOW, (n + 1) % 2));
    end
    wait_idle();
    end_frame(1, 0);
    end_frame(0, 0);
    wait_idle();
    if (count_rollback != 10) fail($sformatf("%0d rollbacks counted, expected 10", count_rollback));

    // An integrity failure inside a bad frame is reported when the walk undoes it
    apply(RFT_OP_DELETE, 3, BID, L - 1, 0, 0);
    apply(RFT_OP_ADD, 2, ASK, 0, 110, 3);
    wait_idle();
    end_frame(0, 0);
    wait_idle();
    if (count_rollback != 11) fail("rollback of a failed entry not counted");
    end_test();
  endtask

  // Bad ends that wait behind a running rollback are rolled back in the order
  // of arrival, so line B's end goes before line A's that came three cycles later
  task automatic test_rollback_order();
    int guard = 0;
    begin_test("rollback_order");
    for (int i = 0; i < N; i++) snapshot(i, ladder(BID, 100, 6), ladder(ASK, 120, 6));
    wait_idle();

    // Thirteen entries, so that the 16-entry journal never fills and ends the frames good
    send(make_cls(RFT_OP_CHANGE, 7, BID, 0, 100, 3, RFT_CLS_APPLY, 1));
    for (int n = 0; n < 6; n++) begin
      send(make_cls(RFT_OP_CHANGE, n % 4, ASK, 0, 120, 1 + n, RFT_CLS_APPLY, 0));
      send(make_cls(RFT_OP_CHANGE, 4 + n % 3, BID, 1, 98, 2 + n, RFT_CLS_APPLY, 1));
    end
    wait_idle();
    end_frame(0, 0);
    while (dut.u_journal.state != WALK_BACK && guard < 200) begin
      @(negedge clk);
      guard++;
    end
    if (guard >= 200) fail("first rollback never walked back");
    end_frame(1, 0);
    wait_cycles(3);
    end_frame(0, 0);
    wait_idle();
    if (rollback_lines.size() != 3 || rollback_lines[0] != 0 || rollback_lines[1] != 1 ||
        rollback_lines[2] != 0)
      fail($sformatf("rollbacks on lines %p, expected A, B, A", rollback_lines));
    check_all_mirrors();
    check_master();
    end_test();
  endtask

  // Bursts of one to four bad ends on line B, 11 cycles apart, while line A's walk runs. Every
  // end must start its own rollback, A's first and then B's in the order of their verdicts.
  task automatic test_bad_burst();
    int expected_lines[$];
    int expected_count = 0;
    begin_test("bad_burst");
    for (int i = 0; i < N; i++) snapshot(i, ladder(BID, 100, 6), ladder(ASK, 120, 6));
    wait_idle();

    for (int round = 0; round < 16; round++) begin
      int burst = 1 + round % 4;
      int starts_before = count_rollback;

      // Line B's one message goes inside line A's range in the first half and ahead of it in
      // the second, where B's first frame keeps its entry for a walk of its own
      if (round >= 8)
        send(make_cls(RFT_OP_CHANGE, 4 + round % 3, BID, 1, 98, 20 + round, RFT_CLS_APPLY, 1));
      for (int n = 0; n < 12; n++) begin
        send(make_cls(RFT_OP_CHANGE, n % 4, ASK, 0, 120, 1 + n + round, RFT_CLS_APPLY, 0));
        if (round < 8 && n == 5)
          send(make_cls(RFT_OP_CHANGE, 4 + round % 3, BID, 1, 98, 20 + round, RFT_CLS_APPLY, 1));
      end
      wait_idle();

      // Both verdicts in one cycle, then line B's later frames of one message each. A message
      // comes at least two cycles after the verdict before it, as a new frame's header alone
      // takes six beats.
      end_frame(0, 0);
      end_frame(1, 0);
      expected_lines.push_back(0);
      expected_lines.push_back(1);
      for (int k = 1; k < burst; k++) begin
        wait_cycles(2);
        send(make_cls(RFT_OP_CHANGE, 4 + k % 3, BID, 1, 98, 40 + k, RFT_CLS_APPLY, 1));
        wait_cycles(9);
        end_frame(1, 0);
        expected_lines.push_back(1);
      end
      wait_idle();
      expected_count += 1 + burst;
      if (count_rollback - starts_before != 1 + burst)
        fail($sformatf(
             "round %0d: %0d rollbacks started for %0d bad ends",
             round,
             count_rollback - starts_before,
             1 + burst
             ));
      check_all_mirrors();
    end

    if (count_rollback != expected_count)
      fail($sformatf("%0d rollbacks counted, expected %0d", count_rollback, expected_count));

    // Line A's own later frames end bad during its walk, and only then line B's frame with an
    // entry ahead of A's range, so B's walk waits for one to three rollbacks without entries
    for (int round = 0; round < 3; round++) begin
      send(make_cls(RFT_OP_CHANGE, 4 + round, BID, 1, 98, 30 + round, RFT_CLS_APPLY, 1));
      for (int n = 0; n < 12; n++) begin
        send(make_cls(RFT_OP_CHANGE, n % 4, ASK, 0, 120, 2 + n + round, RFT_CLS_APPLY, 0));
      end
      wait_idle();
      end_frame(0, 0);
      expected_lines.push_back(0);
      for (int k = 0; k <= round; k++) begin
        wait_cycles(2);
        send(make_cls(RFT_OP_CHANGE, k % 4, ASK, 0, 120, 50 + k, RFT_CLS_APPLY, 0));
        wait_cycles(9);
        end_frame(0, 0);
        expected_lines.push_back(0);
      end
      end_frame(1, 0);
      expected_lines.push_back(1);
      wait_idle();
      expected_count += round + 3;
      check_all_mirrors();
    end

    if (count_rollback != expected_count)
      fail($sformatf("%0d rollbacks counted, expected %0d", count_rollback, expected_count));
    if (rollback_lines != expected_lines)
      fail($sformatf("rollbacks on lines %p, expected %p", rollback_lines, expected_lines));
    check_master();
    end_test();
  endtask

  task automatic expect_tags(string when, logic [7:0] tag_a, logic [7:0] tag_b);
    if (spec_tags.tag_a !== tag_a || spec_tags.tag_b !== tag_b)
      fail($sformatf(
           "%s: spec_tags %0d %0d, expected %0d %0d",
           when,
           spec_tags.tag_a,
           spec_tags.tag_b,
           tag_a,
           tag_b
           ));
  endtask

  // One line's frame applies, the other line's open frame copies it as shadows, and the first
  // frame ends bad. The forward walk applies or buffers the copies, so the copying line's tag
  // names its open frame from then until that frame's entries leave the journal.
  task automatic test_redo_open_tag();
    rft_cls_t first[$];
    bit [7:0] frame_a;
    bit [7:0] frame_b;
    bit [7:0] older_b;
    begin_test("redo_open_tag");
    for (int i = 0; i < N; i++) snapshot(i, ladder(BID, 100, 6), ladder(ASK, 120, 6));
    wait_idle();
    auto_end = 0;
    redo_promote = 1;

    // Line A's open frame takes tag 5
    for (int n = 0; n < 4; n++) end_frame(0);
    wait_idle();
    frame_a = open_tag[0];
    if (frame_a != 8'd5) fail($sformatf("line A opened tag %0d, expected 5", frame_a));

    // Applied copies: B's frame applies six messages and A's copies of them are shadows
    first.delete();
    for (int n = 0; n < 6; n++) begin
      first.push_back(make_cls(RFT_OP_CHANGE, n % 4, ASK, 0, 120, 1 + n, RFT_CLS_APPLY, 1));
      send(first[n]);
    end
    for (int n = 0; n < 6; n++) begin
      rft_cls_t copy = first[n];
      copy.line = 1'b0;
      copy.tag = frame_a;
      copy.cls = RFT_CLS_SHADOW;
      copy.msg.quantity = 32'(21 + n);
      send(copy);
    end
    wait_idle();
    expect_tags("before B's verdict", 0, open_tag[1]);
    end_frame(1, 0);
    wait_idle();
    expect_tags("after the redo", frame_a, 0);

    // B's next frame applies and ends good while A's frame stays open. Its entries wait
    // behind A's, so B keeps its tag until A's rollback lets them retire.
    frame_b = open_tag[1];
    send(make_cls(RFT_OP_CHANGE, 6, BID, 0, 100, 3, RFT_CLS_APPLY, 1));
    send(make_cls(RFT_OP_CHANGE, 7, BID, 0, 100, 4, RFT_CLS_APPLY, 1));
    wait_idle();
    wait_cycles(30);
    expect_tags("A's frame still open", frame_a, frame_b);
    end_frame(1);
    wait_idle();
    expect_tags("B's next frame ended", frame_a, frame_b);
    end_frame(0, 0);
    wait_idle();
    expect_tags("after A's rollback", 0, 0);
    check_all_mirrors();
    check_master();

    // Buffered copies: the same with two stale instruments, so the redo buffers A's copies
    frame_a  = open_tag[0];
    stale[4] = 1'b1;
    stale[5] = 1'b1;
    first.delete();
    for (int n = 0; n < 4; n++) begin
      first.push_back(make_cls(RFT_OP_ADD, 4 + n % 2, BID, 0, 101 + n, 2, RFT_CLS_APPLY, 1));
      send(first[n]);
    end
    for (int n = 0; n < 4; n++) begin
      rft_cls_t copy = first[n];
      copy.line = 1'b0;
      copy.tag  = frame_a;
      copy.cls  = RFT_CLS_SHADOW;
      send(copy);
    end
    wait_idle();
    end_frame(1, 0);
    wait_idle();
    expect_tags("after the buffering redo", frame_a, 0);
    foreach (journal[j]) begin
      if (journal[j].entry.line == 0 && journal[j].kind != RFT_JOURNAL_BUFFERED)
        fail("a redone copy was not buffered");
    end
    wait_cycles(30);
    expect_tags("A's buffered frame still open", frame_a, 0);
    end_frame(0);
    wait_idle();
    expect_tags("A's buffered frame retired", 0, 0);
    stale[4] = 1'b0;
    stale[5] = 1'b0;

    // Swapped lines: A's frame applies and ends bad. B's entries of an earlier frame that
    // ended good wait behind it and are redone in the walk, B's open frame copies A's frame,
    // and B's tag then names the open frame, also after the earlier frame's entries retire.
    first.delete();
    for (int n = 0; n < 4; n++) begin
      first.push_back(make_cls(RFT_OP_CHANGE, n, BID, 0, 100, 5 + n, RFT_CLS_APPLY, 0));
      send(first[n]);
    end
    older_b = open_tag[1];
    send(make_cls(RFT_OP_CHANGE, 6, ASK, 0, 120, 8, RFT_CLS_APPLY, 1));
    send(make_cls(RFT_OP_CHANGE, 7, ASK, 0, 120, 9, RFT_CLS_APPLY, 1));
    wait_idle();
    end_frame(1);
    wait_idle();
    expect_tags("B's earlier frame ended", open_tag[0], older_b);
    frame_b = open_tag[1];
    for (int n = 0; n < 4; n++) begin
      rft_cls_t copy = first[n];
      copy.line = 1'b1;
      copy.tag = frame_b;
      copy.cls = RFT_CLS_SHADOW;
      copy.msg.quantity = 32'(15 + n);
      send(copy);
    end
    wait_idle();
    end_frame(0, 0);
    wait_idle();
    expect_tags("after the swapped redo", 0, frame_b);
    wait_cycles(30);
    expect_tags("B's frame still open", 0, frame_b);
    end_frame(1, 0);
    wait_idle();
    expect_tags("after B's rollback", 0, 0);
    check_all_mirrors();
    check_master();
    redo_promote = 0;
    auto_end = 1;
    end_test();
  endtask

  // Random traffic on a fixed seed, with the mirrors read every cycle
  task automatic test_random(int seed, int operations);
    int unused;
    begin_test($sformatf("random_seed%0d", seed));
    unused = $urandom(seed);
    random_mirrors = 1;
    mirror_percent = 60;
    random_stale_reaction = 1;
    for (int i = 0; i < N; i++)
      snapshot(i, ladder(BID, 100, $urandom_range(0, L)), ladder(ASK, 130, $urandom_range(0, L), 3
               ));
    wait_idle();
    for (int n = 0; n < operations; n++) begin
      int choice = $urandom_range(0, 99);
      int i = $urandom_range(0, N - 1);
      int s = $urandom_range(0, 1);
      int line = $urandom_range(0, 1);
      int k;
      rft_op_e op;
      int price;
      // Keep the stimulus a few operations ahead of the model
      while (cls_queue.size() > 6) @(negedge clk);
      if (choice < 66) begin
        // Mostly legal operations, built from the current book
        row_t row = book[i][s];
        int count = filled(row);
        int sign = (s == BID) ? -1 : 1;
        int r = $urandom_range(0, 2);
        op = (r == 0 || count == 0) ? RFT_OP_ADD : (r == 1) ? RFT_OP_CHANGE : RFT_OP_DELETE;
        k = (op == RFT_OP_ADD) ? $urandom_range(0, count < L ? count : L - 1) :
            $urandom_range(0, count - 1);
        if (count == 0) price = $urandom_range(0, 200) - 100;
        else if (k == 0) price = int'($signed(row[0].price)) - sign * $urandom_range(0, 3);
        else price = int'($signed(row[k-1].price)) + sign * $urandom_range(1, 3);
        send(make_cls(
             op,
             i,
             s,
             k,
             price,
             $urandom_range(
                 0, 40
             ),
             RFT_CLS_APPLY,
             line,
             ($urandom_range(
                 0, 9) == 0) ? RFT_SRC_DRAIN : RFT_SRC_LINE
             ));
      end else if (choice < 74) begin
        send(make_cls(RFT_OP_ADD, i, s, 0, 0, 1, RFT_CLS_SHADOW, line));
      end else if (choice < 76) begin
        op = rft_op_e'($urandom_range(1, 3));
        send(make_cls(
             op,
             i,
             s,
             $urandom_range(
                 0, L - 1
             ),
             $urandom_range(
                 0, 300
             ) - 150,
             $urandom_range(
                 0, 3
             ),
             RFT_CLS_APPLY,
             line
             ));
      end else if (choice < 82) begin
        gap($urandom_range(1, 3));
      end else if (choice < 84) begin
        end_frame(line, $urandom_range(0, 9) != 0);
      end else if (choice < 86) begin
        // Replays and snapshots only reach stale instruments without applied entries
        if (!stale[i] || has_applied(i)) continue;
        replay_queue.push_back(
            make_cls(
            RFT_OP_ADD, i, s, 0, int'($signed(book[i][s][0].price)) + (s == BID ? 1 : -1), 3));
      end else if (choice < 94) begin
        // Recovery of a stale instrument
        i = -1;
        for (int j = 0; j < N; j++) if (stale[j] && !has_applied(j)) i = j;
        if (i < 0) continue;
        snapshot(i, ladder(BID, 100 + n % 7, $urandom_range(0, L)), ladder(
                 ASK, 120, $urandom_range(0, L)));
        while (snap_queue.size() > 0 || snap_held) @(negedge clk);
        stale[i] = 1'b0;
      end else if (choice < 95) begin
        stale[i] = 1'b1;
      end else begin
        tob_instrument = i;
        tob_side = s;
        manual_tob = 1;
      end
    end
    wait_idle();
    random_mirrors = 0;
    random_stale_reaction = 0;
    stale = '0;
    end_test();
  endtask

  // Applies at or below a kept snapshot sequence leave the book alone
  task automatic test_held();
    rft_cls_t first;
    int pushes_before;
    begin_test("held");
    first = make_cls(RFT_OP_ADD, 2, BID, 0, 101, 5);
    snapshot(2, ladder(BID, 100, 4), ladder(ASK, 120, 4), int'(first.msg.seq) + 2);
    wait_idle();
    send(first);
    apply(RFT_OP_ADD, 2, BID, 0, 102, 5);
    apply(RFT_OP_DELETE, 2, ASK, 0, 0, 0);
    apply(RFT_OP_ADD, 2, BID, 0, 103, 5);
    wait_idle();
    if (!journal_applied[2]) fail("held entries do not refuse a snapshot");
    check_all_mirrors();
    check_master();

    // A bad end rewinds the held entries without touching the book
    end_frame(0, 0);
    wait_idle();
    check_all_mirrors();
    check_master();

    // Held entries of an instrument that went stale retire into the pool
    first = make_cls(RFT_OP_DELETE, 2, BID, 0, 0, 0);
    snapshot(2, ladder(BID, 90, 3), ladder(ASK, 130, 3), int'(first.msg.seq) + 1);
    wait_idle();
    send(first);
    apply(RFT_OP_DELETE, 2, BID, 0, 0, 0);
    wait_idle();
    stale[2] = 1'b1;
    pushes_before = pool_pushes;
    end_frame(0);
    wait_idle();
    if (pool_pushes != pushes_before + 2) fail("held entries of a stale instrument not pooled");
    stale[2] = 1'b0;
    end_test();
  endtask

  // One access on the table port, as rft_csr sends it
  task automatic table_write(int index, logic [31:0] data, logic [3:0] strobe);
    @(negedge clk);
    table_req_valid = 1'b1;
    table_req = '0;
    table_req.write = 1'b1;
    table_req.target = RFT_TABLE_INSTRUMENT;
    table_req.index = RFT_TABLE_INDEX_W'(index);
    table_req.data = data;
    table_req.strobe = strobe;
    @(negedge clk);
    table_req_valid = 1'b0;
  endtask

  // A kept S is dropped once C of the channel that the instrument table gives has passed it.
  // Instrument 3 moves to channel 1, whose C then passes both kept S, while a write of
  // instrument 2 without the channel byte and one past the instrument count (which would alias
  // instrument 2) change nothing.
  task automatic test_table_channel();
    rft_cls_t first;
    int seq;
    begin_test("table_channel");
    first = make_cls(RFT_OP_ADD, 3, BID, 0, 101, 5);
    seq = int'(first.msg.seq);
    snapshot(2, ladder(BID, 100, 4), ladder(ASK, 120, 4), seq + 10);
    snapshot(3, ladder(BID, 100, 4), ladder(ASK, 120, 4), seq + 10);
    wait_idle();
    table_write(3, 32'h0000_0101, 4'b0011);
    table_write(2, 32'h0000_0101, 4'b0010);
    table_write(N + 2, 32'h0000_0101, 4'b0011);
    channel_state[1].commit = 32'(seq + 20);
    wait_cycles(4 * N);
    kept[3] = 0;
    send(first);
    apply(RFT_OP_ADD, 2, BID, 0, 101, 5);
    wait_idle();
    if (!journal_applied[2] || !journal_applied[3]) fail("entries not counted as applied");
    check_all_mirrors();
    check_master();
    channel_state = '0;
    end_frame(0);
    wait_idle();
    end_test();
  endtask

  // The last step of a replay converts the instrument's buffered entries in the journal
  task automatic replay_scan(int instrument, int channel, int seq);
    int guard = 0;
    int scans_before = scans_done;
    scan_instrument = RFT_INST_W'(instrument);
    scan_channel = RFT_CHANNEL_W'(channel);
    scan_seq = 32'(seq);
    scan_valid = 1'b1;
    while (scans_done == scans_before && guard < 2000) begin
      @(negedge clk);
      guard++;
    end
    scan_valid = 1'b0;
    if (guard >= 2000) fail("journal scan never finished");
  endtask

  task automatic test_journal_replay();
    rft_cls_t first;
    int retired_before;
    int pushes_before;
    begin_test("journal_replay");
    snapshot(3, ladder(BID, 100, 6), ladder(ASK, 120, 6));
    wait_idle();

    // Buffered entries of a stale instrument among other traffic, frame still open
    stale[3] = 1'b1;
    first = make_cls(RFT_OP_DELETE, 3, BID, 0, 0, 0);
    send(first);
    apply(RFT_OP_ADD, 1, ASK, 0, 119, 2);
    apply(RFT_OP_ADD, 3, BID, 0, 103, 4);
    apply(RFT_OP_CHANGE, 3, ASK, 1, 122, 8);
    apply(RFT_OP_DELETE, 2, BID, 0, 0, 0);
    apply(RFT_OP_DELETE, 3, ASK, 0, 0, 0);
    wait_idle();
    snapshot(3, ladder(BID, 100, 5), ladder(ASK, 120, 5), int'(first.msg.seq));
    wait_idle();
    replay_scan(3, 3, int'(first.msg.seq));
    if (conversions != 3) fail($sformatf("%0d entries converted, expected 3", conversions));
    stale[3] = 1'b0;
    check_all_mirrors();
    check_master();

    // A bad end undoes the converted entries
    end_frame(0, 0);
    wait_idle();
    check_all_mirrors();
    check_master();
    if (stale_integrity_seen[3] == 0) fail("undone conversion did not make the instrument stale");

    // Converted entries retire as final once the replay has made the instrument valid
    stale[3] = 1'b1;
    apply(RFT_OP_DELETE, 3, BID, 0, 0, 0);
    apply(RFT_OP_DELETE, 3, ASK, 0, 0, 0);
    wait_idle();
    snapshot(3, ladder(BID, 80, 4), ladder(ASK, 140, 4), 0);
    wait_idle();
    replay_scan(3, 3, 0);
    stale[3] = 1'b0;
    retired_before = retired;
    pushes_before = pool_pushes;
    end_frame(0);
    wait_idle();
    if (retired != retired_before + 2 || pool_pushes != pushes_before)
      fail("converted entries of a valid instrument went to the pool");

    // After an abandoned replay the instrument stays stale, and its converted
    // entries go to the pool for the next snapshot
    stale[3] = 1'b1;
    apply(RFT_OP_DELETE, 3, BID, 0, 0, 0);
    apply(RFT_OP_DELETE, 3, ASK, 0, 0, 0);
    wait_idle();
    snapshot(3, ladder(BID, 80, 4), ladder(ASK, 140, 4), 0);
    wait_idle();
    replay_scan(3, 3, 0);
    retired_before = retired;
    pushes_before = pool_pushes;
    end_frame(0);
    wait_idle();
    if (retired != retired_before + 2 || pool_pushes != pushes_before + 2)
      fail("converted entries of a stale instrument retired as final");
    stale[3] = 1'b0;
    end_test();
  endtask

  // Buffered entries of one instrument from channels 1 and 3, replayed on channel 3
  task automatic test_journal_replay_channel();
    rft_cls_t first;
    int expected_seqs[$];
    int foreign = 0;
    int retired_before;
    int pushes_before;
    begin_test("journal_replay_channel");
    snapshot(3, ladder(BID, 100, 6), ladder(ASK, 120, 6));
    wait_idle();

    // Quantity changes only, so that every conversion is valid in any subset
    stale[3] = 1'b1;
    first = make_cls(RFT_OP_DELETE, 3, BID, 0, 0, 0);
    send(first);
    for (int n = 0; n < 6; n++) begin
      int side = n % 2;
      int level = n / 2;
      rft_cls_t c = make_cls(RFT_OP_CHANGE, 3, side, level,
                             (side == BID) ? 100 - 2 * level : 120 + 2 * level, 30 + n);
      if (n % 3 == 1) begin
        c.channel = RFT_CHANNEL_W'(1);
        foreign++;
      end else begin
        expected_seqs.push_back(int'(c.msg.seq));
      end
      send(c);
    end
    wait_idle();
    snapshot(3, ladder(BID, 100, 6), ladder(ASK, 120, 6), int'(first.msg.seq));
    wait_idle();
    replay_scan(3, 3, int'(first.msg.seq));
    if (conversions != expected_seqs.size())
      fail($sformatf("%0d entries converted in the model, expected %0d", conversions,
                     expected_seqs.size()));
    if (converted_seqs.size() != expected_seqs.size())
      fail($sformatf("%0d entries converted by the book, expected %0d", converted_seqs.size(),
                     expected_seqs.size()));
    else
      foreach (expected_seqs[k]) begin
        if (converted_seqs[k] != expected_seqs[k])
          fail($sformatf("conversion %0d has seq %0d, expected %0d", k, converted_seqs[k],
                         expected_seqs[k]));
      end
    stale[3] = 1'b0;
    check_all_mirrors();
    check_master();

    // The entries from channel 1 and the one at S go to the pool, the converted ones retire
    retired_before = retired;
    pushes_before = pool_pushes;
    end_frame(0);
    wait_idle();
    if (retired != retired_before + 7 || pool_pushes != pushes_before + foreign + 1)
      fail($sformatf("%0d retired, %0d pool pushes, expected 7 and %0d", retired - retired_before,
                     pool_pushes - pushes_before, foreign + 1));
    end_test();
  endtask

  // Reset in the middle of traffic, then an operation in the first cycle after it
  task automatic test_reset_mid_traffic();
    begin_test("reset_mid_traffic");
    for (int n = 0; n < 10; n++) apply(RFT_OP_ADD, 1, BID, 0, 100 + n, 1);
    wait_cycles(4);
    reset_dut();
    if (spec_tags != '0 || journal_applied != '0 || retire_valid) fail("state after reset");
    apply(RFT_OP_ADD, 1, ASK, 0, 5, 5);
    end_test();
  endtask

  // Cycle watchdog
  // A fault that stalls the book would leave a test waiting until the
  // wall-clock limit, so the run fails the current test after this many
  // cycles, about ten times what the whole suite takes.
  longint unsigned cycle_count = 0;
  longint unsigned max_cycles;

  initial begin
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 200000;
  end

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count == max_cycles) begin
      $display("FAIL %s: watchdog at cycle %0d", test_name, cycle_count);
      $fatal(1, "watchdog");
    end
  end

  initial begin
    test_ops_every_level();
    test_integrity();
    test_back_to_back();
    test_snapshots();
    test_ecc();
    test_scrub_double();
    test_tob_ecc();
    test_journal();
    test_reset_mid_traffic();
    test_rollback();
    test_rollback_order();
    test_bad_burst();
    test_redo_open_tag();
    test_held();
    test_table_channel();
    test_journal_replay();
    test_journal_replay_channel();
    test_random(1, 3000);
    test_random(2, 3000);
    test_random(3, 3000);
    $display("%0d cycles", cycle_count);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "book unit tests failed");
    $finish;
  end

endmodule
