// A line's speculative tag names its open frame once the journal holds an apply of that frame
module rft_spec_tag_check
  import rft_pkg::*;
#(
    parameter rft_cfg_t CFG = RFT_CFG_CALENDAR
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             a_start_valid,
    input rft_frame_start_t                 a_start,
    input logic                             b_start_valid,
    input rft_frame_start_t                 b_start,
    input logic                             a_end_valid,
    input rft_frame_end_t                   a_end,
    input logic                             b_end_valid,
    input rft_frame_end_t                   b_end,
    input logic                             alloc_valid,
    input logic                             alloc_apply,
    input rft_src_e                         alloc_source,
    input logic                             alloc_line,
    input logic             [RFT_TAG_W-1:0] alloc_tag,
    input logic                             redo_valid,
    input logic                             redo_ready,
    input rft_cls_t                         redo,
    input rft_tags_t                        spec_tags
);

  localparam int unsigned COUNT_W = $clog2(CFG.journal_depth + 1) + 1;

  // Tags run from 1 to the largest value and then wrap to 1
  function automatic logic [RFT_TAG_W-1:0] next_tag(input logic [RFT_TAG_W-1:0] tag);
    return (tag[CFG.tag_width-1:0] == '1) ? RFT_TAG_W'(1) :
        RFT_TAG_W'(tag[CFG.tag_width-1:0]) + 1'b1;
  endfunction

  logic             [1:0]                start_valid;
  rft_frame_start_t [1:0]                start;
  logic             [1:0]                end_valid;
  rft_frame_end_t   [1:0]                frame_end;
  logic             [1:0][RFT_TAG_W-1:0] spec_tag;

  assign start_valid = {b_start_valid, a_start_valid};
  assign start       = {b_start, a_start};
  assign end_valid   = {b_end_valid, a_end_valid};
  assign frame_end   = {b_end, a_end};
  assign spec_tag    = {spec_tags.tag_b, spec_tags.tag_a};

  // Open frame of each line and its apply-class entries in the journal
  // Until a line gives its first frame start, as in a testbench that gives none, its next
  // frame is taken to open at the end of the one before. Once starts come, a frame opens only
  // at its start, because the journal may still hold entries of an old frame with the next
  // tag until then.
  logic [1:0]                started_q;
  logic [1:0]                open_q;
  logic [1:0][RFT_TAG_W-1:0] tag_q;
  logic [1:0][  COUNT_W-1:0] applies_q;
  logic [1:0]                open_now;
  logic [1:0][RFT_TAG_W-1:0] tag_now;
  logic [1:0]                taken;
  logic [1:0]                redone;
  logic [1:0][  COUNT_W-1:0] kept;

  always_comb begin
    for (int unsigned line = 0; line < 2; line++) begin
      tag_now[line] = start_valid[line] ? start[line].tag : tag_q[line];
      open_now[line] = (start_valid[line] || open_q[line]) &&
          !(end_valid[line] && frame_end[line].tag == tag_now[line]);

      // An entry counts from its allocation, whether the book then applies, buffers, holds or
      // fails it
      taken[line] = alloc_valid && alloc_apply && alloc_source != RFT_SRC_DRAIN &&
          alloc_line == 1'(line) && alloc_tag == tag_now[line] && open_now[line];

      // A redo handshake takes the entry out of the journal, and its class may change when
      // it is taken again
      redone[line] = redo_valid && redo_ready && redo.cls == RFT_CLS_APPLY &&
          redo.source != RFT_SRC_DRAIN && redo.line == 1'(line) && redo.tag == tag_now[line];

      kept[line] = (start_valid[line] || end_valid[line]) ? '0 : applies_q[line];
      if (redone[line] && kept[line] != '0) kept[line] = kept[line] - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= '0;
      open_q    <= 2'b11;
      tag_q     <= {RFT_TAG_W'(1), RFT_TAG_W'(1)};
      applies_q <= '0;
    end else begin
      for (int unsigned line = 0; line < 2; line++) begin
        started_q[line] <= started_q[line] || start_valid[line];
        if (end_valid[line] && !started_q[line] && !start_valid[line]) begin
          open_q[line] <= 1'b1;
          tag_q[line]  <= next_tag(frame_end[line].tag);
        end else begin
          open_q[line] <= open_now[line];
          tag_q[line]  <= tag_now[line];
        end
        applies_q[line] <= kept[line] + COUNT_W'(taken[line]);
      end
    end
  end

  logic [1:0] tag_held;

  always_comb begin
    for (int unsigned line = 0; line < 2; line++) begin
      tag_held[line] = applies_q[line] == '0 || spec_tag[line] == tag_q[line];
    end
  end

`ifndef SYNTHESIS
  spec_tag_a_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      applies_q[RFT_LINE_A] != '0 |-> spec_tags.tag_a == tag_q[RFT_LINE_A]);
  spec_tag_b_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      applies_q[RFT_LINE_B] != '0 |-> spec_tags.tag_b == tag_q[RFT_LINE_B]);
`endif

`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      spec_tag_a : assert (tag_held[RFT_LINE_A]);
      spec_tag_b : assert (tag_held[RFT_LINE_B]);
    end
  end
`endif

endmodule
