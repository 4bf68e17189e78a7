// Interrupt synchronizers, lead presentation, event log and event delivery to both cores.
module hlsc_irq_sync
  import hlsc_pkg::*;
#(
    // Named as the package sizes they replace
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned EVT_DEPTH = hlsc_pkg::EVT_DEPTH  // log entries, a power of two
    /* verilator lint_on VARHIDDEN */
) (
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

  /* verilator lint_off VARHIDDEN */
  localparam int unsigned EVT_PTR_W = $clog2(EVT_DEPTH);
  /* verilator lint_on VARHIDDEN */
  localparam int unsigned PTR_W = EVT_PTR_W + 1;  // wrap bit on top
  localparam int unsigned MASK_AT = EVT_DEPTH - 2;  // lead lines masked from this occupancy
  localparam int unsigned WINDOW = 3;  // entries from the match pointer on, kept in flops
  localparam int unsigned NMI_CNT_W = 2;
  localparam int unsigned NMI_CNT_MAX = (1 << NMI_CNT_W) - 1;

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [NMI_CNT_W-1:0] nmi_cnt_t;

  // The pointers wrap at twice the depth, so only a power of two fits
  if (EVT_DEPTH < 2 || (1 << EVT_PTR_W) != EVT_DEPTH) begin : g_depth_check
    $error("EVT_DEPTH must be a power of two from 2 on");
  end

  // Delivery of one event: hold at S, then the line with the fence at S + 1
  typedef enum logic {
    STEP_HOLD = 1'b0,
    STEP_OPEN = 1'b1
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

  function automatic logic is_trap_evt(input rec_kind_e kind, input trap_kind_e trap_kind);
    return kind == KIND_TRAP && trap_kind inside {TRAP_IRQ, TRAP_NMI};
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
  logic             lockstep_next;
  logic             halting;

  assign live_lines = {ctl.werr_line, ext_sync};
  assign lockstep   = cfg.cfg.mode != MODE_SPLIT;
  // The fence for the cycle a resync ends follows the mode that resync applies
  assign lockstep_next = cfg.cfg.mode_next != MODE_SPLIT;
  assign halting    = rcv.busy || rcv.safe;

  // STATE
  hlsc_evt_t log_q[EVT_DEPTH];
  logic [EVT_DEPTH-1:0] log_nmi_q;  // wake event that also drives the NMI
  hlsc_evt_t window_q[WINDOW];  // copies of the entries at mptr_q and the two after it
  ptr_t head_q;  // oldest entry, leaves at verification
  ptr_t tptr_q;  // next entry for the trailing core
  ptr_t mptr_q;  // next entry the replaying lead has not matched
  ptr_t rptr_q;  // next entry to deliver to the replaying lead
  ptr_t tail_q;
  logic replay_q;
  logic [SEQ_W-1:0] end_seq_q;  // lead_last at the halt
  step_e tstep_q;
  step_e lstep_q;
  logic wfi_q;  // the youngest lead record is a WFI
  logic [SEQ_W-1:0] wfi_seq_q;
  logic [IRQ_W-1:0] sleep_q;
  logic sleep_nmi_q;
  logic nmi_prev_q;
  nmi_cnt_t nmi_count_q;  // NMIs owed to the lead, saturating
  logic trail_latch_q;
  logic [IRQ_W-1:0] lead_irq_q;
  logic [IRQ_W-1:0] lead_irq_prev_q;
  logic lead_nmi_prev_q;
  logic [SEQ_W-1:0] last_prev_q;  // lead_last before the records on lead_rec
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
  // The records leaving the lead trace_in are walked in slot order. A replaying lead is
  // matched against the window of retained entries, and outside a replay its traps and WFI
  // wake-ups append new entries.
  logic [SEQ_W-1:0] prev_seq[2];  // number before each record
  logic retained[WINDOW];

  assign prev_seq[0] = last_prev_q;
  assign prev_seq[1] = lead_rec.rec[0].seq;

  always_comb begin
    for (int k = 0; k < WINDOW; k++) retained[k] = (mptr_q + ptr_t'(k)) != tail_q;
  end

  logic                  walk_replay;
  logic      [      1:0] matched;
  logic                  miss;
  logic                  walk_wfi;
  logic      [SEQ_W-1:0] walk_wfi_seq;
  logic      [IRQ_W-1:0] walk_sleep;
  logic                  walk_nmi;
  logic      [      1:0] append_count;
  logic                  append_slot;
  hlsc_evt_t             append_evt   [2];
  logic      [      1:0] append_nmi;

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
    walk_wfi      = wfi_q;
    walk_wfi_seq  = wfi_seq_q;
    walk_sleep    = sleep_q | lead_irq_prev_q;
    walk_nmi      = sleep_nmi_q || lead_nmi_prev_q;
    append_count  = '0;
    append_slot   = 1'b0;
    append_evt[0] = '0;
    append_evt[1] = '0;
    append_nmi    = '0;

    for (int s = 0; s < 2; s++) begin
      r        = lead_rec.rec[s];
      trap_irq = r.kind == KIND_TRAP && r.trap_kind == TRAP_IRQ;
      trap_nmi = r.kind == KIND_TRAP && r.trap_kind == TRAP_NMI;
      trap_evt = trap_irq || trap_nmi;
      is_wfi   = r.kind == KIND_WFI;
      expected = window_q[matched];
      consumed = 1'b0;
      leave    = 1'b0;

      if (lead_rec.valid[s]) begin
        // Replay match
        if (walk_replay) begin
          if (retained[matched] && prev_seq[s] == expected.seq) begin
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
              leave = r.seq != window_q[matched].seq;
              miss  = miss || leave;
            end else begin
              leave = 1'b1;
              miss  = miss || seq_before(r.seq, end_seq_q);
            end
          end

          if (leave) walk_replay = 1'b0;
        end

        // New entries. WFIs are followed in a replay too, because a lead that leaves the
        // logged path right after one still owes the trailing core its wake event.
        if (lockstep) begin
          if (walk_wfi) begin
            if (!trap_evt && !walk_replay) begin
              append_evt[append_slot] = '{seq: walk_wfi_seq, kind: EVT_WAKE, lines: walk_sleep};
              append_nmi[append_slot] = walk_nmi;
              append_count            = append_count + 1'b1;
              append_slot             = 1'b1;
            end
            walk_wfi = 1'b0;
          end
          if (trap_evt && !walk_replay) begin
            append_evt[append_slot] = '{
                seq: prev_seq[s],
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
            walk_nmi     = lead_nmi_prev_q;
          end
        end
      end
    end

    // The sequencer ends the replay
    if (walk_replay && rcv.replay_end) begin
      walk_replay = 1'b0;
    end
  end

  // LOG UPDATE
  // The entries up to keep_end stay, and count_after includes the appends, not the frees.
  hlsc_evt_t                 log_next     [EVT_DEPTH];
  logic      [EVT_DEPTH-1:0] log_nmi_next;
  logic                      dropping;
  ptr_t                      drop_ptr;
  ptr_t                      keep_end;
  ptr_t                      count_after;
  ptr_t                      tail_next;
  // Observed by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                      overflow;
  /* verilator lint_on UNUSEDSIGNAL */

  assign dropping = replay_q && !walk_replay;
  assign drop_ptr = mptr_q + ptr_t'(matched);
  assign keep_end = dropping ? drop_ptr : tail_q;

  always_comb begin
    log_next    = log_q;
    log_nmi_next = log_nmi_q;
    overflow    = 1'b0;
    count_after = dropping ? (mptr_q - head_q) + ptr_t'(matched) : tail_q - head_q;
    for (int k = 0; k < 2; k++) begin
      if (k < int'(append_count)) begin
        if (count_after < ptr_t'(EVT_DEPTH)) begin
          log_next[slot_of(keep_end+ptr_t'(k))] = append_evt[k];
          log_nmi_next[slot_of(keep_end+ptr_t'(k))] = append_nmi[k];
          count_after = count_after + 1'b1;
        end else begin
          overflow = 1'b1;
        end
      end
    end
    tail_next = head_q + count_after;
  end

  // NMIs DROPPED AT THE END OF A REPLAY
  // Counted from flops for each number of entries the walk can match, so that the walk only
  // selects one count.
  logic     [PTR_W-1:0] nmi_ahead;  // NMI entries from the match pointer to the tail
  logic     [PTR_W-1:0] nmi_after_one;
  logic     [PTR_W-1:0] nmi_after_two;
  nmi_cnt_t             nmi_dropped;

  always_comb begin
    logic [PTR_W-1:0] span;
    logic [PTR_W-1:0] offset;
    logic [PTR_W-1:0] lost;
    span      = tail_q - mptr_q;
    nmi_ahead = '0;
    for (int i = 0; i < EVT_DEPTH; i++) begin
      offset = PTR_W'(i) - PTR_W'(slot_of(mptr_q));
      offset[EVT_PTR_W] = 1'b0;
      if (offset < span && log_q[i].kind == EVT_NMI) nmi_ahead = nmi_ahead + 1'b1;
    end
    nmi_after_one = nmi_ahead - PTR_W'(window_q[0].kind == EVT_NMI);
    nmi_after_two = nmi_after_one - PTR_W'(window_q[1].kind == EVT_NMI);

    // Entries matched in this cycle are not dropped
    case (matched)
      2'd0:    lost = nmi_ahead;
      2'd1:    lost = nmi_after_one;
      default: lost = nmi_after_two;
    endcase
    nmi_dropped = '0;
    if (dropping) begin
      if (lost > PTR_W'(NMI_CNT_MAX)) nmi_dropped = nmi_cnt_t'(NMI_CNT_MAX);
      else nmi_dropped = nmi_cnt_t'(lost);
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

  // MATCH WINDOW
  // Nothing is appended while the walk still matches, so the entries behind the window are
  // read from the log flops.
  hlsc_evt_t window_behind[2];
  hlsc_evt_t window_next[WINDOW];

  assign window_behind[0] = log_q[slot_of(mptr_q+ptr_t'(3))];
  assign window_behind[1] = log_q[slot_of(mptr_q+ptr_t'(4))];

  always_comb begin
    case (matched)
      2'd0:    window_next = window_q;
      2'd1:    window_next = '{window_q[1], window_q[2], window_behind[0]};
      default: window_next = '{window_q[2], window_behind[0], window_behind[1]};
    endcase
  end

  // LEAD DELIVERY DURING A REPLAY
  hlsc_evt_t             lead_evt;
  hlsc_evt_t             lead_after;
  logic                  lead_pending;
  logic                  lead_pending_after;
  logic                  lead_advance;
  ptr_t                  mptr_next;
  ptr_t                  rptr_next;
  step_e                 lstep_next;
  evt_kind_e             lead_next_kind;
  logic      [IRQ_W-1:0] lead_next_lines;
  logic                  lead_next_nmi;
  logic      [SEQ_W-1:0] lead_seq_hold;
  logic      [SEQ_W-1:0] lead_seq_open;

  assign lead_evt           = log_q[slot_of(rptr_q)];
  assign lead_after         = log_q[slot_of(rptr_q+1'b1)];
  assign lead_pending       = replay_q && rptr_q != tail_q;
  assign lead_pending_after = (rptr_q + 1'b1) != tail_q;
  // The lead fence admits exactly S + 1 in the open step, so any record is that one
  assign lead_advance       = lstep_q == STEP_OPEN && lead_rec.peek_valid[0];

  always_comb begin
    lstep_next = lstep_q;
    if (lstep_q == STEP_HOLD) begin
      if (lead_pending && !halting && lead_rec.peek_last_seq == lead_evt.seq) begin
        lstep_next = STEP_OPEN;
      end
    end else if (lead_advance) begin
      lstep_next = STEP_HOLD;
      if (!halting && lead_pending_after && lead_after.seq == lead_rec.peek_last_seq) begin
        lstep_next = STEP_OPEN;
      end
    end

    if (walk_replay) begin
      mptr_next = mptr_q + ptr_t'(matched);
      rptr_next = rptr_q + ptr_t'(lead_advance);
    end else begin
      mptr_next  = tail_next;
      rptr_next  = tail_next;
      lstep_next = STEP_HOLD;
    end
  end

  // Nothing is appended while the walk still matches, so the entries left are the retained
  // ones behind the matched count
  logic left_after;

  always_comb begin
    case (matched)
      2'd0:    left_after = retained[0];
      2'd1:    left_after = retained[1];
      default: left_after = retained[2];
    endcase
  end

  // LEAD LEAVING THE LOG
  // A record on the lead commit port that the walk will find off the logged path ends the
  // replay with that record, so the lead fence must already be open in the next cycle. The
  // fence admits exactly S + 1 in the open step, so only the WFI at the next event can have
  // an entry, and in the hold step only a WFI at S.
  logic lead_leaving;
  logic replay_hold;

  always_comb begin
    // Only the number, kind and cause of a record matter here
    /* verilator lint_off UNUSEDSIGNAL */
    hlsc_rec_t r;
    /* verilator lint_on UNUSEDSIGNAL */
    logic trap_irq;
    logic trap_nmi;
    logic off_path;
    lead_leaving = 1'b0;
    for (int s = 0; s < 2; s++) begin
      r        = lead_rec.peek_rec[s];
      trap_irq = r.kind == KIND_TRAP && r.trap_kind == TRAP_IRQ;
      trap_nmi = r.kind == KIND_TRAP && r.trap_kind == TRAP_NMI;
      off_path = 1'b0;
      if (lstep_q == STEP_OPEN) begin
        if (s == 0) begin
          case (lead_evt.kind)
            EVT_WAKE: off_path = trap_irq || trap_nmi;
            EVT_NMI:  off_path = !trap_nmi;
            default:  off_path = !trap_irq || cause_line(r.val[4:0]) != lead_evt.lines;
          endcase
          if (r.kind == KIND_WFI && !(lead_pending_after && lead_after.seq == r.seq)) begin
            off_path = 1'b1;
          end
        end
      end else if (r.kind == KIND_WFI && !(lead_pending && lead_evt.seq == r.seq)) begin
        off_path = 1'b1;
      end
      if (lead_rec.peek_valid[s] && off_path) lead_leaving = 1'b1;
    end
  end

  // Lead delivery and fence in the next cycle
  assign lead_next_kind = lead_advance ? lead_after.kind : lead_evt.kind;
  assign lead_next_lines = lead_advance ? lead_after.lines : lead_evt.lines;
  assign lead_next_nmi = lead_advance ? log_nmi_q[slot_of(
      rptr_q+1'b1
  )] : log_nmi_q[slot_of(
      rptr_q
  )];
  assign lead_seq_hold = lead_advance ? lead_after.seq : lead_evt.seq;
  assign lead_seq_open = lead_advance ? lead_after.seq + 1'b1 : lead_evt.seq + 1'b1;
  assign replay_hold = walk_replay && !lead_leaving &&
      (lead_advance ? lead_pending_after : rptr_q != tail_q);

  // FRESH EVENT
  // The first event that the records on lead_rec create, found without the replay match.
  // Outside a replay it is appended at the tail in this cycle, and the trailing core may
  // start on it at once.
  logic      fresh_valid;
  hlsc_evt_t fresh_evt;
  logic      fresh_nmi;

  always_comb begin
    // Only the number, kind and cause of a record matter here
    /* verilator lint_off UNUSEDSIGNAL */
    hlsc_rec_t r0;
    hlsc_rec_t r1;
    /* verilator lint_on UNUSEDSIGNAL */
    r0          = lead_rec.rec[0];
    r1          = lead_rec.rec[1];
    fresh_valid = 1'b0;
    fresh_evt   = '{seq: last_prev_q, kind: EVT_WAKE, lines: sleep_q | lead_irq_prev_q};
    fresh_nmi   = sleep_nmi_q || lead_nmi_prev_q;
    if (lead_rec.valid[0] && (wfi_q || is_trap_evt(r0.kind, r0.trap_kind))) begin
      fresh_valid = 1'b1;
    end else if (lead_rec.valid[1] && (r0.kind == KIND_WFI || is_trap_evt(
            r1.kind, r1.trap_kind
        ))) begin
      fresh_valid     = 1'b1;
      fresh_evt.seq   = r0.seq;
      fresh_evt.lines = lead_irq_prev_q;
      fresh_nmi       = lead_nmi_prev_q;
      r0              = r1;
    end
    if (is_trap_evt(r0.kind, r0.trap_kind)) begin
      fresh_evt.kind  = r0.trap_kind == TRAP_NMI ? EVT_NMI : EVT_IRQ;
      fresh_evt.lines = r0.trap_kind == TRAP_NMI ? '0 : cause_line(r0.val[4:0]);
      fresh_nmi       = 1'b0;
    end
  end

  // TRAILING DELIVERY
  // Only entries the lead has taken (all of them outside a replay) are delivered, so the
  // trailing core never takes an interrupt the lead did not. The trailing core's next event
  // is read from the log flops, or is the fresh event when the log holds none for it.
  logic                  fresh_ready;
  logic                  cur_in_log;
  logic                  after_in_log;
  hlsc_evt_t             trail_evt;
  hlsc_evt_t             trail_after;
  logic                  trail_ready;
  logic                  trail_ready_after;
  logic                  trail_advance;
  ptr_t                  tptr_next;
  step_e                 tstep_next;
  evt_kind_e             trail_next_kind;
  logic      [IRQ_W-1:0] trail_next_lines;
  logic                  trail_evt_nmi;
  logic                  trail_after_nmi;
  logic                  trail_next_nmi;

  assign fresh_ready = fresh_valid && !replay_q && !rcv.replay;
  assign cur_in_log = tptr_q != tail_q;
  assign after_in_log = (tptr_q + 1'b1) != tail_q;
  assign trail_evt = cur_in_log ? log_q[slot_of(tptr_q)] : fresh_evt;
  assign trail_after = after_in_log ? log_q[slot_of(tptr_q+1'b1)] : fresh_evt;
  assign trail_evt_nmi = cur_in_log ? log_nmi_q[slot_of(tptr_q)] : fresh_nmi;
  assign trail_after_nmi = after_in_log ? log_nmi_q[slot_of(tptr_q+1'b1)] : fresh_nmi;
  assign trail_ready = cur_in_log ? tptr_q != mptr_q : fresh_ready;
  assign trail_ready_after = after_in_log ? (tptr_q + 1'b1) != mptr_q : fresh_ready;
  // The trailing fence admits exactly S + 1 in the open step, so any record is that one
  assign trail_advance = tstep_q == STEP_OPEN && trail_rec.peek_valid[0];

  always_comb begin
    tptr_next  = tptr_q;
    tstep_next = tstep_q;
    if (tstep_q == STEP_HOLD) begin
      if (lockstep && !halting && trail_ready && trail_rec.peek_last_seq == trail_evt.seq) begin
        tstep_next = STEP_OPEN;
      end
    end else if (trail_advance) begin
      tptr_next  = tptr_q + 1'b1;
      tstep_next = STEP_HOLD;
      if (!halting && trail_ready_after && trail_after.seq == trail_rec.peek_last_seq) begin
        tstep_next = STEP_OPEN;
      end
    end
  end

  assign trail_next_kind  = trail_advance ? trail_after.kind : trail_evt.kind;
  assign trail_next_lines = trail_advance ? trail_after.lines : trail_evt.lines;
  assign trail_next_nmi   = trail_advance ? trail_after_nmi : trail_evt_nmi;

  // TRAILING FENCE
  // The lead bound is lead_last of the next cycle, or S of the first event that the records
  // on the lead commit port create. Older events hold the fence through the trailing core's
  // next event.
  logic [      1:0] port_evt;
  logic             youngest_wfi;
  logic [SEQ_W-1:0] lead_bound;
  logic             log_kept;
  logic [SEQ_W-1:0] log_seq;
  logic [SEQ_W-1:0] log_hold;
  logic [SEQ_W-1:0] fresh_hold;
  logic [SEQ_W-1:0] fence_log;
  logic [SEQ_W-1:0] fence_fresh;
  logic [SEQ_W-1:0] fence_next;

  assign youngest_wfi = lockstep && (lead_rec.valid[1] ? lead_rec.rec[1].kind == KIND_WFI :
                                     lead_rec.valid[0] ? lead_rec.rec[0].kind == KIND_WFI : wfi_q);
  assign port_evt[0] = lead_rec.peek_valid[0] && (youngest_wfi || is_trap_evt(
      lead_rec.peek_rec[0].kind, lead_rec.peek_rec[0].trap_kind
  ));
  assign port_evt[1] = lead_rec.peek_valid[1] && (lead_rec.peek_rec[0].kind == KIND_WFI ||
      is_trap_evt(
      lead_rec.peek_rec[1].kind, lead_rec.peek_rec[1].trap_kind
  ));
  assign lead_bound = port_evt[0] ? lead_rec.last_seq :
                      port_evt[1] ? lead_rec.peek_rec[0].seq : lead_rec.peek_last_seq;

  // An entry that a replay drops in this cycle still holds the fence for one cycle, because
  // the drop comes late out of the replay match.
  assign log_seq = trail_advance ? log_q[slot_of(tptr_q+1'b1)].seq : log_q[slot_of(tptr_q)].seq;
  assign log_hold = (tstep_next == STEP_OPEN) ? log_seq + 1'b1 : log_seq;
  assign fresh_hold = (tstep_next == STEP_OPEN) ? fresh_evt.seq + 1'b1 : fresh_evt.seq;
  assign fence_log = seq_before(log_hold, lead_bound) ? log_hold : lead_bound;
  assign fence_fresh = seq_before(fresh_hold, lead_bound) ? fresh_hold : lead_bound;
  assign log_kept = trail_advance ? after_in_log : cur_in_log;

  always_comb begin
    // The trailing fence closes at the trailing core's last number in the cycle the halt
    // requests rise and keeps it until they fall, across the reload of the trace counters
    if (rcv.halt_next && halting) fence_next = trail_fence_seq_q;
    else if (rcv.halt_next || (rcv.drain && !lockstep)) fence_next = trail_rec.peek_last_seq;
    else if (log_kept) fence_next = fence_log;
    else if (fresh_valid) fence_next = fence_fresh;
    else fence_next = lead_bound;
  end

  // LINES AND NMI
  logic                 nmi_edge;
  nmi_cnt_t             nmi_count_next;
  logic                 trail_latch_next;
  logic                 trail_nmi_taken;
  logic                 wake_window;
  logic                 nearly_full;
  logic                 replay_masked;
  logic                 lead_masked;
  logic                 full_hold;
  logic                 event_hold;
  logic     [IRQ_W-1:0] lead_irq_next;
  logic                 lead_nmi_next;
  logic     [IRQ_W-1:0] trail_irq_next;
  logic                 trail_nmi_next;
  logic                 nmi_taken;

  assign nmi_edge = nmi_sync && !nmi_prev_q;

  // In a replay the lead takes only delivered NMIs, which were owed before
  assign nmi_taken = !replay_q &&
      ((lead_rec.peek_valid[0] && lead_rec.peek_rec[0].kind == KIND_TRAP &&
        lead_rec.peek_rec[0].trap_kind == TRAP_NMI) ||
       (lead_rec.peek_valid[1] && lead_rec.peek_rec[1].kind == KIND_TRAP &&
        lead_rec.peek_rec[1].trap_kind == TRAP_NMI));
  assign trail_nmi_taken =
      (trail_rec.peek_valid[0] && trail_rec.peek_rec[0].kind == KIND_TRAP &&
       trail_rec.peek_rec[0].trap_kind == TRAP_NMI) ||
      (trail_rec.peek_valid[1] && trail_rec.peek_rec[1].kind == KIND_TRAP &&
       trail_rec.peek_rec[1].trap_kind == TRAP_NMI);

  // Edges merge into a pending NMI. NMIs dropped at the end of a replay were taken before
  // the rollback and are owed again on top of it.
  always_comb begin
    logic [NMI_CNT_W:0] total;
    total = {1'b0, nmi_count_q} + {1'b0, nmi_dropped};
    if (nmi_taken && total != '0) total = total - 1'b1;
    if (total > (NMI_CNT_W + 1)'(NMI_CNT_MAX)) nmi_count_next = nmi_cnt_t'(NMI_CNT_MAX);
    else nmi_count_next = nmi_cnt_t'(total);
    if (nmi_edge && nmi_count_next == '0) nmi_count_next = nmi_cnt_t'(1);
  end

  assign trail_latch_next = !lockstep && (nmi_edge || (trail_latch_q && !trail_nmi_taken));

  // A lead that sleeps after a WFI and has already seen a line may wake at any time. Its
  // lines are not masked for a nearly full log until its next record, because a line
  // that drops before that boundary would let the trailing core trap where the lead did
  // not. While the log is nearly full the lead fence holds such a lead instead.
  assign wake_window = walk_wfi && ((walk_sleep | lead_irq_q) != '0 || walk_nmi || lead_nmi_q);
  // The frees are known early, so they move the threshold rather than the late count
  assign nearly_full = count_after >= ptr_t'(MASK_AT) + ptr_t'(free_first) + ptr_t'(free_second);
  assign replay_masked = halting || walk_replay || (rcv.replay && !rcv.replay_end);
  assign lead_masked = replay_masked || (nearly_full && !wake_window);

  // A sleeping lead that keeps its lines with the log nearly full is held at its last record
  // instead, because a lead whose next record is again a WFI would add one entry a cycle.
  assign full_hold = !replay_masked && nearly_full && wake_window;

  // The trailing core takes two cycles for each event, so the lead is held for one cycle
  // after a record that logs one. Without it a WFI loop that wakes at once would pull a
  // trailing core that lags by L - 2 past its cut-off.
  assign event_hold = lockstep && !replay_masked && (port_evt != '0);

  // Lead fence request, registered by the recovery sequencer
  assign fence.evt_hold = replay_hold || full_hold || event_hold;
  assign fence.evt_seq = (full_hold || event_hold) ? lead_rec.peek_last_seq :
      (lstep_next == STEP_OPEN) ? lead_seq_open : lead_seq_hold;

  always_comb begin
    if (!lockstep) begin
      lead_irq_next  = live_lines;
      lead_nmi_next  = nmi_count_next != '0;
      trail_irq_next = live_lines;
      trail_nmi_next = trail_latch_next;
    end else begin
      lead_irq_next  = lead_masked ? '0 : live_lines;
      lead_nmi_next  = nmi_count_next != '0 && !lead_masked;
      trail_irq_next = '0;
      trail_nmi_next = 1'b0;
      if (lstep_next == STEP_OPEN && !rcv.flush) begin
        // A wake event drives its lines, and the NMI as well when the lead saw it asleep
        if (lead_next_kind == EVT_NMI) lead_nmi_next = 1'b1;
        else begin
          lead_irq_next = lead_irq_next | lead_next_lines;
          if (lead_next_kind == EVT_WAKE && lead_next_nmi) lead_nmi_next = 1'b1;
        end
      end
      if (tstep_next == STEP_OPEN && !rcv.flush) begin
        if (trail_next_kind == EVT_NMI) trail_nmi_next = 1'b1;
        else begin
          trail_irq_next = trail_next_lines;
          trail_nmi_next = trail_next_kind == EVT_WAKE && trail_next_nmi;
        end
      end
    end
  end

  // REGISTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < EVT_DEPTH; i++) log_q[i] <= '0;
      log_nmi_q <= '0;
      for (int k = 0; k < WINDOW; k++) window_q[k] <= '0;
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
      sleep_nmi_q       <= 1'b0;
      nmi_prev_q        <= 1'b0;
      nmi_count_q       <= '0;
      trail_latch_q     <= 1'b0;
      lead_irq_q        <= '0;
      lead_irq_prev_q   <= '0;
      lead_nmi_prev_q   <= 1'b0;
      last_prev_q       <= '1;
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
      log_nmi_q         <= log_nmi_next;
      nmi_prev_q        <= nmi_sync;
      nmi_count_q       <= nmi_count_next;
      lead_irq_q        <= lead_irq_next;
      lead_irq_prev_q   <= lead_irq_q;
      lead_nmi_prev_q   <= lead_nmi_q;
      last_prev_q       <= lead_rec.last_seq;
      lead_nmi_q        <= lead_nmi_next;
      trail_irq_q       <= trail_irq_next;
      trail_nmi_q       <= trail_nmi_next;
      trail_fence_en_q  <= lockstep_next || rcv.halt_next || rcv.drain;
      trail_fence_seq_q <= fence_next;
      miss_q            <= miss;
      left_q            <= walk_replay && left_after;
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
          for (int k = 0; k < WINDOW; k++) window_q[k] <= log_q[slot_of(head_q+ptr_t'(k))];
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
        sleep_nmi_q   <= 1'b0;
        trail_latch_q <= 1'b0;
      end else begin
        head_q        <= head_next;
        tail_q        <= tail_next;
        tptr_q        <= tptr_next;
        mptr_q        <= mptr_next;
        rptr_q        <= rptr_next;
        replay_q      <= walk_replay;
        tstep_q       <= tstep_next;
        lstep_q       <= lstep_next;
        wfi_q         <= walk_wfi;
        wfi_seq_q     <= walk_wfi_seq;
        sleep_q       <= walk_wfi ? walk_sleep : '0;
        sleep_nmi_q   <= walk_wfi && walk_nmi;
        trail_latch_q <= trail_latch_next;
        for (int k = 0; k < WINDOW; k++) window_q[k] <= window_next[k];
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
