[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 20
timeout 600

[engines]
smtbmc yices

[script]
read_slang hlsc_pkg.sv hlsc_lq_if.sv hlsc_rcv_if.sv hlsc_load_repl_log.sv hlsc_load_repl_log_proof.sv --top hlsc_load_repl_log_proof
prep -flatten -top hlsc_load_repl_log_proof
# Data flops without reset start at zero, so the bits that the harness ties to zero drop
# out. Control flops are reset in the first cycle.
memory_map
setundef -init -zero
opt -full

[files]
../rtl/hlsc_pkg.sv
../rtl/hlsc_lq_if.sv
../rtl/hlsc_rcv_if.sv
../rtl/hlsc_load_repl_log.sv
hlsc_load_repl_log_proof.sv
