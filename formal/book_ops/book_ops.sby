[options]
mode prove
timeout 120
depth 1

[engines]
smtbmc yices

[script]
read_slang -D FORMAL rft_pkg.sv rft_book_ops.sv rft_book_ops_check.sv rft_book_ops_formal.sv
prep -top rft_book_ops_formal

[files]
../../rtl/rft_pkg.sv
../../rtl/book/rft_book_ops.sv
rft_book_ops_check.sv
rft_book_ops_formal.sv
