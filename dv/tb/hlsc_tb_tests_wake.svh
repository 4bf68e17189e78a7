  // WAKE EVENTS FOLLOWED BY LOADS
  // Line 0 is enabled in mie and held high with mstatus.MIE clear, so every
  // WFI wakes at once and logs a wake event whose next record is a load.
  localparam logic [31:0] LOAD_WINDOW = RAM_WINDOW + 32'h100;  // s5, read by loads only

  function automatic void emit_loads(hlsc_tb_asm image, int unsigned count, int unsigned first);
    localparam reg_e LOAD_REGS[4] = '{A1, A2, A3, A4};
    for (int unsigned index = 0; index < count; index++)
      image.lw(LOAD_REGS[index % 4], S5, int'(4 * ((first + index) % 32)));
  endfunction

  // The handler starts with loads and clears mstatus.MPIE, so that every trap
  // returns with the interrupts disabled again.
  function automatic void emit_wake_prologue(hlsc_tb_asm image, logic [31:0] mie_mask);
    image.org(IMAGE_BASE);
    image.j("init");
    image.org(TRAP_VECTOR);
    image.label("trap");
    emit_loads(image, 3, 16);
    image.csrc(CSR_MSTATUS, T5);
    image.mret();

    image.label("init");
    image.la(T0, "trap");
    image.csrw(CSR_MTVEC, T0);
    image.li(S0, RAM_WINDOW);
    image.li(S5, LOAD_WINDOW);
    image.li(T5, 32'd1 << MSTATUS_MPIE_BIT);
    image.li(S6, mie_mask);
    image.csrw(CSR_MIE, S6);
    image.li(T1, 400);
    image.label("settle");
    image.addi(T1, T1, -1);
    image.bnez(T1, "settle");
  endfunction

  function automatic void emit_wake_epilogue(hlsc_tb_asm image);
    image.li(S3, 100);
    image.label("count");
    image.addi(A0, A0, 1);
    image.sw(A0, S0, 0);
    image.addi(S3, S3, -1);
    image.bnez(S3, "count");
    emit_idle(image);
  endfunction

  function automatic hlsc_tb_asm wake_load_program(int unsigned turns, int unsigned loads);
    hlsc_tb_asm image;
    image = new();
    emit_wake_prologue(image, 32'd1 << IRQ_CAUSE[0]);
    for (int unsigned turn = 0; turn < turns; turn++) begin
      image.wfi();
      emit_loads(image, loads, turn);
      repeat (6) image.nop();
    end
    emit_wake_epilogue(image);
    return image;
  endfunction

  // Random blocks. An NMI block sleeps with mie clear, and the testbench
  // wakes it with an NMI pulse, so that no NMI is ever taken inside the
  // handler of an IRQ.
  typedef enum int unsigned {
    BLOCK_WAKE_LOADS,
    BLOCK_WAKE_TRAP,
    BLOCK_IRQ,
    BLOCK_NMI,
    BLOCK_ALU,
    BLOCK_STORE,
    BLOCK_LOADS,
    BLOCK_KINDS
  } wake_block_e;

  int unsigned wake_blocks_made[BLOCK_KINDS];

  function automatic hlsc_tb_asm wake_mix_program(int unsigned blocks);
    hlsc_tb_asm  image;
    hlsc_tb_rng  rng;
    int unsigned weights[];
    rng = new(seed * 31 + 7);
    weights = '{6, 2, 2, 1, 3, 1, 2};
    foreach (wake_blocks_made[i]) wake_blocks_made[i] = 0;
    image = new();
    emit_wake_prologue(image, 32'd1 << IRQ_CAUSE[0]);
    for (int unsigned block = 0; block < blocks; block++) begin
      wake_block_e kind;
      kind = wake_block_e'(rng.pick(weights));
      wake_blocks_made[kind]++;
      case (kind)
        BLOCK_WAKE_LOADS: begin
          image.wfi();
          emit_loads(image, rng.range(1, 4), rng.below(32));
        end
        BLOCK_WAKE_TRAP: begin
          image.wfi();
          image.csrrsi(ZERO, CSR_MSTATUS, 5'(1 << MSTATUS_MIE_BIT));
        end
        BLOCK_IRQ: image.csrrsi(ZERO, CSR_MSTATUS, 5'(1 << MSTATUS_MIE_BIT));
        BLOCK_NMI: begin
          image.csrw(CSR_MIE, ZERO);
          image.wfi();
          image.csrw(CSR_MIE, S6);
        end
        BLOCK_ALU: begin
          repeat (rng.range(1, 6)) image.addi(A0, A0, int'(rng.below(100)));
        end
        BLOCK_STORE: image.sw(A0, S0, int'(4 * rng.below(32)));
        default: emit_loads(image, rng.range(1, 3), rng.below(32));
      endcase
    end
    emit_wake_epilogue(image);
    return image;
  endfunction

  // Wakes a lead that sleeps with no line enabled with an NMI pulse of two cycles
  task automatic nmi_at_sleep();
    hlsc_tb_irq_knobs irq;
    int unsigned      asleep;
    irq    = get_irq_knobs();
    asleep = 0;
    forever begin
      cycles(1);
      asleep = lead_core.is_sleeping() ? asleep + 1 : 0;
      if (asleep >= 4 && tb_cycle > irq.pulse_at + irq.pulse_cycles + 4) begin
        irq.pulse_nmi    = 1'b1;
        irq.pulse_lines  = '0;
        irq.pulse_cycles = 2;
        irq.pulse_at     = tb_cycle + 1;
        asleep           = 0;
        while (lead_core.is_sleeping()) cycles(1);
      end
    end
  endtask

  // Faults counted nowhere, read at the ports
  task automatic expect_clean_status();
    logic [31:0] value;
    reg_read(REG_STATUS, value);
    expect_that(value[3:2] == 2'b00, $sformatf("STATUS %08x shows the safe state or a rollback",
                                               value));
    reg_read(REG_IRQ_STATUS, value);
    expect_that(value[1:0] == 2'b00 && value[3] == 1'b0,
                $sformatf("IRQ_STATUS %08x shows a fault, the safe state or a rollback", value));
    for (int source = 0; source < NUM_FSRC; source++) begin
      reg_read(REG_BUCKET_BASE + 12'(4 * source), value);
      expect_that(value == 0, $sformatf("fault counter %0d holds %0d", source, value));
    end
    expect_that(safe_state === 1'b0, "safe state entered");
  endtask

  // STIMULUS AND ANSWER TIMING
  // The lead must not retire more than m + L - 6 load-class records in any m
  // consecutive cycles, a pattern that no trailing core can follow at short
  // latencies. Each trailing read must be answered exactly three cycles after
  // its handshake while RREADY stays high. Both are sampled at the rising edge,
  // as the monitor does.
  int unsigned lead_loads_per_cycle[$];
  int unsigned trail_answer_late;
  int unsigned trail_answers;

  task automatic watch_load_timing();
    longint unsigned accepted[$];
    longint unsigned cycle;
    cycle = 0;
    forever begin
      int unsigned loads;
      @(posedge clk);
      cycle++;
      loads = 0;
      for (int slot = 0; slot < 2; slot++)
        if (hlsc_tb_top.lead_bus.cmt_valid[slot] &&
            (hlsc_tb_top.lead_bus.cmt_trap[slot] ? hlsc_tb_top.lead_bus.cmt_cause[slot] == CAUSE_LAF :
                                                   hlsc_tb_top.lead_bus.cmt_insn[slot][6:0] == OPC_LOAD))
          loads++;
      lead_loads_per_cycle.push_back(loads);
      if (hlsc_tb_top.trail_bus.m_rvalid && hlsc_tb_top.trail_bus.m_rready && accepted.size() != 0) begin
        longint unsigned at;
        at = accepted.pop_front();
        trail_answers++;
        if (cycle != at + 3) begin
          if (trail_answer_late < 4)
            tb_error($sformatf("trailing read answered %0d cycles after its handshake, expected 3",
                               cycle - at));
          trail_answer_late++;
        end
      end
      if (hlsc_tb_top.trail_bus.m_arvalid && hlsc_tb_top.trail_bus.m_arready)
        accepted.push_back(cycle);
    end
  endtask

  function automatic void check_load_timing(int unsigned latency);
    int most;
    int window;
    most = 0;
    for (int length = 1; length <= 32; length++) begin
      int sum;
      sum = 0;
      foreach (lead_loads_per_cycle[i]) begin
        sum += lead_loads_per_cycle[i];
        if (i >= length) sum -= lead_loads_per_cycle[i - length];
        if (i + 1 >= length && sum - length > most) begin
          most   = sum - length;
          window = length;
        end
      end
    end
    expect_that(most <= int'(latency) - 6,
                $sformatf("the lead retired %0d load-class records in %0d cycles, beyond m + L - 6",
                          most + window, window));
    expect_that(trail_answer_late == 0 && trail_answers != 0,
                $sformatf("%0d of %0d trailing reads not answered in the third cycle",
                          trail_answer_late, trail_answers));
  endfunction

  // The fastest trailing core the ports allow: two records a cycle, every read
  // presented as soon as the fence admits its record, RREADY always high.
  function automatic void fastest_trailing_core();
    trail_core.knobs.full_rate();
    trail_core.knobs.reads_max  = 8;
    trail_core.knobs.rready_pct = 100;
  endfunction

  // CUT-OFFS AFTER A WAKE WHOSE NEXT RECORD IS A LOAD
  task automatic test_wake_load_cutoff();
    hlsc_tb_irq_knobs irq;
    int unsigned      latency;
    int unsigned      turns;
    latency = 8;
    turns   = 1;
    load_program(wake_load_program(turns, 3));
    hlsc_ref_expect_no_faults(1);
    quiet_irq_lines();
    irq = get_irq_knobs();
    lead_core.knobs.full_rate();
    lead_core.knobs.reads_max = 4;
    fastest_trailing_core();
    mem.ar_ready_pct     = 100;
    mem.read_latency_min = 2;
    mem.read_latency_max = 2;
    start();
    resync(latency, MODE_ROLLBACK);
    fork
      watch_load_timing();
    join_none
    irq.lines           = 4'b0001;
    irq.raise_per_mille = 1000;
    wait_lead_at_idle(20000);
    drain(latency);
    read_status();
    check_all_verified(latency);
    check_memory();
    check_load_timing(latency);
    expect_that(model_count(N_EVENTS) == turns,
                $sformatf("%0d events logged, expected %0d wakes", model_count(N_EVENTS), turns));
    expect_clean_status();
    expect_no_fault();
    notes.push_back($sformatf("largest lag %0d cycles", model_count(N_MAX_LAG)));
    finish(300);
  endtask

  // With paced set, the trailing core retires no record earlier than L - 6
  // cycles after the lead, the largest lag at S that Cut-off allows before a
  // wake whose next record is a load.
  task automatic test_wake_cutoff_random(int unsigned latency, mode_e mode, bit paced);
    hlsc_tb_irq_knobs irq;
    hlsc_tb_rng       rng;
    rng = new(seed * 17 + 3);
    load_program(wake_mix_program(320));
    hlsc_ref_expect_no_faults(1);
    quiet_irq_lines();
    irq = get_irq_knobs();
    lead_core.knobs.full_rate();
    lead_core.knobs.set_widths(0, 1, 4);
    lead_core.knobs.reads_max = 2;
    fastest_trailing_core();
    if (paced) trail_core.pace_behind(lead_core, latency - 6);
    mem.ar_ready_pct     = 100;
    mem.read_latency_min = 2;
    mem.read_latency_max = rng.range(2, 8);
    start();
    resync(latency, mode);
    irq.lines           = 4'b0001;
    irq.raise_per_mille = 1000;
    fork
      nmi_at_sleep();
      watch_load_timing();
    join_none
    wait_lead_at_idle(40000);
    drain(latency);
    read_status();
    check_all_verified(latency);
    check_memory();
    check_load_timing(latency);
    check_nmi_pairs(wake_blocks_made[BLOCK_NMI]);
    expect_that(model_count(N_EVENTS) >= wake_blocks_made[BLOCK_WAKE_LOADS] +
                                         2 * wake_blocks_made[BLOCK_WAKE_TRAP] +
                                         wake_blocks_made[BLOCK_IRQ] +
                                         wake_blocks_made[BLOCK_NMI],
                $sformatf("%0d events logged, the program has %0d wakes, %0d wake-trap pairs, %0d IRQs and %0d NMIs",
                          model_count(N_EVENTS), wake_blocks_made[BLOCK_WAKE_LOADS],
                          wake_blocks_made[BLOCK_WAKE_TRAP], wake_blocks_made[BLOCK_IRQ],
                          wake_blocks_made[BLOCK_NMI]));
    expect_clean_status();
    expect_no_fault();
    notes.push_back($sformatf("%0d wakes before loads, %0d wake-trap pairs, %0d IRQs, %0d NMIs, largest lag %0d",
                              wake_blocks_made[BLOCK_WAKE_LOADS],
                              wake_blocks_made[BLOCK_WAKE_TRAP], wake_blocks_made[BLOCK_IRQ],
                              wake_blocks_made[BLOCK_NMI], model_count(N_MAX_LAG)));
    finish(1000);
  endtask

  // REVIEW CASES OF THE CUT-OFF AT L = 8
  // R1: a wake whose next record is not load-class, loads after it, and IRQ
  // traps whose handlers start with loads. R2: two wakes in a row, the second
  // followed by a load. R3: a run of five loads after a wake, read ahead by the
  // lead. R4: wakes followed by side-effecting loads, replayed after a rollback.
  typedef enum int unsigned {
    REVIEW_R1,
    REVIEW_R2,
    REVIEW_R3,
    REVIEW_R4
  } review_case_e;

  function automatic hlsc_tb_asm review_program(review_case_e kind, int unsigned turns);
    hlsc_tb_asm image;
    image = new();
    emit_wake_prologue(image, 32'd1 << IRQ_CAUSE[0]);
    image.li(S1, DEV_BASE);
    for (int unsigned turn = 0; turn < turns; turn++) begin
      case (kind)
        REVIEW_R1: begin
          image.wfi();
          image.addi(A0, A0, 1);
          emit_loads(image, 2, turn);
          if (turn % 2 == 1) image.csrrsi(ZERO, CSR_MSTATUS, 5'(1 << MSTATUS_MIE_BIT));
        end
        REVIEW_R2: begin
          image.wfi();
          image.addi(A0, A0, 1);
          image.wfi();
          emit_loads(image, 2, turn);
        end
        REVIEW_R3: begin
          image.wfi();
          image.addi(A0, A0, 1);
          emit_loads(image, 5, turn);
        end
        default: begin
          image.wfi();
          image.lw(A1, S1, int'(DEV_STATUS - DEV_BASE));
        end
      endcase
      if (kind != REVIEW_R4) repeat (4) image.nop();
    end
    emit_wake_epilogue(image);
    return image;
  endfunction

  // The trailing core is paced at the bound that Cut-off gives at S for the
  // case (L - 2 for R1, L - 3 for R2), or runs as fast as the ports allow.
  task automatic test_wake_review(review_case_e kind);
    hlsc_tb_irq_knobs irq;
    int unsigned      latency;
    int unsigned      turns;
    logic [SEQ_W-1:0] target;
    longint unsigned  start_cycle;
    latency = 8;
    turns   = kind == REVIEW_R4 ? 40 : 24;
    load_program(review_program(kind, turns));
    hlsc_ref_expect_no_faults(kind != REVIEW_R4);
    quiet_irq_lines();
    irq = get_irq_knobs();
    lead_core.knobs.full_rate();
    lead_core.knobs.reads_max = kind == REVIEW_R3 ? 4 : 2;
    fastest_trailing_core();
    if (kind == REVIEW_R1) trail_core.pace_behind(lead_core, latency - 2);
    if (kind == REVIEW_R2) trail_core.pace_behind(lead_core, latency - 3);
    mem.ar_ready_pct     = 100;
    mem.read_latency_min = 2;
    mem.read_latency_max = 2;
    start();
    if (kind == REVIEW_R4) device_region();
    resync(latency, MODE_ROLLBACK);
    fork
      watch_load_timing();
    join_none
    irq.lines           = 4'b0001;
    irq.raise_per_mille = 1000;

    // A compare fault in the middle of the loop, so that the replay runs through wakes
    if (kind == REVIEW_R4) begin
      start_cycle = tb_cycle;
      while (model_count(N_EVENTS) < 4 && tb_cycle < start_cycle + 20000) cycles(1);
      target = lead_core.last_seq() + SEQ_W'(2);
      trail_core.corrupt_record_at(target, FLD_PC, 32'h0000_0010);
      wait_rollbacks(1, 20000);
    end

    wait_lead_at_idle(40000);
    drain(latency);
    read_status();
    check_all_verified(latency);
    check_memory();
    check_load_timing(latency);
    expect_that(model_count(N_EVENTS) >= turns, $sformatf("%0d events logged for %0d turns",
                                                          model_count(N_EVENTS), turns));
    if (kind == REVIEW_R4) begin
      logic [31:0] value;
      int unsigned status_reads;
      expect_first_fault(FSRC_COMPARE);
      expect_that(model_count(N_FAULTS) == 1 && model_count(N_ROLLBACKS) == 1 && !safe_state,
                  $sformatf("%0d faults, %0d rollbacks, safe state %0b after one injected fault",
                            model_count(N_FAULTS), model_count(N_ROLLBACKS), safe_state));
      expect_that(model_count(N_REPLAY_FAULTS) == 0,
                  $sformatf("%0d replay faults", model_count(N_REPLAY_FAULTS)));

      // The lead had woken from its last WFI and presented its read at the halt
      expect_that(model_count(N_FLUSH_WAKES) == 1,
                  $sformatf("%0d wake events logged at the flush, the case needs one",
                            model_count(N_FLUSH_WAKES)));
      expect_that(model_count(N_FLUSH_WAKES_LEAD) == 1 && model_count(N_FLUSH_WAKES_TRAIL) == 1,
                  $sformatf("flush wake event taken %0d times by the replaying lead, %0d by the trailing core",
                            model_count(N_FLUSH_WAKES_LEAD), model_count(N_FLUSH_WAKES_TRAIL)));

      // Every status read reaches the device once, the replayed one included
      status_reads = 0;
      foreach (mem.dev_events[i])
        if (!mem.dev_events[i].write && (mem.dev_events[i].addr & ~32'd3) == DEV_STATUS)
          status_reads++;
      expect_that(status_reads == turns, $sformatf("%0d device status reads for %0d turns",
                                                   status_reads, turns));
      for (int source = 0; source < NUM_FSRC; source++) begin
        reg_read(REG_BUCKET_BASE + 12'(4 * source), value);
        if (source != int'(FSRC_COMPARE))
          expect_that(value == 0, $sformatf("fault counter %0d holds %0d", source, value));
      end
      notes.push_back($sformatf("fault at %04x, %0d events in the log at the fault, %0d logged at the flush",
                                target, model_count(N_RB_EVENTS), model_count(N_FLUSH_WAKES)));
    end else begin
      expect_clean_status();
      expect_no_fault();
    end
    notes.push_back($sformatf("%0d events, largest lag %0d", model_count(N_EVENTS),
                              model_count(N_MAX_LAG)));
    finish(200);
  endtask

  // A WOKEN LEAD KEEPS ITS LINES
  // The lead sleeps in a WFI whose next record is a load and wakes three
  // cycles after its wake condition shows. A two-cycle pulse on irq_in (or
  // nmi_in) must reach the lead and stay until that next record retires.
  typedef enum int unsigned {
    PULSE_ENABLED,   // line 0 enabled in mie, it wakes the lead
    PULSE_MASKED,    // line 0 not enabled, line 1 wakes the lead later
    PULSE_NMI        // NMI with no line enabled
  } pulse_kind_e;

  function automatic hlsc_tb_asm wake_pulse_program(pulse_kind_e kind);
    hlsc_tb_asm  image;
    logic [31:0] mie_mask;
    case (kind)
      PULSE_ENABLED: mie_mask = 32'd1 << IRQ_CAUSE[0];
      PULSE_MASKED:  mie_mask = 32'd1 << IRQ_CAUSE[1];
      default:       mie_mask = '0;
    endcase
    image = new();
    emit_wake_prologue(image, mie_mask);
    image.csrrsi(ZERO, CSR_MSTATUS, 5'(1 << MSTATUS_MIE_BIT));
    image.label("sleep");
    image.wfi();
    emit_loads(image, 3, 0);
    emit_wake_epilogue(image);
    return image;
  endfunction

  task automatic test_wake_pulse(pulse_kind_e kind, mode_e mode);
    hlsc_tb_irq_knobs irq;
    int unsigned      latency;
    logic [SEQ_W-1:0] wfi_seq;
    longint unsigned  start_cycle;
    longint unsigned  seen_at;
    longint unsigned  retired_at;
    logic [1:0]       kept;
    bit               dropped;
    latency = 32;
    load_program(wake_pulse_program(kind));
    hlsc_ref_expect_no_faults(1);
    quiet_irq_lines();
    irq = get_irq_knobs();
    lead_core.knobs.full_rate();
    lead_core.knobs.wake_delay = 3;
    lead_core.knobs.wake_latch = 1'b1;
    trail_core.knobs.full_rate();
    start();
    resync(latency, mode);

    // Pulse once the lead has slept a while
    start_cycle = tb_cycle;
    while (!(lead_core.is_sleeping() && lead_core.state().pc == prog.addr_of("sleep") + 4) &&
           tb_cycle < start_cycle + 20000)
      cycles(1);
    expect_that(lead_core.is_sleeping(), "the lead did not reach its WFI");
    wfi_seq = lead_core.last_seq();
    cycles(6);
    irq.pulse_lines  = kind == PULSE_NMI ? 4'b0000 : 4'b0001;
    irq.pulse_nmi    = kind == PULSE_NMI;
    irq.pulse_cycles = 2;
    irq.pulse_at     = tb_cycle + 1;

    // Line 1 wakes a lead that does not wake on line 0
    if (kind == PULSE_MASKED) begin
      cycles(12);
      irq.pulse_lines  = 4'b0010;
      irq.pulse_cycles = 2;
      irq.pulse_at     = tb_cycle + 1;
    end

    // Each cycle until the record after the WFI retires, a line seen must still be high
    kept     = '0;
    dropped  = 1'b0;
    seen_at  = 0;
    retired_at = 0;
    start_cycle = tb_cycle;
    while (tb_cycle < start_cycle + 2000) begin
      logic [1:0] now;
      cycles(1);
      if (lead_core.last_seq() != wfi_seq) begin
        retired_at = tb_cycle - 1;
        break;
      end
      now = kind == PULSE_NMI ? {1'b0, hlsc_tb_top.lead_bus.nmi} : hlsc_tb_top.lead_bus.irq[1:0];
      if ((kept & ~now) != 0 && !dropped) begin
        dropped = 1'b1;
        expect_that(1'b0, $sformatf("lead %s %02b in cycle %0d after %02b, record %04x after the WFI not retired",
                                    kind == PULSE_NMI ? "NMI" : "lines", now, tb_cycle, kept,
                                    wfi_seq + 1'b1));
      end
      if (now != 0 && seen_at == 0) seen_at = tb_cycle;
      kept |= now;
    end
    expect_that(lead_core.last_seq() != wfi_seq, "the lead did not retire the record after its WFI");
    expect_that(seen_at != 0, "the pulse never reached the lead");

    wait_lead_at_idle(20000);
    drain(latency);
    read_status();
    check_all_verified(latency);
    check_memory();
    check_nmi_pairs(kind == PULSE_NMI ? 1 : 0);
    expect_that(model_count(N_EVENTS) == 1,
                $sformatf("%0d events logged, expected 1", model_count(N_EVENTS)));
    expect_clean_status();
    expect_no_fault();
    notes.push_back($sformatf("WFI %04x, pulse seen by the lead in cycle %0d, next record in %0d",
                              wfi_seq, seen_at, retired_at));
    finish(200);
  endtask

  // DISPATCH
  task automatic run_wake_test(string name, output bit known);
    string       mode_name;
    string       kind_name;
    int unsigned latency;
    mode_e       mode;
    pulse_kind_e kind;
    if (!$value$plusargs("MODE=%s", mode_name)) mode_name = "rollback";
    if (!$value$plusargs("LAT=%d", latency)) latency = 8;
    if (!$value$plusargs("PULSE=%s", kind_name)) kind_name = "enabled";
    mode  = mode_name == "detect" ? MODE_DETECT : MODE_ROLLBACK;
    kind  = kind_name == "nmi" ? PULSE_NMI : kind_name == "masked" ? PULSE_MASKED : PULSE_ENABLED;
    known = 1'b1;
    case (name)
      "test_wake_load_cutoff":   fork test_wake_load_cutoff(); join
      "test_wake_cutoff_random":
        fork test_wake_cutoff_random(latency, mode, $test$plusargs("PACED")); join
      "test_wake_pulse":         fork test_wake_pulse(kind, mode); join
      "test_wake_review_r1":     fork test_wake_review(REVIEW_R1); join
      "test_wake_review_r2":     fork test_wake_review(REVIEW_R2); join
      "test_wake_review_r3":     fork test_wake_review(REVIEW_R3); join
      "test_wake_review_r4":     fork test_wake_review(REVIEW_R4); join
      default:                   known = 1'b0;
    endcase
  endtask
