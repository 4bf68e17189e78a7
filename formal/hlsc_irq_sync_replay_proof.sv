// Proof harness for delivery of logged events to a replaying lead after a rollback.
module hlsc_irq_sync_replay_proof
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
    input logic                      lead_read,     // the lead presents a read
    input logic [          1:0]      trail_count,
    input logic [          1:0]      verify_count,
    input logic                      step,          // next recovery step, see the phase walk
    input logic                      track
);

  localparam int unsigned DEPTH = 4;  // log entries
  localparam int unsigned LOG_MAX = DEPTH;  // the wake event of the flush can take the last entry

  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [$clog2(DEPTH):0] ptr_t;

  // Recovery phases
  typedef enum logic [2:0] {
    PH_RUN,
    PH_HALT,
    PH_FLUSH,
    PH_LOAD,
    PH_RESUME,
    PH_REPLAY,
    PH_END
  } phase_e;

  // The replay walk is proved without trailing reads, which the delivery proof covers
  logic trail_read;

  assign trail_read = 1'b0;

  // Units, cores and verification, which use DEPTH and seq_t from above
  `include "hlsc_irq_sync_env.svh"

  // One rollback after reset. The halt requests rise in the cycle after halt_next, and the
  // cores retire nothing from then until the replay.
  phase_e phase_q;
  logic halting;
  logic cores_run;
  logic rolled_q;  // the rollback has come

  assign halting        = phase_q inside {PH_HALT, PH_FLUSH, PH_LOAD, PH_RESUME};
  assign cores_run      = phase_q inside {PH_RUN, PH_REPLAY, PH_END};
  assign rcv.busy       = halting;
  assign rcv.halt_next  = (phase_q == PH_RUN && step && !rolled_q) ||
      phase_q inside {PH_HALT, PH_FLUSH, PH_LOAD};
  assign rcv.discard    = halting;
  assign rcv.drain      = 1'b0;
  assign rcv.flush      = phase_q == PH_FLUSH;
  assign rcv.seq_load   = 1'b0;
  assign rcv.seq_value  = '0;
  assign rcv.replay     = phase_q inside {PH_REPLAY, PH_END};
  assign rcv.replay_end = phase_q == PH_END;
  assign rcv.safe       = 1'b0;

  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_q  <= PH_RUN;
      rolled_q <= 1'b0;
    end else begin
      case (phase_q)
        PH_RUN: begin
          if (step && !rolled_q) phase_q <= PH_HALT;
        end
        PH_HALT:   if (step && lead_rec.valid == '0 && trail_rec.valid == '0) phase_q <= PH_FLUSH;
        PH_FLUSH:  phase_q <= PH_LOAD;
        PH_LOAD:   if (step) phase_q <= PH_RESUME;
        PH_RESUME: phase_q <= PH_REPLAY;
        PH_REPLAY: if (step) phase_q <= PH_END;
        default:   phase_q <= PH_RUN;
      endcase
      if (phase_q == PH_FLUSH) rolled_q <= 1'b1;
    end
  end

  // CORE STATE
  // The lead and the trailing core restart at the last verified record after the state load.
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
    end else if (phase_q == PH_FLUSH) begin
      lead_last_q  <= ver_last_q;
      trail_last_q <= ver_last_q;
      asleep_q     <= 1'b0;
      woken_q      <= 1'b0;
      trapped_q    <= 1'b0;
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
  // Registered in the recovery sequencer from the hold of the unit, and closed at the lead's
  // last record from halt_next on. Open after reset.
  logic lead_fence_en_q;
  seq_t lead_fence_seq_q;
  logic lead_fence_en;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lead_fence_en_q  <= 1'b0;
      lead_fence_seq_q <= '1;
    end else begin
      lead_fence_en_q <= rcv.halt_next || fence.evt_hold;
      if (rcv.halt_next && !halting) lead_fence_seq_q <= lead_rec.peek_last_seq;
      else if (!rcv.halt_next) lead_fence_seq_q <= fence.evt_seq;
    end
  end

  assign lead_fence_en = lead_fence_en_q || !rst_n;

  // ASSUMPTIONS
  always_comb begin
    if (!started_q) assume (!rst_n);
    assume (!lead_valid[0] || lead_legal[0]);
    assume (!lead_valid[1] || lead_legal[1]);
    assume (lead_count != 2'd3 && trail_count != 2'd3 && verify_count != 2'd3);
    assume (cores_run || (lead_count == '0 && trail_count == '0));
    assume ((cores_run && !rcv.halt_next) || verify_count == '0);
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
    assume (!lead_read || (lead_awake && (!lead_fence_en || seq_before(
        lead_peek_last, lead_fence_seq_q
    ))));
    // The lead retires the load of a presented read before it takes any interrupt
    assume (!read_open_q || !lead_valid[0] || !(lead_kind[0] inside {DRAW_IRQ, DRAW_NMI}));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) read_open_q <= 1'b0;
    else if (rcv.flush || lead_count != 2'd0) read_open_q <= lead_read;
    else if (lead_read) read_open_q <= 1'b1;
  end

  // TRACKED EVENT
  // An event chosen by the solver as it is logged before the rollback. It is kept when its
  // record S + 1 was not verified at the flush, and then stays due for the replaying lead
  // until the lead retires S + 1, while the replay walk of the unit follows the log.
  logic tracked_q;
  logic kept_q;
  hlsc_evt_t event_q;
  logic due;
  logic lead_driven;
  logic retires_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracked_q <= 1'b0;
      kept_q    <= 1'b0;
    end else begin
      if (!tracked_q && !rolled_q && phase_q == PH_RUN && track && dut.u_log.append_count != '0 &&
          !dut.u_log.overflow) begin
        tracked_q <= 1'b1;
        event_q   <= dut.u_log.append_evt[dut.u_log.append_count[1]];
      end
      if (phase_q == PH_FLUSH) begin
        kept_q <= tracked_q && !seq_at_or_before(event_q.seq + 1'b1, ver_last_q);
      end
    end
  end

  // A lead that leaves the logged path ends the replay in the cycle its record reaches the
  // walk, and its fence is already open then, so that cycle is not checked.
  assign due = kept_q && dut.u_log.replay_q && dut.u_log.walk_replay &&
      phase_q inside {PH_REPLAY, PH_END} && seq_before(lead_last_q, event_q.seq + 1'b1);
  assign lead_driven = event_q.kind == EVT_NMI ? lead_nmi : lead_irq == event_q.lines;
  assign retires_next = (lead_valid[0] && lead_recs[0].seq == event_q.seq + 1'b1) ||
      (lead_valid[1] && lead_recs[1].seq == event_q.seq + 1'b1);

  // HALT WAKE EVENT
  // The flush appends a wake event exactly when the lead's last record is a WFI and the lead
  // presented a read in its cycle or later. Before the first rollback no event is logged at
  // the youngest WFI yet.
  logic halt_wake_due;
  logic wfi_read_q;  // the read came in the cycle of the youngest lead record, a WFI

  assign halt_wake_due = rcv.flush && asleep_q && read_open_q;

  always_ff @(posedge clk) begin
    if (!rst_n) wfi_read_q <= 1'b0;
    else if (lead_count != 2'd0) wfi_read_q <= lead_read && lead_kind[lead_count==2'd2] == DRAW_WFI;
  end

  // PROPERTIES
  ptr_t occupancy;

  assign occupancy = dut.u_log.tail_q - dut.u_log.head_q;

  always_comb begin
    if (started_q && rst_n) begin
      p_no_overflow : assert (!dut.u_log.overflow);
      p_occupancy : assert (occupancy <= ptr_t'(LOG_MAX));
      p_lead_held :
      assert (!due || (lead_fence_en_q && (seq_at_or_before(lead_fence_seq_q, event_q.seq) ||
              (lead_fence_seq_q == event_q.seq + 1'b1 && lead_last_q == event_q.seq &&
               lead_driven))));
      p_lead_open :
      assert (!due || !(lead_fence_en_q && lead_fence_seq_q == event_q.seq + 1'b1) ||
              (lead_driven && lead_last_q == event_q.seq));
      p_halt_wake : assert (!rcv.flush || dut.u_log.halt_wake == halt_wake_due);
    end
  end

  // TRAFFIC
  logic [1:0] opened_q;  // replayed events the lead passed, saturating at three

  always_ff @(posedge clk) begin
    if (!rst_n) opened_q <= '0;
    else if (dut.u_log.replay_q && lead_fence_en_q && lead_valid[0] && lead_recs[0].seq ==
             lead_fence_seq_q && opened_q != 2'd3) begin
      opened_q <= opened_q + 2'd1;
    end
  end

  always_comb begin
    if (started_q && rst_n) begin
      c_kept : cover (kept_q && phase_q == PH_REPLAY);
      c_lead_delivered : cover (due && retires_next);
      c_lead_nmi_delivered : cover (due && retires_next && event_q.kind == EVT_NMI);
      c_lead_wake_delivered : cover (due && retires_next && event_q.kind == EVT_WAKE);
      c_second_delivered : cover (due && retires_next && opened_q != '0);
      c_two_events : cover (lead_events == 2'd2);
      c_high_rolled : cover (rolled_q && occupancy == ptr_t'(LOG_MAX));
      c_halt_wake_wfi_read : cover (dut.u_log.halt_wake && wfi_read_q);
    end
  end

endmodule
