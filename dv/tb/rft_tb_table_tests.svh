// Register-table tests, included in rft_tb_top

// Response time of table accesses
localparam int TABLE_BOUND = 9;

bit table_bound_on = 0;
int table_worst = -1;
int table_measured = 0;
longint table_cycle = 0;
longint table_release = 0;
bit table_running = 0;
longint table_aw_cycle = -1;
longint table_w_cycle = -1;
longint table_ar_cycle = -1;
bit [15:0] table_aw_addr;
bit [15:0] table_ar_addr;
bit table_write_open = 0;
bit table_read_open = 0;
longint table_first_handshake = -1;

function automatic bit table_address(bit [15:0] addr);
  return addr >= RFT_REG_INSTRUMENT_BASE && addr < 16'h2000;
endfunction

function automatic void table_latency(bit write, bit [15:0] addr, longint last_handshake);
  int latency;
  latency = int'(table_cycle - last_handshake);
  if (!table_bound_on || !table_address(addr)) return;
  table_measured++;
  if (latency > table_worst) table_worst = latency;
  if (latency > TABLE_BOUND)
    fail($sformatf("table %s of %h answered %0d cycles after its last handshake",
                   write ? "write" : "read", addr, latency));
endfunction

// A response is seen no earlier than the edge after the handshake that completes its request
always @(posedge clk) begin
  table_cycle++;
  if (!rst_n) begin
    table_running = 0;
    table_aw_cycle = -1;
    table_w_cycle = -1;
    table_ar_cycle = -1;
    table_write_open = 0;
    table_read_open = 0;
    table_first_handshake = -1;
  end else begin
    if (!table_running) table_release = table_cycle;
    table_running = 1;
    if (table_write_open && bvalid) begin
      table_latency(1, table_aw_addr,
                    (table_aw_cycle > table_w_cycle) ? table_aw_cycle : table_w_cycle);
      table_write_open = 0;
      table_aw_cycle = -1;
      table_w_cycle = -1;
    end
    if (table_read_open && rvalid) begin
      table_latency(0, table_ar_addr, table_ar_cycle);
      table_read_open = 0;
      table_ar_cycle = -1;
    end
    if (table_first_handshake < 0 && ((awvalid && awready) || (arvalid && arready)))
      table_first_handshake = table_cycle;
    if (awvalid && awready) begin
      table_aw_cycle = table_cycle;
      table_aw_addr = awaddr;
    end
    if (wvalid && wready) table_w_cycle = table_cycle;
    if (arvalid && arready) begin
      table_ar_cycle = table_cycle;
      table_ar_addr = araddr;
      table_read_open = 1;
    end
    if (table_aw_cycle >= 0 && table_w_cycle >= 0 && !table_write_open) table_write_open = 1;
  end
end

function automatic void report_table_bound();
  $display("LATENCY %s seed=%0d build=%s table accesses answered within %0d cycles (%0d measured)",
           test_name, seed, BUILD_NAME, table_worst, table_measured);
endfunction

// Register addresses of the tables
function automatic bit [15:0] inst_addr(int instrument);
  return 16'(RFT_REG_INSTRUMENT_BASE + 4 * instrument);
endfunction

function automatic bit [15:0] spread_addr(int spread, int offset);
  return 16'(RFT_REG_SPREAD_BASE + RFT_REG_SPREAD_STRIDE * spread + offset);
endfunction

function automatic bit [15:0] threshold_addr(int spread, int direction, int offset);
  return 16'(RFT_REG_THRESHOLD_BASE + RFT_REG_THRESHOLD_STRIDE * spread + 32 * direction + offset);
endfunction

task automatic expect_register(bit [15:0] addr, string what);
  bit [31:0] data;
  reg_read(addr, data);
  model_sync();
  if (data != model.reg_read(addr))
    fail($sformatf("%s: %h reads %h, model %h", what, addr, data, model.reg_read(addr)));
endtask

// Every word of every table entry, unused words included
task automatic read_back_tables(string what);
  for (int i = 0; i < int'(CFG.instruments); i++) expect_register(inst_addr(i), what);
  for (int s = 0; s < int'(CFG.spreads); s++) begin
    for (int offset = 0; offset < 32; offset += 4) expect_register(spread_addr(s, offset), what);
    for (int d = 0; d < 2; d++)
      for (int offset = 0; offset < 32; offset += 4)
        expect_register(threshold_addr(s, d, offset), what);
  end
endtask

// Unused entries get values that differ in every field, so a read of the wrong entry shows
task automatic fill_unused_tables();
  for (int i = USED_INSTRUMENTS; i < int'(CFG.instruments); i++)
    reg_write(inst_addr(i), 32'(i % 4) | ((i % 3 == 0) ? 32'h100 : 32'h0));
  for (int s = USED_SPREADS; s < int'(CFG.spreads); s++) begin
    reg_write(spread_addr(s, 0), (s % 2 == 0) ? 32'h2 : 32'h0);
    reg_write(spread_addr(s, 4), $urandom());
    reg_write(spread_addr(s, 8), $urandom());
    for (int d = 0; d < 2; d++) begin
      for (int offset = 4; offset <= 16; offset += 4)
        reg_write(threshold_addr(s, d, offset), $urandom(), 4'(urand(1, 15)));
      reg_write(threshold_addr(s, d, 0), 32'(urand(0, 1)));
    end
  end
endtask

// A table write and a read presented in the same cycle
task automatic write_with_read(bit [15:0] write_addr, bit [31:0] data, bit [15:0] read_addr,
                               string what);
  bit [31:0] read_data;
  fork
    axil_write(write_addr, data, 4'hf);
    axil_read(read_addr, read_data);
  join
  model_sync();
  if (read_data != model.reg_read(read_addr))
    fail($sformatf("%s: read of %h with a write of %h waiting gave %h, model %h after the write",
                   what, read_addr, write_addr, read_data, model.reg_read(read_addr)));
endtask

// A table access presented while rst_n rises, accepted one cycle later
task automatic access_at_release(bit write, bit [15:0] addr, bit [31:0] data);
  bit [31:0] read_data;
  assert_reset();
  repeat (3) @(posedge clk);
  rst_n <= 1;
  if (write) axil_write(addr, data, 4'hf);
  else axil_read(addr, read_data);
  if (table_first_handshake != table_release + 1)
    fail($sformatf("first-cycle access of %h accepted %0d cycles after the release", addr,
                   table_first_handshake - table_release));
  if (!write && read_data != model.reg_read(addr))
    fail($sformatf("first-cycle read of %h gave %h, model %h", addr, read_data,
                   model.reg_read(addr)));
  if (write) expect_register(addr, "first-cycle write");
endtask

// Events on the given instruments, one frame on both lines
task automatic table_events(int channel, int first, int count, int events);
  for (int e = 0; e < events; e++) begin
    rft_tb_frame frame;
    frame = stim.incr_frame(channel);
    for (int k = 0; k < 3; k++) frame.add(stim.gen_random_op(first + urand(0, count - 1), k == 2));
    stim.queue_pair(frame, urand(0, 6));
  end
endtask

task automatic test_table_order();
  bit [31:0] data;
  int last;
  table_bound_on = 1;

  // First cycle after reset, a write and then a read of a table
  access_at_release(1, threshold_addr(1, 1, 4), 32'h1234_5678);
  access_at_release(0, threshold_addr(1, 1, 4), 0);
  reset_block();
  access_at_release(1, inst_addr(3), 32'h102);
  reset_block();

  configure(1);
  start_books();
  fill_unused_tables();
  read_back_tables("after configuration");

  // A threshold written while jobs of other spreads run, then events of its spread
  table_events(0, 0, 4, 3);
  wait_cycles(40);
  reg_write(threshold_addr(5, 0, 4), 32'hfffe_7960);
  reg_write(threshold_addr(5, 0, 8), 32'hf);
  table_events(3, 12, 3, 4);
  wait_quiet();

  // Spread 6 redefined with its sides disabled while channels 0 and 3 run
  table_events(0, 0, 4, 3);
  table_events(3, 12, 3, 3);
  wait_cycles(30);
  reg_write(threshold_addr(6, 0, 0), 0);
  reg_write(threshold_addr(6, 1, 0), 0);
  reg_write(spread_addr(6, 4), 32'h0000_0905);
  reg_write(threshold_addr(6, 0, 0), 1);
  reg_write(threshold_addr(6, 1, 0), 1);
  wait_quiet();
  table_events(1, 5, 1, 2);
  table_events(2, 9, 1, 2);
  wait_quiet();
  check_all();

  // Back to back on one entry, with byte strobes
  last = int'(CFG.spreads) - 1;
  axil_write(threshold_addr(last, 1, 4), 32'h1111_1111, 4'hf);
  axil_write(threshold_addr(last, 1, 4), 32'h2222_2222, 4'h1);
  axil_write(threshold_addr(last, 1, 4), 32'h3333_3333, 4'h6);
  axil_write(threshold_addr(last, 1, 4), 32'h4444_4444, 4'h8);
  expect_register(threshold_addr(last, 1, 4), "back-to-back writes to one entry");

  // Back to back on the three tables
  axil_write(inst_addr(int'(CFG.instruments) - 1), 32'h3, 4'hf);
  axil_write(spread_addr(last, 8), 32'h0000_0543, 4'hf);
  axil_write(threshold_addr(last, 0, 16), 32'h0004_5678, 4'hf);
  axil_write(spread_addr(last, 4), 32'h0a0b_0c0d, 4'h5);
  axil_write(inst_addr(int'(CFG.instruments) - 1), 32'h102, 4'h2);
  expect_register(inst_addr(int'(CFG.instruments) - 1), "back-to-back writes to the tables");
  expect_register(spread_addr(last, 8), "back-to-back writes to the tables");
  expect_register(threshold_addr(last, 0, 16), "back-to-back writes to the tables");
  expect_register(spread_addr(last, 4), "back-to-back writes to the tables");

  // A write and a read waiting together, same register, same entry and another table
  for (int round = 0; round < 4; round++) begin
    write_with_read(threshold_addr(last, 0, 12), $urandom(), threshold_addr(last, 0, 12),
                    "same register");
    write_with_read(threshold_addr(last, 1, 4), $urandom(), threshold_addr(last, 1, 8),
                    "same entry");
    write_with_read(spread_addr(last, 8), $urandom(), spread_addr(last, 8), "spread ratios");
    write_with_read(inst_addr(int'(CFG.instruments) - 2), 32'(urand(0, 3)),
                    inst_addr(int'(CFG.instruments) - 2), "instrument");
  end

  // The same under traffic
  table_events(0, 0, 4, 4);
  table_events(3, 12, 3, 4);
  for (int round = 0; round < 4; round++)
    write_with_read(threshold_addr(last, 0, 12), $urandom(), threshold_addr(last, 0, 12),
                    "same register under traffic");
  read_back_tables("at the end");
  check_all();
  report_table_bound();
endtask

// A spread redefined while disabled keeps its old row, and that row goes invalid with its old
// leg. Spread 1 moves from legs 1 and 3 to legs 5 and 7.
task automatic test_redefine_stale();
  rft_ladder_rsp_t rsp;
  int unsigned old_version;
  bit side;
  table_bound_on = 1;
  configure(1);
  start_books();
  table_events(0, 0, 4, 4);
  wait_quiet();
  check_ladders();
  read_ladder(1, RFT_KIND_IN_BID, rsp);
  if (!rsp.valid) fail("spread 1 invalid before its redefinition");
  old_version = rsp.version;

  reg_write(spread_addr(1, 0), 0);
  reg_write(spread_addr(1, 4), 32'h0000_0705);
  wait_quiet();
  check_redefined_row(old_version, "redefined, old legs valid");

  // Old leg 3 goes stale by a double-bit error found by its own update
  side = urand(0, 1);
  flip_double(0, side, 3);
  model_sync();
  model.ecc_uncorrectable(3);
  send_trigger(3, side);
  expect_counter(RFT_CNT_ECC_UNCORRECTED, "double flip on the old leg");
  check_redefined_row(old_version, "old leg 3 stale");

  // A new leg's traffic does not touch the disabled spread
  table_events(1, 5, 1, 2);
  wait_quiet();
  check_redefined_row(old_version, "after traffic on a new leg");

  // Enabled again, republished from the new legs
  reg_write(spread_addr(1, 0), 1);
  wait_quiet();
  read_ladder(1, RFT_KIND_IN_BID, rsp);
  if (rsp.version == old_version) fail("spread 1 not republished when enabled");
  check_ladders();

  recover(3);
  table_events(0, 0, 4, 3);
  table_events(1, 4, 4, 3);
  check_all();
  report_table_bound();
endtask

// Every kind of spread 1's row against the model, with its version unchanged
task automatic check_redefined_row(int unsigned old_version, string what);
  for (int kind = 0; kind < RFT_KINDS; kind++) begin
    rft_ladder_rsp_t rsp;
    rft_ladder_t expected;
    bit expected_valid;
    read_ladder(1, kind, rsp);
    expected = model_ladder(1, kind, expected_valid);
    if (rsp.version != old_version)
      fail($sformatf("%s: spread 1 version %0d, expected %0d", what, rsp.version, old_version));
    if (rsp.valid != expected_valid)
      fail($sformatf("%s: ladder 1/%0d valid %0d, model %0d", what, kind, rsp.valid,
                     expected_valid));
    else if (rsp.valid && rsp.ladder != expected)
      fail($sformatf("%s: ladder 1/%0d differs from the model", what, kind));
  end
endtask

// Instrument 5 (spreads 3, 6 and 7) disabled and enabled again, instrument 9 (spread 4, and 7
// in the ratio build) moved from channel 2 to channel 3. Traffic runs on the other channels
// during each write, so C of the channel whose F rises is settled. That traffic stays off the
// spreads of the written instrument, because a job queued just before the write can start
// after it and then find the instrument stale.
task automatic test_inst_disable();
  table_bound_on = 1;
  configure(1);
  start_books();
  table_events(1, 4, 4, 3);
  wait_quiet();

  // Disabled under traffic, then events on its channel
  table_events(0, 1, 3, 4);
  table_events(2, 10, 2, 4);
  wait_cycles(60);
  reg_write(inst_addr(5), 32'h001);
  wait_quiet();
  check_books();
  check_sequences();
  check_ladders();
  table_events(1, 6, 2, 3);
  table_events(0, 0, 1, 2);
  wait_quiet();
  check_ladders();

  // Enabled again it stays stale, and its messages are buffered
  table_events(3, 12, 4, 3);
  wait_cycles(40);
  reg_write(inst_addr(5), 32'h101);
  wait_quiet();
  table_events(1, 4, 4, 3);
  wait_quiet();
  check_books();
  check_ladders();

  // A later snapshot recovers it
  recover(5);
  table_events(1, 4, 4, 3);
  wait_quiet();
  check_books();
  check_ladders();

  // Moved to channel 3 under traffic on channels 0 and 1
  table_events(0, 1, 3, 4);
  table_events(1, 6, 2, 4);
  wait_cycles(60);
  reg_write(inst_addr(9), 32'h103);
  wait_quiet();
  check_books();
  check_sequences();
  check_ladders();
  table_events(3, 9, 1, 2);
  table_events(2, 8, 1, 2);
  wait_quiet();
  check_ladders();
  recover(9);
  table_events(3, 9, 1, 3);
  table_events(3, 12, 4, 2);

  // Channel 2 without instrument 9, which now belongs to channel 3. Its messages in a channel 2
  // frame would be malformed and discarded.
  table_events(2, 10, 2, 3);
  check_all();
  report_table_bound();
endtask

// Two events on a channel, each led by a message of a disabled instrument. That message is
// malformed, so the rest of the channel waits behind its gap until the gap expires, and the
// channel's enabled instruments then need snapshots. The channel moves on after them.
task automatic miss_disabled(int instrument, int channel);
  int others[$];
  for (int i = 0; i < USED_INSTRUMENTS; i++)
    if (i != instrument && inst_enable[i] && stim.inst_channel[i] == channel) others.push_back(i);

  for (int e = 0; e < 2; e++) begin
    rft_tb_frame frame;
    frame = stim.incr_frame(channel);
    frame.add(stim.gen_random_op(instrument, 0));
    for (int k = 0; k < 3; k++)
      frame.add(stim.gen_random_op(others[urand(0, others.size() - 1)], k == 2));
    stim.queue_pair(frame, urand(0, 6));
  end
  wait_lines();
  wait_cycles(700);
  check_books();
  check_sequences();
  foreach (others[i]) recover(others[i]);

  for (int e = 0; e < 3; e++) begin
    rft_tb_frame frame;
    frame = stim.incr_frame(channel);
    for (int k = 0; k < 3; k++)
      frame.add(stim.gen_random_op(others[urand(0, others.size() - 1)], k == 2));
    stim.queue_pair(frame, urand(0, 6));
  end
  wait_quiet();
  check_books();
  check_ladders();
endtask

// An instrument enabled again is stale with F at C - 1. Its snapshot at F - 1 is refused as
// older. Its own events are then buffered, and a snapshot at F of the book that it had at the
// enable replays them.
task automatic snapshots_at_floor(int instrument);
  gen_side_t saved[2];
  gen_side_t after[2];
  bit [31:0] data;
  bit [31:0] e;
  bit [31:0] c;
  bit [31:0] f;
  bit [31:0] r;
  int channel;
  channel = stim.inst_channel[instrument];
  model_sync();
  model.seq_state(channel, e, c, f, r);
  if (f != stim.next_seq[channel] - 1)
    fail($sformatf("instrument %0d enabled on channel %0d: model F %0d, last sequence %0d",
                   instrument, channel, f, stim.next_seq[channel] - 1));
  saved = stim.gen_book[instrument];

  stim.queue_snapshot(instrument, f - 1, 2);
  wait_quiet();
  expect_counter(RFT_CNT_SNAP_REJECTED_OLD, "snapshot at F - 1");
  expect_counter(RFT_CNT_SNAP_APPLIED, "snapshot at F - 1");
  check_books();
  check_ladders();

  table_events(channel, instrument, 1, 2);
  wait_quiet();
  check_books();
  after = stim.gen_book[instrument];
  stim.gen_book[instrument] = saved;
  stim.queue_snapshot(instrument, f, 2);
  stim.gen_book[instrument] = after;
  wait_lines();
  do reg_read(16'(RFT_REG_STALE_BASE + 4 * (instrument / 32)), data);
  while (data[instrument%32] && now - snapshot_end_cycle < 3000);
  wait_quiet();
  expect_counter(RFT_CNT_SNAP_APPLIED, "snapshot at F");
  check_books();
  check_sequences();
  check_ladders();
endtask

// Instrument 5 is disabled on channel 1 and misses messages that change its book, then it is
// enabled again on channel 1. Instrument 9 gets history on channel 2 (buffered messages left
// in the pool), moves to channel 3, is disabled there and misses messages in the same way, and
// is then enabled on channel 2 after that channel has moved on. Each write is made with its
// channel idle, and traffic during it stays off the spreads of the written instrument.
task automatic test_inst_reenable();
  table_bound_on = 1;
  configure(1);
  reg_write(RFT_REG_GAP_TIMEOUT, 300);
  start_books();
  table_events(1, 4, 4, 3);
  wait_quiet();
  check_books();

  // Instrument 5 disabled, then enabled again on its own channel
  reg_write(inst_addr(5), 32'h001);
  wait_quiet();
  check_books();
  check_sequences();
  check_ladders();
  miss_disabled(5, 1);
  table_events(3, 12, 4, 3);
  wait_cycles(40);
  reg_write(inst_addr(5), 32'h101);
  wait_quiet();
  check_books();
  check_sequences();
  check_ladders();
  snapshots_at_floor(5);
  table_events(1, 4, 4, 3);
  check_all();

  // History of instrument 9 on channel 2, then a move to channel 3
  make_stale(9);
  table_events(2, 9, 1, 2);
  wait_quiet();
  reg_write(inst_addr(9), 32'h103);
  wait_quiet();
  check_books();
  check_sequences();
  recover(9);
  table_events(3, 9, 1, 2);
  wait_quiet();
  check_books();
  check_ladders();

  // Disabled on channel 3, then enabled on channel 2 after channel 2 moved on
  reg_write(inst_addr(9), 32'h003);
  wait_quiet();
  check_books();
  check_sequences();
  miss_disabled(9, 3);
  table_events(2, 10, 2, 3);
  table_events(2, 8, 1, 2);
  wait_quiet();
  table_events(1, 6, 2, 3);
  wait_cycles(40);
  reg_write(inst_addr(9), 32'h102);
  wait_quiet();
  check_books();
  check_sequences();
  check_ladders();
  snapshots_at_floor(9);
  table_events(2, 8, 4, 3);
  table_events(3, 12, 4, 2);
  check_all();
  report_table_bound();
endtask

// Threshold registers read back, and one side disabled, while every leg is in many spreads at
// line rate
task automatic test_table_readback_load();
  int spreads;
  int reads;
  table_bound_on = 1;
  spreads = (int'(CFG.spreads) < 16) ? int'(CFG.spreads) : 16;
  configure(1);
  for (int s = 0; s < spreads; s++) begin
    if (CFG.ratio_build && s < 8)
      define_spread(s, 0, FANOUT_RATIOS[s], 4 + s % 4, -1, 8 + s % 4, s % 2, 2);
    else if (CFG.ratio_build)
      define_spread(s, 4 + s % 4, 1, 0, FANOUT_RATIOS[s%8], 12 + s % 4, -(s % 2), 6);
    else if (s < 8) define_spread(s, 0, 1, 4 + s % 4, -1, 0, 0, 2);
    else define_spread(s, 4 + s % 4, 1, 0, -1, 0, 0, 6);
  end
  start_books(1);

  for (int round = 0; round < 3; round++) begin
    for (int f = 0; f < 4; f++) begin
      rft_tb_frame frame_a;
      rft_tb_frame frame_b;
      frame_a = stim.incr_frame(0);
      frame_b = stim.incr_frame(1);
      for (int k = 0; k < RFT_MSGS_PER_FRAME_MAX; k++) begin
        frame_a.add(stim.gen_random_op(0, 1));
        frame_b.add(stim.gen_random_op(4 + k % 4, 1));
      end
      void'(stim.queue_frame(0, frame_a));
      void'(stim.queue_frame(1, frame_b));
    end

    // Reads of every threshold word and definition while the lines run
    reads = 0;
    while (stim.line_q[0].size() > 0 || stim.line_q[1].size() > 0) begin
      int s;
      s = reads % spreads;
      expect_register(threshold_addr(s, (reads / spreads) % 2, 4 * ((reads / (2 * spreads)) % 5)),
                      "threshold under load");
      if (reads % 4 == 0) expect_register(spread_addr(s, 4 * (reads % 3)), "spread under load");
      if (reads % 8 == 0) expect_register(inst_addr(reads % USED_INSTRUMENTS),
                                          "instrument under load");
      if (reads == 40) reg_write(threshold_addr(3 + round, 0, 0), 0);
      reads++;
    end
  end
  wait_quiet();
  check_all();
  report_table_bound();
endtask

task automatic run_table_test(string name, output bit handled);
  handled = 1;
  case (name)
    "table_order": test_table_order();
    "redefine_stale": test_redefine_stale();
    "inst_disable": test_inst_disable();
    "inst_reenable": test_inst_reenable();
    "table_readback_load": test_table_readback_load();
    default: handled = 0;
  endcase
endtask
