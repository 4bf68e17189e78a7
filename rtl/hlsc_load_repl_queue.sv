// Load queue of lead read results and the trailing reads served from it in order.
module hlsc_load_repl_queue
  import hlsc_pkg::*;
#(
    parameter int unsigned DEPTH = LQ_DEPTH  // load-queue entries, a power of two
) (
    input logic clk,
    input logic rst_n,
    input logic lockstep,
    input logic discard,
    input logic halted,  // a read presented now is answered here
    input logic flush,
    hlsc_lq_if.repl lq,
    hlsc_verify_if.snk verify,
    hlsc_fault_if.src fault,
    // trailing reads answered here
    input logic ar_valid,
    output logic ar_ready,
    input logic [AXI_ID_W-1:0] ar_id,
    input logic [ADDR_W-1:0] ar_addr,
    input logic [2:0] ar_size,
    input logic [7:0] ar_len,
    output logic r_valid,
    input logic r_ready,
    output logic [AXI_ID_W-1:0] r_id,
    output logic [AXI_DATA_W-1:0] r_data,
    output logic [1:0] r_resp,
    output logic r_last,
    output logic busy,  // a trailing read is open here
    // load-queue position for the retained log
    output logic [$clog2(DEPTH)-1:0] alloc_idx,  // entry an allocation takes this cycle
    output logic [$clog2(DEPTH)-1:0] ver_idx,  // oldest unverified entry
    output logic [1:0] free_cnt  // entries verified this cycle
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned OPEN_MAX = 8;  // trailing reads accepted and not yet answered
  localparam int unsigned OPEN_W = $clog2(OPEN_MAX);
  // One answer slot per open read, so serving never waits on RREADY
  localparam int unsigned OUT_DEPTH = OPEN_MAX;
  localparam int unsigned OUT_W = $clog2(OUT_DEPTH);
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  typedef logic [PTR_W:0] lq_ptr_t;
  typedef logic [OPEN_W:0] open_ptr_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [ADDR_W-1:0]   addr;
    logic [2:0]          size;
    logic [7:0]          len;
    logic                local_ans;  // answered here, not from an entry
    logic                error;      // local answer is SLVERR
  } tread_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [XLEN-1:0]     word;
    logic                lane;
    logic [1:0]          resp;
    logic [7:0]          len;
  } answer_t;

  function automatic logic load_class(input rec_kind_e kind, input logic laf);
    return (kind == KIND_LOAD) || ((kind == KIND_TRAP) && laf);
  endfunction

  // LOAD-QUEUE POINTERS
  lq_ptr_t alloc_q;
  lq_ptr_t fill_q;
  lq_ptr_t trail_q;
  lq_ptr_t ver_q;
  lq_ptr_t ver_d;
  logic [1:0] freed;

  always_comb begin
    freed = '0;
    if (lockstep) begin
      freed = 2'(verify.valid[0] && load_class(verify.rec[0].kind, verify.rec[0].laf)) +
          2'(verify.valid[1] && load_class(verify.rec[1].kind, verify.rec[1].laf));
    end
  end

  assign ver_d = ver_q + lq_ptr_t'(freed);
  assign lq.room = rst_n && ((alloc_q - ver_q) != lq_ptr_t'(DEPTH));
  assign alloc_idx = alloc_q[PTR_W-1:0];
  assign ver_idx = ver_q[PTR_W-1:0];
  assign free_cnt = freed;

  // OPEN TRAILING READS
  tread_t [OPEN_MAX-1:0] tq_mem;
  open_ptr_t tq_wr_q;
  open_ptr_t tq_rd_q;
  logic [OPEN_W:0] open_q;  // accepted and not yet answered
  logic ar_fire;
  logic answered;
  tread_t tq_in;
  tread_t tq_head;

  always_comb begin
    tq_in.id        = ar_id;
    tq_in.addr      = ar_addr;
    tq_in.size      = ar_size;
    tq_in.len       = ar_len;
    tq_in.local_ans = !lockstep || halted;
    tq_in.error     = !lockstep && !halted;
  end

  assign ar_ready = rst_n && (open_q != (OPEN_W + 1)'(OPEN_MAX));
  assign ar_fire = ar_valid && ar_ready;
  assign tq_head = tq_mem[tq_rd_q[OPEN_W-1:0]];
  assign busy = (open_q != '0);

  // SERVE
  // A trailing read leaves the queue when its entry is filled. Reads still waiting when the
  // cores halt are answered OKAY with data 0.
  logic t1_valid_q;
  tread_t t1_q;
  logic t1_check_q;
  logic [OUT_W:0] out_cnt_q;
  logic tq_pending;
  logic serve_local;
  logic serve_entry;
  logic serve;

  assign tq_pending = (tq_wr_q != tq_rd_q);
  assign serve_local = tq_pending && (tq_head.local_ans || discard);
  assign serve_entry = tq_pending && !tq_head.local_ans && !discard && (trail_q != fill_q);
  assign serve = serve_local || serve_entry;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tq_wr_q    <= '0;
      tq_rd_q    <= '0;
      t1_valid_q <= 1'b0;
      t1_check_q <= 1'b0;
    end else begin
      if (ar_fire) tq_wr_q <= tq_wr_q + 1'b1;
      if (serve) tq_rd_q <= tq_rd_q + 1'b1;
      t1_valid_q <= serve;
      t1_check_q <= serve_entry;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_fire) tq_mem[tq_wr_q[OPEN_W-1:0]] <= tq_in;
    if (serve) begin
      t1_q           <= tq_head;
      t1_q.local_ans <= !serve_entry;
      t1_q.error     <= tq_head.error && !discard;
    end
  end

  // LOAD-QUEUE RAM
  // The side-effecting flag of an entry is kept for the record and not needed to serve it.
  // verilator lint_off UNUSEDSIGNAL
  hlsc_lq_entry_t entry;
  // verilator lint_on UNUSEDSIGNAL

  hlsc_ram_1r1w #(
      .WIDTH($bits(hlsc_lq_entry_t)),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk  (clk),
      .we   (lq.fill),
      .waddr(fill_q[PTR_W-1:0]),
      .wdata(lq.fill_entry),
      .re   (serve_entry),
      .raddr(trail_q[PTR_W-1:0]),
      .rdata(entry)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_q <= '0;
      fill_q  <= '0;
      trail_q <= '0;
      ver_q   <= '0;
    end else begin
      ver_q <= ver_d;
      if (flush) begin
        alloc_q <= ver_d;
        fill_q  <= ver_d;
        trail_q <= ver_d;
      end else begin
        if (lq.alloc) alloc_q <= alloc_q + 1'b1;
        if (lq.fill) fill_q <= fill_q + 1'b1;
        if (serve_entry) trail_q <= trail_q + 1'b1;
      end
    end
  end

  // ADDRESS CHECK
  // The fault is taken straight from the RAM word so that it follows the AR handshake or
  // the fill by no more than two cycles, whatever RREADY does.
  logic mismatch;

  assign mismatch = (entry.addr != t1_q.addr) || (entry.size != t1_q.size) ||
      (entry.len != t1_q.len);
  assign fault.valid = rst_n && t1_valid_q && t1_check_q && !discard && mismatch;

  always_comb begin
    fault.info     = '0;
    fault.info.src = FSRC_LOADADDR;
    fault.info.pc  = t1_q.addr;
  end

  // ANSWERS
  answer_t [OUT_DEPTH-1:0] out_mem;
  logic [OUT_W-1:0] out_wr_q;
  logic [OUT_W-1:0] out_rd_q;
  logic [7:0] beat_q;
  answer_t out_in;
  answer_t out_head;
  logic out_pop;
  logic held_q;  // the beat shown in the last cycle was not taken
  logic held_zero_q;  // ... and it was shown as a local answer
  logic show_zero;

  always_comb begin
    out_in.id   = t1_q.id;
    out_in.lane = t1_q.addr[2];
    out_in.len  = t1_q.len;
    if (t1_q.local_ans) begin
      out_in.word = '0;
      out_in.resp = t1_q.error ? RESP_SLVERR : RESP_OKAY;
    end else begin
      out_in.word = entry.data;
      out_in.resp = entry.resp;
    end
  end

  assign out_head  = out_mem[out_rd_q];
  assign r_valid   = rst_n && (out_cnt_q != '0);

  // While the cores halt every beat is shown as OKAY with data 0, also for an answer formed
  // before the halt. A beat already shown and not taken keeps its value, because a valid beat
  // must not change.
  assign show_zero = discard ? !held_q || held_zero_q : held_zero_q;

  always_comb begin
    r_id   = '0;
    r_data = '0;
    r_resp = RESP_OKAY;
    if (r_valid) begin
      r_id = out_head.id;
      if (!show_zero) begin
        r_data = out_head.lane ? {out_head.word, 32'h0} : {32'h0, out_head.word};
        r_resp = out_head.resp;
      end
    end
  end

  assign r_last   = r_valid && (beat_q == out_head.len);
  assign out_pop  = r_valid && r_ready && r_last;
  assign answered = out_pop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_wr_q    <= '0;
      out_rd_q    <= '0;
      out_cnt_q   <= '0;
      beat_q      <= '0;
      open_q      <= '0;
      held_q      <= 1'b0;
      held_zero_q <= 1'b0;
    end else begin
      held_q      <= r_valid && !r_ready;
      held_zero_q <= r_valid && !r_ready && show_zero;
      if (t1_valid_q) out_wr_q <= out_wr_q + 1'b1;
      if (out_pop) out_rd_q <= out_rd_q + 1'b1;
      out_cnt_q <= out_cnt_q + (OUT_W + 1)'(t1_valid_q) - (OUT_W + 1)'(out_pop);
      if (out_pop) beat_q <= '0;
      else if (r_valid && r_ready) beat_q <= beat_q + 8'd1;
      open_q <= open_q + (OPEN_W + 1)'(ar_fire) - (OPEN_W + 1)'(answered);
    end
  end

  always_ff @(posedge clk) begin
    if (t1_valid_q) out_mem[out_wr_q] <= out_in;
  end

endmodule
