[options]
mode prove
timeout 400

[engines]
abc pdr

[script]
read_slang -D FORMAL rft_pkg.sv rft_fifo.sv rft_ram_1r1w.sv rft_dec_queue.sv rft_dec_result.sv rft_dec_thresholds.sv rft_dec.sv rft_stream_check.sv rft_reqrsp_check.sv rft_table_check.sv rft_dec_formal.sv
prep -top rft_dec_formal

[files]
../../rtl/rft_pkg.sv
../../rtl/common/rft_fifo.sv
../../rtl/common/rft_ram_1r1w.sv
../../rtl/dec/rft_dec_queue.sv
../../rtl/dec/rft_dec_result.sv
../../rtl/dec/rft_dec_thresholds.sv
../../rtl/dec/rft_dec.sv
rft_stream_check.sv
rft_reqrsp_check.sv
rft_table_check.sv
rft_dec_formal.sv
