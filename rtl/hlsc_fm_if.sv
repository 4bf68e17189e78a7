// Decisions and records of the fault manager.
interface hlsc_fm_if;
  import hlsc_pkg::*;

  logic                              rollback;   // one cycle: start a rollback
  logic                              safe;       // safe state, sticky until reset
  logic [NUM_FSRC-1:0]               fault;      // one cycle per reported fault, by source
  logic                              ff_valid;
  hlsc_fault_t                       ff;         // first fault
  logic [NUM_FSRC-1:0][BUCKET_W-1:0] bucket;
  logic                              ff_clear;   // from the registers
  logic [NUM_FSRC-1:0]               leak_restart; // a leak period was written

  modport fm(output rollback, output safe, output fault, output ff_valid, output ff,
             output bucket, input ff_clear, input leak_restart);
  modport rcv(input rollback, input safe);
  modport regs(input rollback, input safe, input fault, input ff_valid, input ff, input bucket,
               output ff_clear, output leak_restart);
endinterface
