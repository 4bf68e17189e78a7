// Binds the commit-trace ingress checker into both trace_in instances.
bind hlsc_trace_in hlsc_trace_in_chk #(
    .IS_LEAD(IS_LEAD)
) u_trace_in_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .cmt_valid    (cmt_valid),
    .cmt_insn     (cmt_insn),
    .cmt_st_we    (cmt_st_we),
    .cmt_trap     (cmt_trap),
    .seq_load     (rcv.seq_load),
    .seq_value    (rcv.seq_value),
    .now          (timebase.now),
    .rec_valid    (rec.valid),
    .rec          (rec.rec),
    .last_seq     (rec.last_seq),
    .peek_last_seq(rec.peek_last_seq),
    .peek_valid   (rec.peek_valid),
    .peek_rec     (rec.peek_rec)
);
