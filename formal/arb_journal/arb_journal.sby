[tasks]
order
reach
tags

[options]
# A bounded run, because abc pdr did not decide the unbounded proof in 5 minutes
order: mode bmc
reach: mode cover
tags: mode bmc
order: depth 30
reach: depth 30
# The tags task is bounded to depth 21 and checks the speculative tags alone. A snapshot
# start lets the first frames apply at once, so the shortest trace in which a rollback's
# redo applies a shadow of the other line's open frame reaches the check at step 20, the
# last step of the run. Depth 22 took 311 s on one core of a loaded machine.
tags: depth 21
# The limit only stops a hung run. The order run took 415 s to 836 s on our
# eight-core machine, depending on its load, so 900 s was too close.
order: timeout 1800
reach: timeout 600
tags: timeout 600

[engines]
order: abc bmc3
reach: smtbmc yices
tags: abc bmc3

[script]
order: read_slang -D FORMAL rft_pkg.sv rft_book_pkg.sv rft_ram_1r1w.sv rft_fifo.sv rft_frame_kill.sv rft_arb_queue.sv rft_arb_channels.sv rft_arb.sv rft_book_journal.sv rft_book_journal_scan.sv rft_book_journal_tags.sv rft_book_journal_walk.sv rft_book_journal_bad.sv rft_book_journal_retire.sv rft_arb_chain_check.sv rft_spec_tag_check.sv rft_arb_journal_formal.sv
reach: read_slang -D FORMAL rft_pkg.sv rft_book_pkg.sv rft_ram_1r1w.sv rft_fifo.sv rft_frame_kill.sv rft_arb_queue.sv rft_arb_channels.sv rft_arb.sv rft_book_journal.sv rft_book_journal_scan.sv rft_book_journal_tags.sv rft_book_journal_walk.sv rft_book_journal_bad.sv rft_book_journal_retire.sv rft_arb_chain_check.sv rft_spec_tag_check.sv rft_arb_journal_formal.sv
tags: read_slang -D FORMAL -G SNAPSHOT=1 rft_pkg.sv rft_book_pkg.sv rft_ram_1r1w.sv rft_fifo.sv rft_frame_kill.sv rft_arb_queue.sv rft_arb_channels.sv rft_arb.sv rft_book_journal.sv rft_book_journal_scan.sv rft_book_journal_tags.sv rft_book_journal_walk.sv rft_book_journal_bad.sv rft_book_journal_retire.sv rft_arb_chain_check.sv rft_spec_tag_check.sv rft_arb_journal_formal.sv
prep -top rft_arb_journal_formal
order: chformal -remove c:u_spec_tag_check.*
reach: chformal -remove c:u_spec_tag_check.*
tags: chformal -remove c:u_check.*

[files]
../../rtl/rft_pkg.sv
../../rtl/book/rft_book_pkg.sv
../../rtl/common/rft_ram_1r1w.sv
../../rtl/common/rft_fifo.sv
../../rtl/rft_frame_kill.sv
../../rtl/arb/rft_arb_queue.sv
../../rtl/arb/rft_arb_channels.sv
../../rtl/arb/rft_arb.sv
../../rtl/book/rft_book_journal.sv
../../rtl/book/rft_book_journal_scan.sv
../../rtl/book/rft_book_journal_tags.sv
../../rtl/book/rft_book_journal_walk.sv
../../rtl/book/rft_book_journal_bad.sv
../../rtl/book/rft_book_journal_retire.sv
../arb_order/rft_arb_chain_check.sv
rft_spec_tag_check.sv
rft_arb_journal_formal.sv
