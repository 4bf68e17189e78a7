rtl/lbist/hlsc_lbist_pkg.sv
rtl/lbist/hlsc_lbist_phase_pkg.sv
rtl/lbist/hlsc_lbist_cfg_if.sv
rtl/lbist/hlsc_lbist_cmd_if.sv
rtl/lbist/hlsc_lbist_occ_if.sv
rtl/lbist/hlsc_lbist_dp_if.sv
rtl/lbist/hlsc_lbist_chan_if.sv
rtl/lbist/hlsc_lbist_line_if.sv
rtl/lbist/hlsc_lbist_res_if.sv
rtl/lbist/hlsc_clk_gate.sv
rtl/lbist/hlsc_lbist_regs.sv
rtl/lbist/hlsc_lbist_ctrl.sv
rtl/lbist/hlsc_lbist_occ.sv
rtl/lbist/hlsc_lbist_decomp.sv
rtl/lbist/hlsc_lbist_compact.sv
rtl/lbist/hlsc_lbist_misr.sv
rtl/lbist/hlsc_lbist_top.sv
