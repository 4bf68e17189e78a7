// Oldest unverified lead writes offered to the compare for the store check.
interface hlsc_wchk_if;
  import hlsc_pkg::*;

  logic     [1:0] valid;   // registered, valid[1] only with valid[0]
  hlsc_wr_t [1:0] ent;     // ent[0] is the oldest unverified write
  logic           room;    // the array can take another write
  logic     [1:0] take;    // verified at the end of this cycle, take[1] only with take[0]

  modport sb(output valid, output ent, output room, input take);
  modport cmp(input valid, input ent, input room, output take);
endinterface
