// Trailing writes: dropped and answered OKAY in lockstep, forwarded in split mode.
module hlsc_load_repl_wr
  import hlsc_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input logic           split_mode,
    input logic           discard,
          hlsc_axi_if.slv axi,
          hlsc_axi_if.mst split
);

  localparam int unsigned AW_DEPTH = 2;
  localparam int unsigned W_DEPTH = 2;
  localparam int unsigned B_DEPTH = 4;
  localparam int unsigned B_PTR_W = $clog2(B_DEPTH);
  localparam int unsigned FWD_MAX = 8;  // forwarded writes still owed a response
  localparam int unsigned FWD_W = $clog2(FWD_MAX);
  localparam logic [1:0] RESP_OKAY = 2'b00;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [ADDR_W-1:0]   addr;
    logic [7:0]          len;
    logic [2:0]          size;
    logic [1:0]          burst;
    logic                lock;
    logic [3:0]          cache;
    logic [2:0]          prot;
    logic [3:0]          qos;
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

  // ADDRESS AND DATA QUEUES
  aw_beat_t [AW_DEPTH-1:0] aw_mem;
  logic aw_wr_q;
  logic aw_rd_q;
  logic [1:0] aw_cnt_q;
  logic aw_push;
  logic aw_pop;
  aw_beat_t aw_in;
  aw_beat_t aw_head;
  w_beat_t [W_DEPTH-1:0] w_mem;
  logic w_wr_q;
  logic w_rd_q;
  logic [1:0] w_cnt_q;
  logic w_push;
  logic w_pop;
  w_beat_t w_in;
  w_beat_t w_head;

  always_comb begin
    aw_in.id    = axi.awid;
    aw_in.addr  = axi.awaddr;
    aw_in.len   = axi.awlen;
    aw_in.size  = axi.awsize;
    aw_in.burst = axi.awburst;
    aw_in.lock  = axi.awlock;
    aw_in.cache = axi.awcache;
    aw_in.prot  = axi.awprot;
    aw_in.qos   = axi.awqos;
    w_in.data   = axi.wdata;
    w_in.strb   = axi.wstrb;
    w_in.last   = axi.wlast;
  end

  assign aw_head = aw_mem[aw_rd_q];
  assign w_head  = w_mem[w_rd_q];

  // BURST ASSEMBLY
  logic [7:0] beat_q;
  w_beat_t first_q;
  w_beat_t cap_beat;
  logic beats_ready;
  logic last_beat;
  logic drain;
  logic cap_ready;
  logic cap_legal;

  assign beats_ready = (aw_cnt_q != '0) && (w_cnt_q != '0);
  assign last_beat = (beat_q == aw_head.len);
  assign drain = beats_ready && !last_beat;
  assign cap_ready = beats_ready && last_beat;
  assign cap_beat = (beat_q == '0) ? w_head : first_q;
  assign cap_legal = (aw_head.len == '0) && (aw_head.size <= 3'd2) && aligned(
      aw_head.size, aw_head.addr[1:0]
  ) && (cap_beat.strb == lane_strb(
      aw_head.size, aw_head.addr[2:0]
  )) && cap_beat.last;

  // FORWARDING IN SPLIT MODE
  // A write is forwarded only while no local response waits, and answered locally only
  // while no forwarded write is owed a response, so responses of one ID stay in order.
  logic fwd_busy_q;  // forwarding of the head write has started
  logic aw_done_q;
  logic w_done_q;
  logic [FWD_W:0] fwd_cnt_q;
  logic b_fifo_valid;
  logic fwd;
  logic fwd_aw;
  logic fwd_w;
  logic fwd_end;
  logic local_end;
  logic capture;
  logic b_room;
  logic fwd_room;
  logic [B_DEPTH-1:0][AXI_ID_W-1:0] b_mem;
  logic [B_PTR_W-1:0] b_wr_q;
  logic [B_PTR_W-1:0] b_rd_q;
  logic [B_PTR_W:0] b_cnt_q;
  logic b_pop;
  logic fwd_b;

  assign fwd_room = (fwd_cnt_q != (FWD_W + 1)'(FWD_MAX));
  assign fwd = cap_ready && (fwd_busy_q ||
      (split_mode && cap_legal && !discard && !b_fifo_valid && fwd_room));
  assign split.awvalid = rst_n && fwd && !aw_done_q;
  assign split.wvalid = rst_n && fwd && !w_done_q;
  assign fwd_aw = aw_done_q || split.awready;
  assign fwd_w = w_done_q || split.wready;
  assign fwd_end = fwd && fwd_aw && fwd_w;

  assign split.awid = aw_head.id;
  assign split.awaddr = aw_head.addr;
  assign split.awlen = aw_head.len;
  assign split.awsize = aw_head.size;
  assign split.awburst = aw_head.burst;
  assign split.awlock = aw_head.lock;
  assign split.awcache = aw_head.cache;
  assign split.awprot = aw_head.prot;
  assign split.awqos = aw_head.qos;
  assign split.wdata = cap_beat.data;
  assign split.wstrb = cap_beat.strb;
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
  assign b_room = (b_cnt_q != (B_PTR_W + 1)'(B_DEPTH));
  assign local_end = cap_ready && !fwd && !fwd_busy_q && b_room && (fwd_cnt_q == '0) &&
      !(split_mode && cap_legal && !discard);
  assign capture = fwd_end || local_end;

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

  // RESPONSES
  assign b_fifo_valid = (b_cnt_q != '0);
  assign b_pop = b_fifo_valid && axi.bready;
  assign split.bready = rst_n && !b_fifo_valid && axi.bready;
  assign fwd_b = split.bvalid && split.bready;

  assign axi.bvalid = rst_n && (b_fifo_valid || split.bvalid);
  assign axi.bid = b_fifo_valid ? b_mem[b_rd_q] : (split.bvalid ? split.bid : '0);
  assign axi.bresp = (b_fifo_valid || !split.bvalid) ? RESP_OKAY : split.bresp;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_wr_q    <= '0;
      b_rd_q    <= '0;
      b_cnt_q   <= '0;
      fwd_cnt_q <= '0;
    end else begin
      if (local_end) b_wr_q <= b_wr_q + 1'b1;
      if (b_pop) b_rd_q <= b_rd_q + 1'b1;
      b_cnt_q   <= b_cnt_q + (B_PTR_W + 1)'(local_end) - (B_PTR_W + 1)'(b_pop);
      fwd_cnt_q <= fwd_cnt_q + (FWD_W + 1)'(fwd_end) - (FWD_W + 1)'(fwd_b);
    end
  end

  always_ff @(posedge clk) begin
    if (local_end) b_mem[b_wr_q] <= aw_head.id;
  end

endmodule
