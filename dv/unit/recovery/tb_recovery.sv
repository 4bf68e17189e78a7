// Unit testbench of the fault manager and the recovery sequencer around the end of a resync drain.
module tb_recovery;
  import hlsc_pkg::*;

  localparam logic [SEQ_W-1:0] LAST_SEQ = 16'h0123;  // lead_last, trail_last and the shadow
  localparam logic [ADDR_W-1:0] WRONG_ADDR = 32'h2000_0444;  // the trailing core's wrong read
  localparam int unsigned CORE_HALT_CYCLES = 5;  // halt request to halted, within the contract
  localparam int unsigned ROLLBACK_LIMIT = 150;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  hlsc_cfg_if cfg ();
  hlsc_rcv_if rcv ();
  hlsc_fm_if fm ();
  hlsc_ctl_if ctl ();
  hlsc_fence_if fence ();
  hlsc_shadow_if shadow ();
  hlsc_rec_if lead_rec ();
  hlsc_rec_if trail_rec ();
  hlsc_fault_if cmp_fault ();
  hlsc_fault_if repl_fault ();
  hlsc_fault_if rcv_fault ();
  hlsc_werr_if werr ();

  logic lead_fence_en;
  logic [SEQ_W-1:0] lead_fence_seq;
  logic lead_halt_req;
  logic lead_halted;
  logic [1:0] lead_sl_valid;
  logic [1:0][SL_IDX_W-1:0] lead_sl_idx;
  logic [1:0][XLEN-1:0] lead_sl_data;
  logic trail_halt_req;
  logic trail_halted;
  logic [1:0] trail_sl_valid;
  logic [1:0][SL_IDX_W-1:0] trail_sl_idx;
  logic [1:0][XLEN-1:0] trail_sl_data;

  hlsc_fault_mgr u_fault_mgr (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .rcv       (rcv),
      .cmp_fault (cmp_fault),
      .repl_fault(repl_fault),
      .rcv_fault (rcv_fault),
      .werr      (werr),
      .fm        (fm)
  );

  hlsc_recovery u_recovery (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .rcv           (rcv),
      .fm            (fm),
      .ctl           (ctl),
      .fence         (fence),
      .shadow        (shadow),
      .lead_rec      (lead_rec),
      .trail_rec     (trail_rec),
      .fault         (rcv_fault),
      .lead_fence_en (lead_fence_en),
      .lead_fence_seq(lead_fence_seq),
      .lead_halt_req (lead_halt_req),
      .lead_halted   (lead_halted),
      .lead_sl_valid (lead_sl_valid),
      .lead_sl_idx   (lead_sl_idx),
      .lead_sl_data  (lead_sl_data),
      .trail_halt_req(trail_halt_req),
      .trail_halted  (trail_halted),
      .trail_sl_valid(trail_sl_valid),
      .trail_sl_idx  (trail_sl_idx),
      .trail_sl_data (trail_sl_data)
  );

  // SURROUNDINGS
  // Everything retired is verified and written, so only the store buffer keeps the drain
  // open. The bench empties it to end the drain in a cycle of its choice.
  logic sb_empty;
  logic fault_now;

  always_comb begin
    cfg.cfg              = '0;
    cfg.cfg.mode         = MODE_ROLLBACK;
    cfg.cfg.mode_next    = MODE_ROLLBACK;
    cfg.cfg.latency      = LAT_W'(64);
    cfg.cfg.threshold    = '1;
    rcv.rp_miss_read     = 1'b0;
    rcv.rp_left_read     = 1'b0;
    rcv.rp_miss_evt      = 1'b0;
    rcv.rp_left_evt      = 1'b0;
    rcv.fwd_open         = 1'b0;
    rcv.fwd_write_open   = 1'b0;
    fm.ff_clear          = 1'b0;
    fm.leak_restart      = '0;
    ctl.port_reads       = '0;
    fence.shim_full      = 1'b0;
    fence.sb_full        = 1'b0;
    fence.sb_empty       = sb_empty;
    fence.sb_written     = 1'b1;
    fence.evt_hold       = 1'b0;
    fence.evt_seq        = '0;
    shadow.data          = '0;
    shadow.next_seq      = LAST_SEQ + 1'b1;
    shadow.last_seq      = LAST_SEQ;
    lead_rec.valid       = '0;
    lead_rec.rec         = '0;
    lead_rec.last_seq    = LAST_SEQ;
    lead_rec.peek_last_seq = LAST_SEQ;
    lead_rec.peek_valid  = '0;
    lead_rec.peek_rec    = '0;
    trail_rec.valid      = '0;
    trail_rec.rec        = '0;
    trail_rec.last_seq   = LAST_SEQ;
    trail_rec.peek_last_seq = LAST_SEQ;
    trail_rec.peek_valid = '0;
    trail_rec.peek_rec   = '0;
    cmp_fault.valid      = 1'b0;
    cmp_fault.info       = '0;
    repl_fault.valid     = fault_now;
    repl_fault.info      = '0;
    repl_fault.info.src  = FSRC_LOADADDR;
    repl_fault.info.pc   = WRONG_ADDR;
    werr.valid           = 1'b0;
    werr.addr            = '0;
    werr.resp            = '0;
  end

  // Cores that halt a few cycles after the request and resume as it falls
  int unsigned halt_age;

  always_ff @(posedge clk) begin
    if (!rst_n || !lead_halt_req) halt_age <= 0;
    else halt_age <= halt_age + 1;
  end

  assign lead_halted  = lead_halt_req && halt_age >= CORE_HALT_CYCLES;
  assign trail_halted = lead_halted;

  // The register file keeps the request until the acknowledge
  logic resync_req;
  logic resync_set;

  always_ff @(posedge clk) begin
    if (!rst_n) resync_req <= 1'b0;
    else if (resync_set) resync_req <= 1'b1;
    else if (ctl.resync_ack) resync_req <= 1'b0;
  end

  assign ctl.resync_req = resync_req;

  // RECORD OF THE RUN
  longint unsigned cycle;
  int errors = 0;
  int rollback_pulses;
  int resync_acks;
  int rb_dones;
  longint unsigned rb_done_at;
  int unsigned rb_cycles_seen;
  bit discard_seen;
  bit rs_after_rb;  // a resync acknowledged after the rollback's replay
  string phase = "reset";

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      if (fm.rollback) rollback_pulses <= rollback_pulses + 1;
      if (ctl.resync_ack) begin
        resync_acks <= resync_acks + 1;
        if (rb_dones != 0) rs_after_rb <= 1'b1;
      end
      if (ctl.rb_done) begin
        rb_dones <= rb_dones + 1;
        rb_done_at <= cycle;
        rb_cycles_seen <= ctl.rb_cycles;
      end
      if (rcv.discard) discard_seen <= 1'b1;
    end
  end

  task automatic fail(input string what);
    errors++;
    $error("%0t, %s: %s", $time, phase, what);
  endtask

  task automatic clear_record();
    rollback_pulses = 0;
    resync_acks     = 0;
    rb_dones        = 0;
    rb_done_at      = 0;
    rb_cycles_seen  = 0;
    discard_seen    = 1'b0;
    rs_after_rb     = 1'b0;
  endtask

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // A resync whose drain ends when the store buffer empties. With offset 0 the fault reaches
  // the fault manager in the last drain cycle, with offset 1 one cycle earlier, and with no
  // fault the resync runs alone.
  task automatic resync_run(input bit with_fault, input int unsigned offset);
    longint unsigned end_cycle;
    longint unsigned limit;
    clear_record();
    @(negedge clk);
    sb_empty   = 1'b0;
    resync_set = 1'b1;
    @(negedge clk);
    resync_set = 1'b0;
    limit = cycle + 100;
    while (!rcv.drain && cycle < limit) @(negedge clk);
    if (!rcv.drain) fail("the resync drain did not start");
    repeat (6) @(negedge clk);

    // The cycle before the drain ends, then its last cycle
    if (with_fault && offset == 1) fault_now = 1'b1;
    @(negedge clk);
    fault_now = 1'b0;
    sb_empty  = 1'b1;
    if (with_fault && offset == 0) fault_now = 1'b1;
    #1;
    end_cycle = cycle;
    if (!(rcv.drain && rcv.halt_next && !lead_halt_req))
      fail($sformatf("cycle %0d is not the last drain cycle (drain %b, halt_next %b, halt_req %b)",
                     end_cycle, rcv.drain, rcv.halt_next, lead_halt_req));
    else if (with_fault && offset == 0)
      $display("tb_recovery: load-address fault in cycle %0d, the last cycle of the drain",
               end_cycle);
    @(negedge clk);
    fault_now = 1'b0;

    // The halt rises in the next cycle whatever the fault did
    if (!(lead_halt_req && trail_halt_req)) fail("no halt request after the drain");
    @(negedge clk);
    if (with_fault) begin
      if (fm.bucket[FSRC_LOADADDR] != BUCKET_W'(1))
        fail($sformatf("load-address bucket %0d after the fault, expected 1",
                       fm.bucket[FSRC_LOADADDR]));
      if (!(fm.ff_valid && fm.ff.src == FSRC_LOADADDR && fm.ff.pc == WRONG_ADDR))
        fail($sformatf("first fault valid %b source %0d pc %h", fm.ff_valid, fm.ff.src, fm.ff.pc));
      if (!(ctl.rb_active && !ctl.rs_active && rcv.discard))
        fail($sformatf("the halt after the fault is not a rollback (rb %b rs %b discard %b)",
                       ctl.rb_active, ctl.rs_active, rcv.discard));
    end else if (ctl.rb_active || rcv.discard) begin
      fail("a resync without a fault became a rollback");
    end

    // A rollback, its replay and then the resync, or the resync alone
    limit = cycle + 400;
    while (resync_acks == 0 && cycle < limit) @(negedge clk);
    wait_cycles(4);
    if (resync_acks != 1) fail($sformatf("%0d resync acknowledges", resync_acks));
    if (with_fault) begin
      if (rollback_pulses != 1) fail($sformatf("%0d rollback requests", rollback_pulses));
      if (rb_dones != 1) fail($sformatf("%0d rollbacks completed", rb_dones));
      if (!rs_after_rb) fail("the resync did not follow the rollback");
      // STAT_RBTIME runs from the fault to the fall of halt_req
      if (rb_dones == 1 && rb_cycles_seen != rb_done_at - (end_cycle - offset))
        fail($sformatf("rollback time %0d, the fault was %0d cycles before the fall",
                       rb_cycles_seen, rb_done_at - (end_cycle - offset)));
      if (rb_cycles_seen > ROLLBACK_LIMIT) fail($sformatf("rollback of %0d cycles", rb_cycles_seen));
      $display("tb_recovery: fault %0d cycles before the drain ended, rollback of %0d cycles",
               offset, rb_cycles_seen);
    end else begin
      if (rollback_pulses != 0 || rb_dones != 0 || discard_seen)
        fail("a rollback ran in a resync without a fault");
    end
    if (fm.safe) fail("safe state");
  endtask

  initial begin
    int unsigned offset;
    if (!$value$plusargs("offset=%d", offset)) offset = 0;
    rst_n      = 1'b0;
    sb_empty   = 1'b0;
    fault_now  = 1'b0;
    resync_set = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    wait_cycles(10);

    phase = "resync alone";
    resync_run(1'b0, 0);
    wait_cycles(20);
    phase = $sformatf("resync with a fault %0d cycles before the end of its drain", offset);
    resync_run(1'b1, offset);
    wait_cycles(20);

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $fatal(1, "tb_recovery: %0d errors", errors);
    end
    $finish;
  end

endmodule
