// Retirement records leaving a trace_in unit, two per cycle in sequence order.
interface hlsc_rec_if;
  import hlsc_pkg::*;

  logic      [      1:0] valid;  // slot 1 only with slot 0
  hlsc_rec_t [      1:0] rec;
  logic      [SEQ_W-1:0] last_seq;  // last number presented, registered, 0xFFFF after reset
  logic      [SEQ_W-1:0] peek_last_seq;  // last number including the commit port this cycle

  // RECORDS ON THE COMMIT PORT THIS CYCLE
  // Classified and numbered as they will be registered, without the stamp
  logic      [      1:0] peek_valid;
  hlsc_rec_t [      1:0] peek_rec;

  modport src(
      output valid,
      output rec,
      output last_seq,
      output peek_last_seq,
      output peek_valid,
      output peek_rec
  );
  modport snk(
      input valid,
      input rec,
      input last_seq,
      input peek_last_seq,
      input peek_valid,
      input peek_rec
  );
endinterface
