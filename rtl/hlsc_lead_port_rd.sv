// Lead read path with in-order answers, store-buffer merge, load-queue fill and replay.
module hlsc_lead_port_rd
  import hlsc_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
          hlsc_cfg_if.unit   cfg,
          hlsc_rcv_if.unit   rcv,
          hlsc_axi_if.slv    axi,
          hlsc_merge_if.port merge,
          hlsc_rd_if.mst     rd,
          hlsc_lq_if.port    lq,
    input logic              wr_idle,
    input logic              wr_clear,
    input logic              w_ahead
);

  localparam int unsigned SLOT_W = $clog2(RD_OUTST);
  // Reads sent before a rollback can still be on the way after it, so the list of reads
  // owed a response is twice the open-read limit. Acceptance keeps the open reads and these
  // orphans within it.
  localparam int unsigned SENT_DEPTH = 2 * RD_OUTST;
  localparam int unsigned SENT_W = $clog2(SENT_DEPTH);
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [SLOT_W:0] slot_ptr_t;
  typedef logic [SENT_W:0] sent_ptr_t;

  typedef enum logic [1:0] {
    READ_SEND   = 2'd0,  // sent to the interconnect
    READ_ERROR  = 2'd1,  // illegal form, answered SLVERR here
    READ_REPLAY = 2'd2,  // answered from a retained entry
    READ_DROP   = 2'd3   // accepted during a halt, answered OKAY with data 0 and never sent
  } read_kind_e;

  typedef struct packed {
    slot_t               slot;
    logic                orphan;  // its read was answered locally, the response is not wanted
    logic                has_se;
    logic [SE_PTR_W-1:0] se_idx;
    logic                lane;    // address bit 2
  } sent_t;

  function automatic logic aligned(input logic [2:0] size, input logic [1:0] offset);
    case (size)
      3'd0:    return 1'b1;
      3'd1:    return !offset[0];
      default: return offset == 2'b00;
    endcase
  endfunction

  // OPEN READS
  logic [RD_OUTST-1:0][AXI_ID_W-1:0] slot_id;
  logic [RD_OUTST-1:0][ADDR_W-1:0] slot_addr;
  logic [RD_OUTST-1:0][2:0] slot_size;
  logic [RD_OUTST-1:0][7:0] slot_len;
  read_kind_e [RD_OUTST-1:0] slot_kind;
  logic [RD_OUTST-1:0] slot_se;  // legal read of a side-effecting region
  logic [RD_OUTST-1:0] slot_lq;  // took a load-queue entry
  logic [RD_OUTST-1:0] slot_has_se;  // took a new retained entry
  logic [RD_OUTST-1:0][SE_PTR_W-1:0] slot_se_idx;  // retained entry, new or replayed
  logic [RD_OUTST-1:0] slot_rsp;  // data and response known
  logic [RD_OUTST-1:0][XLEN-1:0] slot_data;
  logic [RD_OUTST-1:0][1:0] slot_resp;
  logic [RD_OUTST-1:0] slot_snap;  // merge snapshot known
  logic [RD_OUTST-1:0][3:0] slot_mask;
  logic [RD_OUTST-1:0][XLEN-1:0] slot_merge;
  logic [RD_OUTST-1:0] slot_rp_wait;  // replayed entry still filling
  slot_ptr_t tail_q;
  slot_ptr_t head_q;
  slot_ptr_t issue_q;

  // PRESENTED AND NOT YET TAKEN BY THE INTERCONNECT
  logic pres_q;
  logic [ADDR_W-1:0] pres_addr_q;
  logic [2:0] pres_size_q;
  slot_t pres_slot_q;
  logic pres_se_q;
  logic pres_has_se_q;
  logic [SE_PTR_W-1:0] pres_se_idx_q;

  // READS OWED A RESPONSE, IN SEND ORDER
  sent_t [SENT_DEPTH-1:0] sent_mem;
  sent_ptr_t sent_wr_q;
  sent_ptr_t sent_rd_q;
  sent_ptr_t orphan_q;  // entries whose read was answered locally
  sent_t sent_in;
  sent_t sent_head;

  // MERGE SNAPSHOTS IN FLIGHT
  logic [MERGE_LAT-1:0] snap_orphan_q;
  slot_t [MERGE_LAT-1:0] snap_slot_q;

  // LEAD RESPONSE REGISTER
  logic r_valid_q;
  logic [AXI_ID_W-1:0] r_id_q;
  logic [AXI_DATA_W-1:0] r_data_q;
  logic [1:0] r_resp_q;
  logic r_last_q;
  logic [7:0] r_beats_q;  // beats left after the one shown

  // ACCEPTANCE
  logic lockstep;
  logic halted;
  logic ar_legal;
  logic ar_region;
  logic ar_se;
  logic use_rp;
  logic rp_match;
  logic rp_hit;
  logic new_se;
  logic se_room;
  logic slots_free;
  slot_ptr_t open_n;
  logic [SENT_W+1:0] flight_n;
  logic flight_free;
  logic room_ok;
  logic ar_fire;
  logic rp_hit_resp;
  read_kind_e ar_kind;
  slot_t tail_slot;

  assign lockstep = (cfg.cfg.mode != MODE_SPLIT);
  assign halted = rcv.discard || rcv.busy;
  assign tail_slot = tail_q[SLOT_W-1:0];
  // A read stays open until its last beat is taken, so the answer waiting in the response
  // register counts as well.
  assign open_n = (tail_q - head_q) + (SLOT_W + 1)'(r_valid_q);
  assign slots_free = open_n < (SLOT_W + 1)'(RD_OUTST);

  // An orphan still holds its entry of the sent list.
  assign flight_n = (SENT_W + 2)'(open_n) + (SENT_W + 2)'(orphan_q);
  assign flight_free = flight_n < (SENT_W + 2)'(SENT_DEPTH);
  assign ar_legal = (axi.arlen == '0) && (axi.arsize <= 3'd2) && aligned(
      axi.arsize, axi.araddr[1:0]
  );

  hlsc_lead_port_region u_region (
      .region(cfg.cfg.region),
      .addr  (axi.araddr),
      .hit   (ar_region)
  );

  assign ar_se = ar_region && ar_legal;
  assign use_rp = lockstep && rcv.replay && lq.rp_valid && ar_se && !halted;
  assign rp_match = (axi.araddr == lq.rp_addr) && (axi.arsize == lq.rp_size) &&
      (axi.arlen == lq.rp_len);
  assign rp_hit = use_rp && rp_match;
  assign new_se = lockstep && ar_se && !rp_hit;

  // A side-effecting read that differs from its retained entry is reported as a miss while it
  // is presented, before any room is checked. The retained log drops its kept entries in that
  // cycle and gives the read the entry at the replay pointer, so the read is taken as new at
  // once when that entry is filled.
  assign se_room = (use_rp && !rp_match) ? lq.rp_filled : lq.se_room;
  assign room_ok = halted || (flight_free && (!lockstep || lq.room) && (!new_se || se_room));

  // No read is accepted during a resync drain. Reads presented during a halt are answered
  // locally. A W beat that came before its AW belongs to an older store that the merge
  // cannot see yet, so the read waits for that AW.
  assign axi.arready = rst_n && !rcv.drain && slots_free && room_ok && !w_ahead;
  assign ar_fire = axi.arvalid && axi.arready;

  always_comb begin
    if (halted) ar_kind = READ_DROP;
    else if (!ar_legal) ar_kind = READ_ERROR;
    else if (rp_hit) ar_kind = READ_REPLAY;
    else ar_kind = READ_SEND;
  end

  assign lq.alloc = ar_fire && lockstep && !halted;
  assign lq.alloc_se = ar_fire && new_se && !halted;
  assign lq.alloc_addr = axi.araddr;
  assign lq.alloc_size = axi.arsize;
  assign lq.alloc_len = axi.arlen;
  assign lq.rp_take = ar_fire && rp_hit;
  assign lq.rp_miss = rst_n && axi.arvalid && use_rp && !rp_match;

  // PRESENTATION TO THE INTERCONNECT
  // With nothing older waiting, a read is presented in the cycle it is accepted.
  logic q_pending;
  slot_t q_slot;
  logic q_send;
  logic q_skip;
  logic n_send;
  logic cand_valid;
  logic [ADDR_W-1:0] cand_addr;
  logic [2:0] cand_size;
  slot_t cand_slot;
  logic cand_se;
  logic cand_has_se;
  logic [SE_PTR_W-1:0] cand_se_idx;
  logic order_ok;
  logic hold_off;
  logic present;
  logic grant;
  logic grant_se;
  logic issue_adv;

  assign q_pending = (issue_q != tail_q);
  assign q_slot = issue_q[SLOT_W-1:0];
  assign q_send = q_pending && (slot_kind[q_slot] == READ_SEND);
  assign q_skip = q_pending && (slot_kind[q_slot] != READ_SEND);
  assign n_send = !q_pending && ar_fire && (ar_kind == READ_SEND);
  assign cand_valid = !pres_q && (q_send || n_send);

  always_comb begin
    if (q_pending) begin
      cand_addr   = slot_addr[q_slot];
      cand_size   = slot_size[q_slot];
      cand_slot   = q_slot;
      cand_se     = slot_se[q_slot];
      cand_has_se = slot_has_se[q_slot];
      cand_se_idx = slot_se_idx[q_slot];
    end else begin
      cand_addr   = axi.araddr;
      cand_size   = axi.arsize;
      cand_slot   = tail_slot;
      cand_se     = ar_se;
      cand_has_se = lq.alloc_se;
      cand_se_idx = lq.alloc_se_idx;
    end
  end

  // A side-effecting read also waits for older side-effecting stores to be answered. The
  // store buffer reports a capture in its busy flag one cycle later, so such a read waits
  // until no write address is left here.
  assign order_ok = cand_se ? (wr_idle && !merge.se_busy) : wr_clear;

  // No read leaves from the cycle before halt_req rises, because the mux shows a read on the
  // master one cycle after it takes it. A read not taken by then is withdrawn and answered
  // locally, and its retained entry is cut at the flush.
  assign hold_off = rcv.halt_next || rcv.discard;
  assign present = cand_valid && !hold_off && order_ok;
  assign rd.ar_valid = rst_n && ((pres_q && !hold_off) || present);
  assign rd.ar_addr = pres_q ? pres_addr_q : cand_addr;
  assign rd.ar_size = pres_q ? pres_size_q : cand_size;
  assign grant = rd.ar_valid && rd.ar_ready;
  assign grant_se = pres_q ? pres_se_q : cand_se;

  assign issue_adv = q_skip || (q_send && present) ||
      (!q_pending && ar_fire && ((ar_kind != READ_SEND) || present));

  assign lq.se_sent = grant && sent_in.has_se;
  assign lq.se_sent_idx = sent_in.se_idx;

  assign merge.req = grant && !grant_se;
  assign merge.addr = rd.ar_addr[ADDR_W-1:2];

  // Nothing is sent during a halt, so a read is never an orphan when it is sent.
  always_comb begin
    sent_in.orphan = 1'b0;
    if (pres_q) begin
      sent_in.slot   = pres_slot_q;
      sent_in.has_se = pres_has_se_q;
      sent_in.se_idx = pres_se_idx_q;
      sent_in.lane   = pres_addr_q[2];
    end else begin
      sent_in.slot   = cand_slot;
      sent_in.has_se = cand_has_se;
      sent_in.se_idx = cand_se_idx;
      sent_in.lane   = cand_addr[2];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) pres_q <= 1'b0;
    else if (pres_q) pres_q <= !rd.ar_ready && !hold_off;
    else pres_q <= present && !rd.ar_ready;
  end

  always_ff @(posedge clk) begin
    if (!pres_q) begin
      pres_addr_q   <= cand_addr;
      pres_size_q   <= cand_size;
      pres_slot_q   <= cand_slot;
      pres_se_q     <= cand_se;
      pres_has_se_q <= cand_has_se;
      pres_se_idx_q <= cand_se_idx;
    end
  end

  // RESPONSES FROM THE INTERCONNECT
  logic rsp;
  logic [XLEN-1:0] rsp_word;
  logic [XLEN-1:0] rsp_value;  // zero on an error response

  assign sent_head = sent_mem[sent_rd_q[SENT_W-1:0]];
  assign rd.r_ready = rst_n;
  assign rsp = rd.r_valid && rd.r_ready;
  assign rsp_word = sent_head.lane ? rd.r_data[63:32] : rd.r_data[31:0];
  assign rsp_value = rd.r_resp[1] ? '0 : rsp_word;

  assign lq.se_resp = rsp && sent_head.has_se;
  assign lq.se_resp_idx = sent_head.se_idx;
  assign lq.se_resp_data = rsp_value;
  assign lq.se_resp_resp = rd.r_resp;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent_wr_q <= '0;
      sent_rd_q <= '0;
      orphan_q  <= '0;
    end else begin
      if (grant) sent_wr_q <= sent_wr_q + 1'b1;
      if (rsp) sent_rd_q <= sent_rd_q + 1'b1;
      if (rcv.discard) begin
        orphan_q <= sent_wr_q - sent_rd_q - sent_ptr_t'(rsp);
      end else begin
        orphan_q <= orphan_q - sent_ptr_t'(rsp && sent_head.orphan);
      end
    end
  end

  // Every read still owed a response while the cores halt belongs to a read that is
  // answered locally, so its response is only passed on to the retained log.
  always_ff @(posedge clk) begin
    for (int i = 0; i < SENT_DEPTH; i++) begin
      if (grant && (sent_wr_q[SENT_W-1:0] == SENT_W'(i))) sent_mem[i] <= sent_in;
      else if (rcv.discard) sent_mem[i].orphan <= 1'b1;
    end
  end

  // SNAPSHOT PIPE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snap_orphan_q <= '0;
    end else begin
      snap_orphan_q[0] <= rcv.discard;
      for (int s = 1; s < MERGE_LAT; s++) begin
        snap_orphan_q[s] <= snap_orphan_q[s-1] || rcv.discard;
      end
    end
  end

  always_ff @(posedge clk) begin
    snap_slot_q[0] <= sent_in.slot;
    for (int s = 1; s < MERGE_LAT; s++) begin
      snap_slot_q[s] <= snap_slot_q[s-1];
    end
  end

  logic  snap_now;
  slot_t snap_slot;

  // A snapshot returns a fixed MERGE_LAT cycles after its request, so the pipe beside it
  // holds the slot it belongs to.
  assign snap_now  = merge.rsp_valid && !snap_orphan_q[MERGE_LAT-1];
  assign snap_slot = snap_slot_q[MERGE_LAT-1];

  // ANSWER AT THE HEAD
  logic h_pending;
  slot_t h_slot;
  logic byp_rsp;
  logic byp_snap;
  logic h_rsp;
  logic h_snap;
  logic [XLEN-1:0] h_word;
  logic [1:0] h_resp;
  logic [3:0] h_mask;
  logic [XLEN-1:0] h_merge;
  logic h_drop;
  logic h_ready;
  logic r_free;
  logic answer;
  logic [XLEN-1:0] a_word;
  logic [1:0] a_resp;

  assign h_pending = (head_q != tail_q);
  assign h_slot = head_q[SLOT_W-1:0];
  assign byp_rsp = rsp && !sent_head.orphan && (sent_head.slot == h_slot);
  assign byp_snap = snap_now && (snap_slot == h_slot);
  assign h_rsp = slot_rsp[h_slot] || byp_rsp;
  assign h_snap = slot_snap[h_slot] || byp_snap;
  assign h_word = byp_rsp ? rsp_word : slot_data[h_slot];
  assign h_resp = byp_rsp ? rd.r_resp : slot_resp[h_slot];
  assign h_mask = byp_snap ? merge.rsp_mask : slot_mask[h_slot];
  assign h_merge = byp_snap ? merge.rsp_data : slot_merge[h_slot];
  // An answer given in the cycle before the halt is shown while halt_req is high, so it is
  // already local. A resync has no read open by then.
  assign h_drop = rcv.discard || rcv.halt_next || (slot_kind[h_slot] == READ_DROP);

  always_comb begin
    case (slot_kind[h_slot])
      READ_SEND:   h_ready = h_rsp && (slot_se[h_slot] || h_snap);
      READ_REPLAY: h_ready = slot_rsp[h_slot];
      default:     h_ready = 1'b1;
    endcase
    if (h_drop) h_ready = 1'b1;
  end

  always_comb begin
    a_word = '0;
    a_resp = RESP_OKAY;
    if (!h_drop) begin
      case (slot_kind[h_slot])
        READ_SEND: begin
          a_resp = h_resp;
          if (!h_resp[1]) begin
            for (int b = 0; b < 4; b++) begin
              a_word[8*b+:8] = (!slot_se[h_slot] && h_mask[b]) ? h_merge[8*b+:8] : h_word[8*b+:8];
            end
          end
        end
        READ_REPLAY: begin
          a_word = slot_data[h_slot];
          a_resp = slot_resp[h_slot];
        end
        default: a_resp = RESP_SLVERR;
      endcase
    end
  end

  assign r_free  = !r_valid_q || (axi.rready && r_last_q);
  assign answer  = h_pending && h_ready && r_free;

  // LOAD-QUEUE FILL
  assign lq.fill = answer && slot_lq[h_slot] && !h_drop;

  always_comb begin
    lq.fill_entry.addr = slot_addr[h_slot];
    lq.fill_entry.size = slot_size[h_slot];
    lq.fill_entry.len  = slot_len[h_slot];
    lq.fill_entry.data = a_word;
    lq.fill_entry.resp = a_resp;
    lq.fill_entry.se   = slot_se[h_slot];
  end

  // LEAD RESPONSE
  // The payload registers are reset because every port output is 0 during reset.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
      r_beats_q <= '0;
      r_last_q  <= 1'b0;
      r_id_q    <= '0;
      r_data_q  <= '0;
      r_resp_q  <= RESP_OKAY;
    end else if (answer) begin
      r_valid_q <= 1'b1;
      r_beats_q <= slot_len[h_slot];
      r_last_q  <= (slot_len[h_slot] == '0);
      r_id_q    <= slot_id[h_slot];
      r_data_q  <= slot_addr[h_slot][2] ? {a_word, 32'h0} : {32'h0, a_word};
      r_resp_q  <= a_resp;
    end else if (r_valid_q && axi.rready) begin
      r_valid_q <= (r_beats_q != '0);
      r_beats_q <= r_beats_q - 8'(r_beats_q != '0);
      r_last_q  <= (r_beats_q == 8'd1);
      // Later beats of an error answer shown from the halt on are local answers
      if (hold_off) r_resp_q <= RESP_OKAY;
    end
  end

  assign axi.rvalid = rst_n && r_valid_q;
  assign axi.rid = r_id_q;
  assign axi.rdata = r_data_q;
  assign axi.rresp = r_resp_q;
  assign axi.rlast = r_last_q;

  // POINTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_q  <= '0;
      head_q  <= '0;
      issue_q <= '0;
    end else begin
      if (ar_fire) tail_q <= tail_q + 1'b1;
      if (answer) head_q <= head_q + 1'b1;
      // A read answered locally before it was presented is passed over.
      if (issue_adv || (answer && (issue_q == head_q))) issue_q <= issue_q + 1'b1;
    end
  end

  // SLOT STATE
  logic [RD_OUTST-1:0] rp_capture;

  assign rp_hit_resp = lq.se_resp && (lq.se_resp_idx == lq.rp_idx);

  always_comb begin
    for (int i = 0; i < RD_OUTST; i++) begin
      rp_capture[i] = slot_rp_wait[i] && lq.se_resp && (slot_se_idx[i] == lq.se_resp_idx);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_kind    <= '{default: READ_DROP};
      slot_se      <= '0;
      slot_lq      <= '0;
      slot_has_se  <= '0;
      slot_rsp     <= '0;
      slot_snap    <= '0;
      slot_rp_wait <= '0;
    end else begin
      for (int i = 0; i < RD_OUTST; i++) begin
        if (ar_fire && (tail_slot == slot_t'(i))) begin
          slot_kind[i]    <= ar_kind;
          slot_se[i]      <= ar_se;
          slot_lq[i]      <= lq.alloc;
          slot_has_se[i]  <= lq.alloc_se;
          slot_rsp[i]     <= lq.rp_take && (lq.rp_filled || rp_hit_resp);
          slot_snap[i]    <= 1'b0;
          slot_rp_wait[i] <= lq.rp_take && !(lq.rp_filled || rp_hit_resp);
        end else begin
          if ((rsp && !sent_head.orphan && (sent_head.slot == slot_t'(i))) || rp_capture[i]) begin
            slot_rsp[i] <= 1'b1;
          end
          if (rp_capture[i]) slot_rp_wait[i] <= 1'b0;
          if (snap_now && (snap_slot == slot_t'(i))) slot_snap[i] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < RD_OUTST; i++) begin
      if (ar_fire && (tail_slot == slot_t'(i))) begin
        slot_id[i]     <= axi.arid;
        slot_addr[i]   <= axi.araddr;
        slot_size[i]   <= axi.arsize;
        slot_len[i]    <= axi.arlen;
        slot_se_idx[i] <= lq.rp_take ? lq.rp_idx : lq.alloc_se_idx;
        if (lq.rp_filled) begin
          slot_data[i] <= lq.rp_data;
          slot_resp[i] <= lq.rp_resp;
        end else begin
          slot_data[i] <= lq.se_resp_data;
          slot_resp[i] <= lq.se_resp_resp;
        end
      end else if (rp_capture[i]) begin
        slot_data[i] <= lq.se_resp_data;
        slot_resp[i] <= lq.se_resp_resp;
      end else if (rsp && !sent_head.orphan && (sent_head.slot == slot_t'(i))) begin
        slot_data[i] <= rsp_word;
        slot_resp[i] <= rd.r_resp;
      end
      if (snap_now && (snap_slot == slot_t'(i))) begin
        slot_mask[i]  <= merge.rsp_mask;
        slot_merge[i] <= merge.rsp_data;
      end
    end
  end

endmodule
