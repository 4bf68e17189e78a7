// Assertions on the event log's bound and on the match window of a replay.
module hlsc_irq_log_chk
  import hlsc_pkg::*;
#(
    // Same name as the package size it defaults to
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned EVT_DEPTH = hlsc_pkg::EVT_DEPTH,
    /* verilator lint_on VARHIDDEN */
    parameter int unsigned PTR_W     = $clog2(EVT_DEPTH) + 1,
    parameter int unsigned WINDOW    = 3
) (
    input logic                  clk,
    input logic                  rst_n,
    input hlsc_evt_t             log_q   [EVT_DEPTH],
    input hlsc_evt_t             window_q[   WINDOW],
    input logic      [PTR_W-1:0] mptr_q,
    input logic      [PTR_W-1:0] tail_q,
    input logic                  replay_q,
    input logic                  overflow
);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !overflow);

  // The flops in front of the match must hold the entries at the match pointer
  for (genvar k = 0; k < WINDOW; k++) begin : g_window
    a_window_copy :
    assert property (@(posedge clk) disable iff (!rst_n)
        replay_q && (mptr_q + PTR_W'(k)) != tail_q |->
        window_q[k] == log_q[mptr_q[PTR_W-2:0] + (PTR_W-1)'(k)]);
  end

endmodule
