// Assertions on the store buffer handshakes, pointers and entry states.
module hlsc_store_buf_chk
  import hlsc_pkg::*;
#(
    parameter int unsigned DEPTH = SB_DEPTH
) (
    input logic                                                 clk,
    input logic                                                 rst_n,
    input mode_e                                                mode,
    input logic                                                 flush,
    input logic                                                 sbw_valid,
    input logic                                                 sbw_ready,
    input logic                                                 merge_req,
    input logic                                                 merge_rsp_valid,
    input logic        [                3:0]                    merge_rsp_mask,
    input logic        [           XLEN-1:0]                    merge_rsp_data,
    input logic                                                 merge_se_busy,
    input logic        [                1:0]                    wchk_valid,
    input hlsc_wr_t    [                1:0]                    wchk_ent,
    input logic                                                 wchk_room,
    input logic        [                1:0]                    wchk_take,
    input logic                                                 wr_req_valid,
    input logic                                                 wr_req_ready,
    input logic        [         ADDR_W-1:0]                    wr_req_addr,
    input logic        [                2:0]                    wr_req_size,
    input logic        [     AXI_DATA_W-1:0]                    wr_req_data,
    input logic        [     AXI_STRB_W-1:0]                    wr_req_strb,
    input logic                                                 wr_rsp_valid,
    input logic        [                1:0]                    wr_rsp_resp,
    input logic                                                 werr_valid,
    input logic        [                1:0]                    werr_resp,
    input logic                                                 sb_full,
    input logic                                                 sb_empty,
    input logic                                                 sb_written,
    input hlsc_wr_t    [          DEPTH-1:0]                    ent_q,
    input logic        [          DEPTH-1:0]                    ent_valid_q,
    input logic        [          DEPTH-1:0]                    ent_held_q,
    input logic        [          DEPTH-1:0]                    ent_se_q,
    input logic        [  $clog2(DEPTH)-1:0]                    head_q,
    input logic        [  $clog2(DEPTH)-1:0]                    issue_q,
    input logic        [                3:0][$clog2(DEPTH)-1:0] ver_q,
    input logic        [  $clog2(DEPTH)-1:0]                    tail_q,
    input logic        [$clog2(DEPTH+1)-1:0]                    held_cnt_q,
    input logic        [$clog2(DEPTH+1)-1:0]                    ready_cnt_q,
    input logic        [$clog2(DEPTH+1)-1:0]                    out_cnt_q,
    input logic        [$clog2(DEPTH+1)-1:0]                    total_cnt_q,
    input logic                                                 issue_bad_q,
    input logic signed [$clog2(DEPTH+1)+1:0]                    pend_q,
    input logic                                                 load,
    input logic                                                 drop,
    input logic                                                 rsp
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [CNT_W:0] num_t;

  localparam num_t FULL = num_t'(DEPTH);
  localparam logic signed [CNT_W+1:0] PEND_LIMIT = (CNT_W + 2)'(DEPTH);
  localparam logic signed [CNT_W+1:0] MARGIN = (CNT_W + 2)'(8);

  // Slot that lies n entries after ptr
  function automatic ptr_t slot_after(input ptr_t ptr, input num_t n);
    num_t sum;
    sum = num_t'(ptr) + n;
    while (sum >= FULL) sum = sum - FULL;
    return ptr_t'(sum);
  endfunction

  // Slots from first over count entries, wrapping
  function automatic logic [DEPTH-1:0] band(input ptr_t first, input num_t count);
    logic [DEPTH-1:0] bits;
    bits = '0;
    for (num_t n = 0; n < count; n++) bits[slot_after(first, n)] = 1'b1;
    return bits;
  endfunction

  num_t total;
  logic split_mode;
  logic signed [CNT_W+1:0] free_slots;
  logic [DEPTH-1:0] verified_kept_q;
  logic [DEPTH-1:0] answered_slot;

  assign total = num_t'(held_cnt_q) + num_t'(ready_cnt_q) + num_t'(out_cnt_q);
  assign split_mode = (mode == MODE_SPLIT);
  assign free_slots = PEND_LIMIT - $signed((CNT_W + 2)'(total));

  always_comb begin
    answered_slot = '0;
    if (rsp || drop) answered_slot[head_q] = 1'b1;
  end

  // Verified entries that must still be there next cycle
  always_ff @(posedge clk) begin
    verified_kept_q <= ent_valid_q & ~ent_held_q & ~answered_slot;
  end

  // RESET
  // Sampled on the falling edge so that a rising edge in reset has cleared the registers,
  // also when the simulation starts from a random state.
  a_quiet_in_reset :
  assert property (@(negedge clk) !rst_n && !$past(
      rst_n
  ) |-> !sbw_ready && !wchk_room && wchk_valid == '0 && !wr_req_valid && !werr_valid &&
      !merge_rsp_valid && !merge_se_busy);

  // OCCUPANCY AND POINTERS
  a_total_max :
  assert property (@(posedge clk) disable iff (!rst_n) total <= FULL);

  a_total_kept :
  assert property (@(posedge clk) disable iff (!rst_n) num_t'(total_cnt_q) == total);

  a_issue_form :
  assert property (@(posedge clk) disable iff (!rst_n)
      ready_cnt_q != '0 |-> issue_bad_q == ent_q[issue_q].bad);

  a_ptr_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      num_t'(head_q) < FULL && num_t'(issue_q) < FULL && num_t'(tail_q) < FULL &&
      num_t'(ver_q[0]) < FULL);

  a_ptr_chain :
  assert property (@(posedge clk) disable iff (!rst_n) slot_after(
      head_q, num_t'(out_cnt_q)
  ) == issue_q && slot_after(
      issue_q, num_t'(ready_cnt_q)
  ) == ver_q[0] && slot_after(
      ver_q[0], num_t'(held_cnt_q)
  ) == tail_q);

  a_ver_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) ver_q[1] == slot_after(
      ver_q[0], num_t'(1)
  ) && ver_q[2] == slot_after(
      ver_q[0], num_t'(2)
  ) && ver_q[3] == slot_after(
      ver_q[0], num_t'(3)
  ));

  a_valid_band :
  assert property (@(posedge clk) disable iff (!rst_n) ent_valid_q == band(head_q, total));

  a_held_band :
  assert property (@(posedge clk) disable iff (!rst_n) ent_held_q == band(
      ver_q[0], num_t'(held_cnt_q)
  ));

  a_split_no_held :
  assert property (@(posedge clk) disable iff (!rst_n) split_mode |=> held_cnt_q == '0);

  // Only a response, or the drop of an illegal write, may remove a verified entry, so a flush
  // never drops one
  a_verified_kept :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> (verified_kept_q & ~ent_valid_q) == '0);

  // CAPTURE
  a_ready_room :
  assert property (@(posedge clk) disable iff (!rst_n) sbw_ready == wchk_room);

  a_no_capture_full :
  assert property (@(posedge clk) disable iff (!rst_n) sbw_ready |-> total < FULL);

  a_room_follows :
  assert property (@(posedge clk) disable iff (!rst_n) sbw_ready == (total < FULL));

  // WRITE CHECK
  a_wchk_order :
  assert property (@(posedge clk) disable iff (!rst_n) wchk_valid[1] |-> wchk_valid[0]);

  a_wchk_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      wchk_valid[0] == (held_cnt_q != '0) && wchk_valid[1] == (held_cnt_q > CNT_W'(1)));

  a_wchk_ent0 :
  assert property (@(posedge clk) disable iff (!rst_n) wchk_valid[0] |-> wchk_ent[0] == ent_q[ver_q[0]]);

  a_wchk_ent1 :
  assert property (@(posedge clk) disable iff (!rst_n) wchk_valid[1] |-> wchk_ent[1] == ent_q[ver_q[1]]);

  a_take_order :
  assert property (@(posedge clk) disable iff (!rst_n) wchk_take[1] |-> wchk_take[0]);

  // The compare turns an illegal write into a lead-bus fault and never verifies it
  a_take_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(wchk_take[0] && wchk_ent[0].bad) && !(wchk_take[1] && wchk_ent[1].bad));

  a_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (wchk_take & ~wchk_valid) == '0);

  // RELEASE
  a_release_legal :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> !ent_q[issue_q].bad);

  a_drop_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      drop |-> ent_q[issue_q].bad && issue_q == head_q && out_cnt_q == '0 && !wr_req_valid);

  a_release_verified :
  assert property (@(posedge clk) disable iff (!rst_n)
      load |-> ent_valid_q[issue_q] && !ent_held_q[issue_q]);

  a_release_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      ready_cnt_q != '0 && !ent_q[issue_q].bad && (!wr_req_valid || wr_req_ready) |=> wr_req_valid);

  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_req_valid && !wr_req_ready |=> wr_req_valid && $stable(
      {wr_req_addr, wr_req_size, wr_req_data, wr_req_strb}
  ));

  a_rsp_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) wr_rsp_valid |-> out_cnt_q != '0);

  a_werr_resp :
  assert property (@(posedge clk) disable iff (!rst_n) werr_valid |-> werr_resp[1]);

  a_werr_raised :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp && wr_rsp_resp[1] |=> werr_valid && werr_resp == $past(
      wr_rsp_resp
  ));

  a_werr_only_error :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && werr_valid |-> $past(
      rsp && wr_rsp_resp[1]
  ));

  // MERGE
  a_merge_latency :
  assert property (@(posedge clk) disable iff (!rst_n) merge_req |-> ##3 merge_rsp_valid);

  a_merge_no_extra :
  assert property (@(posedge clk) disable iff (!rst_n) merge_rsp_valid |-> $past(merge_req, 3));

  a_merge_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_rsp_valid |-> (merge_rsp_data & ~{{8{merge_rsp_mask[3]}}, {8{merge_rsp_mask[2]}},
      {8{merge_rsp_mask[1]}}, {8{merge_rsp_mask[0]}}}) == '0);

  // STATUS
  a_se_busy :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> merge_se_busy == |(ent_valid_q & ent_se_q));

  a_empty :
  assert property (@(posedge clk) disable iff (!rst_n) sb_empty == (total == '0));

  a_written :
  assert property (@(posedge clk) disable iff (!rst_n) sb_written == (pend_q == '0));

  a_full :
  assert property (@(posedge clk) disable iff (!rst_n) sb_full == (free_slots < pend_q + MARGIN));

  a_pend_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      pend_q <= PEND_LIMIT && pend_q >= -PEND_LIMIT);

  // COVERAGE
  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) total == FULL);
  c_all_held :
  cover property (@(posedge clk) disable iff (!rst_n) num_t'(held_cnt_q) == FULL);
  c_flush_with_verified :
  cover property (@(posedge clk) disable iff (!rst_n) flush && ready_cnt_q != '0 && held_cnt_q != '0);
  c_take_two :
  cover property (@(posedge clk) disable iff (!rst_n) wchk_take == 2'b11);
  c_capture_take :
  cover property (@(posedge clk) disable iff (!rst_n) sbw_valid && sbw_ready && wchk_take != '0);
  c_drop :
  cover property (@(posedge clk) disable iff (!rst_n) drop);
  c_werr :
  cover property (@(posedge clk) disable iff (!rst_n) werr_valid);
  c_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) tail_q < head_q && total != '0);

endmodule
