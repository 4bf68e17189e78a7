// Assertions on the halt handshake, the state-load sequence, the lead fence and the replay.
module hlsc_recovery_chk
  import hlsc_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  fm_rollback,
    input logic                                  fm_safe,
    input logic                                  busy,
    input logic                                  discard,
    input logic                                  drain,
    input logic                                  flush,
    input logic                                  seq_load,
    input logic                                  replay,
    input logic                                  replay_end,
    input logic                                  safe,
    input logic                                  rp_miss_read,
    input logic                                  rp_miss_evt,
    input logic                                  rp_left_read,
    input logic                                  rp_left_evt,
    input logic                                  fwd_open,
    input logic                                  fwd_write_open,
    input logic                                  shim_full,
    input logic                                  sb_full,
    input logic                                  evt_hold,
    input logic        [SEQ_W-1:0]               evt_seq,
    input logic        [SEQ_W-1:0]               lead_peek,
    input logic        [SEQ_W-1:0]               lead_last,
    input logic        [      1:0]               lead_peek_valid,
    input logic        [      7:0]               port_reads,
    input logic                                  port_read_wait,
    input logic        [      7:0]               loads_q,
    input logic        [      1:0]               loads_now,
    input logic                                  replay_far,
    input logic                                  replay_stuck,
    input logic        [      5:0]               held_cnt,  // log2 of REPLAY_BOUND bits
    input logic                                  resync_ack,
    input logic                                  rb_active,
    input logic                                  rs_active,
    input logic                                  status_rb,
    input logic                                  status_rs,
    input logic                                  rb_done,
    input logic        [     15:0]               rb_cycles,
    input logic                                  fault_valid,
    input hlsc_fault_t                           fault_info,
    input logic                                  evt_last,
    input logic                                  pace_en,
    input logic        [SEQ_W-1:0]               pace_seq,
    input logic                                  lead_fence_en,
    input logic        [SEQ_W-1:0]               lead_fence_seq,
    input logic                                  lead_halt_req,
    input logic                                  trail_halt_req,
    input logic                                  lead_halted,
    input logic                                  trail_halted,
    input logic        [      1:0]               sl_valid,
    input logic        [      1:0][SL_IDX_W-1:0] sl_idx,
    input logic                                  timed_out_q
);

  localparam int unsigned REPLAY_BOUND = 64;

  logic             both_halted;
  logic [      6:0] halt_age;  // cycles since the halt request rose, saturating
  logic [SEQ_W-1:0] flush_last;  // lead_last at the last flush
  logic [      7:0] reads_ahead;  // accepted lead reads whose records have not retired
  logic             replay_early;
  logic             evt_fence;  // the lead fence of this cycle was asked for by an event alone
  logic             held;
  logic             miss_open;  // a read miss ends the replay

  assign both_halted = lead_halted && trail_halted;
  // A load record is counted a cycle after it retires, while its core may present its next
  // read in the cycle it retires, so the records in trace_in count as retired here
  assign reads_ahead = port_reads - loads_q - 8'(loads_now);
  assign replay_early = rp_miss_read || rp_miss_evt || replay_far || replay_stuck;
  assign miss_open = replay && !replay_end && rp_miss_read;

  // The lead fence comes from a logged event, the lead retires nothing, has no read open
  // and is not held at its read or write port
  assign held = replay && !replay_end && lead_fence_en && !lead_halt_req && evt_fence &&
      lead_peek_valid == '0 && port_reads == loads_q && !port_read_wait;

  // A fence that nothing else closes is the pace limit's
  logic pace_only;

  assign pace_only = lead_fence_en == pace_en && (!pace_en || lead_fence_seq == pace_seq);

  always_ff @(posedge clk) begin
    if (!rst_n || !lead_halt_req) halt_age <= '0;
    else if (halt_age != '1) halt_age <= halt_age + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_last <= '0;
      evt_fence  <= 1'b0;
    end else begin
      if (flush) flush_last <= lead_last;
      evt_fence <= evt_hold && !shim_full && !sb_full;
    end
  end

  // HALT HANDSHAKE
  a_halt_together :
  assert property (@(posedge clk) disable iff (!rst_n) lead_halt_req == trail_halt_req);

  a_halt_rise_after_halted_low :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      lead_halt_req
  ) |-> $past(
      !lead_halted && !trail_halted
  ));

  a_halt_fall_after_load :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && $fell(
      lead_halt_req
  ) |-> $past(
      sl_valid == 2'b01 && sl_idx[0] == SL_IDX_W'(SL_LAST)
  ));

  a_halt_timeout :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      lead_halt_req
  ) ##0 (lead_halt_req && !both_halted) [* HALT_TIMEOUT] |=> fault_valid &&
      fault_info.src == FSRC_HALTTO);

  a_halt_timeout_only_late :
  assert property (@(posedge clk) disable iff (!rst_n)
      fault_valid && fault_info.src == FSRC_HALTTO |->
      $past(
      lead_halt_req && !both_halted
  ) && $past(
      halt_age
  ) == 7'(HALT_TIMEOUT - 1));

  a_fault_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      fault_valid |-> fault_info.src inside {FSRC_HALTTO, FSRC_REPLAY} && fault_info.seq == '0 &&
      !fault_info.slot && fault_info.diff == '0 && fault_info.pc == '0);

  a_safe_sticky :
  assert property (@(posedge clk) disable iff (!rst_n)
      safe |=> safe && lead_halt_req && discard && lead_fence_en);

  // FLUSH AND STATE LOAD
  a_flush_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> !flush);

  a_flush_when_halted :
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> lead_halt_req && ($past(
      both_halted
  ) || timed_out_q));

  a_seq_load_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n) seq_load |-> $past(flush));

  a_load_while_halted :
  assert property (@(posedge clk) disable iff (!rst_n) sl_valid != '0 |-> lead_halt_req);

  a_load_slot1_with_slot0 :
  assert property (@(posedge clk) disable iff (!rst_n) sl_valid[1] |-> sl_valid[0]);

  a_load_first :
  assert property (@(posedge clk) disable iff (!rst_n) sl_valid != '0 && $past(
      sl_valid
  ) == '0 |-> $past(
      seq_load
  ) && sl_valid == 2'b11 && sl_idx[0] == SL_IDX_W'(1) && sl_idx[1] == SL_IDX_W'(2));

  a_load_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      sl_valid == 2'b11 |=> sl_valid[0] && sl_idx[0] == $past(
      sl_idx[0]
  ) + SL_IDX_W'(2) &&
      (sl_valid[1] ? sl_idx[1] == sl_idx[0] + SL_IDX_W'(1) : sl_idx[0] == SL_IDX_W'(SL_LAST)));

  a_load_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      sl_valid == 2'b01 |-> sl_idx[0] == SL_IDX_W'(SL_LAST));

  // LEAD FENCE
  // The fence closes at the lead's last number as the halt starts and keeps it
  a_fence_closed_in_halt :
  assert property (@(posedge clk) disable iff (!rst_n)
      lead_halt_req && !$past(lead_halt_req) |-> lead_fence_en && lead_fence_seq == $past(
      lead_peek
  ));

  a_fence_kept_in_halt :
  assert property (@(posedge clk) disable iff (!rst_n)
      lead_halt_req && $past(lead_halt_req) |-> lead_fence_en && $stable(lead_fence_seq));

  // A halt keeps the number it closed at while a limit holds, because the trace counters
  // are reloaded before the cores resume
  a_fence_closed_on_limit :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n && (shim_full || sb_full)
  ) && !(lead_halt_req && $past(
      lead_halt_req
  )) |-> lead_fence_en && lead_fence_seq == $past(
      lead_peek
  ));

  a_fence_at_event :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n && evt_hold && !shim_full && !sb_full
  ) && !lead_halt_req && !$past(
      drain
  ) && !miss_open && !$past(
      miss_open
  ) |-> lead_fence_en && lead_fence_seq == ((pace_en && !$past(
      evt_last
  )) ? pace_seq : $past(
      evt_seq
  )));

  // A read miss in the replay opens a fence that an event alone closed in the next cycle
  a_fence_open_at_miss :
  assert property (@(posedge clk) disable iff (!rst_n)
      miss_open && !lead_halt_req && $past(
      !shim_full && !sb_full && !drain
  ) |-> pace_only);

  a_fence_open_after_miss :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      miss_open && !shim_full && !sb_full && !drain
  ) && !lead_halt_req |-> pace_only);

  a_fence_open :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      !evt_hold && !shim_full && !sb_full && !drain && !lead_halt_req
  ) && !lead_halt_req |-> pace_only);

  a_fence_pace :
  assert property (@(posedge clk) disable iff (!rst_n)
      pace_en && !lead_halt_req |-> lead_fence_en &&
      (lead_fence_seq == lead_last || lead_fence_seq == lead_last + 1'b1));

  // REPLAY
  a_replay_after_halt :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      replay
  ) |-> $fell(
      lead_halt_req
  ) && rb_done);

  a_replay_end_in_replay :
  assert property (@(posedge clk) disable iff (!rst_n) replay_end |-> replay);

  a_replay_end_last :
  assert property (@(posedge clk) disable iff (!rst_n) replay_end |=> !replay);

  a_replay_fault_at_early_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      fault_valid && fault_info.src == FSRC_REPLAY |-> replay_end && $past(
      replay_early
  ));

  // Early ends do not depend on the mode
  a_early_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      replay && !replay_end && !fm_safe && !fm_rollback && replay_early |=> replay_end);

  a_replay_far :
  assert property (@(posedge clk) disable iff (!rst_n)
      replay && !replay_end && (rp_left_read || rp_left_evt) &&
      seq_at_or_before(
      flush_last + SEQ_W'(REPLAY_BOUND), lead_last
  ) |-> replay_far);

  a_replay_held :
  assert property (@(posedge clk) disable iff (!rst_n) held [* REPLAY_BOUND] |-> replay_stuck);

  a_replay_stuck_held :
  assert property (@(posedge clk) disable iff (!rst_n) replay_stuck |-> held);

  // A cycle in which the lead waits at its port never advances the count and ends its run
  a_replay_port_hold_no_count :
  assert property (@(posedge clk) disable iff (!rst_n) port_read_wait |=> held_cnt == '0);

  // COUNTERS
  // Both counts restart at every flush, so the lead never has more than RD_OUTST reads
  // accepted whose records have not retired
  a_reads_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) reads_ahead <= 8'(RD_OUTST));

  // STATUS AND COMMANDS
  a_busy_not_drain :
  assert property (@(posedge clk) disable iff (!rst_n) !(busy && drain));

  a_resync_keeps_writes :
  assert property (@(posedge clk) disable iff (!rst_n) rs_active |-> !discard);

  a_resync_ack_last_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      resync_ack |-> rs_active && sl_valid == 2'b01 ##1 !lead_halt_req);

  a_rb_done_at_halt_fall :
  assert property (@(posedge clk) disable iff (!rst_n) rb_done |-> $fell(
      lead_halt_req
  ) && $past(
      rb_active
  ));

  a_rollback_time :
  assert property (@(posedge clk) disable iff (!rst_n) rb_done |-> rb_cycles <= 16'd150);

  // A request in the first cycle of a resync halt comes from a fault in the last drain cycle
  a_rollback_ignored_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      fm_rollback && busy && !(rs_active && $rose(lead_halt_req)) |=> !$rose(rb_active));

  a_rollback_takes_resync_halt :
  assert property (@(posedge clk) disable iff (!rst_n)
      fm_rollback && rs_active && $rose(lead_halt_req) |=> rb_active && !rs_active && discard &&
      lead_halt_req);

  // STATUS shows a resync halt taken over by a rollback as the rollback's from its rise
  a_status_takeover :
  assert property (@(posedge clk) disable iff (!rst_n)
      fm_rollback && rs_active && $rose(lead_halt_req) |-> status_rb && !status_rs);

  a_status_rollback_in_halt :
  assert property (@(posedge clk) disable iff (!rst_n) status_rb |-> lead_halt_req && !status_rs);

  a_status_follows_registers :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(fm_rollback && lead_halt_req) |-> status_rb == rb_active && status_rs == rs_active);

  // Split mode: no trailing read is presented or forwarded and open as a resync halt starts
  a_resync_halt_no_forwarded_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      rs_active && $rose(lead_halt_req) |-> $past(!fwd_open));

  // Split mode: no trailing write is presented, held or unanswered as a resync halt starts
  a_resync_halt_no_forwarded_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      rs_active && $rose(lead_halt_req) |-> $past(!fwd_write_open));

  c_resync_waits_for_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      rs_active && drain && !fwd_open && fwd_write_open ##1 !fwd_write_open ##1
      $rose(lead_halt_req));

endmodule
