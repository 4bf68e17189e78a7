  // WAKE EVENTS BACK TO BACK
  // The loop after each WFI is unrolled so that the program ends. Every copy
  // retires the same records as one turn of `1: wfi; j 1b` (or of
  // `wfi; lw; beqz`), and the subsystem sees only the records.
  typedef enum int unsigned {
    LOOP_JUMP,  // NMI handler, wfi; j
    LOOP_LOAD,  // NMI handler, wfi; lw; beqz
    LOOP_LINE   // main code, an enabled line pending with mstatus.MIE clear
  } wake_loop_e;

  localparam int unsigned HANDLER_SPIN = 60;  // handler turns before its first WFI

  function automatic void emit_wake_loop(hlsc_tb_asm image, wake_loop_e kind, int unsigned wakes,
                                         int unsigned filler, string prefix);
    for (int unsigned turn = 0; turn < wakes; turn++) begin
      string next;
      next = $sformatf("%s%0d", prefix, turn);
      image.wfi();
      if (kind == LOOP_LOAD) begin
        image.lw(T0, S5, 0);
        image.beqz(T0, next);
      end else begin
        image.j(next);
      end
      image.label(next);
      repeat (filler) image.nop();
    end
  endfunction

  // The first NMI's handler spins until a second NMI is pending, runs the
  // wake loop and ends `wfi; mret`. A later NMI's handler only returns.
  function automatic hlsc_tb_asm wake_loop_program(wake_loop_e kind, int unsigned wakes,
                                                   int unsigned filler = 0);
    hlsc_tb_asm image;
    image = new();
    image.org(IMAGE_BASE);
    image.j("init");
    image.org(TRAP_VECTOR);
    image.label("trap");
    image.bnez(S4, "trap_out");
    image.addi(S4, S4, 1);
    image.li(T6, HANDLER_SPIN);
    image.label("trap_wait");
    image.addi(T6, T6, -1);
    image.bnez(T6, "trap_wait");
    if (kind != LOOP_LINE) emit_wake_loop(image, kind, wakes, filler, "trap_wake");
    image.label("trap_sleep");
    image.wfi();
    image.label("trap_out");
    image.mret();

    image.label("init");
    image.la(T0, "trap");
    image.csrw(CSR_MTVEC, T0);
    image.li(S0, RAM_WINDOW);
    image.li(S5, RAM_WINDOW + 32'h100);
    image.li(S4, 0);
    if (kind == LOOP_LINE) begin
      image.li(T0, 32'd1 << IRQ_CAUSE[0]);
      image.csrw(CSR_MIE, T0);
    end else begin
      image.csrw(CSR_MIE, ZERO);
    end
    image.li(T1, 3000);
    image.label("settle");
    image.addi(T1, T1, -1);
    image.bnez(T1, "settle");
    if (kind == LOOP_LINE) emit_wake_loop(image, kind, wakes, filler, "wake");
    image.li(S3, 300);
    image.label("count");
    image.addi(A0, A0, 1);
    image.sw(A0, S0, 0);
    image.addi(S3, S3, -1);
    image.bnez(S3, "count");
    emit_idle(image);
    return image;
  endfunction

  // Records from the first NMI's trap record to its WFI at trap_sleep
  function automatic int unsigned records_to_sleep(wake_loop_e kind, int unsigned wakes,
                                                  int unsigned filler = 0);
    return 4 + 2 * HANDLER_SPIN + ((kind == LOOP_LOAD ? 3 : 2) + filler) * wakes;
  endfunction

  task automatic send_nmi_pair(longint unsigned limit);
    hlsc_tb_irq_knobs irq;
    longint unsigned  start_cycle;
    irq = get_irq_knobs();
    irq.nmi_pulses = 1;
    start_cycle = tb_cycle;
    while (lead_nmi_seqs.size() == 0 && tb_cycle < start_cycle + limit) cycles(1);
    expect_that(lead_nmi_seqs.size() != 0, "the lead did not enter its NMI handler");
    irq.nmi_pulses = 1;
  endtask

  // Both cores stopped at the model's verified state
  function automatic void check_state_against_model(hlsc_tb_core_model core);
    hlsc_tb_arch_state seen;
    int unsigned       differ;
    seen   = core.state();
    differ = 0;
    for (int index = 1; index <= SL_LAST; index++) begin
      logic [XLEN-1:0] expected;
      if (index == int'(SL_SEQ)) continue;
      expected = XLEN'(hlsc_ref_shadow(index));
      if (seen.get(SL_IDX_W'(index)) !== expected) begin
        if (differ < 4)
          tb_error($sformatf("%s core holds %h at state index %0d, the model %h", core.name,
                             seen.get(SL_IDX_W'(index)), index, expected));
        differ++;
      end
    end
    expect_that(differ == 0, $sformatf("%0d state entries of the %s core differ from the model",
                                       differ, core.name));
  endfunction

  function automatic void expect_no_fault();
    expect_that(!safe_state && model_count(N_ROLLBACKS) == 0 && model_count(N_FAULTS) == 0,
                $sformatf("safe state %0b, %0d faults and %0d rollbacks on correct firmware",
                          safe_state, model_count(N_FAULTS), model_count(N_ROLLBACKS)));
  endfunction

  // TIGHT WFI LOOP AT L = 8
  // The trailing core retires every record exactly L - 2 cycles after the lead.
  task automatic test_wfi_loop(wake_loop_e kind, mode_e mode);
    hlsc_tb_irq_knobs irq;
    int unsigned      latency;
    int unsigned      wakes;
    int unsigned      nmis;
    latency = 8;
    wakes   = 24;
    nmis    = kind == LOOP_LINE ? 0 : 2;
    load_program(wake_loop_program(kind, wakes));
    hlsc_ref_expect_no_faults(1);
    quiet_irq_lines();
    irq = get_irq_knobs();
    lead_core.knobs.full_rate();
    trail_core.knobs.full_rate();
    trail_core.pace_behind(lead_core, latency - 2);
    start();
    resync(latency, mode);
    if (kind == LOOP_LINE) begin
      irq.lines           = 4'b0001;
      irq.raise_per_mille = 1000;
    end else begin
      send_nmi_pair(4000);
      wait_nmi_taken(2, 20000);
    end
    wait_lead_at_idle(40000);
    drain(latency);
    read_status();
    check_all_verified(latency);
    check_memory();
    check_nmi_pairs(nmis);
    // The handler's own wfi; mret adds a wake to the loop's
    if (kind != LOOP_LINE) wakes++;
    expect_that(model_count(N_EVENTS) == wakes + nmis,
                $sformatf("%0d events logged, expected %0d wakes and %0d NMIs",
                          model_count(N_EVENTS), wakes, nmis));
    expect_that(model_count(N_MAX_LAG) >= latency - 2,
                $sformatf("the trailing core lagged at most %0d cycles, %0d asked",
                          model_count(N_MAX_LAG), latency - 2));
    expect_no_fault();
    finish(1500);
  endtask

  // WAKE AND TRAP IN ONE LEAD CYCLE
  // Each turn is `wfi; csrsi mstatus, MIE` with line 0 enabled and high. The
  // lead wakes one cycle after it sees the line, so it retires the enable in
  // slot 0 and the IRQ trap in slot 1 of one cycle, which logs the wake event
  // and the IRQ event together. The handler clears mstatus.MPIE before its
  // MRET, so the next turn starts with the interrupts disabled again.
  function automatic hlsc_tb_asm wake_trap_program(int unsigned turns);
    hlsc_tb_asm image;
    image = new();
    image.org(IMAGE_BASE);
    image.j("init");
    image.org(TRAP_VECTOR);
    image.label("trap");
    image.csrc(CSR_MSTATUS, T5);
    image.mret();

    image.label("init");
    image.la(T0, "trap");
    image.csrw(CSR_MTVEC, T0);
    image.li(S0, RAM_WINDOW);
    image.li(T5, 32'd1 << MSTATUS_MPIE_BIT);
    image.li(T0, 32'd1 << IRQ_CAUSE[0]);
    image.csrw(CSR_MIE, T0);
    image.li(T1, 3000);
    image.label("settle");
    image.addi(T1, T1, -1);
    image.bnez(T1, "settle");
    for (int unsigned turn = 0; turn < turns; turn++) begin
      image.wfi();
      image.csrrsi(ZERO, CSR_MSTATUS, 5'(1 << MSTATUS_MIE_BIT));
    end
    image.li(S3, 300);
    image.label("count");
    image.addi(A0, A0, 1);
    image.sw(A0, S0, 0);
    image.addi(S3, S3, -1);
    image.bnez(S3, "count");
    emit_idle(image);
    return image;
  endfunction

  // The trailing core retires every record L - 2 cycles after the lead, the
  // largest lag that the cut-off allows at the WFI of an interrupt event. The
  // trap record then waits behind the wake record and meets its cut-off in the
  // last allowed cycle.
  task automatic test_wake_trap_pairs(mode_e mode);
    hlsc_tb_irq_knobs irq;
    int unsigned      latency;
    int unsigned      turns;
    latency = 8;
    turns   = 64;
    load_program(wake_trap_program(turns));
    hlsc_ref_expect_no_faults(1);
    quiet_irq_lines();
    irq = get_irq_knobs();
    lead_core.knobs.full_rate();
    lead_core.knobs.wake_delay = 1;
    trail_core.knobs.full_rate();
    trail_core.pace_behind(lead_core, latency - 2);
    start();
    resync(latency, mode);
    irq.lines           = 4'b0001;
    irq.raise_per_mille = 1000;
    wait_lead_at_idle(40000);
    drain(latency);
    read_status();
    check_all_verified(latency);
    check_memory();
    expect_that(model_count(N_EVENTS) == 2 * turns,
                $sformatf("%0d events logged, expected %0d wakes and %0d IRQs",
                          model_count(N_EVENTS), turns, turns));
    expect_that(model_count(N_EVENT_PAIRS) == turns,
                $sformatf("%0d lead cycles logged two events, expected %0d",
                          model_count(N_EVENT_PAIRS), turns));
    // The trap record waits one cycle behind the wake record, so it lags by L - 1
    expect_that(model_count(N_MAX_LAG) == latency - 1,
                $sformatf("the trailing core lagged at most %0d cycles, %0d expected",
                          model_count(N_MAX_LAG), latency - 1));
    expect_no_fault();
    notes.push_back($sformatf("%0d lead cycles logged a wake and an IRQ event, largest lag %0d",
                              model_count(N_EVENT_PAIRS), model_count(N_MAX_LAG)));
    finish(1000);
  endtask

  // REPLAY FROM BEFORE A FULL LOG OF WAKE EVENTS
  // The lead wakes one cycle after its wake condition shows. The trailing
  // copy of the record before the first loop WFI is corrupted, so the replay
  // starts before the oldest logged event, a wake with the NMI bit.
  task automatic test_replay_wake_log_full();
    hlsc_tb_irq_knobs irq;
    int unsigned      wakes;
    logic [SEQ_W-1:0] target;
    longint unsigned  start_cycle;
    bit               halted_once;
    bit               resumed;
    bit               live_nmi;
    int unsigned      replay_nmi;
    wakes = 24;
    load_program(wake_loop_program(LOOP_JUMP, wakes));
    quiet_irq_lines();
    irq = get_irq_knobs();
    lead_core.knobs.full_rate();
    trail_core.knobs.full_rate();
    lead_core.knobs.wake_delay = 1;
    start();
    transient_faults();
    wait_records(200, 20000);
    send_nmi_pair(4000);
    target = lead_nmi_seqs[0] + SEQ_W'(3 + 2 * HANDLER_SPIN);
    trail_core.corrupt_record_at(target, FLD_PC, 32'h0000_0010);

    // The NMI shown to the lead asleep at the oldest WFI, live and in the replay
    start_cycle = tb_cycle;
    halted_once = 1'b0;
    resumed     = 1'b0;
    live_nmi    = 1'b0;
    replay_nmi  = 0;
    while (!(resumed && seq_before(target + 1'b1, lead_core.last_seq())) &&
           tb_cycle < start_cycle + 20000) begin
      cycles(1);
      if (hlsc_tb_top.lead_bus.halt_req) halted_once = 1'b1;
      else if (halted_once && !lead_core.is_halted()) resumed = 1'b1;
      if (lead_core.is_sleeping() && lead_core.last_seq() == target + 1'b1 &&
          hlsc_tb_top.lead_bus.nmi === 1'b1) begin
        if (resumed) replay_nmi++;
        else if (!halted_once) live_nmi = 1'b1;
      end
    end
    expect_that(live_nmi, "the lead slept in its first loop WFI without the NMI");
    // Two cycles asleep with the NMI, because the lead wakes one cycle late
    expect_that(replay_nmi >= 2,
                $sformatf("the replaying lead slept %0d cycles at its first loop WFI with the NMI",
                          replay_nmi));
    wait_rollbacks(1, 20000);
    wait_nmi_taken(2, 20000);
    wait_lead_at_idle(40000);
    drain(64);
    read_status();
    check_memory();
    check_nmi_pairs(2);
    expect_first_fault(FSRC_COMPARE);
    expect_that(model_count(N_FIRST_FAULT_SEQ) == target,
                $sformatf("first fault at %04x, expected at %04x", model_count(N_FIRST_FAULT_SEQ),
                          target));
    expect_that(model_count(N_RB_EVENTS) >= EVT_MASK_AT,
                $sformatf("%0d events in the log at the fault", model_count(N_RB_EVENTS)));
    expect_that(model_count(N_ROLLBACKS) == 1 && model_count(N_FAULTS) == 1 && !safe_state,
                $sformatf("%0d rollbacks, %0d faults, safe state %0b", model_count(N_ROLLBACKS),
                          model_count(N_FAULTS), safe_state));
    check_state_against_model(lead_core);
    check_state_against_model(trail_core);
    notes.push_back($sformatf("%0d events in the log at the fault on %04x",
                              model_count(N_RB_EVENTS), target));
    finish(1500);
  endtask

  // WFI; MRET WITH A SECOND NMI PENDING
  // Without wake events before it, the lead takes the second NMI right after
  // its MRET. With 12 wakes before it at L = 64 the log is nearly full at the
  // MRET, so the second NMI is masked for a while and taken later. The wakes
  // are 4 records apart, 9 cycles with the lead's five-cycle hold after each
  // wake, so that the log drains slowly. The lead retires one record a cycle
  // and nothing in the cycle after an MRET, as a core that refills its
  // pipeline would, so that the mask is in force when it could take the NMI.
  // The trailing core runs at full rate, so it would take a late NMI at S + 2.
  task automatic test_wfi_mret_nmi(bit masked);
    hlsc_tb_irq_knobs irq;
    int unsigned      latency;
    int unsigned      wakes;
    int unsigned      filler;
    logic [SEQ_W-1:0] mret_seq;
    latency = masked ? 64 : 8;
    wakes   = masked ? 12 : 0;
    filler  = masked ? 2 : 0;
    load_program(wake_loop_program(LOOP_JUMP, wakes, filler));
    hlsc_ref_expect_no_faults(1);
    quiet_irq_lines();
    irq = get_irq_knobs();
    lead_core.knobs.full_rate();
    if (masked) begin
      lead_core.knobs.set_widths(0, 1, 0);
      lead_core.knobs.mret_bubble = 1;
    end
    trail_core.knobs.full_rate();
    start();
    resync(latency, MODE_ROLLBACK);
    send_nmi_pair(4000);
    wait_nmi_taken(2, 20000);
    wait_lead_at_idle(40000);
    drain(latency);
    read_status();
    check_all_verified(latency);
    check_memory();
    check_nmi_pairs(2);
    if (lead_nmi_seqs.size() == 2) begin
      mret_seq = lead_nmi_seqs[0] + SEQ_W'(records_to_sleep(LOOP_JUMP, wakes, filler) + 1);
      if (masked)
        expect_that(lead_nmi_seqs[1] != mret_seq + 1'b1,
                    $sformatf("second NMI taken at %04x right after the MRET", lead_nmi_seqs[1]));
      else
        expect_that(lead_nmi_seqs[1] == mret_seq + 1'b1,
                    $sformatf("second NMI taken at %04x, the MRET was %04x", lead_nmi_seqs[1],
                              mret_seq));
      notes.push_back($sformatf("MRET %04x, second NMI %04x", mret_seq, lead_nmi_seqs[1]));
    end
    expect_that(model_count(N_EVENTS) == wakes + 3,
                $sformatf("%0d events logged, expected %0d wakes and 2 NMIs",
                          model_count(N_EVENTS), wakes + 1));
    expect_no_fault();
    finish(1000);
  endtask

  // DISPATCH
  task automatic run_corner2_test(string name, output bit known);
    string      loop;
    string      mode;
    wake_loop_e kind;
    if (!$value$plusargs("LOOP=%s", loop)) loop = "jump";
    if (!$value$plusargs("MODE=%s", mode)) mode = "detect";
    kind  = loop == "load" ? LOOP_LOAD : loop == "line" ? LOOP_LINE : LOOP_JUMP;
    known = 1'b1;
    case (name)
      "test_wfi_loop_l8":
        fork test_wfi_loop(kind, mode == "rollback" ? MODE_ROLLBACK : MODE_DETECT); join
      "test_wake_trap_pairs_l8":
        fork test_wake_trap_pairs(mode == "rollback" ? MODE_ROLLBACK : MODE_DETECT); join
      "test_replay_wake_log_full": fork test_replay_wake_log_full(); join
      "test_wfi_mret_nmi":         fork test_wfi_mret_nmi($test$plusargs("MASKED")); join
      default:                     known = 1'b0;
    endcase
  endtask
