// Latch-based clock gate, behavioural model for simulation and lint.
module hlsc_clk_gate (
    input  logic clk,
    input  logic en,
    output logic gclk
);

  logic en_latched;

  // The latch is open while clk is low, so en may change at any rising edge without a glitch
  always_latch begin
    if (!clk) begin
      en_latched = en;
    end
  end

  assign gclk = clk & en_latched;

endmodule
