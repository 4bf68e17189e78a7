// AXI4 master towards the interconnect for lead reads, released writes and split-mode trailing traffic.
module hlsc_axi_mux
  import hlsc_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
          hlsc_cfg_if.unit cfg,
          hlsc_rd_if.slv   rd,
          hlsc_wr_if.slv   wr,
          hlsc_axi_if.slv  split,
          hlsc_mem_if.mst  mem
);

  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] CACHE_LEAD = 4'b0000;
  localparam logic [2:0] PROT_LEAD = 3'b001;  // privileged data access
  localparam int unsigned ORDER_DEPTH = 4;  // write bursts granted and not yet fully sent
  localparam int unsigned ORDER_PTR_W = 2;

  typedef struct packed {
    logic [AXI_MID_W-1:0] id;
    logic [ADDR_W-1:0]    addr;
    logic [7:0]           len;
    logic [2:0]           size;
    logic [1:0]           burst;
    logic                 lock;
    logic [3:0]           cache;
    logic [2:0]           prot;
    logic [3:0]           qos;
  } addr_beat_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
    logic                  trail;
  } wdata_beat_t;

  typedef struct packed {
    logic [AXI_MID_W-1:0] id;
    logic [1:0]           resp;
  } bresp_beat_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [1:0]            resp;
  } lead_rdata_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_DATA_W-1:0] data;
    logic [1:0]            resp;
    logic                  last;
  } trail_rdata_t;

  // Order of granted writes, with the single lead beat carried along
  typedef struct packed {
    logic                  trail;
    logic [7:0]            len;
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
  } order_t;

  logic split_mode;

  assign split_mode = (cfg.cfg.mode == MODE_SPLIT);

  // READ ADDRESS
  logic ar_lead_req;
  logic ar_trail_req;
  logic ar_pick_trail;
  logic ar_grant_lead;
  logic ar_grant_trail;
  logic ar_prefer_trail_q;
  logic ar_in_ready;
  logic ar_out_free;
  logic ar_out_valid;
  addr_beat_t ar_in;
  addr_beat_t ar_out;

  // A trailing read waits until every trailing write granted before it has its AW and last
  // W beat on the master, so the interconnect never sees the read first.
  logic trail_wr_ahead;

  assign ar_lead_req = rd.ar_valid;
  assign ar_trail_req = split.arvalid && split_mode && !trail_wr_ahead;
  assign ar_pick_trail = ar_trail_req && (!ar_lead_req || ar_prefer_trail_q);

  // A lead read is taken only when it goes straight to the output register, so it is on the
  // master in the next cycle and never waits here past the start of a halt. This is the one
  // path from an interconnect ready into the lead port.
  assign ar_out_free = !ar_out_valid || mem.arready;
  assign ar_grant_lead = ar_in_ready && ar_out_free && ar_lead_req && !ar_pick_trail;
  assign ar_grant_trail = ar_in_ready && ar_pick_trail;

  always_ff @(posedge clk) begin
    if (!rst_n) ar_prefer_trail_q <= 1'b0;
    else if (ar_grant_lead) ar_prefer_trail_q <= 1'b1;
    else if (ar_grant_trail) ar_prefer_trail_q <= 1'b0;
  end

  always_comb begin
    if (ar_pick_trail) begin
      ar_in.id    = {1'b1, split.arid};
      ar_in.addr  = split.araddr;
      ar_in.len   = split.arlen;
      ar_in.size  = split.arsize;
      ar_in.burst = split.arburst;
      ar_in.lock  = split.arlock;
      ar_in.cache = split.arcache;
      ar_in.prot  = split.arprot;
      ar_in.qos   = split.arqos;
    end else begin
      ar_in.id    = '0;
      ar_in.addr  = rd.ar_addr;
      ar_in.len   = '0;
      ar_in.size  = rd.ar_size;
      ar_in.burst = BURST_INCR;
      ar_in.lock  = 1'b0;
      ar_in.cache = CACHE_LEAD;
      ar_in.prot  = PROT_LEAD;
      ar_in.qos   = '0;
    end
  end

  assign rd.ar_ready   = ar_grant_lead;
  assign split.arready = ar_grant_trail;

  hlsc_axi_mux_skid #(
      .WIDTH($bits(addr_beat_t))
  ) u_ar_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ar_grant_lead || ar_grant_trail),
      .in_ready (ar_in_ready),
      .in_data  (ar_in),
      .out_valid(ar_out_valid),
      .out_ready(mem.arready),
      .out_data (ar_out)
  );

  assign mem.arvalid = ar_out_valid;
  assign mem.arid    = ar_out.id;
  assign mem.araddr  = ar_out.addr;
  assign mem.arlen   = ar_out.len;
  assign mem.arsize  = ar_out.size;
  assign mem.arburst = ar_out.burst;
  assign mem.arlock  = ar_out.lock;
  assign mem.arcache = ar_out.cache;
  assign mem.arprot  = ar_out.prot;
  assign mem.arqos   = ar_out.qos;

  // WRITE ADDRESS
  logic aw_lead_req;
  logic aw_trail_req;
  logic aw_pick_trail;
  logic aw_grant_lead;
  logic aw_grant_trail;
  logic aw_prefer_trail_q;
  logic aw_in_ready;
  logic aw_out_valid;
  logic order_room;
  addr_beat_t aw_in;
  addr_beat_t aw_out;

  assign aw_lead_req = wr.req_valid && order_room;
  assign aw_trail_req = split.awvalid && split_mode && order_room;
  assign aw_pick_trail = aw_trail_req && (!aw_lead_req || aw_prefer_trail_q);
  assign aw_grant_lead = aw_in_ready && aw_lead_req && !aw_pick_trail;
  assign aw_grant_trail = aw_in_ready && aw_pick_trail;

  always_ff @(posedge clk) begin
    if (!rst_n) aw_prefer_trail_q <= 1'b0;
    else if (aw_grant_lead) aw_prefer_trail_q <= 1'b1;
    else if (aw_grant_trail) aw_prefer_trail_q <= 1'b0;
  end

  always_comb begin
    if (aw_pick_trail) begin
      aw_in.id    = {1'b1, split.awid};
      aw_in.addr  = split.awaddr;
      aw_in.len   = split.awlen;
      aw_in.size  = split.awsize;
      aw_in.burst = split.awburst;
      aw_in.lock  = split.awlock;
      aw_in.cache = split.awcache;
      aw_in.prot  = split.awprot;
      aw_in.qos   = split.awqos;
    end else begin
      aw_in.id    = '0;
      aw_in.addr  = wr.req_addr;
      aw_in.len   = '0;
      aw_in.size  = wr.req_size;
      aw_in.burst = BURST_INCR;
      aw_in.lock  = 1'b0;
      aw_in.cache = CACHE_LEAD;
      aw_in.prot  = PROT_LEAD;
      aw_in.qos   = '0;
    end
  end

  assign wr.req_ready  = aw_grant_lead;
  assign split.awready = aw_grant_trail;

  hlsc_axi_mux_skid #(
      .WIDTH($bits(addr_beat_t))
  ) u_aw_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_grant_lead || aw_grant_trail),
      .in_ready (aw_in_ready),
      .in_data  (aw_in),
      .out_valid(aw_out_valid),
      .out_ready(mem.awready),
      .out_data (aw_out)
  );

  assign mem.awvalid = aw_out_valid;
  assign mem.awid    = aw_out.id;
  assign mem.awaddr  = aw_out.addr;
  assign mem.awlen   = aw_out.len;
  assign mem.awsize  = aw_out.size;
  assign mem.awburst = aw_out.burst;
  assign mem.awlock  = aw_out.lock;
  assign mem.awcache = aw_out.cache;
  assign mem.awprot  = aw_out.prot;
  assign mem.awqos   = aw_out.qos;

  // WRITE ORDER
  order_t [ORDER_DEPTH-1:0] order_q;
  logic [ORDER_PTR_W-1:0] order_wr_q;
  logic [ORDER_PTR_W-1:0] order_rd_q;
  logic [ORDER_PTR_W:0] order_cnt_q;
  logic order_push;
  logic order_pop;
  order_t order_in;
  order_t order_head;

  assign order_room = (order_cnt_q != (ORDER_PTR_W + 1)'(ORDER_DEPTH));
  assign order_push = aw_grant_lead || aw_grant_trail;
  assign order_head = order_q[order_rd_q];

  always_comb begin
    order_in.trail = aw_pick_trail;
    order_in.len   = aw_in.len;
    order_in.data  = wr.req_data;
    order_in.strb  = wr.req_strb;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_wr_q  <= '0;
      order_rd_q  <= '0;
      order_cnt_q <= '0;
    end else begin
      if (order_push) order_wr_q <= order_wr_q + 1'b1;
      if (order_pop) order_rd_q <= order_rd_q + 1'b1;
      order_cnt_q <= order_cnt_q + (ORDER_PTR_W + 1)'(order_push) - (ORDER_PTR_W + 1)'(order_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (order_push) order_q[order_wr_q] <= order_in;
  end

  // WRITE DATA
  // Beats follow the granted write addresses in order. A trailing burst ends on the beat count
  // from its AWLEN, so the interconnect sees a WLAST that agrees with the address.
  // verilator lint_off UNUSEDSIGNAL
  logic trail_wlast_unused;
  // verilator lint_on UNUSEDSIGNAL
  logic w_head_valid;
  logic w_from_lead;
  logic w_from_trail;
  logic w_in_valid;
  logic w_in_ready;
  logic w_push;
  logic w_last;
  logic w_out_valid;
  logic [7:0] w_beat_q;
  wdata_beat_t w_in;
  wdata_beat_t w_out;

  assign w_head_valid = (order_cnt_q != '0);
  assign w_from_lead = w_head_valid && !order_head.trail;
  assign w_from_trail = w_head_valid && order_head.trail;
  assign w_last = w_from_lead || (w_beat_q == order_head.len);
  assign w_in_valid = w_from_lead || (w_from_trail && split.wvalid);
  assign w_push = w_in_valid && w_in_ready;
  assign order_pop = w_push && w_last;

  always_comb begin
    if (w_from_trail) begin
      w_in.data = split.wdata;
      w_in.strb = split.wstrb;
    end else begin
      w_in.data = order_head.data;
      w_in.strb = order_head.strb;
    end
    w_in.last  = w_last;
    w_in.trail = w_from_trail;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) w_beat_q <= '0;
    else if (order_pop) w_beat_q <= '0;
    else if (w_push) w_beat_q <= w_beat_q + 1'b1;
  end

  assign split.wready = w_from_trail && w_in_ready;
  assign trail_wlast_unused = split.wlast;

  hlsc_axi_mux_skid #(
      .WIDTH($bits(wdata_beat_t))
  ) u_w_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (w_in_valid),
      .in_ready (w_in_ready),
      .in_data  (w_in),
      .out_valid(w_out_valid),
      .out_ready(mem.wready),
      .out_data (w_out)
  );

  assign mem.wvalid = w_out_valid;
  assign mem.wdata  = w_out.data;
  assign mem.wstrb  = w_out.strb;
  assign mem.wlast  = w_out.last;

  // TRAILING WRITES NOT YET ON THE MASTER
  logic [3:0] trail_aw_wait_q;  // granted, AW not taken by the interconnect
  logic [3:0] trail_w_wait_q;  // granted, last W beat not taken by the interconnect

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      trail_aw_wait_q <= '0;
      trail_w_wait_q  <= '0;
    end else begin
      trail_aw_wait_q <= trail_aw_wait_q + 4'(aw_grant_trail) -
          4'(mem.awvalid && mem.awready && mem.awid[AXI_MID_W-1]);
      trail_w_wait_q <= trail_w_wait_q + 4'(aw_grant_trail) -
          4'(mem.wvalid && mem.wready && w_out.last && w_out.trail);
    end
  end

  assign trail_wr_ahead = (trail_aw_wait_q != '0) || (trail_w_wait_q != '0);

  // WRITE RESPONSE
  // The store buffer takes a lead response in every cycle, so a register is enough on the
  // lead side. Trailing responses wait in their own skid buffer, so one held by the trailing
  // core never delays a lead response.
  logic b_fire;
  logic b_from_trail;
  logic b_trail_in_ready;
  logic b_lead_valid_q;
  logic [1:0] b_lead_resp_q;
  bresp_beat_t b_in;
  bresp_beat_t b_out;

  assign mem.bready = b_trail_in_ready;
  assign b_fire = mem.bvalid && mem.bready;
  assign b_from_trail = mem.bid[AXI_MID_W-1];
  assign b_in.id = mem.bid;
  assign b_in.resp = mem.bresp;

  always_ff @(posedge clk) begin
    if (!rst_n) b_lead_valid_q <= 1'b0;
    else b_lead_valid_q <= b_fire && !b_from_trail;
  end

  always_ff @(posedge clk) begin
    if (b_fire && !b_from_trail) b_lead_resp_q <= mem.bresp;
  end

  hlsc_axi_mux_skid #(
      .WIDTH($bits(bresp_beat_t))
  ) u_b_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (b_fire && b_from_trail),
      .in_ready (b_trail_in_ready),
      .in_data  (b_in),
      .out_valid(split.bvalid),
      .out_ready(split.bready),
      .out_data (b_out)
  );

  assign wr.rsp_valid = rst_n && b_lead_valid_q;
  assign wr.rsp_resp  = b_lead_resp_q;
  assign split.bid    = b_out.id[AXI_ID_W-1:0];
  assign split.bresp  = b_out.resp;

  // READ DATA
  // Lead and trailing beats wait in separate skid buffers, so a trailing beat held by the
  // trailing core never delays a lead beat that the master has already taken. RREADY comes
  // from both buffers' flops and falls only when one of them is full.
  logic r_from_trail;
  logic r_fire;
  logic r_bypass;
  logic r_lead_in_ready;
  logic r_lead_out_valid;
  logic r_trail_in_ready;
  logic r_trail_out_valid;
  lead_rdata_t r_lead_in;
  lead_rdata_t r_lead_out;
  trail_rdata_t r_trail_in;
  trail_rdata_t r_trail_out;

  assign mem.rready = r_lead_in_ready && r_trail_in_ready;
  assign r_from_trail = mem.rid[AXI_MID_W-1];
  assign r_fire = mem.rvalid && mem.rready;

  assign r_lead_in.data = mem.rdata;
  assign r_lead_in.resp = mem.rresp;
  assign r_trail_in.id = mem.rid[AXI_ID_W-1:0];
  assign r_trail_in.data = mem.rdata;
  assign r_trail_in.resp = mem.rresp;
  assign r_trail_in.last = mem.rlast;

  // A lead beat passes straight to the lead port when nothing waits in its skid buffer, so
  // the read path adds one cycle here instead of two. The lead port registers it.
  assign r_bypass = r_fire && !r_from_trail && !r_lead_out_valid && rd.r_ready;

  hlsc_axi_mux_skid #(
      .WIDTH($bits(lead_rdata_t))
  ) u_r_lead_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (r_fire && !r_from_trail && !r_bypass),
      .in_ready (r_lead_in_ready),
      .in_data  (r_lead_in),
      .out_valid(r_lead_out_valid),
      .out_ready(rd.r_ready),
      .out_data (r_lead_out)
  );

  hlsc_axi_mux_skid #(
      .WIDTH($bits(trail_rdata_t))
  ) u_r_trail_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (r_fire && r_from_trail),
      .in_ready (r_trail_in_ready),
      .in_data  (r_trail_in),
      .out_valid(r_trail_out_valid),
      .out_ready(split.rready),
      .out_data (r_trail_out)
  );

  assign rd.r_valid   = r_bypass || r_lead_out_valid;
  assign rd.r_data    = r_bypass ? mem.rdata : r_lead_out.data;
  assign rd.r_resp    = r_bypass ? mem.rresp : r_lead_out.resp;
  assign split.rvalid = r_trail_out_valid;
  assign split.rid    = r_trail_out.id;
  assign split.rdata  = r_trail_out.data;
  assign split.rresp  = r_trail_out.resp;
  assign split.rlast  = r_trail_out.last;

endmodule
