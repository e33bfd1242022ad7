// Shifting add, change and delete on one side of a book, with the integrity
// check. With undo set, the operation is reversed instead: word is then the
// level that the original operation overwrote or shifted out.
module rft_book_ops
  import rft_pkg::*;
#(
    parameter rft_cfg_t CFG = RFT_CFG_CALENDAR,
    parameter type row_t = rft_level_t[CFG.levels-1:0]
) (
    input  rft_op_e                      op,
    input  logic                         undo,
    input  logic                         side,
    input  logic       [RFT_LEVEL_W-1:0] level,
    input  rft_level_t                   word,
    input  row_t                         row,
    output row_t                         result,
    output rft_level_t                   saved,
    output logic                         ok
);

  localparam int unsigned LEVELS = CFG.levels;

  // Strict price order on the given side, a ahead of b
  function automatic logic ahead_of(input logic side_ask, input logic [RFT_PRICE_W-1:0] a,
                                    input logic [RFT_PRICE_W-1:0] b);
    return side_ask ? ($signed(a) < $signed(b)) : ($signed(a) > $signed(b));
  endfunction

  logic       in_range;
  rft_level_t previous;
  rft_level_t current;
  rft_level_t following;
  logic       has_previous;
  logic       has_following;
  logic       previous_order;
  logic       add_order;
  logic       change_order;
  logic       word_filled;
  logic       shift_down;
  logic       shift_up;

  // An undone delete is an add and an undone add is a delete that refills the last level
  assign shift_down = undo ? (op == RFT_OP_DELETE) : (op == RFT_OP_ADD);
  assign shift_up   = undo ? (op == RFT_OP_ADD) : (op == RFT_OP_DELETE);

  // Neighbours of the addressed level
  always_comb begin
    in_range      = 32'(level) < LEVELS;
    previous      = '0;
    current       = '0;
    following     = '0;
    has_previous  = level != '0;
    has_following = 32'(level) + 1 < LEVELS;
    for (int unsigned j = 0; j < LEVELS; j++) begin
      if (32'(level) == j + 1) previous = row[j];
      if (32'(level) == j) current = row[j];
      if (32'(level) + 1 == j) following = row[j];
    end
  end

  // Integrity check
  always_comb begin
    word_filled = word.quantity != '0;
    previous_order = !has_previous || ahead_of(side, previous.price, word.price);
    // On a full side an add at the last level shifts the old one out, so it is not compared
    add_order = !has_following || current.quantity == '0 ||
        ahead_of(side, word.price, current.price);
    change_order = !has_following || following.quantity == '0 ||
        ahead_of(side, word.price, following.price);
    unique case (op)
      RFT_OP_ADD: begin
        ok = in_range && (!has_previous || previous.quantity != '0) && word_filled &&
            previous_order && add_order;
      end
      RFT_OP_CHANGE: begin
        ok = in_range && current.quantity != '0 && word_filled && previous_order && change_order;
      end
      RFT_OP_DELETE: begin
        ok = in_range && current.quantity != '0;
      end
      default: begin
        ok = 1'b0;
      end
    endcase
    if (undo) ok = in_range;
  end

  // New row and the word that the operation overwrites or shifts out
  always_comb begin
    result = '0;
    saved  = current;
    for (int unsigned j = 0; j < LEVELS; j++) begin
      result[j] = row[j];
      if (shift_down) begin
        if (j == 32'(level)) result[j] = word;
        else if (j > 32'(level)) result[j] = row[j-1];
      end else if (shift_up) begin
        if (j + 1 == LEVELS) result[j] = undo ? word : '0;
        else if (j >= 32'(level)) result[j] = row[j+1];
      end else if (j == 32'(level)) begin
        result[j] = word;
      end
    end
    if (op == RFT_OP_ADD) saved = row[LEVELS-1];
  end

endmodule
