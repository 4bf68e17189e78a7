// Assertions on the event log pointers, the three-step delivery and the trailing fence.
module hlsc_irq_sync_chk
  import hlsc_pkg::*;
#(
    parameter int unsigned PTR_W = EVT_PTR_W + 1
) (
    input logic                  clk,
    input logic                  rst_n,
    input mode_e                 mode,
    input logic                  busy,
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
    input logic      [SEQ_W-1:0] trail_peek,
    input logic                  evt_hold,
    input logic      [SEQ_W-1:0] evt_seq,
    input logic                  evt_valid,
    input logic      [IRQ_W-1:0] lead_irq,
    input logic                  lead_nmi,
    input logic      [IRQ_W-1:0] trail_irq,
    input logic                  trail_nmi,
    input logic                  trail_fence_en,
    input logic      [SEQ_W-1:0] trail_fence_seq,
    input hlsc_evt_t             log_q          [EVT_DEPTH],
    input logic      [PTR_W-1:0] head_q,
    input logic      [PTR_W-1:0] tptr_q,
    input logic      [PTR_W-1:0] mptr_q,
    input logic      [PTR_W-1:0] rptr_q,
    input logic      [PTR_W-1:0] tail_q,
    input logic                  replay_q,
    input logic      [      1:0] tstep_q,
    input logic      [      1:0] lstep_q,
    input logic                  overflow,
    input logic                  nmi_edge,
    input logic                  nmi_clear,
    input logic                  nmi_dropped,
    input logic                  lead_latch_q
);

  localparam logic [1:0] STEP_HOLD = 2'd0;
  localparam logic [1:0] STEP_LINE = 2'd1;
  localparam logic [1:0] STEP_OPEN = 2'd2;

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

  assign lockstep   = mode != MODE_SPLIT;
  assign halting    = busy || safe;
  assign count      = tail_q - head_q;
  assign trail_dist = tptr_q - head_q;
  assign match_dist = mptr_q - head_q;
  assign lead_dist  = rptr_q - head_q;
  assign trail_evt  = log_q[tptr_q[EVT_PTR_W-1:0]];
  assign lead_evt   = log_q[rptr_q[EVT_PTR_W-1:0]];
  assign expect_seq = log_q[mptr_q[EVT_PTR_W-1:0]].seq;
  assign trail_hold = trail_evt.seq + SEQ_W'(tstep_q == STEP_OPEN);
  assign lead_hold  = lead_evt.seq + SEQ_W'(lstep_q == STEP_OPEN);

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

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !overflow);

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
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> lead_valid == '0);

  // TRAILING DELIVERY
  a_trail_line_only_in_delivery :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      lockstep
  ) && (trail_irq != '0 || trail_nmi) |-> tstep_q != STEP_HOLD);

  a_trail_open_after_line :
  assert property (@(posedge clk) disable iff (!rst_n) tstep_q == STEP_OPEN && !$past(
      flush
  ) |-> $past(
      tstep_q
  ) != STEP_HOLD);

  a_trail_line_at_s :
  assert property (@(posedge clk) disable iff (!rst_n) tstep_q == STEP_LINE && $past(
      tstep_q
  ) != STEP_LINE |-> $past(
      trail_peek
  ) == trail_evt.seq);

  a_trail_advance_at_s_plus_1 :
  assert property (@(posedge clk) disable iff (!rst_n) tptr_q != $past(
      tptr_q
  ) && !$past(
      flush
  ) |-> $past(
      trail_peek
  ) == $past(
      trail_evt.seq
  ) + 1'b1);

  a_trail_only_taken_events :
  assert property (@(posedge clk) disable iff (!rst_n)
      tstep_q != STEP_HOLD |-> trail_dist < match_dist);

  a_trail_lines_of_event :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      lockstep
  ) && tstep_q != STEP_HOLD |-> (trail_evt.kind == EVT_NMI) ?
      (trail_nmi && trail_irq == '0) : (!trail_nmi && trail_irq == trail_evt.lines));

  // TRAILING FENCE
  a_trail_fence_before_event :
  assert property (@(posedge clk) disable iff (!rst_n) lockstep && !$past(
      halting
  ) && !$past(
      flush
  ) && !$past(
      !lockstep
  ) && tptr_q != tail_q |-> trail_fence_en && seq_at_or_before(
      trail_fence_seq, trail_hold
  ));

  a_trail_fence_behind_lead :
  assert property (@(posedge clk) disable iff (!rst_n) lockstep && !$past(
      halting
  ) && !$past(
      flush
  ) && !$past(
      !lockstep
  ) |-> trail_fence_en && seq_at_or_before(
      trail_fence_seq, lead_last
  ));

  a_trail_fence_closed_in_halt :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      halting
  ) |-> trail_fence_en && trail_fence_seq == $past(
      trail_peek
  ));

  a_trail_fence_open_in_split :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      !lockstep && !halting && !drain
  ) |-> !trail_fence_en);

  // A line or the NMI must be presented in the cycle the lead takes it, which is what
  // lets the fence follow the lead port in quiet cycles.
  for (genvar s = 0; s < 2; s++) begin : g_slot
    a_lead_trap_needs_line :
    assert property (@(posedge clk) disable iff (!rst_n)
        lockstep && lead_valid[s] && lead_rec[s].kind == KIND_TRAP &&
        lead_rec[s].trap_kind == TRAP_IRQ |->
        ($past(
        lead_irq
    ) & cause_line(
        lead_rec[s].val[4:0]
    )) == cause_line(
        lead_rec[s].val[4:0]
    ));

    a_lead_nmi_needs_nmi :
    assert property (@(posedge clk) disable iff (!rst_n)
        lockstep && lead_valid[s] && lead_rec[s].kind == KIND_TRAP &&
        lead_rec[s].trap_kind == TRAP_NMI |-> $past(
        lead_nmi
    ));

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
      replay && !replay_end
  ) && !$past(
      flush
  ) |-> (lead_irq == '0 && !lead_nmi) || lstep_q != STEP_HOLD);

  a_lead_lines_of_event :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      lockstep
  ) && lstep_q != STEP_HOLD |-> (lead_evt.kind == EVT_NMI) ?
      lead_nmi : ((lead_irq & lead_evt.lines) == lead_evt.lines));

  a_lead_open_after_line :
  assert property (@(posedge clk) disable iff (!rst_n) lstep_q == STEP_OPEN && !$past(
      flush
  ) |-> $past(
      lstep_q
  ) != STEP_HOLD);

  a_evt_hold_in_replay :
  assert property (@(posedge clk) disable iff (!rst_n) evt_hold |-> replay_q);

  a_evt_hold_at_event :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      evt_hold && !flush
  ) |-> $past(
      evt_seq
  ) == lead_hold);

  a_miss_in_replay :
  assert property (@(posedge clk) disable iff (!rst_n) rp_miss_evt |-> $past(replay_q));

  a_miss_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rp_miss_evt |=> !rp_miss_evt);

  a_left_in_replay :
  assert property (@(posedge clk) disable iff (!rst_n) rp_left_evt |-> replay_q);

  // NMI LATCH
  a_nmi_latch_set :
  assert property (@(posedge clk) disable iff (!rst_n) nmi_edge || nmi_dropped |=> lead_latch_q);

  a_nmi_latch_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      nmi_clear && !nmi_edge && !nmi_dropped |=> !lead_latch_q);

  a_nmi_latch_hold :
  assert property (@(posedge clk) disable iff (!rst_n) lead_latch_q && !nmi_clear |=> lead_latch_q);

  // SPLIT MODE
  a_split_no_event :
  assert property (@(posedge clk) disable iff (!rst_n) $past(!lockstep) |-> !evt_valid);

endmodule
