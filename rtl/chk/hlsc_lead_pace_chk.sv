// Assertions on the pace limit's counters, its decision and the records it lets through.
module hlsc_lead_pace_chk
  import hlsc_pkg::*;
#(
    parameter int unsigned CNT_W = 9
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  lockstep,
    input logic                  lockstep_next,
    input logic                  halting,
    input logic                  replay,
    input logic                  replay_q,
    input logic                  replay_next,
    input logic      [LAT_W-1:0] latency,
    input logic      [      1:0] rec_valid,
    input logic      [SEQ_W-1:0] last_seq,
    input logic                  wfi_next,
    input logic                  fresh_next,
    input logic                  trap_next,
    input logic      [  CNT_W:0] first_trail,
    input logic      [  CNT_W:0] second_trail,
    input logic      [  CNT_W:0] ahead_trail,
    input logic                  ahead_pair,
    input logic      [  CNT_W:0] ahead_read,
    input logic      [  CNT_W:0] ahead_write,
    input logic      [  CNT_W:0] ahead_floor,
    input logic                  pace_en,
    input logic      [SEQ_W-1:0] pace_seq
);

  localparam int unsigned VAL_W = CNT_W + 1;
  localparam int unsigned KINDS = 4;

  typedef logic [VAL_W-1:0] val_t;

  // Kinds of a next record as the fences section lists them
  typedef enum logic [1:0] {
    NEXT_LOAD      = 2'd0,
    NEXT_LOAD_EVT  = 2'd1,
    NEXT_EVT       = 2'd2,
    NEXT_WFI       = 2'd3
  } next_e;

  typedef struct {
    val_t trail;
    logic pair;
    val_t read;
    val_t write;
    val_t floor;
  } sched_t;

  function automatic val_t max2(input val_t x, input val_t y);
    return (x > y) ? x : y;
  endfunction

  // The schedule table row by row
  function automatic sched_t place(input sched_t s, input next_e kind, input val_t b,
                                   input val_t g);
    sched_t next;
    logic   evt;
    logic   load;
    val_t   admit;
    val_t   after;
    val_t   read;

    evt   = kind inside {NEXT_LOAD_EVT, NEXT_EVT};
    load  = kind inside {NEXT_LOAD, NEXT_LOAD_EVT};
    after = s.pair ? s.trail + 1'b1 : s.trail;
    admit = evt ? max2(max2(s.trail + 1'b1, g), s.floor) : max2(b, s.floor);
    next  = s;
    if (load) begin
      read       = max2(max2(admit, s.read + 1'b1), s.write + 1'b1);
      next.read  = read;
      next.trail = max2(read + val_t'(4), after);
    end else begin
      read       = '0;
      next.trail = max2(admit, after);
    end
    next.pair = next.trail == s.trail;
    if (evt) next.floor = load ? read + 1'b1 : next.trail + 1'b1;
    return next;
  endfunction

  function automatic logic first_allowed(input next_e kind, input logic wfi, input logic fresh,
                                         input logic trap);
    case (kind)
      NEXT_LOAD:     return !wfi;
      NEXT_LOAD_EVT: return wfi || fresh;
      NEXT_EVT:      return trap;
      default:       return !wfi;
    endcase
  endfunction

  function automatic logic second_allowed(input next_e first, input next_e kind,
                                          input logic trap);
    case (first)
      NEXT_LOAD, NEXT_LOAD_EVT: return kind == NEXT_LOAD || (kind == NEXT_EVT && trap);
      NEXT_EVT, NEXT_WFI:       return kind == NEXT_EVT && trap;
      default:                  return 1'b0;
    endcase
  endfunction

  // RECOMPUTED DECISION
  sched_t      ahead;
  val_t        gap;
  val_t        evt_gap;
  val_t        limit;
  logic        trap_any;
  logic        single_ok;
  logic        pair_ok;

  assign gap = replay_next ? val_t'(3) : val_t'(1);
  assign evt_gap = replay_next ? val_t'(3) : val_t'(2);
  assign limit = val_t'(latency) - 1'b1;
  assign trap_any = trap_next || halting;

  always_comb begin
    sched_t one;
    sched_t two;
    ahead = '{
        trail: ahead_trail,
        pair: ahead_pair,
        read: ahead_read,
        write: ahead_write,
        floor: ahead_floor
    };
    if (halting || !lockstep) ahead = '{trail: '0, pair: 1'b0, read: '0, write: '0, floor: '0};
    one       = ahead;
    two       = ahead;
    single_ok = 1'b1;
    pair_ok   = 1'b1;
    for (int i = 0; i < KINDS; i++) begin
      if (first_allowed(next_e'(i), wfi_next, fresh_next, trap_any)) begin
        one = place(ahead, next_e'(i), gap, evt_gap);
        if (one.trail > limit) single_ok = 1'b0;
        for (int j = 0; j < KINDS; j++) begin
          if (second_allowed(next_e'(i), next_e'(j), trap_any)) begin
            two = place(one, next_e'(j), gap, evt_gap);
            if (one.trail > limit || two.trail > limit) pair_ok = 1'b0;
          end
        end
      end
    end
  end

  logic             expect_valid_q;
  logic             expect_en_q;
  logic [SEQ_W-1:0] expect_seq_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_valid_q <= 1'b0;
      expect_en_q    <= 1'b0;
      expect_seq_q   <= '0;
    end else begin
      expect_valid_q <= 1'b1;
      expect_en_q    <= lockstep_next && !(single_ok && pair_ok);
      expect_seq_q   <= single_ok ? last_seq + 1'b1 : last_seq;
    end
  end

  a_decision :
  assert property (@(posedge clk) disable iff (!rst_n)
      expect_valid_q |-> pace_en == expect_en_q && (!pace_en || pace_seq == expect_seq_q));

  // The recovery sequencer raises the replay only in the cycle after a rollback's halt and
  // lowers it only after replay_end, so the flag of the cycle before is exact outside a halt
  a_replay_known :
  assert property (@(posedge clk) disable iff (!rst_n) !halting |-> replay_q == replay);

  a_open_in_split :
  assert property (@(posedge clk) disable iff (!rst_n) !lockstep |-> !pace_en);

  // COUNTERS
  a_no_saturation :
  assert property (@(posedge clk) disable iff (!rst_n)
      lockstep && !halting |-> ahead_trail < val_t'((1 << CNT_W) - 1) &&
      ahead_read < val_t'((1 << CNT_W) - 1) && ahead_write < val_t'((1 << CNT_W) - 1) &&
      ahead_floor < val_t'((1 << CNT_W) - 1));

  // RECORDS LET THROUGH
  // Slot 0 is admitted by a limit at lead_last + 1 and slot 1 only by an open limit
  logic [SEQ_W-1:0] first_seq;

  assign first_seq = rec_valid[1] ? last_seq - 1'b1 : last_seq;

  a_first_on_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      lockstep && !halting && rec_valid[0] && (!pace_en || pace_seq == first_seq) |->
      first_trail <= limit);

  a_second_on_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      lockstep && !halting && rec_valid[1] && !pace_en |-> second_trail <= limit);

endmodule
