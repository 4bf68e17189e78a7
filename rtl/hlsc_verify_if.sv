// Verified lead records, up to two per cycle in sequence order.
interface hlsc_verify_if;
  import hlsc_pkg::*;

  logic      [1:0] valid;   // valid[1] only with valid[0]
  hlsc_rec_t [1:0] rec;

  modport src(output valid, output rec);
  modport snk(input valid, input rec);
endinterface
