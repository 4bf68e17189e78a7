// Assertions on the trailing port, the load-queue pointers and RAM, and the retained log.
module hlsc_load_repl_chk
  import hlsc_pkg::*;
#(
    parameter int unsigned LQ_ENTRIES = LQ_DEPTH,
    parameter int unsigned SE_ENTRIES = SE_DEPTH
) (
    input logic                              clk,
    input logic                              rst_n,
    input mode_e                             mode,
    input logic                              discard,
    input logic                              flush,
    input logic                              replay,
    input logic                              halted,
    // trailing AXI
    input logic                              arvalid,
    input logic                              arready,
    input logic       [        AXI_ID_W-1:0] arid,
    input logic       [          ADDR_W-1:0] araddr,
    input logic       [                 7:0] arlen,
    input logic       [                 2:0] arsize,
    input logic                              rvalid,
    input logic                              rready,
    input logic       [        AXI_ID_W-1:0] rid,
    input logic       [      AXI_DATA_W-1:0] rdata,
    input logic       [                 1:0] rresp,
    input logic                              rlast,
    input logic                              awvalid,
    input logic                              awready,
    input logic       [        AXI_ID_W-1:0] awid,
    input logic       [                 7:0] awlen,
    input logic                              wvalid,
    input logic                              wready,
    input logic                              bvalid,
    input logic                              bready,
    input logic       [        AXI_ID_W-1:0] bid,
    input logic       [                 1:0] bresp,
    // split master
    input logic                              s_arvalid,
    input logic                              s_arready,
    input logic       [          ADDR_W-1:0] s_araddr,
    input logic                              s_awvalid,
    input logic                              s_awready,
    input logic       [          ADDR_W-1:0] s_awaddr,
    input logic                              s_wvalid,
    input logic                              s_wready,
    input logic       [      AXI_DATA_W-1:0] s_wdata,
    input logic                              s_rvalid,
    input logic                              s_rready,
    input logic                              s_bvalid,
    input logic                              s_bready,
    // trailing read stage
    input logic                              ar_fire,
    input logic                              ar_full,
    input logic                              ar_held,
    input logic                              ar_valid,
    input logic                              ar_take,
    input logic       [        AXI_ID_W-1:0] ar_head_id,
    input logic       [          ADDR_W-1:0] ar_head_addr,
    input logic       [                 7:0] ar_head_len,
    input logic       [                 2:0] ar_head_size,
    input logic                              ar_head_halted,
    input logic       [                 1:0] ar_count_q,
    input logic       [       $clog2(9)-1:0] port_open_q,
    input logic       [       $clog2(9)-1:0] pass_cnt_q,
    // load queue
    input logic                              lq_room,
    input logic                              lq_alloc,
    input logic                              lq_fill,
    input logic                              lq_alloc_se,
    input logic       [        SE_PTR_W-1:0] lq_alloc_se_idx,
    input logic                              lq_se_sent,
    input logic       [        SE_PTR_W-1:0] lq_se_sent_idx,
    input logic                              lq_se_resp,
    input logic       [        SE_PTR_W-1:0] lq_se_resp_idx,
    input logic                              lq_rp_valid,
    input logic                              lq_rp_take,
    input logic                              lq_rp_miss,
    input logic                              lq_rp_filled,
    input logic                              lq_se_room,
    input logic                              fault_valid,
    input fault_src_e                        fault_src,
    input logic       [           SEQ_W-1:0] fault_seq,
    input logic                              fault_slot,
    input logic       [          DIFF_W-1:0] fault_diff,
    // internal state
    input logic       [$clog2(LQ_ENTRIES):0] alloc_q,
    input logic       [$clog2(LQ_ENTRIES):0] fill_q,
    input logic       [$clog2(LQ_ENTRIES):0] trail_q,
    input logic       [$clog2(LQ_ENTRIES):0] ver_q,
    input logic       [$clog2(LQ_ENTRIES):0] ver_d,
    input logic                              ram_re,
    input logic       [         $clog2(8):0] open_q,
    input logic       [         $clog2(8):0] tq_wr_q,
    input logic       [         $clog2(8):0] tq_rd_q,
    input logic                              t1_valid_q,
    input logic       [         $clog2(8):0] out_cnt_q,
    input logic                              wr_capture,
    input logic                              wr_legal,
    input logic                              wr_fwd_start,
    input logic                              wr_fwd_end,
    input logic                              wr_open,
    input logic       [      SE_ENTRIES-1:0] live_q,
    input logic       [      SE_ENTRIES-1:0] sent_q,
    input logic       [      SE_ENTRIES-1:0] filled_q,
    input logic       [      SE_ENTRIES-1:0] keep_q,
    input logic       [      SE_ENTRIES-1:0] orphan_q,
    input logic       [$clog2(SE_ENTRIES):0] se_head_q,
    input logic       [$clog2(SE_ENTRIES):0] se_tail_q,
    input logic       [$clog2(SE_ENTRIES):0] se_rp_q
);

  localparam int unsigned LQ_W = $clog2(LQ_ENTRIES);
  localparam int unsigned SE_W = $clog2(SE_ENTRIES);
  localparam int unsigned REF_DEPTH = 16;
  localparam int unsigned REF_W = $clog2(REF_DEPTH);
  localparam logic [1:0] RESP_OKAY = 2'b00;

  typedef logic [LQ_W:0] lq_ptr_t;
  typedef logic [$clog2(8):0] open_cnt_t;
  typedef logic [SE_W:0] se_ptr_t;

  logic lockstep;
  lq_ptr_t n_alloc;
  lq_ptr_t n_fill;
  lq_ptr_t n_trail;
  se_ptr_t se_live_n;

  assign lockstep = (mode != MODE_SPLIT);
  assign n_alloc = alloc_q - ver_q;
  assign n_fill = fill_q - ver_q;
  assign n_trail = trail_q - ver_q;
  assign se_live_n = se_tail_q - se_head_q;

  // RESET
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !arready && !awready && !wready && !rvalid &&
      !bvalid && !s_arvalid && !s_awvalid && !s_wvalid && !fault_valid);

  // Payload outputs are 0 from the first reset edge on.
  a_reset_payload :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> rid == '0 && rdata == '0 && rresp == '0 &&
      !rlast && bid == '0 && bresp == '0);

  // TRAILING HANDSHAKES
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      {arid, araddr, arlen, arsize}
  ));

  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      awid
  ));

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid);

  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      {rid, rdata, rresp, rlast}
  ));

  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      {bid, bresp}
  ));

  // SPLIT MASTER
  // A read offered to the interconnect is withdrawn when a halt starts before its handshake,
  // and is then answered locally.
  a_split_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_arvalid && !s_arready |=> halted || (s_arvalid && $stable(
      s_araddr
  )));

  a_split_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_awvalid && !s_awready |=> s_awvalid && $stable(
      s_awaddr
  ));

  a_split_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_wvalid && !s_wready |=> s_wvalid && $stable(
      s_wdata
  ));

  a_split_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      lockstep |-> !s_arvalid && !s_awvalid && !s_wvalid && !s_rready);

  // SPLIT MODE IN A HALT
  // A read is forwarded only when its handshake falls outside a halt. A write is forwarded
  // during a discard only when it completed before the discard began, and every legal write
  // that did is forwarded. Completions are counted here from the trailing handshakes.
  // The halt flag that a read carries is checked against its port handshake under TRAILING
  // READ STAGE.
  a_split_ar_halt :
  assert property (@(posedge clk) disable iff (!rst_n) s_arvalid |-> !ar_head_halted);

  logic [REF_DEPTH-1:0][7:0] wr_ref_len;
  logic [7:0] wr_aw_n;  // write addresses accepted
  logic [7:0] wr_done_n;  // writes complete
  logic [8:0] wr_beats;  // W beats not yet part of a complete write
  logic [7:0] wr_left_n;  // writes captured
  logic [7:0] sealed_q;
  logic [7:0] sealed;
  logic discard_q;
  logic [7:0] next_len;
  logic next_aw;
  logic [8:0] beats_now;

  assign next_aw = (wr_aw_n != wr_done_n) || (awvalid && awready);
  assign next_len = (wr_aw_n != wr_done_n) ? wr_ref_len[wr_done_n[REF_W-1:0]] : awlen;
  assign beats_now = wr_beats + 9'(wvalid && wready);
  assign sealed = (discard && !discard_q) ? (wr_done_n - wr_left_n) : sealed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_aw_n   <= '0;
      wr_done_n <= '0;
      wr_beats  <= '0;
      wr_left_n <= '0;
      sealed_q  <= '0;
      discard_q <= 1'b0;
    end else begin
      if (awvalid && awready) begin
        wr_ref_len[wr_aw_n[REF_W-1:0]] <= awlen;
        wr_aw_n <= wr_aw_n + 1'b1;
      end
      if (next_aw && beats_now > {1'b0, next_len}) begin
        wr_done_n <= wr_done_n + 1'b1;
        wr_beats  <= beats_now - {1'b0, next_len} - 9'd1;
      end else begin
        wr_beats <= beats_now;
      end
      if (wr_capture) wr_left_n <= wr_left_n + 1'b1;
      discard_q <= discard;
      if (!discard) sealed_q <= '0;
      else sealed_q <= sealed - 8'(wr_capture && (sealed != '0));
    end
  end

  a_split_w_sealed :
  assert property (@(posedge clk) disable iff (!rst_n)
      !lockstep && discard && wr_fwd_start |-> sealed != '0);

  a_split_w_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      !lockstep && discard && wr_capture && wr_legal && sealed != '0 |-> wr_fwd_end);

  a_wr_left :
  assert property (@(posedge clk) disable iff (!rst_n) wr_capture |-> wr_done_n != wr_left_n);

  // A trailing write is open from the first cycle its AW or W is presented up to and
  // including the cycle its response is taken, counted here from the trailing handshakes
  logic [7:0] wr_b_n;  // write responses taken
  logic wr_ref_open;

  assign wr_ref_open = awvalid || wvalid || (wr_aw_n != wr_b_n) || (wr_beats != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) wr_b_n <= '0;
    else if (bvalid && bready) wr_b_n <= wr_b_n + 1'b1;
  end

  a_split_w_open :
  assert property (@(posedge clk) disable iff (!rst_n) !lockstep |-> wr_open == wr_ref_open);

  a_split_r_route :
  assert property (@(posedge clk) disable iff (!rst_n) s_rvalid && s_rready |-> rvalid && rready);

  a_split_b_route :
  assert property (@(posedge clk) disable iff (!rst_n) s_bvalid && s_bready |-> bvalid && bready);

  // TRAILING READ STAGE
  // Reads leave the stage in port order with the payload and halt flag of their handshake.
  localparam int unsigned STAGE_REF = 4;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [ADDR_W-1:0]   addr;
    logic [7:0]          len;
    logic [2:0]          size;
    logic                halted;
  } stage_ref_t;

  typedef logic [$clog2(STAGE_REF):0] stage_ptr_t;

  stage_ref_t [STAGE_REF-1:0] stage_ref;
  stage_ptr_t stage_wr;
  stage_ptr_t stage_rd;
  stage_ptr_t stage_n;
  stage_ref_t stage_in;
  stage_ref_t stage_out;
  stage_ref_t stage_exp;
  stage_ref_t stage_last;

  assign stage_in = '{id: arid, addr: araddr, len: arlen, size: arsize, halted: halted};
  assign stage_out = '{
          id: ar_head_id,
          addr: ar_head_addr,
          len: ar_head_len,
          size: ar_head_size,
          halted: ar_head_halted
      };
  assign stage_n = stage_wr - stage_rd;
  assign stage_exp = (stage_n != '0) ? stage_ref[stage_rd[$clog2(STAGE_REF)-1:0]] : stage_in;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_wr <= '0;
      stage_rd <= '0;
    end else begin
      if (ar_fire) begin
        stage_ref[stage_wr[$clog2(STAGE_REF)-1:0]] <= stage_in;
        stage_wr <= stage_wr + 1'b1;
      end
      if (ar_valid && ar_take) stage_rd <= stage_rd + 1'b1;
    end
    stage_last <= stage_out;
  end

  a_stage_fire :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire == (arvalid && arready));

  a_stage_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) ar_full |-> !arready);

  a_stage_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_n == stage_ptr_t'(ar_count_q) && ar_count_q <= 2'd2 &&
      ar_held == (ar_count_q != '0) && ar_full == (ar_count_q == 2'd2));

  a_stage_valid :
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid == (ar_held || ar_fire));

  a_stage_order :
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid |-> stage_out == stage_exp);

  a_stage_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_valid && !ar_take |=> ar_valid && stage_out == stage_last);

  // The port is ready whenever the stage has room, fewer than 8 reads are open and no halt
  // holds it, so a trailing core keeps one read a cycle.
  a_stage_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      !ar_full && port_open_q != 4'd8 && !halted |-> arready);

  a_stage_lockstep :
  assert property (@(posedge clk) disable iff (!rst_n) lockstep |-> !ar_held);

  a_port_open_limit :
  assert property (@(posedge clk) disable iff (!rst_n) port_open_q <= 4'd8);

  a_port_open_ready :
  assert property (@(posedge clk) disable iff (!rst_n) arready |-> port_open_q != 4'd8);

  a_port_open_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
      port_open_q == 4'(ar_count_q) + open_q + pass_cnt_q);

  a_halt_after_forward :
  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid && arready && halted |-> pass_cnt_q == '0 && !ar_held);

  // LOAD-QUEUE POINTERS
  a_ptr_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      n_trail <= n_fill && n_fill <= n_alloc && n_alloc <= lq_ptr_t'(LQ_ENTRIES));

  a_room :
  assert property (@(posedge clk) disable iff (!rst_n) lq_room == (n_alloc != lq_ptr_t'(LQ_ENTRIES)));

  a_alloc_room :
  assert property (@(posedge clk) disable iff (!rst_n) lq_alloc |-> lq_room);

  a_fill_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) lq_fill |-> fill_q != alloc_q);

  a_read_filled :
  assert property (@(posedge clk) disable iff (!rst_n) ram_re |-> trail_q != fill_q && lockstep);

  a_ram_collide :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(ram_re && lq_fill && (trail_q[LQ_W-1:0] == fill_q[LQ_W-1:0])));

  a_no_alloc_split :
  assert property (@(posedge clk) disable iff (!rst_n) !lockstep |-> !lq_alloc && !lq_alloc_se);

  // Each entry is written once between its allocation and its release. A written entry
  // stays marked until the verified pointer passes it.
  logic [LQ_ENTRIES-1:0] written;
  lq_ptr_t kept_n;

  // Position of an entry behind a pointer, modulo the queue size
  function automatic logic [LQ_W-1:0] lq_offset(input logic [LQ_W-1:0] entry,
                                                input logic [LQ_W-1:0] base);
    return entry - base;
  endfunction

  assign kept_n = fill_q - ver_d;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      written <= '0;
    end else begin
      for (int i = 0; i < LQ_ENTRIES; i++) begin
        if (lq_ptr_t'(lq_offset(LQ_W'(i), ver_d[LQ_W-1:0])) >= kept_n) written[i] <= 1'b0;
      end
      if (lq_fill) written[fill_q[LQ_W-1:0]] <= 1'b1;
    end
  end

  a_write_once :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      lq_fill |-> !written[fill_q[LQ_W-1:0]]);

  a_read_written :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      ram_re |-> written[trail_q[LQ_W-1:0]]);

  // TRAILING READS
  a_open_limit :
  assert property (@(posedge clk) disable iff (!rst_n) open_q <= ($clog2(8) + 1)'(8));

  // Every open read is waiting, being served or buffered as an answer, so the answer buffer
  // sized to the open-read limit never holds a read back.
  a_open_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
      open_q == (tq_wr_q - tq_rd_q) + open_cnt_t'(t1_valid_q) + out_cnt_q);

  a_answer_room :
  assert property (@(posedge clk) disable iff (!rst_n) out_cnt_q <= open_cnt_t'(8));

  logic [REF_DEPTH-1:0][AXI_ID_W-1:0] rd_ref_id;
  logic [REF_DEPTH-1:0][7:0] rd_ref_len;
  logic [REF_W:0] rd_ref_wr;
  logic [REF_W:0] rd_ref_rd;
  logic [7:0] rd_beat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_ref_wr <= '0;
      rd_ref_rd <= '0;
      rd_beat   <= '0;
    end else if (lockstep) begin
      if (arvalid && arready) begin
        rd_ref_id[rd_ref_wr[REF_W-1:0]]  <= arid;
        rd_ref_len[rd_ref_wr[REF_W-1:0]] <= arlen;
        rd_ref_wr                        <= rd_ref_wr + 1'b1;
      end
      if (rvalid && rready) begin
        rd_beat <= rlast ? '0 : rd_beat + 8'd1;
        if (rlast) rd_ref_rd <= rd_ref_rd + 1'b1;
      end
    end
  end

  a_r_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      lockstep && rvalid |-> rd_ref_wr != rd_ref_rd && rid == rd_ref_id[rd_ref_rd[REF_W-1:0]]);

  a_r_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      lockstep && rvalid |-> rlast == (rd_beat == rd_ref_len[rd_ref_rd[REF_W-1:0]]));

  a_b_lockstep :
  assert property (@(posedge clk) disable iff (!rst_n) lockstep && bvalid |-> bresp == RESP_OKAY);

  logic [REF_DEPTH-1:0][AXI_ID_W-1:0] wr_ref_id;
  logic [REF_W:0] wr_ref_wr;
  logic [REF_W:0] wr_ref_rd;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ref_wr <= '0;
      wr_ref_rd <= '0;
    end else if (lockstep) begin
      if (awvalid && awready) begin
        wr_ref_id[wr_ref_wr[REF_W-1:0]] <= awid;
        wr_ref_wr                       <= wr_ref_wr + 1'b1;
      end
      if (bvalid && bready) wr_ref_rd <= wr_ref_rd + 1'b1;
    end
  end

  a_b_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      lockstep && bvalid |-> wr_ref_wr != wr_ref_rd && bid == wr_ref_id[wr_ref_rd[REF_W-1:0]]);

  a_fault_src :
  assert property (@(posedge clk) disable iff (!rst_n)
      fault_valid |-> fault_src == FSRC_LOADADDR && lockstep && !discard);

  a_fault_info :
  assert property (@(posedge clk) disable iff (!rst_n)
      fault_valid |-> fault_seq == '0 && !fault_slot && fault_diff == '0);

  // RETAINED LOG
  // Interface indices are as wide as the shipped log, and a smaller log uses the low bits.
  logic [SE_W-1:0] alloc_se_pos;
  logic [SE_W-1:0] sent_pos;
  logic [SE_W-1:0] resp_pos;

  assign alloc_se_pos = lq_alloc_se_idx[SE_W-1:0];
  assign sent_pos = lq_se_sent_idx[SE_W-1:0];
  assign resp_pos = lq_se_resp_idx[SE_W-1:0];

  a_se_count :
  assert property (@(posedge clk) disable iff (!rst_n) se_live_n <= se_ptr_t'(SE_ENTRIES));

  a_se_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      lq_alloc_se |-> (lq_rp_miss ? lq_rp_filled : lq_se_room) && lq_alloc);

  // A read that misses its kept entry takes the entry at the replay pointer, which the drop
  // of the kept entries makes the tail in the same cycle
  a_se_alloc_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
      lq_alloc_se && !(keep_q != '0 && lq_rp_miss) |->
      alloc_se_pos == se_tail_q[SE_W-1:0] && !orphan_q[alloc_se_pos]);

  a_se_alloc_miss :
  assert property (@(posedge clk) disable iff (!rst_n)
      lq_alloc_se && keep_q != '0 && lq_rp_miss |->
      alloc_se_pos == se_rp_q[SE_W-1:0] && filled_q[alloc_se_pos]);

  a_se_alloc_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      lq_alloc_se |-> !flush && !(keep_q != '0 && replay && !lq_rp_miss));

  a_se_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
      lq_se_sent |-> (live_q[sent_pos] && !sent_q[sent_pos]) ||
      (lq_alloc_se && (lq_alloc_se_idx == lq_se_sent_idx)));

  // A response belongs to a live entry that was sent and is not yet filled, or to one that
  // was dropped while it was still on the way.
  a_se_resp :
  assert property (@(posedge clk) disable iff (!rst_n)
      lq_se_resp |-> (live_q[resp_pos] && sent_q[resp_pos] && !filled_q[resp_pos]) ||
      orphan_q[resp_pos]);

  a_se_orphan :
  assert property (@(posedge clk) disable iff (!rst_n) (orphan_q & live_q) == '0);

  a_se_keep :
  assert property (@(posedge clk) disable iff (!rst_n) (keep_q & ~live_q) == '0);

  // Kept entries are the newest, from the replay pointer to the tail.
  logic [SE_ENTRIES-1:0][SE_W-1:0] rp_offset;  // entry position behind the replay pointer
  logic [SE_ENTRIES-1:0] keep_range;

  always_comb begin
    for (int i = 0; i < SE_ENTRIES; i++) begin
      rp_offset[i]  = SE_W'(i) - se_rp_q[SE_W-1:0];
      keep_range[i] = se_ptr_t'(rp_offset[i]) < (se_tail_q - se_rp_q);
    end
  end

  a_se_keep_range :
  assert property (@(posedge clk) disable iff (!rst_n) keep_q != '0 |-> keep_q == keep_range);

  // Reads are presented in order, so no unsent entry is older than a sent one.
  logic [SE_ENTRIES-1:0][SE_W-1:0] head_offset;  // entry position behind the head
  logic [SE_ENTRIES-1:0] older_unsent;

  always_comb begin
    for (int i = 0; i < SE_ENTRIES; i++) begin
      head_offset[i] = SE_W'(i) - se_head_q[SE_W-1:0];
    end
    for (int i = 0; i < SE_ENTRIES; i++) begin
      older_unsent[i] = 1'b0;
      for (int j = 0; j < SE_ENTRIES; j++) begin
        if (live_q[j] && !sent_q[j] && (head_offset[j] < head_offset[i])) begin
          older_unsent[i] = 1'b1;
        end
      end
    end
  end

  a_se_sent_prefix :
  assert property (@(posedge clk) disable iff (!rst_n) (live_q & sent_q & older_unsent) == '0);

  a_rp_take :
  assert property (@(posedge clk) disable iff (!rst_n) lq_rp_take |-> lq_rp_valid && replay);

  // COVER
  c_fault :
  cover property (@(posedge clk) disable iff (!rst_n) fault_valid);
  c_orphan :
  cover property (@(posedge clk) disable iff (!rst_n) orphan_q != '0);
  c_keep :
  cover property (@(posedge clk) disable iff (!rst_n) keep_q != '0);
  c_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) !lq_room);
  c_split_sealed :
  cover property (@(posedge clk) disable iff (!rst_n) !lockstep && discard && wr_fwd_end);
  c_split_read :
  cover property (@(posedge clk) disable iff (!rst_n) s_arvalid && s_arready);
  c_stage_held :
  cover property (@(posedge clk) disable iff (!rst_n) ar_held && ar_fire);
  c_stage_full :
  cover property (@(posedge clk) disable iff (!rst_n) ar_full && arvalid);
  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) ar_fire ##1 ar_fire ##1 ar_fire ##1 ar_fire);

endmodule
