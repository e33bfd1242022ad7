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
    output logic                     room,

    // Kill of the oldest entry's frame when a message finds no room or a
    // line starts a frame with a tag that the journal still holds
    input  logic                             room_wait,
    // Only the tag of a frame start is needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                             a_start_valid,
    input  rft_frame_start_t                 a_start,
    input  logic                             b_start_valid,
    input  rft_frame_start_t                 b_start,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic             [          1:0] line_hold,
    output logic                             kill_valid,
    output logic                             kill_full,
    output logic                             kill_line,
    output logic             [RFT_TAG_W-1:0] kill_tag,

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

    input logic [RFT_INSTRUMENTS_MAX-1:0] stale,

    // Retirement
    output logic                                     retire_valid,
    output rft_seq_event_t                           retire,
    output logic                                     pool_push_valid,
    output rft_cls_t                                 pool_push,
    output rft_tags_t                                spec_tags,
    output logic           [RFT_INSTRUMENTS_MAX-1:0] journal_applied,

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
    input  logic                        scan_valid,
    input  logic       [RFT_INST_W-1:0] scan_instrument,
    input  logic       [ RFT_SEQ_W-1:0] scan_seq,
    input  logic                        scan_pipe_busy,
    input  logic                        scan_stopped,
    output logic                        scan_start,
    output logic                        scan_finish,
    output logic                        scan_done,
    output logic                        convert_valid,
    input  logic                        convert_ready,
    output rft_msg_t                    convert,
    output logic       [     IDX_W-1:0] convert_index,
    input  logic                        converted_valid,
    input  logic       [     IDX_W-1:0] converted_index,
    input  logic                        converted_applied,
    input  logic       [RFT_INST_W-1:0] converted_instrument,
    input  rft_level_t                  converted_saved,
    output logic                        undo_converted_valid,
    output logic       [RFT_INST_W-1:0] undo_converted_instrument,
    input  logic                        pool_closing
);

  localparam int unsigned DEPTH = CFG.journal_depth;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned TAGS = 2 ** CFG.tag_width;
  localparam int unsigned INSTRUMENTS = CFG.instruments;
  localparam int unsigned INST_ADDR_W = rft_clog2(INSTRUMENTS);
  localparam int unsigned PREFETCH = 4;
  localparam int unsigned PREFETCH_W = $clog2(PREFETCH + 1);
  localparam int unsigned BAD_DEPTH = 2;
  localparam int unsigned ENTRY_W = $bits(rft_journal_entry_t);

  typedef enum logic [2:0] {
    WALK_IDLE,
    WALK_DRAIN,
    WALK_BACK,
    WALK_SETTLE,
    WALK_FORWARD,
    WALK_FINISH
  } walk_state_e;

  // Dead marks an entry of a frame that has ended bad, decided as it is read
  typedef struct packed {
    logic [IDX_W-1:0]   index;
    logic               dead;
    logic [IDX_W-1:0]   prev;
    rft_level_t         converted_saved;
    rft_journal_entry_t entry;
  } prefetch_t;

  function automatic logic [IDX_W-1:0] advance(input logic [IDX_W-1:0] index);
    return (index == IDX_W'(DEPTH - 1)) ? '0 : index + 1'b1;
  endfunction

  function automatic logic [IDX_W-1:0] retreat(input logic [IDX_W-1:0] index);
    return (index == '0) ? IDX_W'(DEPTH - 1) : index - 1'b1;
  endfunction

  // Distance from a to b going forward around the ring
  function automatic logic [COUNT_W-1:0] distance(input logic [IDX_W-1:0] a,
                                                  input logic [IDX_W-1:0] b);
    return (b >= a) ? COUNT_W'(b - a) : COUNT_W'(DEPTH - 32'(a) + 32'(b));
  endfunction

  function automatic logic [CFG.tag_width-1:0] tag_index(input logic [RFT_TAG_W-1:0] tag);
    return tag[CFG.tag_width-1:0];
  endfunction

  // Tags run from 1 to the largest value and then wrap to 1
  function automatic logic [CFG.tag_width-1:0] next_tag(input logic [RFT_TAG_W-1:0] tag);
    return (tag_index(tag) == '1) ? CFG.tag_width'(1) : tag_index(tag) + 1'b1;
  endfunction

  walk_state_e                                                  state;
  logic               [   COUNT_W-1:0]                          used;
  logic               [   COUNT_W-1:0]                          written;
  logic               [     IDX_W-1:0]                          alloc_index;
  logic               [     IDX_W-1:0]                          write_index;
  logic               [     IDX_W-1:0]                          read_index;
  logic               [     IDX_W-1:0]                          head_index;
  logic                                                         issue;
  logic                                                         inflight;
  logic               [     IDX_W-1:0]                          inflight_index;
  logic               [   ENTRY_W-1:0]                          read_data;
  prefetch_t                                                    front;
  rft_journal_entry_t                                           front_entry;
  logic                                                         front_empty;
  logic                                                         prefetch_full;
  logic               [PREFETCH_W-1:0]                          prefetch_count;
  logic                                                         prefetch_flush;
  logic                                                         pop;
  logic                                                         front_ended;
  logic                                                         front_good;
  logic                                                         retire_now;
  logic                                                         normal;
  logic               [           1:0][               TAGS-1:0] ended;
  logic               [           1:0][               TAGS-1:0] good;

  // Walk
  logic                                                         walk_line;
  logic               [ RFT_TAG_W-1:0]                          walk_tag;
  logic               [     IDX_W-1:0]                          walk_first;
  logic               [   COUNT_W-1:0]                          walk_span;
  logic               [   COUNT_W-1:0]                          reads_left;
  logic               [   COUNT_W-1:0]                          pops_left;
  logic                                                         front_dropped;

  // Per line, the oldest apply-class entry of the youngest frame with one
  logic               [           1:0][              IDX_W-1:0] first_index;
  logic               [           1:0][          RFT_TAG_W-1:0] first_tag;
  logic               [           1:0]                          first_valid;

  // Pending bad frame ends per line
  logic               [           1:0]                          bad_push;
  logic               [           1:0]                          bad_pop;
  logic               [           1:0]                          bad_empty;
  logic               [           1:0]                          bad_full;
  logic               [           1:0][          RFT_TAG_W-1:0] bad_tag;
  // Only the empty and full flags of the bad-end FIFOs are used
  /* verilator lint_off UNUSEDSIGNAL */
  logic               [           1:0][$clog2(BAD_DEPTH+1)-1:0] bad_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign full = used == COUNT_W'(DEPTH);
  assign room = used + COUNT_W'(cls_pending) < COUNT_W'(DEPTH);
  assign normal = (state == WALK_IDLE) && (bad_empty == 2'b11);
  assign rollback_active = !normal;
  assign hold = (state == WALK_BACK) || (state == WALK_SETTLE);

  // Replay scan, which reads ahead of the prefetch
  logic                   scan_issue;
  logic       [IDX_W-1:0] scan_index;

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

  // Reads run ahead of their use through a small FIFO, from the head in
  // normal operation and along the walk during a rollback. The replay scan
  // takes the port first.
  always_comb begin
    issue = 1'b0;
    if (32'(prefetch_count) + 32'(inflight) <= PREFETCH - 2) begin
      if (normal) issue = 32'(written) > 32'(prefetch_count) + 32'(inflight);
      else if (state == WALK_BACK || state == WALK_FORWARD) issue = reads_left != '0;
    end
    if (scan_issue) issue = 1'b0;
  end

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

  // Retirement of the oldest entry
  assign front_ended = (front_entry.cls.source == RFT_SRC_DRAIN) ||
      ended[front_entry.cls.line][tag_index(
      front_entry.cls.tag
  )];
  assign front_good = (front_entry.cls.source == RFT_SRC_DRAIN) ||
      good[front_entry.cls.line][tag_index(
      front_entry.cls.tag
  )];
  logic scan_blocks_retire;
  logic pool_blocks_retire;

  assign pool_blocks_retire = pool_closing &&
      (front_entry.cls.msg.instrument[RFT_INST_W-1:0] == scan_instrument);
  assign retire_now = normal && !front_empty && front_ended && !scan_blocks_retire &&
      !pool_blocks_retire;

  // Journal full kill
  // The oldest entry's frame is still open here, because an ended good frame
  // retires and a bad one is rolled back. An end of that frame in this cycle
  // wins, and the registered kill keeps a second one from following before
  // the bad end is back.
  logic front_end_now;
  logic kill_now;
  logic reuse_blocked;

  assign front_end_now = (front_entry.cls.line == RFT_LINE_A) ?
      (a_end_valid && a_end.tag == front_entry.cls.tag) :
      (b_end_valid && b_end.tag == front_entry.cls.tag);
  assign kill_now = (room_wait || reuse_blocked) && normal && !front_empty && !front_ended &&
      !front_end_now && !kill_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kill_valid <= 1'b0;
      kill_full  <= 1'b0;
      kill_line  <= 1'b0;
      kill_tag   <= '0;
    end else begin
      kill_valid <= kill_now;
      kill_full  <= kill_now && room_wait;
      if (kill_now) begin
        kill_line <= front_entry.cls.line;
        kill_tag  <= front_entry.cls.tag;
      end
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

  // Bad frame ends wait here until their rollback starts
  assign bad_push = {b_end_valid && !b_end.good, a_end_valid && !a_end.good};

  for (genvar line = 0; line < 2; line++) begin : g_bad
    rft_fifo #(
        .data_t(logic [RFT_TAG_W-1:0]),
        .DEPTH (BAD_DEPTH)
    ) u_bad (
        .clk(clk),
        .rst_n(rst_n),
        .flush(1'b0),
        .push(bad_push[line]),
        .push_data((line == 0) ? a_end.tag : b_end.tag),
        .full(bad_full[line]),
        .pop(bad_pop[line]),
        .pop_data(bad_tag[line]),
        .empty(bad_empty[line]),
        .count(bad_count[line])
    );
  end

  // Walk range of the next rollback
  logic               start_line;
  logic               start_walk;
  logic [  IDX_W-1:0] start_first;
  logic [COUNT_W-1:0] start_span;
  logic [COUNT_W-1:0] first_offset;
  logic               drained;

  assign start_line = bad_empty[RFT_LINE_A];
  assign start_walk = first_valid[start_line] && (first_tag[start_line] == bad_tag[start_line]);
  assign start_first = first_index[start_line];
  assign start_span = (alloc_index == start_first) ? COUNT_W'(DEPTH) : distance(
      start_first, alloc_index
  );
  assign first_offset = distance(head_index, start_first);
  assign drained = (!cls_pending || full) && pipe_idle && !inflight;
  assign rollback_start = (state == WALK_DRAIN) && drained;

  always_comb begin
    bad_pop = '0;
    prefetch_flush = 1'b0;
    if (rollback_start) begin
      bad_pop[start_line] = 1'b1;
      prefetch_flush = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state       <= WALK_IDLE;
      walk_line   <= 1'b0;
      walk_tag    <= '0;
      walk_first  <= '0;
      walk_span   <= '0;
      reads_left  <= '0;
      pops_left   <= '0;
      used        <= '0;
      written     <= '0;
      alloc_index <= '0;
      write_index <= '0;
      read_index  <= '0;
      head_index  <= '0;
    end else begin
      used    <= used + COUNT_W'(alloc_valid) - COUNT_W'(retire_now);
      written <= written + COUNT_W'(write_valid) - COUNT_W'(retire_now);
      if (alloc_valid) alloc_index <= advance(alloc_index);
      if (write_valid) write_index <= advance(write_index);
      if (retire_now) head_index <= advance(head_index);
      if (issue) begin
        read_index <= (state == WALK_BACK) ? retreat(read_index) : advance(read_index);
        reads_left <= reads_left - COUNT_W'(state == WALK_BACK || state == WALK_FORWARD);
      end
      if (pop && state inside {WALK_BACK, WALK_FORWARD}) pops_left <= pops_left - 1'b1;

      unique case (state)
        WALK_IDLE: begin
          if (bad_empty != 2'b11) state <= WALK_DRAIN;
        end
        WALK_DRAIN: begin
          if (drained) begin
            walk_line <= start_line;
            walk_tag  <= bad_tag[start_line];
            if (start_walk) begin
              state      <= WALK_BACK;
              walk_first <= start_first;
              walk_span  <= start_span;
              reads_left <= start_span;
              pops_left  <= start_span;
              read_index <= retreat(alloc_index);
            end else begin
              state <= WALK_FINISH;
            end
          end
        end
        WALK_BACK: begin
          if (pops_left == COUNT_W'(1) && pop) state <= WALK_SETTLE;
        end
        WALK_SETTLE: begin
          // The undo writes have landed, so the range is allocated again from its start
          if (pipe_idle) begin
            state       <= WALK_FORWARD;
            alloc_index <= walk_first;
            write_index <= walk_first;
            read_index  <= walk_first;
            used        <= used - walk_span;
            written     <= written - walk_span;
            reads_left  <= walk_span;
            pops_left   <= walk_span;
          end
        end
        WALK_FORWARD: begin
          if (pops_left == COUNT_W'(1) && pop) state <= WALK_FINISH;
        end
        WALK_FINISH: begin
          if (!cls_pending) begin
            state      <= WALK_IDLE;
            read_index <= head_index;
          end
        end
        default: state <= WALK_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight       <= 1'b0;
      inflight_index <= '0;
    end else begin
      inflight       <= issue;
      inflight_index <= read_index;
    end
  end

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

  // First apply-class entry of each line's youngest frame
  logic [1:0] end_good;
  logic [1:0][RFT_TAG_W-1:0] end_tag;

  logic [1:0] end_valid;
  logic [1:0] ended_good_now;

  assign end_valid = {b_end_valid, a_end_valid};
  assign end_good  = {b_end_valid && b_end.good, a_end_valid && a_end.good};
  assign end_tag   = {b_end.tag, a_end.tag};

  // Whether the allocated entry's frame has already ended good, counting an end in this
  // cycle and the clearing of a tag's old verdict by the end of the frame before it
  always_comb begin
    for (int unsigned line = 0; line < 2; line++) begin
      ended_good_now[line] = ended[line][tag_index(alloc_tag)] && good[line][tag_index(alloc_tag)];
      if (end_valid[line] && next_tag(end_tag[line]) == tag_index(alloc_tag)) begin
        ended_good_now[line] = 1'b0;
      end
      if (end_good[line] && end_tag[line] == alloc_tag) ended_good_now[line] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_index <= '0;
      first_tag   <= '0;
      first_valid <= '0;
    end else begin
      for (int unsigned line = 0; line < 2; line++) begin
        if (end_good[line] && first_tag[line] == end_tag[line]) first_valid[line] <= 1'b0;
        // The walk moves the other line's entries, so their first is found again on redo
        if (rollback_start && start_walk && (line != 32'(start_line)) && (distance(
                head_index, first_index[line]
            ) >= first_offset)) begin
          first_valid[line] <= 1'b0;
        end
        if (state == WALK_FINISH && !cls_pending && walk_line == 1'(line) &&
            first_tag[line] == walk_tag) begin
          first_valid[line] <= 1'b0;
        end
        // A new frame's first entry wins over the end of the previous one in the same cycle
        if (alloc_valid && alloc_apply && (alloc_source != RFT_SRC_DRAIN) &&
            (alloc_line == 1'(line)) && (!first_valid[line] || first_tag[line] != alloc_tag) &&
            !ended_good_now[line]) begin
          first_index[line] <= alloc_index;
          first_tag[line]   <= alloc_tag;
          first_valid[line] <= 1'b1;
        end
      end
    end
  end

  // Retire and replay pool outputs
  // A converted entry retires as final only while the replay that converted
  // it is still running and none of its conversions has failed or been
  // undone. That replay either succeeds or is abandoned with F raised past
  // every entry retired so far. Once it has failed, its converted entries go
  // to the pool, because a later snapshot can have S below them.
  logic replay_spoiled;
  logic spoil_now;
  logic replay_holds_front;
  logic pool_push_now;

  assign spoil_now = (converted_valid && !converted_applied &&
      converted_instrument == scan_instrument) || ((state == WALK_BACK) && pop &&
      front_converted && front_entry.cls.msg.instrument[RFT_INST_W-1:0] == scan_instrument);
  assign replay_holds_front = scan_valid && !replay_spoiled && !spoil_now &&
      (front_entry.cls.msg.instrument[RFT_INST_W-1:0] == scan_instrument);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) replay_spoiled <= 1'b0;
    else if (!scan_valid) replay_spoiled <= 1'b0;
    else if (spoil_now) replay_spoiled <= 1'b1;
  end

  assign pool_push_now = retire_now && front_good && ((front_entry.kind == RFT_JOURNAL_BUFFERED) ||
      (front_entry.kind == RFT_JOURNAL_FAILED) || ((front_entry.kind == RFT_JOURNAL_APPLIED ||
      front_entry.kind == RFT_JOURNAL_HELD) && !(front_converted && replay_holds_front) &&
      stale[front_entry.cls.msg.instrument[INST_ADDR_W-1:0]]));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_valid         <= 1'b0;
      pool_push_valid      <= 1'b0;
      rewind_valid         <= 1'b0;
      touch_valid          <= 1'b0;
      unfail_valid         <= 1'b0;
      undo_converted_valid <= 1'b0;
    end else begin
      // A bad frame's shadows left outside the walk are just dropped
      retire_valid <= retire_now && front_good && (front_entry.kind != RFT_JOURNAL_SHADOW);
      pool_push_valid <= pool_push_now;
      rewind_valid <= (state == WALK_BACK) && pop && (front_entry.kind != RFT_JOURNAL_SHADOW);
      touch_valid <= undo_valid;
      unfail_valid <= (state == WALK_BACK) && pop && (front.entry.kind == RFT_JOURNAL_FAILED);
      undo_converted_valid <= (state == WALK_BACK) && pop && front_converted;
    end
  end

  always_ff @(posedge clk) begin
    retire.channel            <= front_entry.cls.channel;
    retire.seq                <= front_entry.cls.msg.seq;
    pool_push                 <= front_entry.cls;
    rewind.channel            <= front_entry.cls.channel;
    rewind.seq                <= front_entry.cls.msg.seq;
    touch                     <= front_entry.cls;
    unfail_instrument         <= front_entry.cls.msg.instrument[RFT_INST_W-1:0];
    undo_converted_instrument <= front_entry.cls.msg.instrument[RFT_INST_W-1:0];
  end

  // Speculative tags
  logic [1:0][IDX_W-1:0] spec_index;
  logic [1:0][RFT_TAG_W-1:0] spec_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spec_index <= '0;
      spec_tag   <= '0;
    end else begin
      for (int unsigned line = 0; line < 2; line++) begin
        if (alloc_valid && alloc_apply && (alloc_line == 1'(line)) &&
            (alloc_source == RFT_SRC_LINE)) begin
          spec_tag[line]   <= alloc_tag;
          spec_index[line] <= alloc_index;
        end else if (alloc_valid && alloc_apply && (alloc_line == 1'(line)) &&
                     (alloc_source == RFT_SRC_REDO) && (spec_tag[line] == alloc_tag)) begin
          // A redone entry keeps the tag it set and moves to its new place
          spec_index[line] <= alloc_index;
        end else if (retire_now && (front.index == spec_index[line]) &&
                     (front_entry.cls.line == 1'(line))) begin
          spec_tag[line] <= '0;
        end else if (state == WALK_FINISH && !cls_pending && walk_line == 1'(line) &&
                     spec_tag[line] == walk_tag) begin
          spec_tag[line] <= '0;
        end
      end
    end
  end

  assign spec_tags.tag_a = spec_tag[RFT_LINE_A];
  assign spec_tags.tag_b = spec_tag[RFT_LINE_B];

  // Applied entries per instrument
  logic [COUNT_W-1:0] applied_count[INSTRUMENTS];
  logic               applied_in;
  logic               applied_out;
  logic               converted_in;

  // Failed and held entries count too, because their messages must still be
  // replayed after a snapshot
  function automatic logic counts_as_applied(input rft_journal_kind_e kind);
    return kind inside {RFT_JOURNAL_APPLIED, RFT_JOURNAL_FAILED, RFT_JOURNAL_HELD};
  endfunction

  assign applied_in = write_valid && counts_as_applied(write_entry.kind);
  assign converted_in = converted_valid;
  assign applied_out = (retire_now || (state == WALK_BACK && pop)) && counts_as_applied(
      front_entry.kind
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < INSTRUMENTS; i++) applied_count[i] <= '0;
    end else begin
      for (int unsigned i = 0; i < INSTRUMENTS; i++) begin
        applied_count[i] <= applied_count[i] + COUNT_W'(applied_in &&
            (write_entry.cls.msg.instrument[INST_ADDR_W-1:0] == INST_ADDR_W'(i))) + COUNT_W'(
            converted_in && (converted_instrument[INST_ADDR_W-1:0] == INST_ADDR_W'(i))) - COUNT_W'(
            applied_out && (front_entry.cls.msg.instrument[INST_ADDR_W-1:0] == INST_ADDR_W'(i)));
      end
    end
  end

  always_comb begin
    journal_applied = '0;
    for (int unsigned i = 0; i < INSTRUMENTS; i++) journal_applied[i] = applied_count[i] != '0;
  end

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
  property no_alloc_when_full;
    @(posedge clk) disable iff (!rst_n) !(alloc_valid && full);
  endproperty
  property writes_follow_allocation;
    @(posedge clk) disable iff (!rst_n) written <= used;
  endproperty
  property retire_in_order;
    @(posedge clk) disable iff (!rst_n) retire_now |-> front.index == head_index;
  endproperty
  property used_in_range;
    @(posedge clk) disable iff (!rst_n) 32'(used) <= DEPTH;
  endproperty
  property prefetch_has_room;
    @(posedge clk) disable iff (!rst_n) inflight |-> !prefetch_full;
  endproperty
  property bad_end_kept;
    @(posedge clk) disable iff (!rst_n) (bad_push & bad_full) == '0;
  endproperty
  property bad_frame_walked;
    @(posedge clk) disable iff (!rst_n)
        retire_now && !front_good |-> front_entry.kind == RFT_JOURNAL_SHADOW;
  endproperty
  property no_classifier_during_undo;
    @(posedge clk) disable iff (!rst_n) hold |-> !alloc_valid;
  endproperty
  property redo_stable;
    @(posedge clk) disable iff (!rst_n) redo_valid && !redo_ready |=> redo_valid && $stable(
        redo
    );
  endproperty
  assert property (no_alloc_when_full);
  assert property (writes_follow_allocation);
  assert property (retire_in_order);
  assert property (used_in_range);
  assert property (prefetch_has_room);
  assert property (bad_end_kept);
  assert property (bad_frame_walked);
  assert property (no_classifier_during_undo);
  assert property (redo_stable);

  // A kill follows a message without room or a held tag one cycle earlier
  logic kill_reason;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) kill_reason <= 1'b0;
    else kill_reason <= !room || reuse_blocked;
  end

  property kill_for_a_reason;
    @(posedge clk) disable iff (!rst_n) kill_valid |-> kill_reason;
  endproperty
  assert property (kill_for_a_reason);
`endif

endmodule
