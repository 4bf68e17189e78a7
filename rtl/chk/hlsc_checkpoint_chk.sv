// Assertions on the shadow updates and its read port.
module hlsc_checkpoint_chk
  import hlsc_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input mode_e                               mode,
    input logic      [      1:0]               verify_valid,
    input logic      [      1:0]               lead_valid,
    input logic      [ XLEN-1:0]               lead_pc,
    input logic      [      1:0][SL_IDX_W-1:0] shadow_idx,
    input logic      [      1:0][    XLEN-1:0] shadow_data,
    input logic      [SEQ_W-1:0]               shadow_next_seq,
    input logic      [SEQ_W-1:0]               shadow_last_seq,
    input logic      [      1:0]               src_valid,
    input hlsc_rec_t [      1:0]               src_rec,
    input logic      [ XLEN-1:0]               xreg_q         [1:31],
    input logic      [      6:0][    XLEN-1:0] key_q,
    input logic      [ XLEN-1:0]               pc_q,
    input logic                                nmi_act_q,
    input logic                                boot_q
);

  localparam int unsigned K_MSTATUS = 0;
  localparam int unsigned K_MEPC = 4;
  localparam int unsigned K_MCAUSE = 5;
  localparam int unsigned K_MTVAL = 6;

  /* verilator lint_off UNUSEDSIGNAL */  // only kind and rd matter
  function automatic logic writes_rd(input logic valid, input hlsc_rec_t rec);
    return valid && (rec.rd != '0) && !(rec.kind inside {KIND_STORE, KIND_TRAP});
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // YOUNGEST RECORD OF THE CYCLE
  /* verilator lint_off UNUSEDSIGNAL */  // only its state fields are checked
  hlsc_rec_t young;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      young_store;
  logic      young_trap;
  logic      young_rd;
  logic      old_rd;
  logic      old_wins;  // slot 0 writes a register that slot 1 leaves alone
  logic      boot_capture;
  logic      known;

  assign young = src_valid[1] ? src_rec[1] : src_rec[0];
  assign young_store = young.kind == KIND_STORE;
  assign young_trap = young.kind == KIND_TRAP;
  assign young_rd = writes_rd(src_valid[1], src_rec[1]);
  assign old_rd = writes_rd(src_valid[0], src_rec[0]);
  assign old_wins = old_rd && !(young_rd && (src_rec[1].rd == src_rec[0].rd));
  assign boot_capture = !src_valid[0] && boot_q && lead_valid[0];
  assign known = !$isunknown({shadow_data, shadow_next_seq, shadow_last_seq});

  // PREVIOUS CYCLE
  logic                       prev_live;
  logic                       prev_applied;
  logic                       prev_boot_capture;
  logic [ XLEN-1:0]           prev_lead_pc;
  logic [ XLEN-1:0]           prev_pc;
  logic [SEQ_W-1:0]           prev_seq;
  logic [ XLEN-1:0]           prev_resume;
  logic                       prev_trap;
  logic                       prev_nmi_trap;
  logic                       prev_mret;
  logic [ XLEN-1:0]           prev_mepc;
  logic [ XLEN-1:0]           prev_mcause;
  logic [ XLEN-1:0]           prev_mtval;
  logic [ XLEN-1:0]           prev_mstatus;
  logic [SEQ_W-1:0]           prev_next_seq;
  logic [      6:0][XLEN-1:0] prev_key;
  logic                       prev_young_rd;
  logic                       prev_old_rd;
  logic [      1:0][     4:0] prev_rd;
  logic [      1:0][XLEN-1:0] prev_val;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prev_live <= 1'b0;
    end else begin
      prev_live <= 1'b1;
    end
    prev_applied      <= src_valid[0];
    prev_boot_capture <= boot_capture;
    prev_lead_pc      <= lead_pc;
    prev_pc           <= pc_q;
    prev_seq          <= young.seq;
    prev_resume       <= young_store ? young.pc + 32'd4 : young.npc;
    prev_trap         <= src_valid[0] && young_trap;
    prev_nmi_trap     <= src_valid[0] && young_trap && (young.trap_kind == TRAP_NMI);
    prev_mret         <= src_valid[0] && (young.kind == KIND_MRET);
    prev_mepc         <= young.pc;
    prev_mcause       <= young.val;
    prev_mtval        <= young.csr_val;
    prev_mstatus      <= young.insn;
    prev_next_seq     <= shadow_next_seq;
    prev_key          <= key_q;
    prev_young_rd     <= young_rd;
    prev_old_rd       <= old_wins;
    prev_rd           <= {src_rec[1].rd, src_rec[0].rd};
    prev_val          <= {src_rec[1].val, src_rec[0].val};
  end

  // SOURCE
  a_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      src_valid == ((mode == MODE_SPLIT) ? lead_valid : verify_valid));

  a_source_order :
  assert property (@(posedge clk) disable iff (!rst_n) src_valid[1] |-> src_valid[0]);

  a_source_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      src_valid[0] |-> src_rec[0].seq == shadow_next_seq);

  a_source_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      src_valid[1] |-> src_rec[1].seq == src_rec[0].seq + 1'b1);

  // SEQUENCE AND PC
  a_seq_pair :
  assert property (@(posedge clk) disable iff (!rst_n) shadow_next_seq == shadow_last_seq + 1'b1);

  a_seq_applied :
  assert property (@(posedge clk) disable iff (!rst_n)
      prev_live && prev_applied |-> shadow_last_seq == prev_seq);

  a_pc_applied :
  assert property (@(posedge clk) disable iff (!rst_n)
      prev_live && prev_applied |-> pc_q == prev_resume);

  a_idle_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      prev_live && !prev_applied |-> (shadow_next_seq == prev_next_seq) && (key_q == prev_key));

  a_pc_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      prev_live && !prev_applied && !prev_boot_capture |-> pc_q == prev_pc);

  a_pc_boot :
  assert property (@(posedge clk) disable iff (!rst_n)
      prev_live && prev_boot_capture |-> (pc_q == prev_lead_pc) && !boot_q);

  a_boot_once :
  assert property (@(posedge clk) disable iff (!rst_n) !boot_q |=> !boot_q);

  // REGISTER WRITES
  a_reg_young :
  assert property (@(posedge clk) disable iff (!rst_n)
      prev_live && prev_young_rd |-> xreg_q[prev_rd[1]] == prev_val[1]);

  a_reg_old :
  assert property (@(posedge clk) disable iff (!rst_n)
      prev_live && prev_old_rd |-> xreg_q[prev_rd[0]] == prev_val[0]);

  // TRAPS AND NMI IN SERVICE
  a_trap_csrs :
  assert property (@(posedge clk) disable iff (!rst_n)
      prev_live && prev_trap |->
          (key_q[K_MEPC] == prev_mepc) && (key_q[K_MCAUSE] == prev_mcause) &&
          (key_q[K_MTVAL] == prev_mtval) && (key_q[K_MSTATUS] == prev_mstatus));

  a_nmi_taken :
  assert property (@(posedge clk) disable iff (!rst_n) prev_live && prev_nmi_trap |-> nmi_act_q);

  a_mret_clears :
  assert property (@(posedge clk) disable iff (!rst_n) prev_live && prev_mret |-> !nmi_act_q);

  // READ PORT
  for (genvar i = 0; i < 2; i++) begin : g_read
    a_read_x0 :
    assert property (@(posedge clk) disable iff (!rst_n)
        (shadow_idx[i] == '0) |-> (shadow_data[i] == '0));

    a_read_seq :
    assert property (@(posedge clk) disable iff (!rst_n)
        (shadow_idx[i] == SL_SEQ) |-> (shadow_data[i] == XLEN'(shadow_next_seq)));

    a_read_pc :
    assert property (@(posedge clk) disable iff (!rst_n)
        (shadow_idx[i] == SL_PC) |-> (shadow_data[i] == pc_q));

    a_read_nmi :
    assert property (@(posedge clk) disable iff (!rst_n)
        (shadow_idx[i] == SL_NMI_ACT) |-> (shadow_data[i] == XLEN'(nmi_act_q)));

    a_read_unmapped :
    assert property (@(posedge clk) disable iff (!rst_n)
        (shadow_idx[i] > SL_IDX_W'(SL_LAST)) |-> (shadow_data[i] == '0));
  end

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) known);

endmodule
