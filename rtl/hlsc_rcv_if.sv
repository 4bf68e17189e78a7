// Rollback, resync and replay commands from the recovery sequencer.
interface hlsc_rcv_if;
  import hlsc_pkg::*;

  logic             busy;          // rollback or resync in progress, verification stopped
  logic             halt_next;     // the halt requests are high in the next cycle
  logic             discard;       // answer open reads locally, accept and drop writes
  logic             drain;         // resync drain in progress
  logic             flush;         // one cycle: empty FIFOs, cut the store buffer, rewind logs
  logic             seq_load;      // one cycle: reload the trace_in counters
  logic [SEQ_W-1:0] seq_value;     // next sequence number of both cores
  logic             replay;        // replay after a rollback in progress
  logic             replay_end;    // one cycle: drop what is left of the retained logs
  logic             safe;          // safe state
  logic             safe_entered;  // safe state decided, from the cycle safe_state rises

  // REPLAY REPORTS
  logic             rp_miss_read;  // a side-effecting read did not match its retained entry
  logic             rp_left_read;  // retained side-effecting reads remain
  logic             rp_miss_evt;   // the lead left the logged interrupt path
  logic             rp_left_evt;   // logged events remain for the lead
  logic             fwd_open;      // split mode: a trailing read presented or forwarded and open
  logic             fwd_write_open;  // split mode: a trailing write presented, held or unanswered

  modport rcv(
      output busy, output halt_next, output discard, output drain, output flush, output seq_load, output seq_value,
      output replay, output replay_end, output safe, output safe_entered,
      input rp_miss_read, input rp_left_read, input rp_miss_evt, input rp_left_evt,
      input fwd_open, input fwd_write_open
  );

  modport unit(
      input busy, input halt_next, input discard, input drain, input flush, input seq_load, input seq_value,
      input replay, input replay_end, input safe, input safe_entered
  );

  modport repl(
      input busy, input halt_next, input discard, input drain, input flush, input seq_load, input seq_value,
      input replay, input replay_end, input safe, input safe_entered,
      output rp_miss_read, output rp_left_read, output fwd_open, output fwd_write_open
  );

  modport irq(
      input busy, input halt_next, input discard, input drain, input flush, input seq_load, input seq_value,
      input replay, input replay_end, input safe, input safe_entered,
      output rp_miss_evt, output rp_left_evt
  );
endinterface
