// Released single-beat writes towards the interconnect, one ID, responses in order.
interface hlsc_wr_if;
  import hlsc_pkg::*;

  logic                  req_valid;
  logic                  req_ready;
  logic [ADDR_W-1:0]     req_addr;
  logic [2:0]            req_size;
  logic [AXI_DATA_W-1:0] req_data;
  logic [AXI_STRB_W-1:0] req_strb;
  logic                  rsp_valid;   // always accepted
  logic [1:0]            rsp_resp;

  modport mst(output req_valid, output req_addr, output req_size, output req_data,
              output req_strb, input req_ready, input rsp_valid, input rsp_resp);
  modport slv(input req_valid, input req_addr, input req_size, input req_data,
              input req_strb, output req_ready, output rsp_valid, output rsp_resp);
endinterface
