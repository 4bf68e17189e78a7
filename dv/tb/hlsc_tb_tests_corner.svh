  // ROLLBACK LOG
  // One line per completed rollback, so that the longest of a regression can be
  // read from its logs. CYCLES counts from the fault to the fall of halt_req, as
  // STAT_RBTIME does, and resume runs on to both halted inputs low.
  task automatic report_rollbacks();
    longint reported;
    reported = 0;
    forever begin
      cycles(1);
      if (model_count(N_ROLLBACKS) < reported) reported = 0;
      if (model_count(N_ROLLBACKS) > reported && model_count(N_RB_RESUMED) >= 0) begin
        longint fault;
        longint answered;
        reported = model_count(N_ROLLBACKS);
        fault    = model_count(N_RB_FAULT);
        answered = model_count(N_RB_ANSWERED);
        $display("ROLLBACK CYCLES %0d flag %0d halt %0d answers %0d flush %0d load %0d resume %0d sb %0d room %0d reads %0d/%0d events %0d",
                 model_count(N_RB_FALL) - fault, model_count(N_RB_RISE) - fault,
                 model_count(N_RB_HALTED) - model_count(N_RB_RISE),
                 answered < 0 ? 0 : answered - model_count(N_RB_RISE),
                 model_count(N_RB_LOAD) - model_count(N_RB_HALTED),
                 model_count(N_RB_FALL) - model_count(N_RB_LOAD),
                 model_count(N_RB_RESUMED) - model_count(N_RB_FALL), model_count(N_RB_SB_USED),
                 model_count(N_RB_ROOM_SHORT), model_count(N_RB_LEAD_READS),
                 model_count(N_RB_TRAIL_READS), model_count(N_RB_EVENTS));
      end
    end
  endtask

  // NMI TRAPS OF BOTH CORES
  // Numbers of the NMI trap records of each core, and how often the other core
  // slept in WFI through the cycle of the trap and the one before it.
  logic [SEQ_W-1:0] lead_nmi_seqs[$];
  logic [SEQ_W-1:0] trail_nmi_seqs[$];
  int unsigned      lead_nmi_trail_asleep;
  int unsigned      trail_nmi_lead_asleep;

  function automatic int unsigned nmi_traps_in(hlsc_tb_core_model core, logic [1:0] valid,
                                               logic [1:0] trap, logic [1:0][XLEN-1:0] cause,
                                               ref logic [SEQ_W-1:0] seqs[$]);
    int unsigned found;
    int unsigned count;
    found = 0;
    count = int'(valid[0]) + int'(valid[1]);
    for (int slot = 0; slot < 2; slot++) begin
      if (!valid[slot] || !trap[slot] || cause[slot] != NMI_CAUSE) continue;
      seqs.push_back(core.last_seq() - SEQ_W'(count - 1 - slot));
      found++;
    end
    return found;
  endfunction

  // Commit outputs change at the falling edge, so just after a rising edge
  // they still show the records of the cycle that edge ended.
  task automatic watch_nmi_traps();
    bit lead_slept;
    bit trail_slept;
    lead_slept  = 1'b0;
    trail_slept = 1'b0;
    forever begin
      @(posedge clk);
      #1;
      if (rst_n !== 1'b1) begin
        lead_slept  = 1'b0;
        trail_slept = 1'b0;
        continue;
      end
      if (nmi_traps_in(lead_core, hlsc_tb_top.lead_bus.cmt_valid, hlsc_tb_top.lead_bus.cmt_trap,
                       hlsc_tb_top.lead_bus.cmt_cause, lead_nmi_seqs) != 0 &&
          trail_slept && trail_core.is_sleeping())
        lead_nmi_trail_asleep++;
      if (nmi_traps_in(trail_core, hlsc_tb_top.trail_bus.cmt_valid,
                       hlsc_tb_top.trail_bus.cmt_trap, hlsc_tb_top.trail_bus.cmt_cause,
                       trail_nmi_seqs) != 0 && lead_slept && lead_core.is_sleeping())
        trail_nmi_lead_asleep++;
      lead_slept  = lead_core.is_sleeping();
      trail_slept = trail_core.is_sleeping();
    end
  endtask

  function automatic void check_nmi_pairs(int unsigned expected);
    expect_that(lead_nmi_seqs.size() == expected,
                $sformatf("lead took %0d NMIs, %0d were sent", lead_nmi_seqs.size(), expected));
    expect_that(trail_nmi_seqs.size() == lead_nmi_seqs.size(),
                $sformatf("trailing core took %0d NMIs, the lead %0d", trail_nmi_seqs.size(),
                          lead_nmi_seqs.size()));
    foreach (lead_nmi_seqs[i])
      if (i < trail_nmi_seqs.size())
        expect_that(trail_nmi_seqs[i] == lead_nmi_seqs[i],
                    $sformatf("NMI %0d taken at %04x by the lead and at %04x by the trailing core",
                              i, lead_nmi_seqs[i], trail_nmi_seqs[i]));
    expect_that(board.irq_pair_mismatches == 0,
                $sformatf("%0d interrupts taken at different numbers", board.irq_pair_mismatches));
  endfunction

  task automatic wait_until_asleep(longint unsigned limit);
    longint unsigned start_cycle;
    start_cycle = tb_cycle;
    while (!(lead_core.is_sleeping() && trail_core.is_sleeping()) &&
           tb_cycle < start_cycle + limit)
      cycles(1);
    expect_that(lead_core.is_sleeping() && trail_core.is_sleeping(),
                "both cores did not reach their WFI");
  endtask

  task automatic wait_nmi_taken(int unsigned count, longint unsigned limit);
    longint unsigned start_cycle;
    start_cycle = tb_cycle;
    while ((lead_nmi_seqs.size() < count || trail_nmi_seqs.size() < count) &&
           tb_cycle < start_cycle + limit)
      cycles(1);
    expect_that(lead_nmi_seqs.size() >= count && trail_nmi_seqs.size() >= count,
                $sformatf("NMI %0d not taken by both cores within %0d cycles", count, limit));
  endtask

  task automatic quiet_irq_lines();
    hlsc_tb_irq_knobs irq;
    irq = get_irq_knobs();
    irq.enable          = 1'b1;
    irq.raise_per_mille = 0;
    irq.lines           = '0;
    irq.nmi_per_mille   = 0;
    irq.seed            = seed;
  endtask

  // ONE CORE IN WFI WHILE THE OTHER TAKES AN NMI
  // The handler only returns, and the instruction it returns to is a second WFI.
  // An NMI sent while both cores sleep in the first WFI is taken by the lead
  // while the trailing core sleeps, and the trailing core takes it while the
  // lead sleeps in the second. The next NMI wakes both from the second. A halt
  // ends a sleep, so the program waits out the resync before its first WFI.
  // The lead retires its NMI trap record alone in cycle e, because a record
  // beside it would be due from the trailing core by e + 6. The lead is then
  // held for five cycles, retires the MRET and the second WFI in e + 6 and
  // sleeps from e + 7. The trailing core sees the NMI from e + 2 and wakes five
  // cycles after it shows, so it takes the NMI in e + 7, the last cycle of its
  // cut-off at L = 8.
  function automatic hlsc_tb_asm wfi_pair_program(int unsigned rounds);
    hlsc_tb_asm image;
    image = new();
    image.org(IMAGE_BASE);
    image.j("init");
    image.org(TRAP_VECTOR);
    image.label("trap");
    image.mret();
    image.label("init");
    image.la(T0, "trap");
    image.csrw(CSR_MTVEC, T0);
    image.li(S0, RAM_WINDOW);
    image.csrw(CSR_MIE, ZERO);
    image.li(T1, 2000);
    image.label("settle");
    image.addi(T1, T1, -1);
    image.bnez(T1, "settle");
    image.li(S3, rounds);
    image.label("round");
    image.wfi();
    image.wfi();
    image.addi(A0, A0, 1);
    image.sw(A0, S0, 0);
    image.addi(S3, S3, -1);
    image.bnez(S3, "round");
    emit_idle(image);
    return image;
  endfunction

  task automatic test_wfi_nmi_both(int unsigned latency);
    hlsc_tb_irq_knobs irq;
    int unsigned      rounds;
    rounds = 6;
    load_program(wfi_pair_program(rounds));
    hlsc_ref_expect_no_faults(1);
    quiet_irq_lines();
    irq = get_irq_knobs();
    lead_core.knobs.full_rate();
    trail_core.knobs.full_rate();
    trail_core.knobs.wake_delay = 5;
    start();
    if (latency != 64) resync(latency, MODE_ROLLBACK);
    for (int pulse = 0; pulse < 2 * rounds; pulse++) begin
      wait_until_asleep(20000);
      lead_core.stall_after(lead_core.next_seq(), 0);
      cycles(pulse % 5);
      irq.nmi_pulses = 1;
      wait_nmi_taken(pulse + 1, 2000);
    end
    wait_lead_at_idle(20000);
    drain(latency);
    read_status();
    check_all_verified(latency);
    check_memory();
    check_nmi_pairs(2 * rounds);
    expect_that(lead_nmi_trail_asleep >= rounds,
                $sformatf("the lead took %0d NMIs while the trailing core slept, %0d expected",
                          lead_nmi_trail_asleep, rounds));
    expect_that(trail_nmi_lead_asleep >= rounds,
                $sformatf("the trailing core took %0d NMIs while the lead slept, %0d expected",
                          trail_nmi_lead_asleep, rounds));
    expect_that(model_count(N_WFI_NMI_TRAIL_ASLEEP) >= rounds,
                $sformatf("the model saw %0d lead NMI traps beside a trailing WFI",
                          model_count(N_WFI_NMI_TRAIL_ASLEEP)));
    expect_that(model_count(N_WFI_NMI_LEAD_ASLEEP) >= rounds,
                $sformatf("the model saw %0d trailing NMI traps beside a lead WFI",
                          model_count(N_WFI_NMI_LEAD_ASLEEP)));
    expect_that(model_count(N_ROLLBACKS) == 0 && !safe_state, "a fault was raised");
    notes.push_back($sformatf("lead NMI beside a sleeping trailing core %0d, trailing NMI beside a sleeping lead %0d",
                              lead_nmi_trail_asleep, trail_nmi_lead_asleep));
    finish(8 * rounds);
  endtask

  // NMI HANDLER THAT SLEEPS
  // The first NMI's handler waits, then executes WFI while a second NMI is
  // pending. The NMI is masked in the handler, so the lead wakes without a trap
  // and takes the second NMI after its MRET. Correct firmware, so no fault.
  function automatic hlsc_tb_asm nmi_wfi_program(int unsigned iterations);
    hlsc_tb_asm image;
    image = new();
    image.org(IMAGE_BASE);
    image.j("init");
    image.org(TRAP_VECTOR);
    image.label("trap");
    image.addi(S4, S4, 1);
    image.li(T5, 1);
    image.bne(S4, T5, "trap_out");
    image.li(T6, 60);
    image.label("trap_wait");
    image.addi(T6, T6, -1);
    image.bnez(T6, "trap_wait");
    image.wfi();
    image.label("trap_out");
    image.mret();
    image.label("init");
    image.la(T0, "trap");
    image.csrw(CSR_MTVEC, T0);
    image.li(S0, RAM_WINDOW);
    image.csrw(CSR_MIE, ZERO);
    image.li(S3, iterations);
    image.label("count");
    image.addi(A0, A0, 1);
    image.sw(A0, S0, 0);
    image.addi(S3, S3, -1);
    image.bnez(S3, "count");
    emit_idle(image);
    return image;
  endfunction

  task automatic test_nmi_handler_wfi(mode_e mode);
    hlsc_tb_irq_knobs irq;
    longint unsigned  start_cycle;
    load_program(nmi_wfi_program(800));
    hlsc_ref_expect_no_faults(1);
    quiet_irq_lines();
    irq = get_irq_knobs();
    start();
    set_mode(mode);
    wait_records(300, 20000);
    irq.nmi_pulses = 1;
    start_cycle = tb_cycle;
    while (!lead_core.state().nmi_active && tb_cycle < start_cycle + 2000) cycles(1);
    expect_that(lead_core.state().nmi_active, "the lead did not enter its NMI handler");
    irq.nmi_pulses = 1;
    wait_nmi_taken(2, 20000);
    wait_lead_at_idle(40000);
    drain(64);
    read_status();
    check_all_verified(64);
    check_memory();
    check_nmi_pairs(2);
    expect_that(model_count(N_EVENTS) == 3,
                $sformatf("%0d events logged, expected two NMIs and the wake between them",
                          model_count(N_EVENTS)));
    expect_that(!safe_state && model_count(N_ROLLBACKS) == 0,
                $sformatf("safe state %0b and %0d rollbacks on correct firmware", safe_state,
                          model_count(N_ROLLBACKS)));
    finish(1500);
  endtask

  // WORST-CASE ROLLBACK
  // Both cores take the longest halt the core contract allows, L = 256, the
  // store buffer stands at the lead fence's limit, the lead waits on a device
  // read 300 cycles from its answer, and an NMI event is in the log. The fault is a corrupted trailing NMI trap, so its own event
  // stays unverified. A core that blocks on its load cannot hold an open read
  // with its fence closed for room, so the buffer is filled up to that limit
  // before the read, and releases are held back until the fault. Writes are
  // answered quickly, so that few entries leave after the read starts.
  function automatic hlsc_tb_asm worst_rollback_program(int unsigned rounds);
    hlsc_tb_asm image;
    image = new();
    image.org(IMAGE_BASE);
    image.j("init");
    image.org(TRAP_VECTOR);
    image.label("trap");
    image.mret();
    image.label("init");
    image.la(T0, "trap");
    image.csrw(CSR_MTVEC, T0);
    image.li(S0, RAM_WINDOW);
    image.li(S1, DEV_BASE);
    image.csrw(CSR_MIE, ZERO);
    foreach (SAVED[i]) image.li(SAVED[i], 32'h0102_0304 * (i + 1));
    image.li(S3, rounds);
    image.label("round");
    image.li(T0, RAM_BASE + 32'h1000);
    image.li(S5, 12);
    image.label("burst");
    foreach (SAVED[i]) image.sw(SAVED[i], T0, 4 * i);
    image.addi(T0, T0, 64);
    image.addi(S5, S5, -1);
    image.bnez(S5, "burst");
    image.label("tail");
    for (int pad = 0; pad < 8; pad++) image.sw(S3, S0, 4 * pad);
    image.lw(A0, S1, DEV_FIFO_OFFSET);
    image.sw(A0, S0, 64);
    image.addi(S3, S3, -1);
    image.bnez(S3, "round");
    emit_idle(image);
    return image;
  endfunction

  task automatic test_rollback_worst();
    hlsc_tb_irq_knobs irq;
    longint unsigned  start_cycle;
    longint           worst;
    longint           worst_running;
    int unsigned      rounds;
    rounds = 3;
    load_program(worst_rollback_program(rounds + 2));
    quiet_irq_lines();
    irq = get_irq_knobs();
    lead_core.knobs.full_rate();
    trail_core.knobs.full_rate();
    lead_core.knobs.halt_lag_min  = HALT_LAG_LIMIT;
    lead_core.knobs.halt_lag_max  = HALT_LAG_LIMIT;
    trail_core.knobs.halt_lag_min = HALT_LAG_LIMIT;
    trail_core.knobs.halt_lag_max = HALT_LAG_LIMIT;
    mem.read_latency_min  = 300;
    mem.read_latency_max  = 300;
    mem.write_latency_min = 2;
    mem.write_latency_max = 3;
    start();
    device_region();
    transient_faults();
    resync(256, MODE_ROLLBACK);
    worst         = 0;
    worst_running = 0;
    for (int round = 0; round < rounds; round++) begin
      int unsigned nmis;
      logic [31:0] tail;
      tail = prog.addr_of("tail");
      start_cycle = tb_cycle;

      // The lead can retire two records a cycle past the tail, so the NMI is asked for in a
      // window of five instructions from the last pass of the burst. A round waits until the
      // lead has left the tail of its replay, so the pulse falls in a new round.
      while (lead_core.state().pc >= tail - 4 && tb_cycle < start_cycle + 20000) cycles(1);
      while (!(lead_core.state().x[int'(S5)] == 0 && lead_core.state().pc >= tail - 4 &&
               lead_core.state().pc <= tail + 12) && tb_cycle < start_cycle + 20000)
        cycles(1);
      nmis = lead_nmi_seqs.size();
      irq.nmi_pulses = 1;
      while (lead_nmi_seqs.size() == nmis && tb_cycle < start_cycle + 20000) cycles(1);
      expect_that(lead_nmi_seqs.size() > nmis, $sformatf("round %0d: the lead took no NMI", round));
      trail_core.corrupt_record_at(lead_nmi_seqs[$], FLD_PC, 32'h0000_0010);
      while (!lead_core.load_in_flight() && tb_cycle < start_cycle + 20000) cycles(1);
      mem.aw_ready_pct = 0;
      wait_rollbacks(round + 1, 20000);
      mem.aw_ready_pct = 80;
      while (model_count(N_RB_RESUMED) < 0 && tb_cycle < start_cycle + 40000) cycles(1);

      // Mismatch to halt_req low, and on to both cores running
      if (model_count(N_RB_FALL) - model_count(N_RB_FAULT) > worst)
        worst = model_count(N_RB_FALL) - model_count(N_RB_FAULT);
      if (model_count(N_RB_RESUMED) - model_count(N_RB_FAULT) > worst_running)
        worst_running = model_count(N_RB_RESUMED) - model_count(N_RB_FAULT);
      expect_that(model_count(N_RB_LEAD_READS) >= 1,
                  $sformatf("round %0d: no lead read open at the fault", round));
      expect_that(model_count(N_RB_EVENTS) >= 1,
                  $sformatf("round %0d: no event in the log at the fault", round));
      expect_that(model_count(N_RB_HALTED) - model_count(N_RB_RISE) >= HALT_LAG_LIMIT,
                  $sformatf("round %0d: both cores halted %0d cycles after the request", round,
                            model_count(N_RB_HALTED) - model_count(N_RB_RISE)));
      // The fence keeps 8 entries free, and a few answers still arrive after the read starts
      expect_that(model_count(N_RB_SB_USED) >= SB_DEPTH - 24,
                  $sformatf("round %0d: %0d stores buffered at the fault", round,
                            model_count(N_RB_SB_USED)));
      notes.push_back($sformatf("round %0d: %0d stores buffered at the fault", round,
                                model_count(N_RB_SB_USED)));
    end
    wait_lead_at_idle(100000);
    drain(256);
    read_status();
    check_memory();
    board.check_fifo_once(longint'(mem.fifo_pops));
    $display("MEASURE rollback_worst_cycles %0d", worst);
    $display("MEASURE rollback_worst_running %0d", worst_running);
    expect_that(worst <= 150, $sformatf("a rollback took %0d cycles", worst));
    expect_that(worst_running <= 150,
                $sformatf("both cores were running %0d cycles after the fault", worst_running));
    expect_that(model_count(N_SAFE) == 0, "safe state entered");
    finish(1000);
  endtask

  // LOAD-ADDRESS FAULT WITH RREADY LOW
  // The trailing core reads another word than the lead and never takes the
  // answer. The fault must show by the deadline of the lead's load record plus 8.
  // With +SLOW_READS the trailing read arrives before the lead's entry is filled.
  task automatic test_load_addr_rready_low();
    hlsc_tb_asm       image;
    logic [SEQ_W-1:0] target;
    longint           deadline;
    longint           safe_cycle;
    longint unsigned  start_cycle;
    image = new();
    emit_vectors(image);
    emit_init(image, '0, 1'b0);
    image.li(S3, 400);
    image.label("poll");
    image.lw(A0, S0, 0);
    image.label("count");
    image.addi(S3, S3, -1);
    image.bnez(S3, "poll");
    emit_idle(image);
    load_program(image);
    if ($test$plusargs("SLOW_READS")) begin
      mem.read_latency_min = 10;
      mem.read_latency_max = 40;
    end
    start();
    set_mode(MODE_DETECT);
    wait_records(200, 20000);

    // The flip waits until no read of the trailing core is in flight
    start_cycle = tb_cycle;
    wait_pc_between(trail_core, image.addr_of("count"), image.addr_of("count") + 4, 20000);
    target = trail_core.next_seq() + SEQ_W'(2);
    trail_core.flip_register_bit(int'(S0), 4);
    trail_core.knobs.rready_pct = 0;
    while (seq_before(lead_core.last_seq(), target) && tb_cycle < start_cycle + 20000) cycles(1);
    deadline = hlsc_ref_lead_deadline(int'(target));
    while (!safe_state && longint'(tb_cycle) < deadline + 200) cycles(1);

    // The model samples the port one edge after this process sees it
    cycles(2);
    safe_cycle = model_count(N_SAFE_CYCLE);
    expect_that(safe_cycle >= 0 && safe_cycle <= deadline + 8,
                $sformatf("load record %04x has its deadline in cycle %0d, safe_state rose in cycle %0d",
                          target, deadline, safe_cycle));
    notes.push_back($sformatf("load record %04x: deadline %0d, safe state %0d", target, deadline,
                              safe_cycle));
    trail_core.knobs.rready_pct = 100;
    fault_run_end(FSRC_LOADADDR);
    finish(150);
  endtask

  // SPLIT MODE INTO THE SAFE STATE
  // In split mode only a halt timeout sets the safe state. The trailing core
  // never raises halted for a resync while its writes wait on a slow
  // interconnect, so forwarded transfers are open when the safe state rises.
  // Those complete and their answers reach the trailing core, and what it
  // presents later is answered locally. The trailing core runs slower in split
  // mode, and the resync is asked once the lead idles. The drain waits until
  // no trailing read or write is open, so the trailing core breaks the core
  // contract twice: it keeps back the write of its last retired store until
  // the halt has started, and the interconnect then takes no write until the
  // safe state. A write sent in a resync halt is forwarded. With +BUSY_LEAD the
  // resync is asked while both cores still run, with slow reads. With +HOLD_W
  // two writes are kept back, and the W beat of the second is held until the
  // safe state has risen, so that write completes after it.
  task automatic test_split_safe_state_inflight();
    longint unsigned start_cycle;
    longint          reads_open;
    longint          writes_open;
    int unsigned     kept_back;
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
    gen.weight[GEN_STORE_RAM]  = 24;
    gen.random_program();
    load_program(gen.prog);
    start();
    device_region();
    wait_records(800, 20000);
    resync(64, MODE_SPLIT);
    start_cycle = tb_cycle;
    if ($test$plusargs("BUSY_LEAD")) begin
      wait_records(model_count(N_LEAD_RECORDS) + 600, 40000);
    end else begin
      trail_core.knobs.set_widths(6, 3, 1);
      trail_core.knobs.stall_pct = 4;
      while (lead_core.state().pc != idle_pc && tb_cycle < start_cycle + 100000) cycles(16);
      expect_that(trail_core.state().pc != idle_pc, "the trailing core reached its idle loop with the lead");
    end

    // Slow answers, then a resync that the trailing core never halts for
    mem.write_latency_min = 250;
    mem.write_latency_max = 300;
    mem.aw_ready_pct      = 50;
    mem.w_ready_pct       = 50;
    if ($test$plusargs("BUSY_LEAD")) begin
      mem.read_latency_min = 250;
      mem.read_latency_max = 300;
    end
    cycles(100);
    start_cycle = tb_cycle;
    kept_back = $test$plusargs("HOLD_W") ? 2 : 1;
    // A load behind a kept store stops the trailing core, so an attempt that
    // keeps too few is let go and tried again a little later
    if (!$test$plusargs("BUSY_LEAD")) begin
      for (int attempt = 0; attempt < 20; attempt++) begin
        longint unsigned attempt_start;
        trail_core.knobs.hold_write = 1'b1;
        attempt_start = tb_cycle;
        while (!(trail_core.unwritten_stores() >= kept_back && trail_core.unanswered_writes() == 0 &&
                 trail_core.unanswered_reads() == 0) && tb_cycle < attempt_start + 1000)
          cycles(1);
        if (trail_core.unwritten_stores() >= kept_back) break;
        trail_core.knobs.hold_write = 1'b0;
        cycles(20 + 7 * attempt);
      end
      expect_that(trail_core.unwritten_stores() >= kept_back,
                  $sformatf("%0d trailing stores kept back, %0d wanted",
                            trail_core.unwritten_stores(), kept_back));
    end

    // The interconnect takes no write until the safe state, so that the
    // trailing core's later writes complete at its port only after it
    trail_core.knobs.ignore_halt = 1'b1;
    if (!$test$plusargs("BUSY_LEAD")) mem.aw_ready_pct = 0;
    reg_write(REG_CTRL, 32'h10 | MODE_SPLIT);
    start_cycle = tb_cycle;

    // The kept writes go out once the halt has started. The W beat of the
    // first is shown at once, the W beat of the next one is held.
    if (!$test$plusargs("BUSY_LEAD")) begin
      while (hlsc_tb_top.trail_bus.halt_req !== 1'b1 && tb_cycle < start_cycle + 5000) cycles(1);
      expect_that(trail_core.unwritten_stores() >= kept_back,
                  "the trailing core wrote a kept store before the halt");
      trail_core.knobs.hold_write = 1'b0;
      if ($test$plusargs("HOLD_W")) begin
        cycles(1);
        trail_core.knobs.hold_w = 1'b1;
      end
    end
    while (!safe_state && tb_cycle < start_cycle + 5000) cycles(1);
    expect_that(safe_state === 1'b1, "no safe state after the halt timeout");
    cycles(2);
    reads_open  = model_count(N_SPLIT_READS) - model_count(N_SPLIT_READ_ANSWERS);
    writes_open = model_count(N_SPLIT_WRITES) - model_count(N_SPLIT_WRITE_ANSWERS) +
                  model_count(N_SPLIT_WRITES_WAITING);
    notes.push_back($sformatf("at the safe state %0d forwarded trailing reads and %0d writes open",
                              reads_open, writes_open));
    if (!$test$plusargs("BUSY_LEAD"))
      expect_that(writes_open >= 1, "no forwarded trailing write open at the safe state");

    // Every forwarded transfer completes and is answered
    cycles(20);
    trail_core.knobs.hold_w = 1'b0;
    mem.aw_ready_pct = 80;
    mem.w_ready_pct  = 80;
    cycles(1500);
    expect_that(model_count(N_SPLIT_WRITES_WAITING) == 0,
                $sformatf("%0d trailing writes completed before the safe state never reached the interconnect",
                          model_count(N_SPLIT_WRITES_WAITING)));
    expect_that(model_count(N_SPLIT_READ_ANSWERS) == model_count(N_SPLIT_READS),
                $sformatf("%0d of %0d forwarded trailing reads answered",
                          model_count(N_SPLIT_READ_ANSWERS), model_count(N_SPLIT_READS)));
    expect_that(model_count(N_SPLIT_WRITE_ANSWERS) == model_count(N_SPLIT_WRITES),
                $sformatf("%0d of %0d forwarded trailing writes answered",
                          model_count(N_SPLIT_WRITE_ANSWERS), model_count(N_SPLIT_WRITES)));
    notes.push_back($sformatf("%0d trailing writes answered locally after the safe state",
                              model_count(N_SPLIT_LOCAL_AFTER_SAFE)));
    if ($test$plusargs("HOLD_W"))
      expect_that(model_count(N_SPLIT_LOCAL_AFTER_SAFE) >= 1,
                  "no trailing write completed after the safe state");
    read_status();
    expect_first_fault(FSRC_HALTTO);
    drain(64);
    check_memory();
    finish(500);
  endtask

  // DISPATCH
  task automatic run_corner_test(string name, output bit known);
    known = 1'b1;
    case (name)
      "test_wfi_nmi_both_l8":   fork test_wfi_nmi_both(8); join
      "test_wfi_nmi_both_l256": fork test_wfi_nmi_both(256); join
      "test_load_addr_rready_low": fork test_load_addr_rready_low(); join
      "test_rollback_worst":       fork test_rollback_worst(); join
      "test_split_safe_state_inflight": fork test_split_safe_state_inflight(); join
      "test_nmi_handler_wfi_detect":   fork test_nmi_handler_wfi(MODE_DETECT); join
      "test_nmi_handler_wfi_rollback": fork test_nmi_handler_wfi(MODE_ROLLBACK); join
      default:                  known = 1'b0;
    endcase
  endtask
