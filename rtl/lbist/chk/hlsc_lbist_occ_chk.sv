// Assertions on the CUT clock enable and scan enable in each sequencer state and in the ATE states.
module hlsc_lbist_occ_chk
  import hlsc_lbist_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input seq_state_e                   state,
    input logic                         clk_en,
    input logic                         cut_se,
    input logic       [DIV_COUNT_W-1:0] div,
    input logic       [DIV_COUNT_W-1:0] div_mask,
    input logic       [   SETTLE_W-1:0] timer,
    input logic       [   SETTLE_W-1:0] se_settle,
    input logic                         two_pulses,
    input logic                         compressed,
    input logic                         bypass,
    input logic                         window_shift,
    input logic                         ate_se,
    input logic                         ate_capture
);

  // RUN STATES
  a_clock_stopped_in_settle :
  assert property (@(posedge clk) disable iff (!rst_n)
    state inside {SEQ_INIT, SEQ_SETTLE_IN, SEQ_SETTLE_OUT, SEQ_EXIT_SETTLE} |-> !clk_en);

  a_clock_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    state inside {SEQ_BOOT, SEQ_IDLE, SEQ_START, SEQ_EXIT_RESET} |-> clk_en && !cut_se);

  a_se_high :
  assert property (@(posedge clk) disable iff (!rst_n)
    state inside {SEQ_INIT, SEQ_LOAD, SEQ_SETTLE_OUT} |-> cut_se);

  a_se_low :
  assert property (@(posedge clk) disable iff (!rst_n)
    state inside {SEQ_SETTLE_IN, SEQ_CAPTURE, SEQ_EXIT_SETTLE} |-> !cut_se);

  a_shift_in_last_slot_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
    state == SEQ_LOAD |-> clk_en == (div == div_mask));

  a_capture_pulses :
  assert property (@(posedge clk) disable iff (!rst_n) state == SEQ_CAPTURE |-> clk_en);

  a_one_capture :
  assert property (@(posedge clk) disable iff (!rst_n)
    state != SEQ_CAPTURE ##1 state == SEQ_CAPTURE && !two_pulses |=> state != SEQ_CAPTURE);

  // An abort whose access is the cycle before the first pulse ends the run after that pulse.
  // The sequencer's checker ties every exit from a run to an abort or the last load.
  a_two_captures :
  assert property (@(posedge clk) disable iff (!rst_n)
    state != SEQ_CAPTURE ##1 state == SEQ_CAPTURE && two_pulses |=>
      (state == SEQ_CAPTURE ##1 state != SEQ_CAPTURE) or state == SEQ_EXIT_SETTLE);

  a_settle_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    state inside {SEQ_SETTLE_IN, SEQ_SETTLE_OUT, SEQ_EXIT_SETTLE} |-> timer < se_settle);

  // TESTER ENABLES, TWO CYCLES FROM THE PINS
  a_tester_se :
  assert property (@(posedge clk) disable iff (!rst_n) state == SEQ_ATE && $past(
      state, 2
  ) == SEQ_ATE |-> cut_se == $past(
      ate_se, 2
  ));

  a_tester_capture :
  assert property (@(posedge clk) disable iff (!rst_n) state == SEQ_ATE && $past(
      state, 2
  ) == SEQ_ATE && $past(
      ate_capture && !ate_se, 2
  ) |-> clk_en);

  // In bypass every edge, shift or capture, is one the tester asked for with ate_capture
  a_bypass_edge_on_request :
  assert property (@(posedge clk) disable iff (!rst_n) state == SEQ_ATE && bypass && $past(
      state, 2
  ) == SEQ_ATE |-> clk_en == $past(
      ate_capture, 2
  ));

  a_compressed_edges :
  assert property (@(posedge clk) disable iff (!rst_n) state == SEQ_ATE && compressed && $past(
      state, 2
  ) == SEQ_ATE |-> clk_en == ($past(
      window_shift
  ) || $past(
      ate_capture && !ate_se, 2
  )));

  a_tester_no_capture_in_shift :
  assert property (@(posedge clk) disable iff (!rst_n)
    state == SEQ_ATE && compressed && clk_en && cut_se |-> $past(
      window_shift
  ));

endmodule
