// Event log of lead interrupts and wake-ups, with the replay match against it.
module hlsc_irq_log
  import hlsc_pkg::*;
#(
    // Named as the package size it replaces
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned EVT_DEPTH = hlsc_pkg::EVT_DEPTH  // log entries, a power of two
    /* verilator lint_on VARHIDDEN */
) (
    input logic              clk,
    input logic              rst_n,
          hlsc_cfg_if.unit   cfg,
          hlsc_rcv_if.irq    rcv,
          hlsc_rec_if.snk    lead_rec,
          hlsc_verify_if.snk verify,
          hlsc_ctl_if.irq    ctl,
          hlsc_evt_if.log    evt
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

  logic lockstep;

  assign lockstep = cfg.cfg.mode != MODE_SPLIT;

  // STATE
  hlsc_evt_t log_q[EVT_DEPTH];
  logic [EVT_DEPTH-1:0] log_nmi_q;  // wake event that also drives the NMI
  hlsc_evt_t window_q[WINDOW];  // copies of the entries at mptr_q and the two after it
  logic window_load_q;  // the window is loaded from the log flops in this cycle
  ptr_t head_q;  // oldest entry, leaves at verification
  ptr_t mptr_q;  // next entry the replaying lead has not matched
  ptr_t ahead_q;  // entries from mptr_q to the tail
  ptr_t tail_q;
  logic replay_q;
  logic [SEQ_W-1:0] end_seq_q;  // lead_last at the halt
  logic wfi_q;  // the youngest lead record is a WFI
  logic [SEQ_W-1:0] wfi_seq_q;
  logic [IRQ_W-1:0] sleep_q;
  logic sleep_nmi_q;
  logic read_q;  // the lead presented a read in or after the cycle of that WFI record
  logic [IRQ_W-1:0] lead_irq_prev_q;
  logic lead_nmi_prev_q;
  logic lead_read_prev_q;
  logic in_nmi_q;  // the lead is in its NMI handler
  logic in_nmi_verified_q;  // the same after the verified records only
  logic [SEQ_W-1:0] last_prev_q;  // lead_last before the records on lead_rec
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
    for (int k = 0; k < WINDOW; k++) retained[k] = ahead_q > ptr_t'(k);
  end

  // Lines and NMI seen since the youngest WFI record. A lead that has presented a read is
  // committed to its next records, so what it sees after that cycle takes no part in its wake.
  // A read of the WFI's own cycle counts, so the lines of that cycle are the last ones kept.
  logic [IRQ_W-1:0] sleep_seen;
  logic             nmi_seen;

  assign sleep_seen = read_q ? sleep_q : sleep_q | lead_irq_prev_q;
  assign nmi_seen   = sleep_nmi_q || (!read_q && lead_nmi_prev_q);

  logic                  walk_replay;
  logic      [      1:0] matched;
  logic                  miss;
  logic                  walk_wfi;
  logic      [SEQ_W-1:0] walk_wfi_seq;
  logic      [IRQ_W-1:0] walk_sleep;
  logic                  walk_nmi;
  logic                  walk_read;
  // Observed by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                  halt_wake;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [      1:0] append_count;
  logic                  append_slot;
  hlsc_evt_t             append_evt   [2];
  logic      [      1:0] append_nmi;
  logic                  walk_in_nmi;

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
    walk_sleep    = sleep_seen;
    walk_nmi      = nmi_seen;
    walk_read     = read_q || lead_read_prev_q;
    halt_wake     = 1'b0;
    append_count  = '0;
    append_slot   = 1'b0;
    append_evt[0] = '0;
    append_evt[1] = '0;
    append_nmi    = '0;
    walk_in_nmi   = in_nmi_q;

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
        // logged path right after one still owes the trailing core its wake event. The NMI
        // bit is kept only for a lead in its NMI handler, because any other lead that saw
        // the NMI and did not trap had committed to its next record before the NMI came.
        if (lockstep) begin
          if (walk_wfi) begin
            if (!trap_evt && !walk_replay) begin
              append_evt[append_slot] = '{seq: walk_wfi_seq, kind: EVT_WAKE, lines: walk_sleep};
              append_nmi[append_slot] = walk_nmi && walk_in_nmi;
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
            walk_read    = lead_read_prev_q;
          end
        end

        if (trap_nmi) walk_in_nmi = 1'b1;
        else if (r.kind == KIND_MRET) walk_in_nmi = 1'b0;
      end
    end

    // The sequencer ends the replay
    if (walk_replay && rcv.replay_end) begin
      walk_replay = 1'b0;
    end

    // Rollback halt after the lead woke from its last WFI
    // A read presented in or after the cycle of the WFI record belongs to a later record,
    // because a load retires only after its answer. The lead retires that load before any
    // interrupt, so it woke at the WFI without a trap. Its wake event is logged at the flush,
    // because the replay must wake the lead at the WFI to reach that read. A walk that still
    // follows the replay has matched the WFI to its own entry.
    if (lockstep && rcv.flush && rcv.discard && !rcv.safe && walk_wfi && walk_read &&
        !walk_replay) begin
      halt_wake               = 1'b1;
      append_evt[append_slot] = '{seq: walk_wfi_seq, kind: EVT_WAKE, lines: walk_sleep};
      append_nmi[append_slot] = walk_nmi && walk_in_nmi;
      append_count            = append_count + 1'b1;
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

  // NMI HANDLER OF THE VERIFIED STATE
  // A rollback restores the lead's NMI-in-service bit as the shadow holds it
  logic in_nmi_verified_next;

  always_comb begin
    in_nmi_verified_next = in_nmi_verified_q;
    for (int s = 0; s < 2; s++) begin
      if (verify.valid[s] && verify.rec[s].kind == KIND_TRAP &&
          verify.rec[s].trap_kind == TRAP_NMI) begin
        in_nmi_verified_next = 1'b1;
      end else if (verify.valid[s] && verify.rec[s].kind == KIND_MRET) begin
        in_nmi_verified_next = 1'b0;
      end
    end
    if (!lockstep) in_nmi_verified_next = walk_in_nmi;
  end

  // VERIFIED ENTRIES LEAVE
  logic [SEQ_W-1:0] verified_seq;
  logic             free_first;
  logic             free_second;
  ptr_t             head_next;

  assign verified_seq = verify.valid[1] ? verify.rec[1].seq : verify.rec[0].seq;
  assign free_first = verify.valid[0] && head_q != evt.tptr && seq_before(
      log_q[slot_of(head_q)].seq, verified_seq
  );
  assign free_second = free_first && (head_q + 1'b1) != evt.tptr && seq_before(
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

  // MATCH POINTER
  ptr_t mptr_next;

  assign mptr_next = walk_replay ? mptr_q + ptr_t'(matched) : tail_next;

  // LINE MASK
  // The frees are known early, so they move the threshold rather than the late count
  logic nearly_full;

  assign nearly_full = count_after >= ptr_t'(MASK_AT) + ptr_t'(free_first) + ptr_t'(free_second);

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
    fresh_evt   = '{seq: last_prev_q, kind: EVT_WAKE, lines: sleep_seen};
    fresh_nmi   = in_nmi_q && nmi_seen;
    if (lead_rec.valid[0] && (wfi_q || is_trap_evt(r0.kind, r0.trap_kind))) begin
      fresh_valid = 1'b1;
    end else if (lead_rec.valid[1] && (r0.kind == KIND_WFI || is_trap_evt(
            r1.kind, r1.trap_kind
        ))) begin
      fresh_valid     = 1'b1;
      fresh_evt.seq   = r0.seq;
      fresh_evt.lines = lead_irq_prev_q;
      fresh_nmi       = in_nmi_q && lead_nmi_prev_q;
      r0              = r1;
    end
    if (is_trap_evt(r0.kind, r0.trap_kind)) begin
      fresh_evt.kind  = r0.trap_kind == TRAP_NMI ? EVT_NMI : EVT_IRQ;
      fresh_evt.lines = r0.trap_kind == TRAP_NMI ? '0 : cause_line(r0.val[4:0]);
      fresh_nmi       = 1'b0;
    end
  end

  // REGISTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < EVT_DEPTH; i++) log_q[i] <= '0;
      log_nmi_q <= '0;
      for (int k = 0; k < WINDOW; k++) window_q[k] <= '0;
      window_load_q     <= 1'b0;
      head_q            <= '0;
      mptr_q            <= '0;
      ahead_q           <= '0;
      tail_q            <= '0;
      replay_q          <= 1'b0;
      end_seq_q         <= '0;
      wfi_q             <= 1'b0;
      wfi_seq_q         <= '0;
      sleep_q           <= '0;
      sleep_nmi_q       <= 1'b0;
      read_q            <= 1'b0;
      lead_irq_prev_q   <= '0;
      lead_nmi_prev_q   <= 1'b0;
      lead_read_prev_q  <= 1'b0;
      in_nmi_q          <= 1'b0;
      in_nmi_verified_q <= 1'b0;
      last_prev_q       <= '1;
      miss_q            <= 1'b0;
      left_q            <= 1'b0;
      evt_valid_q       <= 1'b0;
      evt_q             <= '0;
    end else begin
      log_q             <= log_next;
      log_nmi_q         <= log_nmi_next;
      lead_irq_prev_q   <= evt.lead_irq;
      lead_nmi_prev_q   <= evt.lead_nmi;
      lead_read_prev_q  <= evt.lead_read;
      in_nmi_verified_q <= in_nmi_verified_next;
      last_prev_q       <= lead_rec.last_seq;
      miss_q            <= miss;
      left_q            <= walk_replay && left_after;
      evt_valid_q       <= append_count != '0;
      if (append_count != '0) evt_q <= append_evt[append_count[1]];

      // The window of a rollback is loaded in the cycle after the flush, from the log flops
      // that then hold the entries appended at the flush. Loading it from the log's next
      // state was too long a path, and no lead record arrives in that halt cycle.
      window_load_q <= rcv.flush && rcv.discard && lockstep;

      if (rcv.flush) begin
        // Rollback: every unverified entry is kept and replayed. Resync: the log is
        // empty by then, because every retired record has been verified.
        if (rcv.discard && lockstep) begin
          mptr_q    <= head_q;
          ahead_q   <= count_after;
          replay_q  <= 1'b1;
          in_nmi_q  <= in_nmi_verified_next;
          end_seq_q <= lead_rec.last_seq;
          tail_q    <= tail_next;
        end else begin
          head_q   <= tail_q;
          mptr_q   <= tail_q;
          ahead_q  <= '0;
          replay_q <= 1'b0;
          in_nmi_q <= walk_in_nmi;
        end
        wfi_q       <= 1'b0;
        sleep_q     <= '0;
        sleep_nmi_q <= 1'b0;
        read_q      <= 1'b0;
      end else begin
        head_q      <= head_next;
        tail_q      <= tail_next;
        mptr_q      <= mptr_next;
        ahead_q     <= walk_replay ? ahead_q - ptr_t'(matched) : '0;
        replay_q    <= walk_replay;
        in_nmi_q    <= walk_in_nmi;
        wfi_q       <= walk_wfi;
        wfi_seq_q   <= walk_wfi_seq;
        sleep_q     <= walk_wfi ? walk_sleep : '0;
        sleep_nmi_q <= walk_wfi && walk_nmi;
        read_q      <= walk_wfi && walk_read;
        for (int k = 0; k < WINDOW; k++) begin
          window_q[k] <= window_load_q ? log_q[slot_of(mptr_q+ptr_t'(k))] : window_next[k];
        end
      end
    end
  end

  // OUTPUTS
  assign evt.entries     = log_q;
  assign evt.entry_nmi   = log_nmi_q;
  assign evt.head        = head_q;
  assign evt.mptr        = mptr_q;
  assign evt.tail        = tail_q;
  assign evt.replay      = replay_q;
  assign evt.wfi         = wfi_q;
  assign evt.walk_replay = walk_replay;
  assign evt.walk_wfi    = walk_wfi;
  assign evt.walk_sleep  = walk_sleep;
  assign evt.walk_nmi    = walk_nmi;
  assign evt.tail_next   = tail_next;
  assign evt.nearly_full = nearly_full;
  assign evt.nmi_dropped = nmi_dropped;
  assign evt.fresh_valid = fresh_valid;
  assign evt.fresh_evt   = fresh_evt;
  assign evt.fresh_nmi   = fresh_nmi;
  assign rcv.rp_miss_evt = miss_q;
  assign rcv.rp_left_evt = left_q;
  assign ctl.evt_valid   = evt_valid_q;
  assign ctl.evt         = evt_q;

endmodule
