// Scan-out flops with valid tags, chain masks and the two-level registered XOR compactor.
module hlsc_lbist_compact
  import hlsc_lbist_pkg::*;
#(
    parameter int unsigned CHAINS   = 64,
    parameter int unsigned CHANNELS = 4,
    parameter int unsigned MISR_W   = 32
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                      [  CHAINS-1:0] cut_so,
    output logic                      [CHANNELS-1:0] ate_so,
           hlsc_lbist_cfg_if.unit                    cfg,
           hlsc_lbist_occ_if.unit                    occ,
           hlsc_lbist_dp_if.unit                     dp,
           hlsc_lbist_chan_if.compact                chan,
           hlsc_lbist_line_if.compact                line
);

  localparam int unsigned GROUP = CHAINS / CHANNELS;

  // PER-PATTERN MASK
  // Shifted in from the top, so the bits of mask cycle k end in chains k x CHANNELS and up.
  logic [CHAINS-1:0] pattern_mask_q;
  logic [CHAINS-1:0] pattern_mask_next;

  if (GROUP > 1) begin : g_mask_shift
    assign pattern_mask_next = {chan.bits, pattern_mask_q[CHAINS-1:CHANNELS]};
  end else begin : g_mask_load
    assign pattern_mask_next = chan.bits;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pattern_mask_q <= '0;
    end else if (dp.window_mask) begin
      pattern_mask_q <= pattern_mask_next;
    end
  end

  // SCAN-OUT FLOPS
  logic [CHAINS-1:0] mask;
  logic [CHAINS-1:0] so_q;
  logic              so_tag_q;

  always_comb begin
    if (dp.compressed) begin
      mask = pattern_mask_q;
    end else if (dp.bypass) begin
      mask = '0;
    end else begin
      mask = cfg.chain_mask;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      so_q     <= '0;
      so_tag_q <= 1'b0;
    end else begin
      if (occ.shift_edge) begin
        so_q <= cut_so & ~mask;
      end
      so_tag_q <= occ.shift_edge && (dp.compressed || dp.unload);
    end
  end

  // FIRST LEVEL, CHAIN i TO LINE i mod MISR_W
  logic [MISR_W-1:0] line_next;
  logic [MISR_W-1:0] lines_q;
  logic              line_tag_q;

  always_comb begin
    line_next = '0;
    for (int i = 0; i < CHAINS; i++) begin
      line_next[i%MISR_W] = line_next[i%MISR_W] ^ so_q[i];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lines_q    <= '0;
      line_tag_q <= 1'b0;
    end else begin
      lines_q    <= line_next;
      line_tag_q <= so_tag_q;
    end
  end

  assign line.lines = lines_q;
  assign line.tag   = line_tag_q;

  // SECOND LEVEL, LINE j TO PIN j mod CHANNELS
  logic [CHANNELS-1:0] pin_next;
  logic [CHANNELS-1:0] bypass_out;
  logic [CHANNELS-1:0] ate_so_q;

  always_comb begin
    pin_next = '0;
    for (int j = 0; j < MISR_W; j++) begin
      pin_next[j%CHANNELS] = pin_next[j%CHANNELS] ^ lines_q[j];
    end
  end

  for (genvar h = 0; h < CHANNELS; h++) begin : g_bypass_out
    assign bypass_out[h] = so_q[h*GROUP+GROUP-1];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ate_so_q <= '0;
    end else if (dp.compressed) begin
      ate_so_q <= line_tag_q ? pin_next : '0;
    end else if (dp.bypass) begin
      ate_so_q <= bypass_out;
    end else begin
      ate_so_q <= '0;
    end
  end

  assign ate_so = ate_so_q;

endmodule
