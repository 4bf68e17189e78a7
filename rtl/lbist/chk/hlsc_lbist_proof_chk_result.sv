// Sample, MISR, result, compactor and tester pin twins of the logic BIST proofs.
module hlsc_lbist_proof_chk_result
  import hlsc_lbist_pkg::*;
  import hlsc_lbist_proof_chk_pkg::*;
#(
    parameter int unsigned              CHAINS               = 64,
    parameter int unsigned              CHAIN_LEN            = 128,
    parameter int unsigned              CHANNELS             = 4,
    parameter int unsigned              PRPG_W               = 32,
    parameter int unsigned              MISR_W               = 32,
    parameter int unsigned              SE_SETTLE_MIN        = 1,
    parameter int unsigned              CUT_RST_CYCLES       = 16,
    parameter logic        [      31:0] KEYON_SEED           = 32'h2545_F491,
    parameter int unsigned              KEYON_PATTERNS       = 4096,
    parameter logic        [      31:0] KEYON_EXPECT         = '0,
    parameter logic        [CHAINS-1:0] KEYON_CHAIN_MASK     = '0,
    parameter int unsigned              KEYON_SHIFT_DIV      = 2,
    parameter int unsigned              KEYON_SE_SETTLE      = 2,
    parameter int unsigned              KEYON_CAPTURE_PULSES = 2
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  keyon_en,
    input logic                  apb_psel,
    input logic                  apb_penable,
    input logic                  apb_pwrite,
    input logic [APB_ADDR_W-1:2] apb_word_addr,
    input logic [APB_DATA_W-1:0] apb_pwdata,
    input logic [           3:0] apb_pstrb,
    input logic                  lbist_done,
    input logic [           1:0] lbist_result,
    input logic                  ate_mode,
    input logic [  CHANNELS-1:0] ate_so,
    input logic                  cut_se,
    input logic [    CHAINS-1:0] cut_so,

    // Internal views, named as in the design note
    input logic              cut_edge,            // clock-gate enable flop
    input logic              sample,              // MISR step
    input logic              match_a,
    input logic              match_b,
    input logic              count_complete,
    input logic [MISR_W-1:0] copy_a_signature,
    input logic [MISR_W-1:0] copy_a_expect,
    input logic [MISR_W-1:0] copy_b_signature_n,
    input logic [MISR_W-1:0] copy_b_expect_n,
    input logic [CHAINS-1:0] scan_out,            // scan-out flops
    input logic [CHAINS-1:0] chain_mask_in_use,
    input logic [MISR_W-1:0] lines,
    input logic              line_tag,
    input logic              compressed,
    input logic              bypass,
    input logic              window_mask,
    input logic              window_step,
    input logic              window_shift,
    input logic              tester_state,

    // Block state that the induction of the proofs ties to the samples
    input logic [MISR_W-1:0] reg_expect,
    input logic [      31:0] sample_count,
    input logic [      31:0] samples_expected,
    input logic [MISR_W-1:0] misr,
    input logic              so_tag,
    input logic [       1:0] result
);

  localparam int unsigned N = CHAIN_LEN;
  localparam int unsigned R = CUT_RST_CYCLES;
  localparam logic [31:0] MISR_POLY = lfsr_poly(MISR_W);

  function automatic logic [MISR_W-1:0] fold(input logic [CHAINS-1:0] chains);
    logic [MISR_W-1:0] folded;
    folded = '0;
    for (int i = 0; i < CHAINS; i++) begin
      folded[i%MISR_W] = folded[i%MISR_W] ^ chains[i];
    end
    return folded;
  endfunction

  function automatic logic [CHANNELS-1:0] fold_pins(input logic [MISR_W-1:0] folded);
    logic [CHANNELS-1:0] pins;
    pins = '0;
    for (int j = 0; j < MISR_W; j++) begin
      pins[j%CHANNELS] = pins[j%CHANNELS] ^ folded[j];
    end
    return pins;
  endfunction

  // ARMING
  // A random start state must not arm the checks, so the flags start from their declared
  // values and arm at the first reset cycle.
  /* verilator lint_off PROCASSINIT */
  logic armed = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic checking;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed <= 1'b1;
    end
  end

  assign checking = armed && rst_n;

  // RUN MODEL
  model_phase_e                 phase_q;
  count_t                       count_q;
  logic         [ SETTLE_W-1:0] settle_q;
  logic         [PATTERN_W-1:0] patterns_q;
  logic                         in_run_q;
  logic                         aborted_q;
  logic                         ate_q;
  logic                         done_q;
  logic                         ended_q;
  logic                         pre_exit;
  logic                         run_begins;
  logic                         run_last;
  logic         [   MISR_W-1:0] shadow_expect_q;
  logic         [   CHAINS-1:0] shadow_mask_q;
  logic                         shift_edge;
  logic                         rst_n_q;
  count_t                       shifts_q;
  load_t                        loads_q;

  // The outputs left open here serve the other proof checker
  /* verilator lint_off PINCONNECTEMPTY */
  hlsc_lbist_proof_chk_model #(
      .CHAINS              (CHAINS),
      .CHAIN_LEN           (CHAIN_LEN),
      .PRPG_W              (PRPG_W),
      .MISR_W              (MISR_W),
      .SE_SETTLE_MIN       (SE_SETTLE_MIN),
      .CUT_RST_CYCLES      (CUT_RST_CYCLES),
      .KEYON_SEED          (KEYON_SEED),
      .KEYON_PATTERNS      (KEYON_PATTERNS),
      .KEYON_EXPECT        (KEYON_EXPECT),
      .KEYON_CHAIN_MASK    (KEYON_CHAIN_MASK),
      .KEYON_SHIFT_DIV     (KEYON_SHIFT_DIV),
      .KEYON_SE_SETTLE     (KEYON_SE_SETTLE),
      .KEYON_CAPTURE_PULSES(KEYON_CAPTURE_PULSES)
  ) u_model (
      .clk                (clk),
      .rst_n              (rst_n),
      .keyon_en           (keyon_en),
      .apb_psel           (apb_psel),
      .apb_penable        (apb_penable),
      .apb_pwrite         (apb_pwrite),
      .apb_word_addr      (apb_word_addr),
      .apb_pwdata         (apb_pwdata),
      .apb_pstrb          (apb_pstrb),
      .ate_mode           (ate_mode),
      .cut_edge           (cut_edge),
      .cut_se             (cut_se),
      .phase_q            (phase_q),
      .phase_next         (),
      .count_q            (count_q),
      .phase_length       (),
      .phase_last         (),
      .load_q             (),
      .settle_q           (settle_q),
      .div_code_q         (),
      .two_pulses_q       (),
      .patterns_q         (patterns_q),
      .in_run_q           (in_run_q),
      .aborted_q          (aborted_q),
      .abort_pending_q    (),
      .keyon_run_q        (),
      .keyon_q            (),
      .ate_q              (ate_q),
      .done_q             (done_q),
      .ended_q            (ended_q),
      .ready_q            (),
      .run_age_q          (),
      .pre_exit           (pre_exit),
      .busy               (),
      .run_begins         (run_begins),
      .run_last           (run_last),
      .shadow_settle_q    (),
      .shadow_div_code_q  (),
      .shadow_two_pulses_q(),
      .shadow_patterns_q  (),
      .shadow_seed_set_q  (),
      .shadow_expect_q    (shadow_expect_q),
      .shadow_mask_q      (shadow_mask_q),
      .shift_edge         (shift_edge),
      .se_changed         (),
      .se_rose            (),
      .se_fell            (),
      .rst_n_q            (rst_n_q),
      .at_e0              (),
      .run_first          (),
      .shifts_q           (shifts_q),
      .captures_q         (),
      .loads_q            (loads_q),
      .windows_q          ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // TAGGED SAMPLES
  logic unload_edge;
  logic unload_d1_q;
  logic unload_d2_q;
  age_t samples_q;

  assign unload_edge = pre_exit && shift_edge && loads_q != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unload_d1_q <= 1'b0;
      unload_d2_q <= 1'b0;
      samples_q   <= '0;
    end else begin
      unload_d1_q <= unload_edge;
      unload_d2_q <= unload_d1_q;
      if (run_begins) begin
        samples_q <= '0;
      end else if (sample && samples_q != '1) begin
        samples_q <= samples_q + 1'b1;
      end
    end
  end

  // REFERENCE COMPACTOR AND MISR
  logic [CHAINS-1:0] ref_so_q;
  logic [MISR_W-1:0] ref_lines_q;
  logic [MISR_W-1:0] ref_misr_q;
  logic              pass_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_so_q    <= '0;
      ref_lines_q <= '0;
      ref_misr_q  <= '0;
      pass_q      <= 1'b0;
    end else begin
      if (unload_edge) begin
        ref_so_q <= cut_so & ~shadow_mask_q;
      end
      ref_lines_q <= fold(ref_so_q);
      if (run_begins) begin
        ref_misr_q <= '1;
      end else if (unload_d2_q) begin
        ref_misr_q <= {ref_misr_q[MISR_W-2:0], 1'b0} ^
            (MISR_POLY[MISR_W-1:0] & {MISR_W{ref_misr_q[MISR_W-1]}}) ^ ref_lines_q;
      end
      if (run_begins) begin
        pass_q <= 1'b0;
      end else if (run_last && in_run_q) begin
        pass_q <= !aborted_q && ref_misr_q == shadow_expect_q;
      end
    end
  end

  logic copies_agree;

  assign copies_agree = copy_a_signature == ~copy_b_signature_n &&
      copy_a_expect == ~copy_b_expect_n;

  // COMPACTOR FOLD
  // Every sampled chain feeds line i mod MISR_W and every line pin j mod CHANNELS, so one
  // flipped chain changes one line and one pin.
  logic [  MISR_W-1:0] fold_q;
  logic [CHANNELS-1:0] pins_q;
  logic                tag_q;

  always_ff @(posedge clk) begin
    fold_q <= fold(scan_out);
    pins_q <= fold_pins(lines);
    tag_q  <= line_tag;
  end

  // MISR SAMPLES (3)
  a_sample_tagged :
  assert property (@(posedge clk) checking |-> sample == unload_d2_q);

  a_samples_per_run :
  assert property (@(posedge clk) checking && run_last && in_run_q && !aborted_q |->
    samples_q == age_t'(patterns_q) * age_t'(N));

  // RESULT (6)
  a_result_pair :
  assert property (@(posedge clk) checking |->
    lbist_result == RESULT_PASS || lbist_result == RESULT_FAIL);

  a_pass_only_complete :
  assert property (@(posedge clk) checking && lbist_result == RESULT_PASS |-> pass_q && lbist_done);

  a_pass_both_equal :
  assert property (@(posedge clk) checking && lbist_result == RESULT_PASS |->
    match_a && match_b && count_complete);

  a_pass_kept :
  assert property (@(posedge clk) checking && ended_q && pass_q && copies_agree |->
    lbist_result == RESULT_PASS);

  // ONE ERROR, ONE LINE AND ONE PIN (7)
  // Load 0 may sample unknown cells, which the fold passes on untagged
  a_lines_fold :
  assert property (@(posedge clk) checking && rst_n_q |-> lines === fold_q);

  a_pins_fold :
  assert property (@(posedge clk) checking && rst_n_q && compressed |->
    ate_so === (tag_q ? pins_q : '0));

  a_scan_out_masked :
  assert property (@(posedge clk) checking && shift_edge |=> scan_out === ($past(
      cut_so
  ) & ~$past(
      chain_mask_in_use
  )));

  // TESTER PINS IN THE MISSION STATE (8)
  a_tester_paths_closed :
  assert property (@(posedge clk) checking && !ate_q |->
    !compressed && !bypass && !window_mask && !window_step && !window_shift && !tester_state &&
    ate_so == '0);

  // THE PHASES AGAINST THE BLOCK
  // Twins of the invariants that carry the inductions of the proofs.
  age_t unloaded;  // up to PATTERNS x CHAIN_LEN
  age_t since_e0;
  logic run_phase;  // a run after its start cycle

  assign unloaded = (loads_q == '0) ? '0 : (age_t'(loads_q) - 1'b1) * age_t'(N) + age_t'(shifts_q);
  assign since_e0 = (phase_q == PH_EXIT_SETTLE) ? age_t'(count_q) :
      age_t'(settle_q) + age_t'(count_q);
  assign run_phase = in_run_q && phase_q != PH_START;

  i_mission :
  assert property (@(posedge clk) checking && ate_q |->
    phase_q inside {PH_BOOT, PH_EXIT_SETTLE, PH_EXIT_RESET, PH_ATE} && !in_run_q && !pass_q &&
    !done_q);

  i_unloaded :
  assert property (@(posedge clk)
    checking && run_phase && !(aborted_q && phase_q inside {PH_EXIT_SETTLE, PH_EXIT_RESET}) |->
      samples_q + age_t'(unload_d1_q) + age_t'(unload_d2_q) == unloaded);

  i_pipe :
  assert property (@(posedge clk) checking |->
    (!(phase_q inside {PH_BOOT, PH_IDLE, PH_START, PH_ATE}) || (!unload_d1_q && !unload_d2_q)) &&
    (!(phase_q inside {PH_EXIT_SETTLE, PH_EXIT_RESET}) ||
     ((since_e0 == '0 && in_run_q || !unload_d1_q) &&
      (since_e0 <= age_t'(1) && in_run_q || !unload_d2_q))));

  i_samples :
  assert property (@(posedge clk) checking |->
    sample_count == 32'(samples_q) &&
    (!run_phase || samples_expected == 32'(patterns_q) * N));

  // One test unmasks chains that shift out unknown values, and the MISR takes them
  i_misr :
  assert property (@(posedge clk) checking |-> misr === ref_misr_q);

  i_pipeline :
  assert property (@(posedge clk) checking && !ate_q |->
    so_tag == unload_d1_q && line_tag == unload_d2_q &&
    (!unload_d1_q || scan_out === ref_so_q) && (!unload_d2_q || lines === ref_lines_q));

  // The comparator copies are forced apart in one test, so their invariants ask for agreement
  i_decide :
  assert property (@(posedge clk)
    checking && copies_agree && in_run_q && phase_q == PH_EXIT_RESET && count_q == count_t'(R) |->
      copy_a_signature === misr && copy_a_expect == reg_expect && (aborted_q || count_complete));

  i_result :
  assert property (@(posedge clk) checking |->
    (result == RESULT_PASS || result == RESULT_FAIL) &&
    (result != RESULT_PASS || (pass_q && done_q && match_a && match_b && count_complete)) &&
    (!run_phase || !pass_q));

endmodule

bind hlsc_lbist_top hlsc_lbist_proof_chk_result #(
    .CHAINS              (CHAINS),
    .CHAIN_LEN           (CHAIN_LEN),
    .CHANNELS            (CHANNELS),
    .PRPG_W              (PRPG_W),
    .MISR_W              (MISR_W),
    .SE_SETTLE_MIN       (SE_SETTLE_MIN),
    .CUT_RST_CYCLES      (CUT_RST_CYCLES),
    .KEYON_SEED          (KEYON_SEED),
    .KEYON_PATTERNS      (KEYON_PATTERNS),
    .KEYON_EXPECT        (KEYON_EXPECT),
    .KEYON_CHAIN_MASK    (KEYON_CHAIN_MASK),
    .KEYON_SHIFT_DIV     (KEYON_SHIFT_DIV),
    .KEYON_SE_SETTLE     (KEYON_SE_SETTLE),
    .KEYON_CAPTURE_PULSES(KEYON_CAPTURE_PULSES)
) u_proof_result_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .keyon_en          (keyon_en),
    .apb_psel          (apb_psel),
    .apb_penable       (apb_penable),
    .apb_pwrite        (apb_pwrite),
    .apb_word_addr     (apb_paddr[APB_ADDR_W-1:2]),
    .apb_pwdata        (apb_pwdata),
    .apb_pstrb         (apb_pstrb),
    .lbist_done        (lbist_done),
    .lbist_result      (lbist_result),
    .ate_mode          (ate_mode),
    .ate_so            (ate_so),
    .cut_se            (cut_se),
    .cut_so            (cut_so),
    .cut_edge          (u_occ.clk_en_q),
    .sample            (u_misr.sample),
    .match_a           (u_misr.match_a),
    .match_b           (u_misr.match_b),
    .count_complete    (u_misr.count_complete_q),
    .copy_a_signature  (u_misr.copy_a_signature_q),
    .copy_a_expect     (u_misr.copy_a_expect_q),
    .copy_b_signature_n(u_misr.copy_b_signature_n_q),
    .copy_b_expect_n   (u_misr.copy_b_expect_n_q),
    .scan_out          (u_compact.so_q),
    .chain_mask_in_use (u_compact.mask),
    .lines             (u_compact.lines_q),
    .line_tag          (u_compact.line_tag_q),
    .compressed        (dp_bus.compressed),
    .bypass            (dp_bus.bypass),
    .window_mask       (dp_bus.window_mask),
    .window_step       (dp_bus.window_step),
    .window_shift      (occ_bus.window_shift),
    .tester_state      (u_ctrl.state_q == hlsc_lbist_pkg::SEQ_ATE),
    .reg_expect        (u_regs.expect_q),
    .sample_count      (32'(u_misr.sample_count_q)),
    .samples_expected  (32'(u_misr.samples_expected_q)),
    .misr              (u_misr.misr_q),
    .so_tag            (u_compact.so_tag_q),
    .result            (u_misr.result_q)
);
