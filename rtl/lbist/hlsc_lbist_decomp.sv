// PRPG and ATE decompressor, phase shifter, scan-in flops and the bypass links.
module hlsc_lbist_decomp
  import hlsc_lbist_pkg::*;
#(
    parameter int unsigned CHAINS   = 64,
    parameter int unsigned CHANNELS = 4,
    parameter int unsigned PRPG_W   = 32
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                     [CHANNELS-1:0] ate_si,
    input  logic                     [  CHAINS-1:0] cut_so,
    output logic                     [  CHAINS-1:0] cut_si,
           hlsc_lbist_cfg_if.unit                   cfg,
           hlsc_lbist_occ_if.unit                   occ,
           hlsc_lbist_dp_if.unit                    dp,
           hlsc_lbist_chan_if.decomp                chan
);

  localparam logic [31:0] POLY = lfsr_poly(PRPG_W);
  localparam int unsigned INJECT_STRIDE = PRPG_W / CHANNELS;
  localparam int unsigned GROUP = CHAINS / CHANNELS;  // chains per long chain in bypass

  // Galois step, next[i] = s[i - 1] ^ (POLY[i] & s[W - 1]) ^ u[i]
  function automatic logic [PRPG_W-1:0] prpg_step(input logic [PRPG_W-1:0] state,
                                                  input logic [PRPG_W-1:0] feed);
    logic [PRPG_W-1:0] shifted;
    shifted = {state[PRPG_W-2:0], 1'b0};
    return shifted ^ (POLY[PRPG_W-1:0] & {PRPG_W{state[PRPG_W-1]}}) ^ feed;
  endfunction

  // TESTER CHANNEL FLOPS
  logic [CHANNELS-1:0] channel_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      channel_q <= '0;
    end else begin
      channel_q <= ate_si;
    end
  end

  assign chan.bits = channel_q;

  // PRPG
  // In a run it steps once per shift edge. In a compressed window it is cleared during the
  // mask cycles and then takes the channel bits at fixed stages every fill and shift cycle.
  logic [PRPG_W-1:0] prpg_q;
  logic [PRPG_W-1:0] inject;
  logic [PRPG_W-1:0] prpg_run_next;
  logic              run_shift;

  always_comb begin
    inject = '0;
    for (int h = 0; h < CHANNELS; h++) begin
      inject[h*INJECT_STRIDE] = channel_q[h];
    end
  end

  assign prpg_run_next = prpg_step(prpg_q, '0);
  assign run_shift     = dp.lbist && occ.shift_edge;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prpg_q <= '0;
    end else if (dp.init) begin
      prpg_q <= cfg.seed;
    end else if (dp.window_mask) begin
      prpg_q <= '0;
    end else if (dp.window_step) begin
      prpg_q <= prpg_step(prpg_q, inject);
    end else if (run_shift) begin
      prpg_q <= prpg_run_next;
    end
  end

  // PHASE SHIFTER
  // A run feeds the chains from the PRPG's next state, so every shift edge finds the bit of
  // the state the PRPG holds after it. A compressed window feeds them from the current state.
  logic [PRPG_W-1:0] shifter_in;
  logic [CHAINS-1:0] shifter_out;

  always_comb begin
    if (dp.init) begin
      shifter_in = cfg.seed;
    end else if (dp.window_step) begin
      shifter_in = prpg_q;
    end else begin
      shifter_in = prpg_run_next;
    end
  end

  for (genvar c = 0; c < CHAINS; c++) begin : g_phase
    localparam int unsigned TAP0 = hlsc_lbist_phase_pkg::ps_tap(PRPG_W, c, 0);
    localparam int unsigned TAP1 = hlsc_lbist_phase_pkg::ps_tap(PRPG_W, c, 1);
    localparam int unsigned TAP2 = hlsc_lbist_phase_pkg::ps_tap(PRPG_W, c, 2);

    assign shifter_out[c] = shifter_in[TAP0] ^ shifter_in[TAP1] ^ shifter_in[TAP2];
  end

  // SCAN-IN FLOPS
  // In bypass the flop of the first chain of a group follows its channel, and every other
  // flop is the link that takes the previous chain's scan-out at a shift edge.
  logic [CHAINS-1:0] cut_si_q;
  logic [CHAINS-1:0] bypass_next;

  for (genvar c = 0; c < CHAINS; c++) begin : g_link
    if (c % GROUP == 0) begin : g_head
      assign bypass_next[c] = channel_q[c/GROUP];
    end else begin : g_tail
      assign bypass_next[c] = occ.shift_edge ? cut_so[c-1] : cut_si_q[c];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cut_si_q <= '0;
    end else if (dp.bypass) begin
      cut_si_q <= bypass_next;
    end else if (dp.init || dp.window_step || run_shift) begin
      cut_si_q <= shifter_out;
    end
  end

  assign cut_si = cut_si_q;

  // The last chain of each bypass group leaves through the compactor's scan-out flop
  logic [CHANNELS-1:0] unused_group_out;

  for (genvar h = 0; h < CHANNELS; h++) begin : g_unused
    assign unused_group_out[h] = cut_so[h*GROUP+GROUP-1];
  end

endmodule
