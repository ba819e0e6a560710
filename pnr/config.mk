# =============================================================================
# config.mk: layout settings of every build
# =============================================================================

PNR_SETTINGS_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
# The build comes from the command line: top, build name and the netlist of
# synthesis, which stands in for the flow's own synthesis.
ifeq ($(strip $(DESIGN_NAME)),)
  $(error DESIGN_NAME is not given)
endif
ifeq ($(strip $(DESIGN_NICKNAME)),)
  $(error DESIGN_NICKNAME is not given)
endif
ifeq ($(wildcard $(SYNTH_NETLIST_FILES)),)
  $(error SYNTH_NETLIST_FILES does not name a netlist)
endif

export PLATFORM      = ihp-sg13g2
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE      = $(abspath $(PNR_SETTINGS_DIR)/../syn/zmb.sdc)

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------
# Slow is 1.08 V at 125 C, fast is 1.32 V at -40 C, both from the platform
export CORNERS = slow fast

# -----------------------------------------------------------------------------
# Floorplan
# -----------------------------------------------------------------------------
# The core ring sits in the 20 um between core and die
export CORE_UTILIZATION  = 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 20
export PLACE_DENSITY     = 0.60

# -----------------------------------------------------------------------------
# Timing repair
# -----------------------------------------------------------------------------
export SETUP_SLACK_MARGIN = 0
export HOLD_SLACK_MARGIN  = 0.2
export TNS_END_PERCENT    = 100

# -----------------------------------------------------------------------------
# Finish
# -----------------------------------------------------------------------------
# Fill cells only. The decap cells of the kit break rule M1.b of its DRC deck.
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2

# Figures per corner and the final DRC check, read by summary.py
export POST_FINAL_REPORT_TCL = $(PNR_SETTINGS_DIR)/signoff.tcl

# The machine is shared, so the flow keeps to three threads
export NUM_CORES ?= 3
