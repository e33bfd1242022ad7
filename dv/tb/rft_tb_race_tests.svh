// Races of a channel's start and of a rollback's redo against open frames, included in rft_tb_top

// Starts seen inside the DUT, printed by the sweep and never checked
int race_refused = 0;
int race_same_cycle = 0;

`ifndef RFT_TB_NETLIST
always @(posedge clk)
  if (rst_n && u_dut.u_recov.start_valid) begin
    int channel;
    channel = int'(u_dut.u_recov.start.channel);
    if (u_dut.u_arb.u_channels.started[channel]) begin
      race_refused++;
      if (verbose) $display("[%0d] PROBE start on started channel %0d", now, channel);
    end else if (u_dut.u_arb.u_channels.good_end[channel] != '0) begin
      race_same_cycle++;
      if (verbose) $display("[%0d] PROBE start with a first good end on channel %0d", now, channel);
    end
  end

final
  $display(
      "PROBE %s seed=%0d snapshot starts refused %0d, met a first good end %0d",
      test_name,
      seed,
      race_refused,
      race_same_cycle
  );
`endif

// Delays a line by idle beats inserted before the frame that begins at index first
function automatic void race_delay(int line, int first, int beats);
  for (int i = 0; i < beats; i++) stim.line_q[line].insert(first, idle_beat());
endfunction

// After every reset, channel 0 is started either by the snapshot of instrument 0 at S = s - 1 or
// by a frame on line A whose lowest sequence is s. The snapshot has a fixed seven messages, since
// the block checks them one per cycle before it decides, and its tlast moves from 12 cycles
// before the frame's tlast to 6 after it. Line B carries a copy of the frame 8 cycles later, so a
// start that moved C or E back would apply that copy again. With S = s - 1 both orders give the
// same books, so the model's order of the two ends does not matter. The frame's last messages
// complete between the snapshot's tlast and its decision, so they are ahead in the block and
// applied in the model, and the classification counters are left out.
task automatic test_start_race();
  int refused_before;
  int same_before;
  for (int offset = -12; offset <= 6; offset++) begin
    rft_tb_frame frame;
    int base;
    int snap_last;
    int frame_first;
    int frame_last;
    int shift;

    reset_block(4);
    configure(1);
    classes_by_timing = 1;
    refused_before = race_refused;
    same_before = race_same_cycle;

    // Books and sequences of channel 0
    stim.next_seq[0] = 32'd3000 + 32'(100 * (offset + 12));
    stim.gen_fill(0, 3, 3);
    for (int i = 1; i < 4; i++) stim.gen_fill(i, urand(2, 10), urand(2, 10));

    // Snapshot and frame queued back to back, then lined up
    stim.align_lines();
    base = stim.line_q[0].size();
    stim.pad_line(2, base);
    if (stim.line_q[2].size() > base) begin
      base = stim.line_q[2].size();
      stim.pad_line(0, base);
      stim.pad_line(1, base);
    end
    stim.queue_snapshot(0, stim.next_seq[0] - 1);
    snap_last = stim.line_q[2].size() - 1;
    frame = stim.incr_frame(0);
    for (int k = 0; k < 4; k++) frame.add(stim.gen_random_op(k == 0 ? 0 : urand(0, 3), k == 3));
    void'(stim.queue_frame(0, frame));
    frame_first = base;
    frame_last = stim.line_q[0].size() - 1;
    shift = snap_last - offset - frame_last;
    if (shift >= 0) begin
      race_delay(0, frame_first, shift);
      frame_first += shift;
    end else begin
      race_delay(2, base, -shift);
    end
    stim.pad_line(1, frame_first + 8);
    void'(stim.queue_frame(1, frame));
    wait_quiet();

    // The other instruments of the channel, then events for the spreads
    for (int i = 1; i < 4; i++) recover(i);
    stim.queue_event(0, 3);
    wait_quiet();
    check_all();
`ifndef RFT_TB_NETLIST
    $display("RACE offset %0d refused %0d same_cycle %0d", offset, race_refused - refused_before,
             race_same_cycle - same_before);
`endif
  end
`ifndef RFT_TB_NETLIST
  $display("RACE total refused %0d same_cycle %0d", race_refused, race_same_cycle);
`endif
endtask

// One line's frame ends bad while the other line's copy of the same sequences is still open.
// The copy's messages that completed before the verdict are shadows, and the rollback's forward
// walk applies them with the copy still open. From then until the copy ends, every job reads
// them, so every decision must carry the copy's tag for its line. When the copy ends bad, its
// retract must cancel every one of those decisions, and a good frame of the same sequences
// follows it on the first line.
int redo_rounds = 0;
int redo_failed = 0;
int redo_model_failed = 0;

task automatic redo_open_setup();
  configure(1);
  reg_write(RFT_REG_DURATION_LIMIT, 8000);
  reg_write(RFT_REG_GAP_TIMEOUT, 100000);

  // Channel 0, its instruments 0 to 3 and spreads 0 to 2 only
  for (int c = 1; c < RFT_CHANNELS_MAX; c++) reg_write(16'(RFT_REG_CHANNEL_BASE + 16 * c), 32'd0);
  for (int i = 4; i < USED_INSTRUMENTS; i++)
    reg_write(16'(RFT_REG_INSTRUMENT_BASE + 4 * i), 32'd0);
  for (int s = 3; s < USED_SPREADS; s++) reg_write(16'(RFT_REG_SPREAD_BASE + 32 * s), 32'd0);

  // Books from snapshots, so that E = C = 1000
  stim.next_seq[0] = 1000;
  for (int i = 0; i < 4; i++) begin
    stim.gen_fill(i, urand(2, 10), urand(2, 10));
    stim.queue_snapshot(i, stim.next_seq[0] - 1, 4);
  end
  wait_quiet();
endtask

// The messages as one frame, every add and change with its quantity raised by delta
function automatic rft_tb_frame redo_frame(rft_msg_t msgs[$], int delta);
  rft_tb_frame frame;
  frame = plain_frame(0);
  foreach (msgs[k]) begin
    rft_msg_t msg;
    msg = msgs[k];
    if (msg.op != RFT_OP_DELETE) msg.quantity += 32'(delta);
    frame.add(msg);
  end
  return frame;
endfunction

// Cycle of the retract of a line's bad frame that ended at or after the given cycle, -1 if none
function automatic longint redo_retract_cycle(int line, int tag, longint after);
  foreach (bad_frames[i])
  if (bad_frames[i].line == line && bad_frames[i].tag == tag && bad_frames[i].bad_cycle >= after)
    return bad_frames[i].seen ? bad_frames[i].seen_cycle : -1;
  return -1;
endfunction

// The first line's frame of count messages starts at cycle 0 and ends bad at cycle
// last_beat(count). The copy starts lag cycles later, back to back but for its last beat,
// which comes wait_end cycles after the first frame's.
task automatic redo_open_round(int round, int first_line, int count, int lag, int wait_end,
                               bit copy_bad);
  rft_msg_t good[$];
  rft_tb_frame first;
  rft_tb_frame copy;
  rft_tb_sent first_rec;
  rft_tb_sent copy_rec;
  int copy_line;
  int base;
  int hold;
  int shadows;
  int open_decisions;
  int kept;
  int model_open;
  int errors_before;
  int model_errors;
  longint first_end;
  longint copy_end;
  longint first_retract;
  longint copy_retract;
  longint offset;
  string what;

  copy_line = 1 - first_line;
  what = $sformatf("round %0d, E %0d, %0d messages, %0s bad first, copy on %0s %0d cycles later, %0s",
                   round, stim.next_seq[0], count, first_line ? "B" : "A",
                   copy_line ? "B" : "A", lag, copy_bad ? "bad" : "good");

  // Good messages in several events, half of them level 0 changes, so that the raised
  // quantities of the bad copies show in the decisions. The copy's message k is classified no
  // sooner than lag + 4k + 12 cycles after the first frame's first beat and the verdict comes at
  // 4 count + 7, so events end around the last shadow, and the redo ends between events. The
  // last two messages end events too, so that one ends while the copy is open.
  shadows = (4 * count - 6 - lag) / 4 + 1;
  for (int k = 0; k < count; k++) begin
    bit end_of_event;
    end_of_event = k == 1 || k >= count - 2 || (k >= shadows - 2 && k <= shadows + 1) ||
        urand(0, 2) == 0;
    good.push_back(urand(0, 1) ? leg_change(urand(0, 3), end_of_event) :
                   stim.gen_random_op(urand(0, 3), end_of_event));
  end
  first = redo_frame(good, 50);
  copy  = redo_frame(good, copy_bad ? 20 : 0);

  stim.align_lines();
  base = stim.line_q[0].size();
  hold = wait_end - lag;
  first_rec = place_frame(first_line, base, first, 1);
  copy_rec = place_frame(copy_line, base + lag, copy, copy_bad, hold);
  if (copy_bad)
    void'(place_frame(first_line, base + last_beat(count) + wait_end + urand(20, 40),
                      redo_frame(good, 0)));
  wait_lines();
  wait_quiet();

  errors_before = errors;
  redo_rounds++;
  first_end = first_rec.first_cycle + last_beat(count);
  copy_end = copy_rec.first_cycle + last_beat(count) + hold;
  if (copy_rec.first_cycle - first_rec.first_cycle != lag)
    fail($sformatf("%s: frames started at %0d and %0d, copy's last beat at %0d", what,
                   first_rec.first_cycle, copy_rec.first_cycle, copy_end));
  first_retract = redo_retract_cycle(first_line, first_rec.tag, first_end);
  copy_retract = copy_bad ? redo_retract_cycle(copy_line, copy_rec.tag, copy_end) : -1;
  if (first_retract < 0 || (copy_bad && copy_retract < 0)) begin
    fail($sformatf("%s: retract missing, first frame %0d, copy %0d", what, first_retract,
                   copy_retract));
    redo_failed++;
    return;
  end

  // Block decisions after the first retract. Up to two cycles after the copy's last beat the
  // copy has not ended, so each carries its tag, and each sent before a bad copy's retract
  // must be cancelled by it.
  open_decisions = 0;
  kept = 0;
  foreach (decisions[i]) begin
    bit [7:0] tag;
    if (decisions[i].cycle <= first_retract) continue;
    tag = copy_line ? decisions[i].tag_b : decisions[i].tag_a;
    if (decisions[i].cycle <= copy_end + 2) begin
      open_decisions++;
      if (int'(tag) != copy_rec.tag)
        fail($sformatf(
             "%s: decision %0d at %0d has tags %0d/%0d, while the copy of tag %0d is open until %0d",
             what, decisions[i].number, decisions[i].cycle, decisions[i].tag_a,
             decisions[i].tag_b, copy_rec.tag, copy_end + 2));
    end
    if (copy_bad && decisions[i].cycle < copy_retract && !decisions[i].cancelled) begin
      kept++;
      fail($sformatf(
           "%s: decision %0d at %0d with tags %0d/%0d survives the copy's retract of tag %0d at %0d",
           what, decisions[i].number, decisions[i].cycle, decisions[i].tag_a, decisions[i].tag_b,
           copy_rec.tag, copy_retract));
    end
  end
  if (errors != errors_before) redo_failed++;

  // The model's decisions from the first bad end to the copy's last beat carry the copy's tag,
  // and a bad copy's retract cancels them
  model_errors = errors;
  model_open = 0;
  model_sync();
  offset = now - longint'(model.now);
  foreach (model.decisions[j]) begin
    longint made;
    bit [7:0] tag;
    made = longint'(model.decisions[j].made) + offset;
    if (made < first_end || made >= copy_end) continue;
    model_open++;
    tag = copy_line ? model.decisions[j].tags.tag_b : model.decisions[j].tags.tag_a;
    if (int'(tag) != copy_rec.tag)
      fail($sformatf("%s: model decision %0d made at %0d has tags %0d/%0d, copy's tag %0d", what,
                     model.decisions[j].number, made, model.decisions[j].tags.tag_a,
                     model.decisions[j].tags.tag_b, copy_rec.tag));
    else if (copy_bad && !model_cancelled(model.decisions[j]))
      fail($sformatf("%s: model decision %0d made at %0d is not cancelled by the copy's retract",
                     what, model.decisions[j].number, made));
  end
  if (model_open == 0)
    fail($sformatf("%s: the model made no decision while the copy was open", what));
  if (errors != model_errors) redo_model_failed++;

  $display("REDO %s seed=%0d build=%s %s: first frame tag %0d ends at %0d, retract at %0d; copy tag %0d ends at %0d%s; %0d decisions while it was open, %0d kept; model %0d; %s",
           test_name, seed, BUILD_NAME, what, first_rec.tag, first_end, first_retract,
           copy_rec.tag, copy_end, copy_bad ? $sformatf(", retract at %0d", copy_retract) : "",
           open_decisions, kept, model_open, errors == errors_before ? "passed" : "failed");
endtask

// Rounds 0 and 1 send 15 messages, line B's bad frame first and then line A's, with the copy
// 10 cycles behind and its last beat at cycle 475. The other rounds draw the size, the lag and
// the copy's end from the seed and alternate the lines, and the copy ends bad in every other
// pair of rounds.
task automatic test_redo_open_tag();
  redo_rounds = 0;
  redo_failed = 0;
  redo_model_failed = 0;
  redo_open_setup();
  redo_open_round(0, 1, 15, 10, 410, 1);
  redo_open_round(1, 0, 15, 10, 410, 1);
  for (int round = 2; round < 14; round++) begin
    int count;
    count = urand(10, 16);
    redo_open_round(round, 1 - round % 2, count, urand(4, 4 * count - 24), urand(150, 420),
                    (round / 2) % 2 == 0);
  end
  $display("REDO %s seed=%0d build=%s %0d of %0d rounds failed, the model in %0d", test_name,
           seed, BUILD_NAME, redo_failed, redo_rounds, redo_model_failed);
  check_all();
endtask

task automatic run_race_test(string name, output bit handled);
  handled = 1;
  case (name)
    "start_race": test_start_race();
    "redo_open_tag": test_redo_open_tag();
    default: handled = 0;
  endcase
endtask
