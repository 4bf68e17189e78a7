// Assertions that the PRPG and the scan-in flops move only at shift edges, init and window cycles.
module hlsc_lbist_decomp_chk #(
    parameter int unsigned CHAINS   = 64,
    parameter int unsigned CHANNELS = 4,
    parameter int unsigned PRPG_W   = 32
) (
    input logic              clk,
    input logic              rst_n,
    input logic              lbist,
    input logic              bypass,
    input logic              init,
    input logic              window_mask,
    input logic              window_step,
    input logic              shift_edge,
    input logic [PRPG_W-1:0] seed,
    input logic [PRPG_W-1:0] prpg,
    input logic [CHAINS-1:0] cut_si
);

  a_seed_loaded :
  assert property (@(posedge clk) disable iff (!rst_n) init |=> prpg == $past(seed));

  // A Galois register with a nonzero state and no input never reaches zero
  a_prpg_never_zero_in_run :
  assert property (@(posedge clk) disable iff (!rst_n) lbist && !init && prpg != '0 |=> prpg != '0);

  a_prpg_moves_at_edges :
  assert property (@(posedge clk) disable iff (!rst_n) lbist && !init && !shift_edge |=> $stable(
      prpg
  ));

  a_si_moves_at_edges :
  assert property (@(posedge clk) disable iff (!rst_n)
    !bypass && !init && !shift_edge && !window_step |=> $stable(
      cut_si
  ));

  // Every scan-in flop but the head of a long chain is a link in bypass
  localparam int unsigned GROUP = CHAINS / CHANNELS;

  logic [CHAINS-1:0] links;

  for (genvar c = 0; c < CHAINS; c++) begin : g_links
    assign links[c] = c % GROUP != 0;
  end

  a_links_move_at_shift_edges :
  assert property (@(posedge clk) disable iff (!rst_n) bypass && !shift_edge |=> $stable(
      cut_si & links
  ));

  a_window_parts_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(window_mask && window_step));

  a_window_only_in_ate :
  assert property (@(posedge clk) disable iff (!rst_n) lbist |-> !window_mask && !window_step);

endmodule
