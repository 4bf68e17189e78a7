// Proof harness for store buffer order, gating and pointers.
module hlsc_store_buf_proof
  import hlsc_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  flush,
    input logic                  sbw_valid,
    input hlsc_wr_t              sbw_wr,
    input logic                  sbw_se,
    input logic     [       1:0] lead_valid,
    input logic     [       1:0] lead_store,
    input logic                  merge_req,
    input logic     [ADDR_W-1:2] merge_addr,
    input logic     [       1:0] take,
    input logic                  req_ready,
    input logic                  rsp_valid,
    input logic     [       1:0] rsp_resp,
    input mode_e                 mode,
    input logic     [      11:0] track_index
);

  localparam int unsigned NUM_W = 12;  // event counters, never wrap within the proof depth
  localparam logic [SB_PTR_W:0] DEPTH = (SB_PTR_W + 1)'(SB_DEPTH);

  typedef logic [NUM_W-1:0] num_t;
  typedef logic [SB_PTR_W-1:0] ptr_t;

  // UNIT
  hlsc_cfg_if cfg ();
  hlsc_rcv_if rcv ();
  hlsc_rec_if lead_rec ();
  hlsc_sbw_if sbw ();
  hlsc_merge_if merge ();
  hlsc_wchk_if wchk ();
  hlsc_wr_if wr ();
  hlsc_werr_if werr ();
  hlsc_fence_if fence ();

  always_comb begin
    cfg.cfg      = '0;
    cfg.cfg.mode = mode;
    lead_rec.rec = '0;
    for (int s = 0; s < 2; s++) begin
      lead_rec.rec[s].kind = lead_store[s] ? KIND_STORE : KIND_OTHER;
    end
  end

  assign rcv.busy               = 1'b0;
  assign rcv.discard            = 1'b0;
  assign rcv.drain              = 1'b0;
  assign rcv.flush              = flush;
  assign rcv.seq_load           = 1'b0;
  assign rcv.seq_value          = '0;
  assign rcv.replay             = 1'b0;
  assign rcv.replay_end         = 1'b0;
  assign rcv.safe               = 1'b0;
  assign lead_rec.valid         = lead_valid;
  assign lead_rec.last_seq      = '0;
  assign lead_rec.peek_last_seq = '0;
  assign sbw.valid              = sbw_valid;
  assign sbw.wr                 = sbw_wr;
  assign sbw.se                 = sbw_se;
  assign merge.req              = merge_req;
  assign merge.addr             = merge_addr;
  assign wchk.take              = take;
  assign wr.req_ready           = req_ready;
  assign wr.rsp_valid           = rsp_valid;
  assign wr.rsp_resp            = rsp_resp;

  hlsc_store_buf dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (cfg),
      .rcv     (rcv),
      .lead_rec(lead_rec),
      .sbw     (sbw),
      .merge   (merge),
      .wchk    (wchk),
      .wr      (wr),
      .werr    (werr),
      .fence   (fence)
  );

  // WRITE FORMS
  function automatic logic legal_form(input hlsc_wr_t w);
    case (w.strb)
      4'b0001: return w.addr[1:0] == 2'd0;
      4'b0010: return w.addr[1:0] == 2'd1;
      4'b0100: return w.addr[1:0] == 2'd2;
      4'b1000: return w.addr[1:0] == 2'd3;
      4'b0011: return w.addr[1:0] == 2'd0;
      4'b1100: return w.addr[1:0] == 2'd2;
      4'b1111: return w.addr[1:0] == 2'd0;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic [2:0] form_size(input logic [3:0] strb);
    if (strb == 4'b1111) return 3'd2;
    if (strb == 4'b0011 || strb == 4'b1100) return 3'd1;
    return 3'd0;
  endfunction

  // Circular distance from one slot to the next
  function automatic logic [SB_PTR_W:0] gap(input ptr_t from, input ptr_t to);
    logic [SB_PTR_W:0] diff;
    diff = {1'b0, to} - {1'b0, from};
    if (to < from) diff = diff + DEPTH;
    return diff;
  endfunction

  // ENVIRONMENT
  logic started_q = 1'b0;
  logic split_mode;
  logic [1:0] take_count;
  num_t open_q;  // released writes not yet answered

  assign split_mode = (mode == MODE_SPLIT);
  assign take_count = 2'(take[0]) + 2'(take[1]);

  mode_e mode_q;
  num_t  track_index_q;

  // Mode and tracked number are chosen once
  always_ff @(posedge clk) begin
    started_q     <= 1'b1;
    mode_q        <= mode;
    track_index_q <= track_index;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) open_q <= '0;
    else open_q <= open_q + num_t'(wr.req_valid && req_ready) - num_t'(rsp_valid);
  end

  always_comb begin
    if (!started_q) assume (!rst_n);
    if (started_q) assume (mode == mode_q && track_index == track_index_q);
    assume (mode != 2'd3);
    assume (!sbw_wr.bad == legal_form(sbw_wr));
    assume (!take[1] || take[0]);
    assume ((take & ~wchk.valid) == '0);
    assume (!(take[0] && wchk.ent[0].bad) && !(take[1] && wchk.ent[1].bad));
    assume (!split_mode || take == '0);
    assume (!rsp_valid || open_q != '0);
  end

  // REFERENCE ORDER
  // Legal writes are numbered in capture order. A flush in lockstep cuts the numbering back
  // to the first unverified write, whose number the next capture reuses.
  logic cut;
  logic keep_legal;
  logic release_fire;
  num_t kept_q;  // legal writes captured and not discarded
  num_t verified_q;
  num_t released_q;
  num_t kept_d;
  num_t verified_d;

  assign cut          = flush && !split_mode;
  assign keep_legal   = sbw_valid && sbw.ready && !cut && !sbw_wr.bad;
  assign release_fire = wr.req_valid && req_ready;

  always_comb begin
    kept_d     = cut ? verified_q + num_t'(take_count) : kept_q + num_t'(keep_legal);
    verified_d = split_mode ? kept_d : verified_q + num_t'(take_count);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kept_q     <= '0;
      verified_q <= '0;
      released_q <= '0;
    end else begin
      kept_q     <= kept_d;
      verified_q <= verified_d;
      released_q <= released_q + num_t'(release_fire);
    end
  end

  // TRACKED WRITE
  logic     tracked_q;
  hlsc_wr_t tracked_wr_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracked_q <= 1'b0;
    end else if (keep_legal && kept_q == track_index) begin
      tracked_q    <= 1'b1;
      tracked_wr_q <= sbw_wr;
    end else if (cut && track_index >= kept_d) begin
      tracked_q <= 1'b0;
    end
  end

  logic tracked_out;
  logic tracked_match;

  assign tracked_out = release_fire && released_q == track_index;
  assign tracked_match = wr.req_addr == tracked_wr_q.addr && wr.req_size == form_size(
      tracked_wr_q.strb
  ) && wr.req_strb == (tracked_wr_q.addr[2] ?
                       {tracked_wr_q.strb, 4'h0} : {4'h0, tracked_wr_q.strb}) && wr.req_data ==
      (tracked_wr_q.addr[2] ? {tracked_wr_q.data, 32'h0} : {32'h0, tracked_wr_q.data});

  // POINTERS
  logic ptr_in_range;
  logic [SB_PTR_W+1:0] ptr_span;

  assign ptr_in_range = dut.head_q < DEPTH && dut.issue_q < DEPTH && dut.ver_q[0] < DEPTH &&
      dut.tail_q < DEPTH;
  assign ptr_span = (SB_PTR_W + 2)'(gap(
      dut.head_q, dut.issue_q
  )) + (SB_PTR_W + 2)'(gap(
      dut.issue_q, dut.ver_q[0]
  )) + (SB_PTR_W + 2)'(gap(
      dut.ver_q[0], dut.tail_q
  ));

  // A verified write with the release register free is offered in the next cycle
  logic waiting_q;
  logic flushed_q;

  always_ff @(posedge clk) begin
    waiting_q <= rst_n && !split_mode && !wr.req_valid && released_q != verified_q;
    if (!rst_n) flushed_q <= 1'b0;
    else if (cut) flushed_q <= 1'b1;
  end

  // PROPERTIES
  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      p_tracked_in_order : assert (!tracked_out || (tracked_q && tracked_match));
      p_release_verified : assert (!wr.req_valid || released_q < verified_q);
      p_empty_all_released :
      assert (!fence.sb_empty || (released_q == verified_q && !wr.req_valid));
      p_release_progress : assert (!waiting_q || wr.req_valid);
      p_ptr_order : assert (ptr_in_range && ptr_span <= (SB_PTR_W + 2)'(SB_DEPTH));
    end
  end

  // TRAFFIC
  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      c_tracked_out : cover (tracked_out && track_index == num_t'(2));
      c_flush_with_verified : cover (cut && verified_q != released_q && kept_q != verified_q);
      c_tracked_after_flush : cover (tracked_out && flushed_q && track_index != '0);
      c_split_release : cover (tracked_out && split_mode);
    end
  end

endmodule
