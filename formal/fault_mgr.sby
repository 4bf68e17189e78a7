[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang hlsc_pkg.sv hlsc_cfg_if.sv hlsc_rcv_if.sv hlsc_fault_if.sv hlsc_werr_if.sv hlsc_fm_if.sv hlsc_fault_mgr.sv hlsc_fault_mgr_proof.sv --top hlsc_fault_mgr_proof
prep -top hlsc_fault_mgr_proof

[files]
../rtl/hlsc_pkg.sv
../rtl/hlsc_cfg_if.sv
../rtl/hlsc_rcv_if.sv
../rtl/hlsc_fault_if.sv
../rtl/hlsc_werr_if.sv
../rtl/hlsc_fm_if.sv
../rtl/hlsc_fault_mgr.sv
hlsc_fault_mgr_proof.sv
