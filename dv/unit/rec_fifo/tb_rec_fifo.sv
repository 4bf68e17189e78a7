// Unit testbench of the record FIFO against a queue model.
module tb_rec_fifo;
  import hlsc_pkg::*;

  localparam int unsigned CAPACITY = FIFO_DEPTH + 2;  // records always accepted
  localparam int unsigned HELD_CAPACITY = FIFO_DEPTH + 8;  // accepted while nothing is popped
  localparam int unsigned RAW_WORDS = (REC_W + 31) / 32;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  hlsc_cfg_if cfg ();
  hlsc_rcv_if rcv ();
  hlsc_rec_if wr ();
  hlsc_head_if head ();

  hlsc_rec_fifo u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .rcv  (rcv),
      .wr   (wr),
      .head (head)
  );

  // MODEL STATE
  hlsc_rec_t model_q[$];
  logic [SEQ_W-1:0] next_seq;
  int errors = 0;
  int checks = 0;
  int popped = 0;
  int start_popped;
  string phase = "reset";

  // STIMULUS KNOBS
  int in_max = 2;  // records offered per cycle, at most
  int in_weight = 50;  // percent chance of offering records
  int pop_mode = 0;  // 0 random, 1 none, 2 greedy
  bit expect_full_head = 1'b0;
  mode_e mode_req = MODE_ROLLBACK;  // applied at the next falling edge

  function automatic hlsc_rec_t random_record(input logic [SEQ_W-1:0] seq);
    logic [RAW_WORDS*32-1:0] raw;
    hlsc_rec_t rec;
    for (int i = 0; i < RAW_WORDS; i++) raw[i*32+:32] = $urandom;
    rec = hlsc_rec_t'(raw >> (RAW_WORDS * 32 - REC_W));
    rec.seq = seq;
    return rec;
  endfunction

  task automatic fail(input string what);
    errors++;
    $error("%0t, %s: %s", $time, phase, what);
  endtask

  // Drives every input at the falling edge and checks the head before the rising edge.
  task automatic cycle(input int offer, input bit flush = 1'b0, input bit load = 1'b0,
                       input logic [SEQ_W-1:0] load_value = '0);
    hlsc_rec_t incoming[$];
    hlsc_rec_t visible[$];
    int pops;
    bit writes;

    @(negedge clk);
    cfg.cfg.mode = mode_req;
    writes = cfg.cfg.mode != MODE_SPLIT && !flush && !load;
    if (head.count !== FIFO_CNT_W'(model_q.size())) begin
      fail($sformatf("count %0d, model %0d", head.count, model_q.size()));
    end

    wr.valid = '0;
    for (int i = 0; i < offer; i++) begin
      wr.rec[i]   = random_record(next_seq + SEQ_W'(i));
      wr.valid[i] = 1'b1;
      if (writes) incoming.push_back(wr.rec[i]);
    end
    if (offer < 2) wr.rec[1] = random_record(16'hdead);
    if (offer < 1) wr.rec[0] = random_record(16'hbeef);
    next_seq += SEQ_W'(offer);
    rcv.flush = flush;
    rcv.seq_load = load;
    rcv.seq_value = load_value;
    head.pop = '0;
    #1;

    // EXPECTED HEAD
    foreach (model_q[i]) if (visible.size() < 2) visible.push_back(model_q[i]);
    foreach (incoming[i]) if (visible.size() < 2) visible.push_back(incoming[i]);
    if (flush || load) visible.delete();

    if (!flush && !load) begin
      for (int k = 0; k < 2; k++) begin
        checks++;
        if (head.valid[k] !== (k < visible.size())) begin
          fail($sformatf(
               "head.valid[%0d] %b, model holds %0d visible", k, head.valid[k], visible.size()));
        end else if (k < visible.size() && head.rec[k] !== visible[k]) begin
          fail($sformatf("head.rec[%0d] seq %h, model seq %h", k, head.rec[k].seq, visible[k].seq));
        end
      end
      if (expect_full_head && head.valid !== 2'b11) fail("head not full at full throughput");
    end

    // POP CHOICE
    case (pop_mode)
      1: pops = 0;
      2: pops = visible.size();
      default: pops = $urandom_range(visible.size(), 0);
    endcase
    if (flush || load) pops = 0;
    head.pop = 2'((1 << pops) - 1);

    @(posedge clk);
    if (flush || load) begin
      model_q.delete();
      if (load) next_seq = load_value;
    end else begin
      foreach (incoming[i]) model_q.push_back(incoming[i]);
      repeat (pops) void'(model_q.pop_front());
      popped += pops;
    end
  endtask

  function automatic int offer_count();
    int offer;
    if ($urandom_range(99, 0) >= in_weight) return 0;
    offer = $urandom_range(in_max, 1);
    if (mode_req != MODE_SPLIT && model_q.size() + offer > CAPACITY) offer = 0;
    return offer;
  endfunction

  task automatic run(input int cycles);
    repeat (cycles) cycle(offer_count());
  endtask

  task automatic halt_and_flush(input bit load, input logic [SEQ_W-1:0] value);
    cycle(0);
    cycle(0, 1'b1, load, value);
  endtask

  initial begin
    rst_n = 1'b0;
    cfg.cfg = '0;
    cfg.cfg.mode = MODE_ROLLBACK;
    rcv.busy = 1'b0;
    rcv.discard = 1'b0;
    rcv.drain = 1'b0;
    rcv.flush = 1'b0;
    rcv.seq_load = 1'b0;
    rcv.seq_value = '0;
    rcv.replay = 1'b0;
    rcv.replay_end = 1'b0;
    rcv.safe = 1'b0;
    wr.valid = '0;
    wr.last_seq = '1;
    wr.peek_last_seq = '1;
    head.pop = '0;
    next_seq = '0;

    // Records arrive in the first cycle after reset
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // RANDOM TRAFFIC
    phase = "random traffic";
    run(3000);

    // BURST TO FULL AND DRAIN
    phase = "burst to full and drain";
    pop_mode = 1;
    in_weight = 100;
    while (model_q.size() < HELD_CAPACITY) begin
      cycle(model_q.size() + 2 <= HELD_CAPACITY ? 2 : 1);
    end
    run(20);
    pop_mode  = 2;
    in_weight = 0;
    while (model_q.size() != 0) run(1);

    // FULL THROUGHPUT NEAR FULL
    phase = "full throughput near full";
    pop_mode = 1;
    in_weight = 100;
    while (model_q.size() < FIFO_DEPTH - 2) cycle(2);
    pop_mode = 2;
    expect_full_head = 1'b1;
    start_popped = popped;
    repeat (2000) cycle(2);
    if (popped - start_popped != 4000) begin
      fail($sformatf("popped %0d of 4000 at full throughput", popped - start_popped));
    end
    expect_full_head = 1'b0;

    // POPS STOP AT FULL THROUGHPUT
    pop_mode = 1;
    while (model_q.size() < HELD_CAPACITY) begin
      cycle(model_q.size() + 2 <= HELD_CAPACITY ? 2 : 1);
    end
    pop_mode  = 2;
    in_weight = 0;
    while (model_q.size() != 0) run(1);

    // NEARLY EMPTY, GREEDY POPS
    phase = "nearly empty, greedy pops";
    pop_mode = 2;
    in_weight = 100;
    run(2000);
    in_weight = 60;
    run(2000);
    repeat (500) begin
      cycle(1);
      cycle(2);
      cycle(0);
    end

    // FLUSH AND RELOAD, ACROSS THE WRAP
    phase = "flush and reload, across the wrap";
    pop_mode = 0;
    in_weight = 70;
    run(300);
    halt_and_flush(1'b1, 16'hfff0);
    run(600);
    halt_and_flush(1'b0, '0);
    run(300);
    halt_and_flush(1'b0, '0);
    cycle(0, 1'b0, 1'b1, 16'h7ffe);
    run(300);
    halt_and_flush(1'b1, 16'hffff);
    cycle(2);

    // SPLIT MODE, THEN RESYNC
    phase = "split mode, then resync";
    run(200);
    halt_and_flush(1'b0, '0);
    mode_req = MODE_SPLIT;
    run(300);
    mode_req = MODE_DETECT;
    cycle(0, 1'b1, 1'b1, 16'h1234);
    run(500);

    // RESET IN MID-TRAFFIC
    phase = "reset in mid-traffic";
    in_weight = 100;
    pop_mode = 1;
    run(100);
    @(negedge clk);
    rst_n = 1'b0;
    wr.valid = '0;
    head.pop = '0;
    @(posedge clk);
    model_q.delete();
    next_seq = '0;
    @(negedge clk);
    rst_n = 1'b1;
    pop_mode = 0;
    in_weight = 80;
    run(1000);

    if (errors == 0 && checks > 0) begin
      $display("tb_rec_fifo: %0d head checks, %0d records popped", checks, popped);
      $display("TEST PASSED");
    end else begin
      $display("tb_rec_fifo: %0d errors in %0d head checks", errors, checks);
      $display("TEST FAILED");
      $fatal(1, "tb_rec_fifo failed");
    end
    $finish;
  end

endmodule
