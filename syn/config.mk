# OpenROAD-flow-scripts configuration of one rft unit on ASAP7 (RFT_UNIT, RFT_BUILD, RFT_CFG)
RFT_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
RFT_UNIT ?= rft_rx
RFT_BUILD ?= calendar

# Reduced configurations
# A unit past about 40,000 cells is laid out at a smaller configuration, because a larger
# one does not fit the memory of the layout machine. Only counts and depths shrink. Prices,
# quantities and sequences keep their widths, so every kind of path stays in the unit. Tags keep
# theirs too except in rft_book, whose journal has a counter and a verdict per line and tag value,
# so there the tag count is what shrinks (see below).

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

# rft_book at the reduced build's instrument count with two levels, a 32-entry journal and 3-bit
# frame tags. The journal counts its entries per line and tag, and at 8-bit tags these 512 counters
# alone came to 44,514 of the unit's 95,669 cells at the reduced build's counts (yosys before
# mapping). At 4-bit tags, two levels and a 64-entry journal the flow's synthesis still gave 42,182
# cells, most of them in the chains of the replay scan (per journal entry and instrument), the
# mirror decoders and the tag counters. Every kind of path stays: the top-of-book RAM and its write
# enable, the SECDED encoders and decoders of every copy, the journal RAMs, walk and replay scan,
# the tag counters, verdicts, reuse check and the wrap from 7 to 1, the update pipeline with its
# forwarding and the holding registers of snapshot writes and replays. Two levels keep the add that
# shifts a level out, the delete that refills the last level and both neighbour compares of the
# integrity check, as in rft_syst. RFT_FLOP_BITS puts every array over 256 bits on macros, which
# moves the kept sequences (16 x 32 bits) off flops. The flow's synthesis gives 33,967 cells and 44
# macros, and 35,844 cells in the ratio build.
#
# Every unit takes the tag width and the journal depth from CFG. The whole block at this
# configuration, built by hand with RFT_TB_CFG and not by make test, passed the top-level tests
# startup, bad_frame, gap_expiry, random (seeds 1 and 2), bad_end_pair, rollback_tready,
# tag_reuse, snapshot_cases and stress in both builds. In the
# calendar build book_ops (written for three levels or more), replay256 (256 buffered messages
# against a 128-entry pool) and journal_full fail there, and fail the same way on the RTL without
# the holding registers and the two room flags. journal_full fails in the ratio build too. It
# fails with a 32-entry journal at 4-bit tags as well and passes with a 64-entry one at 3-bit tags,
# so it is the journal depth, not the tag width, that the test does not take.
RFT_CFG_rft_book = '{instruments:16,levels:2,spreads:8,channels:4,legs:2,ratio_build:1'b0,book_copies:4,journal_depth:32,pool_depth:128,window_depth:32,staging_depth:16,line_queue_depth:64,decision_queue_depth:16,tag_width:3,seq_width:32}
RFT_FLOP_BITS_rft_book = 256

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

# rft_book at the calendar unit's counts, where the ratio build adds the fifth copy, the mirror of
# the third leg.
RFT_CFG_ratio_rft_book = '{instruments:16,levels:2,spreads:8,channels:4,legs:3,ratio_build:1'b1,book_copies:5,journal_depth:32,pool_depth:128,window_depth:32,staging_depth:16,line_queue_depth:64,decision_queue_depth:16,tag_width:3,seq_width:32}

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
# rft_arb's queue macros are written in whole words, with the write mask tied high. So are
# rft_recov's staging, window and pool link macros, whose write enables come from its ports through
# the insert and push decisions. With the mask on the enable, the mask pins were its worst setup
# endpoints after clock tree synthesis (-1,387 ps before repair, d95a423).
RFT_WHOLE_WORDS_rft_arb = 1
RFT_WHOLE_WORDS_rft_recov = 1
RFT_DEFINES = $(patsubst +define+%,-D %,$(filter +define+%,$(RFT_SOURCES))) \
  $(if $(strip $(RFT_FLOP_BITS)),-D RFT_FLOP_BITS_MAX=$(RFT_FLOP_BITS)) \
  $(if $(strip $(RFT_WHOLE_WORDS_$(RFT_UNIT))),-D RFT_MACRO_WHOLE_WORDS)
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
# rft_recov's macros keep 4 um around them. At 2 um the macro placer left a channel 0.2 um wide
# between two of its macros (c9b269e), which the power grid could not fill (PDN-0179).
RFT_MACRO_HALO_rft_recov = 4 4
export MACRO_PLACE_HALO = $(or $(RFT_MACRO_HALO_$(RFT_UNIT)),2 2)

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
RFT_HOLD_BUFFERS_rft_recov = 100
RFT_HOLD_BUFFERS_rft_book = 100
RFT_HOLD_BUFFERS ?= $(RFT_HOLD_BUFFERS_$(RFT_UNIT))

# rft_dec writes the array tail from its input ports straight into the ladder RAM macros, about
# 2,300 data bits in the calendar build and 1,250 in the ratio build, and each bit needs the
# whole hold delay in a chain of its own, some 300 ps. Its hold repair therefore uses the
# library's hold buffers, which give about 2.5 times the delay of a BUFx2 for their area
# (HB4xp67, about 37 ps in the BC corner), and its allowance is the size of the unit. The
# platform keeps every xp67 cell out to ease congestion, so the hold cells are let in for the
# timing repair only and every other step keeps the platform's list. No check or margin changes.
RFT_HOLD_CELLS_rft_dec = HB*xp67_ASAP7_75t_*

# rft_arb registers its frame ends, the gap timeout and the redo and drain entries from its
# ports and writes every line message into the queue macros, so 3,758 endpoints failed hold
# after clock tree synthesis, at worst -381 ps at WC (flops behind 310-330 ps of clock tree) and
# -303 ps at BC (macro write data). Its repair gets the hold cells and an allowance of the unit's
# size like rft_dec. Its register loads get branches of their own with most of the hold delay
# (syn/rft_hold_buffers.tcl), because many of those inputs also start its longest setup paths and
# because the repair adds one cell per visit. HB4xp67 gives about 70 ps at WC and 35 ps at BC.
RFT_HOLD_BUFFERS_rft_arb = 100
RFT_HOLD_CELLS_rft_arb = HB*xp67_ASAP7_75t_*
RFT_REGISTER_CHAIN_rft_arb = BUFx2_ASAP7_75t_R HB4xp67_ASAP7_75t_R 70 35

# rft_recov writes pool pushes and staged messages from its ports straight into macros and
# registers its other inputs, and after clock tree synthesis 4,892 endpoints failed hold (-454 ps
# at the pool data macro). Its hold repair stalled at -436 ps on a staging macro's write data,
# whose input also starts the staging push. It gets the same hold cells, register branches and
# allowance as rft_arb.
RFT_HOLD_CELLS_rft_recov = HB*xp67_ASAP7_75t_*
RFT_REGISTER_CHAIN_rft_recov = BUFx2_ASAP7_75t_R HB4xp67_ASAP7_75t_R 70 35

# rft_book registers about 1,300 input bits straight into flops (the classified message, the
# snapshot rows, the replay and the frame events), and with the clock tree of its 189 um die
# each needs about 450 ps of hold delay at WC. Its clock tree step with BUFx2 alone stopped at
# -451 ps (RSZ-0066) after inserting 29 hold buffers, so it takes the same hold cells and an
# allowance of its own size as rft_dec.
RFT_HOLD_CELLS_rft_book = HB*xp67_ASAP7_75t_*

# rft_syst takes the hold cells for the same reason. Its mirror rows go straight into flops, and
# its ports carry about 1,200 input bits in the calendar build and 1,470 in the ratio build.
RFT_HOLD_CELLS_rft_syst = HB*xp67_ASAP7_75t_*
ifneq ($(strip $(RFT_HOLD_BUFFERS)),)
export RFT_HOLD_BUFFER_PERCENT = $(RFT_HOLD_BUFFERS)
export RFT_HOLD_CELLS = $(RFT_HOLD_CELLS_$(RFT_UNIT))
export RFT_REGISTER_CHAIN = $(RFT_REGISTER_CHAIN_$(RFT_UNIT))
export PRE_CTS_TCL = $(RFT_ROOT)/syn/rft_hold_buffers.tcl
export PRE_GLOBAL_ROUTE_TCL = $(RFT_ROOT)/syn/rft_hold_buffers.tcl
endif

# Setup repair margin
# No repair runs after detailed routing, and rft_arb's repair after global routing had ended at
# -33.1 ps (b223e19), so its setup repair aims 30 ps above zero. A positive margin only asks more
# of the repair, the checks stay at zero.
RFT_SETUP_MARGIN_rft_arb = 30
RFT_SETUP_MARGIN ?= $(RFT_SETUP_MARGIN_$(RFT_UNIT))
ifneq ($(strip $(RFT_SETUP_MARGIN)),)
export SETUP_SLACK_MARGIN = $(RFT_SETUP_MARGIN)
endif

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
