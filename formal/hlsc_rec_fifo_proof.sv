// Proof harness for record FIFO order and head visibility.
module hlsc_rec_fifo_proof
  import hlsc_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input mode_e                 mode,
    input logic                  flush,
    input logic                  seq_load,
    input logic      [SEQ_W-1:0] seq_value,
    input logic      [      1:0] wr_valid,
    input hlsc_rec_t [      1:0] wr_rec,
    input logic      [      1:0] pop,
    input logic      [     11:0] track_index
);

  localparam int unsigned NUM_W = 12;  // event counters, never wrap within the proof depth

  typedef logic [NUM_W-1:0] num_t;

  // UNIT
  hlsc_cfg_if cfg ();
  hlsc_rcv_if rcv ();
  hlsc_rec_if wr ();
  hlsc_head_if head ();

  // The FIFO reads no field of a record, so a few free bits spread over the fields are
  // enough to tell records apart and to catch a bank or lane mix-up.
  always_comb begin
    for (int s = 0; s < 2; s++) begin
      wr.rec[s]            = '0;
      wr.rec[s].seq[1:0]   = wr_rec[s].seq[1:0];
      wr.rec[s].ts[15]     = wr_rec[s].ts[15];
      wr.rec[s].pc[2]      = wr_rec[s].pc[2];
      wr.rec[s].npc[31]    = wr_rec[s].npc[31];
      wr.rec[s].val[0]     = wr_rec[s].val[0];
      wr.rec[s].csr_val[7] = wr_rec[s].csr_val[7];
    end
  end

  always_comb begin
    cfg.cfg      = '0;
    cfg.cfg.mode = mode;
  end

  assign rcv.busy         = 1'b0;
  assign rcv.discard      = 1'b0;
  assign rcv.drain        = 1'b0;
  assign rcv.flush        = flush;
  assign rcv.seq_load     = seq_load;
  assign rcv.seq_value    = seq_value;
  assign rcv.replay       = 1'b0;
  assign rcv.replay_end   = 1'b0;
  assign rcv.safe         = 1'b0;
  assign wr.valid         = wr_valid;
  assign wr.last_seq      = '0;
  assign wr.peek_last_seq = '0;
  assign head.pop         = pop;

  hlsc_rec_fifo dut (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .rcv  (rcv),
      .wr   (wr),
      .head (head)
  );

  // ENVIRONMENT
  logic started_q = 1'b0;
  mode_e mode_q;
  num_t track_index_q;
  logic empty_cmd;
  logic [1:0] in_valid;
  logic [1:0] in_count;

  assign empty_cmd = flush || seq_load;
  assign in_valid  = (mode != MODE_SPLIT && !empty_cmd) ? wr_valid : 2'b00;
  assign in_count  = 2'(in_valid[0]) + 2'(in_valid[1]);

  // Mode and tracked number are chosen once
  always_ff @(posedge clk) begin
    started_q     <= 1'b1;
    mode_q        <= mode;
    track_index_q <= track_index;
  end

  always_comb begin
    if (!started_q) assume (!rst_n);
    if (started_q) assume (mode == mode_q && track_index == track_index_q);
    assume (mode != 2'd3);
    assume (!wr_valid[1] || wr_valid[0]);
    assume (!pop[1] || pop[0]);
    assume (flush || (pop & ~head.valid) == '0);
    assume (!empty_cmd || wr_valid == '0);
    assume (!seq_load || flush || head.count == '0);
    assume (head.count + FIFO_CNT_W'(in_count) <= FIFO_CNT_W'(FIFO_DEPTH));
  end

  // REFERENCE ORDER
  // Records are numbered in arrival order. Emptying the FIFO drops every number not yet
  // taken.
  num_t in_q;
  num_t out_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_q  <= '0;
      out_q <= '0;
    end else if (empty_cmd) begin
      out_q <= in_q;
    end else begin
      in_q  <= in_q + num_t'(in_count);
      out_q <= out_q + num_t'(2'(pop[0]) + 2'(pop[1]));
    end
  end

  // TRACKED RECORD
  logic      tracked_q;
  hlsc_rec_t tracked_rec_q;
  logic      tracked;  // including a record arriving now
  hlsc_rec_t tracked_rec;

  always_comb begin
    tracked     = tracked_q;
    tracked_rec = tracked_rec_q;
    for (int s = 0; s < 2; s++) begin
      if (in_valid[s] && in_q + num_t'(s) == track_index) begin
        tracked     = 1'b1;
        tracked_rec = wr.rec[s];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || empty_cmd) tracked_q <= 1'b0;
    else tracked_q <= tracked;
    tracked_rec_q <= tracked_rec;
  end

  // PROPERTIES
  logic [1:0] at_head;

  assign at_head[0] = head.valid[0] && out_q == track_index;
  assign at_head[1] = head.valid[1] && out_q + num_t'(1) == track_index;

  always_ff @(posedge clk) begin
    if (started_q && rst_n && !empty_cmd) begin
      p_head_first : assert (!at_head[0] || (tracked && head.rec[0] == tracked_rec));
      p_head_second : assert (!at_head[1] || (tracked && head.rec[1] == tracked_rec));
      p_count : assert (num_t'(head.count) == in_q - out_q);
      p_valid_first : assert (head.count == '0 || head.valid[0]);
      p_valid_second : assert (head.count < FIFO_CNT_W'(2) || head.valid[1]);
    end
  end

  // TRAFFIC
  logic emptied_q;

  always_ff @(posedge clk) begin
    if (!rst_n) emptied_q <= 1'b0;
    else if (empty_cmd && head.count != '0) emptied_q <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      c_tracked_second : cover (at_head[1] && pop[1] && track_index == num_t'(5));
      c_tracked_after_ram : cover (at_head[0] && pop[0] && track_index == num_t'(12));
      c_tracked_after_flush : cover (at_head[0] && emptied_q && track_index != '0);
      c_deep : cover (head.count == FIFO_CNT_W'(14));
    end
  end

endmodule
