// Assertions on the run sequencer, its start and abort handshakes and the exit sequence.
module hlsc_lbist_ctrl_chk
  import hlsc_lbist_pkg::*;
#(
    parameter int unsigned CHAIN_LEN      = 128,
    parameter int unsigned CUT_RST_CYCLES = 16
) (
    input logic                       clk,
    input logic                       rst_n,
    input seq_state_e                 state,
    input logic                       start_req,
    input logic                       abort_req,
    input logic                       busy,
    input logic                       run_active,
    input logic                       done,
    input logic                       keyon_run,
    input logic                       ate_mode,
    input logic                       cut_test_mode,
    input logic                       cut_rst_n,
    input logic       [PATTERN_W-1:0] progress,
    input logic       [PATTERN_W-1:0] patterns,
    input logic       [         31:0] shift_count,
    input window_e                    window_part,
    input logic                       init,
    input logic                       freeze,
    input logic                       decide
);

  logic pre_exit;
  logic in_exit;

  assign pre_exit = state inside {SEQ_START, SEQ_INIT, SEQ_LOAD, SEQ_SETTLE_IN, SEQ_CAPTURE,
                                  SEQ_SETTLE_OUT};
  assign in_exit = state inside {SEQ_EXIT_SETTLE, SEQ_EXIT_RESET};

  // LEGAL STATE
  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    state inside {SEQ_BOOT, SEQ_IDLE, SEQ_START, SEQ_INIT, SEQ_LOAD, SEQ_SETTLE_IN, SEQ_CAPTURE,
                  SEQ_SETTLE_OUT, SEQ_EXIT_SETTLE, SEQ_EXIT_RESET, SEQ_ATE});

  a_boot_once :
  assert property (@(posedge clk) disable iff (!rst_n) state == SEQ_BOOT |=> state != SEQ_BOOT);

  a_mission_or_ate :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ate_mode |-> !(state inside {SEQ_IDLE, SEQ_START})) and
    (!ate_mode |-> state != SEQ_ATE));

  // The last shift edge of a load takes the count to CHAIN_LEN, or to 0 when CHAIN_LEN is a
  // power of two, and the count holds there until the next load.
  a_shift_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    (state == SEQ_LOAD) ? shift_count < CHAIN_LEN : shift_count <= CHAIN_LEN);

  a_progress_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    run_active && state != SEQ_START |-> progress <= patterns);

  a_window_only_in_ate :
  assert property (@(posedge clk) disable iff (!rst_n) window_part != WIN_MASK |-> state == SEQ_ATE);

  // START AND ABORT HANDSHAKES
  a_start_when_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    start_req |-> !busy && !ate_mode && state == SEQ_IDLE);

  a_start_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    start_req |=> state == SEQ_START && busy && run_active && init);

  a_abort_in_run :
  assert property (@(posedge clk) disable iff (!rst_n) abort_req |-> busy && run_active && !decide);

  a_start_abort_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(start_req && abort_req));

  a_abort_exits :
  assert property (@(posedge clk) disable iff (!rst_n)
    abort_req ##1 pre_exit |=> state == SEQ_EXIT_SETTLE);

  // A run goes to the exit sequence after its last load, or two cycles after an abort's
  // access, whatever step it is in.
  a_exit_from_run :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n && pre_exit
  ) && state == SEQ_EXIT_SETTLE |-> $past(
      state == SEQ_LOAD
  ) || $past(
      abort_req, 2
  ));

  a_abort_in_exit_runs_on :
  assert property (@(posedge clk) disable iff (!rst_n)
    abort_req && state == SEQ_EXIT_RESET |=> state == SEQ_EXIT_RESET);

  // EXIT SEQUENCE
  a_exit_reset_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    state == SEQ_EXIT_SETTLE ##1 state == SEQ_EXIT_RESET |->
      (state == SEQ_EXIT_RESET) [* CUT_RST_CYCLES + 1] ##1 state != SEQ_EXIT_RESET);

  a_cut_reset_only_in_exit :
  assert property (@(posedge clk) disable iff (!rst_n)
    !cut_rst_n |-> state inside {SEQ_BOOT, SEQ_EXIT_SETTLE, SEQ_EXIT_RESET});

  a_cut_reset_in_exit_reset :
  assert property (@(posedge clk) disable iff (!rst_n) state == SEQ_EXIT_RESET |-> !cut_rst_n);

  a_test_mode_low_in_mission :
  assert property (@(posedge clk) disable iff (!rst_n)
    !cut_test_mode |-> !ate_mode && state inside {SEQ_IDLE, SEQ_START, SEQ_EXIT_RESET});

  a_test_mode_falls_under_reset :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      cut_test_mode
  ) |-> state == SEQ_EXIT_RESET && !cut_rst_n ##1 cut_rst_n);

  a_test_mode_in_run :
  assert property (@(posedge clk) disable iff (!rst_n)
    (pre_exit && state != SEQ_START) || state == SEQ_EXIT_SETTLE |-> cut_test_mode);

  // BUSY
  a_busy_in_run_and_exit :
  assert property (@(posedge clk) disable iff (!rst_n) busy == (pre_exit || in_exit));

  // Taken as 0 in reset, because a reset clears BUSY without releasing the CUT
  logic busy_before;

  always_ff @(posedge clk) begin
    busy_before <= rst_n && busy;
  end

  a_busy_falls_with_release :
  assert property (@(posedge clk) disable iff (!rst_n) busy_before && !busy |-> $rose(cut_rst_n));

  // RUN END
  a_freeze_then_decide :
  assert property (@(posedge clk) disable iff (!rst_n) freeze |=> decide);

  a_decide_in_run :
  assert property (@(posedge clk) disable iff (!rst_n)
    decide |-> run_active && state == SEQ_EXIT_RESET && busy);

  a_outcome_with_release :
  assert property (@(posedge clk) disable iff (!rst_n) decide |=> !busy && done && cut_rst_n);

  a_done_rises_after_decide :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(done) |-> $past(decide));

  a_done_clears_at_init :
  assert property (@(posedge clk) disable iff (!rst_n) init |=> !done);

  // STATUS.KEYON
  a_keyon_set_at_init :
  assert property (@(posedge clk) disable iff (!rst_n) init |=> keyon_run == ($past(
      state
  ) == SEQ_BOOT));

  a_keyon_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !init |=> $stable(keyon_run));

endmodule
