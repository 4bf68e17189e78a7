// AXI4 slave for the lead core: write capture into the store buffer and the lead read path.
module hlsc_lead_port
  import hlsc_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
          hlsc_cfg_if.unit     cfg,
          hlsc_rcv_if.unit     rcv,
          hlsc_axi_if.slv      axi,
          hlsc_sbw_if.port     sbw,
          hlsc_merge_if.port   merge,
          hlsc_rd_if.mst       rd,
          hlsc_lq_if.port      lq,
          hlsc_ctl_if.port     ctl,
          hlsc_lead_rd_if.port lead_rd
);

  logic wr_idle;
  logic wr_clear;
  logic w_ahead;

  hlsc_lead_port_wr u_wr (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (cfg),
      .rcv     (rcv),
      .axi     (axi),
      .sbw     (sbw),
      .wr_idle (wr_idle),
      .wr_clear(wr_clear),
      .w_ahead (w_ahead)
  );

  hlsc_lead_port_rd u_rd (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (cfg),
      .rcv     (rcv),
      .axi     (axi),
      .merge   (merge),
      .rd      (rd),
      .lq      (lq),
      .wr_idle (wr_idle),
      .wr_clear(wr_clear),
      .w_ahead (w_ahead)
  );

  // STATUS
  logic [7:0] reads_q;

  always_ff @(posedge clk) begin
    if (!rst_n) reads_q <= '0;
    else if (rcv.flush) reads_q <= 8'(axi.arvalid && axi.arready);
    else if (axi.arvalid && axi.arready) reads_q <= reads_q + 8'd1;
  end

  assign ctl.port_reads = reads_q;
  assign lead_rd.present = axi.arvalid;
  assign ctl.port_stall = (axi.arvalid && !axi.arready) || (axi.awvalid && !axi.awready) ||
      (axi.wvalid && !axi.wready);
  // A read behind the lead's own W beat waits for the lead, not for room
  assign ctl.port_read_wait = axi.arvalid && !axi.arready && !w_ahead;

endmodule
