  // REPLAYING LEAD HELD AT ARREADY BY ORPHANS
  // Record X is corrupted on the trailing core in its first two executions. The first run
  // of the path reads A1 to A8 from a fast interconnect, sets mstatus.MIE with line 0 high
  // and takes the IRQ, whose handler sends B1 to B8 to a slow one. Both rollbacks come while
  // eight reads are out, so the lead resumes with 16 orphans, its read of A1 is refused and
  // the logged event alone holds its fence. The subsystem holds that lead, so its replay
  // must not end by the idle count.
  localparam logic [31:0] ORPHAN_A_WINDOW  = RAM_BASE + 32'h5000;  // s5, main path
  localparam logic [31:0] ORPHAN_B_WINDOW  = RAM_BASE + 32'h5100;  // s6, handler
  localparam int unsigned ORPHAN_PAD       = 48;
  localparam int unsigned ORPHAN_FAST_READ = 3;
  localparam int unsigned ORPHAN_IDLE_END  = 64;
  localparam reg_e ORPHAN_A_REGS[8] = '{A0, A1, A2, A3, A4, A5, A6, A7};
  localparam reg_e ORPHAN_B_REGS[8] = '{S7, S8, S9, S10, S11, T3, T4, T6};

  // PROGRAM
  function automatic hlsc_tb_asm orphan_hold_program();
    hlsc_tb_asm image;
    image = new();
    image.org(IMAGE_BASE);
    image.j("init");
    image.org(TRAP_VECTOR);
    image.label("trap");
    foreach (ORPHAN_B_REGS[i]) image.lw(ORPHAN_B_REGS[i], S6, 4 * i);
    image.csrc(CSR_MSTATUS, T5);
    image.mret();

    image.label("init");
    image.la(T0, "trap");
    image.csrw(CSR_MTVEC, T0);
    image.li(S0, RAM_WINDOW);
    image.li(S5, ORPHAN_A_WINDOW);
    image.li(S6, ORPHAN_B_WINDOW);
    image.li(T5, 32'd1 << MSTATUS_MPIE_BIT);
    image.li(T0, 32'd1 << IRQ_CAUSE[0]);
    image.csrw(CSR_MIE, T0);
    image.li(T1, 400);
    image.label("settle");
    image.addi(T1, T1, -1);
    image.bnez(T1, "settle");

    image.label("pad");
    repeat (ORPHAN_PAD) image.addi(T2, T2, 1);
    image.label("corrupt");
    image.addi(T2, T2, 1);
    image.addi(T2, T2, 1);
    image.label("loads");
    foreach (ORPHAN_A_REGS[i]) image.lw(ORPHAN_A_REGS[i], S5, 4 * i);
    repeat (3) image.addi(T2, T2, 1);
    image.label("enable");
    image.csrrsi(ZERO, CSR_MSTATUS, 5'd8);

    foreach (ORPHAN_A_REGS[i]) image.add(T2, T2, ORPHAN_A_REGS[i]);
    foreach (ORPHAN_B_REGS[i]) image.add(T2, T2, ORPHAN_B_REGS[i]);
    image.sw(T2, S0, 0);
    emit_wake_epilogue(image);
    return image;
  endfunction

  // WATCHED CYCLES
  // Counted at every rising edge from the ports, before the edge's updates. Execution 0 is
  // the first run of the path, and each fall of halt_req starts the next.
  longint           orphan_cycle;
  bit               orphan_armed;
  logic [SEQ_W-1:0] orphan_next_seq;
  logic [SEQ_W-1:0] orphan_x_seq;
  logic [SEQ_W-1:0] orphan_s_seq;
  bit               orphan_s_known;
  logic [31:0]      orphan_a1_addr;
  int               orphan_exec;
  longint           orphan_x_at[3];
  longint           orphan_trap_at[3];
  longint           orphan_rise[$];
  longint           orphan_fall[$];
  int               orphan_master_open;       // lead reads sent on the master, not answered
  int               orphan_open_at_rise[$];
  longint           orphan_refuse_from;       // first cycle of the read refused after the resume
  longint           orphan_refuse_to;         // its AR handshake
  logic [31:0]      orphan_refuse_addr;
  int               orphan_refuse_fence_off;  // of the first 65, cycles not held by the event alone
  int               orphan_reads_at_resume;   // lead reads accepted before that refusal
  longint           orphan_status_at[$];
  bit               orphan_status_replay[$];

  function automatic void orphan_clear();
    orphan_cycle            = 0;
    orphan_armed            = 1'b0;
    orphan_next_seq         = '0;
    orphan_s_known          = 1'b0;
    orphan_exec             = 0;
    orphan_x_at             = '{-1, -1, -1};
    orphan_trap_at          = '{-1, -1, -1};
    orphan_master_open      = 0;
    orphan_refuse_from      = -1;
    orphan_refuse_to        = -1;
    orphan_refuse_addr      = '0;
    orphan_refuse_fence_off = 0;
    orphan_reads_at_resume  = 0;
  endfunction

  task automatic watch_orphan_hold();
    bit halt_before;
    halt_before = 1'b0;
    forever begin
      logic [SEQ_W-1:0] lead_last;
      bit               halt;
      @(posedge clk);
      orphan_cycle++;
      if (rst_n !== 1'b1) continue;
      lead_last = orphan_next_seq - 1'b1;

      // Halts, with the lead reads still out on the master at each rise. A core can retire
      // in the cycle halt_req falls, which belongs to the next execution.
      halt = hlsc_tb_top.lead_bus.halt_req;
      if (halt && !halt_before) begin
        orphan_rise.push_back(orphan_cycle);
        orphan_open_at_rise.push_back(orphan_master_open);
      end
      if (!halt && halt_before) begin
        orphan_fall.push_back(orphan_cycle);
        if (orphan_exec < 2) orphan_exec++;
      end
      halt_before = halt;
      if (hlsc_tb_top.ic.arvalid && hlsc_tb_top.ic.arready && !hlsc_tb_top.ic.arid[AXI_MID_W-1])
        orphan_master_open++;
      if (hlsc_tb_top.ic.rvalid && hlsc_tb_top.ic.rready && hlsc_tb_top.ic.rlast &&
          !hlsc_tb_top.ic.rid[AXI_MID_W-1])
        orphan_master_open--;

      // Lead records and state loads
      for (int slot = 0; slot < 2; slot++) begin
        logic [SEQ_W-1:0] seq;
        bit               irq_trap;
        if (!hlsc_tb_top.lead_bus.cmt_valid[slot]) continue;
        seq      = orphan_next_seq;
        irq_trap = hlsc_tb_top.lead_bus.cmt_trap[slot] &&
                   hlsc_tb_top.lead_bus.cmt_cause[slot] == {1'b1, 26'd0, IRQ_CAUSE[0]};
        orphan_next_seq++;
        if (!orphan_armed) continue;
        if (seq == orphan_x_seq && orphan_x_at[orphan_exec] < 0)
          orphan_x_at[orphan_exec] = orphan_cycle;
        if (irq_trap && orphan_exec == 0 && !orphan_s_known) begin
          orphan_s_seq   = seq - 1'b1;
          orphan_s_known = 1'b1;
        end
        if (irq_trap && orphan_s_known && seq == orphan_s_seq + 1'b1 &&
            orphan_trap_at[orphan_exec] < 0)
          orphan_trap_at[orphan_exec] = orphan_cycle;
      end
      for (int slot = 0; slot < 2; slot++)
        if (hlsc_tb_top.lead_bus.sl_valid[slot] && hlsc_tb_top.lead_bus.sl_idx[slot] == SL_SEQ)
          orphan_next_seq = hlsc_tb_top.lead_bus.sl_data[slot][SEQ_W-1:0];

      // The first read after the second resume
      if (orphan_armed && orphan_fall.size() >= 2 && orphan_refuse_to < 0 &&
          hlsc_tb_top.lead_bus.m_arvalid) begin
        if (hlsc_tb_top.lead_bus.m_arready) begin
          if (orphan_refuse_from < 0) orphan_reads_at_resume++;
          else orphan_refuse_to = orphan_cycle;
        end else begin
          if (orphan_refuse_from < 0) begin
            orphan_refuse_from = orphan_cycle;
            orphan_refuse_addr = hlsc_tb_top.lead_bus.m_araddr;
          end
          if (orphan_cycle <= orphan_refuse_from + ORPHAN_IDLE_END &&
              !(orphan_s_known && hlsc_tb_top.lead_bus.fence_en &&
                hlsc_tb_top.lead_bus.fence_seq == orphan_s_seq &&
                lead_last == orphan_x_seq + 1'b1 && !halt))
            orphan_refuse_fence_off++;
        end
      end

      // STATUS reads, stamped with their access phase
      if (apb.psel && apb.penable && apb.pready && !apb.pwrite && apb.paddr == REG_STATUS) begin
        orphan_status_at.push_back(orphan_cycle);
        orphan_status_replay.push_back(apb.prdata[5]);
      end
    end
  endtask

  // THE HELD LEAD
  // The refusal lasts more than 64 cycles, STATUS.REPLAY reads 1 through the first 65 of
  // them, no read of the replaying lead is open, and the fence stands at S of the event.
  function automatic bit orphan_case_reached();
    longint refused;
    longint first_poll;
    longint last_poll;
    int     low_polls;
    bit     reached;
    refused    = orphan_refuse_to >= 0 ? orphan_refuse_to - orphan_refuse_from : -1;
    first_poll = -1;
    last_poll  = -1;
    low_polls  = 0;
    foreach (orphan_status_at[i]) begin
      if (orphan_refuse_from < 0 || orphan_status_at[i] < orphan_refuse_from ||
          orphan_status_at[i] > orphan_refuse_from + ORPHAN_IDLE_END)
        continue;
      if (first_poll < 0) first_poll = orphan_status_at[i];
      last_poll = orphan_status_at[i];
      if (!orphan_status_replay[i]) low_polls++;
    end
    reached = 1'b1;
    if (orphan_open_at_rise.size() < 2 || orphan_open_at_rise[0] != 8 ||
        orphan_open_at_rise[1] != 16) begin
      expect_that(1'b0, $sformatf("lead reads out on the master at the halts %p, expected 8 and 16",
                                  orphan_open_at_rise));
      reached = 1'b0;
    end
    if (orphan_refuse_from < 0 || orphan_refuse_addr != orphan_a1_addr ||
        orphan_reads_at_resume != 0) begin
      expect_that(1'b0, $sformatf("after the second resume %0d lead reads were accepted before a refusal, the first refused read was of %08x, expected %08x",
                                  orphan_reads_at_resume, orphan_refuse_addr, orphan_a1_addr));
      reached = 1'b0;
    end
    if (orphan_refuse_from >= 0 && refused < 0) begin
      expect_that(1'b0, $sformatf("the read of %08x refused from %0d was never accepted",
                                  orphan_refuse_addr, orphan_refuse_from));
      reached = 1'b0;
    end else if (refused <= ORPHAN_IDLE_END) begin
      expect_that(1'b0, $sformatf("the read of %08x was refused from %0d for %0d cycles, the case needs more than %0d",
                                  orphan_refuse_addr, orphan_refuse_from, refused,
                                  ORPHAN_IDLE_END));
      reached = 1'b0;
    end
    if (orphan_refuse_fence_off != 0) begin
      expect_that(1'b0, $sformatf("%0d of the first refused cycles with the lead fence off %04x or lead_last off %04x",
                                  orphan_refuse_fence_off, orphan_s_seq, orphan_x_seq + 1'b1));
      reached = 1'b0;
    end
    if (first_poll < 0 || first_poll > orphan_refuse_from + 3 ||
        last_poll < orphan_refuse_from + ORPHAN_IDLE_END - 3 || low_polls != 0) begin
      expect_that(1'b0, $sformatf("STATUS reads from %0d to %0d, %0d with REPLAY low, over refused cycles %0d to %0d",
                                  first_poll, last_poll, low_polls, orphan_refuse_from,
                                  orphan_refuse_from + ORPHAN_IDLE_END));
      reached = 1'b0;
    end
    return reached;
  endfunction

  // The replay ends with the logged event, and STATUS.REPLAY reads 1 until then
  function automatic void orphan_check_replay_end();
    longint fall;
    int     early;
    fall  = orphan_fall.size() >= 2 ? orphan_fall[1] : -1;
    early = 0;
    foreach (orphan_status_at[i])
      if (orphan_status_at[i] > fall && orphan_status_at[i] <= orphan_trap_at[2] &&
          !orphan_status_replay[i])
        early++;
    expect_that(orphan_trap_at[2] >= 0,
                $sformatf("the replaying lead did not take the IRQ at %04x after the second resume",
                          orphan_s_seq + 1'b1));
    expect_that(early == 0, $sformatf("%0d STATUS reads show REPLAY low before the lead took the logged IRQ",
                                      early));
    expect_that(orphan_status_replay.size() != 0 && !orphan_status_replay[$] &&
                orphan_status_at[$] > orphan_trap_at[2],
                "STATUS.REPLAY did not fall after the lead took the logged IRQ");
  endfunction

  // TEST
  task automatic test_replay_orphan_hold(int unsigned read_latency, int unsigned replay_thresh);
    hlsc_tb_irq_knobs irq;
    logic [31:0]      pc;
    logic [31:0]      pad_pc;
    logic [31:0]      corrupt_pc;
    logic [31:0]      value;
    logic [31:0]      replays_before;
    longint unsigned  at;
    longint unsigned  start_cycle;
    bit               reached;
    orphan_clear();
    load_program(orphan_hold_program());
    quiet_irq_lines();
    irq = get_irq_knobs();
    mem.ar_ready_pct     = 100;
    mem.reads_max        = 32;
    mem.read_latency_min = ORPHAN_FAST_READ;
    mem.read_latency_max = ORPHAN_FAST_READ;
    lead_core.knobs.full_rate();
    lead_core.knobs.reads_max = 8;
    trail_core.knobs.full_rate();
    trail_core.knobs.reads_max = 8;
    orphan_a1_addr = ORPHAN_A_WINDOW;
    fork
      watch_orphan_hold();
    join_none
    start();
    if (replay_thresh != 0) reg_write(REG_THRESH_BASE + 12'(4 * FSRC_REPLAY), replay_thresh);
    irq.lines           = 4'b0001;
    irq.raise_per_mille = 1000;

    // Number X from a lead inside the pad, ahead of the trailing core
    pad_pc      = prog.addr_of("pad");
    corrupt_pc  = prog.addr_of("corrupt");
    start_cycle = tb_cycle;
    pc          = lead_core.state().pc;
    while (!(pc >= pad_pc && pc + 32 <= corrupt_pc) && tb_cycle < start_cycle + 20000) begin
      cycles(1);
      pc = lead_core.state().pc;
    end
    expect_that(pc >= pad_pc && pc + 32 <= corrupt_pc, "the lead did not reach the pad");
    orphan_x_seq = lead_core.next_seq() + SEQ_W'((corrupt_pc - pc) / 4);
    trail_core.corrupt_record_at(orphan_x_seq, FLD_PC, 32'h0000_0010);
    trail_core.corrupt_record_at(orphan_x_seq, FLD_PC, 32'h0000_0010);
    orphan_armed = 1'b1;

    // Slow reads once A8 has retired, so that B1 to B8 and every later read are slow
    start_cycle = tb_cycle;
    while (!lead_core.retired_in(orphan_x_seq + 4'd9, at) && tb_cycle < start_cycle + 2000)
      cycles(1);
    expect_that(lead_core.retired_in(orphan_x_seq + 4'd9, at),
                $sformatf("the lead did not retire A8 (%04x)", orphan_x_seq + 4'd9));
    mem.read_latency_min = read_latency;
    mem.read_latency_max = read_latency;

    // First rollback, with the IRQ event at S logged and B1 to B8 out
    start_cycle = tb_cycle;
    while (orphan_rise.size() < 1 && tb_cycle < start_cycle + 2000) cycles(1);
    expect_that(orphan_s_known && orphan_trap_at[0] >= 0,
                "the lead took no IRQ before the first rollback");
    reg_read(REG_LAST_EVENT, value);
    expect_that(value == {1'b1, 2'b00, 5'b00001, 6'd0, 2'd0, 16'(orphan_s_seq)},
                $sformatf("LAST_EVENT %08x, expected the IRQ on line 0 at %04x", value,
                          orphan_s_seq));

    // Second rollback. The first-fault record is cleared, so that any later fault shows.
    start_cycle = tb_cycle;
    while (orphan_rise.size() < 2 && tb_cycle < start_cycle + 4000) cycles(1);
    expect_that(orphan_rise.size() >= 2, "no second rollback");
    reg_read(REG_FF_INFO, value);
    expect_that(value[31] && value[26:24] == FSRC_COMPARE && value[15:0] == orphan_x_seq,
                $sformatf("FF_INFO %08x at the second rollback, expected a compare fault at %04x",
                          value, orphan_x_seq));
    reg_read(REG_STAT_REPLAY, replays_before);
    reg_write(REG_IRQ_STATUS, 32'h1);

    // STATUS.REPLAY from the resume, through the held read and the rest of the replay
    start_cycle = tb_cycle;
    while (orphan_fall.size() < 2 && tb_cycle < start_cycle + 2000) cycles(1);
    expect_that(orphan_fall.size() >= 2, "halt_req did not fall after the second rollback");
    if (orphan_fall.size() >= 2)
      do reg_read(REG_STATUS, value);
      while ((value[5] || orphan_cycle < orphan_fall[1] + 8) &&
             tb_cycle < start_cycle + 4 * read_latency + 4000);
    while (orphan_refuse_from >= 0 && orphan_refuse_to < 0 &&
           tb_cycle < start_cycle + 4 * read_latency + 4000)
      cycles(1);
    reached = orphan_case_reached();
    orphan_check_replay_end();

    wait_lead_at_idle(8 * read_latency + 20000);
    drain(64);
    read_status();
    check_all_verified(64);
    check_memory();
    reg_read(REG_STAT_REPLAY, value);
    expect_that(value == replays_before, $sformatf("STAT_REPLAY went from %0d to %0d",
                                                   replays_before, value));
    reg_read(REG_BUCKET_BASE + 12'(4 * FSRC_REPLAY), value);
    expect_that(value == 0, $sformatf("replay fault counter holds %0d", value));
    reg_read(REG_FF_INFO, value);
    expect_that(!value[31], $sformatf("FF_INFO %08x, a fault after the second rollback", value));
    reg_read(REG_STATUS, value);
    expect_that(!value[2] && !value[5] && safe_state === 1'b0,
                $sformatf("STATUS %08x and safe_state %0b at the end", value, safe_state));
    expect_that(model_count(N_ROLLBACKS) == 2 && model_count(N_FAULTS) == 2 &&
                model_count(N_REPLAY_FAULTS) == 0,
                $sformatf("%0d rollbacks, %0d faults and %0d replay faults, expected 2, 2 and 0",
                          model_count(N_ROLLBACKS), model_count(N_FAULTS),
                          model_count(N_REPLAY_FAULTS)));
    notes.push_back($sformatf("X %04x retired in %p, IRQ at S %04x taken in %p, halts %p to %p",
                              orphan_x_seq, orphan_x_at, orphan_s_seq, orphan_trap_at,
                              orphan_rise, orphan_fall));
    notes.push_back($sformatf("reads out on the master at the halts %p, read of %08x refused from %0d to %0d, case %sreached",
                              orphan_open_at_rise, orphan_refuse_addr, orphan_refuse_from,
                              orphan_refuse_to, reached ? "" : "not "));
    finish(500);
  endtask

  // DISPATCH
  task automatic run_orphan_test(string name, output bit known);
    int unsigned read_latency;
    int unsigned replay_thresh;
    known = name == "test_replay_orphan_hold";
    if (!known) return;
    if (!$value$plusargs("READ_LATENCY=%d", read_latency)) read_latency = 300;
    if (!$value$plusargs("REPLAY_THRESH=%d", replay_thresh)) replay_thresh = 0;
    fork test_replay_orphan_hold(read_latency, replay_thresh); join
  endtask
