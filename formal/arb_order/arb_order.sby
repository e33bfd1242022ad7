[options]
mode prove
timeout 120

[engines]
abc pdr

[script]
read_slang -D FORMAL rft_pkg.sv rft_ram_1r1w.sv rft_fifo.sv rft_arb_queue.sv rft_arb_channels.sv rft_arb.sv rft_arb_order_check.sv rft_arb_formal.sv
prep -top rft_arb_formal

[files]
../../rtl/rft_pkg.sv
../../rtl/common/rft_ram_1r1w.sv
../../rtl/common/rft_fifo.sv
../../rtl/arb/rft_arb_queue.sv
../../rtl/arb/rft_arb_channels.sv
../../rtl/arb/rft_arb.sv
rft_arb_order_check.sv
rft_arb_formal.sv
