// Binds the MISR's assertions.
bind hlsc_lbist_misr hlsc_lbist_misr_chk #(
    .MISR_W(MISR_W)
) u_misr_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .init          (dp.init),
    .sample        (sample),
    .freeze        (dp.freeze),
    .decide        (dp.decide),
    .aborted       (dp.aborted),
    .count_complete(count_complete_q),
    .match_a       (match_a),
    .match_b       (match_b),
    .misr          (misr_q),
    .result        (result_q),
    .cause         (cause_q)
);
