// Binding of the load-queue proof properties.
bind hlsc_load_repl_queue hlsc_load_repl_queue_proof_chk u_load_repl_queue_proof_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .discard    (discard),
    .flush      (flush),
    .fill       (lq.fill),
    .fill_entry (lq.fill_entry),
    .free_cnt   (free_cnt),
    .serve      (serve),
    .serve_entry(serve_entry),
    .ar_valid   (ar_valid),
    .ar_ready   (ar_ready),
    .ar_id      (ar_id),
    .ar_lane    (ar_addr[2]),
    .ar_len     (ar_len),
    .r_valid    (r_valid),
    .r_ready    (r_ready),
    .r_id       (r_id),
    .r_data     (r_data),
    .r_resp     (r_resp),
    .r_last     (r_last)
);
