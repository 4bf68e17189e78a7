[tasks]
schedule
length
loads
samples
settle
exit
result
reset4
cover

[options]
schedule: mode prove
schedule: depth 4
length: mode prove
length: depth 4
loads: mode prove
loads: depth 4
samples: mode prove
samples: depth 4
settle: mode prove
settle: depth 4
exit: mode prove
exit: depth 4
result: mode prove
result: depth 4
reset4: mode prove
reset4: depth 4
cover: mode cover
cover: depth 45
timeout 600

[engines]
schedule: smtbmc yices
length: smtbmc yices
loads: smtbmc yices
samples: smtbmc yices
settle: smtbmc yices
exit: smtbmc yices
result: smtbmc yices
reset4: smtbmc yices
cover: smtbmc yices

[script]
~reset4: read_slang hlsc_lbist_pkg.sv hlsc_lbist_phase_pkg.sv hlsc_lbist_cfg_if.sv hlsc_lbist_cmd_if.sv hlsc_lbist_occ_if.sv hlsc_lbist_dp_if.sv hlsc_lbist_chan_if.sv hlsc_lbist_line_if.sv hlsc_lbist_res_if.sv hlsc_lbist_regs.sv hlsc_lbist_ctrl.sv hlsc_lbist_occ.sv hlsc_lbist_decomp.sv hlsc_lbist_compact.sv hlsc_lbist_misr.sv hlsc_lbist_top.sv hlsc_clk_gate_cycle.sv hlsc_lbist_proof.sv --top hlsc_lbist_proof
# Every property and invariant again with four counted CUT reset edges and a settle floor of 2
reset4: read_slang -G CUT_RST_CYCLES=4 -G SE_SETTLE_MIN=2 hlsc_lbist_pkg.sv hlsc_lbist_phase_pkg.sv hlsc_lbist_cfg_if.sv hlsc_lbist_cmd_if.sv hlsc_lbist_occ_if.sv hlsc_lbist_dp_if.sv hlsc_lbist_chan_if.sv hlsc_lbist_line_if.sv hlsc_lbist_res_if.sv hlsc_lbist_regs.sv hlsc_lbist_ctrl.sv hlsc_lbist_occ.sv hlsc_lbist_decomp.sv hlsc_lbist_compact.sv hlsc_lbist_misr.sv hlsc_lbist_top.sv hlsc_clk_gate_cycle.sv hlsc_lbist_proof.sv --top hlsc_lbist_proof
prep -flatten -top hlsc_lbist_proof
# Every task proves the invariants (i_*) and the schedule with its own properties, so that
# each induction has the whole invariant to stand on.
schedule: chformal -assert -remove t:$check n:i_* n:p_schedule n:p_ate_exit n:p_done %u %u %u %d
length: chformal -assert -remove t:$check n:i_* n:p_schedule n:p_ate_exit n:p_done n:p_run_length n:p_abort_length %u %u %u %u %u %d
loads: chformal -assert -remove t:$check n:i_* n:p_schedule n:p_ate_exit n:p_done n:p_load_edges n:p_window_edges n:p_loads_per_run %u %u %u %u %u %u %d
samples: chformal -assert -remove t:$check n:i_* n:p_schedule n:p_ate_exit n:p_done n:p_sample_tagged n:p_samples_per_run %u %u %u %u %u %d
settle: chformal -assert -remove t:$check n:i_* n:p_schedule n:p_ate_exit n:p_done n:p_settle %u %u %u %u %d
exit: chformal -assert -remove t:$check n:i_* n:p_schedule n:p_ate_exit n:p_done n:p_reset_edges_low_se n:p_test_mode_falls n:p_release n:p_release_test_mode %u %u %u %u %u %u %u %d
result: chformal -assert -remove t:$check n:i_* n:p_schedule n:p_ate_exit n:p_done n:p_result_pair n:p_pass_only_complete n:p_pass_both_equal n:p_pass_kept %u %u %u %u %u %u %u %d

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
hlsc_lbist_proof.sv
