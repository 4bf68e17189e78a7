// Per-source leaky buckets, the transient or permanent decision, and the safe state.
module hlsc_fault_mgr
  import hlsc_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    hlsc_cfg_if.unit      cfg,
    hlsc_rcv_if.unit      rcv,
    hlsc_fault_if.snk     cmp_fault,
    hlsc_fault_if.snk     repl_fault,
    hlsc_fault_if.snk     rcv_fault,
    hlsc_werr_if.snk      werr,
    hlsc_fm_if.fm         fm
);

  // FAULTS OF THIS CYCLE BY SOURCE
  // Each source is raised by one unit only, so one report per source and cycle is all
  // that can arrive.
  logic        [NUM_FSRC-1:0] hit;
  hlsc_fault_t [NUM_FSRC-1:0] hit_info;

  always_comb begin
    hit      = '0;
    hit_info = '0;
    for (int unsigned src = 0; src < NUM_FSRC; src++) begin
      hit_info[src].src = fault_src_e'(src);
    end

    if (cmp_fault.valid) begin
      hit[cmp_fault.info.src]      = 1'b1;
      hit_info[cmp_fault.info.src] = cmp_fault.info;
    end
    if (repl_fault.valid) begin
      hit[repl_fault.info.src]      = 1'b1;
      hit_info[repl_fault.info.src] = repl_fault.info;
    end
    if (rcv_fault.valid) begin
      hit[rcv_fault.info.src]      = 1'b1;
      hit_info[rcv_fault.info.src] = rcv_fault.info;
    end
    if (werr.valid) begin
      hit[FSRC_WRERR] = 1'b1;
    end
  end

  // LEAKY BUCKETS
  logic [NUM_FSRC-1:0][BUCKET_W-1:0] bucket_q;
  logic [NUM_FSRC-1:0][LEAK_W-1:0]   leak_count_q;
  logic [NUM_FSRC-1:0]               permanent;

  for (genvar src = 0; src < NUM_FSRC; src++) begin : g_bucket
    logic [LEAK_W-1:0]   period;
    logic                leak_now;
    logic [BUCKET_W-1:0] raised;
    logic [BUCKET_W-1:0] next_count;

    assign period   = cfg.cfg.leak[src];
    assign leak_now = (period != '0) && (bucket_q[src] != '0) &&
                      (leak_count_q[src] >= period - LEAK_W'(1));
    assign raised   = (bucket_q[src] == '1) ? bucket_q[src] : bucket_q[src] + BUCKET_W'(1);

    // A fault and a leak in the same cycle both apply and cancel out
    always_comb begin
      next_count = bucket_q[src];
      if (hit[src] && !leak_now) begin
        next_count = raised;
      end else if (!hit[src] && leak_now) begin
        next_count = bucket_q[src] - BUCKET_W'(1);
      end
    end

    assign permanent[src] = (src == int'(FSRC_HALTTO)) || (raised >= cfg.cfg.threshold[src]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        bucket_q[src]     <= '0;
        leak_count_q[src] <= '0;
      end else begin
        bucket_q[src] <= next_count;
        if (period == '0 || next_count == '0 || leak_now || fm.leak_restart[src]) begin
          leak_count_q[src] <= '0;
        end else begin
          leak_count_q[src] <= leak_count_q[src] + LEAK_W'(1);
        end
      end
    end
  end

  // DECISION
  // Released-write errors are only reported. A transient replay fault needs no action,
  // because the replay has already ended and execution goes on from verified state.
  logic perm_hit;
  logic rollback_hit;
  logic detect_hit;

  always_comb begin
    perm_hit     = 1'b0;
    rollback_hit = 1'b0;
    detect_hit   = 1'b0;
    for (int unsigned src = 0; src < NUM_FSRC; src++) begin
      if (hit[src] && src != int'(FSRC_WRERR)) begin
        detect_hit = 1'b1;
        if (permanent[src]) begin
          perm_hit = 1'b1;
        end else if (src != int'(FSRC_REPLAY)) begin
          rollback_hit = 1'b1;
        end
      end
    end
  end

  logic safe_q;
  logic rollback_q;
  logic owed_q;  // rollback requested, recovery not yet busy
  logic go_safe;
  logic rollback_open;

  always_comb begin
    go_safe = (cfg.cfg.mode == MODE_DETECT) ? detect_hit : perm_hit;
  end

  // A requested rollback holds off the next one until the recovery shows busy. Busy rises
  // in the cycle after the request, or later while the cores are still halted, so faults
  // in consecutive cycles would otherwise request twice.
  assign rollback_open = !rollback_q && !owed_q && !rcv.busy && !rcv.safe && !safe_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      safe_q     <= 1'b0;
      rollback_q <= 1'b0;
      owed_q     <= 1'b0;
    end else begin
      safe_q     <= safe_q || go_safe;
      rollback_q <= rollback_hit && !go_safe && rollback_open && (cfg.cfg.mode == MODE_ROLLBACK);
      owed_q     <= (owed_q || rollback_q) && !rcv.busy && !rcv.safe && !safe_q;
    end
  end

  // FIRST FAULT
  logic        ff_valid_q;
  hlsc_fault_t ff_q;
  hlsc_fault_t first_now;

  // The lowest source code wins when several sources report in one cycle
  always_comb begin
    first_now = '0;
    for (int src = NUM_FSRC - 1; src >= 0; src--) begin
      if (hit[src]) begin
        first_now = hit_info[src];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ff_valid_q <= 1'b0;
      ff_q       <= '0;
    end else if (fm.ff_clear && !(|hit)) begin
      ff_valid_q <= 1'b0;
      ff_q       <= '0;
    end else if ((fm.ff_clear || !ff_valid_q) && |hit) begin
      ff_valid_q <= 1'b1;
      ff_q       <= first_now;
    end
  end

  // FAULT PULSES
  logic [NUM_FSRC-1:0] fault_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fault_q <= '0;
    end else begin
      fault_q <= hit;
    end
  end

  assign fm.rollback = rollback_q;
  assign fm.safe     = safe_q;
  assign fm.fault    = fault_q;
  assign fm.ff_valid = ff_valid_q;
  assign fm.ff       = ff_q;
  assign fm.bucket   = bucket_q;

endmodule
