// Binds the decompressor's assertions.
bind hlsc_lbist_decomp hlsc_lbist_decomp_chk #(
    .CHAINS  (CHAINS),
    .CHANNELS(CHANNELS),
    .PRPG_W  (PRPG_W)
) u_decomp_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .lbist      (dp.lbist),
    .bypass     (dp.bypass),
    .init       (dp.init),
    .window_mask(dp.window_mask),
    .window_step(dp.window_step),
    .shift_edge (occ.shift_edge),
    .seed       (cfg.seed),
    .prpg       (prpg_q),
    .cut_si     (cut_si_q)
);
