  // WATCHERS
  // Core-model outputs change at the falling edge, so a test that acts just after a
  // rising edge sees the commit port of the cycle before. The subsystem's outputs
  // are already those of the current cycle.
  longint unsigned order_port_cycle[int unsigned];  // last lead port cycle of each number
  longint          order_halt_at = -1;
  longint          order_safe_at = -1;
  longint          order_irq_at = -1;

  // Effects are taken at their rise, because IRQ_STATUS.FAULT stays set over rollbacks
  task automatic order_watch();
    logic [SEQ_W-1:0] next;
    bit               halt_before;
    bit               safe_before;
    bit               irq_before;
    next = '0;
    forever begin
      cycles(1);
      if (rst_n !== 1'b1) begin
        next        = '0;
        halt_before = 1'b0;
        safe_before = 1'b0;
        irq_before  = 1'b0;
        continue;
      end
      for (int slot = 0; slot < 2; slot++)
        if (hlsc_tb_top.lead_bus.sl_valid[slot] && hlsc_tb_top.lead_bus.sl_idx[slot] == SL_SEQ)
          next = hlsc_tb_top.lead_bus.sl_data[slot][SEQ_W-1:0];
      for (int slot = 0; slot < 2; slot++) begin
        if (hlsc_tb_top.lead_bus.cmt_valid[slot] !== 1'b1) continue;
        order_port_cycle[int'(next)] = tb_cycle - 1;
        next++;
      end
      if (hlsc_tb_top.lead_bus.halt_req === 1'b1 && !halt_before && order_halt_at < 0)
        order_halt_at = tb_cycle;
      if (safe_state === 1'b1 && !safe_before && order_safe_at < 0) order_safe_at = tb_cycle;
      if (fault_irq === 1'b1 && !irq_before && order_irq_at < 0) order_irq_at = tb_cycle;
      halt_before = hlsc_tb_top.lead_bus.halt_req === 1'b1;
      safe_before = safe_state === 1'b1;
      irq_before  = fault_irq === 1'b1;
    end
  endtask

  function automatic void order_clear_effects();
    order_halt_at = -1;
    order_safe_at = -1;
    order_irq_at  = -1;
  endfunction

  // First cycle in which halt_req, safe_state or fault_irq showed the fault
  function automatic longint order_first_effect();
    longint first;
    first = -1;
    if (order_halt_at >= 0) first = order_halt_at;
    if (order_safe_at >= 0 && (first < 0 || order_safe_at < first)) first = order_safe_at;
    if (order_irq_at >= 0 && (first < 0 || order_irq_at < first)) first = order_irq_at;
    return first;
  endfunction

  // Compare deadline D = P + 1 + L of a lead record, from the port
  function automatic longint order_deadline(logic [SEQ_W-1:0] seq, int unsigned latency);
    longint deadline;
    if (!order_port_cycle.exists(int'(seq))) begin
      expect_that(1'b0, $sformatf("record %04x never seen on the lead port", seq));
      return -1;
    end
    deadline = longint'(order_port_cycle[int'(seq)]) + 1 + latency;
    expect_that(hlsc_ref_lead_deadline(int'(seq)) == deadline,
                $sformatf("record %04x: deadline %0d from the port, %0d in the model", seq,
                          deadline, hlsc_ref_lead_deadline(int'(seq))));
    return deadline;
  endfunction

  task automatic order_wait_late_store(output logic [SEQ_W-1:0] seq, input longint unsigned limit);
    longint unsigned start_cycle;
    start_cycle = tb_cycle;
    while (!lead_core.take_late_store(seq) && tb_cycle < start_cycle + limit) cycles(1);
    expect_that(tb_cycle < start_cycle + limit, "the delayed store never retired");
  endtask

  task automatic order_wait_effect(longint unsigned limit);
    longint unsigned start_cycle;
    start_cycle = tb_cycle;
    while (order_first_effect() < 0 && tb_cycle < start_cycle + limit) cycles(1);
    cycles(4);
  endtask

  // W BEFORE AW WITH A LOAD BETWEEN
  // Each round stores A to word X and lets it complete, then runs four cases in
  // which the W beat of a store to X is accepted before its AW and a load of X
  // follows the W beat. The lead's AW waits four cycles behind its W, so the W
  // channel runs one or two writes ahead. Results go to memory, where the test
  // checks them against its own merge.
  localparam int unsigned ORDER_ROUNDS  = 6;
  localparam int unsigned ORDER_PAD     = 20;
  localparam int          ORDER_WORD    = 'h40;   // X, from s0
  localparam int          ORDER_RESULTS = 'h100;  // four words a round, from s0
  localparam logic [31:0] ORDER_A       = 32'h3755_F098;
  localparam logic [31:0] ORDER_B       = 32'hC0E2_CE3C;
  localparam logic [31:0] ORDER_C       = 32'h5A1B_2C3D;

  function automatic void order_pad(hlsc_tb_asm image);
    for (int i = 0; i < ORDER_PAD; i++) image.addi(A5, A5, 1);
  endfunction

  function automatic hlsc_tb_asm order_program();
    hlsc_tb_asm image;
    image = new();
    emit_vectors(image);
    emit_init(image, '0, 1'b0);
    image.li(S3, ORDER_ROUNDS);
    image.li(A0, ORDER_A);
    image.li(A1, ORDER_B);
    image.li(A3, ORDER_C);
    image.addi(S4, S0, ORDER_RESULTS);
    image.label("round");

    // W leads AW by one write, whole word and one byte
    image.sw(A0, S0, ORDER_WORD);
    order_pad(image);
    image.sw(A1, S0, ORDER_WORD);
    image.lw(A2, S0, ORDER_WORD);
    image.sw(A2, S4, 0);
    order_pad(image);
    image.sw(A0, S0, ORDER_WORD);
    order_pad(image);
    image.sb(A1, S0, ORDER_WORD + 1);
    image.lw(A2, S0, ORDER_WORD);
    image.sw(A2, S4, 4);
    order_pad(image);

    // W leads AW by two writes
    image.sw(A0, S0, ORDER_WORD);
    order_pad(image);
    image.sw(A3, S0, ORDER_WORD + 4);
    image.sw(A1, S0, ORDER_WORD);
    image.lw(A2, S0, ORDER_WORD);
    image.sw(A2, S4, 8);
    order_pad(image);
    image.sw(A0, S0, ORDER_WORD);
    order_pad(image);
    image.sh(A3, S0, ORDER_WORD + 2);
    image.sb(A1, S0, ORDER_WORD);
    image.lw(A2, S0, ORDER_WORD);
    image.sw(A2, S4, 12);
    order_pad(image);

    image.addi(A0, A0, 'h123);
    image.addi(A1, A1, 'h456);
    image.addi(A3, A3, -'h389);
    image.addi(S4, S4, 16);
    image.addi(S3, S3, -1);
    image.bnez(S3, "round");
    emit_idle(image);
    return image;
  endfunction

  function automatic logic [31:0] order_expected(int unsigned round, int unsigned index);
    logic [31:0] a;
    logic [31:0] b;
    logic [31:0] c;
    a = ORDER_A + 32'(round) * 32'h123;
    b = ORDER_B + 32'(round) * 32'h456;
    c = ORDER_C - 32'(round) * 32'h389;
    case (index)
      0: return b;
      1: return {a[31:16], b[7:0], a[7:0]};
      2: return b;
      default: return {c[15:0], a[15:8], b[7:0]};
    endcase
  endfunction

  function automatic mode_e order_mode();
    string text;
    if (!$value$plusargs("MODE=%s", text)) text = "rollback";
    return text == "detect" ? MODE_DETECT : MODE_ROLLBACK;
  endfunction

  function automatic void order_skew_knobs();
    lead_core.knobs.skew_channels = 1'b1;
    lead_core.knobs.read_past_aw  = 1'b1;
  endfunction

  task automatic test_order_w_before_aw();
    mode_e mode;
    mode = order_mode();
    load_program(order_program());
    hlsc_ref_expect_no_faults(1);
    order_skew_knobs();
    lead_core.knobs.aw_after_w = 4;
    start();
    set_mode(mode);
    wait_lead_at_idle(100000);
    drain(64);
    read_status();
    check_memory();
    for (int unsigned round = 0; round < ORDER_ROUNDS; round++) begin
      for (int unsigned index = 0; index < 4; index++) begin
        logic [31:0] addr;
        logic [31:0] seen;
        addr = RAM_WINDOW + ORDER_RESULTS + 32'(16 * round + 4 * index);
        seen = mem.ram_word(addr);
        expect_that(seen == order_expected(round, index),
                    $sformatf("round %0d case %0d: load returned %h, the stores give %h", round,
                              index, seen, order_expected(round, index)));
      end
    end
    finish(ORDER_ROUNDS * 100);
  endtask

  // RANDOM SKEW
  // Loads and stores reach only 64 bytes around s0, so most loads meet a store
  // that is still in the buffer or whose AW is still to come.
  int unsigned order_reads_past_w;

  task automatic order_count_reads_past_w();
    int w_ahead;
    w_ahead = 0;
    forever begin
      @(posedge clk);
      if (rst_n !== 1'b1) begin
        w_ahead = 0;
        continue;
      end
      if (w_ahead > 0 && hlsc_tb_top.lead_bus.m_arvalid === 1'b1) order_reads_past_w++;
      if ((hlsc_tb_top.lead_bus.m_wvalid && hlsc_tb_top.lead_bus.m_wready) === 1'b1) w_ahead++;
      if ((hlsc_tb_top.lead_bus.m_awvalid && hlsc_tb_top.lead_bus.m_awready) === 1'b1) w_ahead--;
    end
  endtask

  task automatic test_order_skew_random();
    mode_e mode;
    mode = order_mode();
    gen = new(seed);
    gen.length = 5000;
    gen.ram_span = 64;
    gen.weight[GEN_WFI]       = 0;
    gen.weight[GEN_LOAD_RAM]  = 20;
    gen.weight[GEN_STORE_RAM] = 20;
    gen.weight[GEN_LOAD_ERR]  = 0;
    gen.random_program();
    load_program(gen.prog);
    hlsc_ref_expect_no_faults(1);
    order_skew_knobs();
    lead_core.knobs.skew_max = 3;
    fork
      order_count_reads_past_w();
    join_none
    start();
    set_mode(mode);
    device_region();
    wait_lead_at_idle(300000);
    drain(64);
    read_status();
    check_memory();
    check_all_verified(64);
    notes.push_back($sformatf("%0d cycles with a lead read shown behind a W beat without its AW",
                              order_reads_past_w));
    expect_that(order_reads_past_w >= 50,
                $sformatf("only %0d lead reads shown behind a W beat without its AW",
                          order_reads_past_w));
    finish(3000);
  endtask

  // WRITE TIMEOUT
  // A store every 32 records, the lead retiring one record a cycle at L = 16. A
  // control store whose write completes in D - 3 is verified. The store under
  // test has its write delayed by the given cycles after its retirement, and is
  // expected to time out with its report in D + WR_TIMEOUT - 1.
  localparam int unsigned ORDER_LATENCY = 16;

  function automatic hlsc_tb_asm order_store_loop();
    hlsc_tb_asm image;
    image = new();
    emit_vectors(image);
    emit_init(image, '0, 1'b0);
    image.li(S3, 4000);
    image.label("loop");
    image.sw(S3, S0, 0);
    image.label("store_done");
    for (int i = 0; i < 30; i++) image.addi(A5, A5, 1);
    image.label("loop_end");
    image.addi(S3, S3, -1);
    image.bnez(S3, "loop");
    emit_idle(image);
    return image;
  endfunction

  task automatic order_run_start(mode_e mode, int unsigned timeout);
    load_program(order_store_loop());
    lead_core.knobs.set_widths(0, 1, 0);
    lead_core.knobs.stall_pct = 0;
    trail_core.knobs.full_rate();
    start();
    set_mode(mode);
    if (mode == MODE_ROLLBACK) transient_faults();
    resync(ORDER_LATENCY, mode);
    if (timeout != 0) reg_write(REG_WR_TIMEOUT, timeout);
    reg_write(REG_IRQ_ENABLE, 32'h1);
    wait_records(model_count(N_LEAD_RECORDS) + 200, 20000);
    order_clear_effects();
  endtask

  // The next store retires after the padding, so that a delay set now is its own
  task automatic order_at_padding();
    wait_pc_between(lead_core, prog.addr_of("store_done") + 8, prog.addr_of("loop_end"), 2000);
  endtask

  task automatic order_control_store();
    logic [SEQ_W-1:0] seq;
    longint           faults;
    faults = model_count(N_FAULTS);
    order_at_padding();
    lead_core.delay_next_store_write(ORDER_LATENCY - 2);
    order_wait_late_store(seq, 2000);
    cycles(3 * ORDER_LATENCY);
    expect_that(model_count(N_FAULTS) == faults && order_first_effect() < 0,
                $sformatf("store %04x written in D - 3 was not verified", seq));
  endtask

  // Checks the report against D + WR_TIMEOUT - 1 and the ports against the
  // detection rules: halt_req two cycles after the report, the other effects
  // within three.
  task automatic order_timeout_case(mode_e mode, int unsigned timeout, int unsigned delay,
                                    string what);
    logic [SEQ_W-1:0] seq;
    longint           deadline;
    longint           report;
    order_at_padding();
    order_clear_effects();
    lead_core.delay_next_store_write(delay);
    order_wait_late_store(seq, 2000);
    order_wait_effect(2000 + delay);
    deadline = order_deadline(seq, ORDER_LATENCY);
    report   = deadline + timeout - 1;
    expect_that(model_count(N_FIRST_FAULT_SRC) == FSRC_LEADBUS &&
                model_count(N_FIRST_FAULT_SEQ) == seq,
                $sformatf("%s: first fault from source %0d at %04x, expected a write timeout at %04x",
                          what, model_count(N_FIRST_FAULT_SRC), model_count(N_FIRST_FAULT_SEQ), seq));
    expect_that(model_count(N_LAST_FAULT_AT) == report,
                $sformatf("%s: model reports the timeout in %0d, D + WR_TIMEOUT - 1 is %0d", what,
                          model_count(N_LAST_FAULT_AT), report));
    if (mode == MODE_ROLLBACK)
      expect_that(order_halt_at == report + 2,
                  $sformatf("%s: halt_req rose in %0d, D = %0d, expected %0d", what, order_halt_at,
                            deadline, report + 2));
    else
      expect_that(order_safe_at >= report && order_safe_at <= report + 3,
                  $sformatf("%s: safe_state rose in %0d, D = %0d, expected %0d to %0d", what,
                            order_safe_at, deadline, report, report + 3));
    expect_that(order_irq_at >= report && order_irq_at <= report + 3,
                $sformatf("%s: IRQ_STATUS.FAULT on fault_irq in %0d, D = %0d, expected %0d to %0d",
                          what, order_irq_at, deadline, report, report + 3));
    notes.push_back($sformatf("%s: store %04x, D %0d, report %0d, halt_req %0d, safe_state %0d, fault_irq %0d",
                              what, seq, deadline, model_count(N_LAST_FAULT_AT), order_halt_at,
                              order_safe_at, order_irq_at));
  endtask

  // One run for each case, from reset. Timeout 0 leaves the reset value.
  task automatic order_timeout_run(int unsigned timeout, int unsigned delay, string what);
    mode_e       mode;
    int unsigned in_force;
    mode     = order_mode();
    in_force = timeout == 0 ? 6 : timeout;
    order_run_start(mode, timeout);
    order_control_store();
    order_timeout_case(mode, in_force, delay, what);
    if (mode == MODE_ROLLBACK) begin
      wait_rollbacks(1, 5000);
      expect_that(model_count(N_SAFE) == 0, "safe state entered");
    end
    read_status();
  endtask

  task automatic test_order_timeout_one();
    fork
      order_watch();
    join_none
    order_timeout_run(1, 100000, "missing write, WR_TIMEOUT 1");
    order_timeout_run(1, ORDER_LATENCY - 1, "write in D - 2, WR_TIMEOUT 1");
    drain(ORDER_LATENCY);
    check_memory();
    finish(500);
  endtask

  // At the reset value a write completing in D + 2 is seen by the sixth counted
  // evaluation, and one completing in D + 3 is not.
  task automatic test_order_timeout_reset();
    logic [31:0]      value;
    logic [SEQ_W-1:0] seq;
    fork
      order_watch();
    join_none
    order_timeout_run(0, 100000, "missing write, reset value");
    reg_read(REG_WR_TIMEOUT, value);
    expect_that(value == 32'd6, $sformatf("WR_TIMEOUT reads %0d after reset", value));
    order_run_start(order_mode(), 0);
    order_at_padding();
    order_clear_effects();
    lead_core.delay_next_store_write(ORDER_LATENCY + 3);
    order_wait_late_store(seq, 2000);
    cycles(3 * ORDER_LATENCY);
    expect_that(order_first_effect() < 0, $sformatf("store %04x written in D + 2 was not verified",
                                                    seq));
    order_timeout_case(order_mode(), 6, ORDER_LATENCY + 4, "write in D + 3, reset value");
    drain(ORDER_LATENCY);
    check_memory();
    finish(500);
  endtask

  // WR_TIMEOUT REGISTER
  task automatic test_order_wr_timeout_reg();
    logic [31:0] illegal[7];
    logic [31:0] rdata;
    logic        slverr;
    illegal = '{32'd7, 32'h0000_3FFF, 32'd0, 32'h0001_0001, 32'h8000_0006, 32'h0000_0106,
                32'h0001_0000};
    fork
      order_watch();
    join_none
    order_run_start(order_mode(), 0);
    reg_read(REG_WR_TIMEOUT, rdata);
    expect_that(rdata == 32'd6, $sformatf("WR_TIMEOUT reads %h after reset", rdata));
    apb.access(1'b1, REG_WR_TIMEOUT, 32'd6, 4'hF, rdata, slverr);
    expect_that(!slverr, "write of 6 to WR_TIMEOUT refused");
    apb.access(1'b1, REG_WR_TIMEOUT, 32'd1, 4'hF, rdata, slverr);
    expect_that(!slverr, "write of 1 to WR_TIMEOUT refused");
    reg_read(REG_WR_TIMEOUT, rdata);
    expect_that(rdata == 32'd1, $sformatf("WR_TIMEOUT reads %h after a write of 1", rdata));
    foreach (illegal[i]) begin
      apb.access(1'b1, REG_WR_TIMEOUT, illegal[i], 4'hF, rdata, slverr);
      expect_that(slverr === 1'b1 && rdata == '0,
                  $sformatf("write of %h to WR_TIMEOUT gave PSLVERR %b, data %h", illegal[i],
                            slverr, rdata));
      reg_read(REG_WR_TIMEOUT, rdata);
      expect_that(rdata == 32'd1, $sformatf("WR_TIMEOUT reads %h after a refused write of %h",
                                            rdata, illegal[i]));
    end

    // The refused writes left the timeout at 1
    order_timeout_case(order_mode(), 1, 100000, "missing write after refused writes");
    if (order_mode() == MODE_ROLLBACK) wait_rollbacks(1, 5000);
    read_status();
    drain(ORDER_LATENCY);
    check_memory();
    finish(200);
  endtask

  // DETECTION FROM THE DEADLINE BEHIND A HELD STORE
  // The lead retires two records a cycle at L = 16 and the trailing core follows
  // six cycles behind. The first store's write completes in D + 2, just in time
  // for the sixth counted evaluation at the reset WR_TIMEOUT. In the first case
  // the record right behind it diverges. In the others the second store, eight
  // records later and in the backlog that the hold left, is written later still
  // by an extra delay, and the record right behind that one diverges. Whatever
  // the outcome, the first port effect must come no later than 8 cycles after
  // the divergent record's deadline.
  localparam int unsigned HOLD_EXTRA_MAX = 6;

  function automatic hlsc_tb_asm order_hold_program();
    hlsc_tb_asm image;
    image = new();
    emit_vectors(image);
    emit_init(image, '0, 1'b0);
    image.li(S3, 2000);
    image.label("loop");
    image.sw(S3, S0, 0);
    image.addi(A1, A1, 1);
    for (int i = 0; i < 6; i++) image.addi(A5, A5, 1);
    image.sw(S3, S0, 4);
    image.addi(A2, A2, 1);
    image.label("pad");
    for (int i = 0; i < 80; i++) image.addi(A5, A5, 1);
    image.label("pad_end");
    image.addi(S3, S3, -1);
    image.bnez(S3, "loop");
    emit_idle(image);
    return image;
  endfunction

  task automatic order_hold_start(mode_e mode);
    load_program(order_hold_program());
    lead_core.knobs.full_rate();
    trail_core.knobs.full_rate();
    trail_core.pace_behind(lead_core, 6);
    order_clear_effects();
    start();
    set_mode(mode);
    if (mode == MODE_ROLLBACK) transient_faults();
    resync(ORDER_LATENCY, mode);
    reg_write(REG_IRQ_ENABLE, 32'h1);
    wait_records(model_count(N_LEAD_RECORDS) + 400, 20000);
  endtask

  // Extra < 0 diverges behind the first store
  task automatic order_hold_round(mode_e mode, int extra, output longint figure);
    logic [SEQ_W-1:0] first;
    logic [SEQ_W-1:0] second;
    logic [SEQ_W-1:0] target;
    longint           deadline;
    longint           effect;
    string            what;
    figure = 0;
    what = extra < 0 ? "behind the held store" :
           $sformatf("behind the second store, %0d cycles later", extra);
    wait_pc_between(lead_core, prog.addr_of("pad") + 40, prog.addr_of("pad_end"), 4000);
    order_clear_effects();
    lead_core.delay_next_store_write(ORDER_LATENCY + 3);
    if (extra >= 0) lead_core.delay_next_store_write(ORDER_LATENCY + 3 + extra);
    order_wait_late_store(first, 2000);
    target = first + 1'b1;
    if (extra >= 0) begin
      order_wait_late_store(second, 2000);
      target = second + 1'b1;
    end
    trail_core.corrupt_record_at(target, FLD_RD_VAL, 32'h1);
    order_wait_effect(400);
    deadline = order_deadline(target, ORDER_LATENCY);
    effect   = order_first_effect();
    expect_that(effect >= 0, $sformatf("%s: divergence at %04x never flagged", what, target));
    if (effect < 0) return;
    figure = effect - deadline;
    notes.push_back($sformatf("%s: record %04x, D %0d, first port effect %0d (halt_req %0d, safe_state %0d, fault_irq %0d), fault source %0d",
                              what, target, deadline, effect, order_halt_at, order_safe_at,
                              order_irq_at, model_count(N_LAST_FAULT_SRC)));
    expect_that(figure <= 8, $sformatf("%s: divergence at %04x flagged %0d cycles after its deadline",
                                       what, target, figure));
  endtask

  task automatic test_order_hold_detect();
    mode_e  mode;
    longint figure;
    longint worst;
    mode  = order_mode();
    worst = 0;
    fork
      order_watch();
    join_none
    for (int extra = -1; extra <= int'(HOLD_EXTRA_MAX); extra++) begin
      if (mode == MODE_DETECT || extra == -1) order_hold_start(mode);
      order_hold_round(mode, extra, figure);
      if (figure > worst) worst = figure;
      if (mode == MODE_ROLLBACK) begin
        wait_rollbacks(extra + 2, 5000);
        cycles(8);
      end
      read_status();
    end
    $display("MEASURE detect_after_deadline_held_max %0d", worst);
    expect_that(worst <= 8, $sformatf("a divergence was flagged %0d cycles after its deadline",
                                      worst));
    drain(ORDER_LATENCY);
    check_memory();
    finish(500);
  endtask

  // DISPATCH
  task automatic run_order_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "test_order_w_before_aw":    fork test_order_w_before_aw(); join
      "test_order_skew_random":    fork test_order_skew_random(); join
      "test_order_timeout_one":    fork test_order_timeout_one(); join
      "test_order_timeout_reset":  fork test_order_timeout_reset(); join
      "test_order_wr_timeout_reg": fork test_order_wr_timeout_reg(); join
      "test_order_hold_detect":    fork test_order_hold_detect(); join
      default: found = 1'b0;
    endcase
  endtask
