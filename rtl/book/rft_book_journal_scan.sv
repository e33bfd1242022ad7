// Journal step of a replay. Every buffered entry is linked into a chain per
// instrument as it is written, and the scan follows the replayed
// instrument's chain one entry per cycle, holding each buffered entry above
// the snapshot's S that was classified on the replay's channel for the book
// to convert in place. The outcome of each conversion comes back as a mark
// per journal index.
module rft_book_journal_scan
  import rft_pkg::*;
  import rft_book_pkg::*;
#(
    parameter rft_cfg_t CFG = RFT_CFG_CALENDAR,
    localparam int unsigned IDX_W = rft_clog2(CFG.journal_depth),
    localparam int unsigned COUNT_W = $clog2(CFG.journal_depth + 1)
) (
    input logic clk,
    // The assertions' disable iff also samples the reset
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Entry writes
    input  logic                           write_valid,
    input  logic               [IDX_W-1:0] write_index,
    // Only the kind and instrument of a written entry are needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  rft_journal_entry_t             write_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                           write_chained,
    output logic               [IDX_W-1:0] write_prev,

    // Oldest prefetched entry, as written, when it retires or the back walk
    // undoes it
    input  logic                           normal,
    input  logic                           retire_now,
    input  logic                           unwind,
    input  logic               [IDX_W-1:0] front_index,
    input  logic               [IDX_W-1:0] front_prev,
    /* verilator lint_off UNUSEDSIGNAL */
    input  rft_journal_entry_t             front_stored,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                           front_converted,
    output logic                           front_failed,
    output logic                           scan_blocks_retire,

    // Start of a rollback walk
    input logic               scan_moved,
    input logic [  IDX_W-1:0] head_index,
    input logic [COUNT_W-1:0] first_offset,

    // Entry RAM read port, which the scan takes ahead of the prefetch
    output logic                           scan_issue,
    output logic               [IDX_W-1:0] scan_index,
    /* verilator lint_off UNUSEDSIGNAL */
    input  rft_journal_entry_t             read_entry,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic                         scan_valid,
    input  logic     [   RFT_INST_W-1:0] scan_instrument,
    input  logic     [RFT_CHANNEL_W-1:0] scan_channel,
    input  logic     [    RFT_SEQ_W-1:0] scan_seq,
    input  logic                         scan_pipe_busy,
    input  logic                         scan_stopped,
    output logic                         scan_start,
    output logic                         scan_finish,
    output logic                         scan_done,
    output logic                         convert_valid,
    input  logic                         convert_ready,
    output rft_msg_t                     convert,
    output logic     [        IDX_W-1:0] convert_index,
    input  logic                         converted_valid,
    input  logic     [        IDX_W-1:0] converted_index,
    input  logic                         converted_applied
);

  localparam int unsigned DEPTH = CFG.journal_depth;
  localparam int unsigned INSTRUMENTS = CFG.instruments;
  localparam int unsigned INST_ADDR_W = rft_clog2(INSTRUMENTS);
  localparam int unsigned CONVERT_LAT = 3;

  // Distance from a to b going forward around the ring
  function automatic logic [COUNT_W-1:0] distance(input logic [IDX_W-1:0] a,
                                                  input logic [IDX_W-1:0] b);
    return (b >= a) ? COUNT_W'(b - a) : COUNT_W'(DEPTH - 32'(a) + 32'(b));
  endfunction

  // Instrument chains
  // Retirement takes entries off the head and the back walk of a rollback
  // takes them off the tail, so a chain always runs in journal order. A
  // converted entry stays in its chain until it leaves the journal, and the
  // scan passes over it.
  logic [      IDX_W-1:0] chain_next     [      DEPTH];
  logic [      IDX_W-1:0] chain_head     [INSTRUMENTS];
  logic [      IDX_W-1:0] chain_tail     [INSTRUMENTS];
  logic [INSTRUMENTS-1:0] chain_valid;
  logic [INST_ADDR_W-1:0] write_inst;
  logic [INST_ADDR_W-1:0] front_inst;
  logic                   front_chained;
  logic                   front_last;
  logic                   retire_chained;
  logic                   unwind_chained;
  logic                   write_link;

  assign write_inst = write_entry.cls.msg.instrument[INST_ADDR_W-1:0];
  assign write_chained = write_entry.kind == RFT_JOURNAL_BUFFERED;
  assign write_prev = chain_tail[write_inst];
  assign front_inst = front_stored.cls.msg.instrument[INST_ADDR_W-1:0];
  assign front_chained = front_stored.kind == RFT_JOURNAL_BUFFERED;
  assign front_last = front_index == chain_tail[front_inst];
  assign retire_chained = retire_now && front_chained;
  assign unwind_chained = unwind && front_chained;

  // A retirement that empties the chain in the cycle of an append starts it again
  assign write_link = chain_valid[write_inst] &&
      !(retire_chained && front_last && (front_inst == write_inst));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_valid <= '0;
    end else begin
      for (int unsigned i = 0; i < INSTRUMENTS; i++) begin
        if (retire_chained && front_last && front_inst == INST_ADDR_W'(i)) chain_valid[i] <= 1'b0;
        if (unwind_chained && front_inst == INST_ADDR_W'(i) && front_index == chain_head[i]) begin
          chain_valid[i] <= 1'b0;
        end
        if (write_valid && write_chained && write_inst == INST_ADDR_W'(i)) chain_valid[i] <= 1'b1;
      end
    end
  end

  // Links are only read behind a valid chain, so they need no reset
  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < INSTRUMENTS; i++) begin
      if (retire_chained && !front_last && front_inst == INST_ADDR_W'(i)) begin
        chain_head[i] <= chain_next[front_index];
      end
      if (unwind_chained && front_inst == INST_ADDR_W'(i)) chain_tail[i] <= front_prev;
      if (write_valid && write_chained && write_inst == INST_ADDR_W'(i)) begin
        chain_tail[i] <= write_index;
        if (!write_link) chain_head[i] <= write_index;
      end
    end
    for (int unsigned e = 0; e < DEPTH; e++) begin
      if (write_valid && write_chained && write_link && write_prev == IDX_W'(e)) begin
        chain_next[e] <= write_index;
      end
    end
  end

  // Replay scan
  // The entries that the scan has read and that are still in the journal
  // are counted in scan_ahead, the newest of them being scan_last, so the
  // next entry is the chain head while the count is zero and the link behind
  // scan_last otherwise. The head never retires an entry of the chain that
  // the scan has not finished with or whose conversion is still in the
  // pipeline, so none of them can leave for the pool.
  logic                                    scan_running;
  logic     [   RFT_INST_W-1:0]            scan_inst;
  logic     [RFT_CHANNEL_W-1:0]            scan_own_channel;
  logic     [  INST_ADDR_W-1:0]            scan_inst_index;
  logic     [    RFT_SEQ_W-1:0]            scan_floor;
  logic     [        IDX_W-1:0]            scan_last;
  logic     [      COUNT_W-1:0]            scan_ahead;
  logic                                    scan_more;
  logic                                    scan_inflight;
  logic     [        IDX_W-1:0]            scan_inflight_index;
  logic                                    scan_match;
  logic                                    scan_hold;
  logic     [        IDX_W-1:0]            scan_hold_index;
  rft_msg_t                                scan_hold_msg;
  logic     [      COUNT_W-1:0]            scan_finished;
  logic                                    scan_retired;
  logic                                    front_unscanned;
  logic     [  CONVERT_LAT-1:0]            convert_pending;
  logic     [  CONVERT_LAT-1:0][IDX_W-1:0] convert_pending_index;
  logic                                    convert_taken;
  logic                                    front_converting;
  logic     [        DEPTH-1:0]            converted;
  logic     [        DEPTH-1:0]            convert_failed;

  assign scan_inst_index = scan_inst[INST_ADDR_W-1:0];
  assign scan_index = (scan_ahead != '0) ? chain_next[scan_last] : chain_head[scan_inst_index];
  assign scan_more = (scan_ahead != '0) ? (scan_last != chain_tail[scan_inst_index]) :
      chain_valid[scan_inst_index];

  // A new scan waits for the conversions of a cancelled one to leave the
  // pipeline, so that none of their outcomes can stop it
  assign scan_start = scan_valid && !scan_running && !scan_done && (convert_pending == '0);

  // An entry classified on a channel that the instrument has since left is
  // passed over like one at or below S. It goes to the pool when it retires,
  // and the walk of a later replay passes over it there too.
  assign scan_match = scan_inflight && (read_entry.cls.msg.instrument[RFT_INST_W-1:0] == scan_inst) &&
      (read_entry.kind == RFT_JOURNAL_BUFFERED) && (read_entry.cls.channel == scan_own_channel) &&
      !converted[scan_inflight_index] && !convert_failed[scan_inflight_index] &&
      rft_seq_lt(
      scan_floor, read_entry.cls.msg.seq, CFG.seq_width
  );
  assign scan_finished = scan_ahead - COUNT_W'(scan_hold) - COUNT_W'(scan_inflight);
  assign scan_issue = scan_running && scan_valid && normal && !scan_stopped && !scan_hold &&
      !(scan_inflight && scan_match) && scan_more;
  assign scan_finish = scan_running && scan_valid && normal && !scan_stopped && !scan_hold &&
      !scan_inflight && !scan_more && (convert_pending == '0) && !scan_pipe_busy;

  assign convert_valid = scan_running && scan_valid && scan_hold && normal && !scan_stopped;
  assign convert = scan_hold_msg;
  assign convert_index = scan_hold_index;
  assign convert_taken = convert_valid && convert_ready;

  always_comb begin
    front_converting = 1'b0;
    for (int unsigned k = 0; k < CONVERT_LAT; k++) begin
      if (convert_pending[k] && convert_pending_index[k] == front_index) front_converting = 1'b1;
    end
  end

  assign front_unscanned = front_chained && (front_inst == scan_inst_index) &&
      (scan_finished == '0);
  assign scan_blocks_retire = (scan_valid && !scan_running) ||
      (scan_running && (front_unscanned || front_converting));
  assign scan_retired = retire_chained && (front_inst == scan_inst_index);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_running <= 1'b0;
      scan_done <= 1'b0;
      scan_inst <= '0;
      scan_own_channel <= '0;
      scan_floor <= '0;
      scan_last <= '0;
      scan_ahead <= '0;
      scan_inflight <= 1'b0;
      scan_inflight_index <= '0;
      scan_hold <= 1'b0;
      scan_hold_index <= '0;
      convert_pending <= '0;
      convert_pending_index <= '0;
    end else begin
      scan_done <= scan_finish;
      convert_pending <= {convert_pending[CONVERT_LAT-2:0], convert_taken};
      convert_pending_index <= {convert_pending_index[CONVERT_LAT-2:0], scan_hold_index};
      scan_inflight <= scan_issue;
      scan_inflight_index <= scan_index;
      if (scan_start) begin
        scan_running <= 1'b1;
        scan_inst <= scan_instrument;
        scan_own_channel <= scan_channel;
        scan_floor <= scan_seq;
        scan_ahead <= '0;
        scan_hold <= 1'b0;
      end else if (!scan_valid || scan_finish) begin
        scan_running <= 1'b0;
        scan_hold <= 1'b0;
      end else if (scan_moved) begin
        // The back walk cuts the chain at the walk's first entry and the
        // forward walk links the redone entries again. The scan keeps its
        // place only if every entry it has finished with lies before the walk,
        // and otherwise starts over from the chain head.
        scan_hold <= 1'b0;
        scan_inflight <= 1'b0;
        if (scan_hold || scan_inflight || (distance(head_index, scan_last) >= first_offset)) begin
          scan_ahead <= '0;
        end
      end else begin
        if (scan_issue) scan_last <= scan_index;
        scan_ahead <= scan_ahead + COUNT_W'(scan_issue) - COUNT_W'(scan_retired);
        if (scan_inflight && scan_match) begin
          scan_hold <= 1'b1;
          scan_hold_index <= scan_inflight_index;
        end else if (convert_taken) begin
          scan_hold <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (scan_inflight && scan_match) scan_hold_msg <= read_entry.cls.msg;
  end

  // Conversion marks, cleared when the entry is written again
  assign front_converted = converted[front_index];
  assign front_failed = convert_failed[front_index];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      converted <= '0;
      convert_failed <= '0;
    end else begin
      if (write_valid) begin
        converted[write_index] <= 1'b0;
        convert_failed[write_index] <= 1'b0;
      end
      if (converted_valid && converted_applied) converted[converted_index] <= 1'b1;
      if (converted_valid && !converted_applied) convert_failed[converted_index] <= 1'b1;
    end
  end

`ifndef SYNTHESIS
  // Channel of the held entry, kept for the checks only
  logic [RFT_CHANNEL_W-1:0] scan_hold_channel;

  always_ff @(posedge clk) begin
    if (scan_inflight && scan_match) scan_hold_channel <= read_entry.cls.channel;
  end

  // Chains leave in journal order from both ends
  property chain_retire_at_head;
    @(posedge clk) disable iff (!rst_n)
        retire_chained |-> chain_valid[front_inst] && chain_head[front_inst] == front_index;
  endproperty
  property chain_unwind_at_tail;
    @(posedge clk) disable iff (!rst_n) unwind_chained |-> chain_valid[front_inst] && front_last;
  endproperty
  property no_append_during_unwind;
    @(posedge clk) disable iff (!rst_n) unwind |-> !write_valid;
  endproperty
  property scan_reads_own_chain;
    @(posedge clk) disable iff (!rst_n)
        scan_inflight |-> read_entry.cls.msg.instrument[RFT_INST_W-1:0] == scan_inst;
  endproperty
  property convert_own_channel;
    @(posedge clk) disable iff (!rst_n) convert_valid |-> scan_hold_channel == scan_own_channel;
  endproperty
  property retire_passed_entries;
    @(posedge clk) disable iff (!rst_n) scan_retired && scan_running |-> scan_ahead != '0;
  endproperty
  assert property (chain_retire_at_head);
  assert property (chain_unwind_at_tail);
  assert property (no_append_during_unwind);
  assert property (scan_reads_own_chain);
  assert property (retire_passed_entries);
  assert property (convert_own_channel);
`endif

endmodule
