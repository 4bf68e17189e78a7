// Testbench at a small parameter set of the block, with chains of 3 cells.
module hlsc_lbist_tb_small;

  hlsc_lbist_tb_top #(
      .CHAINS        (4),
      .CHAIN_LEN     (3),
      .CHANNELS      (2),
      .PRPG_W        (8),
      .MISR_W        (8),
      .CUT_RST_CYCLES(2)
  ) u_bench ();

endmodule
