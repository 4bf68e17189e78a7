// Fault manager safe-state and rollback decisions, as proved on the unit.
module hlsc_fault_mgr_proof_chk
  import hlsc_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       cmp_valid,
    input fault_src_e cmp_src,
    input logic       repl_valid,
    input fault_src_e repl_src,
    input logic       rcv_valid,
    input fault_src_e rcv_src,
    input logic       rollback,
    input logic       safe,
    input logic       busy,
    input logic       rcv_safe
);

  logic halt_timeout;

  assign halt_timeout = (cmp_valid && cmp_src == FSRC_HALTTO) ||
      (repl_valid && repl_src == FSRC_HALTTO) || (rcv_valid && rcv_src == FSRC_HALTTO);

  a_safe_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) safe |=> safe);

  a_rollback_not_safe :
  assert property (@(posedge clk) disable iff (!rst_n) !(rollback && safe));

  a_halt_timeout_safe :
  assert property (@(posedge clk) disable iff (!rst_n) halt_timeout |=> safe);

  a_rollback_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rollback |=> !rollback);

  logic requested_q;

  always_ff @(posedge clk) begin
    if (!rst_n) requested_q <= 1'b0;
    else requested_q <= (requested_q || rollback) && !busy && !rcv_safe && !safe;
  end

  a_rollback_once :
  assert property (@(posedge clk) disable iff (!rst_n) requested_q |-> !rollback);

endmodule
