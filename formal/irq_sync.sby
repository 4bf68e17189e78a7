[tasks]
log
deliver
cover
fill
wrap

[options]
log: mode bmc
log: depth 24
deliver: mode bmc
deliver: depth 21
cover: mode cover
cover: depth 14
fill: mode cover
fill: depth 14
wrap: mode cover
wrap: depth 21
timeout 600
# The delivery check runs longest
deliver: timeout 1500

[engines]
deliver: smtbmc bitwuzla
log: smtbmc bitwuzla
cover: smtbmc yices
fill: smtbmc yices
wrap: smtbmc yices

[script]
read_slang --unroll-limit=200000 hlsc_pkg.sv hlsc_cfg_if.sv hlsc_rcv_if.sv hlsc_rec_if.sv hlsc_verify_if.sv hlsc_fence_if.sv hlsc_ctl_if.sv hlsc_lead_rd_if.sv hlsc_evt_if.sv hlsc_trail_rd_if.sv hlsc_sync.sv hlsc_irq_log.sv hlsc_lead_pace.sv hlsc_irq_sync.sv hlsc_irq_sync_proof.sv --top hlsc_irq_sync_proof
prep -flatten -top hlsc_irq_sync_proof
# Data flops without reset start at zero, so the record bits that the harness ties to
# zero drop out. Control flops are reset in the first cycle.
memory_map
setundef -init -zero
opt -full
# The log task checks that the log never overflows and never holds more than one entry
# above the level that masks the lines. The delivery task takes the first as given, so that
# a dropped event does not hide how the others are delivered.
log: chformal -assert -remove t:$check n:p_no_overflow n:p_occupancy %u %d
deliver: chformal -assert -remove n:p_occupancy
deliver: chformal -assert2assume n:p_no_overflow
# The highest occupancy and the double wrap get tasks of their own, so that each result
# shows by name
cover: chformal -cover -remove n:c_high n:c_delivered_after_high n:c_wrapped_twice
fill: chformal -cover -remove t:$check n:c_high n:c_delivered_after_high %u %d
wrap: chformal -cover -remove t:$check n:c_wrapped_twice %d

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
hlsc_irq_sync_proof.sv
