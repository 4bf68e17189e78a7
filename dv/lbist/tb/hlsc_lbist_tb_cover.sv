`timescale 1ns / 1ps

module hlsc_lbist_tb_cover
  import hlsc_lbist_tb_pkg::*;
#(
    parameter int                CHAINS               = 64,
    parameter int                CHAIN_LEN            = 128,
    parameter int                CHANNELS             = 4,
    parameter int                PRPG_W               = 32,
    parameter int                CUT_RST_CYCLES       = 16,
    parameter int                SE_SETTLE_MIN        = 1,
    parameter logic [      31:0] KEYON_SEED           = 32'h2545_F491,
    parameter int                KEYON_PATTERNS       = 4096,
    parameter int                KEYON_SHIFT_DIV      = 2,
    parameter int                KEYON_SE_SETTLE      = 2,
    parameter int                KEYON_CAPTURE_PULSES = 2,
    parameter logic [CHAINS-1:0] KEYON_CHAIN_MASK     = '0
) (
    input logic              clk,
    input logic              rst_n,
    input logic              keyon_en,
    input logic              apb_psel,
    input logic              apb_penable,
    input logic              apb_pwrite,
    input logic [      11:0] apb_paddr,
    input logic [      31:0] apb_pwdata,
    input logic [       3:0] apb_pstrb,
    input logic [      31:0] apb_prdata,
    input logic              apb_pready,
    input logic              apb_pslverr,
    input logic              lbist_done,
    input logic [       1:0] lbist_result,
    input logic              ate_mode,
    input logic              ate_bypass,
    input logic              ate_se,
    input logic              cut_clk,
    input logic              cut_se,
    input logic [CHAINS-1:0] cut_so
);

  localparam int MASK_WORDS = (CHAINS + 31) / 32;
  localparam int WINDOW_CYCLES = CHAINS / CHANNELS + PRPG_W / CHANNELS + CHAIN_LEN;
  localparam logic [15:0] KEY = 16'hB157;

  // RUN SCHEDULE
  // The phase of every cycle follows from the first cycle a of the run and the profile that
  // the run took, as the run timing of the specification gives it.
  longint                   now = 0;
  bit                       run_on;
  bit                       run_keyon;
  bit                       run_aborted;
  bit                       run_so_zero;  // cut_so stayed 0 so far
  longint                   run_a;
  longint                   run_e0;
  int unsigned              run_div;
  int unsigned              run_settle;
  int unsigned              run_pulses;
  int unsigned              run_patterns;
  bit                       reset_exit_on;
  longint                   reset_exit_end;  // cycle in which cut_rst_n rises

  // Latched pins and registers as written with success
  logic                     prev_rst_n = 1'b0;
  logic                     prev_done = 1'b0;
  logic                     prev_ate_se = 1'b0;
  bit                       keyon_latched;
  bit                       mode_latched;
  bit                       bypass_latched;
  int unsigned              cfg_div;
  int unsigned              cfg_settle;
  int unsigned              cfg_pulses;
  int unsigned              cfg_patterns;
  logic        [      31:0] cfg_seed;
  logic        [CHAINS-1:0] cfg_mask;
  int unsigned              window_length;
  bit                       compressed_shifted;
  bit                       bypass_shifted;

  function automatic longint run_d();
    return run_e0 + run_settle + CUT_RST_CYCLES + 1;
  endfunction

  function automatic phase_e phase_of(input longint n);
    longint period;
    longint offset;
    longint shift_cycles;
    if (!run_on || n < run_a - 1 || n >= run_d()) return PHASE_IDLE;
    if (n >= run_e0) return n < run_e0 + run_settle ? PHASE_EXIT_SETTLE : PHASE_EXIT_RESET;
    if (n < run_a + run_settle) return PHASE_INIT;
    shift_cycles = CHAIN_LEN * run_div;
    period = shift_cycles + 2 * run_settle + run_pulses;
    offset = (n - run_a - run_settle) % period;
    if (offset < shift_cycles) return PHASE_LOAD;
    if (offset >= shift_cycles + run_settle && offset < shift_cycles + run_settle + run_pulses)
      return PHASE_CAPTURE;
    return PHASE_SETTLE;
  endfunction

  // APB ACCESS OF THIS CYCLE
  logic   [11:0] word_addr;
  logic          access;
  logic          written;
  logic          refused;
  logic          full_strobes;
  logic          key_ok;
  logic          mapped;
  logic          read_only;
  logic          profile_reg;
  logic          busy;
  phase_e        phase_now;

  always_comb begin
    word_addr = {apb_paddr[11:2], 2'b00};
    access = apb_psel && apb_penable && apb_pready === 1'b1;
    written = access && apb_pwrite && apb_pslverr === 1'b0;
    refused = access && apb_pslverr === 1'b1;
    full_strobes = apb_pstrb == 4'hF;
    key_ok = apb_pwdata[31:16] == KEY;
    read_only = word_addr inside {REG_ID, REG_GEOMETRY, REG_WIDTHS, REG_STATUS, REG_SIGNATURE,
                                  REG_PROGRESS};
    profile_reg = word_addr inside {REG_CONFIG, REG_PATTERNS, REG_SEED, REG_EXPECT} ||
        (word_addr >= REG_CHAIN_MASK && word_addr < REG_CHAIN_MASK + 12'(4 * MASK_WORDS));
    mapped = read_only || profile_reg || word_addr inside {REG_CTRL, REG_IRQ_STATUS,
                                                          REG_IRQ_ENABLE};
    busy = run_on || reset_exit_on;
    phase_now = phase_of(now);
  end

  // Refused accesses by the case of the error table that refused them
  logic ctrl_write;
  logic start_write;
  logic abort_write;
  logic err_strobe;
  logic err_unmapped;
  logic err_read_only;
  logic err_key;
  logic err_both;
  logic err_neither;
  logic err_start_busy;
  logic err_start_ate;
  logic err_start_rule;
  logic err_abort;
  logic err_config_busy;

  always_comb begin
    ctrl_write = apb_pwrite && word_addr == REG_CTRL && full_strobes;
    start_write = ctrl_write && key_ok && apb_pwdata[1:0] == 2'b01;
    abort_write = ctrl_write && key_ok && apb_pwdata[1:0] == 2'b10;
    err_strobe = refused && apb_pwrite && !full_strobes;
    err_unmapped = refused && full_strobes && !mapped;
    err_read_only = refused && apb_pwrite && full_strobes && read_only;
    err_key = refused && ctrl_write && !key_ok;
    err_both = refused && ctrl_write && key_ok && apb_pwdata[1:0] == 2'b11;
    err_neither = refused && ctrl_write && key_ok && apb_pwdata[1:0] == 2'b00;
    err_start_busy = refused && start_write && busy;
    err_start_ate = refused && start_write && !busy && mode_latched;
    err_start_rule = refused && start_write && !busy && !mode_latched;
    err_abort = refused && abort_write;
    err_config_busy = refused && apb_pwrite && full_strobes && profile_reg && busy;
  end

  // TRACKING
  always @(posedge clk) begin
    now <= now + 1;
    prev_rst_n <= rst_n;
    prev_done <= lbist_done;
    prev_ate_se <= ate_se;

    if (!rst_n) begin
      keyon_latched <= keyon_en;
      mode_latched <= ate_mode;
      bypass_latched <= ate_bypass;
      run_on <= 1'b0;
      reset_exit_on <= 1'b0;
      cfg_div <= KEYON_SHIFT_DIV;
      cfg_settle <= KEYON_SE_SETTLE;
      cfg_pulses <= KEYON_CAPTURE_PULSES;
      cfg_patterns <= KEYON_PATTERNS;
      cfg_seed <= KEYON_SEED;
      cfg_mask <= KEYON_CHAIN_MASK;
      window_length <= 0;
      compressed_shifted <= 1'b0;
      bypass_shifted <= 1'b0;
    end else begin
      // Reset release, key-on run or exit sequence
      if (!prev_rst_n) begin
        if (keyon_latched && !mode_latched) begin
          run_on <= 1'b1;
          run_keyon <= 1'b1;
          run_aborted <= 1'b0;
          run_so_zero <= 1'b1;
          run_a <= now + 1;
          run_div <= cfg_div;
          run_settle <= cfg_settle;
          run_pulses <= cfg_pulses;
          run_patterns <= cfg_patterns;
          run_e0 <= now + 1 + cfg_settle +
              longint'(cfg_patterns) * (CHAIN_LEN * cfg_div + 2 * cfg_settle + cfg_pulses) +
              CHAIN_LEN * cfg_div;
        end else begin
          reset_exit_on  <= 1'b1;
          reset_exit_end <= now + cfg_settle + CUT_RST_CYCLES + 2;
        end
      end
      if (reset_exit_on && now + 1 >= reset_exit_end) reset_exit_on <= 1'b0;

      // Register writes taken
      if (written) begin
        case (word_addr)
          REG_CONFIG: begin
            cfg_div <= 1 << apb_pwdata[1:0];
            cfg_settle <= apb_pwdata[7:4];
            cfg_pulses <= apb_pwdata[8] ? 2 : 1;
          end
          REG_PATTERNS: cfg_patterns <= apb_pwdata[15:0];
          REG_SEED: cfg_seed <= apb_pwdata;
          default: begin
            if (profile_reg && word_addr >= REG_CHAIN_MASK)
              cfg_mask[32*((word_addr-REG_CHAIN_MASK)>>2)+:32] <= apb_pwdata;
          end
        endcase
      end

      // Software start and abort
      if (written && start_write) begin
        run_on <= 1'b1;
        run_keyon <= 1'b0;
        run_aborted <= 1'b0;
        run_so_zero <= 1'b1;
        run_a <= now + 2;
        run_div <= cfg_div;
        run_settle <= cfg_settle;
        run_pulses <= cfg_pulses;
        run_patterns <= cfg_patterns;
        run_e0 <= now + 2 + cfg_settle +
            longint'(cfg_patterns) * (CHAIN_LEN * cfg_div + 2 * cfg_settle + cfg_pulses) +
            CHAIN_LEN * cfg_div;
      end
      if (written && abort_write && run_on) begin
        run_aborted <= 1'b1;
        if (now + 2 < run_e0) run_e0 <= now + 2;
      end

      if (run_on && cut_so != '0) run_so_zero <= 1'b0;
      if (run_on && lbist_done && !prev_done) run_on <= 1'b0;

      // Compressed load windows
      if (ate_se) window_length <= window_length + 1;
      else window_length <= 0;
    end
  end

  always @(posedge cut_clk) begin
    if (rst_n && mode_latched && cut_se) begin
      if (bypass_latched) bypass_shifted <= 1'b1;
      else compressed_shifted <= 1'b1;
    end
  end

  // EVENTS
  logic reset_edge;
  logic done_rise;
  logic completed;
  logic abort_taken;
  logic pin_differs;
  logic status_read;
  logic window_cut;
  int   unencodable;

  always_comb begin
    reset_edge = !rst_n && prev_rst_n;
    done_rise = lbist_done && !prev_done;
    completed = done_rise && run_on && !run_aborted;
    abort_taken = written && abort_write && run_on;
    pin_differs = rst_n && prev_rst_n && (ate_mode != mode_latched || ate_bypass != bypass_latched);
    status_read = access && !apb_pwrite && apb_pslverr === 1'b0 && word_addr == REG_STATUS;
    window_cut = rst_n && mode_latched && !bypass_latched && prev_ate_se && !ate_se &&
        window_length > 0 && window_length < WINDOW_CYCLES;
  end

  always @(posedge clk) unencodable <= lbist_ref_ate_unencodable();

  // PROFILES OF COMPLETED RUNS
  c_div1 :
  cover property (@(posedge clk) completed && run_div == 1);
  c_div2 :
  cover property (@(posedge clk) completed && run_div == 2);
  c_div4 :
  cover property (@(posedge clk) completed && run_div == 4);
  c_div8 :
  cover property (@(posedge clk) completed && run_div == 8);
  c_capture_1 :
  cover property (@(posedge clk) completed && run_pulses == 1);
  c_capture_2 :
  cover property (@(posedge clk) completed && run_pulses == 2);
  c_settle_1 :
  cover property (@(posedge clk) completed && run_settle == 1);
  c_settle_15 :
  cover property (@(posedge clk) completed && run_settle == 15);
  c_patterns_1 :
  cover property (@(posedge clk) completed && run_patterns == 1);
  c_keyon_done :
  cover property (@(posedge clk) completed && run_keyon);

  // ABORT AND RESET IN EVERY PHASE
  c_abort_init :
  cover property (@(posedge clk) abort_taken && phase_now == PHASE_INIT);
  c_abort_load :
  cover property (@(posedge clk) abort_taken && phase_now == PHASE_LOAD);
  c_abort_settle :
  cover property (@(posedge clk) abort_taken && phase_now == PHASE_SETTLE);
  c_abort_capture :
  cover property (@(posedge clk) abort_taken && phase_now == PHASE_CAPTURE);
  c_abort_exit_settle :
  cover property (@(posedge clk) abort_taken && phase_now == PHASE_EXIT_SETTLE);
  c_abort_exit_reset :
  cover property (@(posedge clk) abort_taken && phase_now == PHASE_EXIT_RESET);
  c_reset_init :
  cover property (@(posedge clk) reset_edge && phase_now == PHASE_INIT);
  c_reset_load :
  cover property (@(posedge clk) reset_edge && phase_now == PHASE_LOAD);
  c_reset_settle :
  cover property (@(posedge clk) reset_edge && phase_now == PHASE_SETTLE);
  c_reset_capture :
  cover property (@(posedge clk) reset_edge && phase_now == PHASE_CAPTURE);
  c_reset_exit_settle :
  cover property (@(posedge clk) reset_edge && phase_now == PHASE_EXIT_SETTLE);
  c_reset_exit_reset :
  cover property (@(posedge clk) reset_edge && phase_now == PHASE_EXIT_RESET);

  // ERROR TABLE
  c_err_strobe :
  cover property (@(posedge clk) err_strobe);
  c_err_unmapped :
  cover property (@(posedge clk) err_unmapped);
  c_err_read_only :
  cover property (@(posedge clk) err_read_only);
  c_err_key :
  cover property (@(posedge clk) err_key);
  c_err_both :
  cover property (@(posedge clk) err_both);
  c_err_neither :
  cover property (@(posedge clk) err_neither);
  c_err_start_busy :
  cover property (@(posedge clk) err_start_busy);
  c_err_start_ate :
  cover property (@(posedge clk) err_start_ate);
  c_err_patterns_zero :
  cover property (@(posedge clk) err_start_rule && cfg_patterns == 0);
  c_err_seed_zero :
  cover property (@(posedge clk) err_start_rule && cfg_seed[PRPG_W-1:0] == '0);
  c_err_settle_low :
  cover property (@(posedge clk) err_start_rule && cfg_settle < SE_SETTLE_MIN);
  c_err_all_masked :
  cover property (@(posedge clk) err_start_rule && &cfg_mask);
  c_err_abort_idle :
  cover property (@(posedge clk) err_abort && !busy);
  c_err_abort_last :
  cover property (@(posedge clk) err_abort && run_on && now == run_d() - 1);
  c_err_abort_reset_exit :
  cover property (@(posedge clk) err_abort && reset_exit_on);
  c_err_config_busy :
  cover property (@(posedge clk) err_config_busy);

  // TESTER
  c_ate_compressed_shift :
  cover property (@(posedge clk) compressed_shifted);
  c_ate_bypass_shift :
  cover property (@(posedge clk) bypass_shifted);
  c_ate_window_cut :
  cover property (@(posedge clk) window_cut);
  c_ate_unencodable :
  cover property (@(posedge clk) unencodable > 0);
  c_pin_alarm_mission :
  cover property (@(posedge clk) pin_differs && !mode_latched && !run_on);
  c_pin_alarm_run :
  cover property (@(posedge clk) pin_differs && run_on);

  // OUTCOMES
  c_result_pass :
  cover property (@(posedge clk) done_rise && lbist_result == RESULT_PASS);
  c_result_fail :
  cover property (@(posedge clk) done_rise && lbist_result == RESULT_FAIL);
  c_cause_disagree :
  cover property (@(posedge clk) status_read && apb_prdata[1] && apb_prdata[6:4] == CAUSE_DISAGREE);
  c_cause_mismatch :
  cover property (@(posedge clk) status_read && apb_prdata[1] && apb_prdata[6:4] == CAUSE_MISMATCH);
  c_dead_cut :
  cover property (@(posedge clk) completed && run_so_zero && lbist_result == RESULT_FAIL);

  // PHASE CROSS-CHECK
  // A STATUS read during a run must show the phase that the schedule gives, or the phase
  // points above would be counted in the wrong place.
  always @(posedge clk) begin
    if (status_read && run_on && phase_now != PHASE_IDLE)
      if (apb_prdata[14:12] != 3'(phase_now))
        $error(
            "cover schedule: STATUS.PHASE %0d in cycle %0d, %0d expected",
            apb_prdata[14:12],
            now,
            phase_now
        );
  end

endmodule
