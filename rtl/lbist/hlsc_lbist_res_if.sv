// Signature and outcome for the status registers.
interface hlsc_lbist_res_if #(
    parameter int unsigned MISR_W = 32
);
  import hlsc_lbist_pkg::*;

  logic   [MISR_W-1:0] signature;
  logic   [       1:0] result;
  cause_e              cause;

  modport misr(output signature, output result, output cause);
  modport regs(input signature, input result, input cause);
endinterface
