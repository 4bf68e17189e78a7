  // PACE LIMIT OF THE LEAD FENCE
  // The lead holds a run of loads until its reads are answered and then retires
  // it two records a cycle, while the trailing core is the fastest the ports
  // allow. Loads read a window that nothing stores to.
  localparam logic [31:0] PACE_WINDOW = RAM_BASE + 32'h3000;  // s5
  localparam reg_e PACE_REGS[8] = '{A0, A1, A2, A3, A4, A5, T3, T4};

  function automatic void emit_pace_loads(hlsc_tb_asm image, int unsigned count,
                                          int unsigned first);
    for (int unsigned index = 0; index < count; index++)
      image.lw(PACE_REGS[index % 8], S5, int'(4 * ((first + index) % 48)));
  endfunction

  function automatic void emit_pace_alu(hlsc_tb_asm image, int unsigned count);
    for (int unsigned index = 0; index < count; index++)
      image.addi(PACE_REGS[index % 8], PACE_REGS[(index + 3) % 8], int'(index + 1));
  endfunction

  // The handler starts with a load, steps over a faulting instruction, and
  // returns with the interrupts disabled.
  function automatic void emit_pace_prologue(hlsc_tb_asm image, logic [31:0] mie_mask);
    image.org(IMAGE_BASE);
    image.j("init");
    image.org(TRAP_VECTOR);
    image.label("trap");
    image.lw(A6, S5, 192);
    image.lw(A7, S5, 196);
    image.csrr(T0, CSR_MCAUSE);
    image.blt(T0, ZERO, "trap_return");
    image.csrr(T0, CSR_MEPC);
    image.addi(T0, T0, 4);
    image.csrw(CSR_MEPC, T0);
    image.label("trap_return");
    image.csrc(CSR_MSTATUS, T5);
    image.mret();

    image.label("init");
    image.la(T0, "trap");
    image.csrw(CSR_MTVEC, T0);
    image.li(S0, RAM_WINDOW);
    image.li(S1, DEV_BASE);
    image.li(S5, PACE_WINDOW);
    image.li(T5, 32'd1 << MSTATUS_MPIE_BIT);
    image.li(S6, mie_mask);
    image.csrw(CSR_MIE, S6);
    image.li(T1, 400);
    image.label("settle");
    image.addi(T1, T1, -1);
    image.bnez(T1, "settle");
  endfunction

  function automatic hlsc_tb_asm pace_burst_program(int unsigned rounds, int unsigned loads,
                                                    int unsigned gap);
    hlsc_tb_asm image;
    image = new();
    emit_pace_prologue(image, '0);
    image.li(S3, rounds);
    image.label("round");
    image.label("burst");
    emit_pace_loads(image, loads, 0);
    emit_pace_alu(image, gap);
    image.addi(S3, S3, -1);
    image.bnez(S3, "round");
    emit_idle(image);
    return image;
  endfunction

  // Random bursts of 1 to 8 loads with gaps of other records, repeated
  int unsigned pace_bursts;

  function automatic hlsc_tb_asm pace_random_program(int unsigned blocks, int unsigned rounds);
    hlsc_tb_asm  image;
    hlsc_tb_rng  rng;
    int unsigned weights[];
    rng     = new(seed * 29 + 11);
    weights = '{5, 3, 1, 1, 1};
    pace_bursts = 0;
    image = new();
    emit_pace_prologue(image, '0);
    image.li(S3, rounds);
    image.label("round");
    for (int unsigned block = 0; block < blocks; block++) begin
      case (rng.pick(weights))
        0: begin
          emit_pace_loads(image, rng.range(1, 8), rng.below(48));
          pace_bursts++;
        end
        1: emit_pace_alu(image, rng.range(0, 6));
        2: image.sw(PACE_REGS[rng.below(8)], S0, int'(4 * rng.below(64)));
        3: image.lw(PACE_REGS[rng.below(8)], S0, int'(4 * rng.below(64)));
        default: image.csrr(PACE_REGS[rng.below(8)], CSR_MSCRATCH);
      endcase
    end
    image.addi(S3, S3, -1);
    image.bnez(S3, "round");
    emit_idle(image);
    return image;
  endfunction

  // Each turn enables the interrupts and runs a burst, during which the
  // testbench raises the line or the NMI. The trap follows the burst's last
  // load in its cycle or the next, and the handler starts with a load.
  function automatic hlsc_tb_asm pace_irq_program(int unsigned turns);
    hlsc_tb_asm image;
    image = new();
    emit_pace_prologue(image, 32'd1 << IRQ_CAUSE[0]);
    for (int unsigned turn = 0; turn < turns; turn++) begin
      image.csrrsi(ZERO, CSR_MSTATUS, 5'(1 << MSTATUS_MIE_BIT));
      emit_pace_loads(image, 5 + turn % 4, turn);
      emit_pace_alu(image, 48);
    end
    emit_idle(image);
    return image;
  endfunction

  // Line 0 stays high with mstatus.MIE clear, so every WFI wakes at once. The
  // record after it is a misaligned load, answered SLVERR by the subsystem,
  // which makes it a load access fault.
  function automatic hlsc_tb_asm pace_wake_program(int unsigned turns);
    hlsc_tb_asm image;
    image = new();
    emit_pace_prologue(image, 32'd1 << IRQ_CAUSE[0]);
    for (int unsigned turn = 0; turn < turns; turn++) begin
      emit_pace_loads(image, 1 + turn % 8, turn);
      image.wfi();
      image.lw(A6, S5, int'(4 * (turn % 16) + 2));
      emit_pace_alu(image, 8);
    end
    emit_idle(image);
    return image;
  endfunction

  // Bursts of side-effecting device reads, so that a replay answers them from
  // their retained entries
  function automatic hlsc_tb_asm pace_device_program(int unsigned rounds);
    hlsc_tb_asm image;
    image = new();
    emit_pace_prologue(image, '0);
    image.li(S3, rounds);
    image.label("round");
    image.label("burst");
    for (int index = 0; index < 8; index++)
      image.lw(PACE_REGS[index], S1, int'(DEV_STATUS - DEV_BASE));
    emit_pace_loads(image, 8, 0);
    emit_pace_alu(image, 6);
    image.addi(S3, S3, -1);
    image.bnez(S3, "round");
    emit_idle(image);
    return image;
  endfunction

  // CORES
  function automatic void pace_cores();
    lead_core.knobs.full_rate();
    lead_core.knobs.reads_max   = 8;
    lead_core.knobs.hold_reads  = 8;
    lead_core.knobs.rready_pct  = 100;
    trail_core.knobs.full_rate();
    trail_core.knobs.reads_max  = 8;
    trail_core.knobs.rready_pct = 100;
    mem.ar_ready_pct     = 100;
    mem.aw_ready_pct     = 100;
    mem.w_ready_pct      = 100;
    mem.read_latency_min = 2;
    mem.read_latency_max = 2;
  endfunction

  // SCHEDULE OF THE FASTEST TRAILING CORE
  // Kept from the lead port as the pace limit defines it, with b = 1 and g = 2.
  // A replaying lead has larger values and events that the port does not show,
  // so there the check is weaker but never wrong.
  localparam longint PACE_NONE = -(64'sd1 << 40);

  longint           pace_t_last;
  int unsigned      pace_t_count;
  longint           pace_r_last;
  longint           pace_w_last;
  longint           pace_floor;
  bit               pace_after_wfi;
  longint           pace_due[int unsigned];    // schedule cycle by record number
  longint           pace_lead_at[int unsigned];
  longint           pace_trail_at[int unsigned];
  int unsigned      pace_misses;
  int unsigned      pace_one_more;             // cycles with the fence at lead_last + 1
  int unsigned      pace_fence_odd;
  int unsigned      pace_trail_late;
  int unsigned      pace_double_loads;         // lead cycles with two load-class records
  int unsigned      pace_access_faults;        // lead load access fault records
  string            pace_first_late;
  bit               pace_fault_noted;
  string            pace_fault_text;

  function automatic void pace_restart();
    pace_t_last    = PACE_NONE;
    pace_t_count   = 0;
    pace_r_last    = PACE_NONE;
    pace_w_last    = PACE_NONE;
    pace_floor     = PACE_NONE;
    pace_after_wfi = 1'b0;
  endfunction

  function automatic longint later(longint a, longint b);
    return a > b ? a : b;
  endfunction

  function automatic void pace_take(longint cycle, logic [SEQ_W-1:0] seq, bit trap,
                                    logic [31:0] cause, logic [31:0] insn, bit store,
                                    int unsigned latency);
    bit     event_record;
    bit     load;
    longint admit;
    longint read;
    longint due;
    longint floor_next;
    event_record = (trap && cause[31]) || pace_after_wfi;
    load         = trap ? cause == CAUSE_LAF : insn[6:0] == OPC_LOAD;
    floor_next   = pace_t_count >= 2 ? pace_t_last + 1 : pace_t_last;
    if (event_record) admit = later(later(pace_t_last + 1, cycle + 2), pace_floor);
    else admit = later(cycle + 1, pace_floor);
    if (load) begin
      read        = later(later(admit, pace_r_last + 1), pace_w_last + 1);
      due         = later(read + 4, floor_next);
      pace_r_last = read;
    end else begin
      due = later(admit, floor_next);
    end
    if (event_record) pace_floor = load ? read + 1 : due + 1;
    if (store) pace_w_last = later(due + 1, pace_w_last + 1);
    if (due == pace_t_last) pace_t_count++;
    else begin
      pace_t_last  = due;
      pace_t_count = 1;
    end
    pace_after_wfi = !trap && insn == INSN_WFI;
    pace_due[int'(seq)]     = due;
    pace_lead_at[int'(seq)] = cycle;
    if (due > cycle + longint'(latency) - 1) begin
      if (pace_misses < 4)
        tb_error($sformatf("%s: lead record %04x retired in cycle %0d, the fastest trailing core retires it in %0d, after its cut-off %0d",
                           test_name, seq, cycle, due, cycle + longint'(latency) - 1));
      pace_misses++;
    end
  endfunction

  // Sampled at the rising edge, with the cycle numbered as tb_cycle reads
  // during it
  task automatic watch_pace(int unsigned latency);
    pace_restart();
    forever begin
      longint           cycle;
      int unsigned      records;
      int unsigned      loads;
      logic [SEQ_W-1:0] prior;
      @(negedge clk);
      cycle = longint'(tb_cycle);
      @(posedge clk);
      if (rst_n !== 1'b1 || hlsc_tb_top.lead_bus.halt_req) begin
        pace_restart();
        continue;
      end

      records = 0;
      loads   = 0;
      for (int slot = 0; slot < 2; slot++) records += hlsc_tb_top.lead_bus.cmt_valid[slot];
      prior = lead_core.last_seq() - SEQ_W'(records);
      if (hlsc_tb_top.lead_bus.fence_en && hlsc_tb_top.lead_bus.fence_seq == prior + 1'b1)
        pace_one_more++;
      else if (hlsc_tb_top.lead_bus.fence_en && hlsc_tb_top.lead_bus.fence_seq != prior)
        pace_fence_odd++;
      for (int slot = 0; slot < 2; slot++) begin
        logic [31:0] cause;
        bit          trap;
        if (!hlsc_tb_top.lead_bus.cmt_valid[slot]) continue;
        trap  = hlsc_tb_top.lead_bus.cmt_trap[slot];
        cause = hlsc_tb_top.lead_bus.cmt_cause[slot];
        if (trap ? cause == CAUSE_LAF : hlsc_tb_top.lead_bus.cmt_insn[slot][6:0] == OPC_LOAD)
          loads++;
        if (trap && cause == CAUSE_LAF) pace_access_faults++;
        pace_take(cycle, prior + SEQ_W'(slot + 1), trap, cause,
                  hlsc_tb_top.lead_bus.cmt_insn[slot],
                  !trap && hlsc_tb_top.lead_bus.cmt_st_we[slot], latency);
      end
      if (loads == 2) pace_double_loads++;

      // The trailing core keeps the schedule or runs ahead of it
      records = 0;
      for (int slot = 0; slot < 2; slot++) records += hlsc_tb_top.trail_bus.cmt_valid[slot];
      prior = trail_core.last_seq() - SEQ_W'(records);
      for (int slot = 0; slot < 2; slot++) begin
        int unsigned seq;
        if (!hlsc_tb_top.trail_bus.cmt_valid[slot]) continue;
        seq = int'(prior + SEQ_W'(slot + 1));
        pace_trail_at[seq] = cycle;
        if (pace_due.exists(seq) && cycle > pace_due[seq]) begin
          if (pace_trail_late == 0)
            pace_first_late = $sformatf("record %04x retired by the trailing core in %0d, scheduled for %0d",
                                        seq, cycle, pace_due[seq]);
          pace_trail_late++;
        end
      end

      if (!pace_fault_noted && model_count(N_FAULTS) != 0) begin
        int unsigned seq;
        pace_fault_noted = 1'b1;
        seq = int'(model_count(N_FIRST_FAULT_SEQ));
        pace_fault_text = $sformatf("first fault (source %0d) at record %04x seen in cycle %0d: lead retired it in %0d (cut-off %0d), trailing core in %s",
                                    model_count(N_FIRST_FAULT_SRC), seq, cycle,
                                    pace_lead_at.exists(seq) ? pace_lead_at[seq] : -1,
                                    pace_lead_at.exists(seq) ? pace_lead_at[seq] + longint'(latency) - 1 : -1,
                                    pace_trail_at.exists(seq) ? $sformatf("%0d", pace_trail_at[seq]) :
                                                                "none yet");
        notes.push_back(pace_fault_text);
      end
    end
  endtask

  // Both cores at the idle loop, the safe state, or the cycle budget spent
  task automatic pace_wait_idle(longint unsigned limit);
    longint unsigned start_cycle;
    start_cycle = tb_cycle;
    while ((lead_core.state().pc != idle_pc || trail_core.state().pc != idle_pc) &&
           !safe_state && tb_cycle < start_cycle + limit)
      cycles(8);
  endtask

  function automatic void pace_expect_clean(int unsigned latency);
    expect_that(model_count(N_FAULTS) == 0 && model_count(N_ROLLBACKS) == 0 && !safe_state,
                $sformatf("%0d faults, %0d rollbacks, safe state %0b at L = %0d on correct firmware",
                          model_count(N_FAULTS), model_count(N_ROLLBACKS), safe_state, latency));
  endfunction

  function automatic void pace_checks(int unsigned latency);
    expect_that(pace_misses == 0,
                $sformatf("%0d lead records retired beyond the schedule of the fastest trailing core",
                          pace_misses));
    expect_that(pace_fence_odd == 0,
                $sformatf("lead fence closed at neither lead_last nor lead_last + 1 in %0d cycles",
                          pace_fence_odd));
    notes.push_back($sformatf("L = %0d: %0d lead cycles with two load-class records, fence at lead_last + 1 in %0d cycles",
                              latency, pace_double_loads, pace_one_more));
    notes.push_back(pace_trail_late == 0 ? "the trailing core kept the schedule" :
                    $sformatf("the trailing core was behind the schedule at %0d records, first %s",
                              pace_trail_late, pace_first_late));
  endfunction

  task automatic pace_finish(int unsigned latency, longint unsigned min_verified);
    if (!safe_state) begin
      drain(latency);
      read_status();
      check_all_verified(latency);
      check_memory();
    end
    pace_checks(latency);
    finish(min_verified);
  endtask

  // BURST OF EIGHT LOADS
  task automatic test_pace_burst(int unsigned latency, mode_e mode);
    int unsigned rounds;
    rounds = 40;
    load_program(pace_burst_program(rounds, 8, 14));
    hlsc_ref_expect_no_faults(1);
    pace_cores();
    start();
    if (mode == MODE_ROLLBACK) transient_faults();
    resync(latency, mode);
    fork
      watch_pace(latency);
    join_none
    pace_wait_idle(40000);
    pace_expect_clean(latency);
    // Each burst either retires its loads two a cycle or runs into the pace limit
    expect_that(pace_double_loads + pace_one_more >= 3 * rounds,
                $sformatf("%0d lead cycles with two loads and %0d with the fence at lead_last + 1, the bursts need %0d",
                          pace_double_loads, pace_one_more, 3 * rounds));
    pace_finish(latency, 20 * rounds);
  endtask

  // RANDOM BURSTS
  task automatic test_pace_random(int unsigned latency);
    hlsc_tb_rng rng;
    rng = new(seed * 5 + 1);
    load_program(pace_random_program(160, 8));
    hlsc_ref_expect_no_faults(1);
    pace_cores();
    lead_core.knobs.hold_reads = rng.range(4, 8);
    mem.read_latency_max       = rng.range(2, 5);
    start();
    transient_faults();
    resync(latency, MODE_ROLLBACK);
    fork
      watch_pace(latency);
    join_none
    pace_wait_idle(60000);
    pace_expect_clean(latency);
    notes.push_back($sformatf("%0d bursts in the loop body, run 8 times, lead holds for %0d reads, read latency up to %0d",
                              pace_bursts, lead_core.knobs.hold_reads, mem.read_latency_max));
    pace_finish(latency, 2000);
  endtask

  // LOADS BEFORE AN INTERRUPT
  // Each burst raises line 0, or the NMI, for 24 cycles once the lead has three
  // reads out, so that the lead takes it at the end of the burst.
  task automatic pace_raise_per_burst(int unsigned turns, bit nmi);
    hlsc_tb_irq_knobs irq;
    longint unsigned  limit;
    longint           events;
    irq    = get_irq_knobs();
    events = model_count(N_EVENTS);
    for (int unsigned turn = 0; turn < turns; turn++) begin
      limit = tb_cycle + 4000;
      while (lead_core.unanswered_reads() < 3 && tb_cycle < limit) cycles(1);
      irq.pulse_lines  = nmi ? 4'b0000 : 4'b0001;
      irq.pulse_nmi    = nmi;
      irq.pulse_cycles = 24;
      irq.pulse_at     = tb_cycle + 1;
      while (model_count(N_EVENTS) <= events && tb_cycle < limit) cycles(1);
      events = model_count(N_EVENTS);
      while (lead_core.open_reads() != 0 && tb_cycle < limit) cycles(1);
    end
  endtask

  task automatic test_pace_irq(int unsigned latency, bit nmi);
    int unsigned turns;
    turns = 24;
    load_program(pace_irq_program(turns));
    hlsc_ref_expect_no_faults(1);
    quiet_irq_lines();
    pace_cores();
    start();
    transient_faults();
    resync(latency, MODE_ROLLBACK);
    fork
      watch_pace(latency);
      pace_raise_per_burst(turns, nmi);
    join_none
    pace_wait_idle(40000);
    pace_expect_clean(latency);
    expect_that(model_count(N_EVENTS) == turns,
                $sformatf("%0d events logged for %0d bursts", model_count(N_EVENTS), turns));
    if (nmi) check_nmi_pairs(turns);
    pace_finish(latency, 500);
  endtask

  // WAKE WHOSE NEXT RECORD IS AN EARLY ANSWERED LOAD ACCESS FAULT
  task automatic test_pace_wake_fault(int unsigned latency);
    hlsc_tb_irq_knobs irq;
    int unsigned      turns;
    turns = 32;
    load_program(pace_wake_program(turns));
    hlsc_ref_expect_no_faults(1);
    quiet_irq_lines();
    irq = get_irq_knobs();
    pace_cores();
    lead_core.knobs.misaligned_reads  = 1'b1;
    trail_core.knobs.misaligned_reads = 1'b1;
    start();
    transient_faults();
    resync(latency, MODE_ROLLBACK);
    fork
      watch_pace(latency);
    join_none
    irq.lines           = 4'b0001;
    irq.raise_per_mille = 1000;
    pace_wait_idle(40000);
    pace_expect_clean(latency);
    expect_that(model_count(N_EVENTS) == turns,
                $sformatf("%0d events logged for %0d wakes", model_count(N_EVENTS), turns));
    expect_that(pace_access_faults >= turns,
                $sformatf("%0d load access faults for %0d wakes", pace_access_faults, turns));
    pace_finish(latency, 500);
  endtask

  // REPLAY WITH RETAINED READS
  // A compare fault at the first read of a device burst rolls back with the
  // burst's reads retained. The replaying lead gets them in the second cycle
  // and retires the burst two a cycle.
  task automatic test_pace_replay(int unsigned latency);
    int unsigned      rounds;
    logic [SEQ_W-1:0] target;
    longint unsigned  limit;
    logic [31:0]      bucket;
    rounds = 30;
    load_program(pace_device_program(rounds));
    hlsc_ref_expect_no_faults(1);
    pace_cores();
    start();
    device_region();
    transient_faults();
    resync(latency, MODE_ROLLBACK);
    fork
      watch_pace(latency);
    join_none

    limit = tb_cycle + 20000;
    while (!(lead_core.state().pc == prog.addr_of("burst") && lead_core.unanswered_reads() >= 4 &&
             lead_core.state().x[int'(S3)] <= rounds / 2) && tb_cycle < limit)
      cycles(1);
    hlsc_ref_expect_no_faults(0);
    target = lead_core.next_seq();
    trail_core.corrupt_record_at(target, FLD_RD_VAL, 32'h0000_0001);
    wait_rollbacks(1, 20000);
    hlsc_ref_expect_no_faults(1);

    pace_wait_idle(40000);
    expect_first_fault(FSRC_COMPARE);
    expect_that(model_count(N_FAULTS) == 1 && model_count(N_ROLLBACKS) == 1 && !safe_state,
                $sformatf("%0d faults, %0d rollbacks, safe state %0b after one injected fault",
                          model_count(N_FAULTS), model_count(N_ROLLBACKS), safe_state));
    expect_that(model_count(N_REPLAY_FAULTS) == 0,
                $sformatf("%0d replay faults", model_count(N_REPLAY_FAULTS)));
    expect_that(model_count(N_REPLAYED_READS) >= 8,
                $sformatf("%0d reads answered from retained entries, the burst has 8",
                          model_count(N_REPLAYED_READS)));
    reg_read(REG_BUCKET_BASE + 12'(4 * FSRC_TIMING), bucket);
    expect_that(bucket == 0, $sformatf("timing fault counter holds %0d", bucket));
    notes.push_back($sformatf("fault at %04x, %0d reads answered from retained entries", target,
                              model_count(N_REPLAYED_READS)));
    pace_finish(latency, 20 * rounds);
  endtask

  // COST OF THE LIMIT
  // Stall of the lead on a program that is two thirds loads
  task automatic test_pace_cost(int unsigned latency);
    int unsigned     rounds;
    longint unsigned stall_start;
    longint unsigned first_cycle;
    longint unsigned last_cycle;
    longint unsigned stalls;
    logic [31:0]     stat_start;
    logic [31:0]     stat_stall;
    real             percent;
    rounds = 120;
    load_program(pace_burst_program(rounds, 8, 4));
    hlsc_ref_expect_no_faults(1);
    pace_cores();
    start();
    transient_faults();
    resync(latency, MODE_ROLLBACK);
    fork
      watch_pace(latency);
    join_none
    while (lead_core.state().pc != prog.addr_of("round") && tb_cycle < 20000) cycles(1);
    reg_read(REG_STAT_STALL, stat_start);
    stall_start = lead_core.stalled_cycles();
    first_cycle = tb_cycle;
    pace_wait_idle(60000);
    last_cycle = tb_cycle;
    stalls     = lead_core.stalled_cycles() - stall_start;
    reg_read(REG_STAT_STALL, stat_stall);
    percent = 100.0 * real'(stalls) / real'(last_cycle - first_cycle);
    $display("MEASURE lead_stall_pct_pace_l%0d %0.3f", latency, percent);
    notes.push_back($sformatf("L = %0d: lead stalled %0d of %0d cycles (%0.3f%%), STAT_STALL rose by %0d",
                              latency, stalls, last_cycle - first_cycle, percent,
                              stat_stall - stat_start));
    expect_that(longint'(stat_stall - stat_start) >= longint'(stalls),
                $sformatf("STAT_STALL rose by %0d, below the %0d stall cycles of the core model",
                          stat_stall - stat_start, stalls));
    pace_expect_clean(latency);
    pace_finish(latency, 12 * rounds);
  endtask

  // DISPATCH
  task automatic run_pace_test(string name, output bit found);
    int unsigned latency;
    if (!$value$plusargs("LAT=%d", latency)) latency = 8;
    found = 1'b1;
    case (name)
      "test_pace_burst":        fork test_pace_burst(latency, MODE_ROLLBACK); join
      "test_pace_burst_detect": fork test_pace_burst(latency, MODE_DETECT); join
      "test_pace_random":       fork test_pace_random(latency); join
      "test_pace_irq":          fork test_pace_irq(latency, 1'b0); join
      "test_pace_nmi":          fork test_pace_irq(latency, 1'b1); join
      "test_pace_wake_fault":   fork test_pace_wake_fault(latency); join
      "test_pace_replay":       fork test_pace_replay(latency); join
      "test_pace_cost":         fork test_pace_cost(latency); join
      default:                  found = 1'b0;
    endcase
  endtask
