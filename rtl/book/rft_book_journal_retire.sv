// Retirement side of the undo journal. The oldest entry retires once its
// frame has ended good, and goes to the replay pool when its message must be
// kept for a later replay. Whether the oldest entry's frame can be killed
// is also decided here, for the kill in rft_arb.
// The speculative tags and the applied entries per instrument are kept here.
module rft_book_journal_retire
  import rft_pkg::*;
  import rft_book_pkg::*;
#(
    parameter rft_cfg_t CFG = RFT_CFG_CALENDAR,
    localparam int unsigned IDX_W = rft_clog2(CFG.journal_depth),
    localparam int unsigned TAGS = 2 ** CFG.tag_width
) (
    input logic clk,
    // The assertions' disable iff also samples the reset
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Allocation and entry write
    input logic                               alloc_valid,
    input logic                               alloc_apply,
    input rft_src_e                           alloc_source,
    input logic                               alloc_line,
    input logic               [RFT_TAG_W-1:0] alloc_tag,
    input logic               [    IDX_W-1:0] alloc_index,
    input logic                               write_valid,
    // The saved level word of an entry is not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input rft_journal_entry_t                 write_entry,
    /* verilator lint_on UNUSEDSIGNAL */

    // Walk and the front of the prefetch
    input  rft_walk_e                                    state,
    input  logic                                         normal,
    input  logic                                         cls_pending,
    input  logic                                         walk_line,
    input  logic               [RFT_TAG_W-1:0]           walk_tag,
    input  logic                                         pop,
    input  logic                                         undo_valid,
    input  logic                                         front_empty,
    input  logic               [    IDX_W-1:0]           front_index,
    input  rft_journal_kind_e                            front_stored_kind,
    /* verilator lint_off UNUSEDSIGNAL */
    input  rft_journal_entry_t                           front_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                         front_converted,
    input  logic               [          1:0][TAGS-1:0] ended,
    input  logic               [          1:0][TAGS-1:0] good,
    output logic                                         retire_now,

    // The oldest entry's frame is open and no rollback is pending
    output logic oldest_open,

    // Replay in progress
    input logic                  scan_blocks_retire,
    input logic                  scan_valid,
    input logic [RFT_INST_W-1:0] scan_instrument,
    input logic                  pool_closing,
    input logic                  converted_valid,
    input logic                  converted_applied,
    input logic [RFT_INST_W-1:0] converted_instrument,

    input logic [CFG.instruments-1:0] stale,

    // Outputs
    output logic                                 retire_valid,
    output rft_seq_event_t                       retire,
    output logic                                 pool_push_valid,
    output rft_cls_t                             pool_push,
    output logic                                 rewind_valid,
    output rft_seq_event_t                       rewind,
    output logic                                 touch_valid,
    output rft_cls_t                             touch,
    output logic                                 unfail_valid,
    output logic           [     RFT_INST_W-1:0] unfail_instrument,
    output logic                                 undo_converted_valid,
    output logic           [     RFT_INST_W-1:0] undo_converted_instrument,
    output rft_tags_t                            spec_tags,
    output logic           [CFG.instruments-1:0] journal_applied
);

  localparam int unsigned DEPTH = CFG.journal_depth;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned INSTRUMENTS = CFG.instruments;
  localparam int unsigned INST_ADDR_W = rft_clog2(INSTRUMENTS);

  function automatic logic [CFG.tag_width-1:0] tag_index(input logic [RFT_TAG_W-1:0] tag);
    return tag[CFG.tag_width-1:0];
  endfunction

  // Retirement of the oldest entry
  logic front_ended;
  logic front_good;
  logic pool_blocks_retire;

  assign front_ended = (front_entry.cls.source == RFT_SRC_DRAIN) ||
      ended[front_entry.cls.line][tag_index(
      front_entry.cls.tag
  )];
  assign front_good = (front_entry.cls.source == RFT_SRC_DRAIN) ||
      good[front_entry.cls.line][tag_index(
      front_entry.cls.tag
  )];

  assign pool_blocks_retire = pool_closing &&
      (front_entry.cls.msg.instrument[RFT_INST_W-1:0] == scan_instrument);
  assign retire_now = normal && !front_empty && front_ended && !scan_blocks_retire &&
      !pool_blocks_retire;

  // Oldest frame for a kill
  // An oldest entry whose frame has not ended belongs to the line's open
  // frame, because an ended good frame retires and a bad one is rolled back.
  assign oldest_open = normal && !front_empty && !front_ended;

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
      unfail_valid <= (state == WALK_BACK) && pop && (front_stored_kind == RFT_JOURNAL_FAILED);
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
  // A redo is classified again, so a redone apply or buffering of a frame that has not ended
  // takes the line's tag as a line apply does. A redone entry of the tagged frame after its
  // end keeps the tag and only moves the index to its new place. A frame end in the cycle of
  // the allocation is not seen yet, as for a line apply.
  logic [1:0][IDX_W-1:0] spec_index;
  logic [1:0][RFT_TAG_W-1:0] spec_tag;
  logic [1:0] spec_take;

  always_comb begin
    for (int unsigned line = 0; line < 2; line++) begin
      spec_take[line] = alloc_valid && alloc_apply && (alloc_line == 1'(line)) &&
          ((alloc_source == RFT_SRC_LINE) || ((alloc_source == RFT_SRC_REDO) &&
          (!ended[line][tag_index(alloc_tag)] || (spec_tag[line] == alloc_tag))));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spec_index <= '0;
      spec_tag   <= '0;
    end else begin
      for (int unsigned line = 0; line < 2; line++) begin
        if (spec_take[line]) begin
          spec_tag[line]   <= alloc_tag;
          spec_index[line] <= alloc_index;
        end else if (retire_now && (front_index == spec_index[line]) &&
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

`ifndef SYNTHESIS
  property bad_frame_walked;
    @(posedge clk) disable iff (!rst_n)
        retire_now && !front_good |-> front_entry.kind == RFT_JOURNAL_SHADOW;
  endproperty
  assert property (bad_frame_walked);

  // Tag of the open frame
  // Apply-class entries are counted per line and tag from their allocation until they retire
  // or the back walk passes them, drained ones aside. While the journal holds such an entry of
  // a frame that has not ended, the line's tag must name that frame. The check runs outside
  // rollbacks, which is when jobs start and take the tags.
  logic [1:0][TAGS-1:0][COUNT_W-1:0] open_count;
  logic [1:0]                        open_frame_tagged;
  logic                              count_in;
  logic                              count_out;

  assign count_in = alloc_valid && alloc_apply && (alloc_source != RFT_SRC_DRAIN);
  assign count_out = (retire_now || (state == WALK_BACK && pop)) &&
      (front_entry.kind != RFT_JOURNAL_SHADOW) && (front_entry.cls.source != RFT_SRC_DRAIN);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_count <= '0;
    end else begin
      for (int unsigned line = 0; line < 2; line++) begin
        for (int unsigned t = 0; t < TAGS; t++) begin
          open_count[line][t] <= open_count[line][t] +
              COUNT_W'(count_in && (alloc_line == 1'(line)) && (32'(tag_index(alloc_tag)) == t)) -
              COUNT_W'(count_out && (front_entry.cls.line == 1'(line)) &&
                       (32'(tag_index(front_entry.cls.tag)) == t));
        end
      end
    end
  end

  always_comb begin
    for (int unsigned line = 0; line < 2; line++) begin
      open_frame_tagged[line] = 1'b1;
      for (int unsigned t = 0; t < TAGS; t++) begin
        if (open_count[line][t] != '0 && !ended[line][t] && (32'(spec_tag[line]) != t)) begin
          open_frame_tagged[line] = 1'b0;
        end
      end
    end
  end

  property open_frame_tag;
    @(posedge clk) disable iff (!rst_n) normal |-> (open_frame_tagged == 2'b11);
  endproperty
  assert property (open_frame_tag);

`endif

endmodule
