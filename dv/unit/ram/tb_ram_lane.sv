// Random traffic on one RAM wrapper instance, checked against an array model.
module tb_ram_lane #(
    parameter int unsigned WIDTH  = 8,
    parameter int unsigned DEPTH  = 16,
    parameter int unsigned CYCLES = 4000
) (
    input  logic clk,
    output int   errors,
    output int   reads,
    output bit   done
);

  localparam int unsigned ADDR_BITS = $clog2(DEPTH);
  localparam int unsigned RAW_WORDS = (WIDTH + 31) / 32;

  logic                 we;
  logic [ADDR_BITS-1:0] waddr;
  logic [    WIDTH-1:0] wdata;
  logic                 re;
  logic [ADDR_BITS-1:0] raddr;
  logic [    WIDTH-1:0] rdata;

  hlsc_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk  (clk),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata),
      .re   (re),
      .raddr(raddr),
      .rdata(rdata)
  );

  logic [WIDTH-1:0] model[DEPTH];

  function automatic logic [WIDTH-1:0] random_word();
    logic [RAW_WORDS*32-1:0] raw;
    for (int i = 0; i < RAW_WORDS; i++) raw[i*32+:32] = $urandom;
    return raw[WIDTH-1:0];
  endfunction

  function automatic logic [ADDR_BITS-1:0] random_address();
    return ADDR_BITS'($urandom_range(DEPTH - 1, 0));
  endfunction

  initial begin
    automatic logic [WIDTH-1:0] expected;
    automatic bit pending = 1'b0;
    errors = 0;
    reads = 0;
    done = 1'b0;
    we = 1'b0;
    re = 1'b0;
    waddr = '0;
    raddr = '0;
    wdata = '0;

    // FILL
    for (int a = 0; a < DEPTH; a++) begin
      @(negedge clk);
      we = 1'b1;
      waddr = ADDR_BITS'(a);
      wdata = random_word();
      @(posedge clk);
      model[a] = wdata;
    end

    // RANDOM TRAFFIC
    // The read is checked at the falling edge after its rising edge. A write to the
    // address being read is avoided, because the macros leave it undefined.
    repeat (CYCLES) begin
      @(negedge clk);
      if (pending) begin
        reads++;
        if (rdata !== expected) begin
          errors++;
          $error("%0dx%0d: read %h, expected %h", WIDTH, DEPTH, rdata, expected);
        end
      end
      re = $urandom_range(3, 0) != 0;
      raddr = random_address();
      we = $urandom_range(1, 0) != 0;
      waddr = random_address();
      if (re && we && waddr == raddr) waddr = ADDR_BITS'((32'(waddr) + 1) % DEPTH);
      wdata = random_word();
      pending = re;
      expected = model[raddr];
      @(posedge clk);
      if (we) model[waddr] = wdata;
    end

    @(negedge clk);
    we = 1'b0;
    re = 1'b0;
    if (pending && rdata !== expected) errors++;
    done = 1'b1;
  end

endmodule
