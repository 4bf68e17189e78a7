// Assertions on the APB protocol and the register state.
module hlsc_regs_chk
  import hlsc_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              psel,
    input logic              penable,
    input logic              pwrite,
    input logic              pready,
    input logic              pslverr,
    input logic  [     31:0] prdata,
    input mode_e             mode_act,
    input mode_e             mode_req,
    input logic  [LAT_W-1:0] latency_act,
    input logic  [LAT_W-1:0] latency_req,
    input logic  [WTO_W-1:0] wr_timeout,
    input logic              resync,
    input logic              resync_ack,
    input logic              safe
);

  // APB RESPONDER
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready);

  a_error_only_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> psel && penable);

  a_no_data_on_write :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && pwrite |-> prdata == '0);

  a_no_data_on_error :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> prdata == '0);

  // LEGAL STATE
  a_mode_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    mode_act != mode_e'(2'd3) && mode_req != mode_e'(2'd3));

  a_latency_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    latency_act >= LAT_W'(LAT_MIN) && latency_act <= LAT_W'(LAT_MAX) &&
    latency_req >= LAT_W'(LAT_MIN) && latency_req <= LAT_W'(LAT_MAX));

  a_timeout_legal :
  assert property (@(posedge clk) disable iff (!rst_n) wr_timeout != '0 && wr_timeout <= WTO_W'(6));

  // MODE CHANGES
  a_split_only_by_resync :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && mode_act != $past(
      mode_act
  ) && (mode_act == MODE_SPLIT || $past(
      mode_act
  ) == MODE_SPLIT) |-> $past(
      resync_ack
  ));

  a_latency_only_by_resync :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && latency_act != $past(
      latency_act
  ) |-> $past(
      resync_ack
  ));

  a_resync_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) resync_ack |=> !resync);

  a_no_resync_in_safe :
  assert property (@(posedge clk) disable iff (!rst_n) safe |=> !resync);

endmodule
