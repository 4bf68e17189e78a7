`timescale 1ns / 1ps

module hlsc_lbist_tb_cut_mon #(
    parameter int CHAIN_LEN = 128,
    parameter int CUT_RST_CYCLES = 16,
    parameter int SE_SETTLE_MIN = 1
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  keyon_en,
    input logic                  ate_mode,
    input logic                  cut_clk,
    input logic                  cut_se,
    input logic                  cut_rst_n,
    input logic                  cut_test_mode,
    input logic                  lbist_done,
    input logic            [1:0] lbist_result,
    input longint unsigned       cycle,
    input int unsigned           patterns,
    input int unsigned           shift_div,
    input int unsigned           se_settle,
    input int unsigned           pulses
);

  localparam int REPORT_LIMIT = 20;

  typedef enum int {
    MON_START,
    MON_RESET,
    MON_KEYON,
    MON_RUN,
    MON_EXIT,
    MON_IDLE,
    MON_ATE
  } mon_state_e;

  mon_state_e            state = MON_START;

  // MEASUREMENTS
  // Cycles are those of the bench's counter. Every figure refers to the latest run or exit
  // sequence, and is final once the monitor has processed the cycle after it.
  longint                run_start = -1;  // a
  longint                run_done = -1;  // d, when lbist_done rose
  longint                run_length = -1;  // d - a
  longint                latency = -1;  // last unload edge to lbist_done
  longint                last_shift = -1;
  longint                first_shift = -1;  // first shift edge of the latest load
  longint                period_first = -1;
  longint                period_min = -1;
  longint                period_max = -1;
  int unsigned           loads;
  int unsigned           windows;
  longint unsigned       shifts;
  longint unsigned       captures;
  int unsigned           shifts_in_load;
  int unsigned           captures_in_window;
  bit                    run_keyon;
  bit                    run_aborted;
  bit                    run_interrupted;  // cut by a block reset
  int unsigned           runs;
  longint                exit_start = -1;  // e0
  longint                exit_end = -1;  // the cycle in which cut_rst_n rose
  int unsigned           exit_reset_edges;
  bit                    exit_after_reset;
  int unsigned           exits;
  longint                reset_release = -1;  // r
  bit                    latched_ate;
  bit                    latched_keyon;
  int unsigned           violations;

  // Profile of the run under way, taken at its first cycle
  int unsigned           run_patterns;
  int unsigned           run_div;
  int unsigned           run_settle;
  int unsigned           run_pulses;
  longint                run_period;
  longint                run_exit;  // e0 of the schedule, or of an abort
  int unsigned           exit_settle;

  // Notices from the bench's APB tasks
  longint                start_access = -1;
  longint                abort_access = -1;

  // SAMPLES
  longint unsigned       clk_edges;
  longint unsigned       edges_seen;
  bit                    have_sample;
  longint                sample_cycle;
  logic                  sample_rst_n;
  logic                  sample_keyon;
  logic                  sample_ate;
  logic                  sample_se;
  logic                  sample_cut_rst_n;
  logic                  sample_test_mode;
  logic                  sample_done;
  logic            [1:0] sample_result;

  logic                  prev_rst_n;
  logic                  prev_se;
  longint                se_change = -1;

  function automatic void note_start(input longint access);
    start_access = access;
  endfunction

  function automatic void note_abort(input longint access);
    abort_access = access;
  endfunction

  function automatic void violation(input longint at, input string what);
    violations++;
    if (violations <= REPORT_LIMIT) $error("cycle %0d: CUT monitor: %s", at, what);
  endfunction

  function automatic void expect_bit(input longint at, input logic value, input logic wanted,
                                     input string what);
    if (value !== wanted) violation(at, $sformatf("%s is %b, %b expected", what, value, wanted));
  endfunction

  // EXIT SEQUENCE
  function automatic void begin_exit(input longint e0, input int unsigned settle,
                                     input bit after_reset);
    state = MON_EXIT;
    exit_start = e0;
    exit_settle = settle;
    exit_after_reset = after_reset;
    exit_reset_edges = 0;
  endfunction

  function automatic void exit_cycle(input longint m, input bit clocked, input logic se,
                                     input logic cut_rst, input logic test_mode, input logic done);
    longint step;
    logic   mission_mode;
    step = m - exit_start;
    mission_mode = latched_ate ? 1'b1 : 1'b0;
    expect_bit(m, se, 1'b0, "cut_se in the exit sequence");
    if (step < exit_settle) begin
      if (clocked) violation(m, "CUT edge in the exit settle cycles");
      expect_bit(m, test_mode, 1'b1, "cut_test_mode in the exit settle cycles");
    end else if (step <= exit_settle + CUT_RST_CYCLES) begin
      if (!clocked) violation(m, "no CUT edge among the reset edges of the exit sequence");
      else exit_reset_edges++;
      expect_bit(m, cut_rst, 1'b0, "cut_rst_n in the exit sequence");
      expect_bit(m, test_mode, step == exit_settle + CUT_RST_CYCLES ? mission_mode : 1'b1,
                 "cut_test_mode in the exit sequence");
    end else begin
      expect_bit(m, cut_rst, 1'b1, "cut_rst_n after the exit sequence");
      expect_bit(m, test_mode, mission_mode, "cut_test_mode after the exit sequence");
      if (exit_reset_edges < CUT_RST_CYCLES)
        violation(m, $sformatf("%0d reset edges before cut_rst_n rose", exit_reset_edges));
      exit_end = m;
      exits++;
      if (exit_after_reset) begin
        expect_bit(m, done, 1'b0, "lbist_done after the exit sequence of a reset");
      end else begin
        expect_bit(m, done, 1'b1, "lbist_done in the cycle in which cut_rst_n rose");
        run_done = m;
        run_length = m - run_start;
        latency = last_shift >= 0 ? m - last_shift : -1;
      end
      state = latched_ate ? MON_ATE : MON_IDLE;
      if (!latched_ate && !clocked) violation(m, "no CUT edge in mission state");
    end
    if (step <= exit_settle + CUT_RST_CYCLES)
      expect_bit(m, done, 1'b0, "lbist_done in the exit sequence");
  endfunction

  // RUN
  function automatic void begin_run(input longint a, input bit keyon);
    state = MON_RUN;
    runs++;
    run_start = a;
    run_keyon = keyon;
    run_aborted = 1'b0;
    run_interrupted = 1'b0;
    run_done = -1;
    run_length = -1;
    latency = -1;
    last_shift = -1;
    first_shift = -1;
    period_first = -1;
    period_min = -1;
    period_max = -1;
    loads = 0;
    windows = 0;
    shifts = 0;
    captures = 0;
    shifts_in_load = 0;
    captures_in_window = 0;
    run_patterns = patterns;
    run_div = shift_div;
    run_settle = se_settle;
    run_pulses = pulses;
    run_period = longint'(CHAIN_LEN) * run_div + 2 * run_settle + run_pulses;
    run_exit = a + run_settle + longint'(run_patterns) * run_period + longint'(CHAIN_LEN) * run_div;
    if (!keyon) begin
      if (start_access < 0) violation(a, "a run started without a software start");
      else if (a != start_access + 2)
        violation(a, $sformatf("run started in cycle %0d, START access in %0d", a, start_access));
    end
    start_access = -1;
    abort_access = -1;
    if (run_patterns == 0 || run_settle < SE_SETTLE_MIN)
      violation(a, $sformatf(
                "a run started with PATTERNS %0d, SE_SETTLE %0d", run_patterns, run_settle));
  endfunction

  function automatic void count_edge(input longint m, input logic se);
    if (se) begin
      if (shifts_in_load == 0 || captures_in_window != 0) begin
        if (first_shift >= 0) begin
          if (period_first < 0) period_first = m - first_shift;
          if (period_min < 0 || m - first_shift < period_min) period_min = m - first_shift;
          if (period_max < 0 || m - first_shift > period_max) period_max = m - first_shift;
        end
        first_shift = m;
        loads++;
        shifts_in_load = 0;
        captures_in_window = 0;
      end
      shifts_in_load++;
      shifts++;
      last_shift = m;
    end else begin
      if (captures_in_window == 0) windows++;
      captures_in_window++;
      captures++;
      shifts_in_load = 0;
    end
  endfunction

  // Expected edge and cut_se of cycle m of a run from the pattern schedule
  function automatic void scheduled(input longint m, output bit clocked, output logic se);
    longint offset;
    longint step;
    longint shift_cycles;
    offset = m - run_start;
    shift_cycles = longint'(CHAIN_LEN) * run_div;
    clocked = 1'b0;
    se = 1'b1;
    if (offset < run_settle) return;
    step = (offset - run_settle) % run_period;
    if (step < shift_cycles) begin
      clocked = step % run_div == run_div - 1;
    end else if (step < shift_cycles + run_settle) begin
      se = 1'b0;
    end else if (step < shift_cycles + run_settle + run_pulses) begin
      se = 1'b0;
      clocked = 1'b1;
    end
  endfunction

  function automatic void run_cycle(input longint m, input bit clocked, input logic se,
                                    input logic cut_rst, input logic test_mode, input logic done,
                                    input logic [1:0] result);
    bit   want_edge;
    logic want_se;
    if (abort_access >= 0 && !run_aborted) begin
      run_aborted = 1'b1;
      if (abort_access + 2 < run_exit) run_exit = abort_access + 2;
    end
    if (m >= run_exit) begin
      if (!run_aborted && (loads != run_patterns + 1 || windows != run_patterns ||
                           shifts != longint'(run_patterns + 1) * CHAIN_LEN ||
                           captures != longint'(run_patterns) * run_pulses))
        violation(m, $sformatf(
                  "%0d patterns: %0d loads, %0d shifts, %0d windows, %0d captures",
                  run_patterns,
                  loads,
                  shifts,
                  windows,
                  captures
                  ));
      begin_exit(run_exit, run_settle, 1'b0);
      exit_cycle(m, clocked, se, cut_rst, test_mode, done);
      return;
    end
    scheduled(m, want_edge, want_se);
    if (run_aborted && m == abort_access + 1) begin
      // The CUT may still get this cycle's edge after an abort
      if (clocked && !want_edge) violation(m, "CUT edge off the schedule after an abort");
      if (clocked && se !== want_se) violation(m, "cut_se off the schedule after an abort");
    end else begin
      if (clocked != want_edge)
        violation(m,
                  clocked ? "CUT edge off the pattern schedule" :
                            "missing CUT edge of the pattern schedule");
      expect_bit(m, se, want_se, "cut_se of the pattern schedule");
    end
    expect_bit(m, cut_rst, 1'b1, "cut_rst_n in a run");
    expect_bit(m, test_mode, 1'b1, "cut_test_mode in a run");
    expect_bit(m, done, 1'b0, "lbist_done in a run");
    if (result !== 2'b10) violation(m, $sformatf("lbist_result %b in a run", result));
    if (clocked) count_edge(m, se);
  endfunction

  function automatic int unsigned settle_now();
    if (state == MON_RUN) return run_settle;
    if (state == MON_EXIT) return exit_settle;
    return se_settle;
  endfunction

  // ONE CYCLE
  function automatic void process(input longint m, input bit clocked, input int unsigned edge_count,
                                  input logic rst, input logic keyon, input logic ate,
                                  input logic se, input logic cut_rst, input logic test_mode,
                                  input logic done, input logic [1:0] result);
    if (edge_count > 1) violation(m, $sformatf("%0d CUT edges in one cycle", edge_count));

    if (rst === 1'b0) begin
      if (state == MON_RUN) run_interrupted = 1'b1;
      state = MON_RESET;
      latched_ate = ate === 1'b1;
      latched_keyon = keyon === 1'b1;
      start_access = -1;
      abort_access = -1;
    end

    // Outputs hold their reset values from the first reset edge up to and including r
    if (prev_rst_n === 1'b0) begin
      expect_bit(m, se, 1'b0, "cut_se after a reset edge");
      expect_bit(m, cut_rst, 1'b0, "cut_rst_n after a reset edge");
      expect_bit(m, test_mode, 1'b1, "cut_test_mode after a reset edge");
      expect_bit(m, done, 1'b0, "lbist_done after a reset edge");
      if (result !== 2'b10) violation(m, $sformatf("lbist_result %b after a reset edge", result));
      if (!clocked) violation(m, "CUT clock stopped after a reset edge");
    end

    if (rst === 1'b1 && prev_rst_n === 1'b0) begin
      reset_release = m;
      if (latched_keyon && !latched_ate) state = MON_KEYON;
      else begin_exit(m + 1, se_settle, 1'b1);
    end else if (rst === 1'b1) begin
      case (state)
        MON_KEYON: begin
          if (m != reset_release + 1) violation(m, "key-on run did not start after reset");
          else if (se !== 1'b1 || test_mode !== 1'b1 || cut_rst !== 1'b1 || clocked)
            violation(m, "key-on run did not enter init in the first cycle after reset");
          begin_run(m, 1'b1);
        end
        MON_RUN:  run_cycle(m, clocked, se, cut_rst, test_mode, done, result);
        MON_EXIT: exit_cycle(m, clocked, se, cut_rst, test_mode, done);
        MON_IDLE: begin
          if (test_mode === 1'b1) begin
            expect_bit(m, se, 1'b1, "cut_se in the first cycle of a run");
            expect_bit(m, cut_rst, 1'b1, "cut_rst_n in the first cycle of a run");
            expect_bit(m, done, 1'b0, "lbist_done in the first cycle of a run");
            if (clocked) violation(m, "CUT edge in the first cycle of a run");
            begin_run(m, 1'b0);
          end else begin
            expect_bit(m, se, 1'b0, "cut_se in mission state");
            expect_bit(m, cut_rst, 1'b1, "cut_rst_n in mission state");
            if (!clocked) violation(m, "CUT clock stopped in mission state");
          end
        end
        default:  ;
      endcase
    end

    // The SE settle rule holds outside reset and the first cycle after it
    if (se !== prev_se) se_change = m;
    if (clocked && rst === 1'b1 && prev_rst_n === 1'b1 && state != MON_ATE && state != MON_START
        && se_change >= 0 && m < se_change + settle_now())
      violation(m, $sformatf("CUT edge %0d cycles after cut_se changed", m - se_change));
    prev_rst_n = rst;
    prev_se = se;
  endfunction

  // SAMPLING
  // Values are sampled in the middle of each cycle, and a cycle's CUT edge is known at the
  // middle of the next, so cycle m is processed half a cycle after E(m).
  always @(posedge cut_clk) clk_edges++;

  always @(negedge clk) begin
    longint unsigned count;
    count = clk_edges;
    if (have_sample)
      process(sample_cycle, count != edges_seen, int'(count - edges_seen), sample_rst_n,
              sample_keyon, sample_ate, sample_se, sample_cut_rst_n, sample_test_mode, sample_done,
              sample_result);
    edges_seen = count;
    have_sample = 1'b1;
    sample_cycle = longint'(cycle);
    sample_rst_n = rst_n;
    sample_keyon = keyon_en;
    sample_ate = ate_mode;
    sample_se = cut_se;
    sample_cut_rst_n = cut_rst_n;
    sample_test_mode = cut_test_mode;
    sample_done = lbist_done;
    sample_result = lbist_result;
  end

endmodule
