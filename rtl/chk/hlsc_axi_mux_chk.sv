// Assertions on the interconnect port: handshakes, arbitration, write-data order and response routing.
module hlsc_axi_mux_chk
  import hlsc_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input mode_e                  mode,
    // lead reads
    input logic                   rd_ar_valid,
    input logic                   rd_ar_ready,
    input logic  [    ADDR_W-1:0] rd_ar_addr,
    input logic  [           2:0] rd_ar_size,
    input logic                   rd_r_valid,
    input logic                   rd_r_ready,
    input logic  [AXI_DATA_W-1:0] rd_r_data,
    input logic  [           1:0] rd_r_resp,
    // released writes
    input logic                   wr_req_valid,
    input logic                   wr_req_ready,
    input logic  [    ADDR_W-1:0] wr_req_addr,
    input logic  [           2:0] wr_req_size,
    input logic  [AXI_DATA_W-1:0] wr_req_data,
    input logic  [AXI_STRB_W-1:0] wr_req_strb,
    input logic                   wr_rsp_valid,
    input logic  [           1:0] wr_rsp_resp,
    // trailing core
    input logic                   split_awvalid,
    input logic                   split_awready,
    input logic  [  AXI_ID_W-1:0] split_awid,
    input logic  [    ADDR_W-1:0] split_awaddr,
    input logic  [           7:0] split_awlen,
    input logic  [           2:0] split_awsize,
    input logic  [           1:0] split_awburst,
    input logic                   split_awlock,
    input logic  [           3:0] split_awcache,
    input logic  [           2:0] split_awprot,
    input logic  [           3:0] split_awqos,
    input logic                   split_wvalid,
    input logic                   split_wready,
    input logic  [AXI_DATA_W-1:0] split_wdata,
    input logic  [AXI_STRB_W-1:0] split_wstrb,
    input logic                   split_wlast,
    input logic                   split_bvalid,
    input logic                   split_bready,
    input logic  [  AXI_ID_W-1:0] split_bid,
    input logic  [           1:0] split_bresp,
    input logic                   split_arvalid,
    input logic                   split_arready,
    input logic  [  AXI_ID_W-1:0] split_arid,
    input logic  [    ADDR_W-1:0] split_araddr,
    input logic  [           7:0] split_arlen,
    input logic  [           2:0] split_arsize,
    input logic  [           1:0] split_arburst,
    input logic                   split_arlock,
    input logic  [           3:0] split_arcache,
    input logic  [           2:0] split_arprot,
    input logic  [           3:0] split_arqos,
    input logic                   split_rvalid,
    input logic                   split_rready,
    input logic  [  AXI_ID_W-1:0] split_rid,
    input logic  [AXI_DATA_W-1:0] split_rdata,
    input logic  [           1:0] split_rresp,
    input logic                   split_rlast,
    // interconnect
    input logic  [ AXI_MID_W-1:0] mem_awid,
    input logic  [    ADDR_W-1:0] mem_awaddr,
    input logic  [           7:0] mem_awlen,
    input logic  [           2:0] mem_awsize,
    input logic  [           1:0] mem_awburst,
    input logic                   mem_awlock,
    input logic  [           3:0] mem_awcache,
    input logic  [           2:0] mem_awprot,
    input logic  [           3:0] mem_awqos,
    input logic                   mem_awvalid,
    input logic                   mem_awready,
    input logic  [AXI_DATA_W-1:0] mem_wdata,
    input logic  [AXI_STRB_W-1:0] mem_wstrb,
    input logic                   mem_wlast,
    input logic                   mem_wvalid,
    input logic                   mem_wready,
    input logic  [ AXI_MID_W-1:0] mem_bid,
    input logic  [           1:0] mem_bresp,
    input logic                   mem_bvalid,
    input logic                   mem_bready,
    input logic  [ AXI_MID_W-1:0] mem_arid,
    input logic  [    ADDR_W-1:0] mem_araddr,
    input logic  [           7:0] mem_arlen,
    input logic  [           2:0] mem_arsize,
    input logic  [           1:0] mem_arburst,
    input logic                   mem_arlock,
    input logic  [           3:0] mem_arcache,
    input logic  [           2:0] mem_arprot,
    input logic  [           3:0] mem_arqos,
    input logic                   mem_arvalid,
    input logic                   mem_arready,
    input logic  [ AXI_MID_W-1:0] mem_rid,
    input logic  [AXI_DATA_W-1:0] mem_rdata,
    input logic  [           1:0] mem_rresp,
    input logic                   mem_rlast,
    input logic                   mem_rvalid,
    input logic                   mem_rready
);

  localparam int unsigned SOURCE = AXI_MID_W - 1;

  typedef struct {
    logic                  trail;
    logic [7:0]            len;
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
  } granted_t;

  // Address beat as it must appear on the master
  typedef logic [AXI_MID_W+ADDR_W+8+3+2+1+4+3+4-1:0] addr_beat_t;

  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] CACHE_LEAD = 4'b0000;
  localparam logic [2:0] PROT_LEAD = 3'b001;

  logic split_mode;
  logic trail_wr_left;  // a granted trailing write lacks its AW or last W on the master
  logic ar_trail_req;
  logic aw_trail_req;
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic ar_fire;
  logic r_fire;

  assign split_mode = (mode == MODE_SPLIT);
  assign ar_trail_req = split_arvalid && split_mode && !trail_wr_left;
  assign aw_trail_req = split_awvalid && split_mode;
  assign aw_fire = mem_awvalid && mem_awready;
  assign w_fire = mem_wvalid && mem_wready;
  assign b_fire = mem_bvalid && mem_bready;
  assign ar_fire = mem_arvalid && mem_arready;
  assign r_fire = mem_rvalid && mem_rready;

  // WRITE DATA SCOREBOARD
  // Every granted write in grant order, with the data a lead write must carry. Trailing beats
  // are matched against the trailing W channel as they pass.
  granted_t granted[$];
  logic [AXI_DATA_W-1:0] trail_data[$];
  logic [AXI_STRB_W-1:0] trail_strb[$];
  int unsigned beat;
  logic [7:0] trail_lens[$];  // trailing bursts not yet taken whole from the core
  int unsigned split_beat;
  logic w_known;
  logic w_data_ok;
  logic w_last_ok;

  always_comb begin
    w_known   = (granted.size() != 0);
    w_data_ok = 1'b1;
    w_last_ok = 1'b1;
    if (w_known && !granted[0].trail) begin
      w_data_ok = (mem_wdata == granted[0].data) && (mem_wstrb == granted[0].strb);
      w_last_ok = mem_wlast;
    end else if (w_known) begin
      w_data_ok = (trail_data.size() != 0) && (mem_wdata == trail_data[0]) &&
          (mem_wstrb == trail_strb[0]);
      w_last_ok = (mem_wlast == (beat == int'(granted[0].len)));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      granted.delete();
      trail_data.delete();
      trail_strb.delete();
      trail_lens.delete();
      beat <= 0;
      split_beat <= 0;
    end else begin
      if (wr_req_valid && wr_req_ready) granted.push_back('{1'b0, 8'h00, wr_req_data, wr_req_strb});
      if (split_awvalid && split_awready) begin
        granted.push_back('{1'b1, split_awlen, '0, '0});
        trail_lens.push_back(split_awlen);
      end
      if (split_wvalid && split_wready) begin
        trail_data.push_back(split_wdata);
        trail_strb.push_back(split_wstrb);
        if (trail_lens.size() != 0 && split_beat == int'(trail_lens[0])) begin
          void'(trail_lens.pop_front());
          split_beat <= 0;
        end else begin
          split_beat <= split_beat + 1;
        end
      end
      if (w_fire && w_known) begin
        if (granted[0].trail) begin
          void'(trail_data.pop_front());
          void'(trail_strb.pop_front());
        end
        if (mem_wlast) begin
          void'(granted.pop_front());
          beat <= 0;
        end else begin
          beat <= beat + 1;
        end
      end
    end
  end

  // ADDRESS SCOREBOARDS
  addr_beat_t ar_expected[$];
  addr_beat_t aw_expected[$];
  logic ar_match;
  logic aw_match;

  always_comb begin
    ar_match = (ar_expected.size() != 0) && (ar_expected[0] == {
        mem_arid, mem_araddr, mem_arlen, mem_arsize, mem_arburst, mem_arlock, mem_arcache,
        mem_arprot, mem_arqos});
    aw_match = (aw_expected.size() != 0) && (aw_expected[0] == {
        mem_awid, mem_awaddr, mem_awlen, mem_awsize, mem_awburst, mem_awlock, mem_awcache,
        mem_awprot, mem_awqos});
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_expected.delete();
      aw_expected.delete();
    end else begin
      if (rd_ar_valid && rd_ar_ready)
        ar_expected.push_back({
                              {AXI_MID_W{1'b0}},
                              rd_ar_addr,
                              8'h00,
                              rd_ar_size,
                              BURST_INCR,
                              1'b0,
                              CACHE_LEAD,
                              PROT_LEAD,
                              4'h0
                              });
      if (split_arvalid && split_arready)
        ar_expected.push_back({
                              1'b1,
                              split_arid,
                              split_araddr,
                              split_arlen,
                              split_arsize,
                              split_arburst,
                              split_arlock,
                              split_arcache,
                              split_arprot,
                              split_arqos
                              });
      if (wr_req_valid && wr_req_ready)
        aw_expected.push_back({
                              {AXI_MID_W{1'b0}},
                              wr_req_addr,
                              8'h00,
                              wr_req_size,
                              BURST_INCR,
                              1'b0,
                              CACHE_LEAD,
                              PROT_LEAD,
                              4'h0
                              });
      if (split_awvalid && split_awready)
        aw_expected.push_back({
                              1'b1,
                              split_awid,
                              split_awaddr,
                              split_awlen,
                              split_awsize,
                              split_awburst,
                              split_awlock,
                              split_awcache,
                              split_awprot,
                              split_awqos
                              });
      if (ar_fire && ar_expected.size() != 0) void'(ar_expected.pop_front());
      if (aw_fire && aw_expected.size() != 0) void'(aw_expected.pop_front());
    end
  end

  a_ar_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) mem_arvalid |-> ar_match);

  // TRAILING READS BEHIND TRAILING WRITES
  always_comb begin
    trail_wr_left = 1'b0;
    foreach (aw_expected[i]) if (aw_expected[i][$bits(addr_beat_t)-1]) trail_wr_left = 1'b1;
    foreach (granted[i]) if (granted[i].trail) trail_wr_left = 1'b1;
  end

  a_trail_ar_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) split_arready |-> !trail_wr_left);

  // A lead read taken from the lead port is on the master in the next cycle as a new
  // transfer, so none waits here to go out after a halt has started.
  logic lead_taken_q;
  logic [ADDR_W-1:0] lead_taken_addr_q;
  logic [2:0] lead_taken_size_q;

  always_ff @(posedge clk) begin
    lead_taken_q      <= rst_n && rd_ar_valid && rd_ar_ready;
    lead_taken_addr_q <= rd_ar_addr;
    lead_taken_size_q <= rd_ar_size;
  end

  a_ar_lead_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_ar_valid && rd_ar_ready |-> !mem_arvalid || mem_arready);

  a_ar_lead_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      lead_taken_q |-> mem_arvalid && !mem_arid[SOURCE] && mem_araddr == lead_taken_addr_q &&
      mem_arsize == lead_taken_size_q);

  a_aw_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) mem_awvalid |-> aw_match);

  // OUTSTANDING TRANSACTIONS BY SOURCE
  int unsigned lead_writes;
  int unsigned trail_writes;
  int unsigned lead_reads;
  int unsigned trail_reads;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lead_writes  <= 0;
      trail_writes <= 0;
      lead_reads   <= 0;
      trail_reads  <= 0;
    end else begin
      lead_writes <= lead_writes + ((aw_fire && !mem_awid[SOURCE]) ? 1 : 0) -
          ((b_fire && !mem_bid[SOURCE]) ? 1 : 0);
      trail_writes <= trail_writes + ((aw_fire && mem_awid[SOURCE]) ? 1 : 0) -
          ((b_fire && mem_bid[SOURCE]) ? 1 : 0);
      lead_reads <= lead_reads + ((ar_fire && !mem_arid[SOURCE]) ? 1 : 0) -
          ((r_fire && !mem_rid[SOURCE]) ? 1 : 0);
      trail_reads <= trail_reads + ((ar_fire && mem_arid[SOURCE]) ? 1 : 0) -
          ((r_fire && mem_rid[SOURCE] && mem_rlast) ? 1 : 0);
    end
  end

  // RESET
  // Sampled on the falling edge, so the first reset cycle is checked as well.
  a_quiet_in_reset :
  assert property (@(negedge clk) !rst_n |-> !mem_awvalid && !mem_wvalid && !mem_arvalid &&
      !mem_bready && !mem_rready && !rd_ar_ready && !rd_r_valid && !wr_req_ready &&
      !wr_rsp_valid && !split_awready && !split_wready && !split_bvalid && !split_arready &&
      !split_rvalid);

  // INTERCONNECT HANDSHAKES
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_awvalid && !mem_awready |=> mem_awvalid && $stable(
      {mem_awid, mem_awaddr, mem_awlen, mem_awsize, mem_awprot}
  ));

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_wvalid && !mem_wready |=> mem_wvalid && $stable(
      {mem_wdata, mem_wstrb, mem_wlast}
  ));

  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_arvalid && !mem_arready |=> mem_arvalid && $stable(
      {mem_arid, mem_araddr, mem_arlen, mem_arsize, mem_arprot}
  ));

  a_b_stable_in :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_bvalid && !mem_bready |=> mem_bvalid && $stable(
      {mem_bid, mem_bresp}
  ));

  a_r_stable_in :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_rvalid && !mem_rready |=> mem_rvalid && $stable(
      {mem_rid, mem_rdata, mem_rresp, mem_rlast}
  ));

  a_lead_aw_form :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_awvalid && !mem_awid[SOURCE] |-> mem_awid == '0 && mem_awlen == '0 &&
      mem_awburst == 2'b01 && !mem_awlock && mem_awcache == 4'b0000 && mem_awprot == 3'b001 &&
      mem_awqos == '0);

  a_lead_ar_form :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_arvalid && !mem_arid[SOURCE] |-> mem_arid == '0 && mem_arlen == '0 &&
      mem_arburst == 2'b01 && !mem_arlock && mem_arcache == 4'b0000 && mem_arprot == 3'b001 &&
      mem_arqos == '0);

  a_master_idle_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      rst_n
  ) |-> !mem_awvalid && !mem_wvalid && !mem_arvalid);

  a_response_ready_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(rst_n) |-> mem_bready && mem_rready);

  // WRITE DATA ORDER
  a_w_granted :
  assert property (@(posedge clk) disable iff (!rst_n) mem_wvalid |-> w_known);

  a_w_data :
  assert property (@(posedge clk) disable iff (!rst_n) mem_wvalid && w_known |-> w_data_ok);

  a_w_last :
  assert property (@(posedge clk) disable iff (!rst_n) mem_wvalid && w_known |-> w_last_ok);

  // Trailing WLAST must agree with its AWLEN, since the beat count decides the burst end
  a_trail_wlast :
  assert property (@(posedge clk) disable iff (!rst_n)
      split_wvalid && split_wready |-> trail_lens.size() != 0 &&
      split_wlast == (split_beat == int'(trail_lens[0])));

  // ARBITRATION
  a_ar_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) !(rd_ar_ready && split_arready));

  a_aw_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) !(wr_req_ready && split_awready));

  a_trail_only_split :
  assert property (@(posedge clk) disable iff (!rst_n)
      (split_arready || split_awready) |-> split_mode);

  a_ar_fair_lead :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_ar_ready && ar_trail_req |=> !(rd_ar_ready && ar_trail_req));

  a_ar_fair_trail :
  assert property (@(posedge clk) disable iff (!rst_n)
      split_arready && rd_ar_valid |=> !(split_arready && rd_ar_valid));

  a_aw_fair_lead :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_req_ready && aw_trail_req |=> !(wr_req_ready && aw_trail_req));

  a_aw_fair_trail :
  assert property (@(posedge clk) disable iff (!rst_n)
      split_awready && wr_req_valid |=> !(split_awready && wr_req_valid));

  // RESPONSE ROUTING
  a_b_lead_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_bvalid && !mem_bid[SOURCE] |-> lead_writes != 0);

  a_b_trail_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_bvalid && mem_bid[SOURCE] |-> trail_writes != 0);

  a_r_lead_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_rvalid && !mem_rid[SOURCE] |-> lead_reads != 0 && mem_rlast);

  a_r_trail_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_rvalid && mem_rid[SOURCE] |-> trail_reads != 0);

  a_rd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_r_valid && !rd_r_ready |=> rd_r_valid && $stable(
      {rd_r_data, rd_r_resp}
  ));

  a_split_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      split_bvalid && !split_bready |=> split_bvalid && $stable(
      {split_bid, split_bresp}
  ));

  a_split_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      split_rvalid && !split_rready |=> split_rvalid && $stable(
      {split_rid, split_rdata, split_rresp, split_rlast}
  ));

  // Lead responses never wait behind trailing ones
  a_lead_b_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_fire && !mem_bid[SOURCE] |=> wr_rsp_valid && wr_rsp_resp == $past(
      mem_bresp
  ));

  // COVERAGE
  c_ar_contend :
  cover property (@(posedge clk) disable iff (!rst_n) rd_ar_valid && ar_trail_req);
  c_aw_contend :
  cover property (@(posedge clk) disable iff (!rst_n) wr_req_valid && aw_trail_req);
  // A burst is an illegal form at every port and is answered there, so none reaches the master
  a_no_trail_burst :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire && mem_awid[SOURCE] |-> mem_wlast);
  c_b_back :
  cover property (@(posedge clk) disable iff (!rst_n) mem_bvalid && !mem_bready);

endmodule
