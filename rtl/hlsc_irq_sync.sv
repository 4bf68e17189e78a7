// Interrupt synchronizers, lead presentation, event log and event delivery to both cores.
module hlsc_irq_sync
  import hlsc_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
           hlsc_cfg_if.unit                   cfg,
           hlsc_rcv_if.irq                    rcv,
    input  logic              [IRQ_EXT_W-1:0] irq_in,
    input  logic                              nmi_in,
           hlsc_rec_if.snk                    lead_rec,
           hlsc_rec_if.snk                    trail_rec,
           hlsc_verify_if.snk                 verify,
           hlsc_fence_if.irq                  fence,
           hlsc_ctl_if.irq                    ctl,
    output logic              [    IRQ_W-1:0] lead_irq,
    output logic                              lead_nmi,
    output logic              [    IRQ_W-1:0] trail_irq,
    output logic                              trail_nmi,
    output logic                              trail_fence_en,
    output logic              [    SEQ_W-1:0] trail_fence_seq
);

  localparam int unsigned PTR_W = EVT_PTR_W + 1;  // wrap bit on top

  typedef logic [PTR_W-1:0] ptr_t;

  // Delivery of one event: hold at S, line driven, fence at S + 1
  typedef enum logic [1:0] {
    STEP_HOLD = 2'd0,
    STEP_LINE = 2'd1,
    STEP_OPEN = 2'd2
  } step_e;

  // The wrap bit only orders pointers, the slot is the low part
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [EVT_PTR_W-1:0] slot_of(input ptr_t ptr);
    return ptr[EVT_PTR_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [IRQ_W-1:0] cause_line(input logic [4:0] code);
    logic [IRQ_W-1:0] line;
    line = '0;
    for (int i = 0; i < IRQ_W; i++) begin
      if (code == IRQ_CAUSE[i]) line[i] = 1'b1;
    end
    return line;
  endfunction

  // SYNCHRONIZERS
  logic [IRQ_EXT_W-1:0] ext_sync;
  logic                 nmi_sync;

  hlsc_sync #(
      .WIDTH      (IRQ_EXT_W),
      .RESET_VALUE('0)
  ) u_sync_irq (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (irq_in),
      .q    (ext_sync)
  );

  hlsc_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_sync_nmi (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (nmi_in),
      .q    (nmi_sync)
  );

  logic [IRQ_W-1:0] live_lines;
  logic             lockstep;
  logic             halting;

  assign live_lines = {ctl.werr_line, ext_sync};
  assign lockstep   = cfg.cfg.mode != MODE_SPLIT;
  assign halting    = rcv.busy || rcv.safe;

  // STATE
  hlsc_evt_t log_q[EVT_DEPTH];
  ptr_t head_q;  // oldest entry, leaves at verification
  ptr_t tptr_q;  // next entry for the trailing core
  ptr_t mptr_q;  // next entry the replaying lead has not matched
  ptr_t rptr_q;  // next entry to deliver to the replaying lead
  ptr_t tail_q;
  logic replay_q;
  logic [SEQ_W-1:0] end_seq_q;  // lead_last at the halt
  step_e tstep_q;
  step_e lstep_q;
  logic wfi_q;
  logic [SEQ_W-1:0] wfi_seq_q;
  logic [IRQ_W-1:0] sleep_q;
  logic nmi_prev_q;
  logic lead_latch_q;
  logic trail_latch_q;
  logic [IRQ_W-1:0] lead_irq_q;
  logic [IRQ_W-1:0] lead_irq_prev_q;
  logic lead_nmi_q;
  logic [IRQ_W-1:0] trail_irq_q;
  logic trail_nmi_q;
  logic trail_fence_en_q;
  logic [SEQ_W-1:0] trail_fence_seq_q;
  logic miss_q;
  logic left_q;
  logic evt_valid_q;
  hlsc_evt_t evt_q;

  // LEAD RECORD WALK
  // Both slots are walked in order. A replaying lead is matched against the retained
  // entries, and outside a replay its traps and WFI wake-ups append new entries.
  hlsc_evt_t expect_evt[3];  // entries from the match pointer on
  logic retained[3];

  always_comb begin
    for (int k = 0; k < 3; k++) begin
      expect_evt[k] = log_q[slot_of(mptr_q+ptr_t'(k))];
      retained[k]   = (mptr_q + ptr_t'(k)) != tail_q;
    end
  end

  logic                  walk_replay;
  logic      [      1:0] matched;
  logic                  miss;
  ptr_t                  drop_ptr;
  logic                  walk_wfi;
  logic      [SEQ_W-1:0] walk_wfi_seq;
  logic      [IRQ_W-1:0] walk_sleep;
  logic      [      1:0] append_count;
  logic                  append_slot;
  hlsc_evt_t             append_evt   [2];
  logic                  nmi_clear;

  always_comb begin
    // Only the number, kind and cause of a record matter here
    /* verilator lint_off UNUSEDSIGNAL */
    hlsc_rec_t r;
    /* verilator lint_on UNUSEDSIGNAL */
    hlsc_evt_t expected;
    logic      trap_irq;
    logic      trap_nmi;
    logic      trap_evt;
    logic      is_wfi;
    logic      consumed;
    logic      leave;

    walk_replay   = replay_q;
    matched       = '0;
    miss          = 1'b0;
    drop_ptr      = mptr_q;
    walk_wfi      = wfi_q;
    walk_wfi_seq  = wfi_seq_q;
    walk_sleep    = sleep_q | lead_irq_prev_q;
    append_count  = '0;
    append_slot   = 1'b0;
    append_evt[0] = '0;
    append_evt[1] = '0;
    nmi_clear     = 1'b0;

    for (int s = 0; s < 2; s++) begin
      r        = lead_rec.rec[s];
      trap_irq = r.kind == KIND_TRAP && r.trap_kind == TRAP_IRQ;
      trap_nmi = r.kind == KIND_TRAP && r.trap_kind == TRAP_NMI;
      trap_evt = trap_irq || trap_nmi;
      is_wfi   = r.kind == KIND_WFI;
      expected = expect_evt[matched];
      consumed = 1'b0;
      leave    = 1'b0;

      if (lead_rec.valid[s]) begin
        // Replay match
        if (walk_replay) begin
          if (retained[matched] && r.seq == expected.seq + 1'b1) begin
            case (expected.kind)
              EVT_WAKE: consumed = !trap_evt;
              EVT_NMI:  consumed = trap_nmi;
              default:  consumed = trap_irq && cause_line(r.val[4:0]) == expected.lines;
            endcase
            leave = !consumed;
            miss  = miss || !consumed;
          end else if (trap_evt) begin
            // A trap past the replayed range is new, not a departure from the log
            leave = 1'b1;
            miss  = miss || retained[matched] || seq_at_or_before(r.seq, end_seq_q);
          end else if (!retained[matched]) begin
            leave = seq_at_or_before(end_seq_q, r.seq);
          end
          // The event of a WFI before this record is the entry just matched
          if (consumed) begin
            matched  = matched + 1'b1;
            walk_wfi = 1'b0;
          end

          // A WFI needs an event logged at its own number, or the lead sleeps for good
          if (is_wfi && !leave) begin
            if (retained[matched]) begin
              leave = r.seq != expect_evt[matched].seq;
              miss  = miss || leave;
            end else begin
              leave = 1'b1;
              miss  = miss || seq_before(r.seq, end_seq_q);
            end
          end

          if (leave) begin
            walk_replay = 1'b0;
            drop_ptr    = mptr_q + ptr_t'(matched);
          end
        end

        // New entries. WFIs are followed in a replay too, because a lead that leaves the
        // logged path right after one still owes the trailing core its wake event.
        if (lockstep) begin
          if (walk_wfi) begin
            if (!trap_evt && !walk_replay) begin
              append_evt[append_slot] = '{seq: walk_wfi_seq, kind: EVT_WAKE, lines: walk_sleep};
              append_count            = append_count + 1'b1;
              append_slot             = 1'b1;
            end
            walk_wfi = 1'b0;
          end
          if (trap_evt && !walk_replay) begin
            append_evt[append_slot] = '{
                seq: r.seq - 1'b1,
                kind: trap_nmi ? EVT_NMI : EVT_IRQ,
                lines: trap_nmi ? '0 : cause_line(r.val[4:0])
            };
            append_count = append_count + 1'b1;
            append_slot = 1'b1;
          end
          if (is_wfi) begin
            walk_wfi     = 1'b1;
            walk_wfi_seq = r.seq;
            walk_sleep   = lead_irq_prev_q;
          end
        end

        if (trap_nmi && !consumed) nmi_clear = 1'b1;
      end
    end

    // The sequencer ends the replay
    if (walk_replay && rcv.replay_end) begin
      walk_replay = 1'b0;
      drop_ptr    = mptr_q + ptr_t'(matched);
    end
  end

  // LOG UPDATE
  logic      dropping;
  ptr_t      append_base;
  ptr_t      tail_next;
  // Observed by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic      overflow;
  /* verilator lint_on UNUSEDSIGNAL */
  hlsc_evt_t log_next    [EVT_DEPTH];
  logic      nmi_dropped;

  assign dropping    = replay_q && !walk_replay;
  assign append_base = dropping ? drop_ptr : tail_q;

  always_comb begin
    ptr_t             count_after;
    logic [PTR_W-1:0] span;
    logic [PTR_W-1:0] offset;

    log_next    = log_q;
    overflow    = 1'b0;
    count_after = append_base - head_q;
    for (int k = 0; k < 2; k++) begin
      if (k < int'(append_count)) begin
        if (count_after < ptr_t'(EVT_DEPTH)) begin
          log_next[slot_of(append_base+ptr_t'(k))] = append_evt[k];
          count_after = count_after + 1'b1;
        end else begin
          overflow = 1'b1;
        end
      end
    end
    tail_next   = head_q + count_after;

    // Any NMI among the entries dropped at the end of a replay is presented again
    nmi_dropped = 1'b0;
    span        = tail_q - drop_ptr;
    for (int i = 0; i < EVT_DEPTH; i++) begin
      offset = PTR_W'(i) - PTR_W'(slot_of(drop_ptr));
      offset[EVT_PTR_W] = 1'b0;
      if (dropping && offset < span && log_q[i].kind == EVT_NMI) nmi_dropped = 1'b1;
    end
  end

  // VERIFIED ENTRIES LEAVE
  logic [SEQ_W-1:0] verified_seq;
  logic             free_first;
  logic             free_second;
  ptr_t             head_next;

  assign verified_seq = verify.valid[1] ? verify.rec[1].seq : verify.rec[0].seq;
  assign free_first = verify.valid[0] && head_q != tptr_q && seq_before(
      log_q[slot_of(head_q)].seq, verified_seq
  );
  assign free_second = free_first && (head_q + 1'b1) != tptr_q && seq_before(
      log_q[slot_of(head_q+1'b1)].seq, verified_seq
  );
  assign head_next = head_q + ptr_t'(free_first) + ptr_t'(free_second);

  // LEAD DELIVERY DURING A REPLAY
  hlsc_evt_t lead_evt;
  hlsc_evt_t lead_evt_after;
  logic      lead_pending;
  logic      lead_advance;
  ptr_t      mptr_next;
  ptr_t      rptr_next;
  step_e     lstep_next;

  assign lead_evt       = log_q[slot_of(rptr_q)];
  assign lead_evt_after = log_q[slot_of(rptr_q+1'b1)];
  assign lead_pending   = replay_q && rptr_q != tail_q;
  assign lead_advance   = lstep_q == STEP_OPEN && lead_rec.peek_last_seq == lead_evt.seq + 1'b1;

  always_comb begin
    lstep_next = lstep_q;
    case (lstep_q)
      STEP_HOLD: begin
        if (lead_pending && !halting && lead_rec.peek_last_seq == lead_evt.seq) begin
          lstep_next = STEP_LINE;
        end
      end
      STEP_LINE: lstep_next = STEP_OPEN;
      default: begin
        if (lead_advance) begin
          lstep_next = STEP_HOLD;
          if (!halting && (rptr_q + 1'b1) != tail_q &&
              lead_evt_after.seq == lead_rec.peek_last_seq) begin
            lstep_next = STEP_LINE;
          end
        end
      end
    endcase

    if (walk_replay) begin
      mptr_next = mptr_q + ptr_t'(matched);
      rptr_next = rptr_q + ptr_t'(lead_advance);
    end else begin
      mptr_next  = tail_next;
      rptr_next  = tail_next;
      lstep_next = STEP_HOLD;
    end
  end

  // TRAILING DELIVERY
  // Only entries the lead has taken (all of them outside a replay) are delivered, so
  // the trailing core never takes an interrupt the lead did not.
  logic  [SEQ_W-1:0] trail_evt_seq;
  logic  [SEQ_W-1:0] trail_after_seq;
  logic              trail_ready;
  logic              trail_ready_after;
  logic              trail_advance;
  ptr_t              tptr_next;
  step_e             tstep_next;

  assign trail_evt_seq = log_next[slot_of(tptr_q)].seq;
  assign trail_after_seq = log_next[slot_of(tptr_q+1'b1)].seq;
  assign trail_ready = tptr_q != mptr_next;
  assign trail_ready_after = (tptr_q + 1'b1) != mptr_next;
  assign trail_advance = tstep_q == STEP_OPEN && trail_rec.peek_last_seq == trail_evt_seq + 1'b1;

  always_comb begin
    tptr_next  = tptr_q;
    tstep_next = tstep_q;
    case (tstep_q)
      STEP_HOLD: begin
        if (lockstep && !halting && trail_ready && trail_rec.peek_last_seq == trail_evt_seq) begin
          tstep_next = STEP_LINE;
        end
      end
      STEP_LINE: tstep_next = STEP_OPEN;
      default: begin
        if (trail_advance) begin
          tptr_next  = tptr_q + 1'b1;
          tstep_next = STEP_HOLD;
          if (!halting && trail_ready_after && trail_after_seq == trail_rec.peek_last_seq) begin
            tstep_next = STEP_LINE;
          end
        end
      end
    endcase
  end

  // TRAILING FENCE
  // The lead port may carry an interrupt trap only in a cycle in which a line or the NMI
  // is presented, because the core decides from its inputs of that cycle. In such a
  // cycle the fence waits for the record to leave trace_in before it may pass it.
  logic             port_quiet;
  logic [SEQ_W-1:0] lead_bound;
  logic             hold_stay;
  logic             hold_advance;
  logic [SEQ_W-1:0] hold_seq_stay;
  logic [SEQ_W-1:0] hold_seq_advance;
  logic [SEQ_W-1:0] fence_stay;
  logic [SEQ_W-1:0] fence_advance;
  logic [SEQ_W-1:0] fence_next;

  assign port_quiet = lead_irq_q == '0 && !lead_nmi_q;
  assign lead_bound = port_quiet ? lead_rec.peek_last_seq : lead_rec.last_seq;

  assign hold_stay = tptr_q != tail_next;
  assign hold_seq_stay = trail_evt_seq + SEQ_W'(tstep_q != STEP_HOLD);
  assign hold_advance = (tptr_q + 1'b1) != tail_next;
  assign hold_seq_advance = trail_after_seq;

  assign fence_stay = (hold_stay && seq_before(
      hold_seq_stay, lead_bound
  )) ? hold_seq_stay : lead_bound;
  assign fence_advance = (hold_advance && seq_before(
      hold_seq_advance, lead_bound
  )) ? hold_seq_advance : lead_bound;

  always_comb begin
    if (halting || (rcv.drain && !lockstep)) begin
      fence_next = trail_rec.peek_last_seq;
    end else if (trail_advance) begin
      fence_next = fence_advance;
    end else begin
      fence_next = fence_stay;
    end
  end

  // LEAD FENCE REQUEST, TAKEN BY THE RECOVERY SEQUENCER FOR THE NEXT CYCLE
  // Both outcomes of this cycle on the lead port are prepared, its compare only selects.
  logic                  replay_next;
  logic                  lead_hold_stay;
  logic                  lead_hold_advance;
  logic      [SEQ_W-1:0] lead_seq_stay;
  evt_kind_e             lead_kind_next;
  logic      [IRQ_W-1:0] lead_lines_next;

  assign replay_next       = walk_replay;
  assign lead_hold_stay    = rptr_q != tail_next;
  assign lead_hold_advance = (rptr_q + 1'b1) != tail_next;
  assign lead_seq_stay     = lead_evt.seq + SEQ_W'(lstep_q != STEP_HOLD);
  assign fence.evt_hold    = replay_next && (lead_advance ? lead_hold_advance : lead_hold_stay);
  assign fence.evt_seq     = lead_advance ? lead_evt_after.seq : lead_seq_stay;
  assign lead_kind_next    = lead_advance ? lead_evt_after.kind : lead_evt.kind;
  assign lead_lines_next   = lead_advance ? lead_evt_after.lines : lead_evt.lines;

  // LINES AND NMI
  logic                  nmi_edge;
  logic                  lead_latch_next;
  logic                  trail_latch_next;
  logic                  trail_nmi_clear;
  logic                  wake_window;
  logic                  nearly_full;
  logic                  lead_masked;
  evt_kind_e             trail_kind_next;
  logic      [IRQ_W-1:0] trail_lines_next;
  logic      [IRQ_W-1:0] lead_irq_next;
  logic                  lead_nmi_next;
  logic      [IRQ_W-1:0] trail_irq_next;
  logic                  trail_nmi_next;

  assign nmi_edge = nmi_sync && !nmi_prev_q;
  assign trail_nmi_clear =
      (trail_rec.valid[0] && trail_rec.rec[0].kind == KIND_TRAP &&
       trail_rec.rec[0].trap_kind == TRAP_NMI) ||
      (trail_rec.valid[1] && trail_rec.rec[1].kind == KIND_TRAP &&
       trail_rec.rec[1].trap_kind == TRAP_NMI);

  assign lead_latch_next = nmi_edge || nmi_dropped || (lead_latch_q && !nmi_clear);
  assign trail_latch_next = !lockstep && (nmi_edge || (trail_latch_q && !trail_nmi_clear));

  // A lead that sleeps after a WFI and has already seen a line may wake at any time. Its
  // lines are not masked for a nearly full log until its next record, because a line
  // that drops before that boundary would let the trailing core trap where the lead did
  // not. The WFI adds exactly one entry either way, and the log has room for it.
  assign wake_window = walk_wfi && ((walk_sleep | lead_irq_q) != '0 || lead_nmi_q);
  assign nearly_full = (tail_next - head_next) >= ptr_t'(EVT_MASK_AT);
  assign lead_masked = halting || replay_next || (rcv.replay && !rcv.replay_end) ||
                       (nearly_full && !wake_window);
  assign trail_kind_next = log_next[slot_of(tptr_next)].kind;
  assign trail_lines_next = log_next[slot_of(tptr_next)].lines;

  always_comb begin
    if (!lockstep) begin
      lead_irq_next  = live_lines;
      lead_nmi_next  = lead_latch_next;
      trail_irq_next = live_lines;
      trail_nmi_next = trail_latch_next;
    end else begin
      lead_irq_next  = lead_masked ? '0 : live_lines;
      lead_nmi_next  = lead_latch_next && !lead_masked;
      trail_irq_next = '0;
      trail_nmi_next = 1'b0;
      if (lstep_next != STEP_HOLD && !rcv.flush) begin
        if (lead_kind_next == EVT_NMI) lead_nmi_next = 1'b1;
        else lead_irq_next = lead_irq_next | lead_lines_next;
      end
      if (tstep_next != STEP_HOLD && !rcv.flush) begin
        if (trail_kind_next == EVT_NMI) trail_nmi_next = 1'b1;
        else trail_irq_next = trail_lines_next;
      end
    end
  end

  // REGISTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < EVT_DEPTH; i++) log_q[i] <= '0;
      head_q            <= '0;
      tptr_q            <= '0;
      mptr_q            <= '0;
      rptr_q            <= '0;
      tail_q            <= '0;
      replay_q          <= 1'b0;
      end_seq_q         <= '0;
      tstep_q           <= STEP_HOLD;
      lstep_q           <= STEP_HOLD;
      wfi_q             <= 1'b0;
      wfi_seq_q         <= '0;
      sleep_q           <= '0;
      nmi_prev_q        <= 1'b0;
      lead_latch_q      <= 1'b0;
      trail_latch_q     <= 1'b0;
      lead_irq_q        <= '0;
      lead_irq_prev_q   <= '0;
      lead_nmi_q        <= 1'b0;
      trail_irq_q       <= '0;
      trail_nmi_q       <= 1'b0;
      trail_fence_en_q  <= 1'b1;
      trail_fence_seq_q <= '1;
      miss_q            <= 1'b0;
      left_q            <= 1'b0;
      evt_valid_q       <= 1'b0;
      evt_q             <= '0;
    end else begin
      log_q             <= log_next;
      nmi_prev_q        <= nmi_sync;
      lead_latch_q      <= lead_latch_next;
      lead_irq_q        <= lead_irq_next;
      lead_irq_prev_q   <= lead_irq_q;
      lead_nmi_q        <= lead_nmi_next;
      trail_irq_q       <= trail_irq_next;
      trail_nmi_q       <= trail_nmi_next;
      trail_fence_en_q  <= lockstep || halting || rcv.drain;
      trail_fence_seq_q <= fence_next;
      miss_q            <= miss;
      left_q            <= replay_next && mptr_next != tail_next;
      evt_valid_q       <= append_count != '0;
      if (append_count != '0) evt_q <= append_evt[append_count[1]];

      if (rcv.flush) begin
        // Rollback: every unverified entry is kept and replayed. Resync: the log is
        // empty by then, because every retired record has been verified.
        if (rcv.discard && lockstep) begin
          tptr_q    <= head_q;
          mptr_q    <= head_q;
          rptr_q    <= head_q;
          replay_q  <= 1'b1;
          end_seq_q <= lead_rec.last_seq;
        end else begin
          head_q   <= tail_q;
          tptr_q   <= tail_q;
          mptr_q   <= tail_q;
          rptr_q   <= tail_q;
          replay_q <= 1'b0;
        end
        tstep_q       <= STEP_HOLD;
        lstep_q       <= STEP_HOLD;
        wfi_q         <= 1'b0;
        sleep_q       <= '0;
        trail_latch_q <= 1'b0;
      end else begin
        head_q        <= head_next;
        tail_q        <= tail_next;
        tptr_q        <= tptr_next;
        mptr_q        <= mptr_next;
        rptr_q        <= rptr_next;
        replay_q      <= replay_next;
        tstep_q       <= tstep_next;
        lstep_q       <= lstep_next;
        wfi_q         <= walk_wfi;
        wfi_seq_q     <= walk_wfi_seq;
        sleep_q       <= walk_wfi ? walk_sleep : '0;
        trail_latch_q <= trail_latch_next;
      end
    end
  end

  // OUTPUTS
  assign lead_irq        = lead_irq_q;
  assign lead_nmi        = lead_nmi_q;
  assign trail_irq       = trail_irq_q;
  assign trail_nmi       = trail_nmi_q;
  assign trail_fence_en  = trail_fence_en_q;
  assign trail_fence_seq = trail_fence_seq_q;
  assign rcv.rp_miss_evt = miss_q;
  assign rcv.rp_left_evt = left_q;
  assign ctl.evt_valid   = evt_valid_q;
  assign ctl.evt         = evt_q;

endmodule
