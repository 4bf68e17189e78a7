// Random record streams through the compare unit, checked against the reference model.
module tb_compare;
  import hlsc_pkg::*;
  import compare_tb_pkg::*;

  localparam int unsigned SHIM_LIMIT = 512;
  localparam int unsigned LATENCIES[4] = '{8, 9, 64, 256};
  localparam int unsigned TIMEOUTS[3] = '{1, 3, 6};
  localparam int unsigned ROOMLESS_HOLD = 34000;  // long hold with a full store buffer

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = !clk;

  // DUT
  hlsc_cfg_if cfg_bus ();
  hlsc_rcv_if rcv_bus ();
  hlsc_time_if time_bus ();
  hlsc_head_if lead_head ();
  hlsc_head_if trail_head ();
  hlsc_wchk_if wchk_bus ();
  hlsc_verify_if verify_bus ();
  hlsc_fault_if fault_bus ();
  hlsc_fence_if fence_bus ();

  hlsc_compare u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg_bus),
      .rcv       (rcv_bus),
      .timebase  (time_bus),
      .lead_head (lead_head),
      .trail_head(trail_head),
      .wchk      (wchk_bus),
      .verify    (verify_bus),
      .fault     (fault_bus),
      .fence     (fence_bus)
  );

  // WORLD
  rng gen;
  compare_model model;

  lead_item_t lead_q[$];  // every lead record not yet popped
  trail_item_t trail_q[$];  // trailing copies, in arrival order
  write_item_t write_q[$];  // lead writes not yet verified
  lead_item_t score_q[$];  // lead records not yet verified, for the scoreboard

  longint cycle;
  longint base;  // first cycle after the latest reset
  longint total_cycles;
  int errors;
  logic [SEQ_W-1:0] next_seq;
  longint last_trail_arrive;
  int trail_in_cycle;  // trailing copies already placed at last_trail_arrive
  longint last_write_arrive;
  bit trail_stopped;  // the trailing core is hung for the rest of the episode
  bit write_stopped;  // the lead write port is hung for the rest of the episode
  int last_count;

  // EPISODE SETTINGS
  longint latency;
  longint timeout;
  int unsigned rate_two;  // per mille of cycles with two lead records
  int unsigned rate_one;
  int unsigned store_rate;
  int unsigned inject_rate;
  int unsigned spoil_write_rate;
  int unsigned late_trail_rate;
  int unsigned late_write_rate;
  int unsigned trail_lag;
  int unsigned room_rate;
  bit long_hold;  // first episode holds one store past the timestamp window, without room
  bit long_episode;
  longint write_stop_at;

  // COVERAGE COUNTS
  int n_verified;
  int n_pairs;
  int n_fault[8];
  int n_diff_bit[DIFF_W];
  int n_second_fault;  // slot 1 failed after slot 0 was verified
  int n_edge_in_time;  // trailing copy stamped exactly D-1 and verified
  int n_edge_late;  // trailing copy stamped exactly D, timing fault
  int n_absent;
  int n_held_verified;
  int n_timeout;
  int n_spoiled_write;
  int n_two_stores;
  int n_counter_excluded;
  int n_shim_full;
  int n_on_deadline;
  int n_latency[4];
  int n_episodes;
  int n_wrap_seq;
  int n_resets;
  int unsigned max_wait;  // longest hold in cycles
  int unsigned hold_cycles;
  longint last_blocked;  // last cycle without room or with the compare stopped from outside
  longint episode_start;  // first cycle of the episode, with nothing left from before
  bit clean;  // the episode runs with room and without stalls
  int n_bound;  // records judged with room throughout since their first due cycle
  int n_late_store_held;  // stores first evaluated late, behind a hold, and held again

  function automatic void fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
    if (errors >= 10) $fatal(1, "too many errors");
  endfunction

  // STIMULUS
  task automatic new_episode();
    int pick;
    int unsigned choice;
    pick    = int'(gen.range(0, 3));
    latency = longint'(LATENCIES[pick]);
    timeout = longint'(TIMEOUTS[gen.range(0, 2)]);
    choice = gen.range(0, 3);
    case (choice)
      0: begin
        rate_two = 1000;
        rate_one = 0;
      end
      1: begin
        rate_two = 650;
        rate_one = 250;
      end
      2: begin
        rate_two = 250;
        rate_one = 400;
      end
      default: begin
        rate_two = 50;
        rate_one = 300;
      end
    endcase
    store_rate        = gen.chance(250) ? 600 : 200;
    inject_rate       = gen.chance(300) ? 0 : gen.range(2, 20);
    spoil_write_rate  = gen.chance(500) ? 0 : gen.range(2, 15);
    late_trail_rate   = gen.chance(500) ? 0 : gen.range(1, 10);
    late_write_rate   = gen.range(0, 60);
    trail_lag         = gen.range(1, 32'(latency - 1));
    clean             = gen.chance(300);
    room_rate         = clean ? 1000 : gen.chance(300) ? 600 : 950;
    episode_start     = cycle + 1;
    next_seq          = gen.chance(250) ? 16'hFFFF - 16'(gen.range(0, 40)) : 16'(gen.word());
    trail_stopped     = 0;
    write_stopped     = 0;
    last_trail_arrive = cycle;
    trail_in_cycle    = 0;
    last_write_arrive = cycle;
    long_episode      = long_hold && n_episodes == 0;
    write_stop_at     = -1;
    if (long_episode) begin
      latency          = 8;
      timeout          = 6;
      rate_two         = 0;
      rate_one         = 20;
      store_rate       = 600;
      inject_rate      = 0;
      spoil_write_rate = 0;
      late_trail_rate  = 0;
      late_write_rate  = 0;
      trail_lag        = 3;
      room_rate        = 1000;
      write_stop_at    = cycle + 300;
    end
    foreach (LATENCIES[i]) if (latency == longint'(LATENCIES[i])) n_latency[i]++;
    model.latency = 32'(latency);
    model.timeout = 32'(timeout);
    n_episodes++;
  endtask

  // Lead records of this cycle, their trailing copies and their writes
  task automatic produce();
    int          n;
    int          pick;
    int unsigned choice;
    lead_item_t  item;
    trail_item_t copy;
    write_item_t write;
    longint      arrive;
    pick = int'(gen.range(0, 999));
    n = (pick < rate_two) ? 2 : (pick < rate_two + rate_one) ? 1 : 0;
    for (int s = 0; s < n; s++) begin
      item.rec    = make_record(gen, next_seq, TS_W'(cycle - base), s[0], store_rate);
      item.gen    = cycle;
      item.inject = -1;
      if (next_seq == 16'hFFFF) n_wrap_seq++;
      next_seq++;

      copy.rec      = item.rec;
      copy.rec.slot = gen.chance(500);
      copy.rec.ts   = '0;
      if (gen.chance(inject_rate)) begin
        item.inject = spoil_record(gen, copy.rec);
      end else if (copy.rec.cnt_rd) begin
        // Counter reads of two cores never agree.
        copy.rec.val = gen.word();
        item.inject  = -2;
      end
      choice = gen.range(0, 999);
      case (choice) inside
        [0 : 29]:  arrive = item.gen + latency - 1;
        [30 : 59]: arrive = item.gen + longint'(gen.range(1, 3));
        default: begin
          arrive = item.gen + longint'(trail_lag) + longint'(gen.range(0, 4)) - 2;
          if (arrive < item.gen + 1) arrive = item.gen + 1;
          if (arrive > item.gen + latency - 1) arrive = item.gen + latency - 1;
        end
      endcase
      if (gen.chance(late_trail_rate))
        arrive = item.gen + latency + (gen.chance(500) ? 0 : longint'(gen.range(1, 4)));
      if (gen.chance(late_trail_rate / 4)) trail_stopped = 1;
      // Trailing copies keep their order, two at most per cycle.
      if (arrive < last_trail_arrive) arrive = last_trail_arrive;
      if (arrive == last_trail_arrive && trail_in_cycle >= 2) arrive++;
      if (arrive == last_trail_arrive) trail_in_cycle++;
      else trail_in_cycle = 1;
      last_trail_arrive = arrive;
      copy.rec.ts = TS_W'(arrive - base);
      if (!trail_stopped) trail_q.push_back(copy);

      if (item.rec.kind == KIND_STORE) begin
        write.wr      = make_write(gen, item.rec);
        write.spoiled = 0;
        if (gen.chance(spoil_write_rate)) begin
          spoil_write(gen, write.wr);
          write.spoiled = 1;
        end
        choice = gen.range(0, 999);
        case (choice) inside
          [0 : 19]:  arrive = item.gen + latency - 1;
          [20 : 39]: arrive = item.gen + latency;
          default:   arrive = item.gen + longint'(gen.range(1, 4));
        endcase
        if (gen.chance(late_write_rate))
          arrive = item.gen + latency + longint'(gen.range(0, 32'(2 * timeout)));
        if (gen.chance(late_write_rate / 8)) write_stopped = 1;
        if (write_stop_at >= 0 && cycle >= write_stop_at) write_stopped = 1;
        // One write per cycle reaches the store buffer, in order.
        if (arrive <= last_write_arrive) arrive = last_write_arrive + 1;
        last_write_arrive = arrive;
        write.arrive = arrive;
        if (!write_stopped) write_q.push_back(write);
      end

      lead_q.push_back(item);
      score_q.push_back(item);
    end
  endtask

  // CYCLE LOOP
  typedef enum int {
    PH_RUN,
    PH_TAIL,
    PH_BUSY,
    PH_FLUSH,
    PH_LOAD,
    PH_RESET
  } phase_e;

  phase_e phase;
  int     phase_cycles;
  int     run_limit;
  bit     stall_busy;
  bit     stall_safe;
  bit     stall_split;
  int     stall_left;

  initial begin
    longint unsigned seed;
    hlsc_rec_t lead_view[2];
    hlsc_rec_t trail_view[2];
    hlsc_wr_t write_view[2];
    int n_lead;
    int n_trail;
    int n_write;
    int count;
    bit room;
    bit active;
    bit busy;
    bit safe;
    bit split;
    bit flush;
    bit seq_load;
    bit [1:0] exp_verify_valid;
    hlsc_rec_t exp_verify_rec[2];
    bit exp_fault_valid;
    hlsc_fault_t exp_fault_info;
    bit exp_fault_late;
    bit fault_seen;
    lead_item_t popped[2];

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", total_cycles)) total_cycles = 60000;
    long_hold = $test$plusargs("long_hold");
    max_wait = 0;
    hold_cycles = 0;
    last_blocked = 0;
    gen = new(seed);
    model = new();
    errors = 0;
    cycle = 0;
    base = 0;
    exp_verify_valid = '0;
    exp_fault_valid = 0;
    exp_fault_late = 0;
    fault_seen = 0;
    last_count = 0;

    // Reset with random inputs on every port
    rst_n = 1'b0;
    cfg_bus.cfg = '0;
    cfg_bus.cfg.mode = MODE_ROLLBACK;
    cfg_bus.cfg.latency = LAT_W'(64);
    cfg_bus.cfg.wr_timeout = WTO_W'(6);
    rcv_bus.busy = 1'b0;
    rcv_bus.safe = 1'b0;
    rcv_bus.safe_entered = 1'b0;
    rcv_bus.flush = 1'b0;
    rcv_bus.seq_load = 1'b0;
    rcv_bus.discard = 1'b0;
    rcv_bus.drain = 1'b0;
    rcv_bus.seq_value = '0;
    rcv_bus.replay = 1'b0;
    rcv_bus.replay_end = 1'b0;
    lead_head.valid = 2'b11;
    for (int i = 0; i < 2; i++) begin
      lead_head.rec[i] = hlsc_rec_t'({
        gen.word(), gen.word(), gen.word(), gen.word(), gen.word(), gen.word(), gen.word()
      });
    end
    lead_head.count = '0;
    trail_head.valid = 2'b11;
    trail_head.rec = lead_head.rec;
    trail_head.count = '0;
    wchk_bus.valid = 2'b11;
    wchk_bus.ent = {2{gen.word(), gen.word(), gen.word() [4:0]}};
    wchk_bus.room = 1'b1;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;

    new_episode();
    phase = PH_LOAD;
    phase_cycles = 0;
    run_limit = 0;
    stall_left = 0;

    while (cycle < total_cycles) begin
      @(negedge clk);

      // CONTROL FOR THIS CYCLE
      busy = 0;
      safe = 0;
      split = 0;
      flush = 0;
      seq_load = 0;
      case (phase)
        PH_LOAD: begin
          seq_load     = 1;
          phase        = PH_RUN;
          run_limit    = long_episode ? 60000 : int'(gen.range(300, 4000));
          phase_cycles = 0;
        end
        PH_RUN: begin
          if (stall_left > 0) begin
            stall_left--;
          end else if (!long_episode && !clean && gen.chance(3)) begin
            stall_left  = int'(gen.range(1, 6));
            stall_busy  = gen.chance(500);
            stall_safe  = !stall_busy && gen.chance(500);
            stall_split = !stall_busy && !stall_safe;
          end
          if (stall_left > 0) begin
            busy  = stall_busy;
            safe  = stall_safe;
            split = stall_split;
          end
        end
        PH_TAIL: ;
        PH_BUSY: busy = 1;
        PH_FLUSH: begin
          busy  = 1;
          flush = 1;
        end
        default: ;
      endcase

      // OFFERED VIEWS
      n_lead = 0;
      count  = 0;
      foreach (lead_q[i]) begin
        if (lead_q[i].gen < cycle) begin
          count++;
          if (n_lead < 2) begin
            lead_view[n_lead] = lead_q[i].rec;
            n_lead++;
          end
        end
      end
      n_trail = 0;
      foreach (trail_q[i]) begin
        if (n_trail < 2 && trail_q[i].arrive <= cycle) begin
          trail_view[n_trail] = trail_q[i].rec;
          n_trail++;
        end
      end
      n_write = 0;
      foreach (write_q[i]) begin
        if (n_write < 2 && write_q[i].arrive <= cycle) begin
          write_view[n_write] = write_q[i].wr;
          n_write++;
        end
      end
      room = gen.chance(room_rate);
      if (long_episode && cycle >= write_stop_at && cycle < write_stop_at + ROOMLESS_HOLD) begin
        room = 0;
      end

      // DRIVE
      cfg_bus.cfg.mode = split ? MODE_SPLIT : (gen.chance(500) ? MODE_DETECT : MODE_ROLLBACK);
      cfg_bus.cfg.latency = LAT_W'(latency);
      cfg_bus.cfg.wr_timeout = WTO_W'(timeout);
      rcv_bus.busy = busy;
      rcv_bus.safe = safe;
      rcv_bus.safe_entered = safe;
      rcv_bus.flush = flush;
      rcv_bus.seq_load = seq_load;
      lead_head.valid = (n_lead == 2) ? 2'b11 : (n_lead == 1) ? 2'b01 : 2'b00;
      trail_head.valid = (n_trail == 2) ? 2'b11 : (n_trail == 1) ? 2'b01 : 2'b00;
      wchk_bus.valid = (n_write == 2) ? 2'b11 : (n_write == 1) ? 2'b01 : 2'b00;
      // Entries past the valid ones carry leftovers, as a real head does.
      for (int i = 0; i < 2; i++) begin
        if (i < n_lead) lead_head.rec[i] = lead_view[i];
        else lead_head.rec[i].ts = TS_W'(gen.word());
        if (i < n_trail) trail_head.rec[i] = trail_view[i];
        else trail_head.rec[i] = lead_head.rec[i];
        if (i < n_write) wchk_bus.ent[i] = write_view[i];
      end
      lead_head.count = FIFO_CNT_W'(count);
      wchk_bus.room   = room;
      rst_n           = phase != PH_RESET;
      if (phase == PH_RESET) begin
        // Heads offer matching records that are long due, so any take would show.
        lead_head.valid  = 2'b11;
        trail_head.valid = 2'b11;
        for (int i = 0; i < 2; i++) begin
          lead_head.rec[i].ts = TS_W'(-latency);
          lead_head.rec[i].kind = KIND_OTHER;
          trail_head.rec[i] = lead_head.rec[i];
        end
      end

      #3;

      // Reset in mid-traffic: nothing is taken while rst_n is low, and after the first edge
      // in reset the registered outputs are idle.
      if (phase == PH_RESET) begin
        if (lead_head.pop !== '0 || trail_head.pop !== '0 || wchk_bus.take !== '0) begin
          fail("records taken in reset");
        end
        if (phase_cycles > 0 && (verify_bus.valid !== '0 || fault_bus.valid !== 1'b0 ||
                                 fence_bus.shim_full !== 1'b0)) begin
          fail("outputs active in reset");
        end
        phase_cycles++;
        if (phase_cycles == 3) begin
          lead_q.delete();
          trail_q.delete();
          write_q.delete();
          score_q.delete();
          model.reset();
          exp_verify_valid = '0;
          exp_fault_valid = 0;
          fault_seen = 0;
          last_count = 0;
          base = cycle + 1;
          n_resets++;
          new_episode();
          phase = PH_LOAD;
        end
        cycle++;
        continue;
      end

      // REGISTERED OUTPUTS AGAINST LAST CYCLE
      if (time_bus.now !== TS_W'(cycle - base)) fail($sformatf("timebase %0d", time_bus.now));
      if (fence_bus.shim_full !== (last_count >= SHIM_LIMIT)) fail("shim_full");
      if (fence_bus.shim_full) n_shim_full++;
      last_count = count;

      if (verify_bus.valid !== exp_verify_valid) begin
        fail($sformatf("verify valid %b, expected %b", verify_bus.valid, exp_verify_valid));
      end
      for (int i = 0; i < 2; i++) begin
        if (exp_verify_valid[i] && verify_bus.rec[i] !== exp_verify_rec[i]) begin
          fail($sformatf("verify record %0d seq %h", i, verify_bus.rec[i].seq));
        end
      end
      if (fault_bus.valid !== exp_fault_valid) begin
        fail($sformatf("fault valid %b, expected %b", fault_bus.valid, exp_fault_valid));
      end else if (exp_fault_valid && fault_bus.info !== exp_fault_info) begin
        fail($sformatf("fault %p, expected %p", fault_bus.info, exp_fault_info));
      end

      // SCOREBOARD
      // Verified records leave in program order, never before their deadline.
      for (int i = 0; i < 2; i++) begin
        if (verify_bus.valid[i]) begin
          if (score_q.size() == 0) begin
            fail("verify with nothing outstanding");
          end else begin
            if (verify_bus.rec[i] !== score_q[0].rec) fail("verify out of order");
            if (cycle < score_q[0].gen + latency) fail("verified before its deadline");
            if (cycle == score_q[0].gen + latency) n_on_deadline++;
            if (score_q[0].inject >= 0) fail("record with an injected difference verified");
            if (score_q[0].inject == -2) n_counter_excluded++;
            void'(score_q.pop_front());
            n_verified++;
          end
        end
      end
      if (verify_bus.valid[1]) n_pairs++;
      if (fault_bus.valid) begin
        if (score_q.size() == 0) begin
          fail("fault with nothing outstanding");
        end else begin
          if (fault_bus.info.seq !== score_q[0].rec.seq) fail("fault not on the oldest record");
          if (cycle < score_q[0].gen + latency) fail("fault before its deadline");
          if (!exp_fault_late && cycle != score_q[0].gen + latency) begin
            fail("fault not flagged at its deadline");
          end
          if (fault_bus.info.src == FSRC_COMPARE && score_q[0].inject >= 0 &&
              fault_bus.info.diff != (DIFF_W'(1) << score_q[0].inject)) begin
            fail("differing-field mask does not name the injected field");
          end
          n_fault[fault_bus.info.src]++;
          if (fault_bus.info.src == FSRC_COMPARE) begin
            for (int b = 0; b < DIFF_W; b++) n_diff_bit[b] += fault_bus.info.diff[b];
          end
          if (verify_bus.valid[0]) n_second_fault++;
        end
      end
      if (fault_seen && (verify_bus.valid[0] || fault_bus.valid)) begin
        fail("verified or flagged after a fault");
      end
      if (fault_bus.valid) fault_seen = 1;

      // MODEL DECISION FOR THIS CYCLE
      active = !busy && !safe && !flush && !split;
      if (!room || !active) last_blocked = cycle;
      model.step(n_lead, lead_view, n_trail, trail_view, n_write, write_view, room, active, flush,
                 TS_W'(cycle - base));

      // DETECTION BOUND
      // With room and the compare running in every cycle of the episode, a record is judged
      // no more than WR_TIMEOUT - 1 cycles after its first due cycle, behind any number of
      // holds.
      for (int p = 0; p < 2; p++) begin
        if (model.lead_pop[p] && last_blocked < episode_start) begin
          n_bound++;
          if (cycle > lead_q[p].gen + latency - 1 + timeout - 1) begin
            fail($sformatf("record %h judged %0d cycles after its first due cycle, WR_TIMEOUT %0d",
                           lead_view[p].seq, cycle - (lead_q[p].gen + latency - 1), timeout));
          end
        end
      end
      if (model.new_hold) hold_cycles = 1;
      else if (model.waiting) hold_cycles++;
      else hold_cycles = 0;
      if (model.new_hold && model.new_hold_late) n_late_store_held++;
      if (lead_head.pop !== model.lead_pop) begin
        fail($sformatf("lead pop %b, expected %b", lead_head.pop, model.lead_pop));
      end
      if (trail_head.pop !== model.trail_pop) begin
        fail($sformatf("trailing pop %b, expected %b", trail_head.pop, model.trail_pop));
      end
      if (wchk_bus.take !== model.take) begin
        fail($sformatf("write take %b, expected %b", wchk_bus.take, model.take));
      end

      // Cases of interest among the records judged now
      for (int p = 0; p < 2; p++) begin
        if (model.lead_pop[p]) begin
          if (model.trail_pop[p] && trail_view[p].ts == lead_view[p].ts + TS_W'(latency - 1) &&
              model.verify_valid[p]) begin
            n_edge_in_time++;
          end
          if (model.trail_pop[p] && trail_view[p].ts == lead_view[p].ts + TS_W'(latency) &&
              model.fault_valid && model.fault_info.src == FSRC_TIMING) begin
            n_edge_late++;
          end
          if (!model.trail_pop[p]) n_absent++;
          if (model.verify_valid[p] && lead_view[p].kind == KIND_STORE && model.late[p]) begin
            n_held_verified++;
          end
        end
      end
      if (model.fault_valid && model.fault_info.src == FSRC_LEADBUS) begin
        if (model.timed_out) begin
          n_timeout++;
        end else begin
          n_spoiled_write++;
        end
      end
      if (model.take == 2'b11) n_two_stores++;
      if (hold_cycles > max_wait) max_wait = hold_cycles;

      exp_verify_valid = model.verify_valid;
      exp_verify_rec   = model.verify_rec;
      exp_fault_valid  = model.fault_valid;
      exp_fault_info   = model.fault_info;

      // CLOCK EDGE EFFECTS ON THE WORLD
      for (int p = 0; p < 2; p++) begin
        if (model.lead_pop[p]) popped[p] = lead_q.pop_front();
        if (model.trail_pop[p]) void'(trail_q.pop_front());
      end
      exp_fault_late = model.fault_valid && (popped[model.fault_pos].gen + latency - 1 < cycle);
      if (model.take[0]) void'(write_q.pop_front());
      if (model.take[1]) void'(write_q.pop_front());

      if (flush) begin
        lead_q.delete();
        trail_q.delete();
        write_q.delete();
        score_q.delete();
        fault_seen = 0;
      end

      // PHASES
      phase_cycles++;
      case (phase)
        PH_RUN: begin
          if (model.fault_valid) begin
            phase = PH_TAIL;
            phase_cycles = 0;
          end else if (phase_cycles >= run_limit) begin
            phase = gen.chance(300) ? PH_RESET : PH_BUSY;
            phase_cycles = 0;
          end
        end
        PH_TAIL: begin
          if (phase_cycles >= 20) begin
            phase = gen.chance(300) ? PH_RESET : PH_BUSY;
            phase_cycles = 0;
          end
        end
        PH_BUSY: begin
          if (phase_cycles >= 3) begin
            phase = PH_FLUSH;
          end
        end
        PH_FLUSH: begin
          new_episode();
          phase = PH_LOAD;
        end
        default: ;
      endcase

      if (phase == PH_RUN || phase == PH_TAIL) produce();
      cycle++;
    end

    // SUMMARY
    $display("compare: %0d cycles, %0d episodes, %0d verified, %0d two-record cycles", cycle,
             n_episodes, n_verified, n_pairs);
    $display("compare: faults timing %0d, compare %0d, lead bus %0d (timeout %0d, write %0d)",
             n_fault[FSRC_TIMING], n_fault[FSRC_COMPARE], n_fault[FSRC_LEADBUS], n_timeout,
             n_spoiled_write);
    $display("compare: slot 1 faults after slot 0 verified %0d, diff bits %p", n_second_fault,
             n_diff_bit);
    $display("compare: in time at D-1 %0d, late at D %0d, absent %0d, held stores %0d",
             n_edge_in_time, n_edge_late, n_absent, n_held_verified);
    $display("compare: two stores in one cycle %0d, counter reads excluded %0d, shim full %0d",
             n_two_stores, n_counter_excluded, n_shim_full);
    $display("compare: resets in traffic %0d", n_resets);
    $display("compare: on the deadline %0d, latencies %p, sequence wraps %0d, longest hold %0d",
             n_on_deadline, n_latency, n_wrap_seq, max_wait);
    $display("compare: judged within the bound %0d, stores held again behind a hold %0d", n_bound,
             n_late_store_held);

    // A run that missed one of these cases proves little, so it fails.
    if (long_hold) begin
      if (max_wait < 33000) fail("no hold past the timestamp window");
      if (n_timeout == 0) fail("no write timeout");
    end else if (total_cycles >= 50000) begin
      if (n_fault[FSRC_TIMING] == 0) fail("no timing fault");
      if (n_fault[FSRC_COMPARE] == 0) fail("no compare fault");
      if (n_timeout == 0) fail("no write timeout");
      if (n_spoiled_write == 0) fail("no differing write");
      if (n_second_fault == 0) fail("no slot 1 fault after a verified slot 0");
      if (n_edge_in_time == 0) fail("no trailing record exactly at D-1");
      if (n_edge_late == 0) fail("no trailing record exactly at D");
      if (n_held_verified == 0) fail("no store verified after a hold");
      if (n_late_store_held == 0) fail("no store first evaluated late behind a hold and held");
      if (n_bound == 0) fail("no record judged in an episode with room throughout");
      if (n_two_stores == 0) fail("no two stores verified together");
      if (n_shim_full == 0) fail("shim never full");
      if (n_wrap_seq == 0) fail("no sequence wrap");
      if (n_resets == 0) fail("no reset in traffic");
      foreach (n_latency[i]) if (n_latency[i] == 0) fail("a latency was never used");
    end

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
