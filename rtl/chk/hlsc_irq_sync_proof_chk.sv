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
    input logic      [$clog2(DEPTH):0] tail
);

  localparam int unsigned LOG_MAX = DEPTH - 1;  // one above the level that masks the lines

  logic [$clog2(DEPTH):0] occupancy;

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

  // OCCUPANCY
  a_log_bound :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy <= ($clog2(DEPTH) + 1)'(LOG_MAX));

endmodule
