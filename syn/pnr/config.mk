# Tadcaster-NPU layout on ASAP7, one block per run

export PLATFORM        = asap7
export DESIGN_NAME    ?= tad_top
export DESIGN_NICKNAME = $(DESIGN_NAME)

PNR_DIR := $(dir $(lastword $(MAKEFILE_LIST)))
export SDC_FILE = $(abspath $(PNR_DIR)/../tad.sdc)

# RAM macros
# Every macro that a RAM wrapper can map onto is listed, so one list serves
# both builds and each unit alone.
TAD_MACROS = fakeram7_2048x39 fakeram7_256x32 fakeregfile_128x64

export ADDITIONAL_LEFS = $(foreach m,$(TAD_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(TAD_MACROS),$(LIB_DIR)/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

# Corners
# The macros have one Liberty view each, which is read at both corners.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Register file pins
# Vias on or beside a fakeregfile pin break the M4 spacing to the macro's own
# power rails, so global and detailed routing see M3 and M5 blocked along
# each pin edge (regfile_access.tcl).
export PRE_GLOBAL_ROUTE_TCL = $(abspath $(PNR_DIR)/regfile_access.tcl)

# Floorplan and placement
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY    ?= 0.60
export MACRO_PLACE_HALO  = 2 2

# The synchronized reset reaches every register on one net until placement
# buffers it, and its recovery paths then miss by tens of nanoseconds. The
# floorplan step therefore only removes buffers instead of repairing timing,
# so the reset arcs stay timed from placement on.
export REMOVE_ABC_BUFFERS = 1

# Settings of one unit of one build, keyed by the run's folder
TAD_RUN := $(notdir $(WORK_HOME))

# The large tad_opf has 11,196 port bits, and at every second track the die's
# edge holds only 8,076 of them, so its pins take every track. tad_res has
# 1,047 port bits (1,049 large) round a die of 19 um, whose edge holds 728 at
# every second track, and takes every track for the same reason.
ifneq ($(filter $(TAD_RUN),pnr-large-tad_opf pnr-small-tad_res pnr-large-tad_res),)
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif

# On the large tad_acc and tad_opf the flow's hold repair reaches its cap of
# new buffers with ends still short, so hold_repair.tcl repairs hold again
# after the clock tree with a higher cap. The margin covers what detailed
# routing and extraction take from hold after the last repair. The small
# tad_acc reaches the cap as well, with outputs short at BC, and the large
# tad_spm leaves its grants and outputs short at BC after the one repair.
# Outputs held for 50 ps take the small tad_opf to the cap too, and the small
# tad_ppu, laid out after it, has the same settings. The large tad_ppu reached
# the cap after the clock tree as well, where the padding took setup slack
# that setup repair did not win back.
ifneq ($(filter $(TAD_RUN),pnr-large-tad_acc pnr-large-tad_opf pnr-small-tad_acc pnr-large-tad_spm \
	pnr-small-tad_opf pnr-small-tad_ppu pnr-large-tad_ppu),)
export POST_CTS_TCL       = $(abspath $(PNR_DIR)/hold_repair.tcl)
export HOLD_SLACK_MARGIN  = 25
endif

# The large tad_spm has inputs that reach an output with no register between,
# and in one mode for both corners these see the whole spread of the port
# clock between them. There every step that times the design from placement
# on gives each corner a mode of its own, so the port clock follows that
# corner's tree alone (corner_modes.tcl). With outputs held for 50 ps the
# small tad_spm missed hold at BC on its grants by up to 101.4 ps in one mode,
# because they were captured at the WC tree's time, so it has the modes too.
ifneq ($(filter $(TAD_RUN),pnr-large-tad_spm pnr-small-tad_spm),)
TAD_CORNER_MODES = 1
endif

ifeq ($(TAD_CORNER_MODES),1)
TAD_MODES_TCL = $(abspath $(PNR_DIR)/corner_modes.tcl)
export PRE_GLOBAL_PLACE_TCL           = $(TAD_MODES_TCL)
export PRE_RESIZE_TCL                 = $(TAD_MODES_TCL)
export PRE_DETAIL_PLACE_TCL           = $(TAD_MODES_TCL)
export PRE_REPAIR_TIMING_POST_PLACE_TCL = $(TAD_MODES_TCL)
export PRE_CTS_TCL                    = $(TAD_MODES_TCL)
export PRE_GLOBAL_ROUTE_TCL           = $(abspath $(PNR_DIR)/pre_global_route.tcl)
export PRE_DETAIL_ROUTE_TCL           = $(TAD_MODES_TCL)
export PRE_FINAL_REPORT_TCL           = $(TAD_MODES_TCL)
endif

# The small tad_spm closes hold on the global routes with the flow's repair
# alone, but there every end kept at least 15.5 ps and two read data outputs
# of the DMA port (tad_spm_dma_rdata) still missed by 9.3 ps at BC after
# detailed routing. These lost at least 24.8 ps, which the usual 25 ps would
# barely cover, so the margin is 40 ps.
ifeq ($(TAD_RUN),pnr-small-tad_spm)
export HOLD_SLACK_MARGIN = 40
endif

# Reports
export POST_FINAL_REPORT_TCL = $(abspath $(PNR_DIR)/corners.tcl)
