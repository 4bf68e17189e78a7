// Rollback, resync and safe-state sequencer with the lead fence and the state-load ports.
module hlsc_recovery
  import hlsc_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
           hlsc_cfg_if.unit                             cfg,
           hlsc_rcv_if.rcv                              rcv,
           hlsc_fm_if.rcv                               fm,
           hlsc_ctl_if.rcv                              ctl,
           hlsc_fence_if.rcv                            fence,
           hlsc_shadow_if.rcv                           shadow,
           hlsc_rec_if.snk                              lead_rec,
           hlsc_rec_if.snk                              trail_rec,
           hlsc_fault_if.src                            fault,
    output logic                                        lead_fence_en,
    output logic              [SEQ_W-1:0]               lead_fence_seq,
    output logic                                        lead_halt_req,
    input  logic                                        lead_halted,
    output logic              [      1:0]               lead_sl_valid,
    output logic              [      1:0][SL_IDX_W-1:0] lead_sl_idx,
    output logic              [      1:0][    XLEN-1:0] lead_sl_data,
    output logic                                        trail_halt_req,
    input  logic                                        trail_halted,
    output logic              [      1:0]               trail_sl_valid,
    output logic              [      1:0][SL_IDX_W-1:0] trail_sl_idx,
    output logic              [      1:0][    XLEN-1:0] trail_sl_data
);

  localparam int unsigned LOAD_CYCLES = (SL_LAST + 1) / 2;  // two entries a cycle
  localparam int unsigned LOAD_CNT_W = $clog2(LOAD_CYCLES);
  localparam int unsigned HALT_CNT_W = $clog2(HALT_TIMEOUT);
  localparam int unsigned RB_CNT_W = 16;
  localparam int unsigned REPLAY_BOUND = 64;  // records past E, or cycles held at an event
  localparam int unsigned HELD_CNT_W = $clog2(REPLAY_BOUND);

  typedef enum logic [3:0] {
    ST_IDLE   = 4'd0,
    ST_QUIET  = 4'd1,  // resync: wait until every accepted lead read has retired
    ST_DRAIN  = 4'd2,  // resync: wait until everything retired is written and verified
    ST_HALT   = 4'd3,
    ST_FLUSH  = 4'd4,
    ST_LOAD   = 4'd5,
    ST_RESUME = 4'd6,  // last load cycle on the ports
    ST_REPLAY = 4'd7,
    ST_END    = 4'd8,  // last replay cycle
    ST_SAFE   = 4'd9
  } state_e;

  state_e                  state_q;
  state_e                  state_next;
  state_e                  state_kept;  // next state unless the replay ends
  logic                    replay_ending;
  logic                    resync_run_q;  // the running sequence is a resync
  logic                    resync_run_next;
  logic                    pending_q;  // rollback decided while the cores were still halted
  logic   [LOAD_CNT_W-1:0] load_q;
  logic   [HALT_CNT_W-1:0] halt_cnt_q;
  logic                    timed_out_q;
  logic                    safe_flushed_q;
  logic   [     SEQ_W-1:0] end_seq_q;  // lead_last at the halt
  logic   [     SEQ_W-1:0] far_seq_q;  // E + REPLAY_BOUND
  logic   [HELD_CNT_W-1:0] held_cnt_q;  // replay cycles held at an event without progress
  logic                    evt_fence_q;  // the lead fence comes from a logged event alone
  logic                    evt_last_q;  // that fence stands at lead_last
  logic   [  RB_CNT_W-1:0] rb_count_q;

  logic                    both_halted;
  logic                    none_halted;
  logic                    lockstep;
  logic                    rollback_req;
  logic                    rs_take;  // a resync halt becomes a rollback halt
  logic                    drained;
  logic                    replay_early;
  logic                    replay_far;
  logic                    replay_held;
  logic                    replay_stuck;
  logic                    replay_done;
  logic                    miss_open;
  logic                    reads_retired;
  logic   [           7:0] loads_q;  // lead load-class records since reset or the last flush
  logic   [           1:0] loads_now;
  logic                    timeout_now;
  logic                    safe_flush;

  assign both_halted = lead_halted && trail_halted;
  assign none_halted = !lead_halted && !trail_halted;
  assign lockstep = cfg.cfg.mode != MODE_SPLIT;
  assign rollback_req = fm.rollback || pending_q;
  assign rs_take = state_q == ST_HALT && resync_run_q && fm.rollback;

  // The store-buffer flags count stores from the records leaving the lead trace_in, so a
  // store retired in the last cycle is only seen once its record has left
  assign drained = fence.sb_written && fence.sb_empty && lead_rec.valid == '0 &&
                   lead_rec.peek_last_seq == lead_rec.last_seq &&
                   (lockstep ? trail_rec.last_seq == lead_rec.last_seq &&
                               shadow.last_seq == lead_rec.last_seq :
                               !rcv.fwd_open && !rcv.fwd_write_open);

  assign loads_now =
      2'(lead_rec.valid[0] && (lead_rec.rec[0].kind == KIND_LOAD || lead_rec.rec[0].laf)) +
      2'(lead_rec.valid[1] && (lead_rec.rec[1].kind == KIND_LOAD || lead_rec.rec[1].laf));
  assign reads_retired = ctl.port_reads == loads_q;

  assign replay_done = seq_at_or_before(
      end_seq_q, lead_rec.last_seq
  ) && !rcv.rp_left_read && !rcv.rp_left_evt;

  assign timeout_now = lead_halt_req && !both_halted && !timed_out_q &&
                       halt_cnt_q == HALT_CNT_W'(HALT_TIMEOUT - 1);
  assign safe_flush = state_q == ST_SAFE && !safe_flushed_q && (both_halted || timed_out_q);

  // SEQUENCER
  // The replay's end is taken apart from the other transitions, because its idle count
  // depends on ARREADY late in the cycle. No halt or drain output waits for it, as the end
  // leads to neither.
  always_comb begin
    state_kept      = state_q;
    resync_run_next = resync_run_q;
    case (state_q)
      ST_IDLE: begin
        if (fm.safe) begin
          if (none_halted) state_kept = ST_SAFE;
        end else if (rollback_req) begin
          if (none_halted) begin
            state_kept      = ST_HALT;
            resync_run_next = 1'b0;
          end
        end else if (ctl.resync_req) begin
          state_kept      = ST_QUIET;
          resync_run_next = 1'b1;
        end
      end
      ST_QUIET, ST_DRAIN: begin
        if (fm.safe) begin
          if (none_halted) state_kept = ST_SAFE;
        end else if (rollback_req) begin
          if (none_halted) begin
            state_kept      = ST_HALT;
            resync_run_next = 1'b0;
          end
        end else if (state_q == ST_QUIET) begin
          if (reads_retired) state_kept = ST_DRAIN;
        end else if (drained && none_halted) begin
          state_kept = ST_HALT;
        end
      end
      ST_HALT: begin
        // A fault in the last drain cycle is decided in the first cycle of the resync halt
        if (rs_take) resync_run_next = 1'b0;
        if (fm.safe) state_kept = ST_SAFE;
        else if (both_halted && !timed_out_q) state_kept = ST_FLUSH;
      end
      ST_FLUSH: begin
        state_kept = fm.safe ? ST_SAFE : ST_LOAD;
      end
      ST_LOAD: begin
        if (fm.safe) state_kept = ST_SAFE;
        else if (load_q == LOAD_CNT_W'(LOAD_CYCLES - 1)) state_kept = ST_RESUME;
      end
      ST_RESUME: begin
        if (fm.safe) state_kept = ST_SAFE;
        else state_kept = resync_run_q ? ST_IDLE : ST_REPLAY;
      end
      ST_REPLAY: begin
        // A new fault in the replay starts a new rollback, the flush rewinds every log
        if (fm.safe) begin
          if (none_halted) state_kept = ST_SAFE;
        end else if (rollback_req) begin
          if (none_halted) begin
            state_kept      = ST_HALT;
            resync_run_next = 1'b0;
          end
        end
      end
      ST_END: begin
        if (fm.safe) state_kept = none_halted ? ST_SAFE : ST_IDLE;
        else if (rollback_req && none_halted) state_kept = ST_HALT;
        else state_kept = ST_IDLE;
        resync_run_next = 1'b0;
      end
      default: state_kept = ST_SAFE;
    endcase
  end

  logic halting_next;
  logic closing_next;

  assign replay_ending = state_q == ST_REPLAY && !fm.safe && !rollback_req &&
                         (replay_early || replay_done);
  assign state_next = replay_ending ? ST_END : state_kept;

  assign halting_next = state_kept inside {ST_HALT, ST_FLUSH, ST_LOAD, ST_RESUME, ST_SAFE};
  assign closing_next = halting_next || state_kept == ST_DRAIN || fence.shim_full || fence.sb_full;

  // STATE LOAD INDICES
  logic [1:0]               load_valid;
  logic [1:0][SL_IDX_W-1:0] load_idx;

  always_comb begin
    load_valid = '0;
    load_idx   = '0;
    if (state_q == ST_LOAD) begin
      load_valid[0] = 1'b1;
      load_idx[0]   = SL_IDX_W'(2 * load_q + 1);
      if (load_q != LOAD_CNT_W'(LOAD_CYCLES - 1)) begin
        load_valid[1] = 1'b1;
        load_idx[1]   = SL_IDX_W'(2 * load_q + 2);
      end
    end
  end

  assign shadow.idx = load_idx;

  // REGISTERS
  logic                                    halt_req_q;
  logic                                    fence_en_q;
  logic       [   SEQ_W-1:0]               fence_seq_q;
  logic       [         1:0]               sl_valid_q;
  logic       [         1:0][SL_IDX_W-1:0] sl_idx_q;
  logic       [         1:0][    XLEN-1:0] sl_data_q;
  logic                                    busy_q;
  logic                                    discard_q;
  logic                                    drain_q;
  logic                                    flush_q;
  logic                                    seq_load_q;
  logic       [   SEQ_W-1:0]               seq_value_q;
  logic                                    replay_q;
  logic                                    replay_end_q;
  logic                                    safe_q;
  logic                                    resync_ack_q;
  logic                                    rb_active_q;
  logic                                    rs_active_q;
  logic                                    rb_done_q;
  logic       [RB_CNT_W-1:0]               rb_cycles_q;
  logic                                    fault_valid_q;
  fault_src_e                              fault_src_q;

  // REPLAY PROGRESS
  // A lead whose fence is set by a logged event alone, that has no read open and retires
  // nothing, is held at that event. A cycle in which its read waits for room in the
  // subsystem is the subsystem's hold, not the lead's, and ends the count. The wait depends
  // on ARADDR through ARREADY, so it comes last.
  assign replay_far = seq_at_or_before(
      far_seq_q, lead_rec.last_seq
  ) && (rcv.rp_left_read || rcv.rp_left_evt);
  assign replay_held = state_q == ST_REPLAY && evt_fence_q &&
                       lead_rec.peek_valid == '0 && reads_retired && !ctl.port_read_wait;
  assign replay_stuck = replay_held && held_cnt_q == HELD_CNT_W'(REPLAY_BOUND - 1);
  assign replay_early = rcv.rp_miss_read || rcv.rp_miss_evt || replay_far || replay_stuck;

  // The read miss arrives registered, and the event hold lasts until replay_end reaches the
  // interrupt synchronizer. A fence closed by the event alone is therefore opened at the
  // output and the hold ignored, so the fence opens in the cycle after the read.
  assign miss_open = state_q == ST_REPLAY && rcv.rp_miss_read;

  // MERGE WITH THE PACE LIMIT
  // Both sides are registered, so the earlier number is picked without a compare. The pace
  // limit stands at lead_last or lead_last + 1. A halt, a drain or a full shim or store
  // buffer closes at lead_last, and so do the event holds that evt_last flags. A replay
  // hold stands at lead_last + 1 or later outside a halt.
  logic own_fence_en;
  logic own_closing;
  logic pace_first;

  assign own_fence_en = fence_en_q && !(evt_fence_q && miss_open);
  assign own_closing  = fence_en_q && !evt_fence_q;
  assign pace_first   = fence.pace_en && !own_closing && !(own_fence_en && evt_last_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q        <= ST_IDLE;
      resync_run_q   <= 1'b0;
      pending_q      <= 1'b0;
      load_q         <= '0;
      halt_cnt_q     <= '0;
      timed_out_q    <= 1'b0;
      safe_flushed_q <= 1'b0;
      end_seq_q      <= '0;
      far_seq_q      <= '0;
      held_cnt_q     <= '0;
      evt_fence_q    <= 1'b0;
      evt_last_q     <= 1'b0;
      rb_count_q     <= '0;
      loads_q        <= '0;
      halt_req_q     <= 1'b0;
      fence_en_q     <= 1'b0;
      fence_seq_q    <= '1;
      sl_valid_q     <= '0;
      sl_idx_q       <= '0;
      sl_data_q      <= '0;
      busy_q         <= 1'b0;
      discard_q      <= 1'b0;
      drain_q        <= 1'b0;
      flush_q        <= 1'b0;
      seq_load_q     <= 1'b0;
      seq_value_q    <= '0;
      replay_q       <= 1'b0;
      replay_end_q   <= 1'b0;
      safe_q         <= 1'b0;
      resync_ack_q   <= 1'b0;
      rb_active_q    <= 1'b0;
      rs_active_q    <= 1'b0;
      rb_done_q      <= 1'b0;
      rb_cycles_q    <= '0;
      fault_valid_q  <= 1'b0;
      fault_src_q    <= FSRC_HALTTO;
    end else begin
      state_q      <= state_next;
      resync_run_q <= resync_run_next;

      // A rollback that must wait for the cores to drop halted is kept until it starts
      if ((state_next == ST_HALT && !resync_run_next) || state_next == ST_SAFE) pending_q <= 1'b0;
      else if (fm.rollback && !busy_q && !fm.safe) pending_q <= 1'b1;

      if (state_q != ST_LOAD) load_q <= '0;
      else load_q <= load_q + 1'b1;

      // Halt timeout, counted from the rise of halt_req
      if (!halt_req_q || both_halted) halt_cnt_q <= '0;
      else if (halt_cnt_q != '1) halt_cnt_q <= halt_cnt_q + 1'b1;
      if (timeout_now) timed_out_q <= 1'b1;
      else if (state_next == ST_IDLE) timed_out_q <= 1'b0;

      if (safe_flush) safe_flushed_q <= 1'b1;

      if (flush_q) loads_q <= 8'(loads_now);
      else loads_q <= loads_q + 8'(loads_now);

      if (state_q == ST_HALT && state_next == ST_FLUSH) begin
        end_seq_q <= lead_rec.last_seq;
        far_seq_q <= lead_rec.last_seq + SEQ_W'(REPLAY_BOUND);
      end

      if (replay_held) held_cnt_q <= held_cnt_q + 1'b1;
      else held_cnt_q <= '0;

      // The rollback time counts from the fault, one cycle before the decision
      if ((fm.rollback && !busy_q && !pending_q && state_q != ST_SAFE) || rs_take) begin
        rb_count_q <= RB_CNT_W'(2);
      end else if (rb_count_q != '1) begin
        rb_count_q <= rb_count_q + 1'b1;
      end

      // Lead fence and halt
      halt_req_q  <= halting_next;
      fence_en_q  <= closing_next || (fence.evt_hold && !miss_open);
      evt_fence_q <= fence.evt_hold && !closing_next && !miss_open;
      evt_last_q  <= fence.evt_last;
      // The fence keeps the number it closed at for the whole halt, because the trace
      // counters are reloaded before the cores resume
      if (closing_next && !(halting_next && halt_req_q)) fence_seq_q <= lead_rec.peek_last_seq;
      else if (!closing_next) fence_seq_q <= fence.evt_seq;

      // State load, same values to both cores
      sl_valid_q <= load_valid;
      sl_idx_q   <= load_idx;
      for (int s = 0; s < 2; s++) begin
        sl_data_q[s] <= load_valid[s] ? shadow.data[s] : '0;
      end

      // Commands to the units
      busy_q <= state_next inside {ST_HALT, ST_FLUSH, ST_LOAD, ST_RESUME};
      discard_q <= (!resync_run_next &&
                    state_next inside {ST_HALT, ST_FLUSH, ST_LOAD, ST_RESUME}) ||
                   state_next == ST_SAFE;
      drain_q <= state_next inside {ST_QUIET, ST_DRAIN};
      flush_q <= state_next == ST_FLUSH && state_q != ST_FLUSH || safe_flush;
      seq_load_q <= state_q == ST_FLUSH && state_next == ST_LOAD;
      if (state_q == ST_FLUSH) seq_value_q <= shadow.next_seq;
      replay_q <= state_next inside {ST_REPLAY, ST_END};
      replay_end_q <= state_next == ST_END;
      safe_q <= state_next == ST_SAFE;

      // Status
      resync_ack_q <= state_next == ST_RESUME && resync_run_q;
      rb_active_q <= !resync_run_next && state_next inside {ST_HALT, ST_FLUSH, ST_LOAD, ST_RESUME};
      rs_active_q  <= resync_run_next && state_next inside {ST_QUIET, ST_DRAIN, ST_HALT, ST_FLUSH,
                                                         ST_LOAD, ST_RESUME};
      rb_done_q <= state_q == ST_RESUME && state_next == ST_REPLAY;
      if (state_q == ST_RESUME && state_next == ST_REPLAY) rb_cycles_q <= rb_count_q + 1'b1;

      // Faults
      fault_valid_q <= timeout_now || (state_q == ST_REPLAY && state_next == ST_END &&
                                       replay_early);
      fault_src_q <= timeout_now ? FSRC_HALTTO : FSRC_REPLAY;
    end
  end

  // OUTPUTS
  assign rcv.halt_next   = halting_next;
  assign lead_halt_req   = halt_req_q;
  assign trail_halt_req  = halt_req_q;
  // Closed in reset and open in the first cycle after it
  assign lead_fence_en   = own_fence_en || fence.pace_en || !rst_n;
  assign lead_fence_seq  = pace_first ? fence.pace_seq : fence_seq_q;
  assign lead_sl_valid   = sl_valid_q;
  assign lead_sl_idx     = sl_idx_q;
  assign lead_sl_data    = sl_data_q;
  assign trail_sl_valid  = sl_valid_q;
  assign trail_sl_idx    = sl_idx_q;
  assign trail_sl_data   = sl_data_q;

  assign rcv.busy        = busy_q;
  assign rcv.discard     = discard_q;
  assign rcv.drain       = drain_q;
  assign rcv.flush       = flush_q;
  assign rcv.seq_load    = seq_load_q;
  assign rcv.seq_value   = seq_value_q;
  assign rcv.replay      = replay_q;
  assign rcv.replay_end  = replay_end_q;
  assign rcv.safe        = safe_q;
  assign rcv.safe_entered = fm.safe;

  assign ctl.resync_ack  = resync_ack_q;
  // A resync halt taken over by a rollback shows as the rollback's from its first cycle
  assign ctl.rb_active   = rb_active_q || rs_take;
  assign ctl.rs_active   = rs_active_q && !rs_take;
  assign ctl.rb_done     = rb_done_q;
  assign ctl.rb_cycles   = rb_cycles_q;
  // The pace limit stands at lead_last or lead_last + 1, and both count as a stall
  assign ctl.fence_stall = lead_fence_en && !halt_req_q &&
                           (fence.pace_en || fence_seq_q == lead_rec.last_seq);
  assign ctl.replay      = replay_q;

  // Replay and halt-timeout faults carry no record, the fault table gives zero fields
  assign fault.valid     = fault_valid_q;
  assign fault.info      = '{src: fault_src_q, seq: '0, slot: 1'b0, diff: '0, pc: '0};

endmodule
