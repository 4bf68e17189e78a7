// One fault report per cycle from a detecting unit.
interface hlsc_fault_if;
  import hlsc_pkg::*;

  logic        valid;
  hlsc_fault_t info;

  modport src(output valid, output info);
  modport snk(input valid, input info);
endinterface
