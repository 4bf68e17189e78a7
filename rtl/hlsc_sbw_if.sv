// Lead write captured into the store buffer.
interface hlsc_sbw_if;
  import hlsc_pkg::*;

  logic     valid;
  logic     ready;
  hlsc_wr_t wr;
  logic     se;            // address lies in a side-effecting region

  modport port(output valid, output wr, output se, input ready);
  modport sb(input valid, input wr, input se, output ready);
endinterface
