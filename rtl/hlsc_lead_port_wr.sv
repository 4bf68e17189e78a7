// Lead write capture into the store buffer, answered OKAY in order.
module hlsc_lead_port_wr
  import hlsc_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
           hlsc_cfg_if.unit cfg,
           hlsc_rcv_if.unit rcv,
           hlsc_axi_if.slv  axi,
           hlsc_sbw_if.port sbw,
    output logic            wr_idle,   // no accepted write address is waiting
    output logic            wr_clear,  // every accepted write has entered the buffer by now
    output logic            w_ahead    // an accepted W beat waits for its AW
);

  localparam logic [1:0] RESP_OKAY = 2'b00;

  // CAPTURE
  logic head_done;
  logic head_legal;
  logic [AXI_DATA_W-1:0] head_data;
  logic [AXI_STRB_W-1:0] head_strb;
  logic [1:0] aw_count;
  logic cap_ready;
  logic capture;
  logic cap_se;
  logic b_room;
  logic b_fifo_valid;
  logic [AXI_ID_W-1:0] b_id;
  logic b_bypass;
  logic b_push;

  logic [1:0] w_count;

  // The store buffer keeps no AW attributes, because released stores carry fixed ones. The
  // legality flag already covers length and size, and only the trailing side counts complete
  // writes.
  // verilator lint_off UNUSEDSIGNAL
  hlsc_aw_t head_aw;
  logic [1:0] done_count;
  // verilator lint_on UNUSEDSIGNAL

  hlsc_wr_capture u_capture (
      .clk       (clk),
      .rst_n     (rst_n),
      .axi       (axi),
      .capture   (capture),
      .head_done (head_done),
      .head_legal(head_legal),
      .head_aw   (head_aw),
      .head_data (head_data),
      .head_strb (head_strb),
      .aw_count  (aw_count),
      .w_count   (w_count),
      .done_count(done_count),
      .resp_push (b_push),
      .resp_room (b_room),
      .resp_valid(b_fifo_valid),
      .resp_id   (b_id)
  );

  assign cap_ready = head_done && b_room;
  assign capture   = cap_ready && (rcv.discard || sbw.ready);

  hlsc_lead_port_region u_region (
      .region(cfg.cfg.region),
      .addr  (head_aw.addr),
      .hit   (cap_se)
  );

  // Writes are dropped while the cores halt for a rollback, so the store buffer never holds
  // up a halt. A capture offered in the cycle the halt starts is withdrawn.
  assign sbw.valid = rst_n && cap_ready && !rcv.discard;
  assign sbw.se = cap_se;

  always_comb begin
    sbw.wr.addr = head_aw.addr;
    sbw.wr.data = head_aw.addr[2] ? head_data[63:32] : head_data[31:0];
    sbw.wr.strb = head_aw.addr[2] ? head_strb[7:4] : head_strb[3:0];
    sbw.wr.bad  = !head_legal;
  end

  // WRITE RESPONSE
  // The response of a capture is offered in the same cycle when nothing older waits, so a
  // write is answered in the cycle after it completes.
  assign b_bypass = capture && !b_fifo_valid;
  assign b_push = capture && !(b_bypass && axi.bready);

  assign axi.bvalid = rst_n && (b_fifo_valid || b_bypass);
  assign axi.bid = b_fifo_valid ? b_id : (b_bypass ? head_aw.id : '0);
  assign axi.bresp = RESP_OKAY;

  // ORDER AGAINST READS
  assign wr_idle = (aw_count == '0);
  assign wr_clear = wr_idle || ((aw_count == 2'd1) && capture && !rcv.discard);

  // With one address in, a second W beat belongs to the next write once the head is at its
  // last beat.
  assign w_ahead = ((aw_count == '0) && (w_count != '0)) ||
      ((aw_count == 2'd1) && (w_count == 2'd2) && head_done);

endmodule
