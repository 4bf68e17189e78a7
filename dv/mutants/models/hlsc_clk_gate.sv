// Cycle model of the clock gate for the mutant equivalence proofs.
module hlsc_clk_gate (
    input  logic clk,
    input  logic en,
    output logic gclk
);

  // The proofs step on clk alone and cannot see the low phase in which the latch is open.
  // The gated clock has an edge exactly in the cycles in which en holds 1, so two designs
  // whose enables agree in every cycle have the same gated clock.
  assign gclk = en;

  logic unused_clk;
  assign unused_clk = clk;

endmodule
