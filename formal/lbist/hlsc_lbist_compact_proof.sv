// Proof harness for one scan-out error, two compactor and MISR copies with one chain flipped once.
module hlsc_lbist_compact_proof
  import hlsc_lbist_pkg::*;
#(
    parameter int unsigned CHAINS    = 4,
    parameter int unsigned CHAIN_LEN = 3,
    parameter int unsigned CHANNELS  = 2,
    parameter int unsigned MISR_W    = 8
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic [        CHAINS-1:0] cut_so,
    input logic [$clog2(CHAINS)-1:0] chain,             // the chain that the error hits
    input logic                      flip,              // the error, in this cycle
    input logic [               2:0] mode,              // LBIST, compressed, bypass
    input logic                      shift_edge,
    input logic [      CHANNELS-1:0] channel_bits,
    input logic [        CHAINS-1:0] chain_mask,
    input logic [     PATTERN_W-1:0] patterns,
    input logic [        MISR_W-1:0] expected,
    input logic                      init,
    input logic                      unload,
    input logic                      window_mask,
    input logic                      window_step,
    input logic                      freeze,
    input logic                      decide,
    input logic                      aborted,
    input logic                      patterns_complete
);

  localparam int unsigned CHAIN_W = $clog2(CHAINS);

  // SHARED CONTROLS
  hlsc_lbist_cfg_if #(
      .CHAINS(CHAINS),
      .PRPG_W(8),
      .MISR_W(MISR_W)
  ) cfg_bus ();
  hlsc_lbist_occ_if occ_bus ();
  hlsc_lbist_dp_if dp_bus ();
  hlsc_lbist_chan_if #(.CHANNELS(CHANNELS)) chan_bus ();

  assign cfg_bus.shift_div_code   = '0;
  assign cfg_bus.se_settle        = '0;
  assign cfg_bus.two_pulses       = 1'b0;
  assign cfg_bus.patterns         = patterns;
  assign cfg_bus.seed             = '0;
  assign cfg_bus.expected         = expected;
  assign cfg_bus.chain_mask       = chain_mask;
  assign occ_bus.shift_edge       = shift_edge;
  assign dp_bus.lbist             = mode[0];
  assign dp_bus.compressed        = mode[1];
  assign dp_bus.bypass            = mode[2];
  assign dp_bus.init              = init;
  assign dp_bus.unload            = unload;
  assign dp_bus.window_mask       = window_mask;
  assign dp_bus.window_step       = window_step;
  assign dp_bus.freeze            = freeze;
  assign dp_bus.decide            = decide;
  assign dp_bus.aborted           = aborted;
  assign dp_bus.patterns_complete = patterns_complete;
  assign chan_bus.bits            = channel_bits;

  // TWO COPIES, THE SECOND WITH THE ERROR
  logic [       1:0][  CHAINS-1:0] scan_out;
  logic [       1:0][CHANNELS-1:0] ate_so;
  logic [       1:0][         1:0] lbist_result;
  logic [       1:0][  MISR_W-1:0] lines;
  logic [       1:0]               line_tag;
  logic [       1:0][  MISR_W-1:0] signature;
  logic [CHAINS-1:0]               error;

  assign error = flip ? CHAINS'(1) << chain : '0;
  assign scan_out[0] = cut_so;
  assign scan_out[1] = cut_so ^ error;

  for (genvar k = 0; k < 2; k++) begin : g_copy
    hlsc_lbist_line_if #(.MISR_W(MISR_W)) line_bus ();
    hlsc_lbist_res_if #(.MISR_W(MISR_W)) res_bus ();

    hlsc_lbist_compact #(
        .CHAINS  (CHAINS),
        .CHANNELS(CHANNELS),
        .MISR_W  (MISR_W)
    ) u_compact (
        .clk   (clk),
        .rst_n (rst_n),
        .cut_so(scan_out[k]),
        .ate_so(ate_so[k]),
        .cfg   (cfg_bus.unit),
        .occ   (occ_bus.unit),
        .dp    (dp_bus.unit),
        .chan  (chan_bus.compact),
        .line  (line_bus.compact)
    );

    hlsc_lbist_misr #(
        .CHAIN_LEN(CHAIN_LEN),
        .MISR_W   (MISR_W)
    ) u_misr (
        .clk         (clk),
        .rst_n       (rst_n),
        .lbist_result(lbist_result[k]),
        .cfg         (cfg_bus.unit),
        .dp          (dp_bus.unit),
        .line        (line_bus.misr),
        .res         (res_bus.misr)
    );

    assign lines[k]     = line_bus.lines;
    assign line_tag[k]  = line_bus.tag;
    assign signature[k] = res_bus.signature;
  end

  // ASSUMPTIONS
  // One state for the whole trace, as latched in reset, and one error at most.
  logic       started_q = 1'b0;
  logic [2:0] mode_q;
  logic       flipped_q;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    mode_q    <= mode;
    if (!started_q) begin
      flipped_q <= 1'b0;
    end else if (flip) begin
      flipped_q <= 1'b1;
    end
  end

  always_comb begin
    if (!started_q) assume (!rst_n);
    assume (mode == 3'b001 || mode == 3'b010 || mode == 3'b100);
    if (started_q) assume (mode == mode_q);
    assume (32'(chain) < CHAINS);
    if (flipped_q) assume (!flip);
  end

  // ERROR TRACKING
  // The error takes effect when it falls on a shift edge of an unmasked chain.
  logic [  CHAINS-1:0] mask_now;
  logic                effective;
  logic [         2:0] age_q;  // cycles since the error, while no reset came between
  logic                live_q;
  logic                effective_q;
  logic [ CHAIN_W-1:0] chain_q;
  logic [  MISR_W-1:0] line_error;
  logic [CHANNELS-1:0] pin_error;

  always_comb begin
    if (mode[1]) begin
      mask_now = g_copy[0].u_compact.pattern_mask_q;
    end else if (mode[2]) begin
      mask_now = '0;
    end else begin
      mask_now = chain_mask;
    end
  end

  assign effective  = shift_edge && !mask_now[chain];
  assign line_error = effective_q ? MISR_W'(1) << (32'(chain_q) % MISR_W) : '0;
  assign pin_error  = effective_q ? CHANNELS'(1) << ((32'(chain_q) % MISR_W) % CHANNELS) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_q <= 1'b0;
      age_q  <= '0;
    end else if (flip) begin
      live_q      <= 1'b1;
      age_q       <= 3'd1;
      effective_q <= effective;
      chain_q     <= chain;
    end else if (live_q && age_q != 3'd7) begin
      age_q <= age_q + 1'b1;
    end
  end

  // PROPERTIES
  logic tagged_q;  // the error's line sample carried a tag
  logic sampled_q;  // and the MISR stepped on it

  always_ff @(posedge clk) begin
    tagged_q  <= line_tag[0];
    sampled_q <= line_tag[0] && mode[0] && !init;
  end

  always_ff @(posedge clk) begin
    if (started_q && rst_n && live_q) begin
      p_one_line : assert (age_q != 3'd2 || (lines[0] ^ lines[1]) == line_error);
      p_one_pin :
      assert (age_q != 3'd3 || !mode[1] || (ate_so[0] ^ ate_so[1]) == (tagged_q ? pin_error : '0));
      p_one_misr_bit :
      assert (age_q != 3'd3 || !sampled_q || (signature[0] ^ signature[1]) == line_error);
      p_no_pins_in_lbist : assert (!mode[0] || (ate_so[0] == '0 && ate_so[1] == '0));
    end
  end

  // REACHABILITY
  always_ff @(posedge clk) begin
    if (started_q && rst_n && live_q) begin
      c_misr_hit :
      cover (age_q == 3'd3 && sampled_q && effective_q && chain_q == CHAIN_W'(CHAINS - 1));
      c_pin_hit : cover (age_q == 3'd3 && mode[1] && ate_so[0] != ate_so[1]);
      c_masked : cover (age_q == 3'd3 && !effective_q && sampled_q);
    end
  end

endmodule
