// Phase names and counter types of the run model that the logic BIST proof twins share.
package hlsc_lbist_proof_chk_pkg;

  localparam int unsigned AGE_W = 40;
  localparam int unsigned COUNT_W = 20;
  localparam int unsigned SINCE_W = 5;
  localparam int unsigned LOAD_W = hlsc_lbist_pkg::PATTERN_W + 1;

  typedef logic [AGE_W-1:0] age_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [SINCE_W-1:0] since_t;
  typedef logic [LOAD_W-1:0] load_t;

  // PHASES OF THE SPECIFICATION
  // The order follows the run sequencer's states, which i_state compares by encoding.
  typedef enum logic [3:0] {
    PH_BOOT,         // cycle r, the init of a key-on run
    PH_IDLE,
    PH_START,        // cycle a - 1 of a software start
    PH_INIT,         // a to L(0) - 1
    PH_LOAD,
    PH_SETTLE_IN,
    PH_CAPTURE,
    PH_SETTLE_OUT,
    PH_EXIT_SETTLE,
    PH_EXIT_RESET,
    PH_ATE
  } model_phase_e;

endpackage
