// Assertions on the log pointers, the event delivery, the NMI count and the trailing fence.
module hlsc_irq_sync_chk
  import hlsc_pkg::*;
#(
    // Same name as the package size it defaults to
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned EVT_DEPTH = hlsc_pkg::EVT_DEPTH,
    /* verilator lint_on VARHIDDEN */
    parameter int unsigned PTR_W     = $clog2(EVT_DEPTH) + 1,
    parameter int unsigned EVENT_HOLD = 4
) (
    input logic                  clk,
    input logic                  rst_n,
    input mode_e                 mode,
    input logic                  busy,
    input logic                  halt_next,
    input logic                  safe,
    input logic                  drain,
    input logic                  discard,
    input logic                  flush,
    input logic                  replay,
    input logic                  replay_end,
    input logic                  rp_miss_evt,
    input logic                  rp_left_evt,
    input logic      [      1:0] lead_valid,
    input hlsc_rec_t [      1:0] lead_rec,
    input logic      [SEQ_W-1:0] lead_last,
    input logic      [      1:0] lead_peek_valid,
    input hlsc_rec_t [      1:0] lead_peek_rec,
    input logic      [SEQ_W-1:0] lead_peek,
    input logic      [SEQ_W-1:0] trail_peek,
    input logic                  trail_first_valid,
    input logic      [SEQ_W-1:0] trail_first_seq,
    input logic                  trail_read,
    input logic                  evt_hold,
    input logic      [SEQ_W-1:0] evt_seq,
    input logic                  evt_valid,
    input logic      [IRQ_W-1:0] lead_irq,
    input logic                  lead_nmi,
    input logic      [IRQ_W-1:0] trail_irq,
    input logic                  trail_nmi,
    input logic                  trail_fence_en,
    input logic      [SEQ_W-1:0] trail_fence_seq,
    input hlsc_evt_t             log_q            [EVT_DEPTH],
    input logic      [EVT_DEPTH-1:0] log_nmi_q,
    input logic      [PTR_W-1:0] head_q,
    input logic      [PTR_W-1:0] tptr_q,
    input logic      [PTR_W-1:0] mptr_q,
    input logic      [PTR_W-1:0] rptr_q,
    input logic      [PTR_W-1:0] tail_q,
    input logic                  replay_q,
    input logic                  wfi_q,
    input logic                  tstep_q,
    input logic                  lstep_q,
    input logic                  dropping,
    input logic                  nmi_edge,
    input logic                  nmi_taken,
    input logic      [      1:0] nmi_dropped,
    input logic      [      1:0] nmi_count_q,
    input logic                  full_hold,
    input logic                  event_hold
);

  localparam logic STEP_HOLD = 1'b0;
  localparam logic STEP_OPEN = 1'b1;

  // Only the kind fields of a record matter here
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic takes_event(input hlsc_rec_t r);
    return r.kind == KIND_TRAP && r.trap_kind inside {TRAP_IRQ, TRAP_NMI};
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  logic                  lockstep;
  logic                  halting;
  logic      [PTR_W-1:0] count;
  logic      [PTR_W-1:0] trail_dist;
  logic      [PTR_W-1:0] match_dist;
  logic      [PTR_W-1:0] lead_dist;
  hlsc_evt_t             trail_evt;
  hlsc_evt_t             lead_evt;
  logic      [SEQ_W-1:0] expect_seq;
  logic      [SEQ_W-1:0] trail_hold;
  logic      [SEQ_W-1:0] lead_hold;
  logic      [SEQ_W-1:0] fence_rule;
  logic                  lead_nmi_trap;

  assign lockstep = mode != MODE_SPLIT;
  assign halting = busy || safe;
  assign count = tail_q - head_q;
  assign trail_dist = tptr_q - head_q;
  assign match_dist = mptr_q - head_q;
  assign lead_dist = rptr_q - head_q;
  assign trail_evt = log_q[tptr_q[PTR_W-2:0]];
  assign lead_evt = log_q[rptr_q[PTR_W-2:0]];
  assign expect_seq = log_q[mptr_q[PTR_W-2:0]].seq;
  assign trail_hold = trail_evt.seq + SEQ_W'(tstep_q == STEP_OPEN);
  assign lead_hold = lead_evt.seq + SEQ_W'(lstep_q == STEP_OPEN);

  // The fences table: the earlier of lead_last and the hold point of the oldest event that
  // the trailing core has not taken. That is the entry at tptr_q, or when the trailing core
  // has taken every entry, the first event of the records on lead_rec, which the log takes
  // at the end of this cycle.
  logic             fresh_first;
  logic             fresh_second;
  logic             oldest_valid;
  logic [SEQ_W-1:0] oldest_hold;

  assign fresh_first = lead_valid[0] && (wfi_q || takes_event(lead_rec[0]));
  assign fresh_second = lead_valid[1] && (lead_rec[0].kind == KIND_WFI || takes_event(lead_rec[1]));
  assign oldest_valid = tptr_q != tail_q || fresh_first || fresh_second;
  assign oldest_hold = tptr_q != tail_q ? trail_hold :
      fresh_first ? lead_rec[0].seq - 1'b1 : lead_rec[0].seq;
  assign fence_rule = (oldest_valid && seq_before(
      oldest_hold, lead_last
  )) ? oldest_hold : lead_last;

  assign lead_nmi_trap =
      (lead_peek_valid[0] && lead_peek_rec[0].kind == KIND_TRAP &&
       lead_peek_rec[0].trap_kind == TRAP_NMI) ||
      (lead_peek_valid[1] && lead_peek_rec[1].kind == KIND_TRAP &&
       lead_peek_rec[1].trap_kind == TRAP_NMI);

  function automatic logic [IRQ_W-1:0] cause_line(input logic [4:0] code);
    logic [IRQ_W-1:0] line;
    line = '0;
    for (int i = 0; i < IRQ_W; i++) begin
      if (code == IRQ_CAUSE[i]) line[i] = 1'b1;
    end
    return line;
  endfunction

  // LOG POINTERS
  a_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n) count <= PTR_W'(EVT_DEPTH));

  a_pointer_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      trail_dist <= match_dist && match_dist <= lead_dist && lead_dist <= count);

  a_pointers_outside_replay :
  assert property (@(posedge clk) disable iff (!rst_n)
      !replay_q |-> mptr_q == tail_q && rptr_q == tail_q);

  a_nothing_logged_in_split :
  assert property (@(posedge clk) disable iff (!rst_n) !lockstep |-> head_q == tail_q && !replay_q);

  a_resync_log_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush && !discard && lockstep |-> head_q == tail_q);

  a_no_record_at_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush |-> lead_valid == '0 && lead_peek_valid == '0);

  // TRAILING DELIVERY
  a_trail_line_only_in_delivery :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      lockstep
  ) && (trail_irq != '0 || trail_nmi) |-> tstep_q == STEP_OPEN);

  a_trail_open_at_s :
  assert property (@(posedge clk) disable iff (!rst_n) tstep_q == STEP_OPEN && $past(
      tstep_q == STEP_HOLD && !flush
  ) |-> $past(
      trail_peek
  ) == trail_evt.seq);

  a_trail_advance_at_s_plus_1 :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && tptr_q != $past(
      tptr_q
  ) && !$past(
      flush
  ) |-> $past(
      trail_peek
  ) == $past(
      trail_evt.seq
  ) + 1'b1 || $past(
      trail_read && trail_peek == trail_evt.seq
  ));

  // A core in the open step retires S + 1 first
  a_trail_open_admits_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      tstep_q == STEP_OPEN && trail_first_valid |-> trail_first_seq == trail_evt.seq + 1'b1);

  a_trail_only_taken_events :
  assert property (@(posedge clk) disable iff (!rst_n)
      tstep_q == STEP_OPEN |-> trail_dist < match_dist);

  a_trail_lines_of_event :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      lockstep
  ) && tstep_q == STEP_OPEN |-> (trail_evt.kind == EVT_NMI) ?
      (trail_nmi && trail_irq == '0) :
      (trail_nmi == (trail_evt.kind == EVT_WAKE && log_nmi_q[tptr_q[PTR_W-2:0]]) &&
       trail_irq == trail_evt.lines));

  // Outside the open step nothing is driven, so the lines and the NMI have fallen by the
  // cycle in which the fence passes S + 1 (an MRET as S + 1 must not see the NMI after it)
  a_trail_quiet_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n) lockstep && $past(
      lockstep
  ) && tstep_q == STEP_HOLD |-> trail_irq == '0 && !trail_nmi);

  // The line and the fence at S + 1 come in the same cycle
  a_trail_open_with_line :
  assert property (@(posedge clk) disable iff (!rst_n) lockstep && tstep_q == STEP_OPEN && $past(
      lockstep && !halting && !halt_next && !flush
  ) |-> trail_fence_en && trail_fence_seq == trail_evt.seq + 1'b1);

  // TRAILING FENCE
  a_trail_fence_rule :
  assert property (@(posedge clk) disable iff (!rst_n) lockstep && $past(
      rst_n && lockstep && !halting && !halt_next && !flush && !dropping
  ) |-> trail_fence_en && trail_fence_seq == fence_rule);

  // After a replay drops entries the fence may still hold at one of them for a cycle
  a_trail_fence_after_drop :
  assert property (@(posedge clk) disable iff (!rst_n) lockstep && $past(
      rst_n && lockstep && !halting && !halt_next && !flush && dropping
  ) |-> trail_fence_en && seq_at_or_before(
      trail_fence_seq, fence_rule
  ));

  // The fence closes at the trailing core's last number as the halt starts and keeps it
  a_trail_fence_closed_in_halt :
  assert property (@(posedge clk) disable iff (!rst_n)
      halt_next && !halting |=> trail_fence_en && trail_fence_seq == $past(trail_peek));

  a_trail_fence_kept_in_halt :
  assert property (@(posedge clk) disable iff (!rst_n)
      halt_next && halting |=> trail_fence_en && $stable(trail_fence_seq));

  a_trail_fence_open_in_split :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n && !lockstep && !halting && !drain
  ) |-> !trail_fence_en);

  // A line or the NMI must be presented in the cycle the lead takes it, because the core
  // decides from its inputs of that cycle.
  for (genvar s = 0; s < 2; s++) begin : g_slot
    a_lead_trap_needs_line :
    assert property (@(posedge clk) disable iff (!rst_n)
        lockstep && lead_peek_valid[s] && lead_peek_rec[s].kind == KIND_TRAP &&
        lead_peek_rec[s].trap_kind == TRAP_IRQ |->
        (lead_irq & cause_line(
        lead_peek_rec[s].val[4:0]
    )) == cause_line(
        lead_peek_rec[s].val[4:0]
    ));

    a_lead_nmi_needs_nmi :
    assert property (@(posedge clk) disable iff (!rst_n)
        lockstep && lead_peek_valid[s] && lead_peek_rec[s].kind == KIND_TRAP &&
        lead_peek_rec[s].trap_kind == TRAP_NMI |-> lead_nmi);

    a_replay_lead_fenced :
    assert property (@(posedge clk) disable iff (!rst_n)
        replay_q && lead_valid[s] && mptr_q != tail_q |->
        seq_at_or_before(
        lead_rec[s].seq, expect_seq + 1'b1
    ));
  end

  // LEAD DURING A REPLAY
  a_lead_masked_in_replay :
  assert property (@(posedge clk) disable iff (!rst_n) lockstep && $past(
      rst_n && replay && !replay_end
  ) && !$past(
      flush
  ) |-> (lead_irq == '0 && !lead_nmi) || lstep_q == STEP_OPEN);

  a_lead_lines_of_event :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      lockstep
  ) && lstep_q == STEP_OPEN |-> (lead_evt.kind == EVT_NMI) ?
      lead_nmi : ((lead_irq & lead_evt.lines) == lead_evt.lines &&
                  (lead_nmi || !(lead_evt.kind == EVT_WAKE && log_nmi_q[rptr_q[PTR_W-2:0]]))));

  a_lead_open_admits_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      lstep_q == STEP_OPEN && lead_peek_valid[0] |-> lead_peek_rec[0].seq == lead_evt.seq + 1'b1);

  a_lead_open_at_s :
  assert property (@(posedge clk) disable iff (!rst_n) lstep_q == STEP_OPEN && $past(
      lstep_q == STEP_HOLD && !flush
  ) |-> $past(
      lead_peek
  ) == lead_evt.seq);

  // The hold for a nearly full log never stops a replaying lead, which appends nothing
  a_full_hold_outside_replay :
  assert property (@(posedge clk) disable iff (!rst_n)
      full_hold |-> !replay_q && (!replay || replay_end));

  // Outside a replay, and in the cycle it ends, the hold only keeps the lead at its last
  // record
  a_evt_hold_in_replay :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_hold && (!replay_q || dropping) |-> (!replay || replay_end) && evt_seq == lead_peek);

  // A lead record that logs an event holds the lead in the next cycle
  logic prev_wfi;
  logic port_event;

  assign prev_wfi = lead_valid[1] ? lead_rec[1].kind == KIND_WFI :
      lead_valid[0] ? lead_rec[0].kind == KIND_WFI : wfi_q;
  assign port_event =
      (lead_peek_valid[0] && (prev_wfi || takes_event(lead_peek_rec[0]))) ||
      (lead_peek_valid[1] && (lead_peek_rec[0].kind == KIND_WFI ||
                              takes_event(lead_peek_rec[1])));

  a_event_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      lockstep && !halting && !replay && !replay_q && port_event |->
      evt_hold && evt_seq == lead_peek);

  // ... and in the EVENT_HOLD cycles after, when no reset edge falls in between
  localparam int unsigned RUN_W = $clog2(EVENT_HOLD + 2);

  logic             event_rec;
  logic [RUN_W-1:0] run_q;  // cycles since reset, saturating

  assign event_rec = lockstep && !halting && !replay && !replay_q && port_event;

  always_ff @(posedge clk) begin
    if (!rst_n) run_q <= '0;
    else if (run_q != '1) run_q <= run_q + 1'b1;
  end

  for (genvar k = 1; k <= EVENT_HOLD; k++) begin : g_hold
    a_event_hold_lasts :
    assert property (@(posedge clk) disable iff (!rst_n)
        run_q >= RUN_W'(k) && lockstep && !halting && !replay && !replay_q &&
        $past(event_rec, k) |-> evt_hold && evt_seq == lead_peek);
  end

  // While the replay goes on, the hold is at the lead's next event
  a_evt_hold_at_event :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n && evt_hold && replay_q && !dropping && !flush && !event_hold
  ) |-> $past(
      evt_seq
  ) == lead_hold);

  a_miss_in_replay :
  assert property (@(posedge clk) disable iff (!rst_n) rp_miss_evt |-> $past(replay_q));

  a_miss_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rp_miss_evt |=> !rp_miss_evt);

  a_left_in_replay :
  assert property (@(posedge clk) disable iff (!rst_n) rp_left_evt |-> replay_q);

  // NMI COUNT
  a_nmi_edge_pending :
  assert property (@(posedge clk) disable iff (!rst_n) nmi_edge |=> nmi_count_q != '0);

  a_nmi_dropped_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      nmi_dropped != '0 && !nmi_taken |=> nmi_count_q != '0 &&
      nmi_count_q >= $past(
      nmi_dropped
  ) && nmi_count_q >= $past(
      nmi_count_q
  ));

  a_nmi_taken_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      nmi_taken && nmi_dropped == '0 && !nmi_edge |=> nmi_count_q == $past(
      nmi_count_q
  ) - 1'b1);

  // A trap on the port in the cycle the replay ends is walked as a new one
  a_nmi_kept_in_replay :
  assert property (@(posedge clk) disable iff (!rst_n) replay_q && !dropping |-> !nmi_taken);

  // A lead that takes its last owed NMI sees lead_nmi low from the next cycle
  a_nmi_low_after_take :
  assert property (@(posedge clk) disable iff (!rst_n)
      lockstep && lead_nmi_trap && !replay_q && nmi_count_q == 2'd1 && !nmi_edge &&
      nmi_dropped == '0 |=> !lead_nmi);

  a_nmi_count_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      !nmi_taken && nmi_dropped == '0 |=> nmi_count_q >= $past(
      nmi_count_q
  ));

  // SPLIT MODE
  a_split_no_event :
  assert property (@(posedge clk) disable iff (!rst_n) $past(!lockstep) |-> !evt_valid);

endmodule
