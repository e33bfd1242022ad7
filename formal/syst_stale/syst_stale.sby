[tasks]
calendar
ratio

[options]
mode prove
# The base case must reach the tail of a job that issues after a table write, at step 17
# in the ratio build
depth 20
timeout 300

[engines]
smtbmc yices

[script]
calendar: read_slang -D FORMAL -G RATIO=0 rft_pkg.sv rft_inst_table.sv rft_syst_sched.sv rft_syst_fetch.sv rft_syst_walk.sv rft_syst_merge.sv rft_syst_norm.sv rft_syst.sv rft_syst_stale_check.sv rft_syst_stale_formal.sv
ratio: read_slang -D FORMAL -G RATIO=1 rft_pkg.sv rft_inst_table.sv rft_syst_sched.sv rft_syst_fetch.sv rft_syst_walk.sv rft_syst_merge.sv rft_syst_norm.sv rft_syst.sv rft_syst_stale_check.sv rft_syst_stale_formal.sv
prep -top rft_syst_stale_formal

[files]
../../rtl/rft_pkg.sv
../../rtl/common/rft_inst_table.sv
../../rtl/syst/rft_syst_sched.sv
../../rtl/syst/rft_syst_fetch.sv
../../rtl/syst/rft_syst_walk.sv
../../rtl/syst/rft_syst_merge.sv
../../rtl/syst/rft_syst_norm.sv
../../rtl/syst/rft_syst.sv
rft_syst_stale_check.sv
rft_syst_stale_formal.sv
