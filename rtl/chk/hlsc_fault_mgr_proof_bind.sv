// Binding of the fault manager proof properties.
bind hlsc_fault_mgr hlsc_fault_mgr_proof_chk u_fault_mgr_proof_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .cmp_valid (cmp_fault.valid),
    .cmp_src   (cmp_fault.info.src),
    .repl_valid(repl_fault.valid),
    .repl_src  (repl_fault.info.src),
    .rcv_valid (rcv_fault.valid),
    .rcv_src   (rcv_fault.info.src),
    .rollback  (fm.rollback),
    .safe      (fm.safe),
    .busy      (rcv.busy),
    .rcv_safe  (rcv.safe)
);
