// Proof harness for the load queue: trailing reads answered in order from the lead's entries.
module hlsc_load_repl_queue_proof
  import hlsc_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                lockstep,
    input logic                discard,
    input logic                halted,
    input logic                flush,
    input logic                alloc,
    input logic                fill,
    input logic [    XLEN-1:0] fill_data,
    input logic [         1:0] fill_resp,
    input logic [         1:0] verify_valid,
    input logic [         1:0] verify_load,
    input logic                ar_valid,
    input logic [AXI_ID_W-1:0] ar_id,
    input logic [  ADDR_W-1:0] ar_addr,
    input logic [         7:0] ar_len,
    input logic                r_ready,
    input logic                track_entry,
    input logic                track_read
);

  localparam int unsigned DEPTH = 4;
  localparam int unsigned NUM_W = 5;  // counts up to the depth or the open reads, never wrap

  typedef logic [NUM_W-1:0] num_t;

  // UNIT
  // Entries and reads carry a few free bits of data, the lane bit and a short burst, because
  // the queue moves them without reading them.
  hlsc_lq_if lq ();
  hlsc_verify_if verify ();
  hlsc_fault_if fault ();

  hlsc_lq_entry_t entry;
  logic [AXI_ID_W-1:0] read_id;
  logic [ADDR_W-1:0] read_addr;
  logic [7:0] read_len;

  always_comb begin
    entry              = '0;
    entry.data[0]      = fill_data[0];
    entry.data[XLEN-1] = fill_data[XLEN-1];
    entry.resp         = fill_resp;
    read_id            = '0;
    read_id[0]         = ar_id[0];
    read_addr          = '0;
    read_addr[2]       = ar_addr[2];
    read_len           = '0;
    read_len[1:0]      = ar_len[1:0];
    verify.rec         = '0;
    for (int s = 0; s < 2; s++) begin
      verify.rec[s].kind = verify_load[s] ? KIND_LOAD : KIND_OTHER;
    end
  end

  assign lq.alloc      = alloc;
  assign lq.fill       = fill;
  assign lq.fill_entry = entry;
  assign verify.valid  = verify_valid;

  logic ar_ready;
  logic r_valid;
  logic [AXI_ID_W-1:0] r_id;
  logic [AXI_DATA_W-1:0] r_data;
  logic [1:0] r_resp;
  logic r_last;
  logic busy;
  logic [$clog2(DEPTH)-1:0] alloc_idx;
  logic [$clog2(DEPTH)-1:0] ver_idx;
  logic [1:0] free_cnt;

  hlsc_load_repl_queue #(
      .DEPTH(DEPTH)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .lockstep (lockstep),
      .discard  (discard),
      .halted   (halted),
      .flush    (flush),
      .lq       (lq),
      .verify   (verify),
      .fault    (fault),
      .ar_valid (ar_valid),
      .ar_ready (ar_ready),
      .ar_id    (read_id),
      .ar_addr  (read_addr),
      .ar_size  (3'd2),
      .ar_len   (read_len),
      .r_valid  (r_valid),
      .r_ready  (r_ready),
      .r_id     (r_id),
      .r_data   (r_data),
      .r_resp   (r_resp),
      .r_last   (r_last),
      .busy     (busy),
      .alloc_idx(alloc_idx),
      .ver_idx  (ver_idx),
      .free_cnt (free_cnt)
  );

  // ENVIRONMENT
  // Entries are filled in allocation order, and a load-class record is verified only after
  // its trailing read has taken its entry. A flush comes only in a halt that discards.
  logic started_q = 1'b0;
  logic lockstep_q;
  num_t unfilled_q;  // allocated, not yet filled
  num_t taken_q;  // taken by a trailing read, not yet verified
  logic [1:0] freed;
  logic ar_fire;
  logic burst_done;

  assign freed      = 2'(verify_valid[0] && verify_load[0]) + 2'(verify_valid[1] && verify_load[1]);
  assign ar_fire    = ar_valid && ar_ready;
  assign burst_done = r_valid && r_ready && r_last;

  always_ff @(posedge clk) begin
    started_q  <= 1'b1;
    lockstep_q <= lockstep;
    if (!rst_n || flush) begin
      unfilled_q <= '0;
      taken_q    <= '0;
    end else begin
      unfilled_q <= unfilled_q + num_t'(alloc) - num_t'(fill);
      taken_q    <= taken_q + num_t'(dut.serve_entry) - num_t'(freed);
    end
  end

  always_comb begin
    if (!started_q) assume (!rst_n);
    if (started_q) assume (lockstep == lockstep_q);
    assume (!alloc || (lq.room && lockstep));
    assume (!fill || unfilled_q != '0);
    assume (!flush || (discard && !alloc && !fill));
    assume (!verify_valid[1] || verify_valid[0]);
    assume (lockstep || freed == '0);
    assume (num_t'(freed) <= taken_q);
  end

  // TRACKED ENTRY
  // An entry chosen by the solver at its fill is followed by the number of filled entries
  // ahead of it, up to the trailing read that takes it, and then by the number of answers
  // ahead of that read's answer.
  num_t avail_q;  // filled entries not yet taken
  num_t serving_q;  // reads taken from the queue, answer not yet complete

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      avail_q   <= '0;
      serving_q <= '0;
    end else begin
      avail_q   <= flush ? '0 : avail_q + num_t'(fill) - num_t'(dut.serve_entry);
      serving_q <= serving_q + num_t'(dut.serve) - num_t'(burst_done);
    end
  end

  logic entry_q;  // tracked entry filled, not yet taken
  num_t entry_ahead_q;
  logic answer_q;  // its answer is on the way
  num_t answer_ahead_q;
  logic [XLEN-1:0] data_q;
  logic [1:0] resp_q;
  logic lane_q;
  logic [7:0] len_q;
  logic [7:0] beat_q;
  logic entry_taken;

  assign entry_taken = entry_q && dut.serve_entry && entry_ahead_q == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_q  <= 1'b0;
      answer_q <= 1'b0;
    end else begin
      if (!entry_q && !answer_q && fill && track_entry && !flush) begin
        entry_q       <= 1'b1;
        entry_ahead_q <= avail_q - num_t'(dut.serve_entry);
        data_q        <= entry.data;
        resp_q        <= entry.resp;
      end else if (entry_q && flush) begin
        entry_q <= 1'b0;
      end else if (entry_taken) begin
        entry_q        <= 1'b0;
        answer_q       <= 1'b1;
        answer_ahead_q <= serving_q - num_t'(burst_done);
        lane_q         <= dut.tq_head.addr[2];
        len_q          <= dut.tq_head.len;
        beat_q         <= '0;
      end else if (entry_q && dut.serve_entry) begin
        entry_ahead_q <= entry_ahead_q - num_t'(1);
      end
      if (answer_q) begin
        if (burst_done) begin
          if (answer_ahead_q == '0) answer_q <= 1'b0;
          else answer_ahead_q <= answer_ahead_q - num_t'(1);
        end else if (r_valid && r_ready && answer_ahead_q == '0) begin
          beat_q <= beat_q + 8'd1;
        end
      end
    end
  end

  // TRACKED READ
  // A trailing read chosen by the solver at its address handshake is followed by the number
  // of reads ahead of it until its burst ends.
  num_t open_q;
  logic read_q;
  num_t read_ahead_q;
  logic [AXI_ID_W-1:0] read_id_q;
  logic read_lane_q;
  logic [7:0] read_len_q;
  logic [7:0] read_beat_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q <= '0;
      read_q <= 1'b0;
    end else begin
      open_q <= open_q + num_t'(ar_fire) - num_t'(burst_done);
      if (!read_q) begin
        if (ar_fire && track_read) begin
          read_q       <= 1'b1;
          read_ahead_q <= open_q - num_t'(burst_done);
          read_id_q    <= read_id;
          read_lane_q  <= read_addr[2];
          read_len_q   <= read_len;
          read_beat_q  <= '0;
        end
      end else if (burst_done) begin
        if (read_ahead_q == '0) read_q <= 1'b0;
        else read_ahead_q <= read_ahead_q - num_t'(1);
      end else if (r_valid && r_ready && read_ahead_q == '0) begin
        read_beat_q <= read_beat_q + 8'd1;
      end
    end
  end

  // LOCAL ANSWERS IN A HALT
  // While discard is high every beat is OKAY with data 0, except a beat shown before and not
  // yet taken, which keeps its value.
  logic held_q;
  logic held_zero_q;
  logic zero_now;

  assign zero_now = discard ? !held_q || held_zero_q : held_zero_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q      <= 1'b0;
      held_zero_q <= 1'b0;
    end else begin
      held_q      <= r_valid && !r_ready;
      held_zero_q <= r_valid && !r_ready && zero_now;
    end
  end

  // INVARIANTS
  // These tie the reference to the queues and the RAM so that the properties close by
  // induction.
  localparam int unsigned OPEN_MAX = 8;

  typedef logic [$clog2(DEPTH):0] lq_ptr_t;
  typedef logic [$clog2(OPEN_MAX)-1:0] slot_t;

  num_t unfilled_count;
  num_t avail_count;
  num_t taken_count;
  num_t queued_count;  // trailing reads not yet served
  num_t out_count;
  num_t answer_slot_rank;
  num_t read_queue_rank;
  hlsc_lq_entry_t stored;
  logic [$clog2(DEPTH)-1:0] entry_slot;

  assign unfilled_count  = num_t'(lq_ptr_t'(dut.alloc_q - dut.fill_q));
  assign avail_count     = num_t'(lq_ptr_t'(dut.fill_q - dut.trail_q));
  assign taken_count     = num_t'(lq_ptr_t'(dut.trail_q - dut.ver_q));
  assign queued_count    = num_t'(4'(dut.tq_wr_q - dut.tq_rd_q));
  assign out_count       = num_t'(dut.out_cnt_q);
  assign entry_slot      = dut.trail_q[$clog2(DEPTH)-1:0] + entry_ahead_q[$clog2(DEPTH)-1:0];
  assign stored          = hlsc_lq_entry_t'(dut.u_ram.mem[entry_slot]);
  assign read_queue_rank = read_ahead_q - out_count - num_t'(dut.t1_valid_q);

  logic answer_ok;
  logic read_ok;

  always_comb begin
    answer_ok = 1'b1;
    if (answer_ahead_q < out_count) begin
      answer_ok = dut.out_mem[slot_t'(dut.out_rd_q + slot_t'(answer_ahead_q))].word == data_q &&
          dut.out_mem[slot_t'(dut.out_rd_q + slot_t'(answer_ahead_q))].resp == resp_q &&
          dut.out_mem[slot_t'(dut.out_rd_q + slot_t'(answer_ahead_q))].lane == lane_q &&
          dut.out_mem[slot_t'(dut.out_rd_q + slot_t'(answer_ahead_q))].len == len_q;
    end else begin
      answer_ok = answer_ahead_q == out_count && dut.t1_valid_q && dut.t1_check_q &&
          !dut.t1_q.local_ans && dut.entry.data == data_q && dut.entry.resp == resp_q &&
          dut.t1_q.addr[2] == lane_q && dut.t1_q.len == len_q;
    end
    if (answer_ahead_q == '0 && out_count != '0) answer_ok = answer_ok && dut.beat_q == beat_q;

    read_ok = 1'b1;
    if (read_ahead_q < out_count) begin
      read_ok = dut.out_mem[slot_t'(dut.out_rd_q + slot_t'(read_ahead_q))].id == read_id_q &&
          dut.out_mem[slot_t'(dut.out_rd_q + slot_t'(read_ahead_q))].lane == read_lane_q &&
          dut.out_mem[slot_t'(dut.out_rd_q + slot_t'(read_ahead_q))].len == read_len_q;
    end else if (read_ahead_q == out_count && dut.t1_valid_q) begin
      read_ok = dut.t1_q.id == read_id_q && dut.t1_q.addr[2] == read_lane_q &&
          dut.t1_q.len == read_len_q;
    end else begin
      read_ok = read_queue_rank < queued_count &&
          dut.tq_mem[slot_t'(dut.tq_rd_q[2:0] + slot_t'(read_queue_rank))].id == read_id_q &&
          dut.tq_mem[slot_t'(dut.tq_rd_q[2:0] + slot_t'(read_queue_rank))].addr[2] == read_lane_q &&
          dut.tq_mem[slot_t'(dut.tq_rd_q[2:0] + slot_t'(read_queue_rank))].len == read_len_q;
    end
    if (read_ahead_q == '0 && out_count != '0) read_ok = read_ok && dut.beat_q == read_beat_q;
  end

  always_comb begin
    if (started_q && rst_n) begin
      i_pointers :
      assert (unfilled_count == unfilled_q && avail_count == avail_q && taken_count == taken_q &&
              (NUM_W + 2)'(unfilled_q) + (NUM_W + 2)'(avail_q) + (NUM_W + 2)'(taken_q) <=
              (NUM_W + 2)'(DEPTH));
      i_open :
      assert (num_t'(dut.open_q) == open_q && open_q <= num_t'(OPEN_MAX) &&
              queued_count <= num_t'(OPEN_MAX) && out_count <= num_t'(OPEN_MAX) &&
              (NUM_W + 2)'(queued_count) + (NUM_W + 2)'(dut.t1_valid_q) + (NUM_W + 2)'(out_count) ==
              (NUM_W + 2)'(open_q) && serving_q == out_count + num_t'(dut.t1_valid_q));
      i_out_ring : assert (slot_t'(dut.out_wr_q - dut.out_rd_q) == slot_t'(out_count));
      i_t1 : assert (!dut.t1_valid_q || dut.t1_check_q == !dut.t1_q.local_ans);
      i_beat : assert (out_count == '0 ? dut.beat_q == '0 : dut.beat_q <= dut.out_head.len);
      i_entry :
      assert (!entry_q || (entry_ahead_q < avail_q && stored.data == data_q && stored.resp == resp_q));
      i_answer :
      assert (!answer_q || (answer_ahead_q < serving_q && answer_ok && ((answer_ahead_q == '0 && out_count != '0) || beat_q == '0)));
      i_read :
      assert (!read_q || (read_ahead_q < open_q && read_ok && ((read_ahead_q == '0 && out_count != '0) || read_beat_q == '0)));
      i_exclusive : assert (!(entry_q && answer_q));
      i_held : assert (held_q == dut.held_q && held_zero_q == dut.held_zero_q);
    end
  end

  // PROPERTIES
  logic answer_now;
  logic read_now;

  assign answer_now = answer_q && answer_ahead_q == '0 && r_valid;
  assign read_now   = read_q && read_ahead_q == '0 && r_valid;

  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      p_entry_data :
      assert (!answer_now || zero_now || (r_resp == resp_q &&
              r_data == (lane_q ? {data_q, 32'h0} : {32'h0, data_q})));
      p_halt_zero : assert (!(r_valid && zero_now) || (r_resp == 2'b00 && r_data == '0));
      p_entry_burst : assert (!answer_now || r_last == (beat_q == len_q));
      p_read_order :
      assert (!read_now || (r_id == read_id_q && r_last == (read_beat_q == read_len_q)));
      p_read_lane : assert (!read_now || (read_lane_q ? r_data[31:0] == '0 : r_data[63:32] == '0));
      p_read_open : assert (open_q <= num_t'(8) && (!r_valid || open_q != '0));
      p_entry_exists : assert (!dut.serve_entry || avail_q != '0);
    end
  end

  // TRAFFIC
  logic [1:0] wraps_q;  // wraps of the trailing pointer, saturating at three
  logic full_seen_q;
  logic flushed_q;  // a flush dropped taken entries

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wraps_q     <= '0;
      full_seen_q <= 1'b0;
      flushed_q   <= 1'b0;
    end else begin
      if (flush && taken_q != '0) flushed_q <= 1'b1;
      if (dut.serve_entry && dut.trail_q[$clog2(DEPTH)-1:0] == '1 && !flush && wraps_q != 2'd3)
        wraps_q <= wraps_q + 2'd1;
      if (!lq.room) full_seen_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      c_full : cover (!lq.room && lockstep);
      c_entry_answered : cover (answer_now && burst_done && full_seen_q && wraps_q == 2'd2);
      c_flush_full : cover (flush && !lq.room && taken_q != '0);
      c_entry_after_flush : cover (entry_taken && full_seen_q && flushed_q);
      c_discarded_read : cover (read_now && burst_done && read_len_q != '0 && discard);
      c_entry_kept_in_halt : cover (answer_now && discard && held_q && !zero_now && r_data != '0);
      c_zero_after_kept : cover (answer_now && discard && zero_now && !held_q && beat_q != '0);
    end
  end

endmodule
