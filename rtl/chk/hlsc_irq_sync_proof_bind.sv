// Binding of the event-log proof properties.
bind hlsc_irq_sync hlsc_irq_sync_proof_chk #(
    .DEPTH(EVT_DEPTH)
) u_irq_sync_proof_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .mode            (cfg.cfg.mode),
    .halting         (halting),
    .replay          (rcv.replay || evt.replay),
    .flush           (rcv.flush),
    .tstep_open      (tstep_q == STEP_OPEN),
    .cur_in_log      (cur_in_log),
    .trail_evt       (trail_evt),
    .trail_peek_valid(trail_rec.peek_valid),
    .trail_peek_rec  (trail_rec.peek_rec),
    .trail_last_seq  (trail_rec.last_seq),
    .trail_irq       (trail_irq),
    .trail_nmi       (trail_nmi),
    .trail_fence_seq (trail_fence_seq),
    .head            (evt.head),
    .tail            (evt.tail),
    .walk_replay     (evt.walk_replay),
    .lead_pending    (lead_pending),
    .lead_evt        (lead_evt),
    .lead_last_seq   (lead_rec.last_seq),
    .lead_irq        (lead_irq),
    .lead_nmi        (lead_nmi),
    .evt_hold        (fence.evt_hold),
    .evt_seq         (fence.evt_seq)
);
