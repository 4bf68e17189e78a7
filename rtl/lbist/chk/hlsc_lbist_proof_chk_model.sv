// Run model of the logic BIST proof twins, kept from the pins and the accepted register writes.
module hlsc_lbist_proof_chk_model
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
    input logic                  ate_mode,
    input logic                  cut_edge,       // clock-gate enable flop
    input logic                  cut_se,

    // Phase and run
    output model_phase_e                  phase_q,
    output model_phase_e                  phase_next,
    output count_t                        count_q,          // cycle within the phase
    output count_t                        phase_length,
    output logic                          phase_last,
    output load_t                         load_q,
    output logic         [  SETTLE_W-1:0] settle_q,         // S of the current run or exit
    output logic         [DIV_CODE_W-1:0] div_code_q,
    output logic                          two_pulses_q,
    output logic         [ PATTERN_W-1:0] patterns_q,
    output logic                          in_run_q,         // a run, not a reset, owns the exit
    output logic                          aborted_q,
    output logic                          abort_pending_q,
    output logic                          keyon_run_q,
    output logic                          keyon_q,
    output logic                          ate_q,
    output logic                          done_q,
    output logic                          ended_q,          // cycle d of a run
    output logic                          ready_q,
    output age_t                          run_age_q,        // cycles since a
    output logic                          pre_exit,
    output logic                          busy,
    output logic                          run_begins,
    output logic                          run_last,

    // Register contents as the specification accepts the writes
    output logic [  SETTLE_W-1:0] shadow_settle_q,
    output logic [DIV_CODE_W-1:0] shadow_div_code_q,
    output logic                  shadow_two_pulses_q,
    output logic [ PATTERN_W-1:0] shadow_patterns_q,
    output logic                  shadow_seed_set_q,
    output logic [    MISR_W-1:0] shadow_expect_q,
    output logic [    CHAINS-1:0] shadow_mask_q,

    // Port counts of loads and capture windows
    output logic   shift_edge,
    output logic   se_changed,
    output logic   se_rose,
    output logic   se_fell,
    output logic   rst_n_q,
    output logic   at_e0,
    output logic   run_first,
    output count_t shifts_q,
    output count_t captures_q,
    output load_t  loads_q,
    output load_t  windows_q
);

  localparam int unsigned N = CHAIN_LEN;
  localparam int unsigned R = CUT_RST_CYCLES;

  logic [APB_ADDR_W-1:0] word_addr;
  logic                  run_busy;
  logic                  access;
  logic                  full_write;
  logic                  ctrl_keyed;
  logic                  start_taken;
  logic                  abort_taken;
  logic                  config_taken;
  logic [APB_ADDR_W-1:0] mask_offset;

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

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ended_q <= 1'b0;
    end else begin
      ended_q <= run_last && in_run_q;
    end
  end

  // PORT OBSERVATIONS
  logic se_q;
  logic capture_edge;

  assign shift_edge = cut_edge && cut_se;
  assign capture_edge = cut_edge && !cut_se;
  assign se_changed = cut_se != se_q;
  assign se_rose = se_changed && cut_se;
  assign se_fell = se_changed && !cut_se;

  always_ff @(posedge clk) begin
    se_q    <= cut_se;
    rst_n_q <= rst_n;
  end

  // LOADS AND CAPTURE WINDOWS OF A RUN
  assign at_e0 = phase_q == PH_EXIT_SETTLE && count_q == '0 && in_run_q;
  assign run_first = phase_q == PH_INIT && count_q == '0;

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

endmodule
