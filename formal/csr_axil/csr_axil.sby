[options]
mode prove
timeout 120

[engines]
abc pdr

[script]
read_slang -D FORMAL rft_pkg.sv rft_csr.sv rft_axil_check.sv rft_table_port_check.sv rft_csr_formal.sv
prep -top rft_csr_formal

[files]
../../rtl/rft_pkg.sv
../../rtl/csr/rft_csr.sv
rft_axil_check.sv
rft_table_port_check.sv
rft_csr_formal.sv
