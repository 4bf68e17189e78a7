  // DETECT-ONLY RUNS WITHOUT FAULTS
  task automatic test_random_run(int unsigned latency, mode_e mode, int unsigned length);
    random_program(length, 1'b0);
    hlsc_ref_expect_no_faults(1);
    start();
    set_mode(mode);
    device_region();
    if (latency != 64) resync(latency, mode);
    wait_lead_at_idle(40 * length);
    drain(latency);
    read_status();
    check_all_verified(latency);
    check_memory();
    board.check_fifo_once(longint'(mem.fifo_pops));
  endtask

  task automatic test_smoke_detect();
    test_random_run(64, MODE_DETECT, 2500);
    finish(2000);
  endtask

  task automatic test_random_detect();
    int unsigned latency;
    latency = 64;
    void'($value$plusargs("LAT=%d", latency));
    mem.ar_ready_pct     = 50;
    mem.aw_ready_pct     = 60;
    mem.w_ready_pct      = 60;
    mem.read_latency_max = 30;
    if (latency < 32) short_latency_cores();
    gen = new(seed);
    test_random_run_weighted(latency, 3000);
    finish(2500);
  endtask

  task automatic test_random_run_weighted(int unsigned latency, int unsigned length);
    gen.length = length;
    gen.weight[GEN_WFI]      = 0;
    gen.weight[GEN_LOAD_ERR] = 4;
    gen.weight[GEN_LOAD_DEV] = 4;
    gen.random_program();
    load_program(gen.prog);
    hlsc_ref_expect_no_faults(1);
    start();
    set_mode(MODE_DETECT);
    device_region();
    if (latency != 64) resync(latency, MODE_DETECT);
    wait_lead_at_idle(40 * length);
    drain(latency);
    read_status();
    check_all_verified(latency);
    check_memory();
    board.check_fifo_once(longint'(mem.fifo_pops));
  endtask

  // INJECTED FAULTS IN DETECT-ONLY MODE
  // The model predicts the fault, its slot and groups, and the safe state.
  task automatic fault_run_start(int unsigned latency);
    random_program(4000, 1'b0);
    start();
    set_mode(MODE_DETECT);
    device_region();
    if (latency != 64) resync(latency, MODE_DETECT);
    wait_records(model_count(N_LEAD_RECORDS) + 1500, 20000);
  endtask

  task automatic fault_run_end(int source, int slot = -1);
    longint unsigned start_cycle;
    start_cycle = tb_cycle;
    while (!safe_state && tb_cycle < start_cycle + 3000) cycles(1);
    expect_that(safe_state === 1'b1, "safe state not entered");
    cycles(200);
    read_status();
    expect_first_fault(source, slot);
    drain(64);
    check_memory();
  endtask

  task automatic test_slot_mismatch(int slot);
    fault_run_start(64);
    lead_core.corrupt_record(FLD_PC, 32'h0000_0010, slot);
    fault_run_end(FSRC_COMPARE, slot);
    expect_that(model_count(N_FIRST_FAULT_DIFF) == (1 << DIFF_PC),
                $sformatf("differing groups %02x", model_count(N_FIRST_FAULT_DIFF)));
    if (slot == 1)
      expect_that(model_count(N_SLOT1_ONLY) >= 1, "slot 0 of the failing pair was not verified");
    finish(1000);
  endtask

  task automatic test_timing_fault();
    fault_run_start(64);
    trail_core.delay_retirement(80);
    fault_run_end(FSRC_TIMING);
    finish(1000);
  endtask

  // A trailing base register that differs gives a trailing read of another
  // address, whose record still matches because it gets the lead's data.
  task automatic test_load_addr_fault();
    hlsc_tb_asm image;
    image = new();
    emit_vectors(image);
    emit_init(image, '0, 1'b0);
    image.li(S3, 400);
    image.label("poll");
    image.lw(A0, S2, 0);
    image.label("count");
    image.addi(S3, S3, -1);
    image.bnez(S3, "poll");
    emit_idle(image);
    load_program(image);
    start();
    set_mode(MODE_DETECT);
    wait_records(200, 20000);
    // The flip waits until no read of the trailing core is in flight
    wait_pc_between(trail_core, image.addr_of("count"), image.addr_of("count") + 4, 20000);
    trail_core.flip_register_bit(int'(S2), 4);
    fault_run_end(FSRC_LOADADDR);
    finish(150);
  endtask

  task automatic test_lead_bus_fault();
    fault_run_start(64);
    lead_core.corrupt_next_write(64'hFFFF_FFFF_FFFF_FFFF);
    fault_run_end(FSRC_LEADBUS);
    finish(1000);
  endtask

  // STORE BURSTS AND SHORT LATENCY
  task automatic test_store_burst(int unsigned latency);
    load_program(store_burst(24));
    hlsc_ref_expect_no_faults(1);
    lead_core.knobs.full_rate();
    trail_core.knobs.full_rate();
    start();
    set_mode(MODE_DETECT);
    if (latency != 64) resync(latency, MODE_DETECT);
    wait_lead_at_idle(40000);
    drain(latency);
    read_status();
    check_all_verified(latency);
    check_memory();
    expect_that(model_count(N_RELEASED) >= 24 * 16, "fewer stores released than the bursts hold");
    finish(24 * 20);
  endtask

  // Random stalls bring the trailing core within a cycle or two of its cut-off
  // at most seeds, but not at all. When the given number of lead records has
  // gone by with no lag of min_lag cycles or more, the trailing core retires
  // each record exactly min_lag cycles after the lead, with its own stalls
  // off, until the model has compared a record at that lag or 400 cycles have
  // passed.
  task automatic steer_trailing_lag(int unsigned min_lag, longint unsigned records);
    int unsigned     stall_pct;
    longint unsigned limit;
    wait_records(model_count(N_LEAD_RECORDS) + records, 100000);
    if (model_count(N_MAX_LAG) >= min_lag) return;
    notes.push_back($sformatf("lag at most %0d cycles after %0d records, the trailing core is paced",
                              model_count(N_MAX_LAG), records));
    stall_pct = trail_core.knobs.stall_pct;
    trail_core.knobs.stall_pct = 0;
    trail_core.pace_behind(lead_core, min_lag);
    limit = tb_cycle + 400;
    while (model_count(N_MAX_LAG) < min_lag && tb_cycle < limit) cycles(1);
    trail_core.pace_behind(lead_core, 0);
    trail_core.knobs.stall_pct = stall_pct;
  endtask

  // The trailing core stalls at random, up to the cut-off but never past it.
  // A trailing load takes about four cycles through its read, which leaves too
  // little slack at L = 8 for stalls, so the program has no loads or traps.
  task automatic test_l8_trailing_stalls();
    gen = new(seed);
    gen.length = 3000;
    gen.weight[GEN_LOAD_RAM]   = 0;
    gen.weight[GEN_LOAD_DEV]   = 0;
    gen.weight[GEN_LOAD_ERR]   = 0;
    gen.weight[GEN_LOOP]       = 0;
    gen.weight[GEN_ECALL]      = 0;
    gen.weight[GEN_WFI]        = 0;
    gen.weight[GEN_MISALIGNED] = 0;
    gen.weight[GEN_ILLEGAL]    = 0;
    gen.random_program();
    load_program(gen.prog);
    hlsc_ref_expect_no_faults(1);
    lead_core.knobs.set_widths(3, 4, 3);
    lead_core.knobs.stall_pct = 3;
    trail_core.knobs.full_rate();
    trail_core.knobs.stall_pct = 5;
    trail_core.knobs.stall_max = 2;
    start();
    set_mode(MODE_DETECT);
    device_region();
    resync(8, MODE_DETECT);
    steer_trailing_lag(5, 1500);
    wait_lead_at_idle(200000);
    drain(8);
    read_status();
    check_all_verified(8);
    check_memory();
    expect_that(model_count(N_MAX_LAG) >= 5, "the trailing core never came near its cut-off");
    finish(2500);
  endtask

  // More erroring reads than load-queue entries
  task automatic test_read_error_wrap();
    load_program(error_poll(300));
    hlsc_ref_expect_no_faults(1);
    start();
    set_mode(MODE_DETECT);
    wait_lead_at_idle(100000);
    drain(64);
    read_status();
    check_all_verified(64);
    expect_that(mem.error_reads >= 300, $sformatf("%0d reads answered with an error",
                                                  mem.error_reads));
    finish(1500);
  endtask

  task automatic test_seq_wrap();
    random_program(3000, 1'b0);
    hlsc_ref_expect_no_faults(1);
    lead_core.knobs.full_rate();
    trail_core.knobs.full_rate();
    start();
    set_mode(MODE_DETECT);
    device_region();
    wait_records(70000, 120000);
    drain(64);
    read_status();
    check_all_verified(64);
    check_memory();
    expect_that(model_count(N_WRAPS) >= 1, "sequence numbers did not wrap");
    finish(65536);
  endtask

  // RESET IN MID-TRAFFIC
  // The reset PC holds a load, so that the lead presents a read in the first
  // cycle after reset, together with an APB access and commits.
  task automatic test_reset_mid_traffic();
    hlsc_tb_asm image;
    logic [31:0] rdata;
    logic        slverr;
    bit          ready_first;
    gen = new(seed);
    gen.length = 3000;
    gen.weight[GEN_WFI] = 0;
    gen.random_program();
    image = gen.prog;
    image.label("boot");
    image.lw(A0, ZERO, -2048);
    image.j("init");
    load_program(image);
    lead_core.knobs.reset_pc  = image.addr_of("boot");
    trail_core.knobs.reset_pc = image.addr_of("boot");
    lead_core.knobs.set_widths(0, 0, 1);
    lead_core.knobs.stall_pct = 0;
    start();
    device_region();
    cycles(1500 + seed % 500);

    // Reset with stores, reads and records in flight
    assert_reset();
    repeat (3) @(negedge clk);
    board.first_cycle_read = 1'b0;
    fork
      apb.access_after_reset(1'b0, REG_ID, 32'h0, rdata, slverr, ready_first);
      begin
        release_reset();
        sync_memory();
        records_base  = model_count(N_LEAD_RECORDS);
        verified_base = model_count(N_VERIFIED);
        discarded_base = model_count(N_DISCARDED);
      end
    join
    expect_that(ready_first, "APB access not completed in the second cycle after reset");
    expect_that(rdata == HLSC_ID_VALUE && !slverr, $sformatf("ID read %h after reset", rdata));
    expect_that(board.first_cycle_read, "lead read not accepted in the first cycle after reset");
    wait_lead_at_idle(200000);
    drain(64);
    read_status();
    check_all_verified(64);
    check_memory();
    finish(2000);
  endtask

  // REGISTERS
  task automatic test_regs();
    logic [31:0] rdata;
    logic        slverr;
    bit          ready_first;
    logic [11:0] mapped[$];
    logic [11:0] writable[$];

    random_program(1500, 1'b0);
    hlsc_ref_expect_no_faults(1);

    // Setup phase in the first cycle after reset
    rst_n = 1'b0;
    repeat (6) @(negedge clk);
    fork
      apb.access_after_reset(1'b0, REG_STATUS, 32'h0, rdata, slverr, ready_first);
      release_reset();
    join
    expect_that(ready_first, "APB access not completed in the second cycle after reset");
    expect_that(rdata == 32'h0040_0002 && !slverr, $sformatf("STATUS %h after reset", rdata));

    // Reset values, checked by the model on every read
    mapped = '{REG_ID, REG_CTRL, REG_LATENCY, REG_STATUS, REG_IRQ_STATUS, REG_IRQ_ENABLE,
               REG_WR_TIMEOUT, REG_LAST_VSEQ, REG_FF_INFO, REG_FF_DIFF, REG_FF_PC,
               REG_LAST_EVENT, REG_WERR_ADDR, REG_WERR_RESP, REG_STAT_ROLLBACK, REG_STAT_STALL,
               REG_STAT_VERIFY, REG_STAT_REPLAY, REG_STAT_RBTIME};
    for (int source = 0; source < NUM_FSRC; source++) begin
      mapped.push_back(REG_BUCKET_BASE + 12'(4 * source));
      mapped.push_back(REG_THRESH_BASE + 12'(4 * source));
      mapped.push_back(REG_LEAK_BASE + 12'(4 * source));
    end
    for (int region = 0; region < NUM_REGIONS; region++)
      for (int word = 0; word < 3; word++) mapped.push_back(REG_REGION_BASE + 12'(16 * region + 4 * word));
    foreach (mapped[i]) reg_read(mapped[i], rdata);

    // Read-only registers refuse writes
    foreach (mapped[i]) begin
      if (mapped[i] inside {REG_ID, REG_STATUS, REG_LAST_VSEQ, REG_FF_INFO, REG_FF_DIFF,
                            REG_FF_PC, REG_LAST_EVENT, REG_WERR_ADDR, REG_WERR_RESP,
                            REG_STAT_ROLLBACK, REG_STAT_STALL, REG_STAT_VERIFY, REG_STAT_REPLAY,
                            REG_STAT_RBTIME} ||
          (mapped[i] >= REG_BUCKET_BASE && mapped[i] < REG_THRESH_BASE)) begin
        apb.access(1'b1, mapped[i], 32'hFFFF_FFFF, 4'hF, rdata, slverr);
        reg_read(mapped[i], rdata);
      end
    end

    // Unmapped and misaligned offsets
    for (int offset = 'h038; offset < 'h200; offset += 4) begin
      if (offset inside {['h040:'h050], ['h080:'h098], ['h0A0:'h0B8], ['h0C0:'h0D8]}) continue;
      if (offset >= 'h100 && offset < 'h140 && (offset & 'hF) != 'hC) continue;
      apb.access(1'b0, 12'(offset), 32'h0, 4'h0, rdata, slverr);
      apb.access(1'b1, 12'(offset), 32'h1234_5678, 4'hF, rdata, slverr);
    end
    apb.access(1'b0, 12'hFFC, 32'h0, 4'h0, rdata, slverr);
    for (int offset = 1; offset < 4; offset++) begin
      apb.access(1'b0, 12'(REG_CTRL + offset), 32'h0, 4'h0, rdata, slverr);
      apb.access(1'b1, 12'(REG_IRQ_ENABLE + offset), 32'h1, 4'hF, rdata, slverr);
    end

    // Read-write registers keep what is written, and refuse partial strobes
    writable = '{REG_IRQ_ENABLE, REG_WR_TIMEOUT};
    for (int source = 0; source < NUM_FSRC; source++) begin
      writable.push_back(REG_THRESH_BASE + 12'(4 * source));
      writable.push_back(REG_LEAK_BASE + 12'(4 * source));
    end
    for (int region = 0; region < NUM_REGIONS; region++)
      for (int word = 0; word < 3; word++) writable.push_back(REG_REGION_BASE + 12'(16 * region + 4 * word));
    foreach (writable[i]) begin
      logic [31:0] original;
      reg_read(writable[i], original);
      apb.access(1'b1, writable[i], 32'hA5A5_5A5A, 4'h3, rdata, slverr);
      reg_read(writable[i], rdata);
      reg_write(writable[i], writable[i] == REG_WR_TIMEOUT ? 32'h0000_0006 : 32'hFFFF_FFFF);
      reg_read(writable[i], rdata);
      reg_write(writable[i], writable[i] == REG_WR_TIMEOUT ? 32'h0000_0001 : 32'h0000_0000);
      reg_read(writable[i], rdata);
      reg_write(writable[i], original);
      reg_read(writable[i], rdata);
    end

    // Illegal values
    apb.access(1'b1, REG_CTRL, 32'h3, 4'hF, rdata, slverr);
    apb.access(1'b1, REG_LATENCY, 32'd7, 4'hF, rdata, slverr);
    apb.access(1'b1, REG_LATENCY, 32'd257, 4'hF, rdata, slverr);
    apb.access(1'b1, REG_LATENCY, 32'd0, 4'hF, rdata, slverr);
    apb.access(1'b1, REG_WR_TIMEOUT, 32'd0, 4'hF, rdata, slverr);
    apb.access(1'b1, REG_WR_TIMEOUT, 32'd7, 4'hF, rdata, slverr);
    apb.access(1'b1, REG_WR_TIMEOUT, 32'h0001_0006, 4'hF, rdata, slverr);
    apb.access(1'b1, REG_CTRL, 32'h2, 4'h7, rdata, slverr);
    reg_read(REG_CTRL, rdata);
    reg_read(REG_LATENCY, rdata);
    reg_read(REG_WR_TIMEOUT, rdata);

    // Requests that wait for a resync show as pending
    reg_write(REG_LATENCY, 32'd128);
    reg_read(REG_LATENCY, rdata);
    reg_read(REG_STATUS, rdata);
    reg_write(REG_LATENCY, 32'd64);
    reg_write(REG_CTRL, 32'h0);
    reg_read(REG_STATUS, rdata);
    reg_write(REG_CTRL, 32'h1);
    reg_read(REG_STATUS, rdata);
    reg_read(REG_CTRL, rdata);
    reg_write(REG_CTRL, 32'h2);
    reg_read(REG_STATUS, rdata);

    // Interrupt status is write-one-to-clear, enables drive fault_irq
    reg_write(REG_IRQ_STATUS, 32'h1F);
    reg_read(REG_IRQ_STATUS, rdata);
    reg_write(REG_IRQ_ENABLE, 32'h1F);
    reg_read(REG_IRQ_ENABLE, rdata);
    cycles(4);
    expect_that(fault_irq === 1'b0, "fault_irq set with no status bit");
    reg_write(REG_IRQ_ENABLE, 32'h0);

    wait_lead_at_idle(100000);
    drain(64);
    read_status();
    check_memory();
    finish(1000);
  endtask

  // THROUGHPUT
  // Both cores retire two records a cycle. The stall figure counts, outside
  // halts, the cycles in which the lead core model was held by the subsystem.
  task automatic test_throughput(store_place_e place, int unsigned write_latency, bit limit,
                                 string label);
    longint unsigned stall_start;
    longint unsigned first_cycle;
    longint unsigned last_cycle;
    longint unsigned stalls;
    logic [31:0]     stat_stall;
    real             percent;

    gen = new(seed);
    gen.throughput_program(place, 120);
    load_program(gen.prog);
    hlsc_ref_expect_no_faults(1);
    lead_core.knobs.full_rate();
    trail_core.knobs.full_rate();
    mem.aw_ready_pct = 100;
    mem.w_ready_pct  = 100;
    mem.ar_ready_pct = 100;
    if (write_latency != 0) begin
      mem.write_latency_min = write_latency - 4;
      mem.write_latency_max = write_latency - 4;
    end
    start();
    resync(256, MODE_ROLLBACK);

    stall_start = lead_core.stalled_cycles();
    first_cycle = tb_cycle;
    wait_lead_at_idle(400000);
    last_cycle = tb_cycle;
    stalls     = lead_core.stalled_cycles() - stall_start;
    percent    = 100.0 * real'(stalls) / real'(last_cycle - first_cycle);
    $display("MEASURE lead_stall_pct%s %0.3f", label, percent);
    notes.push_back($sformatf("%0d stall cycles in %0d", stalls, last_cycle - first_cycle));
    drain(256);
    reg_read(REG_STAT_STALL, stat_stall);
    expect_that(longint'(stat_stall) >= longint'(lead_core.stalled_cycles()),
                $sformatf("STAT_STALL %0d below the %0d stall cycles of the core model", stat_stall,
                          lead_core.stalled_cycles()));
    if (limit) expect_that(percent <= 1.0, $sformatf("lead stalled on %0.3f%% of cycles", percent));
    check_all_verified(256);
    check_memory();
    finish(20000);
  endtask

  // DETECTION LATENCY
  // One fault of each record kind, each in a run of its own after a reset.
  task automatic test_detect_latency();
    longint worst;
    random_program(4000, 1'b0);
    worst = 0;
    for (int kind = 0; kind < 3; kind++) begin
      start();
      set_mode(MODE_DETECT);
      device_region();
      wait_records(model_count(N_LEAD_RECORDS) + 1000, 20000);
      // An injection that meets no record of its kind is repeated
      for (int attempt = 0; attempt < 8 && !safe_state; attempt++) begin
        case (kind)
          0: trail_core.corrupt_record(FLD_PC, 32'h0000_0100);
          1: trail_core.delay_retirement(80);
          default: lead_core.corrupt_next_write(64'hFFFF_FFFF_FFFF_FFFF);
        endcase
        for (int wait_cycle = 0; wait_cycle < 600 && !safe_state; wait_cycle++) cycles(1);
      end
      expect_that(safe_state === 1'b1, $sformatf("fault of kind %0d never flagged", kind));
      cycles(20);
      if (model_count(N_DETECT_MAX) > worst) worst = model_count(N_DETECT_MAX);
      read_status();
    end
    $display("MEASURE detect_latency_max %0d", worst);
    expect_that(worst <= 8, $sformatf("a fault was flagged %0d cycles after its deadline", worst));
    finish(2000);
  endtask

  // ROLLBACK
  // Thresholds at their top keep every fault transient, so each one rolls back.
  task automatic transient_faults();
    for (int source = 0; source < NUM_FSRC; source++) begin
      reg_write(REG_THRESH_BASE + 12'(4 * source), 32'd255);
      reg_write(REG_LEAK_BASE + 12'(4 * source), 32'd0);
    end
  endtask

  task automatic wait_rollbacks(longint count, longint unsigned limit);
    longint unsigned start_cycle;
    start_cycle = tb_cycle;
    while (model_count(N_ROLLBACKS) < count && tb_cycle < start_cycle + limit) cycles(4);
    expect_that(model_count(N_ROLLBACKS) >= count, $sformatf("rollback %0d did not complete",
                                                             count));
  endtask

  // One fault of each record kind and a load-address fault, each rolled back
  task automatic test_rollback_time();
    random_program(6000, 1'b0);
    start();
    device_region();
    transient_faults();
    for (int round = 0; round < 6; round++) begin
      wait_records(model_count(N_LEAD_RECORDS) + 700, 20000);
      case (round % 3)
        0: trail_core.corrupt_record(FLD_PC, 32'h0000_0010);
        1: trail_core.delay_retirement(90);
        default: lead_core.corrupt_next_write(64'hFFFF_FFFF_FFFF_FFFF);
      endcase
      wait_rollbacks(round + 1, 20000);
    end
    wait_lead_at_idle(400000);
    drain(64);
    read_status();
    check_memory();
    $display("MEASURE rollback_cycles_max %0d", model_count(N_ROLLBACK_MAX));
    $display("MEASURE detect_latency_max %0d", model_count(N_DETECT_MAX));
    expect_that(model_count(N_ROLLBACK_MAX) <= 150,
                $sformatf("a rollback took %0d cycles", model_count(N_ROLLBACK_MAX)));
    expect_that(model_count(N_SAFE) == 0, "safe state entered");
    finish(4000);
  endtask

  // A fault in the same cycle that an interrupt is pending at the lead
  task automatic test_rollback_irq_pending();
    hlsc_tb_irq_knobs irq;
    gen = new(seed);
    gen.length   = 3000;
    gen.mie_mask = 32'h0001_0888;
    gen.random_program();
    load_program(gen.prog);
    irq = get_irq_knobs();
    irq.enable          = 1'b1;
    irq.raise_per_mille = 2;
    irq.seed            = seed;
    start();
    device_region();
    transient_faults();
    for (int round = 0; round < 4; round++) begin
      wait_records(model_count(N_LEAD_RECORDS) + 800, 20000);
      while (lead_bus_irq() == '0) cycles(1);
      trail_core.corrupt_record(FLD_PC, 32'h0000_0010);
      wait_rollbacks(round + 1, 20000);
    end
    wait_lead_at_idle(400000);
    irq.enable = 1'b0;
    drain(64);
    read_status();
    check_memory();
    expect_that(model_count(N_MISMATCH_IRQ) >= 1, "no mismatch met a pending interrupt");
    finish(4000);
  endtask

  // Faults injected at random through a run, each rolled back
  task automatic rollback_run(int unsigned faults, int unsigned spacing, bit irq_on,
                              longint unsigned min_verified, bit fifo_check = 1'b0);
    hlsc_tb_irq_knobs irq;
    irq = get_irq_knobs();
    irq.enable          = irq_on;
    irq.raise_per_mille = 3;
    irq.seed            = seed;
    start();
    device_region();
    transient_faults();
    for (int round = 0; round < faults; round++) begin
      wait_records(model_count(N_LEAD_RECORDS) + spacing, 40000);
      trail_core.corrupt_record(FLD_PC, 32'h0000_0010);
      wait_rollbacks(round + 1, 40000);
    end
    wait_lead_at_idle(300000);
    irq.enable = 1'b0;
    drain(64);
    read_status();
    check_memory();
    expect_that(model_count(N_SAFE) == 0, "safe state entered");
    if (fifo_check) board.check_fifo_once(longint'(mem.fifo_pops));
    finish(min_verified);
  endtask

  // A read of a device register waits behind a held device store when the
  // rollback halts the cores. It is answered locally and must not be replayed.
  task automatic test_rollback_se_read_waiting();
    hlsc_tb_asm image;
    image = new();
    emit_vectors(image);
    emit_init(image, '0, 1'b0);
    image.li(S3, 40);
    image.label("round");
    image.addi(A2, A2, 1);
    image.sw(A2, S1, DEV_CMD_OFFSET);
    image.lw(A0, S1, DEV_STATUS_OFFSET);
    image.sw(A0, S0, 0);
    image.lw(A1, S1, DEV_FIFO_OFFSET);
    image.sw(A1, S0, 4);
    image.addi(S0, S0, 8);
    image.addi(S3, S3, -1);
    image.bnez(S3, "round");
    emit_idle(image);
    load_program(image);
    start();
    device_region();
    transient_faults();
    for (int round = 0; round < 4; round++) begin
      wait_records(model_count(N_LEAD_RECORDS) + 60 + 17 * round, 40000);
      trail_core.corrupt_record(FLD_PC, 32'h0000_0010);
      wait_rollbacks(round + 1, 40000);
    end
    wait_lead_at_idle(300000);
    drain(64);
    read_status();
    check_memory();
    board.check_fifo_once(longint'(mem.fifo_pops));
    finish(200);
  endtask

  // A rollback while the buffer is full of stores and a released store is
  // answered with an error. Line 4 is left out of mie, because only software
  // on APB clears the write-error status. The buffer is full when the lead
  // fence is closed for its room. Releases are held back for 60 cycles before
  // the fault, so that no entry leaves and opens the fence at the fault, and
  // let go at the fault, so that an erroring store is answered in the rollback.
  task automatic test_rollback_sb_full_werr();
    hlsc_tb_asm image;
    image = new();
    emit_vectors(image);
    emit_init(image, '0, 1'b0);
    foreach (SAVED[i]) image.li(SAVED[i], 32'h0101_0101 * (i + 3));
    image.li(T0, RAM_WINDOW);
    image.li(S3, 300);
    image.label("burst");
    foreach (SAVED[i]) image.sw(SAVED[i], T0, 4 * i);
    image.sw(A0, S2, 0);
    image.addi(T0, T0, 64);
    image.addi(S3, S3, -1);
    image.bnez(S3, "burst");
    emit_idle(image);
    load_program(image);
    lead_core.knobs.full_rate();
    trail_core.knobs.full_rate();
    mem.write_latency_min = 2;
    mem.write_latency_max = 6;
    mem.aw_ready_pct      = 60;
    start();
    device_region();
    transient_faults();
    resync(256, MODE_ROLLBACK);
    for (int round = 0; round < 6; round++) begin
      longint unsigned start_cycle;
      longint          most;
      longint          retired;
      longint          deadline;
      start_cycle = tb_cycle;
      most        = 0;
      while (!(model_count(N_SB_ROOM_SHORT) && hlsc_tb_top.lead_bus.fence_en) &&
             tb_cycle < start_cycle + 5000) begin
        cycles(1);
        if (model_count(N_SB_USED) > most) most = model_count(N_SB_USED);
      end
      retired = trail_core.retired_records();
      trail_core.corrupt_record(FLD_PC, 32'h0000_0010);
      while (trail_core.retired_records() == retired && tb_cycle < start_cycle + 8000) cycles(1);
      deadline = model_count(N_TRAIL_LAST_DEADLINE);
      while (longint'(tb_cycle) + 60 < deadline) cycles(1);
      mem.aw_ready_pct = 0;
      while (longint'(tb_cycle) < deadline) cycles(1);
      mem.aw_ready_pct = 100;
      mem.w_ready_pct  = 100;
      wait_rollbacks(round + 1, 40000);
      mem.aw_ready_pct = 60;
      mem.w_ready_pct  = 80;
      notes.push_back($sformatf("round %0d: %0d stores buffered before the fault, %0d at the fault",
                                round, most, model_count(N_RB_SB_USED)));
      expect_that(model_count(N_RB_ROOM_SHORT) == 1,
                  $sformatf("round %0d: the lead fence was not closed for store-buffer room at the fault",
                            round));
      expect_that(model_count(N_HALT_WERR) == round + 1,
                  $sformatf("round %0d: no write error from just before the fault to the end of the rollback",
                            round));
      reg_write(REG_IRQ_STATUS, 32'h1F);
    end
    wait_lead_at_idle(400000);
    drain(256);
    read_status();
    check_memory();
    expect_that(model_count(N_WERR) >= 1, "no released store was answered with an error");
    expect_that(model_count(N_HALT_WERR) >= 1,
                "no rollback met a full buffer and a write error together");
    notes.push_back($sformatf("%0d rollbacks with a full buffer, %0d of them with a write error",
                              model_count(N_HALT_SB_FULL), model_count(N_HALT_WERR)));
    finish(3000);
  endtask

  // A device read 150 cycles from its answer when the fault comes
  task automatic test_rollback_slow_device();
    mem.read_latency_min = 150;
    mem.read_latency_max = 150;
    load_program(status_poll(16));
    start();
    device_region();
    transient_faults();
    wait_records(30, 20000);
    trail_core.corrupt_record(FLD_PC, 32'h0000_0010);
    wait_rollbacks(1, 40000);
    wait_lead_at_idle(100000);
    drain(64);
    read_status();
    check_memory();
    $display("MEASURE rollback_cycles_max %0d", model_count(N_ROLLBACK_MAX));
    expect_that(model_count(N_ROLLBACK_MAX) <= 150,
                $sformatf("a rollback took %0d cycles", model_count(N_ROLLBACK_MAX)));
    finish(40);
  endtask

  // Ordinary reads in flight at the fault answer late, after the resume
  task automatic test_late_read_after_rollback();
    mem.read_latency_min = 40;
    mem.read_latency_max = 90;
    random_program(3000, 1'b0);
    rollback_run(4, 500, 1'b0, 1500);
  endtask

  // The lead flips its own branch operand, so the faulty path skips a WFI
  // that the re-executed path reaches with no event logged for it.
  task automatic test_replay_wfi();
    hlsc_tb_asm image;
    hlsc_tb_irq_knobs irq;
    image = new();
    emit_vectors(image);
    emit_init(image, ALL_IRQ_MASK, 1'b1);
    image.li(S3, 12);
    image.label("round");
    image.li(A0, 0);
    for (int pad = 0; pad < 24; pad++) image.addi(A1, A1, 1);
    image.beq(A0, ZERO, "sleep");
    image.j("after");
    image.label("sleep");
    image.wfi();
    image.label("after");
    image.sw(A1, S0, 0);
    image.addi(S3, S3, -1);
    image.bnez(S3, "round");
    emit_idle(image);
    load_program(image);
    irq = get_irq_knobs();
    irq.enable          = 1'b1;
    irq.raise_per_mille = 0;
    irq.wake_after      = 20;
    irq.seed            = seed;
    start();
    device_region();
    transient_faults();
    for (int round = 0; round < 3; round++) begin
      wait_pc_between(lead_core, image.addr_of("round") + 8, image.addr_of("round") + 96, 20000);
      lead_core.flip_register_bit(int'(A0), 0);
      wait_rollbacks(round + 1, 40000);
    end
    wait_lead_at_idle(300000);
    irq.enable = 1'b0;
    drain(64);
    read_status();
    check_memory();
    notes.push_back($sformatf("%0d replay faults", model_count(N_REPLAY_FAULTS)));
    finish(100);
  endtask

  // A corrupted ordinary load address on the lead before device reads
  task automatic test_replay_addr_mismatch();
    hlsc_tb_asm image;
    image = new();
    emit_vectors(image);
    emit_init(image, '0, 1'b0);
    image.li(S3, 30);
    image.li(A3, RAM_BASE + 32'h400);
    image.label("round");
    image.lw(A0, A3, 0);
    image.lw(A1, S1, DEV_FIFO_OFFSET);
    image.lw(A2, S1, DEV_FIFO_OFFSET);
    image.label("merge");
    image.add(A0, A0, A1);
    image.sw(A0, S0, 0);
    image.sw(A2, S0, 4);
    image.addi(S0, S0, 8);
    image.addi(S3, S3, -1);
    image.bnez(S3, "round");
    emit_idle(image);
    load_program(image);
    start();
    device_region();
    transient_faults();
    // The flip waits until no load of the lead is in flight
    for (int round = 0; round < 3; round++) begin
      wait_records(model_count(N_LEAD_RECORDS) + 40, 20000);
      wait_pc_between(lead_core, image.addr_of("merge"), image.addr_of("merge") + 20, 20000);
      lead_core.flip_register_bit(int'(A3), 2);
      wait_rollbacks(round + 1, 40000);
    end
    wait_lead_at_idle(300000);
    drain(64);
    read_status();
    check_memory();
    board.check_fifo_once(longint'(mem.fifo_pops));
    expect_that(model_count(N_REPLAY_FAULTS) == 0, "an ordinary read ended a replay");
    finish(200);
  endtask

  // A rollback into the NMI handler loads NMI-in-service
  task automatic test_nmi_in_service_rollback();
    hlsc_tb_irq_knobs irq;
    load_program(nmi_handler(600));
    irq = get_irq_knobs();
    irq.enable          = 1'b1;
    irq.raise_per_mille = 0;
    irq.nmi_per_mille   = 2;
    irq.seed            = seed;
    start();
    device_region();
    transient_faults();
    resync(256, MODE_ROLLBACK);
    for (int round = 0; round < 3; round++) begin
      longint unsigned start_cycle;
      start_cycle = tb_cycle;
      while (!trail_core.state().nmi_active && tb_cycle < start_cycle + 20000) cycles(1);
      trail_core.corrupt_record(FLD_PC, 32'h0000_0010);
      wait_rollbacks(round + 1, 40000);
    end
    irq.enable = 1'b0;
    wait_lead_at_idle(300000);
    drain(256);
    read_status();
    check_memory();
    expect_that(board.nmi_loads >= 1, "no rollback loaded NMI-in-service");
    finish(1000);
  endtask

  // The interconnect stalls writes until the buffer is full of verified
  // stores, and a corrupted lead write must still be flagged in time.
  task automatic test_write_stall_detection();
    random_program(4000, 1'b0);
    start();
    set_mode(MODE_DETECT);
    device_region();
    wait_records(1000, 20000);
    mem.aw_ready_pct = 0;
    wait_records(model_count(N_LEAD_RECORDS) + 600, 20000);
    lead_core.corrupt_next_write(64'hFFFF_FFFF_FFFF_FFFF);
    cycles(400);
    mem.aw_ready_pct = 80;
    fault_run_end(FSRC_LEADBUS);
    $display("MEASURE detect_latency_max %0d", model_count(N_DETECT_MAX));
    finish(1000);
  endtask

  // Latency changes through resyncs while stores and reads are in flight
  task automatic test_resync_stores_in_flight();
    random_program(5000, 1'b0);
    hlsc_ref_expect_no_faults(1);
    mem.write_latency_min = 10;
    mem.write_latency_max = 40;
    start();
    device_region();
    for (int step = 0; step < 4; step++) begin
      wait_records(model_count(N_LEAD_RECORDS) + 1500, 40000);
      resync(step == 0 ? 128 : step == 1 ? 32 : step == 2 ? 256 : 64, MODE_ROLLBACK);
    end
    wait_lead_at_idle(300000);
    drain(64);
    read_status();
    check_memory();
    expect_that(model_count(N_RESYNCS) == 4, "not every resync completed");
    finish(4000);
  endtask

  // INTERRUPTS
  task automatic irq_run(hlsc_tb_asm program_image, int unsigned latency, int unsigned irq_rate,
                         int unsigned nmi_rate, bit nmi_at_wfi, longint unsigned min_verified);
    hlsc_tb_irq_knobs irq;
    load_program(program_image);
    hlsc_ref_expect_no_faults(1);
    irq = get_irq_knobs();
    irq.enable          = 1'b1;
    irq.raise_per_mille = irq_rate;
    irq.nmi_per_mille   = nmi_rate;
    irq.nmi_at_wfi      = nmi_at_wfi;
    irq.seed            = seed;
    if (latency < 32) short_latency_cores();
    start();
    device_region();
    if (latency != 64) resync(latency, MODE_ROLLBACK);
    wait_lead_at_idle(400000);
    irq.enable = 1'b0;
    drain(latency);
    read_status();
    check_all_verified(latency);
    check_memory();
    expect_that(board.irq_pair_mismatches == 0,
                $sformatf("%0d interrupts taken at different numbers", board.irq_pair_mismatches));
    expect_that(model_count(N_EVENTS) >= 1, "no interrupt event logged");
    notes.push_back($sformatf("%0d events logged, %0d delivered, %0d interrupt pairs",
                              model_count(N_EVENTS), model_count(N_EVENTS_DELIVERED),
                              board.irq_pairs));
    finish(min_verified);
  endtask

  // Line 4 stays high until software clears IRQ_STATUS.WERR over APB, which
  // the programs cannot do, so they leave it out of mie. NMIs come only with the
  // NMI program, because the runtime's handler cannot take one inside another.
  task automatic test_irq_random();
    gen = new(seed);
    gen.length = 3000;
    gen.mie_mask = 32'h0001_0888;
    gen.random_program();
    irq_run(gen.prog, 64, 1, 0, 1'b0, 3000);
  endtask

  task automatic test_nmi_once(int unsigned latency);
    irq_run(nmi_handler(400), latency, 0, 8, 1'b0, 1500);
  endtask

  task automatic test_wfi_nmi();
    irq_run(wfi_sequence(8), 64, 3, 0, 1'b1, 50);
  endtask

  // Interrupts while the trailing core stalls at random
  task automatic test_irq_delivery_stalls();
    gen = new(seed);
    gen.length = 3000;
    gen.mie_mask = 32'h0001_0888;
    gen.random_program();
    trail_core.knobs.full_rate();
    trail_core.knobs.stall_pct = 3;
    trail_core.knobs.stall_max = 8;
    irq_run(gen.prog, 64, 1, 0, 1'b0, 2000);
  endtask

  // Device reads, interrupts and rollbacks together
  task automatic test_replay_irq_rtc();
    gen = new(seed);
    gen.length = 3000;
    gen.mie_mask = 32'h0001_0888;
    gen.weight[GEN_LOAD_DEV] = 10;
    gen.random_program();
    load_program(gen.prog);
    rollback_run(4, 600, 1'b1, 1500, 1'b1);
  endtask

  // MODE CHANGES
  // Split mode: both cores run free, the trailing core reaches the
  // interconnect with ID bit 4 set, and nothing is compared.
  task automatic test_split_traffic();
    hlsc_tb_irq_knobs irq;
    logic [31:0]      verify_in;
    logic [31:0]      verify_out;
    logic [31:0]      status;
    longint           verified_split;
    longint           records_split;
    // Both cores share the stack and data, so anything that lets them drift apart
    // (traps, counters, device reads, taken interrupts) would let the trailing core
    // overwrite the lead's state. The lines are raised but left disabled.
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
    gen.weight[GEN_LOAD_ERR]   = 4;
    gen.weight[GEN_STORE_ERR]  = 3;
    gen.random_program();
    load_program(gen.prog);
    hlsc_ref_expect_no_faults(1);
    mem.ar_ready_pct      = 50;
    mem.aw_ready_pct      = 60;
    mem.w_ready_pct       = 60;
    mem.read_latency_max  = 30;
    mem.write_latency_max = 30;
    irq = get_irq_knobs();
    irq.enable          = 1'b1;
    irq.raise_per_mille = 2;
    irq.seed            = seed;
    start();
    device_region();
    wait_records(800, 20000);

    // Into split mode
    resync(64, MODE_SPLIT);
    reg_read(REG_STATUS, status);
    expect_that(status[1:0] == MODE_SPLIT, $sformatf("STATUS.MODE %0d after the resync to split",
                                                    status[1:0]));
    reg_read(REG_STAT_VERIFY, verify_in);
    verified_split = model_count(N_VERIFIED);
    records_split  = model_count(N_LEAD_RECORDS);

    // Trailing records that the compare would flag
    trail_core.corrupt_record(FLD_PC, 32'h0000_0010);
    wait_records(model_count(N_LEAD_RECORDS) + 700, 40000);
    trail_core.corrupt_record(FLD_RD_VAL, 32'h0000_0100);
    wait_records(model_count(N_LEAD_RECORDS) + 800, 40000);
    reg_read(REG_STAT_VERIFY, verify_out);
    expect_that(verify_out == verify_in, $sformatf("STAT_VERIFY moved from %0d to %0d in split mode",
                                                  verify_in, verify_out));
    expect_that(model_count(N_VERIFIED) == verified_split, "records verified in split mode");

    // Back to lockstep while both cores still store
    resync(64, MODE_ROLLBACK);
    reg_read(REG_STATUS, status);
    expect_that(status[1:0] == MODE_ROLLBACK, $sformatf("STATUS.MODE %0d after the resync back",
                                                       status[1:0]));
    expect_that(model_count(N_LEAD_RECORDS) - records_split >= 1500,
                $sformatf("%0d lead records in split mode",
                          model_count(N_LEAD_RECORDS) - records_split));
    expect_that(model_count(N_SPLIT_READS) >= 50,
                $sformatf("%0d trailing reads sent", model_count(N_SPLIT_READS)));
    expect_that(model_count(N_SPLIT_WRITES) >= 50,
                $sformatf("%0d trailing writes sent", model_count(N_SPLIT_WRITES)));
    expect_that(model_count(N_SPLIT_READ_ANSWERS) == model_count(N_SPLIT_READS),
                $sformatf("%0d of %0d trailing reads answered", model_count(N_SPLIT_READ_ANSWERS),
                          model_count(N_SPLIT_READS)));
    expect_that(model_count(N_SPLIT_WRITE_ANSWERS) == model_count(N_SPLIT_WRITES),
                $sformatf("%0d of %0d trailing writes answered",
                          model_count(N_SPLIT_WRITE_ANSWERS), model_count(N_SPLIT_WRITES)));
    expect_that(model_count(N_SPLIT_IRQ) >= 1, "no interrupt line reached both cores in split mode");
    notes.push_back($sformatf("split mode: %0d lead records, %0d trailing reads, %0d trailing writes, %0d cycles with a line high",
                              model_count(N_LEAD_RECORDS) - records_split,
                              model_count(N_SPLIT_READS), model_count(N_SPLIT_WRITES),
                              model_count(N_SPLIT_IRQ)));

    // Lockstep again to the end of the program
    verified_base = model_count(N_VERIFIED);
    discarded_base = model_count(N_DISCARDED);
    records_base  = model_count(N_LEAD_RECORDS);
    wait_lead_at_idle(400000);
    irq.enable = 1'b0;
    drain(64);
    read_status();
    check_all_verified(64);
    check_memory();
    expect_that(model_count(N_VERIFIED) - verified_split >= 1000,
                $sformatf("%0d records verified after split mode",
                          model_count(N_VERIFIED) - verified_split));
    expect_that(model_count(N_RESYNCS) == 2, "not every resync completed");
    finish(1500);
  endtask

  // A switch between the lockstep modes governs a fault from the cycle after
  // the write. Each switch is checked with a fault that reaches the fault
  // manager in the write's access cycle, which the old mode still handles, or
  // in the cycle after it, which the new mode handles. A safe state ends a run,
  // so the two switches that lead to one come last, and the second after a
  // reset.
  task automatic mode_swap_round(mode_e to_mode, int offset, mode_e governing);
    logic [31:0] status;
    longint      rollbacks;
    bit          aimed;
    rollbacks = model_count(N_ROLLBACKS);
    mode_write_at_fault(to_mode, offset, aimed);
    reg_read(REG_STATUS, status);
    expect_that(status[1:0] == to_mode, $sformatf("STATUS.MODE %0d after the write, expected %0d",
                                                  status[1:0], to_mode));
    expect_that(model_count(N_LAST_FAULT_MODE) == governing,
                $sformatf("write to mode %0d at offset %0d: the model took the fault in mode %0d",
                          to_mode, offset, model_count(N_LAST_FAULT_MODE)));
    if (governing == MODE_DETECT) wait_safe_state(3000);
    else wait_rollbacks(rollbacks + 1, 20000);
    cycles(100);
    expect_that(safe_state === (governing == MODE_DETECT),
                $sformatf("write to mode %0d at offset %0d: safe_state %b", to_mode, offset,
                          safe_state));
    expect_that(model_count(N_ROLLBACKS) == rollbacks + (governing == MODE_ROLLBACK),
                $sformatf("write to mode %0d at offset %0d: %0d rollbacks", to_mode, offset,
                          model_count(N_ROLLBACKS) - rollbacks));
    notes.push_back($sformatf("write to mode %0d, fault %0d cycles after it: %s", to_mode, -offset,
                              safe_state ? "safe state" : "rollback"));
  endtask

  task automatic test_mode_swap();
    random_program(6000, 1'b0);
    start();
    device_region();
    transient_faults();
    set_mode(MODE_DETECT);
    wait_records(600, 20000);

    mode_swap_round(MODE_ROLLBACK, -1, MODE_ROLLBACK);
    wait_records(model_count(N_LEAD_RECORDS) + 600, 20000);
    mode_swap_round(MODE_DETECT, 0, MODE_ROLLBACK);
    wait_records(model_count(N_LEAD_RECORDS) + 600, 20000);
    mode_swap_round(MODE_ROLLBACK, 0, MODE_DETECT);
    read_status();

    restart_run();
    device_region();
    transient_faults();
    wait_records(model_count(N_LEAD_RECORDS) + 600, 20000);
    mode_swap_round(MODE_DETECT, -1, MODE_DETECT);
    read_status();
    drain(64);
    check_memory();
    finish(1500);
  endtask

  // The trailing core never raises halted after the rollback's halt request
  task automatic test_halt_timeout();
    logic [31:0] info;
    logic [31:0] bucket;
    longint unsigned start_cycle;
    random_program(4000, 1'b0);
    trail_core.knobs.ignore_halt = 1'b1;
    start();
    device_region();
    transient_faults();
    wait_records(1500, 20000);
    trail_core.corrupt_record(FLD_PC, 32'h0000_0010);

    // Clear the compare fault's record inside the halt, so that the timeout is recorded
    // first. The write waits a few cycles to stay clear of the cycle that sets FAULT.
    start_cycle = tb_cycle;
    while (!hlsc_tb_top.lead_bus.halt_req && tb_cycle < start_cycle + 3000) cycles(1);
    expect_that(hlsc_tb_top.lead_bus.halt_req === 1'b1, "no halt request after the fault");
    start_cycle = tb_cycle;
    cycles(8);
    reg_write(REG_IRQ_STATUS, 32'h1);
    expect_that(tb_cycle < start_cycle + 40, "first-fault record cleared too late");
    while (!safe_state && tb_cycle < start_cycle + 3000) cycles(1);
    expect_that(safe_state === 1'b1, "safe state not entered");
    expect_that(trail_core.is_halted() == 1'b0, "trailing core halted");
    cycles(50);
    reg_read(REG_FF_INFO, info);
    expect_that(info[31] && info[26:24] == FSRC_HALTTO,
                $sformatf("FF_INFO %08x, expected a halt timeout (source %0d)", info, FSRC_HALTTO));
    reg_read(REG_BUCKET_BASE + 12'(4 * FSRC_HALTTO), bucket);
    expect_that(bucket[7:0] == 1, $sformatf("halt-timeout bucket %0d", bucket[7:0]));
    expect_that(model_count(N_ROLLBACKS) == 0, "a rollback completed");
    read_status();
    expect_first_fault(FSRC_HALTTO);
    drain(64);
    check_memory();
    finish(1000);
  endtask

  // A wrong device address on the lead leaves a retained read that the
  // replay cannot match, so each replay ends early.
  task automatic test_replay_fault();
    hlsc_tb_asm  image;
    logic [31:0] replays;
    logic [31:0] bucket;
    longint      verified_after;
    image = new();
    emit_vectors(image);
    emit_init(image, '0, 1'b0);
    image.li(S3, 120);
    image.label("round");
    image.lw(A0, S1, DEV_FIFO_OFFSET);
    image.label("merge");
    image.addi(A0, A0, 3);
    image.sw(A0, S0, 0);
    image.addi(S0, S0, 4);
    for (int pad = 0; pad < 12; pad++) image.addi(A1, A1, 1);
    image.addi(S3, S3, -1);
    image.bnez(S3, "round");
    emit_idle(image);
    load_program(image);
    start();
    device_region();
    transient_faults();
    for (int round = 0; round < 3; round++) begin
      longint unsigned start_cycle;
      wait_records(model_count(N_LEAD_RECORDS) + 150, 20000);
      wait_pc_between(lead_core, image.addr_of("merge"), image.addr_of("merge") + 64, 20000);
      lead_core.flip_register_bit(int'(S1), 2);
      wait_rollbacks(round + 1, 40000);
      start_cycle = tb_cycle;
      while (model_count(N_REPLAY_FAULTS) < round + 1 && tb_cycle < start_cycle + 20000) cycles(4);
      expect_that(model_count(N_REPLAY_FAULTS) == round + 1,
                  $sformatf("%0d replay faults after rollback %0d", model_count(N_REPLAY_FAULTS),
                            round + 1));
    end
    verified_after = model_count(N_VERIFIED);
    wait_lead_at_idle(300000);
    drain(64);
    reg_read(REG_STAT_REPLAY, replays);
    expect_that(replays == 3, $sformatf("STAT_REPLAY %0d, expected 3", replays));
    reg_read(REG_BUCKET_BASE + 12'(4 * FSRC_REPLAY), bucket);
    expect_that(bucket[7:0] == 3, $sformatf("replay bucket %0d, expected 3", bucket[7:0]));
    read_status();
    check_memory();
    expect_that(safe_state === 1'b0, "safe state entered");
    expect_that(model_count(N_VERIFIED) - verified_after >= 200,
                $sformatf("%0d records verified after the last replay",
                          model_count(N_VERIFIED) - verified_after));
    finish(1000);
  endtask

  // DISPATCH
  // Every test runs in a fork of its own, so that Verilator emits it as a
  // function of its own. Inlined into one process, the tests made a single
  // function that took the C++ compiler more than five minutes.
  task automatic run_test(string name);
    bit found;
    case (name)
      "test_smoke_detect":          fork test_smoke_detect(); join
      "test_random_detect":         fork test_random_detect(); join
      "test_slot1_mismatch":        fork test_slot_mismatch(1); join
      "test_slot0_mismatch":        fork test_slot_mismatch(0); join
      "test_timing_fault":          fork test_timing_fault(); join
      "test_load_addr_fault":       fork test_load_addr_fault(); join
      "test_lead_bus_fault":        fork test_lead_bus_fault(); join
      "test_store_burst_l8":        fork test_store_burst(8); join
      "test_store_burst_l256":      fork test_store_burst(256); join
      "test_l8_trailing_stalls":    fork test_l8_trailing_stalls(); join
      "test_read_error_wrap":       fork test_read_error_wrap(); join
      "test_seq_wrap":              fork test_seq_wrap(); join
      "test_reset_mid_traffic":     fork test_reset_mid_traffic(); join
      "test_regs":                  fork test_regs(); join
      "test_throughput_l256":       fork test_throughput(PLACE_EVERY_FOURTH, 0, 1'b1, ""); join
      "test_throughput_l256_random": fork test_throughput(PLACE_RANDOM, 0, 1'b0, "_random"); join
      "test_throughput_l256_bursty": fork test_throughput(PLACE_BURSTY, 0, 1'b0, "_bursty"); join
      "test_write_roundtrip_48":    fork test_throughput(PLACE_EVERY_FOURTH, 48, 1'b0, "_roundtrip48"); join
      "test_detect_latency":        fork test_detect_latency(); join
      "test_rollback_time":         fork test_rollback_time(); join
      "test_rollback_irq_pending":  fork test_rollback_irq_pending(); join
      "test_irq_random":            fork test_irq_random(); join
      "test_nmi_once_l8":           fork test_nmi_once(8); join
      "test_nmi_once_l256":         fork test_nmi_once(256); join
      "test_wfi_nmi":               fork test_wfi_nmi(); join
      "test_irq_delivery_stalls":   fork test_irq_delivery_stalls(); join
      "test_replay_irq_rtc":        fork test_replay_irq_rtc(); join
      "test_rollback_se_read_waiting": fork test_rollback_se_read_waiting(); join
      "test_rollback_sb_full_werr": fork test_rollback_sb_full_werr(); join
      "test_rollback_slow_device":  fork test_rollback_slow_device(); join
      "test_late_read_after_rollback": fork test_late_read_after_rollback(); join
      "test_replay_wfi":            fork test_replay_wfi(); join
      "test_replay_addr_mismatch":  fork test_replay_addr_mismatch(); join
      "test_nmi_in_service_rollback": fork test_nmi_in_service_rollback(); join
      "test_write_stall_detection": fork test_write_stall_detection(); join
      "test_resync_stores_in_flight": fork test_resync_stores_in_flight(); join
      "test_split_traffic":         fork test_split_traffic(); join
      "test_mode_swap":             fork test_mode_swap(); join
      "test_halt_timeout":          fork test_halt_timeout(); join
      "test_replay_fault":          fork test_replay_fault(); join
      default: begin
        run_reach_test(name, found);
        if (!found) run_corner_test(name, found);
        if (!found) run_corner2_test(name, found);
        if (!found) run_closure_test(name, found);
        if (!found) run_cores_test(name, found);
        if (!found) run_halt_test(name, found);
        if (!found) run_wake_test(name, found);
        if (!found) run_nmi_test(name, found);
        if (!found) run_reset_test(name, found);
        if (!found) run_order_test(name, found);
        if (!found) run_pace_test(name, found);
        if (!found) run_wake_read_test(name, found);
        if (!found) run_port_hold_test(name, found);
        if (!found) run_orphan_test(name, found);
        if (!found) run_replay_wait_test(name, found);
        if (!found) $fatal(1, "unknown test %s", name);
      end
    endcase
  endtask
