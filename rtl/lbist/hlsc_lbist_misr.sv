// MISR over the compactor lines, sample counter, duplicated signature compare and result pair.
module hlsc_lbist_misr
  import hlsc_lbist_pkg::*;
#(
    parameter int unsigned CHAIN_LEN = 128,
    parameter int unsigned MISR_W    = 32
) (
    input  logic                         clk,
    input  logic                         rst_n,
    output logic                   [1:0] lbist_result,
           hlsc_lbist_cfg_if.unit        cfg,
           hlsc_lbist_dp_if.unit         dp,
           hlsc_lbist_line_if.misr       line,
           hlsc_lbist_res_if.misr        res
);

  localparam logic [31:0] POLY = lfsr_poly(MISR_W);
  localparam int unsigned SAMPLE_W = $clog2(MAX_PATTERNS * CHAIN_LEN + 1);

  function automatic logic [MISR_W-1:0] misr_step(input logic [MISR_W-1:0] state,
                                                  input logic [MISR_W-1:0] lines);
    logic [MISR_W-1:0] shifted;
    shifted = {state[MISR_W-2:0], 1'b0};
    return shifted ^ (POLY[MISR_W-1:0] & {MISR_W{state[MISR_W-1]}}) ^ lines;
  endfunction

  // SIGNATURE AND SAMPLE COUNT
  logic [  MISR_W-1:0] misr_q;
  logic [SAMPLE_W-1:0] sample_count_q;
  logic [SAMPLE_W-1:0] samples_expected_q;
  logic                sample;

  assign sample = line.tag && dp.lbist;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      misr_q         <= '0;
      sample_count_q <= '0;
    end else if (dp.init) begin
      // All ones, so a CUT whose scan-out stays 0 never signs to 0
      misr_q         <= '1;
      sample_count_q <= '0;
    end else if (sample) begin
      misr_q         <= misr_step(misr_q, line.lines);
      sample_count_q <= sample_count_q + 1'b1;
    end
  end

  // PATTERNS is stable during a run, so the product by the constant N has a whole cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      samples_expected_q <= '0;
    end else begin
      samples_expected_q <= SAMPLE_W'(cfg.patterns) * SAMPLE_W'(CHAIN_LEN);
    end
  end

  // COMPARATOR COPIES
  // Loaded two cycles before the end of the run, when the MISR has taken its last sample.
  // Synthesis merges a register with its inverted twin into one flop, so the copies carry
  // dont_touch to keep the two comparators apart.
  (* dont_touch = "true" *) logic [MISR_W-1:0] copy_a_signature_q;
  (* dont_touch = "true" *) logic [MISR_W-1:0] copy_a_expect_q;
  (* dont_touch = "true" *) logic [MISR_W-1:0] copy_b_signature_n_q;
  (* dont_touch = "true" *) logic [MISR_W-1:0] copy_b_expect_n_q;
  logic              count_complete_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copy_a_signature_q   <= '0;
      copy_a_expect_q      <= '0;
      copy_b_signature_n_q <= '1;
      copy_b_expect_n_q    <= '1;
      count_complete_q     <= 1'b0;
    end else if (dp.freeze) begin
      copy_a_signature_q   <= misr_q;
      copy_a_expect_q      <= cfg.expected;
      copy_b_signature_n_q <= ~misr_q;
      copy_b_expect_n_q    <= ~cfg.expected;
      count_complete_q     <= dp.patterns_complete && (sample_count_q == samples_expected_q);
    end
  end

  // RESULT
  logic match_a;
  logic match_b;
  cause_e cause_next;
  cause_e cause_q;
  // Two flops, so that one upset gives 00 or 11 and never a pass
  (* dont_touch = "true" *) logic [1:0] result_q;

  assign match_a = copy_a_signature_q == copy_a_expect_q;
  assign match_b = copy_b_signature_n_q == copy_b_expect_n_q;

  // Pass is tested first and only on known-true terms, so an unknown signature in
  // simulation falls through to a failing cause instead of passing.
  always_comb begin
    if (!dp.aborted && count_complete_q && match_a && match_b) begin
      cause_next = CAUSE_PASS;
    end else if (dp.aborted) begin
      cause_next = CAUSE_ABORT;
    end else if (!count_complete_q) begin
      cause_next = CAUSE_INCOMPLETE;
    end else if (match_a != match_b) begin
      cause_next = CAUSE_DISAGREE;
    end else begin
      cause_next = CAUSE_MISMATCH;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_q <= RESULT_FAIL;
      cause_q  <= CAUSE_NONE;
    end else if (dp.init) begin
      result_q <= RESULT_FAIL;
      cause_q  <= CAUSE_RUNNING;
    end else if (dp.decide) begin
      result_q <= (cause_next == CAUSE_PASS) ? RESULT_PASS : RESULT_FAIL;
      cause_q  <= cause_next;
    end
  end

  assign lbist_result  = result_q;
  assign res.signature = misr_q;
  assign res.result    = result_q;
  assign res.cause     = cause_q;

endmodule
