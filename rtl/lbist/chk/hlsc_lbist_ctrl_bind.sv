// Binds the run sequencer's assertions.
bind hlsc_lbist_ctrl hlsc_lbist_ctrl_chk #(
    .CHAIN_LEN     (CHAIN_LEN),
    .CUT_RST_CYCLES(CUT_RST_CYCLES)
) u_ctrl_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .state        (state_q),
    .start_req    (cmd.start_req),
    .abort_req    (cmd.abort_req),
    .busy         (busy_q),
    .run_active   (run_q),
    .done         (done_q),
    .keyon_run    (keyon_run_q),
    .ate_mode     (ate_mode_q),
    .cut_test_mode(cut_test_mode),
    .cut_rst_n    (cut_rst_n),
    .progress     (progress_q),
    .patterns     (cfg.patterns),
    .shift_count  (32'(shift_count_q)),
    .window_part  (window_part_q),
    .init         (run_init),
    .freeze       (dp.freeze),
    .decide       (dp.decide)
);
