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
    input logic                      lead_read,     // the lead presents a read
    input logic [          1:0]      trail_count,
    input logic [          1:0]      verify_count,
    input logic                      trail_read,    // a trailing read is accepted
    input logic                      track
);

  localparam int unsigned DEPTH = 4;  // log entries
  localparam int unsigned NUM_W = 4;  // counts up to the depth and the appends of a cycle
  localparam int unsigned LOG_MAX = DEPTH - 1;  // one above the level that masks the lines

  typedef logic [NUM_W-1:0] num_t;
  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [$clog2(DEPTH):0] ptr_t;

  // Units, cores and verification, which use DEPTH and seq_t from above
  `include "hlsc_irq_sync_env.svh"

  // RECOVERY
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

  // CORE STATE
  logic started_q = 1'b0;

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

  // ASSUMPTIONS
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
    // A read belongs to an admitted record that the core has not retired yet
    assume (!trail_read || !trail_fence_en || seq_before(trail_peek_last, trail_fence_seq));
    assume (!lead_read || (lead_awake && (!lead_fence_en || seq_before(
        lead_peek_last, lead_fence_seq_q
    ))));
    // The lead retires the load of a presented read before it takes any interrupt
    assume (!read_open_q || !lead_valid[0] || !(lead_kind[0] inside {DRAW_IRQ, DRAW_NMI}));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) read_open_q <= 1'b0;
    else if (lead_count != 2'd0) read_open_q <= lead_read;
    else if (lead_read) read_open_q <= 1'b1;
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
  assign appended  = dut.u_log.tail_next - dut.u_log.tail_q;
  assign delivered = dut.trail_advance;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= '0;
      tracked_q <= 1'b0;
    end else begin
      pending_q <= pending_q + num_t'(appended) - num_t'(delivered);
      if (!tracked_q) begin
        if (track && dut.u_log.append_count != '0 && !dut.u_log.overflow) begin
          tracked_q <= 1'b1;
          ahead_q   <= pending_q - num_t'(delivered) + num_t'(dut.u_log.append_count) - num_t'(1);
          event_q   <= dut.u_log.append_evt[dut.u_log.append_count[1]];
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

  assign occupancy = dut.u_log.tail_q - dut.u_log.head_q;
  assign due       = tracked_q && ahead_q == '0;
  assign driven    = event_q.kind == EVT_NMI ? trail_nmi : trail_irq == event_q.lines;

  always_comb begin
    if (started_q && rst_n) begin
      p_no_overflow : assert (!dut.u_log.overflow);
      p_occupancy : assert (occupancy <= ptr_t'(LOG_MAX));
      p_held_before : assert (!tracked_q || due || seq_at_or_before(trail_fence_seq, event_q.seq));
      p_retire_delivered :
      assert (!due || !(trail_valid[0] && trail_recs[0].seq == event_q.seq + 1'b1 ||
                        trail_valid[1] && trail_recs[1].seq == event_q.seq + 1'b1) ||
              (delivered && driven && trail_fence_seq == event_q.seq + 1'b1 &&
               trail_last_q == event_q.seq));
      p_read_delivers :
      assert (!due || !(trail_read && trail_fence_seq == event_q.seq + 1'b1 &&
                        trail_last_q == event_q.seq) || delivered);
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
      if (dut.u_log.head_next[$clog2(DEPTH)] != dut.u_log.head_q[$clog2(DEPTH)] &&
          head_wraps_q != 2'd3)
        head_wraps_q <= head_wraps_q + 2'd1;
    end
  end

  always_comb begin
    if (started_q && rst_n) begin
      c_delivered : cover (due && delivered);
      c_delivered_after_high : cover (due && delivered && high_seen_q && event_q.kind == EVT_WAKE);
      c_wrapped : cover (due && delivered && wraps_q == 2'd1);
      c_nmi_delivered : cover (due && delivered && event_q.kind == EVT_NMI);
      c_read_delivered : cover (due && delivered && trail_read && trail_valid == '0);
      c_high : cover (occupancy == ptr_t'(LOG_MAX));
      c_lead_held : cover (lead_fence_en_q && asleep_q && lead_count == 2'd0 && lead_irq != '0);
      c_wrapped_twice : cover (high_seen_q && head_wraps_q == 2'd2);
      c_two_events : cover (lead_events == 2'd2);
    end
  end

endmodule
