// Interrupt event log as seen by the delivery to both cores.
interface hlsc_evt_if #(
    parameter int unsigned DEPTH = hlsc_pkg::EVT_DEPTH  // log entries, a power of two
);
  import hlsc_pkg::*;

  localparam int unsigned PTR_W = $clog2(DEPTH) + 1;  // wrap bit on top
  localparam int unsigned NMI_CNT_W = 2;  // NMIs owed to the lead, saturating

  // LOG STATE
  hlsc_evt_t entries[DEPTH];
  logic [DEPTH-1:0] entry_nmi;  // wake event that also drives the NMI
  logic [PTR_W-1:0] head;  // oldest entry
  logic [PTR_W-1:0] mptr;  // next entry the replaying lead has not matched
  logic [PTR_W-1:0] tail;
  logic replay;  // the replaying lead still follows the log
  logic wfi;  // the youngest lead record is a WFI

  // LEAD RECORDS OF THIS CYCLE
  logic walk_replay;  // the replay still follows the log after them
  logic walk_wfi;  // a WFI still waits for its next record
  logic [IRQ_W-1:0] walk_sleep;  // lines the lead saw since that WFI
  logic walk_nmi;
  logic [PTR_W-1:0] tail_next;
  logic nearly_full;  // lead lines are masked
  logic [NMI_CNT_W-1:0] nmi_dropped;  // NMI entries a replay drops, owed to the lead again
  logic fresh_valid;  // the records create an event, found without the match
  hlsc_evt_t fresh_evt;
  logic fresh_nmi;

  // DELIVERY TO THE LOG
  logic [PTR_W-1:0] tptr;  // next entry for the trailing core
  logic [IRQ_W-1:0] lead_irq;  // lines and NMI shown to the lead
  logic lead_nmi;
  logic lead_read;  // the lead presents a read in this cycle

  modport log(
      output entries,
      output entry_nmi,
      output head,
      output mptr,
      output tail,
      output replay,
      output wfi,
      output walk_replay,
      output walk_wfi,
      output walk_sleep,
      output walk_nmi,
      output tail_next,
      output nearly_full,
      output nmi_dropped,
      output fresh_valid,
      output fresh_evt,
      output fresh_nmi,
      input tptr,
      input lead_irq,
      input lead_nmi,
      input lead_read
  );

  modport dlv(
      input entries,
      input entry_nmi,
      input head,
      input mptr,
      input tail,
      input replay,
      input wfi,
      input walk_replay,
      input walk_wfi,
      input walk_sleep,
      input walk_nmi,
      input tail_next,
      input nearly_full,
      input nmi_dropped,
      input fresh_valid,
      input fresh_evt,
      input fresh_nmi,
      output tptr,
      output lead_irq,
      output lead_nmi,
      output lead_read
  );
endinterface
