// Assertions on the pace limit's schedule, its decision and the records it lets through.
module hlsc_lead_pace_chk
  import hlsc_pkg::*;
  import hlsc_lead_pace_ref_pkg::*;
#(
    parameter int unsigned CNT_W = 9
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  lockstep,
    input logic                  lockstep_next,
    input logic                  halting,
    input logic                  replay,
    input logic                  replay_q,
    input logic                  replay_next,
    input logic      [LAT_W-1:0] latency,
    input logic      [      1:0] rec_valid,
    input rec_kind_e [      1:0] rec_kind,
    input logic      [      1:0] rec_laf,
    input logic      [      1:0] rec_evt,
    input logic      [SEQ_W-1:0] last_seq,
    input logic                  youngest_wfi,
    input logic                  lines_seen,
    input logic      [CNT_W-1:0] sched_trail,
    input logic      [CNT_W-1:0] sched_next,
    input logic      [CNT_W-1:0] sched_read,
    input logic      [CNT_W-1:0] sched_write,
    input logic      [CNT_W-1:0] sched_floor,
    input logic                  pace_en,
    input logic      [SEQ_W-1:0] pace_seq
);

  localparam ref_t CAP = ref_t'((1 << CNT_W) - 1);

  if (CNT_W + 2 > REF_W) begin : g_width
    $error("hlsc_lead_pace_chk: CNT_W %0d is too wide for the reference", CNT_W);
  end

  // REFERENCE SCHEDULE
  ref_sched_t sched;
  ref_sched_t first;
  ref_sched_t second;
  ref_sched_t ahead;  // after this cycle's records, as the unit stores it
  logic       restart;
  logic       slow_q;  // STATUS.REPLAY of this cycle's records
  logic       fresh_q;

  assign sched = '{
          trail: ref_t'(sched_trail),
          next: ref_t'(sched_next),
          read: ref_t'(sched_read),
          write: ref_t'(sched_write),
          floor: ref_t'(sched_floor)
      };
  assign restart = halting || !lockstep;
  assign first = rec_valid[0] ? place(sched, port_rec(rec_kind[0], rec_laf[0], rec_evt[0]), slow_q) :
      sched;
  assign second = rec_valid[1] ? place(first, port_rec(rec_kind[1], rec_laf[1], rec_evt[1]),
                                       slow_q) : first;
  assign ahead = restart ? '0 : shift_sched(second, CAP);

  // RECOMPUTED DECISION
  logic     wfi_next;
  logic     fresh_next;
  logic     trap_next;
  ref_fit_t next_fit;

  assign wfi_next   = youngest_is_wfi(rec_valid, rec_kind, youngest_wfi);
  assign fresh_next = halting || (fresh_q && !rec_valid[0]);
  assign trap_next  = lines_seen || replay || halting || wfi_next;
  assign next_fit   = fit(ahead, replay_next, latency, wfi_next, fresh_next, trap_next);

  logic             expect_valid_q;
  ref_sched_t       expect_sched_q;
  logic             expect_en_q;
  logic [SEQ_W-1:0] expect_seq_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slow_q         <= 1'b0;
      fresh_q        <= 1'b1;
      expect_valid_q <= 1'b0;
      expect_sched_q <= '0;
      expect_en_q    <= 1'b0;
      expect_seq_q   <= '0;
    end else begin
      slow_q         <= replay_next;
      fresh_q        <= fresh_next;
      expect_valid_q <= 1'b1;
      expect_sched_q <= ahead;
      expect_en_q    <= lockstep_next && !(next_fit.single_ok && next_fit.pair_ok);
      expect_seq_q   <= next_fit.single_ok ? last_seq + 1'b1 : last_seq;
    end
  end

  // SCHEDULE AND FENCE
  a_schedule :
  assert property (@(posedge clk) disable iff (!rst_n) sched == expect_sched_q);

  a_decision :
  assert property (@(posedge clk) disable iff (!rst_n)
      expect_valid_q |-> pace_en == expect_en_q && (!pace_en || pace_seq == expect_seq_q));

  // Two records at most share a trailing cycle
  a_next_after_trail :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched.next == sched.trail || sched.next == sched.trail + 1'b1);

  a_floor_after_trail :
  assert property (@(posedge clk) disable iff (!rst_n) sched.floor <= sched.trail + 1'b1);

  a_read_before_trail :
  assert property (@(posedge clk) disable iff (!rst_n) sched.read <= sched.trail);

  // The recovery sequencer raises the replay only in the cycle after a rollback's halt and
  // lowers it only after replay_end, so the flag of the cycle before is exact outside a halt
  a_replay_known :
  assert property (@(posedge clk) disable iff (!rst_n) !halting |-> replay_q == replay);

  a_open_in_split :
  assert property (@(posedge clk) disable iff (!rst_n) !lockstep |-> !pace_en);

  // COUNTERS
  // A value is stored one cycle on, so CAP itself still fits below the ceiling
  a_no_saturation :
  assert property (@(posedge clk) disable iff (!rst_n)
      lockstep && !halting |-> second.trail <= CAP && second.read <= CAP &&
      second.write <= CAP && second.floor <= CAP);

  // RECORDS LET THROUGH
  // Slot 0 is admitted by a limit at lead_last + 1 and slot 1 only by an open limit
  logic [SEQ_W-1:0] first_seq;

  assign first_seq = rec_valid[1] ? last_seq - 1'b1 : last_seq;

  a_first_on_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      lockstep && !halting && rec_valid[0] && (!pace_en || pace_seq == first_seq) |->
      first.trail < ref_t'(latency));

  a_second_on_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      lockstep && !halting && rec_valid[1] && !pace_en |-> second.trail < ref_t'(latency));

endmodule
