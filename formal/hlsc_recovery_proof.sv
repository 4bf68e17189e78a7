// Proof harness for the rollback time of the recovery sequencer with cores that halt in time,
// and for its replay idle count at a lead held at its port.
module hlsc_recovery_proof
  import hlsc_pkg::*;
#(
    parameter int unsigned HALT_BOUND = 16  // halt request to halted, assumed of both cores
) (
    input logic                  clk,
    input logic                  rst_n,
    input mode_e                 mode,
    input logic                  rollback,
    input logic                  shim_full,
    input logic                  sb_full,
    input logic                  sb_empty,
    input logic                  sb_written,
    input logic                  evt_hold,
    input logic      [SEQ_W-1:0] evt_seq,
    input logic      [      1:0] lead_valid,
    input hlsc_rec_t [      1:0] lead_recs,
    input logic      [SEQ_W-1:0] lead_last_seq,
    input logic      [SEQ_W-1:0] lead_peek_last_seq,
    input logic      [      1:0] lead_peek_valid,
    input logic      [SEQ_W-1:0] trail_last_seq,
    input logic      [SEQ_W-1:0] shadow_next_seq,
    input logic      [SEQ_W-1:0] shadow_last_seq,
    input logic      [      1:0] rp_left_miss,
    input logic      [      1:0] rp_left_more,
    input logic      [      7:0] port_reads,
    input logic                  port_read_wait,
    input logic                  resync_req,
    input logic                  fwd_open,
    input logic                  fwd_write_open,
    input logic                  lead_halted,
    input logic                  trail_halted
);

  localparam int unsigned DECIDE_BOUND = 2;  // fault to both halt requests
  localparam int unsigned FLUSH_BOUND = 3;  // both halted to the first load cycle
  localparam int unsigned LOAD_CYCLES = 21;
  localparam int unsigned RELEASE_CYCLES = 2;  // halt request low to halted low
  localparam int unsigned TAKE_BOUND = 5;  // rollback request to rb_active, cores released
  // The fault reaches the fault manager one cycle before its rollback decision
  localparam int unsigned TOTAL_BOUND = DECIDE_BOUND + HALT_BOUND + FLUSH_BOUND + LOAD_CYCLES - 1;

  typedef logic [6:0] age_t;

  // UNIT
  hlsc_cfg_if cfg ();
  hlsc_rcv_if rcv ();
  hlsc_fm_if fm ();
  hlsc_ctl_if ctl ();
  hlsc_fence_if fence ();
  hlsc_shadow_if shadow ();
  hlsc_rec_if lead_rec ();
  hlsc_rec_if trail_rec ();
  hlsc_fault_if fault ();

  logic lead_fence_en;
  logic [SEQ_W-1:0] lead_fence_seq;
  logic lead_halt_req;
  logic [1:0] lead_sl_valid;
  logic [1:0][SL_IDX_W-1:0] lead_sl_idx;
  logic [1:0][XLEN-1:0] lead_sl_data;
  logic trail_halt_req;
  logic [1:0] trail_sl_valid;
  logic [1:0][SL_IDX_W-1:0] trail_sl_idx;
  logic [1:0][XLEN-1:0] trail_sl_data;

  always_comb begin
    cfg.cfg      = '0;
    cfg.cfg.mode = mode;
  end

  assign rcv.rp_miss_read        = rp_left_miss[0];
  assign rcv.rp_miss_evt         = rp_left_miss[1];
  assign rcv.rp_left_read        = rp_left_more[0];
  assign rcv.rp_left_evt         = rp_left_more[1];
  assign fm.rollback             = rollback;
  assign fm.safe                 = 1'b0;
  assign fm.fault                = '0;
  assign fm.ff_valid             = 1'b0;
  assign fm.ff                   = '0;
  assign fm.bucket               = '0;
  assign ctl.resync_req          = resync_req;
  assign rcv.fwd_open            = fwd_open;
  assign rcv.fwd_write_open      = fwd_write_open;
  assign ctl.port_reads          = port_reads;
  assign ctl.port_read_wait          = port_read_wait;
  assign fence.shim_full         = shim_full;
  assign fence.sb_full           = sb_full;
  assign fence.sb_empty          = sb_empty;
  assign fence.sb_written        = sb_written;
  assign fence.evt_hold          = evt_hold;
  assign fence.evt_seq           = evt_seq;
  assign fence.evt_last          = 1'b0;
  assign fence.pace_en           = 1'b0;
  assign fence.pace_seq          = '0;
  assign shadow.data             = '0;
  assign shadow.next_seq         = shadow_next_seq;
  assign shadow.last_seq         = shadow_last_seq;
  assign lead_rec.valid          = lead_valid;
  assign lead_rec.rec            = lead_recs;
  assign lead_rec.last_seq       = lead_last_seq;
  assign lead_rec.peek_last_seq  = lead_peek_last_seq;
  assign lead_rec.peek_valid     = lead_peek_valid;
  assign lead_rec.peek_rec       = '0;
  assign trail_rec.valid         = '0;
  assign trail_rec.rec           = '0;
  assign trail_rec.last_seq      = trail_last_seq;
  assign trail_rec.peek_last_seq = trail_last_seq;
  assign trail_rec.peek_valid    = '0;
  assign trail_rec.peek_rec      = '0;

  hlsc_recovery dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .rcv           (rcv),
      .fm            (fm),
      .ctl           (ctl),
      .fence         (fence),
      .shadow        (shadow),
      .lead_rec      (lead_rec),
      .trail_rec     (trail_rec),
      .fault         (fault),
      .lead_fence_en (lead_fence_en),
      .lead_fence_seq(lead_fence_seq),
      .lead_halt_req (lead_halt_req),
      .lead_halted   (lead_halted),
      .lead_sl_valid (lead_sl_valid),
      .lead_sl_idx   (lead_sl_idx),
      .lead_sl_data  (lead_sl_data),
      .trail_halt_req(trail_halt_req),
      .trail_halted  (trail_halted),
      .trail_sl_valid(trail_sl_valid),
      .trail_sl_idx  (trail_sl_idx),
      .trail_sl_data (trail_sl_data)
  );

  // CORES
  // Each core raises halted within HALT_BOUND cycles of the halt request, keeps it while the
  // request is high, and lowers it within RELEASE_CYCLES cycles after the request falls.
  logic started_q = 1'b0;
  mode_e mode_q;
  age_t halt_age_q;  // cycles since the halt request rose, saturating
  age_t free_age_q;  // cycles since the halt request fell, saturating
  logic [1:0] halted;
  logic [1:0] halted_q;

  assign halted = {trail_halted, lead_halted};

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    mode_q    <= mode;
    halted_q  <= halted;
    if (!rst_n || !lead_halt_req) halt_age_q <= '0;
    else if (halt_age_q != '1) halt_age_q <= halt_age_q + 1'b1;
    if (!rst_n) free_age_q <= '1;
    else if (lead_halt_req) free_age_q <= '0;
    else if (free_age_q != '1) free_age_q <= free_age_q + 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_n);
    if (started_q) assume (mode == mode_q);
    assume (mode != 2'd3);
    for (int c = 0; c < 2; c++) begin
      if (lead_halt_req && halt_age_q >= age_t'(HALT_BOUND)) assume (halted[c]);
      if (lead_halt_req && halted_q[c] && halt_age_q != '0) assume (halted[c]);
      if (!lead_halt_req && free_age_q >= age_t'(RELEASE_CYCLES)) assume (!halted[c]);
      if (!lead_halt_req && !halted_q[c]) assume (!halted[c]);
    end
  end

  // TRACKED ROLLBACK
  // A rollback decided while neither core is halted nor requested to halt is followed from
  // its decision cycle until both halt requests fall.
  logic watching_q;
  age_t since_q;  // cycles since the decision
  age_t both_age_q;  // cycles since both cores were first halted
  logic both_seen_q;
  logic [4:0] load_count_q;  // load cycles seen
  logic starts;

  assign starts = rollback && !lead_halt_req && halted == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watching_q <= 1'b0;
    end else if (!watching_q) begin
      if (starts) begin
        watching_q   <= 1'b1;
        since_q      <= age_t'(1);
        both_seen_q  <= 1'b0;
        both_age_q   <= '0;
        load_count_q <= '0;
      end
    end else begin
      if (since_q != '1) since_q <= since_q + 1'b1;
      if (&halted && !both_seen_q) both_seen_q <= 1'b1;
      if (both_seen_q || &halted) both_age_q <= both_age_q + 1'b1;
      if (lead_sl_valid[0]) load_count_q <= load_count_q + 1'b1;
      if (since_q > age_t'(1) && !lead_halt_req) watching_q <= 1'b0;
    end
  end

  // PROPERTIES
  always_ff @(posedge clk) begin
    if (started_q && rst_n && watching_q) begin
      p_same_requests : assert (lead_halt_req == trail_halt_req);
      p_halt_in_time : assert (since_q != age_t'(DECIDE_BOUND - 1) || lead_halt_req);
      p_load_in_time :
      assert (!both_seen_q || both_age_q < age_t'(FLUSH_BOUND) || load_count_q != '0 ||
              lead_sl_valid[0]);
      p_load_run :
      assert (load_count_q == '0 || load_count_q >= 5'(LOAD_CYCLES) || lead_sl_valid[0]);
      p_load_pairs :
      assert (!lead_sl_valid[0] || (lead_sl_valid == trail_sl_valid && lead_sl_idx == trail_sl_idx &&
              lead_sl_valid[1] == (load_count_q < 5'(LOAD_CYCLES - 1))));
      p_load_length : assert (!(load_count_q >= 5'(LOAD_CYCLES) && lead_sl_valid[0]));
      p_resume : assert (load_count_q < 5'(LOAD_CYCLES) || !lead_halt_req);
      p_total : assert (since_q < age_t'(TOTAL_BOUND) || !lead_halt_req);
    end
  end

  // EVERY REQUEST TAKEN
  // A request that the fault manager can make, with the recovery neither busy nor safe in
  // the cycle before, starts a rollback. This covers a request in the first cycle of a
  // resync halt, from a fault in the last drain cycle.
  logic free_q;  // recovery neither busy nor safe, and no request, in the last cycle
  logic owed_q;
  age_t owed_age_q;
  logic owes;

  assign owes = rollback && free_q;

  always_ff @(posedge clk) begin
    free_q <= rst_n && !rcv.busy && !rcv.safe && !rollback;
    if (!rst_n) begin
      owed_q     <= 1'b0;
      owed_age_q <= '0;
    end else if (owed_q && ctl.rb_active) begin
      owed_q <= 1'b0;
    end else if (!owed_q && owes) begin
      owed_q     <= 1'b1;
      owed_age_q <= age_t'(1);
    end else if (owed_q && owed_age_q != '1) begin
      owed_age_q <= owed_age_q + 1'b1;
    end
  end

  // A split-mode resync halt starts with no trailing read or write open
  logic rise_q;

  always_ff @(posedge clk) rise_q <= lead_halt_req;

  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      p_rollback_taken : assert (!owed_q || ctl.rb_active || owed_age_q < age_t'(TAKE_BOUND));
    end
  end

  logic fwd_open_q;
  logic fwd_write_open_q;
  logic fwd_write_open_q2;

  always_ff @(posedge clk) begin
    fwd_open_q        <= fwd_open;
    fwd_write_open_q  <= fwd_write_open;
    fwd_write_open_q2 <= fwd_write_open_q;
  end

  // A rollback request in the cycle a resync halt rises takes the halt over, and STATUS shows
  // the rollback from that cycle. The halt is a resync halt by the sequencer's own flag.
  always_ff @(posedge clk) begin
    if (started_q && rst_n && mode == MODE_SPLIT && dut.rs_active_q && lead_halt_req &&
        !rise_q) begin
      p_split_halt_no_read : assert (!fwd_open_q);
      p_split_halt_no_write : assert (!fwd_write_open_q);
    end
    if (started_q && rst_n && owes && dut.rs_active_q && lead_halt_req && !rise_q) begin
      p_takeover_status : assert (ctl.rb_active && !ctl.rs_active);
    end
  end

  // REPLAY IDLE COUNT
  // A cycle in which the lead waits at its read or write port does not advance the count
  // and ends its run: the count never exceeds the cycles since the last such cycle, and
  // the count does not end the replay in one.
  age_t since_hold_q;  // cycles since the last port hold, saturating

  always_ff @(posedge clk) begin
    if (!rst_n) since_hold_q <= '1;
    else if (port_read_wait) since_hold_q <= '0;
    else if (since_hold_q != '1) since_hold_q <= since_hold_q + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      p_port_hold_count : assert (age_t'(dut.held_cnt_q) <= since_hold_q);
      p_port_hold_no_stuck : assert (!(port_read_wait && dut.replay_stuck));
    end
  end

  // TRAFFIC
  always_ff @(posedge clk) begin
    if (started_q && rst_n && !owed_q && owes) begin
      c_resync_halt_taken : cover (ctl.rb_active && lead_halt_req && !rise_q);
    end
    if (started_q && rst_n && mode == MODE_SPLIT && ctl.rs_active && lead_halt_req && !rise_q) begin
      c_split_halt_after_write : cover (fwd_write_open_q2 && !fwd_open_q);
    end
    if (started_q && rst_n && watching_q) begin
      c_resumed_late : cover (since_q == age_t'(TOTAL_BOUND) && rise_q && !lead_halt_req);
      c_halted_late : cover (&halted && !both_seen_q && halt_age_q == age_t'(HALT_BOUND));
    end
    if (started_q && rst_n) begin
      c_rollback_in_replay : cover (starts && rcv.replay);
      c_port_hold_in_run : cover (port_read_wait && dut.held_cnt_q != '0);
    end
  end

endmodule
