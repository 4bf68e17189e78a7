// Proof harness for the retained side-effecting reads kept at a rollback and replayed in order.
module hlsc_load_repl_log_proof
  import hlsc_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] phase_step,   // next recovery step, see the phase walk
    input logic       alloc,        // a lead read takes a load-queue entry
    input logic       alloc_se,     // ... and is a new side-effecting read
    input logic [1:0] read_addr,
    input logic       read_size,
    input logic       read_len,
    input logic       send,         // the oldest unsent side-effecting read is presented
    input logic       respond,      // the oldest sent side-effecting read is answered
    input logic [1:0] resp_data,
    input logic [1:0] resp_resp,
    input logic       take,         // the replaying lead read matches the offered entry
    input logic       miss,         // ... or does not
    input logic [1:0] free_count,   // load-class records verified
    input logic       track
);

  localparam int unsigned DEPTH = 4;  // retained entries
  localparam int unsigned LQ_ENTRIES = 4;
  localparam int unsigned LQ_W = $clog2(LQ_ENTRIES);
  localparam int unsigned SE_W = $clog2(DEPTH);
  localparam int unsigned NUM_W = 4;  // counts up to the depth, never wrap

  typedef logic [NUM_W-1:0] num_t;
  typedef logic [LQ_W:0] lq_ptr_t;
  typedef logic [SE_W-1:0] se_idx_t;

  // Recovery phases
  typedef enum logic [2:0] {
    PH_RUN,
    PH_HALT,
    PH_FLUSH,
    PH_LOAD,
    PH_REPLAY,
    PH_END
  } phase_e;

  // UNIT
  hlsc_rcv_if rcv ();
  hlsc_lq_if lq ();

  phase_e phase_q;
  logic halted;

  assign halted         = phase_q inside {PH_HALT, PH_FLUSH, PH_LOAD};
  assign rcv.busy       = halted;
  assign rcv.halt_next  = 1'b0;
  assign rcv.discard    = halted;
  assign rcv.drain      = 1'b0;
  assign rcv.flush      = phase_q == PH_FLUSH;
  assign rcv.seq_load   = 1'b0;
  assign rcv.seq_value  = '0;
  assign rcv.replay     = phase_q inside {PH_REPLAY, PH_END};
  assign rcv.replay_end = phase_q == PH_END;
  assign rcv.safe       = 1'b0;
  assign rcv.safe_entered = 1'b0;

  logic [ADDR_W-1:0] addr;
  logic [XLEN-1:0] data;

  always_comb begin
    addr          = '0;
    addr[3:2]     = read_addr;
    data          = '0;
    data[0]       = resp_data[0];
    data[XLEN-1]  = resp_data[1];
  end

  lq_ptr_t lq_alloc_q;  // next load-queue entry
  lq_ptr_t lq_ver_q;  // oldest unverified load-queue entry
  se_idx_t send_head;
  se_idx_t resp_head;

  assign lq.room         = 1'b1;
  assign lq.alloc        = alloc;
  assign lq.alloc_se     = alloc_se;
  assign lq.alloc_addr   = addr;
  assign lq.alloc_size   = {2'b00, read_size};
  assign lq.alloc_len    = {7'd0, read_len};
  assign lq.fill         = 1'b0;
  assign lq.fill_entry   = '0;
  assign lq.se_sent      = send;
  assign lq.se_sent_idx  = SE_PTR_W'(send_head);
  assign lq.se_resp      = respond;
  assign lq.se_resp_idx  = SE_PTR_W'(resp_head);
  assign lq.se_resp_data = data;
  assign lq.se_resp_resp = resp_resp;
  assign lq.rp_take      = take;
  assign lq.rp_miss      = miss;

  hlsc_load_repl_log #(
      .DEPTH     (DEPTH),
      .LQ_ENTRIES(LQ_ENTRIES)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .rcv      (rcv),
      .lq       (lq),
      .alloc_idx(lq_alloc_q[LQ_W-1:0]),
      .ver_idx  (lq_ver_q[LQ_W-1:0]),
      .free_cnt (free_count)
  );

  // RECOVERY
  // A rollback halts, flushes once, loads the state and replays. The replay ends normally
  // or is cut by the next rollback.
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    if (!rst_n) phase_q <= PH_RUN;
    else begin
      case (phase_q)
        PH_RUN:    if (phase_step == 2'd1) phase_q <= PH_HALT;
        PH_HALT:   if (phase_step == 2'd1) phase_q <= PH_FLUSH;
        PH_FLUSH:  phase_q <= PH_LOAD;
        PH_LOAD:   if (phase_step == 2'd1) phase_q <= PH_REPLAY;
        PH_REPLAY: begin
          if (phase_step == 2'd1) phase_q <= PH_END;
          else if (phase_step == 2'd2) phase_q <= PH_HALT;
        end
        default:   phase_q <= PH_RUN;
      endcase
    end
  end

  // LEAD PORT
  // Side-effecting reads are sent in acceptance order and answered in send order, by the
  // index of their retained entry. A read that waits unsent at a halt is never sent. Reads
  // sent before a rollback are still answered after it.
  se_idx_t unsent_q[DEPTH];
  num_t unsent_cnt_q;
  se_idx_t sent_q[DEPTH];
  num_t sent_cnt_q;
  se_idx_t alloc_idx;
  logic [DEPTH-1:0] answered_q;  // response seen since the entry was taken

  assign alloc_idx = se_idx_t'(lq.alloc_se_idx);
  assign send_head = unsent_cnt_q != '0 ? unsent_q[0] : alloc_idx;
  assign resp_head = sent_q[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unsent_cnt_q <= '0;
      sent_cnt_q   <= '0;
      answered_q   <= '0;
    end else begin
      if (rcv.flush) begin
        unsent_cnt_q <= '0;
      end else begin
        // Unsent reads, oldest first
        if (send) begin
          for (int i = 0; i < DEPTH - 1; i++) unsent_q[i] <= unsent_q[i+1];
          if (alloc_se && unsent_cnt_q != '0) unsent_q[unsent_cnt_q-num_t'(1)] <= alloc_idx;
          if (!(alloc_se && unsent_cnt_q != '0)) unsent_cnt_q <= unsent_cnt_q - num_t'(unsent_cnt_q != '0);
        end else if (alloc_se) begin
          unsent_q[unsent_cnt_q[SE_W-1:0]] <= alloc_idx;
          unsent_cnt_q <= unsent_cnt_q + num_t'(1);
        end
      end

      // Sent reads waiting for their response
      if (respond) begin
        for (int i = 0; i < DEPTH - 1; i++) sent_q[i] <= sent_q[i+1];
        if (send) sent_q[sent_cnt_q-num_t'(1)] <= send_head;
        else sent_cnt_q <= sent_cnt_q - num_t'(1);
      end else if (send) begin
        sent_q[sent_cnt_q[SE_W-1:0]] <= send_head;
        sent_cnt_q <= sent_cnt_q + num_t'(1);
      end

      for (int i = 0; i < DEPTH; i++) begin
        if (respond && resp_head == se_idx_t'(i)) answered_q[i] <= 1'b1;
        if (alloc_se && alloc_idx == se_idx_t'(i)) answered_q[i] <= 1'b0;
      end
    end
  end

  // LOAD QUEUE
  // Entries are verified in order, a side-effecting one only once its read has been
  // answered. A flush cuts the queue back to the oldest unverified entry.
  logic [LQ_ENTRIES-1:0] lq_se_q;  // the entry belongs to a retained read
  se_idx_t lq_se_idx_q[LQ_ENTRIES];
  lq_ptr_t lq_count;
  logic [1:0] free_ok;
  lq_ptr_t lq_ver_d;

  assign lq_count = lq_alloc_q - lq_ver_q;
  assign lq_ver_d = lq_ver_q + lq_ptr_t'(free_count);

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      free_ok[k] = !lq_se_q[LQ_W'(lq_ver_q + lq_ptr_t'(k))] ||
          answered_q[lq_se_idx_q[LQ_W'(lq_ver_q + lq_ptr_t'(k))]];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lq_alloc_q <= '0;
      lq_ver_q   <= '0;
    end else if (rcv.flush) begin
      lq_alloc_q <= lq_ver_q;
    end else begin
      lq_ver_q <= lq_ver_d;
      if (alloc) begin
        lq_alloc_q                        <= lq_alloc_q + 1'b1;
        lq_se_q[lq_alloc_q[LQ_W-1:0]]     <= alloc_se || take;
        lq_se_idx_q[lq_alloc_q[LQ_W-1:0]] <= take ? se_idx_t'(lq.rp_idx) : alloc_idx;
      end
    end
  end

  always_comb begin
    if (!started_q) assume (!rst_n);
    assume (!alloc || (!halted && lq_count != lq_ptr_t'(LQ_ENTRIES)));
    assume (!alloc_se || (alloc && (miss ? lq.rp_filled : lq.se_room)));
    assume (!take || (lq.rp_valid && alloc && !alloc_se));
    assume (!miss || (lq.rp_valid && !take && (alloc_se || !alloc)));
    assume (!alloc_se || !lq.rp_valid || miss);
    assume (!send || (!halted && (unsent_cnt_q != '0 || alloc_se)));
    assume (!respond || sent_cnt_q != '0);
    assume (free_count != 2'd3 && num_t'(free_count) <= num_t'(lq_count));
    assume (free_count == '0 || (!halted && free_ok[0]));
    assume (free_count != 2'd2 || free_ok[1]);
  end

  // KEPT READS
  // The number of kept reads the replay still owes, from the reference
  num_t se_live_q;  // live retained reads
  num_t live_sent_q;  // ... of them sent
  num_t kept_cnt_q;
  logic [1:0] freed_total;
  num_t dropped_now;  // kept reads dropped this cycle

  always_comb begin
    freed_total = '0;
    for (int k = 0; k < 2; k++) begin
      if (k < int'(free_count) && lq_se_q[LQ_W'(lq_ver_q + lq_ptr_t'(k))])
        freed_total = freed_total + 2'd1;
    end
    dropped_now = (miss || rcv.replay_end) ? kept_cnt_q - num_t'(take) : '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      se_live_q   <= '0;
      live_sent_q <= '0;
      kept_cnt_q  <= '0;
    end else begin
      se_live_q   <= se_live_q + num_t'(alloc_se) - num_t'(freed_total) - dropped_now;
      live_sent_q <= live_sent_q + num_t'(send) - num_t'(freed_total) - dropped_now;
      if (rcv.flush) begin
        se_live_q  <= live_sent_q;
        kept_cnt_q <= live_sent_q;
      end else if (miss || rcv.replay_end) begin
        kept_cnt_q <= '0;
      end else if (take) begin
        kept_cnt_q <= kept_cnt_q - num_t'(1);
      end
    end
  end

  // TRACKED READ
  // A read chosen by the solver as it takes a retained entry is followed by the number of
  // live retained reads ahead of it and, while it is kept, the number of kept ones ahead.
  logic tracked_q;
  logic kept_q;
  logic sent_seen_q;
  logic answered_seen_q;
  se_idx_t idx_q;
  logic [1:0] addr_q;
  logic size_q;
  logic len_q;
  logic [1:0] data_q;
  logic [1:0] resp_q;
  num_t lq_ahead_q;  // unverified load-queue entries ahead of its own
  num_t se_ahead_q;  // live retained reads ahead of it
  num_t kept_ahead_q;
  logic [1:0] se_freed;  // verified entries this cycle that are retained reads ahead of it
  logic tracked_freed;
  logic dropping;

  always_comb begin
    se_freed = '0;
    for (int k = 0; k < 2; k++) begin
      if (k < int'(free_count) && lq_se_q[LQ_W'(lq_ver_q + lq_ptr_t'(k))] &&
          (kept_q || num_t'(k) < lq_ahead_q)) begin
        se_freed = se_freed + 2'd1;
      end
    end
  end

  assign tracked_freed = tracked_q && !kept_q && num_t'(free_count) > lq_ahead_q;
  assign dropping = (miss || rcv.replay_end) && !(take && kept_ahead_q == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracked_q <= 1'b0;
    end else if (!tracked_q) begin
      if (track && alloc_se) begin
        tracked_q       <= 1'b1;
        kept_q          <= 1'b0;
        sent_seen_q     <= send && send_head == alloc_idx && unsent_cnt_q == '0;
        answered_seen_q <= 1'b0;
        idx_q           <= alloc_idx;
        addr_q          <= read_addr;
        size_q          <= read_size;
        len_q           <= read_len;
        lq_ahead_q      <= num_t'(lq_count) - num_t'(free_count);
        se_ahead_q      <= se_live_q - num_t'(freed_total) - num_t'(dropped_now);
      end
    end else begin
      if (send && send_head == idx_q) sent_seen_q <= 1'b1;
      if (respond && resp_head == idx_q && sent_seen_q) begin
        answered_seen_q <= 1'b1;
        data_q          <= resp_data;
        resp_q          <= resp_resp;
      end
      se_ahead_q <= se_ahead_q - num_t'(se_freed);
      if (!kept_q) lq_ahead_q <= lq_ahead_q - num_t'(free_count);

      if (tracked_freed) begin
        tracked_q <= 1'b0;
      end else if (rcv.flush) begin
        // Kept when sent, with every older unverified retained read
        tracked_q    <= sent_seen_q;
        kept_q       <= 1'b1;
        kept_ahead_q <= se_ahead_q - num_t'(se_freed);
      end else if (kept_q) begin
        if (take && kept_ahead_q == '0) begin
          kept_q     <= 1'b0;
          lq_ahead_q <= num_t'(lq_count) - num_t'(free_count);
        end else if (dropping) begin
          tracked_q <= 1'b0;
        end else if (take) begin
          kept_ahead_q <= kept_ahead_q - num_t'(1);
        end
      end
    end
  end

  // INVARIANTS
  // These tie the reference to the entry flags and pointers of the unit so that the
  // properties close by induction.
  typedef logic [SE_W:0] se_ptr_t;

  se_ptr_t live_count;
  se_idx_t send_first;  // oldest unsent entry
  logic [DEPTH-1:0] unsent_ok;
  logic [DEPTH-1:0] waiting;  // sent and not answered, live or dropped
  logic [DEPTH-1:0] listed;  // in the reference list of sent reads
  logic [DEPTH-1:0] list_ok;  // no entry listed twice
  logic [DEPTH-1:0] lq_ok;
  logic [DEPTH-1:0] order_ok;
  logic [DEPTH-1:0] entry_ok;
  logic [LQ_ENTRIES-1:0] lq_entry_ok;
  num_t kept_from;  // position of the oldest kept entry
  num_t lq_se_count;  // unverified load-queue entries of retained reads
  se_idx_t track_pos;

  function automatic se_idx_t pos_of(input int unsigned slot);
    return se_idx_t'(slot) - dut.head_idx;
  endfunction

  function automatic se_idx_t next_slot(input int unsigned slot);
    return se_idx_t'(slot) + se_idx_t'(1);
  endfunction

  function automatic logic [LQ_W-1:0] offset_of(input int unsigned entry);
    return LQ_W'(entry) - lq_ver_q[LQ_W-1:0];
  endfunction

  function automatic logic [LQ_W-1:0] dist_of(input int unsigned slot);
    return dut.lq_idx_q[slot] - lq_ver_q[LQ_W-1:0];
  endfunction

  assign live_count = dut.tail_q - dut.head_q;
  assign send_first = dut.head_idx + se_idx_t'(live_sent_q);
  assign kept_from  = se_live_q - kept_cnt_q;
  assign track_pos  = idx_q - dut.head_idx;

  always_comb begin
    for (int k = 0; k < DEPTH; k++) begin
      unsent_ok[k] = num_t'(k) >= unsent_cnt_q || unsent_q[k] == send_first + se_idx_t'(k);
      list_ok[k] = 1'b1;
      for (int j = 0; j < k; j++) begin
        if (num_t'(k) < sent_cnt_q && sent_q[j] == sent_q[k]) list_ok[k] = 1'b0;
      end
    end
    for (int i = 0; i < DEPTH; i++) begin
      waiting[i] = dut.orphan_q[i] || (dut.live_q[i] && dut.sent_q[i] && !dut.filled_q[i]);
      listed[i] = 1'b0;
      for (int k = 0; k < DEPTH; k++) begin
        if (num_t'(k) < sent_cnt_q && sent_q[k] == se_idx_t'(i)) listed[i] = 1'b1;
      end
      lq_ok[i] = !dut.live_q[i] || dut.keep_q[i] ||
          (lq_ptr_t'(dist_of(i)) < lq_count && lq_se_q[dut.lq_idx_q[i]] &&
           lq_se_idx_q[dut.lq_idx_q[i]] == se_idx_t'(i));
      entry_ok[i] = dut.live_q[i] == (num_t'(pos_of(i)) < se_live_q) &&
          (!dut.live_q[i] || (dut.sent_q[i] == (num_t'(pos_of(i)) < live_sent_q) &&
           dut.keep_q[i] == (num_t'(pos_of(i)) >= kept_from) &&
           dut.filled_q[i] == answered_q[i] && (dut.sent_q[i] || !dut.filled_q[i]) &&
           !dut.orphan_q[i])) && (dut.live_q[i] || !dut.keep_q[i]);
      order_ok[i] = !(num_t'(pos_of(i)) + num_t'(1) < kept_from) ||
          dist_of(i) < dist_of(int'(next_slot(i)));
    end
    lq_se_count = '0;
    for (int e = 0; e < LQ_ENTRIES; e++) begin
      if (lq_ptr_t'(offset_of(e)) < lq_count && lq_se_q[e]) begin
        lq_se_count = lq_se_count + num_t'(1);
      end
      lq_entry_ok[e] = !(lq_ptr_t'(offset_of(e)) < lq_count) || !lq_se_q[e] ||
          (dut.live_q[lq_se_idx_q[e]] && !dut.keep_q[lq_se_idx_q[e]] &&
           dut.lq_idx_q[lq_se_idx_q[e]] == LQ_W'(e));
    end
  end

  always_comb begin
    if (started_q && rst_n) begin
      i_counts :
      assert (num_t'(live_count) == se_live_q && se_live_q <= num_t'(DEPTH) && live_sent_q <= se_live_q &&
              kept_cnt_q <= live_sent_q && unsent_cnt_q == se_live_q - live_sent_q &&
              sent_cnt_q <= num_t'(DEPTH) && lq_count <= lq_ptr_t'(LQ_ENTRIES));
      i_unsent : assert (&unsent_ok);
      i_waiting : assert (waiting == listed && &list_ok);
      i_lq : assert (&lq_ok && &lq_entry_ok && &order_ok && lq_se_count == kept_from);
      i_phase :
      assert ((phase_q != PH_RUN || kept_cnt_q == '0) &&
              (!(phase_q inside {PH_LOAD, PH_REPLAY, PH_END}) || kept_cnt_q == '0 ||
               unsent_cnt_q == '0) && (phase_q != PH_LOAD || unsent_cnt_q == '0));
      i_kept : assert (kept_cnt_q == '0 || dut.rp_q == dut.tail_q - se_ptr_t'(kept_cnt_q));
      i_entry : assert (&entry_ok);
      i_track :
      assert (!tracked_q || (dut.live_q[idx_q] && dut.addr_q[idx_q][3:2] == addr_q &&
              dut.size_q[idx_q] == {2'b00, size_q} && dut.len_q[idx_q] == {7'd0, len_q} &&
              dut.sent_q[idx_q] == sent_seen_q && dut.filled_q[idx_q] == answered_seen_q &&
              (!answered_seen_q || (dut.data_q[idx_q][0] == data_q[0] &&
               dut.data_q[idx_q][XLEN-1] == data_q[1] && dut.resp_q[idx_q] == resp_q)) &&
              se_ahead_q == num_t'(track_pos) && kept_q == dut.keep_q[idx_q] &&
              (kept_q ? kept_ahead_q == num_t'(se_idx_t'(idx_q - dut.rp_idx)) :
               lq_ahead_q == num_t'(dist_of(int'(idx_q))))));
    end
  end

  // PROPERTIES
  logic offered;

  assign offered = tracked_q && kept_q && kept_ahead_q == '0;

  always_comb begin
    if (started_q && rst_n) begin
      p_offered_in_order :
      assert (!offered || !rcv.replay || (lq.rp_valid && se_idx_t'(lq.rp_idx) == idx_q &&
              lq.rp_addr[3:2] == addr_q && lq.rp_size == {2'b00, size_q} &&
              lq.rp_len == {7'd0, len_q}));
      p_offered_data :
      assert (!offered || !rcv.replay || (lq.rp_filled == answered_seen_q && (!answered_seen_q ||
              (lq.rp_data[0] == data_q[0] && lq.rp_data[XLEN-1] == data_q[1] &&
               lq.rp_resp == resp_q))));
      p_not_early :
      assert (!(tracked_q && kept_q && kept_ahead_q != '0 && lq.rp_valid) ||
              se_idx_t'(lq.rp_idx) != idx_q);
      p_left : assert (rcv.rp_left_read == (kept_cnt_q != '0));
      p_replay_only : assert (!lq.rp_valid || rcv.replay);
      p_outstanding : assert (!send || respond || sent_cnt_q != num_t'(DEPTH));
    end
  end

  // TRAFFIC
  logic [1:0] tail_wraps_q;  // wraps of the tail pointer, saturating at three
  logic full_seen_q;
  logic kept_full_q;  // a flush kept four entries
  logic second_q;  // a kept read was taken and kept again by the next rollback
  logic taken_once_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_wraps_q <= '0;
      full_seen_q  <= 1'b0;
      kept_full_q  <= 1'b0;
      second_q     <= 1'b0;
      taken_once_q <= 1'b0;
    end else begin
      if (alloc_se && !miss && dut.tail_idx == '1 && tail_wraps_q != 2'd3) begin
        tail_wraps_q <= tail_wraps_q + 2'd1;
      end
      if (dut.live_cnt == (SE_W + 1)'(DEPTH)) full_seen_q <= 1'b1;
      if (rcv.flush && kept_cnt_q == '0 && live_sent_q == num_t'(DEPTH)) kept_full_q <= 1'b1;
      if (!tracked_q) taken_once_q <= 1'b0;
      else if (offered && take) taken_once_q <= 1'b1;
      if (tracked_q && taken_once_q && rcv.flush) second_q <= 1'b1;
    end
  end

  always_comb begin
    if (started_q && rst_n) begin
      c_full : cover (dut.live_cnt == (SE_W + 1)'(DEPTH));
      c_taken_after_full : cover (offered && take && answered_seen_q && kept_full_q);
      c_taken_unfilled : cover (offered && take && !answered_seen_q);
      c_miss_alloc : cover (miss && alloc_se && dut.any_keep);
      c_orphan_reused : cover (alloc_se && |dut.orphan_q);
      c_kept_twice : cover (offered && take && second_q);
      c_wrapped_twice : cover (offered && take && tail_wraps_q == 2'd2 && full_seen_q);
    end
  end

endmodule
