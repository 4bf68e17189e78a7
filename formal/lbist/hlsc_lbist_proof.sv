// Proof harness for the run schedule, exit sequence, MISR samples and result of the logic BIST.
module hlsc_lbist_proof
  import hlsc_lbist_pkg::*;
#(
    parameter int unsigned CHAINS         = 4,
    parameter int unsigned CHAIN_LEN      = 3,
    parameter int unsigned CHANNELS       = 2,
    parameter int unsigned PRPG_W         = 8,
    parameter int unsigned MISR_W         = 8,
    parameter int unsigned SE_SETTLE_MIN  = 1,
    parameter int unsigned CUT_RST_CYCLES = 2,
    parameter int unsigned PATTERNS_MAX   = 3,
    parameter int unsigned SETTLE_MAX     = 3,
    parameter int unsigned DIV_CODE_MAX   = 3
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
    input logic                  ate_mode,
    input logic                  ate_bypass,
    input logic                  ate_se,
    input logic                  ate_capture,
    input logic [  CHANNELS-1:0] ate_si,
    input logic [    CHAINS-1:0] cut_so
);

  // KEY-ON PROFILE
  localparam logic [31:0] KEYON_SEED = 32'h0000_00A5;
  localparam int unsigned KEYON_PATTERNS = 2;
  localparam logic [31:0] KEYON_EXPECT = 32'h0000_003C;
  localparam logic [CHAINS-1:0] KEYON_CHAIN_MASK = CHAINS'(2);
  localparam int unsigned KEYON_SHIFT_DIV = 2;
  localparam int unsigned KEYON_SE_SETTLE = 2;
  localparam int unsigned KEYON_CAPTURE_PULSES = 2;

  localparam int unsigned N = CHAIN_LEN;
  localparam int unsigned R = CUT_RST_CYCLES;
  localparam int unsigned AGE_W = 8;  // the longest run is 131 cycles
  localparam int unsigned PHASE_CNT_W = 5;  // the longest load is 24 cycles
  localparam int unsigned COUNT_W = 3;
  localparam logic [31:0] MISR_POLY = lfsr_poly(MISR_W);

  typedef logic [AGE_W-1:0] age_t;
  typedef logic [COUNT_W-1:0] count_t;

  // BLOCK
  logic [APB_DATA_W-1:0] apb_prdata;
  logic                  apb_pready;
  logic                  apb_pslverr;
  logic                  irq;
  logic                  lbist_done;
  logic [           1:0] lbist_result;
  logic [  CHANNELS-1:0] ate_so;
  logic                  cut_clk;
  logic                  cut_se;
  logic                  cut_test_mode;
  logic                  cut_rst_n;
  logic [    CHAINS-1:0] cut_si;

  hlsc_lbist_top #(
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

  // RESET AND PROFILE ASSUMPTIONS
  logic started_q = 1'b0;
  logic [APB_ADDR_W-1:0] word_addr;
  logic write_presented;

  assign word_addr = {apb_paddr[APB_ADDR_W-1:2], 2'b00};
  assign write_presented = apb_psel && apb_penable && apb_pwrite;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_n);
    if (write_presented && word_addr == REG_PATTERNS) begin
      assume (apb_pwdata[PATTERN_W-1:0] <= PATTERN_W'(PATTERNS_MAX));
    end
    if (write_presented && word_addr == REG_CONFIG) begin
      assume (apb_pwdata[CONFIG_SETTLE_LSB+:SETTLE_W] <= SETTLE_W'(SETTLE_MAX));
      assume (apb_pwdata[CONFIG_DIV_LSB+:DIV_CODE_W] <= DIV_CODE_W'(DIV_CODE_MAX));
    end
  end

  // SCHEDULE FROM THE SPECIFICATION
  // The phases of the load and capture table, with the run length d - a = 2S + P x T + N x D
  // + R + 1 and T = N x D + 2S + C kept apart as a check on the phase lengths.
  function automatic age_t run_cycles(input logic [SETTLE_W-1:0] settle,
                                      input logic [DIV_CODE_W-1:0] div_code, input logic two_pulses,
                                      input logic [1:0] patterns);
    age_t load;
    age_t period;
    load   = age_t'(N) << div_code;
    period = load + 2 * age_t'(settle) + (two_pulses ? age_t'(2) : age_t'(1));
    // P is at most 3, so P x T is spelled out to keep the solvers off a multiplier
    return 2 * age_t'(settle) + (patterns[1] ? period << 1 : '0) + (patterns[0] ? period : '0) +
        load + age_t'(R) + age_t'(1);
  endfunction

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

  phase_e                   phase_q;
  phase_e                   phase_next;
  logic   [PHASE_CNT_W-1:0] count_q;  // cycle within the phase
  logic   [            1:0] load_q;
  logic   [   SETTLE_W-1:0] settle_q;  // S of the current run or exit
  logic   [ DIV_CODE_W-1:0] div_code_q;
  logic                     two_pulses_q;
  logic   [            1:0] patterns_q;
  logic                     in_run_q;  // a run, not a reset, owns the exit sequence
  logic                     aborted_q;
  logic                     abort_pending_q;
  logic                     keyon_run_q;
  logic                     keyon_q;
  logic                     ate_q;
  logic                     done_q;
  logic                     ready_q;
  age_t                     run_age_q;  // cycles since a

  // Register contents as the specification accepts the writes
  logic   [   SETTLE_W-1:0] shadow_settle_q;
  logic   [ DIV_CODE_W-1:0] shadow_div_code_q;
  logic                     shadow_two_pulses_q;
  logic   [            1:0] shadow_patterns_q;
  logic                     shadow_seed_set_q;
  logic   [     MISR_W-1:0] shadow_expect_q;
  logic   [     CHAINS-1:0] shadow_mask_q;

  logic                     pre_exit;
  logic                     busy;
  logic                     run_busy;
  logic                     access;
  logic                     full_write;
  logic                     ctrl_keyed;
  logic                     start_taken;
  logic                     abort_taken;
  logic                     config_taken;
  logic                     run_begins;
  logic                     run_last;
  logic   [PHASE_CNT_W-1:0] phase_length;
  logic                     phase_last;

  assign pre_exit = phase_q inside {PH_INIT, PH_LOAD, PH_SETTLE_IN, PH_CAPTURE, PH_SETTLE_OUT};

  always_comb begin
    case (phase_q)
      PH_INIT, PH_SETTLE_IN, PH_SETTLE_OUT, PH_EXIT_SETTLE: phase_length = PHASE_CNT_W'(settle_q);
      PH_LOAD: phase_length = PHASE_CNT_W'(N) << div_code_q;
      PH_CAPTURE: phase_length = two_pulses_q ? PHASE_CNT_W'(2) : PHASE_CNT_W'(1);
      PH_EXIT_RESET: phase_length = PHASE_CNT_W'(R + 1);
      default: phase_length = PHASE_CNT_W'(1);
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
        if (phase_last) phase_next = (load_q == patterns_q) ? PH_EXIT_SETTLE : PH_SETTLE_IN;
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
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_settle_q     <= SETTLE_W'(KEYON_SE_SETTLE);
      shadow_div_code_q   <= div_code_of(KEYON_SHIFT_DIV);
      shadow_two_pulses_q <= KEYON_CAPTURE_PULSES == 2;
      shadow_patterns_q   <= 2'(KEYON_PATTERNS);
      shadow_seed_set_q   <= KEYON_SEED[PRPG_W-1:0] != '0;
      shadow_expect_q     <= KEYON_EXPECT[MISR_W-1:0];
      shadow_mask_q       <= KEYON_CHAIN_MASK;
    end else if (config_taken) begin
      case (word_addr)
        REG_CONFIG: begin
          shadow_settle_q     <= apb_pwdata[CONFIG_SETTLE_LSB+:SETTLE_W];
          shadow_div_code_q   <= apb_pwdata[CONFIG_DIV_LSB+:DIV_CODE_W];
          shadow_two_pulses_q <= apb_pwdata[CONFIG_TWO_PULSES];
        end
        REG_PATTERNS:   shadow_patterns_q <= apb_pwdata[1:0];
        REG_SEED:       shadow_seed_set_q <= apb_pwdata[PRPG_W-1:0] != '0;
        REG_EXPECT:     shadow_expect_q <= apb_pwdata[MISR_W-1:0];
        REG_CHAIN_MASK: shadow_mask_q <= apb_pwdata[CHAINS-1:0];
        default:        ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_q         <= PH_BOOT;
      count_q         <= '0;
      keyon_q         <= keyon_en;
      ate_q           <= ate_mode;
      in_run_q        <= 1'b0;
      aborted_q       <= 1'b0;
      abort_pending_q <= 1'b0;
      done_q          <= 1'b0;
      keyon_run_q     <= 1'b0;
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
  logic exp_edge;
  logic exp_se;
  logic exp_rst_n;
  logic exp_test_mode;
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
        exp_test_mode = ate_q || count_q != PHASE_CNT_W'(R);
      end
      default:                ;
    endcase
  end

  // RUN AGE BY PHASE
  // The cycles from a to each phase, for the induction of the length task. The exit keeps
  // the age at which it started, which an abort may bring forward.
  age_t load_cycles;
  age_t period;
  age_t load_start;  // L(l) - a
  age_t own_e0;  // e0 - a of a run that is not aborted
  age_t e0_age_q;
  age_t phase_age;

  assign load_cycles = age_t'(N) << div_code_q;
  assign period = load_cycles + 2 * age_t'(settle_q) + (two_pulses_q ? age_t'(2) : age_t'(1));
  assign load_start = age_t'(settle_q) + (load_q[1] ? period << 1 : '0) + (load_q[0] ? period : '0);
  assign own_e0 = age_t'(settle_q) + (patterns_q[1] ? period << 1 : '0) +
      (patterns_q[0] ? period : '0) + load_cycles;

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

  function automatic count_t saturated(input age_t value);
    return (value > age_t'(count_t'('1))) ? count_t'('1) : count_t'(value);
  endfunction

  // PORT OBSERVATIONS
  logic   cut_edge;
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
  count_t since_se;  // cycles since cut_se last changed, saturating
  count_t since_se_q;

  assign cut_edge = cut_clk;
  assign shift_edge = cut_edge && cut_se;
  assign capture_edge = cut_edge && !cut_se;
  assign se_changed = cut_se != se_q;
  assign se_rose = se_changed && cut_se;
  assign se_fell = se_changed && !cut_se;
  assign exempt = !rst_n || phase_q == PH_BOOT || phase_q == PH_ATE;

  // Every reset cycle counts as an SE change
  assign since_se = (!rst_n || se_changed) ? '0 :
      (since_se_q == '1) ? since_se_q : since_se_q + 1'b1;

  always_ff @(posedge clk) begin
    se_q        <= cut_se;
    since_se_q  <= since_se;
    cut_rst_n_q <= cut_rst_n;
    test_mode_q <= cut_test_mode;
    rst_n_q     <= rst_n;
    boot_q      <= rst_n && phase_q == PH_BOOT;
  end

  // LOADS AND CAPTURE WINDOWS OF A RUN
  // Counted from the ports, a load being a stretch of cut_se high and a window one of it low.
  logic         at_e0;
  logic         run_first;
  count_t       shifts_q;  // shift edges of the current SE-high stretch
  count_t       captures_q;  // capture edges of the current SE-low stretch
  logic   [2:0] loads_q;
  logic   [2:0] windows_q;
  logic         unload_edge;
  logic         unload_d1_q;
  logic         unload_d2_q;
  logic   [3:0] samples_q;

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

  // MISR SAMPLES
  // A sample reaches the MISR two cycles after its shift edge, through registers that reset.
  logic sample;

  assign sample = u_dut.u_misr.sample;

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
  logic   settled;
  logic   release_now;
  count_t reset_edges_q;  // settled edges with cut_rst_n low, saturating

  assign settled = since_se >= COUNT_W'(settle_q);
  assign release_now = rst_n && rst_n_q && cut_rst_n && !cut_rst_n_q;

  always_ff @(posedge clk) begin
    if (!rst_n || cut_rst_n) begin
      reset_edges_q <= '0;
    end else if (!exempt && cut_edge && !cut_se && settled && reset_edges_q != '1) begin
      reset_edges_q <= reset_edges_q + 1'b1;
    end
  end

  // REFERENCE COMPACTOR AND MISR
  // Fed from the ports with the shadow chain mask, at the latency the specification gives.
  function automatic logic [MISR_W-1:0] fold(input logic [CHAINS-1:0] chains);
    logic [MISR_W-1:0] lines;
    lines = '0;
    for (int i = 0; i < CHAINS; i++) begin
      lines[i%MISR_W] = lines[i%MISR_W] ^ chains[i];
    end
    return lines;
  endfunction

  logic [CHAINS-1:0] ref_so_q;
  logic [MISR_W-1:0] ref_lines_q;
  logic [MISR_W-1:0] ref_misr_q;
  logic              pass_q;  // the latest run was complete and its signature equal to EXPECT
  logic              ended_q;  // this is cycle d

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

  assign copies_agree = u_dut.u_misr.copy_a_signature_q == ~u_dut.u_misr.copy_b_signature_n_q &&
      u_dut.u_misr.copy_a_expect_q == ~u_dut.u_misr.copy_b_expect_n_q;

  // UNLOAD EDGES BY LOAD
  // Unload edges so far in the run, from the port counters, and cycles since e0.
  logic [3:0] unloaded;
  age_t       since_e0;

  assign unloaded = (loads_q == '0) ? '0 : 4'(loads_q - 1'b1) * 4'(N) + 4'(shifts_q);
  assign since_e0 = (phase_q == PH_EXIT_SETTLE) ? age_t'(count_q) :
      age_t'(settle_q) + age_t'(count_q);

  // PROPERTIES
  logic checking;
  logic test_mode_fell;
  age_t run_length;

  assign checking = started_q && rst_n;
  assign test_mode_fell = rst_n_q && test_mode_q && !cut_test_mode;
  assign run_length = run_cycles(settle_q, div_code_q, two_pulses_q, patterns_q);

  always_ff @(posedge clk) begin
    if (checking) begin
      // Cycle by cycle schedule of the CUT ports and the run end
      p_schedule :
      assert (phase_q == PH_ATE ||
              (cut_edge == exp_edge && cut_se == exp_se && cut_rst_n == exp_rst_n &&
               cut_test_mode == exp_test_mode));
      p_ate_exit : assert (phase_q != PH_ATE || (cut_rst_n && cut_test_mode));
      p_done : assert (lbist_done == done_q);
      p_run_length : assert (!ended_q || aborted_q || run_age_q == run_length);
      p_abort_length : assert (!ended_q || run_age_q <= run_length);
      i_run_age :
      assert (!in_run_q || phase_q inside {PH_IDLE, PH_START} || run_age_q == phase_age);
      i_exit_age :
      assert (!(in_run_q && phase_q inside {PH_EXIT_SETTLE, PH_EXIT_RESET}) ||
              (aborted_q ? e0_age_q <= own_e0 : e0_age_q == own_e0));
      i_end_age : assert (!ended_q || run_age_q == e0_age_q + age_t'(settle_q) + age_t'(R + 1));
      i_end_e0 : assert (!ended_q || (aborted_q ? e0_age_q <= own_e0 : e0_age_q == own_e0));
      i_count :
      assert (!(phase_q inside {PH_INIT, PH_LOAD, PH_SETTLE_IN, PH_CAPTURE, PH_SETTLE_OUT,
                                PH_EXIT_SETTLE, PH_EXIT_RESET}) || count_q < phase_length);
      i_load : assert (!in_run_q || phase_q == PH_START || load_q <= patterns_q);
      i_window_load :
      assert (!(phase_q inside {PH_SETTLE_IN, PH_CAPTURE, PH_SETTLE_OUT}) || load_q < patterns_q);
      i_exit_load :
      assert (!(in_run_q && !aborted_q && phase_q == PH_EXIT_SETTLE) || load_q == patterns_q);
      i_profile :
      assert (!(in_run_q || ended_q) || phase_q == PH_START ||
              (settle_q >= SETTLE_W'(SE_SETTLE_MIN) && settle_q <= SETTLE_W'(SETTLE_MAX) &&
               patterns_q != '0 && patterns_q <= 2'(PATTERNS_MAX) &&
               div_code_q <= DIV_CODE_W'(DIV_CODE_MAX)));
      i_shadows :
      assert (shadow_settle_q <= SETTLE_W'(SETTLE_MAX) &&
              shadow_patterns_q <= 2'(PATTERNS_MAX) &&
              shadow_div_code_q <= DIV_CODE_W'(DIV_CODE_MAX));
      i_settle_floor :
      assert (!(phase_q inside {PH_EXIT_SETTLE, PH_EXIT_RESET}) ||
              settle_q >= SETTLE_W'(SE_SETTLE_MIN));
      i_phase_legal : assert (phase_q <= PH_ATE);
      i_mission :
      assert (!(in_run_q || phase_q inside {PH_IDLE, PH_START, PH_INIT, PH_LOAD, PH_SETTLE_IN,
                                            PH_CAPTURE, PH_SETTLE_OUT}) || !ate_q);
      i_ate : assert (phase_q != PH_ATE || ate_q);
      i_ate_no_run : assert (!ate_q || (!pass_q && !done_q && !in_run_q && samples_q == '0));

      i_windows :
      assert (!in_run_q || phase_q == PH_START ||
              ((phase_q inside {PH_INIT, PH_LOAD, PH_SETTLE_IN, PH_CAPTURE}) ?
               windows_q == 3'(load_q) :
               (phase_q == PH_SETTLE_OUT) ? windows_q == 3'(load_q) + 3'(count_q != '0) :
               (aborted_q || windows_q == 3'(patterns_q))) &&
              (!(phase_q inside {PH_INIT, PH_LOAD, PH_SETTLE_IN}) || captures_q == '0) &&
              (phase_q != PH_CAPTURE || captures_q == COUNT_W'(count_q)) &&
              (phase_q != PH_SETTLE_OUT ||
               captures_q == ((count_q != '0) ? '0 : two_pulses_q ? COUNT_W'(2) : COUNT_W'(1))));
      i_since :
      assert (phase_q == PH_BOOT || (
              (phase_q inside {PH_INIT, PH_SETTLE_IN, PH_SETTLE_OUT}) ?
               since_se == saturated(
          age_t'(count_q)
      ) : (phase_q inside {PH_LOAD, PH_CAPTURE}) ? since_se == saturated(
          age_t'(settle_q) + age_t'(count_q)
      ) : (phase_q == PH_EXIT_SETTLE) ? since_se >= saturated(
          age_t'(count_q)
      ) : (phase_q == PH_EXIT_RESET) ? since_se >= saturated(
          age_t'(settle_q) + age_t'(count_q)
      ) : (phase_q inside {PH_IDLE, PH_START}) ? since_se >= COUNT_W'(settle_q) : 1'b1));
      i_reset_edges :
      assert ((phase_q inside {PH_BOOT, PH_INIT, PH_LOAD, PH_SETTLE_IN, PH_CAPTURE, PH_SETTLE_OUT,
                               PH_EXIT_SETTLE, PH_START}) ? reset_edges_q == '0 :
              (phase_q == PH_EXIT_RESET) ? reset_edges_q == COUNT_W'(count_q) :
              (reset_edges_q == '0 || (count_q == '0 && reset_edges_q == COUNT_W'(R + 1))));
      i_boot :
      assert (boot_q == ((phase_q == PH_INIT && count_q == '0 && keyon_run_q) ||
                         (phase_q == PH_EXIT_SETTLE && count_q == '0 && !in_run_q)));
      i_rst_n_q : assert (rst_n_q == (phase_q != PH_BOOT));

      // The block against the phases, for the induction of the result task
      i_state : assert (4'(u_dut.u_ctrl.state_q) == 4'(phase_q));
      i_flags :
      assert (u_dut.u_ctrl.keyon_q == keyon_q && u_dut.u_ctrl.ate_mode_q == ate_q &&
              u_dut.u_ctrl.abort_pending_q == abort_pending_q &&
              u_dut.u_ctrl.aborted_q == aborted_q && u_dut.u_ctrl.run_q == in_run_q &&
              u_dut.u_ctrl.done_q == done_q && u_dut.u_ctrl.busy_q == busy);
      i_regs :
      assert (u_dut.u_regs.ready_q == ready_q &&
              u_dut.u_regs.shift_div_code_q == shadow_div_code_q &&
              u_dut.u_regs.se_settle_q == shadow_settle_q &&
              u_dut.u_regs.two_pulses_q == shadow_two_pulses_q &&
              u_dut.u_regs.patterns_q == PATTERN_W'(shadow_patterns_q) &&
              (u_dut.u_regs.seed_q != '0) == shadow_seed_set_q &&
              u_dut.u_regs.expect_q == shadow_expect_q &&
              u_dut.u_regs.chain_mask_q == shadow_mask_q);
      i_profile_regs :
      assert (!in_run_q || phase_q == PH_START ||
              (settle_q == shadow_settle_q && div_code_q == shadow_div_code_q &&
               two_pulses_q == shadow_two_pulses_q && patterns_q == shadow_patterns_q));
      i_timer :
      assert ((phase_q inside {PH_INIT, PH_SETTLE_IN, PH_CAPTURE, PH_SETTLE_OUT, PH_EXIT_SETTLE}) ?
              (u_dut.u_occ.timer_q == SETTLE_W'(phase_length - count_q - 1'b1) &&
               u_dut.u_occ.step_last_q == phase_last) :
              (u_dut.u_occ.timer_q == '0 && !u_dut.u_occ.step_last_q));
      i_slot :
      assert (u_dut.u_occ.div_q ==
              ((phase_q == PH_LOAD) ? (DIV_COUNT_W'(count_q) & slot_mask) : '0));
      i_shift_count :
      assert (phase_q != PH_LOAD ||
              (32'(u_dut.u_ctrl.shift_count_q) == 32'(count_q >> div_code_q) &&
               u_dut.u_ctrl.shift_last_q == (32'(count_q >> div_code_q) == N - 1)));
      i_rst_count :
      assert (phase_q != PH_EXIT_RESET || u_dut.u_ctrl.rst_count_q == RST_COUNT_W'(R - count_q));
      i_progress :
      assert (!in_run_q || phase_q == PH_START ||
              ((phase_q inside {PH_INIT, PH_LOAD, PH_SETTLE_IN, PH_CAPTURE}) ?
               u_dut.u_ctrl.progress_q == PATTERN_W'(load_q) :
               (phase_q == PH_SETTLE_OUT) ? u_dut.u_ctrl.progress_q == PATTERN_W'(load_q) + 1'b1 :
               (aborted_q || u_dut.u_ctrl.progress_q == PATTERN_W'(patterns_q))) &&
              (!(phase_q inside {PH_INIT, PH_LOAD, PH_SETTLE_IN, PH_CAPTURE}) ||
               (u_dut.u_ctrl.last_load_q == (load_q == patterns_q) &&
                u_dut.u_ctrl.unload_q == (load_q != '0))) &&
              (phase_q != PH_SETTLE_OUT ||
               (u_dut.u_ctrl.last_load_q == (load_q + 1'b1 == patterns_q) &&
                u_dut.u_ctrl.unload_q)) &&
              u_dut.u_ctrl.patterns_last_q == PATTERN_W'(patterns_q) - 1'b1);
      i_samples :
      assert (u_dut.u_misr.sample_count_q == 18'(samples_q) &&
              samples_q <= 4'(PATTERNS_MAX * N) &&
              (!in_run_q || phase_q == PH_START ||
               u_dut.u_misr.samples_expected_q == 18'(patterns_q) * 18'(N)));
      i_misr : assert (u_dut.u_misr.misr_q == ref_misr_q);
      i_pipeline :
      assert (ate_q ||
              u_dut.u_compact.so_tag_q == unload_d1_q &&
              u_dut.u_compact.line_tag_q == unload_d2_q &&
              (!unload_d1_q || u_dut.u_compact.so_q == ref_so_q) &&
              (!unload_d2_q || u_dut.u_compact.lines_q == ref_lines_q));
      i_copies_agree : assert (copies_agree);
      i_decide :
      assert (!(in_run_q && phase_q == PH_EXIT_RESET && count_q == COUNT_W'(R)) ||
              (u_dut.u_misr.copy_a_signature_q == u_dut.u_misr.misr_q &&
               u_dut.u_misr.copy_a_expect_q == u_dut.u_regs.expect_q &&
               (aborted_q || u_dut.u_misr.count_complete_q)));
      i_result :
      assert ((u_dut.u_misr.result_q == RESULT_PASS || u_dut.u_misr.result_q == RESULT_FAIL) &&
              (u_dut.u_misr.result_q == RESULT_PASS) == pass_q &&
              (!pass_q || (done_q && u_dut.u_misr.match_a && u_dut.u_misr.match_b &&
                           u_dut.u_misr.count_complete_q)) &&
              (!in_run_q || phase_q == PH_START || !pass_q));
      i_load_counts :
      assert (!in_run_q ||
              (phase_q != PH_INIT || (load_q == '0 && loads_q == '0 && shifts_q == '0)) &&
              (phase_q != PH_LOAD ||
               (loads_q == 3'(load_q) && shifts_q == COUNT_W'(count_q >> div_code_q))) &&
              (!(phase_q == PH_SETTLE_IN && count_q == '0) ||
               (loads_q == 3'(load_q) && shifts_q == COUNT_W'(N))) &&
              (!(phase_q inside {PH_SETTLE_IN, PH_CAPTURE, PH_SETTLE_OUT}) ||
               (phase_q == PH_SETTLE_IN && count_q == '0) ||
               (loads_q == 3'(load_q) + 3'd1 && shifts_q == '0)) &&
              (!(phase_q inside {PH_EXIT_SETTLE, PH_EXIT_RESET}) || aborted_q ||
               (loads_q == 3'(patterns_q) && shifts_q == COUNT_W'(N))));
      i_unloaded :
      assert (!in_run_q || phase_q == PH_START ||
              (aborted_q && phase_q inside {PH_EXIT_SETTLE, PH_EXIT_RESET}) ||
              samples_q + 4'(unload_d1_q) + 4'(unload_d2_q) == unloaded);
      i_pipe_idle :
      assert (!(phase_q inside {PH_BOOT, PH_IDLE, PH_START, PH_ATE}) ||
              (!unload_d1_q && !unload_d2_q));
      i_pipe_exit :
      assert (!(phase_q inside {PH_EXIT_SETTLE, PH_EXIT_RESET}) ||
              ((since_e0 == '0 && in_run_q || !unload_d1_q) &&
               (since_e0 <= age_t'(1) && in_run_q || !unload_d2_q)));
      i_ended : assert (!ended_q || (phase_q == PH_IDLE && count_q == '0));
      i_in_run :
      assert (!in_run_q || phase_q inside {PH_START, PH_INIT, PH_LOAD, PH_SETTLE_IN, PH_CAPTURE,
                                           PH_SETTLE_OUT, PH_EXIT_SETTLE, PH_EXIT_RESET});
      i_run_phases :
      assert (in_run_q || !(phase_q inside {PH_START, PH_INIT, PH_LOAD, PH_SETTLE_IN,
                                            PH_CAPTURE, PH_SETTLE_OUT}));

      // Loads and capture windows
      p_load_edges :
      assert (!((pre_exit || (at_e0 && !aborted_q)) && se_fell) || shifts_q == COUNT_W'(N));
      p_window_edges :
      assert (!(pre_exit && se_rose && !run_first) ||
              captures_q == (two_pulses_q ? COUNT_W'(2) : COUNT_W'(1)));
      p_loads_per_run :
      assert (!(at_e0 && !aborted_q) ||
              (se_fell && loads_q == 3'(patterns_q) && windows_q == 3'(patterns_q)));

      // MISR samples
      p_sample_tagged : assert (sample == unload_d2_q);
      p_samples_per_run :
      assert (!(run_last && in_run_q && !aborted_q) || samples_q == 4'(patterns_q) * 4'(N));

      // SE settle
      p_settle : assert (exempt || !cut_edge || settled);

      // Exit sequence
      p_reset_edges_low_se : assert (exempt || !cut_edge || cut_rst_n || !cut_se);
      p_test_mode_falls : assert (!test_mode_fell || (!cut_rst_n && reset_edges_q == COUNT_W'(R)));
      p_release : assert (!release_now || boot_q || reset_edges_q == COUNT_W'(R + 1));
      p_release_test_mode :
      assert (!release_now || boot_q || (ate_q ? test_mode_q && cut_test_mode : !test_mode_q));

      // Result
      p_result_pair : assert (lbist_result == RESULT_PASS || lbist_result == RESULT_FAIL);
      p_pass_only_complete : assert (lbist_result != RESULT_PASS || (pass_q && lbist_done));
      p_pass_both_equal :
      assert (lbist_result != RESULT_PASS ||
              (u_dut.u_misr.match_a && u_dut.u_misr.match_b && u_dut.u_misr.count_complete_q));
      p_pass_kept : assert (!(ended_q && pass_q && copies_agree) || lbist_result == RESULT_PASS);
    end
  end

  // REACHABILITY
  always_ff @(posedge clk) begin
    if (checking) begin
      c_keyon_pass : cover (ended_q && lbist_result == RESULT_PASS && keyon_run_q);
      c_software_pass :
      cover (ended_q && lbist_result == RESULT_PASS && !keyon_run_q && patterns_q == 2'd2);
      c_divider_8 :
      cover (phase_q == PH_LOAD && div_code_q == 2'd3 && count_q == 5'(N * 8 - 1) && cut_edge);
      c_fail : cover (ended_q && !aborted_q && lbist_result == RESULT_FAIL);
      c_abort_in_load : cover (abort_taken && phase_q == PH_LOAD && load_q == 2'd1);
      c_abort_in_exit : cover (abort_taken && phase_q == PH_EXIT_RESET);
      c_back_to_back : cover (ended_q && start_taken);
      c_release_ate : cover (release_now && ate_q);
      c_release_after_abort : cover (release_now && aborted_q);
    end
    if (started_q) begin
      c_reset_in_load : cover (!rst_n && rst_n_q && phase_q == PH_LOAD && load_q == 2'd1);
    end
  end

endmodule
