rtl/hlsc_pkg.sv
rtl/hlsc_cfg_if.sv
rtl/hlsc_rcv_if.sv
rtl/hlsc_rec_if.sv
rtl/hlsc_verify_if.sv
rtl/hlsc_fence_if.sv
rtl/hlsc_ctl_if.sv
rtl/hlsc_lead_rd_if.sv
rtl/hlsc_evt_if.sv
rtl/hlsc_trail_rd_if.sv
rtl/hlsc_fm_if.sv
rtl/hlsc_shadow_if.sv
rtl/hlsc_fault_if.sv
rtl/hlsc_time_if.sv
rtl/hlsc_sync.sv
rtl/hlsc_trace_in.sv
rtl/hlsc_irq_log.sv
rtl/hlsc_lead_pace.sv
rtl/hlsc_irq_sync.sv
rtl/hlsc_recovery.sv
rtl/chk/hlsc_trace_in_chk.sv
rtl/chk/hlsc_trace_in_bind.sv
rtl/chk/hlsc_irq_log_chk.sv
rtl/chk/hlsc_lead_pace_ref_pkg.sv
rtl/chk/hlsc_lead_pace_chk.sv
rtl/chk/hlsc_irq_sync_chk.sv
rtl/chk/hlsc_irq_log_bind.sv
rtl/chk/hlsc_lead_pace_bind.sv
rtl/chk/hlsc_irq_sync_bind.sv
rtl/chk/hlsc_irq_sync_proof_chk.sv
rtl/chk/hlsc_irq_sync_proof_bind.sv
rtl/chk/hlsc_recovery_chk.sv
rtl/chk/hlsc_recovery_bind.sv
rtl/chk/hlsc_recovery_proof_chk.sv
rtl/chk/hlsc_recovery_proof_bind.sv
dv/unit/irq_sync/tb_irq_replay.sv
