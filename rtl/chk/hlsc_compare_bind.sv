// Checker binding for the compare.
bind hlsc_compare hlsc_compare_chk #(
    .SHIM_FULL_AT(SHIM_FULL_AT)
) u_compare_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .mode        (cfg.cfg.mode),
    .latency     (cfg.cfg.latency),
    .busy        (rcv.busy),
    .safe        (rcv.safe),
    .flush       (rcv.flush),
    .seq_load    (rcv.seq_load),
    .now         (timebase.now),
    .lead_valid  (lead_head.valid),
    .lead_rec    (lead_head.rec),
    .lead_pop    (lead_head.pop),
    .lead_count  (lead_head.count),
    .trail_valid (trail_head.valid),
    .trail_rec   (trail_head.rec),
    .trail_pop   (trail_head.pop),
    .wchk_valid  (wchk.valid),
    .wchk_take   (wchk.take),
    .verify_valid(verify.valid),
    .verify_rec  (verify.rec),
    .fault_valid (fault.valid),
    .fault_info  (fault.info),
    .shim_full   (fence.shim_full),
    .stop_q      (stop_q),
    .held_q      (held_q),
    .cut_q       (cut_q),
    .pass0       (pass0),
    .pass1       (pass1)
);
