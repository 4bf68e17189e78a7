  // RESETS OF ONE EDGE
  // Called just after a rising edge. rst_n is low for the next rising edge only.
  task automatic reset_one_edge();
    rst_n = 1'b0;
    @(posedge clk);
    #1 rst_n = 1'b1;
  endtask

  // As first_cycle_accesses, for a reset of one edge. The driver requests go in
  // once the reset edge has cleared the drivers, so they show in the first
  // cycle with rst_n high.
  task automatic edge_reset_accesses(output logic [31:0] rdata, output logic slverr,
                                     output bit ready_first);
    logic [31:0] read_addr;
    logic [31:0] write_addr;
    hlsc_tb_axi_driver trail;
    read_addr  = RAM_BASE + 32'h0000_0100 + 32'(8 * (seed % 16));
    write_addr = RAM_BASE + 32'h0000_0204;
    trail      = trail_driver();
    rst_n      = 1'b0;
    fork
      apb.access_after_reset(1'b0, REG_STATUS, 32'h0, rdata, slverr, ready_first);
      begin
        @(posedge clk);
        #1 rst_n = 1'b1;
        trail.hold_rready = 1'b0;
        trail.hold_bready = 1'b0;
        lead_driver().forget_results();
        trail.forget_results();
        lead_driver().read(4'h1, read_addr);
        lead_driver().write(4'h2, write_addr, 3'd2, '{lane_data(write_addr, 32'hCAFE_F00D)});
        trail.read(4'h5, read_addr);
        trail.write(4'h6, RAM_BASE + 32'h0000_0300, 3'd2, '{lane_data(32'h0, 32'h1234_5678)});
        sync_memory();
      end
    join
  endtask

  task automatic edge_reset_round(string what);
    logic [31:0] rdata;
    logic        slverr;
    bit          ready_first;
    int unsigned failures_before;
    failures_before = failures;
    edge_reset_accesses(rdata, slverr, ready_first);
    default_interconnect();
    wait_drivers_idle(2000);
    check_first_cycle(rdata, slverr, ready_first);
    if (failures != failures_before) notes.push_back($sformatf("failed after the reset %s", what));
    cycles(20);
  endtask

  // LEAD READ JUST BEFORE THE RESET
  // The reset edge comes 1 to 4 cycles after the edge that accepts a lead read,
  // while the read's store-buffer snapshot is still in the pipe.
  task automatic test_reset_edge_read();
    hlsc_tb_axi_driver lead;
    hlsc_tb_axi_driver trail;
    quiet_program();
    hlsc_ref_expect_no_faults(1);
    start();
    set_mode(MODE_DETECT);
    cycles(100);
    lead  = lead_driver();
    trail = trail_driver();
    for (int unsigned round = 0; round < 16; round++) begin
      int unsigned     delay;
      logic [31:0]     addr;
      longint unsigned start_cycle;
      delay = round % 4;
      addr  = RAM_BASE + 32'h0000_0600 + 32'(8 * round);
      lead.forget_results();
      trail.forget_results();
      lead.write(4'h3, addr, 3'd2, '{lane_data(addr, 32'h0BAD_0000 + round)});
      lead.read(4'h4, addr);
      trail.write(4'h3, addr, 3'd2, '{lane_data(addr, 32'h0BAD_0000 + round)});
      trail.read(4'h4, addr);
      start_cycle = tb_cycle;
      while (lead.ar_accepted.size() == 0 && tb_cycle < start_cycle + 500) cycles(1);
      expect_that(lead.ar_accepted.size() != 0, "lead read not accepted");
      repeat (delay) cycles(1);
      edge_reset_round($sformatf("%0d cycles after a lead read", delay + 1));
      set_mode(MODE_DETECT);
    end
    cycles(200);
    read_status();
    finish(100);
  endtask

  // READS AND WRITES OPEN
  // Each round opens reads and writes on both ports and resets a few cycles
  // later, at a different point of the traffic in each round.
  task automatic test_reset_edge_traffic(mode_e mode);
    hlsc_tb_axi_driver lead;
    hlsc_tb_axi_driver trail;
    logic [31:0]       status;
    quiet_program();
    hlsc_ref_expect_no_faults(1);
    start();
    lead  = lead_driver();
    trail = trail_driver();
    for (int unsigned round = 0; round < 24; round++) begin
      // The lead write of the last round's first cycle is never verified, as no
      // core retires it, and would hold up the resync's drain.
      if (mode == MODE_SPLIT && round != 0) begin
        reset_one_edge();
        sync_memory();
      end
      set_mode(MODE_DETECT);
      if (mode == MODE_SPLIT) begin
        resync(64, MODE_SPLIT);
        reg_read(REG_STATUS, status);
        expect_that(status[1:0] == MODE_SPLIT,
                    $sformatf("STATUS.MODE %0d, split asked", status[1:0]));
      end
      mem.read_latency_min  = 10 + round;
      mem.read_latency_max  = 40 + round;
      mem.write_latency_min = 10 + round;
      mem.write_latency_max = 40 + round;
      trail.hold_rready     = round[0];
      trail.hold_bready     = round[1];
      lead.forget_results();
      trail.forget_results();
      for (int unsigned i = 0; i < 3; i++) begin
        logic [31:0] addr;
        addr = RAM_BASE + 32'h0000_0400 + 32'(8 * i);
        lead.read(4'(1 + i), addr);
        lead.write(4'(8 + i), addr + 32'h40, 3'd2, '{lane_data(addr, 32'hA5A5_0000 + i)});
        trail.read(4'(1 + i), (mode == MODE_SPLIT) ? addr + 32'h80 : addr);
        trail.write(4'(8 + i), addr + 32'hC0, 3'd2, '{lane_data(addr, 32'h5A5A_0000 + i)});
      end
      cycles(round + seed % 3);
      edge_reset_round($sformatf("in round %0d", round));
    end
    cycles(200);
    read_status();
    finish(100);
  endtask

  // CORES RUNNING
  // A load at the reset PC gives a lead read in the first cycle after every
  // reset. In lockstep the resets come while the trailing core has an
  // interrupt or the NMI presented, in split mode while both cores have
  // transfers open on the interconnect.
  task automatic test_reset_edge_cores(mode_e mode);
    hlsc_tb_asm       image;
    hlsc_tb_irq_knobs irq;
    int unsigned      resets;
    gen = new(seed);
    gen.length = 3000;
    gen.weight[GEN_WFI] = 0;
    gen.mie_mask = 32'h0001_0888;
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
    hlsc_ref_expect_no_faults(1);
    irq = get_irq_knobs();
    irq.enable          = (mode != MODE_SPLIT);
    irq.raise_per_mille = 4;
    irq.seed            = seed;
    start();
    device_region();
    resets = 0;
    for (int unsigned round = 0; round < 8; round++) begin
      longint unsigned start_cycle;
      bit              busy;
      if (mode == MODE_SPLIT) resync(64, MODE_SPLIT);
      wait_records(model_count(N_LEAD_RECORDS) + 300 + 40 * round, 40000);
      start_cycle = tb_cycle;
      do begin
        cycles(1);
        if (mode == MODE_SPLIT)
          busy = model_count(N_SPLIT_READS) > model_count(N_SPLIT_READ_ANSWERS) &&
                 model_count(N_SPLIT_WRITES) > model_count(N_SPLIT_WRITE_ANSWERS);
        else busy = hlsc_tb_top.trail_bus.irq != '0 || hlsc_tb_top.trail_bus.nmi;
      end while (!busy && tb_cycle < start_cycle + 20000);
      if (!busy) continue;
      repeat (round % 3) cycles(1);
      board.first_cycle_read = 1'b0;
      reset_one_edge();
      resets++;
      sync_memory();
      records_base   = model_count(N_LEAD_RECORDS);
      verified_base  = model_count(N_VERIFIED);
      discarded_base = model_count(N_DISCARDED);
      cycles(1);
      expect_that(board.first_cycle_read,
                  $sformatf("lead read not accepted in the first cycle after reset %0d", resets));
      device_region();
    end
    expect_that(resets >= 6, $sformatf("only %0d of 8 resets found the traffic asked for", resets));
    notes.push_back($sformatf("%0d resets of one edge", resets));
    wait_lead_at_idle(300000);
    irq.enable = 1'b0;
    drain(64);
    read_status();
    check_all_verified(64);
    check_memory();
    finish(1000);
  endtask

  // DISPATCH
  task automatic run_reset_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "test_reset_edge_read":            fork test_reset_edge_read(); join
      "test_reset_edge_traffic":         fork test_reset_edge_traffic(MODE_DETECT); join
      "test_reset_edge_traffic_split":   fork test_reset_edge_traffic(MODE_SPLIT); join
      "test_reset_edge_cores":           fork test_reset_edge_cores(MODE_ROLLBACK); join
      "test_reset_edge_cores_split":     fork test_reset_edge_cores(MODE_SPLIT); join
      default: found = 1'b0;
    endcase
  endtask
