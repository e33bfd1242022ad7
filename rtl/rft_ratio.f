+define+RFT_RATIO_BUILD
rtl/rft_pkg.sv
rtl/book/rft_book_pkg.sv
rtl/common/rft_fifo.sv
rtl/common/rft_inst_table.sv
rtl/common/rft_ram_1r1w.sv
rtl/common/rft_secded_dec.sv
rtl/common/rft_secded_enc.sv
rtl/rx/rft_rx.sv
rtl/rx/rft_rx_checksum.sv
rtl/rx/rft_rx_header.sv
rtl/rx/rft_rx_message.sv
rtl/arb/rft_arb.sv
rtl/arb/rft_arb_channels.sv
rtl/arb/rft_arb_queue.sv
rtl/book/rft_book_kept.sv
rtl/book/rft_book_update.sv
rtl/book/rft_book.sv
rtl/book/rft_book_copy.sv
rtl/book/rft_book_journal.sv
rtl/book/rft_book_journal_scan.sv
rtl/book/rft_book_journal_tags.sv
rtl/book/rft_book_journal_walk.sv
rtl/book/rft_book_journal_bad.sv
rtl/book/rft_book_journal_retire.sv
rtl/book/rft_book_errors.sv
rtl/book/rft_book_mirror.sv
rtl/book/rft_book_ops.sv
rtl/book/rft_book_row_dec.sv
rtl/book/rft_book_row_enc.sv
rtl/book/rft_book_tob.sv
rtl/recov/rft_recov.sv
rtl/recov/rft_recov_frame_fifo.sv
rtl/recov/rft_recov_pool.sv
rtl/recov/rft_recov_snap.sv
rtl/recov/rft_recov_window.sv
rtl/syst/rft_syst.sv
rtl/syst/rft_syst_fetch.sv
rtl/syst/rft_syst_merge.sv
rtl/syst/rft_syst_norm.sv
rtl/syst/rft_syst_sched.sv
rtl/syst/rft_syst_walk.sv
rtl/dec/rft_dec_thresholds.sv
rtl/dec/rft_dec.sv
rtl/dec/rft_dec_queue.sv
rtl/dec/rft_dec_result.sv
rtl/csr/rft_csr.sv
rtl/rft_frame_kill.sv
rtl/rft_top.sv
