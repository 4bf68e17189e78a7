// Shadow of the verified architectural state, read back by the recovery sequencer.
module hlsc_checkpoint
  import hlsc_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
          hlsc_cfg_if.unit    cfg,
          hlsc_rcv_if.unit    rcv,
          hlsc_verify_if.snk  verify,
          hlsc_rec_if.snk     lead_rec,
          hlsc_shadow_if.ckpt shadow
);

  localparam int unsigned NUM_KEY = 7;
  localparam int unsigned NUM_ENTRIES = 2 ** SL_IDX_W;

  // Key-CSR order, same as the state-load index map from SL_MSTATUS on
  localparam int unsigned K_MSTATUS = 0;
  localparam int unsigned K_MEPC = 4;
  localparam int unsigned K_MCAUSE = 5;
  localparam int unsigned K_MTVAL = 6;
  localparam logic [NUM_KEY-1:0][11:0] KEY_ADDR = {
    CSR_MTVAL, CSR_MCAUSE, CSR_MEPC, CSR_MSCRATCH, CSR_MTVEC, CSR_MIE, CSR_MSTATUS
  };

  // RECORD SOURCE
  // Split mode has no compare, so the shadow follows the lead retirements as they leave trace_in.
  logic            split;
  logic      [1:0] src_valid;
  hlsc_rec_t [1:0] src_rec;

  assign split     = cfg.cfg.mode == MODE_SPLIT;
  assign src_valid = split ? lead_rec.valid : verify.valid;
  assign src_rec   = split ? lead_rec.rec : verify.rec;

  // WRITES OF EACH RECORD
  logic [1:0]                        rd_we;
  logic [1:0][NUM_KEY-1:0]           key_we;
  logic [1:0][NUM_KEY-1:0][XLEN-1:0] key_val;
  logic [1:0][   XLEN-1:0]           resume_pc;
  logic [1:0]                        is_trap;

  always_comb begin
    for (int r = 0; r < 2; r++) begin
      is_trap[r] = src_rec[r].kind == KIND_TRAP;
      rd_we[r] = src_valid[r] && (src_rec[r].rd != '0) && !is_trap[r] &&
          (src_rec[r].kind != KIND_STORE);
      resume_pc[r] = (src_rec[r].kind == KIND_STORE) ? src_rec[r].pc + 32'd4 : src_rec[r].npc;
      for (int k = 0; k < NUM_KEY; k++) begin
        key_we[r][k]  = src_valid[r] && !is_trap[r] && src_rec[r].csr_we &&
            (src_rec[r].csr_addr == KEY_ADDR[k]);
        key_val[r][k] = src_rec[r].csr_val;
      end
      if (src_valid[r] && is_trap[r]) begin
        key_we[r][K_MSTATUS]  = 1'b1;
        key_we[r][K_MEPC]     = 1'b1;
        key_we[r][K_MCAUSE]   = 1'b1;
        key_we[r][K_MTVAL]    = 1'b1;
        key_val[r][K_MSTATUS] = src_rec[r].insn;
        key_val[r][K_MEPC]    = src_rec[r].pc;
        key_val[r][K_MCAUSE]  = src_rec[r].val;
      end
    end
  end

  // SHADOW STATE
  logic [XLEN-1:0] xreg_q[1:31];
  logic [NUM_KEY-1:0][XLEN-1:0] key_q;
  logic [XLEN-1:0] pc_q;
  logic [SEQ_W-1:0] next_seq_q;
  logic [SEQ_W-1:0] last_seq_q;
  logic nmi_act_q;
  logic boot_q;  // lead record 0 not seen yet
  logic last;  // slot of the youngest applied record

  assign last = src_valid[1];

  // Slot 1 wins on the same register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 1; i < 32; i++) begin
        xreg_q[i] <= '0;
      end
    end else begin
      for (int i = 1; i < 32; i++) begin
        if (rd_we[1] && (src_rec[1].rd == 5'(i))) begin
          xreg_q[i] <= src_rec[1].val;
        end else if (rd_we[0] && (src_rec[0].rd == 5'(i))) begin
          xreg_q[i] <= src_rec[0].val;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      key_q <= '0;
    end else begin
      for (int k = 0; k < NUM_KEY; k++) begin
        if (key_we[1][k]) begin
          key_q[k] <= key_val[1][k];
        end else if (key_we[0][k]) begin
          key_q[k] <= key_val[0][k];
        end
      end
    end
  end

  // An NMI trap sets the in-service bit and any MRET clears it.
  logic nmi_act_d;

  always_comb begin
    nmi_act_d = nmi_act_q;
    for (int r = 0; r < 2; r++) begin
      if (src_valid[r] && is_trap[r] && (src_rec[r].trap_kind == TRAP_NMI)) begin
        nmi_act_d = 1'b1;
      end else if (src_valid[r] && (src_rec[r].kind == KIND_MRET)) begin
        nmi_act_d = 1'b0;
      end
    end
  end

  // Until a record is applied the resume PC is the PC of lead record 0, so that a rollback
  // before the first verified record restarts both cores where they began.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pc_q       <= '0;
      next_seq_q <= '0;
      last_seq_q <= '1;
      nmi_act_q  <= 1'b0;
      boot_q     <= 1'b1;
    end else begin
      if (src_valid[0]) begin
        pc_q       <= resume_pc[last];
        next_seq_q <= src_rec[last].seq + 1'b1;
        last_seq_q <= src_rec[last].seq;
        boot_q     <= 1'b0;
      end else if (boot_q && lead_rec.valid[0]) begin
        pc_q   <= lead_rec.rec[0].pc;
        boot_q <= 1'b0;
      end
      nmi_act_q <= nmi_act_d;
    end
  end

  // READ PORT
  logic [NUM_ENTRIES-1:0][XLEN-1:0] entry;

  always_comb begin
    entry = '0;
    for (int i = 1; i < 32; i++) begin
      entry[i] = xreg_q[i];
    end
    for (int k = 0; k < NUM_KEY; k++) begin
      entry[int'(SL_MSTATUS)+k] = key_q[k];
    end
    entry[SL_PC]      = pc_q;
    entry[SL_SEQ]     = XLEN'(next_seq_q);
    entry[SL_NMI_ACT] = XLEN'(nmi_act_q);
  end

  assign shadow.data[0]  = entry[shadow.idx[0]];
  assign shadow.data[1]  = entry[shadow.idx[1]];
  assign shadow.next_seq = next_seq_q;
  assign shadow.last_seq = last_seq_q;

endmodule
