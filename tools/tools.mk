# Tool bindings. Every command that names a vendor-neutral step's tool lives here.

# SIMULATION
SIM_RUN   := bash tools/sim.sh

# ELABORATION CHECK
ELAB_RUN   = gatesyn lint --top hlsc_top --rules chip --no-latches --blackbox fakeregfile_128x64

# SYNTHESIS
SYNTH_RUN := gatesyn tools/synth.tcl

# EQUIVALENCE
EQUIV_RUN := eqcheck --config
