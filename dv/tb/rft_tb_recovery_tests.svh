// Recovery, retract and fault tests, included in rft_tb_top

// Enabled instruments outside every spread, one per channel, left stale so that any operation
// on them is buffered and touches no book
localparam int FILLER_BASE = 16;

task automatic enable_fillers();
  for (int c = 0; c < RFT_CHANNELS_MAX; c++)
    reg_write(16'(RFT_REG_INSTRUMENT_BASE + 4 * (FILLER_BASE + c)), 32'h100 | 32'(c));
endtask

function automatic rft_msg_t filler_msg(int channel, bit end_of_event);
  return stim.op_msg(RFT_OP_CHANGE, FILLER_BASE + channel, 0, 0, 100, 1, end_of_event);
endfunction

task automatic disable_sell_thresholds();
  for (int s = 0; s < USED_SPREADS; s++)
    reg_write(16'(RFT_REG_THRESHOLD_BASE + 64 * s + 32), 32'd0);
endtask

// A model retract cancels the decisions made from its frame's tag up to its bad end
function automatic bit model_cancelled(rft_model_decision_t decision);
  foreach (model.retracts[r]) begin
    bit [7:0] tag;
    bit after_first;
    bit before_end;
    tag = model.retracts[r].line ? decision.tags.tag_b : decision.tags.tag_a;
    after_first = serial_at_or_after(decision.number, model.retracts[r].first_decision);
    before_end = !serial_at_or_after(decision.number, model.retracts[r].end_decision);
    if (tag == model.retracts[r].tag && after_first && before_end) return 1;
  end
  return 0;
endfunction

// Model decisions from the given number on that no model retract cancels
function automatic void live_model_decisions(bit [31:0] first_number, ref bit [63:0] beats[$]);
  beats.delete();
  model_sync();
  model.flush();
  foreach (model.decisions[i])
  if (serial_at_or_after(
          model.decisions[i].number, first_number
      ) && !model_cancelled(
          model.decisions[i]
      ))
    beats.push_back(model.decision_beat(model.decisions[i]));
endfunction

// Tags of the decisions presented on the decision port, taken or not
bit presented_tag[2][256];

always @(posedge clk)
  if (rst_n && dec_tvalid && dec_tdata[63:62] == 2'd1) begin
    presented_tag[0][dec_tuser[47:40]] = 1;
    presented_tag[1][dec_tuser[39:32]] = 1;
  end

// One frame on a line that ends bad, with the good copy on the other line after the bad end
function automatic rft_tb_sent queue_bad_with_copy(int bad_line, rft_tb_frame frame, int cause,
                                                   int hold, int copy_delay);
  rft_tb_frame bad;
  rft_tb_sent  rec;
  bad = new;
  bad.vlan = frame.vlan;
  bad.dst_port = frame.dst_port;
  foreach (frame.msgs[i]) bad.add(frame.msgs[i]);
  if (cause == 1) bad.checksum_mode = CSUM_BAD;
  stim.align_lines();
  rec = stim.queue_frame(bad_line, bad, cause == 0, 0, 0, hold);
  stim.pad_line(1 - bad_line, stim.line_q[bad_line].size() + copy_delay);
  void'(stim.queue_frame(1 - bad_line, frame));
  return rec;
endfunction

// Order entry holds tready low for 5,000 cycles. Decisions of a frame are sent just before the
// stall and the frame then ends bad, more than 32 frames end bad on each line while the stall
// lasts, and some of them carry decisions that are still queued. Every retract that a presented
// decision needs must come out, every sent decision of a bad frame is cancelled by one, every
// queued one is squashed, and the other queued decisions are all sent.
task automatic test_retract_stall();
  localparam int STALL = 5000;
  localparam int ROUNDS = 84;
  rft_tb_frame frame;
  rft_tb_sent first_rec;
  int first_index;
  int sent_before;
  longint stall_start;
  longint start;
  bit [31:0] stall_number;
  bit [31:0] coalesced;
  bit [63:0] expected[$];
  int remaining[bit [63:0]];
  int decision_rounds;

  configure(1);
  reg_write(RFT_REG_DURATION_LIMIT, 1000);
  enable_fillers();
  disable_sell_thresholds();
  start_books();
  foreach (presented_tag[l, t]) presented_tag[l][t] = 0;

  // A frame whose event fires before the stall and which ends bad during it
  first_index = decisions.size();
  frame = stim.incr_frame(0);
  frame.add(stim.op_msg(RFT_OP_CHANGE, 0, 0, 0, stim.gen_book[0][0].price[0], urand(5, 30), 1));
  for (int k = 0; k < 3; k++) frame.add(filler_msg(0, k == 2));
  first_rec = queue_bad_with_copy(0, frame, 0, 300, 40);
  start = now;
  while (decisions.size() - first_index < 3 && now - start < 400) @(posedge clk);
  sent_before = decisions.size() - first_index;
  if (sent_before < 3) fail($sformatf("only %0d decisions before the stall", sent_before));
  foreach (decisions[i])
    if (i >= first_index && decisions[i].tag_a != 8'(first_rec.tag))
      fail($sformatf("decision %0d before the stall without tag %0d", i, first_rec.tag));
  dec_backpressure = 100;
  stall_start = now;
  model_sync();
  stall_number = model.decision_number;

  // Bad frames on both lines, each with a good copy on the other line. A few carry an event of
  // a single-spread leg, held open so that its decision is queued before the bad end.
  decision_rounds = 0;
  for (int round = 0; round < ROUNDS; round++) begin
    int line;
    int channel;
    line = round % 2;
    channel = urand(0, 3);
    if (round % 29 == 12) begin
      int leg;
      leg = (channel < 2) ? 9 : 13;
      channel = stim.inst_channel[leg];
      frame = stim.incr_frame(channel);
      frame.add(stim.op_msg(
                RFT_OP_CHANGE, leg, 0, 0, stim.gen_book[leg][0].price[0], urand(5, 30), 1));
      frame.add(filler_msg(channel, 0));
      frame.add(filler_msg(channel, 1));
      void'(queue_bad_with_copy(line, frame, round % 2, 120, 40));
      decision_rounds++;
    end else begin
      frame = stim.incr_frame(channel);
      frame.add(filler_msg(channel, 0));
      frame.add(filler_msg(channel, 1));
      void'(queue_bad_with_copy(line, frame, round % 2, 0, 6));
    end
    stim.align_lines();
    stim.pad_line(0, stim.line_q[0].size() + 4);
    stim.pad_line(1, stim.line_q[1].size() + 4);
  end
  wait_lines();
  if (now - stall_start > STALL - 200)
    fail($sformatf("traffic of the stall took %0d cycles", now - stall_start));
  while (now - stall_start < STALL) @(posedge clk);
  dec_backpressure = 0;
  wait_quiet();

  // Retracts that a presented decision needs, then the decisions before the stall
  foreach (bad_frames[i])
    if (!bad_frames[i].seen && presented_tag[bad_frames[i].line][bad_frames[i].tag])
      fail($sformatf(
           "no retract for line %0d tag %0d, whose decision was presented",
           bad_frames[i].line,
           bad_frames[i].tag
           ));
  for (int d = first_index; d < first_index + sent_before; d++)
    if (!decisions[d].cancelled)
      fail($sformatf(
           "decision %0d of the bad frame sent before the stall was not retracted",
           decisions[d].number
           ));

  // Queued decisions of good frames all leave, each once
  live_model_decisions(stall_number, expected);
  if (expected.size() > 16)
    fail($sformatf("%0d live decisions in the stall, more than the queue can hold", expected.size()
         ));
  foreach (expected[i])
    remaining[expected[i]] = remaining.exists(expected[i]) ? remaining[expected[i]] + 1 : 1;
  foreach (decisions[d]) begin
    bit [63:0] key;
    if (decisions[d].cycle < stall_start || decisions[d].cancelled) continue;
    key = {
      2'd1,
      6'(decisions[d].spread),
      decisions[d].direction,
      decisions[d].price,
      decisions[d].quantity
    };
    if (remaining.exists(key) && remaining[key] > 0) remaining[key]--;
    else
      fail($sformatf(
           "decision %0d of spread %0d sent after the stall is not a live one",
           decisions[d].number,
           decisions[d].spread
           ));
  end
  reg_read(16'(RFT_REG_COUNTER_BASE + 4 * RFT_CNT_COALESCED), coalesced);
  foreach (remaining[key])
    if (remaining[key] > 0 && coalesced == 0)
      fail($sformatf(
           "queued decision of spread %0d direction %0d lost in the stall", key[61:56], key[55]));
  $display("STALL %s seed=%0d: %0d bad frames, %0d decisions before the stall, %0d live after",
           test_name, seed, bad_frames.size(), sent_before, expected.size());
  if (decision_rounds == 0) fail("no bad frame carried a queued decision");
  check_all();
endtask

// Order entry stalls with a live decision in the output register and two in the queue. A
// frame held open fills the queue behind them and then ends bad, so its decisions are
// squashed where they sit. The rollback and the good copy on line B then make new live
// decisions, and every one must be queued, because at most 16 live decisions wait.
task automatic test_squash_room();
  localparam int EVENTS = 3;
  rft_tb_frame frame;
  bit [31:0] stall_number;
  bit [31:0] made;
  bit [31:0] dropped;
  bit [31:0] coalesced;
  bit [63:0] expected[$];
  int remaining[bit [63:0]];
  int first_index;
  int sent;
  longint start;

  configure(1);
  reg_write(RFT_REG_DURATION_LIMIT, 1000);
  enable_fillers();
  disable_sell_thresholds();
  start_books();
  dec_backpressure = 100;
  wait_cycles(2);
  model_sync();
  stall_number = model.decision_number;
  first_index = decisions.size();

  // Live event on both lines, a leg of three spreads
  frame = stim.incr_frame(0);
  frame.add(stim.op_msg(RFT_OP_CHANGE, 0, 0, 0, stim.gen_book[0][0].price[0], urand(5, 30), 1));
  stim.queue_pair(frame);
  wait_lines();
  wait_cycles(60);

  // Bad frame on line A, held open while its events fill the queue
  frame = stim.incr_frame(0);
  for (int e = 0; e < EVENTS; e++) begin
    frame.add(stim.op_msg(RFT_OP_CHANGE, 0, 0, 0, stim.gen_book[0][0].price[0], 40 + 5 * e, 1));
    frame.add(filler_msg(0, 0));
  end
  frame.add(filler_msg(0, 1));
  void'(queue_bad_with_copy(0, frame, 0, 300, 40));
  wait_lines();
  wait_cycles(200);
  if (decisions.size() != first_index)
    fail($sformatf("%0d decisions left during the stall", decisions.size() - first_index));
  dec_backpressure = 0;
  wait_quiet();

  // Every live decision of the model leaves, each once
  live_model_decisions(stall_number, expected);
  made = model.decision_number - stall_number;
  if (made <= 16 || expected.size() > 16)
    fail($sformatf(
         "%0d decisions made and %0d live, the case needs more than 16 and at most 16",
         made,
         expected.size()
         ));
  foreach (expected[i])
    remaining[expected[i]] = remaining.exists(expected[i]) ? remaining[expected[i]] + 1 : 1;
  sent = 0;
  for (int d = first_index; d < decisions.size(); d++) begin
    bit [63:0] key;
    if (decisions[d].cancelled) continue;
    key = {
      2'd1,
      6'(decisions[d].spread),
      decisions[d].direction,
      decisions[d].price,
      decisions[d].quantity
    };
    if (remaining.exists(key) && remaining[key] > 0) remaining[key]--;
    else
      fail($sformatf(
           "decision %0d of spread %0d is not a live one", decisions[d].number, decisions[d].spread
           ));
    sent++;
  end
  foreach (remaining[key])
    if (remaining[key] > 0)
      fail($sformatf("live decision of spread %0d direction %0d lost", key[61:56], key[55]));

  reg_read(16'(RFT_REG_COUNTER_BASE + 4 * RFT_CNT_DECISION_DROPPED), dropped);
  reg_read(16'(RFT_REG_COUNTER_BASE + 4 * RFT_CNT_COALESCED), coalesced);
  if (dropped != 0) fail($sformatf("%0d decisions dropped", dropped));
  if (coalesced != 0) fail($sformatf("%0d jobs coalesced", coalesced));
  $display("SQUASH %s seed=%0d: %0d decisions made, %0d live, %0d sent", test_name, seed, made,
           expected.size(), sent);
  check_all();
endtask

// A snapshot frame of one instrument from a given book
function automatic rft_tb_frame book_snapshot(int instrument, bit [31:0] seq, gen_side_t book[2]);
  rft_tb_frame frame;
  int bids;
  int asks;
  bids = book[0].count;
  asks = book[1].count;
  frame = new;
  frame.dst_port = 16'(SNAP_PORT + stim.inst_channel[instrument]);
  frame.vlan = urand(0, 1);
  frame.add(
      make_msg(
      RFT_OP_SNAP_HEADER, 0, 0, instrument, seq, 0, {16'd0, 8'(bids), 8'(asks)}, bids + asks == 0));
  for (int side = 0; side < 2; side++)
  for (int k = 0; k < book[side].count; k++)
  frame.add(make_msg(
            RFT_OP_SNAP_LEVEL,
            side[0],
            k,
            instrument,
            seq,
            book[side].price[k],
            book[side].quantity[k],
            side == 1 ? k == asks - 1 : asks == 0 && k == bids - 1
            ));
  return frame;
endfunction

function automatic longint last_beat_cycle(rft_tb_sent rec);
  return rec.first_cycle + longint'((rec.bytes.size() + 7) / 8) - 1;
endfunction

function automatic bit stale_bit(bit [31:0] words[8], int instrument);
  return words[instrument/32][instrument%32];
endfunction

task automatic read_stale(output bit [31:0] words[8]);
  for (int w = 0; w < 8; w++) reg_read(16'(RFT_REG_STALE_BASE + 4 * w), words[w]);
endtask

// Channel 3 carries 64 instruments: 12 to 15 from the generator and 60 more with their own
// books. A gap expiry makes them all stale, the 60 buffer two messages each and then 12 to 15
// buffer 256 each, after which all 64 snapshots arrive back to back.
task automatic test_snap64();
  localparam int CHANNEL = 3;
  localparam int BIG_FIRST = 12;
  localparam int EXTRA_FIRST = 16;
  localparam int EXTRAS = 60;
  gen_side_t extra_book[EXTRAS][2];
  gen_side_t saved[4][2];
  rft_tb_sent big_recs[4];
  longint valid_cycle[4];
  bit [31:0] snapshot_seq;
  bit [31:0] words[8];
  bit [31:0] data;
  longint start;
  bit all_valid;

  configure(1);
  reg_write(RFT_REG_GAP_TIMEOUT, 400);
  for (int j = 0; j < EXTRAS; j++)
    reg_write(16'(RFT_REG_INSTRUMENT_BASE + 4 * (EXTRA_FIRST + j)), 32'h100 | CHANNEL);
  start_books();

  // The 60 start from their own snapshots
  for (int j = 0; j < EXTRAS; j++) begin
    int base;
    base = 3000 + 30 * j;
    for (int side = 0; side < 2; side++) begin
      extra_book[j][side].count = 3;
      for (int k = 0; k < 10; k++) begin
        extra_book[j][side].price[k] = side ? base + 1 + 2 * k : base - 1 - 2 * k;
        extra_book[j][side].quantity[k] = (k < 3) ? urand(1, 40) : 0;
      end
    end
    void'(stim.queue_frame(
        LINE_SNAP, book_snapshot(EXTRA_FIRST + j, stim.next_seq[CHANNEL] - 1, extra_book[j]), 0, 2
    ));
  end
  wait_quiet();
  stim.queue_event(CHANNEL, 3);
  wait_quiet();
  read_stale(words);
  for (int j = 0; j < EXTRAS; j++)
    if (stale_bit(words, EXTRA_FIRST + j))
      fail($sformatf("instrument %0d stale after its first snapshot", EXTRA_FIRST + j));

  // Both lines lose a message, and the gap expires
  stim.next_seq[CHANNEL] += 1;
  stim.queue_event(CHANNEL, 2);
  wait_lines();
  start = now;
  do reg_read(RFT_REG_STALE_BASE, data); while (!data[BIG_FIRST] && now - start < 3000);
  if (!data[BIG_FIRST]) fail("the gap of channel 3 never expired");
  wait_quiet();

  // The pool takes the 120 messages of the 60 first, and the 1,024 of the four then push
  // them out. F rises to the last of the 120, which is the S of every snapshot below.
  for (int f = 0; f < 3; f++) begin
    rft_tb_frame frame;
    frame = stim.incr_frame(CHANNEL);
    for (int k = 0; k < 40; k++) begin
      int j;
      bit side;
      j = 20 * f + k / 2;
      side = k % 2;
      extra_book[j][side].quantity[0] = urand(1, 40);
      frame.add(make_msg(
                RFT_OP_CHANGE,
                side,
                0,
                EXTRA_FIRST + j,
                stim.next_seq[CHANNEL]++,
                extra_book[j][side].price[0],
                extra_book[j][side].quantity[0],
                k == 39
                ));
    end
    stim.queue_pair(frame, 3);
  end
  wait_quiet();
  snapshot_seq = stim.next_seq[CHANNEL] - 1;
  for (int b = 0; b < 4; b++) saved[b] = stim.gen_book[BIG_FIRST+b];
  for (int f = 0; f < 32; f++) begin
    rft_tb_frame frame;
    frame = stim.incr_frame(CHANNEL);
    for (int k = 0; k < 32; k++) frame.add(stim.gen_random_op(BIG_FIRST + k % 4, k == 31));
    stim.queue_pair(frame, 3);
  end
  wait_quiet();

  // All 64 snapshots back to back, the four with 256 buffered first
  for (int b = 0; b < 4; b++)
    big_recs[b] = stim.queue_frame(LINE_SNAP, book_snapshot(BIG_FIRST + b, snapshot_seq, saved[b]));
  for (int j = 0; j < EXTRAS; j++)
    void'(stim.queue_frame(LINE_SNAP, book_snapshot(EXTRA_FIRST + j, snapshot_seq, extra_book[j])));

  foreach (valid_cycle[b]) valid_cycle[b] = -1;
  start = now;
  do begin
    reg_read(RFT_REG_STALE_BASE, data);
    for (int b = 0; b < 4; b++)
    if (valid_cycle[b] < 0 && big_recs[b].started && !data[BIG_FIRST+b]) valid_cycle[b] = now;
  end while (data[BIG_FIRST+:4] != 0 && now - start < 30000);
  for (int b = 0; b < 4; b++) begin
    if (valid_cycle[b] < 0) begin
      fail($sformatf("instrument %0d never valid after its snapshot", BIG_FIRST + b));
      continue;
    end
    $display("WORST %s seed=%0d build=%s instrument=%0d buffered=256 snapshot_to_valid=%0d",
             test_name, seed, CFG.ratio_build ? "ratio" : "calendar", BIG_FIRST + b,
             valid_cycle[b] - last_beat_cycle(big_recs[b]));
  end

  // The first of the four has nothing ahead of it, so it must meet the recovery target. The
  // later ones wait for the replays before them and are only reported.
  if (valid_cycle[0] >= 0) begin
    longint first_latency;
    first_latency = valid_cycle[0] - last_beat_cycle(big_recs[0]);
    if (first_latency > 600)
      fail($sformatf(
           "first instrument with 256 buffered incrementals valid after %0d cycles", first_latency
           ));
  end

  wait_lines();
  start = now;
  do begin
    read_stale(words);
    all_valid = 1;
    for (int i = BIG_FIRST; i < EXTRA_FIRST + EXTRAS; i++) if (stale_bit(words, i)) all_valid = 0;
  end while (!all_valid && now - start < 30000);
  for (int i = BIG_FIRST; i < EXTRA_FIRST + EXTRAS; i++)
    if (stale_bit(words, i)) fail($sformatf("instrument %0d stale after the snapshots", i));
  reg_read(16'(RFT_REG_COUNTER_BASE + 4 * RFT_CNT_SNAP_NO_ROOM), data);
  if (data != 0) fail($sformatf("%0d snapshot frames dropped for lack of room", data));
  stim.queue_event(CHANNEL, 2);
  check_all();
endtask

task automatic wait_classified(rft_tb_sent rec, int count);
  while (rec.next_msg < count) @(posedge clk);
endtask

task automatic wait_ended(rft_tb_sent rec);
  while (!rec.ended) @(posedge clk);
endtask

// Decisions of spreads that use the instrument, sent from decision index first on
function automatic int decisions_on(int instrument, int first, longint end_cycle);
  int count;
  count = 0;
  for (int d = first; d < decisions.size(); d++)
  if (decisions[d].cycle < end_cycle && !decisions[d].cancelled && model.spread_uses(
          decisions[d].spread, instrument
      ))
    count++;
  return count;
endfunction

// Level 0 quantities of the sides that spread 0 sells on, so that its sell quantity follows
// the bid of instrument 0
task automatic open_spread0_sell();
  rft_msg_t msgs[$];
  msgs.push_back(stim.op_msg(RFT_OP_CHANGE, 1, 1, 0, stim.gen_book[1][1].price[0], 40, 1));
  send_frame(0, msgs);
  msgs.delete();
  msgs.push_back(stim.op_msg(RFT_OP_CHANGE, 0, 0, 0, stim.gen_book[0][0].price[0], 40, 1));
  send_frame(0, msgs);
endtask

// Instrument 1 is valid when line A's copy of a message for it fails the integrity check inside
// an open frame. A snapshot from before that message must be refused while the failed entry is
// in the journal. Line B's copy then arrives with the next message, and A's frame ends bad.
task automatic test_snapshot_over_failed();
  configure(1);
  reg_write(RFT_REG_DURATION_LIMIT, 3000);
  start_books();
  for (int round = 0; round < 2; round++) begin
    rft_tb_frame good;
    rft_tb_frame bad;
    rft_tb_sent bad_rec;
    rft_tb_sent snap_rec;
    rft_msg_t msg;
    rft_msg_t broken;
    gen_side_t old_book[2];
    bit [31:0] snapshot_seq;
    bit [31:0] data;

    stim.queue_event(0, 2);
    wait_quiet();
    old_book = stim.gen_book[1];
    snapshot_seq = stim.next_seq[0] - 1;

    msg = stim.op_msg(RFT_OP_CHANGE, 1, round[0], 0, stim.gen_book[1][round[0]].price[0],
                      urand(1, 40), 1);
    broken = msg;
    broken.quantity = 0;
    good = stim.incr_frame(0);
    good.add(msg);
    good.add(stim.gen_random_op(1, 1));
    bad = new;
    bad.vlan = good.vlan;
    bad.dst_port = good.dst_port;
    bad.add(broken);
    bad.add(good.msgs[1]);

    // The second message of A's copy is in its last beat, so it is never classified
    stim.align_lines();
    bad_rec = stim.queue_frame(0, bad, 1, 0, 0, 900);
    wait_classified(bad_rec, 1);
    wait_cycles(20);
    reg_read(RFT_REG_STALE_BASE, data);
    if (!data[1]) fail("the failed message did not make instrument 1 stale");
    snap_rec = stim.queue_frame(LINE_SNAP, book_snapshot(1, snapshot_seq, old_book));
    wait_ended(snap_rec);
    wait_cycles(60);
    expect_counter(RFT_CNT_SNAP_REJECTED_JOURNAL, "snapshot over a failed entry");
    void'(stim.queue_frame(1, good));
    wait_lines();
    wait_quiet();
    check_books();
    check_ladders();
  end
  stim.queue_event(0, 2);
  check_all();
endtask

// Instrument 1 is stale when line A's open frame buffers three messages for it. A snapshot at
// the third passes and its S is kept. A's frame ends bad, and line B's copies are then held
// without touching the book. A double-bit error in the mirrors makes the instrument stale
// again while B's frame is open, so a snapshot from before the held entries is refused. Once
// B's frame ends good, the held entries retire into the pool, and the same snapshot replays them.
task automatic test_held_entry_replay();
  rft_tb_frame frame_a;
  rft_tb_frame frame_b;
  rft_tb_sent rec_a;
  rft_tb_sent rec_b;
  rft_tb_sent snap_rec;
  rft_msg_t held[5];
  gen_side_t old_book[2];
  gen_side_t new_book[2];
  bit [31:0] old_seq;
  bit [31:0] new_seq;
  bit [31:0] data;

  configure(1);
  reg_write(RFT_REG_DURATION_LIMIT, 4000);
  enable_fillers();
  start_books();
  make_stale(1);
  old_book = stim.gen_book[1];
  old_seq  = stim.next_seq[0] - 1;
  for (int k = 0; k < 3; k++) held[k] = stim.gen_random_op(1, k == 2);
  new_book = stim.gen_book[1];
  new_seq  = stim.next_seq[0] - 1;
  held[3]  = filler_msg(0, 0);
  held[4]  = filler_msg(0, 1);

  // A buffers the three, and the snapshot at the third commits while A is open
  frame_a  = stim.incr_frame(0);
  foreach (held[k]) frame_a.add(held[k]);
  stim.align_lines();
  rec_a = stim.queue_frame(0, frame_a, 1, 0, 0, 400);
  wait_classified(rec_a, 3);
  snap_rec = stim.queue_frame(LINE_SNAP, book_snapshot(1, new_seq, new_book));
  wait_ended(snap_rec);
  wait_cycles(40);
  reg_read(RFT_REG_STALE_BASE, data);
  if (data[1]) fail("snapshot with S at the last buffered message did not make instrument 1 valid");
  wait_ended(rec_a);
  wait_cycles(40);

  // B's copies come after the rollback. The trigger on instrument 3 runs the job of spread 1,
  // which reads instrument 1 from a mirror.
  frame_b = stim.incr_frame(0);
  foreach (held[k]) frame_b.add(held[k]);
  for (int k = 0; k < 16; k++) frame_b.add(filler_msg(0, k == 15));
  frame_b.add(stim.op_msg(RFT_OP_CHANGE, 3, 0, 0, stim.gen_book[3][0].price[0], urand(1, 40), 1));
  for (int k = 0; k < 8; k++) frame_b.add(filler_msg(0, k == 7));
  frame_b.add(stim.gen_random_op(1, 1));
  frame_b.add(filler_msg(0, 0));
  frame_b.add(filler_msg(0, 1));
  rec_b = stim.queue_frame(1, frame_b, 0, 0, 0, 900);
  wait_classified(rec_b, 3);
  wait_cycles(30);
  for (int copy = 1; copy < 4; copy++) flip_double(copy, urand(0, 1), 1);
  model_sync();
  model.ecc_uncorrectable(1);
  wait_classified(rec_b, 32);
  wait_cycles(30);
  reg_read(RFT_REG_STALE_BASE, data);
  if (!data[1]) fail("the mirror error did not make instrument 1 stale");

  // Refused while the held entries are in the journal
  snap_rec = stim.queue_frame(LINE_SNAP, book_snapshot(1, old_seq, old_book));
  wait_ended(snap_rec);
  wait_cycles(60);
  if (rec_b.ended) fail("line B's frame ended before the second snapshot was decided");
  expect_counter(RFT_CNT_SNAP_REJECTED_JOURNAL, "snapshot with held entries in the journal");
  wait_lines();
  wait_quiet();
  check_books();

  // Replayed from the pool
  void'(stim.queue_frame(LINE_SNAP, book_snapshot(1, old_seq, old_book)));
  wait_quiet();
  reg_read(RFT_REG_STALE_BASE, data);
  if (data[1]) fail("instrument 1 stale after the snapshot that replays the held entries");
  stim.queue_event(0, 2);
  check_all();
endtask

// A replay makes instrument 1 valid between two messages of one event on instrument 0. Spread
// 0 uses both, is marked by the first message and must wait for the event's end. Its sell
// quantity follows the bid of instrument 0, so a job in the middle shows as a decision the
// model does not have.
task automatic test_replay_mid_event();
  configure(1);
  reg_write(RFT_REG_DURATION_LIMIT, 3000);
  start_books();
  open_spread0_sell();
  for (int round = 0; round < 3; round++) begin
    rft_tb_frame event_frame;
    rft_tb_frame buffered;
    rft_tb_sent rec;
    rft_tb_sent snap_rec;
    gen_side_t old_book[2];
    bit [31:0] old_seq;
    bit [31:0] data;
    longint valid_cycle;
    int first;

    make_stale(1);
    old_book = stim.gen_book[1];
    old_seq  = stim.next_seq[0] - 1;
    buffered = stim.incr_frame(0);
    for (int k = 0; k < 4 * (round + 1); k++)
    buffered.add(
        stim.op_msg(
        RFT_OP_CHANGE, 1, 0, 0, stim.gen_book[1][0].price[0], urand(1, 40), k == 4 * round + 3));
    stim.queue_pair(buffered, 3);
    wait_quiet();

    event_frame = stim.incr_frame(0);
    event_frame.add(stim.op_msg(RFT_OP_CHANGE, 0, 0, 0, stim.gen_book[0][0].price[0], 3 + round, 0
                    ));
    event_frame.add(stim.op_msg(RFT_OP_CHANGE, 0, 0, 0, stim.gen_book[0][0].price[0], 20 + round, 1
                    ));
    stim.align_lines();
    rec = stim.queue_frame(0, event_frame, 0, 0, 0, 500);
    void'(stim.queue_frame(1, event_frame, 0, 3, 0, 500));
    wait_classified(rec, 1);
    first = decisions.size();
    snap_rec = stim.queue_frame(LINE_SNAP, book_snapshot(1, old_seq, old_book));
    wait_ended(snap_rec);
    do reg_read(RFT_REG_STALE_BASE, data); while (data[1] && !rec.ended);
    valid_cycle = now;
    if (data[1]) fail($sformatf("round %0d: instrument 1 not valid inside the event", round));
    wait_ended(rec);
    if (decisions_on(0, first, now) > 0)
      fail($sformatf("round %0d: a spread of instrument 0 decided inside its event", round));
    if (verbose)
      $display("[%0d] instrument 1 valid %0d cycles before the event end", now, now - valid_cycle);
    wait_lines();
    wait_quiet();
    check_ladders();
  end
  check_all();
endtask

// An event on instrument 0 starts in a good frame and ends in the next one, which ends bad.
// The rollback leaves channel 0 inside the event, so the spreads that the bad frame's event end
// queued, and those whose jobs carried its tag, must wait for the good copy's event end.
task automatic test_rollback_mid_event();
  configure(1);
  enable_fillers();
  start_books();
  open_spread0_sell();
  for (int round = 0; round < 4; round++) begin
    rft_tb_frame opening;
    rft_tb_frame closing;
    rft_tb_frame bad;
    rft_tb_sent bad_rec;
    rft_tb_sent copy_rec;
    int bad_line;
    int first;

    bad_line = round % 2;
    opening  = stim.incr_frame(0);
    opening.add(stim.op_msg(RFT_OP_CHANGE, 0, 0, 0, stim.gen_book[0][0].price[0], 2 + round, 0));
    stim.queue_pair(opening, 3);
    wait_lines();
    wait_cycles(60);

    // The end-of-event message is the last one classified before the verdict, either two beats
    // before a long frame's end or ahead of a filler in a MAC-bad frame
    closing = stim.incr_frame(0);
    closing.vlan = 0;
    closing.add(stim.op_msg(RFT_OP_CHANGE, 0, 0, 0, stim.gen_book[0][0].price[0], 30 + round, 1));
    bad = new;
    bad.vlan = 0;
    bad.dst_port = closing.dst_port;
    bad.add(closing.msgs[0]);
    if (round < 2) begin
      bad.extra_bytes = 16;
    end else begin
      closing.add(filler_msg(0, 1));
      bad.add(closing.msgs[1]);
    end
    stim.align_lines();
    bad_rec = stim.queue_frame(bad_line, bad, round >= 2);
    stim.pad_line(1 - bad_line, stim.line_q[bad_line].size() + 40);
    copy_rec = stim.queue_frame(1 - bad_line, closing);
    wait_ended(bad_rec);
    first = decisions.size();
    while (!copy_rec.started) @(posedge clk);
    if (decisions_on(0, first, now) > 0)
      fail($sformatf(
           "round %0d: a spread of instrument 0 decided between the rollback and the event end",
           round
           ));
    wait_lines();
    wait_quiet();
    check_ladders();
  end
  check_all();
endtask

// Instrument 1 is stale and line A's open frame buffers three messages for it, with line B's
// copies as shadows. A snapshot from before them commits while the frame is open, and the
// replay goes on into the journal, so the instrument is valid before the frame ends. In round
// 0 the frames end good and the converted entries retire as final. In round 1 line A's frame
// ends bad, the undo of a converted entry makes the instrument stale again, and B's copies are
// buffered by the redo.
task automatic test_replay_into_journal();
  configure(1);
  reg_write(RFT_REG_DURATION_LIMIT, 3000);
  enable_fillers();
  start_books();
  for (int round = 0; round < 2; round++) begin
    rft_tb_frame frame;
    rft_tb_sent rec_a;
    rft_tb_sent rec_b;
    rft_tb_sent snap_rec;
    gen_side_t old_book[2];
    bit [31:0] old_seq;
    bit [31:0] data;

    make_stale(1);
    old_book = stim.gen_book[1];
    old_seq = stim.next_seq[0] - 1;
    frame = stim.incr_frame(0);
    for (int k = 0; k < 3; k++) frame.add(stim.gen_random_op(1, k == 2));
    frame.add(filler_msg(0, 0));
    frame.add(filler_msg(0, 1));
    stim.align_lines();
    rec_a = stim.queue_frame(0, frame, round == 1, 0, 0, 500);
    rec_b = stim.queue_frame(1, frame, 0, 20, 0, 600);
    wait_classified(rec_b, 3);
    snap_rec = stim.queue_frame(LINE_SNAP, book_snapshot(1, old_seq, old_book));
    wait_ended(snap_rec);
    do reg_read(RFT_REG_STALE_BASE, data); while (data[1] && !rec_a.ended);
    if (data[1]) fail($sformatf("round %0d: instrument 1 not valid before its frame ended", round));
    wait_lines();
    wait_quiet();
    check_books();
    if (round == 1) recover(1);
    stim.queue_event(0, 3);
    wait_quiet();
    check_ladders();
  end
  check_all();
endtask

// Instrument 1 is stale and line A's open frame buffers three messages for it, the first of
// which deletes its best bid or ask, with line B's copies as shadows. A snapshot at the third commits
// while both frames are open and its S is kept. A's frame ends bad, and the redo of B's shadows
// must hold them without touching the book, so the delete is not applied a second time.
task automatic test_snapshot_kept_redo();
  configure(1);
  reg_write(RFT_REG_DURATION_LIMIT, 3000);
  enable_fillers();
  start_books();
  for (int round = 0; round < 2; round++) begin
    rft_tb_frame frame;
    rft_tb_sent rec_a;
    rft_tb_sent rec_b;
    rft_tb_sent snap_rec;
    bit [31:0] data;
    int best;

    make_stale(1);
    frame = stim.incr_frame(0);
    best  = stim.gen_book[1][round[0]].price[0];
    frame.add(stim.op_msg(RFT_OP_DELETE, 1, round[0], 0, best, 0, 0));
    for (int k = 0; k < 2; k++) frame.add(stim.gen_random_op(1, k == 1));
    frame.add(filler_msg(0, 0));
    frame.add(filler_msg(0, 1));
    stim.align_lines();
    rec_a = stim.queue_frame(0, frame, 1, 0, 0, 400);
    rec_b = stim.queue_frame(1, frame, 0, 20, 0, 500);
    wait_classified(rec_b, 3);
    snap_rec =
        stim.queue_frame(LINE_SNAP, book_snapshot(1, stim.next_seq[0] - 3, stim.gen_book[1]));
    wait_ended(snap_rec);
    wait_cycles(40);
    reg_read(RFT_REG_STALE_BASE, data);
    if (data[1]) fail($sformatf("round %0d: snapshot at the third message refused", round));
    wait_lines();
    wait_quiet();
    check_books();
    stim.queue_event(0, 3);
    wait_quiet();
    check_ladders();
  end
  check_all();
endtask

// Random traffic with faults of every kind together: bad frame ends, header drops, frames lost
// on one line, messages lost on both lines until the gap expires, and single- and double-bit
// errors in the master book rows. Every iteration sends one event.
task automatic test_random_faults(int count);
  longint gap_deadline[RFT_CHANNELS_MAX];
  bit stale_pending[USED_INSTRUMENTS];
  int gaps;
  int singles;
  int doubles;
  int bad_ends;
  int read_only_writes;

  configure(1);
  reg_write(RFT_REG_GAP_TIMEOUT, 300);
  start_books();
  dec_backpressure = 20;
  ladder_backpressure = 20;
  foreach (gap_deadline[c]) gap_deadline[c] = -1;
  foreach (stale_pending[i]) stale_pending[i] = 0;
  gaps = 0;
  singles = 0;
  doubles = 0;
  bad_ends = 0;
  read_only_writes = 0;

  for (int iteration = 0; iteration < count; iteration++) begin
    int channel;
    int choice;
    int open_channels[$];
    bit any_gap;

    // Channels whose gap has expired get their instruments back
    open_channels.delete();
    any_gap = 0;
    for (int c = 0; c < RFT_CHANNELS_MAX; c++) begin
      if (gap_deadline[c] >= 0 && now >= gap_deadline[c]) begin
        wait_lines();
        for (int i = 4 * c; i < 4 * c + 4; i++) begin
          recover(i);
          stale_pending[i] = 0;
        end
        gap_deadline[c] = -1;
      end
      if (gap_deadline[c] >= 0) any_gap = 1;
      else open_channels.push_back(c);
    end
    if (open_channels.size() == 0) begin
      wait_cycles(50);
      continue;
    end
    channel = open_channels[urand(0, open_channels.size()-1)];

    // One event
    choice  = urand(0, 99);
    if (choice < 65) begin
      stim.queue_event(channel, urand(1, 4), urand(-20, 20));
    end else if (choice < 80) begin
      bad_end_case(urand(0, 4), urand(-10, 30), channel);
      bad_ends++;
    end else if (choice < 90 || any_gap) begin
      rft_tb_frame frame;
      frame = stim.incr_frame(channel);
      frame.add(stim.gen_random_op(4 * channel + urand(0, 3), 1));
      stim.align_lines();
      void'(stim.queue_frame(urand(0, 1), frame, 0, 0, 3));
    end else begin
      header_case(urand(0, 15));
    end

    // At most one fault with it
    choice = urand(0, 99);
    if (choice < 4 && open_channels.size() > 1) begin
      stim.next_seq[channel] += 1;
      stim.queue_event(channel, urand(1, 3), urand(-4, 4));
      wait_lines();
      gap_deadline[channel] = now + 300 + 200;
      gaps++;
    end else if (choice < 14) begin
      int row;
      bit side;
      row  = 4 * channel + urand(0, 3);
      side = urand(0, 1);
      wait_lines();
      wait_cycles(40);
      model_sync();
      if (!model.is_stale(row) && stim.gen_book[row][side].count > 0) begin
        rft_tb_frame frame;
        if (choice < 11) begin
          flip_book(0, side, row, 72 * live_level(row, side) + ecc_bit(urand(0, 2)));
          model.ecc_corrected(row);
          singles++;
        end else begin
          flip_double(0, side, row);
          model.ecc_uncorrectable(row);
          stale_pending[row] = 1;
          doubles++;
        end

        // An update of the flipped side reads the row
        frame = stim.incr_frame(channel);
        frame.add(stim.op_msg(
                  RFT_OP_CHANGE, row, side, 0, stim.gen_book[row][side].price[0], urand(1, 40), 1));
        stim.queue_pair(frame, urand(0, 4));
      end
    end

    // Writes into the read-only sequence, counter and stale views must be ignored
    if (urand(0, 49) == 0) begin
      bit [15:0] bases[3] = '{RFT_REG_SEQ_BASE, RFT_REG_COUNTER_BASE, RFT_REG_STALE_BASE};
      reg_write(16'(bases[urand(0, 2)] + 4 * urand(0, 7)), $urandom);
      read_only_writes++;
    end

    // Rows made stale by a double-bit error come back by snapshot now and then
    if (urand(0, 19) == 0) begin
      wait_lines();
      wait_cycles(40);
      foreach (stale_pending[i])
      if (stale_pending[i] && gap_deadline[stim.inst_channel[i]] < 0) begin
        recover(i);
        stale_pending[i] = 0;
      end
    end
    wait_cycles(urand(0, 40));
  end

  // Recover what is left, then compare everything
  wait_lines();
  for (int c = 0; c < RFT_CHANNELS_MAX; c++) begin
    while (gap_deadline[c] >= 0 && now < gap_deadline[c]) @(posedge clk);
    if (gap_deadline[c] >= 0) for (int i = 4 * c; i < 4 * c + 4; i++) stale_pending[i] = 1;
  end
  foreach (stale_pending[i]) if (stale_pending[i]) recover(i);
  $display("FAULTS %s seed=%0d: %0d events, %0d bad ends, %0d gaps", test_name, seed, count,
           bad_ends, gaps);
  $display("FAULTS %s seed=%0d: %0d single and %0d double bit flips, %0d read-only writes",
           test_name, seed, singles, doubles, read_only_writes);
  check_all();
endtask

// Rounds in which a rollback of one line's bad frame redoes the other line's shadows of its
// copy while the copy is still open. Each round sends twelve messages on channel 0, and the
// copy's last message waits in its last beat until long after the rollback. In a lag round the
// bad frame leads and the copy follows 10 or 12 cycles behind, so that with 12 one copy message
// completes in the cycle of the bad tlast beat. In a partly round the copy delivers the first
// two messages and then falls 15 cycles behind. A twice round has two bad frames on the other
// line, each leading the copy by 10 cycles, and an early round is a lag round whose bad frame
// is held open while a snapshot replays its entries. In a stale round instrument 1 is stale at
// every rollback, so the walk buffers the copy's messages, and a snapshot from before them
// replays them while the copy is still open.
localparam int COPY_LAG = 0;
localparam int COPY_PARTLY = 1;
localparam int COPY_TWICE = 2;
localparam int COPY_EARLY = 3;
localparam int COPY_MESSAGES = 12;
localparam int COPY_SECOND = 160;

int copy_rounds = 0;
int copy_decisions = 0;
int copy_wrong_tags = 0;

// Copy of some of the messages: 0 as they are, 1 quantities raised by 50, 2 other quantities
function automatic rft_tb_frame copy_frame(rft_msg_t msgs[$], int first, int count, int change);
  rft_tb_frame frame;
  frame = plain_frame(0);
  for (int k = first; k < first + count; k++) begin
    rft_msg_t msg;
    msg = msgs[k];
    if (msg.op != RFT_OP_DELETE && change == 1) msg.quantity = msg.quantity + 50;
    if (msg.op != RFT_OP_DELETE && change == 2) msg.quantity = msg.quantity % 40 + 1;
    frame.add(msg);
  end
  return frame;
endfunction

// A frame whose first beat goes out at the given position of the line queue, with idle cycles
// after the listed beats
function automatic rft_tb_sent place_spaced(int line, int first_beat, rft_tb_frame frame,
                                            bit mac_bad, int gaps[int]);
  rft_tb_sent rec;
  int span;
  if (stim.line_q[line].size() > first_beat)
    stim.error($sformatf("line %0d is busy at beat %0d of its queue", line, first_beat));
  stim.pad_line(line, first_beat);
  rec = new;
  rec.line = line;
  rec.mac_bad = mac_bad;
  frame.build(rec.bytes);
  rec.ip_offset = frame.vlan ? 18 : 14;
  span = (rec.bytes.size() + 7) / 8;
  foreach (gaps[i]) span += gaps[i];
  rec.timed_out = (span - 1 >= int'(stim.duration_limit[15:0]));
  stim.sent[stim.sent_count] = rec;
  frame_beats(stim.line_q[line], rec.bytes, stim.sent_count, mac_bad, gaps);
  stim.sent_count++;
  return rec;
endfunction

function automatic longint spaced_end(rft_tb_sent rec, int gaps[int]);
  longint last;
  last = rec.first_cycle + longint'((rec.bytes.size() + 7) / 8) - 1;
  foreach (gaps[i]) last += longint'(gaps[i]);
  return last;
endfunction

function automatic bit tag_listed(bit [7:0] tag, int tags[$]);
  foreach (tags[i]) if (int'(tag) == tags[i]) return 1;
  return 0;
endfunction

// Decisions that left after the first bad end and no later than the copy's tlast beat, other
// than those of the bad frames. Each came from a job that started while the copy was open and
// its messages were in the books, so it carries the copy's tag for its line, and it is
// cancelled exactly when the copy ends bad. The model's decisions of that span must agree.
task automatic check_copy_tags(string what, int first_index, int copy_line, int copy_tag,
                               bit copy_good, longint window_start, longint window_end,
                               int bad_tags[$]);
  int count;
  longint offset;
  rft_model_decision_t records[$];
  count = 0;
  for (int d = first_index; d < decisions.size(); d++) begin
    bit [7:0] tag;
    bit [7:0] other;
    if (decisions[d].cycle <= window_start || decisions[d].cycle > window_end) continue;
    tag   = copy_line ? decisions[d].tag_b : decisions[d].tag_a;
    other = copy_line ? decisions[d].tag_a : decisions[d].tag_b;
    if (tag_listed(other, bad_tags)) continue;
    count++;
    if (int'(tag) != copy_tag) begin
      copy_wrong_tags++;
      fail($sformatf("%s: decision %0d at %0d (spread %0d dir %0d) has line %s tag %0d, the open copy's is %0d",
                     what, decisions[d].number, decisions[d].cycle, decisions[d].spread,
                     decisions[d].direction, copy_line ? "B" : "A", tag, copy_tag));
    end
    if (!copy_good && !decisions[d].cancelled)
      fail($sformatf("%s: decision %0d at %0d survives the retract of the copy", what,
                     decisions[d].number, decisions[d].cycle));
    if (copy_good && decisions[d].cancelled)
      fail($sformatf("%s: decision %0d at %0d of the good copy was cancelled", what,
                     decisions[d].number, decisions[d].cycle));
  end
  copy_decisions += count;
  if (count == 0) fail($sformatf("%s: no decision while the copy was open", what));
  if (verbose) $display("[%0d] %s: %0d decisions while the copy was open", now, what, count);

  // The model decides at once, in the cycle of the event end, bad end or snapshot end
  model_sync();
  model.flush();
  offset = now - longint'(model.now);
  foreach (model_decisions[i]) records.push_back(model_decisions[i]);
  foreach (model.decisions[i]) records.push_back(model.decisions[i]);
  foreach (records[i]) begin
    bit [7:0] tag;
    bit [7:0] other;
    longint made;
    made = longint'(records[i].made) + offset;
    if (made < window_start || made >= window_end) continue;
    tag   = copy_line ? records[i].tags.tag_b : records[i].tags.tag_a;
    other = copy_line ? records[i].tags.tag_a : records[i].tags.tag_b;
    if (tag_listed(other, bad_tags)) continue;
    if (int'(tag) != copy_tag)
      fail($sformatf("%s: model decision %0d made at %0d has line %s tag %0d, the open copy's is %0d",
                     what, records[i].number, made, copy_line ? "B" : "A", tag, copy_tag));
  end
endtask

task automatic wait_rollback_done();
  bit [31:0] status;
  do reg_read(RFT_REG_STATUS, status); while (status[0]);
endtask

// Snapshot of instrument 1 from before the round's messages, decided and replayed while the
// copy is open
task automatic replay_while_open(string what, bit [31:0] seq, gen_side_t book[2],
                                 longint must_end);
  rft_tb_sent snap_rec;
  bit [31:0] data;
  snap_rec = stim.queue_frame(LINE_SNAP, book_snapshot(1, seq, book));
  wait_ended(snap_rec);
  wait_cycles(80);
  model_sync();
  if (model.is_stale(1)) fail($sformatf("%s: the model refused the snapshot at %0d", what, seq));
  reg_read(RFT_REG_STALE_BASE, data);
  if (data[1]) fail($sformatf("%s: instrument 1 stale after the snapshot at %0d", what, seq));
  if (now >= must_end)
    stim.error($sformatf("%s: the snapshot was replayed at %0d, not before %0d", what, now,
                         must_end));
endtask

task automatic open_copy_round(string what, int kind, int copy_line, int lag, bit stale,
                               bit copy_good);
  rft_msg_t good[$];
  rft_tb_frame copy;
  rft_tb_sent copy_rec;
  rft_tb_sent bad_rec[$];
  int bad_line;
  int bad_first[$];
  int bad_count[$];
  int bad_hold[$];
  int copy_first;
  int copy_gaps[int];
  int copy_beats;
  int copy_end_position;
  int last_bad_position;
  int bad_tags[$];
  int base;
  int first_index;
  gen_side_t old_book[2];
  bit [31:0] old_seq;
  longint bad_end[$];
  longint copy_end;

  bad_line = 1 - copy_line;
  if (stale) begin
    make_stale(1);
    old_book = stim.gen_book[1];
    old_seq  = stim.next_seq[0] - 1;
  end

  // Events of three, then of two and of one, so that the channel is between events while the
  // copy waits for its last beat. All are on instrument 1 when it is stale, with their ends on
  // instrument 3 in a stale round of two bad frames.
  for (int k = 0; k < COPY_MESSAGES; k++) begin
    bit last_of_event;
    int instrument;
    last_of_event = (k % 3 == 2 && k < 9) || k >= COPY_MESSAGES - 2;
    if (!stale) instrument = urand(0, 3);
    else if (kind == COPY_TWICE && last_of_event) instrument = 3;
    else instrument = 1;
    good.push_back(stim.gen_random_op(instrument, last_of_event));
  end

  // Queue positions
  copy_beats = last_beat(COPY_MESSAGES) + 1;
  case (kind)
    COPY_PARTLY: begin
      copy_first = 0;
      copy_gaps[message_beat(1)] = 20;
      bad_first.push_back(5);
      bad_count.push_back(COPY_MESSAGES);
      bad_hold.push_back(0);
    end
    COPY_TWICE: begin
      copy_first = 10;
      copy_gaps[message_beat(5)] = COPY_SECOND - 24;
      bad_first.push_back(0);
      bad_count.push_back(6);
      bad_hold.push_back(30);
      bad_first.push_back(COPY_SECOND);
      bad_count.push_back(COPY_MESSAGES - 6);
      bad_hold.push_back(40);
    end
    default: begin
      copy_first = lag;
      bad_first.push_back(0);
      bad_count.push_back(COPY_MESSAGES);
      bad_hold.push_back(kind == COPY_EARLY ? 300 : 0);
    end
  endcase

  // The copy's last beat waits long enough for a snapshot after the last rollback
  last_bad_position = bad_first[$] + last_beat(bad_count[$]) + bad_hold[$];
  copy_end_position = copy_first + copy_beats - 1;
  foreach (copy_gaps[i]) copy_end_position += copy_gaps[i];
  copy_gaps[copy_beats-2] = last_bad_position + (stale ? 500 : 200) - copy_end_position;

  stim.align_lines();
  base = stim.line_q[0].size();
  first_index = decisions.size();
  copy = copy_frame(good, 0, COPY_MESSAGES, copy_good ? 0 : 2);
  foreach (bad_first[f]) begin
    int first;
    int gaps[int];
    first = (f == 0) ? 0 : 6;
    if (bad_hold[f] > 0) gaps[last_beat(bad_count[f])-1] = bad_hold[f];
    bad_rec.push_back(place_spaced(bad_line, base + bad_first[f],
                                   copy_frame(good, first, bad_count[f], 1), 1, gaps));
  end
  copy_rec = place_spaced(copy_line, base + copy_first, copy, !copy_good, copy_gaps);
  while (!copy_rec.started || !bad_rec[$].started) @(posedge clk);
  foreach (bad_rec[f]) begin
    int gaps[int];
    if (bad_hold[f] > 0) gaps[last_beat(bad_count[f])-1] = bad_hold[f];
    bad_end.push_back(spaced_end(bad_rec[f], gaps));
    bad_tags.push_back(bad_rec[f].tag);
  end
  copy_end = spaced_end(copy_rec, copy_gaps);
  if (verbose)
    $display("[%0d] %s: copy line %0d tag %0d ends at %0d, first bad end at %0d", now, what,
             copy_line, copy_rec.tag, copy_end, bad_end[0]);

  // A snapshot of the bad frame's buffered entries before its bad end
  if (kind == COPY_EARLY) begin
    wait_classified(copy_rec, COPY_MESSAGES - 1);
    wait_cycles(10);
    replay_while_open({what, ", before the bad end"}, old_seq, old_book, bad_end[0] - 20);
  end

  // After the last rollback the copy's messages are in the journal, and a stale round replays
  // them
  while (now <= bad_end[$] + 2) @(posedge clk);
  wait_rollback_done();
  wait_classified(copy_rec, COPY_MESSAGES - 1);
  wait_cycles(30);
  if (stale) replay_while_open({what, ", copy open"}, old_seq, old_book, copy_end - 20);
  wait_ended(copy_rec);
  wait_lines();
  wait_quiet();
  check_copy_tags(what, first_index, copy_line, copy_rec.tag, copy_good, bad_end[0], copy_end,
                  bad_tags);
  copy_rounds++;

  // The good messages after a bad copy, and instrument 1 back from a snapshot
  if (!copy_good) begin
    stim.queue_pair(copy_frame(good, 0, COPY_MESSAGES, 0), 3);
    wait_lines();
    wait_quiet();
    model_sync();
    if (model.is_stale(1)) recover(1);
  end
  check_books();
  check_ladders();
endtask

task automatic open_copy_setup();
  configure(1);
  reg_write(RFT_REG_DURATION_LIMIT, 8000);
  reg_write(RFT_REG_GAP_TIMEOUT, 100000);
  start_books();
  stim.queue_event(0, 1);
  wait_quiet();
endtask

function automatic void open_copy_summary();
  $display("OPENCOPY %s seed=%0d build=%s: %0d rounds, %0d decisions while the copy was open, %0d with another tag",
           test_name, seed, BUILD_NAME, copy_rounds, copy_decisions, copy_wrong_tags);
endfunction

// The copy ends bad, and instrument 1 is stale at every rollback
task automatic test_redo_open_tag_stale();
  open_copy_setup();
  open_copy_round("lag 10, copy on A", COPY_LAG, 0, 10, 1, 0);
  open_copy_round("lag 12, copy on B", COPY_LAG, 1, 12, 1, 0);
  open_copy_round("partly, copy on A", COPY_PARTLY, 0, 0, 1, 0);
  open_copy_round("partly, copy on B", COPY_PARTLY, 1, 0, 1, 0);
  open_copy_round("twice, copy on A", COPY_TWICE, 0, 0, 1, 0);
  open_copy_round("twice, copy on B", COPY_TWICE, 1, 0, 1, 0);
  open_copy_round("early, copy on A", COPY_EARLY, 0, 10, 1, 0);
  open_copy_round("early, copy on B", COPY_EARLY, 1, 12, 1, 0);
  open_copy_summary();
  stim.queue_event(0, 3);
  check_all();
endtask

// The copy ends good
task automatic test_redo_open_tag_good();
  open_copy_setup();
  open_copy_round("lag 10, copy on A", COPY_LAG, 0, 10, 0, 1);
  open_copy_round("lag 12, copy on B", COPY_LAG, 1, 12, 0, 1);
  open_copy_round("stale, lag 10, copy on A", COPY_LAG, 0, 10, 1, 1);
  open_copy_round("partly, copy on B", COPY_PARTLY, 1, 0, 0, 1);
  open_copy_round("stale, partly, copy on A", COPY_PARTLY, 0, 0, 1, 1);
  open_copy_round("twice, copy on A", COPY_TWICE, 0, 0, 0, 1);
  open_copy_round("stale, twice, copy on B", COPY_TWICE, 1, 0, 1, 1);
  open_copy_round("stale, early, copy on B", COPY_EARLY, 1, 12, 1, 1);
  open_copy_summary();
  stim.queue_event(0, 3);
  check_all();
endtask

task automatic run_recovery_test(string name);
  case (name)
    "retract_stall": test_retract_stall();
    "squash_room": test_squash_room();
    "snap64": test_snap64();
    "snapshot_over_failed": test_snapshot_over_failed();
    "held_entry_replay": test_held_entry_replay();
    "replay_mid_event": test_replay_mid_event();
    "rollback_mid_event": test_rollback_mid_event();
    "replay_into_journal": test_replay_into_journal();
    "snapshot_kept_redo": test_snapshot_kept_redo();
    "random_faults": test_random_faults(1000);
    "redo_open_tag_stale": test_redo_open_tag_stale();
    "redo_open_tag_good": test_redo_open_tag_good();
    default: run_cover_test(name);
  endcase
endtask
