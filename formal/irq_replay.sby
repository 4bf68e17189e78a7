[tasks]
replay
replay_cover
replay_log
replay_fill

[options]
replay: mode bmc
replay: depth 16
replay_cover: mode cover
replay_cover: depth 16
replay_log: mode bmc
replay_log: depth 22
replay_fill: mode cover
replay_fill: depth 22
timeout 1200

[engines]
smtbmc bitwuzla

[script]
read_slang --unroll-limit=200000 hlsc_pkg.sv hlsc_cfg_if.sv hlsc_rcv_if.sv hlsc_rec_if.sv hlsc_verify_if.sv hlsc_fence_if.sv hlsc_ctl_if.sv hlsc_lead_rd_if.sv hlsc_evt_if.sv hlsc_trail_rd_if.sv hlsc_sync.sv hlsc_irq_log.sv hlsc_lead_pace.sv hlsc_irq_sync.sv hlsc_irq_sync_replay_proof.sv --top hlsc_irq_sync_replay_proof
prep -flatten -top hlsc_irq_sync_replay_proof
# Data flops without reset start at zero, so the record bits that the harness ties to
# zero drop out. Control flops are reset in the first cycle.
memory_map
setundef -init -zero
opt -full
# The occupancy bound and the highest occupancy after the rollback get tasks of their own,
# which run deeper than the delivery check
replay: chformal -assert -remove n:p_occupancy
replay_log: chformal -assert -remove t:$check n:p_no_overflow n:p_occupancy %u %d
replay_cover: chformal -cover -remove n:c_high_rolled
replay_fill: chformal -cover -remove t:$check n:c_high_rolled %d

[files]
../rtl/hlsc_pkg.sv
../rtl/hlsc_cfg_if.sv
../rtl/hlsc_rcv_if.sv
../rtl/hlsc_rec_if.sv
../rtl/hlsc_verify_if.sv
../rtl/hlsc_fence_if.sv
../rtl/hlsc_ctl_if.sv
../rtl/hlsc_lead_rd_if.sv
../rtl/hlsc_evt_if.sv
../rtl/hlsc_trail_rd_if.sv
../rtl/hlsc_sync.sv
../rtl/hlsc_irq_log.sv
../rtl/hlsc_lead_pace.sv
../rtl/hlsc_irq_sync.sv
hlsc_irq_sync_env.svh
hlsc_irq_sync_replay_proof.sv

