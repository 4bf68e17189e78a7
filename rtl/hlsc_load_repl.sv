// Load replication to the trailing core, with the retained side-effecting reads and split mode.
module hlsc_load_repl
  import hlsc_pkg::*;
#(
    parameter int unsigned LQ_ENTRIES = LQ_DEPTH,  // load-queue entries, a power of two
    parameter int unsigned SE_ENTRIES = SE_DEPTH   // retained entries, a power of two
) (
    input logic              clk,
    input logic              rst_n,
          hlsc_cfg_if.unit   cfg,
          hlsc_rcv_if.repl   rcv,
          hlsc_axi_if.slv    axi,
          hlsc_axi_if.mst    split,
          hlsc_lq_if.repl    lq,
          hlsc_verify_if.snk verify,
          hlsc_rec_if.snk    trail_rec,
          hlsc_fault_if.src  fault
);

  localparam int unsigned PASS_MAX = 15;  // split-mode reads forwarded and not yet answered
  localparam int unsigned PASS_W = $clog2(PASS_MAX + 1);

  logic split_mode;
  logic lockstep;
  logic halted;

  assign split_mode = (cfg.cfg.mode == MODE_SPLIT);
  assign lockstep   = !split_mode;
  assign halted     = rcv.discard || rcv.busy;

  // TRAILING READ ROUTE
  // In split mode a legal read goes to the interconnect. An illegal one, or any read during a
  // halt, is answered here once no forwarded read is open, so one ID never sees its answers
  // reordered.
  logic ar_legal;
  logic split_local;
  logic pass_ar;
  logic local_ar;
  logic [PASS_W-1:0] pass_cnt_q;
  logic q_ar_valid;
  logic q_ar_ready;
  logic q_r_valid;
  logic [AXI_ID_W-1:0] q_r_id;
  logic [AXI_DATA_W-1:0] q_r_data;
  logic [1:0] q_r_resp;
  logic q_r_last;
  logic q_busy;

  always_comb begin
    case (axi.arsize)
      3'd0:    ar_legal = 1'b1;
      3'd1:    ar_legal = !axi.araddr[0];
      3'd2:    ar_legal = (axi.araddr[1:0] == 2'b00);
      default: ar_legal = 1'b0;
    endcase
    if (axi.arlen != '0) ar_legal = 1'b0;
  end

  assign split_local = !ar_legal || halted;
  assign pass_ar = split_mode && !split_local && !q_busy && (pass_cnt_q != PASS_W'(PASS_MAX));
  assign local_ar = lockstep || (split_local && (pass_cnt_q == '0));
  assign q_ar_valid = axi.arvalid && local_ar;

  assign split.arvalid = rst_n && axi.arvalid && pass_ar;
  assign split.arid = axi.arid;
  assign split.araddr = axi.araddr;
  assign split.arlen = axi.arlen;
  assign split.arsize = axi.arsize;
  assign split.arburst = axi.arburst;
  assign split.arlock = axi.arlock;
  assign split.arcache = axi.arcache;
  assign split.arprot = axi.arprot;
  assign split.arqos = axi.arqos;
  assign axi.arready = rst_n && (pass_ar ? split.arready : (local_ar && q_ar_ready));

  // The payload is 0 while no answer is shown, which covers the reset value of the port.
  logic pass_r;

  assign pass_r = split_mode && split.rvalid && !q_r_valid;
  assign axi.rvalid = rst_n && (q_r_valid || pass_r);
  assign axi.rid = q_r_valid ? q_r_id : (pass_r ? split.rid : '0);
  assign axi.rdata = q_r_valid ? q_r_data : (pass_r ? split.rdata : '0);
  assign axi.rresp = q_r_valid ? q_r_resp : (pass_r ? split.rresp : '0);
  assign axi.rlast = q_r_valid ? q_r_last : pass_r && split.rlast;
  assign split.rready = rst_n && split_mode && !q_r_valid && axi.rready;

  // A resync drain in split mode ends only once both are low
  logic write_open;

  assign rcv.fwd_open = split_mode && (axi.arvalid || (pass_cnt_q != '0));
  assign rcv.fwd_write_open = split_mode && write_open;

  always_ff @(posedge clk) begin
    if (!rst_n) pass_cnt_q <= '0;
    else begin
      pass_cnt_q <= pass_cnt_q + PASS_W'(split.arvalid && split.arready) -
          PASS_W'(split.rvalid && split.rready && split.rlast);
    end
  end

  // LOAD QUEUE AND TRAILING READS
  logic [$clog2(LQ_ENTRIES)-1:0] alloc_idx;
  logic [$clog2(LQ_ENTRIES)-1:0] ver_idx;
  logic [1:0] free_cnt;

  hlsc_load_repl_queue #(
      .DEPTH(LQ_ENTRIES)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .lockstep (lockstep),
      .discard  (rcv.discard),
      .halted   (halted),
      .flush    (rcv.flush),
      .lq       (lq),
      .verify   (verify),
      .fault    (fault),
      .ar_valid (q_ar_valid),
      .ar_ready (q_ar_ready),
      .ar_id    (axi.arid),
      .ar_addr  (axi.araddr),
      .ar_size  (axi.arsize),
      .ar_len   (axi.arlen),
      .r_valid  (q_r_valid),
      .r_ready  (axi.rready),
      .r_id     (q_r_id),
      .r_data   (q_r_data),
      .r_resp   (q_r_resp),
      .r_last   (q_r_last),
      .busy     (q_busy),
      .alloc_idx(alloc_idx),
      .ver_idx  (ver_idx),
      .free_cnt (free_cnt)
  );

  // RETAINED SIDE-EFFECTING READS
  hlsc_load_repl_log #(
      .DEPTH     (SE_ENTRIES),
      .LQ_ENTRIES(LQ_ENTRIES)
  ) u_log (
      .clk      (clk),
      .rst_n    (rst_n),
      .rcv      (rcv),
      .lq       (lq),
      .alloc_idx(alloc_idx),
      .ver_idx  (ver_idx),
      .free_cnt (free_cnt)
  );

  // TRAILING WRITES
  hlsc_load_repl_wr u_wr (
      .clk       (clk),
      .rst_n     (rst_n),
      .split_mode(split_mode),
      .discard   (rcv.discard),
      .axi       (axi),
      .split     (split),
      .open      (write_open)
  );

endmodule
