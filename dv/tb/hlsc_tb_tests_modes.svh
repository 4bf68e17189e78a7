  // MODE CHANGES, RESYNC AND SPLIT MODE
  // Both cores share the stack and data in split mode, so the program leaves out
  // what lets them drift apart: traps other than load errors, counters, device
  // reads, sleep and taken interrupts.
  function automatic hlsc_tb_asm modes_split_program(int unsigned length, int unsigned errors);
    gen = new(seed);
    gen.length   = length;
    gen.mie_mask = '0;
    gen.weight[GEN_WFI]        = 0;
    gen.weight[GEN_LOAD_DEV]   = 0;
    gen.weight[GEN_STORE_DEV]  = 0;
    gen.weight[GEN_COUNTER]    = 0;
    gen.weight[GEN_ECALL]      = 0;
    gen.weight[GEN_MISALIGNED] = 0;
    gen.weight[GEN_ILLEGAL]    = 0;
    gen.weight[GEN_STORE_RAM]  = 24;
    gen.weight[GEN_LOAD_ERR]   = errors;
    gen.weight[GEN_STORE_ERR]  = errors;
    gen.random_program();
    return gen.prog;
  endfunction

  function automatic bit lead_store_now();
    return (hlsc_tb_top.lead_bus.cmt_valid & hlsc_tb_top.lead_bus.cmt_st_we) != '0;
  endfunction

  task automatic wait_resync_done(longint unsigned limit);
    logic [31:0] ctrl;
    longint unsigned start_cycle;
    start_cycle = tb_cycle;
    do begin
      cycles(16);
      reg_read(REG_CTRL, ctrl);
    end while (ctrl[4] && tb_cycle < start_cycle + limit);
    expect_that(!ctrl[4], "resync did not complete");
  endtask

  // The request lands in the cycle after a lead store retires, while its write
  // is still in the core's queue.
  task automatic resync_after_store(int unsigned latency, mode_e mode, output longint buffered);
    longint unsigned start_cycle;
    longint          resyncs;
    resyncs = model_count(N_RESYNCS);
    reg_write(REG_LATENCY, latency);
    start_cycle = tb_cycle;
    while (!lead_store_now() && tb_cycle < start_cycle + 5000) cycles(1);
    expect_that(lead_store_now(), "no lead store retired before the resync request");
    buffered = model_count(N_SB_USED);
    reg_write(REG_CTRL, 32'h10 | mode);
    wait_resync_done(20000);
    expect_that(model_count(N_RESYNCS) == resyncs + 1, "the resync was not seen by the model");
    expect_that(model_count(N_MODE) == mode && model_count(N_LATENCY) == latency,
                $sformatf("mode %0d latency %0d in force, %0d and %0d asked", model_count(N_MODE),
                          model_count(N_LATENCY), mode, latency));
  endtask

  task automatic wait_halt_req(bit level, longint unsigned limit);
    longint unsigned start_cycle;
    start_cycle = tb_cycle;
    while (hlsc_tb_top.lead_bus.halt_req !== level && tb_cycle < start_cycle + limit) cycles(1);
    expect_that(hlsc_tb_top.lead_bus.halt_req === level,
                $sformatf("halt request not %0d within %0d cycles", level, limit));
  endtask

  task automatic wait_safe_state(longint unsigned limit);
    longint unsigned start_cycle;
    start_cycle = tb_cycle;
    while (!safe_state && tb_cycle < start_cycle + limit) cycles(1);
    expect_that(safe_state === 1'b1, "safe state not entered");
  endtask

  // A lead record some way ahead is corrupted, and the CTRL write is placed so
  // that its access phase falls offset cycles after the record's deadline, the
  // cycle in which the compare fault reaches the fault manager.
  task automatic mode_write_at_fault(mode_e mode, int offset, output bit aimed);
    logic [SEQ_W-1:0] target;
    longint           deadline;
    longint           faults;
    longint unsigned  start_cycle;
    aimed  = 1'b0;
    faults = model_count(N_FAULTS);
    target = lead_core.next_seq() + SEQ_W'(24);
    lead_core.corrupt_record_at(target, FLD_PC, 32'h0000_0010);
    start_cycle = tb_cycle;
    deadline    = -1;
    while (deadline < 0 && tb_cycle < start_cycle + 5000) begin
      cycles(1);
      deadline = hlsc_ref_deadline(int'(target));
    end
    if (deadline < 0 || longint'(tb_cycle) >= deadline + offset - 2) begin
      expect_that(1'b0, $sformatf("record %04x not retired in time to aim the write", target));
      return;
    end

    // The access phase follows the setup cycle in which the write starts
    while (longint'(tb_cycle) < deadline + offset - 1) cycles(1);
    reg_write(REG_CTRL, {30'd0, mode});
    start_cycle = tb_cycle;
    while (model_count(N_FAULTS) == faults && tb_cycle < start_cycle + 2000) cycles(1);
    expect_that(model_count(N_FAULTS) > faults, "the corrupted record gave no fault");
    aimed = model_count(N_LAST_CTRL_AT) - model_count(N_LAST_FAULT_AT) == offset;
    expect_that(aimed, $sformatf("CTRL written in cycle %0d, fault in cycle %0d, aimed at %0d apart",
                                 model_count(N_LAST_CTRL_AT), model_count(N_LAST_FAULT_AT),
                                 offset));
  endtask

  // Every reset starts the program again over the memory the last run left
  task automatic restart_run();
    start();
    sync_memory();
    records_base  = model_count(N_LEAD_RECORDS);
    verified_base = model_count(N_VERIFIED);
    discarded_base = model_count(N_DISCARDED);
  endtask

  // RESYNC DRAIN
  // Each resync is requested in the cycle after a lead store retires, with the
  // interconnect slow to accept and answer writes, into and out of split mode
  // and with latency changes.
  task automatic test_resync_drain_modes();
    mode_e       modes[5]     = '{MODE_SPLIT, MODE_ROLLBACK, MODE_DETECT, MODE_SPLIT, MODE_ROLLBACK};
    int unsigned latencies[5] = '{64, 128, 32, 256, 96};
    longint      buffered;
    longint      most;
    logic [31:0] status;
    load_program(modes_split_program(9000, 0));
    hlsc_ref_expect_no_faults(1);
    mem.aw_ready_pct      = 50;
    mem.w_ready_pct       = 60;
    mem.write_latency_min = 20;
    mem.write_latency_max = 60;
    start();
    device_region();
    most = 0;
    foreach (modes[i]) begin
      wait_records(model_count(N_LEAD_RECORDS) + 900, 40000);
      resync_after_store(latencies[i], modes[i], buffered);
      if (buffered > most) most = buffered;
      reg_read(REG_STATUS, status);
      notes.push_back($sformatf("resync to mode %0d latency %0d with %0d stores buffered",
                                modes[i], latencies[i], buffered));
    end
    expect_that(most >= 4, $sformatf("at most %0d stores buffered at a request", most));
    records_base  = model_count(N_LEAD_RECORDS);
    verified_base = model_count(N_VERIFIED);
    discarded_base = model_count(N_DISCARDED);
    wait_lead_at_idle(400000);
    drain(96);
    read_status();
    check_all_verified(96);
    check_memory();
    expect_that(model_count(N_SPLIT_WRITES) >= 100,
                $sformatf("%0d trailing writes in split mode", model_count(N_SPLIT_WRITES)));
    finish(3000);
  endtask

  // SPLIT MODE UNDER BACKPRESSURE AND ERRORS
  // Line 4 stays out of mie, because only software clears IRQ_STATUS.WERR.
  task automatic test_split_backpressure_errors();
    longint records_split;
    load_program(modes_split_program(7000, 6));
    hlsc_ref_expect_no_faults(1);
    mem.ar_ready_pct      = 35;
    mem.aw_ready_pct      = 35;
    mem.w_ready_pct       = 40;
    mem.read_latency_min  = 1;
    mem.read_latency_max  = 40;
    mem.write_latency_min = 1;
    mem.write_latency_max = 40;
    start();
    device_region();
    wait_records(600, 20000);
    resync(64, MODE_SPLIT);

    // Late writes and a slow trailing R channel would break the lockstep timing
    lead_core.knobs.w_lag_pct   = 20;
    lead_core.knobs.aw_lag_pct  = 20;
    trail_core.knobs.w_lag_pct  = 20;
    trail_core.knobs.aw_lag_pct = 20;
    trail_core.knobs.rready_pct = 40;
    records_split = model_count(N_LEAD_RECORDS);
    wait_records(records_split + 4000, 200000);
    read_status();
    lead_core.knobs.w_lag_pct   = 0;
    lead_core.knobs.aw_lag_pct  = 0;
    trail_core.knobs.w_lag_pct  = 0;
    trail_core.knobs.aw_lag_pct = 0;
    trail_core.knobs.rready_pct = 100;
    resync(64, MODE_ROLLBACK);

    expect_that(model_count(N_SPLIT_RERR_LEAD) >= 5 && model_count(N_SPLIT_RERR_TRAIL) >= 5,
                $sformatf("read errors in split mode: %0d lead, %0d trailing",
                          model_count(N_SPLIT_RERR_LEAD), model_count(N_SPLIT_RERR_TRAIL)));
    expect_that(model_count(N_SPLIT_BERR_LEAD) >= 5 && model_count(N_SPLIT_BERR_TRAIL) >= 5,
                $sformatf("write errors in split mode: %0d lead, %0d trailing",
                          model_count(N_SPLIT_BERR_LEAD), model_count(N_SPLIT_BERR_TRAIL)));
    expect_that(model_count(N_SPLIT_READ_ANSWERS) == model_count(N_SPLIT_READS),
                $sformatf("%0d of %0d trailing reads answered", model_count(N_SPLIT_READ_ANSWERS),
                          model_count(N_SPLIT_READS)));
    expect_that(model_count(N_SPLIT_WRITE_ANSWERS) == model_count(N_SPLIT_WRITES),
                $sformatf("%0d of %0d trailing writes answered",
                          model_count(N_SPLIT_WRITE_ANSWERS), model_count(N_SPLIT_WRITES)));
    notes.push_back($sformatf("split mode: %0d trailing reads, %0d trailing writes, errors %0d/%0d read and %0d/%0d write (lead/trailing)",
                              model_count(N_SPLIT_READS), model_count(N_SPLIT_WRITES),
                              model_count(N_SPLIT_RERR_LEAD), model_count(N_SPLIT_RERR_TRAIL),
                              model_count(N_SPLIT_BERR_LEAD), model_count(N_SPLIT_BERR_TRAIL)));

    reg_write(REG_IRQ_STATUS, 32'h1F);
    records_base  = model_count(N_LEAD_RECORDS);
    verified_base = model_count(N_VERIFIED);
    discarded_base = model_count(N_DISCARDED);
    wait_lead_at_idle(400000);
    drain(64);
    read_status();
    check_all_verified(64);
    check_memory();
    finish(1500);
  endtask

  // LOCKSTEP MODE SWAPS IN TRAFFIC
  // The modes swap many times with interrupts and device traffic running. A
  // fault that reaches the fault manager in the cycle after a write is taken in
  // the new mode, and a rollback that is already running completes.
  task automatic test_lockstep_switch_traffic();
    hlsc_tb_irq_knobs irq;
    hlsc_tb_rng       rng;
    mode_e            mode;
    bit               aimed;
    longint           rollbacks;
    gen = new(seed);
    gen.length   = 8000;
    gen.mie_mask = 32'h0001_0888;
    gen.weight[GEN_WFI] = 0;
    gen.random_program();
    load_program(gen.prog);
    irq = get_irq_knobs();
    irq.enable          = 1'b1;
    irq.raise_per_mille = 2;
    irq.seed            = seed;
    rng = new(seed);
    start();
    device_region();
    transient_faults();
    mode = MODE_ROLLBACK;
    for (int round = 0; round < 12; round++) begin
      wait_records(model_count(N_LEAD_RECORDS) + rng.range(100, 500), 40000);
      mode = mode == MODE_ROLLBACK ? MODE_DETECT : MODE_ROLLBACK;
      if (mode == MODE_ROLLBACK && round % 4 == 1) begin
        rollbacks = model_count(N_ROLLBACKS);
        mode_write_at_fault(mode, -1, aimed);
        wait_rollbacks(rollbacks + 1, 20000);
        expect_that(model_count(N_LAST_FAULT_MODE) == MODE_ROLLBACK,
                    "a fault one cycle after the write to rollback not taken in rollback mode");
      end else begin
        set_mode(mode);
      end
    end

    // Detect-only requested while a rollback runs
    if (mode == MODE_DETECT) set_mode(MODE_ROLLBACK);
    wait_records(model_count(N_LEAD_RECORDS) + 300, 40000);
    rollbacks = model_count(N_ROLLBACKS);
    trail_core.corrupt_record(FLD_PC, 32'h0000_0010);
    wait_halt_req(1'b1, 3000);
    cycles(4);
    set_mode(MODE_DETECT);
    wait_rollbacks(rollbacks + 1, 20000);
    expect_that(model_count(N_MODE) == MODE_DETECT, "detect-only not in force after the rollback");
    expect_that(safe_state === 1'b0, "safe state after a rollback that detect-only met");

    // The last fault, one cycle after the write to detect-only
    wait_records(model_count(N_LEAD_RECORDS) + 400, 40000);
    set_mode(MODE_ROLLBACK);
    wait_records(model_count(N_LEAD_RECORDS) + 100, 40000);
    mode_write_at_fault(MODE_DETECT, -1, aimed);
    wait_safe_state(3000);
    expect_that(model_count(N_LAST_FAULT_MODE) == MODE_DETECT,
                "a fault one cycle after the write to detect-only not taken in detect-only mode");
    irq.enable = 1'b0;
    cycles(200);
    read_status();
    drain(64);
    check_memory();
    notes.push_back($sformatf("%0d rollbacks", model_count(N_ROLLBACKS)));
    finish(2000);
  endtask

  // MODE WRITE AND FAULT IN ONE CYCLE
  // Each round starts from reset. The write lands one cycle before, in, or one
  // cycle after the cycle in which the fault reaches the fault manager. A
  // write takes effect in the next cycle, so only the earliest of the three
  // changes the mode that governs the fault.
  task automatic test_mode_fault_same_cycle();
    mode_e from_modes[2] = '{MODE_ROLLBACK, MODE_DETECT};
    int    offsets[3]    = '{-1, 0, 1};
    bit    aimed;
    random_program(6000, 1'b0);
    foreach (from_modes[i]) begin
      foreach (offsets[k]) begin
        mode_e  to_mode;
        mode_e  governing;
        longint rollbacks;
        to_mode   = from_modes[i] == MODE_ROLLBACK ? MODE_DETECT : MODE_ROLLBACK;
        governing = offsets[k] < 0 ? to_mode : from_modes[i];
        restart_run();
        device_region();
        set_mode(from_modes[i]);
        wait_records(model_count(N_LEAD_RECORDS) + 500, 20000);
        rollbacks = model_count(N_ROLLBACKS);
        mode_write_at_fault(to_mode, offsets[k], aimed);
        expect_that(model_count(N_LAST_FAULT_MODE) == governing,
                    $sformatf("write to mode %0d at offset %0d: the model took the fault in mode %0d",
                              to_mode, offsets[k], model_count(N_LAST_FAULT_MODE)));
        if (governing == MODE_DETECT) wait_safe_state(3000);
        else wait_rollbacks(rollbacks + 1, 20000);
        cycles(100);
        expect_that(safe_state === (governing == MODE_DETECT),
                    $sformatf("write to mode %0d at offset %0d: safe_state %b", to_mode,
                              offsets[k], safe_state));
        read_status();
        notes.push_back($sformatf("mode %0d to %0d, write %0d cycles from the fault in cycle %0d: %s%s",
                                  from_modes[i], to_mode, offsets[k],
                                  model_count(N_LAST_FAULT_AT),
                                  safe_state ? "safe state" : "rollback",
                                  aimed ? "" : " (not aimed)"));
      end
    end

    // Normal traffic to the end of the program after the last round
    restart_run();
    device_region();
    wait_lead_at_idle(300000);
    drain(64);
    read_status();
    check_memory();
    finish(3000);
  endtask

  // RESET IN SPLIT MODE
  // Reset comes while both cores have transfers open on the interconnect, and
  // the program then runs again in the reset mode.
  task automatic test_reset_split_traffic();
    longint unsigned start_cycle;
    bit              busy;
    logic [31:0]     status;
    load_program(modes_split_program(5000, 2));
    hlsc_ref_expect_no_faults(1);
    mem.ar_ready_pct      = 60;
    mem.aw_ready_pct      = 50;
    mem.read_latency_min  = 10;
    mem.read_latency_max  = 60;
    mem.write_latency_min = 10;
    mem.write_latency_max = 60;
    start();
    device_region();
    wait_records(500, 20000);
    resync(64, MODE_SPLIT);
    wait_records(model_count(N_LEAD_RECORDS) + 1500 + seed % 400, 100000);

    start_cycle = tb_cycle;
    do begin
      cycles(1);
      busy = model_count(N_SPLIT_READS) > model_count(N_SPLIT_READ_ANSWERS) &&
             model_count(N_SPLIT_WRITES) > model_count(N_SPLIT_WRITE_ANSWERS) &&
             !hlsc_ref_idle();
    end while (!busy && tb_cycle < start_cycle + 10000);
    expect_that(busy, "never both cores with transfers open on the interconnect");
    notes.push_back($sformatf("reset with %0d trailing reads and %0d trailing writes open",
                              model_count(N_SPLIT_READS) - model_count(N_SPLIT_READ_ANSWERS),
                              model_count(N_SPLIT_WRITES) - model_count(N_SPLIT_WRITE_ANSWERS)));

    restart_run();
    reg_read(REG_STATUS, status);
    expect_that(status[1:0] == MODE_ROLLBACK && status[24:16] == 64,
                $sformatf("STATUS %08x after the reset in split mode", status));
    device_region();
    wait_lead_at_idle(300000);
    drain(64);
    read_status();
    check_all_verified(64);
    check_memory();
    finish(2000);
  endtask

  // RESYNC DURING A ROLLBACK AND A REPLAY
  // A request waits for the rollback and its replay, then runs.
  task automatic test_resync_in_rollback();
    logic [31:0] status;
    longint      rollbacks;
    longint      resyncs;
    int unsigned in_replay;
    gen = new(seed);
    gen.length = 8000;
    gen.weight[GEN_WFI] = 0;
    gen.random_program();
    load_program(gen.prog);
    start();
    device_region();
    transient_faults();

    // Request in the rollback halt
    wait_records(1000, 20000);
    rollbacks = model_count(N_ROLLBACKS);
    resyncs   = model_count(N_RESYNCS);
    trail_core.corrupt_record(FLD_PC, 32'h0000_0010);
    wait_halt_req(1'b1, 3000);
    reg_write(REG_LATENCY, 128);
    reg_write(REG_CTRL, 32'h12);
    reg_read(REG_STATUS, status);
    expect_that(status[3] && !status[4], $sformatf("STATUS %08x in the rollback halt", status));
    wait_rollbacks(rollbacks + 1, 20000);
    wait_resync_done(20000);
    expect_that(model_count(N_RESYNCS) == resyncs + 1 && model_count(N_LATENCY) == 128,
                "the resync requested in a rollback did not run after it");

    // Request in the replay. A replay can end within a few cycles when the lead
    // was close behind the trailing core at the fault, so the round is repeated.
    in_replay = 0;
    for (int round = 0; round < 6 && in_replay < 2; round++) begin
      int unsigned latency;
      latency   = round % 2 == 0 ? 64 : 128;
      resyncs   = model_count(N_RESYNCS);
      rollbacks = model_count(N_ROLLBACKS);
      wait_records(model_count(N_LEAD_RECORDS) + 600, 20000);
      trail_core.corrupt_record(FLD_PC, 32'h0000_0010);
      wait_halt_req(1'b1, 3000);
      wait_halt_req(1'b0, 3000);
      reg_write(REG_LATENCY, latency);
      reg_write(REG_CTRL, 32'h12);
      reg_read(REG_STATUS, status);
      if (status[5]) in_replay++;
      wait_resync_done(20000);
      expect_that(model_count(N_RESYNCS) == resyncs + 1 && model_count(N_LATENCY) == latency,
                  "the resync requested after a rollback did not run");
      expect_that(model_count(N_ROLLBACKS) == rollbacks + 1, "the rollback was not seen");
    end
    expect_that(in_replay >= 1, "no resync request landed in a replay");
    notes.push_back($sformatf("%0d requests in a replay", in_replay));

    records_base  = model_count(N_LEAD_RECORDS);
    verified_base = model_count(N_VERIFIED);
    discarded_base = model_count(N_DISCARDED);
    wait_lead_at_idle(300000);
    drain(128);
    read_status();
    check_all_verified(128);
    check_memory();
    expect_that(model_count(N_SAFE) == 0, "safe state entered");
    finish(2000);
  endtask

  // RESYNC AND THE SAFE STATE
  // A drain held up by the interconnect meets a fault in detect-only mode, and
  // later requests in the safe state are dropped.
  task automatic test_resync_safe_state();
    logic [31:0] ctrl;
    logic [31:0] status;
    longint      resyncs;
    random_program(5000, 1'b0);
    start();
    set_mode(MODE_DETECT);
    device_region();
    wait_records(1200, 20000);
    resyncs = model_count(N_RESYNCS);

    mem.aw_ready_pct = 0;
    cycles(40);
    reg_write(REG_LATENCY, 128);
    reg_write(REG_CTRL, 32'h11);
    trail_core.corrupt_record(FLD_PC, 32'h0000_0010);
    reg_read(REG_STATUS, status);
    expect_that(status[4], $sformatf("STATUS %08x, no resync drain under way", status));
    wait_safe_state(3000);
    cycles(20);
    mem.aw_ready_pct = 80;
    reg_read(REG_CTRL, ctrl);
    reg_read(REG_STATUS, status);

    // Requests in the safe state
    reg_write(REG_LATENCY, 32);
    reg_write(REG_CTRL, 32'h11);
    reg_read(REG_CTRL, ctrl);
    expect_that(!ctrl[4], $sformatf("CTRL %08x after a request in the safe state", ctrl));
    cycles(600);
    reg_read(REG_CTRL, ctrl);
    reg_read(REG_STATUS, status);
    expect_that(hlsc_tb_top.lead_bus.halt_req === 1'b1, "halt request fell in the safe state");
    expect_that(model_count(N_RESYNCS) == resyncs, "a resync ran in the safe state");
    expect_that(status[24:16] == 64, $sformatf("STATUS %08x, latency changed in the safe state",
                                               status));
    read_status();
    expect_first_fault(FSRC_COMPARE);
    drain(64);
    check_memory();
    finish(1000);
  endtask

  // FAULTS DURING A RESYNC
  // A transient fault in a drain rolls back first and the resync follows. A
  // core that never halts for a resync gives a halt timeout.
  task automatic test_fault_during_resync();
    logic [31:0] status;
    longint      rollbacks;
    longint      resyncs;
    random_program(6000, 1'b0);
    start();
    device_region();
    transient_faults();
    wait_records(1200, 20000);

    // Transient fault in the drain
    rollbacks = model_count(N_ROLLBACKS);
    resyncs   = model_count(N_RESYNCS);
    mem.aw_ready_pct = 0;
    cycles(40);
    reg_write(REG_LATENCY, 128);
    reg_write(REG_CTRL, 32'h12);
    trail_core.corrupt_record(FLD_PC, 32'h0000_0010);
    reg_read(REG_STATUS, status);
    expect_that(status[4], $sformatf("STATUS %08x, no resync drain under way", status));
    wait_halt_req(1'b1, 3000);
    mem.aw_ready_pct = 80;
    wait_rollbacks(rollbacks + 1, 20000);
    expect_that(model_count(N_RESYNCS) == resyncs, "the resync ran before the rollback");
    wait_resync_done(20000);
    expect_that(model_count(N_RESYNCS) == resyncs + 1 && model_count(N_LATENCY) == 128,
                "the resync did not follow the rollback");

    // Halt timeout in the resync halt
    wait_records(model_count(N_LEAD_RECORDS) + 800, 20000);
    trail_core.knobs.ignore_halt = 1'b1;
    reg_write(REG_LATENCY, 64);
    reg_write(REG_CTRL, 32'h12);
    wait_halt_req(1'b1, 5000);
    wait_safe_state(200);
    cycles(20);
    expect_that(model_count(N_LAST_FAULT_SRC) == FSRC_HALTTO,
                $sformatf("last fault from source %0d", model_count(N_LAST_FAULT_SRC)));
    expect_that(model_count(N_RESYNCS) == resyncs + 1, "a resync completed without the halt");
    read_status();
    drain(128);
    check_memory();
    finish(2000);
  endtask

  // DISPATCH
  function automatic bit modes_test(string name);
    return name inside {"test_resync_drain_modes", "test_split_backpressure_errors",
                        "test_lockstep_switch_traffic", "test_mode_fault_same_cycle",
                        "test_reset_split_traffic", "test_resync_in_rollback",
                        "test_resync_safe_state", "test_fault_during_resync"};
  endfunction

  task automatic run_modes_test(string name);
    case (name)
      "test_resync_drain_modes":        fork test_resync_drain_modes(); join
      "test_split_backpressure_errors": fork test_split_backpressure_errors(); join
      "test_lockstep_switch_traffic":   fork test_lockstep_switch_traffic(); join
      "test_mode_fault_same_cycle":     fork test_mode_fault_same_cycle(); join
      "test_reset_split_traffic":       fork test_reset_split_traffic(); join
      "test_resync_in_rollback":        fork test_resync_in_rollback(); join
      "test_resync_safe_state":         fork test_resync_safe_state(); join
      "test_fault_during_resync":       fork test_fault_during_resync(); join
      default: $fatal(1, "unknown test %s", name);
    endcase
  endtask
