package hlsc_tb_core_pkg;

  import hlsc_pkg::*;
  import hlsc_tb_base_pkg::*;
  import hlsc_tb_iss_pkg::*;

  localparam int unsigned SQ_DEPTH       = 4;   // post-commit store queue
  localparam int unsigned HALT_LAG_LIMIT = 15;  // a halt request stops retirement within 16 cycles
  localparam int unsigned READS_LIMIT    = 8;   // reads accepted and not yet retired
  localparam int unsigned READS_AHEAD_LIMIT = 32;  // a load's record past the last retired one
  localparam int unsigned HALT_REFUSE_LIMIT = 32;  // valid R beats refused over one halt
  localparam int unsigned HALTED_LIMIT = 16;  // halt request to halted, plus one per refused beat
  localparam int unsigned FENCED_REFUSE_LIMIT = 16;  // consecutive refused beats while fenced
  localparam int unsigned RUN_HOLD_LIMIT = 32;  // longest hold of a run of loads

  // A harness that does not answer a halt as the subsystem does clears this, and the core
  // monitor then does not time the halt.
  bit halt_timed = 1'b1;

  // PINS SEEN BY THE MODEL
  typedef struct packed {
    logic                              fence_en;
    logic [SEQ_W-1:0]                  fence_seq;
    logic                              halt_req;
    logic [1:0]                        sl_valid;
    logic [1:0][SL_IDX_W-1:0]          sl_idx;
    logic [1:0][XLEN-1:0]              sl_data;
    logic [IRQ_W-1:0]                  irq;
    logic                              nmi;
    logic                              awready;
    logic                              wready;
    logic                              bvalid;
    logic [AXI_ID_W-1:0]               bid;
    logic [1:0]                        bresp;
    logic                              arready;
    logic                              rvalid;
    logic [AXI_ID_W-1:0]               rid;
    logic [AXI_DATA_W-1:0]             rdata;
    logic [1:0]                        rresp;
    logic                              rlast;
  } hlsc_tb_core_in_t;

  typedef struct packed {
    logic [1:0]                        cmt_valid;
    hlsc_tb_commit_t [1:0]             cmt;
    logic                              halted;
    logic                              awvalid;
    logic [AXI_ID_W-1:0]               awid;
    logic [ADDR_W-1:0]                 awaddr;
    logic [2:0]                        awsize;
    logic                              wvalid;
    logic [AXI_DATA_W-1:0]             wdata;
    logic [AXI_STRB_W-1:0]             wstrb;
    logic                              bready;
    logic                              arvalid;
    logic [AXI_ID_W-1:0]               arid;
    logic [ADDR_W-1:0]                 araddr;
    logic [2:0]                        arsize;
    logic                              rready;
    logic                              probe_stall;
    logic                              probe_sleep;
  } hlsc_tb_core_out_t;

  // FAULT INJECTION
  typedef enum int unsigned {
    FLD_PC,
    FLD_NPC,
    FLD_INSN,
    FLD_RD,
    FLD_RD_VAL,
    FLD_ST_ADDR,
    FLD_ST_DATA,
    FLD_ST_STRB,
    FLD_CSR_ADDR,
    FLD_CSR_VAL,
    FLD_CAUSE,
    FLD_MTVAL,
    FLD_MSTATUS
  } hlsc_tb_field_e;

  typedef struct packed {
    hlsc_tb_field_e   field;
    logic [XLEN-1:0]  mask;
    logic             any_slot;
    logic             slot;
    logic             at_seq;    // only the record with this number
    logic [SEQ_W-1:0] seq;
  } hlsc_tb_trace_fault_t;

  typedef struct packed {
    longint unsigned after;       // records retired before the flip
    logic            mstatus;     // a bit of mstatus, not of a register
    logic [4:0]      index;
    logic [4:0]      bit_index;
  } hlsc_tb_flip_t;

  function automatic hlsc_tb_commit_t flip_field(hlsc_tb_commit_t rec, hlsc_tb_field_e field,
                                                 logic [XLEN-1:0] mask);
    case (field)
      FLD_PC:       rec.pc ^= mask;
      FLD_NPC:      rec.npc ^= mask;
      FLD_INSN:     rec.insn ^= mask;
      FLD_RD:       rec.rd ^= mask[4:0];
      FLD_RD_VAL:   rec.rd_val ^= mask;
      FLD_ST_ADDR:  rec.st_addr ^= mask;
      FLD_ST_DATA:  rec.st_data ^= mask;
      FLD_ST_STRB:  rec.st_strb ^= mask[3:0];
      FLD_CSR_ADDR: rec.csr_addr ^= mask[11:0];
      FLD_CSR_VAL:  rec.csr_val ^= mask;
      FLD_CAUSE:    rec.cause ^= mask;
      FLD_MTVAL:    rec.mtval ^= mask;
      default:      rec.mstatus ^= mask;
    endcase
    return rec;
  endfunction

  // ONE READ OF THE CORE
  typedef struct packed {
    hlsc_tb_access_t           access;
    logic [AXI_ID_W-1:0]       id;
    logic [SEQ_W-1:0]          seq;
    logic                      sent;   // AR accepted
    logic                      done;   // R taken
    logic [XLEN-1:0]           word;
    logic                      error;
  } hlsc_tb_read_t;

  // KNOBS
  // Set them while the core is in reset. The random stream restarts from seed
  // at every reset, so a run repeats exactly.
  class hlsc_tb_core_knobs;
    int unsigned     seed = 1;
    int unsigned     width_weight[3] = '{1, 2, 7};  // retirements per cycle: 0, 1, 2
    int unsigned     stall_pct = 2;                 // chance per cycle that a stall starts
    int unsigned     stall_max = 6;                 // longest stall in cycles
    int unsigned     halt_lag_min = 0;
    int unsigned     halt_lag_max = 4;              // cycles of retirement after a halt request
    int unsigned     rready_pct = 100;
    int unsigned     bready_pct = 100;
    int unsigned     w_lag_pct = 0;                 // chance that W trails its AW
    int unsigned     aw_lag_pct = 0;                // chance that AW trails its W
    bit              skew_channels = 1'b0;          // AW and W run apart, either up to two writes ahead
    int unsigned     aw_after_w = 0;                // with skew_channels, AW waits this long after its W
    int unsigned     skew_max = 0;                  // with skew_channels, random wait of either channel
    bit              read_past_aw = 1'b0;           // with skew_channels, a load needs only the W beats in
    int unsigned     write_delay = 1;               // cycles from a store's retirement to its write
    bit              hold_w = 1'b0;                 // present no new W beat until cleared
    bit              hold_write = 1'b0;             // start no new write until cleared
    bit              random_ids = 1'b1;
    bit              random_counters = 1'b1;        // counters start at a seed-dependent value
    logic [XLEN-1:0] reset_pc = '0;
    bit              ignore_halt = 1'b0;            // stops at a halt request but never raises halted
    int unsigned     wake_delay = 0;                // cycles asleep after the wake condition shows
    bit              wake_latch = 1'b0;             // wake on the first cycle of the condition
    int unsigned     mret_bubble = 0;               // cycles with no retirement after an MRET
    int unsigned     reads_max = 1;                 // open reads, above 1 read ahead over a run of loads
    int unsigned     hold_reads = 0;                // a run of loads retires once this many reads are answered
    bit              misaligned_reads = 1'b0;       // misaligned loads are read and fault on SLVERR
    bit              read_at_wfi = 1'b1;            // a load after a WFI that wakes at once reads in its cycle

    // Two retirements in every cycle that nothing holds
    function void full_rate();
      width_weight = '{0, 0, 1};
      stall_pct    = 0;
    endfunction

    function void set_widths(int unsigned zero, int unsigned one, int unsigned two);
      width_weight = '{zero, one, two};
    endfunction
  endclass

  typedef enum int unsigned {
    RET_DONE,
    RET_WAIT,   // the core itself is not ready
    RET_FENCE,  // held by the fence
    RET_PORT    // held by the data port
  } hlsc_tb_ret_e;

  // REGISTRY
  // Every model registers itself under its name when it is built.
  typedef class hlsc_tb_core_model;

  hlsc_tb_core_model core_models[string];

  function automatic void register_core(hlsc_tb_core_model model);
    if (core_models.exists(model.name)) $fatal(1, "core model %s registered twice", model.name);
    core_models[model.name] = model;
  endfunction

  function automatic hlsc_tb_core_model core_model(string name);
    if (!core_models.exists(name)) $fatal(1, "no core model named %s", name);
    return core_models[name];
  endfunction

  // CORE MODEL
  class hlsc_tb_core_model;
    string                   name;
    hlsc_tb_core_knobs       knobs;
    hlsc_tb_iss              iss;
    hlsc_tb_core_out_t       out;

    local hlsc_tb_rng        rng;

    // Retirement
    local int unsigned       stall_left;
    local int unsigned       delay_left;
    local bit                sleeping;
    local bit                wfi_retired;    // a WFI retired in this cycle
    local logic [SEQ_W-1:0]  last_retired;
    local longint unsigned   retired;
    local longint unsigned   stall_cycles;
    local int unsigned       wake_wait;
    local bit                stall_armed;
    local logic [SEQ_W-1:0]  stall_seq;
    local int unsigned       stall_cycles_after;

    // Pacing behind another core
    local hlsc_tb_core_model pace_core;
    local int unsigned       pace_lag;
    local longint unsigned   cycle;
    local longint unsigned   retire_cycles[int unsigned];

    // Halt and state load
    local bit                halt_seen;
    local bit                halting;
    local bit                halted;
    local bit                loaded;
    local int unsigned       halt_lag;
    local int unsigned       halt_age;       // cycles since the halt request rose
    local int unsigned       halt_refused;   // valid R beats refused in this halt
    local int unsigned       fenced_refused; // valid R beats refused in a row while fenced
    local int unsigned       refused_peak;   // the most over any halt since reset

    // Open reads in program order, the oldest at the current boundary
    local hlsc_tb_read_t     reads[$];
    local hlsc_tb_access_t   last_read;
    local logic [AXI_ID_W-1:0] last_read_id;
    local int unsigned       reads_peak;
    local bit                flipped_in_run;  // a register flip may have moved a read's address
    local bit                run_released;    // the run of loads at the boundary may retire
    local int unsigned       run_held;        // cycles the run has been held

    // Post-commit store queue, head on the write channel
    local hlsc_tb_access_t   store_queue[$];
    local longint unsigned   store_cycles[$];  // cycle each store retired in
    local bit                write_open;
    local bit                aw_done;
    local bit                w_done;
    local bit                w_shown;    // W of the open write presented
    local int unsigned       w_lag;
    local int unsigned       aw_lag;
    local logic [AXI_ID_W-1:0] write_id;
    local logic [AXI_DATA_W-1:0] write_data;
    local logic [AXI_ID_W-1:0] b_wait[$];
    local longint unsigned   write_errors;
    local longint unsigned   store_ready[$];   // first cycle each store's write may go out
    local int unsigned       write_delays[$];  // one-shot delays for the next stores retired
    local logic [SEQ_W-1:0]  late_seqs[$];     // stores that took one of them

    // Skewed write channels, counted from the head of the store queue
    local logic [AXI_ID_W-1:0] store_ids[$];
    local longint unsigned   w_accepted_at[$];
    local int unsigned       aw_count;         // head stores whose AW is accepted
    local int unsigned       w_count;          // head stores whose W is accepted
    local bit                aw_shown;
    local bit                w_shown_skew;
    local int unsigned       aw_wait;
    local int unsigned       w_wait;

    // Injected faults, and what they changed so that a checker can undo it
    local hlsc_tb_trace_fault_t trace_faults[$];
    local logic [AXI_DATA_W-1:0] write_corruption[$];
    local hlsc_tb_commit_t   true_records[longint unsigned];
    local logic [AXI_DATA_W-1:0] write_masks[longint unsigned];
    local hlsc_tb_flip_t     flips[$];
    local longint unsigned   writes_started;
    local int unsigned       drops_armed;
    local bit                dropped_writes[longint unsigned];
    local bit                dropped_now;
    local hlsc_tb_access_t   dropped_access;

    function new(string name, int unsigned seed);
      this.name  = name;
      knobs      = new();
      knobs.seed = seed;
      iss        = new();
      rng        = new(seed);
      out        = '0;
      reset();
      register_core(this);
    endfunction

    // STATE ACCESS
    function hlsc_tb_arch_state state();
      return iss.st.copy();
    endfunction

    function logic [SEQ_W-1:0] next_seq();
      return iss.st.next_seq;
    endfunction

    function logic [SEQ_W-1:0] last_seq();
      return last_retired;
    endfunction

    function bit is_halted();
      return halted;
    endfunction

    function bit is_sleeping();
      return sleeping;
    endfunction

    // A read is out for the next boundary, so that record retires before any interrupt
    function bit load_in_flight();
      return reads.size() != 0;
    endfunction

    // Reads accepted and not yet retired
    function int unsigned open_reads();
      int unsigned count;
      count = 0;
      foreach (reads[i]) if (reads[i].sent) count++;
      return count;
    endfunction

    // Reads accepted and not yet answered
    function int unsigned unanswered_reads();
      int unsigned count;
      count = 0;
      foreach (reads[i]) if (reads[i].sent && !reads[i].done) count++;
      return count;
    endfunction

    // Writes started on the port and not yet answered
    function int unsigned unanswered_writes();
      if (knobs.skew_channels) return b_wait.size() + int'(aw_count != 0 || w_count != 0);
      return b_wait.size() + int'(write_open);
    endfunction

    // Retired stores whose writes have not started
    function int unsigned unwritten_stores();
      if (knobs.skew_channels)
        return store_queue.size() - (aw_count > w_count ? aw_count : w_count);
      return store_queue.size() - int'(write_open);
    endfunction

    // Reads accepted and not yet answered whose records are at or before seq
    function int unsigned unanswered_reads_upto(logic [SEQ_W-1:0] seq);
      int unsigned count;
      count = 0;
      foreach (reads[i])
        if (reads[i].sent && !reads[i].done && seq_at_or_before(reads[i].seq, seq)) count++;
      return count;
    endfunction

    // Most reads open at once since reset
    function int unsigned refused_in_halt_peak();
      return refused_peak;
    endfunction

    function int unsigned open_reads_peak();
      return reads_peak;
    endfunction

    function longint unsigned retired_records();
      return retired;
    endfunction

    function longint unsigned stalled_cycles();
      return stall_cycles;
    endfunction

    function longint unsigned write_error_responses();
      return write_errors;
    endfunction

    // Cycle in which a record was last retired under this number since reset or state load
    function bit retired_in(logic [SEQ_W-1:0] seq, output longint unsigned at);
      at = 0;
      if (!retire_cycles.exists(int'(seq))) return 0;
      at = retire_cycles[int'(seq)];
      return 1;
    endfunction

    // Each record retires no earlier than lag cycles after the other core
    // retired the same number. A lag of 0 ends the pacing.
    function void pace_behind(hlsc_tb_core_model other, int unsigned lag);
      pace_core = lag == 0 ? null : other;
      pace_lag  = lag;
    endfunction

    // FAULT INJECTION
    // A reset drops every request not yet used.
    function void flip_register_bit(int unsigned index, int unsigned bit_index);
      if (index == 0 || index > 31 || bit_index > 31) begin
        tb_error($sformatf("%s: no register bit x%0d[%0d]", name, index, bit_index));
        return;
      end
      iss.st.x[index][bit_index] = ~iss.st.x[index][bit_index];
      if (reads.size() != 0) flipped_in_run = 1'b1;
      flips.push_back('{after: retired, mstatus: 1'b0, index: 5'(index),
                        bit_index: 5'(bit_index)});
    endfunction

    // A transient in mstatus shows only in a later trap record or CSR read
    function void flip_mstatus_bit(int unsigned bit_index);
      if (bit_index > 31) begin
        tb_error($sformatf("%s: no mstatus bit %0d", name, bit_index));
        return;
      end
      iss.st.mstatus[bit_index] = ~iss.st.mstatus[bit_index];
      flips.push_back('{after: retired, mstatus: 1'b1, index: 5'd0, bit_index: 5'(bit_index)});
    endfunction

    // Next record on the trace (in slot 0 or 1, or either for slot < 0) shows the
    // field XORed with mask. The architectural state is not touched.
    function void corrupt_record(hlsc_tb_field_e field, logic [XLEN-1:0] mask, int slot = -1);
      hlsc_tb_trace_fault_t fault;
      fault          = '0;
      fault.field    = field;
      fault.mask     = mask;
      fault.any_slot = slot < 0;
      fault.slot     = slot == 1;
      trace_faults.push_back(fault);
    endfunction

    function void corrupt_record_at(logic [SEQ_W-1:0] seq, hlsc_tb_field_e field,
                                    logic [XLEN-1:0] mask);
      hlsc_tb_trace_fault_t fault;
      fault          = '0;
      fault.field    = field;
      fault.mask     = mask;
      fault.any_slot = 1'b1;
      fault.at_seq   = 1'b1;
      fault.seq      = seq;
      trace_faults.push_back(fault);
    endfunction

    function void delay_retirement(int unsigned cycles);
      delay_left += cycles;
    endfunction

    // The next time record seq retires, nothing retires in the following cycles
    function void stall_after(logic [SEQ_W-1:0] seq, int unsigned cycles);
      stall_armed  = 1'b1;
      stall_seq    = seq;
      stall_cycles_after = cycles;
    endfunction

    // Next write on the bus carries its data XORed with mask, the record stays right
    function void corrupt_next_write(logic [AXI_DATA_W-1:0] mask);
      write_corruption.push_back(mask);
    endfunction

    // Next write leaves the post-commit queue without reaching the bus, as if
    // it had completed, and expects no response
    function void drop_next_write();
      drops_armed++;
    endfunction

    // The write of the next store to retire goes out this many cycles after its retirement
    function void delay_next_store_write(int unsigned cycles);
      write_delays.push_back(cycles);
    endfunction

    // Number of the oldest store that took a one-shot delay, once
    function bit take_late_store(output logic [SEQ_W-1:0] seq);
      seq = '0;
      if (late_seqs.size() == 0) return 0;
      seq = late_seqs.pop_front();
      return 1;
    endfunction

    // RECORD OF INJECTED FAULTS
    // Record number n is the n-th retired since reset, counted from 0.
    function bit true_record(longint unsigned number, output hlsc_tb_commit_t rec);
      rec = '0;
      if (!true_records.exists(number)) return 0;
      rec = true_records[number];
      return 1;
    endfunction

    // Mask XORed into the data of the n-th write since reset
    function logic [AXI_DATA_W-1:0] write_mask(longint unsigned number);
      return write_masks.exists(number) ? write_masks[number] : '0;
    endfunction

    // The n-th write since reset was dropped
    function bit write_dropped(longint unsigned number);
      return dropped_writes.exists(number);
    endfunction

    // The write dropped in this cycle's drive, once
    function bit take_dropped_write(output hlsc_tb_access_t access);
      access      = dropped_access;
      if (!dropped_now) return 0;
      dropped_now = 1'b0;
      return 1;
    endfunction

    // AW or W of the open write is accepted and the other is not
    function bit write_half_done();
      if (knobs.skew_channels) return aw_count != w_count || aw_shown || w_shown_skew;
      return write_open && (aw_done != w_done);
    endfunction

    // Oldest register flip made after the given number of retirements
    function bit take_flip(longint unsigned records, output hlsc_tb_flip_t flip);
      flip = '0;
      if (flips.size() == 0 || flips[0].after != records) return 0;
      flip = flips.pop_front();
      return 1;
    endfunction

    // RESET
    function void reset();
      logic [63:0] cycle_start;
      logic [63:0] instret_start;
      rng.reseed(knobs.seed);
      cycle_start   = knobs.random_counters ? {32'd0, rng.next()} : '0;
      instret_start = knobs.random_counters ? {48'd0, 16'(rng.next())} : '0;
      iss.reset(knobs.reset_pc, cycle_start, instret_start);
      iss.misaligned_reads = knobs.misaligned_reads;
      stall_left   = 0;
      delay_left   = 0;
      sleeping     = 1'b0;
      wfi_retired  = 1'b0;
      last_retired = '1;
      retired      = 0;
      stall_cycles = 0;
      wake_wait    = 0;
      stall_armed  = 1'b0;
      stall_seq    = '0;
      stall_cycles_after = 0;
      retire_cycles.delete();
      halt_seen    = 1'b0;
      halting      = 1'b0;
      halted       = 1'b0;
      loaded       = 1'b0;
      halt_lag     = 0;
      halt_age     = 0;
      halt_refused = 0;
      fenced_refused = 0;
      refused_peak = 0;
      reads.delete();
      last_read    = '0;
      last_read_id = '0;
      reads_peak   = 0;
      flipped_in_run = 1'b0;
      run_released = 1'b0;
      run_held     = 0;
      store_queue.delete();
      store_cycles.delete();
      write_open   = 1'b0;
      aw_done      = 1'b0;
      w_done       = 1'b0;
      w_shown      = 1'b0;
      w_lag        = 0;
      aw_lag       = 0;
      write_id     = '0;
      write_data   = '0;
      b_wait.delete();
      write_errors = 0;
      store_ready.delete();
      write_delays.delete();
      late_seqs.delete();
      store_ids.delete();
      w_accepted_at.delete();
      aw_count     = 0;
      w_count      = 0;
      aw_shown     = 1'b0;
      w_shown_skew = 1'b0;
      aw_wait      = 0;
      w_wait       = 0;
      trace_faults.delete();
      write_corruption.delete();
      true_records.delete();
      write_masks.delete();
      flips.delete();
      writes_started = 0;
      drops_armed    = 0;
      dropped_writes.delete();
      dropped_now    = 1'b0;
      dropped_access = '0;
      out          = '0;
    endfunction

    // RISING EDGE
    // Takes the handshakes of the cycle that ends.
    function void sample(logic rst_n, hlsc_tb_core_in_t pins);
      cycle++;
      if (!rst_n) begin
        reset();
        return;
      end
      iss.tick();

      // A write response may only follow a write accepted at an earlier edge
      if (pins.bvalid && out.bready) take_write_response(pins);
      if (pins.rvalid && out.rready) take_read_response(pins);

      if (out.arvalid && pins.arready) begin
        reads[$].sent = 1'b1;
        if (open_reads() > reads_peak) reads_peak = open_reads();
      end

      if (knobs.skew_channels) begin
        sample_skewed_write(pins);
        return;
      end
      if (out.awvalid && pins.awready) aw_done = 1'b1;
      if (out.wvalid && pins.wready) w_done = 1'b1;
      if (write_open && aw_done && w_done) begin
        b_wait.push_back(write_id);
        void'(store_queue.pop_front());
        void'(store_cycles.pop_front());
        void'(store_ready.pop_front());
        write_open = 1'b0;
        aw_done    = 1'b0;
        w_done     = 1'b0;
      end
    endfunction

    // The cycle count already stands at the next cycle here
    local function void sample_skewed_write(hlsc_tb_core_in_t pins);
      if (out.awvalid && pins.awready) begin
        aw_count++;
        aw_shown = 1'b0;
      end
      if (out.wvalid && pins.wready) begin
        w_accepted_at[w_count] = cycle - 1;
        w_count++;
        w_shown_skew = 1'b0;
      end
      while (aw_count != 0 && w_count != 0) begin
        b_wait.push_back(store_ids.pop_front());
        void'(store_queue.pop_front());
        void'(store_cycles.pop_front());
        void'(store_ready.pop_front());
        void'(w_accepted_at.pop_front());
        aw_count--;
        w_count--;
      end
    endfunction

    // Answers come in request order
    local function void take_read_response(hlsc_tb_core_in_t pins);
      int index;
      index = -1;
      foreach (reads[i]) begin
        if (reads[i].sent && !reads[i].done) begin
          index = i;
          break;
        end
      end
      if (index < 0) begin
        tb_error($sformatf("%s: read response with no read in flight", name));
        return;
      end
      if (pins.rid != reads[index].id)
        tb_error($sformatf("%s: read response ID %h, oldest open read had %h", name, pins.rid,
                           reads[index].id));
      if (!pins.rlast) tb_error($sformatf("%s: single-beat read answered without RLAST", name));
      reads[index].word  = reads[index].access.addr[2] ? pins.rdata[63:32] : pins.rdata[31:0];
      reads[index].error = pins.rresp[1];
      reads[index].done  = 1'b1;
    endfunction

    local function void take_write_response(hlsc_tb_core_in_t pins);
      foreach (b_wait[i]) begin
        if (b_wait[i] == pins.bid) begin
          b_wait.delete(i);
          if (pins.bresp[1]) write_errors++;
          return;
        end
      end
      tb_error($sformatf("%s: write response ID %h matches no accepted write", name, pins.bid));
    endfunction

    // FALLING EDGE
    // Decides this cycle's outputs from the registered inputs of the same cycle.
    function hlsc_tb_core_out_t drive(logic rst_n, hlsc_tb_core_in_t pins);
      out.cmt_valid   = '0;
      out.cmt         = '0;
      out.probe_stall = 1'b0;
      if (!rst_n) begin
        out = '0;
        return out;
      end
      iss.irq = pins.irq;
      iss.nmi = pins.nmi;

      load_state(pins);
      follow_halt(pins);
      retire_cycle(pins);
      read_ahead(pins);
      drive_read();
      drive_write();
      drive_rready(pins);
      out.bready = rng.chance(knobs.bready_pct);

      if (halting && !halted && drained() && !knobs.ignore_halt) halted = 1'b1;
      out.halted      = halted;
      out.probe_sleep = sleeping;
      return out;
    endfunction

    // RREADY follows its knob, except that a halt, or a fence that admits none of the next
    // records, refuses no more valid beats than the core contract allows
    local function void drive_rready(hlsc_tb_core_in_t pins);
      out.rready = rng.chance(knobs.rready_pct);
      if (!pins.halt_req) begin
        halt_refused = 0;
        if (!pins.fence_en || seq_at_or_before(iss.st.next_seq, pins.fence_seq) ||
            !pins.rvalid) begin
          fenced_refused = 0;
        end else if (fenced_refused >= FENCED_REFUSE_LIMIT) begin
          out.rready     = 1'b1;
          fenced_refused = 0;
        end else if (!out.rready) begin
          fenced_refused++;
        end else begin
          fenced_refused = 0;
        end
        return;
      end
      if (halt_refused >= HALT_REFUSE_LIMIT) out.rready = 1'b1;
      if (pins.rvalid && !out.rready) begin
        halt_refused++;
        if (halt_refused > refused_peak) refused_peak = halt_refused;
      end
    endfunction

    local function bit drained();
      foreach (reads[i]) if (!reads[i].done) return 0;
      return store_queue.size() == 0 && b_wait.size() == 0;
    endfunction

    // HALT AND STATE LOAD
    local function void load_state(hlsc_tb_core_in_t pins);
      for (int slot = 0; slot < 2; slot++) begin
        if (!pins.sl_valid[slot]) continue;
        if (!halted) begin
          tb_error($sformatf("%s: state load to index %0d while not halted", name,
                             pins.sl_idx[slot]));
          continue;
        end
        if (!iss.st.set(pins.sl_idx[slot], pins.sl_data[slot]))
          tb_error($sformatf("%s: state load to unknown index %0d", name, pins.sl_idx[slot]));
        loaded = 1'b1;
      end
    endfunction

    // A halt request ends a WFI sleep. A state load starts a new path, so an
    // unretired load result is dropped on resume. Without one, the core carries
    // on as it was.
    local function void follow_halt(hlsc_tb_core_in_t pins);
      if (pins.halt_req) begin
        sleeping = 1'b0;
        if (!halt_seen) begin
          halt_seen = 1'b1;
          halt_age  = 0;
          halt_lag  = rng.range(knobs.halt_lag_min, knobs.halt_lag_max < HALT_LAG_LIMIT ?
                                                    knobs.halt_lag_max : HALT_LAG_LIMIT);
        end else begin
          halt_age++;
        end
        if (!halting) begin
          if (halt_lag == 0) halting = 1'b1;
          else halt_lag--;
        end
      end else if (halt_seen) begin
        if (halted && loaded) begin
          retire_cycles.delete();
          reads.delete();
          flipped_in_run = 1'b0;
          run_released   = 1'b0;
          last_retired = iss.st.next_seq - 1'b1;
        end
        halt_seen = 1'b0;
        halting   = 1'b0;
        halted    = 1'b0;
        loaded    = 1'b0;
      end
    endfunction

    // RETIREMENT
    local function int unsigned draw_width();
      if (delay_left > 0) begin
        delay_left--;
        return 0;
      end
      if (stall_left > 0) begin
        stall_left--;
        return 0;
      end
      if (knobs.stall_pct != 0 && rng.chance(knobs.stall_pct)) begin
        stall_left = rng.range(1, knobs.stall_max) - 1;
        return 0;
      end
      return rng.pick(knobs.width_weight);
    endfunction

    // The probe counts a cycle in which a record was due and the fence, or a
    // read or write the port does not accept in this cycle, held it. Cycles
    // with a halt request are not counted.
    local function void retire_cycle(hlsc_tb_core_in_t pins);
      int unsigned  width;
      hlsc_tb_ret_e status;
      width = draw_width();
      if (halting) width = 0;
      wfi_retired = 1'b0;
      for (int slot = 0; slot < width; slot++) begin
        status = retire_one(pins, slot);
        if (status != RET_DONE) begin
          out.probe_stall = status inside {RET_FENCE, RET_PORT} && !pins.halt_req;
          break;
        end
        if (out.cmt[slot].insn == INSN_MRET && !out.cmt[slot].trap && knobs.mret_bubble != 0) begin
          delay_left += knobs.mret_bubble;
          break;
        end
        if (stall_armed && out.cmt[slot].seq == stall_seq) begin
          stall_armed = 1'b0;
          delay_left += stall_cycles_after;
          break;
        end
      end
      if (out.probe_stall) stall_cycles++;
    endfunction

    // The outputs still show the previous cycle's requests, minus what the last
    // rising edge accepted.
    local function bit read_held(hlsc_tb_core_in_t pins);
      return reads.size() != 0 && !reads[$].sent && !pins.arready;
    endfunction

    local function bit write_held(hlsc_tb_core_in_t pins);
      if (knobs.skew_channels)
        return (aw_shown && !pins.awready) || (w_shown_skew && !pins.wready);
      return (write_open && out.awvalid && !aw_done && !pins.awready) ||
             (write_open && out.wvalid && !w_done && !pins.wready);
    endfunction

    local function hlsc_tb_ret_e retire_one(hlsc_tb_core_in_t pins, int slot);
      hlsc_tb_access_t access;
      hlsc_tb_commit_t rec;
      bit              fence_open;

      fence_open = !pins.fence_en || seq_at_or_before(iss.st.next_seq, pins.fence_seq);

      if (sleeping) begin
        // A latched wake reaches the next boundary even if the condition drops meanwhile
        if (!iss.wake_pending() && !(knobs.wake_latch && wake_wait != 0)) begin
          wake_wait = 0;
          return RET_WAIT;
        end
        if (wake_wait < knobs.wake_delay) begin
          wake_wait++;
          return RET_WAIT;
        end
        sleeping  = 1'b0;
        wake_wait = 0;
      end

      // A load whose read is out owns this boundary
      if (reads.size() != 0) begin
        hlsc_tb_read_t head;
        head = reads[0];
        if (!head.done) return read_held(pins) ? RET_PORT : RET_WAIT;
        if (run_held_back(pins)) return RET_WAIT;
        if (!fence_open) return RET_FENCE;
        if (!paced()) return RET_WAIT;
        access = iss.next_access();
        if (access.kind != ACC_LOAD || head.seq != iss.st.next_seq ||
            (access.addr != head.access.addr && !flipped_in_run))
          tb_error($sformatf("%s: record %h retires a load at %h, its read went to %h as %h",
                             name, iss.st.next_seq, access.addr, head.access.addr, head.seq));
        void'(reads.pop_front());
        if (reads.size() == 0) flipped_in_run = 1'b0;
        if (reads.size() == 0) run_released = 1'b0;
        rec = iss.execute(head.word, head.error);
        if (rec.trap && reads.size() != 0)
          tb_error($sformatf("%s: load %h took an error with %0d younger reads open", name,
                             rec.seq, reads.size()));
        emit(slot, rec);
        return RET_DONE;
      end

      if (!fence_open) return RET_FENCE;

      if (iss.nmi_pending() || iss.irq_pending()) begin
        if (!paced()) return RET_WAIT;
        emit(slot, iss.interrupt());
        return RET_DONE;
      end

      access = iss.next_access();

      // Late in a halt lag no store or read starts that could not finish in time to halt
      if (pins.halt_req && access.kind inside {ACC_LOAD, ACC_STORE} &&
          halt_age + store_queue.size() + 4 >= HALTED_LIMIT)
        return RET_WAIT;

      if (access.kind == ACC_LOAD) begin
        // Without the knob, a load after a WFI that woke at once waits for the next cycle
        if (wfi_retired && !knobs.read_at_wfi) return RET_WAIT;

        // The port rules let a load out once the last W beat of every older write is in
        if (store_queue.size() != 0 &&
            !(knobs.skew_channels && knobs.read_past_aw && w_count == store_queue.size()))
          return write_held(pins) ? RET_PORT : RET_WAIT;
        start_read(access, iss.st.next_seq);
        return RET_WAIT;
      end
      if (access.kind == ACC_STORE && store_queue.size() >= SQ_DEPTH)
        return write_held(pins) ? RET_PORT : RET_WAIT;
      if (!paced()) return RET_WAIT;

      rec = iss.execute('0, 1'b0);
      if (!rec.trap && rec.st_we) begin
        int unsigned delay;
        delay = knobs.write_delay == 0 ? 1 : knobs.write_delay;
        if (write_delays.size() != 0) begin
          delay = write_delays.pop_front();
          late_seqs.push_back(rec.seq);
        end
        store_queue.push_back(access);
        store_cycles.push_back(cycle);
        store_ready.push_back(cycle + delay);
        if (knobs.skew_channels) begin
          store_ids.push_back(random_id());
          w_accepted_at.push_back(0);
        end
      end
      if (!rec.trap && rec.insn == INSN_WFI) begin
        sleeping    = 1'b1;
        wfi_retired = 1'b1;
        wake_wait   = 0;
      end
      emit(slot, rec);
      return RET_DONE;
    endfunction

    // With hold_reads set, the head of a run of loads waits until that many of the run's
    // reads are answered, then the run retires as fast as the widths allow. A shorter run,
    // or one whose next read the fence does not admit, goes once every open read is answered.
    local function bit run_held_back(hlsc_tb_core_in_t pins);
      int unsigned      answered;
      int unsigned      run;
      int unsigned      limit;
      logic [SEQ_W-1:0] next;
      if (knobs.hold_reads == 0 || run_released) return 0;
      limit = knobs.hold_reads;
      if (limit > knobs.reads_max) limit = knobs.reads_max;
      if (limit > READS_LIMIT) limit = READS_LIMIT;
      answered = 0;
      foreach (reads[i]) if (reads[i].done) answered++;
      run = 1;
      while (run < limit && iss.load_ahead(run).kind == ACC_LOAD) run++;
      next = iss.st.next_seq + SEQ_W'(reads.size());
      if (answered >= run || run_held >= RUN_HOLD_LIMIT ||
          (answered == reads.size() && pins.fence_en && !seq_at_or_before(next, pins.fence_seq))) begin
        run_released = 1'b1;
        run_held     = 0;
        return 0;
      end
      run_held++;
      return 1;
    endfunction

    // Reads still start early, so that only retirement is paced
    local function bit paced();
      longint unsigned at;
      if (pace_core == null) return 1;
      if (!pace_core.retired_in(iss.st.next_seq, at)) return 0;
      return cycle >= at + pace_lag;
    endfunction

    local function void emit(int slot, hlsc_tb_commit_t rec);
      foreach (trace_faults[i]) begin
        hlsc_tb_trace_fault_t fault;
        fault = trace_faults[i];
        if ((fault.any_slot || fault.slot == slot[0]) &&
            (!fault.at_seq || fault.seq == rec.seq)) begin
          true_records[retired] = rec;
          rec = flip_field(rec, fault.field, fault.mask);
          trace_faults.delete(i);
          break;
        end
      end
      out.cmt_valid[slot] = 1'b1;
      out.cmt[slot]       = rec;
      retire_cycles[int'(rec.seq)] = cycle;
      last_retired        = rec.seq;
      retired++;
    endfunction

    // DATA PORT
    local function logic [AXI_ID_W-1:0] random_id();
      logic [31:0] bits;
      if (!knobs.random_ids) return '0;
      bits = rng.next();
      return bits[AXI_ID_W-1:0];
    endfunction

    local function void start_read(hlsc_tb_access_t access, logic [SEQ_W-1:0] seq);
      hlsc_tb_read_t read;
      read        = '0;
      read.access = access;
      read.id     = random_id();
      read.seq    = seq;
      reads.push_back(read);
      last_read    = access;
      last_read_id = read.id;
    endfunction

    // The next load of a straight run is presented once the previous AR is
    // accepted, when its number passes the fence of this cycle. Interrupts wait
    // until the run has retired, as the contract asks of an accepted read.
    local function void read_ahead(hlsc_tb_core_in_t pins);
      hlsc_tb_access_t  access;
      logic [SEQ_W-1:0] seq;
      int unsigned      limit;
      limit = knobs.reads_max < READS_LIMIT ? knobs.reads_max : READS_LIMIT;
      if (reads.size() == 0 || reads.size() >= limit || !reads[$].sent) return;
      if (halting || pins.halt_req || sleeping) return;
      access = iss.load_ahead(reads.size());
      if (access.kind != ACC_LOAD) return;
      seq = iss.st.next_seq + SEQ_W'(reads.size());
      if (pins.fence_en && !seq_at_or_before(seq, pins.fence_seq)) return;
      start_read(access, seq);
    endfunction

    local function void drive_read();
      out.arvalid = reads.size() != 0 && !reads[$].sent;
      out.arid    = last_read_id;
      out.araddr  = last_read.addr;
      out.arsize  = {1'b0, last_read.size};
    endfunction

    // A halt request ends a delay, but never lets a write out in its store's own cycle
    local function bit write_waits(int unsigned index);
      if (store_cycles[index] >= cycle) return 1;
      return store_ready[index] > cycle && !halt_seen;
    endfunction

    local function void drive_write();
      hlsc_tb_access_t head;
      if (knobs.skew_channels) begin
        drive_skewed_write();
        return;
      end
      // A write goes out from the cycle after its store retires, unless a knob holds it
      if (store_queue.size() == 0 ||
          (!write_open && (write_waits(0) || knobs.hold_write))) begin
        out.awvalid = 1'b0;
        out.wvalid  = 1'b0;
        return;
      end
      head = store_queue[0];
      if (!write_open && drops_armed != 0) begin
        drops_armed--;
        dropped_writes[writes_started] = 1'b1;
        writes_started++;
        dropped_now    = 1'b1;
        dropped_access = head;
        void'(store_queue.pop_front());
        void'(store_cycles.pop_front());
        void'(store_ready.pop_front());
        out.awvalid = 1'b0;
        out.wvalid  = 1'b0;
        return;
      end
      if (!write_open) begin
        write_open = 1'b1;
        write_id   = random_id();
        w_shown    = 1'b0;
        w_lag      = (knobs.w_lag_pct != 0 && rng.chance(knobs.w_lag_pct)) ? rng.range(1, 3) : 0;
        aw_lag     = (w_lag == 0 && knobs.aw_lag_pct != 0 && rng.chance(knobs.aw_lag_pct)) ?
                     rng.range(1, 3) : 0;
        write_data = head.addr[2] ? {head.data, 32'd0} : {32'd0, head.data};
        if (write_corruption.size() != 0) begin
          write_masks[writes_started] = write_corruption.pop_front();
          write_data ^= write_masks[writes_started];
        end
        writes_started++;
      end
      if (aw_lag > 0) begin
        aw_lag--;
        out.awvalid = 1'b0;
      end else out.awvalid = !aw_done;
      out.awid    = write_id;
      out.awaddr  = head.addr;
      out.awsize  = {1'b0, head.size};
      out.wdata   = write_data;
      out.wstrb   = head.addr[2] ? {head.strb, 4'd0} : {4'd0, head.strb};
      // A W beat already presented stays until it is accepted
      if (w_lag > 0) begin
        w_lag--;
        out.wvalid = 1'b0;
      end else if (knobs.hold_w && !w_shown) begin
        out.wvalid = 1'b0;
      end else out.wvalid = !w_done;
      if (out.wvalid) w_shown = 1'b1;
    endfunction

    // Each channel takes the stores in order, at most two writes ahead of the
    // other. A valid already shown stays until it is accepted.
    local function void drive_skewed_write();
      hlsc_tb_access_t store;
      if (drops_armed != 0 || write_corruption.size() != 0)
        tb_error($sformatf("%s: dropped or corrupted writes need unskewed channels", name));

      if (!aw_shown && aw_count < store_queue.size() && aw_count < w_count + 2 &&
          !write_waits(aw_count) && !knobs.hold_write &&
          (knobs.aw_after_w == 0 ||
           (aw_count < w_count && w_accepted_at[aw_count] + knobs.aw_after_w <= cycle))) begin
        if (aw_wait == 0 && knobs.skew_max != 0) aw_wait = rng.range(0, knobs.skew_max) + 1;
        if (aw_wait > 1) aw_wait--;
        else begin
          aw_wait  = 0;
          aw_shown = 1'b1;
        end
      end
      if (!w_shown_skew && w_count < store_queue.size() && w_count < aw_count + 2 &&
          !write_waits(w_count) && !knobs.hold_write && !knobs.hold_w) begin
        if (w_wait == 0 && knobs.skew_max != 0) w_wait = rng.range(0, knobs.skew_max) + 1;
        if (w_wait > 1) w_wait--;
        else begin
          w_wait       = 0;
          w_shown_skew = 1'b1;
        end
      end

      out.awvalid = aw_shown;
      if (aw_shown) begin
        store      = store_queue[aw_count];
        out.awid   = store_ids[aw_count];
        out.awaddr = store.addr;
        out.awsize = {1'b0, store.size};
      end
      out.wvalid = w_shown_skew;
      if (w_shown_skew) begin
        store     = store_queue[w_count];
        out.wdata = store.addr[2] ? {store.data, 32'd0} : {32'd0, store.data};
        out.wstrb = store.addr[2] ? {store.strb, 4'd0} : {4'd0, store.strb};
      end
    endfunction
  endclass

endpackage
