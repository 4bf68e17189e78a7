// Directed test of the lead port, load replication and interconnect port with simple models.
module tb_lead_path;
  import hlsc_pkg::*;

  localparam logic [31:0] DEV_BASE = 32'h4000_0000;
  localparam logic [31:0] DEV_MASK = 32'hFFFF_0000;
  localparam logic [31:0] ERR_ADDR = 32'h0000_0BA0;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam int unsigned MEM_LAT = 6;
  localparam logic [23:0] ORPHAN_PAGE = 24'h0000_90;  // reads made orphans by two rollbacks
  localparam int unsigned LAT_CASES[4] = '{1, 2, 3, 7};
  localparam int unsigned TIMEOUT = 40000;

  logic clk;
  logic rst_n;
  int unsigned cycle;

  initial clk = 1'b0;
  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // UNITS
  hlsc_cfg_if cfg ();
  hlsc_rcv_if rcv ();
  hlsc_axi_if #(.ID_W(AXI_ID_W)) lead_axi ();
  hlsc_axi_if #(.ID_W(AXI_ID_W)) trail_axi ();
  hlsc_axi_if #(.ID_W(AXI_ID_W)) split_axi ();
  hlsc_sbw_if sbw ();
  hlsc_merge_if merge ();
  hlsc_rd_if rd ();
  hlsc_wr_if wr ();
  hlsc_mem_if mem_axi ();
  hlsc_lq_if lq ();
  hlsc_ctl_if ctl ();
  hlsc_lead_rd_if lead_rd ();
  hlsc_verify_if verify ();
  hlsc_rec_if trail_rec ();
  hlsc_fault_if fault ();
  hlsc_trail_rd_if trail_rd ();

  // The sequencer raises halt_next one cycle before a halt and keeps it high through it
  logic halt_soon;

  assign rcv.halt_next = halt_soon || rcv.busy || rcv.discard;

  hlsc_lead_port u_lead_port (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .rcv  (rcv),
      .axi  (lead_axi),
      .sbw  (sbw),
      .merge(merge),
      .rd   (rd),
      .lq   (lq),
      .ctl  (ctl),
      .lead_rd(lead_rd)
  );

  hlsc_load_repl u_load_repl (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .rcv      (rcv),
      .axi      (trail_axi),
      .split    (split_axi),
      .lq       (lq),
      .verify   (verify),
      .trail_rec(trail_rec),
      .trail_rd (trail_rd),
      .fault    (fault)
  );

  hlsc_axi_mux u_axi_mux (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .rd   (rd),
      .wr   (wr),
      .split(split_axi),
      .mem  (mem_axi)
  );

  // No store is released in this test.
  assign wr.req_valid = 1'b0;
  assign wr.req_addr  = '0;
  assign wr.req_size  = '0;
  assign wr.req_data  = '0;
  assign wr.req_strb  = '0;

  // RESULTS
  int n_pass;
  int n_fail;

  function automatic void check(input bit ok, input string what);
    if (ok) n_pass++;
    else begin
      n_fail++;
      $error("%0d: %s", cycle, what);
    end
  endfunction

  // MEMORY AND STORE-BUFFER MODEL
  // Memory words follow a fixed pattern. Captured stores are held for the whole test, so a
  // merge snapshot holds every legal store captured so far.
  function automatic logic [31:0] pattern(input logic [31:0] addr);
    return {addr[31:2], 2'b00} * 32'h9E37_79B1 ^ 32'h1234_5678;
  endfunction

  function automatic bit is_dev(input logic [31:0] addr);
    return (addr & DEV_MASK) == DEV_BASE;
  endfunction

  logic [7:0] sb_byte[logic [31:0]];  // youngest captured byte by byte address
  logic [7:0] wr_byte[logic [31:0]];  // youngest byte of every legal write issued, in order
  int unsigned dev_reads[logic [31:0]];
  int unsigned se_hold;
  int unsigned n_capture;
  logic [2:0] snap_valid;
  logic [2:0][3:0] snap_mask;
  logic [2:0][31:0] snap_data;
  bit sb_stall;

  always @(posedge clk) begin
    if (!rst_n) begin
      sbw.ready     <= 1'b0;
      merge.se_busy <= 1'b0;
      snap_valid    <= '0;
      se_hold = 0;
    end else begin
      if (sbw.valid && sbw.ready) begin
        n_capture++;
        if (!sbw.wr.bad) begin
          for (int b = 0; b < 4; b++) begin
            if (sbw.wr.strb[b]) sb_byte[{sbw.wr.addr[31:2], 2'(b)}] = sbw.wr.data[8*b+:8];
          end
        end
        if (sbw.se) se_hold = 15;
      end else if (se_hold != 0) se_hold--;
      merge.se_busy <= (se_hold != 0);
      sbw.ready     <= !sb_stall && ($urandom_range(0, 7) != 0);
      snap_valid    <= {snap_valid[1:0], merge.req};
      snap_mask[2]  <= snap_mask[1];
      snap_mask[1]  <= snap_mask[0];
      snap_data[2]  <= snap_data[1];
      snap_data[1]  <= snap_data[0];
      for (int b = 0; b < 4; b++) begin
        if (sb_byte.exists({merge.addr, 2'(b)})) begin
          snap_mask[0][b]      <= 1'b1;
          snap_data[0][8*b+:8] <= sb_byte[{merge.addr, 2'(b)}];
        end else begin
          snap_mask[0][b]      <= 1'b0;
          snap_data[0][8*b+:8] <= 8'h00;
        end
      end
    end
  end

  assign merge.rsp_valid = snap_valid[2];
  assign merge.rsp_mask  = snap_mask[2];
  assign merge.rsp_data  = snap_data[2];

  // INTERCONNECT MODEL
  // One in-order queue serves every ID. A read answered k cycles after its AR handshake shows
  // its R beat in cycle AR + k.
  typedef struct {
    logic [AXI_MID_W-1:0] id;
    logic [31:0]          addr;
    int unsigned          ar_at;
    int unsigned          due;    // last cycle before the R beat
  } mem_req_t;

  mem_req_t mem_q[$];
  mem_req_t mem_cur;
  int unsigned dev_lat;
  int unsigned mem_lat;  // fixed latency of memory reads, 0 for a random one
  bit mem_ar_open;  // ARREADY held high
  bit mem_ar_shut;  // ARREADY held low
  bit mem_w_hold;  // AWREADY and WREADY held low
  int unsigned split_reads;
  int unsigned split_writes;
  logic [AXI_MID_W-1:0] mem_bid_q[$];
  int unsigned mem_wlast;
  int unsigned lead_ic_lat[$];  // interconnect latency of each timed lead read
  bit lat_check;
  int unsigned send_due[$];  // latest cycle on the master of each read under the send check
  bit send_check;
  int unsigned ic_reads[logic [31:0]];  // lead AR handshakes on the master
  bit ar_held;  // ARVALID high and not taken in the last cycle
  int unsigned split_ar_at;  // last trailing AR handshake on the master
  int unsigned split_aw_at;  // last trailing AW handshake on the master
  int unsigned split_w_at;  // last trailing W handshake on the master

  always @(posedge clk) begin
    if (!rst_n) begin
      mem_axi.arready <= 1'b0;
      mem_axi.awready <= 1'b0;
      mem_axi.wready  <= 1'b0;
      mem_axi.rvalid  <= 1'b0;
      mem_axi.bvalid  <= 1'b0;
      mem_q.delete();
    end else begin
      if (mem_axi.rvalid && mem_axi.rready && !mem_cur.id[AXI_ID_W] && lat_check) begin
        lead_ic_lat.push_back(cycle - mem_cur.ar_at);
      end
      if (mem_axi.arvalid && mem_axi.arready) begin
        mem_req_t m;
        int unsigned k;
        m.id    = mem_axi.arid;
        m.addr  = mem_axi.araddr;
        m.ar_at = cycle;
        if (is_dev(m.addr)) k = dev_lat;
        else if (mem_lat != 0) k = mem_lat;
        else k = MEM_LAT + $urandom_range(0, 4);
        m.due = cycle + k - 1;
        mem_q.push_back(m);
        if (!m.id[AXI_ID_W]) begin
          if (ic_reads.exists(m.addr)) ic_reads[m.addr]++;
          else ic_reads[m.addr] = 1;
        end
        if (m.id[AXI_ID_W]) begin
          split_reads++;
          split_ar_at = cycle;
        end
        else if (send_check) begin
          if (send_due.size() == 0) check(0, $sformatf("lead read %h sent unexpectedly", m.addr));
          else begin
            check(cycle <= send_due[0], $sformatf(
                  "lead read %h sent in cycle %0d, due by %0d", m.addr, cycle, send_due[0]));
            void'(send_due.pop_front());
          end
        end
      end
      mem_axi.arready <= !mem_ar_shut && (mem_ar_open || ($urandom_range(0, 3) != 0));
      if (mem_axi.rvalid && !mem_axi.rready) begin
        // hold
      end else if (mem_q.size() != 0 && mem_q[0].due <= cycle) begin
        mem_cur = mem_q.pop_front();
        mem_axi.rvalid <= 1'b1;
        mem_axi.rid    <= mem_cur.id;
        mem_axi.rdata  <= {pattern(mem_cur.addr | 32'h4), pattern(mem_cur.addr & ~32'h4)};
        mem_axi.rresp  <= (mem_cur.addr[31:2] == ERR_ADDR[31:2]) ? SLVERR : OKAY;
        mem_axi.rlast  <= 1'b1;
      end else begin
        mem_axi.rvalid <= 1'b0;
      end

      // Only trailing writes of split mode reach the interconnect here.
      mem_axi.awready <= !mem_w_hold;
      mem_axi.wready  <= !mem_w_hold;
      if (mem_axi.awvalid && mem_axi.awready) begin
        check(mem_axi.awid[AXI_ID_W], "lead write on the interconnect");
        split_writes++;
        split_aw_at = cycle;
        mem_bid_q.push_back(mem_axi.awid);
      end
      if (mem_axi.wvalid && mem_axi.wready && mem_axi.wlast) begin
        mem_wlast++;
        split_w_at = cycle;
      end
      if (mem_axi.bvalid && !mem_axi.bready) begin
        // hold
      end else if (mem_bid_q.size() != 0 && mem_wlast != 0) begin
        mem_axi.bvalid <= 1'b1;
        mem_axi.bid    <= mem_bid_q.pop_front();
        mem_axi.bresp  <= OKAY;
        mem_wlast--;
      end else mem_axi.bvalid <= 1'b0;
    end
  end

  // No lead read is first offered on the master during a halt.
  always @(posedge clk) begin
    if (!rst_n) ar_held <= 1'b0;
    else begin
      if (mem_axi.arvalid && !ar_held && !mem_axi.arid[AXI_ID_W] && (rcv.discard || rcv.busy)) begin
        check(0, $sformatf("lead read %h offered on the master in a halt", mem_axi.araddr));
      end
      ar_held <= mem_axi.arvalid && !mem_axi.arready;
    end
  end

  // READS TAKEN BY THE INTERCONNECT PORT
  int unsigned rd_reads[logic [31:0]];
  logic [31:0] rd_flight[$];  // taken and not yet answered, in order

  always @(posedge clk) begin
    if (rst_n && rd.ar_valid && rd.ar_ready) begin
      if (is_dev(rd.ar_addr)) begin
        check(se_hold == 0, $sformatf(
              "device read %h sent before a device store was answered", rd.ar_addr));
        if (dev_reads.exists(rd.ar_addr)) dev_reads[rd.ar_addr]++;
        else dev_reads[rd.ar_addr] = 1;
      end
      if (rd_reads.exists(rd.ar_addr)) rd_reads[rd.ar_addr]++;
      else rd_reads[rd.ar_addr] = 1;
      rd_flight.push_back(rd.ar_addr);
    end
    if (rst_n && rd.r_valid && rd.r_ready) begin
      if (rd_flight.size() == 0) check(0, "lead response without a read");
      else void'(rd_flight.pop_front());
    end
  end

  // LEAD READS
  typedef struct {
    logic [3:0]  id;
    logic [31:0] addr;
    logic [2:0]  size;
    logic [7:0]  len;
    logic [31:0] word;
    logic [1:0]  resp;
    bit          zero;   // answered locally during a halt
    bit          fills;
    int unsigned ar_at;
    bit          timed;  // its latency is checked
  } lead_exp_t;

  typedef struct {
    logic [31:0] addr;
    logic [2:0]  size;
    logic [7:0]  len;
    logic [31:0] word;
    logic [1:0]  resp;
  } lq_model_t;

  lead_exp_t lead_exp[$];
  lq_model_t lq_model[$];  // expected load-queue entries, in lead read order
  logic [3:0] lead_id;
  int unsigned lead_beat;
  int unsigned lead_answers;
  bit lead_rready_random;

  // Open reads and orphans owed by the interconnect, as they stand during the cycle
  int unsigned open_now;
  int unsigned orphans_now;
  bit orphan_check;

  always @(negedge clk) begin
    open_now = lead_exp.size();
    orphans_now = 0;
    foreach (rd_flight[i]) if (rd_flight[i][31:8] == ORPHAN_PAGE) orphans_now++;
  end

  function automatic bit read_legal(input logic [31:0] addr, input logic [2:0] size,
                                    input logic [7:0] len);
    if (len != 0 || size > 2) return 0;
    if (size == 1 && addr[0]) return 0;
    if (size == 2 && addr[1:0] != 0) return 0;
    return 1;
  endfunction

  function automatic logic [31:0] expect_word(input logic [31:0] addr);
    logic [31:0] w;
    w = pattern(addr);
    if (!is_dev(addr)) begin
      for (int b = 0; b < 4; b++) begin
        if (wr_byte.exists({addr[31:2], 2'(b)})) w[8*b+:8] = wr_byte[{addr[31:2], 2'(b)}];
      end
    end
    return w;
  endfunction

  // The drivers present requests on the falling edge and take handshakes on the rising edge,
  // so a request queued in one cycle never races the one before it.
  typedef struct {
    logic [3:0]  id;
    logic [31:0] addr;
    logic [2:0]  size;
    logic [7:0]  len;
  } addr_req_t;

  addr_req_t lead_ar_q[$];
  int unsigned lead_ar_queued;
  int unsigned lead_ar_taken;

  always @(negedge clk) begin
    if (rst_n && lead_ar_q.size() != 0) begin
      lead_axi.arvalid = 1'b1;
      lead_axi.arid    = lead_ar_q[0].id;
      lead_axi.araddr  = lead_ar_q[0].addr;
      lead_axi.arsize  = lead_ar_q[0].size;
      lead_axi.arlen   = lead_ar_q[0].len;
    end else lead_axi.arvalid = 1'b0;
  end

  always @(posedge clk) begin
    if (rst_n && lead_axi.arvalid && lead_axi.arready) begin
      lead_exp_t e;
      addr_req_t r;
      r = lead_ar_q.pop_front();
      e.id    = r.id;
      e.addr  = r.addr;
      e.size  = r.size;
      e.len   = r.len;
      e.zero  = rcv.discard || rcv.busy;
      e.fills = (cfg.cfg.mode != MODE_SPLIT) && !e.zero;
      e.ar_at = cycle;
      e.timed = lat_check;
      if (orphan_check) begin
        check(open_now + orphans_now < 16, $sformatf(
              "read %h accepted with %0d open, %0d orphans", r.addr, open_now, orphans_now));
      end
      if (send_check && !e.zero && !is_dev(r.addr)) send_due.push_back(cycle + 1);
      if (!read_legal(r.addr, r.size, r.len) || (r.addr[31:2] == ERR_ADDR[31:2])) begin
        e.word = '0;
        e.resp = SLVERR;
      end else begin
        e.word = expect_word(r.addr);
        e.resp = OKAY;
      end
      lead_exp.push_back(e);
      if (e.fills) lq_model.push_back('{r.addr, r.size, r.len, e.word, e.resp});
      lead_ar_taken++;
    end
  end

  task automatic lead_read(input logic [31:0] addr, input logic [2:0] size = 3'd2,
                           input logic [7:0] len = 8'd0);
    int unsigned ticket;
    ticket = lead_ar_queued++;
    lead_ar_q.push_back('{lead_id, addr, size, len});
    lead_id = lead_id + 1;
    wait (lead_ar_taken > ticket);
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      lead_axi.rready <= 1'b0;
      lead_beat = 0;
    end else begin
      lead_axi.rready <= !lead_rready_random || ($urandom_range(0, 3) != 0);
      if (lead_axi.rvalid && lead_axi.rready) begin
        if (lead_exp.size() == 0) check(0, "lead answer without a read");
        else begin
          lead_exp_t e;
          logic [31:0] w;
          logic [1:0] resp;
          e = lead_exp[0];
          w = e.zero ? 32'h0 : e.word;
          resp = e.zero ? OKAY : e.resp;
          check(lead_axi.rid == e.id, $sformatf("lead RID %0h, expected %0h", lead_axi.rid, e.id));
          check(lead_axi.rresp == resp, $sformatf(
                "lead RRESP %0d at %h, expected %0d", lead_axi.rresp, e.addr, resp));
          check(lead_axi.rdata == (e.addr[2] ? {w, 32'h0} : {32'h0, w}), $sformatf(
                "lead RDATA %h at %h, expected word %h", lead_axi.rdata, e.addr, w));
          check(lead_axi.rlast == (lead_beat == e.len), "lead RLAST");
          if (lead_axi.rlast && e.timed) begin
            if (lead_ic_lat.size() == 0) check(0, "timed read never reached the master");
            else begin
              int unsigned k;
              int unsigned added;
              k = lead_ic_lat.pop_front();
              added = cycle - e.ar_at - k;
              check(added == ((k == 1) ? 3 : 2), $sformatf(
                    "read %h adds %0d cycles to an interconnect latency of %0d", e.addr, added, k));
            end
          end
          if (lead_axi.rlast) begin
            lead_beat = 0;
            lead_answers++;
            void'(lead_exp.pop_front());
          end else lead_beat++;
        end
      end
    end
  end

  // Accepted reads since reset or the last flush
  int unsigned reads_since_flush;

  always @(posedge clk) begin
    if (!rst_n) reads_since_flush = 0;
    else begin
      if (ctl.port_reads != 8'(reads_since_flush)) begin
        check(0, $sformatf("port_reads %0d, expected %0d", ctl.port_reads, 8'(reads_since_flush)));
      end
      if (rcv.flush) reads_since_flush = 0;
      if (lead_axi.arvalid && lead_axi.arready) reads_since_flush++;
    end
  end

  // LEAD WRITES
  int unsigned lead_b;
  int unsigned exp_capture;

  typedef struct {
    logic [63:0] data;
    logic [7:0]  strb;
    logic        last;
  } w_beat_t;

  addr_req_t lead_aw_q[$];
  w_beat_t lead_w_q[$];
  int unsigned lead_aw_queued;
  int unsigned lead_aw_taken;
  int unsigned lead_w_queued;
  int unsigned lead_w_taken;

  always @(negedge clk) begin
    if (rst_n && lead_aw_q.size() != 0) begin
      lead_axi.awvalid = 1'b1;
      lead_axi.awid    = lead_aw_q[0].id;
      lead_axi.awaddr  = lead_aw_q[0].addr;
      lead_axi.awsize  = lead_aw_q[0].size;
      lead_axi.awlen   = lead_aw_q[0].len;
    end else lead_axi.awvalid = 1'b0;
    if (rst_n && lead_w_q.size() != 0) begin
      lead_axi.wvalid = 1'b1;
      lead_axi.wdata  = lead_w_q[0].data;
      lead_axi.wstrb  = lead_w_q[0].strb;
      lead_axi.wlast  = lead_w_q[0].last;
    end else lead_axi.wvalid = 1'b0;
  end

  always @(posedge clk) begin
    if (rst_n && lead_axi.awvalid && lead_axi.awready) begin
      void'(lead_aw_q.pop_front());
      lead_aw_taken++;
    end
    if (rst_n && lead_axi.wvalid && lead_axi.wready) begin
      void'(lead_w_q.pop_front());
      lead_w_taken++;
    end
  end

  task automatic lead_write(input logic [31:0] addr, input logic [31:0] word,
                            input logic [2:0] size = 3'd2, input logic [7:0] strb = 8'h00,
                            input logic [7:0] len = 8'd0);
    logic [7:0] lanes;
    int unsigned aw_ticket;
    int unsigned w_ticket;
    // A store retires after every older load has its data, so it reaches the port only then.
    while (lead_exp.size() != 0 || lead_ar_q.size() != 0) @(posedge clk);
    lanes = (size == 0) ? 8'h01 : (size == 1) ? 8'h03 : 8'h0F;
    lanes = lanes << addr[2:0];
    if (strb == 8'h00) strb = lanes;
    if (!rcv.discard) begin
      exp_capture++;
      if (len == 0 && strb == lanes && (size == 0 || (size == 1 && !addr[0]) ||
                                        (size == 2 && addr[1:0] == 0))) begin
        for (int b = 0; b < 4; b++) begin
          if (strb[b+4*addr[2]]) wr_byte[{addr[31:2], 2'(b)}] = word[8*b+:8];
        end
      end
    end
    aw_ticket = lead_aw_queued++;
    lead_aw_q.push_back('{lead_id, addr, size, len});
    for (int unsigned k = 0; k <= len; k++) begin
      lead_w_q.push_back('{{word, word}, strb, k == len});
    end
    lead_w_queued += len + 1;
    w_ticket = lead_w_queued;
    lead_id  = lead_id + 1;
    wait (lead_aw_taken > aw_ticket && lead_w_taken >= w_ticket);
  endtask

  // Word writes whose W beats come before their AWs, and a read of the last word presented
  // once the beats are taken. The read waits for the last AW and sees the last write.
  task automatic lead_w_first(input logic [31:0] addr, input int unsigned writes,
                              input int unsigned gap);
    int unsigned ticket;
    int unsigned w_ticket;
    int unsigned aw_ticket;
    logic [31:0] word;
    while (lead_exp.size() != 0 || lead_ar_q.size() != 0) @(posedge clk);
    for (int unsigned i = 0; i < writes; i++) begin
      word = $urandom();
      exp_capture++;
      for (int b = 0; b < 4; b++) wr_byte[{addr[31:2], 2'(b)}] = word[8*b+:8];
      lead_w_q.push_back('{{word, word}, 8'h0F << (4 * addr[2]), 1'b1});
    end
    lead_w_queued += writes;
    w_ticket = lead_w_queued;
    wait (lead_w_taken >= w_ticket);
    ticket = lead_ar_queued;
    fork
      lead_read(addr);
    join_none
    for (int unsigned i = 0; i < writes; i++) begin
      wait_cycles(gap);
      check(lead_ar_taken == ticket, $sformatf(
            "read %h accepted while %0d W beats wait for their AW", addr, writes - i));
      aw_ticket = lead_aw_queued++;
      lead_aw_q.push_back('{lead_id, addr, 3'd2, 8'd0});
      lead_id = lead_id + 1;
      wait (lead_aw_taken > aw_ticket);
    end
    check(lead_ar_taken == ticket, $sformatf("read %h accepted with its last AW", addr));
    wait fork;
    wait_lead_idle();
  endtask

  always @(posedge clk) begin
    if (!rst_n) lead_axi.bready <= 1'b0;
    else begin
      lead_axi.bready <= ($urandom_range(0, 3) != 0);
      if (lead_axi.bvalid && lead_axi.bready) begin
        lead_b++;
        check(lead_axi.bresp == OKAY, "lead BRESP");
      end
    end
  end

  // TRAILING CORE
  typedef struct {
    logic [3:0]  id;
    logic [31:0] addr;
    logic [7:0]  len;
    int          k;     // load-queue entry, or -1 for a split-mode or halt answer
    logic [63:0] data;
    logic [1:0]  resp;
  } trail_exp_t;

  trail_exp_t trail_exp[$];
  int unsigned trail_next;
  bit trail_run;
  int unsigned trail_beat;
  int unsigned trail_answers;
  int unsigned faults;
  logic [3:0] trail_id;

  typedef struct {
    addr_req_t   req;
    int          k;
    logic [63:0] data;
    logic [1:0]  resp;
  } trail_req_t;

  trail_req_t trail_ar_q[$];
  int unsigned trail_ar_queued;
  int unsigned trail_ar_taken;

  always @(negedge clk) begin
    if (rst_n && trail_ar_q.size() != 0) begin
      trail_axi.arvalid = 1'b1;
      trail_axi.arid    = trail_ar_q[0].req.id;
      trail_axi.araddr  = trail_ar_q[0].req.addr;
      trail_axi.arsize  = trail_ar_q[0].req.size;
      trail_axi.arlen   = trail_ar_q[0].req.len;
    end else trail_axi.arvalid = 1'b0;
  end

  always @(posedge clk) begin
    if (rst_n && trail_axi.arvalid && trail_axi.arready) begin
      trail_req_t r;
      trail_exp_t t;
      r = trail_ar_q.pop_front();
      t.id   = r.req.id;
      t.addr = r.req.addr;
      t.len  = r.req.len;
      t.k    = r.k;
      t.data = r.data;
      t.resp = r.resp;
      if (r.k >= 0 && r.k == bad_entry) bad_ar_cycle = cycle;
      trail_exp.push_back(t);
      trail_ar_taken++;
    end
  end

  task automatic trail_read(input logic [31:0] addr, input logic [2:0] size, input logic [7:0] len,
                            input int k, input logic [63:0] data = '0,
                            input logic [1:0] resp = OKAY);
    int unsigned ticket;
    ticket = trail_ar_queued++;
    trail_ar_q.push_back('{'{trail_id, addr, size, len}, k, data, resp});
    trail_id = trail_id + 1;
    wait (trail_ar_taken > ticket);
  endtask

  // Reads the same addresses as the lead, one entry after another.
  int bad_entry;
  int unsigned bad_ar_cycle;  // AR handshake of the read with the wrong address
  int unsigned fault_cycle;  // last load-address fault
  bit trail_rready_hold;

  initial begin
    forever begin
      @(posedge clk);
      if (trail_run && trail_next < lq_model.size()) begin
        lq_model_t p;
        p = lq_model[trail_next];
        if (int'(trail_next) == bad_entry) p.addr = p.addr ^ 32'h100;
        trail_read(p.addr, p.size, p.len, int'(trail_next));
        trail_next++;
      end
    end
  end

  typedef struct {
    int unsigned due;
    bit laf;
  } free_t;

  free_t free_q[$];
  bit verify_stop;  // holds answered loads back from verification

  always @(posedge clk) begin
    if (!rst_n) begin
      trail_axi.rready <= 1'b0;
      trail_beat = 0;
    end else begin
      trail_axi.rready <= !trail_rready_hold && ($urandom_range(0, 3) != 0);
      if (fault.valid) begin
        faults++;
        fault_cycle = cycle;
      end
      if (trail_axi.rvalid && trail_axi.rready) begin
        if (trail_exp.size() == 0) check(0, "trailing answer without a read");
        else begin
          trail_exp_t t;
          logic [63:0] d;
          logic [1:0] resp;
          t = trail_exp[0];
          if (t.k >= 0) begin
            d = t.addr[2] ? {lq_model[t.k].word, 32'h0} : {32'h0, lq_model[t.k].word};
            resp = lq_model[t.k].resp;
          end else begin
            d = t.data;
            resp = t.resp;
          end
          check(trail_axi.rid == t.id, "trailing RID");
          check(trail_axi.rdata == d, $sformatf(
                "trailing RDATA %h at %h, expected %h", trail_axi.rdata, t.addr, d));
          check(trail_axi.rresp == resp, "trailing RRESP");
          check(trail_axi.rlast == (trail_beat == t.len), "trailing RLAST");
          if (trail_axi.rlast) begin
            free_t f;
            trail_beat = 0;
            trail_answers++;
            if (t.k >= 0) begin
              f.due = cycle + $urandom_range(2, 12);
              f.laf = resp[1];
              free_q.push_back(f);
            end
            void'(trail_exp.pop_front());
          end else trail_beat++;
        end
      end
    end
  end

  // VERIFY BUS
  // Each answered trailing load is verified a few cycles later, as a load record or, after an
  // error response, as a load-access-fault trap.
  always @(posedge clk) begin
    if (!rst_n) begin
      verify.valid <= '0;
    end else begin
      logic [1:0] v;
      v = '0;
      for (int s = 0; s < 2; s++) begin
        verify.rec[s] <= '0;
        if (!verify_stop && (s == 0 || v[0]) && free_q.size() != 0 && free_q[0].due <= cycle) begin
          v[s] = 1'b1;
          verify.rec[s].kind <= free_q[0].laf ? KIND_TRAP : KIND_LOAD;
          verify.rec[s].laf  <= free_q[0].laf;
          void'(free_q.pop_front());
        end
      end
      verify.valid <= v;
    end
  end

  int unsigned trail_b;
  int unsigned trail_bid_owed[16];

  addr_req_t trail_aw_q[$];
  w_beat_t trail_w_q[$];
  int unsigned trail_w_queued;
  int unsigned trail_w_taken;

  always @(negedge clk) begin
    if (rst_n && trail_aw_q.size() != 0) begin
      trail_axi.awvalid = 1'b1;
      trail_axi.awid    = trail_aw_q[0].id;
      trail_axi.awaddr  = trail_aw_q[0].addr;
      trail_axi.awsize  = trail_aw_q[0].size;
      trail_axi.awlen   = trail_aw_q[0].len;
    end else trail_axi.awvalid = 1'b0;
    if (rst_n && trail_w_q.size() != 0) begin
      trail_axi.wvalid = 1'b1;
      trail_axi.wdata  = trail_w_q[0].data;
      trail_axi.wstrb  = trail_w_q[0].strb;
      trail_axi.wlast  = trail_w_q[0].last;
    end else trail_axi.wvalid = 1'b0;
  end

  always @(posedge clk) begin
    if (rst_n && trail_axi.awvalid && trail_axi.awready) begin
      void'(trail_aw_q.pop_front());
      trail_bid_owed[trail_axi.awid]++;
    end
    if (rst_n && trail_axi.wvalid && trail_axi.wready) begin
      void'(trail_w_q.pop_front());
      trail_w_taken++;
    end
  end

  task automatic trail_write(input logic [31:0] addr, input logic [7:0] strb,
                             input logic [7:0] len = 8'd0, input bit early_last = 0);
    int unsigned ticket;
    trail_aw_q.push_back('{trail_id, addr, 3'd2, len});
    for (int unsigned k = 0; k <= len; k++) begin
      trail_w_q.push_back('{64'h1122_3344_5566_7788, strb, early_last ? k == 0 : k == len});
    end
    trail_w_queued += len + 1;
    ticket   = trail_w_queued;
    trail_id = trail_id + 1;
    wait (trail_aw_q.size() == 0 && trail_w_taken >= ticket);
  endtask

  // A split-mode write whose W beat comes before its AW, and a read presented once the beat
  // is taken. The read reaches the master only after the write's AW and W.
  task automatic trail_w_first(input logic [31:0] addr, input int unsigned gap);
    int unsigned ticket;
    int unsigned reads;
    trail_w_q.push_back('{64'h1122_3344_5566_7788, 8'h0F << (4 * addr[2]), 1'b1});
    trail_w_queued++;
    ticket = trail_w_queued;
    wait (trail_w_taken >= ticket);
    reads = split_reads;
    fork
      trail_read(addr, 3'd2, 8'd0, -1, {pattern(addr | 32'h4), pattern(addr & ~32'h4)}, OKAY);
    join_none
    wait_cycles(gap);
    trail_aw_q.push_back('{trail_id, addr, 3'd2, 8'd0});
    trail_id = trail_id + 1;
    wait fork;
    wait_trail_answered();
    check(split_reads == reads + 1, "read behind an early W beat forwarded");
    check(split_ar_at > split_aw_at && split_ar_at > split_w_at, $sformatf(
          "trailing read on the master in cycle %0d, write AW in %0d and W in %0d", split_ar_at,
          split_aw_at, split_w_at));
  endtask

  always @(posedge clk) begin
    if (!rst_n) trail_axi.bready <= 1'b0;
    else begin
      trail_axi.bready <= 1'b1;
      if (trail_axi.bvalid && trail_axi.bready) begin
        trail_b++;
        check(trail_axi.bresp == OKAY, "trailing BRESP");
        check(trail_bid_owed[trail_axi.bid] != 0, $sformatf(
              "trailing BID %0h not owed", trail_axi.bid));
        if (trail_bid_owed[trail_axi.bid] != 0) trail_bid_owed[trail_axi.bid]--;
      end
    end
  end

  // HELPERS
  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_lead_idle();
    int unsigned t;
    t = 0;
    while (lead_exp.size() != 0 && t < 2000) begin
      @(posedge clk);
      t++;
    end
    check(lead_exp.size() == 0, "lead reads answered");
  endtask

  task automatic wait_trail_idle();
    int unsigned t;
    t = 0;
    while ((trail_next < lq_model.size() || trail_exp.size() != 0 || free_q.size() != 0) &&
           t < 4000) begin
      @(posedge clk);
      t++;
    end
    check(trail_exp.size() == 0 && free_q.size() == 0, "trailing reads answered and freed");
    wait_cycles(4);
  endtask

  task automatic wait_trail_answered();
    int unsigned t;
    t = 0;
    while ((trail_next < lq_model.size() || trail_exp.size() != 0) && t < 2000) begin
      @(posedge clk);
      t++;
    end
    check(trail_exp.size() == 0, "trailing reads answered");
  endtask

  // One cycle of halt_next ahead of a halt
  task automatic announce_halt();
    halt_soon <= 1'b1;
    @(posedge clk);
    halt_soon <= 1'b0;
  endtask

  // Halt answers, load-queue cut, flush and the start of the replay
  task automatic finish_rollback();
    while (lq_model.size() > trail_next) void'(lq_model.pop_back());
    foreach (lead_exp[i]) begin
      lead_exp[i].zero  = 1'b1;
      lead_exp[i].fills = 1'b0;
    end
    wait_lead_idle();
    wait_cycles(3);
    rcv.flush <= 1'b1;
    @(posedge clk);
    rcv.flush <= 1'b0;
    wait_cycles(20);
    rcv.discard <= 1'b0;
    rcv.busy    <= 1'b0;
    rcv.replay  <= 1'b1;
  endtask

  // Rollback halt. Reads still open are answered locally, and the flush drops every
  // load-queue entry that the trailing core has not read, so the trailing core must have
  // verified everything it read.
  task automatic rollback();
    rcv.replay <= 1'b0;
    announce_halt();
    rcv.discard <= 1'b1;
    rcv.busy    <= 1'b1;
    finish_rollback();
  endtask

  // Rollback whose halt_req rises in the cycle after the read at addr is accepted. Every
  // open read is answered here, the load queue is cut back and the replay starts.
  task automatic halt_behind_read(input logic [31:0] addr);
    int unsigned ticket;
    @(posedge clk);
    ticket = lead_ar_queued;
    halt_soon <= 1'b1;
    fork
      lead_read(addr);
    join_none
    @(posedge clk);
    rcv.replay  <= 1'b0;
    rcv.discard <= 1'b1;
    rcv.busy    <= 1'b1;
    halt_soon   <= 1'b0;
    #1;
    check(lead_ar_taken > ticket && !lead_exp[lead_exp.size()-1].zero, $sformatf(
          "read %h accepted in the cycle before the halt", addr));
    finish_rollback();
    wait_cycles(2);
  endtask

  task automatic end_replay();
    rcv.replay_end <= 1'b1;
    @(posedge clk);
    rcv.replay_end <= 1'b0;
    rcv.replay     <= 1'b0;
  endtask

  // Sixteen device reads at addresses a corrupted base pointer gave them are answered and
  // kept by a rollback, so the retained log is full when the replay starts.
  task automatic fill_retained(input logic [31:0] base);
    wait_trail_idle();
    trail_run = 0;
    for (int i = 0; i < SE_DEPTH; i++) lead_read(base + 32'(4 * i));
    wait_lead_idle();
    rollback();
    check($countones(u_load_repl.u_log.keep_q) == SE_DEPTH, "retained log full of kept reads");
  endtask

  // Presents a read and checks that it is accepted within the limit.
  task automatic lead_read_by(input logic [31:0] addr, input int unsigned limit, input string what);
    int unsigned ticket;
    int unsigned t;
    ticket = lead_ar_queued;
    fork
      lead_read(addr);
    join_none
    t = 0;
    while (lead_ar_taken <= ticket && t < limit) begin
      @(posedge clk);
      t++;
    end
    check(lead_ar_taken > ticket, what);
  endtask

  function automatic bit sent_once(input logic [31:0] addr);
    return rd_reads.exists(addr) && rd_reads[addr] == 1;
  endfunction

  int unsigned rp_misses;
  int unsigned misses;
  int unsigned flush_at;

  always @(posedge clk) if (rst_n && rcv.rp_miss_read) rp_misses++;

  // STIMULUS
  int unsigned writes_before;
  int unsigned reads_before;
  int unsigned b_before;
  int unsigned w_before;
  int first_entry;
  int unsigned faults_before;
  int unsigned answers_before;

  initial begin
    rst_n = 1'b0;
    lead_id = '0;
    trail_id = '0;
    bad_entry = -1;
    dev_lat = 10;
    lead_rready_random = 0;
    sb_stall = 0;
    trail_run = 0;
    trail_rready_hold = 0;
    mem_w_hold = 0;
    mem_ar_shut = 0;
    verify_stop = 0;
    cfg.cfg = '0;
    cfg.cfg.mode = MODE_ROLLBACK;
    cfg.cfg.latency = 9'd64;
    cfg.cfg.region[0].base = DEV_BASE;
    cfg.cfg.region[0].mask = DEV_MASK;
    cfg.cfg.region[0].en = 1'b1;
    halt_soon = 1'b0;
    rcv.busy = 1'b0;
    rcv.discard = 1'b0;
    rcv.drain = 1'b0;
    rcv.flush = 1'b0;
    rcv.seq_load = 1'b0;
    rcv.seq_value = '0;
    rcv.replay = 1'b0;
    rcv.replay_end = 1'b0;
    rcv.safe = 1'b0;
    trail_rec.valid = '0;
    trail_rec.rec = '0;
    trail_rec.last_seq = 16'hFFFF;
    trail_rec.peek_last_seq = 16'hFFFF;
    lead_axi.arvalid = 1'b0;
    lead_axi.awvalid = 1'b0;
    lead_axi.wvalid = 1'b0;
    lead_axi.arburst = 2'b01;
    lead_axi.awburst = 2'b01;
    {lead_axi.arlock, lead_axi.arcache, lead_axi.arprot, lead_axi.arqos} = '0;
    {lead_axi.awlock, lead_axi.awcache, lead_axi.awprot, lead_axi.awqos} = '0;
    trail_axi.awvalid = 1'b0;
    trail_axi.wvalid = 1'b0;
    trail_axi.arburst = 2'b01;
    trail_axi.awburst = 2'b01;
    {trail_axi.arlock, trail_axi.arcache, trail_axi.arprot, trail_axi.arqos} = '0;
    {trail_axi.awlock, trail_axi.awcache, trail_axi.awprot, trail_axi.awqos} = '0;
    repeat (3) @(posedge clk);

    // A read presented in the first cycle out of reset is accepted at once.
    #1 rst_n = 1'b1;
    fork
      lead_read(32'h0000_0100);
    join_none
    @(posedge clk);
    check(lead_axi.arvalid && lead_axi.arready, "read accepted in the first cycle after reset");
    wait fork;
    trail_run = 1;

    // Ordinary reads back to back, then stores and reads of the same words.
    for (int i = 0; i < 6; i++) lead_read(32'h0000_1000 + 32'(i * 4));
    lead_write(32'h0000_1004, 32'hA5A5_0001);
    lead_write(32'h0000_1008, 32'hFFEE_DDCC, 3'd1);
    lead_write(32'h0000_100B, 32'h7700_0000, 3'd0);
    lead_read(32'h0000_1004);
    lead_read(32'h0000_1008);
    lead_read(32'h0000_1008, 3'd1);
    lead_read(32'h0000_100B, 3'd0);

    // Illegal forms and an error response.
    lead_read(32'h0000_2002, 3'd2);
    lead_read(32'h0000_2000, 3'd2, 8'd2);
    lead_read(ERR_ADDR);
    lead_write(32'h0000_2010, 32'h1, 3'd2, 8'h0F << 4);
    lead_write(32'h0000_2020, 32'h2, 3'd2, 8'h00, 8'd1);

    // Side-effecting read after a side-effecting store waits for the store to be answered.
    lead_write(DEV_BASE + 32'h40, 32'hDEAD_BEEF);
    lead_read(DEV_BASE + 32'h44);
    lead_read(32'h0000_1010);
    wait_lead_idle();

    // Store buffer full for a while: writes wait, reads still go.
    sb_stall = 1;
    fork
      lead_write(32'h0000_3000, 32'h3000_0000);
    join_none
    wait_cycles(20);
    check(u_lead_port.u_wr.u_capture.aw_cnt_q == 2'd1,
          "write waits while the store buffer is full");
    sb_stall = 0;
    wait fork;
    lead_read(32'h0000_3000);
    wait_lead_idle();

    // A read presented after the W beat of an older store and before its AW waits for the
    // AW, so the merge sees the store. The same with W ahead by two writes.
    lead_w_first(32'h0000_1004, 1, 5);
    lead_w_first(32'h0000_100C, 1, 1);
    lead_w_first(32'h0000_1010, 2, 3);

    // Random backpressure on the lead R channel with several reads in flight.
    lead_rready_random = 1;
    for (int i = 0; i < 20; i++) begin
      if (i % 5 == 3) lead_write(32'h0000_4000 + 32'(i * 4), 32'(i));
      lead_read(32'h0000_4000 + 32'(($urandom_range(0, 15)) * 4));
    end
    wait_lead_idle();
    lead_rready_random = 0;

    // One trailing read with a wrong address raises exactly one fault.
    bad_entry = int'(lq_model.size());
    lead_read(32'h0000_5000);
    wait_trail_idle();
    check(faults == 1, $sformatf("%0d load-address faults, expected 1", faults));
    check(n_capture == exp_capture, $sformatf("%0d captures, expected %0d", n_capture, exp_capture
          ));
    check(u_load_repl.u_queue.alloc_q == u_load_repl.u_queue.ver_q, "load queue empty");

    // A wrong trailing address is flagged within two cycles of its AR handshake while the
    // trailing core holds RREADY low and earlier answers wait.
    trail_run   = 0;
    first_entry = int'(lq_model.size());
    for (int i = 0; i < 7; i++) lead_read(32'h0000_5100 + 32'(4 * i));
    wait_lead_idle();
    trail_rready_hold = 1;
    wait_cycles(2);
    bad_entry = first_entry + 5;
    faults_before = faults;
    answers_before = trail_answers;
    trail_run = 1;
    wait_cycles(30);
    check(trail_next == lq_model.size(), "every trailing read accepted with RREADY low");
    check(trail_answers == answers_before, "no trailing answer taken with RREADY low");
    check(faults == faults_before + 1, $sformatf(
          "%0d load-address faults with RREADY low, expected 1", faults - faults_before));
    check(fault_cycle >= bad_ar_cycle && fault_cycle <= bad_ar_cycle + 2, $sformatf(
          "load-address fault in cycle %0d, AR handshake in cycle %0d", fault_cycle, bad_ar_cycle));
    trail_rready_hold = 0;
    wait_trail_idle();
    check(faults == faults_before + 1, "one load-address fault after RREADY rises");
    check(u_load_repl.u_queue.alloc_q == u_load_repl.u_queue.ver_q, "load queue empty");

    // ROLLBACK AND REPLAY
    // Two device reads and one memory read are in flight when the cores halt. The device
    // reads are kept and replayed, the second one no longer matches.
    trail_run = 0;
    dev_lat   = 60;
    lead_read(DEV_BASE + 32'h10);
    lead_read(DEV_BASE + 32'h20);
    lead_read(32'h0000_6000);
    wait_cycles(8);
    announce_halt();
    rcv.discard <= 1'b1;
    rcv.busy    <= 1'b1;
    foreach (lead_exp[i]) begin
      if (lead_exp[i].fills) void'(lq_model.pop_back());
      lead_exp[i].zero  = 1'b1;
      lead_exp[i].fills = 1'b0;
    end
    @(posedge clk);
    lead_write(32'h0000_6000, 32'h6666_6666);
    lead_read(32'h0000_6004);
    wait_lead_idle();
    wait_cycles(3);
    rcv.flush <= 1'b1;
    @(posedge clk);
    rcv.flush <= 1'b0;
    wait_cycles(20);
    rcv.discard <= 1'b0;
    rcv.busy    <= 1'b0;
    rcv.replay  <= 1'b1;
    wait_cycles(2);
    check(rcv.rp_left_read, "retained reads kept for the replay");
    dev_lat   = 10;
    trail_run = 1;
    // The new device read after the miss takes the slot of the dropped one, so it waits for
    // that read's response.
    lead_read(DEV_BASE + 32'h10);
    lead_read(DEV_BASE + 32'h30);
    lead_read(32'h0000_6000);
    lead_read(DEV_BASE + 32'h34);
    wait_lead_idle();
    check(rp_misses == 1, $sformatf("%0d replay misses, expected 1", rp_misses));
    check(!rcv.rp_left_read, "replay log empty after the miss");
    rcv.replay_end <= 1'b1;
    @(posedge clk);
    rcv.replay_end <= 1'b0;
    rcv.replay     <= 1'b0;
    wait_trail_idle();
    check(dev_reads[DEV_BASE+32'h10] == 1, "replayed device read sent once");
    check(dev_reads[DEV_BASE+32'h20] == 1, "dropped device read sent once");
    check(dev_reads[DEV_BASE+32'h30] == 1, "new device read sent once");
    check(n_capture == exp_capture, "no capture during the halt");

    lead_read(DEV_BASE + 32'h38);
    wait_lead_idle();
    wait_trail_idle();

    // A device read still waiting for a device store when the cores halt was never sent, so
    // the rollback drops its retained entry and the replay sends it as a new read.
    trail_run = 0;
    lead_write(DEV_BASE + 32'h80, 32'h8080_8080);
    lead_read(DEV_BASE + 32'h84);
    wait_cycles(4);
    check(!dev_reads.exists(DEV_BASE + 32'h84), "device read waits for the device store");
    announce_halt();
    rcv.discard <= 1'b1;
    rcv.busy    <= 1'b1;
    foreach (lead_exp[i]) begin
      if (lead_exp[i].fills) void'(lq_model.pop_back());
      lead_exp[i].zero  = 1'b1;
      lead_exp[i].fills = 1'b0;
    end
    wait_lead_idle();
    wait_cycles(3);
    rcv.flush <= 1'b1;
    @(posedge clk);
    rcv.flush <= 1'b0;
    wait_cycles(20);
    rcv.discard <= 1'b0;
    rcv.busy    <= 1'b0;
    rcv.replay  <= 1'b1;
    wait_cycles(2);
    check(!rcv.rp_left_read, "unsent device read not kept");
    trail_run = 1;
    lead_read(DEV_BASE + 32'h84);
    wait_lead_idle();
    rcv.replay_end <= 1'b1;
    @(posedge clk);
    rcv.replay_end <= 1'b0;
    rcv.replay     <= 1'b0;
    wait_trail_idle();
    check(dev_reads[DEV_BASE+32'h84] == 1, "device read sent once, after the rollback");

    // Two device reads are verified in the flush cycle itself, so the rollback must free them
    // and keep only the two younger ones. Those were answered before the halt and are
    // replayed from their entries.
    verify_stop = 1;
    lead_read(DEV_BASE + 32'hC0);
    lead_read(DEV_BASE + 32'hC4);
    wait_lead_idle();
    wait_trail_answered();
    check(free_q.size() == 2, $sformatf("%0d loads wait for verification, expected 2", free_q.size()
          ));
    trail_run = 0;
    lead_read(DEV_BASE + 32'hC8);
    lead_read(DEV_BASE + 32'hCC);
    lead_read(32'h0000_6100);
    wait_lead_idle();
    announce_halt();
    rcv.discard <= 1'b1;
    rcv.busy    <= 1'b1;
    while (lq_model.size() > trail_next) void'(lq_model.pop_back());
    wait_cycles(4);

    // The verify driver and the flush both act on the edge at flush_at.
    flush_at = cycle + 2;
    foreach (free_q[i]) free_q[i].due = flush_at;
    verify_stop = 0;
    while (cycle != flush_at) @(posedge clk);
    rcv.flush <= 1'b1;
    @(posedge clk);
    rcv.flush <= 1'b0;
    check(verify.valid == 2'b11, "both older device reads verified in the flush cycle");
    wait_cycles(20);
    rcv.discard <= 1'b0;
    rcv.busy    <= 1'b0;
    rcv.replay  <= 1'b1;
    wait_cycles(2);
    check(rcv.rp_left_read, "answered device reads kept for the replay");

    // Replay
    trail_run = 1;
    lead_read(DEV_BASE + 32'hC8);
    lead_read(DEV_BASE + 32'hCC);
    wait_cycles(2);
    check(!rcv.rp_left_read, "no retained read left once both are replayed");
    lead_read(32'h0000_6100);
    wait_lead_idle();
    check(rp_misses == 1, $sformatf("%0d replay misses, expected 1", rp_misses));
    rcv.replay_end <= 1'b1;
    @(posedge clk);
    rcv.replay_end <= 1'b0;
    rcv.replay     <= 1'b0;
    wait_trail_idle();
    check(dev_reads[DEV_BASE+32'hC0] == 1 && dev_reads[DEV_BASE+32'hC4] == 1,
          "verified device reads sent once");
    check(dev_reads[DEV_BASE+32'hC8] == 1 && dev_reads[DEV_BASE+32'hCC] == 1,
          "replayed device reads answered from their entries, not sent again");

    // READS AT THE START OF A HALT
    // A read accepted in the cycle before halt_req rises is never sent, an ordinary one or a
    // device read. It is answered here, the device read's retained entry is cut, and the
    // replay sends each of them once.
    wait_trail_idle();
    trail_run = 0;
    halt_behind_read(32'h0000_6200);
    check(!rd_reads.exists(32'h0000_6200), "read accepted before the halt not sent");
    trail_run = 1;
    lead_read(32'h0000_6200);
    wait_lead_idle();
    end_replay();
    wait_trail_idle();
    check(sent_once(32'h0000_6200) && ic_reads[32'h0000_6200] == 1,
          "read accepted before the halt sent once, by the replay");

    trail_run = 0;
    halt_behind_read(DEV_BASE + 32'h90);
    check(!dev_reads.exists(DEV_BASE + 32'h90), "device read accepted before the halt not sent");
    check(!rcv.rp_left_read, "device read accepted before the halt not kept");
    trail_run = 1;
    lead_read(DEV_BASE + 32'h90);
    wait_lead_idle();
    end_replay();
    wait_trail_idle();
    check(dev_reads[DEV_BASE+32'h90] == 1 && ic_reads[DEV_BASE+32'h90] == 1,
          "device read accepted before the halt sent once, by the replay");

    // The interconnect holds ARREADY low. The first read waits on the master and the next two
    // wait in the lead port when the cores halt. Only the first one reaches the
    // interconnect, and the replay sends the other two once.
    trail_run   = 0;
    mem_ar_shut = 1;
    lead_read(32'h0000_6300);
    lead_read(DEV_BASE + 32'h98);
    wait_cycles(4);
    halt_behind_read(32'h0000_6304);
    mem_ar_shut = 0;
    wait_cycles(20);
    check(ic_reads[32'h0000_6300] == 1, "read on the master at the halt sent");
    check(!ic_reads.exists(DEV_BASE + 32'h98), "device read held in the port at the halt not sent");
    check(!ic_reads.exists(32'h0000_6304), "read held in the port at the halt not sent");
    check(!rcv.rp_left_read, "device read held in the port at the halt not kept");
    trail_run = 1;
    lead_read(32'h0000_6300);
    lead_read(DEV_BASE + 32'h98);
    lead_read(32'h0000_6304);
    wait_lead_idle();
    end_replay();
    wait_trail_idle();
    check(ic_reads[32'h0000_6300] == 2, "ordinary read on the master at the halt sent again");
    check(ic_reads[DEV_BASE+32'h98] == 1, "device read held at the halt sent once, by the replay");
    check(ic_reads[32'h0000_6304] == 1, "read held at the halt sent once, by the replay");

    // EARLY REPLAY END WITH A DEVICE RESPONSE STILL DUE
    // A slow device read is kept unfilled by a rollback, and the replay ends early by a miss
    // while its response is on the way. The missing read takes the dropped entry only after
    // that response and gets its own data.
    trail_run = 0;
    dev_lat   = 300;
    lead_read(DEV_BASE + 32'hA0);
    wait_cycles(4);
    rollback();
    wait_cycles(2);
    check(rcv.rp_left_read, "slow device read kept unfilled");
    dev_lat   = 10;
    trail_run = 1;
    misses    = rp_misses;
    lead_read(DEV_BASE + 32'hA4);
    wait_lead_idle();
    check(rp_misses == misses + 1, "replay ended by the miss");
    end_replay();
    wait_trail_idle();
    check(dev_reads[DEV_BASE+32'hA0] == 1 && dev_reads[DEV_BASE+32'hA4] == 1,
          "dropped and missing device reads sent once each");

    // The same with the replay ended by the sequencer. The next device read waits for the
    // dropped entry's response, and a second rollback keeps it and replays its own data.
    trail_run = 0;
    dev_lat   = 300;
    lead_read(DEV_BASE + 32'hB0);
    wait_cycles(4);
    rollback();
    end_replay();
    dev_lat = 10;
    lead_read(DEV_BASE + 32'hB4);
    wait_lead_idle();
    rollback();
    wait_cycles(2);
    check(rcv.rp_left_read, "device read after the dropped entry kept");
    trail_run = 1;
    lead_read(DEV_BASE + 32'hB4);
    wait_lead_idle();
    end_replay();
    wait_trail_idle();
    check(dev_reads[DEV_BASE+32'hB0] == 1 && dev_reads[DEV_BASE+32'hB4] == 1,
          "device reads around an ended replay sent once each");

    // SECOND ROLLBACK AFTER A MATCHED READ
    // The replayed read of a slow device read is matched and accepted in the cycle before a
    // second rollback, with the response still on the way. The entry keeps the send of the
    // first read, so the second rollback keeps it again and the device sees the read once.
    trail_run = 0;
    dev_lat   = 300;
    lead_read(DEV_BASE + 32'hD0);
    wait_cycles(4);
    rollback();
    wait_cycles(2);
    dev_lat = 10;
    halt_behind_read(DEV_BASE + 32'hD0);
    check(rcv.rp_left_read, "matched device read kept by the second rollback");
    trail_run = 1;
    lead_read(DEV_BASE + 32'hD0);
    wait_lead_idle();
    check(!rcv.rp_left_read, "matched device read replayed");
    end_replay();
    wait_trail_idle();
    check(dev_reads[DEV_BASE+32'hD0] == 1 && ic_reads[DEV_BASE+32'hD0] == 1,
          "device read sent once across two rollbacks");

    // RESYNC
    // Reads open when the drain starts complete normally and no read is accepted until the
    // halt. A read presented during the halt is answered here and never sent.
    mem_lat = 30;
    lead_read(32'h0000_A000);
    lead_read(32'h0000_A004);
    rcv.drain <= 1'b1;
    fork
      lead_read(32'h0000_A008);
    join_none
    wait_cycles(60);
    check(lead_ar_q.size() == 1, "no read accepted during the drain");
    check(lead_exp.size() == 0, "reads open at the drain answered");
    wait_trail_idle();
    check(rd_reads.exists(32'h0000_A004), "read open at the drain sent");
    announce_halt();
    rcv.drain <= 1'b0;
    rcv.busy  <= 1'b1;
    wait fork;
    wait_lead_idle();
    check(!rd_reads.exists(32'h0000_A008), "read presented during the halt not sent");
    wait_cycles(3);
    rcv.flush <= 1'b1;
    @(posedge clk);
    rcv.flush <= 1'b0;
    wait_cycles(20);
    rcv.busy <= 1'b0;
    mem_lat = 0;
    lead_read(32'h0000_A008);
    wait_lead_idle();
    wait_trail_idle();
    check(sent_once(32'h0000_A008), "read sent once after the resync");

    // REPLAY MISS WITH A FULL RETAINED LOG
    // The first device read of the replay has the right address and misses entry 0. It is
    // then taken as a new read, also while the read limit or the load queue is full.
    misses = rp_misses;
    fill_retained(DEV_BASE + 32'h400);
    trail_run = 1;
    lead_read_by(DEV_BASE + 32'h500, 100, "missed read taken as new with the log full");
    wait_lead_idle();
    check(rp_misses == misses + 1, "replay miss with the log full");
    check(sent_once(DEV_BASE + 32'h500), "missed read sent once");
    end_replay();
    wait_trail_idle();

    misses = rp_misses;
    fill_retained(DEV_BASE + 32'h440);
    trail_run = 1;
    mem_lat   = 200;
    for (int i = 0; i < RD_OUTST; i++) lead_read(32'h0000_B000 + 32'(4 * i));
    fork
      lead_read(DEV_BASE + 32'h540);
    join_none
    wait_cycles(20);
    mem_lat = 0;
    check(lead_ar_q.size() == 1, "missed read waits for the read limit");
    check(rp_misses == misses + 1, "replay miss with the read limit full");
    wait fork;
    wait_lead_idle();
    check(sent_once(DEV_BASE + 32'h540), "missed read sent once after the read limit");
    end_replay();
    wait_trail_idle();

    misses = rp_misses;
    fill_retained(DEV_BASE + 32'h480);
    for (int i = 0; i < LQ_DEPTH; i++) lead_read(32'h0000_C000 + 32'(4 * (i % 64)));
    wait_lead_idle();
    check(!lq.room, "load queue full");
    fork
      lead_read(DEV_BASE + 32'h580);
    join_none
    wait_cycles(20);
    check(lead_ar_q.size() == 1, "missed read waits for the load queue");
    check(rp_misses == misses + 1, "replay miss with the load queue full");
    trail_run = 1;
    wait fork;
    wait_lead_idle();
    check(sent_once(DEV_BASE + 32'h580), "missed read sent once after the load queue");
    end_replay();
    wait_trail_idle();

    // ORPHANS OF TWO ROLLBACKS
    // Eight slow reads become orphans at a rollback, and eight more at a second one. New reads
    // wait until the orphans and open reads leave room, get their own responses, and are sent
    // in the cycle after they are accepted.
    trail_run   = 0;
    mem_lat     = 300;
    mem_ar_open = 1;
    send_check  = 1;
    for (int i = 0; i < RD_OUTST; i++) lead_read({ORPHAN_PAGE, 8'(4 * i)});
    wait (send_due.size() == 0);
    rollback();
    for (int i = 0; i < RD_OUTST; i++) lead_read({ORPHAN_PAGE, 8'(32 + 4 * i)});
    wait (send_due.size() == 0);
    rollback();
    check(rd_flight.size() == 2 * RD_OUTST, "sixteen orphans owed by the interconnect");
    orphan_check = 1;
    trail_run = 1;
    for (int i = 0; i < 2 * RD_OUTST; i++) lead_read(32'h0000_9100 + 32'(4 * i));
    wait_lead_idle();
    check(send_due.size() == 0, "every new read sent");
    check(rd_flight.size() == 0, "every orphan response returned");
    orphan_check = 0;
    send_check   = 0;
    mem_lat      = 0;
    mem_ar_open  = 0;
    end_replay();
    wait_trail_idle();

    // READ LATENCY
    // Single reads and streams of eight at several interconnect latencies
    mem_ar_open = 1;
    lat_check   = 1;
    for (int c = 0; c < 4; c++) begin
      mem_lat = LAT_CASES[c];
      lead_read(32'h0000_D000 + 32'(c * 64));
      wait_lead_idle();
      for (int i = 0; i < RD_OUTST; i++) lead_read(32'h0000_D100 + 32'(c * 64 + 4 * i));
      wait_lead_idle();
    end
    lat_check   = 0;
    mem_lat     = 0;
    mem_ar_open = 0;
    check(lead_ic_lat.size() == 0, "every timed read answered");
    wait_trail_idle();

    // Trailing writes in lockstep are answered and dropped.
    trail_write(32'h0000_7000, 8'h0F);
    wait_cycles(6);
    check(trail_b == 1 && split_writes == 0, "trailing write answered locally");

    // A burst takes all its beats and one response, and the write behind it gets its own.
    trail_write(32'h0000_7010, 8'h0F, 8'd3);
    trail_write(32'h0000_7024, 8'hF0);
    wait_cycles(6);
    check(trail_w_taken == 6, $sformatf("%0d trailing W beats taken, expected 6", trail_w_taken));
    check(trail_b == 3 && split_writes == 0, $sformatf(
          "%0d trailing write responses, expected 3", trail_b));

    // SPLIT MODE
    wait_cycles(10);
    trail_run = 0;
    cfg.cfg.mode <= MODE_SPLIT;
    @(posedge clk);
    lead_read(32'h0000_8000);
    wait_lead_idle();
    // Forwarded reads return the interconnect's whole data word.
    trail_read(32'h0000_8004, 3'd2, 8'd0, -1, {pattern(32'h8004), pattern(32'h8000)}, OKAY);
    trail_read(32'h0000_8001, 3'd2, 8'd0, -1, 64'h0, SLVERR);
    trail_read(32'h0000_8008, 3'd2, 8'd0, -1, {pattern(32'h800C), pattern(32'h8008)}, OKAY);
    trail_write(32'h0000_8010, 8'h0F);
    trail_write(32'h0000_8014, 8'h03);
    // A burst is answered here even with WLAST on its first beat, and is never forwarded.
    trail_write(32'h0000_8018, 8'h0F, 8'd1, 1'b1);
    trail_write(32'h0000_801C, 8'hF0);
    // A trailing answer held back by the trailing core does not hold up a lead answer. The
    // reads above are answered first, because the trailing port takes a read before the
    // one ahead of it has left, and two held answers would fill the mux's trailing buffer.
    wait_trail_answered();
    wait_cycles(10);
    trail_rready_hold = 1;
    trail_read(32'h0000_8040, 3'd2, 8'd0, -1, {pattern(32'h8044), pattern(32'h8040)}, OKAY);
    wait_cycles(20);
    lead_read(32'h0000_8048);
    wait_lead_idle();
    check(trail_exp.size() == 1, "trailing answer held with RREADY low");
    trail_rready_hold = 0;
    wait_cycles(10);
    check(trail_exp.size() == 0, "trailing answer taken after RREADY rises");
    // A trailing read presented during a resync halt is answered here.
    announce_halt();
    rcv.busy <= 1'b1;
    trail_read(32'h0000_8020, 3'd2, 8'd0, -1, 64'h0, OKAY);
    wait_cycles(20);
    rcv.busy <= 1'b0;
    check(trail_exp.size() == 0, "split-mode trailing reads answered");
    check(split_reads == 3, $sformatf("%0d reads forwarded, expected 3", split_reads));
    check(split_writes == 2, $sformatf("%0d writes forwarded, expected 2", split_writes));
    check(trail_w_taken == 11, $sformatf("%0d trailing W beats taken, expected 11", trail_w_taken));
    check(trail_b == 7, $sformatf("%0d trailing write responses, expected 7", trail_b));

    // A trailing read behind a write whose W beat came first waits until the write is on the
    // master, also while the interconnect holds AWREADY and WREADY low.
    trail_w_first(32'h0000_8030, 4);
    mem_w_hold = 1;
    fork
      begin
        wait_cycles(12);
        mem_w_hold = 0;
      end
    join_none
    trail_w_first(32'h0000_8034, 1);
    wait fork;

    // Safe state in split mode. Transfers that reached the interconnect or completed on the
    // trailing port before discard rises go on to the interconnect, and later ones are
    // answered here after them.
    wait_cycles(10);
    writes_before = split_writes;
    reads_before = split_reads;
    b_before = trail_b;
    w_before = trail_w_taken;
    dev_lat = 40;
    mem_w_hold = 1;
    trail_read(DEV_BASE + 32'h80, 3'd2, 8'd0, -1, {
               pattern(DEV_BASE + 32'h84), pattern(DEV_BASE + 32'h80)}, OKAY);
    fork
      for (int i = 0; i < 5; i++) trail_write(32'h0000_8100 + 32'(8 * i), 8'h0F);
    join_none
    wait_cycles(20);
    check(trail_w_taken == w_before + 4, $sformatf(
          "%0d trailing W beats taken with the interconnect stalled, expected 4",
          trail_w_taken - w_before));
    check(trail_exp.size() == 1, "forwarded read still open");
    announce_halt();
    rcv.discard <= 1'b1;
    rcv.safe <= 1'b1;
    @(posedge clk);
    fork
      trail_read(32'h0000_8200, 3'd2, 8'd0, -1, 64'h0, OKAY);
    join_none
    wait_cycles(10);
    check(trail_b == b_before, "no trailing write answered while the interconnect is stalled");
    mem_w_hold = 0;
    wait fork;
    wait_cycles(60);
    check(trail_exp.size() == 0, "trailing reads answered in the safe state");
    check(split_reads == reads_before + 1, $sformatf(
          "%0d reads forwarded around the safe state, expected 1", split_reads - reads_before));
    check(split_writes == writes_before + 4, $sformatf(
          "%0d writes forwarded around the safe state, expected 4", split_writes - writes_before));
    check(trail_b == b_before + 5, $sformatf(
          "%0d trailing write responses around the safe state, expected 5", trail_b - b_before));
    dev_lat = 10;

    wait_cycles(10);
    check(lead_b == exp_capture + 1, $sformatf("%0d lead write responses", lead_b));
    $display("%0d passed, %0d failed", n_pass, n_fail);
    if (n_fail == 0) $display("TEST PASSED");
    $finish;
  end

  initial begin
    wait (cycle == TIMEOUT);
    $error("timeout");
    $display("%0d passed, %0d failed", n_pass, n_fail + 1);
    $finish;
  end

endmodule
