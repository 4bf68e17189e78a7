  // SPLIT-MODE RESYNC WITH A SLOW TRAILING READ
  // The lead idles while the trailing core, slowed down, still runs its loads.
  // Reads then take 200 cycles, and the resync into lockstep is asked in the
  // cycle after the trailing core has sent a read. The drain must wait for
  // that read, and the halt must follow without a halt timeout.
  localparam int unsigned SLOW_READ_CYCLES = 200;

  task automatic test_split_resync_slow_read();
    longint unsigned start_cycle;
    longint unsigned ctrl_cycle;
    longint unsigned answer_cycle;
    longint unsigned rise_cycle;
    logic [31:0]     ctrl;
    gen = new(seed);
    gen.length   = 6000;
    gen.mie_mask = '0;
    gen.weight[GEN_WFI]        = 0;
    gen.weight[GEN_LOAD_DEV]   = 0;
    gen.weight[GEN_STORE_DEV]  = 0;
    gen.weight[GEN_COUNTER]    = 0;
    gen.weight[GEN_ECALL]      = 0;
    gen.weight[GEN_MISALIGNED] = 0;
    gen.weight[GEN_ILLEGAL]    = 0;
    gen.weight[GEN_LOAD_RAM]   = 30;
    gen.random_program();
    load_program(gen.prog);
    hlsc_ref_expect_no_faults(1);
    start();
    wait_records(800, 20000);
    resync(64, MODE_SPLIT);

    // Lead at its idle loop, trailing core behind it
    start_cycle = tb_cycle;
    trail_core.knobs.set_widths(6, 3, 1);
    trail_core.knobs.stall_pct = 4;
    while (lead_core.state().pc != idle_pc && tb_cycle < start_cycle + 100000) cycles(16);
    expect_that(lead_core.state().pc == idle_pc, "the lead did not reach its idle loop");
    expect_that(trail_core.state().pc != idle_pc,
                "the trailing core reached its idle loop with the lead");

    // A trailing read sent at the slow latency, with no older read still open
    mem.read_latency_min = SLOW_READ_CYCLES;
    mem.read_latency_max = SLOW_READ_CYCLES;
    start_cycle = tb_cycle;
    while (trail_core.unanswered_reads() != 0 && tb_cycle < start_cycle + 2000) cycles(1);
    while (trail_core.unanswered_reads() == 0 && tb_cycle < start_cycle + 20000) cycles(1);
    expect_that(trail_core.unanswered_reads() != 0, "the trailing core sent no read");
    reg_write(REG_LATENCY, 64);
    reg_write(REG_CTRL, 32'h10 | MODE_ROLLBACK);
    ctrl_cycle = tb_cycle;

    // Last trailing answer, then the halt
    answer_cycle = 0;
    while (hlsc_tb_top.lead_bus.halt_req !== 1'b1 && !safe_state &&
           tb_cycle < ctrl_cycle + 5000) begin
      if (trail_core.unanswered_reads() != 0) answer_cycle = tb_cycle + 1;
      cycles(1);
    end
    rise_cycle = tb_cycle;
    do begin
      cycles(16);
      reg_read(REG_CTRL, ctrl);
    end while (ctrl[4] && !safe_state && tb_cycle < ctrl_cycle + 20000);
    notes.push_back($sformatf("CTRL written in cycle %0d, last trailing answer %0d, halt request %0d",
                              ctrl_cycle, answer_cycle, rise_cycle));
    expect_that(answer_cycle >= ctrl_cycle + SLOW_READ_CYCLES - 16,
                $sformatf("the trailing read was answered %0d cycles after the CTRL write",
                          answer_cycle - ctrl_cycle));
    expect_that(rise_cycle >= answer_cycle,
                $sformatf("halt request in cycle %0d, before the trailing answer in %0d",
                          rise_cycle, answer_cycle));
    expect_that(!ctrl[4] && !safe_state && model_count(N_FAULTS) == 0,
                $sformatf("resync pending %0b, safe state %0b, %0d faults", ctrl[4], safe_state,
                          model_count(N_FAULTS)));
    expect_that(model_count(N_MODE) == MODE_ROLLBACK && model_count(N_LATENCY) == 64,
                $sformatf("mode %0d and latency %0d in force", model_count(N_MODE),
                          model_count(N_LATENCY)));

    // Lockstep again from the lead's state
    default_interconnect();
    default_cores();
    cycles(2000);
    drain(64);
    read_status();
    check_memory();
    expect_no_fault();
    finish(500);
  endtask

  // SPLIT-MODE RESYNC WITH A SLOW TRAILING WRITE
  // As with the slow read, but the trailing core's writes are answered 200
  // cycles after they reach the interconnect, and the resync is asked while
  // the trailing core waits for the response of a write. The drain must wait
  // for every trailing write response, and the halt must follow without a
  // halt timeout.
  localparam int unsigned SLOW_WRITE_CYCLES = 200;

  task automatic test_split_resync_slow_write();
    longint unsigned start_cycle;
    longint unsigned ctrl_cycle;
    longint unsigned answer_cycle;
    longint unsigned rise_cycle;
    longint          writes_sent;
    longint          writes_answered;
    longint          writes_waiting;
    longint          resyncs;
    logic [31:0]     ctrl;
    gen = new(seed);
    gen.length   = 6000;
    gen.mie_mask = '0;
    gen.weight[GEN_WFI]        = 0;
    gen.weight[GEN_LOAD_DEV]   = 0;
    gen.weight[GEN_STORE_DEV]  = 0;
    gen.weight[GEN_COUNTER]    = 0;
    gen.weight[GEN_ECALL]      = 0;
    gen.weight[GEN_MISALIGNED] = 0;
    gen.weight[GEN_ILLEGAL]    = 0;
    gen.weight[GEN_STORE_RAM]  = 30;
    gen.random_program();
    load_program(gen.prog);
    hlsc_ref_expect_no_faults(1);
    start();
    wait_records(800, 20000);
    resync(64, MODE_SPLIT);

    // Lead at its idle loop, trailing core behind it
    start_cycle = tb_cycle;
    trail_core.knobs.set_widths(6, 3, 1);
    trail_core.knobs.stall_pct = 4;
    while (lead_core.state().pc != idle_pc && tb_cycle < start_cycle + 100000) cycles(16);
    expect_that(lead_core.state().pc == idle_pc, "the lead did not reach its idle loop");
    expect_that(trail_core.state().pc != idle_pc,
                "the trailing core reached its idle loop with the lead");

    // A trailing write accepted at the slow latency, with no older write open
    mem.write_latency_min = SLOW_WRITE_CYCLES;
    mem.write_latency_max = SLOW_WRITE_CYCLES;
    start_cycle = tb_cycle;
    while (trail_core.unanswered_writes() != 0 && tb_cycle < start_cycle + 2000) cycles(1);
    while (trail_core.unanswered_writes() == 0 && tb_cycle < start_cycle + 20000) cycles(1);
    expect_that(trail_core.unanswered_writes() != 0, "the trailing core wrote nothing");
    resyncs = model_count(N_RESYNCS);
    reg_write(REG_LATENCY, 64);
    reg_write(REG_CTRL, 32'h10 | MODE_ROLLBACK);
    ctrl_cycle = longint'(model_count(N_LAST_CTRL_AT));

    // Last trailing write response, then the halt
    answer_cycle = 0;
    while (hlsc_tb_top.lead_bus.halt_req !== 1'b1 && !safe_state &&
           tb_cycle < ctrl_cycle + 5000) begin
      if (trail_core.unanswered_writes() != 0) answer_cycle = tb_cycle + 1;
      cycles(1);
    end
    rise_cycle      = tb_cycle;
    writes_sent     = model_count(N_SPLIT_WRITES);
    writes_answered = model_count(N_SPLIT_WRITE_ANSWERS);
    writes_waiting  = model_count(N_SPLIT_WRITES_WAITING);
    do begin
      cycles(16);
      reg_read(REG_CTRL, ctrl);
    end while (ctrl[4] && !safe_state && tb_cycle < ctrl_cycle + 20000);
    notes.push_back($sformatf("CTRL written in cycle %0d, last trailing write response %0d, halt request %0d",
                              ctrl_cycle, answer_cycle, rise_cycle));
    expect_that(answer_cycle >= ctrl_cycle + SLOW_WRITE_CYCLES - 16,
                $sformatf("the trailing write was answered %0d cycles after the CTRL write",
                          answer_cycle - ctrl_cycle));
    expect_that(rise_cycle >= answer_cycle,
                $sformatf("halt request in cycle %0d, before the trailing write response in %0d",
                          rise_cycle, answer_cycle));
    expect_that(writes_answered == writes_sent && writes_waiting == 0,
                $sformatf("the model saw %0d of %0d trailing writes answered and %0d waiting at the halt",
                          writes_answered, writes_sent, writes_waiting));
    expect_that(!ctrl[4] && !safe_state && model_count(N_FAULTS) == 0 &&
                model_count(N_RESYNCS) == resyncs + 1,
                $sformatf("resync pending %0b, safe state %0b, %0d faults, %0d resyncs", ctrl[4],
                          safe_state, model_count(N_FAULTS), model_count(N_RESYNCS) - resyncs));
    expect_that(model_count(N_MODE) == MODE_ROLLBACK && model_count(N_LATENCY) == 64,
                $sformatf("mode %0d and latency %0d in force", model_count(N_MODE),
                          model_count(N_LATENCY)));

    // Lockstep again from the lead's state
    default_interconnect();
    default_cores();
    cycles(2000);
    drain(64);
    read_status();
    check_memory();
    expect_no_fault();
    finish(500);
  endtask

  // WORST-CASE ROLLBACK AT THE RREADY BOUND
  // Both cores take the longest halt lag of the contract, keep 8 reads open
  // over each run of loads, and hold RREADY low from just before the fault, so
  // that each refuses as many valid beats in the halt as the contract allows.
  // The fault is a load-address fault from a flip of the trailing load base.
  // Interrupt line 0 is held high through the halt with mie clear, and the
  // model checks that the halt masks it towards the lead.
  // The model counts a load-address fault from its AR handshake, up to 2 cycles before it is
  // raised, so the total is also bounded from the rise: H + 24 to the fall, H at most 48.
  localparam int unsigned RREADY_BOUND_ROLLBACK = 75;
  localparam int unsigned RREADY_BOUND_HALT = 16 + HALT_REFUSE_LIMIT + 24;

  task automatic test_rollback_rready_bound();
    hlsc_tb_irq_knobs irq;
    longint unsigned  start_cycle;
    longint           total;
    longint           halted_after;
    longint           masked;
    load_program(load_run_program(300));
    lead_core.knobs.full_rate();
    trail_core.knobs.full_rate();
    lead_core.knobs.reads_max     = RUN_LOADS;
    trail_core.knobs.reads_max    = RUN_LOADS;
    lead_core.knobs.halt_lag_min  = HALT_LAG_LIMIT;
    lead_core.knobs.halt_lag_max  = HALT_LAG_LIMIT;
    trail_core.knobs.halt_lag_min = HALT_LAG_LIMIT;
    trail_core.knobs.halt_lag_max = HALT_LAG_LIMIT;
    start();
    transient_faults();
    resync(256, MODE_ROLLBACK);
    wait_records(model_count(N_LEAD_RECORDS) + 600, 40000);

    // Both cores stop taking answers while the trailing core has reads open
    start_cycle = tb_cycle;
    while (!(trail_core.state().pc == prog.addr_of("round") && trail_core.unanswered_reads() >= 2)
           && tb_cycle < start_cycle + 20000)
      cycles(1);
    irq                 = get_irq_knobs();
    irq.seed            = seed;
    irq.lines           = 4'b0001;
    irq.raise_per_mille = 1000;
    irq.enable          = 1'b1;
    lead_core.knobs.rready_pct  = 0;
    trail_core.knobs.rready_pct = 0;
    trail_core.flip_register_bit(int'(S5), 5);
    wait_rollbacks(1, 20000);
    lead_core.knobs.rready_pct  = 100;
    trail_core.knobs.rready_pct = 100;
    irq.enable                  = 1'b0;
    expect_first_fault(FSRC_LOADADDR);

    total        = model_count(N_RB_FALL) - model_count(N_RB_FAULT);
    halted_after = model_count(N_RB_HALTED) - model_count(N_RB_RISE);
    masked       = model_count(N_HALT_MASKED_LINES);
    expect_that(masked >= model_count(N_RB_FALL) - model_count(N_RB_RISE) - 6,
                $sformatf("line 0 held high in %0d of the %0d halt cycles", masked,
                          model_count(N_RB_FALL) - model_count(N_RB_RISE)));
    $display("MEASURE rollback_rready_bound_cycles %0d", total);
    notes.push_back($sformatf("line 0 high in %0d halt cycles", masked));
    notes.push_back($sformatf("rollback %0d cycles, both halted %0d cycles after the request, %0d lead and %0d trailing beats refused in the halt, %0d lead and %0d trailing reads open at the fault",
                              total, halted_after, lead_core.refused_in_halt_peak(),
                              trail_core.refused_in_halt_peak(), model_count(N_RB_LEAD_READS),
                              model_count(N_RB_TRAIL_READS)));
    expect_that(lead_core.refused_in_halt_peak() == HALT_REFUSE_LIMIT &&
                trail_core.refused_in_halt_peak() == HALT_REFUSE_LIMIT,
                $sformatf("the cores refused %0d and %0d beats in the halt, the bound is %0d",
                          lead_core.refused_in_halt_peak(), trail_core.refused_in_halt_peak(),
                          HALT_REFUSE_LIMIT));
    expect_that(halted_after > 16 + 16 && halted_after <= 16 + HALT_REFUSE_LIMIT,
                $sformatf("both cores halted %0d cycles after the request", halted_after));
    expect_that(total <= RREADY_BOUND_ROLLBACK && total <= 150,
                $sformatf("the rollback took %0d cycles, the budget is %0d and the limit 150",
                          total, RREADY_BOUND_ROLLBACK));
    expect_that(model_count(N_RB_FALL) - model_count(N_RB_RISE) <= RREADY_BOUND_HALT,
                $sformatf("halt_req high for %0d cycles, the budget is %0d",
                          model_count(N_RB_FALL) - model_count(N_RB_RISE), RREADY_BOUND_HALT));
    expect_that(!safe_state && model_count(N_ROLLBACKS) == 1,
                $sformatf("safe state %0b, %0d rollbacks", safe_state, model_count(N_ROLLBACKS)));

    wait_lead_at_idle(200000);
    drain(256);
    read_status();
    check_all_verified(256);
    check_memory();
    finish(1000);
  endtask

  // SPLIT-MODE RESYNC WITH FENCED TRAILING READS
  // The trailing core reads ahead over its runs of loads and takes read data only
  // when its fence holds it, for as long as the core contract allows. The resync
  // into lockstep is asked while its reads wait at the port, so the trailing
  // fence closes with reads open for records that it no longer admits. The
  // drain ends once the core has taken their beats, and the halt follows.
  task automatic test_split_resync_fenced_reads();
    longint unsigned start_cycle;
    longint unsigned access;
    longint unsigned rise_cycle;
    bit              closed;
    bit              fenced;
    int unsigned     open_at_close;
    int unsigned     refused_run;
    int unsigned     refused_peak;
    int unsigned     waiting_at_rise;
    logic [31:0]     ctrl;
    load_program(load_run_program(1500));
    lead_core.knobs.reads_max  = RUN_LOADS;
    trail_core.knobs.reads_max = RUN_LOADS;
    start();
    wait_records(800, 20000);
    resync(64, MODE_SPLIT);
    wait_records(model_count(N_LEAD_RECORDS) + 1000, 40000);

    // Trailing reads answered by the interconnect and left waiting at the port
    mem.read_latency_min = 20;
    mem.read_latency_max = 30;
    trail_core.knobs.rready_pct = 0;
    start_cycle = tb_cycle;
    while (!(trail_core.unanswered_reads() >= 2 && hlsc_tb_top.trail_bus.m_rvalid === 1'b1) &&
           tb_cycle < start_cycle + 5000)
      cycles(1);
    expect_that(trail_core.unanswered_reads() >= 2,
                $sformatf("%0d trailing reads open before the resync", trail_core.unanswered_reads()));
    reg_write(REG_LATENCY, 64);
    reg_write(REG_CTRL, 32'h10 | MODE_ROLLBACK);
    access = longint'(model_count(N_LAST_CTRL_AT));

    // The trailing port from the closing of its fence to the halt
    closed        = 1'b0;
    open_at_close = 0;
    refused_run   = 0;
    refused_peak  = 0;
    while (hlsc_tb_top.trail_bus.halt_req !== 1'b1 && !safe_state && tb_cycle < access + 5000) begin
      @(negedge clk);
      #1;
      fenced = hlsc_tb_top.trail_bus.fence_en && hlsc_tb_top.trail_bus.fence_seq == trail_core.last_seq();
      if (fenced && !closed) begin
        closed        = 1'b1;
        open_at_close = trail_core.unanswered_reads();
      end
      if (fenced && hlsc_tb_top.trail_bus.m_rvalid && !hlsc_tb_top.trail_bus.m_rready) refused_run++;
      else refused_run = 0;
      if (refused_run > refused_peak) refused_peak = refused_run;
    end
    rise_cycle      = tb_cycle;
    waiting_at_rise = trail_core.unanswered_reads();
    trail_core.knobs.rready_pct = 100;
    do begin
      cycles(16);
      reg_read(REG_CTRL, ctrl);
    end while (ctrl[4] && !safe_state && tb_cycle < access + 20000);
    notes.push_back($sformatf("CTRL written in cycle %0d, halt request %0d, %0d trailing reads open at the fence closing, longest fenced refusal %0d cycles",
                              access, rise_cycle, open_at_close, refused_peak));
    expect_that(closed && open_at_close >= 1,
                $sformatf("trailing fence closed %0b with %0d reads open", closed, open_at_close));
    expect_that(refused_peak == FENCED_REFUSE_LIMIT,
                $sformatf("the trailing core refused beats for at most %0d cycles while fenced, %0d expected",
                          refused_peak, FENCED_REFUSE_LIMIT));
    expect_that(waiting_at_rise == 0,
                $sformatf("%0d trailing reads unanswered at the halt request", waiting_at_rise));
    expect_that(!ctrl[4] && !safe_state && model_count(N_FAULTS) == 0,
                $sformatf("resync pending %0b, safe state %0b, %0d faults", ctrl[4], safe_state,
                          model_count(N_FAULTS)));
    expect_that(model_count(N_MODE) == MODE_ROLLBACK,
                $sformatf("mode %0d in force", model_count(N_MODE)));

    // Lockstep again from the lead's state
    default_interconnect();
    default_cores();
    cycles(2000);
    drain(64);
    read_status();
    check_memory();
    expect_no_fault();
    finish(500);
  endtask

  // DISPATCH
  task automatic run_halt_test(string name, output bit known);
    known = 1'b1;
    case (name)
      "test_split_resync_slow_read": fork test_split_resync_slow_read(); join
      "test_split_resync_slow_write": fork test_split_resync_slow_write(); join
      "test_rollback_rready_bound":  fork test_rollback_rready_bound(); join
      "test_split_resync_fenced_reads": fork test_split_resync_fenced_reads(); join
      default:                       known = 1'b0;
    endcase
  endtask
