// Scan protocol at the CUT ports, against a schedule taken from the ports and register writes.
module hlsc_lbist_scan_chk
  import hlsc_lbist_pkg::*;
#(
    parameter int unsigned CHAINS               = 64,
    parameter int unsigned CHAIN_LEN            = 128,
    parameter int unsigned CHANNELS             = 4,
    parameter int unsigned PRPG_W               = 32,
    parameter int unsigned SE_SETTLE_MIN        = 1,
    parameter int unsigned CUT_RST_CYCLES       = 16,
    parameter int unsigned KEYON_PATTERNS       = 4096,
    parameter int unsigned KEYON_SHIFT_DIV      = 2,
    parameter int unsigned KEYON_SE_SETTLE      = 2,
    parameter int unsigned KEYON_CAPTURE_PULSES = 2
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  keyon_en,
    input logic                  apb_psel,
    input logic                  apb_penable,
    input logic                  apb_pwrite,
    input logic [APB_ADDR_W-1:2] apb_word_addr,
    input logic [APB_DATA_W-1:0] apb_pwdata,
    input logic                  apb_pready,
    input logic                  apb_pslverr,
    input logic                  lbist_done,
    input logic [           1:0] lbist_result,
    input logic                  ate_mode,
    input logic                  ate_bypass,
    input logic                  ate_se,
    input logic                  ate_capture,
    input logic [  CHANNELS-1:0] ate_si,
    input logic [  CHANNELS-1:0] ate_so,
    input logic                  cut_clk,
    input logic                  cut_se,
    input logic                  cut_test_mode,
    input logic                  cut_rst_n
);

  localparam int unsigned COUNT_W = 16;
  localparam int unsigned LOAD_W = PATTERN_W + 1;
  localparam int unsigned STAMP_W = 32;
  localparam logic [COUNT_W-1:0] LOAD_CYCLES_MAX = COUNT_W'(MAX_CHAIN_LEN * 8);
  localparam int unsigned WINDOW_LEAD = CHAINS / CHANNELS + PRPG_W / CHANNELS;

  typedef enum logic [3:0] {
    CUT_RESET,
    CUT_IDLE,
    CUT_INIT,
    CUT_SETTLE_LOAD,
    CUT_LOAD,
    CUT_SETTLE_CAPTURE,
    CUT_CAPTURE,
    CUT_EXIT_SETTLE,
    CUT_EXIT_RESET,
    CUT_EXIT_LAST,
    CUT_ATE
  } cut_phase_e;

  // CUT EDGES
  // A CUT edge at E(n) stamps the cycle count of cycle n, so the stamp is read one cycle
  // later. Everything below therefore judges the cycle before the current one, from copies
  // of the ports taken at its edge.
  logic [STAMP_W-1:0] cycle_count;
  logic [STAMP_W-1:0] cycle_count_q;
  logic [STAMP_W-1:0] edge_stamp;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle_count <= '0;
    end else begin
      cycle_count <= cycle_count + 1'b1;
    end
    cycle_count_q <= cycle_count;
  end

  always_ff @(posedge cut_clk) begin
    edge_stamp <= cycle_count;
  end

  // PORTS OF THE JUDGED CYCLE
  logic                  seen_rst_n;
  logic                  seen_keyon_en;
  logic                  seen_ate_mode;
  logic                  seen_ate_bypass;
  logic                  seen_ate_pins;
  logic [           2:0] seen_ate_se;  // judged cycle and the two before it
  logic [           2:0] seen_ate_capture;
  logic                  seen_se;
  logic                  seen_se_before;
  logic                  seen_test_mode;
  logic                  seen_cut_rst_n;
  logic                  seen_cut_rst_n_before;
  logic                  seen_done;
  logic [           1:0] seen_result;
  logic                  seen_write;
  logic [APB_ADDR_W-1:2] seen_addr;
  logic [APB_DATA_W-1:0] seen_wdata;
  logic [  CHANNELS-1:0] seen_ate_so;

  always_ff @(posedge clk) begin
    seen_rst_n            <= rst_n;
    seen_keyon_en         <= keyon_en;
    seen_ate_mode         <= ate_mode;
    seen_ate_bypass       <= ate_bypass;
    seen_ate_pins         <= ate_mode || ate_bypass || ate_se || ate_capture || (|ate_si);
    seen_ate_se           <= {seen_ate_se[1:0], ate_se};
    seen_ate_capture      <= {seen_ate_capture[1:0], ate_capture};
    seen_se               <= cut_se;
    seen_se_before        <= seen_se;
    seen_test_mode        <= cut_test_mode;
    seen_cut_rst_n        <= cut_rst_n;
    seen_cut_rst_n_before <= seen_cut_rst_n;
    seen_done             <= lbist_done;
    seen_result           <= lbist_result;
    seen_write            <= apb_psel && apb_penable && apb_pwrite && apb_pready && !apb_pslverr;
    seen_addr             <= apb_word_addr;
    seen_wdata            <= apb_pwdata;
    seen_ate_so           <= ate_so;
  end

  logic seen_edge;
  logic seen_shift_edge;
  logic seen_capture_edge;
  logic se_changed;
  logic cut_rst_rose;
  logic write_config;
  logic write_patterns;
  logic start_taken;
  logic abort_taken;

  assign seen_edge = edge_stamp === cycle_count_q;
  assign seen_shift_edge = seen_edge && seen_se;
  assign seen_capture_edge = seen_edge && !seen_se;
  assign se_changed = seen_se != seen_se_before;
  assign cut_rst_rose = seen_cut_rst_n && !seen_cut_rst_n_before;

  assign write_config = seen_write && seen_addr == REG_CONFIG[APB_ADDR_W-1:2];
  assign write_patterns = seen_write && seen_addr == REG_PATTERNS[APB_ADDR_W-1:2];
  assign start_taken = seen_write && seen_addr == REG_CTRL[APB_ADDR_W-1:2] &&
      seen_wdata[CTRL_START];
  assign abort_taken = seen_write && seen_addr == REG_CTRL[APB_ADDR_W-1:2] &&
      seen_wdata[CTRL_ABORT];

  // REGISTERED PROFILE
  // Writes to CONFIG and PATTERNS are refused while a run is under way, so the values
  // tracked here are those that the next start takes.
  logic [ SETTLE_W-1:0] config_settle;
  logic [          3:0] config_div;
  logic [          1:0] config_pulses;
  logic [PATTERN_W-1:0] config_patterns;

  always_ff @(posedge clk) begin
    if (!seen_rst_n) begin
      config_settle   <= SETTLE_W'(KEYON_SE_SETTLE);
      config_div      <= 4'(KEYON_SHIFT_DIV);
      config_pulses   <= 2'(KEYON_CAPTURE_PULSES);
      config_patterns <= PATTERN_W'(KEYON_PATTERNS);
    end else begin
      if (write_config) begin
        config_settle <= seen_wdata[CONFIG_SETTLE_LSB+:SETTLE_W];
        config_div    <= 4'd1 << seen_wdata[CONFIG_DIV_LSB+:DIV_CODE_W];
        config_pulses <= seen_wdata[CONFIG_TWO_PULSES] ? 2'd2 : 2'd1;
      end
      if (write_patterns) begin
        config_patterns <= seen_wdata[PATTERN_W-1:0];
      end
    end
  end

  // EXPECTED SCHEDULE
  // The schedule is known once the model has taken a reset cycle from the port copies, which
  // hold a sample from the first edge on. Both flags start from their declared values
  // because a random start state must not arm the checks.
  /* verilator lint_off PROCASSINIT */
  logic copies_valid = 1'b0;
  logic armed = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    copies_valid <= 1'b1;
    if (copies_valid && !seen_rst_n) begin
      armed <= 1'b1;
    end
  end

  cut_phase_e                 phase;
  logic       [  COUNT_W-1:0] phase_count;
  logic       [   LOAD_W-1:0] load_index;
  logic       [ SETTLE_W-1:0] run_settle;
  logic       [          3:0] run_div;
  logic       [          1:0] run_pulses;
  logic       [PATTERN_W-1:0] run_patterns;
  logic                       mission;
  logic                       bypass;
  logic                       keyon_latched;
  logic                       abort_pending;
  logic                       run_aborted;
  logic                       reset_exit;
  logic                       done_expected;

  logic                       in_run;
  logic                       phase_last;
  logic       [  COUNT_W-1:0] load_cycles;

  assign load_cycles = COUNT_W'(CHAIN_LEN) * COUNT_W'(run_div);
  assign in_run = phase inside {CUT_INIT, CUT_SETTLE_LOAD, CUT_LOAD, CUT_SETTLE_CAPTURE, CUT_CAPTURE};

  always_comb begin
    case (phase)
      CUT_SETTLE_LOAD, CUT_SETTLE_CAPTURE, CUT_EXIT_SETTLE:
      phase_last = phase_count == COUNT_W'(run_settle) - 1'b1;
      CUT_LOAD: phase_last = phase_count == load_cycles - 1'b1;
      CUT_CAPTURE: phase_last = phase_count == COUNT_W'(run_pulses) - 1'b1;
      CUT_EXIT_RESET: phase_last = phase_count == COUNT_W'(CUT_RST_CYCLES) - 1'b1;
      default: phase_last = 1'b1;
    endcase
  end

  logic expect_edge;
  logic expect_se;
  logic expect_test_mode;
  logic expect_cut_rst_n;

  always_comb begin
    expect_edge      = 1'b0;
    expect_se        = 1'b0;
    expect_test_mode = 1'b1;
    expect_cut_rst_n = 1'b1;
    case (phase)
      CUT_RESET: begin
        expect_edge      = 1'b1;
        expect_cut_rst_n = 1'b0;
      end
      CUT_IDLE, CUT_INIT: begin
        expect_edge      = 1'b1;
        expect_test_mode = 1'b0;
      end
      CUT_SETTLE_LOAD: expect_se = 1'b1;
      CUT_LOAD: begin
        expect_se   = 1'b1;
        expect_edge = (phase_count & COUNT_W'(run_div - 1'b1)) == COUNT_W'(run_div - 1'b1);
      end
      CUT_CAPTURE:     expect_edge = 1'b1;
      CUT_EXIT_SETTLE: expect_cut_rst_n = !reset_exit;
      CUT_EXIT_RESET: begin
        expect_edge      = 1'b1;
        expect_cut_rst_n = 1'b0;
      end
      CUT_EXIT_LAST: begin
        expect_edge      = 1'b1;
        expect_cut_rst_n = 1'b0;
        expect_test_mode = !mission;
      end
      default:         ;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!seen_rst_n) begin
      phase         <= CUT_RESET;
      phase_count   <= '0;
      keyon_latched <= seen_keyon_en;
      mission       <= !seen_ate_mode;
      bypass        <= seen_ate_mode && seen_ate_bypass;
      abort_pending <= 1'b0;
      run_aborted   <= 1'b0;
      reset_exit    <= 1'b0;
      done_expected <= 1'b0;
      run_settle    <= config_settle;
    end else begin
      phase_count   <= phase_last ? '0 : phase_count + 1'b1;
      abort_pending <= abort_taken && in_run;

      if (phase == CUT_RESET) begin
        // Key-on init is the first cycle after reset, else the exit sequence follows it.
        run_aborted <= 1'b0;
        run_settle  <= config_settle;
        if (keyon_latched && mission) begin
          phase        <= CUT_SETTLE_LOAD;
          load_index   <= '0;
          run_div      <= config_div;
          run_pulses   <= config_pulses;
          run_patterns <= config_patterns;
          reset_exit   <= 1'b0;
        end else begin
          phase      <= CUT_EXIT_SETTLE;
          reset_exit <= 1'b1;
        end
        phase_count <= '0;
      end else if (abort_pending && in_run) begin
        phase       <= CUT_EXIT_SETTLE;
        phase_count <= '0;
        run_aborted <= 1'b1;
        reset_exit  <= 1'b0;
      end else if (phase_last) begin
        case (phase)
          CUT_EXIT_LAST: begin
            if (!reset_exit) begin
              done_expected <= 1'b1;
            end
            phase <= mission ? CUT_IDLE : CUT_ATE;
          end
          CUT_IDLE: begin
            if (start_taken) begin
              phase        <= CUT_INIT;
              run_aborted  <= 1'b0;
              run_settle   <= config_settle;
              run_div      <= config_div;
              run_pulses   <= config_pulses;
              run_patterns <= config_patterns;
            end
          end
          CUT_INIT: begin
            phase         <= CUT_SETTLE_LOAD;
            load_index    <= '0;
            reset_exit    <= 1'b0;
            done_expected <= 1'b0;
          end
          CUT_SETTLE_LOAD:    phase <= CUT_LOAD;
          CUT_LOAD: begin
            if (load_index == LOAD_W'(run_patterns)) begin
              phase <= CUT_EXIT_SETTLE;
            end else begin
              phase <= CUT_SETTLE_CAPTURE;
            end
          end
          CUT_SETTLE_CAPTURE: phase <= CUT_CAPTURE;
          CUT_CAPTURE: begin
            phase      <= CUT_SETTLE_LOAD;
            load_index <= load_index + 1'b1;
          end
          CUT_EXIT_SETTLE:    phase <= CUT_EXIT_RESET;
          CUT_EXIT_RESET:     phase <= CUT_EXIT_LAST;
          default:            ;
        endcase
      end
    end
  end

  // OBSERVED COUNTS
  // Taken from the ports alone: cycles since the latest SE change and since the latest shift
  // edge, edges since SE last rose or fell, loads and capture windows of the current run,
  // and settled edges of the current CUT reset pulse. Each holds the value of the judged cycle.
  logic [COUNT_W-1:0] since_se_change;
  logic [COUNT_W-1:0] since_se_change_q;
  logic [COUNT_W-1:0] since_shift_q;
  logic [COUNT_W-1:0] interval_shifts;
  logic [COUNT_W-1:0] interval_shifts_q;
  logic [COUNT_W-1:0] interval_captures;
  logic [COUNT_W-1:0] interval_captures_q;
  logic [ LOAD_W-1:0] loads_seen;
  logic [ LOAD_W-1:0] loads_seen_q;
  logic [ LOAD_W-1:0] windows_seen;
  logic [ LOAD_W-1:0] windows_seen_q;
  logic [        8:0] reset_edges;
  logic [        8:0] reset_edges_q;
  logic               se_rose;
  logic               se_fell;
  logic               exempt;
  logic               between_runs;
  logic               settled;
  logic               run_schedule;
  logic               run_exit_start;
  logic               keyon_release;

  assign se_rose = se_changed && seen_se;
  assign se_fell = se_changed && !seen_se;
  assign exempt = !armed || !seen_rst_n || phase == CUT_RESET;

  // Reset changes SE, so every reset cycle counts as a change.
  assign since_se_change = (se_changed || exempt) ? '0 :
      (since_se_change_q == LOAD_CYCLES_MAX) ? since_se_change_q : since_se_change_q + 1'b1;
  assign settled = since_se_change >= COUNT_W'(run_settle);

  // Free-running edges between runs belong to no load or window.
  assign between_runs = exempt || phase inside {CUT_IDLE, CUT_INIT, CUT_ATE};
  assign interval_shifts = between_runs ? '0 :
      (se_changed ? '0 : interval_shifts_q) + COUNT_W'(seen_shift_edge);
  assign interval_captures = between_runs ? '0 :
      (se_changed ? '0 : interval_captures_q) + COUNT_W'(seen_capture_edge);
  assign loads_seen = loads_seen_q + LOAD_W'(se_fell && interval_shifts_q != '0);
  assign windows_seen = windows_seen_q + LOAD_W'(se_rose && interval_captures_q != '0);

  assign reset_edges = (seen_cut_rst_n || exempt) ? '0 :
      reset_edges_q + 9'(seen_edge && !seen_se && settled && reset_edges_q != '1);

  // The run's own schedule, up to the first cycle of its exit sequence, and that cycle of a
  // run that was not aborted
  assign run_exit_start = phase == CUT_EXIT_SETTLE && phase_count == '0 && !reset_exit &&
      !run_aborted;
  assign run_schedule = phase inside {CUT_SETTLE_LOAD, CUT_LOAD, CUT_SETTLE_CAPTURE, CUT_CAPTURE} ||
      run_exit_start;

  // A key-on run releases the CUT reset at its init, with no exit sequence before it.
  assign keyon_release = phase == CUT_SETTLE_LOAD && load_index == '0 && phase_count == '0;

  // COMPRESSED WINDOW
  // Cycles for which the tester has held ate_se high, up to two cycles before the judged one.
  // Shift edge s of a window falls when that run is WINDOW_LEAD + 1 + s long.
  logic [COUNT_W-1:0] tester_se_run;
  logic [COUNT_W-1:0] tester_se_run_q;
  logic               window_shift_expected;

  assign tester_se_run = !seen_ate_se[2] ? '0 :
      (tester_se_run_q == LOAD_CYCLES_MAX) ? tester_se_run_q : tester_se_run_q + 1'b1;
  assign window_shift_expected = tester_se_run > COUNT_W'(WINDOW_LEAD) &&
      tester_se_run <= COUNT_W'(WINDOW_LEAD + CHAIN_LEN);

  always_ff @(posedge clk) begin
    since_se_change_q <= since_se_change;
    if (exempt || seen_shift_edge) begin
      since_shift_q <= COUNT_W'(1);
    end else if (since_shift_q != LOAD_CYCLES_MAX) begin
      since_shift_q <= since_shift_q + 1'b1;
    end
    tester_se_run_q     <= tester_se_run;
    interval_shifts_q   <= interval_shifts;
    interval_captures_q <= interval_captures;
    reset_edges_q       <= reset_edges;
    if (between_runs) begin
      loads_seen_q   <= '0;
      windows_seen_q <= '0;
    end else begin
      loads_seen_q   <= loads_seen;
      windows_seen_q <= windows_seen;
    end
  end

  // ASSERTIONS
  // Reset values hold from the first reset edge. The first cycle with rst_n low still shows
  // the flops of the cycle before it, so it is judged by neither schedule.
  logic judged;
  assign judged = armed && (seen_rst_n || phase == CUT_RESET);

  // SE settle, for the block's own schedule (the tester times its own pulses in an ATE state)
  a_no_edge_while_se_settles :
  assert property (@(posedge clk) !exempt && phase != CUT_ATE && seen_edge |-> settled);

  // Cycle by cycle schedule in the mission state and in every exit sequence
  a_edge_as_scheduled :
  assert property (@(posedge clk) judged && phase != CUT_ATE |-> seen_edge == expect_edge);

  a_se_as_scheduled :
  assert property (@(posedge clk) judged && phase != CUT_ATE |-> seen_se == expect_se);

  a_test_mode_as_scheduled :
  assert property (@(posedge clk) judged |-> seen_test_mode == expect_test_mode);

  a_cut_reset_as_scheduled :
  assert property (@(posedge clk) judged |-> seen_cut_rst_n == expect_cut_rst_n);

  a_ate_pins_ignored_in_mission :
  assert property (@(posedge clk)
    judged && mission && seen_ate_pins |-> seen_edge == expect_edge && seen_se == expect_se);

  a_ate_so_quiet_in_mission :
  assert property (@(posedge clk) judged && mission |-> seen_ate_so == '0);

  // The tester's commands reach the CUT two cycles later, and nothing else moves it.
  a_ate_se_follows_tester :
  assert property (@(posedge clk) judged && phase == CUT_ATE |-> seen_se == seen_ate_se[2]);

  // In bypass ate_capture requests every edge, a shift with ate_se high or a capture without
  a_bypass_edge_on_request :
  assert property (@(posedge clk)
    judged && phase == CUT_ATE && bypass |-> seen_edge == seen_ate_capture[2]);

  // Compressed windows shift on their own, and ate_capture counts only with ate_se low
  a_window_shifts_as_scheduled :
  assert property (@(posedge clk)
    judged && phase == CUT_ATE && !bypass |-> seen_shift_edge == window_shift_expected);

  a_capture_on_request :
  assert property (@(posedge clk)
    judged && phase == CUT_ATE && !bypass |->
      seen_capture_edge == (seen_ate_capture[2] && !seen_ate_se[2]));

  // The tester keeps the clock stopped while cut_se settles, and a window leaves its mask and
  // fill cycles before the first shift
  a_ate_no_edge_while_se_settles :
  assert property (@(posedge clk)
    judged && phase == CUT_ATE && seen_edge |-> since_se_change >= COUNT_W'(SE_SETTLE_MIN));

  // Loads and capture windows of a run
  a_shift_edges_apart :
  assert property (@(posedge clk)
    judged && run_schedule && seen_shift_edge && !se_changed && interval_shifts_q != '0 |->
      since_shift_q == COUNT_W'(run_div));

  a_first_shift_after_settle :
  assert property (@(posedge clk)
    judged && run_schedule && seen_shift_edge && (se_changed || interval_shifts_q == '0) |->
      since_se_change == COUNT_W'(run_settle) + COUNT_W'(run_div) - 1'b1);

  a_chain_len_edges_per_load :
  assert property (@(posedge clk)
    judged && run_schedule && se_fell |-> interval_shifts_q == COUNT_W'(CHAIN_LEN));

  a_pulses_per_window :
  assert property (@(posedge clk)
    judged && run_schedule && se_rose && load_index != '0 |->
      interval_captures_q == COUNT_W'(run_pulses));

  a_loads_and_windows_per_run :
  assert property (@(posedge clk)
    judged && run_exit_start |->
      loads_seen == LOAD_W'(run_patterns) + 1'b1 && windows_seen == LOAD_W'(run_patterns));

  // Exit sequence
  a_reset_edges_before_release :
  assert property (@(posedge clk)
    !exempt && cut_rst_rose && !keyon_release |->
      reset_edges_q >= 9'(CUT_RST_CYCLES));

  a_test_mode_falls_in_cut_reset :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(cut_test_mode) |-> !cut_rst_n);

  // Starts and the result
  a_start_only_when_idle :
  assert property (@(posedge clk) judged && start_taken |-> mission && phase == CUT_IDLE);

  a_start_settle_floor :
  assert property (@(posedge clk)
    judged && start_taken |-> config_settle >= SETTLE_W'(SE_SETTLE_MIN));

  a_done_as_scheduled :
  assert property (@(posedge clk) judged |-> seen_done == done_expected);

  a_no_pass_during_run :
  assert property (@(posedge clk)
    judged && !(phase inside {CUT_IDLE, CUT_INIT}) |-> seen_result == RESULT_FAIL);

  a_result_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
    lbist_result == RESULT_PASS || lbist_result == RESULT_FAIL);

endmodule

bind hlsc_lbist_top hlsc_lbist_scan_chk #(
    .CHAINS              (CHAINS),
    .CHAIN_LEN           (CHAIN_LEN),
    .CHANNELS            (CHANNELS),
    .PRPG_W              (PRPG_W),
    .SE_SETTLE_MIN       (SE_SETTLE_MIN),
    .CUT_RST_CYCLES      (CUT_RST_CYCLES),
    .KEYON_PATTERNS      (KEYON_PATTERNS),
    .KEYON_SHIFT_DIV     (KEYON_SHIFT_DIV),
    .KEYON_SE_SETTLE     (KEYON_SE_SETTLE),
    .KEYON_CAPTURE_PULSES(KEYON_CAPTURE_PULSES)
) u_scan_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .keyon_en     (keyon_en),
    .apb_psel     (apb_psel),
    .apb_penable  (apb_penable),
    .apb_pwrite   (apb_pwrite),
    .apb_word_addr(apb_paddr[APB_ADDR_W-1:2]),
    .apb_pwdata   (apb_pwdata),
    .apb_pready   (apb_pready),
    .apb_pslverr  (apb_pslverr),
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
    .cut_rst_n    (cut_rst_n)
);
