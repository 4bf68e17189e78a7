// Run configuration from the register file.
interface hlsc_lbist_cfg_if #(
    parameter int unsigned CHAINS = 64,
    parameter int unsigned PRPG_W = 32,
    parameter int unsigned MISR_W = 32
);
  import hlsc_lbist_pkg::*;

  logic [DIV_CODE_W-1:0] shift_div_code;
  logic [  SETTLE_W-1:0] se_settle;
  logic                  two_pulses;
  logic [ PATTERN_W-1:0] patterns;
  logic [    PRPG_W-1:0] seed;
  logic [    MISR_W-1:0] expected;
  logic [    CHAINS-1:0] chain_mask;

  modport regs(
      output shift_div_code,
      output se_settle,
      output two_pulses,
      output patterns,
      output seed,
      output expected,
      output chain_mask
  );

  modport unit(
      input shift_div_code,
      input se_settle,
      input two_pulses,
      input patterns,
      input seed,
      input expected,
      input chain_mask
  );
endinterface
