module hlsc_tb_core_agent #(
  parameter string       NAME = "core",
  parameter int unsigned SEED = 1
) (
  hlsc_tb_core_if bus
);

  hlsc_tb_core #(
    .NAME(NAME),
    .SEED(SEED)
  ) u_core (
    .clk         (bus.clk),
    .rst_n       (bus.rst_n),
    .cmt_valid   (bus.cmt_valid),
    .cmt_pc      (bus.cmt_pc),
    .cmt_npc     (bus.cmt_npc),
    .cmt_insn    (bus.cmt_insn),
    .cmt_rd_we   (bus.cmt_rd_we),
    .cmt_rd      (bus.cmt_rd),
    .cmt_rd_val  (bus.cmt_rd_val),
    .cmt_st_we   (bus.cmt_st_we),
    .cmt_st_addr (bus.cmt_st_addr),
    .cmt_st_data (bus.cmt_st_data),
    .cmt_st_strb (bus.cmt_st_strb),
    .cmt_csr_we  (bus.cmt_csr_we),
    .cmt_csr_addr(bus.cmt_csr_addr),
    .cmt_csr_val (bus.cmt_csr_val),
    .cmt_trap    (bus.cmt_trap),
    .cmt_cause   (bus.cmt_cause),
    .cmt_mtval   (bus.cmt_mtval),
    .cmt_mstatus (bus.cmt_mstatus),
    .fence_en    (bus.fence_en),
    .fence_seq   (bus.fence_seq),
    .halt_req    (bus.halt_req),
    .halted      (bus.halted),
    .sl_valid    (bus.sl_valid),
    .sl_idx      (bus.sl_idx),
    .sl_data     (bus.sl_data),
    .irq         (bus.irq),
    .nmi         (bus.nmi),
    .m_awid      (bus.m_awid),
    .m_awaddr    (bus.m_awaddr),
    .m_awlen     (bus.m_awlen),
    .m_awsize    (bus.m_awsize),
    .m_awburst   (bus.m_awburst),
    .m_awlock    (bus.m_awlock),
    .m_awcache   (bus.m_awcache),
    .m_awprot    (bus.m_awprot),
    .m_awqos     (bus.m_awqos),
    .m_awvalid   (bus.m_awvalid),
    .m_awready   (bus.m_awready),
    .m_wdata     (bus.m_wdata),
    .m_wstrb     (bus.m_wstrb),
    .m_wlast     (bus.m_wlast),
    .m_wvalid    (bus.m_wvalid),
    .m_wready    (bus.m_wready),
    .m_bid       (bus.m_bid),
    .m_bresp     (bus.m_bresp),
    .m_bvalid    (bus.m_bvalid),
    .m_bready    (bus.m_bready),
    .m_arid      (bus.m_arid),
    .m_araddr    (bus.m_araddr),
    .m_arlen     (bus.m_arlen),
    .m_arsize    (bus.m_arsize),
    .m_arburst   (bus.m_arburst),
    .m_arlock    (bus.m_arlock),
    .m_arcache   (bus.m_arcache),
    .m_arprot    (bus.m_arprot),
    .m_arqos     (bus.m_arqos),
    .m_arvalid   (bus.m_arvalid),
    .m_arready   (bus.m_arready),
    .m_rid       (bus.m_rid),
    .m_rdata     (bus.m_rdata),
    .m_rresp     (bus.m_rresp),
    .m_rlast     (bus.m_rlast),
    .m_rvalid    (bus.m_rvalid),
    .m_rready    (bus.m_rready),
    .probe_stall (bus.probe_stall),
    .probe_sleep (bus.probe_sleep)
  );

  hlsc_tb_core_monitor #(
    .NAME(NAME)
  ) u_monitor (
    .bus(bus)
  );

endmodule
