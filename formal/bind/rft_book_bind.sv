// Proof properties of the book operations, SECDED and the speculative tags, bound into the book
// unit for simulation
bind rft_book_update rft_book_ops_check #(
    .CFG  (CFG),
    .row_t(row_t)
) u_ops_check (
    .clk(clk),
    .rst_n(rst_n),
    .op(u_ops.op),
    .undo(u_ops.undo),
    .side(u_ops.side),
    .level(u_ops.level),
    .word(u_ops.word),
    .row(u_ops.row),
    .result(u_ops.result),
    .saved(u_ops.saved),
    .ok(u_ops.ok)
);

bind rft_book_update rft_book_ops_check #(
    .CFG  (CFG),
    .row_t(row_t)
) u_ops_forward_check (
    .clk(clk),
    .rst_n(rst_n),
    .op(u_ops_forward.op),
    .undo(u_ops_forward.undo),
    .side(u_ops_forward.side),
    .level(u_ops_forward.level),
    .word(u_ops_forward.word),
    .row(u_ops_forward.row),
    .result(u_ops_forward.result),
    .saved(u_ops_forward.saved),
    .ok(u_ops_forward.ok)
);

// The flipped bits follow the written word, so every write tries a different pair
bind rft_book_update rft_secded_check u_secded_check (
    .clk(clk),
    .rst_n(rst_n),
    .data(s3_write.row[0][0]),
    .first(7'(s3_write.row[0][0][15:0] % 72)),
    .second(7'(s3_write.row[0][0][31:16] % 72))
);

bind rft_book_journal rft_spec_tag_check #(
    .CFG(CFG)
) u_spec_tag_check (
    .clk(clk),
    .rst_n(rst_n),
    .a_start_valid(a_start_valid),
    .a_start(a_start),
    .b_start_valid(b_start_valid),
    .b_start(b_start),
    .a_end_valid(a_end_valid),
    .a_end(a_end),
    .b_end_valid(b_end_valid),
    .b_end(b_end),
    .alloc_valid(alloc_valid),
    .alloc_apply(alloc_apply),
    .alloc_source(alloc_source),
    .alloc_line(alloc_line),
    .alloc_tag(alloc_tag),
    .redo_valid(redo_valid),
    .redo_ready(redo_ready),
    .redo(redo),
    .spec_tags(spec_tags)
);
