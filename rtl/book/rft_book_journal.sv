// Undo journal of the book unit. Every classified transfer is appended in
// order with its kind and, for an applied entry, the level word that its
// operation overwrote or shifted out. The oldest entry retires once its frame
// has ended good. A bad frame end starts the rollback walk: back from the
// newest entry to the frame's oldest, undoing applied entries, then forward
// over the same range, resubmitting the entries of other frames on redo.
// Buffered entries are also linked in a chain per instrument, which the last
// step of a replay follows to hand them to the book for conversion in place.
module rft_book_journal
  import rft_pkg::*;
  import rft_book_pkg::*;
#(
    parameter rft_cfg_t CFG = RFT_CFG_CALENDAR,
    localparam int unsigned IDX_W = rft_clog2(CFG.journal_depth)
) (
    input logic clk,
    // The assertions' disable iff also samples the reset
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Allocation at the classifier transfer
    input  logic                     alloc_valid,
    input  logic                     alloc_apply,
    input  rft_src_e                 alloc_source,
    input  logic                     alloc_line,
    input  logic     [RFT_TAG_W-1:0] alloc_tag,
    output logic                     full,
    output logic                     spare,

    // State for the kill of the oldest entry's frame in rft_arb, when a
    // message finds no room or a line starts a frame with a tag that the
    // journal still holds. Only the tag of a frame start is needed here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                             a_start_valid,
    input  rft_frame_start_t                 a_start,
    input  logic                             b_start_valid,
    input  rft_frame_start_t                 b_start,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic             [          1:0] line_hold,
    output logic                             oldest_open,
    output logic                             oldest_line,
    output logic             [RFT_TAG_W-1:0] oldest_tag,
    output logic                             reuse_held,

    // Entry write, in allocation order
    input logic               write_valid,
    input rft_journal_entry_t write_entry,

    // Frame ends of lines A and B; the cause is not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input logic           a_end_valid,
    input rft_frame_end_t a_end,
    input logic           b_end_valid,
    input rft_frame_end_t b_end,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic [CFG.instruments-1:0] stale,

    // Retirement
    output logic                                 retire_valid,
    output rft_seq_event_t                       retire,
    output logic                                 pool_push_valid,
    output rft_cls_t                             pool_push,
    output rft_tags_t                            spec_tags,
    output logic           [CFG.instruments-1:0] journal_applied,

    // Rollback
    input  logic                                cls_pending,
    input  logic                                pipe_idle,
    output logic                                hold,
    output logic                                rollback_active,
    output logic                                rollback_start,
    output logic                                undo_valid,
    output rft_journal_entry_t                  undo_entry,
    output logic                                rewind_valid,
    output rft_seq_event_t                      rewind,
    output logic                                touch_valid,
    output rft_cls_t                            touch,
    output logic                                unfail_valid,
    output logic               [RFT_INST_W-1:0] unfail_instrument,
    output logic                                redo_valid,
    input  logic                                redo_ready,
    output rft_cls_t                            redo,

    // Replay into the journal
    input  logic                           scan_valid,
    input  logic       [   RFT_INST_W-1:0] scan_instrument,
    input  logic       [RFT_CHANNEL_W-1:0] scan_channel,
    input  logic       [    RFT_SEQ_W-1:0] scan_seq,
    input  logic                           scan_pipe_busy,
    input  logic                           scan_stopped,
    output logic                           scan_start,
    output logic                           scan_finish,
    output logic                           scan_done,
    output logic                           convert_valid,
    input  logic                           convert_ready,
    output rft_msg_t                       convert,
    output logic       [        IDX_W-1:0] convert_index,
    input  logic                           converted_valid,
    input  logic       [        IDX_W-1:0] converted_index,
    input  logic                           converted_applied,
    input  logic       [   RFT_INST_W-1:0] converted_instrument,
    input  rft_level_t                     converted_saved,
    output logic                           undo_converted_valid,
    output logic       [   RFT_INST_W-1:0] undo_converted_instrument,
    input  logic                           pool_closing
);

  localparam int unsigned DEPTH = CFG.journal_depth;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned TAGS = 2 ** CFG.tag_width;
  localparam int unsigned PREFETCH = 4;
  localparam int unsigned PREFETCH_W = $clog2(PREFETCH + 1);
  localparam int unsigned ENTRY_W = $bits(rft_journal_entry_t);

  // Dead marks an entry of a frame that has ended bad, decided as it is read
  typedef struct packed {
    logic [IDX_W-1:0]   index;
    logic               dead;
    logic [IDX_W-1:0]   prev;
    rft_level_t         converted_saved;
    rft_journal_entry_t entry;
  } prefetch_t;

  function automatic logic [CFG.tag_width-1:0] tag_index(input logic [RFT_TAG_W-1:0] tag);
    return tag[CFG.tag_width-1:0];
  endfunction

  rft_walk_e                                     state;
  logic                                          normal;
  logic               [     IDX_W-1:0]           alloc_index;
  logic               [     IDX_W-1:0]           write_index;
  logic               [     IDX_W-1:0]           read_index;
  logic               [     IDX_W-1:0]           head_index;
  logic                                          issue;
  logic                                          inflight;
  logic               [     IDX_W-1:0]           inflight_index;
  logic               [   ENTRY_W-1:0]           read_data;
  prefetch_t                                     front;
  rft_journal_entry_t                            front_entry;
  logic                                          front_empty;
  logic                                          prefetch_full;
  logic               [PREFETCH_W-1:0]           prefetch_count;
  logic                                          prefetch_flush;
  logic                                          pop;
  logic                                          front_dropped;
  logic                                          retire_now;
  logic                                          reuse_blocked;
  logic               [           1:0][TAGS-1:0] ended;
  logic               [           1:0][TAGS-1:0] good;

  // Walk and the next bad end
  logic                                          walk_line;
  logic               [ RFT_TAG_W-1:0]           walk_tag;
  logic                                          start_walk;
  logic               [   COUNT_W-1:0]           first_offset;
  logic                                          bad_waiting;
  logic                                          start_line;
  logic               [ RFT_TAG_W-1:0]           start_tag;
  logic                                          bad_pop;

  assign rollback_active = !normal;
  assign oldest_line = front_entry.cls.line;
  assign oldest_tag = front_entry.cls.tag;
  assign reuse_held = reuse_blocked;

  // Replay scan, which reads ahead of the prefetch
  logic                   scan_issue;
  logic       [IDX_W-1:0] scan_index;
  logic                   scan_blocks_retire;

  // Entry RAM, the saved words of entries that a replay converted, and the
  // chain link behind each buffered entry
  logic                   write_chained;
  logic       [IDX_W-1:0] write_prev;
  logic       [IDX_W-1:0] prev_read_data;
  logic       [IDX_W-1:0] entry_read_addr;
  rft_level_t             saved_read_data;

  assign entry_read_addr = scan_issue ? scan_index : read_index;

  rft_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(ENTRY_W)
  ) u_entries (
      .clk(clk),
      .write_enable(write_valid),
      .write_addr(write_index),
      .write_data(write_entry),
      .read_enable(issue || scan_issue),
      .read_addr(entry_read_addr),
      .read_data(read_data)
  );

  rft_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH($bits(rft_level_t))
  ) u_converted_saved (
      .clk(clk),
      .write_enable(converted_valid && converted_applied),
      .write_addr(converted_index),
      .write_data(converted_saved),
      .read_enable(issue),
      .read_addr(read_index),
      .read_data(saved_read_data)
  );

  rft_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(IDX_W)
  ) u_chain_prev (
      .clk(clk),
      .write_enable(write_valid && write_chained),
      .write_addr(write_index),
      .write_data(write_prev),
      .read_enable(issue),
      .read_addr(read_index),
      .read_data(prev_read_data)
  );

  // Only the frame of an entry read back is looked at here
  /* verilator lint_off UNUSEDSIGNAL */
  rft_journal_entry_t read_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic read_dead;

  assign read_entry = read_data;
  assign read_dead = (read_entry.cls.source != RFT_SRC_DRAIN) &&
      ended[read_entry.cls.line][tag_index(
      read_entry.cls.tag
  )] && !good[read_entry.cls.line][tag_index(
      read_entry.cls.tag
  )];

  rft_fifo #(
      .data_t(prefetch_t),
      .DEPTH (PREFETCH)
  ) u_prefetch (
      .clk(clk),
      .rst_n(rst_n),
      .flush(prefetch_flush),
      .push(inflight),
      .push_data({inflight_index, read_dead, prev_read_data, saved_read_data, read_data}),
      .full(prefetch_full),
      .pop(pop),
      .pop_data(front),
      .empty(front_empty),
      .count(prefetch_count)
  );

  // A converted entry counts as applied, and one whose conversion failed as failed
  logic front_converted;
  logic front_failed;

  always_comb begin
    front_entry = front.entry;
    if (front_converted) begin
      front_entry.kind  = RFT_JOURNAL_APPLIED;
      front_entry.saved = front.converted_saved;
    end else if (front_failed) begin
      front_entry.kind = RFT_JOURNAL_FAILED;
    end
  end

  // Entries of every frame that has ended bad are dropped, not only those of the walked frame
  assign front_dropped = front.dead;
  assign redo_valid = (state == WALK_FORWARD) && !front_empty && !front_dropped;
  always_comb begin
    redo = front_entry.cls;
    if (front_entry.cls.source == RFT_SRC_LINE) redo.source = RFT_SRC_REDO;
  end

  assign undo_valid = (state == WALK_BACK) && !front_empty &&
      (front_entry.kind == RFT_JOURNAL_APPLIED);
  assign undo_entry = front_entry;

  always_comb begin
    pop = 1'b0;
    unique case (state)
      WALK_BACK: pop = !front_empty;
      WALK_FORWARD: pop = !front_empty && (front_dropped || redo_ready);
      default: pop = retire_now;
    endcase
  end

  always_comb begin
    bad_pop = 1'b0;
    prefetch_flush = 1'b0;
    if (rollback_start) begin
      bad_pop = 1'b1;
      prefetch_flush = 1'b1;
    end
  end

  // Pointers and the rollback walk
  rft_book_journal_walk #(
      .CFG(CFG)
  ) u_walk (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_valid(alloc_valid),
      .alloc_apply(alloc_apply),
      .alloc_source(alloc_source),
      .alloc_line(alloc_line),
      .alloc_tag(alloc_tag),
      .write_valid(write_valid),
      .full(full),
      .spare(spare),
      .alloc_index(alloc_index),
      .write_index(write_index),
      .a_end_valid(a_end_valid),
      .a_end(a_end),
      .b_end_valid(b_end_valid),
      .b_end(b_end),
      .ended(ended),
      .good(good),
      .bad_waiting(bad_waiting),
      .start_line(start_line),
      .start_tag(start_tag),
      .scan_issue(scan_issue),
      .prefetch_count(prefetch_count),
      .front_index(front.index),
      .retire_now(retire_now),
      .issue(issue),
      .read_index(read_index),
      .inflight(inflight),
      .inflight_index(inflight_index),
      .pop(pop),
      .head_index(head_index),
      .cls_pending(cls_pending),
      .pipe_idle(pipe_idle),
      .state(state),
      .normal(normal),
      .hold(hold),
      .rollback_start(rollback_start),
      .start_walk(start_walk),
      .first_offset(first_offset),
      .walk_line(walk_line),
      .walk_tag(walk_tag)
  );

  // Waiting bad ends
  rft_book_journal_bad #(
      .CFG(CFG)
  ) u_bad (
      .clk(clk),
      .rst_n(rst_n),
      .a_end_valid(a_end_valid),
      .a_end(a_end),
      .b_end_valid(b_end_valid),
      .b_end(b_end),
      .normal(normal),
      .waiting(bad_waiting),
      .start_line(start_line),
      .start_tag(start_tag),
      .start_pop(bad_pop)
  );

  // Retirement, kill and the per-instrument outputs
  rft_book_journal_retire #(
      .CFG(CFG)
  ) u_retire (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_valid(alloc_valid),
      .alloc_apply(alloc_apply),
      .alloc_source(alloc_source),
      .alloc_line(alloc_line),
      .alloc_tag(alloc_tag),
      .alloc_index(alloc_index),
      .write_valid(write_valid),
      .write_entry(write_entry),
      .state(state),
      .normal(normal),
      .cls_pending(cls_pending),
      .walk_line(walk_line),
      .walk_tag(walk_tag),
      .pop(pop),
      .undo_valid(undo_valid),
      .front_empty(front_empty),
      .front_index(front.index),
      .front_stored_kind(front.entry.kind),
      .front_entry(front_entry),
      .front_converted(front_converted),
      .ended(ended),
      .good(good),
      .retire_now(retire_now),
      .oldest_open(oldest_open),
      .scan_blocks_retire(scan_blocks_retire),
      .scan_valid(scan_valid),
      .scan_instrument(scan_instrument),
      .pool_closing(pool_closing),
      .converted_valid(converted_valid),
      .converted_applied(converted_applied),
      .converted_instrument(converted_instrument),
      .stale(stale),
      .retire_valid(retire_valid),
      .retire(retire),
      .pool_push_valid(pool_push_valid),
      .pool_push(pool_push),
      .rewind_valid(rewind_valid),
      .rewind(rewind),
      .touch_valid(touch_valid),
      .touch(touch),
      .unfail_valid(unfail_valid),
      .unfail_instrument(unfail_instrument),
      .undo_converted_valid(undo_converted_valid),
      .undo_converted_instrument(undo_converted_instrument),
      .spec_tags(spec_tags),
      .journal_applied(journal_applied)
  );

  // Tag counts, reuse and frame verdicts
  // A tag stays counted until the forward walk has passed its entries, and a
  // redone entry keeps its count, so allocations during the forward walk add
  // none.
  rft_book_journal_tags #(
      .CFG(CFG)
  ) u_tags (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_valid(alloc_valid),
      .alloc_uncounted(state inside {WALK_FORWARD, WALK_FINISH}),
      .alloc_line(alloc_line),
      .alloc_tag(alloc_tag),
      .tag_out(retire_now || (state == WALK_FORWARD && pop && front_dropped)),
      .out_line(front_entry.cls.line),
      .out_tag(front_entry.cls.tag),
      .redo_valid(redo_valid),
      .redo_ready(redo_ready),
      .cls_pending(cls_pending),
      .a_start_valid(a_start_valid),
      .a_start(a_start),
      .b_start_valid(b_start_valid),
      .b_start(b_start),
      .a_end_valid(a_end_valid),
      .a_end(a_end),
      .b_end_valid(b_end_valid),
      .b_end(b_end),
      .ended(ended),
      .good(good),
      .line_hold(line_hold),
      .reuse_blocked(reuse_blocked)
  );

  // Chains and the replay scan
  logic scan_moved;

  assign scan_moved = rollback_start && start_walk;

  rft_book_journal_scan #(
      .CFG(CFG)
  ) u_scan (
      .clk(clk),
      .rst_n(rst_n),
      .write_valid(write_valid),
      .write_index(write_index),
      .write_entry(write_entry),
      .write_chained(write_chained),
      .write_prev(write_prev),
      .normal(normal),
      .retire_now(retire_now),
      .unwind((state == WALK_BACK) && pop),
      .front_index(front.index),
      .front_prev(front.prev),
      .front_stored(front.entry),
      .front_converted(front_converted),
      .front_failed(front_failed),
      .scan_blocks_retire(scan_blocks_retire),
      .scan_moved(scan_moved),
      .head_index(head_index),
      .first_offset(first_offset),
      .scan_issue(scan_issue),
      .scan_index(scan_index),
      .read_entry(read_entry),
      .scan_valid(scan_valid),
      .scan_instrument(scan_instrument),
      .scan_channel(scan_channel),
      .scan_seq(scan_seq),
      .scan_pipe_busy(scan_pipe_busy),
      .scan_stopped(scan_stopped),
      .scan_start(scan_start),
      .scan_finish(scan_finish),
      .scan_done(scan_done),
      .convert_valid(convert_valid),
      .convert_ready(convert_ready),
      .convert(convert),
      .convert_index(convert_index),
      .converted_valid(converted_valid),
      .converted_index(converted_index),
      .converted_applied(converted_applied)
  );

`ifndef SYNTHESIS
  property prefetch_has_room;
    @(posedge clk) disable iff (!rst_n) inflight |-> !prefetch_full;
  endproperty
  property redo_stable;
    @(posedge clk) disable iff (!rst_n) redo_valid && !redo_ready |=> redo_valid && $stable(
        redo
    );
  endproperty
  assert property (prefetch_has_room);
  assert property (redo_stable);
`endif

endmodule
