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

task automatic run_recovery_test(string name);
  case (name)
    "retract_stall": test_retract_stall();
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask
