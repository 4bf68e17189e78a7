  // Lead record kinds drawn by the harness
  localparam logic [1:0] DRAW_OTHER = 2'd0;
  localparam logic [1:0] DRAW_WFI = 2'd1;
  localparam logic [1:0] DRAW_IRQ = 2'd2;
  localparam logic [1:0] DRAW_NMI = 2'd3;

  // UNIT
  hlsc_cfg_if cfg ();
  hlsc_rcv_if rcv ();
  hlsc_rec_if lead_rec ();
  hlsc_rec_if trail_rec ();
  hlsc_verify_if verify ();
  hlsc_lead_rd_if lead_rd ();
  hlsc_fence_if fence ();
  hlsc_ctl_if ctl ();
  hlsc_trail_rd_if trail_rd ();

  logic [IRQ_W-1:0] lead_irq;
  logic             lead_nmi;
  logic [IRQ_W-1:0] trail_irq;
  logic             trail_nmi;
  logic             trail_fence_en;
  seq_t             trail_fence_seq;

  always_comb begin
    cfg.cfg           = '0;
    cfg.cfg.mode      = MODE_ROLLBACK;
    cfg.cfg.mode_next = MODE_ROLLBACK;
  end

  assign ctl.werr_line = werr_line;

  // The lead is held for one cycle after an event record instead of five, so that the
  // covers reach several events within their depth. The length of the hold is checked in
  // simulation, and the trailing delivery does not depend on it.
  hlsc_irq_sync #(
      .EVT_DEPTH (DEPTH),
      .EVENT_HOLD(0)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg),
      .rcv            (rcv),
      .irq_in         (irq_in),
      .nmi_in         (nmi_in),
      .lead_rec       (lead_rec),
      .trail_rec      (trail_rec),
      .trail_rd       (trail_rd),
      .verify         (verify),
      .fence          (fence),
      .ctl            (ctl),
      .lead_rd        (lead_rd),
      .lead_irq       (lead_irq),
      .lead_nmi       (lead_nmi),
      .trail_irq      (trail_irq),
      .trail_nmi      (trail_nmi),
      .trail_fence_en (trail_fence_en),
      .trail_fence_seq(trail_fence_seq)
  );

  // LEAD CORE
  // Up to two records a cycle, numbered from 0 after reset. An interrupt trap takes a line
  // that the lead sees in that cycle, an NMI trap needs lead_nmi, and a lead that sleeps
  // after a WFI retires its next record only once it has seen a line or an NMI.
  seq_t lead_last_q;
  logic [1:0] lead_valid_q;
  hlsc_rec_t [1:0] lead_recs_q;
  logic asleep_q;  // the youngest lead record is a WFI
  logic trapped_q;  // the youngest lead record is an interrupt trap
  logic woken_q;  // a line or an NMI was seen since then
  logic [1:0] lead_valid;
  hlsc_rec_t [1:0] lead_recs;
  seq_t lead_peek_last;
  logic [1:0] lead_legal;
  logic [1:0] lead_events;  // events the records of this cycle create

  function automatic logic [IRQ_W-1:0] cause_line(input logic [4:0] code);
    logic [IRQ_W-1:0] line;
    line = '0;
    for (int i = 0; i < IRQ_W; i++) begin
      if (code == IRQ_CAUSE[i]) line[i] = 1'b1;
    end
    return line;
  endfunction

  always_comb begin
    lead_valid = {lead_count == 2'd2, lead_count != 2'd0};
    lead_recs  = '0;
    for (int s = 0; s < 2; s++) begin
      lead_recs[s].seq = lead_last_q + seq_t'(s + 1);
      case (lead_kind[s])
        DRAW_WFI: lead_recs[s].kind = KIND_WFI;
        DRAW_IRQ: begin
          lead_recs[s].kind      = KIND_TRAP;
          lead_recs[s].trap_kind = TRAP_IRQ;
          lead_recs[s].val[4:0]  = lead_cause[s];
        end
        DRAW_NMI: begin
          lead_recs[s].kind      = KIND_TRAP;
          lead_recs[s].trap_kind = TRAP_NMI;
        end
        default:  lead_recs[s].kind = KIND_OTHER;
      endcase
    end
    lead_peek_last = lead_last_q + seq_t'(lead_count == 2'd2 ? 2 : lead_count);

    // A record is legal when its trap is offered, and after a WFI only once the lead woke
    for (int s = 0; s < 2; s++) begin
      lead_legal[s] = 1'b1;
      if (lead_kind[s] == DRAW_IRQ) lead_legal[s] = (cause_line(lead_cause[s]) & lead_irq) != '0;
      if (lead_kind[s] == DRAW_NMI) lead_legal[s] = lead_nmi;
    end
    if (asleep_q && !(woken_q || lead_irq != '0 || lead_nmi))
      lead_legal[0] = lead_legal[0] && lead_count == 2'd0;
    if (lead_kind[0] == DRAW_WFI && !(lead_irq != '0 || lead_nmi)) lead_legal[1] = 1'b0;

    // A trap clears the interrupt enable, so the handler's first record is no trap
    if (trapped_q && lead_kind[0] inside {DRAW_IRQ, DRAW_NMI}) lead_legal[0] = 1'b0;
    if (lead_kind[0] inside {DRAW_IRQ, DRAW_NMI} && lead_kind[1] inside {DRAW_IRQ, DRAW_NMI}) begin
      lead_legal[1] = 1'b0;
    end
    lead_events = '0;
    for (int s = 0; s < 2; s++) begin
      if (lead_valid[s]) begin
        if (lead_kind[s] inside {DRAW_IRQ, DRAW_NMI}) lead_events = lead_events + 2'd1;
        else if (s == 0 ? asleep_q : lead_kind[0] == DRAW_WFI) lead_events = lead_events + 2'd1;
      end
    end
  end

  // A read belongs to a record after those of its cycle. After a WFI the lead presents one
  // once it woke, which can be in the cycle of the WFI record itself.
  logic lead_awake;
  logic read_open_q;  // a read was presented and no record has retired since

  assign lead_awake = lead_count != 2'd0 ?
      lead_kind[lead_count==2'd2] != DRAW_WFI || lead_irq != '0 || lead_nmi :
      !asleep_q || woken_q || lead_irq != '0 || lead_nmi;
  assign lead_rd.present = lead_read;

  assign lead_rec.peek_valid    = lead_valid;
  assign lead_rec.peek_rec      = lead_recs;
  assign lead_rec.peek_last_seq = lead_peek_last;
  assign lead_rec.valid         = lead_valid_q;
  assign lead_rec.rec           = lead_recs_q;
  assign lead_rec.last_seq      = lead_last_q;

  // TRAILING CORE
  // Up to two records a cycle, each admitted by the trailing fence of that cycle.
  seq_t trail_last_q;
  logic [1:0] trail_valid_q;
  hlsc_rec_t [1:0] trail_recs_q;
  logic [1:0] trail_valid;
  hlsc_rec_t [1:0] trail_recs;
  seq_t trail_peek_last;

  always_comb begin
    trail_valid = {trail_count == 2'd2, trail_count != 2'd0};
    trail_recs  = '0;
    for (int s = 0; s < 2; s++) trail_recs[s].seq = trail_last_q + seq_t'(s + 1);
    trail_peek_last = trail_last_q + seq_t'(trail_count == 2'd2 ? 2 : trail_count);
  end

  assign trail_rec.peek_valid    = trail_valid;
  assign trail_rec.peek_rec      = trail_recs;
  assign trail_rec.peek_last_seq = trail_peek_last;
  assign trail_rec.valid         = trail_valid_q;
  assign trail_rec.rec           = trail_recs_q;
  assign trail_rec.last_seq      = trail_last_q;
  assign trail_rd.accept         = trail_read;

  // VERIFICATION
  // In sequence order, only of records both cores retired
  seq_t ver_last_q;
  logic [1:0] ver_valid;
  seq_t ver_peek_last;

  always_comb begin
    ver_valid  = {verify_count == 2'd2, verify_count != 2'd0};
    verify.rec = '0;
    for (int s = 0; s < 2; s++) verify.rec[s].seq = ver_last_q + seq_t'(s + 1);
    ver_peek_last = ver_last_q + seq_t'(verify_count == 2'd2 ? 2 : verify_count);
  end

  assign verify.valid = ver_valid;

  // Lead, trailing core and verification are ahead of each other in this order
  function automatic logic in_order(input seq_t low, input seq_t high);
    return seq_at_or_before(low, high) && (high - low) < seq_t'(64);
  endfunction
