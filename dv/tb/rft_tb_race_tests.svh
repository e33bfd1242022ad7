// Snapshot start against a channel's first good frame, included in rft_tb_top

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

task automatic run_race_test(string name, output bit handled);
  handled = 1;
  case (name)
    "start_race": test_start_race();
    default: handled = 0;
  endcase
endtask
