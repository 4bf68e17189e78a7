// Assertions on the MISR, the completeness count and the complementary result.
module hlsc_lbist_misr_chk
  import hlsc_lbist_pkg::*;
#(
    parameter int unsigned MISR_W = 32
) (
    input logic                clk,
    input logic                rst_n,
    input logic                init,
    input logic                sample,
    input logic                freeze,
    input logic                decide,
    input logic                aborted,
    input logic                count_complete,
    input logic                match_a,
    input logic                match_b,
    input logic   [MISR_W-1:0] misr,
    input logic   [       1:0] result,
    input cause_e              cause
);

  a_result_pair :
  assert property (@(posedge clk) disable iff (!rst_n) result inside {RESULT_PASS, RESULT_FAIL});

  a_pass_only_with_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
    (result == RESULT_PASS) == (cause == CAUSE_PASS));

  a_cause_legal :
  assert property (@(posedge clk) disable iff (!rst_n) cause != cause_e'(3'd7));

  a_misr_moves_on_samples :
  assert property (@(posedge clk) disable iff (!rst_n) !sample && !init |=> $stable(misr));

  a_init_running :
  assert property (@(posedge clk) disable iff (!rst_n)
    init |=> result == RESULT_FAIL && cause == CAUSE_RUNNING && misr == '1);

  a_outcome_only_at_decide :
  assert property (@(posedge clk) disable iff (!rst_n) !init && !decide |=> $stable(
      result
  ) && $stable(
      cause
  ));

  a_outcome_written :
  assert property (@(posedge clk) disable iff (!rst_n)
    decide |=> !(cause inside {CAUSE_NONE, CAUSE_RUNNING}));

  a_pass_needs_both :
  assert property (@(posedge clk) disable iff (!rst_n) decide ##1 result == RESULT_PASS |-> $past(
      match_a && match_b && count_complete && !aborted
  ));

  // Causes rank ABORT, INCOMPLETE, DISAGREE, MISMATCH
  a_abort_wins :
  assert property (@(posedge clk) disable iff (!rst_n) decide && aborted |=> cause == CAUSE_ABORT);

  a_incomplete_next :
  assert property (@(posedge clk) disable iff (!rst_n)
    decide && !aborted && !count_complete |=> cause == CAUSE_INCOMPLETE);

  a_disagree_next :
  assert property (@(posedge clk) disable iff (!rst_n)
    decide && !aborted && count_complete && match_a != match_b |=> cause == CAUSE_DISAGREE);

  a_mismatch_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    decide && !aborted && count_complete && !match_a && !match_b |=> cause == CAUSE_MISMATCH);

  a_no_sample_at_compare :
  assert property (@(posedge clk) disable iff (!rst_n) freeze || decide |-> !sample);

endmodule
