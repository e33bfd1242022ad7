[options]
mode prove
timeout 120

[engines]
abc pdr

[script]
read_slang -D FORMAL rft_pkg.sv rft_inst_table.sv rft_rx_checksum.sv rft_rx_header.sv rft_rx_message.sv rft_rx.sv rft_ready_check.sv rft_rx_formal.sv
prep -top rft_rx_formal

[files]
../../rtl/rft_pkg.sv
../../rtl/common/rft_inst_table.sv
../../rtl/rx/rft_rx_checksum.sv
../../rtl/rx/rft_rx_header.sv
../../rtl/rx/rft_rx_message.sv
../../rtl/rx/rft_rx.sv
rft_ready_check.sv
rft_rx_formal.sv
