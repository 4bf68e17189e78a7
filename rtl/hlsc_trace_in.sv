// Commit-trace ingress of one core: registers, numbers, classifies and packs its retirements.
module hlsc_trace_in
  import hlsc_pkg::*;
#(
    // Both instances behave alike, the flag names the core for debug and the checker
    /* verilator lint_off UNUSEDPARAM */
    parameter bit IS_LEAD = 1'b1
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic            [1:0]             cmt_valid,
    input logic            [1:0][  XLEN-1:0] cmt_pc,
    input logic            [1:0][  XLEN-1:0] cmt_npc,
    input logic            [1:0][  XLEN-1:0] cmt_insn,
    input logic            [1:0]             cmt_rd_we,
    input logic            [1:0][       4:0] cmt_rd,
    input logic            [1:0][  XLEN-1:0] cmt_rd_val,
    // Stores are classified by opcode, the bound checker holds the flag against it
    /* verilator lint_off UNUSEDSIGNAL */
    input logic            [1:0]             cmt_st_we,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic            [1:0][ADDR_W-1:0] cmt_st_addr,
    input logic            [1:0][  XLEN-1:0] cmt_st_data,
    input logic            [1:0][       3:0] cmt_st_strb,
    input logic            [1:0]             cmt_csr_we,
    input logic            [1:0][      11:0] cmt_csr_addr,
    input logic            [1:0][  XLEN-1:0] cmt_csr_val,
    input logic            [1:0]             cmt_trap,
    input logic            [1:0][  XLEN-1:0] cmt_cause,
    input logic            [1:0][  XLEN-1:0] cmt_mtval,
    input logic            [1:0][  XLEN-1:0] cmt_mstatus,
          hlsc_cfg_if.unit                   cfg,
          hlsc_rcv_if.unit                   rcv,
          hlsc_time_if.snk                   timebase,
          hlsc_rec_if.src                    rec
);

  // DECODE CONSTANTS
  localparam logic [6:0] OPCODE_LOAD = 7'b0000011;
  localparam logic [6:0] OPCODE_STORE = 7'b0100011;
  localparam logic [6:0] OPCODE_SYSTEM = 7'b1110011;
  localparam logic [XLEN-1:0] INSN_WFI = 32'h1050_0073;
  localparam logic [XLEN-1:0] INSN_MRET = 32'h3020_0073;

  // PER-SLOT CLASSIFICATION
  hlsc_rec_t slot_rec[2];  // seq and ts are filled in later

  for (genvar s = 0; s < 2; s++) begin : g_slot
    logic       [     6:0] opcode;
    logic       [     2:0] funct3;
    logic                  writes_rd;
    logic       [XLEN-1:0] lane_mask;
    rec_kind_e             kind;
    trap_kind_e            trap_kind;

    assign opcode = cmt_insn[s][6:0];
    assign funct3 = cmt_insn[s][14:12];
    assign writes_rd = cmt_rd_we[s] && cmt_rd[s] != '0;
    assign lane_mask = {
      {8{cmt_st_strb[s][3]}}, {8{cmt_st_strb[s][2]}}, {8{cmt_st_strb[s][1]}}, {8{cmt_st_strb[s][0]}}
    };

    always_comb begin
      kind      = KIND_OTHER;
      trap_kind = TRAP_NONE;
      if (cmt_trap[s]) begin
        kind = KIND_TRAP;
        if (!cmt_cause[s][XLEN-1]) trap_kind = TRAP_EXC;
        else if (cmt_cause[s] == NMI_CAUSE) trap_kind = TRAP_NMI;
        else trap_kind = TRAP_IRQ;
      end else if (opcode == OPCODE_LOAD) begin
        kind = KIND_LOAD;
      end else if (opcode == OPCODE_STORE) begin
        kind = KIND_STORE;
      end else if (cmt_insn[s] == INSN_WFI) begin
        kind = KIND_WFI;
      end else if (cmt_insn[s] == INSN_MRET) begin
        kind = KIND_MRET;
      end else if (opcode == OPCODE_SYSTEM && funct3 != '0) begin
        kind = KIND_CSR;
      end
    end

    // Fields that carry no information are zeroed so that the two cores compare equal
    // whatever they leave on unused commit-port lanes.
    always_comb begin
      slot_rec[s]           = '0;
      slot_rec[s].kind      = kind;
      slot_rec[s].trap_kind = trap_kind;
      slot_rec[s].slot      = 1'(s);
      case (kind)
        KIND_TRAP: begin
          slot_rec[s].laf     = trap_kind == TRAP_EXC && cmt_cause[s] == CAUSE_LAF;
          slot_rec[s].pc      = cmt_pc[s];
          slot_rec[s].insn    = cmt_mstatus[s];
          slot_rec[s].npc     = cmt_npc[s];
          slot_rec[s].val     = cmt_cause[s];
          slot_rec[s].csr_val = cmt_mtval[s];
        end
        KIND_STORE: begin
          slot_rec[s].pc       = cmt_pc[s];
          slot_rec[s].insn     = cmt_insn[s];
          slot_rec[s].npc      = cmt_st_data[s] & lane_mask;
          slot_rec[s].val      = cmt_st_addr[s];
          slot_rec[s].strb     = cmt_st_strb[s];
          slot_rec[s].csr_we   = cmt_csr_we[s];
          slot_rec[s].csr_addr = cmt_csr_we[s] ? cmt_csr_addr[s] : '0;
          slot_rec[s].csr_val  = cmt_csr_we[s] ? cmt_csr_val[s] : '0;
        end
        default: begin
          slot_rec[s].cnt_rd = kind == KIND_CSR && writes_rd && is_counter_csr(cmt_insn[s][31:20]);
          slot_rec[s].pc = cmt_pc[s];
          slot_rec[s].insn = cmt_insn[s];
          slot_rec[s].npc = cmt_npc[s];
          slot_rec[s].rd = writes_rd ? cmt_rd[s] : '0;
          slot_rec[s].val = writes_rd ? cmt_rd_val[s] : '0;
          slot_rec[s].csr_we = cmt_csr_we[s];
          slot_rec[s].csr_addr = cmt_csr_we[s] ? cmt_csr_addr[s] : '0;
          slot_rec[s].csr_val = cmt_csr_we[s] ? cmt_csr_val[s] : '0;
        end
      endcase
    end
  end

  // COMPACTION
  // Slot 1 alone breaks the port protocol. It is still taken, as the older record.
  logic [1:0] take;
  hlsc_rec_t take_rec[2];

  assign take[0]     = |cmt_valid;
  assign take[1]     = &cmt_valid;
  assign take_rec[0] = cmt_valid[0] ? slot_rec[0] : slot_rec[1];
  assign take_rec[1] = slot_rec[1];

  // NUMBERING
  logic [SEQ_W-1:0] next_seq_q;  // number of the next record
  logic [SEQ_W-1:0] last_seq_q;
  logic [SEQ_W-1:0] base_seq;
  logic [SEQ_W-1:0] base_last;
  logic [SEQ_W-1:0] base_second;
  logic [SEQ_W-1:0] peek_seq;
  logic [SEQ_W-1:0] next_seq_new;

  always_comb begin
    if (rcv.seq_load) begin
      base_last = rcv.seq_value - 1'b1;
      base_seq  = rcv.seq_value;
    end else begin
      base_last = last_seq_q;
      base_seq  = next_seq_q;
    end
    base_second = base_seq + 1'b1;

    case (take)
      2'b01:   peek_seq = base_seq;
      2'b11:   peek_seq = base_second;
      default: peek_seq = base_last;
    endcase
    next_seq_new = peek_seq + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_seq_q <= '0;
      last_seq_q <= '1;
    end else begin
      next_seq_q <= next_seq_new;
      last_seq_q <= peek_seq;
    end
  end

  // OUTPUT REGISTER
  logic [1:0] valid_q;
  hlsc_rec_t rec_q[2];

  always_ff @(posedge clk) begin
    if (!rst_n) valid_q <= '0;
    else valid_q <= take;
  end

  always_ff @(posedge clk) begin
    if (take[0]) begin
      rec_q[0]     <= take_rec[0];
      rec_q[0].seq <= base_seq;
    end
    if (take[1]) begin
      rec_q[1]     <= take_rec[1];
      rec_q[1].seq <= base_second;
    end
  end

  // Records are stamped in the cycle they are presented
  always_comb begin
    for (int i = 0; i < 2; i++) begin
      rec.rec[i]    = rec_q[i];
      rec.rec[i].ts = timebase.now;
    end
  end

  assign rec.valid         = valid_q;
  assign rec.last_seq      = last_seq_q;
  assign rec.peek_last_seq = peek_seq;

  // COMMIT PORT VIEW
  always_comb begin
    rec.peek_valid      = take;
    rec.peek_rec[0]     = take_rec[0];
    rec.peek_rec[0].seq = base_seq;
    rec.peek_rec[1]     = take_rec[1];
    rec.peek_rec[1].seq = base_second;
  end

endmodule
