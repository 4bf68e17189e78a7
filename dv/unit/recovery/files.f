rtl/hlsc_pkg.sv
rtl/hlsc_cfg_if.sv
rtl/hlsc_rcv_if.sv
rtl/hlsc_fm_if.sv
rtl/hlsc_ctl_if.sv
rtl/hlsc_fence_if.sv
rtl/hlsc_shadow_if.sv
rtl/hlsc_rec_if.sv
rtl/hlsc_fault_if.sv
rtl/hlsc_werr_if.sv
rtl/hlsc_verify_if.sv
rtl/hlsc_fault_mgr.sv
rtl/hlsc_recovery.sv
rtl/hlsc_regs.sv
rtl/chk/hlsc_fault_mgr_chk.sv
rtl/chk/hlsc_fault_mgr_bind.sv
rtl/chk/hlsc_fault_mgr_proof_chk.sv
rtl/chk/hlsc_fault_mgr_proof_bind.sv
rtl/chk/hlsc_recovery_chk.sv
rtl/chk/hlsc_recovery_bind.sv
rtl/chk/hlsc_recovery_proof_chk.sv
rtl/chk/hlsc_recovery_proof_bind.sv
rtl/chk/hlsc_regs_chk.sv
rtl/chk/hlsc_regs_bind.sv
dv/unit/recovery/tb_recovery.sv
