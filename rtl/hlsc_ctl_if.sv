// Mode changes, status and statistics between the register file and the units.
interface hlsc_ctl_if;
  import hlsc_pkg::*;

  // REGISTERS TO RECOVERY
  logic             resync_req;    // a resync is wanted, held until acknowledged
  // RECOVERY TO REGISTERS
  logic             resync_ack;    // one cycle: apply the pending mode and latency now
  logic             rb_active;
  logic             rs_active;
  logic             rb_done;       // one cycle: both cores running after a rollback
  logic [15:0]      rb_cycles;     // duration of the last rollback
  logic             fence_stall;   // the lead fence holds the lead this cycle
  logic             replay;        // a replay runs
  // LEAD PORT TO REGISTERS
  logic             port_stall;    // a lead request waits on the subsystem this cycle
  logic [7:0]       port_reads;    // lead reads accepted since reset or the last flush, wrapping
  logic             port_read_wait;  // a lead read waits for room in the subsystem this cycle
  // INTERRUPT SYNCHRONIZER AND REGISTERS
  logic             evt_valid;     // one cycle: an event was logged
  hlsc_evt_t        evt;
  logic             werr_line;     // bus-error interrupt line to both cores

  modport regs(output resync_req, input resync_ack, input rb_active, input rs_active,
               input rb_done, input rb_cycles, input fence_stall, input replay, input port_stall,
               input evt_valid, input evt, output werr_line);
  modport rcv(input resync_req, output resync_ack, output rb_active, output rs_active,
              output rb_done, output rb_cycles, output fence_stall, output replay,
              input port_read_wait, input port_reads);
  modport port(output port_stall, output port_reads, output port_read_wait);
  modport irq(output evt_valid, output evt, input werr_line);
endinterface
