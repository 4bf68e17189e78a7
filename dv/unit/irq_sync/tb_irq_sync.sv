// Random and directed traffic through the interrupt synchronizer against models of both cores.
module tb_irq_sync;
  import hlsc_pkg::*;
  import irq_sync_tb_pkg::*;

  localparam int unsigned ERROR_PRINTS = 20;
  localparam int unsigned WATCHDOG = 5000;

  // SETTINGS
  int unsigned latency;  // verification delay in cycles
  int unsigned cycles;
  int unsigned rb_period;  // mean cycles between rollbacks, 0 for none
  int unsigned trail_stall;  // percent of cycles in which the trailing core retires nothing
  int unsigned lead_stall;
  int          lead_width;  // most records the lead retires in a cycle
  int unsigned line_idle;  // mean cycles a device line stays low
  int unsigned nmi_period;  // mean cycles between NMI requests, 0 for none
  int unsigned handler_max;
  bit          diverge;  // the lead leaves the logged path in every second replay
  bit          split_phase;  // a resync into split mode and back
  bit          reset_phase;  // a reset in mid-traffic
  bit          wrap_phase;  // numbers jump close to 2^16 early in the run
  int          trail_lag;  // the trailing core retires each record this many cycles late, -1 off
  bit          cutoff;  // every trailing record must meet its cut-off of L - 1 cycles
  bit          late_cutoff;  // as cutoff, except after S or S + 1 at its own cut-off
  string       scenario;  // directed case run before the random traffic
  int          handler_wfi;  // records left in the NMI handler at its WFI, 1 puts MRET right after
  int          chain_stride;  // records from one WFI to the next in the WFI stretch
  bit          reads;  // the trailing core reads its loads, answered three cycles later
  int unsigned seed;

  // CLOCK AND RESET
  logic        clk = 1'b0;
  logic        rst_n;

  always #5 clk = !clk;

  // DUT
  hlsc_cfg_if cfg_bus ();
  hlsc_rcv_if rcv_bus ();
  hlsc_rec_if lead_rec ();
  hlsc_rec_if trail_rec ();
  hlsc_verify_if verify_bus ();
  hlsc_lead_rd_if lead_rd ();
  hlsc_fence_if fence_bus ();
  hlsc_ctl_if ctl_bus ();
  hlsc_trail_rd_if trail_rd ();

  logic [IRQ_EXT_W-1:0] irq_in;
  logic                 nmi_in;
  logic [    IRQ_W-1:0] lead_irq;
  logic                 lead_nmi;
  logic [    IRQ_W-1:0] trail_irq;
  logic                 trail_nmi;
  logic                 trail_fence_en;
  logic [    SEQ_W-1:0] trail_fence_seq;

  hlsc_irq_sync u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg_bus),
      .rcv            (rcv_bus),
      .irq_in         (irq_in),
      .nmi_in         (nmi_in),
      .lead_rec       (lead_rec),
      .trail_rec      (trail_rec),
      .trail_rd       (trail_rd),
      .verify         (verify_bus),
      .fence          (fence_bus),
      .ctl            (ctl_bus),
      .lead_rd        (lead_rd),
      .lead_irq       (lead_irq),
      .lead_nmi       (lead_nmi),
      .trail_irq      (trail_irq),
      .trail_nmi      (trail_nmi),
      .trail_fence_en (trail_fence_en),
      .trail_fence_seq(trail_fence_seq)
  );

  // Signals of the interfaces that this unit does not use
  assign fence_bus.shim_full  = 1'b0;
  assign fence_bus.sb_full    = 1'b0;
  assign fence_bus.sb_empty   = 1'b1;
  assign fence_bus.sb_written = 1'b1;
  assign rcv_bus.rp_miss_read = 1'b0;
  assign rcv_bus.rp_left_read = 1'b0;
  assign ctl_bus.resync_req   = 1'b0;
  assign ctl_bus.port_stall   = 1'b0;
  assign ctl_bus.port_read_wait = 1'b0;
  assign ctl_bus.port_reads   = '0;

  // MODEL STATE
  core_model lead;
  core_model trail;
  mode_e mode;
  longint cycle;
  int errors;

  // Commit ports and trace registers
  item_t lead_commit[$];
  item_t trail_commit[$];
  logic [SEQ_W-1:0] lead_last;
  logic [SEQ_W-1:0] trail_last;
  bit lead_stop;
  bit trail_stop;

  // Histories by record number
  item_t lead_hist[int];
  item_t orig_hist[int];
  longint lead_cycle[int];
  longint trail_cycle[int];
  arch_t lead_snap[int];

  // Verification
  logic [SEQ_W-1:0] next_verify;
  logic [SEQ_W-1:0] verified_last;
  bit verify_stop;

  // Sequencer
  logic busy;
  logic halt_next;  // busy in the next cycle
  logic discard;
  logic drain;
  logic flush;
  logic seq_load;
  logic [SEQ_W-1:0] seq_value;
  logic replay;
  logic replay_end;
  logic lead_fence_en;
  logic [SEQ_W-1:0] lead_fence_seq;
  logic lead_drain;  // lead fence closed for a resync
  bit window;  // records up to end_seq re-execute logged events
  bit end_seen;  // the replay ended in the last cycle
  logic [SEQ_W-1:0] end_seq;  // last record of the logged path still to replay
  logic [SEQ_W-1:0] halt_seq;  // lead_last at the halt
  bit diverged;
  bit diverge_cut;  // the window ends at the record that left the path
  bit cut_after;  // that record still completes a logged event (an inserted WFI)
  logic [SEQ_W-1:0] diverge_seq;
  mode_e prev_mode;
  bit force_diverge;
  bit change_pending;  // the program changed at change_seq, not yet retired
  logic [SEQ_W-1:0] change_seq;
  bit miss_seen;
  bit expect_miss;
  bit nmi_dropped;
  bit lead_took_nmi;  // the lead retired an NMI trap in the last cycle
  longint replay_end_cycle;
  int rollbacks;
  int replays_early;
  int replays_normal;
  int forced_wfi;
  int forced_wfi_after_wfi;
  int forced_mask;
  int forced_mask_nmi;

  // Devices
  logic [IRQ_W-1:0] line;
  longint line_since[IRQ_W];
  longint line_clear[IRQ_W];
  longint nmi_since;
  bit nmi_open;
  int nmi_high;
  logic werr_line;

  // Expected events
  logic [IRQ_W-1:0] lines_prev;
  logic nmi_prev;
  bit wfi_open;
  logic [SEQ_W-1:0] wfi_seq;
  logic [IRQ_W-1:0] wfi_lines;
  logic wfi_nmi;  // lead_nmi seen since the WFI
  hlsc_evt_t expect_evt[$];
  int events_logged;
  int wakes_logged;
  int nmis_verified;
  int irqs_verified;
  int deliveries;
  int full_cycles;
  int max_lag;

  // Events the trailing core has not taken, and whether the list is complete. It is not
  // complete from a rollback until the trailing core has passed the records of the replay.
  hlsc_evt_t trail_todo[$];
  bit todo_late[$];  // logged while a replay ran, delivered a cycle later
  bit todo_nmi[$];  // a wake event that also drives the NMI
  bit todo_valid;
  bit busy_prev;
  int fence_checks;
  int open_checks;
  int tight_events;  // events whose S the trailing core retired exactly L - 2 cycles late
  int late_events;  // records after an event record at its cut-off, late by one cycle
  int delivered_next;  // the last S + 1 the trailing core retired
  int same_cycle_events;
  int keep_checks;  // cycles in which a lead after its WFI had to keep what it saw
  longint nmi_rise_cycle;
  bit nmi_taken_prev;
  bit nmi_owed_more;  // a directed case owes the lead a further NMI
  int lead_nmis;
  int trail_nmis_taken;

  // Trailing reads, by record number
  longint read_at[int];  // AR handshake
  longint read_ready[int];  // first cycle the load may retire
  int reads_accepted;
  int read_steps;  // step 3 started by the read of S + 1
  int wake_reads;  // of those, at a wake event with S retired within L - 6 cycles
  int reads_ahead;  // reads of records after S + 1 while the read of S + 1 was open
  int read_of_next;  // the record S + 1 whose read ended its step, -1 when none is open

  assign cfg_bus.cfg.mode       = mode;
  assign cfg_bus.cfg.mode_next  = mode;
  assign cfg_bus.cfg.latency    = LAT_W'(latency);
  assign cfg_bus.cfg.wr_timeout = '0;
  assign cfg_bus.cfg.region     = '0;
  assign cfg_bus.cfg.threshold  = '0;
  assign cfg_bus.cfg.leak       = '0;

  assign rcv_bus.busy           = busy;
  assign rcv_bus.halt_next      = halt_next;
  assign rcv_bus.discard        = discard;
  assign rcv_bus.drain          = drain;
  assign rcv_bus.flush          = flush;
  assign rcv_bus.seq_load       = seq_load;
  assign rcv_bus.seq_value      = seq_value;
  assign rcv_bus.replay         = replay;
  assign rcv_bus.replay_end     = replay_end;
  assign rcv_bus.safe           = 1'b0;
  assign ctl_bus.werr_line      = werr_line;
  assign irq_in                 = line[IRQ_EXT_W-1:0];

  function automatic void fail(string text);
    errors++;
    if (errors <= ERROR_PRINTS) $error("cycle %0d: %s", cycle, text);
  endfunction

  function automatic int pick(int unsigned range);
    return int'($urandom_range(range - 1, 0));
  endfunction

  // LEAD FENCE, REGISTERED AS THE RECOVERY SEQUENCER DOES
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lead_fence_en  <= 1'b1;
      lead_fence_seq <= '1;
    end else if (busy || lead_drain) begin
      lead_fence_en  <= 1'b1;
      lead_fence_seq <= lead_rec.peek_last_seq;
    end else begin
      lead_fence_en  <= fence_bus.evt_hold;
      lead_fence_seq <= fence_bus.evt_seq;
    end
  end

  // STATE RESET
  task automatic clear_model();
    lead.reset();
    trail.reset();
    lead_commit  = {};
    trail_commit = {};
    lead_last    = '1;
    trail_last   = '1;
    lead_stop    = 1'b0;
    trail_stop   = 1'b0;
    lead_hist.delete();
    orig_hist.delete();
    lead_cycle.delete();
    trail_cycle.delete();
    lead_snap.delete();
    next_verify    = '0;
    verified_last  = '1;
    verify_stop    = 1'b0;
    busy           = 1'b0;
    halt_next      = 1'b0;
    discard        = 1'b0;
    drain          = 1'b0;
    flush          = 1'b0;
    seq_load       = 1'b0;
    seq_value      = '0;
    replay         = 1'b0;
    replay_end     = 1'b0;
    lead_drain     = 1'b0;
    window         = 1'b0;
    end_seen       = 1'b0;
    diverged       = 1'b0;
    diverge_cut    = 1'b0;
    force_diverge  = 1'b0;
    change_pending = 1'b0;
    prev_mode      = MODE_ROLLBACK;
    miss_seen      = 1'b0;
    expect_miss    = 1'b0;
    nmi_dropped    = 1'b0;
    lead_took_nmi  = 1'b0;
    line           = '0;
    werr_line      = 1'b0;
    nmi_in         = 1'b0;
    nmi_open       = 1'b0;
    nmi_high       = 0;
    lines_prev     = '0;
    nmi_prev       = 1'b0;
    wfi_open       = 1'b0;
    wfi_nmi        = 1'b0;
    expect_evt     = {};
    trail_todo     = {};
    todo_late      = {};
    todo_nmi       = {};
    todo_valid     = 1'b1;
    busy_prev      = 1'b0;
    nmi_rise_cycle = -100;
    nmi_taken_prev = 1'b0;
    nmi_owed_more  = 1'b0;
    mode           = MODE_ROLLBACK;
    for (int i = 0; i < IRQ_W; i++) begin
      line_since[i] = -1;
      line_clear[i] = -1;
    end
    lead_rec.valid          = '0;
    lead_rec.rec            = '0;
    lead_rec.last_seq       = '1;
    lead_rec.peek_last_seq  = '1;
    lead_rec.peek_valid     = '0;
    lead_rec.peek_rec       = '0;
    trail_rec.valid         = '0;
    trail_rec.rec           = '0;
    trail_rec.last_seq      = '1;
    trail_rec.peek_last_seq = '1;
    trail_rec.peek_valid    = '0;
    trail_rec.peek_rec      = '0;
    trail_rd.accept         = 1'b0;
    verify_bus.valid        = '0;
    verify_bus.rec          = '0;
    clear_reads();
  endtask

  task automatic clear_reads();
    read_at.delete();
    read_ready.delete();
    read_of_next = -1;
    trail.quiet  = 1'b0;
  endtask

  // EXPECTED EVENTS FROM THE LEAD RECORDS NOW ON THE PORT
  task automatic expect_events(ref item_t items[$]);
    hlsc_evt_t appended    [$];
    bit        appended_nmi[$];
    foreach (items[k]) begin
      item_t it;
      bit    trap_evt;
      bit    logged;
      it       = items[k];
      trap_evt = it.kind == KIND_TRAP && it.trap_kind != TRAP_EXC;
      if (diverge_cut && !cut_after && window && it.seq == diverge_seq) window = 1'b0;
      logged = mode != MODE_SPLIT && !(window && seq_at_or_before(it.seq, end_seq));
      if (window && seq_before(end_seq, it.seq)) begin
        window = 1'b0;
        logged = mode != MODE_SPLIT;
      end

      if (wfi_open) begin
        if (!trap_evt && logged) begin
          // Only a lead in its NMI handler wakes on the NMI without taking it
          appended.push_back('{seq: wfi_seq, kind: EVT_WAKE, lines: wfi_lines | lines_prev});
          appended_nmi.push_back((wfi_nmi || nmi_prev) && lead_snap.exists(
              int'(wfi_seq)
          ) && lead_snap[int'(wfi_seq)].nmi_active);
        end
        wfi_open = 1'b0;
      end
      if (trap_evt && logged) begin
        appended.push_back('{seq: it.seq - 1'b1,
                           kind: it.trap_kind == TRAP_NMI ? EVT_NMI : EVT_IRQ,
                           lines: it.trap_kind == TRAP_NMI ? '0 : line_of_cause(it.cause)});
        appended_nmi.push_back(1'b0);
      end
      if (diverge_cut && cut_after && window && it.seq == diverge_seq) window = 1'b0;
      if (it.kind == KIND_WFI && mode != MODE_SPLIT) begin
        wfi_open  = 1'b1;
        wfi_seq   = it.seq;
        wfi_lines = '0;
        wfi_nmi   = 1'b0;
      end
    end
    if (wfi_open) begin
      wfi_lines = wfi_lines | lines_prev;
      wfi_nmi   = wfi_nmi || nmi_prev;
    end
    events_logged += appended.size();
    foreach (appended[k]) begin
      trail_todo.push_back(appended[k]);
      todo_late.push_back(replay);
      todo_nmi.push_back(appended_nmi[k]);
    end
    foreach (appended[k]) if (appended[k].kind == EVT_WAKE) wakes_logged++;
    expect_evt = appended;
  endtask

  // CHECKS ON THE OUTPUTS OF THIS CYCLE
  task automatic check_outputs();
    bit               keep_open;
    logic [IRQ_W-1:0] keep_lines;
    bit               keep_nmi;
    // Event reports
    if (ctl_bus.evt_valid != (expect_evt.size() != 0)) begin
      fail($sformatf(
           "event report %0b, expected %0d events (S=%0d), replay window %0b to %0d",
           ctl_bus.evt_valid,
           expect_evt.size(),
           expect_evt.size() != 0 ? expect_evt[0].seq : 0,
           window,
           end_seq
           ));
    end else if (ctl_bus.evt_valid && ctl_bus.evt != expect_evt[$]) begin
      fail($sformatf(
           "event S=%0d kind %s lines %b, expected S=%0d kind %s lines %b",
           ctl_bus.evt.seq,
           ctl_bus.evt.kind.name(),
           ctl_bus.evt.lines,
           expect_evt[$].seq,
           expect_evt[$].kind.name(),
           expect_evt[$].lines
           ));
    end

    // A lead that has retired a WFI and not the record after it keeps every line and the NMI
    // it has seen since the WFI record, outside a halt and a replay. The records of the last
    // cycle count, as the design takes them from the commit port.
    if (lead_commit.size() != 0) begin
      keep_open  = lead_commit[$].kind == KIND_WFI && mode != MODE_SPLIT;
      keep_lines = lines_prev;
      keep_nmi   = nmi_prev;
    end else begin
      keep_open  = wfi_open;
      keep_lines = wfi_lines | lines_prev;
      keep_nmi   = wfi_nmi || nmi_prev;
    end
    keep_open = keep_open && (keep_lines != '0 || keep_nmi);
    if (keep_open && mode != MODE_SPLIT && !busy && !replay) begin
      keep_checks++;
      if ((lead_irq & keep_lines) != keep_lines || (keep_nmi && !lead_nmi)) begin
        fail($sformatf(
             "lead lines %b and NMI %0b after its WFI at %0d, it has seen %b and %0b",
             lead_irq,
             lead_nmi,
             wfi_seq,
             keep_lines,
             keep_nmi
             ));
      end
    end

    // Lead lines masked while the log is nearly full, except for such a lead. The occupancy
    // is read from the design, because the model does not follow verification entry by
    // entry.
    if (mode != MODE_SPLIT && u_dut.lstep_q == 1'b0 &&
        4'(u_dut.u_log.tail_q - u_dut.u_log.head_q) >= 4'(EVT_MASK_AT) && !keep_open) begin
      full_cycles++;
      if (lead_irq != '0 || lead_nmi) fail("lead lines presented with the log nearly full");
    end

    check_trailing();

    // The lead sees lead_nmi low in the cycle after it takes the last NMI it was owed
    if (nmi_taken_prev && lead_nmi && !replay && !nmi_dropped && !nmi_owed_more &&
        cycle > nmi_rise_cycle + 8 && cycle > replay_end_cycle + 4) begin
      fail("lead_nmi still high in the cycle after the lead took its NMI");
    end

    // Split mode
    if (mode == MODE_SPLIT && !busy && !drain && prev_mode == MODE_SPLIT) begin
      if (trail_fence_en) fail("trailing fence in force in split mode");
      if (trail_irq != lead_irq) fail("split mode lines differ between the cores");
      if (ctl_bus.evt_valid) fail("event logged in split mode");
    end

    // A dropped NMI is latched again. The latch may still be masked, or already taken.
    if (nmi_dropped && (lead_nmi || u_dut.nmi_count_q != '0 || lead_took_nmi)) nmi_dropped = 1'b0;
    if (nmi_dropped && !replay && cycle > replay_end_cycle + 20) begin
      fail("NMI dropped at the end of a replay was not presented again");
      nmi_dropped = 1'b0;
    end

    if (rcv_bus.rp_miss_evt) begin
      miss_seen = 1'b1;
      if (!diverged) fail("replay miss reported although the lead kept to the logged path");
    end
  endtask

  // TRAILING FENCE AND DELIVERY
  // The fence must be the earlier of lead_last and the hold point of the oldest event the
  // trailing core has not taken. The event at S is driven, and the fence opens to S + 1,
  // in cycle max(u + 1, e + 2), where u is the cycle the trailing core retired S and e the
  // cycle the lead record S + 1 appeared on the lead port.
  task automatic check_trailing();
    logic [SEQ_W-1:0] expect_fence;
    logic [IRQ_W-1:0] expect_irq;
    logic             expect_nmi;
    logic [SEQ_W-1:0] hold;
    bit               open;
    if (mode == MODE_SPLIT || prev_mode == MODE_SPLIT || busy || busy_prev || halt_next || drain ||
        replay ||
        !todo_valid) begin
      return;
    end
    expect_fence = lead_last;
    expect_irq   = '0;
    expect_nmi   = 1'b0;

    // The records on the lead port in the last cycle hold the fence at the first event they
    // create, before the log has it
    for (int k = lead_commit.size() - 1; k >= 0; k--) begin
      item_t             it;
      logic  [SEQ_W-1:0] before_it;
      bit                after_wfi;
      it        = lead_commit[k];
      before_it = it.seq - 1'b1;
      // A WFI before a flush opens no wake, and wfi_open follows that like the design
      if (k > 0) after_wfi = lead_commit[k-1].kind == KIND_WFI;
      else after_wfi = wfi_open;
      if ((it.kind == KIND_TRAP && it.trap_kind != TRAP_EXC) || after_wfi) expect_fence = before_it;
    end

    if (trail_todo.size() != 0) begin
      hlsc_evt_t             evt;
      logic      [SEQ_W-1:0] after;
      evt = trail_todo[0];
      after = evt.seq + 1'b1;
      open = trail_cycle.exists(int'(evt.seq)) && lead_cycle.exists(int'(after)) &&
          cycle >= trail_cycle[int'(evt.seq)] + 1 &&
          cycle >= lead_cycle[int'(after)] + (todo_late[0] ? 3 : 2);
      hold = evt.seq + SEQ_W'(open);
      if (seq_before(hold, lead_last)) expect_fence = hold;
      if (open) begin
        open_checks++;
        // A wake event drives its lines, and the NMI as well when the lead saw it asleep
        if (evt.kind == EVT_NMI) expect_nmi = 1'b1;
        else begin
          expect_irq = evt.lines;
          expect_nmi = evt.kind == EVT_WAKE && todo_nmi[0];
        end
      end
    end
    fence_checks++;
    if (!trail_fence_en || trail_fence_seq != expect_fence) begin
      fail($sformatf(
           "trailing fence %0b/%0d, expected %0d (lead_last %0d, %0d events to take)",
           trail_fence_en,
           trail_fence_seq,
           expect_fence,
           lead_last,
           trail_todo.size()
           ));
    end
    if (trail_irq != expect_irq || trail_nmi != expect_nmi) begin
      fail($sformatf(
           "trailing lines %b and NMI %0b, expected %b and %0b",
           trail_irq,
           trail_nmi,
           expect_irq,
           expect_nmi
           ));
    end
  endtask

  // TRAILING READS
  // A load retires no earlier than the cycle of its R beat, three cycles after the handshake.
  // One read a cycle is presented, for the oldest load that the fence admits, and the core
  // then retires every record up to that load without an interrupt.
  task automatic trail_reads(ref int width);
    item_t pred[$];
    int    open;
    trail.predict(trail_irq, trail_nmi, 8, pred);
    foreach (pred[k]) begin
      int n;
      n = int'(pred[k].seq);
      if (k < width && pred[k].kind == KIND_LOAD &&
          !(read_ready.exists(n) && cycle >= read_ready[n])) begin
        width = k;
        break;
      end
    end
    open = read_at.size();
    if (trail_stop || busy || halt_next || flush || seq_load || open >= 8) return;
    foreach (pred[k]) begin
      int n;
      n = int'(pred[k].seq);
      if (trail_fence_en && !seq_at_or_before(pred[k].seq, trail_fence_seq)) break;
      if (!(pred[k].kind inside {KIND_LOAD, KIND_OTHER})) break;
      if (pred[k].kind == KIND_LOAD && !read_at.exists(n)) begin
        trail_rd.accept  = 1'b1;
        read_at[n]       = cycle;
        read_ready[n]    = cycle + 3 + pick(2);
        trail.quiet      = 1'b1;
        trail.quiet_until = pred[k].seq;
        reads_accepted++;
        if (read_of_next >= 0 && n != read_of_next) reads_ahead++;
        // The read of S + 1 ends the step, so the event is taken
        if (trail_todo.size() != 0 && pred[k].seq == trail_todo[0].seq + 1'b1) begin
          logic [SEQ_W-1:0] at;
          at = trail_todo[0].seq;
          read_steps++;
          read_of_next = n;
          if (trail_todo[0].kind == EVT_WAKE && trail_cycle.exists(int'(at)) &&
              lead_cycle.exists(int'(at)) && lead_cycle.exists(n) &&
              trail_cycle[int'(at)] <= lead_cycle[int'(at)] + latency - 6) begin
            wake_reads++;
            if (cycle > lead_cycle[n] + latency - 5) begin
              fail($sformatf(
                   "read of %0d after the wake at %0d in cycle %0d, later than %0d",
                   n, at, cycle, lead_cycle[n] + latency - 5));
            end
          end
          void'(trail_todo.pop_front());
          void'(todo_late.pop_front());
          void'(todo_nmi.pop_front());
        end
        break;
      end
    end
  endtask

  // RETIREMENTS OF THIS CYCLE
  task automatic retire_cores();
    item_t items[$];
    arch_t snaps[$];
    int    width;
    bit    read_before;
    lead_rec.valid = '0;
    lead_rec.rec   = '0;
    for (int k = 0; k < lead_commit.size(); k++) begin
      lead_rec.valid[k] = 1'b1;
      lead_rec.rec[k]   = to_rec(lead_commit[k]);
    end
    lead_rec.last_seq = lead_last;
    expect_events(lead_commit);

    trail_rec.valid = '0;
    trail_rec.rec   = '0;
    for (int k = 0; k < trail_commit.size(); k++) begin
      trail_rec.valid[k] = 1'b1;
      trail_rec.rec[k]   = to_rec(trail_commit[k]);
    end
    trail_rec.last_seq = trail_last;

    // Lead
    width = (pick(100) < lead_stall) ? 0 : 1 + pick(lead_width);
    if (lead_stop || flush || seq_load) width = 0;
    read_before = lead.read_open;
    lead.step(lead_irq, lead_nmi, lead_fence_en, lead_fence_seq, width, items, snaps);
    lead_rd.present = lead.read_open && !read_before;
    lead_took_nmi = 1'b0;
    foreach (items[k]) begin
      int n;
      n = int'(items[k].seq);
      if (replay && !replay_end && !diverged && orig_hist.exists(
              n
          ) && !same_item(
              items[k], orig_hist[n]
          )) begin
        if (force_diverge) leave_path(items[k]);
        else begin
          fail($sformatf(
               "replayed lead record %s, before the rollback %s",
               item_str(
                   items[k]
               ),
               item_str(
                   orig_hist[n]
               )
               ));
        end
      end
      if (change_pending && items[k].seq == change_seq) change_pending = 1'b0;
      if (items[k].kind == KIND_TRAP && items[k].trap_kind == TRAP_NMI) begin
        lead_took_nmi = 1'b1;
        lead_nmis++;
      end
      lead_hist[n]  = items[k];
      lead_cycle[n] = cycle;
      lead_snap[n]  = snaps[k];
      trail_cycle.delete(n);
      if (items[k].kind == KIND_TRAP && items[k].trap_kind == TRAP_IRQ) begin
        for (int i = 0; i < IRQ_W; i++) begin
          if (line_of_cause(items[k].cause) [i] && mode == MODE_SPLIT && line_clear[i] < 0) begin
            line_clear[i] = cycle + 5 + pick(20);
          end
        end
      end
      lead_last = items[k].seq;
    end
    lead_commit = items;
    lead_rec.peek_last_seq = lead_last;
    lead_rec.peek_valid = '0;
    lead_rec.peek_rec = '0;
    foreach (items[k]) begin
      lead_rec.peek_valid[k] = 1'b1;
      lead_rec.peek_rec[k]   = to_rec(items[k]);
    end

    // Trailing core
    width = (pick(100) < trail_stall) ? 0 : 1 + pick(2);
    if (trail_lag >= 0) begin
      width = 0;
      for (int k = 0; k < 2; k++) begin
        int n;
        n = int'(trail.arch.next_seq + SEQ_W'(k));
        if (lead_cycle.exists(n) && cycle >= lead_cycle[n] + trail_lag) width = k + 1;
        else break;
      end
    end
    if (trail_stop || flush || seq_load) width = 0;
    trail_rd.accept = 1'b0;
    if (reads && mode != MODE_SPLIT) trail_reads(width);
    trail.step(trail_irq, trail_nmi, trail_fence_en, trail_fence_seq, width, items, snaps);
    foreach (items[k]) begin
      int n;
      n = int'(items[k].seq);
      if (mode != MODE_SPLIT) begin
        if (!lead_hist.exists(n) || !lead_cycle.exists(n)) begin
          fail($sformatf("trailing record %s before the lead retired it", item_str(items[k])));
        end else if (!same_item(items[k], lead_hist[n])) begin
          fail($sformatf(
               "trailing record %s, lead record %s", item_str(items[k]), item_str(lead_hist[n])));
        end else begin
          if (cycle - lead_cycle[n] > max_lag) max_lag = int'(cycle - lead_cycle[n]);
          if (items[k].kind == KIND_TRAP && items[k].trap_kind == TRAP_NMI) trail_nmis_taken++;
          // A trailing core that is at most L - 2 cycles behind on one record must meet
          // the cut-off on the next, also where the next one is a delivered interrupt
          if (cutoff && trail_cycle.exists(
                  n - 1
              ) && lead_cycle.exists(
                  n - 1
              ) && trail_cycle[n-1] <= lead_cycle[n-1] + latency - 2) begin
            if (trail_cycle[n-1] == lead_cycle[n-1] + latency - 2 &&
                lead_cycle[n-1] == lead_cycle[n] && trail_todo.size() != 0 &&
                items[k].seq == trail_todo[0].seq + 1'b1) begin
              tight_events++;
            end
            if (cycle > lead_cycle[n] + latency - 1) begin
              fail($sformatf(
                   "trailing record %s %0d cycles after its lead record, cut-off %0d",
                   item_str(
                       items[k]
                   ),
                   cycle - lead_cycle[n],
                   latency - 1
                   ));
            end
          end

          // S + 1 takes a trailing cycle of its own, after S and before anything else. A
          // record that the lead retired in one cycle with S or S + 1 before it is therefore
          // one cycle late when S or S + 1 was retired at its own cut-off. The lead hold keeps
          // every other record on time.
          if (late_cutoff && lead_cycle.exists(n)) begin
            if (trail_cycle.exists(n - 1) && lead_cycle.exists(n - 1) &&
                lead_cycle[n-1] == lead_cycle[n] &&
                trail_cycle[n-1] == lead_cycle[n-1] + latency - 1 &&
                ((trail_todo.size() != 0 && items[k].seq == trail_todo[0].seq + 1'b1) ||
                 delivered_next == n - 1)) begin
              late_events++;
              if (cycle != lead_cycle[n] + latency) begin
                fail($sformatf(
                     "trailing record %s %0d cycles after its lead record, expected %0d",
                     item_str(
                         items[k]
                     ),
                     cycle - lead_cycle[n],
                     latency
                     ));
              end
            end else if (cycle > lead_cycle[n] + latency - 1) begin
              fail($sformatf(
                   "trailing record %s %0d cycles after its lead record, cut-off %0d",
                   item_str(
                       items[k]
                   ),
                   cycle - lead_cycle[n],
                   latency - 1
                   ));
            end
          end
        end
        if (trail_todo.size() != 0 && items[k].seq == trail_todo[0].seq + 1'b1) begin
          if (lead_cycle.exists(
                  int'(trail_todo[0].seq)
              ) && lead_cycle[int'(trail_todo[0].seq)] == lead_cycle[n]) begin
            same_cycle_events++;
          end
          void'(trail_todo.pop_front());
          void'(todo_late.pop_front());
          void'(todo_nmi.pop_front());
          delivered_next = n;
          deliveries++;
        end else if (todo_valid && trail_todo.size() != 0 && seq_before(
                trail_todo[0].seq + 1'b1, items[k].seq
            )) begin
          fail($sformatf(
               "trailing record %s passed the event at %0d", item_str(items[k]), trail_todo[0].seq
               ));
        end
      end
      trail_cycle[n] = cycle;
      trail_last = items[k].seq;
      if (read_at.exists(n)) begin
        read_at.delete(n);
        read_ready.delete(n);
      end
      if (n == read_of_next) read_of_next = -1;
    end
    trail_commit = items;
    trail_rec.peek_last_seq = trail_last;
    trail_rec.peek_valid = '0;
    trail_rec.peek_rec = '0;
    foreach (items[k]) begin
      trail_rec.peek_valid[k] = 1'b1;
      trail_rec.peek_rec[k]   = to_rec(items[k]);
    end
  endtask

  // VERIFICATION
  task automatic verify_records();
    verify_bus.valid = '0;
    verify_bus.rec   = '0;
    if (mode == MODE_SPLIT || verify_stop || busy) return;
    for (int k = 0; k < 2; k++) begin
      int n;
      n = int'(next_verify);
      if (!lead_cycle.exists(n) || !trail_cycle.exists(n)) break;
      if (cycle < lead_cycle[n] + latency || cycle < trail_cycle[n] + 2) break;
      verify_bus.valid[k] = 1'b1;
      verify_bus.rec[k]   = to_rec(lead_hist[n]);
      verified_last       = next_verify;
      next_verify         = next_verify + 1'b1;
      if (lead_hist[n].kind == KIND_TRAP && lead_hist[n].trap_kind == TRAP_NMI) begin
        nmis_verified++;
        nmi_open = 1'b0;
      end
      if (lead_hist[n].kind == KIND_TRAP && lead_hist[n].trap_kind == TRAP_IRQ) begin
        irqs_verified++;
        for (int i = 0; i < IRQ_W; i++) begin
          if (line_of_cause(lead_hist[n].cause) [i] && line_clear[i] < 0) begin
            line_clear[i] = cycle + pick(20);
          end
        end
      end
    end
  endtask

  // DEVICES
  // A line drops when its time comes, also while the lead sleeps or wakes after a WFI,
  // which the synchronizer must bridge to the lead's next boundary.
  task automatic drive_devices(bit quiet);
    for (int i = 0; i < IRQ_W; i++) begin
      if (line[i]) begin
        if (line_clear[i] >= 0 && cycle >= line_clear[i]) begin
          line[i]       = 1'b0;
          line_clear[i] = -1;
        end else if (cycle - line_since[i] > 4000 && !busy && !replay) begin
          fail($sformatf(
               "line %0d high for %0d cycles without being served", i, cycle - line_since[i]));
          line_since[i] = cycle;
        end
      end else if (!quiet && line_idle != 0 && pick(line_idle) == 0) begin
        line[i]       = 1'b1;
        line_since[i] = cycle;
        line_clear[i] = -1;
      end
    end
    werr_line = line[IRQ_W-1];

    if (nmi_high > 0) begin
      nmi_high--;
      if (nmi_high == 0) nmi_in = 1'b0;
    end else if (nmi_open) begin
      if (cycle - nmi_since > 6000) begin
        fail("NMI request not taken and verified");
        nmi_open = 1'b0;
      end
    end else if (!quiet && mode != MODE_SPLIT && nmi_period != 0 && pick(nmi_period) == 0) begin
      nmi_in         = 1'b1;
      nmi_high       = 3;
      nmi_open       = 1'b1;
      nmi_since      = cycle;
      nmi_rise_cycle = cycle;
    end
  endtask

  // ONE CYCLE
  task automatic tick(bit quiet = 1'b0);
    @(negedge clk);
    cycle++;
    check_outputs();
    if (end_seen) begin
      window   = 1'b0;
      end_seen = 1'b0;
    end
    retire_cores();
    nmi_taken_prev = lead_took_nmi;
    // Every event kept by the last rollback lies at or before end_seq
    if (!todo_valid && !replay && !busy && seq_at_or_before(end_seq, trail_last)) todo_valid = 1'b1;
    if (replay_end) end_seen = 1'b1;
    verify_records();
    drive_devices(quiet);
    lines_prev = lead_irq;
    nmi_prev   = lead_nmi;
    prev_mode  = mode;
    busy_prev  = busy;
  endtask

  // ROLLBACK
  // Verification stops at the fault. The cores are halted and loaded with the state of
  // the last verified record, and the lead then replays the retained events.
  task automatic rollback();
    logic  [SEQ_W-1:0] resume;
    int                idle;
    arch_t             state;
    rollbacks++;
    verify_stop = 1'b1;
    halt_next   = 1'b1;
    tick();
    busy    = 1'b1;
    discard = 1'b1;
    // A replay cut short ends here, so a dropped NMI is looked for from now on
    if (replay) replay_end_cycle = cycle;
    replay = 1'b0;
    force_diverge    = 1'b0;
    repeat (1 + pick(4)) tick();
    lead_stop  = 1'b1;
    trail_stop = 1'b1;
    idle       = 0;
    while (idle < 3) begin
      tick();
      idle = (lead_rec.valid == '0 && trail_rec.valid == '0) ? idle + 1 : 0;
    end

    // Flush, then load both cores with the shadow
    trail_todo = {};
    todo_late  = {};
    todo_nmi   = {};
    todo_valid = 1'b0;
    flush      = 1'b1;
    clear_reads();
    tick();
    flush    = 1'b0;
    wfi_open = 1'b0;
    halt_seq = lead_last;
    // Events retained from a replay cut short by this rollback lie past the halt
    if (!(window && seq_before(lead_last, end_seq))) end_seq = lead_last;
    resume = verified_last + 1'b1;
    orig_hist.delete();
    for (logic [SEQ_W-1:0] n = resume; n != end_seq + 1'b1; n++) begin
      if (lead_hist.exists(int'(n))) orig_hist[int'(n)] = lead_hist[int'(n)];
      lead_cycle.delete(int'(n));
      trail_cycle.delete(int'(n));
    end
    if (lead_snap.exists(int'(verified_last))) state = lead_snap[int'(verified_last)];
    else begin
      lead.reset();
      state = lead.arch;
    end
    lead.load(state);
    trail.load(state);
    lead_last   = verified_last;
    trail_last  = verified_last;
    next_verify = resume;
    seq_load    = 1'b1;
    seq_value   = resume;
    tick();
    seq_load = 1'b0;
    repeat (20) tick();

    // Resume and replay
    window        = 1'b1;
    diverged      = 1'b0;
    diverge_cut   = 1'b0;
    miss_seen     = 1'b0;
    expect_miss   = 1'b0;
    // A change of the program that the lead has not reached yet still takes it off the path
    force_diverge = change_pending;
    if (diverge && rollbacks % 2 == 0 && !change_pending) begin
      force_diverge = 1'b1;
      if (rollbacks % 4 == 0) begin
        // Both cores run the changed program, so that they stay in lockstep. The extra WFI
        // often goes right after a logged WFI, whose wake it then ends.
        logic [SEQ_W-1:0] at;
        at = resume + SEQ_W'(pick(12));
        if (rollbacks % 8 == 0 || pick(2) == 0) begin
          for (logic [SEQ_W-1:0] n = resume; orig_hist.exists(int'(n + 1'b1)); n++) begin
            if (orig_hist[int'(n)].kind == KIND_WFI &&
                orig_hist[int'(n+1'b1)].kind != KIND_TRAP) begin
              at = n + 1'b1;
              forced_wfi_after_wfi++;
              break;
            end
          end
        end
        forced_wfi++;
        lead.inserted[int'(at)]  = 1'b1;
        trail.inserted[int'(at)] = 1'b1;
        change_pending           = 1'b1;
        change_seq               = at;
      end else begin
        // Both cores keep interrupts disabled where the lead took a retained IRQ. The
        // first one with a retained NMI after it is preferred, so that an NMI is dropped.
        bit               found;
        bit               nmi_after;
        logic [SEQ_W-1:0] pick_seq;
        found     = 1'b0;
        nmi_after = 1'b0;
        for (logic [SEQ_W-1:0] n = end_seq; seq_at_or_before(resume, n); n--) begin
          if (orig_hist.exists(int'(n)) && orig_hist[int'(n)].kind == KIND_TRAP) begin
            if (orig_hist[int'(n)].trap_kind == TRAP_NMI) nmi_after = 1'b1;
            if (orig_hist[int'(n)].trap_kind == TRAP_IRQ && (nmi_after || !found)) begin
              found    = 1'b1;
              pick_seq = n;
            end
          end
          if (n == resume) break;
        end
        if (found) begin
          forced_mask++;
          if (nmi_after) forced_mask_nmi++;
          lead.masked[int'(pick_seq)]  = 1'b1;
          trail.masked[int'(pick_seq)] = 1'b1;
          change_pending               = 1'b1;
          change_seq                   = pick_seq;
        end
      end
    end
    busy        = 1'b0;
    halt_next   = 1'b0;
    discard     = 1'b0;
    lead_stop   = 1'b0;
    trail_stop  = 1'b0;
    verify_stop = 1'b0;
    replay      = 1'b1;
  endtask

  // Replay end as the sequencer decides it
  task automatic watch_replay();
    if (!replay) return;
    if (replay_end) begin
      replay           = 1'b0;
      replay_end       = 1'b0;
      force_diverge    = 1'b0;
      replay_end_cycle = cycle;
      if (expect_miss && !miss_seen) fail("the lead left the logged path without a replay miss");
      return;
    end
    if (miss_seen || (seq_at_or_before(halt_seq, lead_rec.last_seq) && !rcv_bus.rp_left_evt)) begin
      if (miss_seen) replays_early++;
      else replays_normal++;
      replay_end = 1'b1;
    end
  endtask

  // A forced departure from the logged path must be reported as a miss
  function automatic void leave_path(item_t it);
    item_t was;
    bit    refused;
    diverged = 1'b1;
    was      = orig_hist[int'(it.seq)];
    // A record where the logged trap was taken before misses, and its event is dropped
    refused  = was.kind == KIND_TRAP && was.trap_kind != TRAP_EXC;
    if (refused || it.kind != KIND_WFI) begin
      expect_miss = 1'b1;
      cut_after   = 1'b0;
    end else begin
      // An extra WFI misses unless the next retained event is at its number, or without
      // one, unless it is the number of the halt
      bit               found;
      logic [SEQ_W-1:0] event_seq;
      found = 1'b0;
      for (logic [SEQ_W-1:0] m = it.seq; m != end_seq && !found; m++) begin
        item_t after;
        after = orig_hist.exists(int'(m + 1'b1)) ? orig_hist[int'(m+1'b1)] : '0;
        if ((orig_hist.exists(
                int'(m)
            ) && orig_hist[int'(m)].kind == KIND_WFI) ||
                (after.kind == KIND_TRAP && after.trap_kind != TRAP_EXC)) begin
          found     = 1'b1;
          event_seq = m;
        end
      end
      expect_miss = found ? event_seq != it.seq : seq_before(it.seq, halt_seq);
      cut_after   = 1'b1;
    end
    if (expect_miss) begin
      diverge_cut = 1'b1;
      diverge_seq = it.seq;
      // Logged events from here on are dropped at the end of the replay
      for (logic [SEQ_W-1:0] m = it.seq; orig_hist.exists(int'(m)); m++) begin
        if (orig_hist[int'(m)].kind == KIND_TRAP && orig_hist[int'(m)].trap_kind == TRAP_NMI) begin
          nmi_dropped = 1'b1;
        end
      end
    end
  endfunction

  // RESYNC INTO OR OUT OF SPLIT MODE
  task automatic resync(mode_e next_mode, logic [SEQ_W-1:0] jump = '0);
    int    guard;
    arch_t state;
    lead_drain = 1'b1;
    drain      = 1'b1;
    guard      = 0;
    do begin
      tick(1'b1);
      guard++;
    end while (guard < 3000 &&
               (lead_rec.valid != '0 ||
                (mode != MODE_SPLIT && (trail_last != lead_last || verified_last != lead_last))));
    if (guard >= 3000) fail("resync drain did not finish");
    halt_next = 1'b1;
    tick(1'b1);
    busy       = 1'b1;
    drain      = 1'b0;
    lead_stop  = 1'b1;
    trail_stop = 1'b1;
    repeat (4) tick(1'b1);
    flush = 1'b1;
    clear_reads();
    tick(1'b1);
    flush = 1'b0;
    state = lead.arch;
    if (jump != '0) begin
      // Sequence numbers move on by the jump, as if that many records had retired. The
      // histories are cleared, because their numbers come round again after the wrap.
      state.next_seq = state.next_seq + jump;
      lead_last      = lead_last + jump;
      lead_hist.delete();
      lead_cycle.delete();
      trail_cycle.delete();
      lead_snap.delete();
      lead_snap[int'(lead_last)] = state;
    end
    lead.load(state);
    trail.load(state);
    trail_last    = lead_last;
    verified_last = lead_last;
    next_verify   = lead_last + 1'b1;
    seq_load      = 1'b1;
    seq_value     = lead_last + 1'b1;
    tick(1'b1);
    seq_load = 1'b0;
    repeat (20) tick(1'b1);
    mode                          = next_mode;
    busy                          = 1'b0;
    halt_next                     = 1'b0;
    lead_drain                    = 1'b0;
    lead_stop                     = 1'b0;
    trail_stop                    = 1'b0;
    wfi_open                      = 1'b0;
    // The trailing core stands at its last record from the first cycle after the halt
    trail_cycle[int'(trail_last)] = cycle + 1;
  endtask

  // Split mode: both cores see the lines directly and each takes one NMI per request
  task automatic split_test();
    int lead_nmis;
    int trail_nmis;
    resync(MODE_SPLIT);
    repeat (300) tick();
    nmi_open = 1'b0;
    lead_nmis = 0;
    trail_nmis = 0;
    nmi_in = 1'b1;
    nmi_high = 3;
    nmi_rise_cycle = cycle;
    repeat (300) begin
      tick();
      foreach (lead_commit[k]) begin
        if (lead_commit[k].kind == KIND_TRAP && lead_commit[k].trap_kind == TRAP_NMI) lead_nmis++;
      end
      foreach (trail_commit[k]) begin
        if (trail_commit[k].kind == KIND_TRAP && trail_commit[k].trap_kind == TRAP_NMI) begin
          trail_nmis++;
        end
      end
    end
    if (lead_nmis != 1 || trail_nmis != 1) begin
      fail($sformatf(
           "split mode NMI taken %0d times by the lead, %0d by the trailing core",
           lead_nmis,
           trail_nmis
           ));
    end
    resync(MODE_ROLLBACK);
  endtask

  // RESET IN MID-TRAFFIC
  task automatic mid_reset();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) begin
      @(negedge clk);
      if (!trail_fence_en || trail_fence_seq != '1 || lead_irq != '0 || lead_nmi ||
          trail_irq != '0 || trail_nmi || ctl_bus.evt_valid || rcv_bus.rp_miss_evt ||
          rcv_bus.rp_left_evt) begin
        fail("outputs not at their reset values during reset");
      end
    end
    clear_model();
    rst_n = 1'b1;
    @(negedge clk);
    if (!trail_fence_en || trail_fence_seq != '1) fail("trailing fence open after reset");
  endtask

  // NMI DURING A REPLAY
  // The lead takes NMI #1, and NMI #2 is requested while it runs the handler. A rollback to a
  // point before #1 replays #1 to the lead, and #2 must still be owed afterwards. With drop
  // set, the replayed lead leaves the logged path before #1 (an extra WFI), so #1 is dropped
  // from the log and both NMIs must be taken again.
  task automatic pulse_nmi();
    nmi_in         = 1'b1;
    nmi_high       = 3;
    nmi_rise_cycle = cycle;
  endtask

  task automatic nmi_replay_test(bit drop);
    logic [SEQ_W-1:0] first_seq;
    logic [SEQ_W-1:0] resume;
    int               taken_before;
    int               guard;
    lead.exc_period   = 0;
    trail.exc_period  = 0;
    lead.wfi_period   = 0;
    trail.wfi_period  = 0;
    lead.handler_min  = 40;
    trail.handler_min = 40;
    repeat (200) tick(1'b1);

    // NMI #1
    taken_before = lead_nmis;
    pulse_nmi();
    guard = 0;
    while (lead_nmis == taken_before && guard < 100) begin
      tick(1'b1);
      guard++;
    end
    if (lead_nmis == taken_before) begin
      fail("the lead did not take NMI #1");
      return;
    end
    first_seq = lead_last;
    while (lead_hist[int'(first_seq)].trap_kind != TRAP_NMI) first_seq--;

    // NMI #2, requested while the lead runs the handler of #1
    repeat (2) tick(1'b1);
    pulse_nmi();
    repeat (8) tick(1'b1);
    if (!lead.arch.nmi_active || !lead_nmi) begin
      fail("NMI #2 is not pending while the lead runs the handler of #1");
    end
    nmi_owed_more = drop;

    // Rollback before the trap record of #1 is verified
    if (!seq_before(verified_last, first_seq)) fail("NMI #1 was verified before the rollback");
    taken_before = lead_nmis;
    rollback();
    resume = verified_last + 1'b1;
    if (drop) begin
      if (!seq_before(resume + 1'b1, first_seq)) fail("no room to leave the path before NMI #1");
      force_diverge                = 1'b1;
      lead.inserted[int'(resume)]  = 1'b1;
      trail.inserted[int'(resume)] = 1'b1;
      change_pending               = 1'b1;
      change_seq                   = resume;
    end

    // Both NMIs are taken, once each
    guard = 0;
    while (guard < 3000) begin
      tick(1'b1);
      watch_replay();
      if (lead_nmis - taken_before >= 2) nmi_owed_more = 1'b0;
      guard++;
    end
    if (lead_nmis - taken_before != 2) begin
      fail($sformatf(
           "the lead took %0d NMIs after the rollback, expected 2", lead_nmis - taken_before));
    end
    $display("NMI #1 at %0d, replay from %0d, %0d NMIs taken after the rollback", first_seq,
             resume, lead_nmis - taken_before);

    // Back to the usual program, whose WFIs let the trailing core catch up in the drain. Both
    // cores switch at the same record number.
    guard = 0;
    while (trail_last != lead_last && guard < 3000) begin
      tick(1'b1);
      guard++;
    end
    lead.exc_period   = 97;
    trail.exc_period  = 97;
    lead.wfi_period   = 41;
    trail.wfi_period  = 41;
    lead.handler_min  = 2;
    trail.handler_min = 2;
  endtask

  // The program changes at one record number for both cores, so the lead waits here until
  // the trailing core has caught up
  task automatic align_cores();
    int guard;
    lead_stop = 1'b1;
    guard     = 0;
    while (trail_last != lead_last && guard < 3000) begin
      tick(1'b1);
      watch_replay();
      guard++;
    end
    if (trail_last != lead_last) fail("the trailing core did not catch up for a program change");
    lead_stop = 1'b0;
  endtask

  // WFI IN AN NMI HANDLER WITH A SECOND NMI PENDING
  // The lead takes NMI #1, NMI #2 is requested while it runs the handler, and the handler
  // then executes WFI. The pending NMI wakes the lead without a trap, so the wake event must
  // wake the trailing core at the same number, and each core must take #2 exactly once,
  // after its MRET. In rollback mode a rollback to a point before #1 replays both events.
  task automatic nmi_wfi_test(bit roll);
    logic [SEQ_W-1:0] first_seq;
    logic [SEQ_W-1:0] wfi_at;
    int               lead_before;
    int               trail_before;
    int               guard;
    bit               found;
    mode              = roll ? MODE_ROLLBACK : MODE_DETECT;
    lead.exc_period   = 0;
    trail.exc_period  = 0;
    lead.wfi_period   = 0;
    trail.wfi_period  = 0;
    lead.handler_min  = 40;
    trail.handler_min = 40;
    lead.nmi_wfi_at   = handler_wfi;
    trail.nmi_wfi_at  = handler_wfi;
    repeat (200) tick(1'b1);
    // Both cores are past the same records here, so one handler with a WFI is owed to each
    lead.arch.nmi_wfi_left  = 1;
    trail.arch.nmi_wfi_left = 1;
    foreach (lead_snap[n]) lead_snap[n].nmi_wfi_left = 1;

    // NMI #1
    lead_before  = lead_nmis;
    trail_before = trail_nmis_taken;
    pulse_nmi();
    guard = 0;
    while (lead_nmis == lead_before && guard < 100) begin
      tick(1'b1);
      guard++;
    end
    if (lead_nmis == lead_before) begin
      fail("the lead did not take NMI #1");
      return;
    end
    first_seq = lead_last;
    while (lead_hist[int'(first_seq)].trap_kind != TRAP_NMI) first_seq--;
    lead_before = lead_nmis;

    // NMI #2 is pending before the lead reaches the WFI of the handler
    repeat (2) tick(1'b1);
    pulse_nmi();
    guard = 0;
    found = 1'b0;
    while (!found && guard < 200) begin
      tick(1'b1);
      foreach (lead_commit[k]) begin
        if (lead_commit[k].kind == KIND_WFI) begin
          found  = 1'b1;
          wfi_at = lead_commit[k].seq;
          if (!lead_nmi && !nmi_prev) fail("NMI #2 is not pending at the WFI of the handler");
        end
      end
      guard++;
    end
    if (!found) begin
      fail("the lead did not reach the WFI of its NMI handler");
      return;
    end
    repeat (4) tick(1'b1);
    if (lead.sleeping || !lead_hist.exists(int'(wfi_at + 1'b1))) begin
      fail("the pending NMI did not wake the lead");
    end else if (lead_hist[int'(wfi_at+1'b1)].kind == KIND_TRAP) begin
      fail("the lead trapped after the WFI of its NMI handler");
    end

    // Rollback before NMI #1 is verified, while #2 is still pending or just taken
    if (roll) begin
      if (!seq_before(verified_last, first_seq)) fail("NMI #1 was verified before the rollback");
      lead_before = lead_nmis;
      rollback();
      trail_before = trail_nmis_taken;
    end

    // Each core takes the NMIs it still owes once, and the trailing core wakes at the WFI
    guard = 0;
    while (guard < 3000) begin
      tick(1'b1);
      watch_replay();
      guard++;
    end
    if (lead_nmis - lead_before != (roll ? 2 : 1)) begin
      fail($sformatf(
           "the lead took %0d NMIs after the first, expected %0d",
           lead_nmis - lead_before,
           roll ? 2 : 1
           ));
    end
    if (trail_nmis_taken - trail_before != 2) begin
      fail($sformatf("the trailing core took %0d NMIs, expected 2", trail_nmis_taken - trail_before
           ));
    end
    if (!trail_cycle.exists(int'(wfi_at + 1'b1))) begin
      fail($sformatf("the trailing core stopped at %0d, the lead at %0d", trail_last, lead_last));
    end
    $display("NMI #1 at %0d, handler WFI at %0d, %0d rollbacks", first_seq, wfi_at, rollbacks);

    align_cores();
    lead.exc_period   = 97;
    trail.exc_period  = 97;
    lead.wfi_period   = 41;
    trail.wfi_period  = 41;
    lead.handler_min  = 2;
    trail.handler_min = 2;
    lead.nmi_wfi_at   = 0;
    trail.nmi_wfi_at  = 0;
  endtask

  // NMI WHILE A WOKEN LEAD HAS A READ OPEN
  // Interrupts are disabled after a WFI, line 0 wakes the lead, and its next record is a
  // load whose read takes 25 cycles. An NMI comes three cycles after the read is presented.
  // The lead retires the load and then takes the NMI, and the trailing core must do the same,
  // so the wake event carries no NMI. With roll set, a rollback to a point before the WFI
  // replays both events, and the lead must take the NMI once more, at the same number.
  task automatic wake_read_test(bit roll);
    logic [SEQ_W-1:0] wfi_at;
    int               lead_before;
    int               trail_before;
    int               guard;
    mode             = roll ? MODE_ROLLBACK : MODE_DETECT;
    lead.exc_period  = 0;
    trail.exc_period = 0;
    lead.wfi_period  = 0;
    trail.wfi_period = 0;
    repeat (200) tick(1'b1);
    align_cores();
    wfi_at = lead.arch.next_seq + 16'd10;
    lead.inserted[int'(wfi_at)]     = 1'b1;
    trail.inserted[int'(wfi_at)]    = 1'b1;
    lead.loads[int'(wfi_at+1'b1)]   = 1'b1;
    trail.loads[int'(wfi_at+1'b1)]  = 1'b1;
    for (int k = 1; k < 40; k++) begin
      lead.masked[int'(wfi_at+16'(k))]  = 1'b1;
      trail.masked[int'(wfi_at+16'(k))] = 1'b1;
    end
    lead.read_wait = 25;
    guard = 0;
    while (!(lead.sleeping && lead_last == wfi_at) && guard < 200) begin
      tick(1'b1);
      guard++;
    end
    if (!lead.sleeping) begin
      fail("the lead did not sleep at its WFI");
      return;
    end
    repeat (5) tick(1'b1);

    // Line 0 wakes the lead, and the NMI comes while its read is open
    line[0]       = 1'b1;
    line_since[0] = cycle;
    line_clear[0] = -1;
    guard         = 0;
    while (!lead.read_open && guard < 50) begin
      tick(1'b1);
      guard++;
    end
    if (!lead.read_open || lead.arch.next_seq != wfi_at + 1'b1) begin
      fail("the lead presented no load after its wake");
      return;
    end
    repeat (3) tick(1'b1);
    lead_before  = lead_nmis;
    trail_before = trail_nmis_taken;
    pulse_nmi();
    guard = 0;
    while (lead_nmis == lead_before && guard < 100) begin
      tick(1'b1);
      guard++;
    end
    line_clear[0] = cycle + 20;
    if (!lead_hist.exists(int'(wfi_at + 2'd2)) ||
        lead_hist[int'(wfi_at+1'b1)].kind != KIND_LOAD ||
        lead_hist[int'(wfi_at+2'd2)].kind != KIND_TRAP ||
        lead_hist[int'(wfi_at+2'd2)].trap_kind != TRAP_NMI) begin
      fail("the lead did not retire its load and then take the NMI");
    end
    lead.read_wait = 0;

    if (roll) begin
      if (!seq_before(verified_last, wfi_at)) fail("the WFI was verified before the rollback");
      lead_before = lead_nmis;
      rollback();
      trail_before = trail_nmis_taken;
    end

    // One NMI trap each, at the same number as before
    guard = 0;
    while (guard < 1500) begin
      tick(1'b1);
      watch_replay();
      guard++;
    end
    if (lead_nmis - lead_before != 1 || lead_hist[int'(wfi_at+2'd2)].trap_kind != TRAP_NMI) begin
      fail($sformatf("the lead took %0d NMIs, expected 1 at %0d", lead_nmis - lead_before,
                     wfi_at + 2'd2));
    end
    if (trail_nmis_taken - trail_before != 1 || !trail_cycle.exists(int'(wfi_at + 2'd2))) begin
      fail($sformatf(
           "the trailing core took %0d NMIs and stopped at %0d, expected 1 and past %0d",
           trail_nmis_taken - trail_before,
           trail_last,
           wfi_at + 2'd2
           ));
    end
    if (replays_early != 0) fail("the replay ended early");
    $display("WFI at %0d, load at %0d, NMI trap at %0d, %0d rollbacks", wfi_at, wfi_at + 1'b1,
             wfi_at + 2'd2, rollbacks);

    align_cores();
    lead.exc_period  = 97;
    trail.exc_period = 97;
    lead.wfi_period  = 41;
    trail.wfi_period = 41;
  endtask

  // NMI AT THE FIRST BOUNDARY OF AN IRQ HANDLER
  // The lead takes an IRQ on line 0 and the NMI at the first record of its handler. After a
  // rollback to a point before the IRQ both cores keep interrupts disabled at its number, so
  // the replaying lead leaves the logged path there and the NMI event after it is dropped.
  // The lead must then take that NMI once, as a new one, and so must the trailing core.
  task automatic nmi_after_irq_test();
    logic [SEQ_W-1:0] irq_at;
    int               lead_before;
    int               trail_before;
    int               guard;
    bit               found;
    lead.exc_period   = 0;
    trail.exc_period  = 0;
    lead.wfi_period   = 0;
    trail.wfi_period  = 0;
    lead.handler_min  = 10;
    trail.handler_min = 10;
    repeat (200) tick(1'b1);

    // The lead stops after the IRQ trap until the NMI is presented
    lead_width    = 1;
    line[0]       = 1'b1;
    line_since[0] = cycle;
    line_clear[0] = -1;
    guard         = 0;
    found         = 1'b0;
    while (!found && guard < 400) begin
      tick(1'b1);
      foreach (lead_commit[k]) begin
        if (lead_commit[k].kind == KIND_TRAP && lead_commit[k].trap_kind == TRAP_IRQ) begin
          found  = 1'b1;
          irq_at = lead_commit[k].seq;
        end
      end
      guard++;
    end
    if (!found) begin
      fail("the lead did not take the IRQ");
      return;
    end
    lead_stop     = 1'b1;
    line_clear[0] = cycle + 3;
    pulse_nmi();
    guard = 0;
    while (!lead_nmi && guard < 10) begin
      tick(1'b1);
      guard++;
    end
    lead_stop  = 1'b0;
    lead_width = 2;
    repeat (4) tick(1'b1);
    if (!lead_hist.exists(int'(irq_at + 1'b1)) ||
        lead_hist[int'(irq_at+1'b1)].kind != KIND_TRAP ||
        lead_hist[int'(irq_at+1'b1)].trap_kind != TRAP_NMI) begin
      fail("the lead did not take the NMI at the first record of its IRQ handler");
      return;
    end

    // Rollback, and interrupts disabled at the IRQ in both cores
    if (!seq_before(verified_last, irq_at)) fail("the IRQ was verified before the rollback");
    lead_before = lead_nmis;
    rollback();
    trail_before                 = trail_nmis_taken;
    lead.masked[int'(irq_at)]    = 1'b1;
    trail.masked[int'(irq_at)]   = 1'b1;
    force_diverge                = 1'b1;
    change_pending               = 1'b1;
    change_seq                   = irq_at;
    guard                        = 0;
    while (guard < 2000) begin
      tick(1'b1);
      watch_replay();
      guard++;
    end
    if (lead_nmis - lead_before != 1 || trail_nmis_taken - trail_before != 1) begin
      fail($sformatf(
           "%0d NMI traps of the lead and %0d of the trailing core after the rollback, expected 1",
           lead_nmis - lead_before,
           trail_nmis_taken - trail_before
           ));
    end
    if (replays_early != 1) fail($sformatf("%0d early replay ends, expected 1", replays_early));
    $display("IRQ at %0d, NMI at %0d, %0d rollbacks", irq_at, irq_at + 1'b1, rollbacks);

    align_cores();
    lead.exc_period   = 97;
    trail.exc_period  = 97;
    lead.wfi_period   = 41;
    trail.wfi_period  = 41;
    lead.handler_min  = 2;
    trail.handler_min = 2;
  endtask

  // LINE PULSE WAKES A SLEEPING LEAD
  // The lead sleeps at a WFI, line 0 is high at irq_in for two cycles only, and the lead
  // reaches its next boundary three cycles after it wakes. The lead must still see the line
  // there, so with interrupts enabled it takes the IRQ, and the trailing core with it.
  // With them disabled both cores wake without a trap.
  task automatic wake_pulse_test(bit enabled);
    logic [SEQ_W-1:0] wfi_at;
    int               guard;
    lead.exc_period  = 0;
    trail.exc_period = 0;
    lead.wfi_period  = 0;
    trail.wfi_period = 0;
    repeat (200) tick(1'b1);
    align_cores();
    wfi_at = lead.arch.next_seq + 16'd10;
    while (((wfi_at + 1'b1) >> 6 & 16'd3) == 16'd3) wfi_at++;
    lead.inserted[int'(wfi_at)]  = 1'b1;
    trail.inserted[int'(wfi_at)] = 1'b1;
    if (!enabled) begin
      for (int k = 1; k < 8; k++) begin
        lead.masked[int'(wfi_at+16'(k))]  = 1'b1;
        trail.masked[int'(wfi_at+16'(k))] = 1'b1;
      end
    end
    lead.wake_delay = 3;
    guard           = 0;
    while (!(lead.sleeping && lead_last == wfi_at) && guard < 200) begin
      tick(1'b1);
      guard++;
    end
    if (!lead.sleeping) begin
      fail("the lead did not sleep at its WFI");
      return;
    end
    repeat (5) tick(1'b1);

    line[0]       = 1'b1;
    line_since[0] = cycle;
    line_clear[0] = -1;
    repeat (2) tick(1'b1);
    line[0] = 1'b0;
    repeat (200) tick(1'b1);
    lead.wake_delay = 0;

    if (!lead_hist.exists(int'(wfi_at + 1'b1))) begin
      fail("the lead did not wake");
    end else if (enabled && (lead_hist[int'(wfi_at+1'b1)].kind != KIND_TRAP ||
                             lead_hist[int'(wfi_at+1'b1)].trap_kind != TRAP_IRQ ||
                             line_of_cause(lead_hist[int'(wfi_at+1'b1)].cause) != 5'b00001)) begin
      fail($sformatf("record %0d after the wake is %s, expected the IRQ of line 0", wfi_at + 1'b1,
                     item_str(lead_hist[int'(wfi_at+1'b1)])));
    end else if (!enabled && lead_hist[int'(wfi_at+1'b1)].kind == KIND_TRAP) begin
      fail("the lead trapped after its wake with interrupts disabled");
    end
    if (!trail_cycle.exists(int'(wfi_at + 1'b1))) begin
      fail($sformatf("the trailing core stopped at %0d", trail_last));
    end
    $display("WFI at %0d, record after it %s", wfi_at, item_str(lead_hist[int'(wfi_at+1'b1)]));

    align_cores();
    lead.exc_period  = 97;
    trail.exc_period = 97;
    lead.wfi_period  = 41;
    trail.wfi_period = 41;
  endtask

  // WFI AFTER WFI WITH A LINE HIGH
  // Interrupts are disabled in the program, a line stays high and every record of a stretch
  // is a WFI, so the lead wakes at once after each one and every record adds a wake event.
  // Verification is slow, so the log fills, and the lead must be held rather than lose an
  // event.
  task automatic wfi_chain_test();
    logic [SEQ_W-1:0] from;
    int               guard;
    int               held;
    lead.exc_period  = 0;
    trail.exc_period = 0;
    lead.wfi_period  = 0;
    trail.wfi_period = 0;
    repeat (100) tick(1'b1);
    from = lead.arch.next_seq + 16'd20;
    for (int k = 0; k < 60; k++) begin
      if (k % chain_stride == 0) begin
        lead.inserted[int'(from+16'(k))]  = 1'b1;
        trail.inserted[int'(from+16'(k))] = 1'b1;
      end
      lead.masked[int'(from+16'(k))]  = 1'b1;
      trail.masked[int'(from+16'(k))] = 1'b1;
    end
    // The line stays high through the stretch, whatever the verification of an earlier IRQ
    line[0]       = 1'b1;
    line_since[0] = cycle;
    line_clear[0] = cycle + 3000;
    guard         = 0;
    held          = 0;
    while (seq_before(
        lead_last, from + 16'd60
    ) && guard < 3000) begin
      tick(1'b1);
      if (fence_bus.evt_hold && !replay) held++;
      guard++;
    end
    if (seq_before(lead_last, from + 16'd60)) fail("the lead did not pass the WFI stretch");
    if (held == 0) fail("the lead was never held with the log nearly full");
    line_clear[0] = cycle + 100;
    repeat (2000) tick(1'b1);
    if (!seq_at_or_before(from + 16'd60, trail_last))
      fail("the trailing core stopped in the stretch");
    // A trailing core that lags by no more than L - 2 of its own accord must meet every
    // cut-off in the stretch, however close its events are
    if (trail_lag >= 0 && trail_lag <= int'(latency) - 2) begin
      for (int k = 0; k < 60; k++) begin
        int n;
        n = int'(from + 16'(k));
        if (trail_cycle.exists(
                n
            ) && lead_cycle.exists(
                n
            ) && trail_cycle[n] > lead_cycle[n] + latency - 1) begin
          fail($sformatf(
               "trailing record %0d %0d cycles after its lead record, cut-off %0d",
               n,
               trail_cycle[n] - lead_cycle[n],
               latency - 1
               ));
        end
      end
    end
    $display("WFI stretch from %0d, lead held for %0d cycles", from, held);
    align_cores();
    lead.exc_period  = 97;
    trail.exc_period = 97;
    lead.wfi_period  = 41;
    trail.wfi_period = 41;
  endtask

  // MAIN
  task automatic run_cycles();
    int unsigned reset_at;
    int unsigned split_at;
    reset_at = cycles / 3;
    split_at = cycles / 2;
    while (cycle < longint'(cycles)) begin
      tick();
      watch_replay();
      if (reset_phase && cycle == longint'(reset_at)) mid_reset();
      if (split_phase && cycle == longint'(split_at) && !replay) split_test();
      if (wrap_phase && cycle == 200 && !replay)
        resync(MODE_ROLLBACK, 16'(-int'(lead_last) - 3000));
      if (rb_period != 0 && !busy && !replay_end && pick(rb_period) == 0) rollback();
      if (cycle - (lead_cycle.exists(
              int'(lead_last)
          ) ? lead_cycle[int'(lead_last)] : cycle) > WATCHDOG && !lead.sleeping) begin
        fail("lead core made no progress");
        break;
      end
    end
  endtask

  task automatic drain_cycles();
    repeat (6000) begin
      tick(1'b1);
      watch_replay();
    end
  endtask

  initial begin
    lead_rd.present = 1'b0;
    if (!$value$plusargs("lat=%d", latency)) latency = 64;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    if (!$value$plusargs("rollback=%d", rb_period)) rb_period = 1500;
    if (!$value$plusargs("stall=%d", trail_stall)) trail_stall = 30;
    if (!$value$plusargs("lead_stall=%d", lead_stall)) lead_stall = 10;
    lead_width = 2;
    if (!$value$plusargs("line_idle=%d", line_idle)) line_idle = 400;
    if (!$value$plusargs("nmi=%d", nmi_period)) nmi_period = 2500;
    if (!$value$plusargs("handler=%d", handler_max)) handler_max = 6;
    diverge     = $test$plusargs("diverge");
    split_phase = $test$plusargs("split");
    reset_phase = $test$plusargs("midreset");
    wrap_phase  = $test$plusargs("wrap");
    cutoff      = $test$plusargs("cutoff");
    late_cutoff = $test$plusargs("late_cutoff");
    if (!$value$plusargs("trail_lag=%d", trail_lag)) trail_lag = -1;
    if (!$value$plusargs("case=%s", scenario)) scenario = "";
    if (!$value$plusargs("handler_wfi=%d", handler_wfi)) handler_wfi = 20;
    if (!$value$plusargs("chain_stride=%d", chain_stride)) chain_stride = 1;
    reads       = $test$plusargs("reads");
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));

    lead = new("lead");
    trail = new("trail");
    lead.handler_max = handler_max;
    trail.handler_max = handler_max;
    errors = 0;
    cycle = 0;
    delivered_next = -1;
    clear_model();
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    case (scenario)
      "": ;
      "nmi_replay": fork nmi_replay_test(1'b0); join
      "nmi_drop": fork nmi_replay_test(1'b1); join
      "nmi_wfi_detect": fork nmi_wfi_test(1'b0); join
      "nmi_wfi_rollback": fork nmi_wfi_test(1'b1); join
      "wfi_chain": fork wfi_chain_test(); join
      "wake_read_detect": fork wake_read_test(1'b0); join
      "nmi_after_irq": fork nmi_after_irq_test(); join
      "wake_pulse": fork wake_pulse_test(1'b1); join
      "wake_pulse_masked": fork wake_pulse_test(1'b0); join
      "wake_read_rollback": fork wake_read_test(1'b1); join
      default: $fatal(1, "unknown case %s", scenario);
    endcase
    // The loops run in processes of their own, so that Verilator emits each as a function
    // of its own. Inlined into the initial process they made one function that the C++
    // compiler took more than fifteen minutes on.
    fork
      run_cycles();
    join

    // Drain: no new requests, every open one must be served
    fork
      drain_cycles();
    join
    if (nmi_open) fail("NMI request still open at the end");
    for (int i = 0; i < IRQ_W; i++) begin
      if (line[i]) fail($sformatf("line %0d still high at the end", i));
    end
    if (trail_last != lead_last) fail("trailing core did not catch up with the lead");

    $display("lead %0d records, %0d rollbacks (%0d normal, %0d early replay ends)",
             int'(lead_last) + 1, rollbacks, replays_normal, replays_early);
    $display("%0d events logged (%0d wake), %0d trailing deliveries, %0d IRQ and %0d NMI verified",
             events_logged, wakes_logged, deliveries, irqs_verified, nmis_verified);
    $display("%0d cycles with the log nearly full, largest trailing lag %0d cycles", full_cycles,
             max_lag);
    $display("%0d trailing fence checks, %0d with an event driven, %0d events on one lead cycle",
             fence_checks, open_checks, same_cycle_events);
    $display("%0d cycles of a lead that keeps its lines after a WFI", keep_checks);
    if (cutoff) begin
      $display("%0d events with S retired L - 2 cycles late and S + 1 on the same lead cycle",
               tight_events);
      if (tight_events == 0) fail("no event tested the cut-off at the largest lag");
    end
    if (late_cutoff) begin
      $display("%0d records one cycle late after S or S + 1 at its cut-off", late_events);
      if (late_events == 0) fail("no record followed S or S + 1 at its cut-off");
    end
    if (reads) begin
      $display("%0d trailing reads, %0d ended a step (%0d at a wake within L - 6)", reads_accepted,
               read_steps, wake_reads);
      $display("%0d reads past an open S + 1", reads_ahead);
      if (read_steps == 0 || reads_ahead == 0) begin
        fail("no read ended a step and passed an open S + 1");
      end
      // A paced trailing core also keeps within L - 6 cycles at some wake events
      if (trail_lag >= 0 && wake_reads == 0) fail("no read of S + 1 at a wake within L - 6");
    end
    if (diverge) begin
      $display(
          "forced departures: %0d extra WFI (%0d after a WFI), %0d masked IRQ (%0d before an NMI)",
          forced_wfi, forced_wfi_after_wfi, forced_mask, forced_mask_nmi);
    end
    if (events_logged == 0 || deliveries == 0) fail("the run delivered no event");
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
