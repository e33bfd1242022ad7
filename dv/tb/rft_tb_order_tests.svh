// Order of rollbacks that wait behind a running one, included in rft_tb_top

// A held frame on line A ends bad after good frames on line B and an open frame on B have filled
// the journal behind it. While its rollback runs, B's open frame ends bad, and then A's next
// frame ends bad delay cycles later. A's frame arrives during the rollback, so its messages
// wait in the line queue. Good copies of all three bad frames follow on the other lines.
task automatic rollback_order_round(int delay);
  rft_msg_t held_ops[$];
  rft_msg_t b_ops[$];
  rft_msg_t a_ops[$];
  rft_tb_frame held;
  rft_tb_frame b_frame;
  rft_tb_frame a_frame;
  int base;
  int b_start;
  int held_last;
  int beats;

  // Operations in sequence order per channel
  for (int k = 0; k < 3; k++) held_ops.push_back(stim.gen_random_op(urand(0, 3), k == 2));
  held = frame_of(0, held_ops, 0, 2);
  held.add(held_ops[2]);
  stim.align_lines();
  base = stim.line_q[0].size();

  // Good frames of channels 2 and 3 on line B
  for (int f = 0; f < 10; f++) begin
    rft_msg_t ops[$];
    channel_ops(2 + f % 2, 6, 3, ops);
    void'(stim.queue_frame(1, frame_of(2 + f % 2, ops, 0, 5)));
  end

  // The last message of each held frame is in its last beat, so it is never classified
  for (int k = 0; k < 4; k++) b_ops.push_back(stim.gen_random_op(4 + urand(0, 3), k == 3));
  b_frame = frame_of(1, b_ops, 0, 3);
  b_frame.add(b_ops[3]);
  beats = (b_frame.header_bytes() + b_frame.payload.size() + 7) / 8;
  b_start = stim.line_q[1].size();
  held_last = b_start + beats + 16;
  void'(stim.queue_frame(0, held, 1, 0, 0,
                         held_last - (base + (held.header_bytes() + held.payload.size() + 7) / 8 - 1)));
  void'(stim.queue_frame(1, b_frame, 1, 0, 0, held_last + 30 - (b_start + beats - 1)));

  // A's next frame, on channel 3 after B's good frames
  channel_ops(3, 2, 2, a_ops);
  a_frame = frame_of(3, a_ops, 0, 1);
  beats = (a_frame.header_bytes() + a_frame.payload.size() + 7) / 8;
  void'(stim.queue_frame(0, a_frame, 1, 30 + delay - beats));

  // Good copies
  void'(stim.queue_frame(1, frame_of(0, held_ops, 0, 2)));
  void'(stim.queue_frame(1, frame_of(3, a_ops, 0, 1)));
  void'(stim.queue_frame(0, frame_of(1, b_ops, 0, 3)));
  if (verbose) trace_rollbacks(600);
  wait_quiet();
endtask

task automatic test_rollback_order();
  bit [31:0] rollbacks;
  configure(1);
  start_books();
  reg_write(RFT_REG_DURATION_LIMIT, 4000);
  for (int k = 0; k < 8; k++) stim.queue_event(k % 4, 3, 3);
  wait_quiet();
  rollback_order_round(4);
  rollback_order_round(12);
  for (int k = 0; k < 8; k++) stim.queue_event(k % 4, 3, 3);
  wait_quiet();
  check_all();
  reg_read(16'(RFT_REG_COUNTER_BASE + 4 * RFT_CNT_ROLLBACK), rollbacks);
  $display("HIT %s seed=%0d build=%s rollbacks %0d", test_name, seed, BUILD_NAME, rollbacks);
endtask

task automatic run_order_test(string name, output bit handled);
  handled = 1;
  case (name)
    "rollback_order": test_rollback_order();
    default: handled = 0;
  endcase
endtask
