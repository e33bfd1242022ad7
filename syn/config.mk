# OpenROAD-flow-scripts configuration of one rft unit on ASAP7 (RFT_UNIT, optional RFT_CFG)
RFT_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
RFT_UNIT ?= rft_rx

# Reduced configuration of the array: four levels instead of ten. The cells, the merge and the
# walks keep their per-level logic, only their number and the ladder width shrink.
RFT_CFG_rft_syst = '{instruments:256,levels:4,spreads:64,channels:4,legs:2,ratio_build:1'b0,book_copies:4,journal_depth:256,pool_depth:1024,window_depth:128,staging_depth:64,line_queue_depth:256,decision_queue_depth:16,tag_width:8,seq_width:32}
RFT_CFG ?= $(RFT_CFG_$(RFT_UNIT))

export PLATFORM = asap7
export DESIGN_NAME = $(RFT_UNIT)
export DESIGN_NICKNAME = $(RFT_UNIT)

# Sources: the calendar build without the top, RAMs through the macro wrapper
export VERILOG_FILES = $(filter-out %/rft_top.sv %/rtl/common/rft_ram_1r1w.sv, \
  $(addprefix $(RFT_ROOT)/,$(shell cat $(RFT_ROOT)/rtl/rft_calendar.f))) \
  $(RFT_ROOT)/syn/rft_ram_1r1w_macro.sv
export SDC_FILE = $(RFT_ROOT)/syn/rft.sdc
ifneq ($(strip $(RFT_CFG)),)
export VERILOG_TOP_PARAMS = CFG $(RFT_CFG)
endif

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# Corners: setup at WC, hold checked at both
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Register-file macros behind the RAM wrapper
RFT_MACROS = fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(RFT_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(RFT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Floorplan and placement
ifeq ($(strip $(DIE_AREA)),)
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
endif
export PLACE_DENSITY ?= 0.60

# Pins on two layers each way, 1 track apart
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Placement without the timing-driven and routability-driven passes of global placement,
# because those passes take longer than an hour on units with the register block at their
# ports. Fanout and timing repair still run after global placement.
export GPL_TIMING_DRIVEN = 0
export GPL_ROUTABILITY_DRIVEN = 0

# The flow's per-stage metric reports are skipped because the summary of each run is written
# separately and the reports take minutes on these port counts
export SKIP_REPORT_METRICS = 1
