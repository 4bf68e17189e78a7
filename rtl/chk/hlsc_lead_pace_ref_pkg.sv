// Reference schedule and fence rule of the pace limit, shared by its checker and its proof.
package hlsc_lead_pace_ref_pkg;
  import hlsc_pkg::*;

  // Wide enough for a 10-bit count with four records placed on it
  localparam int unsigned REF_W = 12;

  typedef logic [REF_W-1:0] ref_t;

  // Cycles of the youngest records, relative to the cycle of the records placed on it
  typedef struct packed {
    ref_t trail;
    ref_t next;
    ref_t read;
    ref_t write;
    ref_t floor;
  } ref_sched_t;

  typedef struct packed {
    logic evt;
    logic load;
    logic store;
  } ref_rec_t;

  // Records the limit considers for the next cycle
  typedef enum logic [1:0] {
    NEXT_LOAD     = 2'd0,
    NEXT_LOAD_EVT = 2'd1,
    NEXT_EVT      = 2'd2,
    NEXT_WFI      = 2'd3
  } ref_next_e;

  typedef struct packed {
    logic single_ok;
    logic pair_ok;
  } ref_fit_t;

  function automatic ref_t later(input ref_t x, input ref_t y);
    return (x > y) ? x : y;
  endfunction

  function automatic ref_rec_t port_rec(input rec_kind_e kind, input logic laf, input logic evt);
    return '{evt: evt, load: kind == KIND_LOAD || laf, store: kind == KIND_STORE};
  endfunction

  function automatic logic next_evt(input ref_next_e kind);
    return kind inside {NEXT_LOAD_EVT, NEXT_EVT};
  endfunction

  function automatic logic next_load(input ref_next_e kind);
    return kind inside {NEXT_LOAD, NEXT_LOAD_EVT};
  endfunction

  // SCHEDULE TABLE
  // A record retired in relative cycle 0
  function automatic ref_t admit_of(input ref_t trail, input ref_t floor, input logic evt,
                                    input logic slow);
    if (evt) return later(later(trail + 1'b1, slow ? ref_t'(3) : ref_t'(2)), floor);
    return later(slow ? ref_t'(3) : ref_t'(1), floor);
  endfunction

  function automatic ref_t read_of(input ref_t admit, input ref_t read, input ref_t write);
    return later(later(admit, read + 1'b1), write + 1'b1);
  endfunction

  function automatic ref_t trail_of(input ref_sched_t s, input logic evt, input logic load,
                                    input logic slow);
    ref_t admit;

    admit = admit_of(s.trail, s.floor, evt, slow);
    if (load) return later(read_of(admit, s.read, s.write) + ref_t'(4), s.next);
    return later(admit, s.next);
  endfunction

  // The trail field of the result is the record's T
  function automatic ref_sched_t place(input ref_sched_t s, input ref_rec_t r, input logic slow);
    ref_sched_t next;
    ref_t       read;
    ref_t       trail;

    read  = read_of(admit_of(s.trail, s.floor, r.evt, slow), s.read, s.write);
    trail = trail_of(s, r.evt, r.load, slow);

    next = s;
    if (r.load) next.read = read;
    if (r.store) next.write = later(trail + 1'b1, s.write + 1'b1);
    if (r.evt) next.floor = r.load ? read + 1'b1 : trail + 1'b1;
    next.trail = trail;
    next.next  = (trail == s.trail) ? trail + 1'b1 : trail;
    return next;
  endfunction

  // One cycle on, with past cycles at 0 and a ceiling of cap
  function automatic ref_t shift(input ref_t value, input ref_t cap);
    if (value == '0) return '0;
    return (value - 1'b1 > cap) ? cap : value - 1'b1;
  endfunction

  function automatic ref_sched_t shift_sched(input ref_sched_t s, input ref_t cap);
    return '{
        trail: shift(s.trail, cap),
        next: shift(s.next, cap),
        read: shift(s.read, cap),
        write: shift(s.write, cap),
        floor: shift(s.floor, cap)
    };
  endfunction

  // RECORDS OF THE NEXT CYCLE
  function automatic logic youngest_is_wfi(input logic [1:0] valid, input rec_kind_e [1:0] kind,
                                           input logic earlier);
    if (valid[1]) return kind[1] == KIND_WFI;
    if (valid[0]) return kind[0] == KIND_WFI;
    return earlier;
  endfunction

  function automatic logic first_considered(input ref_next_e kind, input logic wfi,
                                            input logic fresh, input logic trap);
    case (kind)
      NEXT_LOAD:     return !wfi;
      NEXT_LOAD_EVT: return wfi || fresh;
      NEXT_EVT:      return trap;
      default:       return !wfi;
    endcase
  endfunction

  function automatic logic second_considered(input ref_next_e first, input ref_next_e kind,
                                             input logic trap);
    if (kind == NEXT_EVT) return trap;
    return kind == NEXT_LOAD && first inside {NEXT_LOAD, NEXT_LOAD_EVT};
  endfunction

  // Whether every single record, and every pair, gives T <= L - 1 in the next cycle
  function automatic ref_fit_t fit(input ref_sched_t s, input logic slow,
                                   input logic [LAT_W-1:0] latency, input logic wfi,
                                   input logic fresh, input logic trap);
    ref_fit_t   result;
    ref_sched_t one;
    ref_next_e  first;
    ref_next_e  second;

    result = '{single_ok: 1'b1, pair_ok: 1'b1};
    for (int i = 0; i < 4; i++) begin
      first = ref_next_e'(i);
      if (first_considered(first, wfi, fresh, trap)) begin
        one = place(s, '{evt: next_evt(first), load: next_load(first), store: 1'b0}, slow);
        if (one.trail >= ref_t'(latency)) result.single_ok = 1'b0;
        for (int j = 0; j < 4; j++) begin
          second = ref_next_e'(j);
          if (second_considered(first, second, trap) &&
              trail_of(one, next_evt(second), next_load(second), slow) >= ref_t'(latency))
            result.pair_ok = 1'b0;
        end
      end
    end
    return result;
  endfunction

endpackage
