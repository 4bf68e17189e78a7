// Error response to a released write.
interface hlsc_werr_if;
  import hlsc_pkg::*;

  logic              valid;
  logic [ADDR_W-1:0] addr;
  logic [1:0]        resp;

  modport src(output valid, output addr, output resp);
  modport snk(input valid, input addr, input resp);
endinterface
