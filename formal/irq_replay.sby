[tasks]
replay
replay_cover

[options]
replay: mode bmc
replay: depth 16
replay_cover: mode cover
replay_cover: depth 16
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang hlsc_pkg.sv hlsc_cfg_if.sv hlsc_rcv_if.sv hlsc_rec_if.sv hlsc_verify_if.sv hlsc_fence_if.sv hlsc_ctl_if.sv hlsc_sync.sv hlsc_irq_sync.sv hlsc_irq_sync_replay_proof.sv --top hlsc_irq_sync_replay_proof
prep -flatten -top hlsc_irq_sync_replay_proof
# Data flops without reset start at zero, so the record bits that the harness ties to
# zero drop out. Control flops are reset in the first cycle.
memory_map
setundef -init -zero
opt -full

[files]
../rtl/hlsc_pkg.sv
../rtl/hlsc_cfg_if.sv
../rtl/hlsc_rcv_if.sv
../rtl/hlsc_rec_if.sv
../rtl/hlsc_verify_if.sv
../rtl/hlsc_fence_if.sv
../rtl/hlsc_ctl_if.sv
../rtl/hlsc_sync.sv
../rtl/hlsc_irq_sync.sv
hlsc_irq_sync_replay_proof.sv

