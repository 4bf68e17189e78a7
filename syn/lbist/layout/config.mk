LAYOUT_HOME := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
IP_HOME     := $(abspath $(LAYOUT_HOME)/../../..)

# DESIGN
export PLATFORM      = asap7
export DESIGN_NAME   = hlsc_lbist_top
export VERILOG_FILES = $(addprefix $(IP_HOME)/,$(shell grep -v '^\#' $(IP_HOME)/syn/lbist/hlsc_lbist_asap7.f))
export SDC_FILE      = $(IP_HOME)/syn/lbist/hlsc_lbist.sdc
export SYNTH_HDL_FRONTEND = slang

# CORNERS
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES)

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION  = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60
export PLACE_PINS_ARGS   = -min_distance 1 -min_distance_in_tracks

# HOOKS
# The sign-off report is the subsystem's. The reset hook reads this block's constraints.
export PRE_CTS_TCL           = $(LAYOUT_HOME)/reset_timing.tcl
export POST_FINAL_REPORT_TCL = $(IP_HOME)/syn/layout/signoff.tcl
