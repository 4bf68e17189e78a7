// Lead read presentation, from the lead port to the interrupt synchronizer.
interface hlsc_lead_rd_if;
  logic present;  // the lead presents a read in this cycle

  modport port(output present);
  modport irq(input present);
endinterface
