// Reasons to close the lead fence, gathered by the recovery sequencer.
interface hlsc_fence_if;
  import hlsc_pkg::*;

  logic             shim_full;     // lead shim cannot take two records a cycle for the reaction time
  logic             sb_full;       // free entries may not cover every store still able to retire
  logic             sb_empty;      // store buffer holds nothing
  logic             sb_written;    // every retired lead store has reached the store buffer
  logic             evt_hold;      // replay: hold the lead at a logged event
  logic [SEQ_W-1:0] evt_seq;
  logic             evt_last;      // the event fence stands at lead_last
  logic             pace_en;       // pace limit, registered
  logic [SEQ_W-1:0] pace_seq;      // lead_last or lead_last + 1

  modport cmp(output shim_full);
  modport sb(output sb_full, output sb_empty, output sb_written);
  modport irq(output evt_hold, output evt_seq, output evt_last, output pace_en, output pace_seq);
  modport rcv(input shim_full, input sb_full, input sb_empty, input sb_written, input evt_hold,
              input evt_seq, input evt_last, input pace_en, input pace_seq);
endinterface
