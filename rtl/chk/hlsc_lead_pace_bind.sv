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
    .rec_kind     (rec_kind),
    .rec_laf      (rec_laf),
    .rec_evt      (rec_evt),
    .last_seq     (last_seq),
    .youngest_wfi (youngest_wfi),
    .lines_seen   (lines_seen),
    .sched_trail  (sched.trail),
    .sched_next   (sched.next),
    .sched_read   (sched.read),
    .sched_write  (sched.write),
    .sched_floor  (sched.floor),
    .pace_en      (pace_en),
    .pace_seq     (pace_seq)
);
