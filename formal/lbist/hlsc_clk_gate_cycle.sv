// Cycle model of the CUT clock gate for the proofs, high in every cycle that ends with a CUT edge.
module hlsc_clk_gate (
    input  logic clk,
    input  logic en,
    output logic gclk
);

  // The latch passes the enable flop to the edge that ends its cycle, so the edge at E(n)
  // happens exactly when the enable holds 1 in cycle n. The proofs step on clk alone and
  // cannot see the low phase in which the latch is open.
  assign gclk = en;

  logic unused_clk;
  assign unused_clk = clk;

endmodule
