`timescale 1ns / 1ps

module hlsc_lbist_tb_tester #(
    parameter int CHANNELS = 4,
    parameter int SE_SETTLE_MIN = 1
) (
    input  logic                clk,
    input  logic                rst_n,
    output logic                ate_mode,
    output logic                ate_bypass,
    output logic                ate_se,
    output logic                ate_capture,
    output logic [CHANNELS-1:0] ate_si,
    input  logic [CHANNELS-1:0] ate_so
);

  import hlsc_lbist_tb_pkg::*;

  // MODEL FUNCTIONS OUTSIDE THE BENCH PACKAGE
  import "DPI-C" function int lbist_ref_bypass_unknown();
  import "DPI-C" function int lbist_ref_ate_care_count();
  import "DPI-C" function int lbist_ref_ate_care_flop(int i);
  import "DPI-C" function int lbist_ref_ate_care_value(int i);

  localparam int REPORT_LIMIT = 20;

  typedef enum int {
    PIN_MODE,
    PIN_BYPASS,
    PIN_SE,
    PIN_CAPTURE,
    PIN_SI
  } pin_e;

  typedef struct {
    longint unsigned at;
    bit              shift;
  } edge_t;

  // Cycle count, equal to the bench's
  longint unsigned now = 0;

  always @(posedge clk) now <= now + 1;

  // SCAN ENABLE SETTLE
  // se_level is ate_se of the latest cycle that an edge has sampled, and se_change the first
  // cycle at that level. A clock request must wait SE_SETTLE_MIN cycles after every change.
  logic se_level = 1'b0;
  longint unsigned se_change = 0;

  always @(posedge clk) begin
    if (ate_se !== se_level) begin
      se_level  <= ate_se;
      se_change <= now;
    end
  end

  function automatic longint unsigned se_settled_from();
    if (ate_se !== se_level) return now + SE_SETTLE_MIN;
    return se_change + SE_SETTLE_MIN;
  endfunction

  // RANDOM BITS
  int unsigned random_state = 32'h2F6B_5A11;

  function automatic void seed_random(input int unsigned value);
    random_state = value == 0 ? 32'h2F6B_5A11 : value;
  endfunction

  function automatic int unsigned next_bits();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  // GEOMETRY
  // Set from the bench before the first window
  int mask_cycles = 16;
  int fill_cycles = 8;
  int chain_len = 128;

  function automatic void set_geometry(input int chains, input int length, input int prpg_w);
    mask_cycles = chains / CHANNELS;
    fill_cycles = prpg_w / CHANNELS;
    chain_len   = length;
  endfunction

  // EXPECTED SCAN-OUT
  // Every cycle compares ate_so with the value scheduled for it. Without one it must be 0,
  // or in bypass hold the latest value, because the scan-out flops change only at shifts.
  // A reset clears them.
  bit so_check;
  bit so_hold;
  int so_value[longint unsigned];
  int so_unknown[longint unsigned];
  logic [CHANNELS-1:0] so_now;
  logic [CHANNELS-1:0] so_now_unknown;
  int unsigned so_errors;
  int unsigned so_cycles;
  int unsigned so_samples;
  int unsigned so_ones;  // compared samples with a 1 on a known bit
  string so_first_error;

  function automatic void so_error(input string what);
    so_errors++;
    if (so_errors == 1) so_first_error = what;
    if (so_errors <= REPORT_LIMIT) $error("cycle %0d: tester: %s", now, what);
  endfunction

  function automatic void so_start(input bit hold);
    so_value.delete();
    so_unknown.delete();
    so_hold = hold;
    so_now = '0;
    so_now_unknown = '0;
    so_check = 1'b1;
  endfunction

  function automatic void so_stop();
    so_check = 1'b0;
    so_value.delete();
    so_unknown.delete();
  endfunction

  function automatic void so_expect(input longint unsigned at, input int value, input int unknown);
    so_value[at]   = value;
    so_unknown[at] = unknown;
  endfunction

  function automatic int unsigned so_pending();
    return so_value.num();
  endfunction

  always @(negedge clk) begin
    logic [CHANNELS-1:0] known;
    if (so_check) begin
      if (so_value.exists(now)) begin
        so_now = CHANNELS'(so_value[now]);
        so_now_unknown = CHANNELS'(so_unknown[now]);
        so_value.delete(now);
        so_unknown.delete(now);
        so_samples++;
        if ((so_now & ~so_now_unknown) != 0) so_ones++;
      end else if (!so_hold || rst_n !== 1'b1) begin
        so_now = '0;
        so_now_unknown = '0;
      end
      known = ~so_now_unknown;
      so_cycles++;
      if ($isunknown(ate_so & known) || ((ate_so ^ so_now) & known) != 0)
        so_error($sformatf("ate_so %b, %b expected, %b free", ate_so, so_now, so_now_unknown));
    end
  end

  // EXPECTED CUT EDGES
  edge_t edges_expected[$];

  function automatic void expect_edge(input longint unsigned at, input bit shift);
    edge_t entry;
    entry.at = at;
    entry.shift = shift;
    edges_expected.push_back(entry);
  endfunction

  // PINS
  initial begin
    ate_mode = 1'b0;
    ate_bypass = 1'b0;
    ate_se = 1'b0;
    ate_capture = 1'b0;
    ate_si = '0;
    so_check = 1'b0;
    so_hold = 1'b0;
    so_errors = 0;
    so_cycles = 0;
    so_samples = 0;
    so_ones = 0;
    so_first_error = "";
  end

  task automatic step();
    @(posedge clk);
    #1;
  endtask

  // Clock requests held low until ate_se has settled at its current level
  task automatic settle();
    ate_capture = 1'b0;
    while (now < se_settled_from()) begin
      ate_si = CHANNELS'(next_bits());
      step();
    end
    ate_si = '0;
  endtask

  function automatic void set_mode(input bit mode, input bit bypass);
    ate_mode   = mode;
    ate_bypass = bypass;
  endfunction

  // Scan pins low, the channels on random bits that no window takes
  task automatic idle(input int cycles);
    ate_se = 1'b0;
    ate_capture = 1'b0;
    repeat (cycles) begin
      ate_si = CHANNELS'(next_bits());
      step();
    end
    ate_si = '0;
  endtask

  // One pin inverted for the current cycle. For the channels one random bit flips.
  task automatic glitch(input int pin);
    logic [CHANNELS-1:0] flip;
    flip = CHANNELS'(1) << (next_bits() % CHANNELS);
    case (pin)
      PIN_MODE: ate_mode = ~ate_mode;
      PIN_BYPASS: ate_bypass = ~ate_bypass;
      PIN_SE: ate_se = ~ate_se;
      PIN_CAPTURE: ate_capture = ~ate_capture;
      default: ate_si ^= flip;
    endcase
    step();
    case (pin)
      PIN_MODE: ate_mode = ~ate_mode;
      PIN_BYPASS: ate_bypass = ~ate_bypass;
      PIN_SE: ate_se = ~ate_se;
      PIN_CAPTURE: ate_capture = ~ate_capture;
      default: ate_si ^= flip;
    endcase
  endtask

  // Random levels on the pins set in `pins` (bit i for pin i) for the given cycles. A mode
  // pin leaves its level at `rest` for a random run of one to three cycles at a time.
  task automatic toggle(input int cycles, input bit [4:0] pins, input bit mode_rest,
                        input bit bypass_rest, output int unsigned mode_flips);
    int unsigned bits;
    int          mode_left;
    int          bypass_left;
    mode_flips  = 0;
    mode_left   = 0;
    bypass_left = 0;
    repeat (cycles) begin
      bits = next_bits();
      if (pins[PIN_MODE]) begin
        if (mode_left > 0) mode_left--;
        else if (bits[3:0] == 0) begin
          mode_left = int'(bits[5:4] % 3);
          mode_flips++;
        end
        ate_mode = (bits[3:0] == 0 || mode_left > 0) ? ~mode_rest : mode_rest;
      end
      if (pins[PIN_BYPASS]) begin
        if (bypass_left > 0) bypass_left--;
        else if (bits[9:6] == 0) begin
          bypass_left = int'(bits[11:10] % 3);
          mode_flips++;
        end
        ate_bypass = (bits[9:6] == 0 || bypass_left > 0) ? ~bypass_rest : bypass_rest;
      end
      if (pins[PIN_SE]) ate_se = bits[12];
      if (pins[PIN_CAPTURE]) ate_capture = bits[13];
      if (pins[PIN_SI]) ate_si = CHANNELS'(bits >> 16);
      step();
    end
    ate_mode = mode_rest;
    ate_bypass = bypass_rest;
    ate_se = 1'b0;
    ate_capture = 1'b0;
    ate_si = '0;
  endtask

  // COMPRESSED WINDOW
  // A window cut short leaves the chains shifted by `edges` cells only, while the model
  // shifts the whole window in. The next window unloads the old cells first, which the
  // model showed at samples edges to N - 1 of the short window, and then the cells that
  // the model places edges cells further on. Both windows must use one mask.
  int short_edges = -1;
  int short_so         [];
  int short_unknown    [];
  int short_mask       [];

  function automatic bit short_pending();
    return short_edges >= 0;
  endfunction

  // Chains masked on top of the model's mask in the next window. The bench gives the mask
  // bits of every mask cycle and the scan-out bits that those chains would have added.
  int extra_mask[];
  int extra_so  [];

  function automatic void mask_more(input int mask_bits[], input int so_bits[]);
    extra_mask = mask_bits;
    extra_so   = so_bits;
  endfunction

  // Drives the prepared window from the current cycle w. ate_se falls in cycle w + fall
  // (at the end of the window when fall is the window length, or later, with random
  // channel bits meanwhile). ate_capture is high from cycle w + capture_from to w +
  // capture_to - 1, all of them with ate_se high. Returns in cycle w + fall with ate_se low.
  task automatic compressed_window(input int fall, input int capture_from, input int capture_to,
                                   output longint unsigned w, output int edges,
                                   output bit mask_same);
    int length;
    int si[];
    int so[];
    int unknown[];
    int shift_base;
    int kept;

    length = lbist_ref_ate_window_cycles();
    si = new[length];
    so = new[chain_len];
    unknown = new[chain_len];
    for (int k = 0; k < length; k++) si[k] = lbist_ref_ate_si(k);
    lbist_ref_ate_apply_window();
    for (int s = 0; s < chain_len; s++) begin
      so[s] = lbist_ref_ate_so(s);
      unknown[s] = lbist_ref_ate_so_unknown(s);
    end
    if (extra_mask.size() > 0) begin
      if (short_pending() || fall < length) so_error("extra mask on a window cut short");
      for (int k = 0; k < mask_cycles; k++) si[k] |= extra_mask[k];
      for (int s = 0; s < chain_len; s++) so[s] ^= extra_so[s];
      extra_mask.delete();
      extra_so.delete();
    end

    w = now;
    shift_base = mask_cycles + fill_cycles;
    edges = fall - shift_base;
    if (edges < 0) edges = 0;
    if (edges > chain_len) edges = chain_len;

    // Unload of every shift edge, three cycles after it
    mask_same = 1'b1;
    if (short_pending()) begin
      for (int k = 0; k < mask_cycles; k++) if (short_mask[k] != si[k]) mask_same = 1'b0;
      if (edges < chain_len) so_error("two windows in a row cut short");
      kept = chain_len - short_edges;
      for (int s = 0; s < chain_len; s++) begin
        if (s < kept) begin
          so[s] = short_so[s+short_edges];
          unknown[s] = short_unknown[s+short_edges];
        end else begin
          so[s] = lbist_ref_ate_so(s - kept);
          unknown[s] = lbist_ref_ate_so_unknown(s - kept);
        end
      end
      short_edges = -1;
    end
    for (int s = 0; s < edges; s++) begin
      so_expect(w + longint'(shift_base + 2 + s + 3), so[s], unknown[s]);
      expect_edge(w + longint'(shift_base + 2 + s), 1'b1);
    end
    if (edges < chain_len) begin
      short_edges = edges;
      short_so = so;
      short_unknown = unknown;
      short_mask = new[mask_cycles];
      for (int k = 0; k < mask_cycles; k++) short_mask[k] = si[k];
    end

    for (int k = 0; k < fall; k++) begin
      ate_se = 1'b1;
      ate_si = k < length ? CHANNELS'(si[k]) : CHANNELS'(next_bits());
      ate_capture = k >= capture_from && k < capture_to;
      step();
    end
    ate_se = 1'b0;
    ate_capture = 1'b0;
    ate_si = '0;
  endtask

  // CAPTURE
  // Pulses in consecutive cycles once ate_se has settled low. Two make an at-speed pair.
  task automatic capture(input int pulses, input bit bypass);
    if (short_pending()) so_error("capture after a window cut short");
    if (bypass) lbist_ref_bypass_capture(pulses);
    else lbist_ref_ate_capture(pulses);
    ate_se = 1'b0;
    settle();
    for (int p = 0; p < pulses; p++) begin
      ate_capture = 1'b1;
      ate_si = CHANNELS'(next_bits());
      expect_edge(now + 2, 1'b0);
      step();
    end
    ate_capture = 1'b0;
    ate_si = '0;
  endtask

  // BYPASS SHIFT
  // ate_se rises and settles, then `count` cycles with ate_capture high each give a shift
  // edge two cycles later, whose scan-out bits are on ate_so two cycles after that. With
  // gap_every nonzero, every gap_every-th cycle of the burst keeps ate_capture low with
  // ate_se high, which must give no edge. Returns with ate_se low.
  task automatic bypass_shift(input int count, input int gap_every, output int gaps);
    int bits;
    int out;
    int shifts;
    int index;
    gaps   = 0;
    ate_se = 1'b1;
    settle();
    shifts = 0;
    index  = 0;
    while (shifts < count) begin
      bits   = int'(next_bits() >> 8) & ((1 << CHANNELS) - 1);
      ate_si = CHANNELS'(bits);
      if (gap_every > 0 && index % gap_every == gap_every - 1) begin
        ate_capture = 1'b0;
        gaps++;
      end else begin
        out = lbist_ref_bypass_shift(bits);
        so_expect(now + 4, out, lbist_ref_bypass_unknown());
        expect_edge(now + 2, 1'b1);
        ate_capture = 1'b1;
        shifts++;
      end
      index++;
      step();
    end
    ate_se = 1'b0;
    ate_capture = 1'b0;
    ate_si = '0;
  endtask

  // CARE BITS OF THE LATEST PATTERN
  function automatic int care_count();
    return lbist_ref_ate_care_count();
  endfunction

  function automatic int care_flop(input int i);
    return lbist_ref_ate_care_flop(i);
  endfunction

  function automatic int care_value(input int i);
    return lbist_ref_ate_care_value(i);
  endfunction

endmodule
