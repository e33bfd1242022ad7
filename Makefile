# rft build, lint and test entry points
BUILD      ?= $(CURDIR)/build
JOBS       ?= $(shell nproc)
BUILDS     := calendar ratio
VERILATOR  ?= verilator
SLANG      ?= slang
YOSYS      ?= yosys

# Verilator's generated Makefiles compile through ccache where it is installed. The mutant
# builds share most of their objects, and the cache stays under the build folder.
OBJCACHE          ?= $(if $(shell command -v ccache),ccache)
CCACHE_DIR        ?= $(BUILD)/ccache
CCACHE_SLOPPINESS ?= pch_defines,time_macros,include_file_mtime,include_file_ctime

export BUILD JOBS OBJCACHE CCACHE_DIR CCACHE_SLOPPINESS

.PHONY: all lint test elab coverage model synth pnr pnr-place mutants netlist clean $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS))

all: lint test elab

# Lint: Verilator -Wall and slang on every shipped build
# Verilator's DFG optimiser spent about 90 of its 92 s on this design breaking combinational
# cycles, so it is off in every Verilator run. Without it Verilator also reports the block-level
# loops that DFG would hide.
lint: $(addprefix lint-,$(BUILDS))

$(addprefix lint-,$(BUILDS)): lint-%:
	$(VERILATOR) --lint-only -Wall -fno-dfg --assert rtl/lint/verilator.vlt -f rtl/rft_$*.f --top-module rft_top
	$(SLANG) -q --top rft_top -f rtl/rft_$*.f

# Elaboration: Yosys reads the whole design and checks for latches, loops and drivers
elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%:
	mkdir -p $(BUILD)/elab
	RFT_FILELIST=rtl/rft_$*.f TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/$*.log -c syn/elab.tcl

# Unit and top-level tests, with the coverage counters that make coverage reads
test:
	COVERAGE=1 scripts/run_tests.sh

# Coverage of the last make test, which runs again first if the sources have changed since
coverage:
	scripts/coverage.sh

model:
	$(MAKE) -C model model

# Mutation check: one-line faults from dv/tests/cases/mutants.tsv, each on its own copy
mutants:
	scripts/mutants_run.sh

synth:
	scripts/synth.sh

# Layout with OpenROAD-flow-scripts, unit by unit: placement with timing repair, or through routing.
# The ratio build's units that differ from the calendar build follow the calendar units.
PNR_UNITS       ?= rft_rx rft_arb rft_recov rft_dec rft_csr rft_book rft_syst
PNR_ROUTE_UNITS ?= rft_rx rft_arb rft_book rft_recov rft_syst rft_dec rft_csr
PNR_RATIO_UNITS ?= rft_syst rft_dec rft_book rft_csr

pnr-place:
	status=0; for unit in $(PNR_UNITS); do scripts/pnr.sh $$unit place || status=1; done; \
	for unit in $(PNR_RATIO_UNITS); do RFT_BUILD=ratio scripts/pnr.sh $$unit place || status=1; done; \
	exit $$status

pnr:
	status=0; for unit in $(PNR_ROUTE_UNITS); do scripts/pnr.sh $$unit finish || status=1; done; \
	for unit in $(PNR_RATIO_UNITS); do RFT_BUILD=ratio scripts/pnr.sh $$unit finish || status=1; done; \
	exit $$status

# Whole-block netlist at a reduced configuration: the flow's synthesis, then one top-level test in
# Verilator and the reset from unknown state in Icarus
netlist:
	dv/netlist/synth_top.sh
	status=0; dv/netlist/run_top.sh || status=1; dv/netlist/run_top_x.sh || status=1; exit $$status

# SymbiYosys proofs at small size, and the same properties bound into the unit testbenches
.PHONY: formal
formal:
	scripts/formal.sh

clean:
	rm -rf $(BUILD)
