# Unit testbench of rft_syst, run once per build
ROOT      ?= $(abspath ../../..)
BUILD     ?= $(ROOT)/build/unit_syst
VERILATOR ?= verilator
JOBS      ?= 2

RTL := $(ROOT)/rtl/rft_pkg.sv $(ROOT)/rtl/common/rft_inst_table.sv \
       $(addprefix $(ROOT)/rtl/syst/,rft_syst_sched.sv rft_syst_fetch.sv rft_syst_walk.sv \
         rft_syst_merge.sv rft_syst_norm.sv rft_syst.sv)

VFLAGS := --binary --timing --assert -fno-dfg -j $(JOBS) --build-jobs $(JOBS) -Wno-fatal -Wno-lint -Wno-style -Wno-WIDTHCONCAT \
          --x-assign unique --x-initial unique \
          --output-groups 0 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
          --top-module tb_syst

.PHONY: run clean

# Each build prints one line per test; an assertion stops its simulation and fails the running test.
# Flops start from random values, since nothing may rely on an initial value.
run: $(BUILD)/calendar/Vtb_syst $(BUILD)/ratio/Vtb_syst
	@passed=0; failed=0; \
	for build in calendar ratio; do \
	  log=$(BUILD)/$$build/run.log; \
	  $(BUILD)/$$build/Vtb_syst +verilator+rand+reset+2 +verilator+seed+7 \
	    +verilator+coverage+file+$(BUILD)/$$build/coverage.dat > $$log 2>&1; \
	  grep -E '^(PASS|FAIL|  )' $$log; \
	  if ! grep -Eq '^[0-9]+ passed, [0-9]+ failed' $$log; then \
	    grep -E '%Error|%Fatal' $$log | head -n 3; \
	    echo "FAIL $$(sed -n 's/^RUN //p' $$log | tail -n 1): stopped by an assertion or error"; \
	    failed=$$((failed + 1)); \
	  fi; \
	  passed=$$((passed + $$(grep -c '^PASS' $$log))); \
	  failed=$$((failed + $$(grep -c '^FAIL' $$log))); \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

$(BUILD)/calendar/Vtb_syst: $(RTL) tb_syst.sv Makefile
	mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS) --Mdir $(@D) -o Vtb_syst $(RTL) tb_syst.sv

$(BUILD)/ratio/Vtb_syst: $(RTL) tb_syst.sv Makefile
	mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS) -DRFT_RATIO --Mdir $(@D) -o Vtb_syst $(RTL) tb_syst.sv

clean:
	rm -rf $(BUILD)
