// Binding of the retained-read proof properties.
bind hlsc_load_repl_log hlsc_load_repl_log_proof_chk #(
    .DEPTH(DEPTH)
) u_load_repl_log_proof_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .flush       (rcv.flush),
    .replay      (rcv.replay),
    .replay_end  (rcv.replay_end),
    .alloc       (lq.alloc),
    .alloc_se    (lq.alloc_se),
    .alloc_se_idx(lq.alloc_se_idx),
    .alloc_addr  (lq.alloc_addr),
    .alloc_size  (lq.alloc_size),
    .alloc_len   (lq.alloc_len),
    .se_sent     (lq.se_sent),
    .se_sent_idx (lq.se_sent_idx),
    .se_resp     (lq.se_resp),
    .se_resp_idx (lq.se_resp_idx),
    .se_resp_data(lq.se_resp_data),
    .se_resp_resp(lq.se_resp_resp),
    .free_cnt    (free_cnt),
    .rp_valid    (lq.rp_valid),
    .rp_addr     (lq.rp_addr),
    .rp_size     (lq.rp_size),
    .rp_len      (lq.rp_len),
    .rp_data     (lq.rp_data),
    .rp_resp     (lq.rp_resp),
    .rp_filled   (lq.rp_filled),
    .rp_idx      (lq.rp_idx),
    .rp_take     (lq.rp_take),
    .rp_miss     (lq.rp_miss),
    .rp_left_read(rcv.rp_left_read)
);
