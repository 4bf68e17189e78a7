`timescale 1ns / 1ps

module hlsc_lbist_tb_top #(
    parameter int CHAINS = 64,
    parameter int CHAIN_LEN = 128,
    parameter int CHANNELS = 4,
    parameter int PRPG_W = 32,
    parameter int MISR_W = 32,
    parameter int CUT_RST_CYCLES = 16
);
  import hlsc_lbist_tb_pkg::*;

  `include "hlsc_lbist_keyon.svh"

  // GEOMETRY AND RESET PROFILE
  // The defaults are those of the specification, not taken from the block. The geometry and
  // CUT_RST_CYCLES are passed down, so that a wrapper or an entry of the test list can run
  // another parameter set. The key-on include holds the signature and mask of the default
  // geometry only, so a key-on run needs that geometry.
  localparam int SE_SETTLE_MIN = 1;
  localparam logic [31:0] KEYON_SEED = 32'h2545_F491;
  localparam int KEYON_PATTERNS = 4096;
  localparam int KEYON_SHIFT_DIV = 2;
  localparam int KEYON_SE_SETTLE = 2;
  localparam int KEYON_CAPTURE_PULSES = 2;
  localparam int MASK_WORDS = (CHAINS + 31) / 32;
  localparam logic [31:0] MISR_ONES = 32'((64'd1 << MISR_W) - 1);
  localparam logic [CHAINS-1:0] KEYON_MASK = CHAINS'(TB_KEYON_MASK);

  // PORTS OF THE BLOCK
  logic                           clk = 1'b0;
  logic                           rst_n = 1'b0;
  logic                           keyon_en = 1'b0;
  logic                           apb_psel = 1'b0;
  logic                           apb_penable = 1'b0;
  logic                           apb_pwrite = 1'b0;
  logic            [        11:0] apb_paddr = '0;
  logic            [        31:0] apb_pwdata = '0;
  logic            [         3:0] apb_pstrb = '0;
  logic            [         2:0] apb_pprot = '0;
  logic            [        31:0] apb_prdata;
  logic                           apb_pready;
  logic                           apb_pslverr;
  logic                           irq;
  logic                           lbist_done;
  logic            [         1:0] lbist_result;
  logic                           ate_mode;
  logic                           ate_bypass;
  logic                           ate_se;
  logic                           ate_capture;
  logic            [CHANNELS-1:0] ate_si;
  logic            [CHANNELS-1:0] ate_so;
  logic                           cut_clk;
  logic                           cut_se;
  logic                           cut_test_mode;
  logic                           cut_rst_n;
  logic            [  CHAINS-1:0] cut_si;
  logic            [  CHAINS-1:0] cut_so;

  // BENCH STATE
  longint unsigned                cycle = 0;
  longint unsigned                max_cycles = 3_000_000;
  int unsigned                    checks = 0;
  int unsigned                    failures = 0;
  int unsigned                    seed = 1;
  string                          test_name;
  string                          cut_table = $sformatf(
      "dv/tests/cases/hlsc_lbist_cut_%0dx%0d.tbl", CHAINS, CHAIN_LEN
  );
  longint                         last_access = -1;  // latest APB access phase
  longint                         start_access = -1;  // latest accepted START
  longint                         abort_access = -1;  // latest accepted ABORT
  longint                         reset_release = -1;  // r of the latest reset

  // Register contents as written with success, from the reset values on
  int unsigned                    shadow_patterns;
  int unsigned                    shadow_div;
  int unsigned                    shadow_settle;
  int unsigned                    shadow_pulses;
  logic            [        31:0] shadow_seed;
  logic            [        31:0] shadow_expect;
  logic            [  CHAINS-1:0] shadow_mask;

  always #1.5 clk = ~clk;

  // Outputs before the first clock edge, known only when the flops start from a drawn state
  bit start_state_known;

  initial begin
    #0.5;
    start_state_known = !$isunknown(
        {
          lbist_done,
          lbist_result,
          cut_se,
          cut_rst_n,
          cut_test_mode,
          cut_si,
          cut_so,
          apb_pready,
          irq
        }
    );
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= max_cycles) $fatal(1, "TEST FAILED: cycle limit of %0d reached", max_cycles);
  end

  // BLOCK
  hlsc_lbist_top #(
      .CHAINS          (CHAINS),
      .CHAIN_LEN       (CHAIN_LEN),
      .CHANNELS        (CHANNELS),
      .PRPG_W          (PRPG_W),
      .MISR_W          (MISR_W),
      .CUT_RST_CYCLES  (CUT_RST_CYCLES),
      .KEYON_EXPECT    (TB_KEYON_EXPECT),
      .KEYON_CHAIN_MASK(KEYON_MASK)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .keyon_en     (keyon_en),
      .apb_psel     (apb_psel),
      .apb_penable  (apb_penable),
      .apb_pwrite   (apb_pwrite),
      .apb_paddr    (apb_paddr),
      .apb_pwdata   (apb_pwdata),
      .apb_pstrb    (apb_pstrb),
      .apb_pprot    (apb_pprot),
      .apb_prdata   (apb_prdata),
      .apb_pready   (apb_pready),
      .apb_pslverr  (apb_pslverr),
      .irq          (irq),
      .lbist_done   (lbist_done),
      .lbist_result (lbist_result),
      .ate_mode     (ate_mode),
      .ate_bypass   (ate_bypass),
      .ate_se       (ate_se),
      .ate_capture  (ate_capture),
      .ate_si       (ate_si),
      .ate_so       (ate_so),
      .cut_clk      (cut_clk),
      .cut_se       (cut_se),
      .cut_test_mode(cut_test_mode),
      .cut_rst_n    (cut_rst_n),
      .cut_si       (cut_si),
      .cut_so       (cut_so)
  );

  // CIRCUIT UNDER TEST
  hlsc_lbist_tb_cut #(
      .CHAINS   (CHAINS),
      .CHAIN_LEN(CHAIN_LEN)
  ) u_cut (
      .clk      (clk),
      .cut_clk  (cut_clk),
      .cut_se   (cut_se),
      .cut_rst_n(cut_rst_n),
      .cut_si   (cut_si),
      .cut_so   (cut_so)
  );

  hlsc_lbist_tb_cut_mon #(
      .CHAIN_LEN     (CHAIN_LEN),
      .CUT_RST_CYCLES(CUT_RST_CYCLES),
      .SE_SETTLE_MIN (SE_SETTLE_MIN)
  ) u_mon (
      .clk          (clk),
      .rst_n        (rst_n),
      .keyon_en     (keyon_en),
      .ate_mode     (ate_mode),
      .cut_clk      (cut_clk),
      .cut_se       (cut_se),
      .cut_rst_n    (cut_rst_n),
      .cut_test_mode(cut_test_mode),
      .lbist_done   (lbist_done),
      .lbist_result (lbist_result),
      .cycle        (cycle),
      .patterns     (shadow_patterns),
      .shift_div    (shadow_div),
      .se_settle    (shadow_settle),
      .pulses       (shadow_pulses)
  );

  // TESTER
  hlsc_lbist_tb_tester #(
      .CHANNELS     (CHANNELS),
      .SE_SETTLE_MIN(SE_SETTLE_MIN)
  ) u_tester (
      .clk        (clk),
      .rst_n      (rst_n),
      .ate_mode   (ate_mode),
      .ate_bypass (ate_bypass),
      .ate_se     (ate_se),
      .ate_capture(ate_capture),
      .ate_si     (ate_si),
      .ate_so     (ate_so)
  );

  // TEST PLAN COVER POINTS
  hlsc_lbist_tb_cover #(
      .CHAINS              (CHAINS),
      .CHAIN_LEN           (CHAIN_LEN),
      .CHANNELS            (CHANNELS),
      .PRPG_W              (PRPG_W),
      .CUT_RST_CYCLES      (CUT_RST_CYCLES),
      .SE_SETTLE_MIN       (SE_SETTLE_MIN),
      .KEYON_SEED          (KEYON_SEED),
      .KEYON_PATTERNS      (KEYON_PATTERNS),
      .KEYON_SHIFT_DIV     (KEYON_SHIFT_DIV),
      .KEYON_SE_SETTLE     (KEYON_SE_SETTLE),
      .KEYON_CAPTURE_PULSES(KEYON_CAPTURE_PULSES),
      .KEYON_CHAIN_MASK    (KEYON_MASK)
  ) u_cover (
      .clk         (clk),
      .rst_n       (rst_n),
      .keyon_en    (keyon_en),
      .apb_psel    (apb_psel),
      .apb_penable (apb_penable),
      .apb_pwrite  (apb_pwrite),
      .apb_paddr   (apb_paddr),
      .apb_pwdata  (apb_pwdata),
      .apb_pstrb   (apb_pstrb),
      .apb_prdata  (apb_prdata),
      .apb_pready  (apb_pready),
      .apb_pslverr (apb_pslverr),
      .lbist_done  (lbist_done),
      .lbist_result(lbist_result),
      .ate_mode    (ate_mode),
      .ate_bypass  (ate_bypass),
      .ate_se      (ate_se),
      .cut_clk     (cut_clk),
      .cut_se      (cut_se),
      .cut_so      (cut_so)
  );

  // CHECKS
  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      failures++;
      $error("cycle %0d: %s", cycle, what);
    end
  endfunction

  // MODEL
  function automatic void model_mask(input logic [CHAINS-1:0] mask);
    for (int k = 0; k < MASK_WORDS; k++) lbist_ref_set_mask_word(k, int'(mask[32*k+:32]));
  endfunction

  function automatic void reset_shadows();
    shadow_patterns = KEYON_PATTERNS;
    shadow_div = KEYON_SHIFT_DIV;
    shadow_settle = KEYON_SE_SETTLE;
    shadow_pulses = KEYON_CAPTURE_PULSES;
    shadow_seed = KEYON_SEED;
    shadow_expect = TB_KEYON_EXPECT;
    shadow_mask = KEYON_MASK;
    model_mask(shadow_mask);
  endfunction

  // A write that the block took updates the copies. A CHAIN_MASK write also goes to the
  // model, so the model's runs always use the block's static mask.
  function automatic void note_write(input logic [11:0] addr, input logic [31:0] data);
    logic [11:0] word_addr;
    word_addr = {addr[11:2], 2'b00};
    case (word_addr)
      REG_CONFIG: begin
        shadow_div = 1 << data[1:0];
        shadow_settle = data[7:4];
        shadow_pulses = data[8] ? 2 : 1;
      end
      REG_PATTERNS: shadow_patterns = data[15:0];
      REG_SEED: shadow_seed = data;
      REG_EXPECT: shadow_expect = data;
      REG_CTRL: begin
        if (data[0]) begin
          start_access = last_access;
          u_mon.note_start(last_access);
        end
        if (data[1]) begin
          abort_access = last_access;
          u_mon.note_abort(last_access);
        end
      end
      default: begin
        if (word_addr >= REG_CHAIN_MASK && word_addr < REG_CHAIN_MASK + 12'(4 * MASK_WORDS)) begin
          shadow_mask[32*((word_addr-REG_CHAIN_MASK)>>2)+:32] = data;
          model_mask(shadow_mask);
        end
      end
    endcase
  endfunction

  // BENCH STEPS
  // The steps are methods of a class because Verilator inlines a module's tasks at every
  // call, and the nested steps of the tests would multiply into a very large build.
  class bench_steps;

    // Every step starts and ends 1 ns after a rising edge, so the bench drives inputs well
    // away from the edges and reads outputs once the block's flops have settled.
    task wait_cycles(input int n);
      repeat (n) @(posedge clk);
      #1;
    endtask

    task wait_until(input longint unsigned target);
      while (cycle < target) wait_cycles(1);
    endtask

    task reset_dut(input int cycles, input bit keyon);
      rst_n = 1'b0;
      keyon_en = keyon;
      apb_psel = 1'b0;
      apb_penable = 1'b0;
      reset_shadows();
      wait_cycles(cycles);
      rst_n = 1'b1;
      reset_release = longint'(cycle);
    endtask

    task wait_done(input longint unsigned limit);
      longint unsigned begin_cycle;
      begin_cycle = cycle;
      while (lbist_done !== 1'b1) begin
        if (cycle - begin_cycle >= limit) begin
          check(1'b0, $sformatf("lbist_done did not rise within %0d cycles", limit));
          return;
        end
        wait_cycles(1);
      end
    endtask

    // APB
    // The setup phase is the current cycle. Read data and PSLVERR are taken in the middle of
    // the access phase, which is the value that the rising edge ending it samples.
    task apb_access(input bit write, input logic [11:0] addr, input logic [31:0] data,
                    input logic [3:0] strb, output logic [31:0] rdata, output bit err);
      apb_psel = 1'b1;
      apb_penable = 1'b0;
      apb_pwrite = write;
      apb_paddr = addr;
      apb_pwdata = write ? data : 32'h0;
      apb_pstrb = write ? strb : 4'h0;
      apb_pprot = 3'b000;
      wait_cycles(1);
      apb_penable = 1'b1;
      forever begin
        @(negedge clk);
        if (apb_pready === 1'b1) break;
        check(apb_pready === 1'b0, "apb_pready unknown");
        wait_cycles(1);
      end
      last_access = longint'(cycle);
      rdata = apb_prdata;
      err = apb_pslverr === 1'b1;
      check(!$isunknown(apb_pslverr), $sformatf("apb_pslverr unknown at 0x%03h", addr));
      wait_cycles(1);
      apb_psel = 1'b0;
      apb_penable = 1'b0;
      apb_pwrite = 1'b0;
    endtask

    task apb_write(input logic [11:0] addr, input logic [31:0] data, output bit err,
                   input logic [3:0] strb = 4'hF);
      logic [31:0] rdata;
      apb_access(1'b1, addr, data, strb, rdata, err);
      if (!err) note_write(addr, data);
    endtask

    task apb_read(input logic [11:0] addr, output logic [31:0] data, output bit err);
      apb_access(1'b0, addr, 32'h0, 4'h0, data, err);
    endtask

    // Accesses that must succeed
    task write_reg(input logic [11:0] addr, input logic [31:0] data);
      bit err;
      apb_write(addr, data, err);
      check(!err, $sformatf("write of 0x%08h to 0x%03h refused", data, addr));
    endtask

    task read_reg(input logic [11:0] addr, output logic [31:0] data);
      bit err;
      apb_read(addr, data, err);
      check(!err, $sformatf("read of 0x%03h refused", addr));
      check(!$isunknown(data), $sformatf("read of 0x%03h returned %h", addr, data));
    endtask

    task read_status(output logic [31:0] status);
      read_reg(REG_STATUS, status);
    endtask

    // Profile registers, then CTRL.START in the cycle after the next. Returns the access cycle
    // of the start, or -1 when it was refused.
    task start_run(input profile_t profile, input logic [31:0] expect_value, output longint access);
      bit err;
      write_reg(REG_CONFIG, config_word(profile.shift_div, profile.se_settle, profile.pulses));
      write_reg(REG_PATTERNS, profile.patterns);
      write_reg(REG_SEED, profile.seed);
      write_reg(REG_EXPECT, expect_value);
      apb_write(REG_CTRL, CTRL_START, err);
      check(!err, "CTRL.START refused");
      access = err ? -1 : last_access;
    endtask

    task set_chain_mask(input logic [CHAINS-1:0] mask);
      for (int k = 0; k < MASK_WORDS; k++) write_reg(REG_CHAIN_MASK + 12'(4 * k), mask[32*k+:32]);
    endtask

  endclass

  bench_steps steps = new();

  task automatic wait_cycles(input int n);
    steps.wait_cycles(n);
  endtask

  task automatic wait_until(input longint unsigned target);
    steps.wait_until(target);
  endtask

  task automatic reset_dut(input int cycles, input bit keyon);
    steps.reset_dut(cycles, keyon);
  endtask

  task automatic wait_done(input longint unsigned limit);
    steps.wait_done(limit);
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data, output bit err,
                           input logic [3:0] strb = 4'hF);
    steps.apb_write(addr, data, err, strb);
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data, output bit err);
    steps.apb_read(addr, data, err);
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data);
    steps.write_reg(addr, data);
  endtask

  task automatic read_reg(input logic [11:0] addr, output logic [31:0] data);
    steps.read_reg(addr, data);
  endtask

  task automatic read_status(output logic [31:0] status);
    steps.read_reg(REG_STATUS, status);
  endtask

  task automatic start_run(input profile_t profile, input logic [31:0] expect_value,
                           output longint access);
    steps.start_run(profile, expect_value, access);
  endtask

  task automatic set_chain_mask(input logic [CHAINS-1:0] mask);
    steps.set_chain_mask(mask);
  endtask

  // TESTS
  `include "hlsc_lbist_tb_tests.svh"
  `include "hlsc_lbist_tb_tests_b.svh"
  `include "hlsc_lbist_tb_tests_mut.svh"
  `include "hlsc_lbist_tb_tests_corner.svh"

  initial begin
    bit known;
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("cut_table=%s", cut_table));
    if (lbist_ref_init(cut_table, CHAINS, CHAIN_LEN, CHANNELS, PRPG_W, MISR_W, CUT_RST_CYCLES) != 0)
      $fatal(1, "TEST FAILED: the reference model cannot read %s", cut_table);
    reset_shadows();
    tests_a.rng_state = seed * 32'h9E37_79B9 + 32'h7F4A_7C15;
    if (tests_a.rng_state == 0) tests_a.rng_state = 1;
    wait_cycles(1);

    run_tests_a(test_name, known);
    if (!known) run_tests_b(test_name, known);
    if (!known) run_tests_mut(test_name, known);
    if (!known) run_tests_corner(test_name, known);
    if (!known) $fatal(1, "TEST FAILED: no test named '%s'", test_name);

    // Let the monitor process the last cycles
    wait_cycles(3);
    if (failures == 0 && checks > 0 && u_mon.violations == 0) begin
      $display("TEST PASSED: %s, %0d checks, %0d cycles", test_name, checks, cycle);
    end else begin
      $fatal(1, "TEST FAILED: %s, %0d of %0d checks failed, %0d monitor violations", test_name,
             failures, checks, u_mon.violations);
    end
    $finish;
  end

endmodule
