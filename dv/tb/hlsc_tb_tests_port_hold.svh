  // REPLAY HELD AT THE LEAD'S READ PORT BY THE RETAINED-READ LIMIT
  // Sixteen device reads fill the retained log at a long latency, and the lead wakes at once at
  // WFI E and presents a seventeenth device read for E + 1, which waits at ARREADY for a
  // free entry. A trailing record just before the reads is corrupted, so the rollback
  // halts the lead before that read is sent and the flush logs a wake event at E. The
  // replay answers the sixteen reads from their entries, which stay taken until their
  // records are verified some L cycles later. In step 2 of the wake event the read of
  // E + 1 finds no entry to match and no free one, so the lead waits at ARREADY with
  // every accepted read retired, far longer than the replay's idle count of 64.
  localparam int unsigned PORT_HOLD_READS   = 16;
  localparam int unsigned PORT_HOLD_IDLE    = 64;
  localparam int unsigned PORT_HOLD_PAD     = 48;
  localparam logic [31:0] PORT_HOLD_WAKE_ADDR = DEV_BASE + 32'h40;
  localparam logic [31:0] PORT_HOLD_SUM_ADDR  = RAM_WINDOW + 32'h8;

  // WATCHED CYCLES
  // Sampled at each rising edge before its updates, so a count names the cycle that the
  // edge ends. A STATUS poll takes the count of its access phase.
  longint           port_hold_cycle;
  bit               port_hold_armed;
  logic [SEQ_W-1:0] port_hold_seq;              // E
  longint           port_hold_wfi_at;           // WFI E before the halt
  longint           port_hold_first_ar;         // read of E + 1 first presented
  longint           port_hold_next_at;          // E + 1 before the halt
  longint           port_hold_halt_rise;
  longint           port_hold_halt_fall;
  longint           port_hold_replay_wfi_at;
  longint           port_hold_replay_next_at;
  longint           port_hold_replay_ar;        // read of E + 1 first presented after the resume
  longint           port_hold_replay_ar_at;     // and its AR handshake
  int unsigned      port_hold_wake_sends;
  longint           port_hold_wake_sent_at;
  longint           port_hold_accepted;         // lead AR handshakes since the resume
  longint           port_hold_loads;            // lead load records since the resume
  longint           port_hold_loads_before;     // the same two edges before
  longint           port_hold_run_from;
  longint           port_hold_runs_from[$];
  longint           port_hold_runs_to[$];
  longint           port_hold_polls[$];
  bit               port_hold_poll_values[$];

  function automatic void port_hold_clear();
    port_hold_armed          = 1'b0;
    port_hold_wfi_at         = -1;
    port_hold_first_ar       = -1;
    port_hold_next_at        = -1;
    port_hold_halt_rise      = -1;
    port_hold_halt_fall      = -1;
    port_hold_replay_wfi_at  = -1;
    port_hold_replay_next_at = -1;
    port_hold_replay_ar      = -1;
    port_hold_replay_ar_at   = -1;
    port_hold_wake_sends     = 0;
    port_hold_wake_sent_at   = -1;
    port_hold_accepted       = 0;
    port_hold_loads          = 0;
    port_hold_loads_before   = 0;
    port_hold_run_from       = -1;
    port_hold_runs_from.delete();
    port_hold_runs_to.delete();
    port_hold_polls.delete();
    port_hold_poll_values.delete();
  endfunction

  // A held cycle has the read of E + 1 refused at ARREADY in step 2 of the wake event at E,
  // the lead fence at E + 1, no lead record, and every read accepted up to the cycle before
  // belonging to a load retired two or more cycles before
  task automatic watch_port_hold();
    bit halt_before;
    halt_before = 1'b0;
    forever begin
      int unsigned count;
      int unsigned loads;
      bit          resumed;
      bit          halt;
      bit          settled;
      bit          held;
      @(posedge clk);
      port_hold_cycle++;
      if (!port_hold_armed) continue;
      resumed = port_hold_halt_fall >= 0;

      // Lead records
      count = int'(hlsc_tb_top.lead_bus.cmt_valid[0]) + int'(hlsc_tb_top.lead_bus.cmt_valid[1]);
      loads = 0;
      for (int slot = 0; slot < 2; slot++) begin
        logic [SEQ_W-1:0] seq;
        bit               trap;
        logic [31:0]      insn;
        if (!hlsc_tb_top.lead_bus.cmt_valid[slot]) continue;
        seq  = lead_core.last_seq() - SEQ_W'(count - 1 - slot);
        trap = hlsc_tb_top.lead_bus.cmt_trap[slot];
        insn = hlsc_tb_top.lead_bus.cmt_insn[slot];
        if (!trap && insn[6:0] == 7'b0000011) loads++;
        if (seq == port_hold_seq && !trap && insn == INSN_WFI) begin
          if (!resumed && port_hold_wfi_at < 0) port_hold_wfi_at = port_hold_cycle;
          if (resumed && port_hold_replay_wfi_at < 0) port_hold_replay_wfi_at = port_hold_cycle;
        end
        if (seq == port_hold_seq + 1'b1) begin
          if (!resumed && port_hold_next_at < 0) port_hold_next_at = port_hold_cycle;
          if (resumed && port_hold_replay_next_at < 0) port_hold_replay_next_at = port_hold_cycle;
        end
      end

      // The read of E + 1 and its sends on the master
      if (port_hold_wfi_at >= 0 && port_hold_first_ar < 0 && hlsc_tb_top.lead_bus.m_arvalid &&
          hlsc_tb_top.lead_bus.m_araddr == PORT_HOLD_WAKE_ADDR)
        port_hold_first_ar = port_hold_cycle;
      if (resumed && hlsc_tb_top.lead_bus.m_arvalid &&
          hlsc_tb_top.lead_bus.m_araddr == PORT_HOLD_WAKE_ADDR) begin
        if (port_hold_replay_ar < 0) port_hold_replay_ar = port_hold_cycle;
        if (hlsc_tb_top.lead_bus.m_arready && port_hold_replay_ar_at < 0)
          port_hold_replay_ar_at = port_hold_cycle;
      end
      if (hlsc_tb_top.ic.arvalid && hlsc_tb_top.ic.arready &&
          hlsc_tb_top.ic.araddr == PORT_HOLD_WAKE_ADDR) begin
        if (port_hold_wake_sends == 0) port_hold_wake_sent_at = port_hold_cycle;
        port_hold_wake_sends++;
      end

      // Held cycles after the resume
      if (resumed && port_hold_replay_next_at < 0) begin
        settled = port_hold_accepted <= port_hold_loads_before;
        held    = settled && hlsc_tb_top.lead_bus.m_arvalid && !hlsc_tb_top.lead_bus.m_arready &&
                  hlsc_tb_top.lead_bus.m_araddr == PORT_HOLD_WAKE_ADDR &&
                  count == 0 && hlsc_tb_top.lead_bus.fence_en &&
                  hlsc_tb_top.lead_bus.fence_seq == port_hold_seq + 1'b1;
        if (held && port_hold_run_from < 0) port_hold_run_from = port_hold_cycle;
        if (!held && port_hold_run_from >= 0) begin
          port_hold_runs_from.push_back(port_hold_run_from);
          port_hold_runs_to.push_back(port_hold_cycle - 1);
          port_hold_run_from = -1;
        end
        if (hlsc_tb_top.lead_bus.m_arvalid && hlsc_tb_top.lead_bus.m_arready) port_hold_accepted++;
        port_hold_loads_before = port_hold_loads;
        port_hold_loads       += loads;
      end

      // Halt
      halt = hlsc_tb_top.lead_bus.halt_req;
      if (halt && !halt_before && port_hold_halt_rise < 0) port_hold_halt_rise = port_hold_cycle;
      if (!halt && halt_before && port_hold_halt_rise >= 0 && port_hold_halt_fall < 0)
        port_hold_halt_fall = port_hold_cycle;
      halt_before = halt;
    end
  endtask

  // PROGRAM
  function automatic hlsc_tb_asm port_hold_program();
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
    image.li(S1, DEV_BASE);
    image.li(T5, 32'd1 << MSTATUS_MPIE_BIT);
    image.li(T0, 32'd1 << IRQ_CAUSE[0]);
    image.csrw(CSR_MIE, T0);
    image.li(T1, 2000);
    image.label("settle");
    image.addi(T1, T1, -1);
    image.bnez(T1, "settle");

    image.label("pad");
    repeat (PORT_HOLD_PAD) image.addi(A3, A3, 1);
    image.label("reads");
    repeat (PORT_HOLD_READS) begin
      image.lw(A1, S1, int'(DEV_FIFO - DEV_BASE));
      image.add(A2, A2, A1);
    end
    image.label("sleep");
    image.wfi();
    image.lw(A1, S1, int'(PORT_HOLD_WAKE_ADDR - DEV_BASE));
    image.add(A2, A2, A1);
    image.sw(A2, S0, int'(PORT_HOLD_SUM_ADDR - RAM_WINDOW));
    emit_wake_epilogue(image);
    return image;
  endfunction

  // STATUS.REPLAY from the resume until it reads 0
  task automatic port_hold_poll(longint unsigned limit);
    logic [31:0] value;
    longint      start_cycle;
    start_cycle = port_hold_cycle;
    do begin
      reg_read(REG_STATUS, value);
      port_hold_polls.push_back(port_hold_cycle);
      port_hold_poll_values.push_back(value[5]);
    end while (value[5] && port_hold_cycle < start_cycle + limit);
  endtask

  // Last polled cycle with STATUS.REPLAY high, before the first poll that reads it low
  function automatic longint port_hold_replay_last();
    longint last;
    last = -1;
    foreach (port_hold_polls[i]) begin
      if (!port_hold_poll_values[i]) break;
      last = port_hold_polls[i];
    end
    return last;
  endfunction

  // Longest run of held cycles with STATUS.REPLAY high
  function automatic longint port_hold_longest(output longint from, output longint to);
    longint replay_last;
    longint longest;
    replay_last = port_hold_replay_last();
    longest     = 0;
    from        = -1;
    to          = -1;
    foreach (port_hold_runs_from[i]) begin
      longint first;
      longint last;
      first = port_hold_runs_from[i];
      last  = port_hold_runs_to[i] < replay_last ? port_hold_runs_to[i] : replay_last;
      if (last - first + 1 > longest) begin
        longest = last - first + 1;
        from    = first;
        to      = last;
      end
    end
    return longest;
  endfunction

  // TEST
  task automatic test_replay_port_hold_retained(int unsigned latency);
    logic [31:0]     pc;
    logic [31:0]     pad_pc;
    logic [31:0]     reads_pc;
    logic [31:0]     sleep_pc;
    logic [31:0]     value;
    logic [31:0]     sum;
    logic [SEQ_W-1:0] fault_seq;
    longint unsigned start_cycle;
    longint          replay_last;
    longint          longest;
    longint          longest_from;
    longint          longest_to;
    int unsigned     fifo_reads;
    int unsigned     wake_reads;
    port_hold_clear();
    load_program(port_hold_program());
    quiet_irq_lines();
    mem.ar_ready_pct     = 100;
    mem.read_latency_min = 2;
    mem.read_latency_max = 2;
    lead_core.knobs.full_rate();
    lead_core.knobs.read_at_wfi = 1'b1;
    trail_core.knobs.full_rate();
    trail_core.knobs.read_at_wfi = 1'b1;
    start();
    device_region();
    transient_faults();
    resync(latency, MODE_ROLLBACK);
    fork
      watch_port_hold();
    join_none
    raise_line0();

    // Number the records from the pad, which is straight code up to the read of E + 1
    pad_pc      = prog.addr_of("pad");
    reads_pc    = prog.addr_of("reads");
    sleep_pc    = prog.addr_of("sleep");
    start_cycle = tb_cycle;
    pc          = lead_core.state().pc;
    while (!(pc >= pad_pc && pc + 64 <= reads_pc) && tb_cycle < start_cycle + 20000) begin
      cycles(1);
      pc = lead_core.state().pc;
    end
    expect_that(pc >= pad_pc && pc + 64 <= reads_pc, "the lead did not reach the pad before its device reads");
    port_hold_seq = lead_core.next_seq() + SEQ_W'((sleep_pc - pc) / 4);
    fault_seq     = lead_core.next_seq() + SEQ_W'((reads_pc - pc) / 4) - 2'd2;
    trail_core.corrupt_record_at(fault_seq, FLD_PC, 32'h0000_0010);
    port_hold_armed = 1'b1;

    // Before the halt the read of E + 1 waits for a retained entry and is never sent
    start_cycle = tb_cycle;
    while (port_hold_halt_rise < 0 && tb_cycle < start_cycle + 4000) cycles(1);
    expect_that(port_hold_halt_rise >= 0, "no rollback halt after the corrupted record");
    expect_that(port_hold_wfi_at >= 0 && port_hold_first_ar >= port_hold_wfi_at &&
                port_hold_first_ar < port_hold_halt_rise,
                $sformatf("WFI %04x retired in %0d and the read of %04x presented in %0d, the halt rose in %0d",
                          port_hold_seq, port_hold_wfi_at, port_hold_seq + 1'b1, port_hold_first_ar,
                          port_hold_halt_rise));
    expect_that(port_hold_next_at < 0 && port_hold_wake_sends == 0,
                $sformatf("%04x retired in %0d and its read sent %0d times before the halt",
                          port_hold_seq + 1'b1, port_hold_next_at, port_hold_wake_sends));

    // The replay, polled from the resume
    start_cycle = tb_cycle;
    while (port_hold_halt_fall < 0 && tb_cycle < start_cycle + 2000) cycles(1);
    expect_that(port_hold_halt_fall >= 0, "halt_req did not fall after the rollback");
    port_hold_poll(4000);
    start_cycle = tb_cycle;
    while (port_hold_replay_next_at < 0 && tb_cycle < start_cycle + 4000) cycles(1);
    if (port_hold_run_from >= 0) begin
      port_hold_runs_from.push_back(port_hold_run_from);
      port_hold_runs_to.push_back(port_hold_cycle);
      port_hold_run_from = -1;
    end

    // The case: the hold outlasts the idle count with STATUS.REPLAY high
    replay_last = port_hold_replay_last();
    longest     = port_hold_longest(longest_from, longest_to);
    expect_that(longest > PORT_HOLD_IDLE,
                $sformatf("the read of %04x was held at most %0d cycles with STATUS.REPLAY high and every read retired (%0d to %0d), the case needs more than %0d",
                          port_hold_seq + 1'b1, longest, longest_from, longest_to, PORT_HOLD_IDLE));

    // The replay ends with E + 1 and counts no fault
    expect_that(port_hold_replay_next_at >= 0,
                $sformatf("the lead did not retire %04x after the resume", port_hold_seq + 1'b1));
    expect_that(port_hold_replay_next_at >= 0 && replay_last >= port_hold_replay_next_at,
                $sformatf("STATUS.REPLAY last read high in %0d, the replaying lead retired %04x in %0d",
                          replay_last, port_hold_seq + 1'b1, port_hold_replay_next_at));
    expect_that(port_hold_poll_values.size() != 0 && !port_hold_poll_values[$],
                "STATUS.REPLAY still high at the end of the polls");
    reg_read(REG_STAT_REPLAY, value);
    expect_that(value == 0, $sformatf("STAT_REPLAY reads %0d after the replay", value));
    reg_read(REG_BUCKET_BASE + 12'(4 * int'(FSRC_REPLAY)), value);
    expect_that(value == 0, $sformatf("the replay fault counter holds %0d", value));

    wait_lead_at_idle(40000);
    drain(latency);
    read_status();
    check_all_verified(latency);
    check_memory();

    // The device saw each read once
    fifo_reads = 0;
    wake_reads = 0;
    foreach (mem.dev_events[i]) begin
      if (mem.dev_events[i].write) continue;
      if (mem.dev_events[i].addr == DEV_FIFO) fifo_reads++;
      if (mem.dev_events[i].addr == PORT_HOLD_WAKE_ADDR) wake_reads++;
    end
    expect_that(fifo_reads == PORT_HOLD_READS && wake_reads == 1 && port_hold_wake_sends == 1,
                $sformatf("device reads: %0d FIFO pops for %0d loads, the read of %08x seen %0d times and sent %0d times",
                          fifo_reads, PORT_HOLD_READS, PORT_HOLD_WAKE_ADDR, wake_reads,
                          port_hold_wake_sends));
    sum = '0;
    for (int unsigned index = 0; index < PORT_HOLD_READS; index++) sum += FIFO_FIRST + index;
    expect_that(mem.ram_word(PORT_HOLD_SUM_ADDR) == sum,
                $sformatf("sum of the device reads %08x, expected %08x",
                          mem.ram_word(PORT_HOLD_SUM_ADDR), sum));

    expect_first_fault(FSRC_COMPARE);
    expect_that(model_count(N_FIRST_FAULT_SEQ) == fault_seq,
                $sformatf("first fault at %04x, expected at %04x", model_count(N_FIRST_FAULT_SEQ),
                          fault_seq));
    expect_that(model_count(N_FAULTS) == 1 && model_count(N_ROLLBACKS) == 1 &&
                model_count(N_REPLAY_FAULTS) == 0 && model_count(N_FLUSH_WAKES) == 1,
                $sformatf("%0d faults, %0d rollbacks, %0d replay faults and %0d wake events at the flush after one injected fault",
                          model_count(N_FAULTS), model_count(N_ROLLBACKS),
                          model_count(N_REPLAY_FAULTS), model_count(N_FLUSH_WAKES)));
    for (int source = 0; source < NUM_FSRC; source++) begin
      reg_read(REG_BUCKET_BASE + 12'(4 * source), value);
      if (source != int'(FSRC_COMPARE))
        expect_that(value == 0, $sformatf("fault counter %0d holds %0d", source, value));
    end
    expect_that(!safe_state && model_count(N_SAFE) == 0, "safe state entered");

    notes.push_back($sformatf("WFI %04x in %0d, read of %04x presented in %0d, halt %0d to %0d",
                              port_hold_seq, port_hold_wfi_at, port_hold_seq + 1'b1,
                              port_hold_first_ar, port_hold_halt_rise, port_hold_halt_fall));
    notes.push_back($sformatf("replay: WFI %04x in %0d, read of %04x presented in %0d and accepted in %0d, sent in %0d, %04x retired in %0d",
                              port_hold_seq, port_hold_replay_wfi_at, port_hold_seq + 1'b1,
                              port_hold_replay_ar, port_hold_replay_ar_at, port_hold_wake_sent_at,
                              port_hold_seq + 1'b1, port_hold_replay_next_at));
    notes.push_back($sformatf("replay: held %0d cycles with STATUS.REPLAY high and every read retired (%0d to %0d), STATUS.REPLAY last read high in %0d",
                              longest, longest_from, longest_to, replay_last));
    finish(2000);
  endtask

  // DISPATCH
  task automatic run_port_hold_test(string name, output bit known);
    int unsigned latency;
    known = name == "test_replay_port_hold_retained";
    if (!known) return;
    if (!$value$plusargs("LAT=%d", latency)) latency = 256;
    fork test_replay_port_hold_retained(latency); join
  endtask
