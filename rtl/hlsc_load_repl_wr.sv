// Trailing writes: dropped and answered OKAY in lockstep, forwarded in split mode.
module hlsc_load_repl_wr
  import hlsc_pkg::*;
(
    input  logic           clk,
    input  logic           rst_n,
    input  logic           split_mode,
    input  logic           discard,
           hlsc_axi_if.slv axi,
           hlsc_axi_if.mst split,
    output logic           open,        // a write presented, held or owed its response
    output logic           pending      // a write taken here has not yet gone to the mux
);

  localparam int unsigned FWD_MAX = 8;  // forwarded writes still owed a response
  localparam int unsigned FWD_W = $clog2(FWD_MAX);
  localparam logic [1:0] RESP_OKAY = 2'b00;

  // CAPTURE
  logic cap_ready;
  logic cap_legal;
  logic capture;
  hlsc_aw_t head_aw;
  logic [AXI_DATA_W-1:0] head_data;
  logic [AXI_STRB_W-1:0] head_strb;
  logic [1:0] done_count;
  logic local_end;
  logic b_room;
  logic b_fifo_valid;
  logic [AXI_ID_W-1:0] b_id;
  logic [1:0] aw_count;
  logic [1:0] w_count;

  hlsc_wr_capture u_capture (
      .clk       (clk),
      .rst_n     (rst_n),
      .axi       (axi),
      .capture   (capture),
      .head_done (cap_ready),
      .head_legal(cap_legal),
      .head_aw   (head_aw),
      .head_data (head_data),
      .head_strb (head_strb),
      .aw_count  (aw_count),
      .w_count   (w_count),
      .done_count(done_count),
      .resp_push (local_end),
      .resp_room (b_room),
      .resp_valid(b_fifo_valid),
      .resp_id   (b_id)
  );

  // WRITES COMPLETE BEFORE A HALT
  // A legal write that completed before the cycle in which discard rises is still forwarded.
  // The writes complete in that cycle are counted, and each capture during the halt takes
  // one from the count.
  logic discard_q;
  logic [1:0] sealed_q;
  logic [1:0] sealed;
  logic fwd_ok;

  assign sealed = (discard && !discard_q) ? done_count : sealed_q;
  assign fwd_ok = !discard || (sealed != '0);

  // FORWARDING IN SPLIT MODE
  // A write is forwarded only while no local response waits, and answered locally only
  // while no forwarded write is owed a response, so responses of one ID stay in order.
  logic fwd_busy_q;  // forwarding of the head write has started
  logic aw_done_q;
  logic w_done_q;
  logic [FWD_W:0] fwd_cnt_q;
  logic fwd;
  logic fwd_aw;
  logic fwd_w;
  logic fwd_end;
  logic fwd_room;
  logic fwd_b;

  assign fwd_room = (fwd_cnt_q != (FWD_W + 1)'(FWD_MAX));
  assign fwd = cap_ready && (fwd_busy_q ||
      (split_mode && cap_legal && fwd_ok && !b_fifo_valid && fwd_room));
  assign split.awvalid = rst_n && fwd && !aw_done_q;
  assign split.wvalid = rst_n && fwd && !w_done_q;
  assign fwd_aw = aw_done_q || split.awready;
  assign fwd_w = w_done_q || split.wready;
  assign fwd_end = fwd && fwd_aw && fwd_w;

  assign split.awid = head_aw.id;
  assign split.awaddr = head_aw.addr;
  assign split.awlen = head_aw.len;
  assign split.awsize = head_aw.size;
  assign split.awburst = head_aw.burst;
  assign split.awlock = head_aw.lock;
  assign split.awcache = head_aw.cache;
  assign split.awprot = head_aw.prot;
  assign split.awqos = head_aw.qos;
  assign split.wdata = head_data;
  assign split.wstrb = head_strb;
  assign split.wlast = 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fwd_busy_q <= 1'b0;
      aw_done_q  <= 1'b0;
      w_done_q   <= 1'b0;
    end else if (fwd_end) begin
      fwd_busy_q <= 1'b0;
      aw_done_q  <= 1'b0;
      w_done_q   <= 1'b0;
    end else if (fwd) begin
      fwd_busy_q <= 1'b1;
      aw_done_q  <= fwd_aw;
      w_done_q   <= fwd_w;
    end
  end

  // LOCAL ANSWER
  assign local_end = cap_ready && !fwd && !fwd_busy_q && b_room && (fwd_cnt_q == '0) &&
      !(split_mode && cap_legal && fwd_ok);
  assign capture = fwd_end || local_end;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      discard_q <= 1'b0;
      sealed_q  <= '0;
    end else begin
      discard_q <= discard;
      if (!discard) sealed_q <= '0;
      else sealed_q <= sealed - 2'(capture && (sealed != '0));
    end
  end

  // RESPONSES
  assign split.bready = rst_n && !b_fifo_valid && axi.bready;
  assign fwd_b = split.bvalid && split.bready;

  assign axi.bvalid = rst_n && (b_fifo_valid || split.bvalid);
  assign axi.bid = b_fifo_valid ? b_id : (split.bvalid ? split.bid : '0);
  assign axi.bresp = (b_fifo_valid || !split.bvalid) ? RESP_OKAY : split.bresp;

  always_ff @(posedge clk) begin
    if (!rst_n) fwd_cnt_q <= '0;
    else fwd_cnt_q <= fwd_cnt_q + (FWD_W + 1)'(fwd_end) - (FWD_W + 1)'(fwd_b);
  end

  // OPEN WRITES
  // A write leaves the capture queues in the cycle it enters the forwarded count or the
  // local answers, so the terms overlap and leave no gap up to its B handshake.
  assign open = axi.awvalid || axi.wvalid || (aw_count != '0) || (w_count != '0) ||
      b_fifo_valid || (fwd_cnt_q != '0);

  assign pending = (aw_count != '0) || (w_count != '0);

endmodule
