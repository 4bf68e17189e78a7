// Proof harness for delivery of logged events to the trailing core at a small log depth.
module hlsc_irq_sync_proof
  import hlsc_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic [IRQ_EXT_W-1:0]      irq_in,
    input logic                      nmi_in,
    input logic                      werr_line,
    input logic [          1:0]      lead_count,
    input logic [          1:0][1:0] lead_kind,
    input logic [          1:0][4:0] lead_cause,
    input logic [          1:0]      trail_count,
    input logic [          1:0]      verify_count,
    input logic                      track
);

  localparam int unsigned DEPTH = 4;  // log entries
  localparam int unsigned NUM_W = 4;  // counts up to the depth and the appends of a cycle
  localparam int unsigned LOG_MAX = DEPTH - 1;  // one above the level that masks the lines

  typedef logic [NUM_W-1:0] num_t;
  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [$clog2(DEPTH):0] ptr_t;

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
  hlsc_fence_if fence ();
  hlsc_ctl_if ctl ();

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

  assign rcv.busy       = 1'b0;
  assign rcv.halt_next  = 1'b0;
  assign rcv.discard    = 1'b0;
  assign rcv.drain      = 1'b0;
  assign rcv.flush      = 1'b0;
  assign rcv.seq_load   = 1'b0;
  assign rcv.seq_value  = '0;
  assign rcv.replay     = 1'b0;
  assign rcv.replay_end = 1'b0;
  assign rcv.safe       = 1'b0;
  assign ctl.werr_line  = werr_line;

  hlsc_irq_sync #(
      .EVT_DEPTH(DEPTH)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg),
      .rcv            (rcv),
      .irq_in         (irq_in),
      .nmi_in         (nmi_in),
      .lead_rec       (lead_rec),
      .trail_rec      (trail_rec),
      .verify         (verify),
      .fence          (fence),
      .ctl            (ctl),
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
  logic started_q = 1'b0;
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

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    if (!rst_n) begin
      lead_last_q   <= '1;
      lead_valid_q  <= '0;
      trail_last_q  <= '1;
      trail_valid_q <= '0;
      ver_last_q    <= '1;
      asleep_q      <= 1'b0;
      woken_q       <= 1'b0;
      trapped_q     <= 1'b0;
    end else begin
      lead_last_q   <= lead_peek_last;
      lead_valid_q  <= lead_valid;
      lead_recs_q   <= lead_recs;
      trail_last_q  <= trail_peek_last;
      trail_valid_q <= trail_valid;
      trail_recs_q  <= trail_recs;
      ver_last_q    <= ver_peek_last;
      if (lead_count != 2'd0) begin
        asleep_q  <= lead_kind[lead_count==2'd2] == DRAW_WFI;
        trapped_q <= lead_kind[lead_count==2'd2] inside {DRAW_IRQ, DRAW_NMI};
        woken_q   <= 1'b0;
      end else if (lead_irq != '0 || lead_nmi) begin
        woken_q <= 1'b1;
      end
    end
  end

  // LEAD FENCE
  // Registered in the recovery sequencer from the hold of the unit. Open after reset.
  logic lead_fence_en_q;
  seq_t lead_fence_seq_q;
  logic lead_fence_en;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lead_fence_en_q  <= 1'b0;
      lead_fence_seq_q <= '1;
    end else begin
      lead_fence_en_q  <= fence.evt_hold;
      lead_fence_seq_q <= fence.evt_seq;
    end
  end

  assign lead_fence_en = lead_fence_en_q || !rst_n;

  // Lead, trailing core and verification are ahead of each other in this order
  function automatic logic in_order(input seq_t low, input seq_t high);
    return seq_at_or_before(low, high) && (high - low) < seq_t'(64);
  endfunction

  always_comb begin
    if (!started_q) assume (!rst_n);
    assume (!lead_valid[0] || lead_legal[0]);
    assume (!lead_valid[1] || lead_legal[1]);
    assume (lead_count != 2'd3 && trail_count != 2'd3 && verify_count != 2'd3);
    assume (!lead_valid[0] || !lead_fence_en || seq_at_or_before(
        lead_recs[0].seq, lead_fence_seq_q
    ));
    assume (!lead_valid[1] || !lead_fence_en || seq_at_or_before(
        lead_recs[1].seq, lead_fence_seq_q
    ));
    assume (!trail_valid[0] || !trail_fence_en || seq_at_or_before(
        trail_recs[0].seq, trail_fence_seq
    ));
    assume (!trail_valid[1] || !trail_fence_en || seq_at_or_before(
        trail_recs[1].seq, trail_fence_seq
    ));
    assume (in_order(ver_peek_last, trail_last_q) && in_order(trail_last_q, lead_last_q));
  end

  // TRACKED EVENT
  // An event chosen by the solver as it is logged is followed by the number of events
  // logged before it and not yet delivered to the trailing core.
  num_t pending_q;  // logged, not yet delivered
  logic tracked_q;
  num_t ahead_q;
  hlsc_evt_t event_q;
  ptr_t appended;  // entries logged this cycle
  logic delivered;
  logic [IRQ_W-1:0] event_lines;

  // The pointer difference is taken at pointer width, so that it wraps with the pointers
  assign appended  = dut.tail_next - dut.tail_q;
  assign delivered = dut.trail_advance;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= '0;
      tracked_q <= 1'b0;
    end else begin
      pending_q <= pending_q + num_t'(appended) - num_t'(delivered);
      if (!tracked_q) begin
        if (track && dut.append_count != '0 && !dut.overflow) begin
          tracked_q <= 1'b1;
          ahead_q   <= pending_q - num_t'(delivered) + num_t'(dut.append_count) - num_t'(1);
          event_q   <= dut.append_evt[dut.append_count[1]];
        end
      end else if (delivered) begin
        if (ahead_q == '0) tracked_q <= 1'b0;
        else ahead_q <= ahead_q - num_t'(1);
      end
    end
  end

  // PROPERTIES
  ptr_t occupancy;
  logic due;  // the tracked event is next for the trailing core
  logic driven;

  assign occupancy = dut.tail_q - dut.head_q;
  assign due       = tracked_q && ahead_q == '0;
  assign driven    = event_q.kind == EVT_NMI ? trail_nmi : trail_irq == event_q.lines;

  always_comb begin
    if (started_q && rst_n) begin
      p_no_overflow : assert (!dut.overflow);
      p_occupancy : assert (occupancy <= ptr_t'(LOG_MAX));
      p_held_before : assert (!tracked_q || due || seq_at_or_before(trail_fence_seq, event_q.seq));
      p_retire_delivered :
      assert (!due || !(trail_valid[0] && trail_recs[0].seq == event_q.seq + 1'b1 ||
                        trail_valid[1] && trail_recs[1].seq == event_q.seq + 1'b1) ||
              (delivered && driven && trail_fence_seq == event_q.seq + 1'b1 &&
               trail_last_q == event_q.seq));
      p_open_at_seq :
      assert (!due || !(trail_fence_en && trail_fence_seq == event_q.seq + 1'b1) ||
              (driven && trail_last_q == event_q.seq));
      p_fence_on : assert (trail_fence_en);
    end
  end

  // TRAFFIC
  logic [1:0] wraps_q;  // wraps of the trailing pointer, saturating at three
  logic [1:0] head_wraps_q;  // wraps of the head pointer, saturating at three
  logic high_seen_q;  // the log held its most entries

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wraps_q      <= '0;
      head_wraps_q <= '0;
      high_seen_q  <= 1'b0;
    end else begin
      if (occupancy == ptr_t'(LOG_MAX)) high_seen_q <= 1'b1;
      if (delivered && dut.tptr_q[$clog2(DEPTH)-1:0] == '1 && wraps_q != 2'd3)
        wraps_q <= wraps_q + 2'd1;

      // The head moves by two at most, so every change of its wrap bit is one wrap
      if (dut.head_next[$clog2(DEPTH)] != dut.head_q[$clog2(DEPTH)] && head_wraps_q != 2'd3)
        head_wraps_q <= head_wraps_q + 2'd1;
    end
  end

  always_comb begin
    if (started_q && rst_n) begin
      c_delivered : cover (due && delivered);
      c_delivered_after_high : cover (due && delivered && high_seen_q && event_q.kind == EVT_WAKE);
      c_wrapped : cover (due && delivered && wraps_q == 2'd1);
      c_nmi_delivered : cover (due && delivered && event_q.kind == EVT_NMI);
      c_high : cover (occupancy == ptr_t'(LOG_MAX));
      c_lead_held : cover (lead_fence_en_q && asleep_q && lead_count == 2'd0 && lead_irq != '0);
      c_wrapped_twice : cover (high_seen_q && head_wraps_q == 2'd2);
      c_two_events : cover (lead_events == 2'd2);
    end
  end

endmodule
