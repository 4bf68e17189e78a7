`timescale 1ns / 1ps

package hlsc_lbist_tb_pkg;

  // REFERENCE MODEL
  import "DPI-C" function int lbist_ref_init(
    string table_file,
    int chains,
    int chain_len,
    int channels,
    int prpg_w,
    int misr_w,
    int cut_rst_cycles
  );
  import "DPI-C" function void lbist_ref_set_fault(
    int kind,
    int node
  );
  import "DPI-C" function void lbist_ref_set_mask_word(
    int k,
    int bits
  );
  import "DPI-C" function int lbist_ref_run(
    int seed,
    int patterns,
    int shift_div,
    int se_settle,
    int capture_pulses
  );
  import "DPI-C" function int lbist_ref_run_zero(int patterns);
  import "DPI-C" function int lbist_ref_run_unknown();
  import "DPI-C" function int lbist_ref_period(
    int shift_div,
    int se_settle,
    int capture_pulses
  );
  import "DPI-C" function int lbist_ref_result_latency(int se_settle);
  import "DPI-C" function int lbist_ref_run_cycles(
    int patterns,
    int shift_div,
    int se_settle,
    int capture_pulses
  );
  import "DPI-C" function void lbist_ref_ate_reset();
  import "DPI-C" function int lbist_ref_ate_pattern(
    int rng_seed,
    int care_bits
  );
  import "DPI-C" function int lbist_ref_ate_unencodable();
  import "DPI-C" function int lbist_ref_ate_window_cycles();
  import "DPI-C" function int lbist_ref_ate_si(int k);
  import "DPI-C" function void lbist_ref_ate_apply_window();
  import "DPI-C" function int lbist_ref_ate_so(int s);
  import "DPI-C" function int lbist_ref_ate_so_unknown(int s);
  import "DPI-C" function int lbist_ref_ate_care_ok();
  import "DPI-C" function void lbist_ref_ate_capture(int pulses);
  import "DPI-C" function void lbist_ref_bypass_reset();
  import "DPI-C" function int lbist_ref_bypass_shift(int in_bits);
  import "DPI-C" function void lbist_ref_bypass_capture(int pulses);
  import "DPI-C" function int lbist_ref_keyon_signature();

  // REGISTER MAP
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_GEOMETRY = 12'h004;
  localparam logic [11:0] REG_WIDTHS = 12'h008;
  localparam logic [11:0] REG_CTRL = 12'h010;
  localparam logic [11:0] REG_CONFIG = 12'h014;
  localparam logic [11:0] REG_PATTERNS = 12'h018;
  localparam logic [11:0] REG_SEED = 12'h01C;
  localparam logic [11:0] REG_EXPECT = 12'h020;
  localparam logic [11:0] REG_STATUS = 12'h024;
  localparam logic [11:0] REG_SIGNATURE = 12'h028;
  localparam logic [11:0] REG_PROGRESS = 12'h02C;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h030;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h034;
  localparam logic [11:0] REG_CHAIN_MASK = 12'h100;

  localparam logic [15:0] CTRL_KEY = 16'hB157;
  localparam logic [31:0] CTRL_START = {CTRL_KEY, 16'h0001};
  localparam logic [31:0] CTRL_ABORT = {CTRL_KEY, 16'h0002};

  // Result pair on lbist_result and STATUS.RESULT
  localparam logic [1:0] RESULT_PASS = 2'b01;
  localparam logic [1:0] RESULT_FAIL = 2'b10;

  typedef enum int unsigned {
    CAUSE_NONE       = 0,
    CAUSE_RUNNING    = 1,
    CAUSE_PASS       = 2,
    CAUSE_MISMATCH   = 3,
    CAUSE_DISAGREE   = 4,
    CAUSE_ABORT      = 5,
    CAUSE_INCOMPLETE = 6
  } cause_e;

  typedef enum int unsigned {
    PHASE_IDLE        = 0,
    PHASE_INIT        = 1,
    PHASE_LOAD        = 2,
    PHASE_SETTLE      = 3,
    PHASE_CAPTURE     = 4,
    PHASE_EXIT_SETTLE = 5,
    PHASE_EXIT_RESET  = 6,
    PHASE_ATE         = 7
  } phase_e;

  // Fault kinds of the CUT, numbered as the model takes them
  typedef enum int {
    FAULT_NONE = 0,
    FAULT_SA0  = 1,
    FAULT_SA1  = 2,
    FAULT_STR  = 3,
    FAULT_STF  = 4
  } fault_e;

  // A run profile, as CONFIG, PATTERNS and SEED hold it
  typedef struct {
    int unsigned patterns;
    int unsigned shift_div;  // D: 1, 2, 4 or 8
    int unsigned se_settle;  // S
    int unsigned pulses;     // C: 1 or 2
    logic [31:0] seed;
  } profile_t;

  // STATUS FIELDS
  function automatic bit status_busy(logic [31:0] status);
    return status[0];
  endfunction

  function automatic bit status_done(logic [31:0] status);
    return status[1];
  endfunction

  function automatic logic [1:0] status_result(logic [31:0] status);
    return status[3:2];
  endfunction

  function automatic int unsigned status_cause(logic [31:0] status);
    return int'(status[6:4]);
  endfunction

  function automatic bit status_keyon(logic [31:0] status);
    return status[7];
  endfunction

  function automatic bit status_ate_mode(logic [31:0] status);
    return status[8];
  endfunction

  function automatic bit status_ate_bypass(logic [31:0] status);
    return status[9];
  endfunction

  function automatic bit status_pin_alarm(logic [31:0] status);
    return status[10];
  endfunction

  function automatic int unsigned status_phase(logic [31:0] status);
    return int'(status[14:12]);
  endfunction

  // CONFIG ENCODING
  function automatic logic [1:0] shift_div_code(int unsigned shift_div);
    case (shift_div)
      1: return 2'd0;
      2: return 2'd1;
      4: return 2'd2;
      default: return 2'd3;
    endcase
  endfunction

  function automatic logic [31:0] config_word(int unsigned shift_div, int unsigned se_settle,
                                              int unsigned pulses);
    logic [31:0] word;
    word = '0;
    word[1:0] = shift_div_code(shift_div);
    word[7:4] = 4'(se_settle);
    word[8] = pulses == 2;
    return word;
  endfunction

  function automatic string cause_name(int unsigned cause);
    case (cause)
      CAUSE_NONE: return "NONE";
      CAUSE_RUNNING: return "RUNNING";
      CAUSE_PASS: return "PASS";
      CAUSE_MISMATCH: return "MISMATCH";
      CAUSE_DISAGREE: return "DISAGREE";
      CAUSE_ABORT: return "ABORT";
      CAUSE_INCOMPLETE: return "INCOMPLETE";
      default: return $sformatf("cause %0d", cause);
    endcase
  endfunction

endpackage
