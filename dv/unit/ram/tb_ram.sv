// Testbench of the RAM wrapper over the geometries the design and the macro tiling use.
module tb_ram;

  localparam int unsigned LANES = 6;

  logic clk;
  int   errors[LANES];
  int   reads [LANES];
  bit   done  [LANES];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Record FIFO bank, load queue, odd sizes, one macro and a flop array
  tb_ram_lane #(
      .WIDTH(222),
      .DEPTH(256)
  ) u_bank (
      .clk   (clk),
      .errors(errors[0]),
      .reads (reads[0]),
      .done  (done[0])
  );

  tb_ram_lane #(
      .WIDTH(78),
      .DEPTH(256)
  ) u_load_queue (
      .clk   (clk),
      .errors(errors[1]),
      .reads (reads[1]),
      .done  (done[1])
  );

  tb_ram_lane #(
      .WIDTH(100),
      .DEPTH(200)
  ) u_odd (
      .clk   (clk),
      .errors(errors[2]),
      .reads (reads[2]),
      .done  (done[2])
  );

  tb_ram_lane #(
      .WIDTH(16),
      .DEPTH(300)
  ) u_three_rows (
      .clk   (clk),
      .errors(errors[3]),
      .reads (reads[3]),
      .done  (done[3])
  );

  tb_ram_lane #(
      .WIDTH(64),
      .DEPTH(128)
  ) u_one_macro (
      .clk   (clk),
      .errors(errors[4]),
      .reads (reads[4]),
      .done  (done[4])
  );

  tb_ram_lane #(
      .WIDTH(40),
      .DEPTH(100)
  ) u_flops (
      .clk   (clk),
      .errors(errors[5]),
      .reads (reads[5]),
      .done  (done[5])
  );

  initial begin
    int total_errors;
    int total_reads;
    wait (done.and() == 1'b1);
    total_errors = errors.sum();
    total_reads  = reads.sum();
    if (total_errors == 0 && total_reads > 0) begin
      $display("tb_ram: %0d reads checked", total_reads);
      $display("TEST PASSED");
    end else begin
      $display("tb_ram: %0d errors in %0d reads", total_errors, total_reads);
      $display("TEST FAILED");
      $fatal(1, "tb_ram failed");
    end
    $finish;
  end

endmodule
