// Pace limit of the lead fence against the schedule of the fastest trailing core.
module hlsc_lead_pace
  import hlsc_pkg::*;
#(
    parameter int unsigned CNT_W = 9  // cycles ahead of the next one, saturating
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  lockstep,
    input  logic                  lockstep_next,
    input  logic                  halting,
    input  logic                  replay,
    input  logic                  replay_next,   // replay in the next cycle unless it halts
    input  logic      [LAT_W-1:0] latency,
    input  logic      [      1:0] rec_valid,     // lead commit port
    input  rec_kind_e [      1:0] rec_kind,
    input  logic      [      1:0] rec_laf,
    input  logic      [      1:0] rec_evt,       // event records, in the schedule's sense
    input  logic      [SEQ_W-1:0] last_seq,      // lead number after the commit port
    input  logic                  youngest_wfi,  // before the commit port
    input  logic                  lines_seen,    // a line or an NMI can reach the lead next
    output logic                  pace_en,
    output logic      [SEQ_W-1:0] pace_seq
);

  localparam int unsigned VAL_W = CNT_W + 1;  // headroom for the offsets
  localparam logic [CNT_W-1:0] CNT_MAX = '1;

  typedef logic [VAL_W-1:0] val_t;

  // Every cycle is relative to the cycle the next records retire in
  typedef struct packed {
    logic [CNT_W-1:0] trail;  // T of the youngest record
    logic [CNT_W-1:0] next;   // earliest T of a record that is not an event record
    logic [CNT_W-1:0] read;   // R of the youngest load-class record
    logic [CNT_W-1:0] write;  // W of the youngest store
    logic [CNT_W-1:0] floor;  // F of the youngest event record
  } sched_t;

  // TERMS OF THE SCHEDULE
  // After the records of a cycle, every value of the schedule is the largest of a few terms,
  // each a value of the cycle before or zero plus a small offset. The offsets follow from
  // the kinds of the records alone, so the placement below works on offsets and the values
  // enter only in the final compares. Two records add at most 12 cycles to a term.
  localparam int unsigned FIELDS  = 5;
  localparam int unsigned SOURCES = FIELDS + 1;
  localparam int unsigned TRAIL   = 0;
  localparam int unsigned NEXT    = 1;
  localparam int unsigned READ    = 2;
  localparam int unsigned WRITE   = 3;
  localparam int unsigned FLOOR   = 4;
  localparam int unsigned ZERO    = 5;
  localparam int unsigned OFS_W   = 4;
  localparam int unsigned ROOM_N  = 20;  // margins 0 to 6 plus the offsets

  typedef struct packed {
    logic [SOURCES-1:0]            used;
    logic [SOURCES-1:0][OFS_W-1:0] ofs;
  } form_t;

  typedef form_t [FIELDS-1:0] shape_t;

  function automatic form_t from(input int unsigned source, input logic [OFS_W-1:0] offset);
    form_t f;
    f              = '0;
    f.used[source] = 1'b1;
    f.ofs[source]  = offset;
    return f;
  endfunction

  function automatic form_t larger(input form_t a, input form_t b);
    form_t f;
    f = '0;
    for (int s = 0; s < SOURCES; s++) begin
      f.used[s] = a.used[s] || b.used[s];
      if (a.used[s] && (!b.used[s] || a.ofs[s] >= b.ofs[s])) f.ofs[s] = a.ofs[s];
      else if (b.used[s]) f.ofs[s] = b.ofs[s];
    end
    return f;
  endfunction

  function automatic form_t later(input form_t a, input logic [OFS_W-1:0] offset);
    form_t f;
    f = a;
    for (int s = 0; s < SOURCES; s++) begin
      if (a.used[s]) f.ofs[s] = a.ofs[s] + offset;
    end
    return f;
  endfunction

  // One record into the schedule, retired at relative cycle 0. An event record is admitted
  // after the youngest T, so its own T needs no compare with the record before.
  function automatic shape_t place(input shape_t s, input logic evt, input logic load,
                                   input logic store, input logic [OFS_W-1:0] b,
                                   input logic [OFS_W-1:0] g);
    shape_t next;
    form_t  admit;
    form_t  wake;
    form_t  ready;
    form_t  read;
    form_t  read_evt;
    form_t  trail;

    admit    = larger(from(ZERO, b), s[FLOOR]);
    wake     = larger(larger(later(s[TRAIL], 1), from(ZERO, g)), s[FLOOR]);
    ready    = larger(later(s[READ], 1), later(s[WRITE], 1));
    read     = larger(admit, ready);
    read_evt = larger(wake, ready);
    case ({evt, load})
      2'b00:   trail = larger(admit, s[NEXT]);
      2'b01:   trail = larger(later(read, 4), s[NEXT]);
      2'b10:   trail = wake;
      default: trail = later(read_evt, 4);
    endcase

    next        = s;
    next[TRAIL] = trail;
    next[NEXT]  = larger(trail, later(s[TRAIL], 1));
    if (load) next[READ] = evt ? read_evt : read;
    if (store) next[WRITE] = larger(later(evt ? wake : larger(admit, s[NEXT]), 1),
                                    later(s[WRITE], 1));
    if (evt) next[FLOOR] = later(load ? read_evt : wake, 1);
    return next;
  endfunction

  // Kinds of a record, as the schedule sees them
  localparam int unsigned CLASSES = 6;

  function automatic logic class_evt(input int unsigned k);
    return k >= 3;
  endfunction

  function automatic logic class_load(input int unsigned k);
    return k == 1 || k == 4;
  endfunction

  function automatic logic class_store(input int unsigned k);
    return k == 2 || k == 5;
  endfunction

  function automatic logic [OFS_W-1:0] gap_of(input int unsigned replay_index);
    return (replay_index != 0) ? OFS_W'(3) : OFS_W'(1);
  endfunction

  function automatic logic [OFS_W-1:0] evt_gap_of(input int unsigned replay_index);
    return (replay_index != 0) ? OFS_W'(3) : OFS_W'(2);
  endfunction

  // CASES
  // A case is the replay flag and the kinds of the records of a cycle: none, one of each
  // class, or two. A replay delivers events later and a dropped event holds the trailing
  // fence longer. The records of a cycle take the replay flag from a register of the cycle
  // before, to keep the late replay input off the schedule.
  localparam int unsigned SPAN  = 1 + CLASSES + CLASSES * CLASSES;
  localparam int unsigned CASES = 2 * SPAN;

  function automatic shape_t shape_of(input int unsigned c);
    shape_t      s;
    int unsigned index;
    int unsigned replay_index;
    replay_index = c / SPAN;
    index        = c % SPAN;
    for (int f = 0; f < FIELDS; f++) s[f] = from(f, '0);
    if (index >= 1) begin
      int unsigned k;
      k = (index >= 1 + CLASSES) ? (index - 1 - CLASSES) / CLASSES : index - 1;
      s = place(s, class_evt(k), class_load(k), class_store(k), gap_of(replay_index),
                evt_gap_of(replay_index));
    end
    if (index >= 1 + CLASSES) begin
      int unsigned j;
      j = (index - 1 - CLASSES) % CLASSES;
      s = place(s, class_evt(j), class_load(j), class_store(j), gap_of(replay_index),
                evt_gap_of(replay_index));
    end
    return s;
  endfunction

  typedef shape_t [CASES-1:0] shape_table_t;

  function automatic shape_table_t shape_table();
    shape_table_t shapes;
    for (int c = 0; c < CASES; c++) shapes[c] = shape_of(c);
    return shapes;
  endfunction

  localparam shape_table_t SHAPES = shape_table();

  // STATE
  // The schedule of a cycle is formed in that cycle from the schedule and the case of the
  // cycle before, both held in registers, so the kinds of the records, which arrive late with
  // the commit port, only pick the decision and never enter the schedule's arithmetic.
  sched_t             prior_q;          // schedule of the cycle before
  logic [      1:0]   prior_valid_q;    // records of the cycle before
  logic [      2:0]   prior_class_q[2];
  logic               prior_replay_q;
  logic               prior_restart_q;
  logic               fresh_q;          // no lead record since the last halt
  logic               replay_q;
  logic               pace_en_q;
  logic               pace_one_q;       // one more record allowed
  logic [SEQ_W-1:0]   pace_last_q;

  function automatic logic [CASES-1:0] case_of(input logic [1:0] valid, input logic [2:0] first,
                                              input logic [2:0] second, input logic replay_flag);
    logic [CASES-1:0] hit;
    for (int r = 0; r < 2; r++) begin
      hit[r*SPAN] = (replay_flag == r[0]) && valid == 2'b00;
      for (int k = 0; k < CLASSES; k++) begin
        hit[r*SPAN+1+k] = (replay_flag == r[0]) && valid == 2'b01 && first == 3'(k);
        for (int j = 0; j < CLASSES; j++) begin
          hit[r*SPAN+1+CLASSES+k*CLASSES+j] = (replay_flag == r[0]) && valid[1] &&
                                              first == 3'(k) && second == 3'(j);
        end
      end
    end
    return hit;
  endfunction

  // RECORDS OF THIS CYCLE
  logic [1:0] is_load;
  logic [1:0] is_store;
  logic [2:0] kind_at [2];  // class without the event flag
  logic [2:0] class_at[2];
  logic       restart;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      is_load[s]  = rec_kind[s] == KIND_LOAD || rec_laf[s];
      is_store[s] = rec_kind[s] == KIND_STORE;
      kind_at[s]  = is_load[s] ? 3'd1 : is_store[s] ? 3'd2 : 3'd0;
      class_at[s] = rec_evt[s] ? kind_at[s] + 3'd3 : kind_at[s];
    end
  end

  assign restart = halting || !lockstep;

  // SCHEDULE OF THIS CYCLE
  // Each term is shifted to this cycle and floored at zero before the largest is taken, which
  // gives the same value as shifting the largest
  localparam int unsigned OFS_N = 1 << OFS_W;

  function automatic val_t shifted(input logic [CNT_W-1:0] value, input logic [OFS_W-1:0] ofs);
    val_t sum;
    sum = val_t'(value) + val_t'(ofs);
    return (sum == '0) ? '0 : sum - 1'b1;
  endfunction

  function automatic val_t largest(input val_t value[SOURCES]);
    val_t result;
    logic wins;
    result = '0;
    for (int a = 0; a < SOURCES; a++) begin
      wins = 1'b1;
      for (int b = 0; b < SOURCES; b++) begin
        if (b < a) wins = wins && value[a] > value[b];
        else if (b > a) wins = wins && value[a] >= value[b];
      end
      if (wins) result = result | value[a];
    end
    return result;
  endfunction

  function automatic logic [CNT_W-1:0] clip(input val_t v);
    return (v > val_t'(CNT_MAX)) ? CNT_MAX : v[CNT_W-1:0];
  endfunction

  // pick[f][s][o]: field f of this cycle takes source s plus o of the cycle before
  logic [CASES-1:0] prior_case;
  logic [CNT_W-1:0] prior_of[FIELDS];
  logic             pick    [FIELDS][SOURCES][OFS_N];
  val_t             sum_of  [SOURCES][OFS_N];
  val_t             term    [FIELDS][SOURCES];
  logic [CNT_W-1:0] now_of  [FIELDS];
  sched_t           sched;

  assign prior_case = case_of(prior_valid_q, prior_class_q[0], prior_class_q[1], prior_replay_q);

  assign prior_of[TRAIL] = prior_q.trail;
  assign prior_of[NEXT]  = prior_q.next;
  assign prior_of[READ]  = prior_q.read;
  assign prior_of[WRITE] = prior_q.write;
  assign prior_of[FLOOR] = prior_q.floor;

  always_comb begin
    shape_t s;
    for (int f = 0; f < FIELDS; f++) begin
      for (int k = 0; k < SOURCES; k++) begin
        for (int o = 0; o < OFS_N; o++) pick[f][k][o] = 1'b0;
      end
    end
    for (int c = 0; c < CASES; c++) begin
      s = SHAPES[c];
      for (int f = 0; f < FIELDS; f++) begin
        for (int k = 0; k < SOURCES; k++) begin
          if (s[f].used[k]) pick[f][k][s[f].ofs[k]] = pick[f][k][s[f].ofs[k]] || prior_case[c];
        end
      end
    end
  end

  always_comb begin
    for (int o = 0; o < OFS_N; o++) begin
      for (int k = 0; k < FIELDS; k++) sum_of[k][o] = shifted(prior_of[k], OFS_W'(o));
      sum_of[ZERO][o] = shifted('0, OFS_W'(o));
    end
  end

  always_comb begin
    for (int f = 0; f < FIELDS; f++) begin
      for (int k = 0; k < SOURCES; k++) begin
        term[f][k] = '0;
        for (int o = 0; o < OFS_N; o++) begin
          if (pick[f][k][o]) term[f][k] = term[f][k] | sum_of[k][o];
        end
      end
      now_of[f] = prior_restart_q ? '0 : clip(largest(term[f]));
    end
  end

  assign sched = '{
          trail: now_of[TRAIL],
          next: now_of[NEXT],
          read: now_of[READ],
          write: now_of[WRITE],
          floor: now_of[FLOOR]
      };

  // ROOM BEFORE EACH CUT-OFF
  // fits_at[f][j] is field f of this cycle plus j within L. It is formed from the terms of
  // the cycle before rather than from the schedule above, whose compares come too late, so
  // a term plus j within L is the room of its source, L minus its value, at least o + j - 1.
  localparam int unsigned ROOM_W = VAL_W + 2;

  typedef logic signed [ROOM_W-1:0] room_t;

  room_t             room_of[SOURCES];
  logic [ROOM_N-1:0] fits_at[SOURCES];

  always_comb begin
    for (int k = 0; k < FIELDS; k++) room_of[k] = room_t'(latency) - room_t'(prior_of[k]);
    room_of[ZERO] = room_t'(latency);
  end

  always_comb begin
    logic over;
    for (int f = 0; f < FIELDS; f++) begin
      for (int j = 0; j < ROOM_N; j++) begin
        over = 1'b0;
        for (int k = 0; k < SOURCES; k++) begin
          for (int o = 0; o < OFS_N; o++) begin
            if (pick[f][k][o] && room_of[k] < room_t'(o + j - 1)) over = 1'b1;
          end
        end
        fits_at[f][j] = room_t'(j) <= room_t'(latency) && (prior_restart_q || !over);
      end
    end
    for (int j = 0; j < ROOM_N; j++) fits_at[ZERO][j] = room_t'(j) <= room_t'(latency);
  end

  // Each term of a value within L - margin, so the largest is too
  function automatic logic fits(input form_t f, input int unsigned margin,
                                input logic [ROOM_N-1:0] room[SOURCES]);
    logic ok;
    ok = 1'b1;
    for (int s = 0; s < SOURCES; s++) begin
      if (f.used[s]) ok = ok && room[s][margin+int'(f.ofs[s])];
    end
    return ok;
  endfunction

  // VERDICTS OF EVERY CASE
  // Every choice of the next records reduces to bounds on the schedule after this cycle,
  // with the shift to the next cycle folded into the bounds. They are sorted by the next
  // first record: load-class and not an event, a load-class event record, and an event
  // record that is not load-class. A WFI or any other record first gives no later cycles
  // than a load-class one.
  typedef struct packed {
    logic load_one;
    logic load_two;
    logic load_trap;  // a load-class record and a trap record after it
    logic levt_one;
    logic levt_two;
    logic evt_one;
    logic evt_two;
  } verdict_t;

  function automatic verdict_t judge(input shape_t s, input logic [ROOM_N-1:0] room[SOURCES]);
    verdict_t v;
    v.load_one  = fits(s[FLOOR], 4, room) && fits(s[READ], 5, room) &&
                  fits(s[WRITE], 5, room) && fits(s[NEXT], 0, room);
    v.load_two  = fits(s[FLOOR], 5, room) && fits(s[READ], 6, room) &&
                  fits(s[WRITE], 6, room) && fits(s[TRAIL], 1, room);
    v.load_trap = fits(s[NEXT], 1, room);
    v.levt_one  = fits(s[TRAIL], 5, room) && fits(s[FLOOR], 4, room) &&
                  fits(s[READ], 5, room) && fits(s[WRITE], 5, room);
    v.levt_two  = fits(s[TRAIL], 6, room) && fits(s[FLOOR], 5, room) &&
                  fits(s[READ], 6, room) && fits(s[WRITE], 6, room);
    v.evt_one   = fits(s[TRAIL], 1, room) && fits(s[FLOOR], 0, room);
    v.evt_two   = fits(s[TRAIL], 2, room) && fits(s[FLOOR], 1, room);
    return v;
  endfunction

  // The kinds arrive with the commit port, so they only pick among the verdicts. The event
  // flags come later still, through the synchronizer's event marking, and pick last.
  verdict_t         verdict_by_evt[4];
  logic [CASES-1:0] case_by_evt;
  verdict_t         verdict;

  always_comb begin
    for (int e = 0; e < 4; e++) begin
      case_by_evt = case_of(rec_valid, e[0] ? kind_at[0] + 3'd3 : kind_at[0],
                            e[1] ? kind_at[1] + 3'd3 : kind_at[1], replay_q);
      verdict_by_evt[e] = '0;
      for (int c = 0; c < CASES; c++) begin
        if (case_by_evt[c]) verdict_by_evt[e] = verdict_by_evt[e] | judge(SHAPES[c], fits_at);
      end
    end
  end

  assign verdict = verdict_by_evt[rec_evt];

  // CANDIDATES FOR THE NEXT CYCLE
  logic wfi_next;
  logic fresh_next;
  logic trap_next;
  logic levt_next;

  assign wfi_next = rec_valid[1] ? rec_kind[1] == KIND_WFI :
                    rec_valid[0] ? rec_kind[0] == KIND_WFI : youngest_wfi;
  assign fresh_next = halting || (fresh_q && !rec_valid[0]);
  assign trap_next = lines_seen || replay || wfi_next;
  assign levt_next = wfi_next || (fresh_q && !rec_valid[0]);

  // A replay delays the next records by 3 and their events by 3
  val_t next_gap;
  val_t next_evt_gap;
  val_t bound       [7];  // L - k for each k, ready long before the schedule

  assign next_gap     = replay_next ? val_t'(3) : val_t'(1);
  assign next_evt_gap = replay_next ? val_t'(3) : val_t'(2);

  always_comb begin
    for (int k = 0; k < 7; k++) bound[k] = val_t'(latency) - val_t'(k);
  end

  logic single_ok;
  logic pair_ok;

  // From a fresh schedule every single record is on time at L = 8, and so is every pair
  // unless a replay delays the next records by 3
  assign single_ok = restart ||
      ((wfi_next || (verdict.load_one && next_gap <= bound[5])) &&
       (!levt_next || (verdict.levt_one && next_evt_gap <= bound[5])) &&
       (!trap_next || (verdict.evt_one && next_evt_gap <= bound[1])));
  assign pair_ok = restart ? (latency > LAT_W'(8) || !replay_next) :
      ((wfi_next ||
        (verdict.load_two && next_gap <= bound[6] && (!trap_next || verdict.load_trap))) &&
       (!levt_next || (verdict.levt_two && next_evt_gap <= bound[6])) &&
       (!trap_next || (verdict.evt_two && next_evt_gap <= bound[2])));

  // REGISTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prior_q         <= '0;
      prior_valid_q   <= '0;
      prior_class_q   <= '{default: '0};
      prior_replay_q  <= 1'b0;
      prior_restart_q <= 1'b1;
      fresh_q         <= 1'b1;
      replay_q        <= 1'b0;
      pace_en_q       <= 1'b0;
      pace_one_q      <= 1'b0;
      pace_last_q     <= '0;
    end else begin
      prior_q         <= sched;
      prior_valid_q   <= rec_valid;
      prior_class_q   <= class_at;
      prior_replay_q  <= replay_q;
      prior_restart_q <= restart;
      fresh_q         <= fresh_next;
      replay_q        <= replay_next;
      pace_en_q       <= lockstep_next && !(single_ok && pair_ok);
      pace_one_q      <= single_ok;
      pace_last_q     <= last_seq;
    end
  end

  // OUTPUTS
  assign pace_en  = pace_en_q;
  // The increment sits behind the registers, where the output budget has room
  assign pace_seq = pace_last_q + SEQ_W'(pace_one_q);

endmodule
