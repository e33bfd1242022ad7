// Cover points of the test plan, sampled at the ports and at the counter increments

  rft_rx_counts_t    cover_rx[3];
  rft_arb_counts_t   cover_arb;
  rft_book_counts_t  cover_book;
  rft_recov_counts_t cover_recov;
  rft_syst_counts_t  cover_syst;
  rft_dec_counts_t   cover_dec;
  rft_decision_beat_t cover_decision;
  logic              cover_waiting;

  assign cover_rx[0]     = u_dut.rx_a_counts;
  assign cover_rx[1]     = u_dut.rx_b_counts;
  assign cover_rx[2]     = u_dut.rx_s_counts;
  assign cover_arb       = u_dut.arb_counts;
  assign cover_book      = u_dut.book_counts;
  assign cover_recov     = u_dut.recov_counts;
  assign cover_syst      = u_dut.syst_counts;
  assign cover_dec       = u_dut.dec_counts;
  assign cover_decision  = dec_tdata;

  // A beat counts as stalled when it waited at least one cycle with tready low
  always_ff @(posedge clk) begin
    if (!rst_n) cover_waiting <= 1'b0;
    else cover_waiting <= dec_tvalid && !dec_tready;
  end

  // Receivers of lines A and B and the snapshot line
  covergroup cover_frames @(posedge clk);
    a_frame_good: coverpoint cover_rx[0].frame_good iff (rst_n) {bins seen = {1'b1};}
    a_frame_bad: coverpoint cover_rx[0].frame_bad iff (rst_n) {bins seen = {1'b1};}
    a_header_drop: coverpoint cover_rx[0].header_drop iff (rst_n) {bins seen = {1'b1};}
    a_malformed: coverpoint cover_rx[0].malformed iff (rst_n) {bins seen = {1'b1};}
    b_frame_good: coverpoint cover_rx[1].frame_good iff (rst_n) {bins seen = {1'b1};}
    b_frame_bad: coverpoint cover_rx[1].frame_bad iff (rst_n) {bins seen = {1'b1};}
    b_header_drop: coverpoint cover_rx[1].header_drop iff (rst_n) {bins seen = {1'b1};}
    b_malformed: coverpoint cover_rx[1].malformed iff (rst_n) {bins seen = {1'b1};}
    s_frame_good: coverpoint cover_rx[2].frame_good iff (rst_n) {bins seen = {1'b1};}
    s_frame_bad: coverpoint cover_rx[2].frame_bad iff (rst_n) {bins seen = {1'b1};}
    s_header_drop: coverpoint cover_rx[2].header_drop iff (rst_n) {bins seen = {1'b1};}
    s_malformed: coverpoint cover_rx[2].malformed iff (rst_n) {bins seen = {1'b1};}
  endgroup

  // Classifier, book, recovery and array events
  covergroup cover_events @(posedge clk);
    applied: coverpoint cover_arb.applied iff (rst_n) {bins seen = {1'b1};}
    shadow: coverpoint cover_arb.shadow iff (rst_n) {bins seen = {1'b1};}
    duplicate: coverpoint cover_arb.duplicate iff (rst_n) {bins seen = {1'b1};}
    ahead: coverpoint cover_arb.ahead iff (rst_n) {bins seen = {1'b1};}
    gap: coverpoint cover_arb.gap iff (rst_n) {bins seen = {1'b1};}
    expiry: coverpoint cover_arb.expiry iff (rst_n) {bins seen = {1'b1};}
    overflow_a: coverpoint cover_arb.overflow_a iff (rst_n) {bins seen = {1'b1};}
    overflow_b: coverpoint cover_arb.overflow_b iff (rst_n) {bins seen = {1'b1};}
    ecc_corrected: coverpoint cover_book.ecc_corrected iff (rst_n) {bins seen = {1'b1};}
    ecc_uncorrected: coverpoint cover_book.ecc_uncorrected iff (rst_n) {bins seen = {1'b1};}
    integrity_fail: coverpoint cover_book.integrity_fail iff (rst_n) {bins seen = {1'b1};}
    rollback: coverpoint cover_book.rollback iff (rst_n) {bins seen = {1'b1};}
    journal_full: coverpoint cover_book.journal_full iff (rst_n) {bins seen = {1'b1};}
    snap_applied: coverpoint cover_recov.snap_applied iff (rst_n) {bins seen = {1'b1};}
    snap_rejected_old: coverpoint cover_recov.snap_rejected_old iff (rst_n) {bins seen = {1'b1};}
    snap_rejected_ahead: coverpoint cover_recov.snap_rejected_ahead iff (rst_n) {bins seen = {1'b1};}
    snap_rejected_journal: coverpoint cover_recov.snap_rejected_journal iff (rst_n) {
      bins seen = {1'b1};
    }
    snap_ignored: coverpoint cover_recov.snap_ignored iff (rst_n) {bins seen = {1'b1};}
    snap_malformed: coverpoint cover_recov.snap_malformed iff (rst_n) {bins seen = {1'b1};}
    snap_no_room: coverpoint cover_recov.snap_no_room iff (rst_n) {bins seen = {1'b1};}
    pool_discard: coverpoint cover_recov.pool_discard iff (rst_n) {bins seen = {1'b1};}
    window_drop: coverpoint cover_recov.window_drop iff (rst_n) {bins seen = {1'b1};}
    job: coverpoint cover_syst.job iff (rst_n) {bins seen = {1'b1};}
    coalesced: coverpoint cover_syst.coalesced iff (rst_n) {bins one = {1}; bins more = {[2:$]};}
    decisions: coverpoint cover_dec.decision iff (rst_n) {bins one = {1}; bins two = {2};}
    decision_dropped: coverpoint cover_dec.decision_dropped iff (rst_n) {bins seen = {[1:$]};}
    retract: coverpoint cover_dec.retract iff (rst_n) {bins seen = {1'b1};}
    notification: coverpoint cover_dec.notification iff (rst_n) {bins seen = {1'b1};}
  endgroup

  // Output stream: every beat type, with and without a stall before it
  covergroup cover_output;
    beat: coverpoint cover_decision.beat {
      bins decision = {RFT_BEAT_DECISION};
      bins retract = {RFT_BEAT_RETRACT};
      bins notify = {RFT_BEAT_NOTIFY};
    }
    stalled: coverpoint cover_waiting;
    beat_stalled: cross beat, stalled;
  endgroup

  covergroup cover_direction_group;
    direction: coverpoint cover_decision.direction {bins buy = {1'b0}; bins sell = {1'b1};}
  endgroup

  // Ladder reads of every kind, valid and invalid
  covergroup cover_ladder;
    kind: coverpoint ladder_rsp.kind {
      bins in_bid = {RFT_KIND_IN_BID};
      bins in_ask = {RFT_KIND_IN_ASK};
      bins cons_bid = {RFT_KIND_CONS_BID};
      bins cons_ask = {RFT_KIND_CONS_ASK};
      bins out0_bid = {RFT_KIND_OUT0_BID};
      bins out0_ask = {RFT_KIND_OUT0_ASK};
      bins out1_bid = {RFT_KIND_OUT1_BID};
      bins out1_ask = {RFT_KIND_OUT1_ASK};
    }
    valid: coverpoint ladder_rsp.valid;
    kind_valid: cross kind, valid;
  endgroup

  // Register accesses by region
  covergroup cover_registers;
    write_region: coverpoint awaddr[15:8] iff (awvalid && awready) {
      bins block = {8'h00};
      bins seq_view = {8'h01};
      bins counters = {8'h02};
      bins stale = {8'h03};
      bins instruments = {[8'h04 : 8'h07]};
      bins spreads = {[8'h08 : 8'h0F]};
      bins thresholds = {[8'h10 : 8'h1F]};
    }
    read_region: coverpoint araddr[15:8] iff (arvalid && arready) {
      bins block = {8'h00};
      bins seq_view = {8'h01};
      bins counters = {8'h02};
      bins stale = {8'h03};
      bins instruments = {[8'h04 : 8'h07]};
      bins spreads = {[8'h08 : 8'h0F]};
      bins thresholds = {[8'h10 : 8'h1F]};
    }
  endgroup

  cover_frames          cover_frames_all = new;
  cover_events          cover_events_all = new;
  cover_output          cover_output_all = new;
  cover_direction_group cover_direction_all = new;
  cover_ladder          cover_ladder_all = new;
  cover_registers       cover_registers_all = new;

  // Handshake groups are sampled here, before the flops of this edge update
  always @(posedge clk) begin
    if (rst_n && dec_tvalid && dec_tready) begin
      cover_output_all.sample();
      if (cover_decision.beat == RFT_BEAT_DECISION) cover_direction_all.sample();
    end
    if (rst_n && ladder_rsp_valid && ladder_rsp_ready) cover_ladder_all.sample();
    if (rst_n && ((awvalid && awready) || (arvalid && arready))) cover_registers_all.sample();
  end
