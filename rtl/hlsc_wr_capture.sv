// Write capture of a core-side AXI slave: AW and W queues, burst drain and local answers.
module hlsc_wr_capture
  import hlsc_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
           hlsc_axi_if.slv                  axi,
    input  logic                            capture,     // the head write leaves
    output logic                            head_done,   // AW and all W beats are in
    output logic                            head_legal,
    output hlsc_aw_t                        head_aw,
    output logic           [AXI_DATA_W-1:0] head_data,
    output logic           [AXI_STRB_W-1:0] head_strb,
    output logic           [           1:0] aw_count,    // write addresses waiting
    output logic           [           1:0] w_count,     // write data beats waiting
    output logic           [           1:0] done_count,  // complete writes waiting
    input  logic                            resp_push,   // the head write leaves, answered later
    output logic                            resp_room,
    output logic                            resp_valid,  // a local answer waits for BREADY
    output logic           [  AXI_ID_W-1:0] resp_id
);

  localparam int unsigned AW_DEPTH = 2;  // AW or W may lead the other by two writes
  localparam int unsigned W_DEPTH = 2;
  localparam int unsigned B_DEPTH = 4;  // local answers waiting for BREADY
  localparam int unsigned B_PTR_W = $clog2(B_DEPTH);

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
  hlsc_aw_t [AW_DEPTH-1:0] aw_mem;
  logic aw_wr_q;
  logic aw_rd_q;
  logic [1:0] aw_cnt_q;
  logic aw_push;
  logic aw_pop;
  hlsc_aw_t aw_in;
  hlsc_aw_t aw_head;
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
  // A write completes on beat AWLEN + 1 whatever WLAST says, so a burst with a wrong WLAST
  // still keeps the following writes in step. Only the first beat is kept.
  logic [7:0] beat_q;  // beats of the head write already taken
  w_beat_t first_q;  // first beat of a burst, kept until its last beat
  w_beat_t cap_beat;
  logic beats_ready;
  logic last_beat;
  logic drain;

  assign beats_ready = (aw_cnt_q != '0) && (w_cnt_q != '0);
  assign last_beat = (beat_q == aw_head.len);
  assign drain = beats_ready && !last_beat;
  assign cap_beat = (beat_q == '0) ? w_head : first_q;

  assign head_done = beats_ready && last_beat;
  assign head_legal = (aw_head.len == '0) && (aw_head.size <= 3'd2) && aligned(
      aw_head.size, aw_head.addr[1:0]
  ) && (cap_beat.strb == lane_strb(
      aw_head.size, aw_head.addr[2:0]
  )) && cap_beat.last;

  assign head_aw = aw_head;
  assign head_data = cap_beat.data;
  assign head_strb = cap_beat.strb;
  assign aw_count = aw_cnt_q;
  assign w_count = w_cnt_q;

  // The second write is complete when the head is at its last beat and the other W entry
  // holds the single beat of the next write.
  logic next_done;

  assign next_done = head_done && (aw_cnt_q == 2'd2) && (w_cnt_q == 2'd2) &&
      (aw_mem[!aw_rd_q].len == '0);
  assign done_count = 2'(head_done) + 2'(next_done);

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

  // LOCAL RESPONSES
  logic [B_DEPTH-1:0][AXI_ID_W-1:0] b_mem;
  logic [B_PTR_W-1:0] b_wr_q;
  logic [B_PTR_W-1:0] b_rd_q;
  logic [B_PTR_W:0] b_cnt_q;
  logic b_pop;

  assign resp_room = (b_cnt_q != (B_PTR_W + 1)'(B_DEPTH));
  assign resp_valid = (b_cnt_q != '0);
  assign resp_id = b_mem[b_rd_q];
  assign b_pop = resp_valid && axi.bready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_wr_q  <= '0;
      b_rd_q  <= '0;
      b_cnt_q <= '0;
    end else begin
      if (resp_push) b_wr_q <= b_wr_q + 1'b1;
      if (b_pop) b_rd_q <= b_rd_q + 1'b1;
      b_cnt_q <= b_cnt_q + (B_PTR_W + 1)'(resp_push) - (B_PTR_W + 1)'(b_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (resp_push) b_mem[b_wr_q] <= aw_head.id;
  end

endmodule
