// Run sequencer with key-on and software start, abort, exit sequence and the ATE load window.
module hlsc_lbist_ctrl
  import hlsc_lbist_pkg::*;
#(
    parameter int unsigned CHAINS         = 64,
    parameter int unsigned CHAIN_LEN      = 128,
    parameter int unsigned CHANNELS       = 4,
    parameter int unsigned PRPG_W         = 32,
    parameter int unsigned CUT_RST_CYCLES = 16
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  keyon_en,
    input  logic                  ate_mode,
    input  logic                  ate_bypass,
    output logic                  lbist_done,
    output logic                  cut_test_mode,
    output logic                  cut_rst_n,
           hlsc_lbist_cfg_if.unit cfg,
           hlsc_lbist_cmd_if.ctrl cmd,
           hlsc_lbist_occ_if.ctrl occ,
           hlsc_lbist_dp_if.ctrl  dp
);

  localparam int unsigned MASK_CYCLES = CHAINS / CHANNELS;
  localparam int unsigned FILL_CYCLES = PRPG_W / CHANNELS;
  localparam int unsigned WINDOW_MAX = (MASK_CYCLES > FILL_CYCLES) ?
      ((MASK_CYCLES > CHAIN_LEN) ? MASK_CYCLES : CHAIN_LEN) :
      ((FILL_CYCLES > CHAIN_LEN) ? FILL_CYCLES : CHAIN_LEN);
  localparam int unsigned WINDOW_COUNT_W = $clog2(WINDOW_MAX + 1);
  localparam int unsigned SHIFT_COUNT_W = $clog2(CHAIN_LEN);

  // LATCHED TEST PINS
  // Sampled only while the block is in reset, so a pin glitch later never changes the state.
  logic keyon_q;
  logic ate_mode_q;
  logic ate_bypass_q;
  logic pin_alarm_q;
  logic pin_event;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      keyon_q      <= keyon_en;
      ate_mode_q   <= ate_mode;
      ate_bypass_q <= ate_bypass;
    end
  end

  assign pin_event = (ate_mode != ate_mode_q) || (ate_bypass != ate_bypass_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pin_alarm_q <= 1'b0;
    end else if (pin_event) begin
      pin_alarm_q <= 1'b1;
    end
  end

  // SEQUENCER STATE
  seq_state_e                     state_q;
  seq_state_e                     next_state;
  logic                           abort_pending_q;
  logic       [SHIFT_COUNT_W-1:0] shift_count_q;
  logic                           shift_last_q;  // the next shift edge ends the load
  logic       [  RST_COUNT_W-1:0] rst_count_q;  // reset edges left after this cycle
  logic                           last_load_q;  // the current or next load is load P
  logic                           unload_q;
  logic       [    PATTERN_W-1:0] progress_q;
  logic       [    PATTERN_W-1:0] patterns_last_q;

  logic                           keyon_start;
  logic                           run_init;
  logic                           load_end;
  logic                           exit_last;
  logic                           exit_final_next;
  logic                           pre_exit;

  assign keyon_start = keyon_q && !ate_mode_q;
  assign run_init = (state_q == SEQ_START) || (state_q == SEQ_BOOT && keyon_start);
  assign load_end = (state_q == SEQ_LOAD) && occ.shift_edge && shift_last_q;
  assign exit_last = (state_q == SEQ_EXIT_RESET) && (rst_count_q == '0);
  assign exit_final_next = (state_q == SEQ_EXIT_RESET) && (rst_count_q == RST_COUNT_W'(1));
  assign pre_exit        = state_q inside {SEQ_START, SEQ_INIT, SEQ_LOAD, SEQ_SETTLE_IN,
                                           SEQ_CAPTURE, SEQ_SETTLE_OUT};

  always_comb begin
    next_state = state_q;
    case (state_q)
      SEQ_BOOT:  next_state = keyon_start ? SEQ_INIT : SEQ_EXIT_SETTLE;
      SEQ_IDLE: begin
        if (cmd.start_req) begin
          next_state = SEQ_START;
        end
      end
      SEQ_START: next_state = SEQ_INIT;
      SEQ_INIT: begin
        if (occ.step_last) begin
          next_state = SEQ_LOAD;
        end
      end
      SEQ_LOAD: begin
        if (load_end) begin
          next_state = last_load_q ? SEQ_EXIT_SETTLE : SEQ_SETTLE_IN;
        end
      end
      SEQ_SETTLE_IN: begin
        if (occ.step_last) begin
          next_state = SEQ_CAPTURE;
        end
      end
      SEQ_CAPTURE: begin
        if (occ.step_last) begin
          next_state = SEQ_SETTLE_OUT;
        end
      end
      SEQ_SETTLE_OUT: begin
        if (occ.step_last) begin
          next_state = SEQ_LOAD;
        end
      end
      SEQ_EXIT_SETTLE: begin
        if (occ.step_last) begin
          next_state = SEQ_EXIT_RESET;
        end
      end
      SEQ_EXIT_RESET: begin
        if (exit_last) begin
          next_state = ate_mode_q ? SEQ_ATE : SEQ_IDLE;
        end
      end
      SEQ_ATE:   next_state = SEQ_ATE;
      // An unknown state takes the exit sequence, like a reset
      default:   next_state = SEQ_EXIT_SETTLE;
    endcase

    // An abort takes effect one cycle after its access, so the edge already enabled still happens
    if (abort_pending_q && pre_exit) begin
      next_state = SEQ_EXIT_SETTLE;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q         <= SEQ_BOOT;
      abort_pending_q <= 1'b0;
    end else begin
      state_q         <= next_state;
      abort_pending_q <= cmd.abort_req;
    end
  end

  // SHIFT COUNTER
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shift_count_q <= '0;
      shift_last_q  <= 1'b0;
    end else if (next_state == SEQ_LOAD && state_q != SEQ_LOAD) begin
      shift_count_q <= '0;
      shift_last_q  <= 1'b0;
    end else if (state_q == SEQ_LOAD && occ.shift_edge) begin
      shift_count_q <= shift_count_q + 1'b1;
      shift_last_q  <= shift_count_q == SHIFT_COUNT_W'(CHAIN_LEN - 2);
    end
  end

  // PATTERN COUNTER
  // PATTERNS is stable during a run, so P - 1 is kept ready for the terminal compare.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      patterns_last_q <= '0;
      progress_q      <= '0;
      last_load_q     <= 1'b0;
      unload_q        <= 1'b0;
    end else begin
      patterns_last_q <= cfg.patterns - 1'b1;
      if (run_init) begin
        progress_q  <= '0;
        last_load_q <= 1'b0;
        unload_q    <= 1'b0;
      end else if (state_q == SEQ_CAPTURE && occ.step_last) begin
        progress_q  <= progress_q + 1'b1;
        last_load_q <= progress_q == patterns_last_q;
        unload_q    <= 1'b1;
      end
    end
  end

  // CUT RESET COUNTER
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rst_count_q <= '0;
    end else if (next_state == SEQ_EXIT_RESET && state_q != SEQ_EXIT_RESET) begin
      rst_count_q <= RST_COUNT_W'(CUT_RST_CYCLES);
    end else if (state_q == SEQ_EXIT_RESET && rst_count_q != '0) begin
      rst_count_q <= rst_count_q - 1'b1;
    end
  end

  // CUT TEST MODE AND RESET
  // Test mode falls in the last cycle of the exit sequence, one reset edge before the release.
  logic test_mode_next;
  logic cut_rst_n_next;

  always_comb begin
    case (next_state)
      SEQ_IDLE, SEQ_START: test_mode_next = 1'b0;
      SEQ_EXIT_RESET:      test_mode_next = ate_mode_q || !exit_final_next;
      default:             test_mode_next = 1'b1;
    endcase

    case (next_state)
      SEQ_EXIT_RESET:  cut_rst_n_next = 1'b0;
      SEQ_EXIT_SETTLE: cut_rst_n_next = cut_rst_n;
      default:         cut_rst_n_next = 1'b1;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cut_test_mode <= 1'b1;
      cut_rst_n     <= 1'b0;
    end else begin
      cut_test_mode <= test_mode_next;
      cut_rst_n     <= cut_rst_n_next;
    end
  end

  // RUN STATUS
  // BUSY falls with the release of the CUT reset, in the cycle in which the outcome shows.
  logic busy_q;
  logic run_q;
  logic done_q;
  logic keyon_run_q;
  logic aborted_q;
  logic busy_next;

  assign busy_next = next_state inside {SEQ_START, SEQ_INIT, SEQ_LOAD, SEQ_SETTLE_IN,
                                        SEQ_CAPTURE, SEQ_SETTLE_OUT, SEQ_EXIT_SETTLE,
                                        SEQ_EXIT_RESET};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q      <= 1'b0;
      run_q       <= 1'b0;
      done_q      <= 1'b0;
      keyon_run_q <= 1'b0;
      aborted_q   <= 1'b0;
    end else begin
      busy_q <= busy_next;

      if (cmd.start_req || (state_q == SEQ_BOOT && keyon_start)) begin
        run_q <= 1'b1;
      end else if (exit_last) begin
        run_q <= 1'b0;
      end

      if (run_init) begin
        done_q <= 1'b0;
      end else if (exit_last && run_q) begin
        done_q <= 1'b1;
      end

      if (run_init) begin
        keyon_run_q <= state_q == SEQ_BOOT;
      end

      if (cmd.abort_req) begin
        aborted_q <= 1'b1;
      end else if (run_init) begin
        aborted_q <= 1'b0;
      end
    end
  end

  assign lbist_done = done_q;

  // COMPRESSED LOAD WINDOW
  // Counted from the registered tester SE, which is one cycle behind the pin.
  window_e                      window_part_q;
  logic    [WINDOW_COUNT_W-1:0] window_count_q;
  logic                         window_active;

  assign window_active = (state_q == SEQ_ATE) && ate_mode_q && !ate_bypass_q && occ.tester_se;

  always_ff @(posedge clk) begin
    if (!rst_n || !window_active) begin
      window_part_q  <= WIN_MASK;
      window_count_q <= '0;
    end else begin
      case (window_part_q)
        WIN_MASK: begin
          if (window_count_q == WINDOW_COUNT_W'(MASK_CYCLES - 1)) begin
            window_part_q  <= WIN_FILL;
            window_count_q <= '0;
          end else begin
            window_count_q <= window_count_q + 1'b1;
          end
        end
        WIN_FILL: begin
          if (window_count_q == WINDOW_COUNT_W'(FILL_CYCLES - 1)) begin
            window_part_q  <= WIN_SHIFT;
            window_count_q <= '0;
          end else begin
            window_count_q <= window_count_q + 1'b1;
          end
        end
        WIN_SHIFT: begin
          if (window_count_q == WINDOW_COUNT_W'(CHAIN_LEN - 1)) begin
            window_part_q  <= WIN_DONE;
            window_count_q <= '0;
          end else begin
            window_count_q <= window_count_q + 1'b1;
          end
        end
        default: window_part_q <= WIN_DONE;
      endcase
    end
  end

  // STATUS PHASE
  phase_e phase;

  always_comb begin
    case (state_q)
      SEQ_BOOT:                      phase = keyon_start ? PHASE_INIT : PHASE_IDLE;
      SEQ_START, SEQ_INIT:           phase = PHASE_INIT;
      SEQ_LOAD:                      phase = PHASE_LOAD;
      SEQ_SETTLE_IN, SEQ_SETTLE_OUT: phase = PHASE_SETTLE;
      SEQ_CAPTURE:                   phase = PHASE_CAPTURE;
      SEQ_EXIT_SETTLE:               phase = PHASE_EXIT_SETTLE;
      SEQ_EXIT_RESET:                phase = PHASE_EXIT_RESET;
      SEQ_ATE:                       phase = PHASE_ATE;
      default:                       phase = PHASE_IDLE;
    endcase
  end

  // OUTPUTS TO THE UNITS
  assign cmd.busy             = busy_q;
  assign cmd.run_active       = run_q;
  assign cmd.done             = done_q;
  assign cmd.keyon_run        = keyon_run_q;
  assign cmd.ate_mode         = ate_mode_q;
  assign cmd.ate_bypass       = ate_bypass_q;
  assign cmd.pin_alarm        = pin_alarm_q;
  assign cmd.pin_event        = pin_event;
  assign cmd.run_end          = exit_last && run_q;
  assign cmd.phase            = phase;
  assign cmd.progress         = progress_q;

  assign occ.state            = state_q;
  assign occ.next_state       = next_state;
  assign occ.window_shift     = window_active && window_part_q == WIN_SHIFT;

  assign dp.lbist             = !ate_mode_q;
  assign dp.compressed        = ate_mode_q && !ate_bypass_q;
  assign dp.bypass            = ate_mode_q && ate_bypass_q;
  assign dp.init              = run_init;
  assign dp.unload            = unload_q;
  assign dp.window_mask       = window_active && window_part_q == WIN_MASK;
  assign dp.window_step       = window_active && window_part_q inside {WIN_FILL, WIN_SHIFT};
  assign dp.freeze            = exit_final_next && run_q;
  assign dp.decide            = exit_last && run_q;
  assign dp.aborted           = aborted_q;
  assign dp.patterns_complete = progress_q == cfg.patterns;

endmodule
