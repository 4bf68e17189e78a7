interface hlsc_tb_apb_if (
  input logic clk,
  input logic rst_n
);

  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0]  pstrb;
  logic [2:0]  pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;

  bit          busy;

  initial begin
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    pstrb   = '0;
    pprot   = '0;
  end

  // Inputs change at the falling edge, and the access phase ends at the rising
  // edge that samples PREADY high.
  task automatic access(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                        input logic [3:0] strb, output logic [31:0] rdata, output logic slverr);
    while (busy) @(negedge clk);
    busy = 1'b1;
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = write ? wdata : 32'h0;
    pstrb   = write ? strb : 4'h0;
    pprot   = 3'b001;
    @(negedge clk);
    penable = 1'b1;
    do @(posedge clk); while (pready !== 1'b1);
    rdata   = prdata;
    slverr  = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    busy    = 1'b0;
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    logic        slverr;
    access(1'b1, addr, data, 4'hF, rdata, slverr);
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data);
    logic slverr;
    access(1'b0, addr, 32'h0, 4'h0, data, slverr);
  endtask

  // Setup phase in the first cycle after reset. The call waits for rst_n high
  // and drives the setup phase at once, and the access phase follows.
  task automatic access_after_reset(input bit write, input logic [11:0] addr,
                                    input logic [31:0] wdata, output logic [31:0] rdata,
                                    output logic slverr, output bit ready_first);
    wait (rst_n === 1'b1);
    busy    = 1'b1;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = write ? wdata : 32'h0;
    pstrb   = write ? 4'hF : 4'h0;
    @(posedge clk);
    #1 penable = 1'b1;
    @(posedge clk);
    ready_first = pready === 1'b1;
    while (pready !== 1'b1) @(posedge clk);
    rdata   = prdata;
    slverr  = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    busy    = 1'b0;
  endtask

endinterface
