// Assertions on the scan-out flops, the valid-tag pipeline and the tester scan-out.
module hlsc_lbist_compact_chk #(
    parameter int unsigned CHAINS   = 64,
    parameter int unsigned CHANNELS = 4
) (
    input logic                clk,
    input logic                rst_n,
    input logic                lbist,
    input logic                compressed,
    input logic                shift_edge,
    input logic [  CHAINS-1:0] mask,
    input logic [  CHAINS-1:0] so,
    input logic                so_tag,
    input logic                line_tag,
    input logic [CHANNELS-1:0] ate_so
);

  a_tag_needs_edge :
  assert property (@(posedge clk) disable iff (!rst_n) so_tag |-> $past(shift_edge));

  a_tag_pipeline :
  assert property (@(posedge clk) disable iff (!rst_n) so_tag |=> line_tag);

  a_tag_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n) !so_tag |=> !line_tag);

  a_so_holds_between_edges :
  assert property (@(posedge clk) disable iff (!rst_n) !shift_edge |=> $stable(so));

  a_masked_chains_zero :
  assert property (@(posedge clk) disable iff (!rst_n) shift_edge |=> (so & $past(mask)) == '0);

  a_ate_so_quiet_in_lbist :
  assert property (@(posedge clk) disable iff (!rst_n) lbist |-> ate_so == '0);

  a_ate_so_only_tagged :
  assert property (@(posedge clk) disable iff (!rst_n) compressed && !line_tag |=> ate_so == '0);

endmodule
