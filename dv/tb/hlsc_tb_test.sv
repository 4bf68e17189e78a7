// Test sequences of the top-level testbench, one selected by +TEST=name.
module hlsc_tb_test
  import hlsc_pkg::*;
  import hlsc_tb_pkg::*;
  import hlsc_tb_base_pkg::*;
  import hlsc_tb_mem_pkg::*;
  import hlsc_tb_iss_pkg::*;
  import hlsc_tb_core_pkg::*;
  import hlsc_tb_asm_pkg::*;
  import hlsc_tb_gen_pkg::*;
  import hlsc_tb_cases_pkg::*;
(
  input  logic   clk,
  output logic   rst_n,
  hlsc_tb_apb_if apb,
  input  logic   safe_state,
  input  logic   fault_irq
);

  string             test_name;
  int unsigned       seed;
  longint unsigned   cycle_limit = 200000;
  hlsc_tb_core_model lead_core;
  hlsc_tb_core_model trail_core;
  hlsc_tb_mem_model  mem;
  hlsc_tb_prog_gen   gen;
  hlsc_tb_asm        prog;
  logic [31:0]       idle_pc;
  string             notes[$];

  localparam string CATEGORY_NAME[CAT_COUNT] = '{"outcomes", "store gating", "interrupts",
                                                 "loaded state", "store stream", "read data",
                                                 "port rules", "registers"};
  int unsigned       failures;

  function automatic logic [IRQ_W-1:0] lead_bus_irq();
    return hlsc_tb_top.lead_bus.irq;
  endfunction

  // A failed expectation of the test itself, beyond the model's checks
  function automatic void expect_that(bit condition, string text);
    if (!condition) begin
      failures++;
      tb_error($sformatf("%s: %s", test_name, text));
    end
  endfunction

  // BASIC STEPS
  // A test acts just after a rising edge, once the monitor has fed the model
  // with that edge, so that what it reads of the model does not race.
  task automatic cycles(int unsigned count);
    repeat (count) @(posedge clk);
    #1;
  endtask

  // Reset changes just after a rising edge, so that every process sees the
  // same value for the whole cycle.
  task automatic assert_reset();
    @(posedge clk);
    #1 rst_n = 1'b0;
  endtask

  task automatic release_reset();
    @(posedge clk);
    #1 rst_n = 1'b1;
  endtask

  task automatic reg_write(logic [11:0] addr, logic [31:0] data);
    apb.write(addr, data);
  endtask

  task automatic reg_read(logic [11:0] addr, output logic [31:0] data);
    apb.read(addr, data);
  endtask

  // Lockstep modes switch at once; split mode and latency wait for a resync
  task automatic set_mode(mode_e mode);
    reg_write(REG_CTRL, {30'd0, mode});
  endtask

  task automatic resync(int unsigned latency, mode_e mode);
    logic [31:0] ctrl;
    longint unsigned start;
    reg_write(REG_LATENCY, latency);
    reg_write(REG_CTRL, 32'h10 | mode);
    start = tb_cycle;
    do begin
      cycles(16);
      reg_read(REG_CTRL, ctrl);
    end while (ctrl[4] && tb_cycle < start + 20000);
    expect_that(!ctrl[4], "resync did not complete");
    expect_that(model_count(N_LATENCY) == latency, $sformatf("latency %0d in force, %0d asked",
                                                             model_count(N_LATENCY), latency));
  endtask

  // Device window as one side-effecting region
  task automatic device_region();
    reg_write(REG_REGION_BASE + 12'h0, DEV_BASE);
    reg_write(REG_REGION_BASE + 12'h4, ~(DEV_BYTES - 1));
    reg_write(REG_REGION_BASE + 12'h8, 32'h1);
  endtask

  // Reads the status registers, which the model checks
  task automatic read_status();
    logic [31:0] value;
    reg_read(REG_STATUS, value);
    reg_read(REG_IRQ_STATUS, value);
    reg_read(REG_LAST_VSEQ, value);
    reg_read(REG_FF_INFO, value);
    reg_read(REG_FF_DIFF, value);
    reg_read(REG_FF_PC, value);
    reg_read(REG_STAT_VERIFY, value);
    reg_read(REG_STAT_ROLLBACK, value);
    reg_read(REG_STAT_STALL, value);
    reg_read(REG_WERR_ADDR, value);
    reg_read(REG_WERR_RESP, value);
    for (int source = 0; source < NUM_FSRC; source++)
      reg_read(REG_BUCKET_BASE + 12'(4 * source), value);
  endtask

  // PROGRAMS AND CORES
  task automatic load_program(hlsc_tb_asm program_image);
    prog = program_image;
    image_clear();
    prog.load();
    idle_pc = prog.addr_of("idle");
  endtask

  task automatic random_program(int unsigned length, bit with_wfi);
    gen = new(seed);
    gen.length = length;
    if (!with_wfi) gen.weight[GEN_WFI] = 0;
    gen.random_program();
    load_program(gen.prog);
  endtask

  // The lead core retires at random widths with stalls. The trailing core is
  // faster on average, as it must be to stay within the latency.
  task automatic default_cores();
    lead_core.knobs.seed = seed * 7 + 1;
    lead_core.knobs.set_widths(1, 2, 7);
    lead_core.knobs.stall_pct = 2;
    lead_core.knobs.stall_max = 6;
    trail_core.knobs.seed = seed * 13 + 5;
    trail_core.knobs.set_widths(1, 1, 12);
    trail_core.knobs.stall_pct = 1;
    trail_core.knobs.stall_max = 4;
  endtask

  // At short latencies the trailing core must stay within L - 2 cycles of the
  // lead, so it runs at full rate with short stalls and the lead is slower.
  task automatic short_latency_cores();
    lead_core.knobs.set_widths(2, 3, 5);
    lead_core.knobs.stall_pct = 2;
    lead_core.knobs.stall_max = 6;
    trail_core.knobs.full_rate();
  endtask

  task automatic default_interconnect();
    mem.ar_ready_pct      = 80;
    mem.aw_ready_pct      = 80;
    mem.w_ready_pct       = 80;
    mem.read_latency_min  = 2;
    mem.read_latency_max  = 12;
    mem.write_latency_min = 2;
    mem.write_latency_max = 12;
  endtask

  task automatic wait_lead_at_idle(longint unsigned limit);
    longint unsigned start;
    start = tb_cycle;
    while (lead_core.state().pc != idle_pc || trail_core.state().pc != idle_pc) begin
      cycles(32);
      if (tb_cycle > start + limit) begin
        expect_that(1'b0, "program did not reach its idle loop");
        return;
      end
    end
  endtask

  task automatic wait_records(longint unsigned records, longint unsigned limit);
    longint unsigned start;
    start = tb_cycle;
    while (model_count(N_LEAD_RECORDS) < records && tb_cycle < start + limit) cycles(64);
  endtask

  // Let every verified store reach memory and every read finish
  task automatic drain(int unsigned latency);
    longint unsigned start;
    cycles(2 * latency + 64);
    start = tb_cycle;
    while (!hlsc_ref_idle() && tb_cycle < start + 5000) cycles(16);
    expect_that(hlsc_ref_idle(), "reads or verified stores still in flight after the drain");
  endtask

  function automatic void check_memory();
    int unsigned differ;
    differ = 0;
    for (logic [31:0] addr = RAM_BASE; addr < RAM_BASE + RAM_BYTES; addr += 4) begin
      logic [31:0] seen;
      logic [31:0] expected;
      seen     = mem.ram_word(addr);
      expected = hlsc_ref_mem_word(addr);
      if (seen !== expected) begin
        if (differ < 8)
          tb_error($sformatf("memory %h holds %h, the model's stores give %h", addr, seen,
                             expected));
        differ++;
      end
    end
    expect_that(differ == 0, $sformatf("%0d memory words differ from the model", differ));
  endfunction

  function automatic void sync_memory();
    for (logic [31:0] addr = RAM_BASE; addr < RAM_BASE + RAM_BYTES; addr += 4)
      hlsc_ref_set_mem_word(addr, mem.ram_word(addr));
  endfunction

  // Every record the lead retired is verified, except those still in the shim
  longint records_base;
  longint verified_base;
  longint discarded_base;

  function automatic void check_all_verified(int unsigned latency);
    longint lead_records;
    longint verified;
    // A record that a rollback dropped is retired again, and only that retirement is verified
    lead_records = model_count(N_LEAD_RECORDS) - records_base -
                   (model_count(N_DISCARDED) - discarded_base);
    verified     = model_count(N_VERIFIED) - verified_base;
    expect_that(lead_records - verified <= 2 * latency + 8,
                $sformatf("%0d of %0d lead records verified", verified, lead_records));
  endfunction

  function automatic void expect_first_fault(int source, int slot = -1);
    int seen;
    seen = int'(model_count(N_FIRST_FAULT_SRC));
    expect_that(seen == source, $sformatf("first fault from source %0d, expected %0d", seen,
                                          source));
    if (slot >= 0)
      expect_that(model_count(N_FIRST_FAULT_SLOT) == slot,
                  $sformatf("first fault in slot %0d, expected %0d",
                            model_count(N_FIRST_FAULT_SLOT), slot));
  endfunction

  // VERDICT
  task automatic finish(longint unsigned min_verified);
    longint unsigned verified;
    int unsigned     model_fails;
    string           text;
    hlsc_ref_final();
    text = hlsc_ref_message();
    while (text != "") begin
      tb_error($sformatf("model: %s", text));
      text = hlsc_ref_message();
    end
    verified    = model_count(N_VERIFIED);
    model_fails = model_errors();
    $display("%s: seed %0d, %0d cycles, %0d lead and %0d trailing records, %0d verified, %0d faults,",
             test_name, seed, tb_cycle, model_count(N_LEAD_RECORDS), model_count(N_TRAIL_RECORDS),
             verified, model_count(N_FAULTS));
    $display("%s: %0d stores released, %0d lead reads, %0d rollbacks, %0d resyncs, %0d events",
             test_name, model_count(N_RELEASED), model_count(N_LEAD_READS),
             model_count(N_ROLLBACKS), model_count(N_RESYNCS), model_count(N_EVENTS));
    for (int category = 0; category < CAT_COUNT; category++)
      if (hlsc_ref_errors(category) != 0)
        $display("%s: %0d failed checks of %s", test_name, hlsc_ref_errors(category),
                 CATEGORY_NAME[category]);
    $display("%s: trailing records at most %0d cycles behind their lead records", test_name,
             model_count(N_MAX_LAG));
    foreach (notes[i]) $display("%s: %s", test_name, notes[i]);
    if (verified < min_verified)
      tb_error($sformatf("only %0d records verified, the test needs %0d", verified,
                         min_verified));
    if (error_count == 0 && model_fails == 0 && failures == 0 && verified >= min_verified)
      $display("TEST PASSED");
    else
      $fatal(1, "%s failed: %0d testbench errors, %0d model checks, %0d expectations", test_name,
             error_count, model_fails, failures);
    $finish;
  endtask

  // START OF EVERY TEST
  task automatic start(int unsigned reset_cycles = 8);
    if (rst_n !== 1'b0) assert_reset();
    repeat (reset_cycles) @(posedge clk);
    release_reset();
  endtask

`include "hlsc_tb_tests.svh"
`include "hlsc_tb_tests_corner.svh"
`include "hlsc_tb_tests_corner2.svh"
`include "hlsc_tb_tests_modes.svh"
`include "hlsc_tb_tests_reach.svh"
`include "hlsc_tb_tests_closure.svh"
`include "hlsc_tb_tests_cores.svh"
`include "hlsc_tb_tests_halt.svh"
`include "hlsc_tb_tests_wake.svh"
`include "hlsc_tb_tests_nmi.svh"
`include "hlsc_tb_tests_reset.svh"
`include "hlsc_tb_tests_order.svh"
`include "hlsc_tb_tests_pace.svh"
`include "hlsc_tb_tests_wake_read.svh"
`include "hlsc_tb_tests_port_hold.svh"
`include "hlsc_tb_tests_orphan.svh"
`include "hlsc_tb_tests_replay_wait.svh"

  initial begin
    rst_n = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) $fatal(1, "no +TEST=name given");
    if (!$value$plusargs("SEED=%d", seed)) seed = $urandom();
    void'($value$plusargs("CYCLES=%d", cycle_limit));
    hlsc_ref_init();
    lead_core  = core_model("lead");
    trail_core = core_model("trail");
    mem        = mem_model("mem");
    default_cores();
    default_interconnect();
    fork
      begin
        while (tb_cycle < cycle_limit) cycles(256);
        $fatal(1, "%s: watchdog, no verdict after %0d cycles", test_name, cycle_limit);
      end
      if (modes_test(test_name)) run_modes_test(test_name);
      else run_test(test_name);
      report_rollbacks();
      watch_nmi_traps();
    join_any
  end

endmodule
