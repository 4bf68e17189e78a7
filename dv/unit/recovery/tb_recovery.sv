// Unit testbench of fault manager, recovery sequencer and registers at the end of a resync drain,
// and of the replay idle count at a lead held at its port (+case=replay_port_hold).
module tb_recovery;
  import hlsc_pkg::*;

  localparam logic [SEQ_W-1:0] LAST_SEQ = 16'h0123;  // lead_last, trail_last and the shadow
  localparam logic [ADDR_W-1:0] WRONG_ADDR = 32'h2000_0444;  // the trailing core's wrong read
  localparam int unsigned CORE_HALT_CYCLES = 5;  // halt request to halted, within the contract
  localparam int unsigned ROLLBACK_LIMIT = 150;
  localparam logic [31:0] CTRL_RESYNC = 32'h10;
  localparam logic [31:0] STATUS_ROLLBACK = 32'h08;
  localparam logic [31:0] STATUS_RESYNC = 32'h10;
  localparam logic [31:0] STATUS_BUSY = STATUS_ROLLBACK | STATUS_RESYNC;
  localparam logic [31:0] STATUS_REPLAY = 32'h20;
  localparam logic [31:0] IRQ_ROLLBACK = 32'(1) << IRQB_ROLLBACK;
  localparam logic [31:0] IRQ_RESYNC = 32'(1) << IRQB_RESYNC;
  localparam logic [31:0] IRQ_DONE = IRQ_ROLLBACK | IRQ_RESYNC;
  localparam int unsigned REPLAY_BOUND = 64;  // counted cycles at an event that end a replay
  localparam int unsigned PRE_HOLD_CYCLES = 20;  // counted replay cycles before the port hold
  localparam int unsigned PORT_HOLD_CYCLES = 100;  // port hold, longer than REPLAY_BOUND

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
  hlsc_verify_if verify ();

  logic                  apb_psel;
  logic                  apb_penable;
  logic                  apb_pwrite;
  logic [APB_ADDR_W-1:0] apb_paddr;
  logic [31:0]           apb_pwdata;
  logic [31:0]           apb_prdata;
  logic                  apb_pready;
  logic                  apb_pslverr;
  logic                  fault_irq;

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

  hlsc_regs u_regs (
      .clk        (clk),
      .rst_n      (rst_n),
      .apb_psel   (apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite (apb_pwrite),
      .apb_paddr  (apb_paddr),
      .apb_pwdata (apb_pwdata),
      .apb_pstrb  (4'b1111),
      .apb_pprot  (3'b000),
      .apb_prdata (apb_prdata),
      .apb_pready (apb_pready),
      .apb_pslverr(apb_pslverr),
      .cfg        (cfg),
      .fm         (fm),
      .ctl        (ctl),
      .verify     (verify),
      .lead_rec   (lead_rec),
      .werr       (werr),
      .fault_irq  (fault_irq)
  );

  // SURROUNDINGS
  // Everything retired is verified and written, so only the store buffer keeps the drain
  // open. The bench empties it to end the drain in a cycle of its choice. For the replay case
  // a logged event is left and holds the lead fence, and the lead port may hold the lead.
  logic sb_empty;
  logic fault_now;
  logic evt_left;
  logic port_hold;

  always_comb begin
    rcv.rp_miss_read     = 1'b0;
    rcv.rp_left_read     = 1'b0;
    rcv.rp_miss_evt      = 1'b0;
    rcv.rp_left_evt      = evt_left;
    rcv.fwd_open         = 1'b0;
    rcv.fwd_write_open   = 1'b0;
    ctl.port_reads       = '0;
    ctl.port_stall       = port_hold;
    ctl.port_read_wait   = port_hold;
    ctl.evt_valid        = 1'b0;
    ctl.evt              = '0;
    verify.valid         = '0;
    verify.rec           = '0;
    fence.shim_full      = 1'b0;
    fence.sb_full        = 1'b0;
    fence.sb_empty       = sb_empty;
    fence.sb_written     = 1'b1;
    fence.evt_hold       = evt_left;
    fence.evt_seq        = '0;
    fence.evt_last       = 1'b0;
    fence.pace_en        = 1'b0;
    fence.pace_seq       = '0;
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

  // RECORD OF THE RUN
  longint unsigned cycle;
  int errors = 0;
  int rollback_pulses;
  int resync_acks;
  int rb_dones;
  int replay_faults;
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
      if (rcv_fault.valid && rcv_fault.info.src == FSRC_REPLAY) replay_faults <= replay_faults + 1;
    end
  end

  task automatic fail(input string what);
    errors++;
    $error("%0t, %s: %s", $time, phase, what);
  endtask

  task automatic clear_record();
    rollback_pulses = 0;
    replay_faults   = 0;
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

  // APB
  // Called at a falling edge, so that the setup phase is the current cycle. A read returns the
  // register as it stood in its setup phase.
  task automatic apb_access(input bit write, input logic [APB_ADDR_W-1:0] addr,
                            input logic [31:0] wdata, output logic [31:0] rdata);
    apb_psel    = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite  = write;
    apb_paddr   = addr;
    apb_pwdata  = wdata;
    @(negedge clk);
    apb_penable = 1'b1;
    #1;
    rdata = apb_prdata;
    if (apb_pslverr) fail($sformatf("APB error at %h", addr));
    @(negedge clk);
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite  = 1'b0;
  endtask

  task automatic reg_read(input logic [APB_ADDR_W-1:0] addr, output logic [31:0] data);
    apb_access(1'b0, addr, '0, data);
  endtask

  task automatic reg_write(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] data);
    logic [31:0] ignored;
    apb_access(1'b1, addr, data, ignored);
  endtask

  task automatic expect_reg(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] mask,
                            input logic [31:0] expected, input string what);
    logic [31:0] value;
    reg_read(addr, value);
    if ((value & mask) != expected)
      fail($sformatf("%s: register %h reads %h, expected %h under mask %h", what, addr, value,
                     expected, mask));
  endtask

  // A resync whose drain ends when the store buffer empties. With offset 0 the fault reaches
  // the fault manager in the last drain cycle, with offset 1 one cycle earlier, and with no
  // fault the resync runs alone. The register bits are read over APB around the halt.
  task automatic resync_run(input bit with_fault, input int unsigned offset);
    longint unsigned end_cycle;
    longint unsigned limit;
    logic [31:0]     value;
    int unsigned     status_reads;
    clear_record();
    @(negedge clk);
    reg_write(REG_IRQ_STATUS, 32'h1F);
    sb_empty = 1'b0;
    reg_write(REG_CTRL, CTRL_RESYNC | 32'(MODE_ROLLBACK));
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

    // The halt rises in the next cycle whatever the fault did, and STATUS read with its setup
    // phase in that cycle already tells which halt it is
    if (!(lead_halt_req && trail_halt_req)) fail("no halt request after the drain");
    if (with_fault) expect_reg(REG_STATUS, STATUS_BUSY, STATUS_ROLLBACK, "first halt cycle");
    else expect_reg(REG_STATUS, STATUS_BUSY, STATUS_RESYNC, "first halt cycle");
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

    // STATUS for the rest of the halt
    status_reads = 0;
    limit = cycle + 200;
    while (lead_halt_req && cycle < limit) begin
      reg_read(REG_STATUS, value);
      status_reads++;
      if ((value & STATUS_BUSY) != (with_fault ? STATUS_ROLLBACK : STATUS_RESYNC))
        fail($sformatf("STATUS %h in the halt", value));
    end
    if (lead_halt_req) fail("the halt did not end");
    if (status_reads < 10) fail($sformatf("only %0d STATUS reads in the halt", status_reads));

    if (with_fault) begin
      // The rollback has completed and the resync waits, kept in its drain until the bench
      // lets it end
      sb_empty = 1'b0;
      @(negedge clk);
      if (rb_dones != 1) fail($sformatf("%0d rollbacks completed at the fall", rb_dones));
      expect_reg(REG_IRQ_STATUS, IRQ_DONE, IRQ_ROLLBACK, "after the rollback");
      expect_reg(REG_CTRL, CTRL_RESYNC, CTRL_RESYNC, "after the rollback");
      expect_reg(REG_STAT_ROLLBACK, '1, 32'd1, "after the rollback");
      expect_reg(REG_STAT_RBTIME, '1, 32'(rb_done_at - (end_cycle - offset)), "after the rollback");
      limit = cycle + 100;
      do reg_read(REG_STATUS, value);
      while (!value[4] && cycle < limit);
      if ((value & (STATUS_BUSY | STATUS_REPLAY)) != STATUS_RESYNC)
        fail($sformatf("STATUS %h once the resync drains again", value));
      sb_empty = 1'b1;
    end

    // A rollback, its replay and then the resync, or the resync alone
    limit = cycle + 400;
    while (resync_acks == 0 && cycle < limit) @(negedge clk);
    wait_cycles(4);
    @(negedge clk);
    expect_reg(REG_IRQ_STATUS, IRQ_DONE, with_fault ? IRQ_DONE : IRQ_RESYNC, "after the resync");
    expect_reg(REG_CTRL, CTRL_RESYNC, '0, "after the resync");
    expect_reg(REG_STATUS, STATUS_BUSY | STATUS_REPLAY, '0, "after the resync");
    expect_reg(REG_STAT_ROLLBACK, '1, with_fault ? 32'd1 : 32'd0, "after the resync");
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

  // A rollback whose replay keeps a logged event left, with the lead fence set by it alone,
  // no read open and nothing retired. After PRE_HOLD_CYCLES counted cycles the lead port
  // holds the lead for PORT_HOLD_CYCLES cycles, which must neither end the replay nor count.
  // From the first cycle without the hold the replay must end early after exactly
  // REPLAY_BOUND counted cycles, with one replay fault.
  task automatic replay_port_hold_run();
    longint unsigned limit;
    longint unsigned replay_from;
    longint unsigned free_from;
    longint unsigned end_at;
    clear_record();
    @(negedge clk);
    evt_left  = 1'b1;
    fault_now = 1'b1;
    @(negedge clk);
    fault_now = 1'b0;

    // The first replay cycle is the one with rb_done
    limit = cycle + 200;
    while (!ctl.rb_done && cycle < limit) @(negedge clk);
    if (!ctl.rb_done) begin
      fail("the rollback did not reach its replay");
      return;
    end
    replay_from = cycle;
    repeat (PRE_HOLD_CYCLES) begin
      if (!rcv.replay || rcv.replay_end) fail("the replay ended before the port hold");
      @(negedge clk);
    end

    port_hold = 1'b1;
    $display("tb_recovery: replay from cycle %0d, port hold from cycle %0d to %0d", replay_from,
             cycle, cycle + PORT_HOLD_CYCLES - 1);
    for (int unsigned held = 0; held < PORT_HOLD_CYCLES; held++) begin
      if (!rcv.replay || rcv.replay_end || rcv_fault.valid) begin
        fail($sformatf("replay %b, replay_end %b, fault %b in cycle %0d of the port hold",
                       rcv.replay, rcv.replay_end, rcv_fault.valid, held + 1));
        port_hold = 1'b0;
        evt_left  = 1'b0;
        return;
      end
      @(negedge clk);
    end
    port_hold = 1'b0;
    free_from = cycle;
    if (replay_faults != 0) fail($sformatf("%0d replay faults during the port hold", replay_faults));

    // The 64th counted cycle is free_from + 63, and the end is shown in the cycle after it
    limit = cycle + 2 * REPLAY_BOUND;
    while (rcv.replay && !rcv.replay_end && cycle < limit) begin
      if (rcv_fault.valid) fail($sformatf("fault before the end in cycle %0d", cycle));
      @(negedge clk);
    end
    end_at = cycle;
    if (!rcv.replay_end) begin
      fail($sformatf("no replay end within %0d cycles after the port hold", 2 * REPLAY_BOUND));
    end else if (end_at - free_from != REPLAY_BOUND) begin
      fail($sformatf("the replay ended %0d cycles after the port hold, expected %0d",
                     end_at - free_from, REPLAY_BOUND));
    end else begin
      $display("tb_recovery: replay end in cycle %0d, %0d cycles after the port hold", end_at,
               end_at - free_from);
    end
    if (!(rcv_fault.valid && rcv_fault.info.src == FSRC_REPLAY))
      fail("no replay fault with the end");
    evt_left = 1'b0;

    wait_cycles(4);
    @(negedge clk);
    if (replay_faults != 1) fail($sformatf("%0d replay faults, expected 1", replay_faults));
    if (rb_dones != 1) fail($sformatf("%0d rollbacks completed", rb_dones));
    expect_reg(REG_STAT_REPLAY, '1, 32'd1, "after the replay");
    expect_reg(REG_BUCKET_BASE + APB_ADDR_W'(4 * int'(FSRC_REPLAY)), '1, 32'd1,
               "replay bucket after the replay");
    expect_reg(REG_STATUS, STATUS_BUSY | STATUS_REPLAY, '0, "after the replay");
    if (fm.safe) fail("safe state");
  endtask

  initial begin
    int unsigned offset;
    string       test_case;
    if (!$value$plusargs("offset=%d", offset)) offset = 0;
    if (!$value$plusargs("case=%s", test_case)) test_case = "drain_fault";
    rst_n       = 1'b0;
    sb_empty    = 1'b0;
    fault_now   = 1'b0;
    evt_left    = 1'b0;
    port_hold   = 1'b0;
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite  = 1'b0;
    apb_paddr   = '0;
    apb_pwdata  = '0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    wait_cycles(10);

    if (test_case == "replay_port_hold") begin
      phase = "replay with a port hold";
      replay_port_hold_run();
      wait_cycles(20);
    end else if (test_case == "drain_fault") begin
      phase = "resync alone";
      resync_run(1'b0, 0);
      wait_cycles(20);
      phase = $sformatf("resync with a fault %0d cycles before the end of its drain", offset);
      resync_run(1'b1, offset);
      wait_cycles(20);
    end else begin
      fail($sformatf("unknown case %s", test_case));
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $fatal(1, "tb_recovery: %0d errors", errors);
    end
    $finish;
  end

endmodule
