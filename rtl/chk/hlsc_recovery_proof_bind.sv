// Binding of the recovery proof properties.
bind hlsc_recovery hlsc_recovery_proof_chk u_recovery_proof_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .fm_rollback   (fm.rollback),
    .fm_safe       (fm.safe),
    .resync_req    (ctl.resync_req),
    .lead_halt_req (lead_halt_req),
    .trail_halt_req(trail_halt_req),
    .lead_halted   (lead_halted),
    .trail_halted  (trail_halted),
    .lead_sl_valid (lead_sl_valid),
    .lead_sl_idx   (lead_sl_idx),
    .trail_sl_valid(trail_sl_valid),
    .trail_sl_idx  (trail_sl_idx),
    .port_read_wait    (ctl.port_read_wait),
    .held_cnt      (held_cnt_q),
    .replay_stuck  (replay_stuck)
);
