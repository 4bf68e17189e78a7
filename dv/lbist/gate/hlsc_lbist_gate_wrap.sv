// Netlist of the logic BIST under the RTL's module name and parameters, for the benches.
module hlsc_lbist_top #(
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
    input  logic        apb_psel,
    input  logic        apb_penable,
    input  logic        apb_pwrite,
    input  logic [11:0] apb_paddr,
    input  logic [31:0] apb_pwdata,
    input  logic [ 3:0] apb_pstrb,
    input  logic [ 2:0] apb_pprot,
    output logic [31:0] apb_prdata,
    output logic        apb_pready,
    output logic        apb_pslverr,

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

  `include "hlsc_lbist_keyon.svh"

  // PARAMETERS OF THE NETLIST
  // Synthesis took the default geometry and profile, with the testbench's key-on signature and
  // chain mask, so any other value here would simulate a block that was never built.
  if (CHAINS != 64 || CHAIN_LEN != 128 || CHANNELS != 4 || PRPG_W != 32 || MISR_W != 32
      || SE_SETTLE_MIN != 1 || CUT_RST_CYCLES != 16) begin : g_bad_geometry
    $error("the netlist has the default geometry only");
  end
  if (KEYON_SEED != 32'h2545_F491 || KEYON_PATTERNS != 4096 || KEYON_SHIFT_DIV != 2
      || KEYON_SE_SETTLE != 2 || KEYON_CAPTURE_PULSES != 2) begin : g_bad_profile
    $error("the netlist has the default key-on profile only");
  end
  if (KEYON_EXPECT != TB_KEYON_EXPECT || KEYON_CHAIN_MASK != TB_KEYON_MASK) begin : g_bad_keyon
    $error("the netlist has the testbench's key-on signature and chain mask only");
  end

  // NETLIST
  hlsc_lbist_netlist u_netlist (
      .clk          (clk),
      .rst_n        (rst_n),
      .keyon_en     (keyon_en),
      .apb_psel     (apb_psel),
      .apb_penable  (apb_penable),
      .apb_pwrite   (apb_pwrite),
      .apb_paddr    (apb_paddr),
      .apb_pwdata   (apb_pwdata),
      .apb_pstrb    (apb_pstrb),
      .apb_pprot    (apb_pprot),
      .apb_prdata   (apb_prdata),
      .apb_pready   (apb_pready),
      .apb_pslverr  (apb_pslverr),
      .irq          (irq),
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
      .cut_rst_n    (cut_rst_n),
      .cut_si       (cut_si),
      .cut_so       (cut_so)
  );

  // COMPARATOR NAMES
  // The testbench forces the comparator copies by their RTL names. Those names have no
  // register behind them here, so a test that forces a copy fails on the netlist.
  if (1) begin : u_misr
    logic [MISR_W-1:0] copy_a_signature_q;
    logic [MISR_W-1:0] copy_b_signature_n_q;
  end

endmodule
