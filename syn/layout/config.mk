LAYOUT_HOME := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
IP_HOME     := $(abspath $(LAYOUT_HOME)/../..)

# DESIGN
# Past 40,000 cells the subsystem is laid out unit by unit: DESIGN_NAME names the unit's
# module, with the same SDC and settings.
export PLATFORM      = asap7
export DESIGN_NAME  ?= hlsc_top
export VERILOG_FILES = $(addprefix $(IP_HOME)/,$(shell grep -v '^\#' $(IP_HOME)/syn/hlsc_asap7.f))
export SDC_FILE      = $(IP_HOME)/syn/hlsc_top.sdc
export SYNTH_HDL_FRONTEND = slang

# MACROS
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2
ifeq ($(DESIGN_NAME),hlsc_load_repl)
  # The automatic placement of its four register files routed in one build and left router
  # violations at their pins in the next, so the script of the record FIFO places them.
  export MACRO_PLACEMENT_TCL = $(LAYOUT_HOME)/macro_columns.tcl
  # Hold repair met the fast corner with no margin, and the routed wires of one input to a
  # register file's write data then left it 0.4 ps short, so repair aims 10 ps higher.
  export HOLD_SLACK_MARGIN = 10
endif
ifeq ($(DESIGN_NAME),hlsc_rec_fifo)
  # No automatic placement of its sixteen register files routes, so a script places them.
  export MACRO_PLACEMENT_TCL = $(LAYOUT_HOME)/macro_columns.tcl
  # Room for six 13 um channels beside the columns.
  export CORE_UTILIZATION = 35
endif

# CORNERS
# The kit has one Liberty view of the register file, so both corners share it.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
# A unit alone has interfaces of up to some 2,900 bits, so pins take every track of two
# layers on each side.
export CORE_UTILIZATION ?= 40
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

# HOOKS
export PRE_CTS_TCL           = $(LAYOUT_HOME)/reset_timing.tcl
export POST_FINAL_REPORT_TCL = $(LAYOUT_HOME)/signoff.tcl
