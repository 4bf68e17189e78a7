// Unit testbench of the pace limit against the schedule in absolute cycles.
module tb_lead_pace;
  import hlsc_pkg::*;

  localparam int NEVER = -100000;  // a cycle before every other

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // DUT
  logic                  lockstep;
  logic                  lockstep_next;
  logic                  halting;
  logic                  replay;
  logic                  replay_next;
  logic      [LAT_W-1:0] latency;
  logic      [      1:0] rec_valid;
  rec_kind_e [      1:0] rec_kind;
  logic      [      1:0] rec_laf;
  logic      [      1:0] rec_evt;
  logic      [SEQ_W-1:0] last_seq;
  logic                  youngest_wfi;
  logic                  lines_seen;
  logic                  pace_en;
  logic      [SEQ_W-1:0] pace_seq;

  hlsc_lead_pace u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .lockstep     (lockstep),
      .lockstep_next(lockstep_next),
      .halting      (halting),
      .replay       (replay),
      .replay_next  (replay_next),
      .latency      (latency),
      .rec_valid    (rec_valid),
      .rec_kind     (rec_kind),
      .rec_laf      (rec_laf),
      .rec_evt      (rec_evt),
      .last_seq     (last_seq),
      .youngest_wfi (youngest_wfi),
      .lines_seen   (lines_seen),
      .pace_en      (pace_en),
      .pace_seq     (pace_seq)
  );

  // SCHEDULE MODEL
  // Kinds of a next record that the limit considers
  typedef enum int {
    NEXT_LOAD,
    NEXT_LOAD_EVT,
    NEXT_EVT,
    NEXT_WFI
  } next_e;

  typedef struct {
    int trail;        // T of the youngest record
    int trail_count;  // records with that T
    int read;         // R of the youngest load-class record
    int write;        // W of the youngest store
    int floor;        // F of the youngest event record
  } sched_t;

  sched_t sched;

  function automatic int later(input int a, input int b);
    return (a > b) ? a : b;
  endfunction

  function automatic sched_t fresh_schedule();
    return '{trail: NEVER, trail_count: 0, read: NEVER, write: NEVER, floor: NEVER};
  endfunction

  // One record retired in cycle p, as the schedule table gives it
  function automatic sched_t schedule(input sched_t s, input int p, input bit evt, input bit load,
                                      input bit store, input bit slow, output int trail);
    int b;
    int g;
    int admit;
    int n;
    int read;
    sched_t next;

    b = slow ? 3 : 1;
    g = slow ? 3 : 2;
    n = (s.trail_count >= 2) ? s.trail + 1 : s.trail;
    if (evt) admit = later(later(s.trail + 1, p + g), s.floor);
    else admit = later(p + b, s.floor);
    next = s;
    read = 0;
    if (load) begin
      read      = later(later(admit, s.read + 1), s.write + 1);
      trail     = later(read + 4, n);
      next.read = read;
    end else begin
      trail = later(admit, n);
    end
    if (store) next.write = later(trail + 1, s.write + 1);
    if (evt) next.floor = load ? read + 1 : trail + 1;
    next.trail_count = (trail == s.trail) ? s.trail_count + 1 : 1;
    next.trail = trail;
    return next;
  endfunction

  function automatic sched_t schedule_next(input sched_t s, input int p, input next_e kind,
                                           input bit slow, output int trail);
    return schedule(s, p, kind inside {NEXT_LOAD_EVT, NEXT_EVT},
                    kind inside {NEXT_LOAD, NEXT_LOAD_EVT}, 1'b0, slow, trail);
  endfunction

  // The table of records considered for the next cycle, with one or two records
  function automatic bit first_considered(input next_e kind, input bit wfi, input bit fresh,
                                          input bit trap);
    case (kind)
      NEXT_LOAD:     return !wfi;
      NEXT_LOAD_EVT: return wfi || fresh;
      NEXT_EVT:      return trap;
      NEXT_WFI:      return !wfi;
      default:       return 0;
    endcase
  endfunction

  function automatic bit second_considered(input next_e first, input next_e kind,
                                           input bit trap);
    if (kind == NEXT_EVT && !trap) return 0;
    case (first)
      NEXT_LOAD, NEXT_LOAD_EVT: return kind inside {NEXT_LOAD, NEXT_EVT};
      NEXT_EVT, NEXT_WFI:       return kind == NEXT_EVT;
      default:                  return 0;
    endcase
  endfunction

  // 2 open, 1 one more record, 0 closed at lead_last
  function automatic int fence_rule(input sched_t s, input int p, input int lat, input bit wfi,
                                    input bit fresh, input bit trap, input bit slow);
    bit singles_ok;
    bit pairs_ok;
    int t1;
    int t2;
    sched_t one;
    sched_t two;

    singles_ok = 1;
    pairs_ok   = 1;
    for (int i = 0; i <= NEXT_WFI; i++) begin
      if (!first_considered(next_e'(i), wfi, fresh, trap)) continue;
      one = schedule_next(s, p, next_e'(i), slow, t1);
      if (t1 > p + lat - 1) singles_ok = 0;
      for (int j = 0; j <= NEXT_WFI; j++) begin
        if (!second_considered(next_e'(i), next_e'(j), trap)) continue;
        two = schedule_next(one, p, next_e'(j), slow, t2);
        if (t1 > p + lat - 1 || t2 > p + lat - 1) pairs_ok = 0;
      end
    end
    return (singles_ok && pairs_ok) ? 2 : singles_ok ? 1 : 0;
  endfunction

  // STIMULUS KNOBS
  int unsigned seed;
  int cycles = 20000;
  int lat_fixed = 0;  // 0 draws L from 8 to 20 at every halt
  int load_pct = 50;
  int evt_pct = 20;
  int wfi_pct = 6;
  int store_pct = 12;
  int stall_pct = 10;
  int line_pct = 30;
  int halt_pct = 1;  // chance per cycle that a halt starts
  bit split_runs = 1'b0;
  bit phases = 1'b1;  // vary the load and line rates in phases
  int phase_left = 0;

  // LEAD STATE
  int cycle;
  int lat;
  logic [SEQ_W-1:0] lead_last;
  bit last_wfi;  // the youngest record is a WFI
  bit fresh;  // no record since the last halt
  bit trap_prev;  // a line or the NMI can reach the lead in this cycle
  int halt_left;
  bit next_halting;
  bit next_replay;
  int next_lat;
  int replay_left;
  int split_left;
  int expect_fence;
  bit expect_valid;
  logic [SEQ_W-1:0] expect_last;

  // RESULTS
  int errors = 0;
  int checks = 0;
  int retired = 0;
  int loads = 0;
  int events = 0;
  int fence_count[3];
  int worst_slack = 1 << 30;

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", cycle, what);
  endtask

  function automatic int urange(input int lo, input int hi);
    return lo + int'($urandom % unsigned'(hi - lo + 1));
  endfunction

  function automatic bit chance(input int pct);
    return int'($urandom % 100) < pct;
  endfunction

  // One record of the lead, within the core contract as the limit assumes it
  typedef struct {
    rec_kind_e kind;
    bit laf;
    bit evt;
    bit load;
    bit store;
  } lead_rec_t;

  function automatic lead_rec_t pick(input bit after_wfi, input bit trap_ok, input bit load_ok,
                                     input bit step_two);
    lead_rec_t r;
    r.laf = 0;
    r.evt = after_wfi || step_two;
    if (!after_wfi && !step_two && trap_ok && chance(evt_pct)) begin
      r.kind = KIND_TRAP;
      r.evt  = 1;
    end else if (load_ok && chance(load_pct)) begin
      r.kind = chance(5) ? KIND_TRAP : KIND_LOAD;
      r.laf  = r.kind == KIND_TRAP;
    end else if (chance(wfi_pct)) begin
      r.kind = KIND_WFI;
    end else if (chance(store_pct)) begin
      r.kind = KIND_STORE;
    end else begin
      r.kind = chance(80) ? KIND_OTHER : KIND_CSR;
    end
    r.load  = r.kind == KIND_LOAD || r.laf;
    r.store = r.kind == KIND_STORE;
    return r;
  endfunction

  task automatic step();
    int allowed;
    int count;
    int p;
    int trail;
    bit slow;
    bit trap_now;
    lead_rec_t r[2];

    // Fence of this cycle
    if (expect_valid) begin
      checks++;
      if (pace_en !== (expect_fence != 2)) begin
        fail($sformatf("pace_en %0b, the rule gives fence %0d", pace_en, expect_fence));
      end else if (expect_fence != 2) begin
        if (pace_seq !== (expect_fence == 1 ? expect_last + 1'b1 : expect_last)) begin
          fail($sformatf("pace_seq %h, the rule gives %0d past %h", pace_seq, expect_fence,
                         expect_last));
        end
      end
    end
    if (!pace_en) allowed = 2;
    else if (pace_seq == lead_last + 1'b1) allowed = 1;
    else allowed = 0;
    if (lockstep && !halting) fence_count[allowed]++;

    // Records the lead retires
    p = cycle;
    slow = replay || halting;
    count = (halting || chance(stall_pct)) ? 0 : urange(allowed == 0 ? 0 : 1, allowed);
    if (!lockstep && !halting) count = urange(0, 2);
    if (replay && count > 0 && chance(20)) begin
      // Step 2 of a logged event, alone in its cycle
      count = 1;
      r[0] = pick(last_wfi, 1'b0, last_wfi || fresh, 1'b1);
    end else begin
      r[0] = pick(last_wfi, trap_prev, 1'b1, 1'b0);
      if (count == 2) begin
        if (r[0].kind == KIND_WFI && !trap_prev) count = 1;
        else
          r[1] = pick(r[0].kind == KIND_WFI, trap_prev,
                      !(r[0].kind inside {KIND_TRAP, KIND_WFI, KIND_STORE}), 1'b0);
      end
    end

    rec_valid = '0;
    rec_kind  = '{KIND_OTHER, KIND_OTHER};
    rec_laf   = '0;
    rec_evt   = '0;
    youngest_wfi = lockstep && last_wfi;
    for (int s = 0; s < count; s++) begin
      rec_valid[s] = 1'b1;
      rec_kind[s]  = r[s].kind;
      rec_laf[s]   = r[s].laf;
      rec_evt[s]   = r[s].evt;
      lead_last    = lead_last + 1'b1;
      retired++;
      if (r[s].load) loads++;
      if (r[s].evt) events++;
      if (lockstep) begin
        sched = schedule(sched, p, r[s].evt, r[s].load, r[s].store, slow, trail);
        if (trail > p + lat - 1) begin
          fail($sformatf("record %h of kind %s gets T = P + %0d past L = %0d", lead_last,
                         r[s].kind.name(), trail - p, lat));
        end
        if (p + lat - 1 - trail < worst_slack) worst_slack = p + lat - 1 - trail;
      end
      last_wfi = r[s].kind == KIND_WFI;
      fresh    = 0;
    end
    last_seq = lead_last;
    if (halting || !lockstep) begin
      sched = fresh_schedule();
      fresh = 1;
    end

    // Fence the rule gives for the next cycle
    lines_seen = chance(line_pct);
    trap_now = lines_seen || replay || halting || (lockstep && last_wfi);
    expect_fence = lockstep_next ? fence_rule(sched, p + 1, lat, lockstep && last_wfi, fresh,
                                              trap_now, next_replay) : 2;
    expect_last = lead_last;
    expect_valid = 1;
    trap_prev = trap_now;
  endtask

  // Halts, replays and split runs of the next cycle
  task automatic advance_modes();
    int load_rates[4] = '{0, 20, 60, 95};
    int line_rates[4] = '{0, 5, 40, 100};
    if (phases) begin
      if (phase_left > 0) phase_left--;
      else begin
        phase_left = urange(10, 150);
        load_pct   = load_rates[urange(0, 3)];
        line_pct   = line_rates[urange(0, 3)];
        stall_pct  = chance(50) ? 0 : 15;
      end
    end
    if (halt_left > 0) halt_left--;
    else if (!halting && chance(halt_pct)) halt_left = urange(1, 30);
    if (replay_left > 0) replay_left--;
    next_halting = halt_left > 0;
    // A replay starts only in the cycle after a halt, as after a rollback
    if (halting && !next_halting) replay_left = chance(60) ? urange(5, 200) : 0;
    if (next_halting && !halting) begin
      replay_left = 0;
      if (lat_fixed == 0) next_lat = urange(8, 20);
    end
    next_replay = replay_left > 0 && !next_halting;
    replay_next = next_replay;
  endtask

  initial begin
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("lat=%d", lat_fixed));
    phases = !$value$plusargs("load=%d", load_pct);
    void'($value$plusargs("evt=%d", evt_pct));
    void'($value$plusargs("stall=%d", stall_pct));
    void'($value$plusargs("lines=%d", line_pct));
    void'($value$plusargs("halt=%d", halt_pct));
    split_runs = $test$plusargs("split");

    lat = (lat_fixed != 0) ? lat_fixed : urange(8, 20);
    next_lat = lat;
    next_halting = 0;
    next_replay = 0;
    rst_n = 1'b0;
    lockstep = 1'b1;
    lockstep_next = 1'b1;
    halting = 1'b0;
    replay = 1'b0;
    replay_next = 1'b0;
    latency = LAT_W'(lat);
    rec_valid = '0;
    rec_kind = '{KIND_OTHER, KIND_OTHER};
    rec_laf = '0;
    rec_evt = '0;
    lead_last = '1;
    last_seq = lead_last;
    youngest_wfi = 1'b0;
    lines_seen = 1'b0;
    sched = fresh_schedule();
    last_wfi = 0;
    fresh = 1;
    trap_prev = 0;
    halt_left = 0;
    replay_left = 0;
    split_left = 0;
    expect_valid = 0;
    cycle = 0;

    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    for (cycle = 0; cycle < cycles; cycle++) begin
      latency = LAT_W'(lat);
      advance_modes();
      step();
      @(posedge clk);
      #1;
      halting = next_halting;
      replay = next_replay;
      lat = next_lat;
      // Split runs change mode inside a halt, as a resync does
      lockstep = lockstep_next;
      if (split_runs && halting && chance(10)) lockstep_next = !lockstep_next;
      else if (!halting) lockstep_next = lockstep;
      @(negedge clk);
    end

    $display("tb_lead_pace: L %0s, %0d records, %0d load-class, %0d event records",
             lat_fixed != 0 ? $sformatf("%0d", lat_fixed) : "8 to 20", retired, loads, events);
    $display("tb_lead_pace: lockstep cycles open %0d, one record %0d, closed %0d, worst slack %0d",
             fence_count[2], fence_count[1], fence_count[0], worst_slack);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("tb_lead_pace: %0d errors in %0d checks", errors, checks);
      $display("TEST FAILED");
      $fatal(1, "tb_lead_pace failed");
    end
    $finish;
  end

endmodule
