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

task automatic run_recovery_test(string name);
  case (name)
    "retract_stall": test_retract_stall();
    "snap64": test_snap64();
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask
