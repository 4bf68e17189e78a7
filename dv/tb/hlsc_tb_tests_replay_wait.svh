  // REGION CHANGE UNDER A REPLAYED READ THAT WAITS FOR ROOM
  // The path of the orphan test, with a handler that reads the device FIFO. Record X is
  // corrupted on the trailing core in its first two executions. The first run of the path
  // reads A1 to A8 fast and takes the IRQ, whose handler sends B1 to B8 to the device at a
  // long latency, so the first flush keeps their eight retained entries unfilled. Both
  // rollbacks come while eight reads are out, and the second replay's ordinary read of A1
  // waits at ARREADY for the limit of 16 open reads and orphans. A region over A1 is then
  // enabled. From the cycle it takes effect the read is side-effecting and misses the
  // entry of B1, so the replay ends early and A1 goes out as a new read once room allows.
  localparam logic [31:0] REGION_WAIT_A_WINDOW = RAM_BASE + 32'h5200;  // s5, main path
  localparam int unsigned REGION_WAIT_LATENCY  = 300;
  localparam int unsigned REGION_WAIT_AFTER    = 16;   // refused cycles before the region write
  localparam int unsigned REGION_WAIT_MISS_END = 3;    // miss to the fall of STATUS.REPLAY
  localparam int unsigned REGION_WAIT_READS    = 8;
  localparam logic [11:0] REGION_WAIT_CTRL     = REG_REGION_BASE + 12'h18;  // region 1

  // PROGRAM
  function automatic hlsc_tb_asm region_wait_program();
    hlsc_tb_asm image;
    image = new();
    image.org(IMAGE_BASE);
    image.j("init");
    image.org(TRAP_VECTOR);
    image.label("trap");
    foreach (ORPHAN_B_REGS[i]) image.lw(ORPHAN_B_REGS[i], S6, 0);
    image.csrc(CSR_MSTATUS, T5);
    image.mret();

    image.label("init");
    image.la(T0, "trap");
    image.csrw(CSR_MTVEC, T0);
    image.li(S0, RAM_WINDOW);
    image.li(S5, REGION_WAIT_A_WINDOW);
    image.li(S6, DEV_FIFO);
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
  longint           region_wait_cycle;
  bit               region_wait_armed;
  logic [SEQ_W-1:0] region_wait_next_seq;
  logic [SEQ_W-1:0] region_wait_x_seq;
  logic [SEQ_W-1:0] region_wait_s_seq;
  bit               region_wait_s_known;
  int               region_wait_exec;
  longint           region_wait_rise[$];
  longint           region_wait_fall[$];
  int               region_wait_master_open;     // lead reads sent on the master, not answered
  int               region_wait_open_at_rise[$];
  int               region_wait_device_sent;     // device reads sent before the first halt
  longint           region_wait_refuse_from;     // first cycle of the read refused after the resume
  longint           region_wait_refuse_to;       // its AR handshake
  logic [31:0]      region_wait_refuse_addr;
  int               region_wait_refuse_gaps;     // cycles of the refusal without that read on AR
  int               region_wait_reads_at_resume; // lead reads accepted before that refusal
  longint           region_wait_enable_at;       // access phase of the region write
  longint           region_wait_sent_at;         // A1 sent on the master after the region write
  int               region_wait_sends;
  longint           region_wait_load_at;         // A1's load retired after the second resume
  bit               region_wait_polling;         // STATUS reads of the test's own polls
  longint           region_wait_polls[$];
  bit               region_wait_poll_values[$];

  function automatic void region_wait_clear();
    region_wait_cycle           = 0;
    region_wait_armed           = 1'b0;
    region_wait_next_seq        = '0;
    region_wait_s_known         = 1'b0;
    region_wait_exec            = 0;
    region_wait_master_open     = 0;
    region_wait_device_sent     = 0;
    region_wait_refuse_from     = -1;
    region_wait_refuse_to       = -1;
    region_wait_refuse_addr     = '0;
    region_wait_refuse_gaps     = 0;
    region_wait_reads_at_resume = 0;
    region_wait_enable_at       = -1;
    region_wait_sent_at         = -1;
    region_wait_sends           = 0;
    region_wait_load_at         = -1;
    region_wait_polling         = 1'b0;
  endfunction

  task automatic watch_region_wait();
    bit halt_before;
    halt_before = 1'b0;
    forever begin
      bit halt;
      @(posedge clk);
      region_wait_cycle++;
      if (rst_n !== 1'b1) continue;

      // Halts, with the lead reads still out on the master at each rise
      halt = hlsc_tb_top.lead_bus.halt_req;
      if (halt && !halt_before) begin
        region_wait_rise.push_back(region_wait_cycle);
        region_wait_open_at_rise.push_back(region_wait_master_open);
      end
      if (!halt && halt_before) begin
        region_wait_fall.push_back(region_wait_cycle);
        if (region_wait_exec < 2) region_wait_exec++;
      end
      halt_before = halt;

      // Lead reads on the master
      if (hlsc_tb_top.ic.arvalid && hlsc_tb_top.ic.arready &&
          !hlsc_tb_top.ic.arid[AXI_MID_W-1]) begin
        region_wait_master_open++;
        if (region_wait_armed && region_wait_rise.size() == 0 &&
            hlsc_tb_top.ic.araddr == DEV_FIFO)
          region_wait_device_sent++;
        if (region_wait_enable_at >= 0 && hlsc_tb_top.ic.araddr == REGION_WAIT_A_WINDOW) begin
          if (region_wait_sends == 0) region_wait_sent_at = region_wait_cycle;
          region_wait_sends++;
        end
      end
      if (hlsc_tb_top.ic.rvalid && hlsc_tb_top.ic.rready && hlsc_tb_top.ic.rlast &&
          !hlsc_tb_top.ic.rid[AXI_MID_W-1])
        region_wait_master_open--;

      // Lead records and state loads
      for (int slot = 0; slot < 2; slot++) begin
        logic [SEQ_W-1:0] seq;
        bit               irq_trap;
        if (!hlsc_tb_top.lead_bus.cmt_valid[slot]) continue;
        seq      = region_wait_next_seq;
        irq_trap = hlsc_tb_top.lead_bus.cmt_trap[slot] &&
                   hlsc_tb_top.lead_bus.cmt_cause[slot] == {1'b1, 26'd0, IRQ_CAUSE[0]};
        region_wait_next_seq++;
        if (!region_wait_armed) continue;
        if (irq_trap && region_wait_exec == 0 && !region_wait_s_known) begin
          region_wait_s_seq   = seq - 1'b1;
          region_wait_s_known = 1'b1;
        end
        if (region_wait_exec == 2 && seq == region_wait_x_seq + 2'd2 && region_wait_load_at < 0)
          region_wait_load_at = region_wait_cycle;
      end
      for (int slot = 0; slot < 2; slot++)
        if (hlsc_tb_top.lead_bus.sl_valid[slot] && hlsc_tb_top.lead_bus.sl_idx[slot] == SL_SEQ)
          region_wait_next_seq = hlsc_tb_top.lead_bus.sl_data[slot][SEQ_W-1:0];

      // The first read after the second resume, refused until an orphan is answered
      if (region_wait_armed && region_wait_fall.size() >= 2 && region_wait_refuse_to < 0) begin
        if (region_wait_refuse_from >= 0 &&
            !(hlsc_tb_top.lead_bus.m_arvalid &&
              hlsc_tb_top.lead_bus.m_araddr == region_wait_refuse_addr))
          region_wait_refuse_gaps++;
        if (hlsc_tb_top.lead_bus.m_arvalid) begin
          if (hlsc_tb_top.lead_bus.m_arready) begin
            if (region_wait_refuse_from < 0) region_wait_reads_at_resume++;
            else region_wait_refuse_to = region_wait_cycle;
          end else if (region_wait_refuse_from < 0) begin
            region_wait_refuse_from = region_wait_cycle;
            region_wait_refuse_addr = hlsc_tb_top.lead_bus.m_araddr;
          end
        end
      end

      // APB accesses, stamped with their access phase
      if (apb.psel && apb.penable && apb.pready) begin
        if (apb.pwrite && apb.paddr == REGION_WAIT_CTRL && apb.pwdata[0] &&
            region_wait_enable_at < 0)
          region_wait_enable_at = region_wait_cycle;
        if (region_wait_polling && !apb.pwrite && apb.paddr == REG_STATUS) begin
          region_wait_polls.push_back(region_wait_cycle);
          region_wait_poll_values.push_back(apb.prdata[5]);
        end
      end
    end
  endtask

  // STATUS.REPLAY until it reads 0
  task automatic region_wait_poll(longint unsigned limit);
    logic [31:0] value;
    longint      start_cycle;
    start_cycle         = region_wait_cycle;
    region_wait_polling = 1'b1;
    do reg_read(REG_STATUS, value);
    while (value[5] && region_wait_cycle < start_cycle + limit);
    region_wait_polling = 1'b0;
  endtask

  // THE WAITING READ
  // Eight device reads are out at the first halt and sixteen lead reads at the second, the
  // first read of the second replay is A1, and it is refused from before the region write
  // until well after the region takes effect, with STATUS.REPLAY high at the write.
  function automatic bit region_wait_reached();
    longint effect;
    longint last_high;
    bit     reached;
    effect    = region_wait_enable_at + 1;
    last_high = -1;
    foreach (region_wait_polls[i])
      if (region_wait_polls[i] < region_wait_enable_at && region_wait_poll_values[i])
        last_high = region_wait_polls[i];
    reached = 1'b1;
    if (region_wait_open_at_rise.size() < 2 || region_wait_open_at_rise[0] != REGION_WAIT_READS ||
        region_wait_open_at_rise[1] != 2 * REGION_WAIT_READS ||
        region_wait_device_sent != REGION_WAIT_READS) begin
      expect_that(1'b0, $sformatf("lead reads out on the master at the halts %p and %0d device reads sent before the first, expected 8 and 16, and 8",
                                  region_wait_open_at_rise, region_wait_device_sent));
      reached = 1'b0;
    end
    if (region_wait_refuse_from < 0 || region_wait_refuse_addr != REGION_WAIT_A_WINDOW ||
        region_wait_reads_at_resume != 0) begin
      expect_that(1'b0, $sformatf("after the second resume %0d lead reads were accepted before a refusal, the first refused read was of %08x, expected %08x",
                                  region_wait_reads_at_resume, region_wait_refuse_addr,
                                  REGION_WAIT_A_WINDOW));
      reached = 1'b0;
    end
    if (region_wait_enable_at < region_wait_refuse_from ||
        (region_wait_refuse_to >= 0 && region_wait_refuse_to <= effect + REGION_WAIT_MISS_END) ||
        region_wait_refuse_gaps != 0) begin
      expect_that(1'b0, $sformatf("read of %08x refused from %0d to %0d with %0d cycles off AR, region written in %0d",
                                  region_wait_refuse_addr, region_wait_refuse_from,
                                  region_wait_refuse_to, region_wait_refuse_gaps,
                                  region_wait_enable_at));
      reached = 1'b0;
    end
    if (last_high < region_wait_refuse_from) begin
      expect_that(1'b0, $sformatf("no STATUS read with REPLAY high between the refusal in %0d and the region write in %0d",
                                  region_wait_refuse_from, region_wait_enable_at));
      reached = 1'b0;
    end
    return reached;
  endfunction

  // TEST
  task automatic test_replay_region_wait();
    hlsc_tb_irq_knobs irq;
    logic [31:0]      pc;
    logic [31:0]      pad_pc;
    logic [31:0]      corrupt_pc;
    logic [31:0]      value;
    logic [31:0]      replays_before;
    longint unsigned  at;
    longint unsigned  start_cycle;
    longint           effect;
    longint           low_from;
    longint           last_high;
    int               late_high;
    int unsigned      fifo_reads;
    bit               reached;
    region_wait_clear();
    load_program(region_wait_program());
    quiet_irq_lines();
    irq = get_irq_knobs();
    mem.ar_ready_pct     = 100;
    mem.reads_max        = 32;
    mem.read_latency_min = ORPHAN_FAST_READ;
    mem.read_latency_max = ORPHAN_FAST_READ;
    lead_core.knobs.full_rate();
    lead_core.knobs.reads_max = REGION_WAIT_READS;
    trail_core.knobs.full_rate();
    trail_core.knobs.reads_max = REGION_WAIT_READS;
    fork
      watch_region_wait();
    join_none
    start();
    device_region();
    transient_faults();
    reg_write(REGION_WAIT_CTRL - 12'h8, REGION_WAIT_A_WINDOW);
    reg_write(REGION_WAIT_CTRL - 12'h4, 32'hFFFF_FFFC);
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
    region_wait_x_seq = lead_core.next_seq() + SEQ_W'((corrupt_pc - pc) / 4);
    trail_core.corrupt_record_at(region_wait_x_seq, FLD_PC, 32'h0000_0010);
    trail_core.corrupt_record_at(region_wait_x_seq, FLD_PC, 32'h0000_0010);
    region_wait_armed = 1'b1;

    // Slow reads once A8 has retired, so that B1 to B8 and every later read are slow
    start_cycle = tb_cycle;
    while (!lead_core.retired_in(region_wait_x_seq + 4'd9, at) && tb_cycle < start_cycle + 2000)
      cycles(1);
    expect_that(lead_core.retired_in(region_wait_x_seq + 4'd9, at),
                $sformatf("the lead did not retire A8 (%04x)", region_wait_x_seq + 4'd9));
    mem.read_latency_min = REGION_WAIT_LATENCY;
    mem.read_latency_max = REGION_WAIT_LATENCY;

    // First rollback, with the IRQ event logged and B1 to B8 out
    start_cycle = tb_cycle;
    while (region_wait_rise.size() < 1 && tb_cycle < start_cycle + 2000) cycles(1);
    expect_that(region_wait_s_known, "the lead took no IRQ before the first rollback");
    reg_read(REG_LAST_EVENT, value);
    expect_that(value == {1'b1, 2'b00, 5'b00001, 6'd0, 2'd0, 16'(region_wait_s_seq)},
                $sformatf("LAST_EVENT %08x, expected the IRQ on line 0 at %04x", value,
                          region_wait_s_seq));

    // Second rollback. The first-fault record is cleared, so that the replay fault shows.
    start_cycle = tb_cycle;
    while (region_wait_rise.size() < 2 && tb_cycle < start_cycle + 4000) cycles(1);
    expect_that(region_wait_rise.size() >= 2, "no second rollback");
    reg_read(REG_STAT_REPLAY, replays_before);
    reg_write(REG_IRQ_STATUS, 32'h1);

    // The region goes on while the first read of the second replay waits for room
    start_cycle = tb_cycle;
    while (region_wait_refuse_from < 0 && tb_cycle < start_cycle + 4000) cycles(1);
    expect_that(region_wait_refuse_from >= 0, "no lead read was refused after the second resume");
    region_wait_polling = 1'b1;
    reg_read(REG_STATUS, value);
    region_wait_polling = 1'b0;
    while (region_wait_cycle < region_wait_refuse_from + REGION_WAIT_AFTER) cycles(1);
    reg_write(REGION_WAIT_CTRL, 32'h1);
    region_wait_poll(400);
    reg_read(REG_STAT_REPLAY, value);
    if (value == replays_before + 1) board.fifo_discarded(REGION_WAIT_READS);

    // A1 goes out once an orphan is answered, and its load retires
    start_cycle = tb_cycle;
    while ((region_wait_refuse_to < 0 || region_wait_load_at < 0) &&
           tb_cycle < start_cycle + 4 * REGION_WAIT_LATENCY + 4000)
      cycles(1);
    reached = region_wait_reached();

    wait_lead_at_idle(8 * REGION_WAIT_LATENCY + 20000);
    drain(64);
    read_status();
    check_all_verified(64);
    check_memory();

    // The replay ends at the miss with one replay fault
    effect    = region_wait_enable_at + 1;
    low_from  = -1;
    late_high = 0;
    last_high = -1;
    foreach (region_wait_polls[i]) begin
      if (region_wait_poll_values[i]) last_high = region_wait_polls[i];
      if (region_wait_polls[i] < effect) continue;
      if (!region_wait_poll_values[i] && low_from < 0) low_from = region_wait_polls[i];
      if (region_wait_poll_values[i] && region_wait_polls[i] >= effect + REGION_WAIT_MISS_END)
        late_high++;
    end
    expect_that(low_from >= 0 && late_high == 0,
                $sformatf("STATUS.REPLAY first read low in %0d, %0d reads high from %0d, the region took effect in %0d",
                          low_from, late_high, effect + REGION_WAIT_MISS_END, effect));
    reg_read(REG_STAT_REPLAY, value);
    expect_that(value == replays_before + 1, $sformatf("STAT_REPLAY went from %0d to %0d",
                                                       replays_before, value));
    reg_read(REG_BUCKET_BASE + 12'(4 * FSRC_REPLAY), value);
    expect_that(value == 1, $sformatf("replay fault counter holds %0d", value));
    reg_read(REG_FF_INFO, value);
    expect_that(value[31] && value[26:24] == FSRC_REPLAY,
                $sformatf("FF_INFO %08x after the second rollback, expected a replay fault", value));
    for (int source = 0; source < NUM_FSRC; source++) begin
      reg_read(REG_BUCKET_BASE + 12'(4 * source), value);
      if (source != int'(FSRC_COMPARE) && source != int'(FSRC_REPLAY))
        expect_that(value == 0, $sformatf("fault counter %0d holds %0d", source, value));
    end
    reg_read(REG_STATUS, value);
    expect_that(!value[2] && !value[5] && safe_state === 1'b0,
                $sformatf("STATUS %08x and safe_state %0b at the end", value, safe_state));
    expect_that(model_count(N_ROLLBACKS) == 2 && model_count(N_REPLAY_FAULTS) == 1 &&
                model_count(N_SAFE) == 0,
                $sformatf("%0d rollbacks, %0d replay faults and %0d safe states, expected 2, 1 and 0",
                          model_count(N_ROLLBACKS), model_count(N_REPLAY_FAULTS),
                          model_count(N_SAFE)));

    // A1 is sent once as a new read and retires its load
    expect_that(region_wait_refuse_to > effect && region_wait_sends == 1 &&
                region_wait_sent_at > region_wait_refuse_to,
                $sformatf("A1 accepted in %0d and sent %0d times from %0d, the region took effect in %0d",
                          region_wait_refuse_to, region_wait_sends, region_wait_sent_at, effect));
    expect_that(region_wait_load_at > region_wait_refuse_to,
                $sformatf("A1's load (%04x) retired in %0d after the second resume, its read accepted in %0d",
                          region_wait_x_seq + 2'd2, region_wait_load_at, region_wait_refuse_to));

    // The dropped entries' answers are discarded, so the handler's new reads pop the FIFO again
    fifo_reads = 0;
    foreach (mem.dev_events[i])
      if (!mem.dev_events[i].write && mem.dev_events[i].addr == DEV_FIFO) fifo_reads++;
    expect_that(fifo_reads == 2 * REGION_WAIT_READS && mem.fifo_pops == 2 * REGION_WAIT_READS,
                $sformatf("the device saw %0d FIFO reads and popped %0d times, expected %0d",
                          fifo_reads, mem.fifo_pops, 2 * REGION_WAIT_READS));
    board.check_fifo_once(longint'(mem.fifo_pops));

    notes.push_back($sformatf("X %04x, IRQ at S %04x, halts %p to %p, reads out at the halts %p",
                              region_wait_x_seq, region_wait_s_seq, region_wait_rise,
                              region_wait_fall, region_wait_open_at_rise));
    notes.push_back($sformatf("read of %08x refused from %0d to %0d, region written in %0d, STATUS.REPLAY last read high in %0d and first read low in %0d, sent in %0d, load retired in %0d, %s",
                              region_wait_refuse_addr, region_wait_refuse_from,
                              region_wait_refuse_to, region_wait_enable_at, last_high, low_from,
                              region_wait_sent_at, region_wait_load_at,
                              reached ? string'("case reached") : string'("case not reached")));
    finish(500);
  endtask

  // A REPLAYING LEAD STUCK BEHIND ITS OWN W BEAT
  // Record X is corrupted on the trailing core once, after which the first run of the path
  // stores Y, loads and takes the IRQ, which logs an event at S beyond the load. The lead
  // model writes the replayed Y's W beat at once and holds its AW for 150 cycles, against
  // the core contract, so the load waits at ARREADY behind that beat while the logged event
  // alone sets the lead fence at S. Those cycles count, and the replay must end by its idle
  // count. At L = 256 the AW still comes long before Y's deadline, so the write is never
  // missing at its evaluation.
  localparam logic [31:0] W_AHEAD_WINDOW   = RAM_BASE + 32'h5400;  // s5
  localparam int unsigned W_AHEAD_LATENCY  = 256;
  localparam int unsigned W_AHEAD_RUN      = 16;   // straight records between X + 1 and Y
  localparam int unsigned W_AHEAD_HOLD     = 150;  // W handshake to AW, in the replay
  localparam int unsigned W_AHEAD_IDLE     = 64;
  localparam int unsigned W_AHEAD_IDLE_END = 2;    // 64th counted cycle to the fall of STATUS.REPLAY
  localparam int unsigned W_AHEAD_STORE    = 2 + W_AHEAD_RUN;  // Y after X

  // PROGRAM
  function automatic hlsc_tb_asm w_ahead_program();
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
    image.li(S5, W_AHEAD_WINDOW);
    image.li(T5, 32'd1 << MSTATUS_MPIE_BIT);
    image.li(T0, 32'd1 << IRQ_CAUSE[0]);
    image.csrw(CSR_MIE, T0);
    image.li(T1, 2000);
    image.label("settle");
    image.addi(T1, T1, -1);
    image.bnez(T1, "settle");

    image.label("pad");
    repeat (ORPHAN_PAD) image.addi(T2, T2, 1);
    image.label("corrupt");
    image.addi(T2, T2, 1);
    image.addi(T2, T2, 1);
    repeat (W_AHEAD_RUN) image.addi(T2, T2, 1);
    image.label("store");
    image.sw(T2, S5, 0);
    image.lw(A1, S5, 4);
    repeat (3) image.addi(T2, T2, 1);
    image.label("enable");
    image.csrrsi(ZERO, CSR_MSTATUS, 5'd8);

    image.add(T2, T2, A1);
    image.sw(T2, S0, 0);
    emit_wake_epilogue(image);
    return image;
  endfunction

  // WATCHED CYCLES
  // Counted at every rising edge from the ports, before the edge's updates. Execution 1 is
  // the replay after the fall of halt_req.
  longint           w_ahead_cycle;
  bit               w_ahead_armed;
  logic [SEQ_W-1:0] w_ahead_next_seq;
  logic [SEQ_W-1:0] w_ahead_x_seq;
  logic [SEQ_W-1:0] w_ahead_s_seq;
  bit               w_ahead_s_known;
  longint           w_ahead_rise;
  longint           w_ahead_fall;
  longint           w_ahead_store_at;   // Y retired in the replay
  longint           w_ahead_w_at;       // its W handshake
  longint           w_ahead_aw_first;   // its AW first presented
  longint           w_ahead_aw_at;      // and accepted
  longint           w_ahead_ar_first;   // the load's read first presented in the replay
  longint           w_ahead_ar_at;      // and accepted
  longint           w_ahead_load_at;    // the load retired in the replay
  longint           w_ahead_trap_at;    // the IRQ at S taken in the replay
  int               w_ahead_reads;      // lead reads accepted in the replay before the load's
  int               w_ahead_uncounted;  // of the 64 cycles after Y, those that do not count
  bit               w_ahead_polling;    // STATUS reads of the test's own polls
  longint           w_ahead_polls[$];
  bit               w_ahead_poll_values[$];

  function automatic void w_ahead_clear();
    w_ahead_cycle     = 0;
    w_ahead_armed     = 1'b0;
    w_ahead_next_seq  = '0;
    w_ahead_s_known   = 1'b0;
    w_ahead_rise      = -1;
    w_ahead_fall      = -1;
    w_ahead_store_at  = -1;
    w_ahead_w_at      = -1;
    w_ahead_aw_first  = -1;
    w_ahead_aw_at     = -1;
    w_ahead_ar_first  = -1;
    w_ahead_ar_at     = -1;
    w_ahead_load_at   = -1;
    w_ahead_trap_at   = -1;
    w_ahead_reads     = 0;
    w_ahead_uncounted = 0;
    w_ahead_polling   = 1'b0;
  endfunction

  task automatic watch_w_ahead();
    bit halt_before;
    halt_before = 1'b0;
    forever begin
      bit halt;
      bit replay;
      bit records;
      bit w_waits;
      @(posedge clk);
      w_ahead_cycle++;
      if (rst_n !== 1'b1) continue;

      // Halt
      halt = hlsc_tb_top.lead_bus.halt_req;
      if (w_ahead_armed && halt && !halt_before && w_ahead_rise < 0) w_ahead_rise = w_ahead_cycle;
      if (!halt && halt_before && w_ahead_rise >= 0 && w_ahead_fall < 0)
        w_ahead_fall = w_ahead_cycle;
      halt_before = halt;
      replay = w_ahead_fall >= 0 && w_ahead_cycle >= w_ahead_fall;

      // Lead records and state loads
      records = 1'b0;
      for (int slot = 0; slot < 2; slot++) begin
        logic [SEQ_W-1:0] seq;
        bit               irq_trap;
        if (!hlsc_tb_top.lead_bus.cmt_valid[slot]) continue;
        seq      = w_ahead_next_seq;
        irq_trap = hlsc_tb_top.lead_bus.cmt_trap[slot] &&
                   hlsc_tb_top.lead_bus.cmt_cause[slot] == {1'b1, 26'd0, IRQ_CAUSE[0]};
        w_ahead_next_seq++;
        records = 1'b1;
        if (!w_ahead_armed) continue;
        if (irq_trap && !replay && !w_ahead_s_known) begin
          w_ahead_s_seq   = seq - 1'b1;
          w_ahead_s_known = 1'b1;
        end
        if (!replay) continue;
        if (seq == w_ahead_x_seq + SEQ_W'(W_AHEAD_STORE) && w_ahead_store_at < 0)
          w_ahead_store_at = w_ahead_cycle;
        if (seq == w_ahead_x_seq + SEQ_W'(W_AHEAD_STORE + 1) && w_ahead_load_at < 0)
          w_ahead_load_at = w_ahead_cycle;
        if (irq_trap && w_ahead_s_known && seq == w_ahead_s_seq + 1'b1 && w_ahead_trap_at < 0)
          w_ahead_trap_at = w_ahead_cycle;
      end
      for (int slot = 0; slot < 2; slot++)
        if (hlsc_tb_top.lead_bus.sl_valid[slot] && hlsc_tb_top.lead_bus.sl_idx[slot] == SL_SEQ)
          w_ahead_next_seq = hlsc_tb_top.lead_bus.sl_data[slot][SEQ_W-1:0];

      // Y's write channels and the load's read in the replay
      w_waits = w_ahead_w_at >= 0 && w_ahead_w_at < w_ahead_cycle && w_ahead_aw_at < 0;
      if (replay && w_ahead_store_at >= 0) begin
        if (hlsc_tb_top.lead_bus.m_wvalid && hlsc_tb_top.lead_bus.m_wready && w_ahead_w_at < 0)
          w_ahead_w_at = w_ahead_cycle;
        if (hlsc_tb_top.lead_bus.m_awvalid) begin
          if (w_ahead_aw_first < 0) w_ahead_aw_first = w_ahead_cycle;
          if (hlsc_tb_top.lead_bus.m_awready && w_ahead_aw_at < 0) w_ahead_aw_at = w_ahead_cycle;
        end
      end
      if (replay && w_ahead_ar_at < 0 && hlsc_tb_top.lead_bus.m_arvalid) begin
        if (hlsc_tb_top.lead_bus.m_araddr == W_AHEAD_WINDOW + 32'h4) begin
          if (w_ahead_ar_first < 0) w_ahead_ar_first = w_ahead_cycle;
          if (hlsc_tb_top.lead_bus.m_arready) w_ahead_ar_at = w_ahead_cycle;
        end else if (hlsc_tb_top.lead_bus.m_arready) begin
          w_ahead_reads++;
        end
      end

      // The 64 cycles after Y: nothing retired, the fence at S, no halt, and the read waits
      // only behind the W beat
      if (w_ahead_store_at >= 0 && w_ahead_cycle > w_ahead_store_at &&
          w_ahead_cycle <= w_ahead_store_at + W_AHEAD_IDLE &&
          (halt || records || !hlsc_tb_top.lead_bus.fence_en ||
           hlsc_tb_top.lead_bus.fence_seq != w_ahead_s_seq ||
           (hlsc_tb_top.lead_bus.m_arvalid && hlsc_tb_top.lead_bus.m_arready) ||
           (hlsc_tb_top.lead_bus.m_arvalid && !w_waits)))
        w_ahead_uncounted++;

      // STATUS reads, stamped with their access phase
      if (w_ahead_polling && apb.psel && apb.penable && apb.pready && !apb.pwrite &&
          apb.paddr == REG_STATUS) begin
        w_ahead_polls.push_back(w_ahead_cycle);
        w_ahead_poll_values.push_back(apb.prdata[5]);
      end
    end
  endtask

  // STATUS.REPLAY until it reads 0
  task automatic w_ahead_poll(longint unsigned limit);
    logic [31:0] value;
    longint      start_cycle;
    start_cycle     = w_ahead_cycle;
    w_ahead_polling = 1'b1;
    do reg_read(REG_STATUS, value);
    while (value[5] && w_ahead_cycle < start_cycle + limit);
    w_ahead_polling = 1'b0;
  endtask

  // THE STUCK LEAD
  // The IRQ event was logged before the halt, the replayed Y's W beat went in at once and
  // its AW stayed low for more than the idle count, the load's read waited behind that beat
  // until the AW, and all 64 cycles after Y count.
  function automatic bit w_ahead_reached();
    bit reached;
    reached = 1'b1;
    if (!w_ahead_s_known || w_ahead_rise < 0 || w_ahead_fall < 0) begin
      expect_that(1'b0, $sformatf("IRQ logged %0b, halt_req rose in %0d and fell in %0d",
                                  w_ahead_s_known, w_ahead_rise, w_ahead_fall));
      reached = 1'b0;
    end
    if (w_ahead_store_at < 0 || w_ahead_w_at <= w_ahead_store_at ||
        w_ahead_w_at > w_ahead_store_at + 2 ||
        w_ahead_aw_first <= w_ahead_w_at + W_AHEAD_IDLE + W_AHEAD_IDLE_END) begin
      expect_that(1'b0, $sformatf("Y (%04x) retired in %0d, its W accepted in %0d and its AW first presented in %0d",
                                  w_ahead_x_seq + SEQ_W'(W_AHEAD_STORE), w_ahead_store_at,
                                  w_ahead_w_at, w_ahead_aw_first));
      reached = 1'b0;
    end
    if (w_ahead_ar_first < 0 || w_ahead_ar_first > w_ahead_store_at + 3 ||
        w_ahead_aw_at < 0 || w_ahead_ar_at <= w_ahead_aw_at || w_ahead_reads != 0) begin
      expect_that(1'b0, $sformatf("the load's read presented in %0d and accepted in %0d, the AW accepted in %0d, %0d reads before it",
                                  w_ahead_ar_first, w_ahead_ar_at, w_ahead_aw_at, w_ahead_reads));
      reached = 1'b0;
    end
    if (w_ahead_uncounted != 0) begin
      expect_that(1'b0, $sformatf("%0d of the %0d cycles after Y with a record, a halt, a read accepted or waiting not behind the W beat, or the lead fence off S %04x",
                                  w_ahead_uncounted, W_AHEAD_IDLE, w_ahead_s_seq));
      reached = 1'b0;
    end
    return reached;
  endfunction

  // TEST
  task automatic test_replay_w_without_aw();
    logic [31:0]     pc;
    logic [31:0]     pad_pc;
    logic [31:0]     corrupt_pc;
    logic [31:0]     value;
    longint unsigned start_cycle;
    longint          idle_end;
    longint          last_high;
    int              early_low;
    int              late_high;
    bit              reached;
    w_ahead_clear();
    load_program(w_ahead_program());
    quiet_irq_lines();
    mem.ar_ready_pct     = 100;
    mem.read_latency_min = 2;
    mem.read_latency_max = 2;
    lead_core.knobs.full_rate();
    lead_core.knobs.skew_channels = 1'b1;
    lead_core.knobs.read_past_aw  = 1'b1;
    trail_core.knobs.full_rate();
    fork
      watch_w_ahead();
    join_none
    start();
    transient_faults();
    resync(W_AHEAD_LATENCY, MODE_ROLLBACK);
    raise_line0();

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
    w_ahead_x_seq = lead_core.next_seq() + SEQ_W'((corrupt_pc - pc) / 4);
    trail_core.corrupt_record_at(w_ahead_x_seq, FLD_PC, 32'h0000_0010);
    w_ahead_armed = 1'b1;

    // The rollback, with the IRQ event at S logged
    start_cycle = tb_cycle;
    while (w_ahead_rise < 0 && tb_cycle < start_cycle + 4000) cycles(1);
    expect_that(w_ahead_rise >= 0, "no rollback halt after the corrupted record");
    reg_read(REG_LAST_EVENT, value);
    expect_that(w_ahead_s_known &&
                value == {1'b1, 2'b00, 5'b00001, 6'd0, 2'd0, 16'(w_ahead_s_seq)},
                $sformatf("LAST_EVENT %08x, expected the IRQ on line 0 at %04x", value,
                          w_ahead_s_seq));

    // The AW is held once the lead has written out its stores and halted
    wait_lead_halted(200);
    lead_core.knobs.aw_after_w = W_AHEAD_HOLD;

    // STATUS.REPLAY from the resume until it falls, then later stores go out whole again
    start_cycle = tb_cycle;
    while (w_ahead_fall < 0 && tb_cycle < start_cycle + 2000) cycles(1);
    expect_that(w_ahead_fall >= 0, "halt_req did not fall after the rollback");
    w_ahead_poll(4 * W_AHEAD_HOLD);
    start_cycle = tb_cycle;
    while (w_ahead_aw_at < 0 && tb_cycle < start_cycle + 4 * W_AHEAD_HOLD) cycles(1);
    lead_core.knobs.aw_after_w = 0;
    while ((w_ahead_load_at < 0 || w_ahead_trap_at < 0) &&
           tb_cycle < start_cycle + 4 * W_AHEAD_HOLD)
      cycles(1);
    reached = w_ahead_reached();

    wait_lead_at_idle(40000);
    drain(W_AHEAD_LATENCY);
    read_status();
    check_all_verified(W_AHEAD_LATENCY);
    check_memory();

    // STATUS.REPLAY high from the resume through the 64 counted cycles after Y, and low from
    // the second cycle after the last of them
    idle_end  = w_ahead_store_at + W_AHEAD_IDLE;
    early_low = 0;
    late_high = 0;
    last_high = -1;
    foreach (w_ahead_polls[i]) begin
      if (w_ahead_polls[i] < idle_end + W_AHEAD_IDLE_END && !w_ahead_poll_values[i]) early_low++;
      if (w_ahead_polls[i] >= idle_end + W_AHEAD_IDLE_END && w_ahead_poll_values[i]) late_high++;
      if (w_ahead_poll_values[i]) last_high = w_ahead_polls[i];
    end
    expect_that(w_ahead_polls.size() != 0 && !w_ahead_poll_values[$] &&
                w_ahead_polls[$] <= idle_end + W_AHEAD_IDLE_END + 4 &&
                early_low == 0 && late_high == 0,
                $sformatf("STATUS.REPLAY read from %0d to %0d, %0d reads low before %0d and %0d high from then, the 64th counted cycle is %0d",
                          w_ahead_polls.size() != 0 ? w_ahead_polls[0] : -1,
                          w_ahead_polls.size() != 0 ? w_ahead_polls[$] : -1, early_low,
                          idle_end + W_AHEAD_IDLE_END, late_high, idle_end));

    // One replay fault, and no lead-bus fault for the late AW
    reg_read(REG_STAT_REPLAY, value);
    expect_that(value == 1, $sformatf("STAT_REPLAY reads %0d", value));
    for (int source = 0; source < NUM_FSRC; source++) begin
      reg_read(REG_BUCKET_BASE + 12'(4 * source), value);
      expect_that(value == int'(source == int'(FSRC_COMPARE) || source == int'(FSRC_REPLAY)),
                  $sformatf("fault counter %0d holds %0d", source, value));
    end
    expect_first_fault(FSRC_COMPARE);
    expect_that(model_count(N_FIRST_FAULT_SEQ) == w_ahead_x_seq,
                $sformatf("first fault at %04x, expected at %04x", model_count(N_FIRST_FAULT_SEQ),
                          w_ahead_x_seq));
    expect_that(model_count(N_ROLLBACKS) == 1 && model_count(N_REPLAY_FAULTS) == 1 &&
                model_count(N_SAFE) == 0 && !safe_state,
                $sformatf("%0d rollbacks, %0d replay faults and %0d safe states, expected 1, 1 and 0",
                          model_count(N_ROLLBACKS), model_count(N_REPLAY_FAULTS),
                          model_count(N_SAFE)));

    // The lead goes on once its AW is in, and takes the line live at S + 1
    expect_that(w_ahead_load_at > w_ahead_ar_at && w_ahead_trap_at > w_ahead_load_at,
                $sformatf("the load retired in %0d and the IRQ at %04x taken in %0d, the read accepted in %0d",
                          w_ahead_load_at, w_ahead_s_seq + 1'b1, w_ahead_trap_at,
                          w_ahead_ar_at));

    notes.push_back($sformatf("X %04x, IRQ at S %04x, halt %0d to %0d", w_ahead_x_seq,
                              w_ahead_s_seq, w_ahead_rise, w_ahead_fall));
    notes.push_back($sformatf("replay: Y retired in %0d, W in %0d, AW from %0d to %0d, read from %0d to %0d, %s",
                              w_ahead_store_at, w_ahead_w_at, w_ahead_aw_first, w_ahead_aw_at,
                              w_ahead_ar_first, w_ahead_ar_at,
                              reached ? string'("case reached") : string'("case not reached")));
    notes.push_back($sformatf("replay: 64th counted cycle %0d, STATUS.REPLAY last read high in %0d and first read low in %0d, load retired in %0d, IRQ taken in %0d",
                              idle_end, last_high,
                              w_ahead_polls.size() != 0 ? w_ahead_polls[$] : -1,
                              w_ahead_load_at, w_ahead_trap_at));
    finish(500);
  endtask

  // DISPATCH
  task automatic run_replay_wait_test(string name, output bit known);
    known = 1'b1;
    case (name)
      "test_replay_region_wait":  fork test_replay_region_wait(); join
      "test_replay_w_without_aw": fork test_replay_w_without_aw(); join
      default: known = 1'b0;
    endcase
  endtask
