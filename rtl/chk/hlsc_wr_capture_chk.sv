// Assertions on the write capture queues and the burst drain.
module hlsc_wr_capture_chk
  import hlsc_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  awvalid,
    input logic                  awready,
    input logic                  wvalid,
    input logic                  wready,
    input logic                  capture,
    input logic                  head_done,
    input logic                  head_legal,
    input logic [  AXI_ID_W-1:0] head_id,
    input logic [    ADDR_W-1:0] head_addr,
    input logic [           7:0] head_len,
    input logic [           2:0] head_size,
    input logic [AXI_DATA_W-1:0] head_data,
    input logic [AXI_STRB_W-1:0] head_strb,
    input logic [           1:0] aw_cnt_q,
    input logic [           1:0] w_cnt_q,
    input logic [           7:0] beat_q,
    input logic                  drain,
    input logic                  bready,
    input logic                  resp_push,
    input logic                  resp_room,
    input logic                  resp_valid,
    input logic [           2:0] b_cnt_q
);

  // RESET
  a_reset_ready :
  assert property (@(posedge clk) !rst_n |-> !awready && !wready);

  // QUEUES
  a_aw_count :
  assert property (@(posedge clk) disable iff (!rst_n) aw_cnt_q <= 2'd2);

  a_w_count :
  assert property (@(posedge clk) disable iff (!rst_n) w_cnt_q <= 2'd2);

  a_aw_full :
  assert property (@(posedge clk) disable iff (!rst_n) aw_cnt_q == 2'd2 && !capture |-> !awready);

  a_w_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_cnt_q == 2'd2 && !capture && !drain |-> !wready);

  // A reset of one edge empties the queues by the next cycle.
  a_aw_step :
  assert property (@(posedge clk) disable iff (!rst_n) aw_cnt_q == (!$past(
      rst_n
  ) ? 2'd0 : $past(
      aw_cnt_q
  ) + 2'($past(
      awvalid && awready
  )) - 2'($past(
      capture
  ))));

  a_w_step :
  assert property (@(posedge clk) disable iff (!rst_n) w_cnt_q == (!$past(
      rst_n
  ) ? 2'd0 : $past(
      w_cnt_q
  ) + 2'($past(
      wvalid && wready
  )) - 2'($past(
      capture || drain
  ))));

  // BURST DRAIN
  a_capture_done :
  assert property (@(posedge clk) disable iff (!rst_n) capture |-> head_done);

  a_drain_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain |-> aw_cnt_q != '0 && w_cnt_q != '0 && !head_done && !capture);

  a_beat_range :
  assert property (@(posedge clk) disable iff (!rst_n) aw_cnt_q != '0 |-> beat_q <= head_len);

  a_beat_idle :
  assert property (@(posedge clk) disable iff (!rst_n) aw_cnt_q == '0 |-> beat_q == '0);

  a_legal_single :
  assert property (@(posedge clk) disable iff (!rst_n) head_done && head_legal |-> head_len == '0);

  // A complete head write stays unchanged until it is taken, so its users can hold a
  // transfer on it.
  a_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_done && !capture |=> head_done && $stable(
      {head_legal, head_id, head_addr, head_len, head_size, head_data, head_strb}
  ));

  // LOCAL RESPONSES
  a_resp_count :
  assert property (@(posedge clk) disable iff (!rst_n) b_cnt_q <= 3'd4);

  a_resp_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) resp_push |-> resp_room);

  a_resp_step :
  assert property (@(posedge clk) disable iff (!rst_n) b_cnt_q == (!$past(
      rst_n
  ) ? 3'd0 : $past(
      b_cnt_q
  ) + 3'($past(
      resp_push
  )) - 3'($past(
      resp_valid && bready
  ))));

  // COVER
  c_both_full :
  cover property (@(posedge clk) disable iff (!rst_n) aw_cnt_q == 2'd2 && w_cnt_q == 2'd2);
  c_burst_drain :
  cover property (@(posedge clk) disable iff (!rst_n) drain ##1 capture);
  c_resp_full :
  cover property (@(posedge clk) disable iff (!rst_n) !resp_room);

endmodule
