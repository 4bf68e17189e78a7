// CUT clock enable and scan enable, with the shift divider, SE settle and capture pulses.
module hlsc_lbist_occ
  import hlsc_lbist_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  ate_se,
    input  logic                  ate_capture,
    output logic                  cut_clk,
    output logic                  cut_se,
           hlsc_lbist_cfg_if.unit cfg,
           hlsc_lbist_occ_if.occ  occ,
           hlsc_lbist_dp_if.unit  dp
);

  // TESTER INPUT FLOPS
  logic tester_se_q;
  logic tester_capture_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tester_se_q      <= 1'b0;
      tester_capture_q <= 1'b0;
    end else begin
      tester_se_q      <= ate_se;
      tester_capture_q <= ate_capture;
    end
  end

  // STEP TIMER
  // Counts the settle and capture steps down and flags the last cycle one cycle ahead.
  logic [SETTLE_W-1:0] timer_q;
  logic                step_last_q;
  logic                enter;
  logic [SETTLE_W-1:0] settle_last;

  assign enter       = occ.next_state != occ.state;
  assign settle_last = cfg.se_settle - 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timer_q     <= '0;
      step_last_q <= 1'b0;
    end else if (enter) begin
      case (occ.next_state)
        SEQ_INIT, SEQ_SETTLE_IN, SEQ_SETTLE_OUT, SEQ_EXIT_SETTLE: begin
          timer_q     <= settle_last;
          step_last_q <= settle_last == '0;
        end
        SEQ_CAPTURE: begin
          timer_q     <= SETTLE_W'(cfg.two_pulses);
          step_last_q <= !cfg.two_pulses;
        end
        default: begin
          timer_q     <= '0;
          step_last_q <= 1'b0;
        end
      endcase
    end else if (timer_q != '0) begin
      timer_q     <= timer_q - 1'b1;
      step_last_q <= timer_q == SETTLE_W'(1);
    end
  end

  // SHIFT DIVIDER
  // The slot counter runs from 0 to D - 1 in a load, and the edge falls in its last cycle.
  logic [DIV_COUNT_W-1:0] div_mask;
  logic [DIV_COUNT_W-1:0] div_q;
  logic [DIV_COUNT_W-1:0] div_next;

  always_comb begin
    case (cfg.shift_div_code)
      2'd0:    div_mask = 3'd0;
      2'd1:    div_mask = 3'd1;
      2'd2:    div_mask = 3'd3;
      default: div_mask = 3'd7;
    endcase
  end

  always_comb begin
    if (occ.next_state != SEQ_LOAD || enter) begin
      div_next = '0;
    end else begin
      div_next = (div_q + 1'b1) & div_mask;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      div_q <= '0;
    end else begin
      div_q <= div_next;
    end
  end

  // ENABLES
  // Both are decided from the sequencer's next state, so each CUT port is a flop.
  logic clk_en_q;
  logic cut_se_q;
  logic clk_en_next;
  logic cut_se_next;
  logic tester_edge;

  // In bypass the capture pin is the clock request for shifts as well, so the tester can
  // hold the clock while cut_se settles. The compressed window shifts on its own.
  always_comb begin
    if (dp.compressed) begin
      tester_edge = occ.window_shift || (!tester_se_q && tester_capture_q);
    end else begin
      tester_edge = tester_capture_q;
    end
  end

  always_comb begin
    case (occ.next_state)
      SEQ_LOAD:                                                 clk_en_next = div_next == div_mask;
      SEQ_CAPTURE:                                              clk_en_next = 1'b1;
      SEQ_INIT, SEQ_SETTLE_IN, SEQ_SETTLE_OUT, SEQ_EXIT_SETTLE: clk_en_next = 1'b0;
      SEQ_ATE:                                                  clk_en_next = tester_edge;
      default:                                                  clk_en_next = 1'b1;
    endcase

    case (occ.next_state)
      SEQ_INIT, SEQ_LOAD, SEQ_SETTLE_OUT: cut_se_next = 1'b1;
      SEQ_ATE:                            cut_se_next = tester_se_q;
      default:                            cut_se_next = 1'b0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clk_en_q <= 1'b1;
      cut_se_q <= 1'b0;
    end else begin
      clk_en_q <= clk_en_next;
      cut_se_q <= cut_se_next;
    end
  end

  hlsc_clk_gate u_cut_clk_gate (
      .clk (clk),
      .en  (clk_en_q),
      .gclk(cut_clk)
  );

  assign cut_se         = cut_se_q;
  assign occ.step_last  = step_last_q;
  assign occ.shift_edge = clk_en_q && cut_se_q;
  assign occ.tester_se  = tester_se_q;

endmodule
