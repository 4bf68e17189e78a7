// Read port of the verified shadow state, two entries a cycle by state-load index.
interface hlsc_shadow_if;
  import hlsc_pkg::*;

  logic [1:0][SL_IDX_W-1:0] idx;
  logic [1:0][XLEN-1:0]     data;   // same cycle as idx
  logic [SEQ_W-1:0]         next_seq;
  logic [SEQ_W-1:0]         last_seq;  // last verified number

  modport ckpt(input idx, output data, output next_seq, output last_seq);
  modport rcv(output idx, input data, input next_seq, input last_seq);
endinterface
