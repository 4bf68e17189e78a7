interface hlsc_tb_core_if
  import hlsc_pkg::*;
(
  input logic clk,
  input logic rst_n
);

  // COMMIT TRACE
  logic [1:0]               cmt_valid;
  logic [1:0][XLEN-1:0]     cmt_pc;
  logic [1:0][XLEN-1:0]     cmt_npc;
  logic [1:0][XLEN-1:0]     cmt_insn;
  logic [1:0]               cmt_rd_we;
  logic [1:0][4:0]          cmt_rd;
  logic [1:0][XLEN-1:0]     cmt_rd_val;
  logic [1:0]               cmt_st_we;
  logic [1:0][ADDR_W-1:0]   cmt_st_addr;
  logic [1:0][XLEN-1:0]     cmt_st_data;
  logic [1:0][3:0]          cmt_st_strb;
  logic [1:0]               cmt_csr_we;
  logic [1:0][11:0]         cmt_csr_addr;
  logic [1:0][XLEN-1:0]     cmt_csr_val;
  logic [1:0]               cmt_trap;
  logic [1:0][XLEN-1:0]     cmt_cause;
  logic [1:0][XLEN-1:0]     cmt_mtval;
  logic [1:0][XLEN-1:0]     cmt_mstatus;

  // CONTROL
  logic                     fence_en;
  logic [SEQ_W-1:0]         fence_seq;
  logic                     halt_req;
  logic                     halted;
  logic [1:0]               sl_valid;
  logic [1:0][SL_IDX_W-1:0] sl_idx;
  logic [1:0][XLEN-1:0]     sl_data;
  logic [IRQ_W-1:0]         irq;
  logic                     nmi;

  // AXI4
  logic [AXI_ID_W-1:0]      m_awid;
  logic [ADDR_W-1:0]        m_awaddr;
  logic [7:0]               m_awlen;
  logic [2:0]               m_awsize;
  logic [1:0]               m_awburst;
  logic                     m_awlock;
  logic [3:0]               m_awcache;
  logic [2:0]               m_awprot;
  logic [3:0]               m_awqos;
  logic                     m_awvalid;
  logic                     m_awready;
  logic [AXI_DATA_W-1:0]    m_wdata;
  logic [AXI_STRB_W-1:0]    m_wstrb;
  logic                     m_wlast;
  logic                     m_wvalid;
  logic                     m_wready;
  logic [AXI_ID_W-1:0]      m_bid;
  logic [1:0]               m_bresp;
  logic                     m_bvalid;
  logic                     m_bready;
  logic [AXI_ID_W-1:0]      m_arid;
  logic [ADDR_W-1:0]        m_araddr;
  logic [7:0]               m_arlen;
  logic [2:0]               m_arsize;
  logic [1:0]               m_arburst;
  logic                     m_arlock;
  logic [3:0]               m_arcache;
  logic [2:0]               m_arprot;
  logic [3:0]               m_arqos;
  logic                     m_arvalid;
  logic                     m_arready;
  logic [AXI_ID_W-1:0]      m_rid;
  logic [AXI_DATA_W-1:0]    m_rdata;
  logic [1:0]               m_rresp;
  logic                     m_rlast;
  logic                     m_rvalid;
  logic                     m_rready;

  // PROBES
  logic                     probe_stall;
  logic                     probe_sleep;

endinterface
