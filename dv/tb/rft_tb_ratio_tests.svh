// Ratio-build tests and wide fan-out, included in rft_tb_top

function automatic bit [31:0] ratio_field(int ratio);
  return 32'(ratio) & 32'h7;
endfunction

// A spread with signed ratios on up to three legs, listed spread when listed >= 0
task automatic define_spread(int spread, int leg0, int ratio0, int leg1, int ratio1, int leg2,
                             int ratio2, int listed = -1);
  bit [15:0] base;
  bit [31:0] legs;
  bit [31:0] ratios;
  base = 16'(RFT_REG_SPREAD_BASE + RFT_REG_SPREAD_STRIDE * spread);
  legs = 32'(leg0) | 32'(leg1) << 8 | 32'(leg2) << 16;
  if (listed >= 0) legs |= 32'(listed) << 24;
  ratios = ratio_field(ratio0) | ratio_field(ratio1) << 4 | ratio_field(ratio2) << 8;

  // The spread is disabled while it changes, so that no job sees half a definition
  reg_write(base, 32'd0);
  reg_write(base + 16'h4, legs);
  reg_write(base + 16'h8, ratios);
  write_threshold(spread, 0, 1, 100000, 1, 50);
  write_threshold(spread, 1, 1, -100000, 1, 50);
  reg_write(base, (listed < 0) ? 32'd1 : 32'd3);
endtask

// Crack, butterfly, ratio-0 legs, an all-zero spread, ratio 3, a cross-channel leg set and a
// spread that uses leg 2 only
task automatic ratio_setup();
  define_spread(0, 0, 3, 1, -2, 3, -1, 2);
  define_spread(1, 4, 1, 5, -2, 7, 1, 6);
  define_spread(2, 8, 2, 9, 0, 11, -1, 10);
  define_spread(3, 12, 0, 13, 0, 15, 0);
  define_spread(4, 13, -3, 15, 3, 0, 0, 14);
  define_spread(5, 0, -1, 5, 2, 11, 3);
  define_spread(6, 1, 0, 3, 0, 9, -2, 10);
  define_spread(7, 12, 1, 13, -1, 0, 0, 14);
endtask

// Instruments that are a used leg of exactly one spread in ratio_setup
localparam int SINGLE_SPREAD_LEGS[6] = '{1, 3, 4, 7, 8, 15};

// Full books give every valid ladder at least three levels. Spread 3 has no used leg, so
// all of its ladders are invalid, and spread 5 has no listed spread to consolidate with.
task automatic check_ratio_shape();
  for (int s = 0; s < 8; s++) begin
    for (int kind = 0; kind < 4; kind++) begin
      rft_ladder_rsp_t rsp;
      bit expect_valid;
      expect_valid = (s != 3) && !(s == 5 && kind >= 2);
      read_ladder(s, kind, rsp);
      if (!expect_valid && rsp.valid) fail($sformatf("ladder %0d/%0d valid", s, kind));
      if (expect_valid && (!rsp.valid || rsp.ladder[2].quantity == 0))
        fail($sformatf(
             "ladder %0d/%0d valid %0d with level 2 empty on full books", s, kind, rsp.valid));
      if (verbose)
        $display(
            "[%0d] ladder %0d/%0d level 0 %0d x %0d",
            now,
            s,
            kind,
            longint'($signed(
                rsp.ladder[0].price
            )),
            rsp.ladder[0].quantity
        );
    end
  end
endtask

task automatic ratio_start();
  if (!CFG.ratio_build) fail("ratio test run on the calendar build");
  configure(1);
  ratio_setup();
  start_books(1);
  check_ratio_shape();
endtask

// Top-level change, add and delete on both sides of every leg of a spread
task automatic exercise_leg(int instrument);
  for (int side = 0; side < 2; side++) begin
    send_op(RFT_OP_CHANGE, instrument, side[0], 0, urand(1, 40));
    send_op(RFT_OP_ADD, instrument, side[0], 1, urand(1, 9));
    send_op(RFT_OP_DELETE, instrument, side[0], 3);
    send_op(RFT_OP_CHANGE, instrument, side[0], 2, urand(1, 3));
  end
  check_ladders();
endtask

task automatic test_ratio_crack();
  int legs[7] = '{0, 1, 3, 4, 5, 7, 11};
  ratio_start();
  strict_timing = 1;
  check_ladders();
  foreach (legs[i]) exercise_leg(legs[i]);

  // Deep books on the crack legs, then thin ones
  for (int k = 0; k < 10; k++) send_op(RFT_OP_CHANGE, 0, 0, k, 40);
  for (int k = 0; k < 10; k++) send_op(RFT_OP_CHANGE, 1, 1, k, 1 + k);
  check_ladders();
  while (stim.gen_book[3][1].count > 1) send_op(RFT_OP_DELETE, 3, 1, 0);
  check_ladders();
  check_all();
endtask

// Read the version of every kind of one spread
task automatic read_versions(int spread, output int versions[RFT_KINDS]);
  rft_ladder_rsp_t rsp;
  for (int kind = 0; kind < RFT_KINDS; kind++) begin
    read_ladder(spread, kind, rsp);
    versions[kind] = int'(rsp.version);
  end
endtask

task automatic test_ratio_zero();
  int earlier[RFT_KINDS];
  int later  [RFT_KINDS];
  ratio_start();
  strict_timing = 1;

  // Every ask of instrument 13 below its ratio of 3, so spread 4 has no implied bid
  for (int k = 0; k < 10; k++) send_op(RFT_OP_CHANGE, 13, 1, k, 1 + k % 2);
  check_ladders();
  begin
    rft_ladder_rsp_t rsp;
    read_ladder(4, RFT_KIND_IN_BID, rsp);
    if (!rsp.valid || rsp.ladder[0].quantity != 0)
      fail($sformatf(
           "implied bid of spread 4 valid %0d, level 0 quantity %0d, expected empty",
           rsp.valid,
           rsp.ladder[0].quantity
           ));
  end
  for (int k = 0; k < 10; k++) send_op(RFT_OP_CHANGE, 13, 1, k, (k % 3 == 0) ? 2 : 3 * k + 3);
  check_ladders();
  for (int k = 0; k < 10; k += 2) send_op(RFT_OP_CHANGE, 15, 0, k, 1);
  check_ladders();

  // Ratio-0 leg 9 of spread 2 leaves it alone, spread 6 uses the same instrument
  read_versions(2, earlier);
  for (int i = 0; i < 4; i++) send_op(RFT_OP_CHANGE, 9, i % 2, 0, urand(1, 40));
  read_versions(2, later);
  if (earlier != later) fail("spread 2 recomputed by its ratio-0 leg");
  check_ladders();

  // The reserved ratio field 4 acts as -4
  define_spread(8, 1, 1, 3, 4, 0, 0);
  for (int i = 0; i < 4; i++) send_op(RFT_OP_CHANGE, 3, i % 2, i, urand(1, 40));
  send_op(RFT_OP_CHANGE, 3, 1, 0, 7);
  check_ladders();

  // Spread 3 has only ratio-0 legs
  for (int i = 0; i < 4; i++) send_op(RFT_OP_CHANGE, 12 + (i % 2) * 3, i % 2, 0, urand(1, 40));
  foreach (decisions[i]) if (decisions[i].spread == 3) fail("decision on a spread with no legs");
  check_all();
endtask

// Spaced events on single-spread legs, every decision checked against the bound
task automatic test_ratio_latency();
  int worst_own = -1;
  ratio_start();
  strict_timing = 1;
  for (int i = 0; i < 48; i++) begin
    int instrument;
    int first_index;
    int side;
    instrument = SINGLE_SPREAD_LEGS[i%6];
    side = (i / 6) % 2;
    first_index = decisions.size();
    send_op(RFT_OP_CHANGE, instrument, side[0], 0, urand(1, 40));

    // Buy and sell leave one beat apart
    for (int d = first_index; d < decisions.size(); d++) begin
      int latency;
      latency = int'(decisions[d].cycle -
                     event_cycle_before(decisions[d].spread, decisions[d].cycle));
      if (latency > worst_own) worst_own = latency;
      if (latency > DECISION_BOUND + (d - first_index))
        fail($sformatf(
             "decision %0d of spread %0d after %0d cycles",
             decisions[d].number,
             decisions[d].spread,
             latency
             ));
    end
    if (decisions.size() == first_index)
      fail($sformatf("no decision after a change of instrument %0d", instrument));
  end
  $display("LATENCY %s seed=%0d build=%s single-spread decisions within %0d cycles", test_name,
           seed, BUILD_NAME, worst_own);
  check_all();
endtask

// Both lines at full rate with the same frames, every message an event on legs of up to
// three ratio spreads, so nothing may be lost or coalesced
task automatic test_ratio_line_rate();
  bit [31:0] data;
  ratio_start();
  for (int f = 0; f < 6; f++) begin
    rft_tb_frame frame;
    frame = stim.incr_frame(f % 2);
    for (int k = 0; k < RFT_MSGS_PER_FRAME_MAX; k++)
    frame.add(stim.gen_random_op(4 * (f % 2) + urand(0, 3), 1));
    stim.queue_pair(frame, f % 3);
  end
  wait_quiet();
  foreach (LINE_RATE_ZERO[i]) begin
    reg_read(16'(RFT_REG_COUNTER_BASE + 4 * LINE_RATE_ZERO[i]), data);
    if (data != 0) fail($sformatf("counter %0d is %0d at line rate", LINE_RATE_ZERO[i], data));
  end
  check_all();
endtask

task automatic test_ratio_random(int count);
  ratio_start();
  dec_backpressure = 20;
  ladder_backpressure = 20;
  for (int i = 0; i < count; i++) begin
    int choice;
    choice = urand(0, 9);
    if (choice < 7) stim.queue_event(urand(0, 3), urand(1, 4), urand(-20, 20));
    else if (choice < 9) bad_end_case(urand(0, 3), urand(-10, 30));
    else begin
      rft_ladder_rsp_t rsp;
      read_ladder(urand(0, USED_SPREADS - 1), urand(0, RFT_KINDS - 1), rsp);
    end
    wait_cycles(urand(0, 30));
  end
  check_all();
endtask

localparam int FANOUT_RATIOS[8] = '{1, -2, 3, -1, 2, -3, 1, 3};

// Instrument 0 is a leg of 16 spreads and instruments 4 to 7 of four each. Line A carries
// channel 0 and line B channel 1, both back to back. The ratio build gives instrument 0 a
// different ratio in each spread and half of the spreads a third leg on a quiet channel.
task automatic test_fanout16();
  bit [31:0] data;
  configure(1);
  for (int s = 0; s < 16; s++) begin
    if (CFG.ratio_build && s < 8)
      define_spread(s, 0, FANOUT_RATIOS[s], 4 + s % 4, -1, 8 + s % 4, s % 2, 2);
    else if (CFG.ratio_build)
      define_spread(s, 4 + s % 4, 1, 0, FANOUT_RATIOS[s%8], 12 + s % 4, -(s % 2), 6);
    else if (s < 8) define_spread(s, 0, 1, 4 + s % 4, -1, 0, 0, 2);
    else define_spread(s, 4 + s % 4, 1, 0, -1, 0, 0, 6);
  end
  start_books(1);
  for (int f = 0; f < 4; f++) begin
    rft_tb_frame frame;
    frame = stim.incr_frame(0);
    for (int k = 0; k < RFT_MSGS_PER_FRAME_MAX; k++) frame.add(stim.gen_random_op(0, 1));
    stim.queue_pair(frame, f % 3);
  end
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
  wait_quiet();

  reg_read(16'(RFT_REG_COUNTER_BASE + 4 * RFT_CNT_OVERFLOW_A), data);
  if (data != 0) fail($sformatf("line A overflow counter %0d with 16 spreads", data));
  reg_read(16'(RFT_REG_COUNTER_BASE + 4 * RFT_CNT_OVERFLOW_B), data);
  if (data != 0) fail($sformatf("line B overflow counter %0d with 16 spreads", data));
  reg_read(16'(RFT_REG_COUNTER_BASE + 4 * RFT_CNT_COALESCED), data);
  $display("COALESCED %s seed=%0d build=%s %0d jobs coalesced", test_name, seed, BUILD_NAME, data);
  if (data == 0) fail("no coalescing with a leg in 16 spreads at line rate");
  check_all();
endtask

task automatic run_ratio_test(string name, output bit handled);
  handled = 1;
  case (name)
    "ratio_crack": test_ratio_crack();
    "ratio_zero": test_ratio_zero();
    "ratio_latency": test_ratio_latency();
    "ratio_line_rate": test_ratio_line_rate();
    "ratio_random": test_ratio_random(150);
    "fanout16": test_fanout16();

    // The common test body, on ratio spreads in the ratio build
    "fanout3", "replay256": begin
      ratio_spreads = CFG.ratio_build;
      handled = 0;
    end
    default: handled = 0;
  endcase
endtask
