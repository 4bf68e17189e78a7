// Binds the register file's assertions.
bind hlsc_lbist_regs hlsc_lbist_regs_chk #(
    .CHAINS       (CHAINS),
    .PRPG_W       (PRPG_W),
    .MISR_W       (MISR_W),
    .SE_SETTLE_MIN(SE_SETTLE_MIN)
) u_regs_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .psel          (apb_psel),
    .penable       (apb_penable),
    .pwrite        (apb_pwrite),
    .pready        (apb_pready),
    .pslverr       (apb_pslverr),
    .prdata        (apb_prdata),
    .start_req     (cmd.start_req),
    .abort_req     (cmd.abort_req),
    .busy          (cmd.busy),
    .run_active    (cmd.run_active),
    .run_end       (cmd.run_end),
    .ate_mode      (cmd.ate_mode),
    .se_settle     (se_settle_q),
    .patterns      (patterns_q),
    .seed          (seed_q),
    .expected      (expect_q),
    .chain_mask    (chain_mask_q),
    .shift_div_code(shift_div_code_q),
    .two_pulses    (two_pulses_q),
    .irq_pending   (irq_status_q & irq_enable_q),
    .irq           (irq)
);
