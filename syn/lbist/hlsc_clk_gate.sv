// Clock gate mapped onto the ASAP7 integrated clock-gate cell.
module hlsc_clk_gate (
    input  logic clk,
    input  logic en,
    output logic gclk
);

  // The cell's test enable is tied low because the block drives its CUT's clock itself in
  // every test mode, through en.
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk),
      .ENA (en),
      .SE  (1'b0),
      .GCLK(gclk)
  );

endmodule
