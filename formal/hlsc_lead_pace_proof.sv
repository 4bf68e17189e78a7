// Proof harness for the pace limit's schedule and decision against the reference schedule.
module hlsc_lead_pace_proof
  import hlsc_pkg::*;
  import hlsc_lead_pace_ref_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  lockstep,
    input logic                  lockstep_next,
    input logic                  halting,
    input logic                  replay,
    input logic                  replay_next,
    input logic      [LAT_W-1:0] latency,
    input logic      [      1:0] rec_valid,
    input rec_kind_e [      1:0] rec_kind,
    input logic      [      1:0] rec_laf,
    input logic      [      1:0] rec_evt,
    input logic      [SEQ_W-1:0] last_seq,
    input logic                  youngest_wfi,
    input logic                  lines_seen
);

  localparam int unsigned CNT_W = 9;
  localparam ref_t CAP = ref_t'((1 << CNT_W) - 1);

  // UNIT
  logic             pace_en;
  logic [SEQ_W-1:0] pace_seq;

  hlsc_lead_pace #(
      .CNT_W(CNT_W)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .lockstep     (lockstep),
      .lockstep_next(lockstep_next),
      .halting      (halting),
      .replay       (replay),
      .replay_next  (replay_next),
      .latency      (latency),
      .rec_valid    (rec_valid),
      .rec_kind     (rec_kind),
      .rec_laf      (rec_laf),
      .rec_evt      (rec_evt),
      .last_seq     (last_seq),
      .youngest_wfi (youngest_wfi),
      .lines_seen   (lines_seen),
      .pace_en      (pace_en),
      .pace_seq     (pace_seq)
  );

  // RESET AND INPUTS
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
    assume (!rec_valid[1] || rec_valid[0]);
    for (int s = 0; s < 2; s++) assume (!rec_valid[s] || !rec_laf[s] || rec_kind[s] == KIND_TRAP);
    assume (latency >= LAT_W'(8) && latency <= LAT_W'(256));
  end

  // REFERENCE
  ref_sched_t sched;
  ref_sched_t first;
  ref_sched_t second;
  ref_sched_t ahead;
  logic       restart;
  logic       slow_q;
  logic       fresh_q;
  logic       wfi_next;
  logic       fresh_next;
  logic       trap_next;
  ref_fit_t   next_fit;

  assign sched = '{
          trail: ref_t'(dut.sched.trail),
          next: ref_t'(dut.sched.next),
          read: ref_t'(dut.sched.read),
          write: ref_t'(dut.sched.write),
          floor: ref_t'(dut.sched.floor)
      };
  assign restart = halting || !lockstep;
  assign first = rec_valid[0] ? place(sched, port_rec(rec_kind[0], rec_laf[0], rec_evt[0]), slow_q) :
      sched;
  assign second = rec_valid[1] ? place(first, port_rec(rec_kind[1], rec_laf[1], rec_evt[1]),
                                       slow_q) : first;
  assign ahead = restart ? '0 : shift_sched(second, CAP);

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

  // INVARIANTS
  always_comb begin
    if (started_q && rst_n) begin
      i_next : assert (sched.next == sched.trail || sched.next == sched.trail + 1'b1);
      i_floor : assert (sched.floor <= sched.trail + 1'b1);
      i_read : assert (sched.read <= sched.trail);
      i_fresh : assert (fresh_q == dut.fresh_q);
      i_replay : assert (slow_q == dut.replay_q);
    end
  end

  // PROPERTIES
  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      p_schedule : assert (sched == expect_sched_q);
      p_decision :
      assert (!expect_valid_q || (pace_en == expect_en_q && (!pace_en || pace_seq == expect_seq_q)));
    end
  end

  // TRAFFIC
  ref_fit_t no_trap_fit;

  assign no_trap_fit = fit(ahead, replay_next, latency, wfi_next, fresh_next, 1'b0);

  always_ff @(posedge clk) begin
    if (started_q && rst_n && !restart && lockstep_next) begin
      c_closed : cover (!next_fit.single_ok);
      c_one_more : cover (next_fit.single_ok && !next_fit.pair_ok);
      c_shared : cover (sched.next != sched.trail && rec_valid[1]);
      c_trap_decides : cover (next_fit != no_trap_fit);
      c_fresh_decides : cover (fresh_next && rec_valid == 2'b00 && !next_fit.pair_ok);
    end
  end

endmodule
