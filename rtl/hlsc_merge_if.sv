// Store-buffer byte snapshot for a lead read, returned MERGE_LAT cycles after the request.
interface hlsc_merge_if;
  import hlsc_pkg::*;

  logic              req;
  logic [ADDR_W-1:2] addr;        // 32-bit word address
  logic              rsp_valid;
  logic [3:0]        rsp_mask;    // bytes held by the buffer
  logic [XLEN-1:0]   rsp_data;    // youngest held value of each byte
  logic              se_busy;     // a side-effecting store is not yet answered

  modport port(output req, output addr, input rsp_valid, input rsp_mask, input rsp_data,
               input se_busy);
  modport sb(input req, input addr, output rsp_valid, output rsp_mask, output rsp_data,
             output se_busy);
endinterface
