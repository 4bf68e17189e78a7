// Checker binding for the pace limit.
bind hlsc_lead_pace hlsc_lead_pace_chk #(
    .CNT_W(CNT_W)
) u_lead_pace_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .lockstep     (lockstep),
    .lockstep_next(lockstep_next),
    .halting      (halting),
    .replay       (replay),
    .replay_q     (replay_q),
    .replay_next  (replay_next),
    .latency      (latency),
    .rec_valid    (rec_valid),
    .last_seq     (last_seq),
    .wfi_next     (wfi_next),
    .fresh_next   (fresh_next),
    .trap_next    (trap_next),
    .first_trail  (first.trail),
    .second_trail (second.trail),
    .ahead_trail  (ahead.trail),
    .ahead_pair   (ahead.pair),
    .ahead_read   (ahead.read),
    .ahead_write  (ahead.write),
    .ahead_floor  (ahead.floor),
    .pace_en      (pace_en),
    .pace_seq     (pace_seq)
);
