// Checker binding for the interrupt event log.
bind hlsc_irq_log hlsc_irq_log_chk #(
    .EVT_DEPTH(EVT_DEPTH),
    .PTR_W    (PTR_W),
    .WINDOW   (WINDOW)
) u_irq_log_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .log_q   (log_q),
    .window_q(window_q),
    .mptr_q  (mptr_q),
    .tail_q  (tail_q),
    .replay_q(replay_q),
    .overflow(overflow)
);
