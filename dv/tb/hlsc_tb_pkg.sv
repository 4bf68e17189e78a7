package hlsc_tb_pkg;

  import hlsc_tb_base_pkg::*;

  // REFERENCE MODEL
  import "DPI-C" function void hlsc_ref_init();
  import "DPI-C" function void hlsc_ref_begin(longint cycle, int rst_n);
  import "DPI-C" function void hlsc_ref_end(longint cycle);
  import "DPI-C" function void hlsc_ref_expect_no_faults(int enable);
  import "DPI-C" function void hlsc_ref_commit(int core, int slot, int pc, int npc, int insn,
                                               int rd_we, int rd, int rd_val, int st_we,
                                               int st_addr, int st_data, int st_strb,
                                               int csr_we, int csr_addr, int csr_val, int trap,
                                               int cause, int mtval, int mstatus);
  import "DPI-C" function void hlsc_ref_s_ar(int core, int id, int addr, int len, int size);
  import "DPI-C" function void hlsc_ref_s_ar_shown(int core, int id, int addr, int len,
                                                   int size);
  import "DPI-C" function void hlsc_ref_s_r(int core, int id, longint data, int resp, int last);
  import "DPI-C" function void hlsc_ref_s_aw(int core, int id, int addr, int len, int size);
  import "DPI-C" function void hlsc_ref_s_w(int core, longint data, int strb, int last);
  import "DPI-C" function void hlsc_ref_s_b(int core, int id, int resp);
  import "DPI-C" function void hlsc_ref_s_levels(int core, int arvalid, int arready, int awvalid,
                                                 int awready, int wvalid, int wready, int rvalid,
                                                 int bvalid);
  import "DPI-C" function void hlsc_ref_m_ar(int id, int addr, int len, int size, int burst,
                                             int lock, int cache, int prot, int qos);
  import "DPI-C" function void hlsc_ref_m_r(int id, longint data, int resp, int last);
  import "DPI-C" function void hlsc_ref_m_aw(int id, int addr, int len, int size, int burst,
                                             int lock, int cache, int prot, int qos);
  import "DPI-C" function void hlsc_ref_m_w(longint data, int strb, int last);
  import "DPI-C" function void hlsc_ref_m_b(int id, int resp);
  import "DPI-C" function void hlsc_ref_m_levels(int arvalid, int arid, int awvalid,
                                                 int wvalid, int rready, int bready);
  import "DPI-C" function void hlsc_ref_ctl(int core, int fence_en, int fence_seq, int halt_req,
                                            int halted, int sl_valid, int sl_idx0, int sl_data0,
                                            int sl_idx1, int sl_data1, int irq, int nmi);
  import "DPI-C" function void hlsc_ref_top(int safe_state, int fault_irq, int irq_in,
                                            int nmi_in);
  import "DPI-C" function void hlsc_ref_apb(int write, int addr, int wdata, int strb, int rdata,
                                            int slverr);
  import "DPI-C" function string hlsc_ref_message();
  import "DPI-C" function int hlsc_ref_errors(int category);
  import "DPI-C" function longint hlsc_ref_count(int what);
  import "DPI-C" function int hlsc_ref_shadow(int index);
  import "DPI-C" function longint hlsc_ref_lead_deadline(int seq);
  import "DPI-C" function int hlsc_ref_mem_word(int addr);
  import "DPI-C" function void hlsc_ref_set_mem_word(int addr, int value);
  import "DPI-C" function int hlsc_ref_idle();
  import "DPI-C" function void hlsc_ref_final();
  import "DPI-C" function longint hlsc_ref_deadline(int seq);

  // Check categories, as the model numbers them
  typedef enum int {
    CAT_OUTCOME,
    CAT_GATE,
    CAT_IRQ,
    CAT_STATE,
    CAT_STREAM,
    CAT_READ,
    CAT_PORT,
    CAT_REG,
    CAT_COUNT
  } category_e;

  typedef enum int {
    N_LEAD_RECORDS,
    N_TRAIL_RECORDS,
    N_VERIFIED,
    N_FAULTS,
    N_RELEASED,
    N_ANSWERED,
    N_LEAD_READS,
    N_TRAIL_READS,
    N_ROLLBACKS,
    N_RESYNCS,
    N_SAFE,
    N_DETECT_MAX,
    N_ROLLBACK_MAX,
    N_EVENTS,
    N_EVENTS_DELIVERED,
    N_SE_READS,
    N_REPLAYED_READS,
    N_WERR,
    N_FIRST_FAULT_SRC,
    N_FIRST_FAULT_SEQ,
    N_FIRST_FAULT_SLOT,
    N_FIRST_FAULT_DIFF,
    N_LOADS,
    N_LATENCY,
    N_MODE,
    N_REPLAY_FAULTS,
    N_STALL,
    N_WRAPS,
    N_MISMATCH_IRQ,
    N_HALT_SB_FULL,
    N_HALT_WERR,
    N_SLOT1_ONLY,
    N_WFI_NMI,
    N_LAST_FAULT_SRC,
    N_LAST_FAULT_MODE,
    N_MAX_LAG,
    N_SB_USED,
    N_SPLIT_READS,
    N_SPLIT_READ_ANSWERS,
    N_SPLIT_WRITES,
    N_SPLIT_WRITE_ANSWERS,
    N_SPLIT_IRQ,
    N_WFI_NMI_LEAD_ASLEEP,
    N_WFI_NMI_TRAIL_ASLEEP,
    N_SB_ROOM_SHORT,
    N_SAFE_CYCLE,
    N_RB_FAULT,
    N_RB_RISE,
    N_RB_HALTED,
    N_RB_ANSWERED,
    N_RB_LOAD,
    N_RB_FALL,
    N_RB_RESUMED,
    N_RB_SB_USED,
    N_RB_ROOM_SHORT,
    N_RB_EVENTS,
    N_RB_LEAD_READS,
    N_RB_TRAIL_READS,
    N_TRAIL_LAST_DEADLINE,
    N_LAST_FAULT_AT,
    N_LAST_CTRL_AT,
    N_SPLIT_RERR_LEAD,
    N_SPLIT_RERR_TRAIL,
    N_SPLIT_BERR_LEAD,
    N_SPLIT_BERR_TRAIL,
    N_SPLIT_WRITES_WAITING,
    N_SPLIT_LOCAL_AFTER_SAFE,
    N_HALT_SE_READS_BEFORE2,
    N_HALT_SE_READS_BEFORE1,
    N_HALT_SE_READS_AT,
    N_HALT_READS_BEFORE2,
    N_HALT_READS_BEFORE1,
    N_HALT_READS_AT,
    N_DISCARDED,
    N_EVENT_PAIRS,
    N_HALT_MASKED_LINES,
    N_NMI_EDGES,
    N_FLUSH_WAKES,
    N_FLUSH_WAKES_LEAD,
    N_FLUSH_WAKES_TRAIL
  } counter_e;

  // INTERRUPT STIMULUS
  // A line stays high until the trap handler acknowledges its cause through
  // the device command register, because wake events assume level lines that
  // software clears.
  class hlsc_tb_irq_knobs;
    int unsigned seed = 5;
    bit          enable = 1'b0;
    int unsigned raise_per_mille = 4;   // chance per cycle that a low line rises
    logic [3:0]  lines = 4'hF;
    int unsigned wake_after = 24;       // raise a line when a core sleeps this long
    int unsigned nmi_per_mille = 0;     // chance per cycle of an NMI pulse
    int unsigned nmi_high_min = 2;
    int unsigned nmi_high_max = 6;
    int unsigned nmi_low_min = 2;
    bit          nmi_at_wfi = 1'b0;     // pulse the NMI once the lead sleeps
    int unsigned nmi_pulses = 0;        // pulses asked by a test, sent as the levels allow
    longint unsigned pulse_at = 0;      // first cycle of an exact pulse
    int unsigned pulse_cycles = 0;      // its width in rising edges, 0 for none
    logic [3:0]  pulse_lines = '0;
    bit          pulse_nmi = 1'b0;
  endclass

  hlsc_tb_irq_knobs irq_knobs;

  function automatic hlsc_tb_irq_knobs get_irq_knobs();
    if (irq_knobs == null) irq_knobs = new();
    return irq_knobs;
  endfunction

  longint unsigned tb_cycle;

  function automatic longint model_count(counter_e what);
    return hlsc_ref_count(int'(what));
  endfunction

  function automatic int unsigned model_errors();
    return hlsc_ref_errors(-1);
  endfunction

  // SCOREBOARDS FED BY THE MONITOR
  class hlsc_tb_board;
    // Device FIFO values seen by the lead core
    logic [31:0] fifo_max;
    bit          fifo_seen;
    int unsigned fifo_repeats;
    int unsigned fifo_gaps;
    bit          fifo_safe_gap;  // a safe state or a reset may have swallowed answered reads
    bit          fifo_trail[logic [31:0]];  // values popped by trailing reads in split mode
    // Interrupts taken by both cores at one number
    int unsigned irq_pairs;
    int unsigned irq_pair_mismatches;
    // State loads whose result the cores were checked against
    int unsigned load_checks;
    int unsigned nmi_loads;      // loads with NMI-in-service set
    bit          first_cycle_read;

    // The next value the lead core can see, past those the trailing core took
    function logic [31:0] fifo_next();
      logic [31:0] value;
      value = fifo_seen ? fifo_max + 1 : 32'hF1F0_0000;
      while (fifo_trail.exists(value)) value++;
      return value;
    endfunction

    // The next values went to device reads whose answers were discarded, so no core sees them
    function void fifo_discarded(int unsigned count);
      fifo_max  = fifo_next() + count - 1;
      fifo_seen = 1'b1;
    endfunction

    function void check_fifo_once(longint fifo_pops);
      longint seen;
      seen = longint'(fifo_next() - 32'hF1F0_0000);
      if (fifo_pops != seen)
        tb_error($sformatf("device FIFO popped %0d times, the cores saw %0d values", fifo_pops,
                           seen));
    endfunction
  endclass

  hlsc_tb_board board = new();

endpackage
