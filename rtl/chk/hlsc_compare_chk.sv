// Assertions on the compare handshakes, its deadline order and the stop after a fault.
module hlsc_compare_chk
  import hlsc_pkg::*;
#(
    parameter logic [FIFO_CNT_W-1:0] SHIM_FULL_AT = FIFO_CNT_W'(FIFO_DEPTH)
) (
    input logic                         clk,
    input logic                         rst_n,
    input mode_e                        mode,
    input logic        [     LAT_W-1:0] latency,
    input logic                         busy,
    input logic                         safe,
    input logic                         flush,
    input logic                         seq_load,
    input logic        [      TS_W-1:0] now,
    input logic        [           1:0] lead_valid,
    input hlsc_rec_t   [           1:0] lead_rec,
    input logic        [           1:0] lead_pop,
    input logic        [FIFO_CNT_W-1:0] lead_count,
    input logic        [           1:0] trail_valid,
    input hlsc_rec_t   [           1:0] trail_rec,
    input logic        [           1:0] trail_pop,
    input logic        [           1:0] wchk_valid,
    input logic        [           1:0] wchk_take,
    input logic        [           1:0] verify_valid,
    input hlsc_rec_t   [           1:0] verify_rec,
    input logic                         fault_valid,
    input hlsc_fault_t                  fault_info,
    input logic                         shim_full,
    input logic                         stop_q,
    input logic                         held_q,
    input logic        [      TS_W-1:0] cut_q,
    input logic                         pass0,
    input logic                         pass1
);

  function automatic logic ts_at_or_before(input logic [TS_W-1:0] a, input logic [TS_W-1:0] b);
    logic [TS_W-1:0] diff;
    diff = b - a;
    return !diff[TS_W-1];
  endfunction

  // CHECKER STATE
  logic                       fault_seen;  // a fault was reported since the last flush
  logic                       seq_known;
  logic      [     SEQ_W-1:0] expect_seq;  // next number the verify bus may carry
  logic                       running;
  logic                       known;
  logic      [           9:0] watched;
  logic                       first_due;
  logic                       second_due;
  logic                       first_store;
  logic                       second_store;

  // PREVIOUS CYCLE
  logic                       prev_live;  // the previous cycle was out of reset
  logic      [      TS_W-1:0] prev_now;
  logic      [     LAT_W-1:0] prev_latency;
  logic                       prev_split;
  logic                       prev_pass0;
  hlsc_rec_t                  prev_lead0;
  logic      [     SEQ_W-1:0] prev_fault_seq;
  logic                       prev_fault_slot;
  logic      [      XLEN-1:0] prev_fault_pc;
  logic      [FIFO_CNT_W-1:0] prev_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fault_seen <= 1'b0;
      seq_known  <= 1'b0;
      expect_seq <= '0;
      prev_live  <= 1'b0;
    end else begin
      if (flush) begin
        fault_seen <= 1'b0;
      end else if (fault_valid) begin
        fault_seen <= 1'b1;
      end
      if (seq_load) begin
        seq_known <= 1'b0;
      end else if (verify_valid[1]) begin
        seq_known  <= 1'b1;
        expect_seq <= verify_rec[1].seq + 1'b1;
      end else if (verify_valid[0]) begin
        seq_known  <= 1'b1;
        expect_seq <= verify_rec[0].seq + 1'b1;
      end
      prev_live <= 1'b1;
    end
    prev_now        <= now;
    prev_latency    <= latency;
    prev_split      <= mode == MODE_SPLIT;
    prev_pass0      <= pass0;
    prev_lead0      <= lead_rec[0];
    prev_fault_seq  <= pass0 ? lead_rec[1].seq : lead_rec[0].seq;
    prev_fault_slot <= pass0 ? lead_rec[1].slot : lead_rec[0].slot;
    prev_fault_pc   <= pass0 ? lead_rec[1].pc : lead_rec[0].pc;
    prev_count      <= lead_count;
  end

  assign running = !stop_q && !busy && !safe && !flush && (mode != MODE_SPLIT);
  assign watched = {verify_valid, fault_valid, lead_pop, trail_pop, wchk_take, shim_full};
  assign known = !$isunknown(watched);
  assign first_due = ts_at_or_before(lead_rec[0].ts, cut_q);
  assign second_due = ts_at_or_before(lead_rec[1].ts, cut_q);
  assign first_store = pass0 && (lead_rec[0].kind == KIND_STORE);
  assign second_store = pass1 && (lead_rec[1].kind == KIND_STORE);

  // TIMEBASE
  a_now_counts :
  assert property (@(posedge clk) disable iff (!rst_n) prev_live |-> now == prev_now + 1'b1);

  a_cut_tracks_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      prev_live && (latency == prev_latency) |-> cut_q == now - TS_W'(latency) + 1'b1);

  // HEAD HANDSHAKES
  a_lead_pop_order :
  assert property (@(posedge clk) disable iff (!rst_n) lead_pop[1] |-> lead_pop[0]);

  a_trail_pop_order :
  assert property (@(posedge clk) disable iff (!rst_n) trail_pop[1] |-> trail_pop[0]);

  a_lead_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (lead_pop & ~lead_valid) == '0);

  a_trail_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (trail_pop & ~trail_valid) == '0);

  a_trail_pop_with_lead :
  assert property (@(posedge clk) disable iff (!rst_n) (trail_pop & ~lead_pop) == '0);

  a_pop_only_running :
  assert property (@(posedge clk) disable iff (!rst_n)
      !running |-> (lead_pop == '0) && (trail_pop == '0) && (wchk_take == '0));

  a_pop_after_due :
  assert property (@(posedge clk) disable iff (!rst_n) lead_pop[0] |-> held_q || first_due);

  a_pop_second_due :
  assert property (@(posedge clk) disable iff (!rst_n) lead_pop[1] |-> second_due);

  // Streams out of step are a design error, not a core fault.
  a_pair_seq_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      trail_pop[0] |-> lead_rec[0].seq == trail_rec[0].seq);

  a_pair_seq_second :
  assert property (@(posedge clk) disable iff (!rst_n)
      trail_pop[1] |-> lead_rec[1].seq == trail_rec[1].seq);

  // WRITE CHECK
  a_take_order :
  assert property (@(posedge clk) disable iff (!rst_n) wchk_take[1] |-> wchk_take[0]);

  a_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (wchk_take & ~wchk_valid) == '0);

  a_take_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      (int'(wchk_take[0]) + int'(wchk_take[1])) == (int'(first_store) + int'(second_store)));

  // VERIFY BUS
  a_verify_order :
  assert property (@(posedge clk) disable iff (!rst_n) verify_valid[1] |-> verify_valid[0]);

  a_verify_pair_seq :
  assert property (@(posedge clk) disable iff (!rst_n)
      verify_valid[1] |-> verify_rec[1].seq == verify_rec[0].seq + 1'b1);

  a_verify_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      verify_valid[0] && seq_known |-> verify_rec[0].seq == expect_seq);

  a_verify_is_lead :
  assert property (@(posedge clk) disable iff (!rst_n)
      prev_live && prev_pass0 |-> verify_valid[0] && (verify_rec[0] == prev_lead0));

  a_verify_none_in_split :
  assert property (@(posedge clk) disable iff (!rst_n)
      prev_live && prev_split |-> !verify_valid[0] && !fault_valid);

  // FAULTS
  a_fault_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      fault_valid |-> fault_info.src inside {FSRC_COMPARE, FSRC_TIMING, FSRC_LEADBUS});

  a_fault_diff :
  assert property (@(posedge clk) disable iff (!rst_n)
      fault_valid |-> ((fault_info.src == FSRC_COMPARE) == (fault_info.diff != '0)));

  a_fault_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      fault_valid |-> (fault_info.seq == prev_fault_seq) &&
          (fault_info.slot == prev_fault_slot) && (fault_info.pc == prev_fault_pc));

  a_fault_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      fault_seen |-> !fault_valid && !verify_valid[0]);

  a_fault_after_verified :
  assert property (@(posedge clk) disable iff (!rst_n)
      fault_valid && verify_valid[0] |->
          fault_info.seq == (verify_valid[1] ? verify_rec[1].seq : verify_rec[0].seq) + 1'b1);

  a_stop_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) stop_q && !flush |=> stop_q);

  // FENCE
  a_shim_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      prev_live |-> shim_full == (prev_count >= SHIM_FULL_AT));

  // KNOWN OUTPUTS
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) known);

endmodule
