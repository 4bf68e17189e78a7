// Rollback time with cores that halt in time, and the replay idle count at a port hold, as
// proved on the unit.
module hlsc_recovery_proof_chk
  import hlsc_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     fm_rollback,
    input logic                     fm_safe,
    input logic                     resync_req,
    input logic                     lead_halt_req,
    input logic                     trail_halt_req,
    input logic                     lead_halted,
    input logic                     trail_halted,
    input logic [1:0]               lead_sl_valid,
    input logic [1:0][SL_IDX_W-1:0] lead_sl_idx,
    input logic [1:0]               trail_sl_valid,
    input logic [1:0][SL_IDX_W-1:0] trail_sl_idx,
    input logic                     port_read_wait,
    input logic [5:0]               held_cnt,  // log2 of 64 bits, the replay bound
    input logic                     replay_stuck
);

  localparam int unsigned DECIDE_BOUND = 2;  // fault to both halt requests
  localparam int unsigned HALT_BOUND = 16;  // halt request to halted, of both cores
  localparam int unsigned FLUSH_BOUND = 3;  // both halted to the first load cycle
  localparam int unsigned LOAD_CYCLES = 21;
  // The fault reaches the fault manager one cycle before its rollback decision
  localparam int unsigned TOTAL_BOUND = DECIDE_BOUND + HALT_BOUND + FLUSH_BOUND + LOAD_CYCLES - 1;

  typedef logic [6:0] age_t;

  // TRACKED ROLLBACK
  // A rollback decided while neither core is halted nor requested to halt is followed until
  // both halt requests fall. It is dropped when a core is slower than HALT_BOUND, or when
  // the safe state or a resync request comes in its way.
  logic watching_q;
  age_t since_q;  // cycles since the decision
  age_t halt_age_q;  // cycles since the halt requests rose
  age_t both_age_q;  // cycles since both cores were first halted
  logic both_seen_q;
  logic [4:0] load_count_q;  // load cycles seen
  logic both_halted;
  logic late_core;

  assign both_halted = lead_halted && trail_halted;
  assign late_core   = lead_halt_req && !both_halted && halt_age_q >= age_t'(HALT_BOUND);

  always_ff @(posedge clk) begin
    if (!rst_n || !lead_halt_req) halt_age_q <= '0;
    else if (halt_age_q != '1) halt_age_q <= halt_age_q + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watching_q <= 1'b0;
    end else if (!watching_q) begin
      if (fm_rollback && !fm_safe && !resync_req && !lead_halt_req && !lead_halted && !trail_halted) begin
        watching_q   <= 1'b1;
        since_q      <= age_t'(1);
        both_seen_q  <= 1'b0;
        both_age_q   <= '0;
        load_count_q <= '0;
      end
    end else begin
      if (since_q != '1) since_q <= since_q + 1'b1;
      if (both_halted) both_seen_q <= 1'b1;
      if (both_seen_q || both_halted) both_age_q <= both_age_q + 1'b1;
      if (lead_sl_valid[0]) load_count_q <= load_count_q + 1'b1;
      if ((since_q > age_t'(1) && !lead_halt_req) || fm_safe || resync_req || late_core) begin
        watching_q <= 1'b0;
      end
    end
  end

  logic watched;

  assign watched = watching_q && !fm_safe && !resync_req && !late_core;

  // HALT
  a_same_requests :
  assert property (@(posedge clk) disable iff (!rst_n) watched |-> lead_halt_req == trail_halt_req);

  a_halt_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      watched && since_q == age_t'(DECIDE_BOUND - 1) |-> lead_halt_req);

  // STATE LOAD
  a_load_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      watched && both_seen_q && both_age_q >= age_t'(FLUSH_BOUND) && load_count_q == '0 |->
      lead_sl_valid[0]);

  a_load_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      watched && load_count_q != '0 && load_count_q < 5'(LOAD_CYCLES) |-> lead_sl_valid[0]);

  a_load_pairs :
  assert property (@(posedge clk) disable iff (!rst_n)
      watched && lead_sl_valid[0] |->
      lead_sl_valid == trail_sl_valid && lead_sl_idx == trail_sl_idx &&
      lead_sl_valid[1] == (load_count_q < 5'(LOAD_CYCLES - 1)));

  a_load_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      watched && load_count_q >= 5'(LOAD_CYCLES) |-> !lead_sl_valid[0]);

  a_resume :
  assert property (@(posedge clk) disable iff (!rst_n)
      watched && load_count_q >= 5'(LOAD_CYCLES) |-> !lead_halt_req);

  // TOTAL
  a_total :
  assert property (@(posedge clk) disable iff (!rst_n)
      watched && since_q >= age_t'(TOTAL_BOUND) |-> !lead_halt_req);

  // REPLAY IDLE COUNT
  // A cycle in which the lead waits at its read or write port is not counted and ends the
  // run, so the count never exceeds the cycles since the last such cycle, and the count
  // never ends the replay in such a cycle.
  age_t since_hold_q;  // cycles since the last port hold, saturating

  always_ff @(posedge clk) begin
    if (!rst_n) since_hold_q <= '1;
    else if (port_read_wait) since_hold_q <= '0;
    else if (since_hold_q != '1) since_hold_q <= since_hold_q + 1'b1;
  end

  a_port_hold_count :
  assert property (@(posedge clk) disable iff (!rst_n) age_t'(held_cnt) <= since_hold_q);

  a_port_hold_no_stuck :
  assert property (@(posedge clk) disable iff (!rst_n) port_read_wait |-> !replay_stuck);

endmodule
