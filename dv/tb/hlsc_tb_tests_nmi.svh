  // NMI EDGES AGAINST WAKES AND REPLAYS
  // Every NMI handler run adds one to NMI_RUNS in memory, so the word counts the
  // runs that were verified. The tests compare it with the edges they sent.
  localparam logic [31:0] NMI_RUNS = RAM_BASE + 32'hC000;
  localparam int unsigned NMI_READ_LATENCY = 25;

  typedef enum int unsigned {
    NMI_PROG_PLAIN,        // count loop, then idle
    NMI_PROG_MAIN_WFI,     // a WFI and a load before the count loop
    NMI_PROG_HANDLER_WFI   // the first NMI's handler spins, then WFI and a load
  } nmi_prog_e;

  int unsigned nmi_sent;

  // Line 0 is enabled in mie with mstatus.MIE clear, so a line only wakes. An
  // IRQ taken anyway clears mstatus.MPIE before its MRET. The handler keeps to
  // registers that the main code does not use, because an NMI can come anywhere.
  function automatic hlsc_tb_asm nmi_wake_program(nmi_prog_e kind, int unsigned spin,
                                                  int unsigned iterations);
    hlsc_tb_asm image;
    image = new();
    image.org(IMAGE_BASE);
    image.j("init");
    image.org(TRAP_VECTOR);
    image.label("trap");
    image.csrr(T3, CSR_MCAUSE);
    image.li(T4, NMI_CAUSE);
    image.bne(T3, T4, "trap_irq");
    image.addi(S4, S4, 1);
    image.sw(S4, S6, 0);
    if (kind == NMI_PROG_HANDLER_WFI) begin
      image.li(T4, 1);
      image.bne(S4, T4, "trap_out");
      if (spin != 0) begin
        image.li(T6, spin);
        image.label("trap_wait");
        image.addi(T6, T6, -1);
        image.bnez(T6, "trap_wait");
      end
      image.label("trap_sleep");
      image.wfi();
      image.lw(S9, S5, 0);
      image.add(S10, S10, S9);
      image.sw(S10, S6, 8);
    end
    image.j("trap_out");
    image.label("trap_irq");
    image.csrc(CSR_MSTATUS, T5);
    image.label("trap_out");
    image.mret();

    image.label("init");
    image.la(T0, "trap");
    image.csrw(CSR_MTVEC, T0);
    image.li(S0, RAM_WINDOW);
    image.li(S5, RAM_WINDOW + 32'h100);
    image.li(S6, NMI_RUNS);
    image.li(S4, 0);
    image.li(T5, 32'd1 << MSTATUS_MPIE_BIT);
    image.li(T0, 32'd1 << IRQ_CAUSE[0]);
    image.csrw(CSR_MIE, T0);
    image.li(T1, 3000);
    image.label("settle");
    image.addi(T1, T1, -1);
    image.bnez(T1, "settle");
    if (kind == NMI_PROG_MAIN_WFI) begin
      image.label("sleep");
      image.wfi();
      image.lw(T0, S5, 0);
      image.add(A1, A1, T0);
      image.sw(A1, S6, 4);
    end
    image.li(S3, iterations);
    image.label("count");
    image.addi(A0, A0, 1);
    image.sw(A0, S0, 0);
    image.addi(S3, S3, -1);
    image.bnez(S3, "count");
    emit_idle(image);
    return image;
  endfunction

  // One pulse, which the generator starts at the next falling edge when no pulse is out
  task automatic send_nmi();
    hlsc_tb_irq_knobs irq;
    irq = get_irq_knobs();
    irq.nmi_pulses = 1;
    nmi_sent++;
  endtask

  task automatic raise_line0();
    hlsc_tb_irq_knobs irq;
    irq = get_irq_knobs();
    irq.lines           = 4'b0001;
    irq.raise_per_mille = 1000;
  endtask

  task automatic wait_lead_nmi_traps(int unsigned count, longint unsigned limit);
    longint unsigned start_cycle;
    start_cycle = tb_cycle;
    while (lead_nmi_seqs.size() < count && tb_cycle < start_cycle + limit) cycles(1);
    expect_that(lead_nmi_seqs.size() >= count,
                $sformatf("the lead took %0d NMI traps within %0d cycles, %0d expected",
                          lead_nmi_seqs.size(), limit, count));
  endtask

  task automatic wait_lead_halted(longint unsigned limit);
    longint unsigned start_cycle;
    start_cycle = tb_cycle;
    while (!lead_core.is_halted() && tb_cycle < start_cycle + limit) cycles(1);
    expect_that(lead_core.is_halted(), "the lead did not halt for the rollback");
  endtask

  // Verified handler runs against the edges sent and the edges the model saw
  function automatic void check_nmi_runs(int unsigned edges);
    logic [31:0] runs;
    runs = mem.ram_word(NMI_RUNS);
    expect_that(nmi_sent == edges, $sformatf("%0d NMI edges sent, the test asked %0d", nmi_sent,
                                             edges));
    expect_that(model_count(N_NMI_EDGES) == edges,
                $sformatf("the model saw %0d NMI edges, %0d were sent",
                          model_count(N_NMI_EDGES), edges));
    expect_that(runs == edges, $sformatf("%0d NMI handler runs verified for %0d NMI edges",
                                         runs, edges));
    notes.push_back($sformatf("%0d NMI edges, %0d handler runs verified", edges, runs));
  endfunction

  // The last NMI of each core at one number. Interrupt pairs of a path that a rollback
  // dropped can differ, so the record compare of the model checks the rest.
  function automatic void check_last_nmi_at(logic [SEQ_W-1:0] seq);
    expect_that(lead_nmi_seqs.size() != 0 && lead_nmi_seqs[$] == seq,
                $sformatf("the lead's last NMI trap at %04x, expected at %04x",
                          lead_nmi_seqs.size() != 0 ? lead_nmi_seqs[$] : '1, seq));
    expect_that(trail_nmi_seqs.size() != 0 && trail_nmi_seqs[$] == seq,
                $sformatf("the trailing core's last NMI trap at %04x, expected at %04x",
                          trail_nmi_seqs.size() != 0 ? trail_nmi_seqs[$] : '1, seq));
  endfunction

  // WOKEN LEAD WITH A READ OPEN
  // The lead sleeps at a WFI, line 0 wakes it, and it presents the load after
  // the WFI. Three cycles after that read is accepted one NMI edge arrives, while
  // the read waits for the interconnect. The lead retires the load and takes the
  // NMI at the record after it. With IN_HANDLER the WFI is in the first NMI's
  // handler, so the lead takes the second NMI only after its MRET. With FAULT a
  // trailing record three before the WFI is corrupted, so the rollback comes
  // after the NMI trap and the replay meets the same input from the log. The
  // trailing core retires 60 cycles behind the lead, so the whole input falls
  // before that fault.
  task automatic test_nmi_wake_read(mode_e mode, bit with_fault, bit in_handler);
    int unsigned      latency;
    int unsigned      edges;
    logic [SEQ_W-1:0] wfi_seq;
    logic [SEQ_W-1:0] nmi_seq;
    longint unsigned  start_cycle;
    bit               reached;
    latency = 120;
    edges   = in_handler ? 2 : 1;
    load_program(nmi_wake_program(in_handler ? NMI_PROG_HANDLER_WFI : NMI_PROG_MAIN_WFI, 0, 300));
    if (!with_fault) hlsc_ref_expect_no_faults(1);
    quiet_irq_lines();
    mem.read_latency_min = NMI_READ_LATENCY;
    mem.read_latency_max = NMI_READ_LATENCY;
    lead_core.knobs.full_rate();
    trail_core.knobs.full_rate();
    trail_core.pace_behind(lead_core, 60);
    start();
    if (with_fault) transient_faults();
    resync(latency, mode);
    if (in_handler) begin
      wait_records(model_count(N_LEAD_RECORDS) + 200, 20000);
      send_nmi();
      wait_lead_nmi_traps(1, 2000);
    end

    start_cycle = tb_cycle;
    while (!lead_core.is_sleeping() && tb_cycle < start_cycle + 20000) cycles(1);
    expect_that(lead_core.is_sleeping(), "the lead did not reach its WFI");
    wfi_seq = lead_core.last_seq();
    if (with_fault) trail_core.corrupt_record_at(wfi_seq - 3'd3, FLD_PC, 32'h0000_0010);
    cycles(5);
    raise_line0();
    start_cycle = tb_cycle;
    while (lead_core.open_reads() == 0 && tb_cycle < start_cycle + 200) cycles(1);
    expect_that(lead_core.open_reads() != 0 && lead_core.last_seq() == wfi_seq,
                "the woken lead had no read accepted for the record after its WFI");
    cycles(3);
    send_nmi();

    // The corner: lead_nmi high while the woken lead still waits for its read
    start_cycle = tb_cycle;
    reached     = 1'b0;
    while (lead_nmi_seqs.size() < edges && tb_cycle < start_cycle + 2000) begin
      cycles(1);
      if (hlsc_tb_top.lead_bus.nmi === 1'b1 && lead_core.last_seq() == wfi_seq &&
          lead_core.unanswered_reads() != 0)
        reached = 1'b1;
    end
    expect_that(reached, "lead_nmi did not rise while the woken lead waited for its read");
    expect_that(lead_nmi_seqs.size() >= edges, "the lead did not take the NMI");
    nmi_seq = lead_nmi_seqs.size() >= edges ? lead_nmi_seqs[edges-1] : '1;
    if (!in_handler)
      expect_that(nmi_seq == wfi_seq + 2'd2,
                  $sformatf("the lead took the NMI at %04x, its load after the WFI %04x was %04x",
                            nmi_seq, wfi_seq, wfi_seq + 1'b1));

    if (with_fault) wait_rollbacks(1, 20000);
    wait_lead_at_idle(40000);
    drain(latency);
    read_status();
    check_all_verified(latency);
    check_memory();
    check_nmi_runs(edges);
    check_last_nmi_at(nmi_seq);
    if (with_fault) begin
      expect_first_fault(FSRC_COMPARE);
      expect_that(model_count(N_FIRST_FAULT_SEQ) == wfi_seq - 3'd3,
                  $sformatf("first fault at %04x, expected at %04x", model_count(N_FIRST_FAULT_SEQ),
                            wfi_seq - 3'd3));
      expect_that(model_count(N_ROLLBACKS) == 1 && model_count(N_FAULTS) == 1 &&
                  model_count(N_REPLAY_FAULTS) == 0 && !safe_state,
                  $sformatf("%0d rollbacks, %0d faults, %0d replay faults, safe state %0b",
                            model_count(N_ROLLBACKS), model_count(N_FAULTS),
                            model_count(N_REPLAY_FAULTS), safe_state));
    end else begin
      check_nmi_pairs(edges);
      expect_no_fault();
    end
    notes.push_back($sformatf("WFI %04x, NMI taken at %04x", wfi_seq, nmi_seq));
    finish(1000);
  endtask

  // NMI HANDLER WFI WITH A SECOND NMI PENDING
  // The second edge comes while the first handler spins, so the pending NMI
  // wakes the lead at its WFI, the read after it stays open for the interconnect,
  // and the lead takes the second NMI after its MRET.
  task automatic test_nmi_handler_wake_pending(mode_e mode);
    int unsigned latency;
    latency = 120;
    load_program(nmi_wake_program(NMI_PROG_HANDLER_WFI, 60, 300));
    hlsc_ref_expect_no_faults(1);
    quiet_irq_lines();
    mem.read_latency_min = NMI_READ_LATENCY;
    mem.read_latency_max = NMI_READ_LATENCY;
    lead_core.knobs.full_rate();
    trail_core.knobs.full_rate();
    trail_core.pace_behind(lead_core, 60);
    start();
    resync(latency, mode);
    wait_records(model_count(N_LEAD_RECORDS) + 200, 20000);
    send_nmi();
    wait_lead_nmi_traps(1, 2000);
    send_nmi();
    wait_nmi_taken(2, 20000);
    wait_lead_at_idle(40000);
    drain(latency);
    read_status();
    check_all_verified(latency);
    check_memory();
    check_nmi_runs(2);
    check_nmi_pairs(2);
    expect_that(model_count(N_EVENTS) == 3,
                $sformatf("%0d events logged, expected two NMIs and the wake between them",
                          model_count(N_EVENTS)));
    expect_no_fault();
    finish(1000);
  endtask

  // REPLAY THAT ENDS AT THE RECORD BEFORE A LOGGED NMI TRAP
  // A transient sets the lead's mstatus.MIE, so it takes an IRQ on line 0 and,
  // one cycle later, the NMI at the first boundary of its handler. The lead
  // retires one record a cycle so that the NMI meets that boundary. A trailing
  // record three before the IRQ event is corrupted, and the verified state has
  // mstatus.MIE clear, so the replaying lead does not take the IRQ and the
  // replay ends early at the record that was the IRQ trap. The dropped NMI event
  // becomes pending again and the lead takes it once.
  task automatic test_nmi_replay_early_end();
    int unsigned      latency;
    logic [SEQ_W-1:0] irq_seq;
    longint unsigned  start_cycle;
    bit               found;
    latency = 48;
    load_program(nmi_wake_program(NMI_PROG_PLAIN, 0, 1500));
    quiet_irq_lines();
    lead_core.knobs.set_widths(0, 1, 0);
    lead_core.knobs.stall_pct = 0;
    trail_core.knobs.full_rate();
    trail_core.pace_behind(lead_core, 30);
    start();
    transient_faults();
    resync(latency, MODE_ROLLBACK);
    wait_records(model_count(N_LEAD_RECORDS) + 300, 20000);

    lead_core.flip_mstatus_bit(MSTATUS_MIE_BIT);
    raise_line0();
    cycles(1);
    send_nmi();
    start_cycle = tb_cycle;
    found       = 1'b0;
    while (!found && tb_cycle < start_cycle + 200) begin
      cycles(1);
      for (int slot = 0; slot < 2; slot++)
        if (!found && lead_core.out.cmt_valid[slot] && lead_core.out.cmt[slot].trap &&
            lead_core.out.cmt[slot].cause == {1'b1, 26'd0, IRQ_CAUSE[0]}) begin
          found   = 1'b1;
          irq_seq = lead_core.out.cmt[slot].seq;
        end
    end
    expect_that(found, "the lead did not take the IRQ on line 0");
    trail_core.corrupt_record_at(irq_seq - 3'd4, FLD_PC, 32'h0000_0010);
    wait_lead_nmi_traps(1, 200);
    expect_that(lead_nmi_seqs.size() != 0 && lead_nmi_seqs[0] == irq_seq + 1'b1,
                $sformatf("the lead's NMI trap at %04x, its IRQ trap at %04x",
                          lead_nmi_seqs.size() != 0 ? lead_nmi_seqs[0] : '1, irq_seq));

    wait_rollbacks(1, 20000);
    wait_lead_at_idle(60000);
    drain(latency);
    read_status();
    check_memory();
    check_nmi_runs(1);
    if (lead_nmi_seqs.size() != 0) check_last_nmi_at(lead_nmi_seqs[$]);
    expect_first_fault(FSRC_COMPARE);
    expect_that(model_count(N_FIRST_FAULT_SEQ) == irq_seq - 3'd4,
                $sformatf("first fault at %04x, expected at %04x", model_count(N_FIRST_FAULT_SEQ),
                          irq_seq - 3'd4));
    expect_that(model_count(N_REPLAY_FAULTS) == 1,
                $sformatf("%0d replay faults, the replay ends early once",
                          model_count(N_REPLAY_FAULTS)));
    expect_that(!safe_state, "safe state entered");
    notes.push_back($sformatf("IRQ trap %04x, lead NMI traps %p, trailing %p", irq_seq,
                              lead_nmi_seqs, trail_nmi_seqs));
    finish(1000);
  endtask

  // REPLAYING LEAD STALLED AT STEP 2 OF A LOGGED NMI EVENT
  // Each round sends one NMI edge, corrupts a trailing record three before its
  // event at S, and once the lead has halted for the rollback makes the lead
  // retire nothing for a chosen number of cycles after it retires S again. Its
  // NMI trap S + 1 then comes that many cycles into step 2, around the cycle in
  // which the replay's idle rule would end the replay.
  task automatic test_nmi_replay_stall(int unsigned stall_from, int unsigned stall_to);
    int unsigned latency;
    int unsigned round;
    logic [31:0] runs_before;
    latency = 64;
    load_program(nmi_wake_program(NMI_PROG_PLAIN, 0, 300));
    quiet_irq_lines();
    lead_core.knobs.full_rate();
    trail_core.knobs.full_rate();
    trail_core.pace_behind(lead_core, 20);
    start();
    transient_faults();
    wait_records(400, 20000);
    round       = 0;
    runs_before = 0;
    for (int unsigned stall = stall_from; stall <= stall_to; stall++) begin
      int unsigned      traps;
      logic [SEQ_W-1:0] event_seq;
      longint unsigned  event_at;
      longint unsigned  trap_at;
      logic [31:0]      runs;
      traps = lead_nmi_seqs.size();
      send_nmi();
      wait_lead_nmi_traps(traps + 1, 400);
      if (lead_nmi_seqs.size() <= traps) break;
      event_seq = lead_nmi_seqs[traps] - 1'b1;
      trail_core.corrupt_record_at(event_seq - 3'd3, FLD_PC, 32'h0000_0010);
      wait_lead_halted(400);
      lead_core.stall_after(event_seq, stall);
      wait_lead_nmi_traps(traps + 2, 2000);
      expect_that(lead_core.retired_in(event_seq, event_at) &&
                  lead_core.retired_in(event_seq + 1'b1, trap_at) &&
                  trap_at == event_at + stall + 1,
                  $sformatf("stall %0d: the replaying lead retired %04x and %04x %0d cycles apart",
                            stall, event_seq, event_seq + 1'b1, trap_at - event_at));
      cycles(600);
      round++;
      runs = mem.ram_word(NMI_RUNS);
      expect_that(runs == runs_before + 1,
                  $sformatf("stall %0d: %0d NMI handler runs verified for one edge", stall,
                            runs - runs_before));
      runs_before = runs;
      notes.push_back($sformatf("stall %0d: event at %04x, %0d runs, %0d replay faults", stall,
                                event_seq, runs, model_count(N_REPLAY_FAULTS)));
    end
    wait_lead_at_idle(60000);
    drain(latency);
    read_status();
    check_memory();
    check_nmi_runs(stall_to - stall_from + 1);
    if (lead_nmi_seqs.size() != 0) check_last_nmi_at(lead_nmi_seqs[$]);
    expect_that(!safe_state, "safe state entered");
    finish(1000);
  endtask

  // DISPATCH
  task automatic run_nmi_test(string name, output bit known);
    string       mode_name;
    mode_e       mode;
    int unsigned stall_from;
    int unsigned stall_to;
    known = 1'b1;
    if (!$value$plusargs("MODE=%s", mode_name)) mode_name = "rollback";
    mode = mode_name == "detect" ? MODE_DETECT : MODE_ROLLBACK;
    if (!$value$plusargs("STALL_FROM=%d", stall_from)) stall_from = 63;
    if (!$value$plusargs("STALL_TO=%d", stall_to)) stall_to = stall_from;
    case (name)
      "test_nmi_wake_read":            fork test_nmi_wake_read(mode, $test$plusargs("FAULT"), 1'b0); join
      "test_nmi_handler_wake_read":    fork test_nmi_wake_read(mode, 1'b0, 1'b1); join
      "test_nmi_handler_wake_pending": fork test_nmi_handler_wake_pending(mode); join
      "test_nmi_replay_early_end":     fork test_nmi_replay_early_end(); join
      "test_nmi_replay_stall":         fork test_nmi_replay_stall(stall_from, stall_to); join
      default:                         known = 1'b0;
    endcase
  endtask
