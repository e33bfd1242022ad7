// Error and counter hunting tests, included in rft_tb_top

// Counters compared one by one
task automatic expect_counters(int indices[$], string what);
  bit [31:0] data;
  foreach (indices[i]) begin
    reg_read(16'(RFT_REG_COUNTER_BASE + 4 * indices[i]), data);
    model_sync();
    if (data != model.counter(indices[i]))
      fail($sformatf(
           "%s: counter %0d is %0d, model %0d", what, indices[i], data, model.counter(indices[i])));
  end
endtask

// One frame on the bad line and its good copy on the other line, started skew cycles later. The
// bad copy also carries a wrong quantity, which the rollback must take out again.
task automatic queue_bad_pair(rft_tb_frame frame, int bad_line, int cause, int skew);
  rft_tb_frame bad;
  bad = new;
  bad.vlan = frame.vlan;
  bad.dst_port = frame.dst_port;
  bad.checksum_mode = (cause == 1) ? CSUM_BAD : frame.checksum_mode;
  foreach (frame.msgs[i]) bad.add(frame.msgs[i]);
  bad.payload[19] = bad.payload[19] + 8'd50;
  if (cause == 2) bad.extra_bytes = 8;
  stim.align_lines();
  stim.pad_line(1 - bad_line, stim.line_q[1-bad_line].size() + skew);
  void'(stim.queue_frame(bad_line, bad, cause == 0));
  void'(stim.queue_frame(1 - bad_line, frame));
endtask

// The block holds a line's messages in its queue while a rollback runs, and a bad verdict that
// arrives meanwhile drops its frame's queued messages. The model classifies every message as it
// arrives, so counters 12, 13 + 14 and 15 are checked against the model's bound, and every other
// counter is compared as at the end of a test.
task automatic check_storm_counters(output int dropped);
  bit [31:0] data;
  bit [31:0] copies;
  int exact[$] = '{RFT_CNT_GAP, RFT_CNT_EXPIRY, RFT_CNT_OVERFLOW_A, RFT_CNT_OVERFLOW_B};
  for (int k = 0; k < RFT_CNT_COUNT; k++) begin
    if (timing_counter(k) || k == RFT_CNT_APPLIED || k == RFT_CNT_AHEAD || k == RFT_CNT_RETRACT)
      continue;
    reg_read(16'(RFT_REG_COUNTER_BASE + 4 * k), data);
    model_sync();
    if (data != model.counter(k))
      fail($sformatf("counter %0d is %0d, model %0d", k, data, model.counter(k)));
  end
  expect_counters(exact, "storm");
  compare_bound('{RFT_CNT_APPLIED}, "applies");
  compare_bound('{RFT_CNT_AHEAD}, "ahead messages");
  compare_bound(copy_counters, "shadows and duplicates");
  reg_read(16'(RFT_REG_COUNTER_BASE + 4 * RFT_CNT_SHADOW), copies);
  reg_read(16'(RFT_REG_COUNTER_BASE + 4 * RFT_CNT_DUPLICATE), data);
  copies += data;
  model_sync();
  dropped = int'(model.counter(RFT_CNT_SHADOW) + model.counter(RFT_CNT_DUPLICATE) - copies);
  reg_read(16'(RFT_REG_COUNTER_BASE + 4 * RFT_CNT_RETRACT), data);
  if (data != retract_beats)
    fail($sformatf("retract counter %0d, %0d retract beats sent", data, retract_beats));
  if (data != model.counter(RFT_CNT_RETRACT) - retracts_left_out())
    fail($sformatf("retract counter %0d, model %0d", data, model.counter(RFT_CNT_RETRACT)));
  check_counter_relations();
endtask

// About 220 frames back to back on line A, every one ending bad, each with its good copy on line
// B two beats later. The copies arrive while A's frame is still open, so they are shadows until
// the rollback redoes them. The bad end cycles through MAC, checksum and length, independently
// of the channel.
task automatic test_bad_copy_storm();
  int frames;
  int dropped;
  bit step;
  rft_model_retract_t retracts[$];
  int causes[3] = '{0, 1, 2};
  if (!$value$plusargs("FRAMES=%d", frames)) frames = 220;
  step = $test$plusargs("STEP");
  configure(1);
  start_books();
  for (int f = 0; f < frames; f++) begin
    rft_tb_frame frame;
    int channel;
    channel = f % 4;
    frame   = stim.incr_frame(channel);
    for (int k = 0; k < 2; k++) frame.add(stim.gen_random_op(4 * channel + urand(0, 3), k == 1));
    queue_bad_pair(frame, 0, causes[(f/4)%3], 2);

    // One frame at a time, for reducing a failure
    if (step) begin
      wait_quiet();
      check_storm_counters(dropped);
    end
  end
  wait_quiet();
  check_storm_counters(dropped);
  $display("STORM %s seed=%0d: %0d bad frames, %0d of them dropped while a rollback ran",
           test_name, seed, frames, dropped);

  // Traffic after the storm must run normally, then the end-of-test check without its counters
  for (int i = 0; i < 8; i++) stim.queue_event(i % 4, urand(1, 3), urand(-4, 4));
  wait_quiet();
  do_check_ladders();
  do_check_books();
  check_sequences();
  check_storm_counters(dropped);
  check_generator();
  model_sync();
  model.take_retracts(retracts);
  foreach (retracts[i]) model_retracts.push_back(retracts[i]);
  check_retracts();
  check_decisions();
endtask

// Frames queued as good on some line, for resending later as duplicates
typedef struct {
  rft_tb_frame frame;
  int channel;
} sent_frame_t;

sent_frame_t probe_history[$];

function automatic void remember(rft_tb_frame frame, int channel);
  sent_frame_t entry;
  entry.frame   = frame;
  entry.channel = channel;
  probe_history.push_back(entry);
  if (probe_history.size() > 16) void'(probe_history.pop_front());
endfunction

// A frame that ends bad on one line with its good copy on the other. A positive skew starts the
// copy after the bad frame, a negative one before it.
task automatic queue_bad_copy(int channel, int bad_line, int cause, int skew);
  rft_tb_frame frame;
  rft_tb_frame bad;
  int hold;
  int count;
  frame = stim.incr_frame(channel);
  bad = new;
  bad.vlan = frame.vlan;
  bad.dst_port = frame.dst_port;
  count = urand(1, 4);
  for (int k = 0; k < count; k++) begin
    rft_msg_t msg;
    msg = stim.gen_random_op(4 * channel + urand(0, 3), k == count - 1);
    frame.add(msg);
    bad.add(msg);
  end
  if (cause == 0 || cause == 3) bad.payload[19] = bad.payload[19] + 8'd50;
  hold = 0;
  case (cause)
    1: bad.cut_at = (bad.vlan ? 46 : 42) + 16;
    2: bad.extra_bytes = 8;
    3: bad.checksum_mode = CSUM_BAD;
    4: hold = int'(stim.duration_limit[15:0]) + 20;
    default: ;
  endcase
  stim.align_lines();
  if (skew > 0) stim.pad_line(1 - bad_line, stim.line_q[1-bad_line].size() + skew);
  if (skew < 0) stim.pad_line(bad_line, stim.line_q[bad_line].size() - skew);
  void'(stim.queue_frame(bad_line, bad, cause == 0, 0, 0, hold));
  void'(stim.queue_frame(1 - bad_line, frame));
  remember(frame, channel);
endtask

// Wait for the lines and any rollback, then recover every instrument the model holds stale on a
// channel without a running gap timer
task automatic recover_quiet();
  bit [31:0] status;
  wait_lines();
  do begin
    wait_cycles(20);
    reg_read(RFT_REG_STATUS, status);
  end while (status[0]);
  wait_cycles(40);
  model_sync();
  for (int i = 0; i < USED_INSTRUMENTS; i++) begin
    if (!model.is_stale(i) || model.gap_running[stim.inst_channel[i]]) continue;
    recover(i);
  end
endtask

// Random traffic of a few thousand events with faults of every kind mixed: bad frames on
// either line with the good copy before or after, frames lost on one line, resent old frames,
// sequences lost on both lines until the gap expires, runs past the reorder window, integrity
// failures, snapshots that are ignored, refused or bad, header drops, skew between the lines,
// and phases of back-pressure on the decision and ladder ports. Recovering snapshots are sent
// only on quiet lines. The model commits a snapshot at its last beat and the block some cycles
// later, so a recovery racing live traffic can give the block one more job than the model.
task automatic test_fault_mix(int count);
  localparam int GAP_LIMIT = 800;
  longint gap_deadline[RFT_CHANNELS_MAX];
  longint stall_end;
  int tally[string];
  bit [31:0] status;

  configure(1);
  reg_write(RFT_REG_GAP_TIMEOUT, GAP_LIMIT);
  start_books();
  probe_history.delete();
  foreach (gap_deadline[c]) gap_deadline[c] = -1;
  stall_end = -1;

  for (int iteration = 0; iteration < count; iteration++) begin
    int channel;
    int choice;
    int open_channels[$];

    // Channels past their gap deadline have expired, so their instruments come back
    open_channels.delete();
    for (int c = 0; c < RFT_CHANNELS_MAX; c++) begin
      if (gap_deadline[c] >= 0 && now >= gap_deadline[c]) begin
        gap_deadline[c] = -1;
        recover_quiet();
      end
      if (gap_deadline[c] < 0) open_channels.push_back(c);
    end
    if (open_channels.size() == 0) begin
      wait_cycles(50);
      continue;
    end
    channel = open_channels[urand(0, open_channels.size()-1)];

    // Back-pressure phases and long stalls of order entry
    if (stall_end >= 0 && now >= stall_end) begin
      dec_backpressure = 0;
      stall_end = -1;
    end
    if (urand(0, 49) == 0) begin
      int levels[5] = '{0, 0, 25, 60, 95};
      int ladder_levels[3] = '{0, 30, 80};
      dec_backpressure = levels[urand(0, 4)];
      ladder_backpressure = ladder_levels[urand(0, 2)];
      stall_end = -1;
    end else if (urand(0, 149) == 0) begin
      dec_backpressure = 100;
      stall_end = now + urand(500, 3000);
      tally["stall"]++;
    end

    choice = urand(0, 99);
    if (choice < 42) begin
      rft_tb_frame frame;
      int messages;
      frame = stim.incr_frame(channel);
      messages = urand(1, 4);
      for (int k = 0; k < messages; k++)
      frame.add(stim.gen_random_op(4 * channel + urand(0, 3), k == messages - 1));
      stim.queue_pair(frame, urand(-60, 60));
      remember(frame, channel);
      tally["event"]++;
    end else if (choice < 58) begin
      queue_bad_copy(channel, urand(0, 1), urand(0, 4), urand(-40, 40));
      tally["bad copy"]++;
    end else if (choice < 63) begin
      int line;
      line = urand(0, 1);
      queue_bad_copy(channel, line, urand(0, 3), 0);
      stim.pad_line(1 - line, stim.line_q[line].size() + urand(0, 60));
      tally["bad copy after"]++;
    end else if (choice < 70) begin
      rft_tb_frame frame;
      frame = stim.incr_frame(channel);
      frame.add(stim.gen_random_op(4 * channel + urand(0, 3), 1));
      stim.align_lines();
      void'(stim.queue_frame(urand(0, 1), frame, 0, 0, 3));
      remember(frame, channel);
      tally["one line"]++;
    end else if (choice < 76) begin
      if (probe_history.size() > 0) begin
        sent_frame_t old;
        old = probe_history[urand(0, probe_history.size()-1)];
        if (gap_deadline[old.channel] < 0) begin
          void'(stim.queue_frame(urand(0, 1), old.frame, 0, urand(0, 8)));
          tally["resend"]++;
        end
      end
    end else if (choice < 80 && open_channels.size() > 1) begin
      // A sequence lost on both lines, then traffic ahead of it, sometimes past the window
      int frames;
      stim.next_seq[channel] += 1;
      frames = (urand(0, 2) == 0) ? 4 : 1;
      for (int f = 0; f < frames; f++) begin
        rft_tb_frame frame;
        int messages;
        frame = stim.incr_frame(channel);
        messages = (frames > 1) ? 40 : urand(1, 3);
        for (int k = 0; k < messages; k++)
        frame.add(stim.gen_random_op(4 * channel + urand(0, 3), k == messages - 1));
        stim.queue_pair(frame, urand(-8, 8));
      end
      wait_lines();
      gap_deadline[channel] = now + GAP_LIMIT + 300;
      tally[(frames>1)?"gap past window" : "gap"]++;
    end else if (choice < 85) begin
      // An add of quantity zero fails the integrity check
      rft_tb_frame frame;
      int instrument;
      instrument = 4 * channel + urand(0, 3);
      frame = stim.incr_frame(channel);
      frame.add(stim.op_msg(
                RFT_OP_ADD, instrument, 0, 0, stim.gen_book[instrument][0].price[0] + 1, 0, 1));
      stim.queue_pair(frame, urand(-10, 10));
      tally["integrity"]++;
    end else if (choice < 93) begin
      int instrument;
      int kind;
      instrument = 4 * channel + urand(0, 3);
      kind = urand(0, 4);
      model_sync();
      case (kind)
        0:
        if (!model.is_stale(instrument))
          stim.queue_snapshot(instrument, stim.next_seq[channel] - 1 - 32'(urand(50, 400)), 2);
        1: stim.queue_snapshot(instrument, stim.next_seq[channel] + 32'(urand(0, 20)), 2);
        2: stim.queue_snapshot(instrument, stim.next_seq[channel] - 1, 2, 1);
        default: recover_quiet();
      endcase
      tally["snapshot"]++;
    end else if (choice < 97) begin
      header_case(urand(0, 16));
      tally["header"]++;
    end else begin
      rft_ladder_rsp_t rsp;
      read_ladder(urand(0, USED_SPREADS - 1), urand(0, 7), rsp);
    end

    // Ladder reads in the background
    if (urand(0, 3) == 0) begin
      ladder_read_t read;
      read.id = ladder_next_id++;
      read.spread = urand(0, USED_SPREADS - 1);
      read.kind = urand(0, 7);
      read.issue_cycle = 0;
      ladder_todo.push_back(read);
    end
    wait_cycles(urand(0, 30));
  end

  // Let every gap expire, recover every stale instrument, then compare everything
  dec_backpressure = 0;
  wait_lines();
  for (int c = 0; c < RFT_CHANNELS_MAX; c++)
    while (gap_deadline[c] >= 0 && now < gap_deadline[c]) @(posedge clk);
  wait_quiet();
  recover_quiet();
  for (int c = 0; c < RFT_CHANNELS_MAX; c++) stim.queue_event(c, urand(1, 3));
  wait_quiet();
  reg_read(RFT_REG_STATUS, status);
  if (status[0]) fail("rollback still active at the end");
  ladder_done.delete();
  if (verbose) begin
    model_sync();
    model.flush();
    foreach (model.decisions[i])
    $display(
        "[%0d] model decision %0d spread %0d dir %0d price %0d qty %0d tags %0d/%0d%s",
        now,
        model.decisions[i].number,
        model.decisions[i].spread,
        model.decisions[i].direction,
        longint'($signed(
            model.decisions[i].price
        )),
        model.decisions[i].quantity,
        model.decisions[i].tags.tag_a,
        model.decisions[i].tags.tag_b,
        model_cancelled(
            model.decisions[i]
        ) ? " cancelled" : ""
    );
  end
  foreach (tally[kind]) $display("FAULTS %s seed=%0d: %0d %s", test_name, seed, tally[kind], kind);
  check_all();
endtask

// Long random traffic in which either line's copy of a frame can end bad. Both lines carry the
// same frames of 1 to 16 messages on random channels, each line back to back but for short
// idle gaps, and the lag of line A behind line B drifts between -60 and 60 cycles. A quarter of
// the frames end bad on line A and a quarter on line B, with spoiled quantities and the MAC flag
// or a bad checksum, and the other copy is good. So the bad copy of one frame meets the good
// copies of its neighbours on both lines, before and after their own bad ends.
task automatic test_bad_both_long(int count);
  int lag;
  int bad_ends[2];
  configure(1);
  reg_write(RFT_REG_DURATION_LIMIT, 1000);
  start_books();
  dec_backpressure = 20;
  ladder_backpressure = 20;
  lag = urand(-60, 60);
  bad_ends = '{0, 0};
  for (int f = 0; f < count; f++) begin
    rft_tb_frame source;
    rft_tb_frame copy[2];
    bit mac_bad[2];
    int channel;
    int messages;
    int bad_line;
    int first_beat[2];

    channel  = (urand(0, 1) == 0) ? urand(0, 3) : int'(f % 4);
    messages = urand(1, 16);
    source   = stim.incr_frame(channel);
    for (int k = 0; k < messages; k++)
    source.add(stim.gen_random_op(4 * channel + urand(0, 3), k == messages - 1 || urand(0, 3) == 0));
    bad_line = urand(-2, 1);
    for (int line = 0; line < 2; line++) begin
      mac_bad[line] = 0;
      copy[line] = source;
      if (line == bad_line) begin
        copy[line] = spoiled_copy(source, urand(1, messages), mac_bad[line]);
        bad_ends[line]++;
      end
    end

    // Line A starts lag beats after line B, unless it is still busy
    lag += urand(-6, 6);
    if (lag < -60) lag = -60;
    if (lag > 60) lag = 60;
    first_beat[1] = stim.line_q[1].size() + urand(0, 3);
    first_beat[0] = first_beat[1] + lag;
    if (first_beat[0] < stim.line_q[0].size()) begin
      first_beat[1] += stim.line_q[0].size() - first_beat[0];
      first_beat[0] = stim.line_q[0].size();
    end
    for (int line = 0; line < 2; line++)
      void'(place_frame(line, first_beat[line], copy[line], mac_bad[line]));

    // Ladder reads in the background, and a short stimulus queue
    if (urand(0, 3) == 0) begin
      ladder_read_t read;
      read.id = ladder_next_id++;
      read.spread = urand(0, USED_SPREADS - 1);
      read.kind = urand(0, 7);
      read.issue_cycle = 0;
      ladder_todo.push_back(read);
    end
    while (stim.line_q[0].size() > 200 && stim.line_q[1].size() > 200) @(posedge clk);

    // Sequence registers now and then, so that a channel that stops is found where it stopped
    if (f % 100 == 99) begin
      int errors_before;
      errors_before = errors;
      wait_quiet();
      check_sequences();
      if (errors != errors_before)
        $display("FAULTS %s seed=%0d: sequences differ from the model after frame %0d", test_name,
                 seed, f);
    end
  end
  ladder_done.delete();
  $display("FAULTS %s seed=%0d: %0d frames, %0d bad on line A, %0d bad on line B", test_name,
           seed, count, bad_ends[0], bad_ends[1]);
  dec_backpressure = 0;
  check_all();
endtask

// Instrument 1 is stale with buffered messages in open frames, and a snapshot from before them
// converts them in the journal. The replay is then given up while line A's frame still holds
// the first converted entry: in round 0 line B's frame with the second one ends bad and the
// undo makes the instrument stale, in round 1 the second message fails the integrity check
// against the first snapshot's empty bid side. Line A's entry retires while the instrument is
// stale, so a second snapshot from before it must replay it from the pool.
task automatic test_converted_retire();
  configure(1);
  reg_write(RFT_REG_DURATION_LIMIT, 4000);
  enable_fillers();
  start_books();
  for (int round = 0; round < 2; round++) begin
    rft_tb_frame held;
    rft_tb_frame other;
    rft_tb_sent held_rec;
    rft_tb_sent other_rec;
    rft_tb_sent snap_rec;
    gen_side_t old_book[2];
    gen_side_t first_book[2];
    bit [31:0] old_seq;
    rft_msg_t first;
    rft_msg_t second;
    rft_msg_t third;
    bit [31:0] data;

    make_stale(1);
    old_book = stim.gen_book[1];
    old_seq = stim.next_seq[0] - 1;
    first_book = old_book;
    if (round == 1) first_book[0].count = 0;
    first = stim.op_msg(RFT_OP_CHANGE, 1, 1, 0, stim.gen_book[1][1].price[0], urand(41, 60), 1);
    second = stim.op_msg(RFT_OP_CHANGE, 1, 0, 0, stim.gen_book[1][0].price[0], urand(41, 60), 1);
    third = stim.op_msg(RFT_OP_CHANGE, 1, 0, 0, stim.gen_book[1][0].price[0], urand(1, 40), 1);

    // Line A holds the first message open, and its last beat repeats it as a shadow
    held = stim.incr_frame(0);
    held.add(first);
    if (round == 1) held.add(second);
    held.add(held.msgs[held.msgs.size()-1]);
    stim.align_lines();
    held_rec = stim.queue_frame(0, held, 0, 0, 0, 1500);
    wait_classified(held_rec, held.msgs.size() - 1);
    wait_cycles(10);
    if (round == 0) begin
      other = stim.incr_frame(0);
      other.add(second);
      other.add(second);
      other_rec = stim.queue_frame(1, other, 1, 0, 0, 600);
      wait_classified(other_rec, 1);
      wait_cycles(10);
    end

    // The first snapshot converts the buffered entries
    snap_rec = stim.queue_frame(LINE_SNAP, book_snapshot(1, old_seq, first_book));
    wait_ended(snap_rec);
    if (round == 0) begin
      do reg_read(RFT_REG_STALE_BASE, data); while (data[1] && !other_rec.ended);
      if (data[1]) fail("first snapshot did not make instrument 1 valid before the bad end");
      wait_ended(other_rec);
    end
    wait_cycles(60);
    reg_read(RFT_REG_STALE_BASE, data);
    if (!data[1]) fail($sformatf("round %0d: instrument 1 valid after its replay was given up",
                                 round));
    if (held_rec.ended) fail($sformatf("round %0d: line A's frame ended too early", round));

    // Line B resends the second message with a third, both buffered
    other = stim.incr_frame(0);
    if (round == 0) other.add(second);
    other.add(third);
    void'(stim.queue_frame(1, other));
    wait_ended(held_rec);
    wait_lines();
    wait_quiet();
    check_books();

    // The second snapshot needs the first message from the pool
    void'(stim.queue_frame(LINE_SNAP, book_snapshot(1, old_seq, old_book)));
    wait_lines();
    wait_quiet();
    reg_read(RFT_REG_STALE_BASE, data);
    if (data[1]) fail($sformatf("round %0d: second snapshot did not make instrument 1 valid",
                                round));
    check_books();
    stim.queue_event(0, 2);
    wait_quiet();
    check_ladders();
  end
  check_all();
endtask

task automatic wait_line(int line);
  while (stim.line_q[line].size() > 0 || line_cur[line].valid) @(posedge clk);
endtask

// A frame that ends truncated right after a header that passes every check
task automatic queue_cut_frame(int line, rft_tb_frame like);
  rft_tb_frame cut;
  cut = new;
  cut.vlan = like.vlan;
  cut.dst_port = like.dst_port;
  cut.add(make_msg(RFT_OP_CHANGE, 0, 0, 0, 0, 0, 1, 1));
  cut.cut_at = cut.header_bytes();
  void'(stim.queue_frame(line, cut));
endtask

// Line B holds a frame of channel 1 open for the whole test, so line A's entries stay in the
// journal. Line A alternates frames that end bad right after the header (6 beats) with good
// one-message frames (10 beats) whose event on instrument 0 makes decisions, so bad ends come
// 16 cycles apart and every good decision is made after the next bad end. Each must reach
// order entry. The last pairs run with order entry stalled, so the good decisions wait in the
// queue while bad frames end.
task automatic test_squash_good();
  localparam int PAIRS = 30;
  localparam int STALLED = 2;
  rft_tb_frame holder;
  rft_tb_sent holder_rec;

  configure(1);
  reg_write(RFT_REG_DURATION_LIMIT, 4000);
  enable_fillers();
  start_books();
  holder = stim.incr_frame(1);
  holder.add(filler_msg(1, 0));
  holder.add(filler_msg(1, 1));
  stim.align_lines();
  holder_rec = stim.queue_frame(1, holder, 0, 0, 0, 2500);
  wait_classified(holder_rec, 1);

  for (int pair = 0; pair < PAIRS + STALLED; pair++) begin
    rft_tb_frame good;
    bit side;
    side = pair[0];
    good = stim.incr_frame(0);
    good.add(stim.op_msg(RFT_OP_CHANGE, 0, side, 0, stim.gen_book[0][side].price[0],
                         urand(1, 40), 1));

    // Order entry stalls for the last pairs, long enough that their decisions meet bad ends
    if (pair == PAIRS) begin
      wait_line(0);
      dec_backpressure = 100;
    end
    queue_cut_frame(0, good);
    void'(stim.queue_frame(0, good));
  end
  queue_cut_frame(0, stim.incr_frame(0));
  wait_line(0);
  wait_cycles(100);
  dec_backpressure = 0;
  wait_ended(holder_rec);
  wait_quiet();
  check_all();
endtask

task automatic run_probe_test(string name, output bit handled);
  handled = 1;
  case (name)
    "bad_copy_storm": test_bad_copy_storm();
    "converted_retire": test_converted_retire();
    "squash_good": test_squash_good();
    "bad_both_long": test_bad_both_long(2000);
    "fault_mix": begin
      int count;
      if (!$value$plusargs("COUNT=%d", count)) count = 3000;
      test_fault_mix(count);
    end
    default: handled = 0;
  endcase
endtask
