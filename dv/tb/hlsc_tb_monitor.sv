// Samples every port of the subsystem, feeds the reference model and checks the port rules it can see.
module hlsc_tb_monitor
  import hlsc_pkg::*;
  import hlsc_tb_pkg::*;
  import hlsc_tb_base_pkg::*;
  import hlsc_tb_mem_pkg::*;
  import hlsc_tb_iss_pkg::*;
  import hlsc_tb_core_pkg::*;
(
  input logic                 clk,
  input logic                 rst_n,
  hlsc_tb_core_if             lead,
  hlsc_tb_core_if             trail,
  hlsc_tb_axi_if              ic,
  hlsc_tb_apb_if              apb,
  input logic                 safe_state,
  input logic                 fault_irq,
  input logic [IRQ_EXT_W-1:0] irq_in,
  input logic                 nmi_in
);

  longint unsigned cycle;
  int unsigned     reset_cycles;
  bit              after_reset;
  bit              power_on = 1'b1;

  // Transfers the subsystem drives that must hold until accepted
  typedef struct packed {
    logic       valid;
    logic [AXI_DATA_W+AXI_MID_W+36-1:0] payload;
  } held_t;

  held_t lead_r_held, lead_b_held, trail_r_held, trail_b_held;
  held_t ic_ar_held, ic_aw_held, ic_w_held;

  // State loads seen on the lead port, for the state scoreboard
  logic [XLEN-1:0] loaded[SL_LAST+1];

  // Lead reads, for the read-once scoreboard
  logic [ADDR_W-1:0] lead_read_addr[$];
  logic [ADDR_W-1:0] trail_ic_read_addr[logic [AXI_MID_W-1:0]][$];  // by ARID

  // Interrupt causes of lead trap records by number since the last state load
  logic [XLEN-1:0] lead_irq_cause[logic [SEQ_W-1:0]];

  function automatic void feed_commits(int core, logic [1:0] valid, logic [1:0][31:0] pc,
                                       logic [1:0][31:0] npc, logic [1:0][31:0] insn,
                                       logic [1:0] rd_we, logic [1:0][4:0] rd,
                                       logic [1:0][31:0] rd_val, logic [1:0] st_we,
                                       logic [1:0][31:0] st_addr, logic [1:0][31:0] st_data,
                                       logic [1:0][3:0] st_strb, logic [1:0] csr_we,
                                       logic [1:0][11:0] csr_addr, logic [1:0][31:0] csr_val,
                                       logic [1:0] trap, logic [1:0][31:0] cause,
                                       logic [1:0][31:0] mtval, logic [1:0][31:0] mstatus);
    for (int slot = 0; slot < 2; slot++) begin
      if (valid[slot] !== 1'b1) continue;
      hlsc_ref_commit(core, slot, pc[slot], npc[slot], insn[slot], int'(rd_we[slot]),
                      int'(rd[slot]), rd_val[slot], int'(st_we[slot]), st_addr[slot],
                      st_data[slot], int'(st_strb[slot]), int'(csr_we[slot]),
                      int'(csr_addr[slot]), csr_val[slot], int'(trap[slot]), cause[slot],
                      mtval[slot], mstatus[slot]);
    end
  endfunction

  function automatic void check_held(inout held_t held, input logic valid, input logic ready,
                                     input logic [AXI_DATA_W+AXI_MID_W+36-1:0] payload,
                                     input string name);
    if (held.valid && (valid !== 1'b1 || payload !== held.payload))
      tb_error($sformatf("%s withdrawn or changed before it was accepted", name));
    held.valid   = valid === 1'b1 && ready !== 1'b1;
    held.payload = payload;
  endfunction

  // RESET VALUES
  function automatic void check_reset_outputs(bit values);
    string bad;
    bad = "";
    if (values) begin
      if (apb.prdata !== '0 || apb.pslverr !== 1'b0) bad = {bad, " apb"};
      if (safe_state !== 1'b0 || fault_irq !== 1'b0) bad = {bad, " status"};
      if (lead.fence_en !== 1'b1 || lead.fence_seq !== 16'hFFFF || trail.fence_en !== 1'b1 ||
          trail.fence_seq !== 16'hFFFF)
        bad = {bad, " fence"};
      if (lead.halt_req !== 1'b0 || trail.halt_req !== 1'b0 || lead.sl_valid !== '0 ||
          trail.sl_valid !== '0 || lead.sl_idx !== '0 || trail.sl_idx !== '0 ||
          lead.sl_data !== '0 || trail.sl_data !== '0)
        bad = {bad, " halt/load"};
      if (lead.irq !== '0 || trail.irq !== '0 || lead.nmi !== 1'b0 || trail.nmi !== 1'b0)
        bad = {bad, " irq"};
      if (lead.m_bid !== '0 || lead.m_bresp !== '0 || lead.m_rid !== '0 || lead.m_rdata !== '0 ||
          lead.m_rresp !== '0 || lead.m_rlast !== 1'b0 || trail.m_bid !== '0 ||
          trail.m_bresp !== '0 || trail.m_rid !== '0 || trail.m_rdata !== '0 ||
          trail.m_rresp !== '0 || trail.m_rlast !== 1'b0)
        bad = {bad, " slave data"};
      if (lead.m_bvalid !== 1'b0 || lead.m_rvalid !== 1'b0 || trail.m_bvalid !== 1'b0 ||
          trail.m_rvalid !== 1'b0 || ic.arvalid !== 1'b0 || ic.awvalid !== 1'b0 ||
          ic.wvalid !== 1'b0)
        bad = {bad, " valid"};
    end
    if (apb.pready !== 1'b0 || lead.m_arready !== 1'b0 || lead.m_awready !== 1'b0 ||
        lead.m_wready !== 1'b0 || trail.m_arready !== 1'b0 || trail.m_awready !== 1'b0 ||
        trail.m_wready !== 1'b0 || ic.rready !== 1'b0 || ic.bready !== 1'b0)
      bad = {bad, " ready"};
    if (bad != "") tb_error($sformatf("outputs off their reset values in reset:%s", bad));
  endfunction

  // STATE SCOREBOARD
  // The model checks the loaded values against the last verified state, and
  // this checks that each core holds exactly what was loaded.
  function automatic void check_loaded_state(string name);
    hlsc_tb_core_model model;
    hlsc_tb_arch_state state;
    hlsc_tb_arch_state legal;
    model = core_model(name);
    state = model.state();
    legal = new();
    for (int index = 1; index <= SL_LAST; index++) begin
      void'(legal.set(SL_IDX_W'(index), loaded[index]));
      if (state.get(SL_IDX_W'(index)) !== legal.get(SL_IDX_W'(index)))
        tb_error($sformatf("%s holds %h at state index %0d after the load, %h was loaded", name,
                           state.get(SL_IDX_W'(index)), index, loaded[index]));
    end
    board.load_checks++;
  endfunction

  // READ-ONCE SCOREBOARD
  // Every pop of the device FIFO gives the next value. A lead core that sees a
  // value twice is being replayed, and one that skips a value lost a device read.
  // In split mode the trailing core reads the same device, so the values its
  // reads took on the interconnect are passed over.
  function automatic void fifo_value(logic [XLEN-1:0] value);
    if (!board.fifo_seen) begin
      if (value != board.fifo_next()) tb_error($sformatf("first FIFO value seen is %h", value));
      board.fifo_seen = 1'b1;
      board.fifo_max  = value;
    end else if (value == board.fifo_next()) begin
      board.fifo_max      = value;
      board.fifo_safe_gap = 1'b0;
    end else if (value <= board.fifo_max && value >= FIFO_FIRST) begin
      board.fifo_repeats++;
    end else if (board.fifo_safe_gap) begin
      board.fifo_max      = value;
      board.fifo_safe_gap = 1'b0;
    end else begin
      tb_error($sformatf("lead read FIFO value %h after %h, a device read was lost", value,
                         board.fifo_max));
      board.fifo_gaps++;
      board.fifo_max = value;
    end
  endfunction

  // INTERRUPT SCOREBOARD
  // Both cores must take each interrupt at the same number. A pair that
  // differs is counted, and the test decides whether a fault made it legal.
  function automatic void note_trap(int core, logic [SEQ_W-1:0] seq, logic trap,
                                    logic [XLEN-1:0] cause);
    logic [XLEN-1:0] code;
    code = (trap && cause[31]) ? cause : '0;
    if (core == 0) begin
      lead_irq_cause[seq] = code;
      return;
    end
    if (!lead_irq_cause.exists(seq)) return;
    if (lead_irq_cause[seq] != '0 || code != '0) begin
      board.irq_pairs++;
      if (lead_irq_cause[seq] != code) board.irq_pair_mismatches++;
    end
    lead_irq_cause.delete(seq);
  endfunction

  logic [SEQ_W-1:0] lead_seq;
  logic [SEQ_W-1:0] trail_seq;

  always @(posedge clk) begin
    hlsc_ref_begin(cycle, int'(rst_n === 1'b1));

    if (rst_n !== 1'b1) begin
      if (!power_on || reset_cycles > 0) check_reset_outputs(reset_cycles > 0);
      if ((lead.m_arvalid && lead.m_arready) === 1'b1 || (lead.m_awvalid && lead.m_awready) === 1'b1 ||
          (lead.m_wvalid && lead.m_wready) === 1'b1 || (trail.m_arvalid && trail.m_arready) === 1'b1 ||
          (trail.m_awvalid && trail.m_awready) === 1'b1 || (trail.m_wvalid && trail.m_wready) === 1'b1)
        tb_error("core-side transfer accepted in reset");
      if (!power_on && ((lead.m_rvalid && lead.m_rready) === 1'b1 ||
                        (lead.m_bvalid && lead.m_bready) === 1'b1 ||
                        (ic.arvalid && ic.arready) === 1'b1 || (ic.awvalid && ic.awready) === 1'b1 ||
                        (ic.wvalid && ic.wready) === 1'b1))
        tb_error("transfer completed by the subsystem in reset");
      reset_cycles++;
      after_reset = 1'b1;
      lead_r_held  = '0;
      lead_b_held  = '0;
      trail_r_held = '0;
      trail_b_held = '0;
      ic_ar_held   = '0;
      ic_aw_held   = '0;
      ic_w_held    = '0;
      lead_seq     = '0;
      trail_seq    = '0;
      lead_read_addr.delete();
      trail_ic_read_addr.delete();
      lead_irq_cause.delete();
      // A reset abandons the device reads in flight, so the next value may skip
      if (board.fifo_seen) board.fifo_safe_gap = 1'b1;
    end else begin
      reset_cycles = 0;
      power_on     = 1'b0;
      if (after_reset && (ic.arvalid !== 1'b0 || ic.awvalid !== 1'b0 || ic.wvalid !== 1'b0))
        tb_error("interconnect transfer started in the first cycle after reset");
      if (apb.pready !== 1'b1) tb_error("apb_pready low outside reset");

      // Commit ports
      feed_commits(0, lead.cmt_valid, lead.cmt_pc, lead.cmt_npc, lead.cmt_insn, lead.cmt_rd_we,
                   lead.cmt_rd, lead.cmt_rd_val, lead.cmt_st_we, lead.cmt_st_addr,
                   lead.cmt_st_data, lead.cmt_st_strb, lead.cmt_csr_we, lead.cmt_csr_addr,
                   lead.cmt_csr_val, lead.cmt_trap, lead.cmt_cause, lead.cmt_mtval,
                   lead.cmt_mstatus);
      feed_commits(1, trail.cmt_valid, trail.cmt_pc, trail.cmt_npc, trail.cmt_insn,
                   trail.cmt_rd_we, trail.cmt_rd, trail.cmt_rd_val, trail.cmt_st_we,
                   trail.cmt_st_addr, trail.cmt_st_data, trail.cmt_st_strb, trail.cmt_csr_we,
                   trail.cmt_csr_addr, trail.cmt_csr_val, trail.cmt_trap, trail.cmt_cause,
                   trail.cmt_mtval, trail.cmt_mstatus);
      for (int slot = 0; slot < 2; slot++) begin
        if (lead.cmt_valid[slot]) begin
          note_trap(0, lead_seq, lead.cmt_trap[slot], lead.cmt_cause[slot]);
          lead_seq++;
        end
        if (trail.cmt_valid[slot]) begin
          note_trap(1, trail_seq, trail.cmt_trap[slot], trail.cmt_cause[slot]);
          trail_seq++;
        end
      end

      // Lead slave
      if (lead.m_rvalid && lead.m_rready) begin
        hlsc_ref_s_r(0, int'(lead.m_rid), lead.m_rdata, int'(lead.m_rresp), int'(lead.m_rlast));
        if (lead_read_addr.size() != 0) begin
          logic [ADDR_W-1:0] addr;
          addr = lead_read_addr.pop_front();
          if ((addr & ~32'd3) == DEV_FIFO && lead.m_rresp == 2'b00) begin
            logic [XLEN-1:0] value;
            value = addr[2] ? lead.m_rdata[63:32] : lead.m_rdata[31:0];
            if (value != '0) fifo_value(value);
          end
        end
      end
      if (lead.m_arvalid)
        hlsc_ref_s_ar_shown(0, int'(lead.m_arid), lead.m_araddr, int'(lead.m_arlen),
                            int'(lead.m_arsize));
      if (lead.m_arvalid && lead.m_arready) begin
        if (after_reset) board.first_cycle_read = 1'b1;
        hlsc_ref_s_ar(0, int'(lead.m_arid), lead.m_araddr, int'(lead.m_arlen),
                      int'(lead.m_arsize));
        lead_read_addr.push_back(lead.m_araddr);
      end
      if (lead.m_awvalid && lead.m_awready)
        hlsc_ref_s_aw(0, int'(lead.m_awid), lead.m_awaddr, int'(lead.m_awlen),
                      int'(lead.m_awsize));
      if (lead.m_wvalid && lead.m_wready)
        hlsc_ref_s_w(0, lead.m_wdata, int'(lead.m_wstrb), int'(lead.m_wlast));
      if (lead.m_bvalid && lead.m_bready)
        hlsc_ref_s_b(0, int'(lead.m_bid), int'(lead.m_bresp));
      hlsc_ref_s_levels(0, int'(lead.m_arvalid), int'(lead.m_arready), int'(lead.m_awvalid),
                        int'(lead.m_awready), int'(lead.m_wvalid), int'(lead.m_wready),
                        int'(lead.m_rvalid), int'(lead.m_bvalid));
      check_held(lead_r_held, lead.m_rvalid, lead.m_rready,
                 {lead.m_rid, lead.m_rdata, lead.m_rresp, lead.m_rlast}, "lead R");
      check_held(lead_b_held, lead.m_bvalid, lead.m_bready, {lead.m_bid, lead.m_bresp},
                 "lead B");

      // Trailing slave
      if (trail.m_rvalid && trail.m_rready)
        hlsc_ref_s_r(1, int'(trail.m_rid), trail.m_rdata, int'(trail.m_rresp),
                     int'(trail.m_rlast));
      if (trail.m_arvalid && trail.m_arready)
        hlsc_ref_s_ar(1, int'(trail.m_arid), trail.m_araddr, int'(trail.m_arlen),
                      int'(trail.m_arsize));
      if (trail.m_awvalid && trail.m_awready)
        hlsc_ref_s_aw(1, int'(trail.m_awid), trail.m_awaddr, int'(trail.m_awlen),
                      int'(trail.m_awsize));
      if (trail.m_wvalid && trail.m_wready)
        hlsc_ref_s_w(1, trail.m_wdata, int'(trail.m_wstrb), int'(trail.m_wlast));
      if (trail.m_bvalid && trail.m_bready)
        hlsc_ref_s_b(1, int'(trail.m_bid), int'(trail.m_bresp));
      hlsc_ref_s_levels(1, int'(trail.m_arvalid), int'(trail.m_arready), int'(trail.m_awvalid),
                        int'(trail.m_awready), int'(trail.m_wvalid), int'(trail.m_wready),
                        int'(trail.m_rvalid), int'(trail.m_bvalid));
      check_held(trail_r_held, trail.m_rvalid, trail.m_rready,
                 {trail.m_rid, trail.m_rdata, trail.m_rresp, trail.m_rlast}, "trailing R");
      check_held(trail_b_held, trail.m_bvalid, trail.m_bready, {trail.m_bid, trail.m_bresp},
                 "trailing B");

      // Interconnect master
      if (ic.arvalid && ic.arready)
        hlsc_ref_m_ar(int'(ic.arid), ic.araddr, int'(ic.arlen), int'(ic.arsize),
                      int'(ic.arburst), int'(ic.arlock), int'(ic.arcache), int'(ic.arprot),
                      int'(ic.arqos));
      if ((ic.arvalid && ic.arready && ic.arid[AXI_MID_W-1]) === 1'b1)
        trail_ic_read_addr[ic.arid].push_back(ic.araddr);
      if (ic.rvalid && ic.rready)
        hlsc_ref_m_r(int'(ic.rid), ic.rdata, int'(ic.rresp), int'(ic.rlast));

      // Device FIFO values taken by trailing reads
      if ((ic.rvalid && ic.rready && ic.rlast && ic.rid[AXI_MID_W-1]) === 1'b1 &&
          trail_ic_read_addr.exists(ic.rid) && trail_ic_read_addr[ic.rid].size() != 0) begin
        logic [ADDR_W-1:0] addr;
        logic [XLEN-1:0]   value;
        addr  = trail_ic_read_addr[ic.rid].pop_front();
        value = addr[2] ? ic.rdata[63:32] : ic.rdata[31:0];
        if ((addr & ~32'd3) == DEV_FIFO && ic.rresp == 2'b00 && value != '0)
          board.fifo_trail[value] = 1'b1;
      end
      if (ic.awvalid && ic.awready)
        hlsc_ref_m_aw(int'(ic.awid), ic.awaddr, int'(ic.awlen), int'(ic.awsize),
                      int'(ic.awburst), int'(ic.awlock), int'(ic.awcache), int'(ic.awprot),
                      int'(ic.awqos));
      if (ic.wvalid && ic.wready) hlsc_ref_m_w(ic.wdata, int'(ic.wstrb), int'(ic.wlast));
      if (ic.bvalid && ic.bready) hlsc_ref_m_b(int'(ic.bid), int'(ic.bresp));
      hlsc_ref_m_levels(int'(ic.arvalid === 1'b1), int'(ic.arid), int'(ic.awvalid === 1'b1),
                        int'(ic.wvalid === 1'b1), int'(ic.rready === 1'b1),
                        int'(ic.bready === 1'b1));
      check_held(ic_ar_held, ic.arvalid, ic.arready,
                 {ic.arid, ic.araddr, ic.arlen, ic.arsize, ic.arburst, ic.arlock, ic.arcache,
                  ic.arprot, ic.arqos}, "interconnect AR");
      check_held(ic_aw_held, ic.awvalid, ic.awready,
                 {ic.awid, ic.awaddr, ic.awlen, ic.awsize, ic.awburst, ic.awlock, ic.awcache,
                  ic.awprot, ic.awqos}, "interconnect AW");
      check_held(ic_w_held, ic.wvalid, ic.wready, {ic.wdata, ic.wstrb, ic.wlast},
                 "interconnect W");

      // Control, interrupts and APB
      hlsc_ref_ctl(0, int'(lead.fence_en), int'(lead.fence_seq), int'(lead.halt_req),
                   int'(lead.halted), int'(lead.sl_valid), int'(lead.sl_idx[0]),
                   lead.sl_data[0], int'(lead.sl_idx[1]), lead.sl_data[1], int'(lead.irq),
                   int'(lead.nmi));
      hlsc_ref_ctl(1, int'(trail.fence_en), int'(trail.fence_seq), int'(trail.halt_req),
                   int'(trail.halted), int'(trail.sl_valid), int'(trail.sl_idx[0]),
                   trail.sl_data[0], int'(trail.sl_idx[1]), trail.sl_data[1], int'(trail.irq),
                   int'(trail.nmi));
      // A device read the interconnect answers as the safe state starts reaches no core
      if (safe_state === 1'b1) board.fifo_safe_gap = 1'b1;
      hlsc_ref_top(int'(safe_state === 1'b1), int'(fault_irq === 1'b1), int'(irq_in),
                   int'(nmi_in));
      if (apb.psel && apb.penable && apb.pready)
        hlsc_ref_apb(int'(apb.pwrite), int'(apb.paddr), apb.pwdata, int'(apb.pstrb),
                     apb.prdata, int'(apb.pslverr));

      // State loads and the state of both cores after them
      for (int slot = 0; slot < 2; slot++)
        if (lead.sl_valid[slot]) loaded[lead.sl_idx[slot]] = lead.sl_data[slot];
      if (lead.sl_valid[0] && lead.sl_idx[0] == SL_IDX_W'(SL_LAST)) begin
        check_loaded_state("lead");
        check_loaded_state("trail");
        if (loaded[SL_NMI_ACT][0]) board.nmi_loads++;
        lead_seq  = loaded[SL_SEQ][SEQ_W-1:0];
        trail_seq = loaded[SL_SEQ][SEQ_W-1:0];
        lead_irq_cause.delete();
      end
    end

    if (rst_n === 1'b1) after_reset = 1'b0;
    hlsc_ref_end(cycle);
    begin
      string text;
      text = hlsc_ref_message();
      while (text != "") begin
        tb_error($sformatf("model: %s", text));
        text = hlsc_ref_message();
      end
    end
    cycle++;
    tb_cycle = cycle;
  end

endmodule
