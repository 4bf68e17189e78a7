// Trailing read handshake, from the load replicator to the interrupt synchronizer.
interface hlsc_trail_rd_if;
  logic accept;  // a trailing read is accepted at the port in this cycle

  modport repl(output accept);
  modport irq(input accept);
endinterface
