// SECDED encoder for one side of a book row
module rft_book_row_enc
  import rft_pkg::*;
#(
    parameter rft_cfg_t CFG = RFT_CFG_CALENDAR,
    parameter type row_t = rft_level_t[CFG.levels-1:0],
    parameter type code_row_t = rft_code_t[CFG.levels-1:0]
) (
    input  row_t      row,
    output code_row_t code
);

  for (genvar i = 0; i < CFG.levels; i++) begin : g_level
    rft_secded_enc u_enc (
        .data(row[i]),
        .code(code[i])
    );
  end

endmodule
