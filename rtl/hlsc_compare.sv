// Deadline scheduler and record compare between the lead shim and the trailing buffer.
module hlsc_compare
  import hlsc_pkg::*;
#(
    // The shim holds FIFO_DEPTH records in RAM and six in flops. Three cycles of commits can
    // still arrive once the limit is reached (count, shim_full and fence registers). The limit
    // stays above the 2 * (L - 1) records held at L = 256 without a hold.
    parameter int unsigned SHIM_CAPACITY = FIFO_DEPTH + 6,
    parameter int unsigned SHIM_MARGIN   = 6
) (
    input logic              clk,
    input logic              rst_n,
          hlsc_cfg_if.unit   cfg,
          hlsc_rcv_if.unit   rcv,
          hlsc_time_if.src   timebase,
          hlsc_head_if.cmp   lead_head,
          hlsc_head_if.cmp   trail_head,
          hlsc_wchk_if.cmp   wchk,
          hlsc_verify_if.src verify,
          hlsc_fault_if.src  fault,
          hlsc_fence_if.cmp  fence
);

  localparam logic [FIFO_CNT_W-1:0] SHIM_FULL_AT = FIFO_CNT_W'(SHIM_CAPACITY - SHIM_MARGIN);

  // Timestamp order, modulo 2^16
  function automatic logic ts_at_or_before(input logic [TS_W-1:0] a, input logic [TS_W-1:0] b);
    logic [TS_W-1:0] distance;
    distance = b - a;
    return !distance[TS_W-1];
  endfunction

  // Sequence number, timestamp, slot and the counter-read flag of the trailing copy stay out
  // of the compare, so those bits of the arguments are unused.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [DIFF_W-1:0] field_diff(input hlsc_rec_t lead, input hlsc_rec_t trail);
    logic [DIFF_W-1:0] mask;
    mask = '0;
    mask[DIFF_KIND] = (lead.kind != trail.kind) || (lead.trap_kind != trail.trap_kind) ||
        (lead.laf != trail.laf);
    mask[DIFF_PC] = lead.pc != trail.pc;
    mask[DIFF_INSN] = lead.insn != trail.insn;
    mask[DIFF_NPC] = lead.npc != trail.npc;
    mask[DIFF_RD] = lead.rd != trail.rd;
    mask[DIFF_VAL] = (lead.val != trail.val) && !lead.cnt_rd;
    mask[DIFF_STRB] = lead.strb != trail.strb;
    mask[DIFF_CSR]  = (lead.csr_we != trail.csr_we) || (lead.csr_addr != trail.csr_addr) ||
        (lead.csr_val != trail.csr_val);
    return mask;
  endfunction

  // Store record against the lead write that belongs to it
  function automatic logic write_matches(input hlsc_wr_t write, input hlsc_rec_t rec);
    logic [XLEN-1:0] lanes;
    for (int b = 0; b < XLEN / 8; b++) begin
      lanes[8*b+:8] = {8{rec.strb[b]}};
    end
    return !write.bad && (write.addr == rec.val) && (write.strb == rec.strb) &&
        (((write.data ^ rec.npc) & lanes) == '0);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // TIMEBASE
  logic [ TS_W-1:0] now_q;
  logic [ TS_W-1:0] now_next;
  logic [ TS_W-1:0] cut_q;  // newest timestamp that is due this cycle
  logic [LAT_W-1:0] span_q;  // latency minus one

  assign now_next = now_q + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now_q <= '0;
    end else begin
      now_q <= now_next;
    end
  end

  // Both follow the latency every cycle, in reset too, so neither needs a reset value.
  always_ff @(posedge clk) begin
    cut_q  <= (rst_n ? now_next : '0) + TS_W'(1) - TS_W'(cfg.cfg.latency);
    span_q <= cfg.cfg.latency - 1'b1;
  end

  assign timebase.now = now_q;

  // CONTROL STATE
  logic             stop_q;  // a fault was reported, wait for the flush
  logic             held_q;  // the oldest lead record waits for its write
  logic [WTO_W-1:0] hold_count_q;
  logic             run;

  // The fault manager's own safe flag stops the compare in the cycle safe_state rises, one
  // cycle before the sequencer's, so that no outcome takes effect after the safe state.
  assign run = rst_n && !stop_q && !rcv.busy && !rcv.safe_entered && !rcv.flush &&
      (cfg.cfg.mode != MODE_SPLIT);

  // PER-POSITION CHECKS
  hlsc_rec_t [1:0] lead_rec;
  hlsc_rec_t [1:0] trail_rec;
  logic [1:0][DIFF_W-1:0] diff;
  logic [1:0] due;
  logic [1:0] on_time;
  logic [1:0] is_store;
  logic [1:0] write_valid;
  logic [1:0] write_ok;
  logic write1_from0;  // the second store check takes ent[0]
  logic match00;
  logic match10;
  logic match11;

  assign lead_rec  = lead_head.rec;
  assign trail_rec = trail_head.rec;

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      diff[i]     = field_diff(lead_rec[i], trail_rec[i]);
      on_time[i]  = ts_at_or_before(trail_rec[i].ts, lead_rec[i].ts + TS_W'(span_q));
      is_store[i] = lead_rec[i].kind == KIND_STORE;
    end
  end

  // A held record may wait longer than the timestamp window, so its due state is kept.
  assign due[0] = held_q || ts_at_or_before(lead_rec[0].ts, cut_q);
  assign due[1] = ts_at_or_before(lead_rec[1].ts, cut_q);

  assign match00 = write_matches(wchk.ent[0], lead_rec[0]);
  assign match10 = write_matches(wchk.ent[0], lead_rec[1]);
  assign match11 = write_matches(wchk.ent[1], lead_rec[1]);
  assign write1_from0 = !is_store[0];

  assign write_valid[0] = wchk.valid[0];
  assign write_ok[0] = match00;
  assign write_valid[1] = write1_from0 ? wchk.valid[0] : wchk.valid[1];
  assign write_ok[1] = write1_from0 ? match10 : match11;

  // WRITE TIME-OUT
  // A store's count starts in its first due cycle. The cycles it waited behind an older hold
  // count in full, so holds cannot add up along a backlog, and every evaluation from the
  // first one on counts when the store buffer has room, the one under way included. A store
  // whose write is still missing when the count reaches WR_TIMEOUT is flagged in that cycle.
  logic [1:0][TS_W-1:0] age;  // cycles since the first due cycle
  logic [1:0][WTO_W-1:0] count_before;
  logic [1:0][WTO_W-1:0] hold_count;
  logic [1:0] expired;

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      age[i] = cut_q - lead_rec[i].ts;
      count_before[i] = (age[i] > TS_W'({WTO_W{1'b1}})) ? '1 : age[i][WTO_W-1:0];
    end
    if (held_q) count_before[0] = hold_count_q;
    for (int i = 0; i < 2; i++) begin
      hold_count[i] = count_before[i] + WTO_W'(wchk.room && !(&count_before[i]));
      expired[i] = hold_count[i] >= cfg.cfg.wr_timeout;
    end
  end

  // FIRST PAIR
  logic ready0;
  logic timing_bad0;
  logic compare_bad0;
  logic bus_bad0;
  logic wait0;
  logic pass0;
  logic hold0;
  logic flag0;

  assign ready0 = run && lead_head.valid[0] && due[0];
  assign timing_bad0 = !trail_head.valid[0] || !on_time[0];
  assign compare_bad0 = |diff[0];
  assign wait0 = is_store[0] && !write_valid[0] && !expired[0];
  assign bus_bad0 = is_store[0] && (write_valid[0] ? !write_ok[0] : expired[0]);

  assign pass0 = ready0 && !timing_bad0 && !compare_bad0 && !wait0 && !bus_bad0;
  assign hold0 = ready0 && !timing_bad0 && !compare_bad0 && wait0;
  assign flag0 = ready0 && (timing_bad0 || compare_bad0 || bus_bad0);

  // SECOND PAIR
  logic ready1;
  logic timing_bad1;
  logic compare_bad1;
  logic bus_bad1;
  logic wait1;
  logic pass1;
  logic hold1;
  logic flag1;

  assign ready1 = pass0 && lead_head.valid[1] && due[1];
  assign timing_bad1 = !trail_head.valid[1] || !on_time[1];
  assign compare_bad1 = |diff[1];
  assign wait1 = is_store[1] && !write_valid[1] && !expired[1];
  assign bus_bad1 = is_store[1] && (write_valid[1] ? !write_ok[1] : expired[1]);

  assign pass1 = ready1 && !timing_bad1 && !compare_bad1 && !wait1 && !bus_bad1;
  assign hold1 = ready1 && !timing_bad1 && !compare_bad1 && wait1;
  assign flag1 = ready1 && (timing_bad1 || compare_bad1 || bus_bad1);

  // POPS AND WRITE TAKES
  logic eval0;
  logic eval1;
  logic store_pass0;
  logic store_pass1;

  assign eval0 = pass0 || flag0;
  assign eval1 = pass1 || flag1;
  assign lead_head.pop = {eval1, eval0};
  assign trail_head.pop = {eval1 && trail_head.valid[1], eval0 && trail_head.valid[0]};

  assign store_pass0 = pass0 && is_store[0];
  assign store_pass1 = pass1 && is_store[1];
  assign wchk.take = {store_pass0 && store_pass1, store_pass0 || store_pass1};

  // FAULT RECORD
  hlsc_fault_t fault_info;
  logic        fault_pos;
  logic        fault_timing;
  logic        fault_compare;

  assign fault_pos = !flag0;
  assign fault_timing = fault_pos ? timing_bad1 : timing_bad0;
  assign fault_compare = fault_pos ? compare_bad1 : compare_bad0;

  always_comb begin
    fault_info.seq  = lead_rec[fault_pos].seq;
    fault_info.slot = lead_rec[fault_pos].slot;
    fault_info.pc   = lead_rec[fault_pos].pc;
    fault_info.diff = '0;
    if (fault_timing) begin
      fault_info.src = FSRC_TIMING;
    end else if (fault_compare) begin
      fault_info.src  = FSRC_COMPARE;
      fault_info.diff = diff[fault_pos];
    end else begin
      fault_info.src = FSRC_LEADBUS;
    end
  end

  // HOLD COUNTER
  // Restart when the held record changes, which only happens behind a pop.
  logic [WTO_W-1:0] hold_count_d;

  always_comb begin
    if (hold1) begin
      hold_count_d = hold_count[1];
    end else if (hold0) begin
      hold_count_d = hold_count[0];
    end else begin
      hold_count_d = '0;
    end
  end

  // REGISTERS
  logic [1:0] verify_valid_q;
  hlsc_rec_t [1:0] verify_rec_q;
  logic fault_valid_q;
  hlsc_fault_t fault_info_q;
  logic shim_full_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stop_q         <= 1'b0;
      held_q         <= 1'b0;
      hold_count_q   <= '0;
      verify_valid_q <= '0;
      fault_valid_q  <= 1'b0;
      shim_full_q    <= 1'b0;
    end else begin
      if (rcv.flush) begin
        stop_q <= 1'b0;
      end else if (flag0 || flag1) begin
        stop_q <= 1'b1;
      end
      held_q         <= hold0 || hold1;
      hold_count_q   <= hold_count_d;
      verify_valid_q <= {pass1, pass0};
      fault_valid_q  <= flag0 || flag1;
      shim_full_q    <= lead_head.count >= SHIM_FULL_AT;
    end
  end

  always_ff @(posedge clk) begin
    if (pass0) begin
      verify_rec_q <= lead_rec;
    end
    if (flag0 || flag1) begin
      fault_info_q <= fault_info;
    end
  end

  // OUTPUTS
  assign verify.valid = verify_valid_q;
  assign verify.rec = verify_rec_q;
  assign fault.valid = fault_valid_q;
  assign fault.info = fault_info_q;
  assign fence.shim_full = shim_full_q;

endmodule
