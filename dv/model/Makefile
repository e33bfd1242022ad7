# Reference model self-check
ROOT  := $(abspath ../..)
BUILD := $(ROOT)/build/model
JOBS  ?= 2
SRCS  := $(ROOT)/rtl/rft_pkg.sv $(ROOT)/dv/model/rft_model_pkg.sv $(ROOT)/dv/model/test_model.sv

.PHONY: run clean

run: $(BUILD)/Vtest_model
	$(BUILD)/Vtest_model

$(BUILD)/Vtest_model: $(SRCS)
	verilator --binary --assert -fno-dfg -Wno-fatal -Wno-lint -Wno-style -j $(JOBS) --build-jobs $(JOBS) \
	  --top-module test_model --Mdir $(BUILD) $(SRCS)

clean:
	rm -rf $(BUILD)
