// Interrupt synchronizers, lead presentation and event delivery to both cores.
module hlsc_irq_sync
  import hlsc_pkg::*;
#(
    // Named as the package sizes they replace
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned EVT_DEPTH = hlsc_pkg::EVT_DEPTH,  // log entries, a power of two
    /* verilator lint_on VARHIDDEN */
    parameter int unsigned EVENT_HOLD = 4  // lead cycles held after the first, per event record
) (
    input  logic                                clk,
    input  logic                                rst_n,
           hlsc_cfg_if.unit                     cfg,
           hlsc_rcv_if.irq                      rcv,
    input  logic                [IRQ_EXT_W-1:0] irq_in,
    input  logic                                nmi_in,
           hlsc_rec_if.snk                      lead_rec,
           hlsc_rec_if.snk                      trail_rec,
           hlsc_trail_rd_if.irq                 trail_rd,
           hlsc_verify_if.snk                   verify,
           hlsc_fence_if.irq                    fence,
           hlsc_ctl_if.irq                      ctl,
           hlsc_lead_rd_if.irq                  lead_rd,
    output logic                [    IRQ_W-1:0] lead_irq,
    output logic                                lead_nmi,
    output logic                [    IRQ_W-1:0] trail_irq,
    output logic                                trail_nmi,
    output logic                                trail_fence_en,
    output logic                [    SEQ_W-1:0] trail_fence_seq
);

  /* verilator lint_off VARHIDDEN */
  localparam int unsigned EVT_PTR_W = $clog2(EVT_DEPTH);
  /* verilator lint_on VARHIDDEN */
  localparam int unsigned PTR_W = EVT_PTR_W + 1;  // wrap bit on top
  localparam int unsigned NMI_CNT_W = 2;
  localparam int unsigned NMI_CNT_MAX = (1 << NMI_CNT_W) - 1;
  localparam int unsigned EVENT_HOLD_W = $clog2(EVENT_HOLD + 2);

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [NMI_CNT_W-1:0] nmi_cnt_t;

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
  ptr_t tptr_q;  // next entry for the trailing core
  ptr_t rptr_q;  // next entry to deliver to the replaying lead
  step_e tstep_q;
  step_e lstep_q;
  logic nmi_prev_q;
  nmi_cnt_t nmi_count_q;  // NMIs owed to the lead, saturating
  logic trail_latch_q;
  logic [IRQ_W-1:0] lead_irq_q;
  logic lead_nmi_q;
  logic [IRQ_W-1:0] trail_irq_q;
  logic trail_nmi_q;
  logic trail_fence_en_q;
  logic [SEQ_W-1:0] trail_fence_seq_q;
  logic [EVENT_HOLD_W-1:0] event_hold_q;  // lead cycles still held after an event record

  // EVENT LOG
  hlsc_evt_if #(.DEPTH(EVT_DEPTH)) evt ();

  hlsc_irq_log #(
      .EVT_DEPTH(EVT_DEPTH)
  ) u_log (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (cfg),
      .rcv     (rcv),
      .lead_rec(lead_rec),
      .verify  (verify),
      .ctl     (ctl),
      .evt     (evt)
  );

  assign evt.tptr      = tptr_q;
  assign evt.lead_irq  = lead_irq_q;
  assign evt.lead_nmi  = lead_nmi_q;
  assign evt.lead_read = lead_rd.present;

  // LEAD DELIVERY DURING A REPLAY
  hlsc_evt_t             lead_evt;
  hlsc_evt_t             lead_after;
  logic                  lead_pending;
  logic                  lead_pending_after;
  logic                  lead_advance;
  ptr_t                  rptr_next;
  step_e                 lstep_next;
  evt_kind_e             lead_next_kind;
  logic      [IRQ_W-1:0] lead_next_lines;
  logic                  lead_next_nmi;
  logic      [SEQ_W-1:0] lead_seq_hold;
  logic      [SEQ_W-1:0] lead_seq_open;
  logic      [SEQ_W-1:0] seq_plus     [EVT_DEPTH];

  assign lead_evt           = evt.entries[slot_of(rptr_q)];
  assign lead_after         = evt.entries[slot_of(rptr_q+1'b1)];
  assign lead_pending       = evt.replay && rptr_q != evt.tail;
  assign lead_pending_after = (rptr_q + 1'b1) != evt.tail;
  // The lead fence admits exactly S + 1 in the open step, so any record is that one
  assign lead_advance       = lstep_q == STEP_OPEN && lead_rec.peek_valid[0];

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

  // A lead record that leaves the logged path ends the replay in the next cycle, and the
  // entries that are left are dropped then. Step 2 stays closed, because a trap taken on it
  // would count as replayed while its event is dropped and owed again.
  always_comb begin
    lstep_next = lstep_q;
    if (lstep_q == STEP_HOLD) begin
      if (lead_pending && !halting && !lead_leaving && lead_rec.peek_last_seq == lead_evt.seq) begin
        lstep_next = STEP_OPEN;
      end
    end else if (lead_advance) begin
      lstep_next = STEP_HOLD;
      if (!halting && !lead_leaving && lead_pending_after &&
          lead_after.seq == lead_rec.peek_last_seq) begin
        lstep_next = STEP_OPEN;
      end
    end

    if (evt.walk_replay) begin
      rptr_next = rptr_q + ptr_t'(lead_advance);
    end else begin
      rptr_next  = evt.tail_next;
      lstep_next = STEP_HOLD;
    end
  end

  // Lead delivery and fence in the next cycle
  assign lead_next_kind = lead_advance ? lead_after.kind : lead_evt.kind;
  assign lead_next_lines = lead_advance ? lead_after.lines : lead_evt.lines;
  assign lead_next_nmi = lead_advance ? evt.entry_nmi[slot_of(
      rptr_q+1'b1
  )] : evt.entry_nmi[slot_of(
      rptr_q
  )];
  // S + 1 of every entry comes from the log registers, so the late select picks a sum
  always_comb begin
    for (int i = 0; i < EVT_DEPTH; i++) seq_plus[i] = evt.entries[i].seq + 1'b1;
  end

  assign lead_seq_hold = lead_advance ? lead_after.seq : lead_evt.seq;
  assign lead_seq_open = lead_advance ? seq_plus[slot_of(rptr_q+1'b1)] :
      seq_plus[slot_of(rptr_q)];
  assign replay_hold = evt.walk_replay && !lead_leaving &&
      (lead_advance ? lead_pending_after : rptr_q != evt.tail);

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

  assign fresh_ready = evt.fresh_valid && !evt.replay && !rcv.replay;
  assign cur_in_log = tptr_q != evt.tail;
  assign after_in_log = (tptr_q + 1'b1) != evt.tail;
  assign trail_evt = cur_in_log ? evt.entries[slot_of(tptr_q)] : evt.fresh_evt;
  assign trail_after = after_in_log ? evt.entries[slot_of(tptr_q+1'b1)] : evt.fresh_evt;
  assign trail_evt_nmi = cur_in_log ? evt.entry_nmi[slot_of(tptr_q)] : evt.fresh_nmi;
  assign trail_after_nmi = after_in_log ? evt.entry_nmi[slot_of(tptr_q+1'b1)] : evt.fresh_nmi;
  assign trail_ready = cur_in_log ? tptr_q != evt.mptr : fresh_ready;
  assign trail_ready_after = after_in_log ? (tptr_q + 1'b1) != evt.mptr : fresh_ready;
  // The trailing fence admits exactly S + 1 in the open step, so any record or read is that
  // one. The core retires a load whose read was accepted before any interrupt, so the step
  // can end at the read and the reads after S + 1 need not wait for its answer.
  assign trail_advance = tstep_q == STEP_OPEN && (trail_rec.peek_valid[0] || trail_rd.accept);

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
                                     lead_rec.valid[0] ? lead_rec.rec[0].kind == KIND_WFI :
                                     evt.wfi);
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
  assign log_seq = trail_advance ? evt.entries[slot_of(
      tptr_q+1'b1
  )].seq : evt.entries[slot_of(
      tptr_q
  )].seq;
  assign log_hold = (tstep_next == STEP_OPEN) ? log_seq + 1'b1 : log_seq;
  assign fresh_hold = (tstep_next == STEP_OPEN) ? evt.fresh_evt.seq + 1'b1 : evt.fresh_evt.seq;
  assign fence_log = seq_before(log_hold, lead_bound) ? log_hold : lead_bound;
  assign fence_fresh = seq_before(fresh_hold, lead_bound) ? fresh_hold : lead_bound;
  assign log_kept = trail_advance ? after_in_log : cur_in_log;

  always_comb begin
    // The trailing fence closes at the trailing core's last number in the cycle the halt
    // requests rise and keeps it until they fall, across the reload of the trace counters
    if (rcv.halt_next && halting) fence_next = trail_fence_seq_q;
    else if (rcv.halt_next || (rcv.drain && !lockstep)) fence_next = trail_rec.peek_last_seq;
    else if (log_kept) fence_next = fence_log;
    else if (evt.fresh_valid) fence_next = fence_fresh;
    else fence_next = lead_bound;
  end

  // LINES AND NMI
  logic                 nmi_edge;
  nmi_cnt_t             nmi_count_next;
  logic                 trail_latch_next;
  logic                 trail_nmi_taken;
  logic                 port_wfi;
  logic                 wake_wfi;
  logic     [IRQ_W-1:0] wake_lines;
  logic                 wake_nmi;
  logic                 wake_window;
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

  // In a replay the lead takes only delivered NMIs, which were owed before. In the cycle the
  // replay ends the records on the commit port are walked as new ones, and an NMI trap
  // among them takes one that the end has made pending again.
  assign nmi_taken = !evt.walk_replay &&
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
    total = {1'b0, nmi_count_q} + {1'b0, evt.nmi_dropped};
    if (nmi_taken && total != '0) total = total - 1'b1;
    if (total > (NMI_CNT_W + 1)'(NMI_CNT_MAX)) nmi_count_next = nmi_cnt_t'(NMI_CNT_MAX);
    else nmi_count_next = nmi_cnt_t'(total);
    if (nmi_edge && nmi_count_next == '0) nmi_count_next = nmi_cnt_t'(1);
  end

  assign trail_latch_next = !lockstep && (nmi_edge || (trail_latch_q && !trail_nmi_taken));

  // WAKE WINDOW
  // A lead that has retired a WFI and has seen a line or the NMI since may wake at any time.
  // It keeps what it has seen, unmasked for a nearly full log, until the record after the
  // WFI, because a line that drops before that boundary would let the trailing core trap
  // where the lead did not. While the log is nearly full the lead fence holds such a lead
  // instead. The window is taken after the records on the commit port, which the walk only
  // sees in the next cycle.
  assign port_wfi = lead_rec.peek_valid[1] ? lead_rec.peek_rec[1].kind == KIND_WFI :
      lead_rec.peek_rec[0].kind == KIND_WFI;

  always_comb begin
    if (lead_rec.peek_valid[0]) begin
      wake_wfi   = lockstep && port_wfi;
      wake_lines = lead_irq_q;
      wake_nmi   = lead_nmi_q;
    end else begin
      wake_wfi   = evt.walk_wfi;
      wake_lines = evt.walk_sleep | lead_irq_q;
      wake_nmi   = evt.walk_nmi || lead_nmi_q;
    end
  end

  assign wake_window = wake_wfi && (wake_lines != '0 || wake_nmi);
  assign replay_masked = halting || evt.walk_replay || (rcv.replay && !rcv.replay_end);
  assign lead_masked = replay_masked || (evt.nearly_full && !wake_window);

  // A sleeping lead that keeps its lines with the log nearly full is held at its last record
  // instead, because a lead whose next record is again a WFI would add one entry a cycle.
  assign full_hold = !replay_masked && evt.nearly_full && wake_window;

  // EVENT HOLD
  // The trailing core takes up to five cycles for an event (a load-class S + 1 is read in
  // step 2 and answered three cycles later), so the lead is held for five cycles after every
  // record that logs an event, and in a replay after every S + 1 on the logged path. The
  // count does not hold a lead between the end of the logged path and the end of the replay.
  logic [EVENT_HOLD_W-1:0] event_hold_next;
  logic                    event_start;
  logic                    replay_step;
  logic                    hold_kept;

  assign replay_step = evt.walk_replay && lead_advance && !lead_leaving;
  assign event_start = lockstep &&
      ((!replay_masked && port_evt != '0) || (!halting && replay_step));
  assign hold_kept = lockstep && !halting && (evt.walk_replay || !(rcv.replay && !rcv.replay_end));
  assign event_hold = event_start || (hold_kept && event_hold_q != '0);

  always_comb begin
    event_hold_next = event_hold_q;
    if (event_hold_q != '0) event_hold_next = event_hold_q - 1'b1;
    if (event_start) event_hold_next = EVENT_HOLD_W'(EVENT_HOLD);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) event_hold_q <= '0;
    else event_hold_q <= event_hold_next;
  end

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
      if (wake_window && !replay_masked) begin
        lead_irq_next = lead_irq_next | wake_lines;
        lead_nmi_next = lead_nmi_next || wake_nmi;
      end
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

  // PACE LIMIT
  hlsc_lead_pace u_pace (
      .clk          (clk),
      .rst_n        (rst_n),
      .lockstep     (lockstep),
      .lockstep_next(lockstep_next),
      .halting      (halting),
      .replay       (rcv.replay),
      .replay_next  ((rcv.replay && !rcv.replay_end) || (rcv.busy && rcv.discard)),
      .latency      (cfg.cfg.latency),
      .rec_valid    (lead_rec.peek_valid),
      .rec_kind     ({lead_rec.peek_rec[1].kind, lead_rec.peek_rec[0].kind}),
      .rec_laf      ({lead_rec.peek_rec[1].laf, lead_rec.peek_rec[0].laf}),
      .rec_evt      ({port_evt[1], port_evt[0] || lead_advance}),
      .last_seq     (lead_rec.peek_last_seq),
      .youngest_wfi (youngest_wfi),
      .lines_seen   (live_lines != '0 || nmi_count_q != '0 || nmi_edge),
      .pace_en      (fence.pace_en),
      .pace_seq     (fence.pace_seq)
  );

  assign fence.evt_last = full_hold || event_hold;

  // REGISTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tptr_q            <= '0;
      rptr_q            <= '0;
      tstep_q           <= STEP_HOLD;
      lstep_q           <= STEP_HOLD;
      nmi_prev_q        <= 1'b0;
      nmi_count_q       <= '0;
      trail_latch_q     <= 1'b0;
      lead_irq_q        <= '0;
      lead_nmi_q        <= 1'b0;
      trail_irq_q       <= '0;
      trail_nmi_q       <= 1'b0;
      trail_fence_en_q  <= 1'b1;
      trail_fence_seq_q <= '1;
    end else begin
      nmi_prev_q        <= nmi_sync;
      nmi_count_q       <= nmi_count_next;
      lead_irq_q        <= lead_irq_next;
      lead_nmi_q        <= lead_nmi_next;
      trail_irq_q       <= trail_irq_next;
      trail_nmi_q       <= trail_nmi_next;
      trail_fence_en_q  <= lockstep_next || rcv.halt_next || rcv.drain;
      trail_fence_seq_q <= fence_next;

      if (rcv.flush) begin
        // Rollback: the deliveries restart at the oldest kept entry. Resync: the log is
        // empty by then.
        if (rcv.discard && lockstep) begin
          tptr_q <= evt.head;
          rptr_q <= evt.head;
        end else begin
          tptr_q <= evt.tail;
          rptr_q <= evt.tail;
        end
        tstep_q       <= STEP_HOLD;
        lstep_q       <= STEP_HOLD;
        trail_latch_q <= 1'b0;
      end else begin
        tptr_q        <= tptr_next;
        rptr_q        <= rptr_next;
        tstep_q       <= tstep_next;
        lstep_q       <= lstep_next;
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

endmodule
