// Stimulus helpers and the reference model of the compare unit testbench.
package compare_tb_pkg;
  import hlsc_pkg::*;

  // RANDOM SOURCE
  // A private generator keeps a seed reproducible across simulators.
  class rng;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) state = 64'h1;
      void'(next());
    endfunction

    function longint unsigned next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state;
    endfunction

    function int unsigned range(int unsigned low, int unsigned high);
      return low + 32'(next() % (64'(high) - 64'(low) + 1));
    endfunction

    function bit chance(int unsigned per_mille);
      return range(0, 999) < per_mille;
    endfunction

    function logic [31:0] word();
      return next() [47:16];
    endfunction
  endclass

  // WORLD ITEMS
  typedef struct {
    hlsc_rec_t rec;
    longint    gen;     // cycle the record sits in the lead trace register
    int        inject;  // differing-field bit injected into the trailing copy, -1 none,
                        // -2 a field left out of the compare
  } lead_item_t;

  typedef struct {
    hlsc_rec_t rec;
    longint    arrive;     // cycle the trailing copy reaches the buffer head
  } trail_item_t;

  typedef struct {
    hlsc_wr_t wr;
    longint   arrive;   // first cycle the write is offered
    bit       spoiled;  // differs from its record
  } write_item_t;

  // RECORD GENERATION
  function automatic hlsc_rec_t make_record(rng r, logic [SEQ_W-1:0] seq, logic [TS_W-1:0] ts,
                                            logic slot, int unsigned store_per_mille);
    hlsc_rec_t   rec;
    int unsigned pick;
    int unsigned size;
    rec           = '0;
    rec.seq       = seq;
    rec.ts        = ts;
    rec.slot      = slot;
    rec.pc        = {r.word() [31:2], 2'b00};
    rec.insn      = r.word();
    rec.npc       = rec.pc + 32'd4;
    rec.kind      = KIND_OTHER;
    rec.trap_kind = TRAP_NONE;
    if (r.chance(store_per_mille)) begin
      rec.kind = KIND_STORE;
      size = r.range(0, 2);
      rec.val = r.word() & ~((32'd1 << size) - 1);
      rec.npc = r.word();
      case (size)
        0: rec.strb = 4'b0001 << rec.val[1:0];
        1: rec.strb = rec.val[1] ? 4'b1100 : 4'b0011;
        default: rec.strb = 4'b1111;
      endcase
    end else begin
      pick = r.range(0, 99);
      if (pick < 40) begin
        rec.kind = KIND_OTHER;
        rec.rd   = 5'(r.range(0, 31));
        rec.val  = r.word();
        if (r.chance(300)) rec.npc = r.word();
      end else if (pick < 65) begin
        rec.kind = KIND_LOAD;
        rec.rd   = 5'(r.range(0, 31));
        rec.val  = r.word();
      end else if (pick < 82) begin
        rec.kind     = KIND_CSR;
        rec.rd       = 5'(r.range(0, 31));
        rec.val      = r.word();
        rec.csr_we   = r.chance(600);
        rec.csr_addr = r.chance(500) ? 12'hC00 : 12'h300 + 12'(r.range(0, 67));
        rec.csr_val  = r.word();
        rec.cnt_rd   = is_counter_csr(rec.csr_addr) && (rec.rd != 0);
      end else if (pick < 86) begin
        rec.kind = KIND_WFI;
      end else if (pick < 90) begin
        rec.kind     = KIND_MRET;
        rec.csr_we   = 1'b1;
        rec.csr_addr = CSR_MSTATUS;
        rec.csr_val  = r.word();
        rec.npc      = r.word();
      end else begin
        rec.kind = KIND_TRAP;
        rec.trap_kind = trap_kind_e'(r.range(1, 3));
        rec.val = (rec.trap_kind == TRAP_EXC) ?
            r.range(0, 11) : (rec.trap_kind == TRAP_NMI) ? NMI_CAUSE : 32'h8000_0007;
        rec.laf = (rec.trap_kind == TRAP_EXC) && (rec.val == CAUSE_LAF);
        rec.npc = r.word();
        rec.csr_val = r.word();
      end
    end
    return rec;
  endfunction

  // Changes one compared field and returns the differing-field bit it should raise, or -2 where
  // the field is left out of the compare.
  function automatic int spoil_record(rng r, inout hlsc_rec_t rec);
    int unsigned choice;
    choice = r.range(0, 11);
    case (choice)
      0: begin
        rec.kind = rec_kind_e'((int'(rec.kind) + 1) % 7);
        return DIFF_KIND;
      end
      1: begin
        rec.trap_kind = trap_kind_e'(int'(rec.trap_kind) ^ 1);
        return DIFF_KIND;
      end
      2: begin
        rec.laf = !rec.laf;
        return DIFF_KIND;
      end
      3: begin
        rec.pc ^= 32'h1 << r.range(0, 31);
        return DIFF_PC;
      end
      4: begin
        rec.insn ^= 32'h1 << r.range(0, 31);
        return DIFF_INSN;
      end
      5: begin
        rec.npc ^= 32'h1 << r.range(0, 31);
        return DIFF_NPC;
      end
      6: begin
        rec.rd ^= 5'h1 << r.range(0, 4);
        return DIFF_RD;
      end
      7: begin
        rec.val ^= 32'h1 << r.range(0, 31);
        return rec.cnt_rd ? -2 : DIFF_VAL;
      end
      8: begin
        rec.strb ^= 4'h1 << r.range(0, 3);
        return DIFF_STRB;
      end
      9: begin
        rec.csr_we = !rec.csr_we;
        return DIFF_CSR;
      end
      10: begin
        rec.csr_addr ^= 12'h1 << r.range(0, 11);
        return DIFF_CSR;
      end
      default: begin
        rec.csr_val ^= 32'h1 << r.range(0, 31);
        return DIFF_CSR;
      end
    endcase
  endfunction

  // The write a correct lead core issues for a store record, with noise outside the strobe
  function automatic hlsc_wr_t make_write(rng r, hlsc_rec_t rec);
    hlsc_wr_t wr;
    logic [31:0] noise;
    noise   = r.word();
    wr.addr = rec.val;
    wr.strb = rec.strb;
    wr.bad  = 1'b0;
    for (int b = 0; b < 4; b++) begin
      wr.data[8*b+:8] = rec.strb[b] ? rec.npc[8*b+:8] : noise[8*b+:8];
    end
    return wr;
  endfunction

  function automatic void spoil_write(rng r, inout hlsc_wr_t wr);
    int unsigned lane;
    int unsigned choice;
    choice = r.range(0, 3);
    case (choice)
      0: wr.addr ^= 32'h1 << r.range(2, 31);
      1: wr.strb ^= 4'h1 << r.range(0, 3);
      2: wr.bad = 1'b1;
      default: begin
        lane = r.range(0, 3);
        while (!wr.strb[lane]) lane = (lane + 1) % 4;
        wr.data[8*lane+:8] ^= 8'h1 << r.range(0, 7);
      end
    endcase
  endfunction

  // REFERENCE MODEL
  // Cycle model of the compare: given what the heads and the write check offer in a cycle, it
  // tells which records are taken and what appears on the verify and fault outputs next cycle.
  class compare_model;
    localparam int unsigned COUNT_MAX = (1 << WTO_W) - 1;
    int unsigned latency;
    int unsigned timeout;

    bit stopped;
    bit waiting;  // the first lead record is held for its write
    int unsigned wait_count;

    // this cycle
    bit [1:0] lead_pop;
    bit [1:0] trail_pop;
    bit [1:0] take;
    bit late[2];  // judged after its first due cycle
    bit timed_out;  // the lead-bus fault is a write timeout
    bit new_hold;  // a record starts a hold
    bit new_hold_late;  // and was first evaluated after its first due cycle

    // next cycle
    bit [1:0] verify_valid;
    hlsc_rec_t verify_rec[2];
    bit fault_valid;
    hlsc_fault_t fault_info;
    int fault_pos;

    function new();
      reset();
    endfunction

    function void reset();
      stopped      = 0;
      waiting      = 0;
      wait_count   = 0;
      lead_pop     = '0;
      trail_pop    = '0;
      take         = '0;
      verify_valid = '0;
      fault_valid  = 0;
      fault_pos    = -1;
    endfunction

    // (a - b) as a signed 16-bit distance
    static function int distance(logic [15:0] a, logic [15:0] b);
      logic [15:0] d;
      d = a - b;
      return int'($signed(d));
    endfunction

    function bit due(logic [TS_W-1:0] ts, logic [TS_W-1:0] now);
      return distance(now, ts) >= int'(latency) - 1;
    endfunction

    function bit in_time(logic [TS_W-1:0] lead_ts, logic [TS_W-1:0] trail_ts);
      return distance(trail_ts, lead_ts) <= int'(latency) - 1;
    endfunction

    static function logic [DIFF_W-1:0] differences(hlsc_rec_t a, hlsc_rec_t b);
      logic [DIFF_W-1:0] m;
      m = '0;
      if (a.kind != b.kind || a.trap_kind != b.trap_kind || a.laf != b.laf) m[DIFF_KIND] = 1;
      if (a.pc != b.pc) m[DIFF_PC] = 1;
      if (a.insn != b.insn) m[DIFF_INSN] = 1;
      if (a.npc != b.npc) m[DIFF_NPC] = 1;
      if (a.rd != b.rd) m[DIFF_RD] = 1;
      if (!a.cnt_rd && a.val != b.val) m[DIFF_VAL] = 1;
      if (a.strb != b.strb) m[DIFF_STRB] = 1;
      if (a.csr_we != b.csr_we || a.csr_addr != b.csr_addr || a.csr_val != b.csr_val)
        m[DIFF_CSR] = 1;
      return m;
    endfunction

    static function bit write_good(hlsc_wr_t w, hlsc_rec_t rec);
      if (w.bad || w.addr != rec.val || w.strb != rec.strb) return 0;
      for (int b = 0; b < 4; b++) begin
        if (rec.strb[b] && w.data[8*b+:8] != rec.npc[8*b+:8]) return 0;
      end
      return 1;
    endfunction

    function void step(input int n_lead, input hlsc_rec_t lead[2], input int n_trail,
                       input hlsc_rec_t trail[2], input int n_write, input hlsc_wr_t write[2],
                       input bit room, input bit active, input bit flush,
                       input logic [TS_W-1:0] now);
      int                      writes_used;
      int                      hold_pos;
      int unsigned             count;
      fault_src_e              src;
      bit                      failed;
      logic       [DIFF_W-1:0] mask;

      lead_pop     = '0;
      trail_pop    = '0;
      take         = '0;
      verify_valid = '0;
      fault_valid  = 0;
      fault_pos    = -1;
      late         = '{0, 0};
      timed_out    = 0;
      writes_used  = 0;
      hold_pos     = -1;

      if (active && !stopped) begin
        for (int p = 0; p < 2; p++) begin
          if (p >= n_lead) break;
          if (!(p == 0 && waiting) && !due(lead[p].ts, now)) break;

          failed = 0;
          mask   = '0;
          if (p >= n_trail || !in_time(lead[p].ts, trail[p].ts)) begin
            failed = 1;
            src    = FSRC_TIMING;
          end else begin
            mask = differences(lead[p], trail[p]);
            if (mask != 0) begin
              failed = 1;
              src    = FSRC_COMPARE;
            end else if (lead[p].kind == KIND_STORE) begin
              if (writes_used < n_write) begin
                if (!write_good(write[writes_used], lead[p])) begin
                  failed = 1;
                  src    = FSRC_LEADBUS;
                end
              end else begin
                // The count starts in the first due cycle. Cycles before the first
                // evaluation count in full, and each evaluation, this one included, counts
                // when the store buffer has room.
                if (p == 0 && waiting) count = wait_count;
                else count = 32'(distance(now, lead[p].ts) - (int'(latency) - 1));
                if (count > COUNT_MAX) count = COUNT_MAX;
                if (room && count < COUNT_MAX) count++;
                if (count >= timeout) begin
                  failed    = 1;
                  src       = FSRC_LEADBUS;
                  timed_out = 1;
                end else begin
                  hold_pos = p;
                  break;
                end
              end
            end
          end

          late[p]      = distance(now, lead[p].ts) > int'(latency) - 1;
          lead_pop[p]  = 1;
          trail_pop[p] = p < n_trail;
          if (failed) begin
            fault_valid     = 1;
            fault_pos       = p;
            fault_info.src  = src;
            fault_info.seq  = lead[p].seq;
            fault_info.slot = lead[p].slot;
            fault_info.pc   = lead[p].pc;
            fault_info.diff = (src == FSRC_COMPARE) ? mask : '0;
            stopped         = 1;
            break;
          end
          verify_valid[p] = 1;
          verify_rec[p]   = lead[p];
          if (lead[p].kind == KIND_STORE) begin
            take[writes_used] = 1;
            writes_used++;
          end
        end
      end

      new_hold      = hold_pos >= 0 && !(hold_pos == 0 && waiting);
      new_hold_late = new_hold && distance(now, lead[hold_pos].ts) > int'(latency) - 1;
      if (hold_pos < 0) wait_count = 0;
      else wait_count = count;
      waiting = hold_pos >= 0;
      if (flush) stopped = 0;
    endfunction
  endclass

endpackage
