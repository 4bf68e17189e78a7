  // READ IN THE CYCLE OF A WFI THAT WAKES AT ONCE
  // Line 0 is enabled in mie and high with mstatus.MIE clear, so the lead wakes at WFI E in
  // the cycle it retires it and presents the read of E + 1 in that cycle. The interconnect
  // answers 60 cycles later. A trailing record three before E is corrupted, so the rollback
  // halts the lead while the read is out, and the replay must wake it at E from the wake
  // event logged at the flush. The NMI kind sleeps in the first NMI handler with a second
  // NMI pending. The lines kind has no fault and raises line 1 just after the read.
  typedef enum int unsigned {
    WAKE_READ_DEVICE,
    WAKE_READ_ORDINARY,
    WAKE_READ_NMI,
    WAKE_READ_LINES
  } wake_read_e;

  localparam logic [31:0] WAKE_READ_DEVICE_ADDR = DEV_BASE + 32'h20;
  localparam int unsigned WAKE_READ_LATENCY = 60;
  localparam int unsigned WAKE_READ_PAD = 48;  // records before the WFI, to place the stall

  // WATCHED CYCLES
  // Counted at every rising edge and sampled before the edge's updates, so that every
  // signal shows the cycle that the edge ends. An APB read that returns holds the count of
  // its access phase.
  longint           wake_read_cycle;
  bit               wake_read_armed;
  logic [SEQ_W-1:0] wake_read_seq;             // E
  logic [31:0]      wake_read_addr;
  longint           wake_read_wfi_at;          // WFI E, first retirement
  longint           wake_read_at;              // first read presented from that cycle on
  logic [IRQ_W-1:0] wake_read_irq_at_read;
  longint           wake_read_next_at;         // E + 1 before the halt
  longint           wake_read_line1_at;        // lead_irq[1] first high after the read
  longint           wake_read_sent_at;         // the read of E + 1 on the master
  longint           wake_read_answer_at;
  int unsigned      wake_read_sends;
  logic [AXI_MID_W-1:0] wake_read_sent_id;
  longint           wake_read_halt_rise;
  longint           wake_read_halt_fall;
  longint           wake_read_replay_wfi_at;   // WFI E and E + 1 after the resume
  longint           wake_read_replay_next_at;
  logic [IRQ_W-1:0] wake_read_replay_lines;    // lead_irq while the replaying lead sleeps at E
  bit               wake_read_replay_nmi;
  logic [IRQ_W-1:0] wake_read_trail_lines;     // trail_irq while the trailing core is at E
  bit               wake_read_trail_nmi;

  function automatic void wake_read_clear();
    wake_read_armed          = 1'b0;
    wake_read_wfi_at         = -1;
    wake_read_at             = -1;
    wake_read_irq_at_read    = '0;
    wake_read_next_at        = -1;
    wake_read_line1_at       = -1;
    wake_read_sent_at        = -1;
    wake_read_answer_at      = -1;
    wake_read_sends          = 0;
    wake_read_sent_id        = '0;
    wake_read_halt_rise      = -1;
    wake_read_halt_fall      = -1;
    wake_read_replay_wfi_at  = -1;
    wake_read_replay_next_at = -1;
    wake_read_replay_lines   = '0;
    wake_read_replay_nmi     = 1'b0;
    wake_read_trail_lines    = '0;
    wake_read_trail_nmi      = 1'b0;
  endfunction

  task automatic watch_wake_read();
    bit halt_before;
    halt_before = 1'b0;
    forever begin
      int unsigned count;
      bit          resumed;
      bit          halt;
      @(posedge clk);
      wake_read_cycle++;
      if (!wake_read_armed) continue;
      resumed = wake_read_halt_fall >= 0;

      // Lead records
      count = int'(hlsc_tb_top.lead_bus.cmt_valid[0]) + int'(hlsc_tb_top.lead_bus.cmt_valid[1]);
      for (int slot = 0; slot < 2; slot++) begin
        logic [SEQ_W-1:0] seq;
        bit               wfi;
        if (!hlsc_tb_top.lead_bus.cmt_valid[slot]) continue;
        seq = lead_core.last_seq() - SEQ_W'(count - 1 - slot);
        wfi = !hlsc_tb_top.lead_bus.cmt_trap[slot] && hlsc_tb_top.lead_bus.cmt_insn[slot] == INSN_WFI;
        if (seq == wake_read_seq && wfi) begin
          if (!resumed && wake_read_wfi_at < 0) wake_read_wfi_at = wake_read_cycle;
          if (resumed && wake_read_replay_wfi_at < 0) wake_read_replay_wfi_at = wake_read_cycle;
        end
        if (seq == wake_read_seq + 1'b1) begin
          if (!resumed && wake_read_next_at < 0) wake_read_next_at = wake_read_cycle;
          if (resumed && wake_read_replay_next_at < 0) wake_read_replay_next_at = wake_read_cycle;
        end
      end

      // Lead read and lines
      if (wake_read_wfi_at >= 0 && wake_read_at < 0 && hlsc_tb_top.lead_bus.m_arvalid) begin
        wake_read_at          = wake_read_cycle;
        wake_read_irq_at_read = hlsc_tb_top.lead_bus.irq;
      end
      if (wake_read_at >= 0 && wake_read_at < wake_read_cycle && wake_read_line1_at < 0 &&
          hlsc_tb_top.lead_bus.irq[1])
        wake_read_line1_at = wake_read_cycle;
      if (resumed && wake_read_replay_wfi_at >= 0 && wake_read_replay_next_at < 0) begin
        wake_read_replay_lines |= hlsc_tb_top.lead_bus.irq;
        wake_read_replay_nmi   |= hlsc_tb_top.lead_bus.nmi;
      end
      if (trail_core.last_seq() == wake_read_seq) begin
        wake_read_trail_lines |= hlsc_tb_top.trail_bus.irq;
        wake_read_trail_nmi   |= hlsc_tb_top.trail_bus.nmi;
      end

      // The read on the master
      if (hlsc_tb_top.ic.arvalid && hlsc_tb_top.ic.arready &&
          hlsc_tb_top.ic.araddr == wake_read_addr) begin
        if (wake_read_sends == 0) begin
          wake_read_sent_at = wake_read_cycle;
          wake_read_sent_id = hlsc_tb_top.ic.arid;
        end
        wake_read_sends++;
      end
      if (wake_read_sent_at >= 0 && wake_read_answer_at < 0 && hlsc_tb_top.ic.rvalid &&
          hlsc_tb_top.ic.rready && hlsc_tb_top.ic.rid == wake_read_sent_id)
        wake_read_answer_at = wake_read_cycle;

      // Halt
      halt = hlsc_tb_top.lead_bus.halt_req;
      if (halt && !halt_before && wake_read_halt_rise < 0) wake_read_halt_rise = wake_read_cycle;
      if (!halt && halt_before && wake_read_halt_fall < 0) wake_read_halt_fall = wake_read_cycle;
      halt_before = halt;
    end
  endtask

  // PROGRAM
  function automatic void emit_wake_read(hlsc_tb_asm image, wake_read_e kind);
    image.label("pad");
    repeat (WAKE_READ_PAD) image.addi(A3, A3, 1);
    image.label("sleep");
    image.wfi();
    if (kind == WAKE_READ_ORDINARY) image.lw(A1, S5, 0);
    else image.lw(A1, S1, int'(WAKE_READ_DEVICE_ADDR - DEV_BASE));
    image.add(A2, A2, A1);
    image.sw(A2, S0, 8);
  endfunction

  // The NMI handler counts its runs, and its first run spins before the WFI
  function automatic hlsc_tb_asm wake_read_program(wake_read_e kind);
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
    if (kind == WAKE_READ_NMI) begin
      image.li(T4, 1);
      image.bne(S4, T4, "trap_out");
      image.li(T6, 100);
      image.label("trap_wait");
      image.addi(T6, T6, -1);
      image.bnez(T6, "trap_wait");
      emit_wake_read(image, kind);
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
    image.li(S1, DEV_BASE);
    image.li(S5, LOAD_WINDOW);
    image.li(S6, NMI_RUNS);
    image.li(S4, 0);
    image.li(T5, 32'd1 << MSTATUS_MPIE_BIT);
    image.li(T0, 32'd1 << IRQ_CAUSE[0]);
    image.csrw(CSR_MIE, T0);
    image.li(T1, 2000);
    image.label("settle");
    image.addi(T1, T1, -1);
    image.bnez(T1, "settle");
    if (kind != WAKE_READ_NMI) emit_wake_read(image, kind);
    emit_wake_epilogue(image);
    return image;
  endfunction

  // STATUS.REPLAY AGAINST THE TABLE
  // The replay ends with record E + 1 of the wake event logged at the flush, so the bit
  // reads 1 from the resume to t + 3 and 0 from t + 4, t being the lead cycle of E + 1.
  longint wake_read_polls[$];
  bit     wake_read_poll_values[$];

  task automatic poll_replay(longint unsigned limit);
    logic [31:0] value;
    longint      start_cycle;
    start_cycle = wake_read_cycle;
    do begin
      reg_read(REG_STATUS, value);
      // The read returns at the edge after its access phase, whose value it carries
      wake_read_polls.push_back(wake_read_cycle - 1);
      wake_read_poll_values.push_back(value[5]);
    end while (value[5] && wake_read_cycle < start_cycle + limit);
  endtask

  function automatic void check_replay_end();
    longint fall;
    expect_that(wake_read_replay_next_at >= 0,
                $sformatf("the lead did not retire %04x, the record after WFI %04x, after the resume",
                          wake_read_seq + 1'b1, wake_read_seq));
    expect_that(wake_read_poll_values.size() != 0 && !wake_read_poll_values[$],
                $sformatf("STATUS.REPLAY still high in cycle %0d, %0d cycles after the resume",
                          wake_read_polls.size() != 0 ? wake_read_polls[$] : -1,
                          wake_read_polls.size() != 0 ? wake_read_polls[$] - wake_read_halt_fall
                                                      : -1));
    if (wake_read_replay_next_at < 0) return;
    fall = wake_read_replay_next_at + 4;
    foreach (wake_read_polls[i]) begin
      bit expected;
      if (wake_read_polls[i] <= wake_read_halt_fall) continue;
      expected = wake_read_polls[i] < fall;
      if (wake_read_poll_values[i] != expected) begin
        expect_that(1'b0, $sformatf("STATUS.REPLAY %0d in cycle %0d, record %04x retired in %0d, expected to fall in %0d",
                                    wake_read_poll_values[i], wake_read_polls[i],
                                    wake_read_seq + 1'b1, wake_read_replay_next_at, fall));
        break;
      end
    end
  endfunction

  // LAST_EVENT shows the wake event at E
  task automatic expect_last_wake(logic [IRQ_W-1:0] lines, string when);
    logic [31:0] value;
    logic [31:0] expected;
    reg_read(REG_LAST_EVENT, value);
    expected = {1'b1, 2'b00, 5'(lines), 6'd0, 2'd2, 16'(wake_read_seq)};
    expect_that(value == expected,
                $sformatf("LAST_EVENT %08x %s, expected %08x (wake at %04x, lines %05b)", value,
                          when, expected, wake_read_seq, lines));
  endtask

  // TEST
  task automatic test_wake_read(wake_read_e kind, int unsigned latency);
    hlsc_tb_irq_knobs irq;
    logic [31:0]      pc;
    logic [31:0]      pad_pc;
    logic [31:0]      sleep_pc;
    logic [IRQ_W-1:0] lines;
    longint unsigned  start_cycle;
    int unsigned      device_reads;
    bit               rollback;
    rollback = kind != WAKE_READ_LINES;
    lines    = kind == WAKE_READ_NMI ? '0 : IRQ_W'(1);
    wake_read_clear();
    wake_read_addr = kind == WAKE_READ_ORDINARY ? LOAD_WINDOW : WAKE_READ_DEVICE_ADDR;
    load_program(wake_read_program(kind));
    if (!rollback) hlsc_ref_expect_no_faults(1);
    quiet_irq_lines();
    irq = get_irq_knobs();
    mem.ar_ready_pct     = 100;
    mem.read_latency_min = WAKE_READ_LATENCY;
    mem.read_latency_max = WAKE_READ_LATENCY;
    lead_core.knobs.full_rate();
    lead_core.knobs.read_at_wfi = 1'b1;
    trail_core.knobs.full_rate();
    trail_core.knobs.read_at_wfi = 1'b1;

    // Behind the lead by L - 3 cycles, the fault comes while the read is out
    if (rollback) trail_core.pace_behind(lead_core, latency - 3);
    start();
    device_region();
    if (rollback) transient_faults();
    resync(latency, MODE_ROLLBACK);
    fork
      watch_wake_read();
    join_none
    if (kind == WAKE_READ_NMI) begin
      wait_records(model_count(N_LEAD_RECORDS) + 200, 20000);
      send_nmi();
      wait_lead_nmi_traps(1, 2000);
      send_nmi();
    end else begin
      raise_line0();
    end

    // Slot 0 for the WFI: one cycle without retirement after the record before it
    pad_pc      = prog.addr_of("pad");
    sleep_pc    = prog.addr_of("sleep");
    start_cycle = tb_cycle;
    pc          = lead_core.state().pc;
    while (!(pc >= pad_pc && pc + 16 <= sleep_pc) && tb_cycle < start_cycle + 20000) begin
      cycles(1);
      pc = lead_core.state().pc;
    end
    expect_that(pc >= pad_pc && pc + 16 <= sleep_pc, "the lead did not reach the records before its WFI");
    wake_read_seq = lead_core.next_seq() + SEQ_W'((sleep_pc - pc) / 4);
    lead_core.stall_after(wake_read_seq - 1'b1, 1);
    if (rollback) trail_core.corrupt_record_at(wake_read_seq - 3'd3, FLD_PC, 32'h0000_0010);
    wake_read_armed = 1'b1;

    // The case: the read of E + 1 in the cycle of WFI E
    start_cycle = tb_cycle;
    while (wake_read_at < 0 && tb_cycle < start_cycle + 2000) cycles(1);
    if (kind == WAKE_READ_LINES) irq.lines = 4'b0011;
    expect_that(wake_read_wfi_at >= 0, $sformatf("the lead did not retire WFI %04x", wake_read_seq));
    expect_that(wake_read_at >= 0 && wake_read_at == wake_read_wfi_at,
                $sformatf("the lead presented the read of %04x in cycle %0d, WFI %04x retired in %0d, the case needs one cycle",
                          wake_read_seq + 1'b1, wake_read_at, wake_read_seq, wake_read_wfi_at));
    expect_that(wake_read_irq_at_read == lines,
                $sformatf("lead_irq %05b in the cycle of the WFI, expected %05b",
                          wake_read_irq_at_read, lines));

    if (rollback) begin
      // Halt while the read is out
      start_cycle = tb_cycle;
      while (wake_read_halt_rise < 0 && tb_cycle < start_cycle + 2000) cycles(1);
      trail_core.pace_behind(lead_core, 0);
      expect_that(wake_read_halt_rise >= 0, "no rollback halt after the corrupted record");
      expect_that(wake_read_next_at < 0,
                  $sformatf("the lead retired %04x in cycle %0d, before the halt", wake_read_seq + 1'b1,
                            wake_read_next_at));
      expect_that(wake_read_sent_at >= 0 && wake_read_sent_at < wake_read_halt_rise &&
                  (wake_read_answer_at < 0 || wake_read_answer_at > wake_read_halt_rise),
                  $sformatf("read of %08x sent in %0d and answered in %0d, the halt rose in %0d",
                            wake_read_addr, wake_read_sent_at, wake_read_answer_at,
                            wake_read_halt_rise));

      // The flush logs the wake event, and the replay wakes the lead from it
      start_cycle = tb_cycle;
      while (wake_read_halt_fall < 0 && tb_cycle < start_cycle + 2000) cycles(1);
      expect_that(wake_read_halt_fall >= 0, "halt_req did not fall after the rollback");
      expect_last_wake(lines, "after the resume");
      poll_replay(3000);
      start_cycle = tb_cycle;
      while (wake_read_replay_next_at < 0 && tb_cycle < start_cycle + 2000) cycles(1);
      check_replay_end();
      expect_that(wake_read_replay_wfi_at >= 0 && wake_read_replay_next_at > wake_read_replay_wfi_at,
                  $sformatf("the replaying lead retired WFI %04x in %0d and %04x in %0d", wake_read_seq,
                            wake_read_replay_wfi_at, wake_read_seq + 1'b1,
                            wake_read_replay_next_at));
      if (kind == WAKE_READ_NMI)
        expect_that(wake_read_replay_nmi && wake_read_trail_nmi,
                    $sformatf("NMI of the wake event: lead_nmi %0b at the replayed WFI, trail_nmi %0b at the trailing WFI",
                              wake_read_replay_nmi, wake_read_trail_nmi));
      else
        expect_that(wake_read_replay_lines == lines,
                    $sformatf("lead_irq %05b at the replayed WFI, expected %05b",
                              wake_read_replay_lines, lines));
    end else begin
      // A line after the read takes no part in the wake
      start_cycle = tb_cycle;
      while (wake_read_next_at < 0 && tb_cycle < start_cycle + 2000) cycles(1);
      expect_that(wake_read_line1_at > wake_read_at && wake_read_line1_at < wake_read_next_at,
                  $sformatf("lead_irq[1] rose in %0d, the read came in %0d and %04x retired in %0d",
                            wake_read_line1_at, wake_read_at, wake_read_seq + 1'b1,
                            wake_read_next_at));
      cycles(8);
      expect_last_wake(lines, $sformatf("after %04x retired", wake_read_seq + 1'b1));
    end

    wait_lead_at_idle(20000);
    if (kind != WAKE_READ_NMI)
      expect_that(wake_read_trail_lines == lines,
                  $sformatf("trail_irq %05b after the trailing WFI %04x, expected %05b",
                            wake_read_trail_lines, wake_read_seq, lines));
    drain(latency);
    read_status();
    check_all_verified(latency);
    check_memory();
    // The second NMI is taken after the handler's MRET and logs the last event
    if (kind == WAKE_READ_NMI) check_nmi_runs(2);
    else expect_last_wake(lines, "at the end");

    // The device sees the read once, and an ordinary read is sent again in the replay
    device_reads = 0;
    foreach (mem.dev_events[i])
      if (!mem.dev_events[i].write && mem.dev_events[i].addr == WAKE_READ_DEVICE_ADDR)
        device_reads++;
    if (kind == WAKE_READ_ORDINARY)
      expect_that(wake_read_sends == 2,
                  $sformatf("read of %08x sent %0d times, once and once in the replay expected",
                            wake_read_addr, wake_read_sends));
    else
      expect_that(device_reads == 1 && wake_read_sends == 1,
                  $sformatf("device read of %08x seen %0d times, sent %0d times, expected once",
                            WAKE_READ_DEVICE_ADDR, device_reads, wake_read_sends));

    if (rollback) begin
      logic [31:0] value;
      expect_first_fault(FSRC_COMPARE);
      expect_that(model_count(N_FIRST_FAULT_SEQ) == wake_read_seq - 3'd3,
                  $sformatf("first fault at %04x, expected at %04x", model_count(N_FIRST_FAULT_SEQ),
                            wake_read_seq - 3'd3));
      expect_that(model_count(N_FAULTS) == 1 && model_count(N_ROLLBACKS) == 1 &&
                  model_count(N_REPLAY_FAULTS) == 0 && !safe_state,
                  $sformatf("%0d faults, %0d rollbacks, %0d replay faults, safe state %0b after one injected fault",
                            model_count(N_FAULTS), model_count(N_ROLLBACKS),
                            model_count(N_REPLAY_FAULTS), safe_state));
      expect_that(model_count(N_FLUSH_WAKES) == 1 && model_count(N_FLUSH_WAKES_LEAD) == 1 &&
                  model_count(N_FLUSH_WAKES_TRAIL) == 1,
                  $sformatf("the model saw %0d wake events at the flush, taken %0d times by the lead and %0d by the trailing core",
                            model_count(N_FLUSH_WAKES), model_count(N_FLUSH_WAKES_LEAD),
                            model_count(N_FLUSH_WAKES_TRAIL)));
      for (int source = 0; source < NUM_FSRC; source++) begin
        reg_read(REG_BUCKET_BASE + 12'(4 * source), value);
        if (source != int'(FSRC_COMPARE))
          expect_that(value == 0, $sformatf("fault counter %0d holds %0d", source, value));
      end
    end else begin
      expect_clean_status();
      expect_no_fault();
    end
    notes.push_back($sformatf("WFI %04x and read in %0d, sent %0d, answered %0d, halt %0d to %0d",
                              wake_read_seq, wake_read_at, wake_read_sent_at, wake_read_answer_at,
                              wake_read_halt_rise, wake_read_halt_fall));
    if (rollback)
      notes.push_back($sformatf("replay: WFI %04x in %0d, %04x in %0d, %0d STATUS reads, the last in %0d shows REPLAY %0d",
                                wake_read_seq, wake_read_replay_wfi_at, wake_read_seq + 1'b1,
                                wake_read_replay_next_at, wake_read_polls.size(),
                                wake_read_polls.size() != 0 ? wake_read_polls[$] : -1,
                                wake_read_poll_values.size() != 0 ? wake_read_poll_values[$] : 1'b1));
    finish(500);
  endtask

  // DISPATCH
  task automatic run_wake_read_test(string name, output bit known);
    string       kind_name;
    int unsigned latency;
    wake_read_e  kind;
    known = name == "test_wake_read";
    if (!known) return;
    if (!$value$plusargs("KIND=%s", kind_name)) kind_name = "device";
    if (!$value$plusargs("LAT=%d", latency)) latency = 40;
    case (kind_name)
      "ordinary": kind = WAKE_READ_ORDINARY;
      "nmi":      kind = WAKE_READ_NMI;
      "lines":    kind = WAKE_READ_LINES;
      default:    kind = WAKE_READ_DEVICE;
    endcase
    fork test_wake_read(kind, latency); join
  endtask
