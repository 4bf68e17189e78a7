// Shared parameters, record formats and register offsets of the lockstep subsystem.
package hlsc_pkg;

  // SIZES
  localparam int unsigned SEQ_W        = 16;
  localparam int unsigned TS_W         = 16;
  localparam int unsigned XLEN         = 32;
  localparam int unsigned ADDR_W       = 32;
  localparam int unsigned AXI_DATA_W   = 64;
  localparam int unsigned AXI_STRB_W   = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W     = 4;                 // core-side ports
  localparam int unsigned AXI_MID_W    = AXI_ID_W + 1;      // interconnect port, source bit on top
  localparam int unsigned APB_ADDR_W   = 12;
  localparam int unsigned IRQ_EXT_W    = 4;                 // external interrupt inputs
  localparam int unsigned IRQ_W        = IRQ_EXT_W + 1;     // lines to a core, bus-error line on top
  localparam int unsigned LAT_W        = 9;                 // latency 8 .. 256
  localparam int unsigned LAT_MIN      = 8;
  localparam int unsigned LAT_MAX      = 256;
  localparam int unsigned FIFO_DEPTH   = 512;               // records per shim FIFO
  localparam int unsigned FIFO_CNT_W   = 11;                // occupancy incl. staging
  localparam int unsigned SB_DEPTH     = 176;               // store buffer entries
  localparam int unsigned SB_HELD_MAX  = 128;               // unverified stores guaranteed room
  localparam int unsigned SB_PTR_W     = 8;
  localparam int unsigned SB_CNT_W     = 8;
  localparam int unsigned MERGE_LAT    = 3;                 // merge lookup stages
  localparam int unsigned LQ_DEPTH     = 256;               // load queue entries
  localparam int unsigned LQ_PTR_W     = 8;
  localparam int unsigned LQ_CNT_W     = 9;
  localparam int unsigned SE_DEPTH     = 16;                // retained side-effecting reads
  localparam int unsigned SE_PTR_W     = 4;
  localparam int unsigned RD_OUTST     = 8;                 // lead reads in flight to the interconnect
  localparam int unsigned EVT_DEPTH    = 8;                 // interrupt event log
  localparam int unsigned EVT_PTR_W    = 3;
  localparam int unsigned EVT_MASK_AT  = EVT_DEPTH - 2;     // lead lines masked from this occupancy
  localparam int unsigned NUM_REGIONS  = 4;                 // side-effecting regions
  localparam int unsigned NUM_FSRC     = 7;                 // fault sources
  localparam int unsigned BUCKET_W     = 8;
  localparam int unsigned LEAK_W       = 16;
  localparam int unsigned WTO_W        = 3;                 // lead-write timeout
  localparam int unsigned HALT_TIMEOUT = 64;                // cycles from halt request to halted
  localparam int unsigned SL_IDX_W     = 6;                 // state-load index
  localparam int unsigned STAT_W       = 32;

  // STATE-LOAD INDEX MAP
  // 1..31 are x1..x31
  localparam logic [SL_IDX_W-1:0] SL_MSTATUS  = 6'd32;
  localparam logic [SL_IDX_W-1:0] SL_MIE      = 6'd33;
  localparam logic [SL_IDX_W-1:0] SL_MTVEC    = 6'd34;
  localparam logic [SL_IDX_W-1:0] SL_MSCRATCH = 6'd35;
  localparam logic [SL_IDX_W-1:0] SL_MEPC     = 6'd36;
  localparam logic [SL_IDX_W-1:0] SL_MCAUSE   = 6'd37;
  localparam logic [SL_IDX_W-1:0] SL_MTVAL    = 6'd38;
  localparam logic [SL_IDX_W-1:0] SL_PC       = 6'd39;
  localparam logic [SL_IDX_W-1:0] SL_SEQ      = 6'd40;
  localparam logic [SL_IDX_W-1:0] SL_NMI_ACT  = 6'd41;     // bit 0: NMI handler in service
  localparam int unsigned         SL_LAST     = 41;

  // CSR ADDRESSES
  localparam logic [11:0] CSR_MSTATUS  = 12'h300;
  localparam logic [11:0] CSR_MIE      = 12'h304;
  localparam logic [11:0] CSR_MTVEC    = 12'h305;
  localparam logic [11:0] CSR_MSCRATCH = 12'h340;
  localparam logic [11:0] CSR_MEPC     = 12'h341;
  localparam logic [11:0] CSR_MCAUSE   = 12'h342;
  localparam logic [11:0] CSR_MTVAL    = 12'h343;
  localparam logic [11:0] CSR_MIP      = 12'h344;

  // Counter CSRs whose read value is left out of the compare
  function automatic logic is_counter_csr(input logic [11:0] addr);
    return (addr inside {12'hC00, 12'hC01, 12'hC02, 12'hC80, 12'hC81, 12'hC82,
                         12'hB00, 12'hB02, 12'hB80, 12'hB82});
  endfunction

  // Interrupt line to mcause code, line IRQ_W-1 is the subsystem bus-error line
  localparam logic [4:0] IRQ_CAUSE [IRQ_W] = '{5'd3, 5'd7, 5'd11, 5'd16, 5'd17};
  localparam logic [XLEN-1:0] NMI_CAUSE  = 32'h8000_0000;  // interrupt bit, code 0
  localparam logic [XLEN-1:0] CAUSE_LAF  = 32'd5;          // load access fault

  // RECORD
  typedef enum logic [2:0] {
    KIND_OTHER = 3'd0,   // ALU, branch, jump, fence
    KIND_LOAD  = 3'd1,
    KIND_STORE = 3'd2,
    KIND_CSR   = 3'd3,
    KIND_WFI   = 3'd4,
    KIND_MRET  = 3'd5,
    KIND_TRAP  = 3'd6
  } rec_kind_e;

  typedef enum logic [1:0] {
    TRAP_NONE = 2'd0,
    TRAP_EXC  = 2'd1,
    TRAP_IRQ  = 2'd2,
    TRAP_NMI  = 2'd3
  } trap_kind_e;

  // Fields that never occur together share bits. A store has no register write and
  // its next PC is PC + 4, so val holds the store address and npc the store data. A
  // trap record has no instruction, so insn holds the new mstatus, pc holds mepc,
  // val holds mcause and csr_val holds mtval.
  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    logic [TS_W-1:0]  ts;
    rec_kind_e        kind;
    trap_kind_e       trap_kind;
    logic             cnt_rd;    // counter-CSR read, val excluded from compare
    logic             laf;       // trap with load-access-fault cause
    logic             slot;      // commit slot the record retired in
    logic [XLEN-1:0]  pc;        // mepc on a trap record
    logic [XLEN-1:0]  insn;      // new mstatus on a trap record
    logic [XLEN-1:0]  npc;       // store data on a store record
    logic [4:0]       rd;        // 0 when no register is written
    logic [XLEN-1:0]  val;       // rd value, store address, or mcause
    logic [3:0]       strb;      // store byte lanes within the 32-bit word
    logic             csr_we;
    logic [11:0]      csr_addr;
    logic [XLEN-1:0]  csr_val;   // mtval on a trap record
  } hlsc_rec_t;

  localparam int unsigned REC_W = $bits(hlsc_rec_t);

  // Differing-field mask of a compare fault
  typedef enum int unsigned {
    DIFF_KIND = 0,
    DIFF_PC   = 1,
    DIFF_INSN = 2,
    DIFF_NPC  = 3,
    DIFF_RD   = 4,
    DIFF_VAL  = 5,
    DIFF_STRB = 6,
    DIFF_CSR  = 7
  } diff_bit_e;
  localparam int unsigned DIFF_W = 8;

  // MODES
  typedef enum logic [1:0] {
    MODE_SPLIT    = 2'd0,
    MODE_DETECT   = 2'd1,
    MODE_ROLLBACK = 2'd2
  } mode_e;

  // FAULTS
  typedef enum logic [2:0] {
    FSRC_COMPARE  = 3'd0,
    FSRC_TIMING   = 3'd1,
    FSRC_LOADADDR = 3'd2,
    FSRC_LEADBUS  = 3'd3,
    FSRC_REPLAY   = 3'd4,
    FSRC_WRERR    = 3'd5,
    FSRC_HALTTO   = 3'd6
  } fault_src_e;

  typedef struct packed {
    fault_src_e        src;
    logic [SEQ_W-1:0]  seq;
    logic              slot;
    logic [DIFF_W-1:0] diff;
    logic [XLEN-1:0]   pc;
  } hlsc_fault_t;

  // STORE BUFFER ENTRY AS SEEN BY THE WRITE CHECK
  typedef struct packed {
    logic [ADDR_W-1:0] addr;     // byte address as presented on the bus
    logic [XLEN-1:0]   data;     // bytes in their 32-bit word lanes
    logic [3:0]        strb;     // lanes within the 32-bit word
    logic              bad;      // a form an RV32 core cannot issue
  } hlsc_wr_t;

  // WRITE ADDRESS OF A CORE-SIDE PORT
  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [ADDR_W-1:0]   addr;
    logic [7:0]          len;
    logic [2:0]          size;
    logic [1:0]          burst;
    logic                lock;
    logic [3:0]          cache;
    logic [2:0]          prot;
    logic [3:0]          qos;
  } hlsc_aw_t;

  // LOAD-QUEUE ENTRY, WRITTEN ONCE AT FILL
  typedef struct packed {
    logic [ADDR_W-1:0] addr;
    logic [2:0]        size;     // ARSIZE as presented
    logic [7:0]        len;      // ARLEN as presented
    logic [XLEN-1:0]   data;     // 32-bit value in word lanes
    logic [1:0]        resp;
    logic              se;
  } hlsc_lq_entry_t;

  // INTERRUPT EVENT
  typedef enum logic [1:0] {
    EVT_IRQ  = 2'd0,
    EVT_NMI  = 2'd1,
    EVT_WAKE = 2'd2
  } evt_kind_e;

  typedef struct packed {
    logic [SEQ_W-1:0] seq;       // number of the record the event follows
    evt_kind_e        kind;
    logic [IRQ_W-1:0] lines;     // line taken, or lines seen while asleep
  } hlsc_evt_t;

  // CONFIGURATION FROM THE REGISTERS
  typedef struct packed {
    logic [ADDR_W-1:0] base;
    logic [ADDR_W-1:0] mask;     // address bits compared where mask is 1
    logic              en;
  } hlsc_region_t;

  typedef struct packed {
    mode_e                                  mode;       // active mode
    mode_e                                  mode_next;  // mode active in the next cycle
    logic [LAT_W-1:0]                       latency;    // active latency
    logic [WTO_W-1:0]                       wr_timeout;
    hlsc_region_t [NUM_REGIONS-1:0]         region;
    logic [NUM_FSRC-1:0][BUCKET_W-1:0]      threshold;
    logic [NUM_FSRC-1:0][LEAK_W-1:0]        leak;
  } hlsc_cfg_t;

  // REGISTER OFFSETS (bytes)
  localparam logic [APB_ADDR_W-1:0] REG_ID          = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL        = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_LATENCY     = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS      = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS  = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE  = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_WR_TIMEOUT  = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_LAST_VSEQ   = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_FF_INFO     = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_FF_DIFF     = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_FF_PC       = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_LAST_EVENT  = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] REG_WERR_ADDR   = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_WERR_RESP   = 12'h034;
  localparam logic [APB_ADDR_W-1:0] REG_STAT_ROLLBACK = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_STAT_STALL  = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_STAT_VERIFY = 12'h048;
  localparam logic [APB_ADDR_W-1:0] REG_STAT_REPLAY = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] REG_STAT_RBTIME = 12'h050;
  localparam logic [APB_ADDR_W-1:0] REG_BUCKET_BASE = 12'h080;  // + 4 * source, read-only count
  localparam logic [APB_ADDR_W-1:0] REG_THRESH_BASE = 12'h0A0;  // + 4 * source
  localparam logic [APB_ADDR_W-1:0] REG_LEAK_BASE   = 12'h0C0;  // + 4 * source
  localparam logic [APB_ADDR_W-1:0] REG_REGION_BASE = 12'h100;  // + 16 * region: base, mask, ctrl

  localparam logic [31:0] HLSC_ID_VALUE = 32'h484C_0100;     // "HL", version 1.0

  // Interrupt status bits
  localparam int unsigned IRQB_FAULT    = 0;
  localparam int unsigned IRQB_SAFE     = 1;
  localparam int unsigned IRQB_WERR     = 2;
  localparam int unsigned IRQB_ROLLBACK = 3;
  localparam int unsigned IRQB_RESYNC   = 4;

  // Sequence-number order, modulo 2^16
  function automatic logic seq_before(input logic [SEQ_W-1:0] a, input logic [SEQ_W-1:0] b);
    logic [SEQ_W-1:0] diff;
    diff = b - a;
    return (diff != '0) && !diff[SEQ_W-1];
  endfunction

  function automatic logic seq_at_or_before(input logic [SEQ_W-1:0] a,
                                            input logic [SEQ_W-1:0] b);
    logic [SEQ_W-1:0] diff;
    diff = b - a;
    return !diff[SEQ_W-1];
  endfunction

endpackage
