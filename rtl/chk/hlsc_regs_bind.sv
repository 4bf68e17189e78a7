// Binds the register file's assertions.
bind hlsc_regs hlsc_regs_chk u_regs_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .psel       (apb_psel),
    .penable    (apb_penable),
    .pwrite     (apb_pwrite),
    .pready     (apb_pready),
    .pslverr    (apb_pslverr),
    .prdata     (apb_prdata),
    .mode_act   (mode_act_q),
    .mode_req   (mode_req_q),
    .latency_act(latency_act_q),
    .latency_req(latency_req_q),
    .wr_timeout (wr_timeout_q),
    .resync     (resync_q),
    .resync_ack (ctl.resync_ack),
    .safe       (fm.safe)
);
