// Constants, polynomials, register map and state encodings of the logic BIST.
package hlsc_lbist_pkg;

  // APB
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  // REGISTER OFFSETS
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_GEOMETRY = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_WIDTHS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_CONFIG = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_PATTERNS = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_SEED = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_EXPECT = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_SIGNATURE = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_PROGRESS = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h034;
  localparam logic [APB_ADDR_W-1:0] REG_CHAIN_MASK = 12'h100;  // word k at + 4 x k

  // REGISTER VALUES AND FIELDS
  localparam logic [APB_DATA_W-1:0] LBIST_ID_VALUE = 32'h4C42_0100;
  localparam logic [15:0] LBIST_KEY = 16'hB157;

  localparam int unsigned CTRL_START = 0;
  localparam int unsigned CTRL_ABORT = 1;
  localparam int unsigned CTRL_KEY_LSB = 16;

  localparam int unsigned CONFIG_DIV_LSB = 0;
  localparam int unsigned CONFIG_SETTLE_LSB = 4;
  localparam int unsigned CONFIG_TWO_PULSES = 8;

  localparam int unsigned STATUS_BUSY = 0;
  localparam int unsigned STATUS_DONE = 1;
  localparam int unsigned STATUS_RESULT_LSB = 2;
  localparam int unsigned STATUS_CAUSE_LSB = 4;
  localparam int unsigned STATUS_KEYON = 7;
  localparam int unsigned STATUS_ATE_MODE = 8;
  localparam int unsigned STATUS_ATE_BYPASS = 9;
  localparam int unsigned STATUS_PIN_ALARM = 10;
  localparam int unsigned STATUS_PHASE_LSB = 12;

  localparam int unsigned IRQ_DONE = 0;
  localparam int unsigned IRQ_ALARM = 1;
  localparam int unsigned IRQ_W = 2;

  // FIELD WIDTHS AND LIMITS
  localparam int unsigned DIV_CODE_W = 2;  // D = 1 << code
  localparam int unsigned DIV_COUNT_W = 3;  // cycle within a shift slot, D - 1 at most
  localparam int unsigned SETTLE_W = 4;
  localparam int unsigned PATTERN_W = 16;
  localparam int unsigned RST_COUNT_W = 8;
  localparam int unsigned MAX_CHAINS = 1024;
  localparam int unsigned MAX_CHAIN_LEN = 4096;
  localparam int unsigned MIN_CHAIN_LEN = 2;
  localparam int unsigned MAX_PATTERNS = 65535;
  localparam int unsigned MIN_RST_CYCLES = 2;
  localparam int unsigned MAX_RST_CYCLES = 255;
  localparam int unsigned MAX_SETTLE = 15;

  // RESULT
  localparam logic [1:0] RESULT_PASS = 2'b01;
  localparam logic [1:0] RESULT_FAIL = 2'b10;

  typedef enum logic [2:0] {
    CAUSE_NONE       = 3'd0,
    CAUSE_RUNNING    = 3'd1,
    CAUSE_PASS       = 3'd2,
    CAUSE_MISMATCH   = 3'd3,
    CAUSE_DISAGREE   = 3'd4,
    CAUSE_ABORT      = 3'd5,
    CAUSE_INCOMPLETE = 3'd6
  } cause_e;

  // STATUS.PHASE
  typedef enum logic [2:0] {
    PHASE_IDLE        = 3'd0,
    PHASE_INIT        = 3'd1,
    PHASE_LOAD        = 3'd2,
    PHASE_SETTLE      = 3'd3,
    PHASE_CAPTURE     = 3'd4,
    PHASE_EXIT_SETTLE = 3'd5,
    PHASE_EXIT_RESET  = 3'd6,
    PHASE_ATE         = 3'd7
  } phase_e;

  // RUN SEQUENCER
  typedef enum logic [3:0] {
    SEQ_BOOT,         // first cycle after reset
    SEQ_IDLE,         // mission
    SEQ_START,        // init cycle of a software start
    SEQ_INIT,         // SE settle before load 0
    SEQ_LOAD,
    SEQ_SETTLE_IN,    // SE low, before the capture
    SEQ_CAPTURE,
    SEQ_SETTLE_OUT,   // SE high, before the next load
    SEQ_EXIT_SETTLE,
    SEQ_EXIT_RESET,
    SEQ_ATE
  } seq_state_e;

  // COMPRESSED LOAD WINDOW
  typedef enum logic [1:0] {
    WIN_MASK,
    WIN_FILL,
    WIN_SHIFT,
    WIN_DONE
  } window_e;

  // POLYNOMIALS
  // Coefficients x^(W-1) .. x^0 of the PRPG and MISR polynomials, x^W implied
  function automatic logic [31:0] lfsr_poly(input int unsigned width);
    case (width)
      8: lfsr_poly = 32'h0000_0071;
      16: lfsr_poly = 32'h0000_A011;
      32: lfsr_poly = 32'h0040_0007;
      default: lfsr_poly = 32'h0000_0000;
    endcase
  endfunction

  function automatic logic [DIV_CODE_W-1:0] div_code_of(input int unsigned divider);
    case (divider)
      2: div_code_of = 2'd1;
      4: div_code_of = 2'd2;
      8: div_code_of = 2'd3;
      default: div_code_of = 2'd0;
    endcase
  endfunction

endpackage
