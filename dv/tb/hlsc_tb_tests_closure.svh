  // A core retires up to two records a cycle, so a poll for one PC can miss it.
  // This waits until the next PC lies in a range of at least two instructions.
  task automatic wait_pc_between(hlsc_tb_core_model core, logic [31:0] from, logic [31:0] to,
                                 longint unsigned limit);
    longint unsigned start_cycle;
    start_cycle = tb_cycle;
    while (!(core.state().pc >= from && core.state().pc <= to) && tb_cycle < start_cycle + limit)
      cycles(1);
    expect_that(core.state().pc >= from && core.state().pc <= to,
                $sformatf("%s core did not reach %h to %h", core.name, from, to));
  endtask

  // READS AT A ROLLBACK HALT
  // Each round holds the W beat of a store, lets the trailing core show that
  // store with a wrong PC, and lets the W beat go so that the read behind it
  // is accepted a chosen number of cycles before halt_req rises. The halt
  // follows the compare fault by a fixed number of cycles, which the test
  // learns from the first rounds. A read in the first cycle of the halt needs
  // a presented read that the subsystem holds off, so in the last two rounds
  // the lead sends a store's W beat at once and its AW in the cycle before the
  // rise, and the read behind the store waits at ARREADY for that AW.
  localparam int unsigned HALT_ROUNDS    = 24;
  localparam int unsigned HALT_PAD       = 24;
  localparam int          HALT_RESULTS   = 16'h100;  // from s0
  localparam logic [31:0] HALT_CMD_VALUE = 32'hC0DE_0000;

  typedef enum int {
    HALT_READ_SE,
    HALT_READ_ORDINARY
  } halt_read_e;

  function automatic halt_read_e halt_round_kind(int unsigned round);
    return round % 2 == 0 ? HALT_READ_SE : HALT_READ_ORDINARY;
  endfunction

  function automatic void halt_pad(hlsc_tb_asm image, string name);
    image.label(name);
    for (int pad = 0; pad < HALT_PAD; pad++) image.addi(A1, A1, 1);
  endfunction

  function automatic void halt_read(hlsc_tb_asm image, halt_read_e kind, int result);
    image.lw(A0, S1, kind == HALT_READ_SE ? DEV_FIFO_OFFSET : DEV_CMD_OFFSET);
    image.sw(A0, S0, result);
  endfunction

  function automatic hlsc_tb_asm halt_read_program();
    hlsc_tb_asm image;
    image = new();
    emit_vectors(image);
    emit_init(image, '0, 1'b0);
    image.li(A2, HALT_CMD_VALUE);
    image.sw(A2, S1, DEV_CMD_OFFSET);
    image.li(T1, 3000);
    image.label("settle");
    image.addi(T1, T1, -1);
    image.bnez(T1, "settle");
    for (int unsigned round = 0; round < HALT_ROUNDS; round++) begin
      halt_pad(image, $sformatf("pad_%0d", round));
      image.sw(A1, S0, 0);
      image.label($sformatf("load_%0d", round));
      halt_read(image, halt_round_kind(round), HALT_RESULTS + 4 * int'(round));
    end
    for (int unsigned fill = 0; fill < 2; fill++) begin
      image.li(T1, 400);
      image.label($sformatf("fill_wait_%0d", fill));
      image.addi(T1, T1, -1);
      image.bnez(T1, $sformatf("fill_wait_%0d", fill));
      halt_pad(image, $sformatf("fill_pad_%0d", fill));
      image.label($sformatf("fill_store_%0d", fill));
      image.sw(A1, S0, 4);
      halt_read(image, halt_round_kind(fill), HALT_RESULTS + 4 * int'(HALT_ROUNDS + fill));
    end
    emit_idle(image);
    return image;
  endfunction

  // Waits until the lead is past the first half of a pad, so that the store
  // before it has been written
  task automatic wait_in_pad(string name, longint unsigned limit);
    logic [31:0]     from;
    longint unsigned start_cycle;
    from        = prog.addr_of(name) + 4 * (HALT_PAD / 2);
    start_cycle = tb_cycle;
    while (!(lead_core.state().pc >= from && lead_core.state().pc < from + 2 * HALT_PAD) &&
           tb_cycle < start_cycle + limit)
      cycles(1);
    expect_that(tb_cycle < start_cycle + limit, $sformatf("lead did not reach %s", name));
  endtask

  function automatic longint halt_bin(halt_read_e kind, int offset);
    case ({kind == HALT_READ_ORDINARY, offset == -1, offset == 0})
      3'b000:  return model_count(N_HALT_SE_READS_BEFORE2);
      3'b010:  return model_count(N_HALT_SE_READS_BEFORE1);
      3'b001:  return model_count(N_HALT_SE_READS_AT);
      3'b100:  return model_count(N_HALT_READS_BEFORE2);
      3'b110:  return model_count(N_HALT_READS_BEFORE1);
      default: return model_count(N_HALT_READS_AT);
    endcase
  endfunction

  // One aimed round: returns the offset of the acceptance from the rise
  task automatic halt_aimed_round(int unsigned round, int offset, int decide, bit hold_ar,
                                  output int seen);
    logic [SEQ_W-1:0] store_seq;
    longint           deadline;
    longint           target;
    longint           accepted;
    longint           reads;
    longint unsigned  start_cycle;
    wait_in_pad($sformatf("pad_%0d", round), 40000);
    lead_core.knobs.hold_w = 1'b1;
    start_cycle = tb_cycle;
    while (lead_core.state().pc != prog.addr_of($sformatf("load_%0d", round)) &&
           tb_cycle < start_cycle + 2000)
      cycles(1);
    store_seq = lead_core.last_seq();
    trail_core.corrupt_record_at(store_seq, FLD_PC, 32'h0000_0010);
    deadline = hlsc_ref_lead_deadline(int'(store_seq));
    target   = deadline + decide + offset;
    while (longint'(tb_cycle) < target - 1) cycles(1);
    reads = model_count(N_LEAD_READS);
    lead_core.knobs.hold_w = 1'b0;

    // The read's AR handshake is counted by the edge that ends its cycle
    accepted = -1;
    while (accepted < 0 && tb_cycle < start_cycle + 4000) begin
      cycles(1);
      if (model_count(N_LEAD_READS) != reads) accepted = longint'(tb_cycle) - 1;
      if (hold_ar && longint'(tb_cycle) == target) mem.ar_ready_pct = 0;
    end
    if (hold_ar) begin
      while (longint'(tb_cycle) < target + 6) cycles(1);
      mem.ar_ready_pct = 100;
    end
    wait_rollbacks(model_count(N_ROLLBACKS) + 1, 40000);
    seen = int'(accepted - model_count(N_RB_RISE));
    notes.push_back($sformatf("round %0d: %s read aimed at %0d, accepted %0d cycles from the rise",
                              round, halt_round_kind(round) == HALT_READ_SE ? "device" : "ordinary",
                              offset, seen));
  endtask

  // The store's AW follows its W by L + 1 cycles, which puts it in the cycle
  // before the rise of the rollback that the store's own compare fault starts.
  // The pad is straight code, so the store's number is known ahead.
  task automatic halt_fill_round(int unsigned fill, int unsigned latency);
    logic [31:0] store_pc;
    wait_in_pad($sformatf("fill_pad_%0d", fill), 400000);
    store_pc = prog.addr_of($sformatf("fill_store_%0d", fill));
    lead_core.knobs.aw_after_w = latency + 1;
    trail_core.corrupt_record_at(lead_core.next_seq() +
                                 SEQ_W'((store_pc - lead_core.state().pc) / 4),
                                 FLD_PC, 32'h0000_0010);
    wait_rollbacks(model_count(N_ROLLBACKS) + 1, 40000);

    // Later stores go out whole again. A store held behind its AW would leave a
    // backlog of records at two a cycle, and the next round's fault would come late.
    lead_core.knobs.aw_after_w = 0;
    notes.push_back($sformatf("fill round %0d: fault in %0d, halt_req rose in %0d", fill,
                              model_count(N_RB_FAULT), model_count(N_RB_RISE)));
  endtask

  task automatic test_read_at_halt();
    int unsigned latency;
    int          decide;
    int          faults;
    int          aimed_hits[2][4];
    longint      pops;
    longint      device_reads[logic [31:0]];
    logic [31:0] fifo_values[$];
    latency = 8;
    void'($value$plusargs("LAT=%d", latency));
    load_program(halt_read_program());
    lead_core.knobs.full_rate();
    trail_core.knobs.full_rate();
    mem.ar_ready_pct      = 100;
    mem.read_latency_min  = 2;
    mem.read_latency_max  = 2;
    start();
    reg_write(REG_REGION_BASE + 12'h0, DEV_FIFO);
    reg_write(REG_REGION_BASE + 12'h4, ~32'h3);
    reg_write(REG_REGION_BASE + 12'h8, 32'h1);
    transient_faults();
    resync(latency, MODE_ROLLBACK);

      // Aimed rounds, at each offset of its kind in turn and again where one
    // was missed. A device read goes out two cycles after its acceptance, so
    // one accepted three cycles before the rise is the one the interconnect
    // takes before the halt. That one and an ordinary read two cycles before
    // meet an interconnect that holds ARREADY low across the rise.
    decide = 2;
    faults = 0;
    for (int unsigned round = 0; round < HALT_ROUNDS; round++) begin
      halt_read_e kind;
      int         offset;
      int         seen;
      kind   = halt_round_kind(round);
      offset = 0;
      for (int aim = kind == HALT_READ_SE ? -3 : -2; aim < 0 && offset == 0; aim++)
        if (aimed_hits[kind][aim+3] == 0) offset = aim;
      if (offset == 0) continue;
      halt_aimed_round(round, offset, decide, offset == (kind == HALT_READ_SE ? -3 : -2), seen);
      faults++;
      if (seen >= -3 && seen <= 0) aimed_hits[kind][seen+3]++;
      if (seen != offset && seen >= -5 && seen <= 2) decide += offset - seen;
    end

    // A read held at the port into the first cycle of the halt. The skewed
    // channels start in a pad, with no store waiting to be written.
    wait_in_pad("fill_pad_0", 400000);
    lead_core.knobs.skew_channels = 1'b1;
    lead_core.knobs.read_past_aw  = 1'b1;
    for (int unsigned fill = 0; fill < 2; fill++) begin
      halt_fill_round(fill, latency);
      faults++;
    end

    wait_lead_at_idle(400000);
    drain(latency);
    read_status();
    check_memory();

    // Every device read, by address
    foreach (mem.dev_events[i]) begin
      if (mem.dev_events[i].write) continue;
      if (!device_reads.exists(mem.dev_events[i].addr)) device_reads[mem.dev_events[i].addr] = 0;
      device_reads[mem.dev_events[i].addr]++;
      if (mem.dev_events[i].addr == DEV_FIFO) fifo_values.push_back(mem.dev_events[i].data);
    end
    pops = HALT_ROUNDS / 2 + 1;
    expect_that(device_reads.exists(DEV_FIFO) && device_reads[DEV_FIFO] == pops,
                $sformatf("the device saw %0d reads of its FIFO, the program makes %0d",
                          device_reads.exists(DEV_FIFO) ? device_reads[DEV_FIFO] : 0, pops));
    expect_that(mem.fifo_pops == pops, $sformatf("FIFO popped %0d times", mem.fifo_pops));

    // Both cores got the device's answer, once each, in program order
    begin
      int unsigned se_index;
      se_index = 0;
      for (int unsigned slot = 0; slot < HALT_ROUNDS + 2; slot++) begin
        logic [31:0] result;
        logic [31:0] expected;
        result = mem.ram_word(RAM_WINDOW + HALT_RESULTS + 4 * slot);
        if (halt_round_kind(slot < HALT_ROUNDS ? slot : slot - HALT_ROUNDS) == HALT_READ_SE) begin
          expected = se_index < fifo_values.size() ? fifo_values[se_index] : 'x;
          expect_that(result === expected && expected === FIFO_FIRST + se_index,
                      $sformatf("device read %0d returned %h, the device answered %h", se_index,
                                result, expected));
          se_index++;
        end else begin
          expect_that(result === HALT_CMD_VALUE,
                      $sformatf("ordinary device read %0d returned %h", slot, result));
        end
      end
    end

    expect_that(model_count(N_ROLLBACKS) == faults,
                $sformatf("%0d rollbacks for %0d faults", model_count(N_ROLLBACKS), faults));
    expect_that(model_count(N_SAFE) == 0 && model_count(N_REPLAY_FAULTS) == 0,
                "safe state or replay fault");

    // The device read accepted three cycles before the rise was sent, so its
    // replay takes the retained answer
    expect_that(aimed_hits[HALT_READ_SE][0] >= 1, "no device read accepted 3 cycles before a halt");
    expect_that(model_count(N_REPLAYED_READS) >= 1, "no replayed read took a retained answer");
    for (int kind = 0; kind < 2; kind++)
      for (int offset = -2; offset <= 0; offset++) begin
        longint hits;
        hits = halt_bin(halt_read_e'(kind), offset);
        notes.push_back($sformatf("%s reads accepted %0d cycles from the rise: %0d",
                                  kind == HALT_READ_SE ? "device" : "ordinary", offset, hits));
        expect_that(hits >= 1, $sformatf("no %s read accepted %0d cycles from a rollback halt",
                                         kind == HALT_READ_SE ? "device" : "ordinary", offset));
      end
    finish(200);
  endtask

  // REPLAYED DEVICE READ THAT MISSES ITS ENTRY WHILE AN EVENT WAITS
  // The lead reads the device through a base register that the test flips
  // just before the read, so its read goes to the wrong word and the trailing
  // core's read gives a load-address fault. The trailing core runs 200 cycles
  // behind, so the lead has by then slept in a WFI and taken the line that woke
  // it, which logs an event after the read. The replay presents the right
  // address, which misses the retained entry while that event still waits for
  // the lead, and the model checks that the lead fence is open from the next
  // cycle. The line is still high, so the lead takes it again live.
  localparam int unsigned MISS_ROUNDS = 4;

  function automatic hlsc_tb_asm replay_miss_program();
    hlsc_tb_asm image;
    image = new();
    emit_vectors(image);
    emit_init(image, ALL_IRQ_MASK, 1'b1);
    image.li(T1, 3000);
    image.label("settle");
    image.addi(T1, T1, -1);
    image.bnez(T1, "settle");
    for (int unsigned round = 0; round < MISS_ROUNDS; round++) begin
      image.li(A4, DEV_FIFO);
      halt_pad(image, $sformatf("miss_pad_%0d", round));
      image.lw(A0, A4, 0);
      image.sw(A0, S0, HALT_RESULTS + 4 * int'(round));
      image.wfi();
      image.li(T1, 600);
      image.label($sformatf("miss_wait_%0d", round));
      image.addi(T1, T1, -1);
      image.bnez(T1, $sformatf("miss_wait_%0d", round));
    end
    emit_idle(image);
    return image;
  endfunction

  task automatic test_replay_read_miss();
    hlsc_tb_irq_knobs irq;
    load_program(replay_miss_program());
    irq = get_irq_knobs();
    irq.enable          = 1'b1;
    irq.raise_per_mille = 0;
    irq.lines           = 4'h1;
    irq.wake_after      = 20;
    irq.seed            = seed;
    lead_core.knobs.full_rate();
    trail_core.knobs.full_rate();
    start();
    device_region();
    transient_faults();
    resync(256, MODE_ROLLBACK);
    trail_core.pace_behind(lead_core, 200);
    for (int unsigned round = 0; round < MISS_ROUNDS; round++) begin
      longint replays;
      replays = model_count(N_REPLAY_FAULTS);
      wait_in_pad($sformatf("miss_pad_%0d", round), 400000);
      lead_core.flip_register_bit(int'(A4), 2);
      wait_rollbacks(model_count(N_ROLLBACKS) + 1, 40000);
      expect_that(model_count(N_RB_EVENTS) >= 1,
                  $sformatf("round %0d: no event in the log at the fault", round));
      while (model_count(N_REPLAY_FAULTS) == replays && !safe_state &&
             model_count(N_ROLLBACKS) == round + 1)
        cycles(1);
      expect_that(model_count(N_REPLAY_FAULTS) == replays + 1 &&
                  model_count(N_LAST_FAULT_SRC) == FSRC_REPLAY,
                  $sformatf("round %0d: %0d replay faults, last fault from source %0d", round,
                            model_count(N_REPLAY_FAULTS) - replays,
                            model_count(N_LAST_FAULT_SRC)));
    end
    trail_core.pace_behind(lead_core, 0);
    wait_lead_at_idle(400000);
    irq.enable = 1'b0;
    drain(256);
    read_status();
    check_memory();
    board.check_fifo_once(longint'(mem.fifo_pops));
    expect_that(mem.fifo_pops == MISS_ROUNDS, $sformatf("FIFO popped %0d times", mem.fifo_pops));
    expect_that(model_count(N_ROLLBACKS) == MISS_ROUNDS && model_count(N_SAFE) == 0,
                $sformatf("%0d rollbacks and %0d safe states", model_count(N_ROLLBACKS),
                          model_count(N_SAFE)));
    expect_that(board.irq_pair_mismatches == 0 && board.irq_pairs >= MISS_ROUNDS,
                $sformatf("%0d interrupts taken at one number, %0d at different numbers",
                          board.irq_pairs, board.irq_pair_mismatches));
    finish(500);
  endtask

  // DEVICE READ STILL OUT WHEN ITS REPLAY ENDS EARLY
  // The lead reads the device through a base register that the test flips,
  // so the read goes to the wrong word of the device and its answer is still
  // 300 cycles away when a compare fault on an earlier record rolls back. The
  // retained entry is kept unfilled, the replay presents the right address and
  // ends early, and the new read must wait for the entry's late answer and
  // then get the data of its own address. A second fault, on the load record
  // itself, rolls back once more, and its replay takes the new read's value
  // from the retained entry.
  localparam int unsigned OWED_ROUNDS = 2;

  function automatic hlsc_tb_asm owed_read_program();
    hlsc_tb_asm image;
    image = new();
    emit_vectors(image);
    emit_init(image, '0, 1'b0);
    for (int unsigned round = 0; round < OWED_ROUNDS; round++) begin
      image.li(T1, 400);
      image.label($sformatf("owed_wait_%0d", round));
      image.addi(T1, T1, -1);
      image.bnez(T1, $sformatf("owed_wait_%0d", round));
      image.li(A4, DEV_FIFO);
      halt_pad(image, $sformatf("owed_pad_%0d", round));
      image.lw(A0, A4, 0);
      image.sw(A0, S0, HALT_RESULTS + 4 * int'(round));
    end
    image.li(T1, 400);
    image.label("owed_end");
    image.addi(T1, T1, -1);
    image.bnez(T1, "owed_end");
    emit_idle(image);
    return image;
  endfunction

  task automatic test_replay_owed_read();
    longint device_reads[logic [31:0]];
    load_program(owed_read_program());
    mem.read_latency_min = 300;
    mem.read_latency_max = 300;
    start();
    device_region();
    transient_faults();
    for (int unsigned round = 0; round < OWED_ROUNDS; round++) begin
      longint          rollbacks;
      longint          replays;
      longint          reads;
      longint unsigned start_cycle;
      rollbacks = model_count(N_ROLLBACKS);
      replays   = model_count(N_REPLAY_FAULTS);
      wait_in_pad($sformatf("owed_pad_%0d", round), 400000);
      lead_core.flip_register_bit(int'(A4), 2);
      trail_core.corrupt_record_at(lead_core.next_seq() + SEQ_W'(1), FLD_PC, 32'h0000_0010);
      wait_rollbacks(rollbacks + 1, 40000);
      expect_that(model_count(N_RB_LEAD_READS) >= 1,
                  $sformatf("round %0d: no lead read open at the first fault", round));

      // The replay's read misses, waits for the late answer and goes out again
      start_cycle = tb_cycle;
      while (model_count(N_REPLAY_FAULTS) == replays && tb_cycle < start_cycle + 20000) cycles(1);
      expect_that(model_count(N_REPLAY_FAULTS) == replays + 1,
                  $sformatf("round %0d: the replay did not end early", round));
      reads = model_count(N_LEAD_READS);
      while (model_count(N_LEAD_READS) == reads && tb_cycle < start_cycle + 20000) cycles(1);
      trail_core.corrupt_record_at(lead_core.next_seq(), FLD_PC, 32'h0000_0010);
      wait_rollbacks(rollbacks + 2, 40000);
    end
    wait_lead_at_idle(400000);
    drain(64);
    read_status();
    check_memory();

    foreach (mem.dev_events[i]) begin
      if (mem.dev_events[i].write) continue;
      if (!device_reads.exists(mem.dev_events[i].addr)) device_reads[mem.dev_events[i].addr] = 0;
      device_reads[mem.dev_events[i].addr]++;
    end
    foreach (device_reads[addr])
      notes.push_back($sformatf("device read %h seen %0d times", addr, device_reads[addr]));
    expect_that(device_reads.exists(DEV_FIFO) && device_reads[DEV_FIFO] == OWED_ROUNDS,
                "the device did not see each FIFO read exactly once");
    expect_that(device_reads.exists(DEV_FIFO + 4) && device_reads[DEV_FIFO + 4] == OWED_ROUNDS,
                "the device did not see each misdirected read exactly once");
    for (int unsigned round = 0; round < OWED_ROUNDS; round++) begin
      logic [31:0] result;
      result = mem.ram_word(RAM_WINDOW + HALT_RESULTS + 4 * round);
      expect_that(result === FIFO_FIRST + round,
                  $sformatf("round %0d: the read returned %h, its own address holds %h", round,
                            result, FIFO_FIRST + round));
    end
    expect_that(model_count(N_REPLAYED_READS) >= OWED_ROUNDS,
                $sformatf("%0d replayed reads took a retained answer", model_count(N_REPLAYED_READS)));
    expect_that(model_count(N_ROLLBACKS) == 2 * OWED_ROUNDS && model_count(N_SAFE) == 0,
                $sformatf("%0d rollbacks, %0d safe states", model_count(N_ROLLBACKS),
                          model_count(N_SAFE)));
    finish(200);
  endtask

  // READ PATH TIMING
  // An interconnect that often answers in the cycle after its AR handshake and
  // holds ARREADY low most of the time, so that sends wait and the merge
  // snapshot, not the interconnect, sets the answer cycle. The model checks
  // every answer and send cycle exactly. Rollbacks put halts between reads.
  task automatic test_read_path_timing();
    random_program(4000, 1'b0);
    mem.read_latency_min = 0;
    mem.read_latency_max = 3;
    mem.ar_ready_pct     = 40;
    rollback_run(4, 600, 1'b0, 1500);
  endtask

  task automatic run_closure_test(string name, output bit known);
    known = 1'b1;
    case (name)
      "test_read_at_halt":     fork test_read_at_halt(); join
      "test_replay_read_miss": fork test_replay_read_miss(); join
      "test_read_path_timing": fork test_read_path_timing(); join
      "test_replay_owed_read": fork test_replay_owed_read(); join
      default:                 known = 1'b0;
    endcase
  endtask
