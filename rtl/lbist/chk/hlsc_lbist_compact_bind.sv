// Binds the compactor's assertions.
bind hlsc_lbist_compact hlsc_lbist_compact_chk #(
    .CHAINS  (CHAINS),
    .CHANNELS(CHANNELS)
) u_compact_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .lbist     (dp.lbist),
    .compressed(dp.compressed),
    .shift_edge(occ.shift_edge),
    .mask      (mask),
    .so        (so_q),
    .so_tag    (so_tag_q),
    .line_tag  (line_tag_q),
    .ate_so    (ate_so_q)
);
