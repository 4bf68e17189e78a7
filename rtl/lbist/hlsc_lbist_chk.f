rtl/lbist/chk/hlsc_lbist_regs_chk.sv
rtl/lbist/chk/hlsc_lbist_ctrl_chk.sv
rtl/lbist/chk/hlsc_lbist_occ_chk.sv
rtl/lbist/chk/hlsc_lbist_decomp_chk.sv
rtl/lbist/chk/hlsc_lbist_compact_chk.sv
rtl/lbist/chk/hlsc_lbist_misr_chk.sv
rtl/lbist/chk/hlsc_lbist_regs_bind.sv
rtl/lbist/chk/hlsc_lbist_ctrl_bind.sv
rtl/lbist/chk/hlsc_lbist_occ_bind.sv
rtl/lbist/chk/hlsc_lbist_decomp_bind.sv
rtl/lbist/chk/hlsc_lbist_compact_bind.sv
rtl/lbist/chk/hlsc_lbist_misr_bind.sv
rtl/lbist/chk/hlsc_lbist_scan_chk.sv
rtl/lbist/chk/hlsc_lbist_proof_chk_pkg.sv
rtl/lbist/chk/hlsc_lbist_proof_chk_model.sv
rtl/lbist/chk/hlsc_lbist_proof_chk_schedule.sv
rtl/lbist/chk/hlsc_lbist_proof_chk_result.sv
