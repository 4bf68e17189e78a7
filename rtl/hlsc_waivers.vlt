`verilator_config
// The package holds the whole constant set of the block, including values that only the
// register header, the testbench or a later unit reads, so unused package constants are waived.
lint_off -rule UNUSEDPARAM -file "*rtl/hlsc_pkg.sv"
