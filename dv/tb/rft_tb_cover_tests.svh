// Tests for the overflow and drop counters, and long random runs, included in rft_tb_top

// Messages of one channel in sequence order, taken from the generator
function automatic void channel_ops(int channel, int count, int event_every,
                                    output rft_msg_t msgs[$]);
  for (int k = 0; k < count; k++)
  msgs.push_back(stim.gen_random_op(
                 4 * channel + urand(0, 3), k % event_every == event_every - 1 || k == count - 1));
endfunction

function automatic rft_tb_frame frame_of(int channel, rft_msg_t msgs[$], int first, int last);
  rft_tb_frame frame;
  frame = stim.incr_frame(channel);
  for (int k = first; k <= last; k++) frame.add(msgs[k]);
  return frame;
endfunction

task automatic expect_hit(int counter, string what);
  bit [31:0] data;
  reg_read(16'(RFT_REG_COUNTER_BASE + 4 * counter), data);
  $display("HIT %s seed=%0d build=%s %s: %0d", test_name, seed, BUILD_NAME, what, data);
  if (data == 0) fail($sformatf("no %s (counter %0d)", what, counter));
endtask

// Ahead messages 128 or more past E are dropped when their frame ends good. Channels 0 and 1
// fill their windows from lines A and B, each with its first message held back, and channel 0
// drains first. The frames go one at a time, because every ahead message of an open frame
// waits in staging. The dropped messages are sent again once E has caught up, so the books end
// as the generator built them.
task automatic test_window_drop();
  rft_msg_t msgs[2][$];
  configure(1);
  start_books();
  for (int c = 0; c < 2; c++) channel_ops(c, 140, 4, msgs[c]);

  // Sequences E + 1 to E + 135, the last eight past the window
  for (int k = 1; k <= 91; k += 45)
    for (int c = 0; c < 2; c++) begin
      void'(stim.queue_frame(c, frame_of(c, msgs[c], k, k + 44)));
      wait_lines();
    end
  wait_quiet();

  // E fills each gap in turn and the window drains, then the dropped ones come again
  for (int c = 0; c < 2; c++) begin
    stim.queue_pair(frame_of(c, msgs[c], 0, 0), 3);
    wait_quiet();
    stim.queue_pair(frame_of(c, msgs[c], 128, 139), 3);
    wait_quiet();
  end
  expect_hit(RFT_CNT_WINDOW_DROP, "reorder window drops");
  stim.queue_event(2, 2);
  check_all();
endtask

// Snapshot of a full book, made up here, for an instrument outside the generator
function automatic rft_tb_frame filler_snapshot(int instrument, bit [31:0] seq);
  gen_side_t book[2];
  for (int side = 0; side < 2; side++) begin
    book[side].count = 10;
    for (int k = 0; k < 10; k++) begin
      book[side].price[k] = side ? 5001 + 2 * k : 4999 - 2 * k;
      book[side].quantity[k] = 10 + k + side;
    end
  end
  return book_snapshot(instrument, seq, book);
endfunction

// Debug trace of the counter pulses that these tests aim at, from the RTL's internal counters
`ifndef RFT_TB_NETLIST
always @(posedge clk)
  if (rst_n && verbose) begin
    if (cover_arb.overflow_a) $display("[%0d] TRACE overflow A", now);
    if (cover_arb.overflow_b) $display("[%0d] TRACE overflow B", now);
    if (cover_recov.snap_no_room) $display("[%0d] TRACE snapshot no room", now);
    if (cover_book.rollback) $display("[%0d] TRACE rollback", now);
    if (cover_book.journal_full) $display("[%0d] TRACE journal full", now);
    if (cover_recov.snap_applied) $display("[%0d] TRACE snapshot applied", now);
  end
`endif

// Messages that the held frames take out of sequence, sent again to close the gaps
rft_msg_t held_back[4][$];

// Reorder windows of 124 messages on every channel, then one frame per line holds the oldest
// entries of the journal open while the windows of channels 0 and 1 drain behind them. The
// frame on the given line holds the second entry and ends bad after about 400 cycles, and its
// rollback walks 251 entries. The frame on the other line holds the oldest entry and ends
// good after the given hold, or bad two cycles after the first one when the hold is zero.
task automatic hold_two_frames(int line, int older_hold);
  localparam int WINDOW = 124;
  rft_msg_t windowed[4][$];
  rft_tb_frame older;
  rft_tb_frame newer;
  int base;
  int hold;
  reg_write(RFT_REG_DURATION_LIMIT, 4000);
  reg_write(RFT_REG_GAP_TIMEOUT, 200000);
  for (int c = 0; c < 4; c++) begin
    channel_ops(c, WINDOW + 2, 5, windowed[c]);
    held_back[c] = '{windowed[c][0], windowed[c][1]};
    for (int k = 2; k < WINDOW + 2; k += 46) begin
      void'(stim.queue_frame(
          line, frame_of(c, windowed[c], k, (k + 45 > WINDOW + 1) ? WINDOW + 1 : k + 45)
      ));
      stim.pad_line(line, stim.line_q[line].size() + 8);
    end
  end
  wait_quiet();

  // The last message of each held frame is in its last beat, so it is never classified
  older = frame_of(0, windowed[0], 0, 1);
  older.add(windowed[0][1]);
  newer = frame_of(1, windowed[1], 0, 1);
  newer.add(windowed[1][1]);
  stim.align_lines();
  base = stim.line_q[line].size();
  if (older_hold > 0) void'(stim.queue_frame(1 - line, older, 0, 0, 0, older_hold));
  else void'(stim.queue_frame(1 - line, older, 1, 0, 0, 400));
  stim.pad_line(line, base + 2);
  hold = 413 - ((newer.header_bytes() + 96 + 7) / 8 - 1);
  void'(stim.queue_frame(line, newer, 1, 0, 0, hold));
endtask

// The held-back messages, which close every gap
task automatic close_gaps(int line);
  for (int c = 0; c < 4; c++) void'(stim.queue_frame(line, frame_of(c, held_back[c], 0, 1)));
endtask

task automatic trace_rollbacks(int polls);
  bit [31:0] status;
  longint since;
  since = 0;
  repeat (polls) begin
    reg_read(RFT_REG_STATUS, status);
    if (status[0] && since == 0) begin
      since = now;
      $display("[%0d] TRACE rollback active", now);
    end else if (!status[0] && since != 0) begin
      $display("[%0d] TRACE rollback over after %0d", now, now - since);
      since = 0;
    end
  end
endtask

// Two snapshots of a valid instrument in one frame
function automatic rft_tb_frame ignored_snapshots(int instrument, bit [31:0] seq);
  rft_tb_frame frame;
  rft_tb_frame second;
  frame  = filler_snapshot(instrument, seq);
  second = filler_snapshot(instrument, seq);
  foreach (second.msgs[i]) frame.add(second.msgs[i]);
  return frame;
endfunction

// Copies of applied messages of channel 2, at line rate on one line
task automatic send_copies(int line, rft_msg_t traffic[$]);
  for (int f = 0; f < traffic.size() / 46; f++)
    void'(stim.queue_frame(line, frame_of(2, traffic, 46 * f, 46 * f + 45)));
endtask

task automatic prepare_copies(output rft_msg_t traffic[$]);
  channel_ops(2, 46 * 9, 4, traffic);
  for (int f = 0; f < 9; f++) stim.queue_pair(frame_of(2, traffic, 46 * f, 46 * f + 45), 3);
  wait_quiet();
endtask

// The frame on the given line ends bad and its rollback walks 251 entries, while that line
// queues the held-back messages and then copies of applied messages at line rate. The copies
// are below C, so they are counted as duplicates on arrival and never fill the queue. After the
// rollback the held-back messages refill the journal behind the other line's open frame, which
// is then treated as bad, and that rollback walks the whole journal. The windows drain after
// each rollback. The snapshot line starts shortly before the first bad end with two snapshots
// of a valid instrument, which are ignored. The next two are accepted while a window drains,
// one before and one after the second rollback, and each waits for a book slot. The snapshots
// after them are ignored unless their frame finds no room in the buffer, which these runs
// have not reached.
task automatic test_rollback_chain(int line);
  rft_msg_t traffic[$];
  bit [31:0] snapshot_seq[2];
  configure(1);
  enable_fillers();
  start_books();
  prepare_copies(traffic);
  snapshot_seq[0] = stim.next_seq[0] - 1;
  snapshot_seq[1] = stim.next_seq[2] - 1;
  hold_two_frames(line, 2500);
  stim.pad_line(LINE_SNAP, stim.line_q[line].size() - 60);
  close_gaps(line);
  send_copies(line, traffic);
  void'(stim.queue_frame(LINE_SNAP, ignored_snapshots(5, snapshot_seq[0])));
  void'(stim.queue_frame(LINE_SNAP, filler_snapshot(FILLER_BASE, snapshot_seq[0])));
  void'(stim.queue_frame(LINE_SNAP, filler_snapshot(FILLER_BASE + 2, snapshot_seq[1])));
  for (int f = 0; f < 40; f++)
    void'(stim.queue_frame(LINE_SNAP, filler_snapshot(FILLER_BASE, snapshot_seq[0])));
  if (verbose) trace_rollbacks(1500);
  wait_quiet();
  check_all();
endtask

// Both held frames end bad two cycles apart, so the second bad end comes while the first
// rollback runs, and both lines then send copies of applied messages
task automatic test_rollback_overlap();
  rft_msg_t traffic[$];
  configure(1);
  start_books();
  prepare_copies(traffic);
  hold_two_frames(0, 0);
  close_gaps(1);
  send_copies(0, traffic);
  send_copies(1, traffic);
  if (verbose) trace_rollbacks(1000);
  wait_quiet();
  check_all();
endtask

// A frame on the bad line that carries count messages and fails its checksum, with a wrong
// quantity that the rollback must take out again, and its good copy on the other line delay
// beats later
task automatic queue_checksum_copy(int channel, int bad_line, int count, int gap, int delay);
  rft_tb_frame frame;
  rft_tb_frame bad;
  frame = stim.incr_frame(channel);
  bad = new;
  bad.vlan = frame.vlan;
  bad.dst_port = frame.dst_port;
  bad.checksum_mode = CSUM_BAD;
  for (int k = 0; k < count; k++) begin
    rft_msg_t msg;
    msg = stim.gen_random_op(4 * channel + urand(0, 3), k == count - 1);
    frame.add(msg);
    bad.add(msg);
  end
  bad.payload[19] = bad.payload[19] + 8'd50;
  stim.align_lines();
  void'(stim.queue_frame(bad_line, bad, 0, gap));
  void'(stim.queue_frame(1 - bad_line, frame, 0, gap + delay));
endtask

// Line A's frame ends bad with its copy on B alongside, and a short frame on B follows at once
// and ends bad too, while A's rollback may still run. Its copy on A comes after that bad end.
// B's messages wait in the line queue during the rollback, and the block drops those still
// waiting at B's bad end, where the model classifies them as they arrive. The gap before B's
// frame steps through the rollback, so some runs drop a message.
task automatic test_queue_drop();
  bit [31:0] applies;
  configure(1);
  start_books();
  for (int gap = 0; gap < 24; gap += 2) begin
    queue_checksum_copy((gap / 2) % 4, 0, 4, 0, 0);
    queue_checksum_copy((gap / 2 + 1) % 4, 1, 3, gap, 16);
    wait_quiet();
  end
  check_all();
  reg_read(16'(RFT_REG_COUNTER_BASE + 4 * RFT_CNT_APPLIED), applies);
  model_sync();
  $display("HIT %s seed=%0d build=%s applies %0d, model %0d of which %0d taken back", test_name,
           seed, BUILD_NAME, applies, model.counter(RFT_CNT_APPLIED),
           model.counter_taken_back(RFT_CNT_APPLIED));
  if (applies == model.counter(RFT_CNT_APPLIED)) fail("no message was dropped from a line queue");
endtask

task automatic run_cover_test(string name);
  case (name)
    "window_drop": test_window_drop();
    "rollback_chain_a": test_rollback_chain(0);
    "rollback_chain_b": test_rollback_chain(1);
    "rollback_overlap": test_rollback_overlap();
    "queue_drop": test_queue_drop();
    "random_long": test_random(40, 30, 3000);
    "stress_long": test_random(3, 70, 3000);
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask
