[options]
mode prove
timeout 600
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL rft_secded_enc.sv rft_secded_dec.sv rft_secded_check.sv rft_secded_formal.sv
prep -top rft_secded_formal

[files]
../../rtl/common/rft_secded_enc.sv
../../rtl/common/rft_secded_dec.sv
rft_secded_check.sv
rft_secded_formal.sv
