# Register header check: sw/rft_regs.h against the register map of the RTL
ROOT      ?= $(abspath ../../..)
BUILD     ?= $(ROOT)/build/unit_regs
VERILATOR ?= verilator
JOBS      ?= 2
CC        ?= cc

RTL := $(ROOT)/rtl/rft_pkg.sv $(ROOT)/rtl/csr/rft_csr.sv
HEADER := $(ROOT)/sw/rft_regs.h

VFLAGS := --binary --timing --assert -fno-dfg -j $(JOBS) --build-jobs $(JOBS) -Wno-fatal -Wno-lint -Wno-style \
          --x-assign unique --x-initial unique \
          --output-groups 0 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0 -f $(abspath $(ROOT))/scripts/tb_cold.mk" \
          --top-module tb_regs

.PHONY: run build clean

build: $(BUILD)/calendar/Vtb_regs $(BUILD)/ratio/Vtb_regs $(BUILD)/header_map

run: build
	@$(ROOT)/dv/unit/regs/compare.sh $(BUILD) $(HEADER) $(ROOT)/rtl/rft_pkg.sv

$(BUILD)/calendar/Vtb_regs: $(RTL) tb_regs.sv
	mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS) --Mdir $(@D) -o Vtb_regs $(RTL) tb_regs.sv > $(@D)/build.log 2>&1 \
	  || { tail -n 20 $(@D)/build.log; exit 1; }

$(BUILD)/ratio/Vtb_regs: $(RTL) tb_regs.sv
	mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS) -DRFT_RATIO --Mdir $(@D) -o Vtb_regs $(RTL) tb_regs.sv > $(@D)/build.log 2>&1 \
	  || { tail -n 20 $(@D)/build.log; exit 1; }

$(BUILD)/header_map: header_map.c $(HEADER)
	mkdir -p $(@D)
	$(CC) -std=c99 -Wall -Wextra -Werror -I$(ROOT)/sw -o $@ header_map.c

clean:
	rm -rf $(BUILD)
