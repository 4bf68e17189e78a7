// Assertions on the record FIFO: handshakes, capacity, head order and internal counts.
module hlsc_rec_fifo_chk
  import hlsc_pkg::*;
#(
    parameter int unsigned STAGE_DEPTH = 4,
    parameter int unsigned STAGE_CNT_W = 3,
    parameter int unsigned RAM_CNT_W = 10,
    parameter int unsigned PTR_W = 9,
    parameter int unsigned BANK_ADDR_W = 8
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input mode_e                                        mode,
    input logic                                         flush,
    input logic                                         seq_load,
    input logic      [      SEQ_W-1:0]                  seq_value,
    input logic      [            1:0]                  wr_valid,
    input hlsc_rec_t [            1:0]                  wr_rec,
    input logic      [            1:0]                  head_valid,
    input hlsc_rec_t [            1:0]                  head_rec,
    input logic      [            1:0]                  head_pop,
    input logic      [ FIFO_CNT_W-1:0]                  head_count,
    input logic      [            1:0]                  in_valid,
    input logic      [            1:0]                  in_count,
    input logic      [            1:0]                  pop_count,
    input logic      [STAGE_CNT_W-1:0]                  near_count,
    input logic      [  RAM_CNT_W-1:0]                  ram_count,
    input logic      [      PTR_W-1:0]                  read_ptr,
    input logic      [      PTR_W-1:0]                  write_ptr,
    input logic      [            1:0]                  bank_we,
    input logic      [            1:0][BANK_ADDR_W-1:0] bank_waddr,
    input logic      [            1:0]                  bank_re,
    input logic      [            1:0][BANK_ADDR_W-1:0] bank_raddr
);

  // SEQUENCE MODEL
  logic [SEQ_W-1:0] tail_seq;  // number of the next record written
  logic [SEQ_W-1:0] head_seq;  // number of the oldest record held

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_seq <= '0;
      head_seq <= '0;
    end else if (seq_load) begin
      tail_seq <= seq_value;
      head_seq <= seq_value;
    end else if (flush) begin
      head_seq <= tail_seq;
    end else begin
      tail_seq <= tail_seq + SEQ_W'(in_count);
      head_seq <= head_seq + SEQ_W'(pop_count);
    end
  end

  // HANDSHAKES
  a_wr_order :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid[1] |-> wr_valid[0]);

  a_head_order :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid[1] |-> head_valid[0]);

  a_pop_order :
  assert property (@(posedge clk) disable iff (!rst_n) head_pop[1] |-> head_pop[0]);

  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) !flush |-> (head_pop & ~head_valid) == '0);

  // Flush and reload come only while the cores are halted
  a_flush_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (flush || seq_load) |-> wr_valid == '0);

  a_load_empty :
  assert property (@(posedge clk) disable iff (!rst_n) seq_load && !flush |-> head_count == '0);

  // CAPACITY
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_count != '0 |-> ram_count + RAM_CNT_W'(in_count) <= RAM_CNT_W'(FIFO_DEPTH));

  a_ram_count_max :
  assert property (@(posedge clk) disable iff (!rst_n) ram_count <= RAM_CNT_W'(FIFO_DEPTH));

  a_near_count_max :
  assert property (@(posedge clk) disable iff (!rst_n) near_count <= STAGE_CNT_W'(STAGE_DEPTH));

  a_count_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_count == FIFO_CNT_W'(near_count) + FIFO_CNT_W'(ram_count));

  a_pointer_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_ptr - read_ptr == ram_count[PTR_W-1:0]);

  a_split_no_write :
  assert property (@(posedge clk) disable iff (!rst_n) mode == MODE_SPLIT |-> in_valid == '0);

  // HEAD VISIBILITY
  // The RAM holds records only while two are in flops, so the head always shows the
  // oldest two records, counting those arriving on wr.
  a_ram_behind_flops :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_count != '0 |-> near_count >= STAGE_CNT_W'(2));

  a_head_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      !flush && !seq_load |-> head_valid[0] == (head_count != '0 || in_valid[0]));

  a_head_second :
  assert property (@(posedge clk) disable iff (!rst_n)
      !flush && !seq_load |->
      head_valid[1] == (FIFO_CNT_W'(in_count) + head_count >= FIFO_CNT_W'(2)));

  // ORDER
  a_wr_seq0 :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid[0] |-> wr_rec[0].seq == tail_seq);

  a_wr_seq1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid[1] |-> wr_rec[1].seq == tail_seq + 1'b1);

  a_head_seq0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_valid[0] && !flush && !seq_load |-> head_rec[0].seq == head_seq);

  a_head_seq1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_valid[1] && !flush && !seq_load |-> head_rec[1].seq == head_seq + 1'b1);

  // RAM USE
  for (genvar b = 0; b < 2; b++) begin : g_bank
    a_no_read_during_write :
    assert property (@(posedge clk) disable iff (!rst_n)
        bank_we[b] && bank_re[b] |-> bank_waddr[b] != bank_raddr[b]);
  end

  // COVERAGE
  c_bypass_pop :
  cover property (@(posedge clk) disable iff (!rst_n) near_count == '0 && head_pop[0]);

  c_bypass_second :
  cover property (@(posedge clk) disable iff (!rst_n) near_count == STAGE_CNT_W'(1) && head_pop[1]);

  c_ram_full :
  cover property (@(posedge clk) disable iff (!rst_n) ram_count == RAM_CNT_W'(FIFO_DEPTH));

  c_two_through_ram :
  cover property (@(posedge clk) disable iff (!rst_n)
      ram_count != '0 && in_count == 2'd2 && pop_count == 2'd2);

  c_flush_nonempty :
  cover property (@(posedge clk) disable iff (!rst_n) flush && head_count != '0);

endmodule
