`timescale 1ns / 1ps

// Reset of the logic BIST from an unknown state, with the APB and the tester idle.
module hlsc_lbist_tb_xreset;

  `include "hlsc_lbist_keyon.svh"

  localparam int CHAINS = 64;
  localparam int CHAIN_LEN = 128;
  localparam int CHANNELS = 4;
  localparam int CUT_RST_CYCLES = 16;
  localparam int SHIFT_DIV = 2;  // key-on profile
  localparam int SE_SETTLE = 2;
  localparam int PULSES = 2;
  localparam int LOAD_CYCLES = CHAIN_LEN * SHIFT_DIV;
  localparam int PATTERN_CYCLES = LOAD_CYCLES + 2 * SE_SETTLE + PULSES;
  localparam int ERROR_PRINTS = 40;

  typedef enum int {
    MISSION,
    KEYON,
    ATE
  } mode_e;

  // SETTINGS
  int unsigned                reset_cycles;  // rising edges with rst_n low
  int unsigned                run_cycles;  // cycles checked after reset
  bit                         x_payload;  // data inputs are unknown
  mode_e                      mode;
  int unsigned                errors;

  // PORTS
  logic                       clk = 1'b0;
  logic                       rst_n;
  logic                       keyon_en;
  logic                       apb_psel;
  logic                       apb_penable;
  logic                       apb_pwrite;
  logic        [        11:0] apb_paddr;
  logic        [        31:0] apb_pwdata;
  logic        [         3:0] apb_pstrb;
  logic        [         2:0] apb_pprot;
  logic        [        31:0] apb_prdata;
  logic                       apb_pready;
  logic                       apb_pslverr;
  logic                       irq;
  logic                       lbist_done;
  logic        [         1:0] lbist_result;
  logic                       ate_mode;
  logic                       ate_bypass;
  logic                       ate_se;
  logic                       ate_capture;
  logic        [CHANNELS-1:0] ate_si;
  logic        [CHANNELS-1:0] ate_so;
  logic                       cut_clk;
  logic                       cut_se;
  logic                       cut_test_mode;
  logic                       cut_rst_n;
  logic        [  CHAINS-1:0] cut_si;
  logic        [  CHAINS-1:0] cut_so;

  always #1.5 clk = !clk;

  // DUT
  hlsc_lbist_top #(
      .KEYON_EXPECT    (TB_KEYON_EXPECT),
      .KEYON_CHAIN_MASK(TB_KEYON_MASK)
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

  // IDLE INPUTS
  task automatic drive_idle();
    logic fill;
    fill        = x_payload ? 1'bx : 1'b0;
    keyon_en    = mode == KEYON;
    ate_mode    = mode == ATE;
    ate_bypass  = $test$plusargs("ate_bypass");
    ate_se      = 1'b0;
    ate_capture = 1'b0;
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite  = fill;
    apb_paddr   = {$bits(apb_paddr) {fill}};
    apb_pwdata  = {$bits(apb_pwdata) {fill}};
    apb_pstrb   = {$bits(apb_pstrb) {fill}};
    apb_pprot   = {$bits(apb_pprot) {fill}};
    ate_si      = {$bits(ate_si) {fill}};
    cut_so      = {$bits(cut_so) {fill}};
  endtask

  // CHECKS
  function automatic void expect_value(int unsigned cycle, string name, logic [63:0] value,
                                       logic [63:0] expected);
    if (value !== expected) begin
      errors++;
      if (errors <= ERROR_PRINTS)
        $error("cycle %0d: %s is %h, expected %h", cycle, name, value, expected);
    end
  endfunction

  function automatic void expect_known(int unsigned cycle, string name, logic [63:0] value);
    if ($isunknown(value)) begin
      errors++;
      if (errors <= ERROR_PRINTS) $error("cycle %0d: %s is unknown (%h)", cycle, name, value);
    end
  endfunction

  // EXPECTED CUT CONTROLS
  // Cycle r is the first with rst_n high. Without a key-on run the exit sequence starts in
  // cycle r + 1. A key-on run starts in cycle r + 1, and its first load in r + 1 + SE_SETTLE.
  function automatic bit edge_expected(int unsigned edge_cycle, int unsigned r);
    int unsigned exit_reset;  // first counted reset edge
    int unsigned phase;
    if (edge_cycle <= r) return 1'b1;
    if (mode == KEYON) begin
      if (edge_cycle < r + 1 + SE_SETTLE) return 1'b0;
      phase = (edge_cycle - (r + 1 + SE_SETTLE)) % PATTERN_CYCLES;
      if (phase < LOAD_CYCLES) return phase % SHIFT_DIV == SHIFT_DIV - 1;
      phase -= LOAD_CYCLES;
      return phase >= SE_SETTLE && phase < SE_SETTLE + PULSES;
    end
    exit_reset = r + 1 + SE_SETTLE;
    if (edge_cycle < exit_reset) return 1'b0;
    if (mode == ATE) return edge_cycle <= exit_reset + CUT_RST_CYCLES;
    return 1'b1;
  endfunction

  function automatic bit se_expected(int unsigned cycle, int unsigned r);
    int unsigned phase;
    if (mode != KEYON || cycle <= r) return 1'b0;
    if (cycle < r + 1 + SE_SETTLE) return 1'b1;
    phase = (cycle - (r + 1 + SE_SETTLE)) % PATTERN_CYCLES;
    return phase < LOAD_CYCLES || phase >= LOAD_CYCLES + SE_SETTLE + PULSES;
  endfunction

  function automatic void check_reset_values(int unsigned cycle);
    expect_value(cycle, "apb_prdata", 64'(apb_prdata), 64'(0));
    expect_value(cycle, "apb_pready", 64'(apb_pready), 64'(0));
    expect_value(cycle, "apb_pslverr", 64'(apb_pslverr), 64'(0));
    expect_value(cycle, "irq", 64'(irq), 64'(0));
    expect_value(cycle, "lbist_done", 64'(lbist_done), 64'(0));
    expect_value(cycle, "lbist_result", 64'(lbist_result), 64'(2'b10));
    expect_value(cycle, "ate_so", 64'(ate_so), 64'(0));
    expect_value(cycle, "cut_se", 64'(cut_se), 64'(0));
    expect_value(cycle, "cut_test_mode", 64'(cut_test_mode), 64'(1));
    expect_value(cycle, "cut_rst_n", 64'(cut_rst_n), 64'(0));
    expect_value(cycle, "cut_si", cut_si, 64'(0));
  endfunction

  // Every control output is known, and none shows a run, an error or an interrupt
  function automatic void check_after_reset(int unsigned cycle, int unsigned r);
    int unsigned exit_reset;
    exit_reset = r + 1 + SE_SETTLE;
    expect_value(cycle, "apb_pready", 64'(apb_pready), 64'(1));
    expect_value(cycle, "irq", 64'(irq), 64'(0));
    expect_value(cycle, "lbist_done", 64'(lbist_done), 64'(0));
    expect_value(cycle, "lbist_result", 64'(lbist_result), 64'(2'b10));
    expect_value(cycle, "ate_so", 64'(ate_so), 64'(0));
    expect_value(cycle, "cut_se", 64'(cut_se), 64'(se_expected(cycle, r)));
    if (!x_payload) begin
      expect_value(cycle, "apb_prdata", 64'(apb_prdata), 64'(0));
      expect_value(cycle, "apb_pslverr", 64'(apb_pslverr), 64'(0));
    end
    if (mode == KEYON) begin
      expect_value(cycle, "cut_test_mode", 64'(cut_test_mode), 64'(1));
      expect_value(cycle, "cut_rst_n", 64'(cut_rst_n), 64'(1));
    end else begin
      expect_value(cycle, "cut_test_mode", 64'(cut_test_mode),
                   64'(mode == ATE || cycle < exit_reset + CUT_RST_CYCLES));
      if (cycle < exit_reset) expect_known(cycle, "cut_rst_n", 64'(cut_rst_n));
      else
        expect_value(cycle, "cut_rst_n", 64'(cut_rst_n), 64'(cycle > exit_reset + CUT_RST_CYCLES));
    end
  endfunction

  // SEQUENCE
  // Edge k of clk ends cycle k. cut_clk is read a quarter period after each edge of clk, where
  // it shows whether the clock-gate enable let edge k through. The other outputs are read at
  // the falling edge, when they hold their value of cycle k + 1. The registers are unknown
  // until the first rising edge, so checks start after it.
  initial begin
    int unsigned r;
    string mode_name;
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 1;
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 600;
    if (!$value$plusargs("mode=%s", mode_name)) mode_name = "mission";
    x_payload = $test$plusargs("x_payload");
    case (mode_name)
      "mission": mode = MISSION;
      "keyon":   mode = KEYON;
      "ate":     mode = ATE;
      default:   $fatal(1, "unknown mode %s", mode_name);
    endcase
    if (reset_cycles == 0) $fatal(1, "rst_n must be low for at least one rising edge");
    r = reset_cycles + 1;

    rst_n = 1'b0;
    drive_idle();

    for (int unsigned edge_index = 1; edge_index <= reset_cycles + run_cycles; edge_index++) begin
      @(posedge clk);
      #0.75;
      if (edge_index >= 2)
        expect_value(edge_index, "cut_clk after the edge", 64'(cut_clk), 64'(edge_expected(
                     edge_index, r)));

      @(negedge clk);
      if (edge_index + 1 <= r) check_reset_values(edge_index + 1);
      else check_after_reset(edge_index + 1, r);
      if (edge_index == reset_cycles) rst_n = 1'b1;
      #0.75;
      expect_value(edge_index + 1, "cut_clk while clk is low", 64'(cut_clk), 64'(0));
    end

    $display("xreset: %s%s, %0d reset cycles, %0d cycles after reset, payload %s, %0d errors",
             mode_name, ate_bypass ? " bypass" : "", reset_cycles, run_cycles,
             x_payload ? "unknown" : "zero", errors);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
