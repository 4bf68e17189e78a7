# Tool bindings. Every command that names a vendor-neutral step's tool lives here.

# SIMULATION
SIM_RUN   := bash tools/sim.sh

# ELABORATION CHECK
ELAB_RUN   = gatesyn lint --top hlsc_top --rules chip --no-latches --blackbox fakeregfile_128x64
# The logic BIST's only latch is inside its clock-gate model, which stays a black box.
ELAB_LBIST_RUN = gatesyn lint --top hlsc_lbist_top --rules chip --no-latches --blackbox hlsc_clk_gate

# SYNTHESIS
# Words: file list, output folder, and optionally a unit's module, an SDC file and the
# module's parameters as NAME=VALUE.
SYNTH_RUN := TMPDIR=/tmp gatesyn tools/synth.tcl

# LAYOUT
# $(call PNR_RUN,MODULE,WORK_DIR,NETLIST[,CONFIG]) runs the stock flow on laypnr with a netlist
# from SYNTH_RUN. CONFIG is the design's config.mk, that of the subsystem unless given. A later
# call on the same folder must add -o with the full paths of the flow's 1_2_yosys.v and
# 1_2_yosys.sdc, or every stage is built again.
PNR_EXE  := $(shell command -v laypnr)
PNR_RUN   = $(MAKE) -f $(FLOW_HOME)/Makefile \
            DESIGN_CONFIG=$(CURDIR)/$(if $(4),$(4),syn/layout/config.mk) \
            OPENROAD_EXE=$(PNR_EXE) DESIGN_NAME=$(1) WORK_HOME=$(abspath $(2)) \
            SYNTH_NETLIST_FILES=$(abspath $(3))

# EQUIVALENCE
# Words: module, netlist, the stages folder of its synthesis, work folder, and the module's
# parameters as NAME=VALUE.
EQUIV_RUN := bash tools/equiv.sh
