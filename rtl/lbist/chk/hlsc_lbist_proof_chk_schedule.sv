// Schedule, loads, SE settle and exit twins of the logic BIST proofs, against a run model.
module hlsc_lbist_proof_chk_schedule
  import hlsc_lbist_pkg::*;
  import hlsc_lbist_proof_chk_pkg::*;
#(
    parameter int unsigned              CHAINS               = 64,
    parameter int unsigned              CHAIN_LEN            = 128,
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
    input logic                  ate_mode,
    input logic                  cut_clk,
    input logic                  cut_se,
    input logic                  cut_test_mode,
    input logic                  cut_rst_n,

    // Internal views, named as in the design note
    input logic cut_edge,  // clock-gate enable flop

    // Block state that the induction of the proofs ties to the phases
    input seq_state_e                   state,
    input logic                         keyon_latched,
    input logic                         ate_latched,
    input logic                         abort_pending,
    input logic                         aborted,
    input logic                         run_active,
    input logic                         done,
    input logic                         busy_flag,
    input logic       [           31:0] shift_count,
    input logic                         shift_last,
    input logic       [           31:0] rst_count,
    input logic                         last_load,
    input logic                         unload,
    input logic       [           31:0] progress,
    input logic       [           31:0] patterns_last,
    input logic       [   SETTLE_W-1:0] timer,
    input logic                         step_last,
    input logic       [DIV_COUNT_W-1:0] slot,
    input logic                         ready,
    input logic       [ DIV_CODE_W-1:0] reg_div_code,
    input logic       [   SETTLE_W-1:0] reg_settle,
    input logic                         reg_two_pulses,
    input logic       [  PATTERN_W-1:0] reg_patterns,
    input logic       [     PRPG_W-1:0] reg_seed,
    input logic       [     MISR_W-1:0] reg_expect,
    input logic       [     CHAINS-1:0] reg_chain_mask
);

  localparam int unsigned N = CHAIN_LEN;
  localparam int unsigned R = CUT_RST_CYCLES;

  // Run length d - a = 2S + P x T + N x D + R + 1 with T = N x D + 2S + C
  function automatic age_t run_cycles(input logic [SETTLE_W-1:0] settle,
                                      input logic [DIV_CODE_W-1:0] div_code, input logic two_pulses,
                                      input logic [PATTERN_W-1:0] patterns);
    age_t load;
    age_t pattern_period;
    load = age_t'(N) << div_code;
    pattern_period = load + 2 * age_t'(settle) + (two_pulses ? age_t'(2) : age_t'(1));
    return 2 * age_t'(settle) + age_t'(patterns) * pattern_period + load + age_t'(R) + age_t'(1);
  endfunction

  // ARMING
  // A random start state must not arm the checks, so the flags start from their declared
  // values and arm at the first reset cycle.
  /* verilator lint_off PROCASSINIT */
  logic armed = 1'b0;
  logic edge_toggle = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic checking;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed <= 1'b1;
    end
  end

  assign checking = armed && rst_n;

  // RUN MODEL
  model_phase_e                  phase_q;
  model_phase_e                  phase_next;
  count_t                        count_q;
  count_t                        phase_length;
  logic                          phase_last;
  load_t                         load_q;
  logic         [  SETTLE_W-1:0] settle_q;
  logic         [DIV_CODE_W-1:0] div_code_q;
  logic                          two_pulses_q;
  logic         [ PATTERN_W-1:0] patterns_q;
  logic                          in_run_q;
  logic                          aborted_q;
  logic                          abort_pending_q;
  logic                          keyon_run_q;
  logic                          keyon_q;
  logic                          ate_q;
  logic                          done_q;
  logic                          ended_q;
  logic                          ready_q;
  age_t                          run_age_q;
  logic                          pre_exit;
  logic                          busy;
  logic         [  SETTLE_W-1:0] shadow_settle_q;
  logic         [DIV_CODE_W-1:0] shadow_div_code_q;
  logic                          shadow_two_pulses_q;
  logic         [ PATTERN_W-1:0] shadow_patterns_q;
  logic                          shadow_seed_set_q;
  logic         [    MISR_W-1:0] shadow_expect_q;
  logic         [    CHAINS-1:0] shadow_mask_q;
  logic                          se_changed;
  logic                          se_rose;
  logic                          se_fell;
  logic                          rst_n_q;
  logic                          at_e0;
  logic                          run_first;
  count_t                        shifts_q;
  count_t                        captures_q;
  load_t                         loads_q;
  load_t                         windows_q;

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
      .phase_next         (phase_next),
      .count_q            (count_q),
      .phase_length       (phase_length),
      .phase_last         (phase_last),
      .load_q             (load_q),
      .settle_q           (settle_q),
      .div_code_q         (div_code_q),
      .two_pulses_q       (two_pulses_q),
      .patterns_q         (patterns_q),
      .in_run_q           (in_run_q),
      .aborted_q          (aborted_q),
      .abort_pending_q    (abort_pending_q),
      .keyon_run_q        (keyon_run_q),
      .keyon_q            (keyon_q),
      .ate_q              (ate_q),
      .done_q             (done_q),
      .ended_q            (ended_q),
      .ready_q            (ready_q),
      .run_age_q          (run_age_q),
      .pre_exit           (pre_exit),
      .busy               (busy),
      .run_begins         (),
      .run_last           (),
      .shadow_settle_q    (shadow_settle_q),
      .shadow_div_code_q  (shadow_div_code_q),
      .shadow_two_pulses_q(shadow_two_pulses_q),
      .shadow_patterns_q  (shadow_patterns_q),
      .shadow_seed_set_q  (shadow_seed_set_q),
      .shadow_expect_q    (shadow_expect_q),
      .shadow_mask_q      (shadow_mask_q),
      .shift_edge         (),
      .se_changed         (se_changed),
      .se_rose            (se_rose),
      .se_fell            (se_fell),
      .rst_n_q            (rst_n_q),
      .at_e0              (at_e0),
      .run_first          (run_first),
      .shifts_q           (shifts_q),
      .captures_q         (captures_q),
      .loads_q            (loads_q),
      .windows_q          (windows_q)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Expected CUT ports
  logic                   exp_edge;
  logic                   exp_se;
  logic                   exp_rst_n;
  logic                   exp_test_mode;
  logic [DIV_COUNT_W-1:0] slot_mask;

  assign slot_mask = DIV_COUNT_W'((1 << div_code_q) - 1);

  always_comb begin
    exp_edge      = 1'b0;
    exp_se        = 1'b0;
    exp_rst_n     = 1'b1;
    exp_test_mode = 1'b1;
    case (phase_q)
      PH_BOOT: begin
        exp_edge  = 1'b1;
        exp_rst_n = 1'b0;
      end
      PH_IDLE, PH_START: begin
        exp_edge      = 1'b1;
        exp_test_mode = 1'b0;
      end
      PH_INIT, PH_SETTLE_OUT: exp_se = 1'b1;
      PH_LOAD: begin
        exp_se   = 1'b1;
        exp_edge = (DIV_COUNT_W'(count_q) & slot_mask) == slot_mask;
      end
      PH_CAPTURE:             exp_edge = 1'b1;
      PH_EXIT_SETTLE:         exp_rst_n = in_run_q;
      PH_EXIT_RESET: begin
        exp_edge      = 1'b1;
        exp_rst_n     = 1'b0;
        exp_test_mode = ate_q || count_q != count_t'(R);
      end
      default:                ;
    endcase
  end

  // RUN AGE BY PHASE
  age_t load_cycles;
  age_t period;
  age_t load_start;  // L(l) - a
  age_t own_e0;  // e0 - a of a run that is not aborted
  age_t e0_age_q;
  age_t phase_age;

  assign load_cycles = age_t'(N) << div_code_q;
  assign period = load_cycles + 2 * age_t'(settle_q) + (two_pulses_q ? age_t'(2) : age_t'(1));
  assign load_start = age_t'(settle_q) + age_t'(load_q) * period;
  assign own_e0 = age_t'(settle_q) + age_t'(patterns_q) * period + load_cycles;

  always_ff @(posedge clk) begin
    if (rst_n && phase_next == PH_EXIT_SETTLE && phase_q != PH_EXIT_SETTLE) begin
      e0_age_q <= run_age_q + 1'b1;
    end
  end

  always_comb begin
    case (phase_q)
      PH_INIT:        phase_age = age_t'(count_q);
      PH_LOAD:        phase_age = load_start + age_t'(count_q);
      PH_SETTLE_IN:   phase_age = load_start + load_cycles + age_t'(count_q);
      PH_CAPTURE:     phase_age = load_start + load_cycles + age_t'(settle_q) + age_t'(count_q);
      PH_SETTLE_OUT: begin
        phase_age = load_start + load_cycles + age_t'(settle_q) +
            (two_pulses_q ? age_t'(2) : age_t'(1)) + age_t'(count_q);
      end
      PH_EXIT_SETTLE: phase_age = e0_age_q + age_t'(count_q);
      PH_EXIT_RESET:  phase_age = e0_age_q + age_t'(settle_q) + age_t'(count_q);
      default:        phase_age = run_age_q;
    endcase
  end

  function automatic since_t saturated(input age_t value);
    return (value > age_t'(since_t'('1))) ? since_t'('1) : since_t'(value);
  endfunction

  // PORT OBSERVATIONS
  logic   cut_rst_n_q;
  logic   test_mode_q;
  logic   boot_q;  // the cycle before was r
  logic   exempt;  // reset, cycle r, or the tester's own timing
  since_t since_se;  // cycles since cut_se last changed, saturating
  since_t since_se_q;
  logic   edge_toggle_q;
  logic   edge_q;

  assign exempt = !rst_n || phase_q == PH_BOOT || phase_q == PH_ATE;
  assign since_se = (!rst_n || se_changed) ? '0 :
      (since_se_q == '1) ? since_se_q : since_se_q + 1'b1;

  // The gated clock itself, one cycle late: an edge at E(n) flips the toggle seen at E(n + 1)
  always_ff @(posedge cut_clk) begin
    edge_toggle <= !edge_toggle;
  end

  always_ff @(posedge clk) begin
    since_se_q    <= since_se;
    cut_rst_n_q   <= cut_rst_n;
    test_mode_q   <= cut_test_mode;
    boot_q        <= rst_n && phase_q == PH_BOOT;
    edge_toggle_q <= edge_toggle;
    edge_q        <= cut_edge;
  end

  // CUT RESET EDGES
  logic       settled;
  logic       release_now;
  logic [8:0] reset_edges_q;  // up to CUT_RST_CYCLES + 1

  assign settled = since_se >= since_t'(settle_q);
  assign release_now = rst_n && rst_n_q && cut_rst_n && !cut_rst_n_q;

  always_ff @(posedge clk) begin
    if (!rst_n || cut_rst_n) begin
      reset_edges_q <= '0;
    end else if (!exempt && cut_edge && !cut_se && settled && reset_edges_q != '1) begin
      reset_edges_q <= reset_edges_q + 1'b1;
    end
  end

  age_t run_length;
  logic test_mode_fell;

  assign run_length = run_cycles(settle_q, div_code_q, two_pulses_q, patterns_q);
  assign test_mode_fell = rst_n_q && test_mode_q && !cut_test_mode;

  // RUN END (1)
  a_schedule :
  assert property (@(posedge clk) checking && phase_q != PH_ATE |->
    cut_edge == exp_edge && cut_se == exp_se && cut_rst_n == exp_rst_n &&
    cut_test_mode == exp_test_mode);

  a_ate_exit :
  assert property (@(posedge clk) checking && phase_q == PH_ATE |-> cut_rst_n && cut_test_mode);

  a_done :
  assert property (@(posedge clk) checking |-> lbist_done == done_q);

  a_run_length :
  assert property (@(posedge clk) checking && ended_q && !aborted_q |-> run_age_q == run_length);

  a_abort_length :
  assert property (@(posedge clk) checking && ended_q |-> run_age_q <= run_length);

  // The enable flop is the gated clock
  a_edge_is_enable :
  assert property (@(posedge clk) checking && rst_n_q |-> (edge_toggle != edge_toggle_q) == edge_q);

  // LOADS AND CAPTURE WINDOWS (2)
  a_load_edges :
  assert property (@(posedge clk) checking && (pre_exit || (at_e0 && !aborted_q)) && se_fell |->
    shifts_q == count_t'(N));

  a_window_edges :
  assert property (@(posedge clk) checking && pre_exit && se_rose && !run_first |->
    captures_q == (two_pulses_q ? count_t'(2) : count_t'(1)));

  a_loads_per_run :
  assert property (@(posedge clk) checking && at_e0 && !aborted_q |->
    se_fell && loads_q == load_t'(patterns_q) && windows_q == load_t'(patterns_q));

  // SE SETTLE (4)
  a_settle :
  assert property (@(posedge clk) checking && !exempt && cut_edge |-> settled);

  // EXIT SEQUENCE (5)
  a_reset_edges_low_se :
  assert property (@(posedge clk) checking && !exempt && cut_edge && !cut_rst_n |-> !cut_se);

  a_test_mode_falls :
  assert property (@(posedge clk) checking && test_mode_fell |->
    !cut_rst_n && reset_edges_q == 9'(R));

  a_release :
  assert property (@(posedge clk) checking && release_now && !boot_q |->
    reset_edges_q == 9'(R + 1));

  a_release_test_mode :
  assert property (@(posedge clk) checking && release_now && !boot_q |->
    (ate_q ? test_mode_q && cut_test_mode : !test_mode_q));

  // THE PHASES AGAINST THE BLOCK
  // Twins of the invariants that carry the inductions of the proofs.
  logic run_phase;  // a run after its start cycle

  assign run_phase = in_run_q && phase_q != PH_START;

  i_run_age :
  assert property (@(posedge clk) checking && run_phase |-> run_age_q == phase_age);

  i_exit_age :
  assert property (@(posedge clk)
    checking && in_run_q && phase_q inside {PH_EXIT_SETTLE, PH_EXIT_RESET} |->
      (aborted_q ? e0_age_q <= own_e0 : e0_age_q == own_e0));

  i_end_age :
  assert property (@(posedge clk) checking && ended_q |->
    run_age_q == e0_age_q + age_t'(settle_q) + age_t'(R) + 1'b1);

  i_in_run :
  assert property (@(posedge clk) checking && in_run_q |->
    phase_q inside {PH_START, PH_INIT, PH_LOAD, PH_SETTLE_IN, PH_CAPTURE, PH_SETTLE_OUT,
                    PH_EXIT_SETTLE, PH_EXIT_RESET});

  i_load :
  assert property (@(posedge clk) checking && run_phase |->
    load_q <= load_t'(patterns_q) &&
    (!(phase_q inside {PH_SETTLE_IN, PH_CAPTURE, PH_SETTLE_OUT}) ||
     load_q < load_t'(patterns_q)) &&
    (phase_q != PH_INIT || load_q == '0));

  i_load_counts :
  assert property (@(posedge clk) checking && run_phase |->
    (phase_q != PH_INIT || (loads_q == '0 && shifts_q == '0)) &&
    (phase_q != PH_LOAD ||
     (loads_q == load_q && shifts_q == (count_q >> div_code_q))) &&
    (!(phase_q == PH_SETTLE_IN && count_q == '0) ||
     (loads_q == load_q && shifts_q == count_t'(N))) &&
    (!(phase_q inside {PH_SETTLE_IN, PH_CAPTURE, PH_SETTLE_OUT}) ||
     (phase_q == PH_SETTLE_IN && count_q == '0) ||
     (loads_q == load_q + 1'b1 && shifts_q == '0)) &&
    (!(phase_q inside {PH_EXIT_SETTLE, PH_EXIT_RESET}) || aborted_q ||
     (loads_q == load_t'(patterns_q) && shifts_q == count_t'(N))));

  i_windows :
  assert property (@(posedge clk) checking && run_phase |->
    ((phase_q inside {PH_INIT, PH_LOAD, PH_SETTLE_IN, PH_CAPTURE}) ? windows_q == load_q :
     (phase_q == PH_SETTLE_OUT) ? windows_q == load_q + load_t'(count_q != '0) :
     (aborted_q || windows_q == load_t'(patterns_q))) &&
    (phase_q != PH_CAPTURE || captures_q == count_q));

  i_since :
  assert property (@(posedge clk) checking && phase_q != PH_BOOT |->
    (phase_q inside {PH_INIT, PH_SETTLE_IN, PH_SETTLE_OUT}) ?
      since_se == saturated(
      age_t'(count_q)
  ) : (phase_q inside {PH_LOAD, PH_CAPTURE}) ? since_se == saturated(
      age_t'(settle_q) + age_t'(count_q)
  ) : (phase_q == PH_EXIT_SETTLE) ? since_se >= saturated(
      age_t'(count_q)
  ) : (phase_q == PH_EXIT_RESET) ? since_se >= saturated(
      age_t'(settle_q) + age_t'(count_q)
  ) : (phase_q inside {PH_IDLE, PH_START}) ? since_se >= since_t'(settle_q) : 1'b1);

  i_reset_edges :
  assert property (@(posedge clk) checking |->
    (phase_q inside {PH_BOOT, PH_INIT, PH_LOAD, PH_SETTLE_IN, PH_CAPTURE, PH_SETTLE_OUT,
                     PH_EXIT_SETTLE, PH_START}) ? reset_edges_q == '0 :
    (phase_q == PH_EXIT_RESET) ? reset_edges_q == 9'(count_q) :
    (reset_edges_q == '0 || (count_q == '0 && reset_edges_q == 9'(R + 1))));

  i_boot :
  assert property (@(posedge clk) checking |->
    boot_q == ((phase_q == PH_INIT && count_q == '0 && keyon_run_q) ||
               (phase_q == PH_EXIT_SETTLE && count_q == '0 && !in_run_q)));

  i_state :
  assert property (@(posedge clk) checking |-> 4'(state) == 4'(phase_q));

  i_flags :
  assert property (@(posedge clk) checking |->
    keyon_latched == keyon_q && ate_latched == ate_q && abort_pending == abort_pending_q &&
    aborted == aborted_q && run_active == in_run_q && done == done_q && busy_flag == busy);

  i_regs :
  assert property (@(posedge clk) checking |->
    ready == ready_q && reg_div_code == shadow_div_code_q && reg_settle == shadow_settle_q &&
    reg_two_pulses == shadow_two_pulses_q && reg_patterns == shadow_patterns_q &&
    (reg_seed != '0) == shadow_seed_set_q && reg_expect == shadow_expect_q &&
    reg_chain_mask == shadow_mask_q);

  i_timer :
  assert property (@(posedge clk) checking |->
    (phase_q inside {PH_INIT, PH_SETTLE_IN, PH_CAPTURE, PH_SETTLE_OUT, PH_EXIT_SETTLE}) ?
      (timer == SETTLE_W'(phase_length - count_q - 1'b1) && step_last == phase_last) :
      (timer == '0 && !step_last));

  i_slot :
  assert property (@(posedge clk) checking |->
    slot == ((phase_q == PH_LOAD) ? (DIV_COUNT_W'(count_q) & slot_mask) : '0));

  i_shift_count :
  assert property (@(posedge clk) checking && phase_q == PH_LOAD |->
    shift_count == 32'(count_q >> div_code_q) && shift_last == (shift_count == N - 1));

  i_rst_count :
  assert property (@(posedge clk) checking && phase_q == PH_EXIT_RESET |->
    rst_count == R - 32'(count_q));

  i_progress :
  assert property (@(posedge clk) checking && run_phase |->
    ((phase_q inside {PH_INIT, PH_LOAD, PH_SETTLE_IN, PH_CAPTURE}) ? progress == 32'(load_q) :
     (phase_q == PH_SETTLE_OUT) ? progress == 32'(load_q) + 1 :
     (aborted_q || progress == 32'(patterns_q))) &&
    (!(phase_q inside {PH_INIT, PH_LOAD, PH_SETTLE_IN, PH_CAPTURE}) ||
     (last_load == (load_q == load_t'(patterns_q)) && unload == (load_q != '0))) &&
    (phase_q != PH_SETTLE_OUT || (last_load == (load_q + 1'b1 == load_t'(patterns_q)) && unload)) &&
    patterns_last == 32'(patterns_q - 1'b1));

endmodule

bind hlsc_lbist_top hlsc_lbist_proof_chk_schedule #(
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
) u_proof_schedule_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .keyon_en      (keyon_en),
    .apb_psel      (apb_psel),
    .apb_penable   (apb_penable),
    .apb_pwrite    (apb_pwrite),
    .apb_word_addr (apb_paddr[APB_ADDR_W-1:2]),
    .apb_pwdata    (apb_pwdata),
    .apb_pstrb     (apb_pstrb),
    .lbist_done    (lbist_done),
    .ate_mode      (ate_mode),
    .cut_clk       (cut_clk),
    .cut_se        (cut_se),
    .cut_test_mode (cut_test_mode),
    .cut_rst_n     (cut_rst_n),
    .cut_edge      (u_occ.clk_en_q),
    .state         (u_ctrl.state_q),
    .keyon_latched (u_ctrl.keyon_q),
    .ate_latched   (u_ctrl.ate_mode_q),
    .abort_pending (u_ctrl.abort_pending_q),
    .aborted       (u_ctrl.aborted_q),
    .run_active    (u_ctrl.run_q),
    .done          (u_ctrl.done_q),
    .busy_flag     (u_ctrl.busy_q),
    .shift_count   (32'(u_ctrl.shift_count_q)),
    .shift_last    (u_ctrl.shift_last_q),
    .rst_count     (32'(u_ctrl.rst_count_q)),
    .last_load     (u_ctrl.last_load_q),
    .unload        (u_ctrl.unload_q),
    .progress      (32'(u_ctrl.progress_q)),
    .patterns_last (32'(u_ctrl.patterns_last_q)),
    .timer         (u_occ.timer_q),
    .step_last     (u_occ.step_last_q),
    .slot          (u_occ.div_q),
    .ready         (u_regs.ready_q),
    .reg_div_code  (u_regs.shift_div_code_q),
    .reg_settle    (u_regs.se_settle_q),
    .reg_two_pulses(u_regs.two_pulses_q),
    .reg_patterns  (u_regs.patterns_q),
    .reg_seed      (u_regs.seed_q),
    .reg_expect    (u_regs.expect_q),
    .reg_chain_mask(u_regs.chain_mask_q)
);
