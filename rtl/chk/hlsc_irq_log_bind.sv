// Checker binding for the interrupt event log.
bind hlsc_irq_log hlsc_irq_log_chk #(
    .EVT_DEPTH(EVT_DEPTH),
    .PTR_W    (PTR_W),
    .WINDOW   (WINDOW)
) u_irq_log_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .log_q           (log_q),
    .window_q        (window_q),
    .window_load_q   (window_load_q),
    .ahead_q         (ahead_q),
    .mptr_q          (mptr_q),
    .head_q          (head_q),
    .tail_q          (tail_q),
    .replay_q        (replay_q),
    .overflow        (overflow),
    .lockstep        (lockstep),
    .flush           (rcv.flush),
    .discard         (rcv.discard),
    .safe            (rcv.safe),
    .lead_valid      (lead_rec.valid),
    .lead_rec        (lead_rec.rec),
    .wfi_q           (wfi_q),
    .wfi_seq_q       (wfi_seq_q),
    .lead_read_prev_q(lead_read_prev_q),
    .halt_wake       (halt_wake)
);
