// Lead reads entering the load queue, and the retained side-effecting reads offered for replay.
interface hlsc_lq_if;
  import hlsc_pkg::*;

  // ALLOCATION AT THE LEAD ADDRESS HANDSHAKE
  logic              room;        // a load-queue entry is free
  logic              se_room;     // a retained side-effecting entry is free
  logic              alloc;       // a lead read was accepted
  logic              alloc_se;    // ... and it is side-effecting
  logic [SE_PTR_W-1:0] alloc_se_idx; // retained entry it took

  // FILL, IN READ ORDER, ONCE PER ENTRY
  logic              fill;
  hlsc_lq_entry_t         fill_entry;

  // SIDE-EFFECTING READ SENT, AND ITS RESPONSE (ALSO AFTER A ROLLBACK)
  logic              se_sent;
  logic [SE_PTR_W-1:0] se_sent_idx;
  logic              se_resp;
  logic [SE_PTR_W-1:0] se_resp_idx;
  logic [XLEN-1:0]   se_resp_data;
  logic [1:0]        se_resp_resp;

  // REPLAY OF RETAINED SIDE-EFFECTING READS
  logic              rp_valid;    // a retained entry is next
  hlsc_lq_entry_t         rp_entry;
  logic              rp_filled;
  logic [SE_PTR_W-1:0] rp_idx;
  logic              rp_take;     // the lead read matched and is answered from rp_entry
  logic              rp_miss;     // the lead read did not match: replay ends

  modport port(
      input room, input se_room, output alloc, output alloc_se, input alloc_se_idx,
      output fill, output fill_entry,
      output se_sent, output se_sent_idx, output se_resp, output se_resp_idx,
      output se_resp_data, output se_resp_resp,
      input rp_valid, input rp_entry, input rp_filled, input rp_idx,
      output rp_take, output rp_miss
  );

  modport repl(
      output room, output se_room, input alloc, input alloc_se, output alloc_se_idx,
      input fill, input fill_entry,
      input se_sent, input se_sent_idx, input se_resp, input se_resp_idx,
      input se_resp_data, input se_resp_resp,
      output rp_valid, output rp_entry, output rp_filled, output rp_idx,
      input rp_take, input rp_miss
  );
endinterface
