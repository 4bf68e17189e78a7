// Lead read channel towards the interconnect, one ID, responses in order.
interface hlsc_rd_if;
  import hlsc_pkg::*;

  logic                  ar_valid;
  logic                  ar_ready;
  logic [ADDR_W-1:0]     ar_addr;
  logic [2:0]            ar_size;
  logic                  r_valid;
  logic                  r_ready;
  logic [AXI_DATA_W-1:0] r_data;
  logic [1:0]            r_resp;

  modport mst(output ar_valid, output ar_addr, output ar_size, input ar_ready,
              input r_valid, input r_data, input r_resp, output r_ready);
  modport slv(input ar_valid, input ar_addr, input ar_size, output ar_ready,
              output r_valid, output r_data, output r_resp, input r_ready);
endinterface
