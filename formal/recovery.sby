[tasks]
prove
cover
prove_rready

[options]
prove: mode prove
prove_rready: mode prove
cover: mode cover
cover: depth 48
timeout 600

[engines]
prove: abc pdr
prove_rready: abc pdr
cover: smtbmc yices

[script]
~prove_rready: read_slang hlsc_pkg.sv hlsc_cfg_if.sv hlsc_rcv_if.sv hlsc_fm_if.sv hlsc_ctl_if.sv hlsc_fence_if.sv hlsc_shadow_if.sv hlsc_rec_if.sv hlsc_fault_if.sv hlsc_recovery.sv hlsc_recovery_proof.sv --top hlsc_recovery_proof
prove_rready: read_slang hlsc_pkg.sv hlsc_cfg_if.sv hlsc_rcv_if.sv hlsc_fm_if.sv hlsc_ctl_if.sv hlsc_fence_if.sv hlsc_shadow_if.sv hlsc_rec_if.sv hlsc_fault_if.sv hlsc_recovery.sv hlsc_recovery_proof.sv --top hlsc_recovery_proof -G HALT_BOUND=48
prep -flatten -top hlsc_recovery_proof

[files]
../rtl/hlsc_pkg.sv
../rtl/hlsc_cfg_if.sv
../rtl/hlsc_rcv_if.sv
../rtl/hlsc_fm_if.sv
../rtl/hlsc_ctl_if.sv
../rtl/hlsc_fence_if.sv
../rtl/hlsc_shadow_if.sv
../rtl/hlsc_rec_if.sv
../rtl/hlsc_fault_if.sv
../rtl/hlsc_recovery.sv
hlsc_recovery_proof.sv
