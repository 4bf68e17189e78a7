  // READS OPEN AHEAD OF RETIREMENT
  // Both cores keep up to 8 reads open over a run of eight loads. The loads
  // read the words the previous round stored, so that their answers are merged
  // with the store buffer.
  localparam int unsigned RUN_LOADS = 8;

  function automatic void emit_load_run(hlsc_tb_asm image, reg_e base);
    image.lw(A0, base, 0);
    image.lw(A1, base, 4);
    image.lhu(A2, base, 8);
    image.lw(A3, base, 12);
    image.lb(A4, base, 17);
    image.lw(A5, base, 20);
    image.lh(A6, base, 26);
    image.lw(A7, base, 28);
  endfunction

  function automatic void emit_run_sum(hlsc_tb_asm image);
    image.add(A0, A0, A1);
    image.add(A0, A0, A2);
    image.add(A0, A0, A3);
    image.add(A0, A0, A4);
    image.add(A0, A0, A5);
    image.add(A0, A0, A6);
    image.add(A0, A0, A7);
  endfunction

  // S4 addresses the stores and S5 the loads, so that a flip of S5 in the
  // trailing core changes only its read addresses. Both return to the start
  // of their window every 256 rounds.
  function automatic hlsc_tb_asm load_run_program(int unsigned rounds);
    hlsc_tb_asm image;
    image = new();
    emit_vectors(image);
    emit_init(image, '0, 1'b0);
    image.li(S3, rounds);
    image.li(S4, RAM_BASE + 32'h4000);
    image.li(S5, RAM_BASE + 32'h4000);
    image.label("round");
    emit_load_run(image, S5);
    emit_run_sum(image);
    image.sw(A0, S4, 32);
    image.sw(S3, S4, 36);
    image.addi(S4, S4, 16);
    image.addi(S5, S5, 16);
    image.andi(T0, S3, 255);
    image.bnez(T0, "next");
    image.li(S4, RAM_BASE + 32'h4000);
    image.li(S5, RAM_BASE + 32'h4000);
    image.label("next");
    image.addi(S3, S3, -1);
    image.bnez(S3, "round");
    emit_idle(image);
    return image;
  endfunction

  // Answers that wait behind a low RREADY, counted at the falling edge where
  // both sides of the handshake are settled. A read counts as answered by the
  // subsystem once the lead has retired its record, because its entry is
  // filled by then.
  int unsigned lead_waiting_peak;
  int unsigned trail_waiting_peak;
  int unsigned trail_waiting_cycles;

  task automatic watch_waiting_answers();
    forever begin
      @(negedge clk);
      #1;
      if (rst_n !== 1'b1) continue;
      if (hlsc_tb_top.lead_bus.m_rvalid && !hlsc_tb_top.lead_bus.m_rready &&
          lead_core.unanswered_reads() > lead_waiting_peak)
        lead_waiting_peak = lead_core.unanswered_reads();
      if (hlsc_tb_top.trail_bus.m_rvalid && !hlsc_tb_top.trail_bus.m_rready) begin
        int unsigned waiting;
        waiting = trail_core.unanswered_reads_upto(lead_core.last_seq());
        if (waiting >= 2) trail_waiting_cycles++;
        if (waiting > trail_waiting_peak) trail_waiting_peak = waiting;
      end
    end
  endtask

  // The trailing fence admits a trailing read only once the lead has retired
  // its load, so the trailing core has a whole run of reads open only when it
  // starts the run a run behind the lead. Random timing gives that late or
  // never at some seeds. The trailing core is therefore held at the first load
  // of a round until the lead has retired the round's loads, and let go as
  // RREADY falls. Each hold gives up after 400 cycles.
  int unsigned trail_holds;

  task automatic hold_trailing_for_run();
    int unsigned      stall_pct;
    int unsigned      stall_max;
    longint unsigned  limit;
    logic [SEQ_W-1:0] last_load;
    limit = tb_cycle + 400;
    while (trail_core.state().pc != prog.addr_of("round") && tb_cycle < limit) cycles(1);
    if (tb_cycle >= limit) return;
    trail_holds++;
    stall_pct = trail_core.knobs.stall_pct;
    stall_max = trail_core.knobs.stall_max;
    trail_core.knobs.stall_pct = 100;
    trail_core.knobs.stall_max = 1;
    last_load = trail_core.next_seq() + SEQ_W'(RUN_LOADS - 1);
    while (!seq_at_or_before(last_load, lead_core.last_seq()) && tb_cycle < limit) cycles(1);
    trail_core.knobs.stall_pct = stall_pct;
    trail_core.knobs.stall_max = stall_max;
  endtask

  // RREADY of both cores low for a stretch, then high. With steer set, every
  // low stretch starts with a trailing hold until the trailing core has had a
  // whole run of reads open.
  bit rready_toggling;

  task automatic toggle_rready(int unsigned low, int unsigned high, int unsigned low_pct,
                               bit steer);
    rready_toggling = 1'b1;
    while (rready_toggling) begin
      lead_core.knobs.rready_pct  = low_pct;
      trail_core.knobs.rready_pct = low_pct;
      cycles(low);
      lead_core.knobs.rready_pct  = 100;
      trail_core.knobs.rready_pct = 100;
      cycles(high);
      if (steer && trail_core.open_reads_peak() < RUN_LOADS) hold_trailing_for_run();
    end
  endtask

  // At L = 8 a trailing read that waits more than about two cycles misses its
  // cut-off, so RREADY drops for one cycle at a time, and the lead retires one
  // record a cycle, because the trailing core sends one read a cycle behind
  // it. At L = 256 RREADY stays low for 60 cycles.
  //
  // With a fault, once the clean run is checked, a flip of the trailing core's
  // load base gives a load-address fault with several trailing reads open,
  // which is rolled back. The flip falls while RREADY is low, two or more
  // trailing reads wait for their answers and the run's later loads are still
  // to be sent.
  task automatic test_open_reads(int unsigned latency, bit with_fault);
    int unsigned     rounds;
    logic [SEQ_W-1:0] flip_seq;
    int unsigned     flip_open;
    longint unsigned start_cycle;
    rounds = 300;
    load_program(load_run_program(rounds));
    hlsc_ref_expect_no_faults(1);
    lead_core.knobs.reads_max  = RUN_LOADS;
    trail_core.knobs.reads_max = RUN_LOADS;
    if (latency <= 16) begin
      lead_core.knobs.set_widths(1, 4, 0);
      trail_core.knobs.full_rate();
    end
    start();
    transient_faults();
    if (latency != 64) resync(latency, MODE_ROLLBACK);
    fork
      watch_waiting_answers();
      if (latency <= 16) toggle_rready(1, 4, 0, 1'b0);
      else toggle_rready(60, 40, 0, 1'b1);
    join_none
    wait_records(model_count(N_LEAD_RECORDS) + 1500, 100000);
    expect_that(model_count(N_FAULTS) == 0 && model_count(N_ROLLBACKS) == 0,
                $sformatf("%0d faults on correct firmware", model_count(N_FAULTS)));

    // Load-address fault with the trailing core's reads open
    if (with_fault) begin
      hlsc_ref_expect_no_faults(0);
      start_cycle = tb_cycle;
      while (!(trail_core.state().pc == prog.addr_of("round") &&
               trail_core.unanswered_reads() >= 2 && trail_core.open_reads() <= 5 &&
               trail_core.knobs.rready_pct == 0) && tb_cycle < start_cycle + 20000)
        cycles(1);
      flip_seq  = trail_core.next_seq();
      flip_open = trail_core.unanswered_reads();
      trail_core.flip_register_bit(int'(S5), 5);
      wait_rollbacks(1, 20000);
      expect_first_fault(FSRC_LOADADDR);
      expect_that(flip_open >= 2, $sformatf("%0d trailing reads unanswered at the flip", flip_open));
      notes.push_back($sformatf("flip before record %04x with %0d trailing reads unanswered, %0d trailing and %0d lead reads open at the fault",
                                flip_seq, flip_open, model_count(N_RB_TRAIL_READS),
                                model_count(N_RB_LEAD_READS)));
      hlsc_ref_expect_no_faults(1);
    end

    wait_lead_at_idle(200000);
    rready_toggling = 1'b0;
    cycles(100);
    lead_core.knobs.rready_pct  = 100;
    trail_core.knobs.rready_pct = 100;
    drain(latency);
    read_status();
    check_all_verified(latency);
    check_memory();
    expect_that(model_count(N_ROLLBACKS) == (with_fault ? 1 : 0) && !safe_state,
                $sformatf("%0d rollbacks and safe state %0b", model_count(N_ROLLBACKS), safe_state));
    expect_that(lead_core.open_reads_peak() == RUN_LOADS,
                $sformatf("the lead had at most %0d reads open", lead_core.open_reads_peak()));
    expect_that(trail_core.open_reads_peak() >= (latency <= 16 ? 3 : RUN_LOADS),
                $sformatf("the trailing core had at most %0d reads open",
                          trail_core.open_reads_peak()));
    expect_that(trail_waiting_peak >= (latency <= 16 ? 2 : 4),
                $sformatf("at most %0d trailing answers waited behind RREADY low",
                          trail_waiting_peak));
    expect_that(lead_waiting_peak >= 2,
                $sformatf("at most %0d lead reads open behind RREADY low", lead_waiting_peak));
    notes.push_back($sformatf("trailing answers behind RREADY low: at most %0d, %0d cycles with two or more; lead reads open behind it: at most %0d",
                              trail_waiting_peak, trail_waiting_cycles, lead_waiting_peak));
    if (latency > 16)
      notes.push_back($sformatf("%0d trailing holds at the start of a run", trail_holds));
    finish(5 * rounds);
  endtask

  // LEAD READS OPEN AT A ROLLBACK WITH THE BUFFER AT ITS LIMIT
  // Each round stores until the lead fence closes for the buffer's room, then
  // runs a device read and seven RAM reads. Stores are answered slowly and
  // reads take 300 cycles, so the fault finds the lead's reads open. Once the
  // run is out the interconnect answers no write until the rollback, so the
  // buffer stays at the fence's limit. Every read open at the halt must be
  // answered before the cores raise halted, which the core monitors check.
  // The trailing core lags the lead by 120 cycles, so the store before the
  // run is not yet compared when its trailing record is corrupted.
  //
  // The room rule itself is never true with a lead read open. Every older
  // store is written before the read, and no younger store retires before
  // the load, so the free entries can only grow while the read is open.
  function automatic hlsc_tb_asm full_buffer_read_program(int unsigned rounds);
    hlsc_tb_asm image;
    image = new();
    emit_vectors(image);
    emit_init(image, '0, 1'b0);
    foreach (SAVED[i]) if (i < 8) image.li(SAVED[i], 32'h0102_0304 * (i + 1));
    image.li(S3, rounds);
    image.li(S5, RAM_BASE + 32'h6000);
    image.label("round");
    image.li(T0, RAM_BASE + 32'h1000);
    image.li(T1, 24);
    image.label("burst");
    for (int word = 0; word < 8; word++) image.sw(SAVED[word], T0, 4 * word);
    image.addi(T0, T0, 32);
    image.addi(T1, T1, -1);
    image.bnez(T1, "burst");
    image.sw(S3, S5, 4);
    image.label("run");
    image.lw(S6, S1, DEV_FIFO_OFFSET);
    image.lw(S7, S5, 4);
    image.lw(S8, S5, 8);
    image.lw(S9, S5, 12);
    image.lw(S10, S5, 16);
    image.lw(S11, S5, 20);
    image.lw(T2, S5, 24);
    image.lw(T3, S5, 28);
    image.sw(S6, S0, 0);
    image.add(S7, S7, T3);
    image.sw(S7, S0, 4);
    image.addi(S5, S5, 32);
    image.addi(S3, S3, -1);
    image.bnez(S3, "round");
    emit_idle(image);
    return image;
  endfunction

  task automatic test_rollback_reads_full_buffer();
    int unsigned     rounds;
    longint unsigned start_cycle;
    int unsigned     room_short;
    logic [XLEN-1:0] rounds_left;
    rounds = 4;
    load_program(full_buffer_read_program(rounds + 3));
    lead_core.knobs.full_rate();
    trail_core.knobs.full_rate();
    lead_core.knobs.reads_max  = RUN_LOADS;
    trail_core.knobs.reads_max = RUN_LOADS;
    mem.read_latency_min  = 300;
    mem.read_latency_max  = 300;
    mem.write_latency_min = 150;
    mem.write_latency_max = 200;
    start();
    device_region();
    transient_faults();
    resync(256, MODE_ROLLBACK);
    trail_core.pace_behind(lead_core, 120);
    room_short  = 0;
    // The round that runs through the resync is left out
    rounds_left = lead_core.state().x[int'(S3)];
    for (int round = 0; round < rounds; round++) begin
      logic [SEQ_W-1:0] target;
      start_cycle = tb_cycle;
      while (!(lead_core.load_in_flight() && lead_core.state().pc == prog.addr_of("run") &&
               lead_core.state().x[int'(S3)] < rounds_left) && tb_cycle < start_cycle + 40000)
        cycles(1);
      rounds_left = lead_core.state().x[int'(S3)];
      expect_that(lead_core.load_in_flight(), $sformatf("round %0d: the lead read no device", round));
      target = lead_core.next_seq() - 1'b1;
      trail_core.corrupt_record_at(target, FLD_ST_DATA, 32'h0000_0100);
      mem.hold_writes = 1'b1;
      wait_rollbacks(round + 1, 20000);
      mem.hold_writes = 1'b0;
      while (model_count(N_RB_RESUMED) < 0 && tb_cycle < start_cycle + 60000) cycles(1);
      expect_that(model_count(N_LAST_FAULT_SRC) == FSRC_COMPARE,
                  $sformatf("round %0d: fault source %0d", round, model_count(N_LAST_FAULT_SRC)));
      expect_that(model_count(N_RB_LEAD_READS) >= 2,
                  $sformatf("round %0d: %0d lead reads open at the fault", round,
                            model_count(N_RB_LEAD_READS)));
      expect_that(model_count(N_RB_SB_USED) >= SB_DEPTH - 16,
                  $sformatf("round %0d: %0d stores buffered at the fault", round,
                            model_count(N_RB_SB_USED)));
      if (model_count(N_RB_ROOM_SHORT) != 0) room_short++;
      notes.push_back($sformatf("round %0d: %0d lead reads open, %0d stores buffered, room rule %0d at the fault",
                                round, model_count(N_RB_LEAD_READS), model_count(N_RB_SB_USED),
                                model_count(N_RB_ROOM_SHORT)));
    end
    trail_core.pace_behind(lead_core, 0);
    wait_lead_at_idle(200000);
    drain(256);
    read_status();
    check_memory();
    board.check_fifo_once(longint'(mem.fifo_pops));
    expect_that(model_count(N_ROLLBACKS) == rounds && model_count(N_SAFE) == 0,
                $sformatf("%0d rollbacks of %0d, safe state %0d", model_count(N_ROLLBACKS), rounds,
                          model_count(N_SAFE)));
    notes.push_back($sformatf("%0d of %0d faults met the lead fence closed for room", room_short,
                              rounds));
    finish(1000);
  endtask

  // SPLIT MODE INTO THE SAFE STATE WITH FORWARDED READS OPEN AT THE REQUEST
  // The trailing core keeps up to 8 reads open on a slow interconnect and never
  // raises halted. The resync's drain waits until its forwarded reads have
  // completed on the master and their answers have passed back unchanged,
  // which the model checks beat by beat. Only then does the halt start, and it
  // times out into the safe state with no forwarded read open.
  task automatic test_split_safe_state_reads();
    longint unsigned start_cycle;
    longint          reads_open;
    longint          reads_at_request;
    longint unsigned rise_cycle;
    load_program(load_run_program(4000));
    lead_core.knobs.reads_max  = RUN_LOADS;
    trail_core.knobs.reads_max = RUN_LOADS;
    start();
    device_region();
    wait_records(800, 20000);
    resync(64, MODE_SPLIT);
    wait_records(model_count(N_LEAD_RECORDS) + 2000, 40000);
    mem.reads_max = 16;

    // Quick writes. Once a lead run is answered, reads turn slow and the lead
    // holds for 100 cycles, so the trailing core sends its run slowly while
    // the lead has no read open. The resync then drains at once and halts with
    // the trailing run still open.
    mem.write_latency_min = 2;
    mem.write_latency_max = 4;
    start_cycle = tb_cycle;
    while (!(lead_core.open_reads() >= RUN_LOADS - 1) && tb_cycle < start_cycle + 5000) cycles(1);
    while (!(lead_core.open_reads() == 0 && !trail_core.load_in_flight()) &&
           tb_cycle < start_cycle + 5000)
      cycles(1);
    mem.read_latency_min = 600;
    mem.read_latency_max = 650;
    lead_core.delay_retirement(100);
    // Accepted trailing reads can wait for older trailing writes, so the wait is for
    // reads forwarded on the master
    while (model_count(N_SPLIT_READS) - model_count(N_SPLIT_READ_ANSWERS) < 2 &&
           tb_cycle < start_cycle + 5000)
      cycles(1);
    trail_core.knobs.ignore_halt = 1'b1;
    reg_write(REG_CTRL, 32'h10 | MODE_SPLIT);
    reads_at_request = model_count(N_SPLIT_READS) - model_count(N_SPLIT_READ_ANSWERS);
    start_cycle = tb_cycle;
    while (hlsc_tb_top.lead_bus.halt_req !== 1'b1 && tb_cycle < start_cycle + 5000) cycles(1);
    rise_cycle = tb_cycle;
    while (!safe_state && tb_cycle < start_cycle + 5000) cycles(1);
    expect_that(safe_state === 1'b1, "no safe state after the halt timeout");
    cycles(2);
    reads_open = model_count(N_SPLIT_READS) - model_count(N_SPLIT_READ_ANSWERS);
    notes.push_back($sformatf("%0d forwarded trailing reads open at the request, halt %0d cycles after it, %0d open at the safe state, %0d at the core",
                              reads_at_request, rise_cycle - start_cycle, reads_open,
                              trail_core.unanswered_reads()));
    expect_that(reads_at_request >= 2,
                $sformatf("%0d forwarded trailing reads open at the request", reads_at_request));
    expect_that(rise_cycle >= start_cycle + 500,
                $sformatf("the halt started %0d cycles after the request, before the slow reads",
                          rise_cycle - start_cycle));
    expect_that(reads_open == 0, $sformatf("%0d forwarded trailing reads open at the safe state",
                                           reads_open));

    // Every forwarded read completes and reaches the trailing core
    cycles(1500);
    expect_that(model_count(N_SPLIT_READ_ANSWERS) == model_count(N_SPLIT_READS),
                $sformatf("%0d of %0d forwarded trailing reads answered",
                          model_count(N_SPLIT_READ_ANSWERS), model_count(N_SPLIT_READS)));
    expect_that(trail_core.unanswered_reads() == 0,
                $sformatf("%0d trailing reads never answered", trail_core.unanswered_reads()));
    read_status();
    expect_first_fault(FSRC_HALTTO);
    drain(64);
    check_memory();
    finish(500);
  endtask

  // TRAILING FENCE OF A RESYNC IN SPLIT MODE
  // The resync is asked while the lead waits on a run of slow reads. With the
  // CTRL write's access phase in cycle a, s_lead_arready is low from a + 2 and
  // the trailing fence is closed at trail_last from a + 3, both up to the
  // halt. Before a + 3 the fence stays open. The resync must then complete
  // without a fault.
  int unsigned trail_fence_misses;
  int unsigned lead_ready_misses;

  task automatic watch_resync_closing(longint unsigned access);
    forever begin
      @(negedge clk);
      #1;
      if (hlsc_tb_top.lead_bus.halt_req) break;
      if (tb_cycle >= access + 2 && hlsc_tb_top.lead_bus.m_arready) lead_ready_misses++;
      if (tb_cycle < access + 3) begin
        if (hlsc_tb_top.trail_bus.fence_en) trail_fence_misses++;
      end else if (!hlsc_tb_top.trail_bus.fence_en ||
                   hlsc_tb_top.trail_bus.fence_seq != trail_core.last_seq()) begin
        trail_fence_misses++;
      end
    end
  endtask

  task automatic test_split_resync_trail_fence();
    longint unsigned start_cycle;
    longint unsigned access;
    load_program(load_run_program(1500));
    lead_core.knobs.reads_max  = RUN_LOADS;
    trail_core.knobs.reads_max = RUN_LOADS;
    start();
    device_region();
    wait_records(800, 20000);
    resync(64, MODE_SPLIT);
    wait_records(model_count(N_LEAD_RECORDS) + 1000, 40000);
    mem.read_latency_min = 250;
    mem.read_latency_max = 300;
    cycles(400);
    start_cycle = tb_cycle;
    while (lead_core.open_reads() < 2 && tb_cycle < start_cycle + 5000) cycles(1);
    expect_that(!hlsc_tb_top.trail_bus.fence_en, "trailing fence closed in split mode");
    reg_write(REG_CTRL, 32'h10 | MODE_SPLIT);
    access = longint'(model_count(N_LAST_CTRL_AT));
    expect_that(tb_cycle <= access + 2,
                $sformatf("CTRL written in cycle %0d, checks start in %0d", access, tb_cycle));
    trail_fence_misses = 0;
    lead_ready_misses  = 0;
    watch_resync_closing(access);
    expect_that(trail_fence_misses == 0,
                $sformatf("trailing fence not as the resync asks in %0d cycles (CTRL written in %0d)",
                          trail_fence_misses, access));
    expect_that(lead_ready_misses == 0,
                $sformatf("s_lead_arready high in %0d cycles of the drain", lead_ready_misses));
    notes.push_back($sformatf("CTRL written in cycle %0d, halt request in %0d with %0d lead reads open",
                              access, tb_cycle, lead_core.open_reads()));

    mem.read_latency_min = 2;
    mem.read_latency_max = 12;
    start_cycle = tb_cycle;
    while (hlsc_tb_top.trail_bus.halt_req && tb_cycle < start_cycle + 5000) cycles(1);
    expect_that(!hlsc_tb_top.trail_bus.halt_req && !safe_state && model_count(N_FAULTS) == 0,
                "the resync did not complete without a fault");
    wait_lead_at_idle(200000);
    drain(64);
    read_status();
    check_memory();
    finish(500);
  endtask

  // RANDOM PROGRAMS WITH READS AHEAD
  // Random programs with runs of loads, both cores reading ahead, with
  // interrupts in lockstep and with rollbacks. Loads from the error window are
  // left out, because a core must not read ahead past a load that can fault.
  function automatic void load_run_generator(int unsigned length);
    gen = new(seed);
    gen.length   = length;
    gen.mie_mask = 32'h0001_0888;
    gen.weight[GEN_LOAD_RUN] = 6;
    gen.weight[GEN_LOAD_ERR] = 0;
    gen.weight[GEN_LOAD_DEV] = 4;
    gen.random_program();
    lead_core.knobs.reads_max  = RUN_LOADS;
    trail_core.knobs.reads_max = RUN_LOADS;
  endfunction

  task automatic test_random_open_reads_irq();
    load_run_generator(3000);
    irq_run(gen.prog, 64, 1, 0, 1'b0, 3000);
  endtask

  task automatic test_random_open_reads_rollback();
    load_run_generator(3000);
    load_program(gen.prog);
    rollback_run(4, 600, 1'b1, 1500, 1'b1);
  endtask

  // TRAILING READS ONE A CYCLE
  // Trailing AR handshakes and waits, counted at the falling edge. A wait is an error
  // while the trailing core has fewer than 8 reads unanswered and no halt is requested,
  // except in split mode, where two reads may wait for the master behind the port.
  int unsigned trail_ar_fires;
  int unsigned trail_ar_waits;
  int unsigned trail_ar_run;
  int unsigned trail_ar_run_peak;
  int unsigned trail_ar_bad_waits;
  bit          trail_ar_split;

  task automatic watch_trail_ar();
    forever begin
      @(negedge clk);
      #1;
      if (rst_n !== 1'b1) continue;
      if (hlsc_tb_top.trail_bus.m_arvalid && hlsc_tb_top.trail_bus.m_arready) begin
        trail_ar_fires++;
        trail_ar_run++;
        if (trail_ar_run > trail_ar_run_peak) trail_ar_run_peak = trail_ar_run;
      end else begin
        trail_ar_run = 0;
      end
      if (hlsc_tb_top.trail_bus.m_arvalid && !hlsc_tb_top.trail_bus.m_arready) begin
        trail_ar_waits++;
        if (!trail_ar_split && !hlsc_tb_top.trail_bus.halt_req &&
            trail_core.unanswered_reads() < RUN_LOADS) begin
          trail_ar_bad_waits++;
          if (trail_ar_bad_waits <= 4)
            tb_error($sformatf("trailing ARREADY low in cycle %0d with %0d reads unanswered",
                               tb_cycle, trail_core.unanswered_reads()));
        end
      end
    end
  endtask

  function automatic void trail_ar_restart();
    trail_ar_fires     = 0;
    trail_ar_waits     = 0;
    trail_ar_run       = 0;
    trail_ar_run_peak  = 0;
    trail_ar_bad_waits = 0;
  endfunction

  // The trailing core sends each run of eight loads back to back. In lockstep its port
  // must take every read at once, first with RREADY high and then with RREADY low for 60
  // cycles at a time, so that answers wait behind it. In split mode the reads go to the
  // interconnect and may wait there while lead reads take the master. The model checks
  // every answer, in order, against the lead's entry or the interconnect's answer.
  task automatic test_trail_read_stream();
    int unsigned rounds;
    longint      records;
    rounds = 400;
    load_program(load_run_program(rounds));
    hlsc_ref_expect_no_faults(1);
    lead_core.knobs.reads_max  = RUN_LOADS;
    trail_core.knobs.reads_max = RUN_LOADS;
    trail_core.knobs.full_rate();
    start();
    resync(256, MODE_ROLLBACK);
    fork
      watch_trail_ar();
      watch_waiting_answers();
    join_none

    // Lockstep, RREADY high
    trail_ar_restart();
    wait_records(model_count(N_LEAD_RECORDS) + 1500, 100000);
    expect_that(trail_ar_waits == 0, $sformatf("trailing ARREADY low in %0d cycles with RREADY high",
                                               trail_ar_waits));
    expect_that(trail_ar_run_peak >= RUN_LOADS,
                $sformatf("at most %0d trailing reads taken in consecutive cycles",
                          trail_ar_run_peak));
    notes.push_back($sformatf("lockstep, RREADY high: %0d trailing reads, up to %0d in consecutive cycles",
                              trail_ar_fires, trail_ar_run_peak));

    // Lockstep, RREADY low for stretches
    trail_ar_restart();
    fork
      toggle_rready(60, 40, 0, 1'b0);
    join_none
    records = model_count(N_LEAD_RECORDS);
    wait_records(records + 1500, 100000);
    rready_toggling = 1'b0;
    cycles(100);
    lead_core.knobs.rready_pct  = 100;
    trail_core.knobs.rready_pct = 100;
    expect_that(trail_ar_waits == 0, $sformatf("trailing ARREADY low in %0d cycles with RREADY toggling",
                                               trail_ar_waits));
    expect_that(trail_waiting_peak >= 4,
                $sformatf("at most %0d trailing answers waited behind RREADY low",
                          trail_waiting_peak));
    notes.push_back($sformatf("lockstep, RREADY toggling: %0d trailing reads, up to %0d in consecutive cycles, up to %0d answers waiting",
                              trail_ar_fires, trail_ar_run_peak, trail_waiting_peak));

    // Split mode, RREADY high
    resync(64, MODE_SPLIT);
    trail_ar_split = 1'b1;
    trail_ar_restart();
    records = model_count(N_LEAD_RECORDS);
    wait_records(records + 1500, 100000);
    expect_that(model_count(N_SPLIT_READS) >= 100,
                $sformatf("%0d trailing reads forwarded", model_count(N_SPLIT_READS)));
    expect_that(trail_ar_run_peak >= 3,
                $sformatf("at most %0d split-mode trailing reads taken in consecutive cycles",
                          trail_ar_run_peak));
    notes.push_back($sformatf("split mode: %0d trailing reads, up to %0d in consecutive cycles, %0d cycles waiting",
                              trail_ar_fires, trail_ar_run_peak, trail_ar_waits));

    // Back to lockstep for the final checks
    resync(256, MODE_ROLLBACK);
    trail_ar_split = 1'b0;
    wait_lead_at_idle(200000);
    drain(256);
    read_status();
    check_memory();
    expect_that(model_count(N_FAULTS) == 0 && !safe_state,
                $sformatf("%0d faults and safe state %0b", model_count(N_FAULTS), safe_state));
    expect_that(trail_ar_bad_waits == 0,
                $sformatf("%0d trailing ARREADY waits with fewer than 8 reads unanswered",
                          trail_ar_bad_waits));
    finish(2000);
  endtask

  // DISPATCH
  task automatic run_cores_test(string name, output bit known);
    known = 1'b1;
    case (name)
      "test_open_reads_l8":              fork test_open_reads(8, 1'b0); join
      "test_open_reads_l256":            fork test_open_reads(256, 1'b0); join
      "test_open_reads_fault_l8":        fork test_open_reads(8, 1'b1); join
      "test_open_reads_fault_l256":      fork test_open_reads(256, 1'b1); join
      "test_rollback_reads_full_buffer": fork test_rollback_reads_full_buffer(); join
      "test_split_safe_state_reads":     fork test_split_safe_state_reads(); join
      "test_split_resync_trail_fence":   fork test_split_resync_trail_fence(); join
      "test_random_open_reads_irq":      fork test_random_open_reads_irq(); join
      "test_random_open_reads_rollback": fork test_random_open_reads_rollback(); join
      "test_trail_read_stream":          fork test_trail_read_stream(); join
      default:                           known = 1'b0;
    endcase
  endtask
