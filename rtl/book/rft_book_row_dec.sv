// SECDED decoder for one side of a book row, with the row's error summary
module rft_book_row_dec
  import rft_pkg::*;
#(
    parameter rft_cfg_t CFG = RFT_CFG_CALENDAR,
    parameter type row_t = rft_level_t[CFG.levels-1:0],
    parameter type code_row_t = rft_code_t[CFG.levels-1:0]
) (
    input  code_row_t code,
    output row_t      row,
    output logic      corrected,
    output logic      uncorrectable
);

  logic [CFG.levels-1:0] level_corrected;
  logic [CFG.levels-1:0] level_uncorrectable;

  for (genvar i = 0; i < CFG.levels; i++) begin : g_level
    rft_secded_dec u_dec (
        .code(code[i]),
        .data(row[i]),
        .corrected(level_corrected[i]),
        .uncorrectable(level_uncorrectable[i])
    );
  end

  assign corrected = |level_corrected;
  assign uncorrectable = |level_uncorrectable;

endmodule
