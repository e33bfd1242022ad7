// Directed and random tests, included in rft_tb_top

// One frame with the given messages on both lines, then an idle array
task automatic send_frame(int channel, rft_msg_t msgs[$], int skew = 3, int settle = 90);
  rft_tb_frame frame;
  frame = stim.incr_frame(channel);
  foreach (msgs[i]) frame.add(msgs[i]);
  stim.queue_pair(frame, skew);
  wait_lines();
  wait_cycles(settle);
endtask


task automatic send_op(rft_op_e op, int instrument, bit side, int level, int quantity = 7);
  rft_msg_t msgs[$];
  int price;
  int k;
  k = level;
  case (op)
    RFT_OP_ADD: price = stim.add_price(instrument, side, k);
    RFT_OP_CHANGE: price = stim.gen_book[instrument][side].price[k];
    default: price = 0;
  endcase
  msgs.push_back(stim.op_msg(op, instrument, side, k, price, quantity, 1));
  send_frame(stim.inst_channel[instrument], msgs);
endtask

// An add of quantity zero fails the integrity check
task automatic make_stale(int instrument);
  rft_msg_t msgs[$];
  int price;
  price = stim.gen_book[instrument][0].price[0] + 1;
  msgs.push_back(stim.op_msg(RFT_OP_ADD, instrument, 0, 0, price, 0, 1));
  send_frame(stim.inst_channel[instrument], msgs);
  wait_quiet();
endtask

// Snapshot of the generator book at the channel's last sequence, then wait for the
// instrument to be valid, which can take a replay of the whole pool
task automatic recover(int instrument);
  bit [31:0] data;
  stim.queue_snapshot(instrument, stim.next_seq[stim.inst_channel[instrument]] - 1, 2);
  wait_lines();
  do reg_read(16'(RFT_REG_STALE_BASE + 4 * (instrument / 32)), data);
  while (data[instrument%32] && now - snapshot_end_cycle < 3000);
  last_recovery = now - snapshot_end_cycle;
  if (verbose)
    $display("[%0d] instrument %0d valid %0d cycles after its snapshot", now, instrument,
             last_recovery);
  wait_quiet();
endtask

// Start-up by snapshot, then spaced events on every channel
task automatic test_startup();
  configure(1);
  start_books();
  strict_timing = 1;
  for (int i = 0; i < 24; i++) begin
    stim.queue_event(i % 4, urand(1, 3), urand(0, 6));
    wait_lines();
    wait_cycles(90);
  end
  check_all();
endtask

// Every operation at every level, from an empty book to a full one and back
task automatic test_book_ops();
  int levels;
  int last;
  levels = int'(CFG.levels);
  last = levels - 1;
  configure(1);
  start_books();
  strict_timing = 1;
  for (int side = 0; side < 2; side++) begin
    while (stim.gen_book[0][side].count > 0) send_op(RFT_OP_DELETE, 0, side[0], 0);
    check_ladders();
    for (int k = 0; k < levels; k++) send_op(RFT_OP_ADD, 0, side[0], k, 5 + k);
    send_op(RFT_OP_ADD, 0, side[0], 0, 11);
    send_op(RFT_OP_ADD, 0, side[0], levels / 2, 12);
    send_op(RFT_OP_ADD, 0, side[0], last, 13);
    check_ladders();
    for (int k = 0; k < levels; k++) send_op(RFT_OP_CHANGE, 0, side[0], k, 20 + k);
    check_ladders();
    send_op(RFT_OP_DELETE, 0, side[0], last);
    send_op(RFT_OP_DELETE, 0, side[0], last / 2);
    for (int k = levels - 3; k >= 0; k--) send_op(RFT_OP_DELETE, 0, side[0], k);
    check_ladders();
    for (int k = 0; k < 3; k++) send_op(RFT_OP_ADD, 0, side[0], k, 3);
  end
  check_all();
endtask

// Operations that are not allowed make the instrument stale, a snapshot recovers it
task automatic test_integrity();
  rft_msg_t msgs[$];
  int count;
  int top_price;
  configure(1);
  start_books();
  while (stim.gen_book[1][0].count > 8) send_op(RFT_OP_DELETE, 1, 0, 0);
  for (int kind = 0; kind < 6; kind++) begin
    msgs.delete();
    count = stim.gen_book[1][0].count;
    top_price = stim.gen_book[1][0].price[0];
    case (kind)
      0: msgs.push_back(stim.op_msg(RFT_OP_CHANGE, 1, 0, count, 900, 5, 1));
      1: msgs.push_back(stim.op_msg(RFT_OP_DELETE, 1, 0, count, 0, 0, 1));
      2: msgs.push_back(stim.op_msg(RFT_OP_ADD, 1, 0, count + 1, 900, 5, 1));
      3: msgs.push_back(stim.op_msg(RFT_OP_ADD, 1, 0, 0, top_price + 1, 0, 1));
      4: msgs.push_back(stim.op_msg(RFT_OP_ADD, 1, 0, 1, top_price + 1, 5, 1));
      default: msgs.push_back(stim.op_msg(RFT_OP_CHANGE, 1, 0, 0, top_price, 0, 1));
    endcase
    send_frame(0, msgs);
    wait_quiet();
    check_books();
    recover(1);
    stim.queue_event(0, 2);
    wait_quiet();
  end
  check_all();
endtask

// A and B carry the same messages with skew, leadership flips and losses on one line
task automatic test_ab_dup();
  int skews[8] = '{0, 1, -1, 8, -8, 30, -30, 2};
  configure(1);
  start_books();
  strict_timing = 1;
  for (int i = 0; i < 16; i++) begin
    stim.queue_event(urand(0, 3), urand(1, 3), skews[i%8]);
    wait_lines();
    wait_cycles(90);
  end
  strict_timing = 0;

  // One line loses a frame, the other fills the gap
  for (int i = 0; i < 12; i++) begin
    rft_tb_frame lone;
    rft_tb_frame next;
    int channel;
    int lost;
    channel = urand(0, 3);
    lost = urand(0, 1);
    lone = stim.incr_frame(channel);
    lone.add(stim.gen_random_op(4 * channel + urand(0, 3), 1));
    next = stim.incr_frame(channel);
    next.add(stim.gen_random_op(4 * channel + urand(0, 3), 0));
    next.add(stim.gen_random_op(4 * channel + urand(0, 3), 1));
    stim.align_lines();
    void'(stim.queue_frame(1 - lost, lone, 0, 20));
    void'(stim.queue_frame(1 - lost, next));
    void'(stim.queue_frame(lost, next));
    wait_lines();
    wait_cycles(60);
  end
  check_all();
endtask

// Events spanning messages and frames, and several events in one frame
task automatic test_event_span();
  rft_msg_t msgs[$];
  configure(1);
  start_books();
  strict_timing = 1;
  for (int i = 0; i < 4; i++) begin
    msgs.delete();
    for (int k = 0; k < 5; k++) msgs.push_back(stim.gen_random_op(urand(0, 3), k == 4));
    send_frame(0, msgs);
  end
  for (int i = 0; i < 4; i++) begin
    msgs.delete();
    for (int k = 0; k < 3; k++) msgs.push_back(stim.gen_random_op(4 + urand(0, 3), 0));
    send_frame(1, msgs, 2, 20);
    msgs.delete();
    for (int k = 0; k < 2; k++) msgs.push_back(stim.gen_random_op(4 + urand(0, 3), k == 1));
    send_frame(1, msgs);
  end
  for (int i = 0; i < 4; i++) begin
    msgs.delete();
    msgs.push_back(stim.gen_random_op(8, 1));
    msgs.push_back(stim.gen_random_op(9, 0));
    msgs.push_back(stim.gen_random_op(10, 1));
    send_frame(2, msgs);
  end
  check_all();
endtask

// A header fault on line A, with a good copy on line B
task automatic header_case(int fault);
  rft_tb_frame frame;
  rft_tb_frame good;
  int channel;
  channel = urand(0, 1);
  frame = stim.incr_frame(channel);
  good = stim.incr_frame(channel);
  for (int k = 0; k < 2; k++) begin
    rft_msg_t msg;
    msg = stim.gen_random_op(4 * channel + urand(0, 1), k == 1);
    frame.add(msg);
    good.add(msg);
  end
  case (fault)
    0: frame.ether_type = 16'h86dd;
    1: begin
      frame.vlan = 1;
      frame.outer_type = 16'h9100;
    end
    2: begin
      frame.vlan = 1;
      frame.ether_type = 16'h0806;
    end
    3: frame.version_ihl = 8'h46;
    4: frame.version_ihl = 8'h55;
    5: frame.flags_fragment = 16'h2000;
    6: frame.flags_fragment = 16'h0001;
    7: frame.protocol = 8'd6;
    8: frame.ip_checksum_bad = 1;
    9: frame.dst_ip = 32'hef01_0002;
    10: frame.dst_port = 16'(INCR_PORT + 9);
    11: frame.dst_port = 16'(SNAP_PORT + channel);
    12: frame.udp_length_delta = 32;
    13: for (int i = 0; i < 4; i++) frame.payload.push_back(8'h00);
    14: begin
      frame.payload.delete();
      for (int i = 0; i < 47; i++) put_msg(frame.payload, frame.msgs[0], 0, 0);
    end
    15: frame.cut_at = (frame.vlan ? 18 : 14) + 20;
    default: frame.cut_at = (frame.vlan ? 18 : 14) + 28;
  endcase
  stim.align_lines();
  void'(stim.queue_frame(0, frame));
  void'(stim.queue_frame(1, good, 0, 6));
  wait_lines();
  wait_cycles(60);
endtask

// A bad frame end on line A, with a good copy on line B
task automatic bad_end_case(int cause, int skew, int channel = -1);
  rft_tb_frame frame;
  rft_tb_frame good;
  bit mac_bad;
  int hold;
  if (channel < 0) channel = urand(0, 3);
  frame = stim.incr_frame(channel);
  good = stim.incr_frame(channel);
  for (int k = 0; k < 3; k++) begin
    rft_msg_t msg;
    msg = stim.gen_random_op(4 * channel + urand(0, 3), k == 2);
    frame.add(msg);
    good.add(msg);
  end
  mac_bad = (cause == 0);
  hold = 0;

  // A bad frame also carries a wrong quantity, which the rollback must remove
  if (cause == 0 || cause == 3) frame.payload[19] = frame.payload[19] + 8'd50;
  case (cause)
    1: frame.cut_at = (frame.vlan ? 46 : 42) + 80;
    2: frame.extra_bytes = 8;
    3: frame.checksum_mode = CSUM_BAD;
    4: hold = int'(stim.duration_limit[15:0]) + 20;
    default: ;
  endcase
  stim.align_lines();
  if (skew < 0) stim.pad_line(0, stim.line_q[0].size() - skew);
  void'(stim.queue_frame(0, frame, mac_bad, 0, 0, hold));
  void'(stim.queue_frame(1, good, 0, (skew > 0) ? skew : 0));
  wait_lines();
  wait_cycles(100);
endtask

task automatic test_header_errors();
  rft_tb_frame frame;
  rft_msg_t msgs[$];
  configure(1);
  reg_write(16'(RFT_REG_CHANNEL_BASE + 8), 32'hef01_0001);
  reg_write(16'(RFT_REG_CHANNEL_BASE + 16 + 8), 32'hef01_0001);
  start_books();
  for (int fault = 0; fault < 17; fault++) header_case(fault);
  for (int cause = 0; cause < 5; cause++) bad_end_case(cause, 12);

  // Malformed messages carry an old sequence, so they leave no gap
  msgs.push_back(stim.op_msg(RFT_OP_CHANGE, 0, 0, 0, stim.gen_book[0][0].price[0], 9, 0));
  msgs.push_back(make_msg(RFT_OP_SNAP_HEADER, 0, 0, 1, stim.next_seq[0] - 1, 0, 0, 0));
  msgs.push_back(make_msg(RFT_OP_NONE, 0, 0, 1, stim.next_seq[0] - 1, 0, 5, 0));
  msgs.push_back(make_msg(RFT_OP_CHANGE, 0, 11, 1, stim.next_seq[0] - 1, 900, 5, 0));
  msgs.push_back(make_msg(RFT_OP_CHANGE, 0, 0, 300, stim.next_seq[0] - 1, 900, 5, 0));
  msgs.push_back(make_msg(RFT_OP_CHANGE, 0, 0, 100, stim.next_seq[0] - 1, 900, 5, 0));
  msgs.push_back(make_msg(RFT_OP_CHANGE, 0, 0, 5, stim.next_seq[0] - 1, 900, 5, 0));
  msgs.push_back(stim.op_msg(RFT_OP_CHANGE, 1, 1, 0, stim.gen_book[1][1].price[0], 9, 1));
  send_frame(0, msgs);

  // Incremental types on the snapshot line
  frame = new;
  frame.dst_port = 16'(SNAP_PORT + 2);
  frame.add(make_msg(RFT_OP_ADD, 0, 0, 8, 5, 900, 5, 1));
  void'(stim.queue_frame(LINE_SNAP, frame));
  check_all();
endtask

// A message lost on both lines expires the gap, and snapshots rebuild the channel
task automatic test_gap_expiry();
  configure(1);
  reg_write(RFT_REG_GAP_TIMEOUT, 300);
  start_books();
  stim.queue_event(1, 2);
  wait_quiet();
  stim.next_seq[1] += 1;
  stim.queue_event(1, 2);
  wait_lines();
  wait_cycles(700);
  check_books();
  for (int i = 4; i < 8; i++) recover(i);
  stim.queue_event(1, 3);
  check_all();
endtask

// Reset under traffic returns the block to its reset state, then traffic works again
task automatic test_reset_mid();
  bit [31:0] data;
  rft_ladder_rsp_t rsp;
  configure(1);
  start_books();
  dec_backpressure = 60;
  ladder_backpressure = 60;
  for (int i = 0; i < 12; i++) stim.queue_event(i % 4, 3, urand(0, 5));
  for (int i = 0; i < 20; i++) begin
    ladder_read_t read;
    read.id = ladder_next_id++;
    read.spread = i % USED_SPREADS;
    read.kind = i % RFT_KINDS;
    read.issue_cycle = 0;
    ladder_todo.push_back(read);
  end
  wait_cycles(150);
  reset_block(3);
  dec_backpressure = 0;
  ladder_backpressure = 0;

  for (int k = 0; k < RFT_CNT_COUNT; k++) begin
    reg_read(16'(RFT_REG_COUNTER_BASE + 4 * k), data);
    if (data != 0) fail($sformatf("counter %0d is %0d after reset", k, data));
  end
  for (int w = 0; w < 8; w++) begin
    reg_read(16'(RFT_REG_STALE_BASE + 4 * w), data);
    if (data != 32'hffff_ffff) fail($sformatf("STALE[%0d] %h after reset", w, data));
  end
  reg_read(RFT_REG_ID, data);
  if (data != RFT_ID_VALUE) fail($sformatf("ID %h", data));
  reg_read(RFT_REG_CONTROL, data);
  if (data != 0) fail("CONTROL not reset");
  reg_read(RFT_REG_GAP_TIMEOUT, data);
  if (data != 4096) fail("GAP_TIMEOUT not reset");
  reg_read(RFT_REG_DURATION_LIMIT, data);
  if (data != 256) fail("DURATION_LIMIT not reset");
  reg_read(RFT_REG_CHANNEL_STATE, data);
  if (data != 0) fail("CHANNEL_STATE not reset");
  reg_read(RFT_REG_INSTRUMENT_BASE, data);
  if (data != 0) fail("INSTRUMENT[0] not reset");
  reg_read(RFT_REG_SPREAD_BASE + 4, data);
  if (data != 0) fail("SPREAD_LEGS[0] not reset");
  for (int s = 0; s < USED_SPREADS; s++) begin
    for (int kind = 0; kind < RFT_KINDS; kind++) begin
      read_ladder(s, kind, rsp);
      if (rsp.valid || rsp.version != 0)
        fail($sformatf("ladder %0d/%0d valid %0d version %0d after reset", s, kind, rsp.valid,
                       rsp.version));
    end
  end

  // The traffic before the reset ran under back-pressure, so the figures start again here.
  // start_books returns 150 quiet cycles after the last snapshot beat, past the 48-cycle
  // bound for republishing the spreads that the table writes and snapshots queued, so the
  // array is idle for the measured events.
  worst_first = -1;
  worst_decision = -1;
  decisions_measured = 0;
  configure(1);
  start_books();
  strict_timing = 1;
  for (int i = 0; i < 8; i++) begin
    stim.queue_event(i % 4, 2, 3);
    wait_lines();
    wait_cycles(60);
  end
  check_all();
endtask

// A transfer on every port in the first cycle after reset ends
task automatic test_first_cycle();
  rft_tb_frame frame;
  rft_tb_sent recs[LINES];
  bit [31:0] data;
  rft_ladder_rsp_t rsp;
  for (int round = 0; round < 2; round++) begin
    ladder_read_t read;
    int id;
    assert_reset();
    repeat (3) @(posedge clk);
    #0.3;
    for (int l = 0; l < LINES; l++) begin
      frame = stim.incr_frame(0);
      if (l == LINE_SNAP) frame.dst_port = 16'(SNAP_PORT);
      frame.add(make_msg((l == LINE_SNAP) ? RFT_OP_SNAP_HEADER : RFT_OP_ADD, 0, 0, 0, 77, 900,
                         5, 1));
      recs[l] = stim.queue_frame(l, frame);
    end
    id = ladder_next_id++;
    read.id = id;
    read.spread = 0;
    read.kind = 0;
    read.issue_cycle = 0;
    ladder_todo.push_back(read);
    @(posedge clk);
    rst_n <= 1;
    fork
      axil_write(RFT_REG_CONTROL, 32'd1, 4'hf);
      axil_read(RFT_REG_ID, data);
    join
    if (data != RFT_ID_VALUE) fail($sformatf("first read of ID gave %h", data));
    while (!ladder_done.exists(id)) @(posedge clk);
    rsp = ladder_done[id];
    ladder_done.delete(id);
    if (rsp.valid || rsp.version != 0) fail("first ladder read not invalid version 0");
    wait_quiet();
    for (int l = 0; l < LINES; l++)
      if (recs[l].first_cycle != release_cycle + 1)
        fail($sformatf("line %0d first beat accepted at %0d, release seen at %0d", l,
                       recs[l].first_cycle, release_cycle));
    reg_read(RFT_REG_CONTROL, data);
    if (data != 1) fail("first write of CONTROL lost");
    check_counters();
  end

  // Then the block works from a normal start
  configure(1);
  start_books();
  stim.queue_event(0, 2);
  check_all();
endtask

// Ladder reads racing publication, and a later event touching a queued spread
task automatic test_ladder_race();
  rft_ladder_rsp_t old_rows[RFT_KINDS];
  rft_ladder_rsp_t seen[$];
  configure(1);
  start_books();
  for (int round = 0; round < 4; round++) begin
    ladder_read_t read;
    int first_id;
    for (int kind = 0; kind < RFT_KINDS; kind++) read_ladder(0, kind, old_rows[kind]);
    stim.queue_event(0, 1);
    first_id = ladder_next_id;
    for (int i = 0; i < 160; i++) begin
      read.id = ladder_next_id++;
      read.spread = (i % 3 == 2) ? 7 : 0;
      read.kind = (i / 3 + round) % RFT_KINDS;
      read.issue_cycle = 0;
      ladder_todo.push_back(read);
    end
    wait_quiet();
    for (int id = first_id; id < ladder_next_id; id++) begin
      rft_ladder_rsp_t rsp;
      if (!ladder_done.exists(id)) continue;
      rsp = ladder_done[id];
      ladder_done.delete(id);
      if (rsp.spread != 0) continue;
      if (rsp.version == old_rows[rsp.kind].version) begin
        if (rsp.ladder != old_rows[rsp.kind].ladder || rsp.valid != old_rows[rsp.kind].valid)
          fail($sformatf("ladder 0/%0d changed without a new version", rsp.kind));
      end else begin
        rft_ladder_t expected;
        bit valid;
        expected = model_ladder(0, rsp.kind, valid);
        if (rsp.version != old_rows[rsp.kind].version + 1)
          fail($sformatf("ladder 0/%0d version %0d after %0d", rsp.kind, rsp.version,
                         old_rows[rsp.kind].version));
        else if (rsp.valid != valid || (valid && rsp.ladder != expected))
          fail($sformatf("ladder 0/%0d version %0d is not the new row", rsp.kind, rsp.version));
      end
    end
  end

  // Spread 7 uses instruments 0 and 5, touched by events on channels 0 and 1
  for (int offset = 0; offset < 5; offset++) begin
    rft_tb_frame first;
    rft_tb_frame second;
    first = stim.incr_frame(0);
    first.add(stim.gen_random_op(0, 1));
    second = stim.incr_frame(1);
    second.add(stim.gen_random_op(5, 1));
    second.vlan = first.vlan;
    stim.align_lines();
    void'(stim.queue_frame(0, first));
    void'(stim.queue_frame(1, second, 0, offset));
    void'(stim.queue_frame(1, first, 0, 4));
    void'(stim.queue_frame(0, second, 0, 4 + offset));
    wait_lines();
    wait_cycles(80);
  end
  check_all();
endtask

// An event ending with a message for a stale instrument
task automatic test_stale_eoe();
  gen_side_t saved[2];
  gen_side_t after[2];
  bit [31:0] snapshot_seq;
  rft_msg_t msgs[$];
  configure(1);
  start_books();
  make_stale(3);
  check_books();
  recover(3);
  make_stale(3);
  strict_timing = 1;
  saved = stim.gen_book[3];
  snapshot_seq = stim.next_seq[0] - 1;
  for (int i = 0; i < 3; i++) begin
    msgs.delete();
    msgs.push_back(stim.gen_random_op(0, 0));
    msgs.push_back(stim.gen_random_op(3, 1));
    send_frame(0, msgs);
  end
  strict_timing = 0;
  wait_quiet();
  check_ladders();
  check_books();
  after = stim.gen_book[3];
  stim.gen_book[3] = saved;
  stim.queue_snapshot(3, snapshot_seq, 2);
  stim.gen_book[3] = after;
  wait_quiet();
  stim.queue_event(0, 2);
  check_all();
endtask

// Instrument 0 is a leg of spreads 0, 2 and 7, and both sides fire on each
task automatic test_fanout3();
  int first_index;
  int price;
  configure(1);
  start_books();
  strict_timing = 1;
  for (int i = 0; i < 6; i++) begin
    rft_msg_t msgs[$];
    first_index = decisions.size();
    price = stim.gen_book[0][i%2].price[0];
    msgs.push_back(stim.op_msg(RFT_OP_CHANGE, 0, i % 2, 0, price, 10 + i, 1));
    send_frame(0, msgs);
    if (decisions.size() - first_index != 6)
      fail($sformatf("change of a leg in three spreads gave %0d decisions",
                     decisions.size() - first_index));
    for (int d = first_index; d < decisions.size(); d++)
      if (decisions[d].cycle - event_cycle_before(decisions[d].spread, decisions[d].cycle) >
          DECISION_BOUND)
        fail($sformatf("decision %0d late", d));
  end
  check_all();
endtask

// Bad frames with decisions enabled, A first and B first
task automatic test_bad_frame();
  int skews[4] = '{4, 40, 80, -60};
  configure(1);
  start_books();
  for (int round = 0; round < 4; round++) begin
    for (int cause = 0; cause < 5; cause++) begin
      bad_end_case(cause, skews[round]);
      if (verbose) begin
        $display("[%0d] after round %0d cause %0d", now, round, cause);
        check_counters();
      end
    end
  end
  check_all();
endtask

// Mixed traffic with backpressure on the decision stream and the ladder port
task automatic test_random(int gap_max, int backpressure, int count);
  configure(1);
  start_books();
  dec_backpressure = backpressure;
  ladder_backpressure = backpressure;
  for (int i = 0; i < count; i++) begin
    int choice;
    int channel;
    channel = urand(0, 3);
    choice = urand(0, 19);
    if (choice < 12) begin
      stim.queue_event(channel, urand(1, 4), urand(-20, 20));
    end else if (choice < 15) begin
      bad_end_case(urand(0, 3), urand(-10, 30));
    end else if (choice < 17) begin
      rft_tb_frame frame;
      frame = stim.incr_frame(channel);
      frame.add(stim.gen_random_op(4 * channel + urand(0, 3), 1));
      stim.align_lines();
      void'(stim.queue_frame(urand(0, 1), frame, 0, 0, 3));
    end else begin
      header_case(urand(0, 15));
    end
    if (urand(0, 3) == 0) begin
      rft_ladder_rsp_t rsp;
      read_ladder(urand(0, USED_SPREADS - 1), urand(0, 7), rsp);
    end
    wait_cycles(urand(0, gap_max));
  end
  check_all();
endtask

// Sequences that wrap at 2^32 on every channel
task automatic test_seq_wrap();
  configure(1);
  near_wrap = 1;
  start_books();
  strict_timing = 1;
  for (int i = 0; i < 32; i++) begin
    stim.queue_event(i % 4, urand(1, 3), urand(-4, 4));
    wait_lines();
    wait_cycles(80);
  end
  check_all();
endtask

// 256 incrementals buffered for a stale instrument, replayed after its snapshot
task automatic test_replay256();
  gen_side_t saved[2];
  gen_side_t after[2];
  bit [31:0] snapshot_seq;
  bit [31:0] data;
  longint latency;
  configure(1);
  start_books();
  make_stale(1);
  saved = stim.gen_book[1];
  snapshot_seq = stim.next_seq[0] - 1;
  for (int f = 0; f < 8; f++) begin
    rft_tb_frame frame;
    frame = stim.incr_frame(0);
    for (int k = 0; k < 32; k++) frame.add(stim.gen_random_op(1, k == 31));
    stim.queue_pair(frame, 3);
  end
  wait_quiet();
  after = stim.gen_book[1];
  stim.gen_book[1] = saved;
  stim.queue_snapshot(1, snapshot_seq, 2);
  stim.gen_book[1] = after;
  wait_lines();
  do reg_read(RFT_REG_STALE_BASE, data); while (data[1] && now - snapshot_end_cycle < 5000);
  latency = now - snapshot_end_cycle;
  $display("RECOVERY %s seed=%0d build=%s 256 buffered incrementals valid within %0d cycles",
           test_name, seed, BUILD_NAME, latency);
  if (data[1] || latency > 600)
    fail($sformatf("instrument with 256 buffered incrementals valid after %0d cycles", latency));
  check_all();
endtask

// Snapshots that are ignored, refused, malformed or bad, then one that is accepted
task automatic test_snapshot_cases();
  gen_side_t saved[2];
  int price;
  configure(1);
  start_books();
  stim.queue_event(0, 2);
  wait_quiet();
  recover(0);
  make_stale(1);
  stim.queue_snapshot(1, stim.next_seq[0] - 20, 2);
  wait_quiet();
  stim.queue_snapshot(1, stim.next_seq[0] + 5, 2);
  wait_quiet();
  stim.queue_snapshot(1, stim.next_seq[0] - 1, 2, 1);
  wait_quiet();

  // Levels out of order, then a level of quantity zero
  saved = stim.gen_book[1];
  price = stim.gen_book[1][0].price[0];
  stim.gen_book[1][0].price[0] = stim.gen_book[1][0].price[1];
  stim.gen_book[1][0].price[1] = price;
  stim.queue_snapshot(1, stim.next_seq[0] - 1, 2);
  stim.gen_book[1] = saved;
  stim.gen_book[1][1].quantity[0] = 0;
  stim.queue_snapshot(1, stim.next_seq[0] - 1, 2);
  stim.gen_book[1] = saved;
  wait_quiet();
  check_books();

  recover(1);
  stim.queue_event(0, 3);
  check_all();
endtask

// Both lines at full rate, every message an event on a leg of up to three spreads
task automatic test_line_rate();
  bit [31:0] data;
  configure(0);
  start_books();
  for (int f = 0; f < 6; f++) begin
    rft_tb_frame frame;
    frame = stim.incr_frame(0);
    for (int k = 0; k < RFT_MSGS_PER_FRAME_MAX; k++) frame.add(stim.gen_random_op(urand(0, 3), 1));
    stim.queue_pair(frame, f % 3);
  end
  wait_quiet();
  foreach (LINE_RATE_ZERO[i]) begin
    reg_read(16'(RFT_REG_COUNTER_BASE + 4 * LINE_RATE_ZERO[i]), data);
    if (data != 0) fail($sformatf("counter %0d is %0d at line rate", LINE_RATE_ZERO[i], data));
  end
  check_all();
endtask

// Two channels of 12 instruments, with spreads on legs (j, j + 1) and (j, j + 4) for every third
// j, so that no leg is in more than three spreads. Both lines carry the same frames back to back
// for 5,000 cycles, each of 1 to 46 changes of levels below 10 on one channel, with the
// end-of-event flag on about one message in four and on the last of every frame. Events of
// several messages must not be coalesced either.
localparam int EVENT_INSTRUMENTS = 24;

task automatic test_line_rate_events();
  bit [31:0] data;
  bit [31:0] jobs;
  bit [31:0] coalesced;
  int spread;
  int start;
  int frames;
  int messages;

  configure(1);
  for (int i = 0; i < EVENT_INSTRUMENTS; i++)
    reg_write(16'(RFT_REG_INSTRUMENT_BASE + 4 * i), 32'h100 | 32'(i / 12));
  spread = 0;
  for (int j = 0; j < EVENT_INSTRUMENTS; j += 3) begin
    define_spread(spread, j, 1, j + 1, -1, 0, 0);
    spread++;
    if (j + 4 < EVENT_INSTRUMENTS) begin
      define_spread(spread, j, 1, j + 4, -1, 0, 0);
      spread++;
    end
  end

  // Full books, so that every level below 10 can change
  for (int c = 0; c < RFT_CHANNELS_MAX; c++) stim.next_seq[c] = 32'(1000 * (c + 1));
  for (int i = 0; i < EVENT_INSTRUMENTS; i++) begin
    stim.gen_fill(i, 10, 10);
    stim.queue_snapshot(i, stim.next_seq[i/12] - 1, 4);
  end
  wait_quiet();

  // The same frames on both lines, back to back
  stim.align_lines();
  stim.pad_line(1, stim.line_q[1].size() + urand(0, 3));
  start = stim.line_q[0].size();
  frames = 0;
  messages = 0;
  while (stim.line_q[0].size() - start < 5000) begin
    rft_tb_frame frame;
    int channel;
    int count;
    channel = urand(0, 1);
    count = urand(1, RFT_MSGS_PER_FRAME_MAX);
    frame = stim.incr_frame(channel);
    for (int k = 0; k < count; k++) begin
      int instrument;
      int level;
      bit side;
      instrument = 12 * channel + urand(0, 11);
      side = urand(0, 1);
      level = urand(0, stim.gen_book[instrument][side].count - 1);
      frame.add(stim.op_msg(RFT_OP_CHANGE, instrument, side, level,
                            stim.gen_book[instrument][side].price[level], urand(1, 40),
                            k == count - 1 || urand(0, 3) == 0));
    end
    void'(stim.queue_frame(0, frame));
    void'(stim.queue_frame(1, frame));
    frames++;
    messages += count;
  end
  wait_quiet();

  // Nothing lost or coalesced
  reg_read(16'(RFT_REG_COUNTER_BASE + 4 * RFT_CNT_JOB), jobs);
  reg_read(16'(RFT_REG_COUNTER_BASE + 4 * RFT_CNT_COALESCED), coalesced);
  $display("COALESCED %s seed=%0d build=%s %0d of %0d jobs coalesced, %0d frames, %0d messages",
           test_name, seed, BUILD_NAME, coalesced, jobs, frames, messages);
  foreach (LINE_RATE_ZERO[i]) begin
    reg_read(16'(RFT_REG_COUNTER_BASE + 4 * LINE_RATE_ZERO[i]), data);
    if (data != 0) fail($sformatf("counter %0d is %0d at line rate", LINE_RATE_ZERO[i], data));
  end
  for (int c = 0; c < 2; c++) begin
    reg_read(16'(RFT_REG_SEQ_BASE + 16 * c), data);
    if (data != stim.next_seq[c])
      fail($sformatf("SEQ_EXPECTED[%0d] %0d, %0d sent", c, data, stim.next_seq[c]));
  end

  // The model's books against the generator's beyond the usual instruments
  for (int i = USED_INSTRUMENTS; i < EVENT_INSTRUMENTS; i++) begin
    for (int side = 0; side < 2; side++) begin
      rft_row_t row;
      model_sync();
      row = model.book(i, side[0]);
      for (int k = 0; k < RFT_LEVELS_MAX; k++)
      if (row[k].quantity != 32'(stim.gen_book[i][side].quantity[k]) ||
          (row[k].quantity != 0 && row[k].price != 32'(stim.gen_book[i][side].price[k])))
        fail($sformatf("model book %0d/%0d level %0d differs from the generator", i, side, k));
    end
  end
  check_all();
endtask

// Decisions held back by order entry: the queue drops, notifications coalesce, retracts wait
task automatic test_backpressure();
  configure(1);
  start_books();
  dec_backpressure = 100;
  for (int i = 0; i < 12; i++) begin
    stim.queue_event(0, urand(1, 2));
    stim.align_lines();
    stim.pad_line(0, stim.line_q[0].size() + 20);
    stim.pad_line(1, stim.line_q[1].size() + 20);
  end
  bad_end_case(0, 4);
  wait_lines();
  wait_cycles(200);
  dec_backpressure = 0;
  stim.queue_event(1, 2);
  check_all();
endtask

// Gap expiry under traffic, then snapshots racing live messages of the same channel
task automatic test_recovery_race();
  gen_side_t saved[4][2];
  bit [31:0] snapshot_seq;
  configure(1);
  reg_write(RFT_REG_GAP_TIMEOUT, 200);
  start_books();
  stim.next_seq[2] += 1;
  for (int i = 0; i < 3; i++) begin
    stim.queue_event(2, urand(1, 3), urand(0, 6));
    stim.queue_event(urand(0, 1), 2, urand(0, 6));
  end
  for (int i = 0; i < 4; i++) saved[i] = stim.gen_book[8+i];
  snapshot_seq = stim.next_seq[2] - 1;
  wait_lines();
  wait_cycles(400);
  for (int i = 0; i < 3; i++) stim.queue_event(2, urand(1, 3), urand(0, 6));
  wait_lines();

  // Each snapshot carries the book at its S, and live messages keep coming
  for (int i = 0; i < 4; i++) begin
    gen_side_t live[2];
    live = stim.gen_book[8+i];
    stim.gen_book[8+i] = saved[i];
    stim.queue_snapshot(8 + i, snapshot_seq, 2);
    stim.gen_book[8+i] = live;
  end
  for (int i = 0; i < 6; i++) stim.queue_event(2, urand(1, 2), urand(0, 6));
  wait_quiet();
  stim.queue_event(2, 2);
  check_all();
endtask

// The first frame of a channel ends bad, so the channel starts from line B's good copy
task automatic test_start_bad_first();
  rft_tb_frame frame;
  rft_tb_frame good;
  configure(1);
  for (int c = 0; c < RFT_CHANNELS_MAX; c++) stim.next_seq[c] = 32'(500 * (c + 1));
  for (int i = 0; i < USED_INSTRUMENTS; i++) stim.gen_fill(i, 4, 4);
  frame = stim.incr_frame(0);
  good = stim.incr_frame(0);
  for (int k = 0; k < 3; k++) begin
    rft_msg_t msg;
    msg = stim.gen_random_op(urand(0, 3), k == 2);
    good.add(msg);
    msg.seq = msg.seq - 32'd300;
    frame.add(msg);
  end
  stim.align_lines();
  void'(stim.queue_frame(0, frame, 1));
  void'(stim.queue_frame(1, good, 0, 30));
  wait_quiet();
  check_all();
endtask

// Line A holds a frame open while line B fills the journal, so A's frame is treated as bad
task automatic test_journal_full();
  rft_tb_frame held;
  configure(1);
  reg_write(RFT_REG_DURATION_LIMIT, 3000);
  start_books();
  held = stim.incr_frame(0);
  held.add(stim.gen_random_op(urand(0, 3), 0));
  held.add(stim.gen_random_op(urand(0, 3), 1));
  stim.align_lines();
  void'(stim.queue_frame(0, held, 0, 0, 0, 1500));
  void'(stim.queue_frame(1, held, 0, 4));
  for (int f = 0; f < 7; f++) begin
    rft_tb_frame frame;
    frame = stim.incr_frame(0);
    for (int k = 0; k < RFT_MSGS_PER_FRAME_MAX; k++)
      frame.add(stim.gen_random_op(urand(0, 3), k % 5 == 4));
    void'(stim.queue_frame(1, frame));
  end
  wait_quiet();
  // The kill rolls back the whole journal, so end on a completed event before comparing
  stim.queue_event(0, 2);
  wait_quiet();
  check_all();
endtask

// More buffered incrementals than the replay pool holds: the oldest are discarded, F rises,
// an old snapshot is refused and a current one recovers the instrument
task automatic test_pool_overflow();
  gen_side_t saved[2];
  bit [31:0] old_seq;
  configure(0);
  start_books();
  make_stale(1);
  saved = stim.gen_book[1];
  old_seq = stim.next_seq[0] - 1;
  for (int f = 0; f < 24; f++) begin
    rft_tb_frame frame;
    frame = stim.incr_frame(0);
    for (int k = 0; k < RFT_MSGS_PER_FRAME_MAX; k++)
      frame.add(stim.gen_random_op(1, k == RFT_MSGS_PER_FRAME_MAX - 1));
    stim.queue_pair(frame, 2);
  end
  wait_quiet();
  begin
    gen_side_t live[2];
    live = stim.gen_book[1];
    stim.gen_book[1] = saved;
    stim.queue_snapshot(1, old_seq, 2);
    stim.gen_book[1] = live;
  end
  wait_quiet();
  check_books();
  recover(1);
  $display("RECOVERY %s seed=%0d full pool, valid within %0d cycles", test_name, seed,
           last_recovery);
  if (last_recovery > 600)
    fail($sformatf("instrument with a full pool valid after %0d cycles", last_recovery));
  stim.queue_event(0, 2);
  check_all();
endtask

// Book RAM bit flips. Copy 0 is the master, copies 1 to 3 are the mirrors of job slots 0 to 2.
task automatic flip_book(int copy, bit side, int instrument, int position);
`ifdef RFT_TB_NETLIST
  fail("book bit flips need the RTL book, not a netlist");
`else
  case (2 * copy + int'(side))
    0: u_dut.u_book.g_copy[0].u_copy.u_bid.flip(instrument, position);
    1: u_dut.u_book.g_copy[0].u_copy.u_ask.flip(instrument, position);
    2: u_dut.u_book.g_copy[1].u_copy.u_bid.flip(instrument, position);
    3: u_dut.u_book.g_copy[1].u_copy.u_ask.flip(instrument, position);
    4: u_dut.u_book.g_copy[2].u_copy.u_bid.flip(instrument, position);
    5: u_dut.u_book.g_copy[2].u_copy.u_ask.flip(instrument, position);
    6: u_dut.u_book.g_copy[3].u_copy.u_bid.flip(instrument, position);
    default: u_dut.u_book.g_copy[3].u_copy.u_ask.flip(instrument, position);
  endcase
`endif
  if (verbose)
    $display(
        "[%0d] flip copy %0d side %0d instrument %0d bit %0d", now, copy, side, instrument, position
    );
endtask

// Bit of a level word by kind: 0 data, 1 check, 2 overall parity
function automatic int ecc_bit(int kind);
  case (kind)
    0: return urand(0, 63);
    1: return urand(64, 70);
    default: return 71;
  endcase
endfunction

// A filled level of one side, so that the flipped word holds a live level
function automatic int live_level(int instrument, bit side);
  int count;
  count = stim.gen_book[instrument][side].count;
  return (count == 0) ? 0 : urand(0, count - 1);
endfunction

// Mirror rows read by exactly one job of the trigger's event. The trailing instrument closes
// a second event in the same frame without reading the row.
typedef struct {
  int copy;
  int row;
  int spread;
  int trigger;
  int trailing;
} mirror_case_t;

function automatic mirror_case_t mirror_case(int index);
  mirror_case_t mirror;
  mirror.copy = index + 1;
  case (index)
    0: begin
      mirror.row = 1;
      mirror.spread = 1;
      mirror.trigger = 3;
      mirror.trailing = 0;
    end
    1: begin
      mirror.row = 1;
      mirror.spread = 0;
      mirror.trigger = 0;
      mirror.trailing = 3;
    end
    default: begin
      mirror.row = 2;
      mirror.spread = 0;
      mirror.trigger = 0;
      mirror.trailing = 3;
    end
  endcase
  return mirror;
endfunction

// A change of level 0 on the trigger instrument, which fires both sides of every valid spread
// of it, then an event of trailing messages. The trailing event holds the frame open past the
// job's mirror read, so C has not moved when the error is found.
function automatic rft_tb_frame trigger_frame(int trigger, bit side, int trailing_count,
                                              int trailing);
  rft_tb_frame frame;
  rft_op_e op;
  int price;
  int level;
  level = 0;
  if (stim.gen_book[trigger][side].count == 0) begin
    op = RFT_OP_ADD;
    price = stim.add_price(trigger, side, level);
  end else begin
    op = RFT_OP_CHANGE;
    price = stim.gen_book[trigger][side].price[0];
  end
  frame = stim.incr_frame(stim.inst_channel[trigger]);
  frame.add(stim.op_msg(op, trigger, side, 0, price, urand(1, 40), 1));
  for (int k = 0; k < trailing_count; k++)
  frame.add(stim.gen_random_op(trailing, k == trailing_count - 1));
  return frame;
endfunction

task automatic send_trigger(int trigger, bit side, int trailing_count = 0, int trailing = 0);
  stim.queue_pair(trigger_frame(trigger, side, trailing_count, trailing), 3);
  wait_lines();
  wait_quiet();
endtask

task automatic expect_counter(int index, string what);
  bit [31:0] data;
  reg_read(16'(RFT_REG_COUNTER_BASE + 4 * index), data);
  model_sync();
  if (data != model.counter(index))
    fail($sformatf("%s: counter %0d is %0d, model %0d", what, index, data, model.counter(index)));
endtask

// Single-bit errors in every copy, in data, check and parity bits
task automatic test_ecc_single();
  configure(1);
  start_books();
  for (int round = 0; round < 2; round++) begin
    for (int kind = 0; kind < 3; kind++) begin
      for (int copy = 0; copy < 4; copy++) begin
        bit side;
        int row;
        int position;
        side = urand(0, 1);
        if (copy == 0) row = urand(0, USED_INSTRUMENTS - 1);
        else row = mirror_case(copy - 1).row;
        position = 72 * live_level(row, side) + ecc_bit(kind);
        flip_book(copy, side, row, position);
        model_sync();
        model.ecc_corrected(row);

        // The corrected row is rewritten, so the second event finds no error
        for (int pass = 0; pass < 2; pass++) begin
          if (copy == 0) send_trigger(row, side);
          else send_trigger(mirror_case(copy - 1).trigger, urand(0, 1));
        end
        expect_counter(RFT_CNT_ECC_CORRECTED, $sformatf(
                       "single flip copy %0d row %0d bit %0d", copy, row, position));
      end
    end
    check_ladders();
    check_books();
  end
  check_all();
endtask

// Two bits of one level word
function automatic void double_bits(output int first, output int second);
  case (urand(
      0, 3
  ))
    0: begin
      first  = urand(0, 31);
      second = urand(32, 63);
    end
    1: begin
      first  = urand(0, 63);
      second = urand(64, 70);
    end
    2: begin
      first  = urand(64, 70);
      second = 71;
    end
    default: begin
      first  = urand(0, 63);
      second = 71;
    end
  endcase
endfunction

task automatic flip_double(int copy, bit side, int row);
  int level;
  int first;
  int second;
  level = live_level(row, side);
  double_bits(first, second);
  flip_book(copy, side, row, 72 * level + first);
  flip_book(copy, side, row, 72 * level + second);
endtask

// No spread decides on a stale leg. A spread that has the instrument only as its listed leg
// keeps valid implied-in ladders, and the stale mark queues it again. When a job met the error,
// that job decides nothing, so the spread decides at most once per direction.
task automatic check_killed_job(int instrument, int first, bit by_job, string what);
  for (int s = 0; s < RFT_SPREADS_MAX; s++) begin
    int count[2];
    if (!spread_enable[s]) continue;
    count = '{0, 0};
    for (int d = first; d < decisions.size(); d++)
    if (decisions[d].spread == s) count[decisions[d].direction]++;
    if ((model.leg_instrument(
            s, 0
        ) == instrument || model.leg_instrument(
            s, 1
        ) == instrument) && count[0] + count[1] > 0)
      fail($sformatf(
           "%s: %0d decisions of spread %0d with leg %0d stale",
           what,
           count[0] + count[1],
           s,
           instrument
           ));
    else if (by_job && listed_enable[s] && model.listed_instrument(
            s
        ) == instrument && (count[0] > 1 || count[1] > 1))
      fail($sformatf(
           "%s: spread %0d decided %0d/%0d times with its listed leg %0d stale",
           what,
           s,
           count[0],
           count[1],
           instrument
           ));
  end
endtask

// Double-bit errors found by an update and by jobs, then ignored errors on a stale instrument
task automatic test_ecc_double();
  int first;
  configure(1);
  start_books();

  // Master, found by an update of the same side
  for (int round = 0; round < 3; round++) begin
    int row;
    bit side;
    row  = urand(0, 3) + 4 * urand(0, 3);
    side = urand(0, 1);
    flip_double(0, side, row);
    model_sync();
    model.ecc_uncorrectable(row);
    first = decisions.size();
    send_trigger(row, side);
    expect_counter(RFT_CNT_ECC_UNCORRECTED, $sformatf("double flip master row %0d", row));
    check_killed_job(row, first, 0, "double flip master");
    check_books();
    check_ladders();
    recover(row);
    stim.queue_event(stim.inst_channel[row], 2);
    wait_quiet();
    check_ladders();
  end

  // Mirrors, found by the job of an event on another leg
  for (int index = 0; index < 3; index++) begin
    mirror_case_t mirror;
    mirror = mirror_case(index);
    flip_double(mirror.copy, urand(0, 1), mirror.row);
    model_sync();
    model.ecc_uncorrectable(mirror.row);
    first = decisions.size();
    send_trigger(mirror.trigger, urand(0, 1), 6, mirror.trailing);
    expect_counter(RFT_CNT_ECC_UNCORRECTED, $sformatf("double flip copy %0d", mirror.copy));
    check_killed_job(mirror.row, first, 1, $sformatf("double flip copy %0d", mirror.copy));
    check_books();
    check_ladders();
    recover(mirror.row);
    send_trigger(mirror.trigger, urand(0, 1));
    check_ladders();
  end

  // Errors on a stale instrument are not counted
  make_stale(1);
  for (int copy = 0; copy < 3; copy++) begin
    flip_double(copy, 0, 1);
    flip_book(copy, 1, 1, 72 * live_level(1, 1) + ecc_bit(urand(0, 2)));
  end
  send_trigger(1, urand(0, 1));
  send_trigger(0, urand(0, 1));
  send_trigger(3, urand(0, 1));
  expect_counter(RFT_CNT_ECC_UNCORRECTED, "flips on a stale instrument");
  expect_counter(RFT_CNT_ECC_CORRECTED, "flips on a stale instrument");
  check_books();
  recover(1);
  send_trigger(0, urand(0, 1));
  send_trigger(3, urand(0, 1));
  check_all();
endtask

// Two bits of a leg's mirror row flip while the event that reads it is in flight
task automatic test_ecc_decision_in_flight();
  int delays[3] = '{0, 3, 6};
  configure(1);
  start_books();
  for (int round = 0; round < 6; round++) begin
    mirror_case_t mirror;
    rft_tb_frame frame;
    rft_tb_sent rec;
    int first;
    int others;
    bit side;
    mirror = mirror_case(round % 3);
    side   = urand(0, 1);

    // The model takes the error before the event, which leaves the state the killed job leaves
    model_sync();
    model.ecc_uncorrectable(mirror.row);
    first = decisions.size();
    frame = trigger_frame(mirror.trigger, urand(0, 1), 6, mirror.trailing);
    stim.align_lines();
    rec = stim.queue_frame(0, frame);
    void'(stim.queue_frame(1, frame, 0, 3));
    while (rec.next_msg == 0) @(posedge clk);
    wait_cycles(delays[round%3]);
    flip_double(mirror.copy, side, mirror.row);
    wait_lines();
    wait_quiet();

    expect_counter(RFT_CNT_ECC_UNCORRECTED, $sformatf(
                   "flip %0d cycles after the trigger, copy %0d", delays[round%3], mirror.copy));
    check_killed_job(mirror.row, first, 1, $sformatf(
                     "flip %0d cycles after the trigger", delays[round%3]));
    others = 0;
    for (int d = first; d < decisions.size(); d++)
    if (decisions[d].spread != mirror.spread) others++;
    if (others == 0) fail("the trigger event made no decision on its other spreads");
    check_books();
    check_ladders();
    recover(mirror.row);
    send_trigger(mirror.trigger, urand(0, 1));
    check_ladders();
  end
  check_all();
endtask

// Bit flips in the top-of-book copy, which only TOB_PRICE and TOB_QUANTITY read
task automatic flip_tob(bit side, int instrument, int position);
`ifdef RFT_TB_NETLIST
  fail("top-of-book bit flips need the RTL book, not a netlist");
`else
  if (side) u_dut.u_book.u_tob.u_ask.flip(instrument, position);
  else u_dut.u_book.u_tob.u_bid.flip(instrument, position);
`endif
  if (verbose)
    $display("[%0d] flip top of book side %0d instrument %0d bit %0d", now, side, instrument,
             position);
endtask

task automatic read_tob(int instrument, bit side, output bit [31:0] price,
                        output bit [31:0] quantity);
  reg_write(RFT_REG_TOB_SELECT, 32'(instrument) | 32'(side) << 8);
  reg_read(RFT_REG_TOB_PRICE, price);
  reg_read(RFT_REG_TOB_QUANTITY, quantity);
endtask

task automatic check_tob(int instrument, bit side, string what);
  bit [31:0] price;
  bit [31:0] quantity;
  rft_row_t row;
  read_tob(instrument, side, price, quantity);
  model_sync();
  row = model.book(instrument, side);
  if (model.is_stale(instrument))
    fail($sformatf("%s: instrument %0d stale in the model", what, instrument));
  else if (quantity != row[0].quantity || (quantity != 0 && price != row[0].price))
    fail($sformatf(
         "%s: top of book %0d side %0d reads %0d x %0d, model %0d x %0d",
         what,
         instrument,
         side,
         $signed(
             price
         ),
         quantity,
         $signed(
             row[0].price
         ),
         row[0].quantity
         ));
endtask

// The other leg of an enabled spread that has the instrument as a leg
function automatic int other_leg(int instrument);
  for (int s = 0; s < USED_SPREADS; s++) begin
    if (!spread_enable[s]) continue;
    if (model.leg_instrument(s, 0) == instrument) return model.leg_instrument(s, 1);
    if (model.leg_instrument(s, 1) == instrument) return model.leg_instrument(s, 0);
  end
  return -1;
endfunction

// Errors in the top-of-book copy, found by register reads of TOB_PRICE and TOB_QUANTITY
task automatic test_tob_ecc();
  int legs[6] = '{0, 1, 3, 5, 8, 13};
  configure(1);
  start_books();

  // A single flip reads right and is counted once. The word is rewritten, so a second flip
  // at another bit of it is a single error again.
  for (int round = 0; round < 12; round++) begin
    int row;
    bit side;
    int first;
    int second;
    row   = urand(0, USED_INSTRUMENTS - 1);
    side  = urand(0, 1);
    first = ecc_bit(round % 3);
    do second = ecc_bit(urand(0, 2)); while (second == first);
    flip_tob(side, row, first);
    check_tob(row, side, $sformatf("single flip at bit %0d", first));
    model.ecc_corrected(row);
    expect_counter(RFT_CNT_ECC_CORRECTED, $sformatf(
                   "single flip at bit %0d of instrument %0d side %0d", first, row, side));
    flip_tob(side, row, second);
    check_tob(row, side, $sformatf("second single flip at bit %0d", second));
    model.ecc_corrected(row);
    expect_counter(RFT_CNT_ECC_CORRECTED, $sformatf(
                   "second single flip at bit %0d of instrument %0d side %0d", second, row, side
                   ));
    expect_counter(RFT_CNT_ECC_UNCORRECTED, $sformatf(
                   "second single flip at bit %0d of instrument %0d side %0d", second, row, side
                   ));
  end
  check_books();

  // A double flip makes the instrument stale, raises F and republishes its spreads invalid.
  // Later reads of the stale instrument are ignored, and a snapshot recovers it.
  for (int round = 0; round < 6; round++) begin
    int row;
    int other;
    bit side;
    int first;
    int second;
    int decided;
    bit [31:0] price;
    bit [31:0] quantity;
    row  = legs[round];
    side = urand(0, 1);
    double_bits(first, second);
    flip_tob(side, row, first);
    flip_tob(side, row, second);
    read_tob(row, side, price, quantity);
    model_sync();
    model.ecc_uncorrectable(row);
    expect_counter(RFT_CNT_ECC_UNCORRECTED, $sformatf(
                   "double flip at bits %0d and %0d of instrument %0d side %0d", first, second,
                   row, side));
    expect_counter(RFT_CNT_ECC_CORRECTED, $sformatf("double flip of instrument %0d", row));
    wait_quiet();
    check_books();
    check_sequences();
    check_ladders();

    read_tob(row, side, price, quantity);
    read_tob(row, !side, price, quantity);
    expect_counter(RFT_CNT_ECC_UNCORRECTED, $sformatf("read of stale instrument %0d", row));
    expect_counter(RFT_CNT_ECC_CORRECTED, $sformatf("read of stale instrument %0d", row));

    other = other_leg(row);
    decided = decisions.size();
    send_trigger(other, urand(0, 1));
    check_killed_job(row, decided, 0, $sformatf("double flip of top of book %0d", row));
    check_ladders();

    recover(row);
    check_tob(row, 0, $sformatf("instrument %0d after its snapshot", row));
    check_tob(row, 1, $sformatf("instrument %0d after its snapshot", row));
    expect_counter(RFT_CNT_ECC_UNCORRECTED, $sformatf("instrument %0d after its snapshot", row));
    expect_counter(RFT_CNT_ECC_CORRECTED, $sformatf("instrument %0d after its snapshot", row));
    send_trigger(row, urand(0, 1));
    check_ladders();
  end
  check_all();
endtask

// A gap on channel 0 expires while instrument 1 replays 256 buffered incrementals
task automatic test_expiry_during_replay();
  int offsets[3] = '{40, 120, 200};
  int hits;
  configure(1);
  start_books();
  hits = 0;
  for (int round = 0; round < 3; round++) begin
    gen_side_t saved[2];
    gen_side_t after[2];
    bit [31:0] snapshot_seq;
    bit [31:0] data;
    bit seen_valid;
    rft_tb_frame ahead;
    int snapshot_beats;
    longint start;

    make_stale(1);
    saved = stim.gen_book[1];
    snapshot_seq = stim.next_seq[0] - 1;
    for (int f = 0; f < 8; f++) begin
      rft_tb_frame frame;
      frame = stim.incr_frame(0);
      for (int k = 0; k < 32; k++) frame.add(stim.gen_random_op(1, k == 31));
      stim.queue_pair(frame, 3);
    end
    wait_quiet();
    after = stim.gen_book[1];

    // The timeout is set so that the expiry lands inside the replay
    snapshot_beats = (46 + 32 * (1 + saved[0].count + saved[1].count)) / 8;
    reg_write(RFT_REG_GAP_TIMEOUT, 32'(snapshot_beats + offsets[round]));
    stim.next_seq[0] += 1;
    ahead = stim.incr_frame(0);
    ahead.add(stim.gen_random_op(0, 0));
    ahead.add(stim.gen_random_op(3, 1));
    stim.gen_book[1] = saved;
    stim.queue_snapshot(1, snapshot_seq, 0);
    stim.gen_book[1] = after;
    stim.queue_pair(ahead, 1);

    // Instrument 0 goes stale only by the expiry
    seen_valid = 0;
    start = now;
    do begin
      reg_read(RFT_REG_STALE_BASE, data);
      if (!data[1]) seen_valid = 1;
    end while (!data[0] && now - start < 3000);
    if (!data[0]) fail("the gap never expired");
    if (!seen_valid) hits++;
    $display("EXPIRY %s seed=%0d round %0d: expiry %0d cycles after the snapshot end, %s",
             test_name, seed, round, now - snapshot_end_cycle,
             seen_valid ? "after the replay" : "during the replay");
    wait_quiet();
    check_books();

    // A snapshot below the new F is refused, then current ones recover the channel
    stim.gen_book[1] = saved;
    stim.queue_snapshot(1, snapshot_seq, 2);
    stim.gen_book[1] = after;
    wait_quiet();
    reg_read(RFT_REG_STALE_BASE, data);
    if (!data[1]) fail("instrument 1 valid after a snapshot below F");
    check_books();
    reg_write(RFT_REG_GAP_TIMEOUT, 4096);
    for (int i = 0; i < 4; i++) recover(i);
    stim.queue_event(0, 2);
    wait_quiet();
    check_ladders();
  end
  $display("EXPIRY %s seed=%0d %0d of 3 expiries landed inside the replay", test_name, seed, hits);
  if (hits == 0) fail("no expiry landed inside a replay");
  check_all();
endtask

// Channels that start at or above 2^31, two of them wrapping at 2^32 with stale instruments
task automatic test_first_seq_high();
  bit [31:0] firsts[4] = '{32'h8000_0001, 32'hffff_ffb0, 32'h8000_0000, 32'hffff_ffe0};
  gen_side_t saved[2];
  bit [31:0] snapshot_seq;
  configure(1);
  for (int c = 0; c < RFT_CHANNELS_MAX; c++) stim.next_seq[c] = firsts[c];
  for (int i = 0; i < USED_INSTRUMENTS; i++) begin
    stim.gen_fill(i, urand(2, 10), urand(2, 10));
    stim.queue_snapshot(i, stim.next_seq[stim.inst_channel[i]] - 1, 4);
  end
  wait_quiet();
  for (int i = 0; i < 8; i++) begin
    stim.queue_event(i % 4, urand(1, 3), urand(-4, 4));
    wait_lines();
    wait_cycles(60);
  end
  check_ladders();

  // Instrument 5 buffers across the wrap, its snapshot is from before it
  make_stale(5);
  saved = stim.gen_book[5];
  snapshot_seq = stim.next_seq[1] - 1;
  for (int f = 0; f < 6; f++) begin
    rft_tb_frame frame;
    frame = stim.incr_frame(1);
    for (int k = 0; k < 16; k++) frame.add(stim.gen_random_op(4 + k % 4, k == 15));
    stim.queue_pair(frame, 2);
  end
  wait_quiet();
  if (stim.next_seq[1] > 32'h1000) fail("channel 1 did not wrap");
  begin
    gen_side_t live[2];
    bit [31:0] data;
    live = stim.gen_book[5];
    stim.gen_book[5] = saved;
    stim.queue_snapshot(5, snapshot_seq, 2);
    stim.gen_book[5] = live;
    wait_quiet();
    reg_read(RFT_REG_STALE_BASE, data);
    if (data[5]) fail("instrument 5 stale after a snapshot from before the wrap");
  end
  check_books();

  // Instrument 13 goes stale before the wrap and recovers after it
  make_stale(13);
  for (int i = 0; i < 16; i++) begin
    stim.queue_event(3, urand(2, 4), urand(-4, 4));
    wait_lines();
    wait_cycles(30);
  end
  if (stim.next_seq[3] > 32'h1000) fail("channel 3 did not wrap");
  recover(13);

  // Channels 0 and 2, near 2^31 from the start
  make_stale(9);
  for (int i = 0; i < 6; i++) begin
    stim.queue_event(2 * (i % 2), urand(1, 3), urand(-4, 4));
    wait_lines();
    wait_cycles(40);
  end
  recover(9);
  for (int i = 0; i < 8; i++) begin
    stim.queue_event(i % 4, urand(1, 3), urand(-4, 4));
    wait_lines();
    wait_cycles(60);
  end
  check_all();
endtask

// A job of spread 4 (channel 2) issues while line A holds a frame of channel 0 open, so it
// carries that frame's tag. The frame ends bad, and spread 4 must decide again exactly once.
task automatic test_retract_requeue();
  int exercised;
  configure(1);
  start_books();
  exercised = 0;
  for (int round = 0; round < 4; round++) begin
    rft_tb_frame held;
    rft_tb_frame other;
    rft_tb_sent held_rec;
    int first;
    int tag;
    longint retract_cycle;
    bit [63:0] cancelled[$];
    bit [63:0] again[$];

    held = stim.incr_frame(0);
    held.add(stim.gen_random_op(1, 0));
    held.add(stim.gen_random_op(3, 1));
    other = trigger_frame(8, urand(0, 1), 0, 0);
    first = decisions.size();
    stim.align_lines();
    held_rec = stim.queue_frame(0, held, 1, 0, 0, 120);
    void'(stim.queue_frame(1, other, 0, 30));
    stim.pad_line(1, stim.line_q[0].size() + 20);
    void'(stim.queue_frame(1, held));
    void'(stim.queue_frame(0, other, 0, 10));
    wait_lines();
    wait_quiet();

    tag = held_rec.tag;
    retract_cycle = -1;
    foreach (bad_frames[i])
    if (bad_frames[i].line == 0 && bad_frames[i].tag == tag)
      retract_cycle = bad_frames[i].bad_cycle;
    for (int d = first; d < decisions.size(); d++) begin
      bit [63:0] key;
      if (decisions[d].spread != 4) continue;
      key = {decisions[d].direction, decisions[d].price, decisions[d].quantity};
      if (decisions[d].cancelled) begin
        if (decisions[d].tag_a != 8'(tag))
          fail($sformatf("spread 4 decision cancelled without tag %0d", tag));
        cancelled.push_back(key);
      end else if (decisions[d].cycle > retract_cycle) begin
        again.push_back(key);
      end
    end
    if (cancelled.size() > 0) exercised++;
    if (again.size() != cancelled.size())
      fail($sformatf(
           "round %0d: %0d decisions of spread 4 cancelled, %0d made again",
           round,
           cancelled.size(),
           again.size()
           ));
    foreach (cancelled[i]) begin
      int found[$];
      found = again.find_first_index(x) with (x == cancelled[i]);
      if (found.size() == 0)
        fail($sformatf("round %0d: cancelled decision of spread 4 not made again", round));
      else again.delete(found[0]);
    end
    $display("REQUEUE %s seed=%0d round %0d: %0d decisions of spread 4 carried tag %0d", test_name,
             seed, round, cancelled.size(), tag);
    check_ladders();
  end
  if (exercised == 0) fail("no job of spread 4 carried the bad frame's tag");
  check_all();
endtask

// Line A holds a frame open while line B runs through every tag, so B takes a held tag again
task automatic test_tag_reuse();
  rft_tb_frame held;
  configure(1);
  reg_write(RFT_REG_DURATION_LIMIT, 20000);
  start_books();
  held = stim.incr_frame(0);
  held.add(stim.gen_random_op(urand(0, 3), 0));
  held.add(stim.gen_random_op(urand(0, 3), 1));
  stim.align_lines();
  void'(stim.queue_frame(0, held, 0, 0, 0, 9000));
  void'(stim.queue_frame(1, held, 0, 4));
  // Frames of duplicates take tags without journal entries
  for (int f = 0; f < 270; f++) begin
    rft_tb_frame frame;
    rft_msg_t duplicate;
    frame = stim.incr_frame(0);
    duplicate = '0;
    duplicate.op = RFT_OP_CHANGE;
    duplicate.end_of_event = 1'b1;
    duplicate.seq = 32'd990;
    duplicate.quantity = 32'd1;
    duplicate.price = 32'd1000;
    frame.add(duplicate);
    void'(stim.queue_frame(1, frame));
  end
  wait_quiet();
  stim.queue_event(0, 2);
  wait_quiet();
  check_all();
endtask

// Threshold registers read back after writes and after reset
task automatic check_threshold_regs(string when);
  bit [31:0] data;
  for (int spread = 0; spread < 4; spread++) begin
    for (int direction = 0; direction < 2; direction++) begin
      for (int offset = 0; offset <= 16'h10; offset += 4) begin
        bit [15:0] addr;
        addr = 16'(RFT_REG_THRESHOLD_BASE + 64 * spread + 32 * direction + offset);
        reg_read(addr, data);
        if (data != model.reg_read(addr))
          fail($sformatf("%s: threshold %0d/%0d offset %0h reads %h, model %h", when, spread,
                         direction, offset, data, model.reg_read(addr)));
      end
    end
  end
endtask

task automatic test_threshold_regs();
  configure(1);
  check_threshold_regs("configured");

  // Neighbours differ in every field
  write_threshold(0, 0, 0, 123, 2, 40);
  write_threshold(0, 1, 1, -77, 9, 0);
  write_threshold(1, 0, 1, 64'h7_1234_5678, 300, 1000);
  write_threshold(1, 1, 0, -64'h8_0000_0000, 0, 19'h7ffff);
  write_threshold(2, 1, 1, 5, 1, 1);
  reg_write(16'(RFT_REG_THRESHOLD_BASE + 64 * 3 + 12), 32'hffff_ffff);
  reg_write(16'(RFT_REG_THRESHOLD_BASE + 64 * 3 + 8), 32'hffff_ffff);
  check_threshold_regs("written");

  reset_block();
  check_threshold_regs("after reset");

  configure(1);
  start_books();
  stim.queue_event(0, 2);
  stim.queue_event(1, 2);
  check_all();
endtask

// Ladder reads stream past the cycle in which a leg of spread 0 goes stale. Reads between
// that cycle and the recomputed row still return the old version, and must be invalid.
task automatic test_stale_ladder_read();
  rft_ladder_rsp_t old_row;
  rft_tb_frame frame;
  int first_id;
  int window_reads;
  bit seen_invalid;
  configure(1);
  start_books();
  stim.queue_event(0, 1);
  wait_quiet();
  read_ladder(0, RFT_KIND_IN_BID, old_row);
  if (!old_row.valid) fail("spread 0 not valid before the stale leg");

  // Integrity failure on leg 1
  frame = stim.incr_frame(stim.inst_channel[1]);
  frame.add(stim.op_msg(RFT_OP_ADD, 1, 0, 0, stim.gen_book[1][0].price[0] + 1, 0, 1));
  stim.queue_pair(frame, 3);
  first_id = ladder_next_id;
  for (int i = 0; i < 600; i++) begin
    ladder_read_t read;
    read.id = ladder_next_id++;
    read.spread = 0;
    read.kind = i % 4;
    read.issue_cycle = 0;
    ladder_todo.push_back(read);
  end
  wait_quiet();

  window_reads = 0;
  seen_invalid = 0;
  for (int id = first_id; id < ladder_next_id; id++) begin
    rft_ladder_rsp_t rsp;
    if (!ladder_done.exists(id)) begin
      fail($sformatf("ladder read %0d never answered", id));
      continue;
    end
    rsp = ladder_done[id];
    ladder_done.delete(id);
    if (!rsp.valid) seen_invalid = 1;
    else if (seen_invalid) fail($sformatf("ladder read %0d valid after the leg went stale", id));
    if (!rsp.valid && rsp.version == old_row.version) window_reads++;
  end
  if (window_reads == 0) fail("no read between the stale leg and the new row came back invalid");
  if (verbose) $display("[%0d] %0d reads in the stale window", now, window_reads);
  check_books();
  check_ladders();

  recover(1);
  stim.queue_event(0, 2);
  check_all();
endtask

// Snapshot header with its own flags, followed by the given bid levels
task automatic send_snapshot_header(int instrument, int bids, int asks, bit header_end,
                                    int levels);
  rft_tb_frame frame;
  bit [31:0] seq;
  int channel;
  channel = stim.inst_channel[instrument];
  seq = stim.next_seq[channel] - 1;
  frame = new;
  frame.dst_port = 16'(SNAP_PORT + channel);
  frame.add(make_msg(RFT_OP_SNAP_HEADER, 0, 0, instrument, seq, 0, {16'd0, 8'(bids), 8'(asks)},
                     header_end));
  for (int k = 0; k < levels; k++)
    frame.add(make_msg(RFT_OP_SNAP_LEVEL, 0, k, instrument, seq, 500 - 2 * k, 5, k == levels - 1));
  void'(stim.queue_frame(LINE_SNAP, frame, 0, 2));
  wait_lines();
  wait_quiet();
endtask

// Headers that fail exactly one of the count check and the end-of-event check
task automatic test_snapshot_headers();
  configure(1);
  start_books();
  stim.queue_event(0, 2);
  wait_quiet();
  make_stale(1);

  send_snapshot_header(1, 0, 0, 0, 0);
  send_snapshot_header(1, 12, 0, 0, 12);
  send_snapshot_header(1, 11, 0, 0, 10);
  send_snapshot_header(1, 0, 13, 0, 0);
  check_books();
  check_counters();

  recover(1);
  stim.queue_event(0, 3);
  check_all();
endtask


task automatic run_test(string name);
  case (name)
    "startup": test_startup();
    "book_ops": test_book_ops();
    "integrity": test_integrity();
    "ab_dup": test_ab_dup();
    "event_span": test_event_span();
    "header_errors": test_header_errors();
    "gap_expiry": test_gap_expiry();
    "reset_mid": test_reset_mid();
    "first_cycle": test_first_cycle();
    "ladder_race": test_ladder_race();
    "stale_eoe": test_stale_eoe();
    "fanout3": test_fanout3();
    "bad_frame": test_bad_frame();
    "random": test_random(40, 30, 160);
    "stress": test_random(3, 70, 300);
    "recovery_race": test_recovery_race();
    "start_bad_first": test_start_bad_first();
    "journal_full": test_journal_full();
    "tag_reuse": test_tag_reuse();
    "pool_overflow": test_pool_overflow();
    "seq_wrap": test_seq_wrap();
    "replay256": test_replay256();
    "snapshot_cases": test_snapshot_cases();
    "line_rate": test_line_rate();
    "line_rate_events": test_line_rate_events();
    "backpressure": test_backpressure();
    "ecc_single": test_ecc_single();
    "ecc_double": test_ecc_double();
    "ecc_decision_in_flight": test_ecc_decision_in_flight();
    "tob_ecc": test_tob_ecc();
    "expiry_during_replay": test_expiry_during_replay();
    "first_seq_high": test_first_seq_high();
    "retract_requeue": test_retract_requeue();
    "threshold_regs": test_threshold_regs();
    "stale_ladder_read": test_stale_ladder_read();
    "snapshot_headers": test_snapshot_headers();
    default: run_recovery_test(name);
  endcase
endtask
