// Simulation twins of the logic BIST proofs, against a run model at the shipped sizes.
module hlsc_lbist_proof_chk
  import hlsc_lbist_pkg::*;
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
    input logic                  cut_clk,
    input logic                  cut_se,
    input logic                  cut_test_mode,
    input logic                  cut_rst_n,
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
    input logic       [     CHAINS-1:0] reg_chain_mask,
    input logic       [           31:0] sample_count,
    input logic       [           31:0] samples_expected,
    input logic       [     MISR_W-1:0] misr,
    input logic                         so_tag,
    input logic       [            1:0] result
);

  localparam int unsigned N = CHAIN_LEN;
  localparam int unsigned R = CUT_RST_CYCLES;
  localparam int unsigned AGE_W = 40;
  localparam int unsigned COUNT_W = 20;
  localparam int unsigned SINCE_W = 5;
  localparam int unsigned LOAD_W = PATTERN_W + 1;
  localparam logic [31:0] MISR_POLY = lfsr_poly(MISR_W);

  typedef logic [AGE_W-1:0] age_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [SINCE_W-1:0] since_t;
  typedef logic [LOAD_W-1:0] load_t;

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
  logic edge_toggle = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic checking;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed <= 1'b1;
    end
  end

  assign checking = armed && rst_n;

  // PHASES OF THE SPECIFICATION
  typedef enum logic [3:0] {
    PH_BOOT,         // cycle r, the init of a key-on run
    PH_IDLE,
    PH_START,        // cycle a - 1 of a software start
    PH_INIT,         // a to L(0) - 1
    PH_LOAD,
    PH_SETTLE_IN,
    PH_CAPTURE,
    PH_SETTLE_OUT,
    PH_EXIT_SETTLE,
    PH_EXIT_RESET,
    PH_ATE
  } phase_e;

  phase_e                  phase_q;
  phase_e                  phase_next;
  count_t                  count_q;  // cycle within the phase
  load_t                   load_q;
  logic   [  SETTLE_W-1:0] settle_q;  // S of the current run or exit
  logic   [DIV_CODE_W-1:0] div_code_q;
  logic                    two_pulses_q;
  logic   [ PATTERN_W-1:0] patterns_q;
  logic                    in_run_q;  // a run, not a reset, owns the exit sequence
  logic                    aborted_q;
  logic                    abort_pending_q;
  logic                    keyon_run_q;
  logic                    keyon_q;
  logic                    ate_q;
  logic                    done_q;
  logic                    ready_q;
  age_t                    run_age_q;  // cycles since a

  // Register contents as the specification accepts the writes
  logic   [  SETTLE_W-1:0] shadow_settle_q;
  logic   [DIV_CODE_W-1:0] shadow_div_code_q;
  logic                    shadow_two_pulses_q;
  logic   [ PATTERN_W-1:0] shadow_patterns_q;
  logic                    shadow_seed_set_q;
  logic   [    MISR_W-1:0] shadow_expect_q;
  logic   [    CHAINS-1:0] shadow_mask_q;

  logic   [APB_ADDR_W-1:0] word_addr;
  logic                    pre_exit;
  logic                    busy;
  logic                    run_busy;
  logic                    access;
  logic                    full_write;
  logic                    ctrl_keyed;
  logic                    start_taken;
  logic                    abort_taken;
  logic                    config_taken;
  logic                    run_begins;
  logic                    run_last;
  count_t                  phase_length;
  logic                    phase_last;
  logic   [APB_ADDR_W-1:0] mask_offset;

  assign word_addr = {apb_word_addr, 2'b00};
  assign mask_offset = word_addr - REG_CHAIN_MASK;
  assign pre_exit = phase_q inside {PH_INIT, PH_LOAD, PH_SETTLE_IN, PH_CAPTURE, PH_SETTLE_OUT};

  always_comb begin
    case (phase_q)
      PH_INIT, PH_SETTLE_IN, PH_SETTLE_OUT, PH_EXIT_SETTLE: phase_length = count_t'(settle_q);
      PH_LOAD: phase_length = count_t'(N) << div_code_q;
      PH_CAPTURE: phase_length = two_pulses_q ? count_t'(2) : count_t'(1);
      PH_EXIT_RESET: phase_length = count_t'(R + 1);
      default: phase_length = count_t'(1);
    endcase
  end

  assign phase_last = count_q == phase_length - 1'b1;
  assign run_last = phase_q == PH_EXIT_RESET && phase_last;
  // BUSY reads 1 up to d - 1, and an abort in d - 1 comes too late for the outcome
  assign busy = phase_q inside {PH_START, PH_INIT, PH_LOAD, PH_SETTLE_IN, PH_CAPTURE,
                                PH_SETTLE_OUT, PH_EXIT_SETTLE, PH_EXIT_RESET};
  assign run_busy = busy && in_run_q && !run_last;

  assign access = apb_psel && apb_penable && ready_q && rst_n;
  assign full_write = access && apb_pwrite && apb_pstrb == 4'hF;
  assign ctrl_keyed = full_write && word_addr == REG_CTRL &&
      apb_pwdata[CTRL_KEY_LSB+:16] == LBIST_KEY;
  assign start_taken = ctrl_keyed && apb_pwdata[CTRL_START] && !apb_pwdata[CTRL_ABORT] &&
      !busy && !ate_q && shadow_patterns_q != '0 && shadow_seed_set_q &&
      shadow_settle_q >= SETTLE_W'(SE_SETTLE_MIN) && !(&shadow_mask_q);
  assign abort_taken = ctrl_keyed && apb_pwdata[CTRL_ABORT] && !apb_pwdata[CTRL_START] && run_busy;
  assign config_taken = full_write && !busy;
  assign run_begins = phase_q == PH_START || (phase_q == PH_BOOT && keyon_q && !ate_q);

  always_comb begin
    phase_next = phase_q;
    case (phase_q)
      PH_BOOT:        phase_next = (keyon_q && !ate_q) ? PH_INIT : PH_EXIT_SETTLE;
      PH_IDLE:        if (start_taken) phase_next = PH_START;
      PH_START:       phase_next = PH_INIT;
      PH_INIT:        if (phase_last) phase_next = PH_LOAD;
      PH_LOAD: begin
        if (phase_last) begin
          phase_next = (load_q == load_t'(patterns_q)) ? PH_EXIT_SETTLE : PH_SETTLE_IN;
        end
      end
      PH_SETTLE_IN:   if (phase_last) phase_next = PH_CAPTURE;
      PH_CAPTURE:     if (phase_last) phase_next = PH_SETTLE_OUT;
      PH_SETTLE_OUT:  if (phase_last) phase_next = PH_LOAD;
      PH_EXIT_SETTLE: if (phase_last) phase_next = PH_EXIT_RESET;
      PH_EXIT_RESET: begin
        if (phase_last) phase_next = ate_q ? PH_ATE : PH_IDLE;
      end
      default:        phase_next = phase_q;
    endcase
    // An abort in cycle x starts the exit sequence in cycle x + 2
    if (abort_pending_q && (pre_exit || phase_q == PH_START)) phase_next = PH_EXIT_SETTLE;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q             <= 1'b0;
      shadow_settle_q     <= SETTLE_W'(KEYON_SE_SETTLE);
      shadow_div_code_q   <= div_code_of(KEYON_SHIFT_DIV);
      shadow_two_pulses_q <= KEYON_CAPTURE_PULSES == 2;
      shadow_patterns_q   <= PATTERN_W'(KEYON_PATTERNS);
      shadow_seed_set_q   <= KEYON_SEED[PRPG_W-1:0] != '0;
      shadow_expect_q     <= KEYON_EXPECT[MISR_W-1:0];
      shadow_mask_q       <= KEYON_CHAIN_MASK;
    end else begin
      ready_q <= 1'b1;
      if (config_taken) begin
        case (word_addr)
          REG_CONFIG: begin
            shadow_settle_q     <= apb_pwdata[CONFIG_SETTLE_LSB+:SETTLE_W];
            shadow_div_code_q   <= apb_pwdata[CONFIG_DIV_LSB+:DIV_CODE_W];
            shadow_two_pulses_q <= apb_pwdata[CONFIG_TWO_PULSES];
          end
          REG_PATTERNS: shadow_patterns_q <= apb_pwdata[PATTERN_W-1:0];
          REG_SEED:     shadow_seed_set_q <= apb_pwdata[PRPG_W-1:0] != '0;
          REG_EXPECT:   shadow_expect_q <= apb_pwdata[MISR_W-1:0];
          default: begin
            for (int c = 0; c < CHAINS; c++) begin
              if (mask_offset == APB_ADDR_W'(4 * (c / 32))) begin
                shadow_mask_q[c] <= apb_pwdata[c%32];
              end
            end
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_q         <= PH_BOOT;
      count_q         <= '0;
      load_q          <= '0;
      keyon_q         <= keyon_en;
      ate_q           <= ate_mode;
      settle_q        <= SETTLE_W'(KEYON_SE_SETTLE);
      div_code_q      <= '0;
      two_pulses_q    <= 1'b0;
      patterns_q      <= '0;
      in_run_q        <= 1'b0;
      aborted_q       <= 1'b0;
      abort_pending_q <= 1'b0;
      keyon_run_q     <= 1'b0;
      done_q          <= 1'b0;
      run_age_q       <= '0;
    end else begin
      phase_q         <= phase_next;
      count_q         <= (phase_next != phase_q) ? '0 : (count_q == '1) ? count_q : count_q + 1'b1;
      abort_pending_q <= abort_taken;
      if (run_age_q != '1) begin
        run_age_q <= run_age_q + 1'b1;
      end

      if (phase_q == PH_BOOT) begin
        settle_q <= shadow_settle_q;
      end
      if (run_begins) begin
        settle_q     <= shadow_settle_q;
        div_code_q   <= shadow_div_code_q;
        two_pulses_q <= shadow_two_pulses_q;
        patterns_q   <= shadow_patterns_q;
        load_q       <= '0;
        in_run_q     <= 1'b1;
        aborted_q    <= 1'b0;
        keyon_run_q  <= phase_q == PH_BOOT;
        done_q       <= 1'b0;
        run_age_q    <= '0;
      end
      if (phase_q == PH_SETTLE_OUT && phase_last) begin
        load_q <= load_q + 1'b1;
      end
      if (abort_taken) begin
        aborted_q <= 1'b1;
      end
      if (run_last && in_run_q) begin
        done_q <= 1'b1;
      end
      if (start_taken) begin
        in_run_q <= 1'b1;
      end
      if (run_last) begin
        in_run_q <= 1'b0;
      end
    end
  end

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
  logic   shift_edge;
  logic   capture_edge;
  logic   se_q;
  logic   se_changed;
  logic   se_rose;
  logic   se_fell;
  logic   cut_rst_n_q;
  logic   test_mode_q;
  logic   rst_n_q;
  logic   boot_q;  // the cycle before was r
  logic   exempt;  // reset, cycle r, or the tester's own timing
  since_t since_se;  // cycles since cut_se last changed, saturating
  since_t since_se_q;
  logic   edge_toggle_q;
  logic   edge_q;

  assign shift_edge = cut_edge && cut_se;
  assign capture_edge = cut_edge && !cut_se;
  assign se_changed = cut_se != se_q;
  assign se_rose = se_changed && cut_se;
  assign se_fell = se_changed && !cut_se;
  assign exempt = !rst_n || phase_q == PH_BOOT || phase_q == PH_ATE;
  assign since_se = (!rst_n || se_changed) ? '0 :
      (since_se_q == '1) ? since_se_q : since_se_q + 1'b1;

  // The gated clock itself, one cycle late: an edge at E(n) flips the toggle seen at E(n + 1)
  always_ff @(posedge cut_clk) begin
    edge_toggle <= !edge_toggle;
  end

  always_ff @(posedge clk) begin
    se_q          <= cut_se;
    since_se_q    <= since_se;
    cut_rst_n_q   <= cut_rst_n;
    test_mode_q   <= cut_test_mode;
    rst_n_q       <= rst_n;
    boot_q        <= rst_n && phase_q == PH_BOOT;
    edge_toggle_q <= edge_toggle;
    edge_q        <= cut_edge;
  end

  // LOADS AND CAPTURE WINDOWS OF A RUN
  logic   at_e0;
  logic   run_first;
  count_t shifts_q;
  count_t captures_q;
  load_t  loads_q;
  load_t  windows_q;
  logic   unload_edge;
  logic   unload_d1_q;
  logic   unload_d2_q;
  age_t   samples_q;

  assign at_e0 = phase_q == PH_EXIT_SETTLE && count_q == '0 && in_run_q;
  assign run_first = phase_q == PH_INIT && count_q == '0;
  assign unload_edge = pre_exit && shift_edge && loads_q != '0;

  always_ff @(posedge clk) begin
    if (!rst_n || run_begins) begin
      shifts_q   <= '0;
      captures_q <= '0;
      loads_q    <= '0;
      windows_q  <= '0;
    end else if (pre_exit) begin
      if (se_fell) begin
        loads_q  <= loads_q + 1'b1;
        shifts_q <= '0;
      end else if (shift_edge && shifts_q != '1) begin
        shifts_q <= shifts_q + 1'b1;
      end
      if (se_rose) begin
        if (!run_first) begin
          windows_q <= windows_q + 1'b1;
        end
        captures_q <= '0;
      end else if (capture_edge && captures_q != '1) begin
        captures_q <= captures_q + 1'b1;
      end
    end
  end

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

  // CUT RESET EDGES
  logic settled;
  logic release_now;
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

  // REFERENCE COMPACTOR AND MISR
  logic [CHAINS-1:0] ref_so_q;
  logic [MISR_W-1:0] ref_lines_q;
  logic [MISR_W-1:0] ref_misr_q;
  logic              pass_q;
  logic              ended_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_so_q    <= '0;
      ref_lines_q <= '0;
      ref_misr_q  <= '0;
      pass_q      <= 1'b0;
      ended_q     <= 1'b0;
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
      ended_q <= run_last && in_run_q;
    end
  end

  logic copies_agree;
  age_t run_length;
  logic test_mode_fell;

  assign copies_agree = copy_a_signature == ~copy_b_signature_n &&
      copy_a_expect == ~copy_b_expect_n;
  assign run_length = run_cycles(settle_q, div_code_q, two_pulses_q, patterns_q);
  assign test_mode_fell = rst_n_q && test_mode_q && !cut_test_mode;

  // COMPACTOR FOLD
  // Every sampled chain feeds line i mod MISR_W and every line pin j mod CHANNELS, so one
  // flipped chain changes one line and one pin.
  logic [MISR_W-1:0] fold_q;
  logic [CHANNELS-1:0] pins_q;
  logic tag_q;

  always_ff @(posedge clk) begin
    fold_q <= fold(scan_out);
    pins_q <= fold_pins(lines);
    tag_q  <= line_tag;
  end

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

  // MISR SAMPLES (3)
  a_sample_tagged :
  assert property (@(posedge clk) checking |-> sample == unload_d2_q);

  a_samples_per_run :
  assert property (@(posedge clk) checking && run_last && in_run_q && !aborted_q |->
    samples_q == age_t'(patterns_q) * age_t'(N));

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
  logic [MISR_W+3:0] unloaded;
  age_t              since_e0;
  logic              run_phase;  // a run after its start cycle

  assign unloaded = (loads_q == '0) ? '0 :
      (MISR_W + 4)'(loads_q - 1'b1) * (MISR_W + 4)'(N) + (MISR_W + 4)'(shifts_q);
  assign since_e0 = (phase_q == PH_EXIT_SETTLE) ? age_t'(count_q) :
      age_t'(settle_q) + age_t'(count_q);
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

  i_mission :
  assert property (@(posedge clk) checking && ate_q |->
    phase_q inside {PH_BOOT, PH_EXIT_SETTLE, PH_EXIT_RESET, PH_ATE} && !in_run_q && !pass_q &&
    !done_q);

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

  i_unloaded :
  assert property (@(posedge clk)
    checking && run_phase && !(aborted_q && phase_q inside {PH_EXIT_SETTLE, PH_EXIT_RESET}) |->
      samples_q + age_t'(unload_d1_q) + age_t'(unload_d2_q) == age_t'(unloaded));

  i_pipe :
  assert property (@(posedge clk) checking |->
    (!(phase_q inside {PH_BOOT, PH_IDLE, PH_START, PH_ATE}) || (!unload_d1_q && !unload_d2_q)) &&
    (!(phase_q inside {PH_EXIT_SETTLE, PH_EXIT_RESET}) ||
     ((since_e0 == '0 && in_run_q || !unload_d1_q) &&
      (since_e0 <= age_t'(1) && in_run_q || !unload_d2_q))));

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

bind hlsc_lbist_top hlsc_lbist_proof_chk #(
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
) u_proof_chk (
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
    .cut_clk           (cut_clk),
    .cut_se            (cut_se),
    .cut_test_mode     (cut_test_mode),
    .cut_rst_n         (cut_rst_n),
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
    .state             (u_ctrl.state_q),
    .keyon_latched     (u_ctrl.keyon_q),
    .ate_latched       (u_ctrl.ate_mode_q),
    .abort_pending     (u_ctrl.abort_pending_q),
    .aborted           (u_ctrl.aborted_q),
    .run_active        (u_ctrl.run_q),
    .done              (u_ctrl.done_q),
    .busy_flag         (u_ctrl.busy_q),
    .shift_count       (32'(u_ctrl.shift_count_q)),
    .shift_last        (u_ctrl.shift_last_q),
    .rst_count         (32'(u_ctrl.rst_count_q)),
    .last_load         (u_ctrl.last_load_q),
    .unload            (u_ctrl.unload_q),
    .progress          (32'(u_ctrl.progress_q)),
    .patterns_last     (32'(u_ctrl.patterns_last_q)),
    .timer             (u_occ.timer_q),
    .step_last         (u_occ.step_last_q),
    .slot              (u_occ.div_q),
    .ready             (u_regs.ready_q),
    .reg_div_code      (u_regs.shift_div_code_q),
    .reg_settle        (u_regs.se_settle_q),
    .reg_two_pulses    (u_regs.two_pulses_q),
    .reg_patterns      (u_regs.patterns_q),
    .reg_seed          (u_regs.seed_q),
    .reg_expect        (u_regs.expect_q),
    .reg_chain_mask    (u_regs.chain_mask_q),
    .sample_count      (32'(u_misr.sample_count_q)),
    .samples_expected  (32'(u_misr.samples_expected_q)),
    .misr              (u_misr.misr_q),
    .so_tag            (u_compact.so_tag_q),
    .result            (u_misr.result_q)
);
