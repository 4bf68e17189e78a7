// Assertions on the lead port handshakes, its read queue and the load-queue traffic it makes.
module hlsc_lead_port_chk
  import hlsc_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input mode_e                           mode,
    input logic                            halt_next,
    input logic                            discard,
    input logic                            busy,
    input logic                            drain,
    input logic                            flush,
    // lead AXI
    input logic                            arvalid,
    input logic                            arready,
    input logic     [        AXI_ID_W-1:0] arid,
    input logic     [          ADDR_W-1:0] araddr,
    input logic     [                 7:0] arlen,
    input logic     [                 2:0] arsize,
    input logic                            rvalid,
    input logic                            rready,
    input logic     [        AXI_ID_W-1:0] rid,
    input logic     [      AXI_DATA_W-1:0] rdata,
    input logic     [                 1:0] rresp,
    input logic                            rlast,
    input logic                            awvalid,
    input logic                            awready,
    input logic     [        AXI_ID_W-1:0] awid,
    input logic     [          ADDR_W-1:0] awaddr,
    input logic     [                 7:0] awlen,
    input logic     [                 2:0] awsize,
    input logic                            wvalid,
    input logic                            wready,
    input logic     [      AXI_DATA_W-1:0] wdata,
    input logic     [      AXI_STRB_W-1:0] wstrb,
    input logic                            wlast,
    input logic                            bvalid,
    input logic                            bready,
    input logic     [        AXI_ID_W-1:0] bid,
    input logic     [                 1:0] bresp,
    // store buffer
    input logic                            sbw_valid,
    input logic                            sbw_ready,
    input hlsc_wr_t                        sbw_wr,
    input logic                            sbw_se,
    input logic                            merge_req,
    input logic                            merge_rsp_valid,
    // interconnect reads
    input logic                            rd_ar_valid,
    input logic                            rd_ar_ready,
    input logic     [          ADDR_W-1:0] rd_ar_addr,
    input logic     [                 2:0] rd_ar_size,
    input logic                            rd_r_valid,
    input logic                            rd_r_ready,
    // load queue
    input logic                            lq_room,
    input logic                            lq_se_room,
    input logic                            lq_alloc,
    input logic                            lq_alloc_se,
    input logic     [        SE_PTR_W-1:0] lq_alloc_se_idx,
    input logic                            lq_fill,
    input logic                            lq_se_sent,
    input logic     [        SE_PTR_W-1:0] lq_se_sent_idx,
    input logic                            lq_se_resp,
    input logic     [        SE_PTR_W-1:0] lq_se_resp_idx,
    input logic                            lq_rp_valid,
    input logic                            lq_rp_take,
    input logic                            lq_rp_miss,
    input logic                            lq_rp_filled,
    // internal state
    input logic     [  $clog2(RD_OUTST):0] tail_q,
    input logic     [  $clog2(RD_OUTST):0] head_q,
    input logic     [  $clog2(RD_OUTST):0] issue_q,
    input logic                            pres_q,
    input logic     [$clog2(RD_OUTST)+1:0] sent_wr_q,
    input logic     [$clog2(RD_OUTST)+1:0] sent_rd_q
);

  localparam int unsigned SLOT_W = $clog2(RD_OUTST);
  localparam int unsigned SENT_W = SLOT_W + 1;  // twice the open-read limit
  localparam int unsigned REF_DEPTH = 16;
  localparam int unsigned REF_W = $clog2(REF_DEPTH);
  localparam logic [1:0] RESP_OKAY = 2'b00;

  logic lockstep;
  logic ar_fire;
  logic r_fire;
  logic aw_fire;
  logic b_fire;

  assign lockstep = (mode != MODE_SPLIT);
  assign ar_fire  = arvalid && arready;
  assign r_fire   = rvalid && rready;
  assign aw_fire  = awvalid && awready;
  assign b_fire   = bvalid && bready;

  // RESET
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !arready && !awready && !wready && !rvalid &&
      !bvalid && !sbw_valid && !rd_ar_valid);

  // Payload outputs are 0 from the first reset edge on.
  a_reset_payload :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> rid == '0 && rdata == '0 && rresp == '0 &&
      !rlast && bid == '0 && bresp == '0);

  // LEAD HANDSHAKES
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      {arid, araddr, arlen, arsize}
  ));

  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen, awsize}
  ));

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast}
  ));

  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      {rid, rdata, rresp, rlast}
  ));

  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      {bid, bresp}
  ));

  a_b_okay :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> bresp == RESP_OKAY);

  // READS BEHIND EARLY W BEATS
  // W beats taken less the beats that the taken addresses ask for. A positive count is a W
  // beat still waiting for its AW, and no read may pass it.
  logic signed [10:0] w_surplus_q;

  always_ff @(posedge clk) begin
    if (!rst_n) w_surplus_q <= '0;
    else begin
      w_surplus_q <= w_surplus_q + 11'(wvalid && wready) - (aw_fire ? 11'(awlen) + 11'sd1 : 11'sd0);
    end
  end

  a_ar_behind_w :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> w_surplus_q <= 0);

  // STORE BUFFER AND INTERCONNECT HANDSHAKES
  // A capture offered when the cores start to halt is withdrawn and dropped.
  a_sbw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      sbw_valid && !sbw_ready |=> discard || (sbw_valid && $stable(
      {sbw_wr, sbw_se}
  )));

  a_sbw_discard :
  assert property (@(posedge clk) disable iff (!rst_n) discard |-> !sbw_valid);

  // A read the mux has not taken is withdrawn only when a halt is about to start.
  a_rd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_ar_valid && !rd_ar_ready |=> halt_next || discard || (rd_ar_valid && $stable(
      {rd_ar_addr, rd_ar_size}
  )));

  a_rd_r_ready :
  assert property (@(posedge clk) disable iff (!rst_n) rd_r_ready);

  a_rd_r_owed :
  assert property (@(posedge clk) disable iff (!rst_n) rd_r_valid |-> sent_wr_q != sent_rd_q);

  // No lead read leaves from the cycle before halt_req rises until the halt ends.
  a_rd_halt :
  assert property (@(posedge clk) disable iff (!rst_n) halt_next || discard |-> !rd_ar_valid);

  // A retained entry counts as sent only once the mux has taken its read.
  a_se_sent_taken :
  assert property (@(posedge clk) disable iff (!rst_n) lq_se_sent |-> rd_ar_valid && rd_ar_ready);

  // Acceptance leaves an entry of the sent list for every read it may still send.
  a_sent_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_ar_valid |-> (sent_wr_q - sent_rd_q) != (SENT_W + 1)'(2 * RD_OUTST));

  a_drain_closed :
  assert property (@(posedge clk) disable iff (!rst_n) drain |-> !arready);

  // A reset empties the snapshot pipe, so a request with a reset edge after it gets no answer.
  logic [MERGE_LAT-1:0] merge_run_q;  // rst_n at the last MERGE_LAT edges

  always_ff @(posedge clk) merge_run_q <= MERGE_LAT'({merge_run_q, rst_n});

  a_snap_latency :
  assert property (@(posedge clk) disable iff (!rst_n) merge_rsp_valid == ($past(
      merge_req, MERGE_LAT
  ) && (&merge_run_q)));
  a_merge_grant :
  assert property (@(posedge clk) disable iff (!rst_n) merge_req |-> rd_ar_valid && rd_ar_ready);

  // READ QUEUE
  a_open_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tail_q - head_q) <= (SLOT_W + 1)'(RD_OUTST));

  a_issue_range :
  assert property (@(posedge clk) disable iff (!rst_n) (issue_q - head_q) <= (tail_q - head_q));

  a_sent_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sent_wr_q - sent_rd_q) <= (SENT_W + 1)'(2 * RD_OUTST));

  // LOAD QUEUE
  logic [LQ_CNT_W-1:0] lq_open;  // allocated and not yet filled since the last flush
  logic [SE_DEPTH-1:0] se_unsent;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      lq_open   <= '0;
      se_unsent <= '0;
    end else begin
      lq_open <= lq_open + LQ_CNT_W'(lq_alloc) - LQ_CNT_W'(lq_fill);
      for (int i = 0; i < SE_DEPTH; i++) begin
        if (lq_alloc_se && (lq_alloc_se_idx == SE_PTR_W'(i))) se_unsent[i] <= 1'b1;
        if (lq_se_sent && (lq_se_sent_idx == SE_PTR_W'(i))) se_unsent[i] <= 1'b0;
      end
    end
  end

  a_alloc_room :
  assert property (@(posedge clk) disable iff (!rst_n) lq_alloc |-> lq_room);

  a_alloc_mode :
  assert property (@(posedge clk) disable iff (!rst_n) lq_alloc |-> lockstep && !discard && !busy);

  // A read that misses its kept entry takes that entry once it is filled.
  a_alloc_se :
  assert property (@(posedge clk) disable iff (!rst_n)
      lq_alloc_se |-> lq_alloc && (lq_rp_miss ? lq_rp_filled : lq_se_room));

  // Every lead read fills its entry exactly once, and never before it took one.
  a_fill_once :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      lq_fill |-> (lq_open != '0) || lq_alloc);

  a_no_fill_halt :
  assert property (@(posedge clk) disable iff (!rst_n) discard |-> !lq_fill);

  a_sent_once :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      lq_se_sent |-> se_unsent[lq_se_sent_idx] ||
      (lq_alloc_se && (lq_alloc_se_idx == lq_se_sent_idx)));

  // A retained entry is never given to a new read while a response sent for it is owed,
  // also when the entry was dropped by a rollback or a replay end.
  logic [SE_DEPTH-1:0] se_owed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      se_owed <= '0;
    end else begin
      for (int i = 0; i < SE_DEPTH; i++) begin
        if (lq_se_resp && (lq_se_resp_idx == SE_PTR_W'(i))) se_owed[i] <= 1'b0;
        if (lq_se_sent && (lq_se_sent_idx == SE_PTR_W'(i))) se_owed[i] <= 1'b1;
      end
    end
  end

  a_se_alloc_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      lq_alloc_se |-> !se_owed[lq_alloc_se_idx] ||
      (lq_se_resp && (lq_se_resp_idx == lq_alloc_se_idx)));

  a_se_resp_owed :
  assert property (@(posedge clk) disable iff (!rst_n) lq_se_resp |-> se_owed[lq_se_resp_idx]);

  a_take_offer :
  assert property (@(posedge clk) disable iff (!rst_n)
      lq_rp_take |-> lq_rp_valid && lq_alloc && !lq_alloc_se && !lq_rp_miss);

  a_miss_offer :
  assert property (@(posedge clk) disable iff (!rst_n) lq_rp_miss |-> lq_rp_valid);

  a_miss_new :
  assert property (@(posedge clk) disable iff (!rst_n)
      lq_rp_miss && arready |-> !lq_rp_take && lq_alloc_se);

  // ORDER OF ANSWERS
  // A reference list of accepted reads and writes checks RID, RLAST and BID order.
  logic [REF_DEPTH-1:0][AXI_ID_W-1:0] rd_ref_id;
  logic [REF_DEPTH-1:0][7:0] rd_ref_len;
  logic [REF_W:0] rd_ref_wr;
  logic [REF_W:0] rd_ref_rd;
  logic [7:0] rd_beat;
  logic [REF_DEPTH-1:0][AXI_ID_W-1:0] wr_ref_id;
  logic [REF_W:0] wr_ref_wr;
  logic [REF_W:0] wr_ref_rd;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_ref_wr <= '0;
      rd_ref_rd <= '0;
      rd_beat   <= '0;
      wr_ref_wr <= '0;
      wr_ref_rd <= '0;
    end else begin
      if (ar_fire) begin
        rd_ref_id[rd_ref_wr[REF_W-1:0]]  <= arid;
        rd_ref_len[rd_ref_wr[REF_W-1:0]] <= arlen;
        rd_ref_wr                        <= rd_ref_wr + 1'b1;
      end
      if (r_fire) begin
        rd_beat <= rlast ? '0 : rd_beat + 8'd1;
        if (rlast) rd_ref_rd <= rd_ref_rd + 1'b1;
      end
      if (aw_fire) begin
        wr_ref_id[wr_ref_wr[REF_W-1:0]] <= awid;
        wr_ref_wr                       <= wr_ref_wr + 1'b1;
      end
      if (b_fire) wr_ref_rd <= wr_ref_rd + 1'b1;
    end
  end

  a_r_owed :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> rd_ref_wr != rd_ref_rd);

  a_r_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      rvalid |-> rid == rd_ref_id[rd_ref_rd[REF_W-1:0]]);

  a_r_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      rvalid |-> rlast == (rd_beat == rd_ref_len[rd_ref_rd[REF_W-1:0]]));

  // An answer loaded while the cores halt is OKAY with data 0.
  a_r_halt :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      discard
  ) && rvalid && $past(
      !rvalid || (rready && rlast)
  ) |-> rresp == RESP_OKAY && rdata == '0);

  a_b_owed :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> wr_ref_wr != wr_ref_rd);

  a_b_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      bvalid |-> bid == wr_ref_id[wr_ref_rd[REF_W-1:0]]);

  // COVER
  c_replay_take :
  cover property (@(posedge clk) disable iff (!rst_n) lq_rp_take);
  c_replay_miss :
  cover property (@(posedge clk) disable iff (!rst_n) lq_rp_miss);
  c_held_send :
  cover property (@(posedge clk) disable iff (!rst_n) pres_q);
  c_halt_answer :
  cover property (@(posedge clk) disable iff (!rst_n) discard && r_fire);
  c_wstall :
  cover property (@(posedge clk) disable iff (!rst_n) sbw_valid && !sbw_ready);

endmodule
