// Checker binding for the checkpoint.
bind hlsc_checkpoint hlsc_checkpoint_chk u_checkpoint_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .mode           (cfg.cfg.mode),
    .verify_valid   (verify.valid),
    .lead_valid     (lead_rec.valid),
    .lead_pc        (lead_rec.rec[0].pc),
    .shadow_idx     (shadow.idx),
    .shadow_data    (shadow.data),
    .shadow_next_seq(shadow.next_seq),
    .shadow_last_seq(shadow.last_seq),
    .src_valid      (src_valid),
    .src_rec        (src_rec),
    .xreg_q         (xreg_q),
    .key_q          (key_q),
    .pc_q           (pc_q),
    .nmi_act_q      (nmi_act_q),
    .boot_q         (boot_q)
);
