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
    output logic            wr_idle,  // no accepted write address is waiting
    output logic            wr_clear  // every accepted write has entered the buffer by now
);

  localparam int unsigned AW_DEPTH = 2;  // AW or W may lead the other by two writes
  localparam int unsigned W_DEPTH = 2;
  localparam int unsigned B_DEPTH = 4;  // responses waiting for BREADY
  localparam int unsigned B_PTR_W = $clog2(B_DEPTH);
  localparam logic [1:0] RESP_OKAY = 2'b00;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [ADDR_W-1:0]   addr;
    logic [7:0]          len;
    logic [2:0]          size;
  } aw_beat_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } w_beat_t;

  function automatic logic [AXI_STRB_W-1:0] lane_strb(input logic [2:0] size,
                                                      input logic [2:0] offset);
    logic [AXI_STRB_W-1:0] base;
    case (size)
      3'd0:    base = 8'h01;
      3'd1:    base = 8'h03;
      default: base = 8'h0F;
    endcase
    return base << offset;
  endfunction

  function automatic logic aligned(input logic [2:0] size, input logic [1:0] offset);
    case (size)
      3'd0:    return 1'b1;
      3'd1:    return !offset[0];
      default: return offset == 2'b00;
    endcase
  endfunction

  // ADDRESS QUEUE
  aw_beat_t [AW_DEPTH-1:0] aw_mem;
  logic aw_wr_q;
  logic aw_rd_q;
  logic [1:0] aw_cnt_q;
  logic aw_push;
  logic aw_pop;
  aw_beat_t aw_in;
  aw_beat_t aw_head;

  // DATA QUEUE
  w_beat_t [W_DEPTH-1:0] w_mem;
  logic w_wr_q;
  logic w_rd_q;
  logic [1:0] w_cnt_q;
  logic w_push;
  logic w_pop;
  w_beat_t w_in;
  w_beat_t w_head;

  // BURST ASSEMBLY
  logic [7:0] beat_q;  // beats of the head write already taken
  w_beat_t first_q;  // first beat of a burst, kept until its last beat
  w_beat_t cap_beat;
  logic beats_ready;
  logic last_beat;
  logic drain;
  logic cap_ready;
  logic capture;
  logic cap_legal;
  logic cap_se;

  // RESPONSES
  logic [B_DEPTH-1:0][AXI_ID_W-1:0] b_mem;
  logic [B_PTR_W-1:0] b_wr_q;
  logic [B_PTR_W-1:0] b_rd_q;
  logic [B_PTR_W:0] b_cnt_q;
  logic b_room;
  logic b_fifo_valid;
  logic b_bypass;
  logic b_push;
  logic b_pop;

  assign aw_head = aw_mem[aw_rd_q];
  assign w_head  = w_mem[w_rd_q];

  always_comb begin
    aw_in.id   = axi.awid;
    aw_in.addr = axi.awaddr;
    aw_in.len  = axi.awlen;
    aw_in.size = axi.awsize;
    w_in.data  = axi.wdata;
    w_in.strb  = axi.wstrb;
    w_in.last  = axi.wlast;
  end

  // ASSEMBLY
  // A write completes on beat AWLEN + 1 whatever WLAST says, so a burst with a wrong WLAST
  // still keeps the following writes in step. Only the first beat is kept.
  assign beats_ready = (aw_cnt_q != '0) && (w_cnt_q != '0);
  assign last_beat = (beat_q == aw_head.len);
  assign drain = beats_ready && !last_beat;
  assign cap_beat = (beat_q == '0) ? w_head : first_q;
  assign b_room = (b_cnt_q != (B_PTR_W + 1)'(B_DEPTH));
  assign cap_ready = beats_ready && last_beat && b_room;
  assign capture = cap_ready && (rcv.discard || sbw.ready);

  assign cap_legal = (aw_head.len == '0) && (aw_head.size <= 3'd2) && aligned(
      aw_head.size, aw_head.addr[1:0]
  ) && (cap_beat.strb == lane_strb(
      aw_head.size, aw_head.addr[2:0]
  )) && cap_beat.last;

  hlsc_lead_port_region u_region (
      .region(cfg.cfg.region),
      .addr  (aw_head.addr),
      .hit   (cap_se)
  );

  // Writes are dropped while the cores halt for a rollback, so the store buffer never holds
  // up a halt. A capture offered in the cycle the halt starts is withdrawn.
  assign sbw.valid = rst_n && cap_ready && !rcv.discard;
  assign sbw.se = cap_se;

  always_comb begin
    sbw.wr.addr = aw_head.addr;
    sbw.wr.data = aw_head.addr[2] ? cap_beat.data[63:32] : cap_beat.data[31:0];
    sbw.wr.strb = aw_head.addr[2] ? cap_beat.strb[7:4] : cap_beat.strb[3:0];
    sbw.wr.bad  = !cap_legal;
  end

  // HANDSHAKES
  assign aw_pop = capture;
  assign w_pop = drain || capture;
  assign axi.awready = rst_n && ((aw_cnt_q != 2'(AW_DEPTH)) || aw_pop);
  assign axi.wready = rst_n && ((w_cnt_q != 2'(W_DEPTH)) || w_pop);
  assign aw_push = axi.awvalid && axi.awready;
  assign w_push = axi.wvalid && axi.wready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_wr_q  <= 1'b0;
      aw_rd_q  <= 1'b0;
      aw_cnt_q <= '0;
      w_wr_q   <= 1'b0;
      w_rd_q   <= 1'b0;
      w_cnt_q  <= '0;
      beat_q   <= '0;
    end else begin
      if (aw_push) aw_wr_q <= !aw_wr_q;
      if (aw_pop) aw_rd_q <= !aw_rd_q;
      aw_cnt_q <= aw_cnt_q + 2'(aw_push) - 2'(aw_pop);
      if (w_push) w_wr_q <= !w_wr_q;
      if (w_pop) w_rd_q <= !w_rd_q;
      w_cnt_q <= w_cnt_q + 2'(w_push) - 2'(w_pop);
      if (capture) beat_q <= '0;
      else if (drain) beat_q <= beat_q + 8'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_push) aw_mem[aw_wr_q] <= aw_in;
    if (w_push) w_mem[w_wr_q] <= w_in;
    if (drain && (beat_q == '0)) first_q <= w_head;
  end

  // WRITE RESPONSE
  // The response of a capture is offered in the same cycle when nothing older waits, so a
  // write is answered in the cycle after it completes.
  assign b_fifo_valid = (b_cnt_q != '0);
  assign b_bypass = capture && !b_fifo_valid;
  assign b_pop = b_fifo_valid && axi.bready;
  assign b_push = capture && !(b_bypass && axi.bready);

  assign axi.bvalid = rst_n && (b_fifo_valid || b_bypass);
  assign axi.bid = b_fifo_valid ? b_mem[b_rd_q] : (b_bypass ? aw_head.id : '0);
  assign axi.bresp = RESP_OKAY;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_wr_q  <= '0;
      b_rd_q  <= '0;
      b_cnt_q <= '0;
    end else begin
      if (b_push) b_wr_q <= b_wr_q + 1'b1;
      if (b_pop) b_rd_q <= b_rd_q + 1'b1;
      b_cnt_q <= b_cnt_q + (B_PTR_W + 1)'(b_push) - (B_PTR_W + 1)'(b_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (b_push) b_mem[b_wr_q] <= aw_head.id;
  end

  // ORDER AGAINST READS
  assign wr_idle  = (aw_cnt_q == '0);
  assign wr_clear = wr_idle || ((aw_cnt_q == 2'd1) && capture && !rcv.discard);

endmodule
