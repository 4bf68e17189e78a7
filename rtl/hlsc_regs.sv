// APB4 register file: configuration, status, first-fault record, statistics and the fault interrupt.
module hlsc_regs
  import hlsc_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [APB_ADDR_W-1:0] apb_paddr,
    input  logic [31:0]           apb_pwdata,
    input  logic [3:0]            apb_pstrb,
    input  logic [2:0]            apb_pprot,
    output logic [31:0]           apb_prdata,
    output logic                  apb_pready,
    output logic                  apb_pslverr,
    hlsc_cfg_if.regs              cfg,
    hlsc_fm_if.regs               fm,
    hlsc_ctl_if.regs              ctl,
    hlsc_verify_if.snk            verify,
    hlsc_rec_if.snk               lead_rec,
    hlsc_werr_if.snk              werr,
    output logic                  fault_irq
);

  localparam logic [LAT_W-1:0]    LATENCY_RESET    = LAT_W'(64);
  localparam logic [WTO_W-1:0]    WR_TIMEOUT_RESET = WTO_W'(6);
  localparam logic [WTO_W-1:0]    WR_TIMEOUT_MAX   = WTO_W'(6);
  localparam logic [BUCKET_W-1:0] THRESH_RESET     = BUCKET_W'(4);
  localparam logic [LEAK_W-1:0]   LEAK_RESET       = LEAK_W'(1024);
  localparam int unsigned         IRQ_BITS         = 5;

  // REGISTER STATE
  mode_e                             mode_req_q;
  mode_e                             mode_act_q;
  logic [LAT_W-1:0]                  latency_req_q;
  logic [LAT_W-1:0]                  latency_act_q;
  logic                              resync_q;
  logic [IRQ_BITS-1:0]               irq_status_q;
  logic [IRQ_BITS-1:0]               irq_enable_q;
  logic [WTO_W-1:0]                  wr_timeout_q;
  logic [NUM_FSRC-1:0][BUCKET_W-1:0] thresh_q;
  logic [NUM_FSRC-1:0][LEAK_W-1:0]   leak_q;
  hlsc_region_t [NUM_REGIONS-1:0]    region_q;
  logic                              vseq_valid_q;
  logic [SEQ_W-1:0]                  vseq_q;
  logic                              evt_valid_q;
  hlsc_evt_t                         evt_q;
  logic                              werr_valid_q;
  logic [ADDR_W-1:0]                 werr_addr_q;
  logic [1:0]                        werr_resp_q;
  logic [STAT_W-1:0]                 stat_rollback_q;
  logic [STAT_W-1:0]                 stat_stall_q;
  logic [STAT_W-1:0]                 stat_verify_q;
  logic [STAT_W-1:0]                 stat_replay_q;
  logic [15:0]                       stat_rbtime_q;
  logic                              safe_seen_q;

  // ADDRESS DECODE
  typedef enum logic [1:0] {
    ACC_NONE,   // not mapped
    ACC_RO,
    ACC_RW,
    ACC_W1C
  } access_e;

  logic [31:0] rdata;
  access_e     access_type;
  logic [7:0][BUCKET_W-1:0] bucket_table;
  logic [7:0][BUCKET_W-1:0] thresh_table;
  logic [7:0][LEAK_W-1:0]   leak_table;
  logic        in_bucket;
  logic        in_thresh;
  logic        in_leak;
  logic        in_region;
  logic [2:0]  table_index;
  logic [1:0]  region_index;
  logic [1:0]  region_field;

  // Source tables padded to a power of two so that every index reads a defined entry
  assign bucket_table = {{(8 - NUM_FSRC) * BUCKET_W{1'b0}}, fm.bucket};
  assign thresh_table = {{(8 - NUM_FSRC) * BUCKET_W{1'b0}}, thresh_q};
  assign leak_table   = {{(8 - NUM_FSRC) * LEAK_W{1'b0}}, leak_q};
  assign table_index  = apb_paddr[4:2];
  assign region_index = apb_paddr[5:4];
  assign region_field = apb_paddr[3:2];
  assign in_bucket    = apb_paddr[11:5] == REG_BUCKET_BASE[11:5] && table_index != 3'd7;
  assign in_thresh    = apb_paddr[11:5] == REG_THRESH_BASE[11:5] && table_index != 3'd7;
  assign in_leak      = apb_paddr[11:5] == REG_LEAK_BASE[11:5] && table_index != 3'd7;
  assign in_region    = apb_paddr[11:6] == REG_REGION_BASE[11:6] && region_field != 2'd3;

  always_comb begin
    access_type = ACC_RO;
    rdata       = '0;
    case (apb_paddr)
      REG_ID:            rdata = HLSC_ID_VALUE;
      REG_CTRL: begin
        access_type = ACC_RW;
        rdata       = {27'd0, resync_q, 2'd0, mode_req_q};
      end
      REG_LATENCY: begin
        access_type = ACC_RW;
        rdata       = 32'(latency_req_q);
      end
      REG_STATUS: begin
        rdata[1:0]   = mode_act_q;
        rdata[2]     = fm.safe;
        rdata[3]     = ctl.rb_active;
        rdata[4]     = ctl.rs_active;
        rdata[5]     = ctl.replay;
        rdata[6]     = (mode_req_q != mode_act_q) || (latency_req_q != latency_act_q);
        rdata[24:16] = latency_act_q;
      end
      REG_IRQ_STATUS: begin
        access_type = ACC_W1C;
        rdata       = 32'(irq_status_q);
      end
      REG_IRQ_ENABLE: begin
        access_type = ACC_RW;
        rdata       = 32'(irq_enable_q);
      end
      REG_WR_TIMEOUT: begin
        access_type = ACC_RW;
        rdata       = 32'(wr_timeout_q);
      end
      REG_LAST_VSEQ:     rdata = {vseq_valid_q, 15'd0, vseq_q};
      REG_FF_INFO:       rdata = {fm.ff_valid, 4'd0, fm.ff.src, 3'd0, fm.ff.slot, 4'd0, fm.ff.seq};
      REG_FF_DIFF:       rdata = 32'(fm.ff.diff);
      REG_FF_PC:         rdata = fm.ff.pc;
      REG_LAST_EVENT:    rdata = {evt_valid_q, 2'd0, evt_q.lines, 6'd0, evt_q.kind, evt_q.seq};
      REG_WERR_ADDR:     rdata = werr_addr_q;
      REG_WERR_RESP:     rdata = {werr_valid_q, 29'd0, werr_resp_q};
      REG_STAT_ROLLBACK: rdata = stat_rollback_q;
      REG_STAT_STALL:    rdata = stat_stall_q;
      REG_STAT_VERIFY:   rdata = stat_verify_q;
      REG_STAT_REPLAY:   rdata = stat_replay_q;
      REG_STAT_RBTIME:   rdata = 32'(stat_rbtime_q);
      default: begin
        access_type = ACC_NONE;
        if (in_bucket) begin
          access_type = ACC_RO;
          rdata       = 32'(bucket_table[table_index]);
        end else if (in_thresh) begin
          access_type = ACC_RW;
          rdata       = 32'(thresh_table[table_index]);
        end else if (in_leak) begin
          access_type = ACC_RW;
          rdata       = 32'(leak_table[table_index]);
        end else if (in_region) begin
          access_type = ACC_RW;
          case (region_field)
            2'd0:    rdata = region_q[region_index].base;
            2'd1:    rdata = region_q[region_index].mask;
            default: rdata = {31'd0, region_q[region_index].en};
          endcase
        end
      end
    endcase
  end

  // TRANSFER CHECKS
  // Errors and read data are decided in the setup phase and registered, so the access phase
  // drives flops only. Writes take effect at the end of the access phase.
  logic setup;
  logic access;
  logic value_ok;
  logic transfer_ok;

  assign setup  = apb_psel && !apb_penable;
  assign access = apb_psel && apb_penable;

  always_comb begin
    value_ok = 1'b1;
    case (apb_paddr)
      REG_CTRL:       value_ok = apb_pwdata[1:0] != 2'd3;
      REG_LATENCY:    value_ok = apb_pwdata >= LAT_MIN && apb_pwdata <= LAT_MAX;
      REG_WR_TIMEOUT: value_ok = apb_pwdata != '0 && apb_pwdata <= 32'(WR_TIMEOUT_MAX);
      default:        value_ok = 1'b1;
    endcase
  end

  always_comb begin
    transfer_ok = access_type != ACC_NONE && apb_paddr[1:0] == 2'b00;
    if (apb_pwrite) begin
      transfer_ok = transfer_ok && access_type != ACC_RO && apb_pstrb == 4'b1111 && value_ok;
    end
  end

  logic        resp_err_q;
  logic [31:0] resp_data_q;
  logic        write_ok;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      resp_err_q  <= 1'b0;
      resp_data_q <= '0;
    end else if (setup) begin
      resp_err_q  <= !transfer_ok;
      resp_data_q <= (transfer_ok && !apb_pwrite) ? rdata : '0;
    end
  end

  assign write_ok    = access && apb_pwrite && !resp_err_q;
  assign apb_pready  = rst_n;
  assign apb_pslverr = access && resp_err_q;
  assign apb_prdata  = access ? resp_data_q : '0;

  // Write strobes per register
  logic wr_ctrl;
  logic wr_latency;
  logic wr_irq_status;
  logic wr_irq_enable;
  logic wr_timeout;
  logic wr_thresh;
  logic wr_leak;
  logic wr_region;

  assign wr_ctrl       = write_ok && apb_paddr == REG_CTRL;
  assign wr_latency    = write_ok && apb_paddr == REG_LATENCY;
  assign wr_irq_status = write_ok && apb_paddr == REG_IRQ_STATUS;
  assign wr_irq_enable = write_ok && apb_paddr == REG_IRQ_ENABLE;
  assign wr_timeout    = write_ok && apb_paddr == REG_WR_TIMEOUT;
  assign wr_thresh     = write_ok && in_thresh;
  assign wr_leak       = write_ok && in_leak;
  assign wr_region     = write_ok && in_region;

  // MODE, LATENCY AND RESYNC
  // A change between the two lockstep modes while one of them is active applies at once.
  // Every other change waits for a resync, which software requests with CTRL.RESYNC.
  mode_e mode_write;
  logic  lockstep_swap;

  assign mode_write    = mode_e'(apb_pwdata[1:0]);
  assign lockstep_swap = wr_ctrl && mode_write != MODE_SPLIT && mode_act_q != MODE_SPLIT;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mode_req_q    <= MODE_ROLLBACK;
      mode_act_q    <= MODE_ROLLBACK;
      latency_req_q <= LATENCY_RESET;
      latency_act_q <= LATENCY_RESET;
      resync_q      <= 1'b0;
    end else begin
      if (wr_ctrl) begin
        mode_req_q <= mode_write;
      end
      if (wr_latency) begin
        latency_req_q <= apb_pwdata[LAT_W-1:0];
      end

      if (lockstep_swap) begin
        mode_act_q <= mode_write;
      end else if (ctl.resync_ack) begin
        mode_act_q    <= mode_req_q;
        latency_act_q <= latency_req_q;
      end

      if (ctl.resync_ack || fm.safe) begin
        resync_q <= 1'b0;
      end else if (wr_ctrl && apb_pwdata[4]) begin
        resync_q <= 1'b1;
      end
    end
  end

  // CONFIGURATION
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_timeout_q <= WR_TIMEOUT_RESET;
      thresh_q     <= {NUM_FSRC{THRESH_RESET}};
      leak_q       <= {NUM_FSRC{LEAK_RESET}};
      region_q     <= '0;
      irq_enable_q <= '0;
    end else begin
      if (wr_timeout) begin
        wr_timeout_q <= apb_pwdata[WTO_W-1:0];
      end
      if (wr_irq_enable) begin
        irq_enable_q <= apb_pwdata[IRQ_BITS-1:0];
      end
      if (wr_thresh) begin
        thresh_q[table_index] <= apb_pwdata[BUCKET_W-1:0];
      end
      if (wr_leak) begin
        leak_q[table_index] <= apb_pwdata[LEAK_W-1:0];
      end
      if (wr_region) begin
        case (region_field)
          2'd0:    region_q[region_index].base <= apb_pwdata;
          2'd1:    region_q[region_index].mask <= apb_pwdata;
          default: region_q[region_index].en <= apb_pwdata[0];
        endcase
      end
    end
  end

  always_comb begin
    fm.leak_restart = '0;
    if (wr_leak) begin
      fm.leak_restart[table_index] = 1'b1;
    end
  end

  // INTERRUPT STATUS
  logic [IRQ_BITS-1:0] irq_set;
  logic [IRQ_BITS-1:0] irq_clear;

  assign irq_set[IRQB_FAULT]    = |fm.fault;
  assign irq_set[IRQB_SAFE]     = fm.safe && !safe_seen_q;
  assign irq_set[IRQB_WERR]     = werr.valid;
  assign irq_set[IRQB_ROLLBACK] = ctl.rb_done;
  assign irq_set[IRQB_RESYNC]   = ctl.resync_ack;
  assign irq_clear              = wr_irq_status ? apb_pwdata[IRQ_BITS-1:0] : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      safe_seen_q  <= 1'b0;
      fault_irq    <= 1'b0;
    end else begin
      // A bit set by the hardware in the cycle software clears it stays set
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      safe_seen_q  <= fm.safe;
      fault_irq    <= |(irq_status_q & irq_enable_q);
    end
  end

  assign fm.ff_clear    = irq_clear[IRQB_FAULT];
  assign ctl.werr_line  = irq_status_q[IRQB_WERR];
  assign ctl.resync_req = resync_q;

  // RECORDS OF THE LAST EVENTS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      vseq_valid_q <= 1'b0;
      vseq_q       <= '1;
      evt_valid_q  <= 1'b0;
      evt_q        <= '0;
      werr_valid_q <= 1'b0;
      werr_addr_q  <= '0;
      werr_resp_q  <= '0;
    end else begin
      if (mode_act_q == MODE_SPLIT) begin
        if (lead_rec.valid[0]) begin
          vseq_valid_q <= 1'b1;
          vseq_q       <= lead_rec.valid[1] ? lead_rec.rec[1].seq : lead_rec.rec[0].seq;
        end
      end else if (verify.valid[0]) begin
        vseq_valid_q <= 1'b1;
        vseq_q       <= verify.valid[1] ? verify.rec[1].seq : verify.rec[0].seq;
      end

      if (ctl.evt_valid) begin
        evt_valid_q <= 1'b1;
        evt_q       <= ctl.evt;
      end

      // The first error is kept until software clears IRQ_STATUS.WERR
      if (werr.valid && (!werr_valid_q || irq_clear[IRQB_WERR])) begin
        werr_valid_q <= 1'b1;
        werr_addr_q  <= werr.addr;
        werr_resp_q  <= werr.resp;
      end else if (irq_clear[IRQB_WERR]) begin
        werr_valid_q <= 1'b0;
        werr_addr_q  <= '0;
        werr_resp_q  <= '0;
      end
    end
  end

  // STATISTICS
  // The sums come from the counter alone and the amount only selects one, because the
  // stall and verify events arrive late in the cycle.
  function automatic logic [STAT_W-1:0] saturating_add(input logic [STAT_W-1:0] value,
                                                       input logic [1:0] amount);
    logic [STAT_W:0] sum[4];
    for (int step = 0; step < 4; step++) begin
      sum[step] = {1'b0, value} + (STAT_W + 1)'(step);
    end
    return sum[amount][STAT_W] ? '1 : sum[amount][STAT_W-1:0];
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat_rollback_q <= '0;
      stat_stall_q    <= '0;
      stat_verify_q   <= '0;
      stat_replay_q   <= '0;
      stat_rbtime_q   <= '0;
    end else begin
      stat_rollback_q <= saturating_add(stat_rollback_q, {1'b0, ctl.rb_done});
      stat_stall_q    <= saturating_add(stat_stall_q, {1'b0, ctl.fence_stall || ctl.port_stall});
      stat_verify_q   <= saturating_add(stat_verify_q, 2'(verify.valid[0]) + 2'(verify.valid[1]));
      stat_replay_q   <= saturating_add(stat_replay_q, {1'b0, fm.fault[FSRC_REPLAY]});
      if (ctl.rb_done) begin
        stat_rbtime_q <= ctl.rb_cycles;
      end
    end
  end

  // ACTIVE CONFIGURATION
  mode_e mode_next;

  always_comb begin
    if (lockstep_swap) mode_next = mode_write;
    else if (ctl.resync_ack) mode_next = mode_req_q;
    else mode_next = mode_act_q;
  end

  always_comb begin
    cfg.cfg            = '0;
    cfg.cfg.mode       = mode_act_q;
    cfg.cfg.mode_next  = mode_next;
    cfg.cfg.latency    = latency_act_q;
    cfg.cfg.wr_timeout = wr_timeout_q;
    cfg.cfg.region     = region_q;
    cfg.cfg.threshold  = thresh_q;
    cfg.cfg.leak       = leak_q;
  end

  // The protection type is accepted and not checked
  logic unused_prot;
  assign unused_prot = ^apb_pprot;

endmodule
