// Binding of the record FIFO proof properties.
bind hlsc_rec_fifo hlsc_rec_fifo_proof_chk u_rec_fifo_proof_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .mode      (cfg.cfg.mode),
    .flush     (rcv.flush),
    .seq_load  (rcv.seq_load),
    .wr_valid  (wr.valid),
    .wr_rec    (wr.rec),
    .head_valid(head.valid),
    .head_rec  (head.rec),
    .head_pop  (head.pop),
    .head_count(head.count)
);
