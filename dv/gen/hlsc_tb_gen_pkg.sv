package hlsc_tb_gen_pkg;

  import hlsc_pkg::*;
  import hlsc_tb_base_pkg::*;
  import hlsc_tb_asm_pkg::*;

  // PROGRAM LAYOUT
  localparam logic [31:0] TRAP_VECTOR   = IMAGE_BASE + 32'h100;
  localparam logic [31:0] RAM_WINDOW    = RAM_BASE + 32'h0800;  // s0, reaches RAM_BASE .. +0xFFF
  localparam logic [31:0] STREAM_WINDOW = RAM_BASE + 32'h2800;  // s0 of the throughput program
  localparam logic [31:0] TRAP_COUNT    = RAM_BASE + 32'hD000;  // traps taken
  localparam logic [31:0] USER_STACK    = RAM_BASE + 32'hE000;
  localparam logic [31:0] HANDLER_STACK = RAM_BASE + 32'hF000;
  localparam logic [31:0] ALL_IRQ_MASK  = 32'h0003_0888;

  // Register roles. Every program keeps s0 on the RAM window, s1 on the
  // devices, s2 on the error window and s3 as loop counter. The trap handler
  // works in t0..t2 and restores them.
  localparam reg_e RANDOM_REGS[21] = '{GP, TP, T0, T1, T2, A0, A1, A2, A3, A4, A5, A6, A7, S4, S5,
                                       S6, S7, S8, S9, S10, S11};
  // A counter read lands in a register the handler never saves, because the
  // value differs between the cores and must not reach compared memory.
  localparam reg_e COUNTER_REGS[8] = '{A0, A1, A2, A3, S4, S5, T3, T4};
  localparam reg_e STREAM_REGS[12] = '{A0, A1, A2, A3, A4, A5, A6, A7, T3, T4, T5, T6};

  localparam logic [11:0] COUNTER_CSRS[10] = '{12'hC00, 12'hC01, 12'hC02, 12'hC80, 12'hC81,
                                               12'hC82, 12'hB00, 12'hB02, 12'hB80, 12'hB82};
  localparam logic [11:0] READ_CSRS[8] = '{CSR_MSTATUS, CSR_MIE, CSR_MTVEC, CSR_MEPC, CSR_MCAUSE,
                                           CSR_MTVAL, 12'h301, 12'hF14};

  // RUNTIME SHARED BY ALL PROGRAMS
  // Reset jumps to init. The trap handler saves t0..t2 on its own stack (sp
  // swapped with mscratch), counts the trap in RAM, writes mcause of an
  // interrupt or NMI to the device command register as acknowledge, and
  // returns behind a faulting instruction. An NMI taken inside the handler
  // overwrites the mepc it is about to return to, so the program then loops
  // in the handler. Testbenches raise NMIs only outside [trap, trap_end) and
  // while no load of the core is out, because that load can fault.
  function automatic void emit_vectors(hlsc_tb_asm prog);
    prog.org(IMAGE_BASE);
    prog.j("init");
    prog.org(TRAP_VECTOR);
    prog.label("trap");
    prog.csrrw(SP, CSR_MSCRATCH, SP);
    prog.addi(SP, SP, -16);
    prog.sw(T0, SP, 0);
    prog.sw(T1, SP, 4);
    prog.sw(T2, SP, 8);
    prog.csrr(T0, CSR_MEPC);
    prog.csrr(T1, CSR_MCAUSE);
    prog.blt(T1, ZERO, "trap_interrupt");
    prog.addi(T0, T0, 4);
    prog.j("trap_count");

    prog.label("trap_interrupt");
    prog.li(T2, DEV_BASE);
    prog.sw(T1, T2, int'(DEV_CMD - DEV_BASE));

    prog.label("trap_count");
    prog.sw(T0, SP, 12);
    prog.li(T2, TRAP_COUNT);
    prog.lw(T1, T2, 0);
    prog.addi(T1, T1, 1);
    prog.sw(T1, T2, 0);
    prog.lw(T0, SP, 12);
    prog.csrw(CSR_MEPC, T0);
    prog.lw(T2, SP, 8);
    prog.lw(T1, SP, 4);
    prog.lw(T0, SP, 0);
    prog.addi(SP, SP, 16);
    prog.csrrw(SP, CSR_MSCRATCH, SP);
    prog.mret();
    prog.label("trap_end");
  endfunction

  function automatic void emit_init(hlsc_tb_asm prog, logic [31:0] mie_mask, bit irq_enable);
    prog.label("init");
    prog.li(SP, USER_STACK);
    prog.li(T0, HANDLER_STACK);
    prog.csrw(CSR_MSCRATCH, T0);
    prog.la(T0, "trap");
    prog.csrw(CSR_MTVEC, T0);
    prog.li(S0, RAM_WINDOW);
    prog.li(S1, DEV_BASE);
    prog.li(S2, ERR_BASE);
    prog.li(T0, mie_mask);
    prog.csrw(CSR_MIE, T0);
    if (irq_enable) prog.csrrsi(ZERO, CSR_MSTATUS, 5'd8);
  endfunction

  function automatic void emit_idle(hlsc_tb_asm prog);
    prog.label("idle");
    prog.j("idle");
  endfunction

  // RANDOM PROGRAM GENERATOR
  typedef enum int unsigned {
    GEN_ALU,
    GEN_MULDIV,
    GEN_BRANCH,
    GEN_LOOP,
    GEN_CALL,
    GEN_LOAD_RAM,
    GEN_STORE_RAM,
    GEN_LOAD_DEV,
    GEN_STORE_DEV,
    GEN_LOAD_ERR,
    GEN_STORE_ERR,
    GEN_CSR,
    GEN_COUNTER,
    GEN_ECALL,
    GEN_WFI,
    GEN_MISALIGNED,
    GEN_ILLEGAL,
    GEN_LOAD_RUN,  // straight run of RAM loads, which a core can read ahead
    GEN_KINDS
  } gen_kind_e;

  typedef enum int unsigned {
    PLACE_EVERY_FOURTH,
    PLACE_RANDOM,
    PLACE_BURSTY
  } store_place_e;

  class hlsc_tb_prog_gen;
    // Knobs. A WFI needs an enabled interrupt from the testbench to end, and a
    // store to the error window raises the bus-error line, so both are rare.
    int unsigned seed;
    int unsigned length = 2000;                  // instructions in the main body
    int unsigned weight[GEN_KINDS];
    int unsigned functions = 3;                  // leaf functions to call
    logic [31:0] mie_mask = ALL_IRQ_MASK;
    bit          irq_enable = 1'b1;
    int unsigned ram_span = 4096;                // bytes of RAM around s0 that loads and stores reach

    hlsc_tb_asm  prog;
    local hlsc_tb_rng rng;
    local int unsigned loops;
    local int unsigned skips;

    function new(int unsigned seed = 1);
      this.seed = seed;
      rng       = new(seed);
      weight[GEN_ALU]        = 30;
      weight[GEN_MULDIV]     = 4;
      weight[GEN_BRANCH]     = 6;
      weight[GEN_LOOP]       = 3;
      weight[GEN_CALL]       = 2;
      weight[GEN_LOAD_RAM]   = 10;
      weight[GEN_STORE_RAM]  = 10;
      weight[GEN_LOAD_DEV]   = 2;
      weight[GEN_STORE_DEV]  = 2;
      weight[GEN_LOAD_ERR]   = 1;
      weight[GEN_STORE_ERR]  = 0;
      weight[GEN_CSR]        = 3;
      weight[GEN_COUNTER]    = 2;
      weight[GEN_ECALL]      = 1;
      weight[GEN_WFI]        = 1;
      weight[GEN_MISALIGNED] = 1;
      weight[GEN_ILLEGAL]    = 1;
      weight[GEN_LOAD_RUN]   = 0;
    endfunction

    function logic [31:0] idle_pc();
      return prog.addr_of("idle");
    endfunction

    // Handler code lies in [trap_pc, trap_end_pc)
    function logic [31:0] trap_pc();
      return prog.addr_of("trap");
    endfunction

    function logic [31:0] trap_end_pc();
      return prog.addr_of("trap_end");
    endfunction

    function void load();
      image_clear();
      prog.load();
    endfunction

    // RANDOM PROGRAM
    function void random_program();
      int unsigned weights[];
      int unsigned body_start;
      rng.reseed(seed);
      prog  = new();
      loops = 0;
      skips = 0;
      emit_vectors(prog);
      emit_init(prog, mie_mask, irq_enable);
      foreach (RANDOM_REGS[i]) prog.li(RANDOM_REGS[i], rng.next());

      weights = new[GEN_KINDS];
      foreach (weight[i]) weights[i] = weight[i];
      if (functions == 0) weights[GEN_CALL] = 0;
      if (!irq_enable) weights[GEN_WFI] = 0;
      body_start = prog.words.size();
      while (prog.words.size() - body_start < length) emit_item(gen_kind_e'(rng.pick(weights)));

      emit_idle(prog);
      for (int unsigned index = 0; index < functions; index++) begin
        prog.label($sformatf("function%0d", index));
        repeat (rng.range(1, 5)) alu();
        prog.ret();
      end
    endfunction

    local function reg_e any_reg();
      return reg_e'(rng.below(32));
    endfunction

    local function reg_e random_reg();
      return RANDOM_REGS[rng.below($size(RANDOM_REGS))];
    endfunction

    local function void emit_item(gen_kind_e kind);
      case (kind)
        GEN_ALU:        alu();
        GEN_MULDIV:     prog.muldiv(3'(rng.below(8)), random_reg(), any_reg(), any_reg());
        GEN_BRANCH:     forward_branch();
        GEN_LOOP:       bounded_loop();
        GEN_CALL:       prog.call($sformatf("function%0d", rng.below(functions)));
        GEN_LOAD_RAM:   ram_load(1'b0);
        GEN_STORE_RAM:  ram_store(1'b0);
        GEN_LOAD_DEV:   prog.lw(random_reg(), S1, rng.chance(50) ? int'(DEV_FIFO - DEV_BASE) :
                                                                  int'(DEV_STATUS - DEV_BASE));
        GEN_STORE_DEV:  prog.sw(random_reg(), S1, int'(DEV_CMD - DEV_BASE));
        GEN_LOAD_ERR:   prog.lw(random_reg(), S2, int'(4 * rng.below(64)));
        GEN_STORE_ERR:  prog.sw(random_reg(), S2, int'(4 * rng.below(64)));
        GEN_CSR:        csr_access();
        GEN_COUNTER:    counter_read();
        GEN_ECALL:      if (rng.chance(80)) prog.ecall(); else prog.ebreak();
        GEN_WFI:        wait_for_interrupt();
        GEN_MISALIGNED: if (rng.chance(50)) ram_load(1'b1); else ram_store(1'b1);
        GEN_ILLEGAL:    illegal();
        GEN_LOAD_RUN:   load_run();
        default:        alu();
      endcase
    endfunction

    local function void alu();
      reg_e rd;
      reg_e rs1;
      reg_e rs2;
      int   imm;
      rd  = random_reg();
      rs1 = any_reg();
      rs2 = any_reg();
      imm = int'(rng.below(4096)) - 2048;
      case (rng.below(20))
        0:  prog.add(rd, rs1, rs2);
        1:  prog.sub(rd, rs1, rs2);
        2:  prog.sll(rd, rs1, rs2);
        3:  prog.slt(rd, rs1, rs2);
        4:  prog.sltu(rd, rs1, rs2);
        5:  prog.xor_(rd, rs1, rs2);
        6:  prog.srl(rd, rs1, rs2);
        7:  prog.sra(rd, rs1, rs2);
        8:  prog.or_(rd, rs1, rs2);
        9:  prog.and_(rd, rs1, rs2);
        10: prog.addi(rd, rs1, imm);
        11: prog.slti(rd, rs1, imm);
        12: prog.sltiu(rd, rs1, imm);
        13: prog.xori(rd, rs1, imm);
        14: prog.ori(rd, rs1, imm);
        15: prog.andi(rd, rs1, imm);
        16: prog.slli(rd, rs1, rng.below(32));
        17: prog.srli(rd, rs1, rng.below(32));
        18: prog.srai(rd, rs1, rng.below(32));
        default: if (rng.chance(50)) prog.lui(rd, rng.next()); else prog.auipc(rd, rng.next());
      endcase
    endfunction

    local function void forward_branch();
      string target;
      target = $sformatf("skip%0d", skips++);
      prog.branch(3'(rng.pick('{1, 1, 0, 0, 1, 1, 1, 1})), any_reg(), any_reg(), target);
      repeat (rng.range(1, 4)) alu();
      prog.label(target);
    endfunction

    // Loop bodies stay free of traps and of the loop counter
    local function void bounded_loop();
      string target;
      target = $sformatf("loop%0d", loops++);
      prog.li(S3, rng.range(2, 8));
      prog.label(target);
      repeat (rng.range(2, 6)) begin
        case (rng.below(4))
          0:       ram_load(1'b0);
          1:       ram_store(1'b0);
          default: alu();
        endcase
      end
      prog.addi(S3, S3, -1);
      prog.bnez(S3, target);
    endfunction

    local function void ram_load(bit misaligned);
      int unsigned funct3;
      int          offset;
      funct3 = rng.pick('{1, 1, 3, 0, 1, 1});
      offset = int'(rng.below(ram_span)) - int'(ram_span / 2);
      offset = offset & ~((1 << funct3[1:0]) - 1);
      if (misaligned) begin
        funct3 = rng.chance(50) ? 1 : 2;
        offset = (offset & ~3) + 1;
      end
      prog.load_op(3'(funct3), random_reg(), S0, offset);
    endfunction

    // Two to eight aligned loads off s0 into distinct registers
    local function void load_run();
      int unsigned first;
      int unsigned count;
      first = rng.below($size(RANDOM_REGS));
      count = rng.range(2, 8);
      for (int unsigned index = 0; index < count; index++) begin
        int unsigned funct3;
        int          offset;
        funct3 = rng.pick('{1, 1, 3, 0, 1, 1});
        offset = int'(rng.below(ram_span)) - int'(ram_span / 2);
        offset = offset & ~((1 << funct3[1:0]) - 1);
        prog.load_op(3'(funct3), RANDOM_REGS[(first + index) % $size(RANDOM_REGS)], S0, offset);
      end
    endfunction

    local function void ram_store(bit misaligned);
      int unsigned size;
      int          offset;
      size   = rng.pick('{1, 1, 3});
      offset = int'(rng.below(ram_span)) - int'(ram_span / 2);
      offset = offset & ~((1 << size) - 1);
      if (misaligned) begin
        size   = rng.chance(50) ? 1 : 2;
        offset = (offset & ~3) + 3;
      end
      prog.store_op(3'(size), any_reg(), S0, offset);
    endfunction

    local function void csr_access();
      case (rng.below(5))
        0, 1: prog.csrr(random_reg(), READ_CSRS[rng.below($size(READ_CSRS))]);
        2: begin
          case (rng.below(3))
            0:       prog.csrw(CSR_MEPC, any_reg());
            1:       prog.csrw(CSR_MCAUSE, any_reg());
            default: prog.csrw(CSR_MTVAL, any_reg());
          endcase
        end
        3: begin
          reg_e temp;
          temp = random_reg();
          prog.li(temp, mie_mask & rng.next());
          if (rng.chance(50)) prog.csrrs(random_reg(), CSR_MIE, temp);
          else prog.csrrc(random_reg(), CSR_MIE, temp);
        end
        default: begin
          if (irq_enable) begin
            prog.csrrci(ZERO, CSR_MSTATUS, 5'd8);
            repeat (rng.range(1, 4)) alu();
            prog.csrrsi(ZERO, CSR_MSTATUS, 5'd8);
          end else prog.csrr(random_reg(), CSR_MSTATUS);
        end
      endcase
    endfunction

    local function void counter_read();
      reg_e rd;
      rd = COUNTER_REGS[rng.below($size(COUNTER_REGS))];
      prog.csrr(rd, COUNTER_CSRS[rng.below($size(COUNTER_CSRS))]);
      prog.addi(rd, ZERO, int'(rng.below(2048)));
    endfunction

    // Either sleeps with interrupts on and traps on waking, or sleeps with
    // mstatus.MIE clear, wakes without a trap, and takes the interrupt after.
    local function void wait_for_interrupt();
      reg_e temp;
      temp = random_reg();
      prog.li(temp, mie_mask);
      prog.csrs(CSR_MIE, temp);
      if (rng.chance(50)) prog.wfi();
      else begin
        prog.csrrci(ZERO, CSR_MSTATUS, 5'd8);
        prog.wfi();
        prog.csrrsi(ZERO, CSR_MSTATUS, 5'd8);
      end
    endfunction

    local function void illegal();
      case (rng.below(3))
        0:       prog.word(32'hFFFF_FFFF);
        1:       prog.word(32'h0000_0000);
        default: prog.csrr(random_reg(), 12'h7C0);
      endcase
    endfunction

    // THROUGHPUT PROGRAM
    // Straight-line ALU code in a loop of block instructions, the last two
    // counting the loop. Exactly block/4 of them are stores, placed every
    // fourth, at random, or in bursts of burst stores followed by 3*burst ALU
    // operations.
    function void throughput_program(store_place_e place, int unsigned iterations,
                                     int unsigned block = 256, int unsigned burst = 16);
      bit          is_store[];
      int unsigned stores;
      int unsigned placed;
      int unsigned stream;
      rng.reseed(seed);
      if (block < 8 || block % 4 != 0) $fatal(1, "throughput block of %0d instructions", block);
      if (place == PLACE_BURSTY && (burst < 2 || block % (4 * burst) != 0))
        $fatal(1, "bursts of %0d do not tile a block of %0d", burst, block);

      is_store = new[block];
      stores   = block / 4;
      case (place)
        PLACE_EVERY_FOURTH: foreach (is_store[i]) is_store[i] = i % 4 == 2;
        PLACE_BURSTY:       foreach (is_store[i]) is_store[i] = i % (4 * burst) < burst;
        default: begin
          placed = 0;
          while (placed < stores) begin
            int unsigned index;
            index = rng.below(block - 4);
            if (!is_store[index]) begin
              is_store[index] = 1'b1;
              placed++;
            end
          end
        end
      endcase

      prog = new();
      emit_vectors(prog);
      emit_init(prog, '0, 1'b0);
      foreach (STREAM_REGS[i]) prog.li(STREAM_REGS[i], rng.next());
      prog.li(S0, STREAM_WINDOW);
      prog.li(S3, iterations);
      prog.label("stream");
      stream = 0;
      for (int unsigned index = 0; index < block; index++) begin
        if (index == block - 1) prog.bnez(S3, "stream");
        else if (index == block - 4) prog.addi(S3, S3, -1);
        else if (is_store[index]) begin
          prog.sw(STREAM_REGS[rng.below($size(STREAM_REGS))], S0, int'(4 * (stream % 1024)) - 2048);
          stream++;
        end else stream_alu();
      end
      emit_idle(prog);
    endfunction

    local function void stream_alu();
      reg_e rd;
      reg_e rs1;
      reg_e rs2;
      rd  = STREAM_REGS[rng.below($size(STREAM_REGS))];
      rs1 = STREAM_REGS[rng.below($size(STREAM_REGS))];
      rs2 = STREAM_REGS[rng.below($size(STREAM_REGS))];
      case (rng.below(6))
        0:       prog.add(rd, rs1, rs2);
        1:       prog.sub(rd, rs1, rs2);
        2:       prog.xor_(rd, rs1, rs2);
        3:       prog.or_(rd, rs1, rs2);
        4:       prog.slli(rd, rs1, rng.below(32));
        default: prog.addi(rd, rs1, int'(rng.below(4096)) - 2048);
      endcase
    endfunction
  endclass

endpackage
