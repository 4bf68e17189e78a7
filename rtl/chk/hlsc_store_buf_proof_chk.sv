// Store buffer release order, gating and pointer order, as proved on the unit.
module hlsc_store_buf_proof_chk
  import hlsc_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input mode_e                     mode,
    input logic                      flush,
    input logic                      sbw_valid,
    input logic                      sbw_ready,
    input hlsc_wr_t                  sbw_wr,
    input logic     [           1:0] wchk_valid,
    input logic     [           1:0] wchk_take,
    input logic                      wr_req_valid,
    input logic                      wr_req_ready,
    input logic     [    ADDR_W-1:0] wr_req_addr,
    input logic     [           2:0] wr_req_size,
    input logic     [AXI_DATA_W-1:0] wr_req_data,
    input logic     [AXI_STRB_W-1:0] wr_req_strb,
    input logic                      sb_empty,
    input logic     [  SB_PTR_W-1:0] head_q,
    input logic     [  SB_PTR_W-1:0] issue_q,
    input logic     [  SB_PTR_W-1:0] ver_q,
    input logic     [  SB_PTR_W-1:0] tail_q
);

  localparam int unsigned RING = 512;  // more than the buffer can hold
  localparam logic [SB_PTR_W:0] DEPTH = (SB_PTR_W + 1)'(SB_DEPTH);

  typedef logic [31:0] num_t;
  typedef logic [SB_PTR_W-1:0] ptr_t;

  typedef struct packed {
    logic [ADDR_W-1:0] addr;
    logic [XLEN-1:0]   data;
    logic [3:0]        strb;
  } release_t;

  function automatic logic [2:0] form_size(input logic [3:0] strb);
    if (strb == 4'b1111) return 3'd2;
    if (strb == 4'b0011 || strb == 4'b1100) return 3'd1;
    return 3'd0;
  endfunction

  function automatic logic [SB_PTR_W:0] gap(input ptr_t from, input ptr_t to);
    logic [SB_PTR_W:0] diff;
    diff = {1'b0, to} - {1'b0, from};
    if (to < from) diff = diff + DEPTH;
    return diff;
  endfunction

  // REFERENCE ORDER
  // Legal writes are numbered in capture order. A flush in lockstep cuts the numbering back
  // to the first unverified write, whose number the next capture reuses.
  release_t ring_q[RING];
  num_t kept_q;
  num_t verified_q;
  num_t released_q;
  num_t kept_d;
  num_t verified_d;
  logic split_mode;
  logic cut;
  logic keep_legal;
  logic release_fire;
  logic [1:0] take_ok;
  logic [1:0] take_count;

  assign split_mode   = (mode == MODE_SPLIT);
  assign cut          = flush && !split_mode;
  assign keep_legal   = sbw_valid && sbw_ready && !cut && !sbw_wr.bad;
  assign release_fire = wr_req_valid && wr_req_ready;
  assign take_ok[0]   = wchk_take[0] && wchk_valid[0];
  assign take_ok[1]   = wchk_take[1] && take_ok[0] && wchk_valid[1];
  assign take_count   = 2'(take_ok[0]) + 2'(take_ok[1]);

  always_comb begin
    kept_d     = cut ? verified_q + num_t'(take_count) : kept_q + num_t'(keep_legal);
    verified_d = split_mode ? kept_d : verified_q + num_t'(take_count);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kept_q     <= '0;
      verified_q <= '0;
      released_q <= '0;
    end else begin
      kept_q     <= kept_d;
      verified_q <= verified_d;
      released_q <= released_q + num_t'(release_fire);
    end
    if (keep_legal)
      ring_q[kept_q%RING] <= '{addr: sbw_wr.addr, data: sbw_wr.data, strb: sbw_wr.strb};
  end

  release_t expected;
  logic expected_match;

  assign expected = ring_q[released_q%RING];
  assign expected_match = wr_req_addr == expected.addr && wr_req_size == form_size(
      expected.strb
  ) && wr_req_strb == (expected.addr[2] ? {expected.strb, 4'h0} : {4'h0, expected.strb}) &&
      wr_req_data == (expected.addr[2] ? {expected.data, 32'h0} : {32'h0, expected.data});

  // An illegal write verified in split mode holds the release until older writes are answered
  logic split_seen_q;

  always_ff @(posedge clk) begin
    if (!rst_n || (sb_empty && !split_mode)) split_seen_q <= 1'b0;
    else if (split_mode) split_seen_q <= 1'b1;
  end

  // RELEASE
  a_release_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_fire |-> released_q < kept_q && expected_match);

  a_release_verified :
  assert property (@(posedge clk) disable iff (!rst_n) wr_req_valid |-> released_q < verified_q);

  a_empty_all_released :
  assert property (@(posedge clk) disable iff (!rst_n)
      sb_empty |-> released_q == verified_q && !wr_req_valid);

  a_release_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      !split_mode && !split_seen_q && !wr_req_valid && released_q != verified_q |=> wr_req_valid);

  // POINTERS
  a_ptr_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      {1'b0, head_q} < DEPTH && {1'b0, issue_q} < DEPTH && {1'b0, ver_q} < DEPTH &&
      {1'b0, tail_q} < DEPTH &&
      (SB_PTR_W + 2)'(gap(
      head_q, issue_q
  )) + (SB_PTR_W + 2)'(gap(
      issue_q, ver_q
  )) + (SB_PTR_W + 2)'(gap(
      ver_q, tail_q
  )) <= (SB_PTR_W + 2)'(SB_DEPTH));

endmodule
