// One-write one-read RAM with a registered read port.
module hlsc_ram_1r1w #(
    parameter int unsigned WIDTH,
    parameter int unsigned DEPTH
) (
    input  logic                     clk,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] waddr,
    input  logic [        WIDTH-1:0] wdata,
    input  logic                     re,
    input  logic [$clog2(DEPTH)-1:0] raddr,
    output logic [        WIDTH-1:0] rdata
);

  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (we) mem[waddr] <= wdata;
  end

  // A read of the word written in the same cycle returns the old word here, but the
  // macros leave it undefined. Callers must avoid it, and the bound checker flags it.
  always_ff @(posedge clk) begin
    if (re) rdata <= mem[raddr];
  end

endmodule
