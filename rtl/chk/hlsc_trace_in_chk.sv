// Assertions on commit-trace ingress: port protocol, numbering and record packing.
module hlsc_trace_in_chk
  import hlsc_pkg::*;
#(
    parameter bit IS_LEAD = 1'b1
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic      [      1:0]           cmt_valid,
    input logic      [      1:0][XLEN-1:0] cmt_insn,
    input logic      [      1:0]           cmt_st_we,
    input logic      [      1:0]           cmt_trap,
    input logic                            seq_load,
    input logic      [SEQ_W-1:0]           seq_value,
    input logic      [ TS_W-1:0]           now,
    input logic      [      1:0]           rec_valid,
    input hlsc_rec_t [      1:0]           rec,
    input logic      [SEQ_W-1:0]           last_seq,
    input logic      [SEQ_W-1:0]           peek_last_seq,
    input logic      [      1:0]           peek_valid,
    input hlsc_rec_t [      1:0]           peek_rec
);

  localparam logic [6:0] OPCODE_LOAD = 7'b0000011;
  localparam logic [6:0] OPCODE_STORE = 7'b0100011;
  localparam logic [XLEN-1:0] INSN_WFI = 32'h1050_0073;
  localparam logic [XLEN-1:0] INSN_MRET = 32'h3020_0073;

  // NUMBERING MODEL
  logic [SEQ_W-1:0] port_seq;  // number due to the next record on the commit port
  logic [SEQ_W-1:0] out_seq;  // number due to rec[0]
  logic [SEQ_W-1:0] port_base;
  logic             out_known;  // one cycle out of reset
  logic [SEQ_W-1:0] peek_q;

  assign port_base = seq_load ? seq_value : port_seq;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port_seq  <= '0;
      out_seq   <= '0;
      out_known <= 1'b0;
      peek_q    <= '1;
    end else begin
      port_seq  <= port_base + SEQ_W'(cmt_valid[0]) + SEQ_W'(cmt_valid[1]);
      out_seq   <= port_base;
      out_known <= 1'b1;
      peek_q    <= peek_last_seq;
    end
  end

  // COMMIT PORT
  a_slot1_alone :
  assert property (@(posedge clk) disable iff (!rst_n) cmt_valid[1] |-> cmt_valid[0])
  else $error("trace_in %s: slot 1 retired without slot 0", IS_LEAD ? "lead" : "trailing");

  a_load_halted :
  assert property (@(posedge clk) disable iff (!rst_n) seq_load |-> cmt_valid == '0);

  for (genvar s = 0; s < 2; s++) begin : g_port
    a_store_flag :
    assert property (@(posedge clk) disable iff (!rst_n)
        cmt_valid[s] && cmt_st_we[s] |-> !cmt_trap[s] && cmt_insn[s][6:0] == OPCODE_STORE);

    a_store_has_flag :
    assert property (@(posedge clk) disable iff (!rst_n)
        cmt_valid[s] && !cmt_trap[s] && cmt_insn[s][6:0] == OPCODE_STORE |-> cmt_st_we[s]);
  end

  // NUMBERING
  a_rec_order :
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid[1] |-> rec_valid[0]);

  a_seq_first :
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid[0] |-> rec[0].seq == out_seq);

  a_seq_second :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid[1] |-> rec[1].seq == rec[0].seq + 1'b1);

  a_last_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid == 2'b01 |-> last_seq == rec[0].seq);

  a_last_two :
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid[1] |-> last_seq == rec[1].seq);

  a_last_next :
  assert property (@(posedge clk) disable iff (!rst_n) out_known |-> last_seq == peek_q);

  a_last_before_next :
  assert property (@(posedge clk) disable iff (!rst_n) last_seq + 1'b1 == port_seq);

  a_peek_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmt_valid == '0 && !seq_load |-> peek_last_seq == last_seq);

  // COMMIT PORT VIEW
  function automatic hlsc_rec_t unstamped(input hlsc_rec_t r);
    hlsc_rec_t u;
    u    = r;
    u.ts = '0;
    return u;
  endfunction

  a_peek_valid :
  assert property (@(posedge clk) disable iff (!rst_n) out_known |-> rec_valid == $past(
      peek_valid
  ));

  a_peek_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      peek_valid[1] ? peek_last_seq == peek_rec[1].seq :
      peek_valid[0] ? peek_last_seq == peek_rec[0].seq : peek_last_seq == last_seq || seq_load);

  for (genvar i = 0; i < 2; i++) begin : g_peek
    a_peek_rec :
    assert property (@(posedge clk) disable iff (!rst_n) out_known && rec_valid[i] |-> unstamped(
        rec[i]
    ) == $past(
        unstamped(peek_rec[i])
    ));
  end

  // PACKING
  for (genvar i = 0; i < 2; i++) begin : g_rec
    a_stamp :
    assert property (@(posedge clk) disable iff (!rst_n) rec_valid[i] |-> rec[i].ts == now);

    a_trap_fields :
    assert property (@(posedge clk) disable iff (!rst_n)
        rec_valid[i] && rec[i].kind == KIND_TRAP |->
        rec[i].trap_kind != TRAP_NONE && rec[i].rd == '0 && !rec[i].csr_we
        && rec[i].strb == '0 && !rec[i].cnt_rd);

    a_trap_kind :
    assert property (@(posedge clk) disable iff (!rst_n)
        rec_valid[i] && rec[i].kind == KIND_TRAP |->
        (rec[i].trap_kind == TRAP_EXC) == !rec[i].val[XLEN-1]
        && (rec[i].trap_kind == TRAP_NMI) == (rec[i].val == NMI_CAUSE));

    a_no_trap_kind :
    assert property (@(posedge clk) disable iff (!rst_n)
        rec_valid[i] && rec[i].kind != KIND_TRAP |-> rec[i].trap_kind == TRAP_NONE && !rec[i].laf);

    a_laf :
    assert property (@(posedge clk) disable iff (!rst_n)
        rec_valid[i] && rec[i].kind == KIND_TRAP |->
        rec[i].laf == (rec[i].trap_kind == TRAP_EXC && rec[i].val == CAUSE_LAF));

    a_load_opcode :
    assert property (@(posedge clk) disable iff (!rst_n)
        rec_valid[i] && rec[i].kind == KIND_LOAD |-> rec[i].insn[6:0] == OPCODE_LOAD);

    a_store_fields :
    assert property (@(posedge clk) disable iff (!rst_n)
        rec_valid[i] && rec[i].kind == KIND_STORE |->
        rec[i].insn[6:0] == OPCODE_STORE && rec[i].rd == '0 && !rec[i].cnt_rd);

    a_strobe_store_only :
    assert property (@(posedge clk) disable iff (!rst_n)
        rec_valid[i] && rec[i].kind != KIND_STORE |-> rec[i].strb == '0);

    a_wfi :
    assert property (@(posedge clk) disable iff (!rst_n)
        rec_valid[i] && rec[i].kind == KIND_WFI |-> rec[i].insn == INSN_WFI);

    a_mret :
    assert property (@(posedge clk) disable iff (!rst_n)
        rec_valid[i] && rec[i].kind == KIND_MRET |-> rec[i].insn == INSN_MRET);

    a_counter_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        rec_valid[i] && rec[i].cnt_rd |->
        rec[i].kind == KIND_CSR && rec[i].rd != '0 && is_counter_csr(
        rec[i].insn[31:20]
    ));

    a_no_rd_no_val :
    assert property (@(posedge clk) disable iff (!rst_n)
        rec_valid[i] && rec[i].rd == '0
        && !(rec[i].kind inside {KIND_STORE, KIND_TRAP}) |-> rec[i].val == '0);

    a_csr_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
        rec_valid[i] && !rec[i].csr_we && rec[i].kind != KIND_TRAP |->
        rec[i].csr_addr == '0 && rec[i].csr_val == '0);
  end

  a_slots_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid[1] |-> !rec[0].slot && rec[1].slot);

  // COVERAGE
  c_two :
  cover property (@(posedge clk) disable iff (!rst_n) rec_valid == 2'b11);

  c_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) rec_valid[1] && rec[0].seq == '1);

  c_load :
  cover property (@(posedge clk) disable iff (!rst_n) seq_load);

  c_laf :
  cover property (@(posedge clk) disable iff (!rst_n) rec_valid[0] && rec[0].laf);

  c_nmi :
  cover property (@(posedge clk) disable iff (!rst_n) rec_valid[0] && rec[0].trap_kind == TRAP_NMI);

  c_counter_read :
  cover property (@(posedge clk) disable iff (!rst_n) rec_valid[0] && rec[0].cnt_rd);

endmodule
