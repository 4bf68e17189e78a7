// Assertions on the fault manager's decisions.
module hlsc_fault_mgr_chk
  import hlsc_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input mode_e                              mode,
    input logic                               safe,
    input logic                               rollback,
    input logic                               busy,
    input logic  [NUM_FSRC-1:0]               hit,
    input logic  [NUM_FSRC-1:0][BUCKET_W-1:0] bucket,
    input logic                               ff_valid,
    input logic                               ff_clear
);

  // SAFE STATE
  a_safe_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) safe |=> safe);

  a_halt_timeout_safe :
  assert property (@(posedge clk) disable iff (!rst_n) hit[FSRC_HALTTO] |=> safe);

  // ROLLBACK REQUESTS
  // The request is registered, so the mode of the decision cycle is the one before it
  a_rollback_mode :
  assert property (@(posedge clk) disable iff (!rst_n) rollback |-> $past(mode) == MODE_ROLLBACK);

  a_rollback_not_safe :
  assert property (@(posedge clk) disable iff (!rst_n) rollback |-> !safe);

  a_rollback_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rollback |=> !rollback);

  // One request until the recovery is busy with it
  logic requested_q;

  always_ff @(posedge clk) begin
    if (!rst_n) requested_q <= 1'b0;
    else requested_q <= (requested_q || rollback) && !busy && !safe;
  end

  a_rollback_once :
  assert property (@(posedge clk) disable iff (!rst_n) requested_q |-> !rollback);

  a_rollback_has_cause :
  assert property (@(posedge clk) disable iff (!rst_n) rollback |-> $past(
      |(hit & ~(NUM_FSRC'(1) << FSRC_WRERR))
  ));

  a_write_error_only_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
    (hit == (NUM_FSRC'(1) << FSRC_WRERR)) && !safe |=> !rollback && !safe);

  // BUCKETS
  for (genvar src = 0; src < NUM_FSRC; src++) begin : g_bucket
    a_bucket_step :
    assert property (@(posedge clk) disable iff (!rst_n) ##1 (bucket[src] == $past(
        bucket[src]
    ) || bucket[src] == $past(
        bucket[src]
    ) + BUCKET_W'(1) || bucket[src] == $past(
        bucket[src]
    ) - BUCKET_W'(1)));

    a_bucket_rises_on_fault :
    assert property (@(posedge clk) disable iff (!rst_n) bucket[src] > $past(
        bucket[src]
    ) |-> $past(
        hit[src]
    ));
  end

  // FIRST FAULT
  a_first_fault_kept :
  assert property (@(posedge clk) disable iff (!rst_n) ff_valid && !ff_clear |=> ff_valid);

  a_first_fault_recorded :
  assert property (@(posedge clk) disable iff (!rst_n) |hit |=> ff_valid);

  // MODE USE
  // A fault in the last cycle of a resync drain is decided in the first cycle of its halt,
  // when busy has just risen. The recovery checker asserts that this halt becomes a rollback.
  a_busy_only_in_lockstep :
  assert property (@(posedge clk) disable iff (!rst_n) rollback |-> !$past(busy));

endmodule
