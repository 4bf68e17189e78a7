// Retained side-effecting lead reads, kept until verified and replayed after a rollback.
module hlsc_load_repl_log
  import hlsc_pkg::*;
#(
    parameter int unsigned DEPTH      = SE_DEPTH,  // retained entries, a power of two
    parameter int unsigned LQ_ENTRIES = LQ_DEPTH
) (
    input logic                                     clk,
    input logic                                     rst_n,
          hlsc_rcv_if.repl                          rcv,
          hlsc_lq_if.repl                           lq,
    input logic            [$clog2(LQ_ENTRIES)-1:0] alloc_idx,
    input logic            [$clog2(LQ_ENTRIES)-1:0] ver_idx,
    input logic            [                   1:0] free_cnt
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned LQ_W = $clog2(LQ_ENTRIES);

  typedef logic [PTR_W:0] se_ptr_t;
  typedef logic [PTR_W-1:0] se_idx_t;

  // ENTRIES
  logic [DEPTH-1:0] live_q;  // allocated and not freed or dropped
  logic [DEPTH-1:0] sent_q;  // taken by the mux
  logic [DEPTH-1:0] filled_q;
  logic [DEPTH-1:0] keep_q;  // kept by a rollback, waiting for the replay
  logic [DEPTH-1:0] orphan_q;  // dropped while its response is still on the way
  logic [DEPTH-1:0][ADDR_W-1:0] addr_q;
  logic [DEPTH-1:0][2:0] size_q;
  logic [DEPTH-1:0][7:0] len_q;
  logic [DEPTH-1:0][XLEN-1:0] data_q;
  logic [DEPTH-1:0][1:0] resp_q;
  logic [DEPTH-1:0][LQ_W-1:0] lq_idx_q;
  se_ptr_t head_q;
  se_ptr_t tail_q;
  se_ptr_t rp_q;  // next kept entry offered to the replay

  se_idx_t head_idx;
  se_idx_t head_next_idx;
  se_idx_t tail_idx;
  se_idx_t rp_idx;

  assign head_idx = head_q[PTR_W-1:0];
  assign head_next_idx = head_idx + 1'b1;
  assign tail_idx = tail_q[PTR_W-1:0];
  assign rp_idx = rp_q[PTR_W-1:0];

  // FREE WITH THE LOAD-QUEUE ENTRY
  // An entry is freed when the verified pointer passes its load-queue entry. Kept entries
  // hold the entry numbers of the path before the rollback and are never freed by them.
  logic [LQ_W-1:0] dist0;
  logic [LQ_W-1:0] dist1;
  logic free0;
  logic free1;
  logic [1:0] free_n;

  assign dist0 = lq_idx_q[head_idx] - ver_idx;
  assign dist1 = lq_idx_q[head_next_idx] - ver_idx;
  assign free0 = (head_q != tail_q) && live_q[head_idx] && !keep_q[head_idx] &&
      (dist0 < LQ_W'(free_cnt));
  assign free1 = free0 && ((head_q + 1'b1) != tail_q) && live_q[head_next_idx] &&
      !keep_q[head_next_idx] && (dist1 < LQ_W'(free_cnt));
  assign free_n = 2'(free0) + 2'(free1);

  // REPLAY OFFER
  logic drop;
  logic any_keep;
  se_ptr_t rp_after_take;

  assign any_keep = |keep_q;
  assign lq.rp_valid = rcv.replay && keep_q[rp_idx];
  assign lq.rp_filled = filled_q[rp_idx];
  assign lq.rp_idx = SE_PTR_W'(rp_idx);

  assign lq.rp_addr = addr_q[rp_idx];
  assign lq.rp_size = size_q[rp_idx];
  assign lq.rp_len = len_q[rp_idx];
  assign lq.rp_data = data_q[rp_idx];
  assign lq.rp_resp = resp_q[rp_idx];

  assign drop = lq.rp_miss || rcv.replay_end;
  assign rp_after_take = rp_q + se_ptr_t'(lq.rp_take);

  // ALLOCATION
  // A read that misses its kept entry is a new read in the same cycle. It takes the entry at
  // the replay pointer, which the drop makes the tail, once that entry is filled. The lead
  // port checks that room itself, so its ARREADY does not pass through this unit.
  logic    [PTR_W:0] live_cnt;
  logic              miss_drop;
  se_idx_t           alloc_idx_now;

  assign live_cnt = tail_q - head_q;
  assign miss_drop = lq.rp_miss && any_keep;
  assign alloc_idx_now = miss_drop ? rp_idx : tail_idx;
  assign lq.se_room = rst_n && (live_cnt != (PTR_W + 1)'(DEPTH)) && !orphan_q[tail_idx];
  assign lq.alloc_se_idx = SE_PTR_W'(alloc_idx_now);

  // CUT AT A FLUSH
  // Reads are sent in order, so the sent entries are the oldest ones and the cut point
  // is the head plus their number.
  logic [DEPTH-1:0] stay;  // live after this cycle's frees
  logic [  PTR_W:0] sent_cnt;

  always_comb begin
    stay = live_q;
    if (free0) stay[head_idx] = 1'b0;
    if (free1) stay[head_next_idx] = 1'b0;
    sent_cnt = '0;
    for (int i = 0; i < DEPTH; i++) begin
      sent_cnt = sent_cnt + (PTR_W + 1)'(stay[i] && sent_q[i]);
    end
  end

  // STATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_q   <= '0;
      sent_q   <= '0;
      filled_q <= '0;
      keep_q   <= '0;
      orphan_q <= '0;
      head_q   <= '0;
      tail_q   <= '0;
      rp_q     <= '0;
    end else begin
      head_q <= head_q + se_ptr_t'(free_n);
      for (int i = 0; i < DEPTH; i++) begin
        if (free0 && (head_idx == se_idx_t'(i))) live_q[i] <= 1'b0;
        if (free1 && (head_next_idx == se_idx_t'(i))) live_q[i] <= 1'b0;
        if (lq.se_sent && (lq.se_sent_idx == se_idx_t'(i))) sent_q[i] <= 1'b1;
        if (lq.se_resp && (lq.se_resp_idx == se_idx_t'(i))) begin
          if (live_q[i]) filled_q[i] <= 1'b1;
          orphan_q[i] <= 1'b0;
        end
        if (lq.rp_take && (rp_idx == se_idx_t'(i))) keep_q[i] <= 1'b0;
      end

      if (rcv.flush) begin
        keep_q <= stay & sent_q;
        live_q <= stay & sent_q;
        tail_q <= head_q + se_ptr_t'(free_n) + se_ptr_t'(sent_cnt);
        rp_q   <= head_q + se_ptr_t'(free_n);
      end else if (drop && any_keep) begin
        // Kept entries are the newest ones, so the tail returns to the replay pointer.
        for (int i = 0; i < DEPTH; i++) begin
          if (keep_q[i] && !(lq.rp_take && (rp_idx == se_idx_t'(i)))) begin
            keep_q[i]   <= 1'b0;
            live_q[i]   <= 1'b0;
            orphan_q[i] <= !filled_q[i] && !(lq.se_resp && (lq.se_resp_idx == se_idx_t'(i)));
          end
        end
        tail_q <= rp_after_take;
        rp_q   <= rp_after_take;
        if (lq.alloc_se) begin
          tail_q                  <= rp_after_take + 1'b1;
          rp_q                    <= rp_after_take + 1'b1;
          live_q[alloc_idx_now]   <= 1'b1;
          sent_q[alloc_idx_now]   <= lq.se_sent && (lq.se_sent_idx == SE_PTR_W'(alloc_idx_now));
          filled_q[alloc_idx_now] <= 1'b0;
          orphan_q[alloc_idx_now] <= 1'b0;
        end
      end else begin
        rp_q <= rp_after_take;
        if (lq.alloc_se) begin
          tail_q             <= tail_q + 1'b1;
          live_q[tail_idx]   <= 1'b1;
          sent_q[tail_idx]   <= lq.se_sent && (lq.se_sent_idx == tail_idx);
          filled_q[tail_idx] <= 1'b0;
          keep_q[tail_idx]   <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < DEPTH; i++) begin
      if (!rcv.flush && lq.alloc_se && (alloc_idx_now == se_idx_t'(i))) begin
        addr_q[i]   <= lq.alloc_addr;
        size_q[i]   <= lq.alloc_size;
        len_q[i]    <= lq.alloc_len;
        lq_idx_q[i] <= alloc_idx;
      end else if (lq.rp_take && (rp_idx == se_idx_t'(i))) begin
        lq_idx_q[i] <= alloc_idx;
      end
      if (lq.se_resp && (lq.se_resp_idx == se_idx_t'(i))) begin
        data_q[i] <= lq.se_resp_data;
        resp_q[i] <= lq.se_resp_resp;
      end
    end
  end

  // REPORTS TO RECOVERY
  logic miss_q;

  always_ff @(posedge clk) begin
    if (!rst_n) miss_q <= 1'b0;
    else miss_q <= lq.rp_miss;
  end

  assign rcv.rp_miss_read = miss_q;
  assign rcv.rp_left_read = any_keep;

endmodule
