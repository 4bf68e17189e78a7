package hlsc_tb_iss_pkg;

  import hlsc_pkg::*;
  import hlsc_tb_base_pkg::*;

  // ONE COMMIT SLOT
  // seq is not a port field. It travels with the record inside the testbench.
  typedef struct packed {
    logic [SEQ_W-1:0]  seq;
    logic [XLEN-1:0]   pc;       // mepc on a trap record
    logic [XLEN-1:0]   npc;      // handler target on a trap record
    logic [XLEN-1:0]   insn;
    logic              rd_we;
    logic [4:0]        rd;
    logic [XLEN-1:0]   rd_val;
    logic              st_we;
    logic [ADDR_W-1:0] st_addr;
    logic [XLEN-1:0]   st_data;  // bytes in their word lanes
    logic [3:0]        st_strb;
    logic              csr_we;
    logic [11:0]       csr_addr;
    logic [XLEN-1:0]   csr_val;
    logic              trap;
    logic [XLEN-1:0]   cause;
    logic [XLEN-1:0]   mtval;
    logic [XLEN-1:0]   mstatus;  // new mstatus on a trap record
  } hlsc_tb_commit_t;

  // ENCODINGS
  localparam logic [6:0] OPC_LOAD   = 7'b0000011;
  localparam logic [6:0] OPC_FENCE  = 7'b0001111;
  localparam logic [6:0] OPC_OPIMM  = 7'b0010011;
  localparam logic [6:0] OPC_AUIPC  = 7'b0010111;
  localparam logic [6:0] OPC_STORE  = 7'b0100011;
  localparam logic [6:0] OPC_OP     = 7'b0110011;
  localparam logic [6:0] OPC_LUI    = 7'b0110111;
  localparam logic [6:0] OPC_BRANCH = 7'b1100011;
  localparam logic [6:0] OPC_JALR   = 7'b1100111;
  localparam logic [6:0] OPC_JAL    = 7'b1101111;
  localparam logic [6:0] OPC_SYSTEM = 7'b1110011;

  localparam logic [31:0] INSN_ECALL  = 32'h0000_0073;
  localparam logic [31:0] INSN_EBREAK = 32'h0010_0073;
  localparam logic [31:0] INSN_MRET   = 32'h3020_0073;
  localparam logic [31:0] INSN_WFI    = 32'h1050_0073;

  // Exception causes
  localparam logic [31:0] EXC_INSN_MISALIGNED  = 32'd0;
  localparam logic [31:0] EXC_INSN_FAULT       = 32'd1;
  localparam logic [31:0] EXC_ILLEGAL          = 32'd2;
  localparam logic [31:0] EXC_BREAKPOINT       = 32'd3;
  localparam logic [31:0] EXC_LOAD_MISALIGNED  = 32'd4;
  localparam logic [31:0] EXC_LOAD_FAULT       = 32'd5;
  localparam logic [31:0] EXC_STORE_MISALIGNED = 32'd6;
  localparam logic [31:0] EXC_ECALL_M          = 32'd11;

  // CSRs beyond the key ones
  localparam logic [11:0] CSR_MISA      = 12'h301;
  localparam logic [11:0] CSR_MVENDORID = 12'hF11;
  localparam logic [11:0] CSR_MARCHID   = 12'hF12;
  localparam logic [11:0] CSR_MIMPID    = 12'hF13;
  localparam logic [11:0] CSR_MHARTID   = 12'hF14;
  localparam logic [11:0] CSR_MCYCLE    = 12'hB00;
  localparam logic [11:0] CSR_MINSTRET  = 12'hB02;
  localparam logic [11:0] CSR_MCYCLEH   = 12'hB80;
  localparam logic [11:0] CSR_MINSTRETH = 12'hB82;
  localparam logic [11:0] CSR_CYCLE     = 12'hC00;
  localparam logic [11:0] CSR_TIME      = 12'hC01;
  localparam logic [11:0] CSR_INSTRET   = 12'hC02;
  localparam logic [11:0] CSR_CYCLEH    = 12'hC80;
  localparam logic [11:0] CSR_TIMEH     = 12'hC81;
  localparam logic [11:0] CSR_INSTRETH  = 12'hC82;

  localparam logic [31:0] MISA_VALUE       = 32'h4000_1100;  // RV32IM
  localparam int unsigned MSTATUS_MIE_BIT  = 3;
  localparam int unsigned MSTATUS_MPIE_BIT = 7;
  localparam logic [31:0] MSTATUS_MASK     = 32'h0000_0088;  // MPIE and MIE, MPP reads 0
  localparam logic [31:0] MIE_MASK         = 32'h0003_0888;  // bits of IRQ_CAUSE

  // Taken first to last when several enabled lines are pending
  localparam int unsigned IRQ_PRIORITY[IRQ_W] = '{2, 0, 1, 3, 4};

  // Value a CSR holds after a write of value
  function automatic logic [31:0] csr_legal(logic [11:0] addr, logic [31:0] value);
    case (addr)
      CSR_MSTATUS:         return value & MSTATUS_MASK;
      CSR_MIE:             return value & MIE_MASK;
      CSR_MTVEC, CSR_MEPC: return {value[31:2], 2'b00};
      default:             return value;
    endcase
  endfunction

  function automatic bit is_key_csr(logic [11:0] addr);
    return addr inside {CSR_MSTATUS, CSR_MIE, CSR_MTVEC, CSR_MSCRATCH, CSR_MEPC, CSR_MCAUSE,
                        CSR_MTVAL};
  endfunction

  function automatic bit is_interrupt_trap(hlsc_tb_commit_t rec);
    return rec.trap && rec.cause[31];
  endfunction

  function automatic bit is_load_class(hlsc_tb_commit_t rec);
    if (rec.trap) return rec.cause == CAUSE_LAF;
    return rec.insn[6:0] == OPC_LOAD;
  endfunction

  // Register value of a counter-CSR read, left out of every compare
  function automatic bit is_counter_read(hlsc_tb_commit_t rec);
    return !rec.trap && rec.insn[6:0] == OPC_SYSTEM && rec.insn[14:12] != 3'b000 &&
           is_counter_csr(rec.insn[31:20]) && rec.insn[11:7] != 5'd0;
  endfunction

  // Fields that differ, empty when two records agree
  function automatic string record_diff(hlsc_tb_commit_t a, hlsc_tb_commit_t b);
    string text;
    text = "";
    if (a.seq != b.seq) text = {text, $sformatf(" seq %h/%h", a.seq, b.seq)};
    if (a.trap != b.trap) text = {text, $sformatf(" trap %b/%b", a.trap, b.trap)};
    if (a.pc != b.pc) text = {text, $sformatf(" pc %h/%h", a.pc, b.pc)};
    if (a.npc != b.npc) text = {text, $sformatf(" npc %h/%h", a.npc, b.npc)};
    if (a.insn != b.insn) text = {text, $sformatf(" insn %h/%h", a.insn, b.insn)};
    if (a.rd_we != b.rd_we || a.rd != b.rd)
      text = {text, $sformatf(" rd %b:%0d/%b:%0d", a.rd_we, a.rd, b.rd_we, b.rd)};
    if (a.rd_val != b.rd_val && !is_counter_read(a))
      text = {text, $sformatf(" rd_val %h/%h", a.rd_val, b.rd_val)};
    if (a.st_we != b.st_we || a.st_addr != b.st_addr || a.st_data != b.st_data ||
        a.st_strb != b.st_strb)
      text = {text, $sformatf(" store %b:%h:%h:%h/%b:%h:%h:%h", a.st_we, a.st_addr, a.st_data,
                              a.st_strb, b.st_we, b.st_addr, b.st_data, b.st_strb)};
    if (a.csr_we != b.csr_we || a.csr_addr != b.csr_addr || a.csr_val != b.csr_val)
      text = {text, $sformatf(" csr %b:%h:%h/%b:%h:%h", a.csr_we, a.csr_addr, a.csr_val,
                              b.csr_we, b.csr_addr, b.csr_val)};
    if (a.cause != b.cause || a.mtval != b.mtval || a.mstatus != b.mstatus)
      text = {text, $sformatf(" trap fields %h:%h:%h/%h:%h:%h", a.cause, a.mtval, a.mstatus,
                              b.cause, b.mtval, b.mstatus)};
    return text;
  endfunction

  function automatic string record_text(hlsc_tb_commit_t rec);
    if (rec.trap)
      return $sformatf("#%h trap pc %h cause %h mtval %h -> %h", rec.seq, rec.pc, rec.cause,
                       rec.mtval, rec.npc);
    return $sformatf("#%h pc %h insn %h rd %0d=%h st %b %h:%h/%h csr %b %h=%h", rec.seq, rec.pc,
                     rec.insn, rec.rd_we ? rec.rd : 5'd0, rec.rd_val, rec.st_we, rec.st_addr,
                     rec.st_data, rec.st_strb, rec.csr_we, rec.csr_addr, rec.csr_val);
  endfunction

  // ARCHITECTURAL STATE
  class hlsc_tb_arch_state;
    logic [XLEN-1:0]  x[32];
    logic [XLEN-1:0]  mstatus;
    logic [XLEN-1:0]  mie;
    logic [XLEN-1:0]  mtvec;
    logic [XLEN-1:0]  mscratch;
    logic [XLEN-1:0]  mepc;
    logic [XLEN-1:0]  mcause;
    logic [XLEN-1:0]  mtval;
    logic [XLEN-1:0]  pc;
    logic [SEQ_W-1:0] next_seq;
    logic             nmi_active;

    function new();
      reset('0);
    endfunction

    function void reset(logic [XLEN-1:0] reset_pc);
      foreach (x[i]) x[i] = '0;
      mstatus    = '0;
      mie        = '0;
      mtvec      = '0;
      mscratch   = '0;
      mepc       = '0;
      mcause     = '0;
      mtval      = '0;
      pc         = reset_pc;
      next_seq   = '0;
      nmi_active = 1'b0;
    endfunction

    function hlsc_tb_arch_state copy();
      hlsc_tb_arch_state other;
      other = new();
      for (int index = 1; index <= SL_LAST; index++)
        void'(other.set(SL_IDX_W'(index), get(SL_IDX_W'(index))));
      return other;
    endfunction

    // Value at a state-load index
    function logic [XLEN-1:0] get(logic [SL_IDX_W-1:0] index);
      if (index >= 1 && index <= 31) return x[index[4:0]];
      case (index)
        SL_MSTATUS:  return mstatus;
        SL_MIE:      return mie;
        SL_MTVEC:    return mtvec;
        SL_MSCRATCH: return mscratch;
        SL_MEPC:     return mepc;
        SL_MCAUSE:   return mcause;
        SL_MTVAL:    return mtval;
        SL_PC:       return pc;
        SL_SEQ:      return {{(XLEN - SEQ_W) {1'b0}}, next_seq};
        SL_NMI_ACT:  return {{(XLEN - 1) {1'b0}}, nmi_active};
        default:     return '0;
      endcase
    endfunction

    // Returns 0 for an index outside the map
    function bit set(logic [SL_IDX_W-1:0] index, logic [XLEN-1:0] value);
      if (index >= 1 && index <= 31) begin
        x[index[4:0]] = value;
        return 1;
      end
      case (index)
        SL_MSTATUS:  mstatus = csr_legal(CSR_MSTATUS, value);
        SL_MIE:      mie = csr_legal(CSR_MIE, value);
        SL_MTVEC:    mtvec = csr_legal(CSR_MTVEC, value);
        SL_MSCRATCH: mscratch = value;
        SL_MEPC:     mepc = csr_legal(CSR_MEPC, value);
        SL_MCAUSE:   mcause = value;
        SL_MTVAL:    mtval = value;
        SL_PC:       pc = value;
        SL_SEQ:      next_seq = value[SEQ_W-1:0];
        SL_NMI_ACT:  nmi_active = value[0];
        default:     return 0;
      endcase
      return 1;
    endfunction

    // A retirement applied as the checkpoint applies a verified record
    function void apply(hlsc_tb_commit_t rec);
      if (rec.trap) begin
        mepc    = rec.pc;
        mcause  = rec.cause;
        mtval   = rec.mtval;
        mstatus = rec.mstatus;
        if (rec.cause == NMI_CAUSE) nmi_active = 1'b1;
      end else begin
        if (rec.rd_we && rec.rd != 5'd0) x[rec.rd] = rec.rd_val;
        if (rec.csr_we && is_key_csr(rec.csr_addr)) write_csr(rec.csr_addr, rec.csr_val);
        if (rec.insn == INSN_MRET) nmi_active = 1'b0;
      end
      pc       = rec.npc;
      next_seq = rec.seq + 1'b1;
    endfunction

    function void write_csr(logic [11:0] addr, logic [XLEN-1:0] value);
      case (addr)
        CSR_MSTATUS:  mstatus = csr_legal(addr, value);
        CSR_MIE:      mie = csr_legal(addr, value);
        CSR_MTVEC:    mtvec = csr_legal(addr, value);
        CSR_MSCRATCH: mscratch = value;
        CSR_MEPC:     mepc = csr_legal(addr, value);
        CSR_MCAUSE:   mcause = value;
        CSR_MTVAL:    mtval = value;
        default:      ;
      endcase
    endfunction

    // Differing state-load indices, empty when equal
    function string diff(hlsc_tb_arch_state other);
      string text;
      text = "";
      for (int index = 1; index <= SL_LAST; index++)
        if (get(SL_IDX_W'(index)) !== other.get(SL_IDX_W'(index)))
          text = {text, $sformatf(" [%0d] %h/%h", index, get(SL_IDX_W'(index)),
                                  other.get(SL_IDX_W'(index)))};
      return text;
    endfunction
  endclass

  // BUS ACCESS OF THE NEXT INSTRUCTION
  typedef enum logic [1:0] {
    ACC_NONE  = 2'd0,
    ACC_LOAD  = 2'd1,
    ACC_STORE = 2'd2
  } hlsc_tb_acc_e;

  typedef struct packed {
    hlsc_tb_acc_e      kind;
    logic [ADDR_W-1:0] addr;
    logic [1:0]        size;     // log2 of the byte count
    logic [XLEN-1:0]   data;     // store bytes in their word lanes
    logic [3:0]        strb;
  } hlsc_tb_access_t;

  // INSTRUCTION-SET SIMULATOR
  // RV32IM with Zicsr in machine mode. Every call that returns a record retires
  // it, so the caller decides the order of boundaries and the bus supplies load data.
  class hlsc_tb_iss;
    hlsc_tb_arch_state st;
    logic [63:0]       cycles;
    logic [63:0]       instret;
    logic [IRQ_W-1:0]  irq;      // interrupt lines seen this cycle
    logic              nmi;
    bit                misaligned_reads;  // a misaligned load is read, and its error is an access fault

    function new();
      st = new();
      reset('0, '0, '0);
    endfunction

    function void reset(logic [XLEN-1:0] reset_pc, logic [63:0] cycle_start,
                        logic [63:0] instret_start);
      st.reset(reset_pc);
      cycles  = cycle_start;
      instret = instret_start;
      irq     = '0;
      nmi     = 1'b0;
    endfunction

    function void tick();
      cycles++;
    endfunction

    // INTERRUPTS
    function logic [XLEN-1:0] mip();
      logic [XLEN-1:0] bits;
      bits = '0;
      for (int line = 0; line < IRQ_W; line++) if (irq[line]) bits[IRQ_CAUSE[line]] = 1'b1;
      return bits;
    endfunction

    function bit nmi_pending();
      return nmi && !st.nmi_active;
    endfunction

    function bit irq_pending();
      return st.mstatus[MSTATUS_MIE_BIT] && (st.mie & mip()) != '0;
    endfunction

    // WFI ends on a line enabled in mie, whatever mstatus.MIE holds, or on the
    // NMI input even while an NMI is in service
    function bit wake_pending();
      return nmi || (st.mie & mip()) != '0;
    endfunction

    function hlsc_tb_commit_t interrupt();
      logic [XLEN-1:0] pending;
      if (nmi_pending()) return trap(st.pc, NMI_CAUSE, '0);
      pending = st.mie & mip();
      foreach (IRQ_PRIORITY[i])
        if (pending[IRQ_CAUSE[IRQ_PRIORITY[i]]])
          return trap(st.pc, {1'b1, 26'd0, IRQ_CAUSE[IRQ_PRIORITY[i]]}, '0);
      tb_error("interrupt taken with none pending");
      return '0;
    endfunction

    // DECODE HELPERS
    function bit fetch(output logic [31:0] insn);
      return image_fetch(st.pc, insn);
    endfunction

    static function logic [31:0] imm_i(logic [31:0] insn);
      return {{20{insn[31]}}, insn[31:20]};
    endfunction

    static function logic [31:0] imm_s(logic [31:0] insn);
      return {{20{insn[31]}}, insn[31:25], insn[11:7]};
    endfunction

    static function logic [31:0] imm_b(logic [31:0] insn);
      return {{19{insn[31]}}, insn[31], insn[7], insn[30:25], insn[11:8], 1'b0};
    endfunction

    static function logic [31:0] imm_j(logic [31:0] insn);
      return {{11{insn[31]}}, insn[31], insn[19:12], insn[20], insn[30:21], 1'b0};
    endfunction

    static function bit misaligned(logic [31:0] addr, logic [1:0] size);
      return (size == 2'd1 && addr[0]) || (size == 2'd2 && addr[1:0] != 2'b00);
    endfunction

    // Bus access the instruction at pc needs, none when it traps instead
    function hlsc_tb_access_t next_access();
      hlsc_tb_access_t access;
      logic [31:0] insn;
      logic [2:0]  funct3;
      logic [31:0] value;
      access = '0;
      if (!fetch(insn)) return access;
      funct3 = insn[14:12];
      if (insn[6:0] == OPC_LOAD && funct3 inside {3'd0, 3'd1, 3'd2, 3'd4, 3'd5}) begin
        access.addr = st.x[insn[19:15]] + imm_i(insn);
        access.size = funct3[1:0];
        if (!misaligned(access.addr, access.size) || misaligned_reads) access.kind = ACC_LOAD;
      end else if (insn[6:0] == OPC_STORE && funct3 inside {3'd0, 3'd1, 3'd2}) begin
        access.addr = st.x[insn[19:15]] + imm_s(insn);
        access.size = funct3[1:0];
        value = st.x[insn[24:20]];
        case (access.size)
          2'd0:    access.strb = 4'b0001 << access.addr[1:0];
          2'd1:    access.strb = 4'b0011 << access.addr[1:0];
          default: access.strb = 4'b1111;
        endcase
        if (access.size == 2'd0) value = {24'd0, value[7:0]};
        if (access.size == 2'd1) value = {16'd0, value[15:0]};
        access.data = value << (8 * access.addr[1:0]);
        if (!misaligned(access.addr, access.size)) access.kind = ACC_STORE;
      end
      return access;
    endfunction

    // READ AHEAD
    // Read of the load `ahead` instructions past pc. It is found only when pc
    // starts a straight run of aligned loads and no load of the run before it
    // writes its base register, so its address is already known.
    function hlsc_tb_access_t load_ahead(int unsigned ahead);
      hlsc_tb_access_t access;
      logic [31:0]     insn;
      logic [31:0]     written;
      access  = '0;
      written = '0;
      for (int unsigned step = 0; step <= ahead; step++) begin
        if (!image_fetch(st.pc + 32'(4 * step), insn)) return '0;
        if (insn[6:0] != OPC_LOAD || !(insn[14:12] inside {3'd0, 3'd1, 3'd2, 3'd4, 3'd5}))
          return '0;
        if (written[insn[19:15]]) return '0;
        if (misaligned_reads && misaligned(st.x[insn[19:15]] + imm_i(insn), insn[13:12]))
          return '0;
        if (insn[11:7] != 5'd0) written[insn[11:7]] = 1'b1;
      end
      access.addr = st.x[insn[19:15]] + imm_i(insn);
      access.size = insn[13:12];
      if (!misaligned(access.addr, access.size)) access.kind = ACC_LOAD;
      return access;
    endfunction

    // TRAP ENTRY
    function hlsc_tb_commit_t trap(logic [31:0] epc, logic [31:0] cause, logic [31:0] tval);
      hlsc_tb_commit_t rec;
      rec           = '0;
      rec.seq       = st.next_seq;
      rec.trap      = 1'b1;
      rec.pc        = epc;
      rec.npc       = {st.mtvec[31:2], 2'b00};
      rec.cause     = cause;
      rec.mtval     = tval;
      rec.mstatus   = '0;
      rec.mstatus[MSTATUS_MPIE_BIT] = st.mstatus[MSTATUS_MIE_BIT];
      st.mepc       = epc;
      st.mcause     = cause;
      st.mtval      = tval;
      st.mstatus    = rec.mstatus;
      if (cause == NMI_CAUSE) st.nmi_active = 1'b1;
      st.pc         = rec.npc;
      st.next_seq++;
      return rec;
    endfunction

    // CSR ACCESS
    function bit csr_read(logic [11:0] addr, output logic [31:0] value);
      value = '0;
      case (addr)
        CSR_MSTATUS:                        value = st.mstatus;
        CSR_MIE:                            value = st.mie;
        CSR_MTVEC:                          value = st.mtvec;
        CSR_MSCRATCH:                       value = st.mscratch;
        CSR_MEPC:                           value = st.mepc;
        CSR_MCAUSE:                         value = st.mcause;
        CSR_MTVAL:                          value = st.mtval;
        CSR_MIP:                            value = mip();
        CSR_MISA:                           value = MISA_VALUE;
        CSR_MVENDORID, CSR_MARCHID,
        CSR_MIMPID, CSR_MHARTID:            value = '0;
        CSR_MCYCLE, CSR_CYCLE, CSR_TIME:    value = cycles[31:0];
        CSR_MCYCLEH, CSR_CYCLEH, CSR_TIMEH: value = cycles[63:32];
        CSR_MINSTRET, CSR_INSTRET:          value = instret[31:0];
        CSR_MINSTRETH, CSR_INSTRETH:        value = instret[63:32];
        default:                            return 0;
      endcase
      return 1;
    endfunction

    // Writes to mip and misa are legal and change nothing, so they report no CSR write
    function bit csr_write(logic [11:0] addr, logic [31:0] value, inout hlsc_tb_commit_t rec);
      if (addr[11:10] == 2'b11) return 0;
      case (addr)
        CSR_MIP, CSR_MISA: return 1;
        CSR_MCYCLE:        cycles[31:0] = value;
        CSR_MCYCLEH:       cycles[63:32] = value;
        CSR_MINSTRET:      instret[31:0] = value;
        CSR_MINSTRETH:     instret[63:32] = value;
        default:           st.write_csr(addr, value);
      endcase
      rec.csr_we   = 1'b1;
      rec.csr_addr = addr;
      rec.csr_val  = is_key_csr(addr) ? csr_legal(addr, value) : value;
      return 1;
    endfunction

    // EXECUTE ONE INSTRUCTION
    // load_word is the addressed 32-bit lane of the read data.
    function hlsc_tb_commit_t execute(logic [31:0] load_word, bit load_error);
      hlsc_tb_commit_t rec;
      logic [31:0] insn;
      logic [4:0]  rd;
      logic [2:0]  funct3;
      logic [6:0]  funct7;
      logic [31:0] src1;
      logic [31:0] src2;
      logic [31:0] result;
      logic [31:0] target;
      logic [31:0] addr;
      logic [31:0] csr_old;
      logic [31:0] csr_new;
      bit          write_rd;
      bit          legal;

      if (!fetch(insn)) return trap(st.pc, EXC_INSN_FAULT, st.pc);
      rd       = insn[11:7];
      funct3   = insn[14:12];
      funct7   = insn[31:25];
      src1     = st.x[insn[19:15]];
      src2     = st.x[insn[24:20]];
      result   = '0;
      write_rd = 1'b0;
      legal    = 1'b1;

      rec      = '0;
      rec.seq  = st.next_seq;
      rec.pc   = st.pc;
      rec.insn = insn;
      rec.npc  = st.pc + 32'd4;

      case (insn[6:0])
        OPC_LUI: begin
          result   = {insn[31:12], 12'd0};
          write_rd = 1'b1;
        end

        OPC_AUIPC: begin
          result   = st.pc + {insn[31:12], 12'd0};
          write_rd = 1'b1;
        end

        OPC_JAL: begin
          target = st.pc + imm_j(insn);
          if (target[1:0] != 2'b00) return trap(st.pc, EXC_INSN_MISALIGNED, target);
          result   = st.pc + 32'd4;
          write_rd = 1'b1;
          rec.npc  = target;
        end

        OPC_JALR: begin
          target = (src1 + imm_i(insn)) & ~32'd1;
          if (funct3 != 3'd0) legal = 1'b0;
          else if (target[1]) return trap(st.pc, EXC_INSN_MISALIGNED, target);
          else begin
            result   = st.pc + 32'd4;
            write_rd = 1'b1;
            rec.npc  = target;
          end
        end

        OPC_BRANCH: begin
          bit taken;
          case (funct3)
            3'd0:    taken = src1 == src2;
            3'd1:    taken = src1 != src2;
            3'd4:    taken = $signed(src1) < $signed(src2);
            3'd5:    taken = $signed(src1) >= $signed(src2);
            3'd6:    taken = src1 < src2;
            3'd7:    taken = src1 >= src2;
            default: begin
              taken = 1'b0;
              legal = 1'b0;
            end
          endcase
          if (legal && taken) begin
            target = st.pc + imm_b(insn);
            if (target[1:0] != 2'b00) return trap(st.pc, EXC_INSN_MISALIGNED, target);
            rec.npc = target;
          end
        end

        OPC_LOAD: begin
          addr = src1 + imm_i(insn);
          if (!(funct3 inside {3'd0, 3'd1, 3'd2, 3'd4, 3'd5})) legal = 1'b0;
          else if (misaligned(addr, funct3[1:0]) && !misaligned_reads)
            return trap(st.pc, EXC_LOAD_MISALIGNED, addr);
          else if (load_error) return trap(st.pc, EXC_LOAD_FAULT, addr);
          else begin
            result = load_word >> (8 * addr[1:0]);
            case (funct3)
              3'd0:    result = {{24{result[7]}}, result[7:0]};
              3'd1:    result = {{16{result[15]}}, result[15:0]};
              3'd4:    result = {24'd0, result[7:0]};
              3'd5:    result = {16'd0, result[15:0]};
              default: ;
            endcase
            write_rd = 1'b1;
          end
        end

        OPC_STORE: begin
          hlsc_tb_access_t access;
          access = next_access();
          if (!(funct3 inside {3'd0, 3'd1, 3'd2})) legal = 1'b0;
          else if (access.kind != ACC_STORE)
            return trap(st.pc, EXC_STORE_MISALIGNED, access.addr);
          else begin
            rec.st_we   = 1'b1;
            rec.st_addr = access.addr;
            rec.st_data = access.data;
            rec.st_strb = access.strb;
          end
        end

        OPC_OPIMM: begin
          write_rd = 1'b1;
          case (funct3)
            3'd0: result = src1 + imm_i(insn);
            3'd2: result = {31'd0, $signed(src1) < $signed(imm_i(insn))};
            3'd3: result = {31'd0, src1 < imm_i(insn)};
            3'd4: result = src1 ^ imm_i(insn);
            3'd6: result = src1 | imm_i(insn);
            3'd7: result = src1 & imm_i(insn);
            3'd1: begin
              if (funct7 != 7'd0) legal = 1'b0;
              result = src1 << insn[24:20];
            end
            default: begin
              if (funct7 == 7'h00) result = src1 >> insn[24:20];
              else if (funct7 == 7'h20) result = $unsigned($signed(src1) >>> insn[24:20]);
              else legal = 1'b0;
            end
          endcase
        end

        OPC_OP: begin
          write_rd = 1'b1;
          if (funct7 == 7'h01) result = muldiv(funct3, src1, src2);
          else if (funct7 == 7'h00 || (funct7 == 7'h20 && funct3 inside {3'd0, 3'd5})) begin
            case (funct3)
              3'd0:    result = funct7[5] ? src1 - src2 : src1 + src2;
              3'd1:    result = src1 << src2[4:0];
              3'd2:    result = {31'd0, $signed(src1) < $signed(src2)};
              3'd3:    result = {31'd0, src1 < src2};
              3'd4:    result = src1 ^ src2;
              3'd5:
                result = funct7[5] ? $unsigned($signed(src1) >>> src2[4:0]) : src1 >> src2[4:0];
              3'd6:    result = src1 | src2;
              default: result = src1 & src2;
            endcase
          end else legal = 1'b0;
        end

        OPC_FENCE: begin
          if (!(funct3 inside {3'd0, 3'd1})) legal = 1'b0;
        end

        OPC_SYSTEM: begin
          if (funct3 == 3'd0) begin
            case (insn)
              INSN_ECALL:  return trap(st.pc, EXC_ECALL_M, '0);
              INSN_EBREAK: return trap(st.pc, EXC_BREAKPOINT, st.pc);
              INSN_WFI:    ;
              INSN_MRET: begin
                csr_new = '0;
                csr_new[MSTATUS_MIE_BIT]  = st.mstatus[MSTATUS_MPIE_BIT];
                csr_new[MSTATUS_MPIE_BIT] = 1'b1;
                st.mstatus    = csr_new;
                st.nmi_active = 1'b0;
                rec.npc       = st.mepc;
                rec.csr_we    = 1'b1;
                rec.csr_addr  = CSR_MSTATUS;
                rec.csr_val   = csr_new;
              end
              default: legal = 1'b0;
            endcase
          end else if (funct3 == 3'd4) legal = 1'b0;
          else begin
            logic [31:0] operand;
            bit          do_write;
            operand  = funct3[2] ? {27'd0, insn[19:15]} : src1;
            do_write = funct3[1:0] == 2'b01 || insn[19:15] != 5'd0;
            if (!csr_read(insn[31:20], csr_old)) legal = 1'b0;
            else begin
              case (funct3[1:0])
                2'b01:   csr_new = operand;
                2'b10:   csr_new = csr_old | operand;
                default: csr_new = csr_old & ~operand;
              endcase
              if (do_write && !csr_write(insn[31:20], csr_new, rec)) legal = 1'b0;
              result   = csr_old;
              write_rd = 1'b1;
            end
          end
        end

        default: legal = 1'b0;
      endcase

      if (!legal) return trap(st.pc, EXC_ILLEGAL, insn);

      if (write_rd && rd != 5'd0) begin
        st.x[rd]   = result;
        rec.rd_we  = 1'b1;
        rec.rd     = rd;
        rec.rd_val = result;
      end
      st.pc = rec.npc;
      st.next_seq++;
      instret++;
      return rec;
    endfunction

    static function logic [31:0] muldiv(logic [2:0] funct3, logic [31:0] a, logic [31:0] b);
      logic signed [63:0] product;
      logic [63:0]        product_u;
      case (funct3)
        3'd0: return a * b;
        3'd1: begin
          product = $signed({{32{a[31]}}, a}) * $signed({{32{b[31]}}, b});
          return product[63:32];
        end
        3'd2: begin
          product = $signed({{32{a[31]}}, a}) * $signed({32'd0, b});
          return product[63:32];
        end
        3'd3: begin
          product_u = {32'd0, a} * {32'd0, b};
          return product_u[63:32];
        end
        3'd4: begin
          if (b == '0) return '1;
          if (a == 32'h8000_0000 && b == '1) return a;
          return $unsigned($signed(a) / $signed(b));
        end
        3'd5: return (b == '0) ? '1 : a / b;
        3'd6: begin
          if (b == '0) return a;
          if (a == 32'h8000_0000 && b == '1) return '0;
          return $unsigned($signed(a) % $signed(b));
        end
        default: return (b == '0) ? a : a % b;
      endcase
    endfunction
  endclass

endpackage
