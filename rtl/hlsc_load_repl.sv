// Load replication to the trailing core, with the retained side-effecting reads and split mode.
module hlsc_load_repl
  import hlsc_pkg::*;
#(
    parameter int unsigned LQ_ENTRIES = LQ_DEPTH,  // load-queue entries, a power of two
    parameter int unsigned SE_ENTRIES = SE_DEPTH   // retained entries, a power of two
) (
    input logic                 clk,
    input logic                 rst_n,
          hlsc_cfg_if.unit      cfg,
          hlsc_rcv_if.repl      rcv,
          hlsc_axi_if.slv       axi,
          hlsc_axi_if.mst       split,
          hlsc_lq_if.repl       lq,
          hlsc_verify_if.snk    verify,
          hlsc_rec_if.snk       trail_rec,
          hlsc_trail_rd_if.repl trail_rd,
          hlsc_fault_if.src     fault
);

  localparam int unsigned OPEN_MAX = 8;  // trailing reads accepted at the port and not yet answered
  localparam int unsigned OPEN_W = $clog2(OPEN_MAX + 1);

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
    logic                halted;  // accepted during a halt
  } ar_entry_t;

  logic split_mode;
  logic lockstep;
  logic halted;

  assign split_mode = (cfg.cfg.mode == MODE_SPLIT);
  assign lockstep   = !split_mode;
  assign halted     = rcv.discard || rcv.busy;

  // TRAILING READ STAGE
  // ARREADY comes from registers alone. The stage is empty in lockstep, because the port
  // limit of open reads is also the load queue's, so a lockstep read reaches the queue in
  // its handshake cycle. In split mode a read waits here for the mux, and its route was
  // fixed at the port by the halt flag it carries.
  logic ar_fire;
  logic ar_full;
  logic ar_held;
  logic ar_valid;
  logic ar_take;
  logic r_done;
  logic halt_wait;
  logic [OPEN_W-1:0] open_q;
  logic [OPEN_W-1:0] pass_cnt_q;  // forwarded reads not yet answered
  ar_entry_t ar_in;
  ar_entry_t ar_head;

  always_comb begin
    ar_in.id     = axi.arid;
    ar_in.addr   = axi.araddr;
    ar_in.len    = axi.arlen;
    ar_in.size   = axi.arsize;
    ar_in.burst  = axi.arburst;
    ar_in.lock   = axi.arlock;
    ar_in.cache  = axi.arcache;
    ar_in.prot   = axi.arprot;
    ar_in.qos    = axi.arqos;
    ar_in.halted = halted;
  end

  // A read presented in a halt would be answered locally, which must follow every
  // forwarded answer, so it waits at the port until none is open or held here.
  assign halt_wait = halted && ((pass_cnt_q != '0) || ar_held);
  assign axi.arready = rst_n && !ar_full && (open_q != OPEN_W'(OPEN_MAX)) && !halt_wait;
  assign ar_fire = axi.arvalid && axi.arready;
  assign r_done = axi.rvalid && axi.rready && axi.rlast;
  assign trail_rd.accept = ar_fire;

  hlsc_load_repl_skid #(
      .WIDTH($bits(ar_entry_t))
  ) u_ar_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ar_fire),
      .in_data  (ar_in),
      .full     (ar_full),
      .held     (ar_held),
      .out_valid(ar_valid),
      .out_ready(ar_take),
      .out_data (ar_head)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) open_q <= '0;
    else open_q <= open_q + OPEN_W'(ar_fire) - OPEN_W'(r_done);
  end

  // TRAILING READ ROUTE
  // In split mode a legal read goes to the interconnect. An illegal one, or any read accepted
  // during a halt, is answered here once no forwarded read is open, so one ID never sees its
  // answers reordered.
  logic ar_legal;
  logic split_local;
  logic pass_ar;
  logic local_ar;
  logic q_ar_valid;
  logic q_ar_ready;
  logic q_r_valid;
  logic [AXI_ID_W-1:0] q_r_id;
  logic [AXI_DATA_W-1:0] q_r_data;
  logic [1:0] q_r_resp;
  logic q_r_last;
  logic q_busy;
  logic write_pending;

  always_comb begin
    case (ar_head.size)
      3'd0:    ar_legal = 1'b1;
      3'd1:    ar_legal = !ar_head.addr[0];
      3'd2:    ar_legal = (ar_head.addr[1:0] == 2'b00);
      default: ar_legal = 1'b0;
    endcase
    if (ar_head.len != '0) ar_legal = 1'b0;
  end

  // A legal read leaves only once every trailing write taken before it has gone to the mux,
  // so a write whose W came first is not overtaken while it waits for its AW. A read already
  // offered stays offered, because a write taken after it is younger.
  logic offered_q;

  assign split_local = !ar_legal || ar_head.halted;
  assign pass_ar = split_mode && !split_local && !q_busy && (offered_q || !write_pending);

  always_ff @(posedge clk) begin
    if (!rst_n) offered_q <= 1'b0;
    else offered_q <= split.arvalid && !split.arready;
  end
  assign local_ar = lockstep || (split_local && (pass_cnt_q == '0));
  assign q_ar_valid = ar_valid && local_ar;

  assign split.arvalid = rst_n && ar_valid && pass_ar;
  assign split.arid = ar_head.id;
  assign split.araddr = ar_head.addr;
  assign split.arlen = ar_head.len;
  assign split.arsize = ar_head.size;
  assign split.arburst = ar_head.burst;
  assign split.arlock = ar_head.lock;
  assign split.arcache = ar_head.cache;
  assign split.arprot = ar_head.prot;
  assign split.arqos = ar_head.qos;
  assign ar_take = pass_ar ? split.arready : (local_ar && q_ar_ready);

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

  assign rcv.fwd_open = split_mode && (axi.arvalid || ar_held || (pass_cnt_q != '0));
  assign rcv.fwd_write_open = split_mode && write_open;

  always_ff @(posedge clk) begin
    if (!rst_n) pass_cnt_q <= '0;
    else begin
      pass_cnt_q <= pass_cnt_q + OPEN_W'(split.arvalid && split.arready) -
          OPEN_W'(split.rvalid && split.rready && split.rlast);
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
      .halted   (ar_head.halted),
      .flush    (rcv.flush),
      .lq       (lq),
      .verify   (verify),
      .fault    (fault),
      .ar_valid (q_ar_valid),
      .ar_ready (q_ar_ready),
      .ar_id    (ar_head.id),
      .ar_addr  (ar_head.addr),
      .ar_size  (ar_head.size),
      .ar_len   (ar_head.len),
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
      .open      (write_open),
      .pending   (write_pending)
  );

endmodule
