// Binds the clock controller's assertions.
bind hlsc_lbist_occ hlsc_lbist_occ_chk u_occ_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .state       (occ.state),
    .clk_en      (clk_en_q),
    .cut_se      (cut_se_q),
    .div         (div_q),
    .div_mask    (div_mask),
    .timer       (timer_q),
    .se_settle   (cfg.se_settle),
    .two_pulses  (cfg.two_pulses),
    .compressed  (dp.compressed),
    .bypass      (dp.bypass),
    .window_shift(occ.window_shift),
    .ate_se      (ate_se),
    .ate_capture (ate_capture)
);
