[tasks]
calendar_bid
calendar_ask
ratio_bid
ratio_ask

[options]
mode prove
depth 14
calendar_bid: timeout 1200
calendar_ask: timeout 1200
ratio_bid: timeout 600
ratio_ask: timeout 600

[engines]
calendar_bid: smtbmc bitwuzla
calendar_ask: smtbmc bitwuzla
ratio_bid: smtbmc bitwuzla
ratio_ask: smtbmc bitwuzla

[script]
calendar_bid: read_slang -D FORMAL -G ASK=0 rft_pkg.sv rft_order_check_pkg.sv rft_syst_walk.sv rft_syst_merge.sv rft_syst_walk_check.sv rft_syst_cons_check.sv rft_syst_walk_formal.sv
calendar_ask: read_slang -D FORMAL -G ASK=1 rft_pkg.sv rft_order_check_pkg.sv rft_syst_walk.sv rft_syst_merge.sv rft_syst_walk_check.sv rft_syst_cons_check.sv rft_syst_walk_formal.sv
ratio_bid: read_slang -D FORMAL -G ASK=0 -G INPUTS=3 -G PRICE_W=36 -G NEGATE=0 rft_pkg.sv rft_order_check_pkg.sv rft_syst_walk.sv rft_syst_merge.sv rft_syst_walk_check.sv rft_syst_cons_check.sv rft_syst_walk_formal.sv
ratio_ask: read_slang -D FORMAL -G ASK=1 -G INPUTS=3 -G PRICE_W=36 -G NEGATE=0 rft_pkg.sv rft_order_check_pkg.sv rft_syst_walk.sv rft_syst_merge.sv rft_syst_walk_check.sv rft_syst_cons_check.sv rft_syst_walk_formal.sv
prep -top rft_syst_walk_formal

[files]
../../rtl/rft_pkg.sv
../common/rft_order_check_pkg.sv
../../rtl/syst/rft_syst_walk.sv
../../rtl/syst/rft_syst_merge.sv
rft_syst_walk_check.sv
rft_syst_cons_check.sv
rft_syst_walk_formal.sv
