# Cetara-NAV unit layout on ASAP7

# Unit and netlist
export PLATFORM = asap7
UNIT ?= ctr_dma
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
PNR_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
export SDC_FILE := $(abspath $(PNR_DIR)/../ctr.sdc)

# RAM macros
export ADDITIONAL_LEFS = $(wildcard $(PLATFORM_DIR)/lef/fakeram*.lef $(PLATFORM_DIR)/lef/fakeregfile*.lef)
export ADDITIONAL_LIBS = $(wildcard $(PLATFORM_DIR)/lib/NLDM/fakeram*.lib $(PLATFORM_DIR)/lib/NLDM/fakeregfile*.lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO ?= 2 2

# Slow and fast corners, the slow one for synthesis and repair
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION ?= 45

# The register file and the scheduler have over 10,000 ports each, so their
# pins take every track and the core is sized by the perimeter they need
# rather than by the cells
ifneq ($(filter $(UNIT),ctr_regs ctr_scheduler),)
  export CORE_UTILIZATION = 25
  export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# The acquisition engine's ring write address drives the write masks of 320
# register files through a buffer tree that synthesis builds. Timing-driven
# placement first removes every synthesis buffer, and the repair after
# placement then left 10,241 mask pins on one register output (setup missed
# by 143 ns). Place the engine without timing, so that it keeps the tree.
# The engine's 372 register files stand in 31 columns, six above and six
# below a band of logic, each column with an 8 um channel on its pin edge
# (macro_array.tcl). The die is sized for that array.
ifeq ($(UNIT),ctr_acq_engine)
  export GPL_TIMING_DRIVEN = 0
  export MACRO_PLACEMENT_TCL = $(PNR_DIR)/macro_array.tcl
  export MACRO_ARRAY ?= 6 8.0
  export CORE_UTILIZATION =
  export DIE_AREA ?= 0 0 514.32 519.0
  export CORE_AREA ?= 2.16 2.16 512.16 516.78
endif

# The tracking bank's routing left 228 spacing and short violations with the
# default seed on this RTL and none with seed 2, so its layout takes seed 2
ifeq ($(UNIT),ctr_track)
  export OR_SEED ?= 2
endif

# Repair every end point, with a hold margin for the change from the global
# route estimate to extraction after detailed routing
export TNS_END_PERCENT = 100
export HOLD_SLACK_MARGIN ?= 20
export SETUP_SLACK_MARGIN ?= 0

# Write the sign-off figures that the check reads
export POST_FINAL_REPORT_TCL = $(PNR_DIR)/signoff.tcl

# Keep routes to the register file pins outside the macros
export PRE_DETAIL_ROUTE_TCL = $(PNR_DIR)/macro_access.tcl

# Time the reset and finish hold repair after the clock tree
export POST_CTS_TCL = $(PNR_DIR)/post_cts.tcl
