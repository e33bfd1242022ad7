[tasks]
calendar_bid
calendar_ask
ratio_bid
ratio_ask

[options]
# The ratio tasks take 16-bit leg prices, because the solver needs minutes per cell at 36
# bits for the three-leg sums. The order rules never read the width, and the in-range
# rule keeps every sum from wrapping at any width.
mode prove
depth 4
timeout 400

[engines]
smtbmc bitwuzla

[script]
calendar_bid: read_slang -D FORMAL -G ASK=0 rft_pkg.sv rft_order_check_pkg.sv rft_syst_walk.sv rft_syst_merge.sv rft_syst_walk_check.sv rft_syst_cons_check.sv rft_syst_walk_formal.sv
calendar_ask: read_slang -D FORMAL -G ASK=1 rft_pkg.sv rft_order_check_pkg.sv rft_syst_walk.sv rft_syst_merge.sv rft_syst_walk_check.sv rft_syst_cons_check.sv rft_syst_walk_formal.sv
ratio_bid: read_slang -D FORMAL -G ASK=0 -G INPUTS=3 -G PRICE_W=16 -G NEGATE=0 rft_pkg.sv rft_order_check_pkg.sv rft_syst_walk.sv rft_syst_merge.sv rft_syst_walk_check.sv rft_syst_cons_check.sv rft_syst_walk_formal.sv
ratio_ask: read_slang -D FORMAL -G ASK=1 -G INPUTS=3 -G PRICE_W=16 -G NEGATE=0 rft_pkg.sv rft_order_check_pkg.sv rft_syst_walk.sv rft_syst_merge.sv rft_syst_walk_check.sv rft_syst_cons_check.sv rft_syst_walk_formal.sv
prep -top rft_syst_walk_formal

[files]
../../rtl/rft_pkg.sv
../common/rft_order_check_pkg.sv
../../rtl/syst/rft_syst_walk.sv
../../rtl/syst/rft_syst_merge.sv
rft_syst_walk_check.sv
rft_syst_cons_check.sv
rft_syst_walk_formal.sv
