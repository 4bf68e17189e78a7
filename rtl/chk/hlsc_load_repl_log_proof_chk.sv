// Retained side-effecting reads kept at a rollback and replayed in order, as proved on the unit.
module hlsc_load_repl_log_proof_chk
  import hlsc_pkg::*;
#(
    parameter int unsigned DEPTH = SE_DEPTH
) (
    input logic                clk,
    input logic                rst_n,
    input logic                flush,
    input logic                replay,
    input logic                replay_end,
    input logic                alloc,
    input logic                alloc_se,
    input logic [SE_PTR_W-1:0] alloc_se_idx,
    input logic [  ADDR_W-1:0] alloc_addr,
    input logic [         2:0] alloc_size,
    input logic [         7:0] alloc_len,
    input logic                se_sent,
    input logic [SE_PTR_W-1:0] se_sent_idx,
    input logic                se_resp,
    input logic [SE_PTR_W-1:0] se_resp_idx,
    input logic [    XLEN-1:0] se_resp_data,
    input logic [         1:0] se_resp_resp,
    input logic [         1:0] free_cnt,
    input logic                rp_valid,
    input logic [  ADDR_W-1:0] rp_addr,
    input logic [         2:0] rp_size,
    input logic [         7:0] rp_len,
    input logic [    XLEN-1:0] rp_data,
    input logic [         1:0] rp_resp,
    input logic                rp_filled,
    input logic [SE_PTR_W-1:0] rp_idx,
    input logic                rp_take,
    input logic                rp_miss,
    input logic                rp_left_read
);

  localparam int unsigned RING = 2 * DEPTH;  // more than the unit can hold

  typedef logic [31:0] num_t;

  typedef struct {
    logic [SE_PTR_W-1:0] slot;
    logic [ADDR_W-1:0]   addr;
    logic [2:0]          size;
    logic [7:0]          len;
    num_t                lq_num;    // load-queue entry, numbered from reset
    logic                sent;
    logic                answered;
    logic [XLEN-1:0]     data;
    logic [1:0]          resp;
  } read_t;

  // REFERENCE
  // Live retained reads in acceptance order. Load-queue entries are numbered as they are
  // taken, and a flush rewinds the numbering to the oldest unverified one. The kept reads
  // are the youngest kept_q of the list.
  read_t list_q[RING];
  num_t first_q;  // oldest live read
  num_t count_q;
  num_t kept_q;
  num_t lq_alloc_q;
  num_t lq_ver_q;

  always_ff @(posedge clk) begin
    num_t first;
    num_t count;
    num_t kept;
    num_t lq_ver;
    if (!rst_n) begin
      first_q    <= '0;
      count_q    <= '0;
      kept_q     <= '0;
      lq_alloc_q <= '0;
      lq_ver_q   <= '0;
    end else begin
      first  = first_q;
      count  = count_q;
      kept   = kept_q;
      lq_ver = lq_ver_q + num_t'(free_cnt);

      // Sends and responses by the index of the entry
      for (int n = 0; n < RING; n++) begin
        if (num_t'(n) < count) begin
          if (se_sent && list_q[(first+num_t'(n))%RING].slot == se_sent_idx) begin
            list_q[(first+num_t'(n))%RING].sent <= 1'b1;
          end
          if (se_resp && list_q[(first+num_t'(n))%RING].slot == se_resp_idx &&
              list_q[(first+num_t'(n))%RING].sent) begin
            list_q[(first+num_t'(n))%RING].answered <= 1'b1;
            list_q[(first+num_t'(n))%RING].data     <= se_resp_data;
            list_q[(first+num_t'(n))%RING].resp     <= se_resp_resp;
          end
        end
      end

      // Verified reads leave from the front
      while (count > kept && list_q[first%RING].lq_num < lq_ver) begin
        first = first + 1;
        count = count - 1;
      end

      if (flush) begin
        // Kept up to the first read never sent
        while (count != 0 && !list_q[(first+count-1)%RING].sent) count = count - 1;
        kept = count;
        lq_alloc_q <= lq_ver;
      end else begin
        if (rp_take) begin
          list_q[(first+count-kept)%RING].lq_num <= lq_alloc_q;
          kept = kept - 1;
        end
        if (rp_miss || replay_end) begin
          count = count - kept;
          kept  = 0;
        end
        if (alloc_se) begin
          list_q[(first+count)%RING] <= '{
              slot: alloc_se_idx,
              addr: alloc_addr,
              size: alloc_size,
              len: alloc_len,
              lq_num: lq_alloc_q,
              sent: se_sent && se_sent_idx == alloc_se_idx,
              answered: 1'b0,
              data: '0,
              resp: '0
          };
          count = count + 1;
        end
        lq_alloc_q <= lq_alloc_q + num_t'(alloc);
      end

      first_q  <= first;
      count_q  <= count;
      kept_q   <= kept;
      lq_ver_q <= lq_ver;
    end
  end

  read_t next_kept;

  assign next_kept = list_q[(first_q+count_q-kept_q)%RING];

  // REPLAY
  a_live_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= num_t'(DEPTH) && kept_q <= count_q);

  a_offered_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      replay && kept_q != '0 |-> rp_valid && rp_idx == next_kept.slot &&
      rp_addr == next_kept.addr && rp_size == next_kept.size && rp_len == next_kept.len);

  a_offered_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      replay && kept_q != '0 |-> rp_filled == next_kept.answered &&
      (!next_kept.answered || (rp_data == next_kept.data && rp_resp == next_kept.resp)));

  a_left :
  assert property (@(posedge clk) disable iff (!rst_n) rp_left_read == (kept_q != '0));

  a_replay_only :
  assert property (@(posedge clk) disable iff (!rst_n) rp_valid |-> replay);

endmodule
