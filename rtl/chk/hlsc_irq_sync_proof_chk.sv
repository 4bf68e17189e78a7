// Delivery of logged events to the trailing core at their own numbers, as checked on the unit.
module hlsc_irq_sync_proof_chk
  import hlsc_pkg::*;
#(
    parameter int unsigned DEPTH = EVT_DEPTH
) (
    input logic                        clk,
    input logic                        rst_n,
    input mode_e                       mode,
    input logic                        halting,
    input logic                        replay,
    input logic                        flush,
    input logic                        tstep_open,        // step 2 of the trailing delivery
    input logic                        cur_in_log,
    input hlsc_evt_t                   trail_evt,
    input logic      [            1:0] trail_peek_valid,
    input hlsc_rec_t [            1:0] trail_peek_rec,
    input logic      [      SEQ_W-1:0] trail_last_seq,
    input logic      [      IRQ_W-1:0] trail_irq,
    input logic                        trail_nmi,
    input logic      [      SEQ_W-1:0] trail_fence_seq,
    input logic      [$clog2(DEPTH):0] head,
    input logic      [$clog2(DEPTH):0] tail,
    input logic                        walk_replay,       // the replaying lead follows the log
    input logic                        lead_pending,      // a logged event is left for the lead
    input hlsc_evt_t                   lead_evt,
    input logic      [      SEQ_W-1:0] lead_last_seq,
    input logic      [      IRQ_W-1:0] lead_irq,
    input logic                        lead_nmi,
    input logic                        evt_hold,
    input logic      [      SEQ_W-1:0] evt_seq
);

  localparam int unsigned LOG_MAX = DEPTH - 1;  // one above the level that masks the lines

  typedef logic [$clog2(DEPTH):0] ptr_t;

  ptr_t occupancy;

  logic normal;
  logic driven;
  logic retires_next;

  assign occupancy = tail - head;

  assign normal = mode != MODE_SPLIT && !halting && !replay && !flush;
  assign driven = trail_evt.kind == EVT_NMI ? trail_nmi : trail_irq == trail_evt.lines;
  assign retires_next =
      (trail_peek_valid[0] && trail_peek_rec[0].seq == trail_evt.seq + 1'b1) ||
      (trail_peek_valid[1] && trail_peek_rec[1].seq == trail_evt.seq + 1'b1);

  // DELIVERY
  a_open_at_seq :
  assert property (@(posedge clk) disable iff (!rst_n)
      normal && tstep_open |-> cur_in_log && driven && trail_fence_seq == trail_evt.seq + 1'b1 &&
      trail_last_seq == trail_evt.seq);

  a_retire_delivered :
  assert property (@(posedge clk) disable iff (!rst_n)
      normal && cur_in_log && retires_next |-> tstep_open);

  // DELIVERY TO A REPLAYING LEAD
  // The recovery sequencer registers the hold request into the lead fence
  logic lead_fence_en_q;
  logic [SEQ_W-1:0] lead_fence_seq_q;
  logic lead_driven;
  logic lead_waits;
  logic lead_fence_ok;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lead_fence_en_q  <= 1'b0;
      lead_fence_seq_q <= '1;
    end else begin
      lead_fence_en_q  <= evt_hold;
      lead_fence_seq_q <= evt_seq;
    end
  end

  // A wake event logged at the flush waits through the rest of the halt, whose own fence
  // holds the lead
  assign lead_driven = lead_evt.kind == EVT_NMI ? lead_nmi : lead_irq == lead_evt.lines;
  assign lead_waits = !halting && lead_pending && walk_replay && seq_before(
      lead_last_seq, lead_evt.seq + 1'b1
  );
  assign lead_fence_ok = lead_fence_en_q && (seq_at_or_before(
      lead_fence_seq_q, lead_evt.seq
  ) || (lead_fence_seq_q == lead_evt.seq + 1'b1 && lead_last_seq == lead_evt.seq && lead_driven));

  a_lead_held :
  assert property (@(posedge clk) disable iff (!rst_n) lead_waits |-> lead_fence_ok);

  // OCCUPANCY
  // A lead one entry below the mask can log two events in one cycle, and the wake event of a
  // rollback flush can then take the last entry
  logic flushed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) flushed_q <= 1'b0;
    else if (flush) flushed_q <= 1'b1;
    else if (occupancy < ptr_t'(LOG_MAX)) flushed_q <= 1'b0;
  end

  a_log_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      occupancy <= ptr_t'(LOG_MAX) || (flushed_q && occupancy == ptr_t'(DEPTH)));

endmodule
