// Free-running cycle count used for timestamps and deadlines.
interface hlsc_time_if;
  import hlsc_pkg::*;

  logic [TS_W-1:0] now;

  modport src(output now);
  modport snk(input now);
endinterface
