// Key-on logic BIST with scan compression for the tester, flat ports over the unit interfaces.
module hlsc_lbist_top
  import hlsc_lbist_pkg::*;
#(
    parameter int unsigned              CHAINS               = 64,
    parameter int unsigned              CHAIN_LEN            = 128,
    parameter int unsigned              CHANNELS             = 4,
    parameter int unsigned              PRPG_W               = 32,
    parameter int unsigned              MISR_W               = 32,
    parameter int unsigned              SE_SETTLE_MIN        = 1,
    parameter int unsigned              CUT_RST_CYCLES       = 16,
    parameter logic        [      31:0] KEYON_SEED           = 32'h2545_F491,
    parameter int unsigned              KEYON_PATTERNS       = 4096,
    parameter logic        [      31:0] KEYON_EXPECT         = '0,
    parameter logic        [CHAINS-1:0] KEYON_CHAIN_MASK     = '0,
    parameter int unsigned              KEYON_SHIFT_DIV      = 2,
    parameter int unsigned              KEYON_SE_SETTLE      = 2,
    parameter int unsigned              KEYON_CAPTURE_PULSES = 2
) (
    input logic clk,
    input logic rst_n,
    input logic keyon_en,

    // APB4
    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [APB_ADDR_W-1:0] apb_paddr,
    input  logic [APB_DATA_W-1:0] apb_pwdata,
    input  logic [           3:0] apb_pstrb,
    input  logic [           2:0] apb_pprot,
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic                  apb_pready,
    output logic                  apb_pslverr,

    // RESULT
    output logic       irq,
    output logic       lbist_done,
    output logic [1:0] lbist_result,

    // TESTER
    input  logic                ate_mode,
    input  logic                ate_bypass,
    input  logic                ate_se,
    input  logic                ate_capture,
    input  logic [CHANNELS-1:0] ate_si,
    output logic [CHANNELS-1:0] ate_so,

    // CUT
    output logic              cut_clk,
    output logic              cut_se,
    output logic              cut_test_mode,
    output logic              cut_rst_n,
    output logic [CHAINS-1:0] cut_si,
    input  logic [CHAINS-1:0] cut_so
);

  localparam int unsigned MASK_CYCLES = (CHANNELS == 0) ? 0 : CHAINS / CHANNELS;
  localparam int unsigned FILL_CYCLES = (CHANNELS == 0) ? 0 : PRPG_W / CHANNELS;

  // Chains with a tap set of their own in the phase-shifter table
  localparam int unsigned PS_CHAINS = (PRPG_W == 8) ? hlsc_lbist_phase_pkg::PS_CHAINS_W8 :
      (PRPG_W == 16) ? hlsc_lbist_phase_pkg::PS_CHAINS_W16 : hlsc_lbist_phase_pkg::PS_CHAINS_W32;

  // PARAMETER CHECKS
  if (!(PRPG_W inside {8, 16, 32})) begin : g_bad_prpg_w
    $error("PRPG_W must be 8, 16 or 32");
  end
  if (!(MISR_W inside {8, 16, 32})) begin : g_bad_misr_w
    $error("MISR_W must be 8, 16 or 32");
  end
  if (CHANNELS == 0 || PRPG_W % CHANNELS != 0 || MISR_W % CHANNELS != 0) begin : g_bad_channels
    $error("CHANNELS must divide PRPG_W and MISR_W");
  end
  if (CHAINS == 0 || CHAINS > MAX_CHAINS) begin : g_bad_chains
    $error("CHAINS must be 1 to %0d", MAX_CHAINS);
  end
  if (CHANNELS != 0 && CHAINS % CHANNELS != 0) begin : g_bad_chains_channels
    $error("CHAINS must be a multiple of CHANNELS");
  end
  if (CHAINS != 0 && CHAINS % MISR_W != 0 && MISR_W % CHAINS != 0) begin : g_bad_chains_misr
    $error("CHAINS must be a multiple or a divisor of MISR_W");
  end
  if (CHAIN_LEN < MIN_CHAIN_LEN || CHAIN_LEN > MAX_CHAIN_LEN) begin : g_bad_chain_len
    $error("CHAIN_LEN must be %0d to %0d", MIN_CHAIN_LEN, MAX_CHAIN_LEN);
  end
  if (CUT_RST_CYCLES < MIN_RST_CYCLES || CUT_RST_CYCLES > MAX_RST_CYCLES) begin : g_bad_rst_cycles
    $error("CUT_RST_CYCLES must be %0d to %0d", MIN_RST_CYCLES, MAX_RST_CYCLES);
  end
  if (KEYON_SEED[PRPG_W-1:0] == '0) begin : g_bad_seed
    $error("KEYON_SEED must be nonzero in its PRPG_W bits");
  end
  if (KEYON_PATTERNS == 0 || KEYON_PATTERNS > MAX_PATTERNS) begin : g_bad_patterns
    $error("KEYON_PATTERNS must be 1 to %0d", MAX_PATTERNS);
  end
  if (!(KEYON_SHIFT_DIV inside {1, 2, 4, 8})) begin : g_bad_shift_div
    $error("KEYON_SHIFT_DIV must be 1, 2, 4 or 8");
  end
  if (SE_SETTLE_MIN == 0 || SE_SETTLE_MIN > MAX_SETTLE) begin : g_bad_se_settle_min
    $error("SE_SETTLE_MIN must be 1 to %0d", MAX_SETTLE);
  end
  if (KEYON_SE_SETTLE < SE_SETTLE_MIN || KEYON_SE_SETTLE > MAX_SETTLE) begin : g_bad_se_settle
    $error("KEYON_SE_SETTLE must be SE_SETTLE_MIN to %0d", MAX_SETTLE);
  end
  if (!(KEYON_CAPTURE_PULSES inside {1, 2})) begin : g_bad_capture_pulses
    $error("KEYON_CAPTURE_PULSES must be 1 or 2");
  end
  if (&KEYON_CHAIN_MASK) begin : g_bad_chain_mask
    $error("KEYON_CHAIN_MASK must leave at least one chain unmasked");
  end
  if (CHAINS > PS_CHAINS) begin : g_bad_chains_prpg
    $error("CHAINS must be at most %0d with PRPG_W %0d", PS_CHAINS, PRPG_W);
  end
  // The mask and fill cycles of a compressed window are the SE settle before its first shift
  if (CHANNELS != 0 && MASK_CYCLES + FILL_CYCLES < SE_SETTLE_MIN) begin : g_bad_window_lead
    $error("MASK_CYCLES + FILL_CYCLES must be at least SE_SETTLE_MIN");
  end

  // INTERFACES
  hlsc_lbist_cfg_if #(
      .CHAINS(CHAINS),
      .PRPG_W(PRPG_W),
      .MISR_W(MISR_W)
  ) cfg_bus ();

  hlsc_lbist_cmd_if cmd_bus ();
  hlsc_lbist_occ_if occ_bus ();
  hlsc_lbist_dp_if dp_bus ();

  hlsc_lbist_chan_if #(.CHANNELS(CHANNELS)) chan_bus ();
  hlsc_lbist_line_if #(.MISR_W(MISR_W)) line_bus ();
  hlsc_lbist_res_if #(.MISR_W(MISR_W)) res_bus ();

  // UNITS
  hlsc_lbist_regs #(
      .CHAINS              (CHAINS),
      .CHAIN_LEN           (CHAIN_LEN),
      .CHANNELS            (CHANNELS),
      .PRPG_W              (PRPG_W),
      .MISR_W              (MISR_W),
      .SE_SETTLE_MIN       (SE_SETTLE_MIN),
      .CUT_RST_CYCLES      (CUT_RST_CYCLES),
      .KEYON_SEED          (KEYON_SEED),
      .KEYON_PATTERNS      (KEYON_PATTERNS),
      .KEYON_EXPECT        (KEYON_EXPECT),
      .KEYON_CHAIN_MASK    (KEYON_CHAIN_MASK),
      .KEYON_SHIFT_DIV     (KEYON_SHIFT_DIV),
      .KEYON_SE_SETTLE     (KEYON_SE_SETTLE),
      .KEYON_CAPTURE_PULSES(KEYON_CAPTURE_PULSES)
  ) u_regs (
      .clk        (clk),
      .rst_n      (rst_n),
      .apb_psel   (apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite (apb_pwrite),
      .apb_paddr  (apb_paddr),
      .apb_pwdata (apb_pwdata),
      .apb_pstrb  (apb_pstrb),
      .apb_pprot  (apb_pprot),
      .apb_prdata (apb_prdata),
      .apb_pready (apb_pready),
      .apb_pslverr(apb_pslverr),
      .irq        (irq),
      .cfg        (cfg_bus.regs),
      .cmd        (cmd_bus.regs),
      .res        (res_bus.regs)
  );

  hlsc_lbist_ctrl #(
      .CHAINS        (CHAINS),
      .CHAIN_LEN     (CHAIN_LEN),
      .CHANNELS      (CHANNELS),
      .PRPG_W        (PRPG_W),
      .CUT_RST_CYCLES(CUT_RST_CYCLES)
  ) u_ctrl (
      .clk          (clk),
      .rst_n        (rst_n),
      .keyon_en     (keyon_en),
      .ate_mode     (ate_mode),
      .ate_bypass   (ate_bypass),
      .lbist_done   (lbist_done),
      .cut_test_mode(cut_test_mode),
      .cut_rst_n    (cut_rst_n),
      .cfg          (cfg_bus.unit),
      .cmd          (cmd_bus.ctrl),
      .occ          (occ_bus.ctrl),
      .dp           (dp_bus.ctrl)
  );

  hlsc_lbist_occ u_occ (
      .clk        (clk),
      .rst_n      (rst_n),
      .ate_se     (ate_se),
      .ate_capture(ate_capture),
      .cut_clk    (cut_clk),
      .cut_se     (cut_se),
      .cfg        (cfg_bus.unit),
      .occ        (occ_bus.occ),
      .dp         (dp_bus.unit)
  );

  hlsc_lbist_decomp #(
      .CHAINS  (CHAINS),
      .CHANNELS(CHANNELS),
      .PRPG_W  (PRPG_W)
  ) u_decomp (
      .clk   (clk),
      .rst_n (rst_n),
      .ate_si(ate_si),
      .cut_so(cut_so),
      .cut_si(cut_si),
      .cfg   (cfg_bus.unit),
      .occ   (occ_bus.unit),
      .dp    (dp_bus.unit),
      .chan  (chan_bus.decomp)
  );

  hlsc_lbist_compact #(
      .CHAINS  (CHAINS),
      .CHANNELS(CHANNELS),
      .MISR_W  (MISR_W)
  ) u_compact (
      .clk   (clk),
      .rst_n (rst_n),
      .cut_so(cut_so),
      .ate_so(ate_so),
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
      .lbist_result(lbist_result),
      .cfg         (cfg_bus.unit),
      .dp          (dp_bus.unit),
      .line        (line_bus.misr),
      .res         (res_bus.misr)
  );

endmodule
