// Frame tags of the undo journal. Each line's tags are counted while the
// journal holds entries of them, and each tag has a verdict (ended, good)
// that retirement and the walk read. A frame start that takes a tag the
// journal still holds puts its line on hold until the old entries have left.
module rft_book_journal_tags
  import rft_pkg::*;
#(
    parameter rft_cfg_t CFG = RFT_CFG_CALENDAR,
    localparam int unsigned TAGS = 2 ** CFG.tag_width
) (
    input logic clk,
    input logic rst_n,

    // Entries in and out
    input logic                 alloc_valid,
    input logic                 alloc_uncounted,
    input logic                 alloc_line,
    input logic [RFT_TAG_W-1:0] alloc_tag,
    input logic                 tag_out,
    input logic                 out_line,
    input logic [RFT_TAG_W-1:0] out_tag,
    input logic                 redo_valid,
    input logic                 redo_ready,
    input logic                 cls_pending,

    // Only the tag of a frame start and the verdict of a frame end are needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input logic             a_start_valid,
    input rft_frame_start_t a_start,
    input logic             b_start_valid,
    input rft_frame_start_t b_start,
    input logic             a_end_valid,
    input rft_frame_end_t   a_end,
    input logic             b_end_valid,
    input rft_frame_end_t   b_end,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic [1:0][TAGS-1:0] ended,
    output logic [1:0][TAGS-1:0] good,
    output logic [1:0]           line_hold,
    output logic                 reuse_blocked
);

  localparam int unsigned COUNT_W = $clog2(CFG.journal_depth + 1);

  function automatic logic [CFG.tag_width-1:0] tag_index(input logic [RFT_TAG_W-1:0] tag);
    return tag[CFG.tag_width-1:0];
  endfunction

  // Tags run from 1 to the largest value and then wrap to 1
  function automatic logic [CFG.tag_width-1:0] next_tag(input logic [RFT_TAG_W-1:0] tag);
    return (tag_index(tag) == '1) ? CFG.tag_width'(1) : tag_index(tag) + 1'b1;
  endfunction

  // Entries per line and tag
  // A tag stays counted until the forward walk has passed its entries, so
  // that a frame started during a rollback can never take the tag of an
  // entry that the walk will still read. A redone entry keeps its count and
  // its allocation during the walk adds none. The classifier loads a redo in
  // the cycle after its handshake if it is journaled again, so a redo that
  // is not there by then has become a drop or an ahead and is taken off.
  logic [          1:0][TAGS-1:0][COUNT_W-1:0] tag_count;
  logic                                        tag_in;
  logic                                        redo_sent;
  logic                                        redo_lost;
  logic                                        redo_sent_line;
  logic [RFT_TAG_W-1:0]                        redo_sent_tag;

  assign tag_in = alloc_valid && !alloc_uncounted;
  assign redo_lost = redo_sent && !cls_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      redo_sent <= 1'b0;
      redo_sent_line <= 1'b0;
      redo_sent_tag <= '0;
    end else begin
      redo_sent <= redo_valid && redo_ready;
      redo_sent_line <= out_line;
      redo_sent_tag <= out_tag;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_count <= '0;
    end else begin
      for (int unsigned line = 0; line < 2; line++) begin
        for (int unsigned t = 0; t < TAGS; t++) begin
          tag_count[line][t] <= tag_count[line][t] + COUNT_W'(tag_in &&
              alloc_line == 1'(line) && tag_index(alloc_tag) == t[CFG.tag_width-1:0]) - COUNT_W
              '(tag_out && out_line == 1'(line) && tag_index(out_tag) == t[CFG.tag_width-1:0]) -
              COUNT_W'(redo_lost && redo_sent_line == 1'(line) &&
                       tag_index(redo_sent_tag) == t[CFG.tag_width-1:0]);
        end
      end
    end
  end

  // Tag reuse
  // A tag's old verdict is cleared when the frame before it ends, unless the
  // journal still holds the tag. A new frame that takes a held tag keeps its
  // line on hold until the old entries have left, and the oldest frame is
  // killed if they wait for it. Its own verdict is kept aside until then.
  logic [1:0]                start_valid;
  logic [1:0][RFT_TAG_W-1:0] start_tag;
  logic [1:0]                frame_end_valid;
  logic [1:0][RFT_TAG_W-1:0] frame_end_tag;
  logic [1:0]                frame_end_good;
  logic [1:0]                reuse_wait;
  logic [1:0][RFT_TAG_W-1:0] reuse_tag;
  logic [1:0]                reuse_held;
  logic [1:0]                reuse_release;
  logic [1:0]                start_held;
  logic [1:0]                next_held;
  logic [1:0]                end_deferred;
  logic [1:0]                pending_ended;
  logic [1:0]                pending_good;

  assign start_valid     = {b_start_valid, a_start_valid};
  assign start_tag       = {b_start.tag, a_start.tag};
  assign frame_end_valid = {b_end_valid, a_end_valid};
  assign frame_end_tag   = {b_end.tag, a_end.tag};
  assign frame_end_good  = {b_end.good, a_end.good};

  always_comb begin
    for (int unsigned line = 0; line < 2; line++) begin
      reuse_held[line] = reuse_wait[line] && tag_count[line][tag_index(reuse_tag[line])] != '0;
      reuse_release[line] = reuse_wait[line] && !reuse_held[line];
      start_held[line] = start_valid[line] && tag_count[line][tag_index(start_tag[line])] != '0;
      next_held[line] = tag_count[line][next_tag(frame_end_tag[line])] != '0;
      end_deferred[line] = frame_end_valid[line] &&
          ((start_held[line] && frame_end_tag[line] == start_tag[line]) ||
           (reuse_held[line] && frame_end_tag[line] == reuse_tag[line]));
    end
  end

  assign reuse_blocked = reuse_held != '0;
  assign line_hold = reuse_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reuse_wait    <= '0;
      reuse_tag     <= '0;
      pending_ended <= '0;
      pending_good  <= '0;
    end else begin
      for (int unsigned line = 0; line < 2; line++) begin
        if (start_held[line]) begin
          reuse_wait[line]    <= 1'b1;
          reuse_tag[line]     <= start_tag[line];
          pending_ended[line] <= 1'b0;
        end else if (reuse_release[line]) begin
          reuse_wait[line] <= 1'b0;
        end
        if (end_deferred[line]) begin
          pending_ended[line] <= 1'b1;
          pending_good[line]  <= frame_end_good[line];
        end
      end
    end
  end

  // Frame verdicts per line
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ended <= '0;
      good  <= '0;
    end else begin
      for (int unsigned line = 0; line < 2; line++) begin
        if (frame_end_valid[line] && !next_held[line]) begin
          ended[line][next_tag(frame_end_tag[line])] <= 1'b0;
        end
        if (start_valid[line] && !start_held[line]) ended[line][tag_index(start_tag[line])] <= 1'b0;
        if (reuse_release[line]) begin
          ended[line][tag_index(reuse_tag[line])] <= pending_ended[line];
          good[line][tag_index(reuse_tag[line])]  <= pending_good[line];
        end
        if (frame_end_valid[line] && !end_deferred[line]) begin
          ended[line][tag_index(frame_end_tag[line])] <= 1'b1;
          good[line][tag_index(frame_end_tag[line])]  <= frame_end_good[line];
        end
      end
    end
  end

endmodule
