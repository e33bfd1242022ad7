// Staged messages around bad ends of open frames and lagging classification, included in
// rft_tb_top after the timing tests

// Bad copy of a run of good messages, every quantity raised, with a repeat of the last message
// in the last beat. A bad frame's last beat is never classified, so every message of the run
// reaches the classifier before the frame's end.
function automatic rft_tb_frame staging_bad_frame(rft_msg_t msgs[$], output bit mac_bad);
  rft_tb_frame bad;
  bad = plain_frame(0);
  foreach (msgs[i]) bad.add(msgs[i]);
  bad.add(msgs[msgs.size()-1]);
  for (int k = 0; k < msgs.size(); k++) bad.payload[32*k+19] = bad.payload[32*k+19] + 8'd50;
  mac_bad = urand(0, 1);
  if (!mac_bad) bad.checksum_mode = CSUM_BAD;
  return bad;
endfunction

function automatic rft_tb_frame staging_good_frame(rft_msg_t msgs[$], int first, int count);
  rft_tb_frame good;
  good = plain_frame(0);
  for (int k = first; k < first + count; k++) good.add(msgs[k]);
  return good;
endfunction

// An operation below level 0, so that the tops of book stay as the messages before it left them
function automatic rft_msg_t deep_op(int instrument, bit end_of_event);
  bit side;
  int level;
  side = urand(0, 1);
  if (stim.gen_book[instrument][side].count < 2 && stim.gen_book[instrument][!side].count >= 2)
    side = !side;
  if (stim.gen_book[instrument][side].count >= 2) begin
    level = urand(1, stim.gen_book[instrument][side].count - 1);
    return stim.op_msg(RFT_OP_CHANGE, instrument, side, level,
                       stim.gen_book[instrument][side].price[level], urand(1, 40), end_of_event);
  end
  level = stim.gen_book[instrument][side].count;
  return stim.op_msg(RFT_OP_ADD, instrument, side, level, stim.add_price(instrument, side, level),
                     urand(1, 40), end_of_event);
endfunction

// Rollback span seen through STATUS while the lines run, the first span only
longint staging_rollback_first;
longint staging_rollback_last;

task automatic watch_first_rollback();
  bit [31:0] status;
  bit done;
  staging_rollback_first = -1;
  staging_rollback_last = -1;
  done = 0;
  while (stim.line_q[0].size() > 0 || stim.line_q[1].size() > 0 || line_cur[0].valid ||
         line_cur[1].valid) begin
    reg_read(RFT_REG_STATUS, status);
    if (done) continue;
    if (status[0]) begin
      if (staging_rollback_first < 0) staging_rollback_first = now;
      staging_rollback_last = now;
    end else if (staging_rollback_first >= 0) begin
      done = 1;
    end
  end
endtask

int staging_rounds = 0;
int staging_failed = 0;
int staging_model_failed = 0;

function automatic void staging_summary(string kind);
  $display("STAGING %s seed=%0d build=%s %s: %0d of %0d rounds failed, the model in %0d",
           test_name, seed, BUILD_NAME, kind, staging_failed, staging_rounds,
           staging_model_failed);
endfunction

task automatic staging_verdict(string what, string detail);
  bit model_ok;
  bit ok;
  staging_rounds++;
  staged_redo_check(what, model_ok, ok);
  if (!model_ok) staging_model_failed++;
  if (verbose || !ok)
    $display("STAGING %s seed=%0d build=%s %s: %s, %s, model %s", test_name, seed, BUILD_NAME,
             what, detail, ok ? "passed" : "failed", model_ok ? "right" : "wrong");

  // A broken channel is started afresh for the next round
  if (!ok) begin
    staging_failed++;
    reset_block(4);
    staged_redo_setup();
  end
endtask

// Line A's frame of first_count sequences stays open and ends bad. Line B's good frame of the
// next good_count sequences is applied on top, then line B opens a frame whose open_count
// sequences lie gap past them, so they are staged as ahead, and keeps it open. Line A's bad end
// comes just after B's open message number split completes (delay 0 to 3 cycles later), so
// its forward walk finds B's good messages ahead and puts them into the window. B's open frame
// then ends bad wait cycles after A's, and line A sends the good copy of every sequence
// afterwards, extra ones included. B's open frame carries level 0 changes with raised
// quantities, so a staged message of it that reaches the books shows in a top of book.
task automatic open_bad_round(int first_count, int good_count, int gap, int open_count, int split,
                              int delay, int wait_bad, int extra);
  rft_msg_t good[$];
  rft_msg_t part[$];
  rft_tb_frame first_bad;
  rft_tb_frame second;
  rft_tb_frame open_bad;
  rft_tb_frame copy;
  rft_tb_sent rec[4];
  bit mac_bad[2];
  bit [31:0] start_seq;
  int total;
  int open_first;
  int base;
  int second_start;
  int open_start;
  int first_end;
  int open_end;
  int open_hold;
  string what;

  start_seq = stim.next_seq[0];
  open_first = first_count + good_count + gap;
  total = open_first + open_count + extra;
  what = $sformatf("E %0d, %0d bad, %0d good, gap %0d, %0d open, split %0d+%0d, wait %0d, %0d more",
                   start_seq, first_count, good_count, gap, open_count, split, delay, wait_bad,
                   extra);

  // Good messages of the round in sequence order
  for (int k = 0; k < open_first; k++)
    good.push_back(stim.gen_random_op(urand(0, 3), k == first_count - 1 ||
                   k == first_count + good_count - 1 || k == open_first - 1 || urand(0, 3) == 0));
  for (int k = 0; k < open_count; k++) good.push_back(leg_change(urand(0, 3), k == open_count - 1));
  for (int k = 0; k < extra; k++) good.push_back(deep_op(urand(0, 3), k == extra - 1));

  for (int k = 0; k < first_count; k++) part.push_back(good[k]);
  first_bad = staging_bad_frame(part, mac_bad[0]);
  second = staging_good_frame(good, first_count, good_count);
  part.delete();
  for (int k = 0; k < open_count; k++) part.push_back(good[open_first+k]);
  open_bad = staging_bad_frame(part, mac_bad[1]);
  copy = staging_good_frame(good, 0, total);

  // Beat positions: first_bad has first_count + 1 messages, its last beat before the hold is
  // 4 * first_count + 9, and open_bad's is 4 * open_count + 9 after its start
  stim.align_lines();
  base = stim.line_q[0].size();
  second_start = base + 4 * first_count + urand(0, 4);
  open_start = second_start + last_beat(good_count) + 1 + urand(0, 6);
  first_end = open_start + message_beat(split) + delay;
  open_end = first_end + wait_bad;
  open_hold = open_end - (open_start + 4 * open_count + 9);
  if (open_hold < 0) open_hold = 0;
  rec[0] = place_frame(0, base, first_bad, mac_bad[0], first_end - (base + 4 * first_count + 9));
  rec[1] = place_frame(1, second_start, second);
  rec[2] = place_frame(1, open_start, open_bad, mac_bad[1], open_hold);
  rec[3] = place_frame(0, open_start + 4 * open_count + 10 + open_hold + 20, copy);
  wait_lines();
  wait_quiet();

  // Placement as planned
  if (rec[0].first_cycle + first_end - base != rec[2].first_cycle + message_beat(split) + delay)
    fail($sformatf("%s: frames started at %0d, %0d, %0d and %0d", what, rec[0].first_cycle,
                   rec[1].first_cycle, rec[2].first_cycle, rec[3].first_cycle));
  staging_verdict(what, $sformatf(
                  "A's bad end at %0d, B's good end at %0d, B's open message %0d at %0d, B's bad end at %0d",
                  rec[0].first_cycle + first_end - base,
                  rec[1].first_cycle + last_beat(good_count), split,
                  rec[2].first_cycle + message_beat(split),
                  rec[2].first_cycle + 4 * open_count + 9 + open_hold));
endtask

task automatic test_staged_open_bad();
  int waits[3] = '{4, 16, 60};
  staging_rounds = 0;
  staging_failed = 0;
  staging_model_failed = 0;
  staged_redo_setup();
  open_bad_round(3, 3, 3, 3, 1, 2, 40, 3);
  foreach (waits[w])
  for (int open_count = 1; open_count <= 5; open_count++)
  for (int split = 0; split < open_count; split++)
  for (int delay = 0; delay < 4; delay++)
    open_bad_round(urand(1, 4), urand(1, 4), urand(1, 3), open_count, split, delay, waits[w],
                   urand(0, 3));
  staging_summary("open frame dropped after a walk");
  check_all();
endtask

// Line A's frame of first_count sequences ends bad, and its rollback holds the classifier for
// about two cycles per entry. Line B's good frame of good_count sequences gap past them and
// its bad frame of bad_count sequences follow back to back, so that B's good messages queue
// behind the rollback, are classified as ahead after B's frame has ended good, and B's bad
// verdict lands offset cycles after A's. Line A then sends the good copy of every sequence
// except B's good ones, which only B's frame delivers.
int lag_near = 0;

task automatic lag_bad_round(int first_count, int gap, int good_count, int bad_count, int offset);
  rft_msg_t good[$];
  rft_msg_t part[$];
  rft_tb_frame first_bad;
  rft_tb_frame second;
  rft_tb_frame second_bad;
  rft_tb_frame fill;
  rft_tb_frame tail;
  rft_tb_sent rec[5];
  bit mac_bad[2];
  bit [31:0] start_seq;
  int good_first;
  int base;
  int first_verdict;
  int second_start;
  int bad_verdict;
  int fill_start;
  longint rollback_end;
  string what;

  start_seq = stim.next_seq[0];
  good_first = first_count + gap;
  what = $sformatf("E %0d, %0d bad on A, gap %0d, %0d good and %0d bad on B, offset %0d",
                   start_seq, first_count, gap, good_count, bad_count, offset);

  for (int k = 0; k < good_first + good_count + bad_count; k++)
    good.push_back(stim.gen_random_op(urand(0, 3), k == good_first - 1 ||
                   k == good_first + good_count - 1 || k == good_first + good_count + bad_count - 1 ||
                   urand(0, 3) == 0));

  for (int k = 0; k < first_count; k++) part.push_back(good[k]);
  first_bad = staging_bad_frame(part, mac_bad[0]);
  second = staging_good_frame(good, good_first, good_count);
  part.delete();
  for (int k = 0; k < bad_count; k++) part.push_back(good[good_first+good_count+k]);
  second_bad = staging_bad_frame(part, mac_bad[1]);
  fill = staging_good_frame(good, 0, good_first);
  tail = staging_good_frame(good, good_first + good_count, bad_count);

  // Verdicts come two cycles after the last beat, and second_bad has bad_count + 1 messages
  stim.align_lines();
  base = stim.line_q[0].size();
  first_verdict = base + 4 * first_count + 9 + 2;
  bad_verdict = first_verdict + offset;
  second_start = bad_verdict - 2 - (4 * bad_count + 9) - (last_beat(good_count) + 1);
  if (second_start < base) begin
    fail($sformatf("%s: line B would start before the round", what));
    return;
  end
  fill_start = bad_verdict + 20;
  rec[0] = place_frame(0, base, first_bad, mac_bad[0]);
  rec[1] = place_frame(1, second_start, second);
  rec[2] = place_frame(1, second_start + last_beat(good_count) + 1, second_bad, mac_bad[1]);
  rec[3] = place_frame(0, fill_start, fill);
  rec[4] = stim.queue_frame(0, tail);
  watch_first_rollback();
  wait_lines();
  wait_quiet();

  if (rec[2].first_cycle + 4 * bad_count + 11 - (rec[0].first_cycle + 4 * first_count + 11) !=
      offset)
    fail($sformatf("%s: frames started at %0d, %0d and %0d", what, rec[0].first_cycle,
                   rec[1].first_cycle, rec[2].first_cycle));

  // STATUS is sampled some cycles before each read returns, so the span is rough
  rollback_end = staging_rollback_last;
  if (rollback_end >= 0 && rec[2].first_cycle + 4 * bad_count + 11 >= rollback_end - 4 &&
      rec[2].first_cycle + 4 * bad_count + 11 <= rollback_end + good_count + 4)
    lag_near++;
  staging_verdict(what, $sformatf(
                  "A's verdict at %0d, B's good end at %0d, B's verdict at %0d, rollback seen from %0d to %0d",
                  rec[0].first_cycle + 4 * first_count + 11,
                  rec[1].first_cycle + last_beat(good_count),
                  rec[2].first_cycle + 4 * bad_count + 11, staging_rollback_first,
                  staging_rollback_last));
endtask

task automatic test_staged_lag_bad();
  int firsts[3] = '{40, 30, 42};
  int gaps[3] = '{0, 2, 1};
  int goods[3] = '{6, 4, 9};
  int bads[3] = '{1, 2, 1};
  staging_rounds = 0;
  staging_failed = 0;
  staging_model_failed = 0;
  lag_near = 0;
  staged_redo_setup();
  foreach (firsts[c])
  for (int offset = 0; offset <= 2 * firsts[c] + 24; offset++)
    lag_bad_round(firsts[c], gaps[c], goods[c], bads[c], offset);
  $display("STAGING %s seed=%0d build=%s %0d rounds with B's verdict near the end of the rollback",
           test_name, seed, BUILD_NAME, lag_near);
  staging_summary("lagging good frame");
  check_all();
endtask

task automatic run_staging_test(string name, output bit handled);
  handled = 1;
  case (name)
    "staged_open_bad": test_staged_open_bad();
    "staged_lag_bad": test_staged_lag_bad();
    default: handled = 0;
  endcase
endtask
