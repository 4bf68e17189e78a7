// Assertions on the use of a one-write one-read RAM.
module hlsc_ram_1r1w_chk #(
    parameter int unsigned DEPTH
) (
    input logic                     clk,
    input logic                     we,
    input logic [$clog2(DEPTH)-1:0] waddr,
    input logic                     re,
    input logic [$clog2(DEPTH)-1:0] raddr
);

  // The RAM has no reset, so these compare with === and stay quiet while the
  // controls are still unknown before the owner leaves reset.

  a_no_read_during_write :
  assert property (@(posedge clk) (we === 1'b1 && re === 1'b1) |-> waddr !== raddr);

  a_write_in_range :
  assert property (@(posedge clk) we === 1'b1 |-> 32'(waddr) < DEPTH);

  a_read_in_range :
  assert property (@(posedge clk) re === 1'b1 |-> 32'(raddr) < DEPTH);

  c_read_and_write :
  cover property (@(posedge clk) we === 1'b1 && re === 1'b1);

endmodule
