// Properties of one book side operation, checked in the proof and bound into rft_book
module rft_book_ops_check
  import rft_pkg::*;
#(
    parameter rft_cfg_t CFG = RFT_CFG_CALENDAR,
    parameter type row_t = rft_level_t[CFG.levels-1:0]
) (
    input logic                         clk,
    input logic                         rst_n,
    input rft_op_e                      op,
    input logic                         undo,
    input logic                         side,
    input logic       [RFT_LEVEL_W-1:0] level,
    input rft_level_t                   word,
    input row_t                         row,
    input row_t                         result,
    input rft_level_t                   saved,
    input logic                         ok
);

  localparam int unsigned LEVELS = CFG.levels;

  function automatic logic ahead_of(input logic side_ask, input logic [RFT_PRICE_W-1:0] a,
                                    input logic [RFT_PRICE_W-1:0] b);
    return side_ask ? ($signed(a) < $signed(b)) : ($signed(a) > $signed(b));
  endfunction

  // Filled levels first, strictly ordered, then empty ones
  function automatic logic well_formed(input logic side_ask, input row_t levels);
    logic formed;
    formed = 1'b1;
    for (int unsigned j = 0; j + 1 < LEVELS; j++) begin
      if (levels[j+1].quantity != '0) begin
        formed = formed && levels[j].quantity != '0 &&
            ahead_of(side_ask, levels[j].price, levels[j+1].price);
      end
    end
    return formed;
  endfunction

  function automatic logic same_levels(input row_t a, input row_t b);
    logic same;
    same = 1'b1;
    for (int unsigned j = 0; j < LEVELS; j++) same = same && (a[j] == b[j]);
    return same;
  endfunction

  // Undo of the operation with the saved word
  row_t       restored_row;
  rft_level_t unused_restored_saved;
  logic       unused_restored_ok;

  rft_book_ops #(
      .CFG  (CFG),
      .row_t(row_t)
  ) u_undo (
      .op(op),
      .undo(1'b1),
      .side(side),
      .level(level),
      .word(saved),
      .row(result),
      .result(restored_row),
      .saved(unused_restored_saved),
      .ok(unused_restored_ok)
  );

  // Operation as the book operations table states it
  int unsigned filled;
  logic        operation;
  logic        in_range;
  row_t        expected;
  logic        allowed;

  always_comb begin
    filled = 0;
    for (int unsigned j = 0; j < LEVELS; j++) if (row[j].quantity != '0) filled++;
    operation = !undo && (op == RFT_OP_ADD || op == RFT_OP_CHANGE || op == RFT_OP_DELETE);
    in_range  = 32'(level) < LEVELS;

    expected  = row;
    for (int unsigned j = 0; j < LEVELS; j++) begin
      if (op == RFT_OP_ADD) begin
        if (j == 32'(level)) expected[j] = word;
        else if (j > 32'(level)) expected[j] = row[j-1];
      end else if (op == RFT_OP_CHANGE) begin
        if (j == 32'(level)) expected[j] = word;
      end else if (op == RFT_OP_DELETE) begin
        if (j + 1 == LEVELS) expected[j] = '0;
        else if (j >= 32'(level)) expected[j] = row[j+1];
      end
    end

    unique case (op)
      RFT_OP_ADD:
      allowed = in_range && 32'(level) <= filled && word.quantity != '0 &&
          well_formed(side, expected);
      RFT_OP_CHANGE:
      allowed = in_range && 32'(level) < filled && word.quantity != '0 &&
          well_formed(side, expected);
      RFT_OP_DELETE: allowed = in_range && 32'(level) < filled;
      default: allowed = 1'b0;
    endcase
  end

  logic formed;
  logic applied;
  logic restored;
  logic ordered;
  logic effect;

  assign formed   = well_formed(side, row);
  assign applied  = formed && operation && ok;
  assign restored = same_levels(restored_row, row);
  assign ordered  = well_formed(side, result);
  assign effect   = same_levels(result, expected);

`ifndef SYNTHESIS
  undo_restores_row_a :
  assert property (@(posedge clk) disable iff (!rst_n) applied |-> restored);
  result_ordered_a :
  assert property (@(posedge clk) disable iff (!rst_n) applied |-> ordered);
  result_as_table_a :
  assert property (@(posedge clk) disable iff (!rst_n) applied |-> effect);
  check_as_table_a :
  assert property (@(posedge clk) disable iff (!rst_n) formed && operation |-> ok == allowed);
`endif

`ifdef FORMAL
  always_comb begin
    undo_restores_row : assert (!applied || restored);
    result_ordered : assert (!applied || ordered);
    result_as_table : assert (!applied || effect);
    check_as_table : assert (!(formed && operation) || ok == allowed);
  end
`endif

endmodule
