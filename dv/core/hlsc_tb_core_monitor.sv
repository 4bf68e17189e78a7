module hlsc_tb_core_monitor
  import hlsc_pkg::*;
  import hlsc_tb_base_pkg::*;
  import hlsc_tb_iss_pkg::*;
  import hlsc_tb_core_pkg::*;
  import hlsc_tb_axi_drv_pkg::*;
#(
  parameter string NAME = "core"
) (
  hlsc_tb_core_if bus
);

  typedef struct packed {
    logic [ADDR_W-1:0] addr;
    logic [2:0]        size;
    logic [XLEN-1:0]   word;     // addressed lane of the read data
    logic              error;
    logic              answered;
    logic              moved;    // a register flip came after its address
    logic [SEQ_W-1:0]  seq;      // record the read is counted for
  } read_t;

  typedef struct packed {
    logic [ADDR_W-1:0] addr;
    logic [2:0]        size;
  } address_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
  } data_t;

  hlsc_tb_core_model model;
  hlsc_tb_axi_driver driver;
  hlsc_tb_arch_state shadow = new();

  logic [SEQ_W-1:0] next_seq = '0;
  logic [SEQ_W-1:0] last_before = '1;  // last record retired before this cycle
  longint unsigned  records = 0;
  longint unsigned  stores_retired = 0;
  longint unsigned  writes_done = 0;
  longint unsigned  reads_done = 0;
  longint unsigned  traps = 0;
  longint unsigned  halts = 0;
  longint unsigned  cycle = 0;  // rising edges since reset
  int unsigned      halt_cycles = 0;
  int unsigned      halt_refused = 0;  // valid R beats refused in this halt
  int unsigned      fenced_refused = 0;  // consecutive valid R beats refused while fenced
  int unsigned      fresh_stores = 0;  // stores retired in this cycle
  bit               was_halted = 0;
  bit               loaded = 0;
  logic [SEQ_W-1:0] ar_seq = '0;  // record of the read on AR

  read_t            reads[$];
  hlsc_tb_commit_t  stores[$];
  address_t         write_addresses[$];
  data_t            write_beats[$];

  // Handshakes still waiting from the previous cycle, with what they showed
  bit               ar_waiting = 0;
  bit               aw_waiting = 0;
  bit               w_waiting = 0;
  logic [AXI_ID_W+ADDR_W+2:0] ar_shown = '0;
  logic [AXI_ID_W+ADDR_W+2:0] aw_shown = '0;
  logic [AXI_DATA_W+AXI_STRB_W-1:0] w_shown = '0;

  // Models are built by variable initializers, which all run before this
  initial begin
    model  = core_model(NAME);
    driver = axi_driver(NAME);
  end

  function automatic hlsc_tb_commit_t slot_record(int slot);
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

  function automatic bit aligned(logic [ADDR_W-1:0] addr, logic [2:0] size);
    return size <= 3'd2 && (addr & ((32'd1 << size) - 1)) == '0;
  endfunction

  function automatic logic [AXI_STRB_W-1:0] lanes(logic [ADDR_W-1:0] addr, logic [2:0] size);
    logic [AXI_STRB_W-1:0] mask;
    mask = (size == 3'd0) ? 8'h01 : (size == 3'd1) ? 8'h03 : 8'h0F;
    return mask << addr[2:0];
  endfunction

  // Interrupt line of an mcause, as seen in this cycle
  function automatic bit line_high(logic [XLEN-1:0] cause);
    for (int line = 0; line < IRQ_W; line++)
      if (IRQ_CAUSE[line] == cause[4:0]) return bus.irq[line];
    return 1'b0;
  endfunction

  function automatic void apply_flips();
    hlsc_tb_flip_t flip;
    while (model.take_flip(records, flip)) begin
      if (flip.mstatus) begin
        shadow.mstatus[flip.bit_index] ^= 1'b1;
        continue;
      end
      shadow.x[flip.index][flip.bit_index] ^= 1'b1;
      foreach (reads[i]) reads[i].moved = 1'b1;
    end
  endfunction

  function automatic void compare_state(string when);
    string diff;
    apply_flips();
    diff = model.state().diff(shadow);
    if (diff != "")
      tb_error($sformatf("%s: state %s differs from the trace (model/trace):%s", NAME, when, diff));
  endfunction

  function automatic void reset_checks();
    shadow.reset(model.knobs.reset_pc);
    next_seq       = '0;
    cycle          = 0;
    records        = 0;
    stores_retired = 0;
    writes_done    = 0;
    halt_cycles    = 0;
    halt_refused   = 0;
    fenced_refused = 0;
    was_halted     = 1'b0;
    loaded         = 1'b0;
    ar_waiting     = 1'b0;
    aw_waiting     = 1'b0;
    w_waiting      = 1'b0;
    reads.delete();
    stores.delete();
    write_addresses.delete();
    write_beats.delete();
  endfunction

  // RECORD AGAINST THE SHADOW
  function automatic void check_record(hlsc_tb_commit_t rec);
    logic [31:0]   insn;
    logic [31:0]   expected;
    logic [31:0]   addr;
    read_t         read;

    if (rec.pc !== shadow.pc)
      tb_error($sformatf("%s: %s retired at pc %h, expected %h", NAME, record_text(rec), rec.pc,
                         shadow.pc));

    if (rec.trap) begin
      traps++;
      expected = '0;
      expected[MSTATUS_MPIE_BIT] = shadow.mstatus[MSTATUS_MIE_BIT];
      if (rec.npc !== {shadow.mtvec[31:2], 2'b00})
        tb_error($sformatf("%s: %s does not enter the handler at mtvec", NAME, record_text(rec)));
      if (rec.mstatus !== expected)
        tb_error($sformatf("%s: %s has mstatus %h, expected %h", NAME, record_text(rec),
                           rec.mstatus, expected));
      if (rec.rd_we || rec.st_we || rec.csr_we)
        tb_error($sformatf("%s: %s also writes state", NAME, record_text(rec)));
      if (rec.cause == NMI_CAUSE && (shadow.nmi_active || !bus.nmi))
        tb_error($sformatf("%s: NMI taken while in service or not presented", NAME));
      if (is_interrupt_trap(rec) && rec.cause != NMI_CAUSE &&
          !(shadow.mstatus[MSTATUS_MIE_BIT] && shadow.mie[rec.cause[4:0]] && line_high(rec.cause)))
        tb_error($sformatf("%s: interrupt %h taken while disabled or not pending", NAME,
                           rec.cause));
    end else begin
      void'(image_fetch(rec.pc, insn));
      if (rec.insn !== insn)
        tb_error($sformatf("%s: %s does not match the image word %h", NAME, record_text(rec),
                           insn));
      if (rec.st_we) begin
        addr = shadow.x[insn[19:15]] + hlsc_tb_iss::imm_s(insn);
        if (rec.st_addr !== addr)
          tb_error($sformatf("%s: %s stores to %h, registers give %h", NAME, record_text(rec),
                             rec.st_addr, addr));
        stores.push_back(rec);
        stores_retired++;
        fresh_stores++;
      end
    end

    if (is_load_class(rec)) begin
      if (reads.size() == 0 || !reads[0].answered) begin
        tb_error($sformatf("%s: %s retired without an answered read", NAME, record_text(rec)));
        return;
      end
      read = reads.pop_front();
      reads_done++;
      if (rec.trap) begin
        if (!read.error || read.addr !== rec.mtval)
          tb_error($sformatf("%s: %s for a read of %h answered error %b", NAME, record_text(rec),
                             read.addr, read.error));
      end else begin
        addr = shadow.x[insn[19:15]] + hlsc_tb_iss::imm_i(insn);
        if (read.error)
          tb_error($sformatf("%s: %s retired a load whose read failed", NAME, record_text(rec)));
        if ((read.addr !== addr && !read.moved) || read.size != {1'b0, insn[13:12]})
          tb_error($sformatf("%s: %s read %h size %0d, registers give %h size %0d", NAME,
                             record_text(rec), read.addr, read.size, addr, insn[13:12]));
        expected = read.word >> (8 * addr[1:0]);
        case (insn[14:12])
          3'd0:    expected = {{24{expected[7]}}, expected[7:0]};
          3'd1:    expected = {{16{expected[15]}}, expected[15:0]};
          3'd4:    expected = {24'd0, expected[7:0]};
          3'd5:    expected = {16'd0, expected[15:0]};
          default: ;
        endcase
        if (insn[11:7] != 5'd0 && rec.rd_val !== expected)
          tb_error($sformatf("%s: %s loaded %h, the bus gave %h", NAME, record_text(rec),
                             rec.rd_val, expected));
      end
    end
  endfunction

  // A read presented in an earlier cycle belongs to a record after every one
  // retired since, so neither an interrupt nor a WFI may retire ahead of it.
  function automatic void check_presented(hlsc_tb_commit_t rec);
    logic [SEQ_W-1:0] read_seq;
    bit               wfi;
    wfi = !rec.trap && rec.insn == INSN_WFI;
    if (reads.size() == 0 && !ar_waiting) return;
    read_seq = reads.size() != 0 ? reads[0].seq : ar_seq;
    if (is_interrupt_trap(rec))
      tb_error($sformatf({"%s: interrupt record %h retired in cycle %0d, before load record ",
                          "%h whose read was presented"}, NAME, rec.seq, cycle, read_seq));
    if (wfi)
      tb_error($sformatf({"%s: WFI record %h retired in cycle %0d, after the read for record ",
                          "%h was presented"}, NAME, rec.seq, cycle, read_seq));
  endfunction

  // A write that the model dropped never reaches the bus, so its store is
  // passed over in order.
  function automatic void skip_dropped_writes();
    while (stores.size() != 0 && model.write_dropped(writes_done)) begin
      void'(stores.pop_front());
      writes_done++;
    end
  endfunction

  // DATA PORT
  // Channels that the directed driver holds in this cycle are its own, and are
  // checked by the reference model alone.
  function automatic void check_port();
    address_t address;
    data_t    beat;
    hlsc_tb_commit_t store;
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    bit       core_ar;
    bit       core_w;
    bit       core_r;

    core_ar = !driver.out.own_ar;
    core_w  = !driver.out.own_w;
    core_r  = !driver.out.route_r;

    // A read may wait beside the AW of an older write whose W beat is in
    skip_dropped_writes();
    if (core_ar && core_w && bus.m_arvalid && bus.m_awvalid &&
        stores_retired != writes_done + write_beats.size())
      tb_error($sformatf("%s: read presented beside a write whose W beat is not in", NAME));

    // A write goes out no earlier than the cycle after its store retires
    if (core_w && (bus.m_awvalid || bus.m_wvalid) && fresh_stores != 0 &&
        stores.size() == fresh_stores)
      tb_error($sformatf("%s: write to %h presented in the cycle its store retired", NAME,
                         bus.m_awaddr));

    // Valid and payload held until accepted
    if (core_ar && ar_waiting &&
        (!bus.m_arvalid || {bus.m_arid, bus.m_araddr, bus.m_arsize} != ar_shown))
      tb_error($sformatf("%s: AR changed before it was accepted", NAME));
    if (core_w && aw_waiting &&
        (!bus.m_awvalid || {bus.m_awid, bus.m_awaddr, bus.m_awsize} != aw_shown))
      tb_error($sformatf("%s: AW changed before it was accepted", NAME));
    if (core_w && w_waiting && (!bus.m_wvalid || {bus.m_wdata, bus.m_wstrb} != w_shown))
      tb_error($sformatf("%s: W changed before it was accepted", NAME));
    // A read is first presented only for a record its fence admits
    if (core_ar && bus.m_arvalid && !ar_waiting) begin
      ar_seq = next_seq + SEQ_W'(reads.size());
      if (bus.fence_en && !seq_at_or_before(ar_seq, bus.fence_seq))
        tb_error($sformatf("%s: read of %h for record %h presented past the fence at %h", NAME,
                           bus.m_araddr, ar_seq, bus.fence_seq));
    end
    ar_waiting = core_ar && bus.m_arvalid && !bus.m_arready;
    aw_waiting = core_w && bus.m_awvalid && !bus.m_awready;
    w_waiting  = core_w && bus.m_wvalid && !bus.m_wready;
    ar_shown   = {bus.m_arid, bus.m_araddr, bus.m_arsize};
    aw_shown   = {bus.m_awid, bus.m_awaddr, bus.m_awsize};
    w_shown    = {bus.m_wdata, bus.m_wstrb};

    // Forms an RV32 core issues
    if (core_ar && bus.m_arvalid && (bus.m_arlen != 8'd0 || bus.m_arburst != 2'b01 ||
                                     (!aligned(bus.m_araddr, bus.m_arsize) &&
                                      !model.knobs.misaligned_reads)))
      tb_error($sformatf("%s: read of illegal form at %h", NAME, bus.m_araddr));
    if (core_w && bus.m_awvalid && (bus.m_awlen != 8'd0 || bus.m_awburst != 2'b01 ||
                                    !aligned(bus.m_awaddr, bus.m_awsize)))
      tb_error($sformatf("%s: write of illegal form at %h", NAME, bus.m_awaddr));
    if (core_w && bus.m_wvalid && !bus.m_wlast)
      tb_error($sformatf("%s: single write beat without WLAST", NAME));

    // Reads
    if (core_r && bus.m_rvalid && bus.m_rready) begin
      int unsigned open;
      open = reads.size();
      foreach (reads[i]) if (!reads[i].answered && open == reads.size()) open = i;
      if (open == reads.size()) tb_error($sformatf("%s: read data with no read in flight", NAME));
      else begin
        reads[open].word     = reads[open].addr[2] ? bus.m_rdata[63:32] : bus.m_rdata[31:0];
        reads[open].error    = bus.m_rresp[1];
        reads[open].answered = 1'b1;
      end
    end
    if (core_ar && bus.m_arvalid && bus.m_arready) begin
      // Every older store's W beat must be in at an earlier edge, its AW need not be
      skip_dropped_writes();
      if (stores_retired != writes_done + write_beats.size())
        tb_error($sformatf("%s: read of %h issued with %0d older W beats not yet accepted", NAME,
                           bus.m_araddr, stores_retired - writes_done - write_beats.size()));
      if (reads.size() >= READS_LIMIT || reads.size() >= model.knobs.reads_max)
        tb_error($sformatf("%s: read of %h with %0d reads open", NAME, bus.m_araddr,
                           reads.size()));
      if (SEQ_W'(next_seq + SEQ_W'(reads.size()) - last_before) > SEQ_W'(READS_AHEAD_LIMIT))
        tb_error($sformatf("%s: read of %h for record %h, %0d after the last retired %h", NAME,
                           bus.m_araddr, next_seq + SEQ_W'(reads.size()),
                           SEQ_W'(next_seq + SEQ_W'(reads.size()) - last_before), last_before));
      reads.push_back('{addr: bus.m_araddr, size: bus.m_arsize, word: '0, error: 1'b0,
                        answered: 1'b0, moved: 1'b0, seq: ar_seq});
    end

    // Writes, checked against the store records in order
    if (core_w && bus.m_awvalid && bus.m_awready)
      write_addresses.push_back('{addr: bus.m_awaddr, size: bus.m_awsize});
    if (core_w && bus.m_wvalid && bus.m_wready)
      write_beats.push_back('{data: bus.m_wdata, strb: bus.m_wstrb});
    skip_dropped_writes();
    while (write_addresses.size() != 0 && write_beats.size() != 0) begin
      address = write_addresses.pop_front();
      beat    = write_beats.pop_front();
      beat.data ^= model.write_mask(writes_done);
      writes_done++;
      if (stores.size() == 0) begin
        tb_error($sformatf("%s: write to %h with no retired store", NAME, address.addr));
        continue;
      end
      store = stores.pop_front();
      strb  = store.st_addr[2] ? {store.st_strb, 4'd0} : {4'd0, store.st_strb};
      data  = store.st_addr[2] ? {store.st_data, 32'd0} : {32'd0, store.st_data};
      if (address.addr !== store.st_addr || beat.strb !== strb ||
          beat.strb !== lanes(address.addr, address.size))
        tb_error($sformatf("%s: write %h/%h does not match %s", NAME, address.addr, beat.strb,
                           record_text(store)));
      for (int lane = 0; lane < AXI_STRB_W; lane++)
        if (beat.strb[lane] && beat.data[8*lane+:8] !== data[8*lane+:8])
          tb_error($sformatf("%s: write data %h does not match %s", NAME, beat.data,
                             record_text(store)));
    end
  endfunction

  // TRACE, FENCE AND HALT
  always @(posedge bus.clk) begin
    if (!bus.rst_n) reset_checks();
    else begin
      // Flips made since the last edge act before this edge's state loads and records
      apply_flips();

      // A core resumes in the cycle it sees the request fall, so its first
      // record after a state load may already be on the trace.
      if (!bus.halted && was_halted && loaded) begin
        reads.delete();
        next_seq = shadow.next_seq;
      end

      for (int slot = 0; slot < 2; slot++) begin
        if (!bus.sl_valid[slot]) continue;
        if (bus.halted) begin
          void'(shadow.set(bus.sl_idx[slot], bus.sl_data[slot]));
          loaded = 1'b1;
        end
      end

      cycle++;
      fresh_stores = 0;
      last_before  = next_seq - 1'b1;
      if (bus.cmt_valid == 2'b10) tb_error($sformatf("%s: slot 1 retired without slot 0", NAME));
      for (int slot = 0; slot < 2; slot++) begin
        hlsc_tb_commit_t rec;
        hlsc_tb_commit_t truth;
        if (!bus.cmt_valid[slot]) continue;
        rec     = slot_record(slot);
        rec.seq = next_seq;
        if (bus.fence_en && !seq_at_or_before(rec.seq, bus.fence_seq))
          tb_error($sformatf("%s: record %h retired past the fence at %h", NAME, rec.seq,
                             bus.fence_seq));
        if (bus.halted) tb_error($sformatf("%s: record %h retired while halted", NAME, rec.seq));
        if (bus.halt_req && halt_cycles >= 16)
          tb_error($sformatf("%s: record %h retired %0d cycles after the halt request", NAME,
                             rec.seq, halt_cycles));
        apply_flips();
        if (model.true_record(records, truth)) rec = truth;
        check_presented(rec);
        check_record(rec);
        shadow.apply(rec);
        next_seq = rec.seq + 1'b1;
        records++;
      end

      check_port();

      if (bus.halted && !bus.halt_req)
        tb_error($sformatf("%s: still halted after the halt request fell", NAME));
      if (bus.halted && (bus.m_arvalid || bus.m_awvalid || bus.m_wvalid))
        tb_error($sformatf("%s: bus request while halted", NAME));
      if (bus.halted && !was_halted) begin
        halts++;
        foreach (reads[i]) begin
          if (!reads[i].answered) tb_error($sformatf("%s: halted with a read in flight", NAME));
        end
        if (stores.size() != 0 || write_addresses.size() != 0 || write_beats.size() != 0)
          tb_error($sformatf("%s: halted with %0d retired stores not written", NAME,
                             stores.size()));
        compare_state("at halt");
      end
      if (!bus.halted && was_halted) begin
        loaded = 1'b0;
        compare_state("after resume");
      end
      if (halt_timed && !model.knobs.ignore_halt && bus.halt_req && !bus.halted &&
          halt_cycles >= HALTED_LIMIT + halt_refused)
        tb_error($sformatf("%s: not halted %0d cycles after the halt request, %0d beats refused",
                           NAME, halt_cycles, halt_refused));

      // Outside a halt a core whose fence admits none of its next records still takes its
      // read data, because a split-mode resync drain waits for the last beat.
      if (!bus.halt_req && bus.fence_en && !seq_at_or_before(next_seq, bus.fence_seq) &&
          bus.m_rvalid && !bus.m_rready) begin
        fenced_refused++;
        if (fenced_refused == FENCED_REFUSE_LIMIT + 1)
          tb_error($sformatf("%s: RREADY low against a valid beat for %0d cycles, fence at %h",
                             NAME, fenced_refused, bus.fence_seq));
      end else begin
        fenced_refused = 0;
      end

      if (!bus.halt_req) halt_refused = 0;
      else if (bus.m_rvalid && !bus.m_rready) begin
        halt_refused++;
        if (halt_refused == HALT_REFUSE_LIMIT + 1)
          tb_error($sformatf("%s: RREADY low against %0d valid beats in one halt", NAME,
                             halt_refused));
      end

      was_halted  = bus.halted;
      halt_cycles = bus.halt_req ? halt_cycles + 1 : 0;
    end
  end

  final
    $display("%s: %0d records, %0d traps, %0d reads, %0d writes, %0d halts", NAME, records, traps,
             reads_done, writes_done, halts);

endmodule
