// Proof harness of rft_book_ops at three levels, every input free
module rft_book_ops_formal
  import rft_pkg::*;
#(
    parameter rft_cfg_t CFG = '{
        instruments: 4,
        levels: 3,
        spreads: 2,
        channels: 2,
        legs: 2,
        ratio_build: 1'b0,
        book_copies: 4,
        journal_depth: 8,
        pool_depth: 4,
        window_depth: 4,
        staging_depth: 4,
        line_queue_depth: 8,
        decision_queue_depth: 4,
        tag_width: 3,
        seq_width: 32
    },
    parameter type row_t = rft_level_t[CFG.levels-1:0]
) (
    input logic                         clk,
    input rft_op_e                      op,
    input logic                         side,
    input logic       [RFT_LEVEL_W-1:0] level,
    input rft_level_t                   word,
    input row_t                         row
);

  row_t       result;
  rft_level_t saved;
  logic       ok;

  rft_book_ops #(
      .CFG  (CFG),
      .row_t(row_t)
  ) u_ops (
      .op(op),
      .undo(1'b0),
      .side(side),
      .level(level),
      .word(word),
      .row(row),
      .result(result),
      .saved(saved),
      .ok(ok)
  );

  rft_book_ops_check #(
      .CFG  (CFG),
      .row_t(row_t)
  ) u_check (
      .clk(clk),
      .rst_n(1'b1),
      .op(op),
      .undo(1'b0),
      .side(side),
      .level(level),
      .word(word),
      .row(row),
      .result(result),
      .saved(saved),
      .ok(ok)
  );

endmodule
