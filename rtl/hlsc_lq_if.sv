// Lead reads entering the load queue, and the retained side-effecting reads offered for replay.
interface hlsc_lq_if;
  import hlsc_pkg::*;

  // ALLOCATION AT THE LEAD ADDRESS HANDSHAKE
  logic                          room;  // a load-queue entry is free
  logic                          se_room;  // a retained entry is free
  logic                          alloc;  // a lead read takes the next load-queue entry
  logic                          alloc_se;  // ... and a new retained entry
  logic           [SE_PTR_W-1:0] alloc_se_idx;  // retained entry it takes
  logic           [  ADDR_W-1:0] alloc_addr;
  logic           [         2:0] alloc_size;
  logic           [         7:0] alloc_len;

  // FILL, IN ALLOCATION ORDER, ONCE PER ENTRY
  logic                          fill;
  hlsc_lq_entry_t                fill_entry;

  // RETAINED READ TAKEN BY THE MUX, AND ITS RESPONSE (ALSO AFTER A ROLLBACK)
  logic                          se_sent;
  logic           [SE_PTR_W-1:0] se_sent_idx;
  logic                          se_resp;
  logic           [SE_PTR_W-1:0] se_resp_idx;
  logic           [    XLEN-1:0] se_resp_data;
  logic           [         1:0] se_resp_resp;

  // REPLAY OF RETAINED SIDE-EFFECTING READS
  logic                          rp_valid;  // a kept entry is next
  logic           [  ADDR_W-1:0] rp_addr;
  logic           [         2:0] rp_size;
  logic           [         7:0] rp_len;
  logic           [    XLEN-1:0] rp_data;
  logic           [         1:0] rp_resp;
  logic                          rp_filled;
  logic           [SE_PTR_W-1:0] rp_idx;
  logic                          rp_take;  // the lead read matched and is answered from the entry
  logic                          rp_miss;  // the lead read did not match, the replay ends

  modport port(
      input room,
      input se_room,
      output alloc,
      output alloc_se,
      input alloc_se_idx,
      output alloc_addr,
      output alloc_size,
      output alloc_len,
      output fill,
      output fill_entry,
      output se_sent,
      output se_sent_idx,
      output se_resp,
      output se_resp_idx,
      output se_resp_data,
      output se_resp_resp,
      input rp_valid,
      input rp_addr,
      input rp_size,
      input rp_len,
      input rp_data,
      input rp_resp,
      input rp_filled,
      input rp_idx,
      output rp_take,
      output rp_miss
  );

  modport repl(
      output room,
      output se_room,
      input alloc,
      input alloc_se,
      output alloc_se_idx,
      input alloc_addr,
      input alloc_size,
      input alloc_len,
      input fill,
      input fill_entry,
      input se_sent,
      input se_sent_idx,
      input se_resp,
      input se_resp_idx,
      input se_resp_data,
      input se_resp_resp,
      output rp_valid,
      output rp_addr,
      output rp_size,
      output rp_len,
      output rp_data,
      output rp_resp,
      output rp_filled,
      output rp_idx,
      input rp_take,
      input rp_miss
  );
endinterface
