# OpenROAD-flow-scripts configuration of one rft unit on ASAP7 (RFT_UNIT, RFT_BUILD, RFT_CFG)
RFT_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
RFT_UNIT ?= rft_rx
RFT_BUILD ?= calendar

# Reduced configurations
# A unit past about 40,000 cells is laid out at a smaller configuration, because a larger
# one does not fit the memory of the layout machine. Only counts and depths shrink. Prices,
# quantities, sequences and tags keep their widths, so every kind of path stays in the unit.

# Two channels instead of four. The sequence state and the gap timer are one copy per channel
# and the channel index keeps its two bits, so only the channel mux loses a level. The flow's
# synthesis gives 32,595 cells. The earlier RTL gave 41,408 at full size.
RFT_CFG_rft_arb = '{instruments:256,levels:10,spreads:64,channels:2,legs:2,ratio_build:1'b0,book_copies:4,journal_depth:256,pool_depth:1024,window_depth:128,staging_depth:64,line_queue_depth:256,decision_queue_depth:16,tag_width:8,seq_width:32}

# rft_syst at the counts of the reduced build with two levels instead of four. The ladder state
# passed from cell to cell grows with the square of the levels, and at four levels the unit still
# gives 71,637 cells, 27,903 of them flops. Two levels keep the head cell, a cell behind it, the
# merge and every walk. The flow's synthesis gives 28,443 cells and no macros, against 338,416
# cells at full size.
RFT_CFG_rft_syst = '{instruments:16,levels:2,spreads:8,channels:4,legs:2,ratio_build:1'b0,book_copies:4,journal_depth:64,pool_depth:128,window_depth:32,staging_depth:16,line_queue_depth:64,decision_queue_depth:16,tag_width:8,seq_width:32}

# rft_recov at the counts of the reduced build: 16 instruments, 4 levels, a 64-entry journal, a
# 128-entry pool, 32-entry windows and 16 staging entries. At these depths the staging, queue and
# link RAMs fall under 4,096 bits, where at full size they are on macros, and as flops with their
# read muxes they came to about 40,000 cells (70,740 in all at 32 instruments and 10 levels).
# RFT_FLOP_BITS puts every array over 512 bits back on macros. The flow's synthesis gives 25,891
# cells and 19 macros, against 84,784 cells at full size.
RFT_CFG_rft_recov = '{instruments:16,levels:4,spreads:8,channels:4,legs:2,ratio_build:1'b0,book_copies:4,journal_depth:64,pool_depth:128,window_depth:32,staging_depth:16,line_queue_depth:64,decision_queue_depth:16,tag_width:8,seq_width:32}
RFT_FLOP_BITS_rft_recov = 512

# rft_dec at the counts of the reduced build with 4 spreads and an 8-entry decision queue. Its
# ladder RAMs fall under 4,096 bits at these depths and turned into flops (140,436 cells at 64
# instruments, 4 levels and 8 spreads), so every array over 512 bits goes on macros here. The
# reduced counts then still give 34,585 cells, most of them in the decision queue, the threshold
# table and the row state of each spread. The flow's synthesis gives 24,106 cells and 53 macros,
# against 122,757 cells at full size.
RFT_CFG_rft_dec = '{instruments:16,levels:4,spreads:4,channels:4,legs:2,ratio_build:1'b0,book_copies:4,journal_depth:64,pool_depth:128,window_depth:32,staging_depth:16,line_queue_depth:64,decision_queue_depth:8,tag_width:8,seq_width:32}
RFT_FLOP_BITS_rft_dec = 512

# rft_book at the counts of the reduced build is still more than twice the limit, and less than
# half of its full-size count, so the unit stops after synthesis. The largest part is the journal's entry count per line and tag, 512 counters whose
# number the 8-bit frame tags fix, and most of the rest are the SECDED decoders of the master and
# the mirror copies, one per level and side.
RFT_CFG_rft_book = '{instruments:16,levels:4,spreads:8,channels:4,legs:2,ratio_build:1'b0,book_copies:4,journal_depth:64,pool_depth:128,window_depth:32,staging_depth:16,line_queue_depth:64,decision_queue_depth:16,tag_width:8,seq_width:32}
RFT_FLOP_BITS_rft_book = 512

# Ratio build (RFT_BUILD=ratio)
# A unit takes the calendar configuration unless its CFG is set, so every unit of the ratio build
# gets one here, its reduced configuration where it has one and RFT_CFG_RATIO otherwise. rft_rx,
# rft_arb and rft_recov use no field in which the two builds differ, so only rft_syst, rft_dec,
# rft_book and rft_csr are laid out again.

# rft_syst with 8 instruments, 2 levels, 2 spreads, 2 channels and a 32-entry journal. The six
# normalisers, the three-leg walks and the merges come to about 34,000 cells at two levels
# whatever the counts. At the calendar unit's counts the unit gave 44,598 cells, 40,910 with 2
# spreads and 40,119 with 2 spreads and 2 channels, so only the spread table, the scheduler and
# the instrument copy shrink. With two spreads and two channels the scheduler still has its
# round-robin pick and an event mask per channel. The journal depth sets only the scheduler's
# record of each channel's event state, one bit per journal entry. With 64 entries the flow's
# synthesis gives 40,031 cells, and with 32 it gives 39,377 cells and no macros, against 312,914
# cells at full size.
RFT_CFG_ratio_rft_syst = '{instruments:8,levels:2,spreads:2,channels:2,legs:3,ratio_build:1'b1,book_copies:5,journal_depth:32,pool_depth:128,window_depth:32,staging_depth:16,line_queue_depth:64,decision_queue_depth:16,tag_width:8,seq_width:32}

# rft_dec at the counts of the calendar unit. The flow's synthesis gives 22,229 cells and 29
# macros, against 99,616 cells at full size.
RFT_CFG_ratio_rft_dec = '{instruments:16,levels:4,spreads:4,channels:4,legs:3,ratio_build:1'b1,book_copies:5,journal_depth:64,pool_depth:128,window_depth:32,staging_depth:16,line_queue_depth:64,decision_queue_depth:8,tag_width:8,seq_width:32}

# rft_book at the counts of the reduced build, where the ratio build adds the fifth copy, the
# mirror of the third leg. It stops after synthesis as the calendar one does.
RFT_CFG_ratio_rft_book = '{instruments:16,levels:4,spreads:8,channels:4,legs:3,ratio_build:1'b1,book_copies:5,journal_depth:64,pool_depth:128,window_depth:32,staging_depth:16,line_queue_depth:64,decision_queue_depth:16,tag_width:8,seq_width:32}

# The per-unit value can be overridden from the environment, for example to size a run
ifeq ($(RFT_BUILD),ratio)
RFT_CFG ?= $(or $(RFT_CFG_ratio_$(RFT_UNIT)),rft_pkg::RFT_CFG_RATIO)
else
RFT_CFG ?= $(RFT_CFG_$(RFT_UNIT))
endif
RFT_FLOP_BITS ?= $(RFT_FLOP_BITS_$(RFT_UNIT))

export PLATFORM = asap7
export DESIGN_NAME = $(RFT_UNIT)
export DESIGN_NICKNAME = $(RFT_UNIT)

# Sources: the build's file list, RAMs through the macro wrapper, the top only when it is the unit
RFT_SOURCES := $(shell cat $(RFT_ROOT)/rtl/rft_$(RFT_BUILD).f)
RFT_SKIPPED = %/rtl/common/rft_ram_1r1w.sv
ifneq ($(RFT_UNIT),rft_top)
RFT_SKIPPED += %/rft_top.sv
endif
export VERILOG_FILES = $(filter-out $(RFT_SKIPPED), \
  $(addprefix $(RFT_ROOT)/,$(filter-out +%,$(RFT_SOURCES)))) \
  $(RFT_ROOT)/syn/rft_ram_1r1w_macro.sv
export SDC_FILE = $(RFT_ROOT)/syn/rft.sdc
ifneq ($(strip $(RFT_CFG)),)
export VERILOG_TOP_PARAMS = CFG $(RFT_CFG)
endif
RFT_DEFINES = $(patsubst +define+%,-D %,$(filter +define+%,$(RFT_SOURCES))) \
  $(if $(strip $(RFT_FLOP_BITS)),-D RFT_FLOP_BITS_MAX=$(RFT_FLOP_BITS))
ifneq ($(strip $(RFT_DEFINES)),)
export VERILOG_DEFINES = $(strip $(RFT_DEFINES))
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

# Macros stay 12 um inside the core. The macro placer had put ten of rft_arb's twelve macros
# against the bottom edge, and the input flops and hold buffers of the 411 pins there found no
# site in clock tree synthesis (DPL-0036 on 597 cells).
export RFT_MACRO_RING = 12
export PRE_MACRO_PLACE_TCL = $(RFT_ROOT)/syn/rft_macro_ring.tcl
export POST_MACRO_PLACE_TCL = $(RFT_ROOT)/syn/rft_macro_ring.tcl

# Floorplan and placement
ifeq ($(strip $(DIE_AREA)),)
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
endif

# rft_recov is placed at a density of 0.35 instead of 0.60. At 0.60 detailed placement in clock
# tree synthesis found no site for 156 of its hold buffers (DPL-0036) near its 2,082 pins, and at
# 0.35 the unit got through clock tree synthesis and global routing.
RFT_PLACE_DENSITY_rft_recov = 0.35
RFT_PLACE_DENSITY ?= $(RFT_PLACE_DENSITY_$(RFT_UNIT))
export PLACE_DENSITY ?= $(or $(strip $(RFT_PLACE_DENSITY)),0.60)

# Hold buffer allowance
# An input that goes straight to a flop needs about 300 ps of hold delay, because the port's
# minimum delay is taken against an ideal clock while the flops see the clock tree. rft_csr
# registers over a thousand input bits, and its hold repair in clock tree synthesis stopped at
# the default limit of 20 % of the instances in buffers (RSZ-0060, worst hold path still at
# -107 ps), so it and the other units that register over a thousand input bits get a larger
# allowance. rft_recov gets it as well, so that the buffer limit does not stop its hold repair
# (-321.5 ps at the last stop) once its buffers can be placed. The allowance bounds the repair
# only, every check stays as it was.
RFT_HOLD_BUFFERS_rft_csr = 50
RFT_HOLD_BUFFERS_rft_syst = 50
RFT_HOLD_BUFFERS_rft_dec = 100
RFT_HOLD_BUFFERS_rft_recov = 50
RFT_HOLD_BUFFERS ?= $(RFT_HOLD_BUFFERS_$(RFT_UNIT))

# rft_dec writes the array tail from its input ports straight into the ladder RAM macros, about
# 2,300 data bits in the calendar build and 1,250 in the ratio build, and each bit needs the
# whole hold delay in a chain of its own, some 300 ps. Its hold repair therefore uses the
# library's hold buffers, which give about 2.5 times the delay of a BUFx2 for their area
# (HB4xp67, about 37 ps in the BC corner), and its allowance is the size of the unit. The
# platform keeps every xp67 cell out to ease congestion, so the hold cells are let in for the
# timing repair only and every other step keeps the platform's list. No check or margin changes.
RFT_HOLD_CELLS_rft_dec = HB*xp67_ASAP7_75t_*
ifneq ($(strip $(RFT_HOLD_BUFFERS)),)
export RFT_HOLD_BUFFER_PERCENT = $(RFT_HOLD_BUFFERS)
export RFT_HOLD_CELLS = $(RFT_HOLD_CELLS_$(RFT_UNIT))
export PRE_CTS_TCL = $(RFT_ROOT)/syn/rft_hold_buffers.tcl
export PRE_GLOBAL_ROUTE_TCL = $(RFT_ROOT)/syn/rft_hold_buffers.tcl
endif

# rft_syst takes the hold cells for the same reason. Its mirror rows go straight into flops, and
# its ports carry about 1,200 input bits in the calendar build and 1,470 in the ratio build.
RFT_HOLD_CELLS_rft_syst = HB*xp67_ASAP7_75t_*

# Pins on two layers each way, 1 track apart, with the clock pin placed first on its own
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
export PRE_IO_PLACEMENT_TCL = $(RFT_ROOT)/syn/rft_pins.tcl

# Placement without the timing-driven and routability-driven passes of global placement,
# because those passes took longer than an hour when every unit had the whole register block
# at its ports. They have not been tried since the tables moved into their units. Fanout and
# timing repair still run after global placement.
export GPL_TIMING_DRIVEN = 0
export GPL_ROUTABILITY_DRIVEN = 0

# The flow's per-stage metric reports are skipped because the summary of each run is written
# separately and the reports take minutes on these port counts
export SKIP_REPORT_METRICS = 1
