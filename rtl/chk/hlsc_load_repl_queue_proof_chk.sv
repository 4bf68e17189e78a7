// Trailing reads answered in order from the lead's load-queue entries, as proved on the unit.
module hlsc_load_repl_queue_proof_chk
  import hlsc_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            discard,
    input logic                            flush,
    input logic                            fill,
    input hlsc_lq_entry_t                  fill_entry,
    input logic           [           1:0] free_cnt,
    input logic                            serve,
    input logic                            serve_entry,
    input logic                            ar_valid,
    input logic                            ar_ready,
    input logic           [  AXI_ID_W-1:0] ar_id,
    input logic                            ar_lane,      // address bit 2
    input logic           [           7:0] ar_len,
    input logic                            r_valid,
    input logic                            r_ready,
    input logic           [  AXI_ID_W-1:0] r_id,
    input logic           [AXI_DATA_W-1:0] r_data,
    input logic           [           1:0] r_resp,
    input logic                            r_last
);

  localparam int unsigned ENTRY_RING = 1024;  // more than the queue can hold
  localparam int unsigned READ_RING = 16;  // more than the open trailing reads

  typedef logic [31:0] num_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic                lane;
    logic [7:0]          len;
    logic                from_entry;
    logic [XLEN-1:0]     data;
    logic [1:0]          resp;
  } read_t;

  // REFERENCE
  // Entries are numbered in fill order, and a flush rewinds the numbering to the oldest
  // unverified entry. Trailing reads are numbered at their address handshake, and the
  // serve step records which entry, if any, answers each of them.
  hlsc_lq_entry_t entry_q[ENTRY_RING];
  read_t read_q[READ_RING];
  num_t ver_q;
  num_t fill_q;
  num_t trail_q;
  num_t ar_q;
  num_t served_q;
  num_t done_q;
  logic [7:0] beat_q;
  num_t ver_d;
  logic ar_fire;
  logic beat;
  logic burst_done;

  assign ver_d      = ver_q + num_t'(free_cnt);
  assign ar_fire    = ar_valid && ar_ready;
  assign beat       = r_valid && r_ready;
  assign burst_done = beat && r_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ver_q    <= '0;
      fill_q   <= '0;
      trail_q  <= '0;
      ar_q     <= '0;
      served_q <= '0;
      done_q   <= '0;
      beat_q   <= '0;
    end else begin
      ver_q <= ver_d;
      if (flush) begin
        fill_q  <= ver_d;
        trail_q <= ver_d;
      end else begin
        fill_q  <= fill_q + num_t'(fill);
        trail_q <= trail_q + num_t'(serve_entry);
      end
      ar_q     <= ar_q + num_t'(ar_fire);
      served_q <= served_q + num_t'(serve);
      done_q   <= done_q + num_t'(burst_done);
      if (burst_done) beat_q <= '0;
      else if (beat) beat_q <= beat_q + 8'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && !flush && fill) entry_q[fill_q%ENTRY_RING] <= fill_entry;
    if (rst_n && ar_fire) begin
      read_q[ar_q%READ_RING].id   <= ar_id;
      read_q[ar_q%READ_RING].lane <= ar_lane;
      read_q[ar_q%READ_RING].len  <= ar_len;
    end
    if (rst_n && serve) begin
      read_q[served_q%READ_RING].from_entry <= serve_entry;
      read_q[served_q%READ_RING].data       <= entry_q[trail_q%ENTRY_RING].data;
      read_q[served_q%READ_RING].resp       <= entry_q[trail_q%ENTRY_RING].resp;
    end
  end

  read_t burst;

  assign burst = read_q[done_q%READ_RING];

  // ORDER
  a_entry_exists :
  assert property (@(posedge clk) disable iff (!rst_n) serve_entry |-> trail_q < fill_q);

  a_served_open :
  assert property (@(posedge clk) disable iff (!rst_n) serve |-> served_q < ar_q);

  a_burst_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_valid |-> done_q < served_q && r_id == burst.id && r_last == (beat_q == burst.len) &&
      (burst.lane ? r_data[31:0] == '0 : r_data[AXI_DATA_W-1:32] == '0));

  // LOCAL ANSWERS IN A HALT
  // While discard is high every beat is OKAY with data 0, except a beat shown before and not
  // yet taken, which keeps its value.
  logic held_q;
  logic held_zero_q;
  logic zero_now;

  assign zero_now = discard ? !held_q || held_zero_q : held_zero_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q      <= 1'b0;
      held_zero_q <= 1'b0;
    end else begin
      held_q      <= r_valid && !r_ready;
      held_zero_q <= r_valid && !r_ready && zero_now;
    end
  end

  a_entry_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_valid && burst.from_entry && !zero_now |-> r_resp == burst.resp &&
      r_data == (burst.lane ? {burst.data, 32'h0} : {32'h0, burst.data}));

  a_halt_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_valid && zero_now |-> r_resp == 2'b00 && r_data == '0);

endmodule
