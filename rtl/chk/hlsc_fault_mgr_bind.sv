// Binds the fault manager's assertions.
bind hlsc_fault_mgr hlsc_fault_mgr_chk u_fault_mgr_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .mode    (cfg.cfg.mode),
    .safe    (safe_q),
    .rollback(rollback_q),
    .busy    (rcv.busy),
    .hit     (hit),
    .bucket  (bucket_q),
    .ff_valid(ff_valid_q),
    .ff_clear(fm.ff_clear)
);
