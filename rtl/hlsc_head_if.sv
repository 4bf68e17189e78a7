// Head of a record FIFO, up to two records taken per cycle.
interface hlsc_head_if;
  import hlsc_pkg::*;

  logic      [1:0] valid;            // valid[1] only with valid[0]
  hlsc_rec_t [1:0] rec;              // rec[0] is the oldest
  logic      [1:0] pop;              // taken this cycle, pop[1] only with pop[0]
  logic [FIFO_CNT_W-1:0] count;      // records held, registered

  modport fifo(output valid, output rec, output count, input pop);
  modport cmp(input valid, input rec, input count, output pop);
endinterface
