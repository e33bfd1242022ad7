# rft_book unit testbench
ROOT    := $(abspath ../../..)
BUILD   ?= $(ROOT)/build/unit_book
JOBS    ?= 2
VERILATOR ?= verilator
RTL_ROOT ?= $(ROOT)/rtl
CXX_OPT ?=

RTL := $(RTL_ROOT)/rft_pkg.sv \
       $(RTL_ROOT)/book/rft_book_pkg.sv \
       $(RTL_ROOT)/common/rft_ram_1r1w.sv \
       $(RTL_ROOT)/common/rft_fifo.sv \
       $(RTL_ROOT)/common/rft_inst_table.sv \
       $(RTL_ROOT)/common/rft_secded_enc.sv \
       $(RTL_ROOT)/common/rft_secded_dec.sv \
       $(RTL_ROOT)/book/rft_book_ops.sv \
       $(RTL_ROOT)/book/rft_book_row_enc.sv \
       $(RTL_ROOT)/book/rft_book_row_dec.sv \
       $(RTL_ROOT)/book/rft_book_copy.sv \
       $(RTL_ROOT)/book/rft_book_journal.sv \
       $(RTL_ROOT)/book/rft_book_journal_scan.sv \
       $(RTL_ROOT)/book/rft_book_journal_tags.sv \
       $(RTL_ROOT)/book/rft_book_journal_walk.sv \
       $(RTL_ROOT)/book/rft_book_journal_bad.sv \
       $(RTL_ROOT)/book/rft_book_journal_retire.sv \
       $(RTL_ROOT)/book/rft_book_mirror.sv \
       $(RTL_ROOT)/book/rft_book_errors.sv \
       $(RTL_ROOT)/book/rft_book_tob.sv \
       $(RTL_ROOT)/book/rft_book_kept.sv \
       $(RTL_ROOT)/book/rft_book_update.sv \
       $(RTL_ROOT)/book/rft_book.sv

.PHONY: run build clean

run: build
	$(BUILD)/Vtb_book +verilator+coverage+file+$(BUILD)/coverage.dat

build: $(BUILD)/Vtb_book

$(BUILD)/Vtb_book: $(RTL) tb_book.sv
	mkdir -p $(BUILD)
	$(VERILATOR) --binary --timing --assert -O2 -fno-dfg -Wno-fatal -Wno-lint -Wno-style \
	  -j $(JOBS) --build-jobs $(JOBS) --output-groups 0 -MAKEFLAGS "$(CXX_OPT) -f $(abspath $(ROOT))/scripts/tb_cold.mk" \
	  -Mdir $(BUILD) --top-module tb_book \
	  $(RTL) tb_book.sv

clean:
	rm -rf $(BUILD)
