// Binds the record FIFO checker into every FIFO instance.
bind hlsc_rec_fifo hlsc_rec_fifo_chk #(
    .STAGE_DEPTH(STAGE_DEPTH),
    .STAGE_CNT_W(STAGE_CNT_W),
    .RAM_CNT_W  (RAM_CNT_W),
    .PTR_W      (PTR_W),
    .BANK_ADDR_W(BANK_ADDR_W)
) u_rec_fifo_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .mode      (cfg.cfg.mode),
    .flush     (rcv.flush),
    .seq_load  (rcv.seq_load),
    .seq_value (rcv.seq_value),
    .wr_valid  (wr.valid),
    .wr_rec    (wr.rec),
    .head_valid(head.valid),
    .head_rec  (head.rec),
    .head_pop  (head.pop),
    .head_count(head.count),
    .in_valid  (in_valid),
    .in_count  (in_count),
    .pop_count (pop_count),
    .near_count(near_count),
    .ram_count (ram_count_q),
    .read_ptr  (read_ptr_q),
    .write_ptr (write_ptr_q),
    .bank_we   (bank_we),
    .bank_waddr(bank_waddr),
    .bank_re   (bank_re),
    .bank_raddr(bank_raddr)
);
