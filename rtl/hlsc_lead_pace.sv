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

  localparam int unsigned VAL_W = CNT_W + 1;  // headroom for the candidates
  localparam logic [CNT_W-1:0] CNT_MAX = '1;

  typedef logic [VAL_W-1:0] val_t;

  // Every cycle is relative to the cycle the next records retire in
  typedef struct packed {
    val_t trail;   // T of the youngest record
    logic pair;    // two records have that T
    val_t read;    // R of the youngest load-class record
    val_t write;   // W of the youngest store
    val_t floor;   // F of the youngest event record
  } sched_t;

  typedef struct packed {
    logic [CNT_W-1:0] trail;
    logic             pair;
    logic [CNT_W-1:0] read;
    logic [CNT_W-1:0] write;
    logic [CNT_W-1:0] floor;
  } sched_reg_t;

  function automatic val_t max2(input val_t x, input val_t y);
    return (x > y) ? x : y;
  endfunction

  // One record into the schedule, retired at relative cycle 0. An event record is admitted
  // after the youngest T, so its own T needs no compare with the record before.
  function automatic sched_t place(input sched_t s, input logic evt, input logic load,
                                   input logic store, input val_t b, input val_t g);
    sched_t next;
    val_t   after;
    val_t   admit;
    val_t   wake;
    val_t   ready;
    val_t   read;
    val_t   read_evt;
    val_t   trail;

    after    = s.pair ? s.trail + 1'b1 : s.trail;
    admit    = max2(b, s.floor);
    wake     = max2(max2(s.trail + 1'b1, g), s.floor);
    ready    = max2(s.read + 1'b1, s.write + 1'b1);
    read     = max2(admit, ready);
    read_evt = max2(wake, ready);
    case ({evt, load})
      2'b00:   trail = max2(admit, after);
      2'b01:   trail = max2(read + val_t'(4), after);
      2'b10:   trail = wake;
      default: trail = read_evt + val_t'(4);
    endcase

    next       = s;
    next.trail = trail;
    next.pair  = trail == s.trail;
    if (load) next.read = evt ? read_evt : read;
    // A store is never load-class, so its write follows the other two rows of T, which keeps
    // the read terms off this path
    if (store) begin
      next.write = max2((evt ? wake : max2(admit, after)) + 1'b1, s.write + 1'b1);
    end
    if (evt) next.floor = load ? read_evt + 1'b1 : wake + 1'b1;
    return next;
  endfunction

  function automatic val_t down(input val_t v);
    return (v == '0) ? '0 : v - 1'b1;
  endfunction

  function automatic logic over(input val_t v);
    return v > val_t'(CNT_MAX);
  endfunction

  function automatic logic [CNT_W-1:0] clip(input val_t v);
    return over(v) ? CNT_MAX : v[CNT_W-1:0];
  endfunction

  // STATE
  sched_reg_t sched_q;
  logic       fresh_q;  // no lead record since the last halt
  logic       replay_q;
  logic       pace_en_q;
  logic       pace_one_q;  // one more record allowed
  logic [SEQ_W-1:0] pace_last_q;

  // RECORDS OF THIS CYCLE
  val_t   gap;
  val_t   evt_gap;
  val_t   next_gap;
  val_t   next_evt_gap;
  sched_t held;
  sched_t first;
  sched_t second;
  sched_t taken;
  logic   restart;
  sched_t ahead;
  logic [1:0] is_load;
  logic [1:0] is_store;

  // A replay delivers events later and a dropped event holds the trailing fence longer. The
  // records of this cycle take the replay flag from a register of the cycle before, to keep
  // the late replay input off the schedule. A halt starts the schedule afresh and is taken
  // apart below for the same reason.
  assign gap = replay_q ? val_t'(3) : val_t'(1);
  assign evt_gap = replay_q ? val_t'(3) : val_t'(2);
  assign next_gap = replay_next ? val_t'(3) : val_t'(1);
  assign next_evt_gap = replay_next ? val_t'(3) : val_t'(2);

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      is_load[s]  = rec_kind[s] == KIND_LOAD || rec_laf[s];
      is_store[s] = rec_kind[s] == KIND_STORE;
    end
  end

  assign held = '{
          trail: val_t'(sched_q.trail),
          pair: sched_q.pair,
          read: val_t'(sched_q.read),
          write: val_t'(sched_q.write),
          floor: val_t'(sched_q.floor)
      };

  // Slot 1 is placed behind every kind of slot 0 at once, and the kind picks one late,
  // because the kinds arrive with the commit port
  typedef enum logic [2:0] {
    CLASS_OTHER     = 3'd0,
    CLASS_LOAD      = 3'd1,
    CLASS_STORE     = 3'd2,
    CLASS_EVT       = 3'd3,
    CLASS_EVT_LOAD  = 3'd4,
    CLASS_EVT_STORE = 3'd5
  } class_e;

  localparam int unsigned CLASSES = 6;

  // Padded to a power of two, the spare entries repeat CLASS_OTHER
  sched_t first_of [8];
  sched_t second_of[8];
  class_e first_class;

  always_comb begin
    for (int k = 0; k < CLASSES; k++) begin
      first_of[k] = place(held, class_e'(k) >= CLASS_EVT,
                          class_e'(k) inside {CLASS_LOAD, CLASS_EVT_LOAD},
                          class_e'(k) inside {CLASS_STORE, CLASS_EVT_STORE}, gap, evt_gap);
      second_of[k] = place(first_of[k], rec_evt[1], is_load[1], is_store[1], gap, evt_gap);
    end
    for (int k = CLASSES; k < 8; k++) begin
      first_of[k]  = first_of[CLASS_OTHER];
      second_of[k] = second_of[CLASS_OTHER];
    end
  end

  always_comb begin
    if (rec_evt[0]) begin
      first_class = is_load[0] ? CLASS_EVT_LOAD : is_store[0] ? CLASS_EVT_STORE : CLASS_EVT;
    end else first_class = is_load[0] ? CLASS_LOAD : is_store[0] ? CLASS_STORE : CLASS_OTHER;
  end

  assign first  = first_of[first_class];
  assign second = second_of[first_class];

  assign restart = halting || !lockstep;

  always_comb begin
    if (rec_valid[1]) taken = second;
    else if (rec_valid[0]) taken = first;
    else taken = held;
  end

  // Relative to the next cycle
  assign ahead = '{
          trail: down(taken.trail),
          pair: taken.pair && taken.trail != '0,
          read: down(taken.read),
          write: down(taken.write),
          floor: down(taken.floor)
      };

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

  // Every choice reduces to bounds on the schedule after this cycle, with the shift to the
  // next cycle folded into the bounds. They are sorted by the next first record: load-class
  // and not an event, a load-class event record, and an event record that is not
  // load-class. A WFI or any other record first gives no later cycles than a load-class one.
  logic load_one;
  logic load_two;
  logic levt_one;
  logic levt_two;
  logic evt_one;
  logic evt_two;
  logic single_ok;
  logic pair_ok;

  // L - k for each k, ready long before the schedule
  val_t bound [7];

  always_comb begin
    for (int k = 0; k < 7; k++) bound[k] = val_t'(latency) - val_t'(k);
  end

  assign load_one = (next_gap <= bound[5]) && (taken.floor <= bound[4]) &&
                    (taken.read <= bound[5]) && (taken.write <= bound[5]) &&
                    (taken.trail <= (taken.pair ? bound[1] : bound[0]));
  assign load_two = (next_gap <= bound[6]) && (taken.floor <= bound[5]) &&
                    (taken.read <= bound[6]) && (taken.write <= bound[6]) &&
                    (taken.trail <= bound[1]) &&
                    (!trap_next || (taken.trail <= (taken.pair ? bound[2] : bound[1])));
  assign levt_one = (taken.trail <= bound[5]) && (next_evt_gap <= bound[5]) &&
                    (taken.floor <= bound[4]) && (taken.read <= bound[5]) &&
                    (taken.write <= bound[5]);
  assign levt_two = (taken.trail <= bound[6]) && (next_evt_gap <= bound[6]) &&
                    (taken.floor <= bound[5]) && (taken.read <= bound[6]) &&
                    (taken.write <= bound[6]);
  assign evt_one = (taken.trail <= bound[1]) && (next_evt_gap <= bound[1]) &&
                   (taken.floor <= bound[0]);
  assign evt_two = (taken.trail <= bound[2]) && (next_evt_gap <= bound[2]) &&
                   (taken.floor <= bound[1]);

  // From a fresh schedule every single record is on time at L = 8, and so is every pair
  // unless a replay delays the next records by 3
  assign single_ok = restart || ((wfi_next || load_one) && (!levt_next || levt_one) &&
                                 (!trap_next || evt_one));
  assign pair_ok = restart ? (latency > LAT_W'(8) || !replay_next) :
                   ((wfi_next || load_two) && (!levt_next || levt_two) && (!trap_next || evt_two));

  // REGISTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sched_q     <= '0;
      fresh_q     <= 1'b1;
      replay_q    <= 1'b0;
      pace_en_q   <= 1'b0;
      pace_one_q  <= 1'b0;
      pace_last_q <= '0;
    end else begin
      if (restart) sched_q <= '0;
      else
        sched_q <= '{
            trail: clip(ahead.trail),
            pair: ahead.pair,
            read: clip(ahead.read),
            write: clip(ahead.write),
            floor: clip(ahead.floor)
        };
      fresh_q     <= fresh_next;
      replay_q    <= replay_next;
      pace_en_q   <= lockstep_next && !(single_ok && pair_ok);
      pace_one_q  <= single_ok;
      pace_last_q <= last_seq;
    end
  end

  // OUTPUTS
  assign pace_en  = pace_en_q;
  // The increment sits behind the registers, where the output budget has room
  assign pace_seq = pace_last_q + SEQ_W'(pace_one_q);

endmodule
