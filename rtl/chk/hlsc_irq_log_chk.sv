// Assertions on the event log's bound, the match window of a replay and the halt wake event.
module hlsc_irq_log_chk
  import hlsc_pkg::*;
#(
    // Same name as the package size it defaults to
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned EVT_DEPTH = hlsc_pkg::EVT_DEPTH,
    /* verilator lint_on VARHIDDEN */
    parameter int unsigned PTR_W     = $clog2(EVT_DEPTH) + 1,
    parameter int unsigned WINDOW    = 3
) (
    input logic                  clk,
    input logic                  rst_n,
    input hlsc_evt_t             log_q           [EVT_DEPTH],
    input hlsc_evt_t             window_q        [   WINDOW],
    input logic                  window_load_q,
    input logic      [PTR_W-1:0] ahead_q,
    input logic      [PTR_W-1:0] mptr_q,
    input logic      [PTR_W-1:0] head_q,
    input logic      [PTR_W-1:0] tail_q,
    input logic                  replay_q,
    input logic                  overflow,
    input logic                  lockstep,
    input logic                  flush,
    input logic                  discard,
    input logic                  safe,
    input logic      [      1:0] lead_valid,
    input hlsc_rec_t [      1:0] lead_rec,
    input logic                  wfi_q,
    input logic      [SEQ_W-1:0] wfi_seq_q,
    input logic                  lead_read_prev_q,
    input logic                  halt_wake
);

  localparam int unsigned SLOT_W = PTR_W - 1;

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !overflow);

  // The count in front of the match is the distance from the match pointer to the tail
  a_left_count :
  assert property (@(posedge clk) disable iff (!rst_n) ahead_q == tail_q - mptr_q);

  // The flops in front of the match must hold the entries at the match pointer
  for (genvar k = 0; k < WINDOW; k++) begin : g_window
    a_window_copy :
    assert property (@(posedge clk) disable iff (!rst_n)
        replay_q && !window_load_q && (mptr_q + PTR_W'(k)) != tail_q |->
        window_q[k] == log_q[mptr_q[PTR_W-2:0] + (PTR_W-1)'(k)]);
  end

  // HALT WAKE EVENT
  // A read counts from the cycle of the WFI record on. The walk sees that cycle's read one
  // cycle later, together with the WFI.
  logic              youngest_wfi;
  logic              read_seen_q;  // a read since the cycle of the youngest walked WFI
  logic              flush_owed;  // a woken lead past its WFI is owed its wake event
  logic              flush_other;
  logic [SLOT_W-1:0] last_slot;

  assign youngest_wfi = lead_valid[1] ? lead_rec[1].kind == KIND_WFI :
      lead_valid[0] && lead_rec[0].kind == KIND_WFI;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) read_seen_q <= 1'b0;
    else if (youngest_wfi) read_seen_q <= lead_read_prev_q;
    else read_seen_q <= read_seen_q || lead_read_prev_q;
  end

  assign flush_owed = lockstep && flush && discard && !safe && wfi_q && !replay_q &&
      lead_valid == '0 && (read_seen_q || lead_read_prev_q);
  assign flush_other = lockstep && flush && discard && !halt_wake && lead_valid == '0;
  assign last_slot = SLOT_W'(tail_q - 1'b1);

  // Only at the flush of a rollback, which follows a halt, so no lead record is walked
  a_halt_wake_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
      halt_wake |-> lockstep && flush && discard && !safe && wfi_q && lead_valid == '0);

  a_halt_wake_owed :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n && flush_owed
  ) |-> tail_q == $past(
      tail_q
  ) + 1'b1 && log_q[last_slot].seq == $past(
      wfi_seq_q
  ) && log_q[last_slot].kind == EVT_WAKE);

  // The log holds no event at that WFI yet
  logic [EVT_DEPTH-1:0] kept_at_wfi;

  always_comb begin
    logic [PTR_W-1:0] offset;
    for (int i = 0; i < EVT_DEPTH; i++) begin
      offset = PTR_W'(i) - PTR_W'(head_q[PTR_W-2:0]);
      offset[PTR_W-1] = 1'b0;
      kept_at_wfi[i] = offset < (tail_q - head_q) && log_q[i].seq == wfi_seq_q;
    end
  end

  a_halt_wake_once :
  assert property (@(posedge clk) disable iff (!rst_n) halt_wake |-> kept_at_wfi == '0);

  // Nothing else moves the tail at a flush
  a_halt_wake_only :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n && flush_other
  ) |-> tail_q == $past(
      tail_q
  ));

endmodule
