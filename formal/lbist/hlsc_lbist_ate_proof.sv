// Proof harness for the tester pins in the mission state, two blocks that differ only in them.
module hlsc_lbist_ate_proof
  import hlsc_lbist_pkg::*;
#(
    parameter int unsigned CHAINS         = 4,
    parameter int unsigned CHAIN_LEN      = 3,
    parameter int unsigned CHANNELS       = 2,
    parameter int unsigned PRPG_W         = 8,
    parameter int unsigned MISR_W         = 8,
    parameter int unsigned CUT_RST_CYCLES = 2
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  keyon_en,
    input logic                  apb_psel,
    input logic                  apb_penable,
    input logic                  apb_pwrite,
    input logic [APB_ADDR_W-1:0] apb_paddr,
    input logic [APB_DATA_W-1:0] apb_pwdata,
    input logic [           3:0] apb_pstrb,
    input logic [           2:0] apb_pprot,
    input logic [    CHAINS-1:0] cut_so,
    input logic [           1:0] ate_mode,     // one pin per copy
    input logic [           1:0] ate_bypass,
    input logic [           1:0] ate_se,
    input logic [           1:0] ate_capture,
    input logic [  CHANNELS-1:0] ate_si_a,
    input logic [  CHANNELS-1:0] ate_si_b
);

  // KEY-ON PROFILE
  localparam logic [31:0] KEYON_SEED = 32'h0000_00A5;
  localparam int unsigned KEYON_PATTERNS = 2;
  localparam logic [31:0] KEYON_EXPECT = 32'h0000_003C;
  localparam logic [CHAINS-1:0] KEYON_CHAIN_MASK = CHAINS'(2);
  localparam int unsigned KEYON_SHIFT_DIV = 2;
  localparam int unsigned KEYON_SE_SETTLE = 2;
  localparam int unsigned KEYON_CAPTURE_PULSES = 2;

  // Bits that the pin alarm sets, the only specified effect of the mode pins
  localparam logic [APB_DATA_W-1:0] STATUS_ALARM_BIT = APB_DATA_W'(1) << STATUS_PIN_ALARM;
  localparam logic [APB_DATA_W-1:0] IRQ_ALARM_BIT = APB_DATA_W'(1) << IRQ_ALARM;

  // TWO BLOCKS
  logic [1:0][APB_DATA_W-1:0] apb_prdata;
  logic [1:0]                 apb_pready;
  logic [1:0]                 apb_pslverr;
  logic [1:0]                 irq;
  logic [1:0]                 lbist_done;
  logic [1:0][           1:0] lbist_result;
  logic [1:0][  CHANNELS-1:0] ate_so;
  logic [1:0]                 cut_clk;
  logic [1:0]                 cut_se;
  logic [1:0]                 cut_test_mode;
  logic [1:0]                 cut_rst_n;
  logic [1:0][    CHAINS-1:0] cut_si;
  logic [1:0][  CHANNELS-1:0] ate_si;

  assign ate_si[0] = ate_si_a;
  assign ate_si[1] = ate_si_b;

  hlsc_lbist_top #(
      .CHAINS              (CHAINS),
      .CHAIN_LEN           (CHAIN_LEN),
      .CHANNELS            (CHANNELS),
      .PRPG_W              (PRPG_W),
      .MISR_W              (MISR_W),
      .CUT_RST_CYCLES      (CUT_RST_CYCLES),
      .KEYON_SEED          (KEYON_SEED),
      .KEYON_PATTERNS      (KEYON_PATTERNS),
      .KEYON_EXPECT        (KEYON_EXPECT),
      .KEYON_CHAIN_MASK    (KEYON_CHAIN_MASK),
      .KEYON_SHIFT_DIV     (KEYON_SHIFT_DIV),
      .KEYON_SE_SETTLE     (KEYON_SE_SETTLE),
      .KEYON_CAPTURE_PULSES(KEYON_CAPTURE_PULSES)
  ) u_dut_a (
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
      .apb_prdata   (apb_prdata[0]),
      .apb_pready   (apb_pready[0]),
      .apb_pslverr  (apb_pslverr[0]),
      .irq          (irq[0]),
      .lbist_done   (lbist_done[0]),
      .lbist_result (lbist_result[0]),
      .ate_mode     (ate_mode[0]),
      .ate_bypass   (ate_bypass[0]),
      .ate_se       (ate_se[0]),
      .ate_capture  (ate_capture[0]),
      .ate_si       (ate_si[0]),
      .ate_so       (ate_so[0]),
      .cut_clk      (cut_clk[0]),
      .cut_se       (cut_se[0]),
      .cut_test_mode(cut_test_mode[0]),
      .cut_rst_n    (cut_rst_n[0]),
      .cut_si       (cut_si[0]),
      .cut_so       (cut_so)
  );

  hlsc_lbist_top #(
      .CHAINS              (CHAINS),
      .CHAIN_LEN           (CHAIN_LEN),
      .CHANNELS            (CHANNELS),
      .PRPG_W              (PRPG_W),
      .MISR_W              (MISR_W),
      .CUT_RST_CYCLES      (CUT_RST_CYCLES),
      .KEYON_SEED          (KEYON_SEED),
      .KEYON_PATTERNS      (KEYON_PATTERNS),
      .KEYON_EXPECT        (KEYON_EXPECT),
      .KEYON_CHAIN_MASK    (KEYON_CHAIN_MASK),
      .KEYON_SHIFT_DIV     (KEYON_SHIFT_DIV),
      .KEYON_SE_SETTLE     (KEYON_SE_SETTLE),
      .KEYON_CAPTURE_PULSES(KEYON_CAPTURE_PULSES)
  ) u_dut_b (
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
      .apb_prdata   (apb_prdata[1]),
      .apb_pready   (apb_pready[1]),
      .apb_pslverr  (apb_pslverr[1]),
      .irq          (irq[1]),
      .lbist_done   (lbist_done[1]),
      .lbist_result (lbist_result[1]),
      .ate_mode     (ate_mode[1]),
      .ate_bypass   (ate_bypass[1]),
      .ate_se       (ate_se[1]),
      .ate_capture  (ate_capture[1]),
      .ate_si       (ate_si[1]),
      .ate_so       (ate_so[1]),
      .cut_clk      (cut_clk[1]),
      .cut_se       (cut_se[1]),
      .cut_test_mode(cut_test_mode[1]),
      .cut_rst_n    (cut_rst_n[1]),
      .cut_si       (cut_si[1]),
      .cut_so       (cut_so)
  );

  // MISSION STATE
  // Both blocks latch the mission state in reset, and their mode pins move apart after it.
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_n);
    if (!rst_n) begin
      assume (ate_mode == 2'b00);
      assume (ate_bypass[0] == ate_bypass[1]);
    end
  end

  // The alarm bits may differ once a mode pin has differed between the copies
  logic mode_pins_apart;
  logic mode_pins_apart_q;

  assign mode_pins_apart = mode_pins_apart_q || ate_mode[0] != ate_mode[1] ||
      ate_bypass[0] != ate_bypass[1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mode_pins_apart_q <= 1'b0;
    end else begin
      mode_pins_apart_q <= mode_pins_apart;
    end
  end

  logic [APB_ADDR_W-1:0] word_addr;
  logic [APB_DATA_W-1:0] alarm_bits;

  assign word_addr = {apb_paddr[APB_ADDR_W-1:2], 2'b00};

  always_comb begin
    alarm_bits = '0;
    if (mode_pins_apart_q && word_addr == REG_STATUS) begin
      alarm_bits = STATUS_ALARM_BIT;
    end else if (mode_pins_apart_q && word_addr == REG_IRQ_STATUS) begin
      alarm_bits = IRQ_ALARM_BIT;
    end
  end

  // PROPERTIES
  logic checking;

  assign checking = started_q && rst_n;

  always_ff @(posedge clk) begin
    if (checking) begin
      p_same_cut :
      assert (cut_clk[0] == cut_clk[1] && cut_se[0] == cut_se[1] &&
              cut_test_mode[0] == cut_test_mode[1] && cut_rst_n[0] == cut_rst_n[1] &&
              cut_si[0] == cut_si[1]);
      p_same_result : assert (lbist_done[0] == lbist_done[1] && lbist_result[0] == lbist_result[1]);
      p_same_apb :
      assert (((apb_prdata[0] ^ apb_prdata[1]) & ~alarm_bits) == '0 &&
              apb_pready[0] == apb_pready[1] && apb_pslverr[0] == apb_pslverr[1]);
      p_same_irq : assert (mode_pins_apart_q || irq[0] == irq[1]);
      p_ate_so_quiet : assert (ate_so[0] == '0 && ate_so[1] == '0);

      // Everything but the tester flops and the alarm agrees, for the induction
      i_mission :
      assert (!u_dut_a.u_ctrl.ate_mode_q && !u_dut_b.u_ctrl.ate_mode_q &&
              u_dut_a.u_ctrl.state_q != SEQ_ATE && u_dut_b.u_ctrl.state_q != SEQ_ATE &&
              u_dut_a.u_ctrl.ate_bypass_q == u_dut_b.u_ctrl.ate_bypass_q &&
              u_dut_a.u_ctrl.window_part_q == WIN_MASK &&
              u_dut_b.u_ctrl.window_part_q == WIN_MASK &&
              u_dut_a.u_ctrl.window_count_q == '0 && u_dut_b.u_ctrl.window_count_q == '0);
      i_same_regs :
      assert (u_dut_a.u_regs.shift_div_code_q == u_dut_b.u_regs.shift_div_code_q &&
              u_dut_a.u_regs.se_settle_q == u_dut_b.u_regs.se_settle_q &&
              u_dut_a.u_regs.two_pulses_q == u_dut_b.u_regs.two_pulses_q &&
              u_dut_a.u_regs.patterns_q == u_dut_b.u_regs.patterns_q &&
              u_dut_a.u_regs.seed_q == u_dut_b.u_regs.seed_q &&
              u_dut_a.u_regs.expect_q == u_dut_b.u_regs.expect_q &&
              u_dut_a.u_regs.chain_mask_q == u_dut_b.u_regs.chain_mask_q &&
              u_dut_a.u_regs.irq_enable_q == u_dut_b.u_regs.irq_enable_q &&
              u_dut_a.u_regs.ready_q == u_dut_b.u_regs.ready_q &&
              u_dut_a.u_regs.irq_status_q[IRQ_DONE] == u_dut_b.u_regs.irq_status_q[IRQ_DONE]);
      i_same_alarm :
      assert (mode_pins_apart_q ||
              (u_dut_a.u_regs.irq_status_q == u_dut_b.u_regs.irq_status_q &&
               u_dut_a.u_ctrl.pin_alarm_q == u_dut_b.u_ctrl.pin_alarm_q && irq[0] == irq[1]));
      i_same_ctrl :
      assert (u_dut_a.u_ctrl.keyon_q == u_dut_b.u_ctrl.keyon_q &&
              u_dut_a.u_ctrl.state_q == u_dut_b.u_ctrl.state_q &&
              u_dut_a.u_ctrl.abort_pending_q == u_dut_b.u_ctrl.abort_pending_q &&
              u_dut_a.u_ctrl.shift_count_q == u_dut_b.u_ctrl.shift_count_q &&
              u_dut_a.u_ctrl.shift_last_q == u_dut_b.u_ctrl.shift_last_q &&
              u_dut_a.u_ctrl.rst_count_q == u_dut_b.u_ctrl.rst_count_q &&
              u_dut_a.u_ctrl.last_load_q == u_dut_b.u_ctrl.last_load_q &&
              u_dut_a.u_ctrl.unload_q == u_dut_b.u_ctrl.unload_q &&
              u_dut_a.u_ctrl.progress_q == u_dut_b.u_ctrl.progress_q &&
              u_dut_a.u_ctrl.patterns_last_q == u_dut_b.u_ctrl.patterns_last_q &&
              u_dut_a.u_ctrl.cut_test_mode == u_dut_b.u_ctrl.cut_test_mode &&
              u_dut_a.u_ctrl.cut_rst_n == u_dut_b.u_ctrl.cut_rst_n &&
              u_dut_a.u_ctrl.busy_q == u_dut_b.u_ctrl.busy_q &&
              u_dut_a.u_ctrl.run_q == u_dut_b.u_ctrl.run_q &&
              u_dut_a.u_ctrl.done_q == u_dut_b.u_ctrl.done_q &&
              u_dut_a.u_ctrl.keyon_run_q == u_dut_b.u_ctrl.keyon_run_q &&
              u_dut_a.u_ctrl.aborted_q == u_dut_b.u_ctrl.aborted_q);
      i_same_occ :
      assert (u_dut_a.u_occ.timer_q == u_dut_b.u_occ.timer_q &&
              u_dut_a.u_occ.step_last_q == u_dut_b.u_occ.step_last_q &&
              u_dut_a.u_occ.div_q == u_dut_b.u_occ.div_q &&
              u_dut_a.u_occ.clk_en_q == u_dut_b.u_occ.clk_en_q &&
              u_dut_a.u_occ.cut_se_q == u_dut_b.u_occ.cut_se_q);
      i_same_datapath :
      assert (u_dut_a.u_decomp.prpg_q == u_dut_b.u_decomp.prpg_q &&
              u_dut_a.u_decomp.cut_si_q == u_dut_b.u_decomp.cut_si_q &&
              u_dut_a.u_compact.pattern_mask_q == u_dut_b.u_compact.pattern_mask_q &&
              u_dut_a.u_compact.so_q == u_dut_b.u_compact.so_q &&
              u_dut_a.u_compact.so_tag_q == u_dut_b.u_compact.so_tag_q &&
              u_dut_a.u_compact.lines_q == u_dut_b.u_compact.lines_q &&
              u_dut_a.u_compact.line_tag_q == u_dut_b.u_compact.line_tag_q &&
              u_dut_a.u_compact.ate_so_q == '0 && u_dut_b.u_compact.ate_so_q == '0);
      i_same_misr :
      assert (u_dut_a.u_misr.misr_q == u_dut_b.u_misr.misr_q &&
              u_dut_a.u_misr.sample_count_q == u_dut_b.u_misr.sample_count_q &&
              u_dut_a.u_misr.samples_expected_q == u_dut_b.u_misr.samples_expected_q &&
              u_dut_a.u_misr.copy_a_signature_q == u_dut_b.u_misr.copy_a_signature_q &&
              u_dut_a.u_misr.copy_a_expect_q == u_dut_b.u_misr.copy_a_expect_q &&
              u_dut_a.u_misr.copy_b_signature_n_q == u_dut_b.u_misr.copy_b_signature_n_q &&
              u_dut_a.u_misr.copy_b_expect_n_q == u_dut_b.u_misr.copy_b_expect_n_q &&
              u_dut_a.u_misr.count_complete_q == u_dut_b.u_misr.count_complete_q &&
              u_dut_a.u_misr.result_q == u_dut_b.u_misr.result_q &&
              u_dut_a.u_misr.cause_q == u_dut_b.u_misr.cause_q);
    end
  end

  // REACHABILITY
  always_ff @(posedge clk) begin
    if (checking) begin
      c_done_apart : cover (lbist_done[0] && ate_se != 2'b00 && ate_si_a != ate_si_b);
      c_alarm_read : cover (apb_prdata[0] != apb_prdata[1]);
      c_shift_apart : cover (cut_clk[0] && cut_se[0] && ate_se[0] != ate_se[1]);
    end
  end

endmodule
