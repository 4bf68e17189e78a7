// Lockstep and rollback subsystem between a lead core, a trailing checker core and the interconnect.
module hlsc_top
  import hlsc_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,

    // APB4
    input  logic                                  apb_psel,
    input  logic                                  apb_penable,
    input  logic                                  apb_pwrite,
    input  logic [APB_ADDR_W-1:0]                 apb_paddr,
    input  logic [31:0]                           apb_pwdata,
    input  logic [3:0]                            apb_pstrb,
    input  logic [2:0]                            apb_pprot,
    output logic [31:0]                           apb_prdata,
    output logic                                  apb_pready,
    output logic                                  apb_pslverr,

    // LEAD CORE COMMIT TRACE
    input  logic [1:0]                            lead_cmt_valid,
    input  logic [1:0][XLEN-1:0]                  lead_cmt_pc,
    input  logic [1:0][XLEN-1:0]                  lead_cmt_npc,
    input  logic [1:0][XLEN-1:0]                  lead_cmt_insn,
    input  logic [1:0]                            lead_cmt_rd_we,
    input  logic [1:0][4:0]                       lead_cmt_rd,
    input  logic [1:0][XLEN-1:0]                  lead_cmt_rd_val,
    input  logic [1:0]                            lead_cmt_st_we,
    input  logic [1:0][ADDR_W-1:0]                lead_cmt_st_addr,
    input  logic [1:0][XLEN-1:0]                  lead_cmt_st_data,
    input  logic [1:0][3:0]                       lead_cmt_st_strb,
    input  logic [1:0]                            lead_cmt_csr_we,
    input  logic [1:0][11:0]                      lead_cmt_csr_addr,
    input  logic [1:0][XLEN-1:0]                  lead_cmt_csr_val,
    input  logic [1:0]                            lead_cmt_trap,
    input  logic [1:0][XLEN-1:0]                  lead_cmt_cause,
    input  logic [1:0][XLEN-1:0]                  lead_cmt_mtval,
    input  logic [1:0][XLEN-1:0]                  lead_cmt_mstatus,

    // LEAD CORE FENCE, HALT, STATE LOAD AND INTERRUPTS
    output logic                                  lead_fence_en,
    output logic [SEQ_W-1:0]                      lead_fence_seq,
    output logic                                  lead_halt_req,
    input  logic                                  lead_halted,
    output logic [1:0]                            lead_sl_valid,
    output logic [1:0][SL_IDX_W-1:0]              lead_sl_idx,
    output logic [1:0][XLEN-1:0]                  lead_sl_data,
    output logic [IRQ_W-1:0]                      lead_irq,
    output logic                                  lead_nmi,

    // LEAD CORE AXI4 SLAVE
    input  logic [AXI_ID_W-1:0]                   s_lead_awid,
    input  logic [ADDR_W-1:0]                     s_lead_awaddr,
    input  logic [7:0]                            s_lead_awlen,
    input  logic [2:0]                            s_lead_awsize,
    input  logic [1:0]                            s_lead_awburst,
    input  logic                                  s_lead_awlock,
    input  logic [3:0]                            s_lead_awcache,
    input  logic [2:0]                            s_lead_awprot,
    input  logic [3:0]                            s_lead_awqos,
    input  logic                                  s_lead_awvalid,
    input  logic [AXI_DATA_W-1:0]                 s_lead_wdata,
    input  logic [AXI_STRB_W-1:0]                 s_lead_wstrb,
    input  logic                                  s_lead_wlast,
    input  logic                                  s_lead_wvalid,
    input  logic                                  s_lead_bready,
    input  logic [AXI_ID_W-1:0]                   s_lead_arid,
    input  logic [ADDR_W-1:0]                     s_lead_araddr,
    input  logic [7:0]                            s_lead_arlen,
    input  logic [2:0]                            s_lead_arsize,
    input  logic [1:0]                            s_lead_arburst,
    input  logic                                  s_lead_arlock,
    input  logic [3:0]                            s_lead_arcache,
    input  logic [2:0]                            s_lead_arprot,
    input  logic [3:0]                            s_lead_arqos,
    input  logic                                  s_lead_arvalid,
    input  logic                                  s_lead_rready,
    output logic                                  s_lead_awready,
    output logic                                  s_lead_wready,
    output logic [AXI_ID_W-1:0]                   s_lead_bid,
    output logic [1:0]                            s_lead_bresp,
    output logic                                  s_lead_bvalid,
    output logic                                  s_lead_arready,
    output logic [AXI_ID_W-1:0]                   s_lead_rid,
    output logic [AXI_DATA_W-1:0]                 s_lead_rdata,
    output logic [1:0]                            s_lead_rresp,
    output logic                                  s_lead_rlast,
    output logic                                  s_lead_rvalid,

    // TRAIL CORE COMMIT TRACE
    input  logic [1:0]                            trail_cmt_valid,
    input  logic [1:0][XLEN-1:0]                  trail_cmt_pc,
    input  logic [1:0][XLEN-1:0]                  trail_cmt_npc,
    input  logic [1:0][XLEN-1:0]                  trail_cmt_insn,
    input  logic [1:0]                            trail_cmt_rd_we,
    input  logic [1:0][4:0]                       trail_cmt_rd,
    input  logic [1:0][XLEN-1:0]                  trail_cmt_rd_val,
    input  logic [1:0]                            trail_cmt_st_we,
    input  logic [1:0][ADDR_W-1:0]                trail_cmt_st_addr,
    input  logic [1:0][XLEN-1:0]                  trail_cmt_st_data,
    input  logic [1:0][3:0]                       trail_cmt_st_strb,
    input  logic [1:0]                            trail_cmt_csr_we,
    input  logic [1:0][11:0]                      trail_cmt_csr_addr,
    input  logic [1:0][XLEN-1:0]                  trail_cmt_csr_val,
    input  logic [1:0]                            trail_cmt_trap,
    input  logic [1:0][XLEN-1:0]                  trail_cmt_cause,
    input  logic [1:0][XLEN-1:0]                  trail_cmt_mtval,
    input  logic [1:0][XLEN-1:0]                  trail_cmt_mstatus,

    // TRAIL CORE FENCE, HALT, STATE LOAD AND INTERRUPTS
    output logic                                  trail_fence_en,
    output logic [SEQ_W-1:0]                      trail_fence_seq,
    output logic                                  trail_halt_req,
    input  logic                                  trail_halted,
    output logic [1:0]                            trail_sl_valid,
    output logic [1:0][SL_IDX_W-1:0]              trail_sl_idx,
    output logic [1:0][XLEN-1:0]                  trail_sl_data,
    output logic [IRQ_W-1:0]                      trail_irq,
    output logic                                  trail_nmi,

    // TRAIL CORE AXI4 SLAVE
    input  logic [AXI_ID_W-1:0]                   s_trail_awid,
    input  logic [ADDR_W-1:0]                     s_trail_awaddr,
    input  logic [7:0]                            s_trail_awlen,
    input  logic [2:0]                            s_trail_awsize,
    input  logic [1:0]                            s_trail_awburst,
    input  logic                                  s_trail_awlock,
    input  logic [3:0]                            s_trail_awcache,
    input  logic [2:0]                            s_trail_awprot,
    input  logic [3:0]                            s_trail_awqos,
    input  logic                                  s_trail_awvalid,
    input  logic [AXI_DATA_W-1:0]                 s_trail_wdata,
    input  logic [AXI_STRB_W-1:0]                 s_trail_wstrb,
    input  logic                                  s_trail_wlast,
    input  logic                                  s_trail_wvalid,
    input  logic                                  s_trail_bready,
    input  logic [AXI_ID_W-1:0]                   s_trail_arid,
    input  logic [ADDR_W-1:0]                     s_trail_araddr,
    input  logic [7:0]                            s_trail_arlen,
    input  logic [2:0]                            s_trail_arsize,
    input  logic [1:0]                            s_trail_arburst,
    input  logic                                  s_trail_arlock,
    input  logic [3:0]                            s_trail_arcache,
    input  logic [2:0]                            s_trail_arprot,
    input  logic [3:0]                            s_trail_arqos,
    input  logic                                  s_trail_arvalid,
    input  logic                                  s_trail_rready,
    output logic                                  s_trail_awready,
    output logic                                  s_trail_wready,
    output logic [AXI_ID_W-1:0]                   s_trail_bid,
    output logic [1:0]                            s_trail_bresp,
    output logic                                  s_trail_bvalid,
    output logic                                  s_trail_arready,
    output logic [AXI_ID_W-1:0]                   s_trail_rid,
    output logic [AXI_DATA_W-1:0]                 s_trail_rdata,
    output logic [1:0]                            s_trail_rresp,
    output logic                                  s_trail_rlast,
    output logic                                  s_trail_rvalid,

    // INTERCONNECT AXI4 MASTER
    output logic [AXI_MID_W-1:0]                  m_axi_awid,
    output logic [ADDR_W-1:0]                     m_axi_awaddr,
    output logic [7:0]                            m_axi_awlen,
    output logic [2:0]                            m_axi_awsize,
    output logic [1:0]                            m_axi_awburst,
    output logic                                  m_axi_awlock,
    output logic [3:0]                            m_axi_awcache,
    output logic [2:0]                            m_axi_awprot,
    output logic [3:0]                            m_axi_awqos,
    output logic                                  m_axi_awvalid,
    output logic [AXI_DATA_W-1:0]                 m_axi_wdata,
    output logic [AXI_STRB_W-1:0]                 m_axi_wstrb,
    output logic                                  m_axi_wlast,
    output logic                                  m_axi_wvalid,
    output logic [AXI_MID_W-1:0]                  m_axi_arid,
    output logic [ADDR_W-1:0]                     m_axi_araddr,
    output logic [7:0]                            m_axi_arlen,
    output logic [2:0]                            m_axi_arsize,
    output logic [1:0]                            m_axi_arburst,
    output logic                                  m_axi_arlock,
    output logic [3:0]                            m_axi_arcache,
    output logic [2:0]                            m_axi_arprot,
    output logic [3:0]                            m_axi_arqos,
    output logic                                  m_axi_arvalid,
    output logic                                  m_axi_bready,
    output logic                                  m_axi_rready,
    input  logic                                  m_axi_awready,
    input  logic                                  m_axi_wready,
    input  logic [AXI_MID_W-1:0]                  m_axi_bid,
    input  logic [1:0]                            m_axi_bresp,
    input  logic                                  m_axi_bvalid,
    input  logic                                  m_axi_arready,
    input  logic [AXI_MID_W-1:0]                  m_axi_rid,
    input  logic [AXI_DATA_W-1:0]                 m_axi_rdata,
    input  logic [1:0]                            m_axi_rresp,
    input  logic                                  m_axi_rlast,
    input  logic                                  m_axi_rvalid,

    // INTERRUPTS AND SAFETY
    input  logic [IRQ_EXT_W-1:0]                  irq_in,
    input  logic                                  nmi_in,
    output logic                                  safe_state,
    output logic                                  fault_irq
);

  // UNIT CONNECTIONS
  hlsc_cfg_if    cfg_bus ();
  hlsc_time_if   time_bus ();
  hlsc_rcv_if    rcv_bus ();
  hlsc_rec_if    lead_rec ();
  hlsc_rec_if    trail_rec ();
  hlsc_head_if   lead_head ();
  hlsc_head_if   trail_head ();
  hlsc_verify_if verify_bus ();
  hlsc_fault_if  cmp_fault ();
  hlsc_fault_if  repl_fault ();
  hlsc_fault_if  rcv_fault ();
  hlsc_wchk_if   wchk_bus ();
  hlsc_sbw_if    sbw_bus ();
  hlsc_merge_if  merge_bus ();
  hlsc_rd_if     rd_bus ();
  hlsc_wr_if     wr_bus ();
  hlsc_lq_if     lq_bus ();
  hlsc_lead_rd_if lead_rd ();
  hlsc_fence_if  fence_bus ();
  hlsc_shadow_if shadow_bus ();
  hlsc_fm_if     fm_bus ();
  hlsc_werr_if   werr_bus ();
  hlsc_ctl_if    ctl_bus ();
  hlsc_trail_rd_if trail_rd ();

  hlsc_axi_if #(.ID_W(AXI_ID_W))  lead_axi ();
  hlsc_axi_if #(.ID_W(AXI_ID_W))  trail_axi ();
  hlsc_axi_if #(.ID_W(AXI_ID_W))  split_axi ();
  hlsc_mem_if mem_axi ();

  // LEAD AXI
  assign lead_axi.awid = s_lead_awid;
  assign lead_axi.awaddr = s_lead_awaddr;
  assign lead_axi.awlen = s_lead_awlen;
  assign lead_axi.awsize = s_lead_awsize;
  assign lead_axi.awburst = s_lead_awburst;
  assign lead_axi.awlock = s_lead_awlock;
  assign lead_axi.awcache = s_lead_awcache;
  assign lead_axi.awprot = s_lead_awprot;
  assign lead_axi.awqos = s_lead_awqos;
  assign lead_axi.awvalid = s_lead_awvalid;
  assign lead_axi.wdata = s_lead_wdata;
  assign lead_axi.wstrb = s_lead_wstrb;
  assign lead_axi.wlast = s_lead_wlast;
  assign lead_axi.wvalid = s_lead_wvalid;
  assign lead_axi.bready = s_lead_bready;
  assign lead_axi.arid = s_lead_arid;
  assign lead_axi.araddr = s_lead_araddr;
  assign lead_axi.arlen = s_lead_arlen;
  assign lead_axi.arsize = s_lead_arsize;
  assign lead_axi.arburst = s_lead_arburst;
  assign lead_axi.arlock = s_lead_arlock;
  assign lead_axi.arcache = s_lead_arcache;
  assign lead_axi.arprot = s_lead_arprot;
  assign lead_axi.arqos = s_lead_arqos;
  assign lead_axi.arvalid = s_lead_arvalid;
  assign lead_axi.rready = s_lead_rready;
  assign s_lead_awready = lead_axi.awready;
  assign s_lead_wready = lead_axi.wready;
  assign s_lead_bid = lead_axi.bid;
  assign s_lead_bresp = lead_axi.bresp;
  assign s_lead_bvalid = lead_axi.bvalid;
  assign s_lead_arready = lead_axi.arready;
  assign s_lead_rid = lead_axi.rid;
  assign s_lead_rdata = lead_axi.rdata;
  assign s_lead_rresp = lead_axi.rresp;
  assign s_lead_rlast = lead_axi.rlast;
  assign s_lead_rvalid = lead_axi.rvalid;

  // TRAILING AXI
  assign trail_axi.awid = s_trail_awid;
  assign trail_axi.awaddr = s_trail_awaddr;
  assign trail_axi.awlen = s_trail_awlen;
  assign trail_axi.awsize = s_trail_awsize;
  assign trail_axi.awburst = s_trail_awburst;
  assign trail_axi.awlock = s_trail_awlock;
  assign trail_axi.awcache = s_trail_awcache;
  assign trail_axi.awprot = s_trail_awprot;
  assign trail_axi.awqos = s_trail_awqos;
  assign trail_axi.awvalid = s_trail_awvalid;
  assign trail_axi.wdata = s_trail_wdata;
  assign trail_axi.wstrb = s_trail_wstrb;
  assign trail_axi.wlast = s_trail_wlast;
  assign trail_axi.wvalid = s_trail_wvalid;
  assign trail_axi.bready = s_trail_bready;
  assign trail_axi.arid = s_trail_arid;
  assign trail_axi.araddr = s_trail_araddr;
  assign trail_axi.arlen = s_trail_arlen;
  assign trail_axi.arsize = s_trail_arsize;
  assign trail_axi.arburst = s_trail_arburst;
  assign trail_axi.arlock = s_trail_arlock;
  assign trail_axi.arcache = s_trail_arcache;
  assign trail_axi.arprot = s_trail_arprot;
  assign trail_axi.arqos = s_trail_arqos;
  assign trail_axi.arvalid = s_trail_arvalid;
  assign trail_axi.rready = s_trail_rready;
  assign s_trail_awready = trail_axi.awready;
  assign s_trail_wready = trail_axi.wready;
  assign s_trail_bid = trail_axi.bid;
  assign s_trail_bresp = trail_axi.bresp;
  assign s_trail_bvalid = trail_axi.bvalid;
  assign s_trail_arready = trail_axi.arready;
  assign s_trail_rid = trail_axi.rid;
  assign s_trail_rdata = trail_axi.rdata;
  assign s_trail_rresp = trail_axi.rresp;
  assign s_trail_rlast = trail_axi.rlast;
  assign s_trail_rvalid = trail_axi.rvalid;

  // INTERCONNECT AXI
  assign m_axi_awid = mem_axi.awid;
  assign m_axi_awaddr = mem_axi.awaddr;
  assign m_axi_awlen = mem_axi.awlen;
  assign m_axi_awsize = mem_axi.awsize;
  assign m_axi_awburst = mem_axi.awburst;
  assign m_axi_awlock = mem_axi.awlock;
  assign m_axi_awcache = mem_axi.awcache;
  assign m_axi_awprot = mem_axi.awprot;
  assign m_axi_awqos = mem_axi.awqos;
  assign m_axi_awvalid = mem_axi.awvalid;
  assign m_axi_wdata = mem_axi.wdata;
  assign m_axi_wstrb = mem_axi.wstrb;
  assign m_axi_wlast = mem_axi.wlast;
  assign m_axi_wvalid = mem_axi.wvalid;
  assign m_axi_bready = mem_axi.bready;
  assign m_axi_arid = mem_axi.arid;
  assign m_axi_araddr = mem_axi.araddr;
  assign m_axi_arlen = mem_axi.arlen;
  assign m_axi_arsize = mem_axi.arsize;
  assign m_axi_arburst = mem_axi.arburst;
  assign m_axi_arlock = mem_axi.arlock;
  assign m_axi_arcache = mem_axi.arcache;
  assign m_axi_arprot = mem_axi.arprot;
  assign m_axi_arqos = mem_axi.arqos;
  assign m_axi_arvalid = mem_axi.arvalid;
  assign m_axi_rready = mem_axi.rready;
  assign mem_axi.awready = m_axi_awready;
  assign mem_axi.wready = m_axi_wready;
  assign mem_axi.bid = m_axi_bid;
  assign mem_axi.bresp = m_axi_bresp;
  assign mem_axi.bvalid = m_axi_bvalid;
  assign mem_axi.arready = m_axi_arready;
  assign mem_axi.rid = m_axi_rid;
  assign mem_axi.rdata = m_axi_rdata;
  assign mem_axi.rresp = m_axi_rresp;
  assign mem_axi.rlast = m_axi_rlast;
  assign mem_axi.rvalid = m_axi_rvalid;

  assign safe_state = fm_bus.safe;

  // TRACE INGRESS
  hlsc_trace_in #(
      .IS_LEAD(1)
  ) u_trace_lead (
      .clk     (clk),
      .rst_n   (rst_n),
      .cmt_valid   (lead_cmt_valid),
      .cmt_pc      (lead_cmt_pc),
      .cmt_npc     (lead_cmt_npc),
      .cmt_insn    (lead_cmt_insn),
      .cmt_rd_we   (lead_cmt_rd_we),
      .cmt_rd      (lead_cmt_rd),
      .cmt_rd_val  (lead_cmt_rd_val),
      .cmt_st_we   (lead_cmt_st_we),
      .cmt_st_addr (lead_cmt_st_addr),
      .cmt_st_data (lead_cmt_st_data),
      .cmt_st_strb (lead_cmt_st_strb),
      .cmt_csr_we  (lead_cmt_csr_we),
      .cmt_csr_addr(lead_cmt_csr_addr),
      .cmt_csr_val (lead_cmt_csr_val),
      .cmt_trap    (lead_cmt_trap),
      .cmt_cause   (lead_cmt_cause),
      .cmt_mtval   (lead_cmt_mtval),
      .cmt_mstatus (lead_cmt_mstatus),
      .cfg     (cfg_bus),
      .rcv     (rcv_bus),
      .timebase(time_bus),
      .rec     (lead_rec)
  );

  hlsc_trace_in #(
      .IS_LEAD(0)
  ) u_trace_trail (
      .clk     (clk),
      .rst_n   (rst_n),
      .cmt_valid   (trail_cmt_valid),
      .cmt_pc      (trail_cmt_pc),
      .cmt_npc     (trail_cmt_npc),
      .cmt_insn    (trail_cmt_insn),
      .cmt_rd_we   (trail_cmt_rd_we),
      .cmt_rd      (trail_cmt_rd),
      .cmt_rd_val  (trail_cmt_rd_val),
      .cmt_st_we   (trail_cmt_st_we),
      .cmt_st_addr (trail_cmt_st_addr),
      .cmt_st_data (trail_cmt_st_data),
      .cmt_st_strb (trail_cmt_st_strb),
      .cmt_csr_we  (trail_cmt_csr_we),
      .cmt_csr_addr(trail_cmt_csr_addr),
      .cmt_csr_val (trail_cmt_csr_val),
      .cmt_trap    (trail_cmt_trap),
      .cmt_cause   (trail_cmt_cause),
      .cmt_mtval   (trail_cmt_mtval),
      .cmt_mstatus (trail_cmt_mstatus),
      .cfg     (cfg_bus),
      .rcv     (rcv_bus),
      .timebase(time_bus),
      .rec     (trail_rec)
  );

  // SHIM AND TRAILING BUFFER
  hlsc_rec_fifo u_fifo_lead (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg_bus),
      .rcv  (rcv_bus),
      .wr   (lead_rec),
      .head (lead_head)
  );

  hlsc_rec_fifo u_fifo_trail (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg_bus),
      .rcv  (rcv_bus),
      .wr   (trail_rec),
      .head (trail_head)
  );

  // COMPARE
  hlsc_compare u_compare (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg_bus),
      .rcv       (rcv_bus),
      .timebase  (time_bus),
      .lead_head (lead_head),
      .trail_head(trail_head),
      .wchk      (wchk_bus),
      .verify    (verify_bus),
      .fault     (cmp_fault),
      .fence     (fence_bus)
  );

  // STORE BUFFER
  hlsc_store_buf u_store_buf (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (cfg_bus),
      .rcv     (rcv_bus),
      .lead_rec(lead_rec),
      .sbw     (sbw_bus),
      .merge   (merge_bus),
      .wchk    (wchk_bus),
      .wr      (wr_bus),
      .werr    (werr_bus),
      .fence   (fence_bus)
  );

  // LEAD PORT
  hlsc_lead_port u_lead_port (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg    (cfg_bus),
      .rcv    (rcv_bus),
      .axi    (lead_axi),
      .sbw    (sbw_bus),
      .merge  (merge_bus),
      .rd     (rd_bus),
      .lq     (lq_bus),
      .ctl    (ctl_bus),
      .lead_rd(lead_rd)
  );

  // LOAD REPLICATION
  hlsc_load_repl u_load_repl (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg_bus),
      .rcv      (rcv_bus),
      .axi      (trail_axi),
      .split    (split_axi),
      .lq       (lq_bus),
      .verify   (verify_bus),
      .trail_rec(trail_rec),
      .trail_rd (trail_rd),
      .fault    (repl_fault)
  );

  // INTERCONNECT PORT
  hlsc_axi_mux u_axi_mux (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg_bus),
      .rd   (rd_bus),
      .wr   (wr_bus),
      .split(split_axi),
      .mem  (mem_axi)
  );

  // INTERRUPT SYNCHRONIZER
  hlsc_irq_sync u_irq_sync (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg_bus),
      .rcv            (rcv_bus),
      .irq_in         (irq_in),
      .nmi_in         (nmi_in),
      .lead_rec       (lead_rec),
      .trail_rec      (trail_rec),
      .trail_rd       (trail_rd),
      .verify         (verify_bus),
      .fence          (fence_bus),
      .ctl            (ctl_bus),
      .lead_rd        (lead_rd),
      .lead_irq       (lead_irq),
      .lead_nmi       (lead_nmi),
      .trail_irq      (trail_irq),
      .trail_nmi      (trail_nmi),
      .trail_fence_en (trail_fence_en),
      .trail_fence_seq(trail_fence_seq)
  );

  // CHECKPOINT
  hlsc_checkpoint u_checkpoint (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (cfg_bus),
      .rcv     (rcv_bus),
      .verify  (verify_bus),
      .lead_rec(lead_rec),
      .shadow  (shadow_bus)
  );

  // RECOVERY
  hlsc_recovery u_recovery (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg_bus),
      .rcv           (rcv_bus),
      .fm            (fm_bus),
      .ctl           (ctl_bus),
      .fence         (fence_bus),
      .shadow        (shadow_bus),
      .lead_rec      (lead_rec),
      .trail_rec     (trail_rec),
      .fault         (rcv_fault),
      .lead_fence_en (lead_fence_en),
      .lead_fence_seq(lead_fence_seq),
      .lead_halt_req (lead_halt_req),
      .lead_halted   (lead_halted),
      .lead_sl_valid (lead_sl_valid),
      .lead_sl_idx   (lead_sl_idx),
      .lead_sl_data  (lead_sl_data),
      .trail_halt_req(trail_halt_req),
      .trail_halted  (trail_halted),
      .trail_sl_valid(trail_sl_valid),
      .trail_sl_idx  (trail_sl_idx),
      .trail_sl_data (trail_sl_data)
  );

  // FAULT MANAGER
  hlsc_fault_mgr u_fault_mgr (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg_bus),
      .rcv       (rcv_bus),
      .cmp_fault (cmp_fault),
      .repl_fault(repl_fault),
      .rcv_fault (rcv_fault),
      .werr      (werr_bus),
      .fm        (fm_bus)
  );

  // REGISTERS
  hlsc_regs u_regs (
      .clk        (clk),
      .rst_n      (rst_n),
      .apb_psel   (apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite (apb_pwrite),
      .apb_paddr  (apb_paddr),
      .apb_pwdata (apb_pwdata),
      .apb_pstrb  (apb_pstrb),
      .apb_pprot  (apb_pprot),
      .apb_prdata (apb_prdata),
      .apb_pready (apb_pready),
      .apb_pslverr(apb_pslverr),
      .cfg        (cfg_bus),
      .fm         (fm_bus),
      .ctl        (ctl_bus),
      .verify     (verify_bus),
      .lead_rec   (lead_rec),
      .werr       (werr_bus),
      .fault_irq  (fault_irq)
  );

endmodule
