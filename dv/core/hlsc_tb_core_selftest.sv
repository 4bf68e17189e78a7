module hlsc_tb_core_selftest;

  import hlsc_pkg::*;
  import hlsc_tb_base_pkg::*;
  import hlsc_tb_iss_pkg::*;
  import hlsc_tb_core_pkg::*;
  import hlsc_tb_mem_pkg::*;
  import hlsc_tb_asm_pkg::*;
  import hlsc_tb_gen_pkg::*;
  import hlsc_tb_cases_pkg::*;

  typedef enum int unsigned {
    HALT_ROLLBACK,  // load the trailing core's state into both
    HALT_RESYNC,    // drain, then load the lead's state into both
    HALT_WRAP,      // as a resync, with the next number just before wraparound
    HALT_FINAL      // drain and stop
  } halt_kind_e;

  typedef enum int unsigned {
    DLV_HOLD,
    DLV_DRIVEN,
    DLV_OPEN
  } delivery_e;

  typedef struct packed {
    logic [ADDR_W-1:0]     addr;
    logic [2:0]            size;
    logic [AXI_DATA_W-1:0] data;
    logic [1:0]            resp;
    logic                  filled;
  } read_entry_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [ADDR_W-1:0]     addr;
    logic [2:0]            size;
  } address_t;

  typedef struct packed {
    logic [ADDR_W-1:0]     addr;
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
  } write_entry_t;

  localparam int unsigned IRQ_HOLD_LIMIT = 400;  // an untaken line drops after this many cycles
  localparam int unsigned SLEEP_ASSIST   = 40;   // cycles asleep before an enabled line is raised

  // CLOCK, RESET, CORES
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  hlsc_tb_core_if lead (
    .clk  (clk),
    .rst_n(rst_n)
  );
  hlsc_tb_core_if trail (
    .clk  (clk),
    .rst_n(rst_n)
  );

  hlsc_tb_core_agent #(
    .NAME("lead"),
    .SEED(1)
  ) u_lead (
    .bus(lead)
  );

  hlsc_tb_core_agent #(
    .NAME("trail"),
    .SEED(2)
  ) u_trail (
    .bus(trail)
  );

  // The lead alone reaches memory. The harness replicates its read data to
  // the trailing core and checks the trailing writes against the lead's.
  hlsc_tb_axi_mem #(
    .NAME("memory"),
    .ID_W(AXI_ID_W),
    .SEED(3)
  ) u_memory (
    .clk      (clk),
    .rst_n    (rst_n),
    .s_awid   (lead.m_awid),
    .s_awaddr (lead.m_awaddr),
    .s_awlen  (lead.m_awlen),
    .s_awsize (lead.m_awsize),
    .s_awburst(lead.m_awburst),
    .s_awvalid(lead.m_awvalid),
    .s_awready(lead.m_awready),
    .s_wdata  (lead.m_wdata),
    .s_wstrb  (lead.m_wstrb),
    .s_wlast  (lead.m_wlast),
    .s_wvalid (lead.m_wvalid),
    .s_wready (lead.m_wready),
    .s_bid    (lead.m_bid),
    .s_bresp  (lead.m_bresp),
    .s_bvalid (lead.m_bvalid),
    .s_bready (lead.m_bready),
    .s_arid   (lead.m_arid),
    .s_araddr (lead.m_araddr),
    .s_arlen  (lead.m_arlen),
    .s_arsize (lead.m_arsize),
    .s_arburst(lead.m_arburst),
    .s_arvalid(lead.m_arvalid),
    .s_arready(lead.m_arready),
    .s_rid    (lead.m_rid),
    .s_rdata  (lead.m_rdata),
    .s_rresp  (lead.m_rresp),
    .s_rlast  (lead.m_rlast),
    .s_rvalid (lead.m_rvalid),
    .s_rready (lead.m_rready)
  );

  // RUN SETTINGS
  int unsigned       seed = 1;
  string             program_name = "random";
  bit                random_halts = 0;  // rollbacks and resyncs during the run
  bit                midrun_reset = 0;  // one reset of everything in mid-traffic
  bit                calm = 0;          // no interrupts, open lead fence, memory always ready
  int unsigned       nmi_rate = 0;      // NMIs raised per 10,000 cycles
  bit                fault_run = 0;     // differences are injected, counted and expected
  int unsigned       mismatches = 0;
  int unsigned       cycle_limit = 200000;

  hlsc_tb_core_model lead_model;
  hlsc_tb_core_model trail_model;
  hlsc_tb_mem_model  memory;
  hlsc_tb_rng        rng;
  hlsc_tb_asm        prog;
  logic [31:0]       idle_pc = '0;
  logic [31:0]       trap_pc = '0;
  logic [31:0]       trap_end_pc = '0;

  // HARNESS STATE
  logic [SEQ_W-1:0]  lead_last = '0;
  logic [SEQ_W-1:0]  trail_last = '0;
  hlsc_tb_commit_t   lead_records[$];
  hlsc_evt_t         events[$];
  delivery_e         delivery = DLV_HOLD;
  bit                wfi_open = 0;
  logic [SEQ_W-1:0]  wfi_seq = '0;
  logic [IRQ_W-1:0]  wfi_lines = '0;
  logic [IRQ_W-1:0]  lead_lines = '0;
  logic              lead_nmi_line = '0;
  int unsigned       line_age[IRQ_W] = '{default: 0};
  int unsigned       sleep_cycles = 0;
  int unsigned       fence_pause = 0;

  read_entry_t       lead_reads[$];
  address_t          lead_addresses[$];
  address_t          trail_reads[$];
  address_t          trail_addresses[$];
  write_entry_t      lead_writes[$];
  write_entry_t      trail_writes[$];
  write_entry_t      lead_beats[$];
  write_entry_t      trail_beats[$];
  logic [AXI_ID_W-1:0] trail_responses[$];
  bit                trail_r_busy = 0;
  bit                trail_b_busy = 0;

  // Sequencer requests, written with nonblocking assignments because the
  // harness clock reads them at the same edge
  bit                lead_hold = 0;       // lead fence closed at its last record
  bit                trail_hold = 0;      // trailing fence closed at its last record
  bit                quiet = 0;           // no new interrupts
  bit                flush_request = 0;
  logic [SEQ_W-1:0]  flush_seq = '0;       // next number after the flush
  bit                expect_lead = 0;
  bit                expect_trail = 0;
  logic [31:0]       resume_pc = '0;
  logic [SEQ_W-1:0]  resume_seq = '0;

  // Counts
  longint unsigned   cycles = 0;
  longint unsigned   compared = 0;
  longint unsigned   writes_compared = 0;
  longint unsigned   reads_replicated = 0;
  longint unsigned   delivered = 0;
  longint unsigned   halts_done = 0;
  longint unsigned   resets_done = 0;
  longint unsigned   lead_stalls = 0;
  longint unsigned   loop_stalls = 0;
  longint unsigned   lead_kinds[string];
  longint unsigned   loop_records = 0;
  longint unsigned   loop_stores = 0;
  longint unsigned   loop_cycles = 0;
  logic [31:0]       loop_start = '0;
  logic [31:0]       loop_end = '0;

  // TRACE
  function automatic hlsc_tb_commit_t trace_record(virtual hlsc_tb_core_if bus, int slot);
    hlsc_tb_commit_t rec;
    rec.seq      = '0;
    rec.pc       = bus.cmt_pc[slot];
    rec.npc      = bus.cmt_npc[slot];
    rec.insn     = bus.cmt_insn[slot];
    rec.rd_we    = bus.cmt_rd_we[slot];
    rec.rd       = bus.cmt_rd[slot];
    rec.rd_val   = bus.cmt_rd_val[slot];
    rec.st_we    = bus.cmt_st_we[slot];
    rec.st_addr  = bus.cmt_st_addr[slot];
    rec.st_data  = bus.cmt_st_data[slot];
    rec.st_strb  = bus.cmt_st_strb[slot];
    rec.csr_we   = bus.cmt_csr_we[slot];
    rec.csr_addr = bus.cmt_csr_addr[slot];
    rec.csr_val  = bus.cmt_csr_val[slot];
    rec.trap     = bus.cmt_trap[slot];
    rec.cause    = bus.cmt_cause[slot];
    rec.mtval    = bus.cmt_mtval[slot];
    rec.mstatus  = bus.cmt_mstatus[slot];
    return rec;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] byte_mask(logic [AXI_STRB_W-1:0] strb);
    logic [AXI_DATA_W-1:0] mask;
    for (int lane = 0; lane < AXI_STRB_W; lane++) mask[8*lane+:8] = {8{strb[lane]}};
    return mask;
  endfunction

  function automatic logic [IRQ_W-1:0] line_of(logic [31:0] cause);
    for (int line = 0; line < IRQ_W; line++)
      if (cause[4:0] == IRQ_CAUSE[line]) return IRQ_W'(1) << line;
    return '0;
  endfunction

  function automatic void count_kind(string kind);
    if (!lead_kinds.exists(kind)) lead_kinds[kind] = 0;
    lead_kinds[kind]++;
  endfunction

  // A difference between the cores fails the run, unless it was injected
  function automatic void mismatch(string text);
    if (!fault_run) tb_error(text);
    else begin
      mismatches++;
      $display("selftest: injected difference seen: %s", text);
    end
  endfunction

  function automatic void check_resume(string name, hlsc_tb_commit_t rec);
    if (rec.seq != resume_seq || rec.pc != resume_pc)
      tb_error($sformatf("%s resumed with record %h at %h, loaded %h at %h", name, rec.seq, rec.pc,
                         resume_seq, resume_pc));
  endfunction

  // Lead records wait for their trailing copy. The lead's interrupt and WFI
  // wake events are logged as the subsystem logs them.
  task automatic take_lead_trace();
    if (wfi_open) wfi_lines |= lead.irq;
    for (int slot = 0; slot < 2; slot++) begin
      hlsc_tb_commit_t rec;
      if (!lead.cmt_valid[slot]) continue;
      rec     = trace_record(lead, slot);
      rec.seq = lead_last + 1'b1;
      if (expect_lead) check_resume("lead", rec);
      expect_lead = 1'b0;

      if (wfi_open && !is_interrupt_trap(rec))
        events.push_back('{seq: wfi_seq, kind: EVT_WAKE, lines: wfi_lines});
      wfi_open = 1'b0;
      if (is_interrupt_trap(rec)) begin
        if (rec.cause == NMI_CAUSE) begin
          events.push_back('{seq: rec.seq - 1'b1, kind: EVT_NMI, lines: '0});
          lead_nmi_line = 1'b0;
          count_kind("nmi");
        end else begin
          events.push_back('{seq: rec.seq - 1'b1, kind: EVT_IRQ, lines: line_of(rec.cause)});
          lead_lines &= ~line_of(rec.cause);
          count_kind("interrupt");
        end
      end else if (rec.trap) count_kind($sformatf("exception %0d", rec.cause));
      if (!rec.trap && rec.insn == INSN_WFI) begin
        wfi_open  = 1'b1;
        wfi_seq   = rec.seq;
        wfi_lines = lead.irq;
        count_kind("wfi");
      end
      if (rec.st_we) count_kind("store");

      if (rec.pc >= loop_start && rec.pc < loop_end) begin
        loop_records++;
        if (rec.st_we) loop_stores++;
      end
      lead_records.push_back(rec);
      lead_last = rec.seq;
    end
  endtask

  task automatic take_trail_trace();
    for (int slot = 0; slot < 2; slot++) begin
      hlsc_tb_commit_t rec;
      hlsc_tb_commit_t expected;
      string           diff;
      if (!trail.cmt_valid[slot]) continue;
      rec     = trace_record(trail, slot);
      rec.seq = trail_last + 1'b1;
      if (expect_trail) check_resume("trail", rec);
      expect_trail = 1'b0;

      if (lead_records.size() == 0)
        tb_error($sformatf("trailing record %h is ahead of the lead", rec.seq));
      else begin
        expected = lead_records.pop_front();
        diff     = record_diff(expected, rec);
        if (diff != "") mismatch($sformatf("record %h differs (lead/trail):%s", rec.seq, diff));
        compared++;
      end

      if (events.size() != 0 && delivery == DLV_OPEN && rec.seq == events[0].seq + 1'b1) begin
        trail.irq <= '0;
        trail.nmi <= 1'b0;
        void'(events.pop_front());
        delivery = DLV_HOLD;
        delivered++;
      end
      trail_last = rec.seq;
    end
  endtask

  // TRAILING INTERRUPT DELIVERY
  // The fence holds at S, the line rises once S has retired, one cycle later
  // the fence opens to exactly S+1, and the line drops when S+1 retires.
  task automatic deliver();
    if (events.size() == 0) return;
    case (delivery)
      DLV_HOLD: begin
        if (trail_last == events[0].seq) begin
          if (events[0].kind == EVT_NMI) trail.nmi <= 1'b1;
          else trail.irq <= events[0].lines;
          delivery = DLV_DRIVEN;
        end
      end
      DLV_DRIVEN: delivery = DLV_OPEN;
      default: ;
    endcase
  endtask

  task automatic drive_fences();
    logic [SEQ_W-1:0] limit;
    logic [SEQ_W-1:0] hold;

    if (fence_pause > 0) fence_pause--;
    else if (!calm && !quiet && rng.chance(1)) fence_pause = rng.range(1, 20);
    lead.fence_en  <= lead_hold || fence_pause > 0;
    lead.fence_seq <= lead_last;

    limit = lead_last;
    if (events.size() != 0) begin
      hold = (delivery == DLV_OPEN) ? events[0].seq + 1'b1 : events[0].seq;
      if (seq_before(hold, limit)) limit = hold;
    end
    if (trail_hold) limit = trail_last;
    trail.fence_en  <= 1'b1;
    trail.fence_seq <= limit;
  endtask

  // LEAD INTERRUPT SOURCES
  // A line drops when the lead takes it, as if the handler had acknowledged
  // it. An NMI is raised only outside the handler and never while a load is
  // out, because that load can fault and enter the handler first, and an NMI
  // that hits the handler before it saved mepc cannot return.
  task automatic drive_lead_interrupts();
    logic [XLEN-1:0] enabled;
    for (int line = 0; line < IRQ_W; line++) begin
      if (lead_lines[line]) begin
        line_age[line]++;
        if (line_age[line] > IRQ_HOLD_LIMIT) lead_lines[line] = 1'b0;
      end else if (!calm && !quiet && rng.below(1000) < 1) begin
        lead_lines[line] = 1'b1;
        line_age[line]   = 0;
      end
    end

    if (!calm && !quiet && !lead_nmi_line && rng.below(10000) < nmi_rate && nmi_safe())
      lead_nmi_line = 1'b1;

    sleep_cycles = lead.probe_sleep ? sleep_cycles + 1 : 0;
    if (!quiet && sleep_cycles > SLEEP_ASSIST) begin
      enabled = lead_model.iss.st.mie;
      for (int line = 0; line < IRQ_W; line++) begin
        if (enabled[IRQ_CAUSE[line]] && !lead_lines[line]) begin
          lead_lines[line] = 1'b1;
          line_age[line]   = 0;
          break;
        end
      end
      sleep_cycles = 0;
    end

    lead.irq <= lead_lines;
    lead.nmi <= lead_nmi_line;
  endtask

  function automatic bit nmi_safe();
    logic [31:0] pc;
    pc = lead_model.iss.st.pc;
    return !lead_model.iss.st.nmi_active && !lead_model.load_in_flight() &&
           (pc < trap_pc || pc >= trap_end_pc);
  endfunction

  // REPLICATION
  task automatic replicate();
    address_t     address;
    write_entry_t beat;
    write_entry_t lead_write;
    write_entry_t trail_write;

    // Lead traffic, as the memory sees it
    if (lead.m_arvalid && lead.m_arready)
      lead_reads.push_back('{addr: lead.m_araddr, size: lead.m_arsize, data: '0, resp: '0,
                             filled: 1'b0});
    if (lead.m_rvalid && lead.m_rready) begin
      foreach (lead_reads[i]) begin
        if (!lead_reads[i].filled) begin
          lead_reads[i].data   = lead.m_rdata;
          lead_reads[i].resp   = lead.m_rresp;
          lead_reads[i].filled = 1'b1;
          break;
        end
      end
    end
    if (lead.m_awvalid && lead.m_awready)
      lead_addresses.push_back('{id: lead.m_awid, addr: lead.m_awaddr, size: lead.m_awsize});
    if (lead.m_wvalid && lead.m_wready)
      lead_beats.push_back('{addr: '0, data: lead.m_wdata, strb: lead.m_wstrb});
    while (lead_addresses.size() != 0 && lead_beats.size() != 0) begin
      address   = lead_addresses.pop_front();
      beat      = lead_beats.pop_front();
      beat.addr = address.addr;
      lead_writes.push_back(beat);
    end

    // Trailing reads get the lead's data in order
    if (trail.m_rvalid && trail.m_rready) begin
      void'(trail_reads.pop_front());
      trail_r_busy = 1'b0;
    end
    if (trail.m_arvalid && trail.m_arready)
      trail_reads.push_back('{id: trail.m_arid, addr: trail.m_araddr, size: trail.m_arsize});
    if (!trail_r_busy && trail_reads.size() != 0 && lead_reads.size() != 0 &&
        lead_reads[0].filled && rng.chance(80)) begin
      read_entry_t entry;
      entry = lead_reads.pop_front();
      if (entry.addr != trail_reads[0].addr || entry.size != trail_reads[0].size)
        mismatch($sformatf("trailing read %h/%0d differs from the lead's %h/%0d",
                           trail_reads[0].addr, trail_reads[0].size, entry.addr, entry.size));
      trail.m_rid   <= trail_reads[0].id;
      trail.m_rdata <= entry.data;
      trail.m_rresp <= entry.resp;
      trail.m_rlast <= 1'b1;
      trail_r_busy = 1'b1;
      reads_replicated++;
    end
    trail.m_rvalid  <= trail_r_busy;
    trail.m_arready <= calm || rng.chance(70);

    // Trailing writes are answered, checked against the lead's and dropped
    if (trail.m_bvalid && trail.m_bready) begin
      void'(trail_responses.pop_front());
      trail_b_busy = 1'b0;
    end
    if (trail.m_awvalid && trail.m_awready)
      trail_addresses.push_back('{id: trail.m_awid, addr: trail.m_awaddr, size: trail.m_awsize});
    if (trail.m_wvalid && trail.m_wready)
      trail_beats.push_back('{addr: '0, data: trail.m_wdata, strb: trail.m_wstrb});
    while (trail_addresses.size() != 0 && trail_beats.size() != 0) begin
      address   = trail_addresses.pop_front();
      beat      = trail_beats.pop_front();
      beat.addr = address.addr;
      trail_writes.push_back(beat);
      trail_responses.push_back(address.id);
    end
    while (trail_writes.size() != 0 && lead_writes.size() != 0) begin
      lead_write  = lead_writes.pop_front();
      trail_write = trail_writes.pop_front();
      if (lead_write.addr != trail_write.addr || lead_write.strb != trail_write.strb ||
          ((lead_write.data ^ trail_write.data) & byte_mask(lead_write.strb)) != '0)
        mismatch($sformatf("trailing write %h:%h/%h differs from the lead's %h:%h/%h",
                           trail_write.addr, trail_write.data, trail_write.strb, lead_write.addr,
                           lead_write.data, lead_write.strb));
      writes_compared++;
    end
    if (!trail_b_busy && trail_responses.size() != 0) begin
      trail.m_bid   <= trail_responses[0];
      trail.m_bresp <= RESP_OKAY;
      trail_b_busy = 1'b1;
    end
    trail.m_bvalid  <= trail_b_busy;
    trail.m_awready <= calm || rng.chance(70);
    trail.m_wready  <= calm || rng.chance(70);
  endtask

  // Drops everything past the state about to be loaded
  task automatic flush();
    if (trail_writes.size() != 0)
      tb_error($sformatf("%0d trailing writes never matched", trail_writes.size()));
    if (trail_reads.size() != 0)
      tb_error($sformatf("%0d trailing reads still open at the halt", trail_reads.size()));
    lead_records.delete();
    lead_reads.delete();
    lead_writes.delete();
    events.delete();
    delivery      = DLV_HOLD;
    wfi_open      = 1'b0;
    lead_lines    = '0;
    lead_nmi_line = 1'b0;
    lead.irq  <= '0;
    lead.nmi  <= 1'b0;
    trail.irq <= '0;
    trail.nmi <= 1'b0;
    lead_last  = flush_seq - 1'b1;
    trail_last = flush_seq - 1'b1;
  endtask

  // HARNESS CLOCK
  always @(posedge clk) begin
    if (!rst_n) begin
      lead_last    = '1;
      trail_last   = '1;
      delivery     = DLV_HOLD;
      wfi_open     = 1'b0;
      lead_lines   = '0;
      lead_nmi_line = 1'b0;
      sleep_cycles = 0;
      fence_pause  = 0;
      trail_r_busy = 1'b0;
      trail_b_busy = 1'b0;
      lead_records.delete();
      events.delete();
      lead_reads.delete();
      lead_addresses.delete();
      lead_beats.delete();
      lead_writes.delete();
      trail_reads.delete();
      trail_addresses.delete();
      trail_beats.delete();
      trail_writes.delete();
      trail_responses.delete();
      lead.fence_en   <= 1'b1;
      lead.fence_seq  <= '1;
      trail.fence_en  <= 1'b1;
      trail.fence_seq <= '1;
      lead.irq        <= '0;
      lead.nmi        <= 1'b0;
      trail.irq       <= '0;
      trail.nmi       <= 1'b0;
      trail.m_arready <= 1'b0;
      trail.m_rvalid  <= 1'b0;
      trail.m_awready <= 1'b0;
      trail.m_wready  <= 1'b0;
      trail.m_bvalid  <= 1'b0;
    end else begin
      cycles++;
      if (lead.probe_stall && !lead_hold) lead_stalls++;
      if (lead_model.iss.st.pc >= loop_start && lead_model.iss.st.pc < loop_end) begin
        loop_cycles++;
        if (lead.probe_stall) loop_stalls++;
      end
      take_lead_trace();
      take_trail_trace();
      replicate();
      if (flush_request) begin
        flush();
        flush_request = 1'b0;
      end
      deliver();
      drive_lead_interrupts();
      drive_fences();
    end
  end

  // HALT, STATE LOAD AND RESUME
  task automatic halt_both(halt_kind_e kind);
    int unsigned waited;
    quiet     <= 1'b1;
    lead_hold <= 1'b1;

    // The fence is registered, so the lead may still retire in the next cycle
    repeat (2) @(posedge clk);
    if (kind != HALT_ROLLBACK) begin
      waited = 0;
      while (trail_last != lead_last || events.size() != 0) begin
        @(posedge clk);
        if (++waited > 50000) $fatal(1, "trailing core never caught up with the lead");
      end
    end
    trail_hold <= 1'b1;
    @(posedge clk);
    lead.halt_req  <= 1'b1;
    trail.halt_req <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!(lead.halted && trail.halted) && waited < HALT_TIMEOUT);
    if (!(lead.halted && trail.halted))
      tb_error($sformatf("cores not halted %0d cycles after the request", waited));
  endtask

  task automatic load_and_resume(hlsc_tb_arch_state state);
    flush_seq     = state.next_seq;
    flush_request = 1'b1;
    while (flush_request) @(posedge clk);

    for (int index = 1; index <= SL_LAST; index += 2) begin
      logic [1:0]               valid;
      logic [1:0][SL_IDX_W-1:0] slot_index;
      logic [1:0][XLEN-1:0]     slot_data;
      valid         = (index + 1 <= SL_LAST) ? 2'b11 : 2'b01;
      slot_index[0] = SL_IDX_W'(index);
      slot_index[1] = SL_IDX_W'(index + 1);
      slot_data[0]  = state.get(slot_index[0]);
      slot_data[1]  = valid[1] ? state.get(slot_index[1]) : '0;
      lead.sl_valid  <= valid;
      lead.sl_idx    <= slot_index;
      lead.sl_data   <= slot_data;
      trail.sl_valid <= valid;
      trail.sl_idx   <= slot_index;
      trail.sl_data  <= slot_data;
      @(posedge clk);
    end
    lead.sl_valid  <= '0;
    trail.sl_valid <= '0;

    resume_pc      <= state.pc;
    resume_seq     <= state.next_seq;
    expect_lead    <= 1'b1;
    expect_trail   <= 1'b1;
    lead.halt_req  <= 1'b0;
    trail.halt_req <= 1'b0;
    lead_hold      <= 1'b0;
    trail_hold     <= 1'b0;
    quiet          <= 1'b0;
    halts_done++;
    @(posedge clk);
  endtask

  task automatic halt_and_load(halt_kind_e kind);
    hlsc_tb_arch_state state;
    string             diff;
    halt_both(kind);
    if (kind == HALT_ROLLBACK) state = trail_model.state();
    else begin
      state = lead_model.state();
      diff  = trail_model.state().diff(state);
      if (diff != "") tb_error($sformatf("drained cores differ (trail/lead):%s", diff));
    end
    if (kind == HALT_WRAP) state.next_seq = 16'hFFF0 + SEQ_W'(rng.below(16));
    load_and_resume(state);
  endtask

  // FAULT INJECTION
  // Each fault goes into the trailing core. A trace or write fault must show
  // as exactly one difference and leave the checkers of the core silent.
  task automatic expect_differences(string what, int unsigned start, int unsigned count);
    int unsigned waited;
    waited = 0;
    while (mismatches < start + count && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    repeat (50) @(posedge clk);
    if (mismatches != start + count)
      tb_error($sformatf("%s gave %0d differences, expected %0d", what, mismatches - start, count));
  endtask

  task automatic inject_faults();
    int unsigned       start;
    hlsc_tb_arch_state state;
    string             diff;

    start = mismatches;
    trail_model.corrupt_record(FLD_PC, 32'h4);
    expect_differences("trace fault", start, 1);

    start = mismatches;
    trail_model.corrupt_record(FLD_MTVAL, 32'h1, 1);
    expect_differences("trace fault in slot 1", start, 1);

    start = mismatches;
    trail_model.corrupt_record_at(trail_last + 16'd40, FLD_NPC, 32'h10);
    expect_differences("trace fault by number", start, 1);

    start = mismatches;
    trail_model.corrupt_next_write('1);
    expect_differences("write fault", start, 1);

    @(posedge clk);
    trail_model.delay_retirement(40);
    repeat (40) begin
      @(posedge clk);
      if (trail.cmt_valid != '0) tb_error("trailing core retired during an injected delay");
    end

    // A register flip shows in the drained state and nowhere else
    halt_both(HALT_RESYNC);
    trail_model.flip_register_bit(31, 5);
    state = lead_model.state();
    diff  = trail_model.state().diff(state);
    if (diff != $sformatf(" [31] %h/%h", state.x[31] ^ 32'h20, state.x[31]))
      tb_error($sformatf("register flip shows as:%s", diff));
    load_and_resume(state);
  endtask

  // PROGRAMS
  function automatic void build_program();
    hlsc_tb_prog_gen gen;
    gen = new(seed);
    loop_start = '0;
    loop_end   = '0;
    case (program_name)
      "random", "random_reset", "faults": begin
        gen.length = 1500;
        gen.random_program();
        prog = gen.prog;
      end
      "read_ahead": begin
        gen.length = 1500;
        gen.weight[GEN_LOAD_RUN] = 6;
        gen.weight[GEN_LOAD_ERR] = 0;
        gen.random_program();
        prog = gen.prog;
      end
      "throughput", "throughput_random", "throughput_bursty": begin
        gen.throughput_program(program_name == "throughput" ? PLACE_EVERY_FOURTH :
                               program_name == "throughput_random" ? PLACE_RANDOM : PLACE_BURSTY,
                               60, 256, 16);
        prog       = gen.prog;
        loop_start = prog.addr_of("stream");
        loop_end   = loop_start + 4 * 256;
      end
      default: begin
        prog = build_case(program_name);
        if (prog == null) $fatal(1, "no program named %s", program_name);
      end
    endcase
    image_clear();
    prog.load();
    idle_pc     = prog.addr_of("idle");
    trap_pc     = prog.addr_of("trap");
    trap_end_pc = prog.addr_of("trap_end");
  endfunction

  function automatic void configure();
    lead_model  = core_model("lead");
    trail_model = core_model("trail");
    memory      = mem_model("memory");

    lead_model.knobs.seed         = seed * 7 + 1;
    lead_model.knobs.halt_lag_max = rng.range(0, 15);
    lead_model.knobs.w_lag_pct    = 10;
    lead_model.knobs.aw_lag_pct   = 10;
    trail_model.knobs.seed        = seed * 7 + 2;
    trail_model.knobs.set_widths(3, 3, 4);
    trail_model.knobs.stall_pct    = 8;
    trail_model.knobs.stall_max    = 10;
    trail_model.knobs.halt_lag_max = rng.range(0, 15);
    trail_model.knobs.rready_pct   = 70;
    trail_model.knobs.bready_pct   = 70;
    trail_model.knobs.w_lag_pct    = 30;
    trail_model.knobs.aw_lag_pct   = 20;

    if (program_name == "read_ahead") begin
      lead_model.knobs.reads_max  = READS_LIMIT;
      trail_model.knobs.reads_max = READS_LIMIT;
    end

    if (calm) begin
      lead_model.knobs.full_rate();
      lead_model.knobs.w_lag_pct  = 0;
      lead_model.knobs.aw_lag_pct = 0;
      trail_model.knobs.full_rate();
      memory.ar_ready_pct = 100;
      memory.aw_ready_pct = 100;
      memory.w_ready_pct  = 100;
    end
  endfunction

  // MAIN
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("program=%s", program_name)) program_name = "random";
    if (!$value$plusargs("cycles=%d", cycle_limit)) cycle_limit = 200000;
    calm         = program_name.substr(0, 9) == "throughput";
    random_halts = program_name inside {"random", "random_reset"};
    midrun_reset = program_name == "random_reset";
    fault_run    = program_name == "faults";
    case (program_name)
      "random", "random_reset", "read_ahead": nmi_rate = 2;
      "nmi_handler":  nmi_rate = 40;
      "wfi_sequence": nmi_rate = 5;
      default:        nmi_rate = 0;
    endcase
    rng          = new(seed);

    // The harness answers halt-time reads from its memory, whose latency is random
    halt_timed = 1'b0;

    build_program();
    configure();
    $display("selftest: program %s, seed %0d, %0d words", program_name, seed, prog.words.size());

    lead.halt_req  = 1'b0;
    trail.halt_req = 1'b0;
    lead.sl_valid  = '0;
    trail.sl_valid = '0;
    lead.sl_idx    = '0;
    trail.sl_idx   = '0;
    lead.sl_data   = '0;
    trail.sl_data  = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    if (fault_run) begin
      repeat (1000) @(posedge clk);
      inject_faults();
    end
    while (cycles < 64'(cycle_limit) && lead_model.iss.st.pc != idle_pc) begin
      repeat (rng.range(300, 1500)) begin
        @(posedge clk);
        if (lead_model.iss.st.pc == idle_pc) break;
      end
      if (midrun_reset && cycles > 2000) begin
        rst_n <= 1'b0;
        repeat (rng.range(1, 4)) @(posedge clk);
        rst_n <= 1'b1;
        midrun_reset = 1'b0;
        resets_done++;
      end
      if (random_halts && lead_model.iss.st.pc != idle_pc) begin
        case (rng.below(3))
          0:       halt_and_load(HALT_ROLLBACK);
          1:       halt_and_load(HALT_RESYNC);
          default: halt_and_load(HALT_WRAP);
        endcase
      end
    end
    if (lead_model.iss.st.pc != idle_pc)
      tb_error($sformatf("lead did not reach the idle loop in %0d cycles", cycles));

    // Let both run in the idle loop, then drain and compare
    repeat (200) @(posedge clk);
    halt_both(HALT_FINAL);
    @(posedge clk);
    begin
      string diff;
      diff = trail_model.state().diff(lead_model.state());
      if (diff != "") tb_error($sformatf("final states differ (trail/lead):%s", diff));
    end
    check_results();
    if (error_count == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", error_count);
    $finish;
  end

  // RESULT CHECKS
  function automatic void check_results();
    foreach (lead_kinds[kind]) $display("selftest: lead %s: %0d", kind, lead_kinds[kind]);
    $display("selftest: %0d cycles, %0d records compared, %0d writes, %0d reads replicated",
             cycles, compared, writes_compared, reads_replicated);
    $display("selftest: %0d events delivered, %0d halts, %0d lead stall cycles", delivered,
             halts_done, lead_stalls);

    if (compared < (program_name inside {"random", "random_reset", "faults", "read_ahead"} ?
                    2000 : 200))
      tb_error($sformatf("only %0d records compared", compared));
    if (lead_records.size() != 0)
      tb_error($sformatf("%0d lead records never matched", lead_records.size()));
    if (events.size() != 0) tb_error($sformatf("%0d events never delivered", events.size()));

    case (program_name)
      "faults":
        if (mismatches != 4) tb_error($sformatf("%0d differences seen, 4 injected", mismatches));
      "random_reset": begin
        if (resets_done != 1 || halts_done == 0) tb_error("no reset or no halt in mid-traffic");
      end
      "random": begin
        if (halts_done == 0) tb_error("no halt and state load exercised");
        if (writes_compared == 0 || reads_replicated == 0) tb_error("no data traffic");
      end
      "throughput", "throughput_random", "throughput_bursty": begin
        $display("selftest: loop %0d records, %0d stores, %0d cycles, %0.3f per cycle, %0d stalls",
                 loop_records, loop_stores, loop_cycles, real'(loop_records) / real'(loop_cycles),
                 loop_stalls);
        if (loop_records != 60 * 256)
          tb_error($sformatf("loop retired %0d records, expected %0d", loop_records, 60 * 256));
        if (4 * loop_stores != loop_records)
          tb_error($sformatf("loop has %0d stores in %0d records, expected one in four",
                             loop_stores, loop_records));
        if (loop_stalls != 0)
          tb_error($sformatf("lead stalled %0d cycles with an open fence and port", loop_stalls));
        if (program_name == "throughput" && real'(loop_records) < 1.98 * real'(loop_cycles))
          tb_error($sformatf("lead retired %0d records in %0d cycles, expected two per cycle",
                             loop_records, loop_cycles));
      end
      "nmi_handler":
        if (!lead_kinds.exists("nmi")) tb_error("no NMI taken");
      "read_ahead": begin
        $display("selftest: at most %0d lead and %0d trailing reads open",
                 lead_model.open_reads_peak(), trail_model.open_reads_peak());
        if (lead_model.open_reads_peak() < 4 || trail_model.open_reads_peak() < 4)
          tb_error("fewer than four reads open at once");
      end
      "isa_check":
        if (memory.ram_word(ISA_RESULT) != ISA_PASS)
          tb_error($sformatf("ISA check %0d failed", memory.ram_word(ISA_RESULT)));
      "store_burst":
        if (!lead_kinds.exists("store") || lead_kinds["store"] != 16 * 8)
          tb_error($sformatf("store burst retired %0d stores",
                             lead_kinds.exists("store") ? lead_kinds["store"] : 0));
      "error_poll":
        if (!lead_kinds.exists("exception 5") || lead_kinds["exception 5"] != 300)
          tb_error($sformatf("error poll took %0d load-access faults",
                             lead_kinds.exists("exception 5") ? lead_kinds["exception 5"] : 0));
      "wfi_sequence":
        if (!lead_kinds.exists("wfi") || lead_kinds["wfi"] != 12 || delivered < 12)
          tb_error($sformatf("WFI sequence retired %0d WFI with %0d events delivered",
                             lead_kinds.exists("wfi") ? lead_kinds["wfi"] : 0, delivered));
      "status_poll": begin
        int unsigned device_reads;
        device_reads = 0;
        foreach (memory.dev_events[i]) if (!memory.dev_events[i].write) device_reads++;
        if (device_reads != 10 || memory.status != '0)
          tb_error($sformatf("status poll made %0d device reads, status left %h", device_reads,
                             memory.status));
      end
      default: ;
    endcase
  endfunction

endmodule
