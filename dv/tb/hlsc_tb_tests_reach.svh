  import hlsc_tb_axi_drv_pkg::*;

  localparam logic [AXI_ID_W-1:0] DIRECTED_ID = 4'hC;  // the core models use ID 0 beside it

  // DIRECTED PORT HELPERS
  function automatic hlsc_tb_axi_driver lead_driver();
    return axi_driver("lead");
  endfunction

  function automatic hlsc_tb_axi_driver trail_driver();
    return axi_driver("trail");
  endfunction

  // Vectors, init and the idle loop, so the core models make no data access
  task automatic quiet_program();
    hlsc_tb_asm image;
    image = new();
    emit_vectors(image);
    emit_init(image, '0, 1'b0);
    emit_idle(image);
    load_program(image);
  endtask

  task automatic wait_drivers_idle(longint unsigned limit);
    longint unsigned start_cycle;
    start_cycle = tb_cycle;
    while (!(lead_driver().idle() && trail_driver().idle()) && tb_cycle < start_cycle + limit)
      cycles(1);
    expect_that(lead_driver().idle(), $sformatf("lead driver has %0d reads and %0d writes open",
                                                lead_driver().open_reads(),
                                                lead_driver().open_writes()));
    expect_that(trail_driver().idle(), $sformatf("trailing driver has %0d reads and %0d writes open",
                                                 trail_driver().open_reads(),
                                                 trail_driver().open_writes()));
  endtask

  function automatic logic [31:0] initial_word(logic [31:0] addr);
    logic [31:0] word;
    for (int byte_index = 0; byte_index < 4; byte_index++)
      word[8*byte_index+:8] = hlsc_tb_mem_model::pattern_byte((addr & ~32'd3) + 32'(byte_index));
    return word;
  endfunction

  function automatic logic [63:0] lane_data(logic [31:0] addr, logic [31:0] word);
    return addr[2] ? {word, 32'd0} : {32'd0, word};
  endfunction

  // Every beat of a read answered with resp, ARLEN + 1 beats, RLAST on the last
  function automatic void expect_read_answer(hlsc_tb_axi_driver driver, int unsigned first,
                                             int unsigned len, logic [1:0] resp, string what);
    expect_that(driver.r_seen.size() >= first + len + 1,
                $sformatf("%s: %0d beats seen, %0d expected", what,
                          driver.r_seen.size() - first, len + 1));
    for (int unsigned beat = 0; beat <= len && first + beat < driver.r_seen.size(); beat++) begin
      hlsc_tb_axi_resp_t seen;
      seen = driver.r_seen[first+beat];
      expect_that(seen.resp == resp && seen.last == (beat == len) &&
                  (resp == RESP_OKAY || seen.data == '0),
                  $sformatf("%s: beat %0d resp %0d last %0d data %h", what, beat, seen.resp,
                            seen.last, seen.data));
    end
  endfunction

  // FIRST CYCLE AFTER RESET
  // Queued while rst_n is low, so that the drivers show them in the first cycle
  // with rst_n high. Both cores read the same word, which the lead read fills.
  task automatic first_cycle_accesses(output logic [31:0] rdata, output logic slverr,
                                      output bit ready_first);
    logic [31:0] read_addr;
    logic [31:0] write_addr;
    read_addr  = RAM_BASE + 32'h0000_0100 + 32'(8 * (seed % 16));
    write_addr = RAM_BASE + 32'h0000_0204;
    lead_driver().forget_results();
    trail_driver().forget_results();
    lead_driver().read(4'h1, read_addr);
    lead_driver().write(4'h2, write_addr, 3'd2, '{lane_data(write_addr, 32'hCAFE_F00D)});
    trail_driver().read(4'h5, read_addr);
    trail_driver().write(4'h6, RAM_BASE + 32'h0000_0300, 3'd2,
                         '{lane_data(32'h0, 32'h1234_5678)});
    fork
      apb.access_after_reset(1'b0, REG_STATUS, 32'h0, rdata, slverr, ready_first);
      begin
        release_reset();
        sync_memory();
      end
    join
  endtask

  function automatic void check_first_cycle(logic [31:0] rdata, logic slverr, bit ready_first);
    hlsc_tb_axi_driver lead;
    hlsc_tb_axi_driver trail;
    lead  = lead_driver();
    trail = trail_driver();
    expect_that(ready_first, "APB access not completed in the second cycle after reset");
    expect_that(rdata == 32'h0040_0002 && !slverr,
                $sformatf("STATUS %h after reset, PSLVERR %b", rdata, slverr));
    expect_that(lead.ar_accepted.size() == 1 && lead.ar_accepted[0] == 0,
                "lead read not accepted in the first cycle after reset");
    expect_that(lead.aw_accepted.size() == 1 && lead.aw_accepted[0] == 0 &&
                lead.w_accepted.size() == 1 && lead.w_accepted[0] == 0,
                "lead write not accepted in the first cycle after reset");
    expect_that(trail.ar_accepted.size() == 1 && trail.ar_accepted[0] == 0,
                "trailing read not accepted in the first cycle after reset");
    expect_that(trail.aw_accepted.size() == 1 && trail.aw_accepted[0] == 0 &&
                trail.w_accepted.size() == 1 && trail.w_accepted[0] == 0,
                "trailing write not accepted in the first cycle after reset");
    expect_that(lead.b_seen.size() == 1 && lead.b_seen[0].resp == RESP_OKAY &&
                lead.b_seen[0].id == 4'h2 && lead.b_seen[0].cycle <= 1,
                "lead write not answered OKAY by the second cycle");
    expect_that(trail.b_seen.size() == 1 && trail.b_seen[0].resp == RESP_OKAY,
                "trailing write not answered OKAY");
    expect_read_answer(lead, 0, 0, RESP_OKAY, "lead read after reset");
    expect_read_answer(trail, 0, 0, RESP_OKAY, "trailing read after reset");
    if (lead.r_seen.size() != 0 && trail.r_seen.size() != 0)
      expect_that(lead.r_seen[0].data == trail.r_seen[0].data,
                  $sformatf("trailing read got %h, the lead got %h", trail.r_seen[0].data,
                            lead.r_seen[0].data));
  endfunction

  // From power-on reset, in the reset mode (lockstep with rollback)
  task automatic test_reach_first_cycle();
    logic [31:0] rdata;
    logic        slverr;
    bit          ready_first;
    quiet_program();
    hlsc_ref_expect_no_faults(1);
    repeat (4) @(posedge clk);
    #1;
    first_cycle_accesses(rdata, slverr, ready_first);
    wait_drivers_idle(2000);
    check_first_cycle(rdata, slverr, ready_first);
    cycles(400);
    read_status();
    finish(200);
  endtask

  // RESET IN MID-TRAFFIC
  // Reads wait at a slow interconnect and trailing responses wait for the
  // trailing core, so transfers are open on the lead, trailing and
  // interconnect ports when reset rises. In split mode the trailing traffic
  // itself goes to the interconnect.
  task automatic open_traffic(mode_e mode);
    hlsc_tb_axi_driver lead;
    hlsc_tb_axi_driver trail;
    lead  = lead_driver();
    trail = trail_driver();
    mem.read_latency_min  = 60;
    mem.read_latency_max  = 80;
    mem.write_latency_min = 60;
    mem.write_latency_max = 80;
    trail.hold_rready = 1'b1;
    trail.hold_bready = 1'b1;
    for (int unsigned i = 0; i < 4; i++) begin
      logic [31:0] addr;
      addr = RAM_BASE + 32'h0000_0400 + 32'(8 * i);
      lead.read(4'(1 + i), addr);
      lead.write(4'(8 + i), addr + 32'h40, 3'd2, '{lane_data(addr, 32'hA5A5_0000 + i)});
      if (mode == MODE_SPLIT) begin
        trail.read(4'(1 + i), addr + 32'h80);
        trail.write(4'(8 + i), addr + 32'hC0, 3'd2, '{lane_data(addr, 32'h5A5A_0000 + i)});
      end else begin
        trail.read(4'(1 + i), addr);
        trail.write(4'(8 + i), addr + 32'hC0, 3'd2, '{lane_data(addr, 32'h5A5A_0000 + i)});
      end
    end
    cycles(30);
    expect_that(lead.open_reads() != 0, "no lead read open before the reset");
    expect_that(trail.open_reads() != 0, "no trailing read open before the reset");
    expect_that(!hlsc_ref_idle(), "no transfer open at the interconnect before the reset");
  endtask

  task automatic reset_mid_traffic(mode_e mode);
    hlsc_tb_axi_driver trail;
    logic [31:0] rdata;
    logic        slverr;
    bit          ready_first;
    logic [31:0] status;
    quiet_program();
    hlsc_ref_expect_no_faults(1);
    start();
    set_mode(MODE_DETECT);
    if (mode == MODE_SPLIT) begin
      resync(64, MODE_SPLIT);
      reg_read(REG_STATUS, status);
      expect_that(status[1:0] == MODE_SPLIT, $sformatf("STATUS.MODE %0d, split asked", status[1:0]));
    end
    cycles(200);
    open_traffic(mode);

    assert_reset();
    repeat (3) @(posedge clk);
    #1;
    trail = trail_driver();
    trail.hold_rready = 1'b0;
    trail.hold_bready = 1'b0;
    default_interconnect();
    first_cycle_accesses(rdata, slverr, ready_first);
    wait_drivers_idle(2000);
    check_first_cycle(rdata, slverr, ready_first);
    cycles(400);
    read_status();
    finish(200);
  endtask

  // ILLEGAL FORMS
  // Reads of every listed form on both ports. In lockstep the trailing core
  // asks for the same form and gets the lead's SLVERR from the load queue.
  task automatic illegal_reads();
    hlsc_tb_axi_driver lead;
    hlsc_tb_axi_driver trail;
    logic [31:0]       addr[6];
    logic [2:0]        size[6];
    logic [7:0]        len[6];
    int unsigned       first;
    lead  = lead_driver();
    trail = trail_driver();
    addr = '{RAM_BASE + 32'h500, RAM_BASE + 32'h508, RAM_BASE + 32'h510, RAM_BASE + 32'h51A,
             RAM_BASE + 32'h521, RAM_BASE + 32'h528};
    size = '{3'd2, 3'd2, 3'd3, 3'd2, 3'd1, 3'd2};
    len  = '{8'd1, 8'd3, 8'd0, 8'd0, 8'd0, 8'd0};
    lead.forget_results();
    trail.forget_results();
    foreach (addr[i]) begin
      lead.read(4'(i + 1), addr[i], size[i], len[i]);
      trail.read(4'(i + 1), addr[i], size[i], len[i]);
    end
    wait_drivers_idle(2000);
    first = 0;
    foreach (addr[i]) begin
      logic [1:0] resp;
      resp = (i == 5) ? RESP_OKAY : RESP_SLVERR;
      expect_read_answer(lead, first, len[i], resp, $sformatf("lead read %0d", i));
      expect_read_answer(trail, first, len[i], resp, $sformatf("trailing read %0d", i));
      first += len[i] + 1;
    end
  endtask

  // Writes of every listed form, each answered with one OKAY
  task automatic illegal_writes(hlsc_tb_axi_driver driver, logic [31:0] base);
    driver.forget_results();
    driver.write(4'h1, base, 3'd2, '{lane_data(base, 32'h1111_1111), lane_data(base, 32'h2222_2222)});
    driver.write(4'h2, base + 32'h8, 3'd3, '{64'h3333_3333_3333_3333});
    driver.write(4'h3, base + 32'h12, 3'd2, '{lane_data(base, 32'h4444_4444)});
    driver.write(4'h4, base + 32'h18, 3'd1, '{lane_data(base, 32'h5555_5555)}, 8'h0F);
    driver.write(4'h5, base + 32'h20, 3'd2, '{lane_data(base, 32'h6666_6666)}, '0, 1'b0);
    driver.write(4'h6, base + 32'h30, 3'd2, '{lane_data(base, 32'h8888_8888)}, 8'h01);
    driver.write(4'h7, base + 32'h28, 3'd2, '{lane_data(base + 32'h28, 32'h7777_7777)});
    wait_drivers_idle(2000);
    expect_that(driver.b_seen.size() == 7, $sformatf("%0d write responses for 7 writes",
                                                     driver.b_seen.size()));
    foreach (driver.b_seen[i])
      expect_that(driver.b_seen[i].resp == RESP_OKAY && driver.b_seen[i].id == 4'(i + 1),
                  $sformatf("write %0d answered ID %h resp %0d", i, driver.b_seen[i].id,
                            driver.b_seen[i].resp));
    expect_that(driver.aw_accepted.size() == 7 && driver.w_accepted.size() == 8,
                $sformatf("%0d addresses and %0d beats accepted for 7 writes of 8 beats",
                          driver.aw_accepted.size(), driver.w_accepted.size()));
  endtask

  task automatic test_reach_illegal_forms(mode_e mode);
    logic [31:0] word;
    quiet_program();
    hlsc_ref_expect_no_faults(1);
    start();
    set_mode(MODE_DETECT);
    if (mode == MODE_SPLIT) resync(64, MODE_SPLIT);
    cycles(100);
    illegal_reads();
    if (mode == MODE_SPLIT) begin
      illegal_writes(lead_driver(), RAM_BASE + 32'h600);
      illegal_writes(trail_driver(), RAM_BASE + 32'h700);
      drain(64);
      // Only the legal last write of each port reaches memory
      for (int i = 0; i < 7; i++) begin
        if (i == 5) continue;
        for (int half = 0; half < 2; half++) begin
          logic [31:0] addr;
          addr = RAM_BASE + 32'h600 + 32'(8 * i + 4 * half);
          expect_that(mem.ram_word(addr) == initial_word(addr),
                      $sformatf("illegal lead write changed %h to %h", addr, mem.ram_word(addr)));
          addr += 32'h100;
          expect_that(mem.ram_word(addr) == initial_word(addr),
                      $sformatf("illegal trailing write changed %h to %h", addr,
                                mem.ram_word(addr)));
        end
      end
      word = mem.ram_word(RAM_BASE + 32'h728);
      expect_that(word == 32'h7777_7777, $sformatf("legal trailing write left %h", word));
      word = mem.ram_word(RAM_BASE + 32'h628);
      expect_that(word == 32'h7777_7777, $sformatf("legal lead write left %h", word));
    end
    cycles(200);
    read_status();
    finish(mode == MODE_SPLIT ? 0 : 200);
  endtask

  // LEAD-BUS FAULTS
  // The lead core model drops the write of a retired store. The directed
  // driver sends it in an illegal form in its place, or sends nothing and
  // keeps the write channels idle so that no later write takes its place,
  // and the write timeout ends the hold.
  task automatic lead_bus_start(mode_e mode);
    random_program(4000, 1'b0);
    lead_core.knobs.random_ids = 1'b0;
    start();
    set_mode(mode);
    device_region();
    if (mode == MODE_ROLLBACK) transient_faults();
    wait_records(model_count(N_LEAD_RECORDS) + 1000, 20000);
  endtask

  task automatic lead_bus_end_detect();
    fault_run_end(FSRC_LEADBUS);
    finish(500);
  endtask

  task automatic lead_bus_end_rollback(longint rollbacks);
    wait_rollbacks(rollbacks, 20000);
    expect_that(model_count(N_SAFE) == 0, "safe state entered");
    expect_that(model_count(N_LAST_FAULT_SRC) == FSRC_LEADBUS,
                $sformatf("last fault from source %0d", model_count(N_LAST_FAULT_SRC)));
    wait_lead_at_idle(400000);
    drain(64);
    read_status();
    check_memory();
    finish(2000);
  endtask

  // The channels open again once the fault is out, because a halt needs the
  // core's queued stores written.
  task automatic drop_write_until_fault(int unsigned timeout);
    hlsc_tb_axi_driver lead;
    longint            faults;
    longint unsigned   start_cycle;
    lead   = lead_driver();
    faults = model_count(N_FAULTS);
    lead_core.drop_next_write();
    lead.block_writes = 1'b1;
    start_cycle = tb_cycle;
    while (model_count(N_FAULTS) == faults && hlsc_tb_top.lead_bus.halt_req !== 1'b1 &&
           tb_cycle < start_cycle + 20000)
      cycles(1);
    lead.block_writes = 1'b0;
    expect_that(model_count(N_FAULTS) > faults, "no fault after the dropped write");
    expect_that(tb_cycle - start_cycle >= timeout,
                $sformatf("fault %0d cycles after the dropped write, the timeout is %0d",
                          tb_cycle - start_cycle, timeout));
  endtask

  task automatic test_reach_illegal_write_detect();
    lead_bus_start(MODE_DETECT);
    lead_core.drop_next_write();
    lead_driver().substitute_next(DIRECTED_ID, hlsc_tb_form_e'(FORM_LEN + seed % 5));
    lead_bus_end_detect();
  endtask

  // One rollback for each form, in turn
  task automatic test_reach_illegal_write_rollback();
    lead_bus_start(MODE_ROLLBACK);
    for (int form = FORM_LEN; form <= FORM_LAST; form++) begin
      lead_core.drop_next_write();
      lead_driver().substitute_next(DIRECTED_ID, hlsc_tb_form_e'(form));
      wait_rollbacks(form, 20000);
      wait_records(model_count(N_LEAD_RECORDS) + 300, 20000);
    end
    lead_bus_end_rollback(FORM_LAST);
  endtask

  task automatic test_reach_write_timeout(mode_e mode);
    int unsigned timeout;
    timeout = 6;
    void'($value$plusargs("WR_TIMEOUT=%d", timeout));
    lead_bus_start(mode);
    if (timeout != 6) reg_write(REG_WR_TIMEOUT, timeout);
    drop_write_until_fault(timeout);
    if (mode == MODE_DETECT) lead_bus_end_detect();
    else lead_bus_end_rollback(1);
  endtask

  // The hold starts while released stores cannot leave, so the store buffer
  // runs near its 176 entries and the timeout counts only cycles with room.
  task automatic test_reach_timeout_full();
    load_program(store_burst(24));
    lead_core.knobs.random_ids = 1'b0;
    lead_core.knobs.full_rate();
    trail_core.knobs.full_rate();
    start();
    set_mode(MODE_DETECT);
    reg_write(REG_WR_TIMEOUT, 32'd6);
    wait_records(400, 20000);
    mem.aw_ready_pct = 0;
    while (model_count(N_SB_USED) < 150 && model_count(N_LEAD_RECORDS) < 4000) cycles(1);
    expect_that(model_count(N_SB_USED) >= 150,
                $sformatf("store buffer holds %0d entries", model_count(N_SB_USED)));
    drop_write_until_fault(6);
    mem.aw_ready_pct = 80;
    fault_run_end(FSRC_LEADBUS);
    finish(200);
  endtask

  task automatic test_reach_write_differs(mode_e mode);
    lead_bus_start(mode);
    lead_core.corrupt_next_write(64'hFFFF_FFFF_FFFF_FFFF);
    if (mode == MODE_DETECT) lead_bus_end_detect();
    else lead_bus_end_rollback(1);
  endtask

  // SPLIT-MODE TRAILING TRAFFIC
  // Trailing bursts, single writes held at the trailing B channel so that
  // their responses queue back to back at the interconnect, and error
  // responses from the error window, all under interconnect backpressure.
  task automatic test_reach_split_trailing();
    hlsc_tb_axi_driver trail;
    logic [31:0]       addr;
    logic [63:0]       beats[$];
    int unsigned       b_count;
    int unsigned       first;
    quiet_program();
    hlsc_ref_expect_no_faults(1);
    start();
    set_mode(MODE_DETECT);
    resync(64, MODE_SPLIT);
    trail = trail_driver();
    trail.forget_results();
    mem.aw_ready_pct = 40;
    mem.w_ready_pct  = 40;
    mem.ar_ready_pct = 40;

    // Bursts of two to eight beats
    for (int burst = 0; burst < 4; burst++) begin
      addr = RAM_BASE + 32'h0000_0800 + 32'(64 * burst);
      beats.delete();
      for (int beat = 0; beat <= 2 * burst + 1; beat++)
        beats.push_back({32'hB000_0000 + 32'(16 * burst + beat), 32'hB100_0000 + 32'(16 * burst + beat)});
      trail.write(4'(burst + 1), addr, 3'd3, beats, 8'hFF);
      trail.read(4'(burst + 1), addr, 3'd3, 8'(2 * burst + 1));
    end
    wait_drivers_idle(4000);
    expect_that(trail.b_seen.size() == 4, $sformatf("%0d responses to 4 trailing bursts",
                                                    trail.b_seen.size()));
    foreach (trail.b_seen[i])
      expect_that(trail.b_seen[i].resp == RESP_OKAY,
                  $sformatf("trailing burst %0d answered %0d", i, trail.b_seen[i].resp));
    first = 0;
    for (int burst = 0; burst < 4; burst++) begin
      expect_read_answer(trail, first, 2 * burst + 1, RESP_SLVERR,
                         $sformatf("trailing burst read %0d", burst));
      first += 2 * burst + 2;
    end

    // Back-to-back responses while the trailing core holds BREADY low
    mem.write_latency_min = 20;
    mem.write_latency_max = 20;
    mem.aw_ready_pct = 100;
    mem.w_ready_pct  = 100;
    trail.hold_bready = 1'b1;
    b_count = trail.b_seen.size();
    for (int i = 0; i < 6; i++) begin
      addr = RAM_BASE + 32'h0000_0A00 + 32'(8 * i);
      trail.write(4'(8 + i), addr, 3'd2, '{lane_data(addr, 32'hC0DE_0000 + i)});
    end
    cycles(80);
    trail.hold_bready = 1'b0;
    wait_drivers_idle(4000);
    expect_that(trail.b_seen.size() == b_count + 6, "held trailing writes not all answered");
    for (int i = 0; i < 6; i++) begin
      addr = RAM_BASE + 32'h0000_0A00 + 32'(8 * i);
      expect_that(mem.ram_word(addr) == 32'hC0DE_0000 + i,
                  $sformatf("trailing write left %h at %h", mem.ram_word(addr), addr));
    end

    // Error responses of the error window and of an unmapped address
    default_interconnect();
    b_count = trail.b_seen.size();
    trail.write(4'h1, ERR_BASE + 32'h10, 3'd2, '{lane_data(32'h0, 32'hDEAD_0001)});
    trail.write(4'h2, 32'h6000_0000, 3'd2, '{lane_data(32'h0, 32'hDEAD_0002)});
    trail.read(4'h3, ERR_BASE + 32'h20);
    trail.read(4'h4, 32'h6000_0008);
    wait_drivers_idle(4000);
    if (trail.b_seen.size() == b_count + 2) begin
      expect_that(trail.b_seen[b_count].resp == RESP_SLVERR,
                  $sformatf("write to the error window answered %0d", trail.b_seen[b_count].resp));
      expect_that(trail.b_seen[b_count+1].resp == RESP_DECERR,
                  $sformatf("unmapped write answered %0d", trail.b_seen[b_count+1].resp));
    end else expect_that(1'b0, "error writes not answered once each");
    expect_that(trail.r_seen.size() >= 2 && trail.r_seen[$].resp == RESP_DECERR &&
                trail.r_seen[$-1].resp == RESP_SLVERR, "error reads not answered with their errors");

    cycles(200);
    read_status();
    finish(0);
  endtask

  // SEQUENCE NUMBERS WRAP INSIDE A PAIR
  // The lead retires one record in its first cycle and two in every cycle
  // after, so record 0xFFFF sits in slot 0 with record 0 beside it.
  bit wrap_pair_seen;

  task automatic watch_wrap_pair();
    longint unsigned count;
    count = 0;
    forever begin
      @(posedge clk);
      if (rst_n !== 1'b1) begin
        count = 0;
        continue;
      end
      if (hlsc_tb_top.lead_bus.cmt_valid == 2'b11 && count % 65536 == 65535) wrap_pair_seen = 1'b1;
      count += hlsc_tb_top.lead_bus.cmt_valid[0] + hlsc_tb_top.lead_bus.cmt_valid[1];
    end
  endtask

  task automatic test_reach_seq_wrap_pair();
    quiet_program();
    hlsc_ref_expect_no_faults(1);
    lead_core.knobs.set_widths(0, 1, 0);
    lead_core.knobs.stall_pct = 0;
    trail_core.knobs.full_rate();
    fork
      watch_wrap_pair();
    join_none
    start();
    cycles(1);
    lead_core.knobs.full_rate();
    wait_records(66000, 60000);
    cycles(400);
    read_status();
    expect_that(wrap_pair_seen, "no lead cycle retired records 0xFFFF and 0 together");
    expect_that(model_count(N_WRAPS) >= 1, "sequence numbers did not wrap");
    finish(65536);
  endtask

  // DISPATCH
  task automatic run_reach_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "test_reach_first_cycle":            fork test_reach_first_cycle(); join
      "test_reach_reset_lockstep":         fork reset_mid_traffic(MODE_DETECT); join
      "test_reach_reset_split":            fork reset_mid_traffic(MODE_SPLIT); join
      "test_reach_illegal_lockstep":       fork test_reach_illegal_forms(MODE_DETECT); join
      "test_reach_illegal_split":          fork test_reach_illegal_forms(MODE_SPLIT); join
      "test_reach_illegal_write_detect":   fork test_reach_illegal_write_detect(); join
      "test_reach_illegal_write_rollback": fork test_reach_illegal_write_rollback(); join
      "test_reach_timeout_detect":         fork test_reach_write_timeout(MODE_DETECT); join
      "test_reach_timeout_rollback":       fork test_reach_write_timeout(MODE_ROLLBACK); join
      "test_reach_timeout_full":           fork test_reach_timeout_full(); join
      "test_reach_write_differs_detect":   fork test_reach_write_differs(MODE_DETECT); join
      "test_reach_write_differs_rollback": fork test_reach_write_differs(MODE_ROLLBACK); join
      "test_reach_split_trailing":         fork test_reach_split_trailing(); join
      "test_reach_seq_wrap_pair":          fork test_reach_seq_wrap_pair(); join
      default: found = 1'b0;
    endcase
  endtask
