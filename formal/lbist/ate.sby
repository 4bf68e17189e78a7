[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 24
timeout 600

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang hlsc_lbist_pkg.sv hlsc_lbist_phase_pkg.sv hlsc_lbist_cfg_if.sv hlsc_lbist_cmd_if.sv hlsc_lbist_occ_if.sv hlsc_lbist_dp_if.sv hlsc_lbist_chan_if.sv hlsc_lbist_line_if.sv hlsc_lbist_res_if.sv hlsc_lbist_regs.sv hlsc_lbist_ctrl.sv hlsc_lbist_occ.sv hlsc_lbist_decomp.sv hlsc_lbist_compact.sv hlsc_lbist_misr.sv hlsc_lbist_top.sv hlsc_clk_gate_cycle.sv hlsc_lbist_ate_proof.sv --top hlsc_lbist_ate_proof
prep -flatten -top hlsc_lbist_ate_proof

[files]
../../rtl/lbist/hlsc_lbist_pkg.sv
../../rtl/lbist/hlsc_lbist_phase_pkg.sv
../../rtl/lbist/hlsc_lbist_cfg_if.sv
../../rtl/lbist/hlsc_lbist_cmd_if.sv
../../rtl/lbist/hlsc_lbist_occ_if.sv
../../rtl/lbist/hlsc_lbist_dp_if.sv
../../rtl/lbist/hlsc_lbist_chan_if.sv
../../rtl/lbist/hlsc_lbist_line_if.sv
../../rtl/lbist/hlsc_lbist_res_if.sv
../../rtl/lbist/hlsc_lbist_regs.sv
../../rtl/lbist/hlsc_lbist_ctrl.sv
../../rtl/lbist/hlsc_lbist_occ.sv
../../rtl/lbist/hlsc_lbist_decomp.sv
../../rtl/lbist/hlsc_lbist_compact.sv
../../rtl/lbist/hlsc_lbist_misr.sv
../../rtl/lbist/hlsc_lbist_top.sv
hlsc_clk_gate_cycle.sv
hlsc_lbist_ate_proof.sv
