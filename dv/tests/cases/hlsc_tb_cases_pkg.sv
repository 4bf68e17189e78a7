package hlsc_tb_cases_pkg;

  import hlsc_pkg::*;
  import hlsc_tb_base_pkg::*;
  import hlsc_tb_asm_pkg::*;
  import hlsc_tb_gen_pkg::*;

  localparam int DEV_FIFO_OFFSET   = int'(DEV_FIFO - DEV_BASE);
  localparam int DEV_STATUS_OFFSET = int'(DEV_STATUS - DEV_BASE);
  localparam int DEV_CMD_OFFSET    = int'(DEV_CMD - DEV_BASE);

  localparam reg_e SAVED[16] = '{A0, A1, A2, A3, A4, A5, A6, A7, S4, S5, S6, S7, S8, S9, S10, S11};

  // STORE BURST
  // Sixteen stores in a row, as a register save, repeated at new addresses.
  function automatic hlsc_tb_asm store_burst(int unsigned bursts = 8);
    hlsc_tb_asm prog;
    prog = new();
    emit_vectors(prog);
    emit_init(prog, '0, 1'b0);
    foreach (SAVED[i]) prog.li(SAVED[i], 32'h1000_0001 * (i + 1));
    prog.li(T0, RAM_WINDOW);
    prog.li(S3, bursts);
    prog.label("burst");
    foreach (SAVED[i]) prog.sw(SAVED[i], T0, 4 * i);
    prog.addi(T0, T0, 64);
    prog.addi(A0, A0, 1);
    prog.addi(S3, S3, -1);
    prog.bnez(S3, "burst");
    emit_idle(prog);
    return prog;
  endfunction

  // NMI HANDLER
  // A counting loop with interrupts on, long enough for NMIs to arrive. The
  // handler of the runtime takes them.
  function automatic hlsc_tb_asm nmi_handler(int unsigned iterations = 400);
    hlsc_tb_asm prog;
    prog = new();
    emit_vectors(prog);
    emit_init(prog, ALL_IRQ_MASK, 1'b1);
    prog.li(A0, 0);
    prog.li(S3, iterations);
    prog.label("count");
    prog.addi(A0, A0, 1);
    prog.sw(A0, S0, 0);
    prog.lw(A1, S0, 0);
    prog.add(A2, A2, A1);
    prog.addi(S3, S3, -1);
    prog.bnez(S3, "count");
    emit_idle(prog);
    return prog;
  endfunction

  // WFI SEQUENCE
  // Sleeps with interrupts on (trap on waking), then with mstatus.MIE clear
  // (no trap on waking, the interrupt is taken once MIE is set again).
  function automatic hlsc_tb_asm wfi_sequence(int unsigned rounds = 6);
    hlsc_tb_asm prog;
    prog = new();
    emit_vectors(prog);
    emit_init(prog, ALL_IRQ_MASK, 1'b1);
    prog.li(S3, rounds);
    prog.label("round");
    prog.addi(A0, A0, 1);
    prog.wfi();
    prog.addi(A1, A1, 1);
    prog.csrrci(ZERO, CSR_MSTATUS, 5'd8);
    prog.wfi();
    prog.addi(A2, A2, 1);
    prog.csrrsi(ZERO, CSR_MSTATUS, 5'd8);
    prog.sw(A2, S0, 0);
    prog.addi(S3, S3, -1);
    prog.bnez(S3, "round");
    emit_idle(prog);
    return prog;
  endfunction

  // READ-TO-CLEAR POLL
  // A command write sets status bits, the poll reads them once, and a second
  // read finds them cleared. Then the FIFO is drained by eight pops.
  function automatic hlsc_tb_asm status_poll(int unsigned polls = 64);
    hlsc_tb_asm prog;
    prog = new();
    emit_vectors(prog);
    emit_init(prog, '0, 1'b0);
    prog.li(A2, 32'h5A);
    prog.sw(A2, S1, DEV_CMD_OFFSET);
    prog.li(S3, polls);
    prog.label("poll");
    prog.lw(A0, S1, DEV_STATUS_OFFSET);
    prog.bnez(A0, "seen");
    prog.addi(S3, S3, -1);
    prog.bnez(S3, "poll");
    prog.label("seen");
    prog.sw(A0, S0, 0);
    prog.lw(A1, S1, DEV_STATUS_OFFSET);
    prog.sw(A1, S0, 4);
    for (int pop = 0; pop < 8; pop++) begin
      prog.lw(A3, S1, DEV_FIFO_OFFSET);
      prog.sw(A3, S0, 8 + 4 * pop);
    end
    emit_idle(prog);
    return prog;
  endfunction

  // ERROR POLL
  // Every read of the error window retires as a load-access-fault trap and
  // the handler returns behind it.
  function automatic hlsc_tb_asm error_poll(int unsigned polls = 300);
    hlsc_tb_asm prog;
    prog = new();
    emit_vectors(prog);
    emit_init(prog, '0, 1'b0);
    prog.li(S3, polls);
    prog.label("poll");
    prog.lw(A0, S2, 0);
    prog.addi(S3, S3, -1);
    prog.bnez(S3, "poll");
    emit_idle(prog);
    return prog;
  endfunction

  // ISA CHECK
  // Results against values worked out by hand. The number of the first
  // failing check, or ISA_PASS, is stored at ISA_RESULT.
  localparam logic [31:0] ISA_RESULT = RAM_BASE + 32'h100;
  localparam logic [31:0] ISA_PASS   = 32'h600D_600D;

  function automatic void isa_expect(hlsc_tb_asm prog, int unsigned number, logic [31:0] expected);
    prog.li(S4, number);
    prog.li(A3, expected);
    prog.bne(A2, A3, "fail");
  endfunction

  function automatic void isa_rr(hlsc_tb_asm prog, int unsigned number, logic [31:0] first,
                                 logic [31:0] second, logic [6:0] funct7, logic [2:0] funct3,
                                 logic [31:0] expected);
    prog.li(A0, first);
    prog.li(A1, second);
    prog.word(enc_r(funct7, A1, A0, funct3, A2, 7'b0110011));
    isa_expect(prog, number, expected);
  endfunction

  function automatic hlsc_tb_asm isa_check();
    hlsc_tb_asm prog;
    prog = new();
    emit_vectors(prog);
    emit_init(prog, '0, 1'b0);

    // Register-register
    isa_rr(prog, 1, 32'h7FFF_FFFF, 32'h1, 7'h00, 3'd0, 32'h8000_0000);
    isa_rr(prog, 2, 32'h0, 32'h1, 7'h20, 3'd0, 32'hFFFF_FFFF);
    isa_rr(prog, 3, 32'h1, 32'd63, 7'h00, 3'd1, 32'h8000_0000);
    isa_rr(prog, 4, 32'hFFFF_FFFF, 32'h1, 7'h00, 3'd2, 32'h1);
    isa_rr(prog, 5, 32'hFFFF_FFFF, 32'h1, 7'h00, 3'd3, 32'h0);
    isa_rr(prog, 6, 32'hF0F0_F0F0, 32'h0FF0_0FF0, 7'h00, 3'd4, 32'hFF00_FF00);
    isa_rr(prog, 7, 32'h8000_0000, 32'd4, 7'h00, 3'd5, 32'h0800_0000);
    isa_rr(prog, 8, 32'h8000_0000, 32'd4, 7'h20, 3'd5, 32'hF800_0000);
    isa_rr(prog, 9, 32'hF0F0_F0F0, 32'h0FF0_0FF0, 7'h00, 3'd6, 32'hFFF0_FFF0);
    isa_rr(prog, 10, 32'hF0F0_F0F0, 32'h0FF0_0FF0, 7'h00, 3'd7, 32'h00F0_00F0);

    // Multiply and divide
    isa_rr(prog, 11, 32'd7, 32'hFFFF_FFFD, 7'h01, 3'd0, 32'hFFFF_FFEB);
    isa_rr(prog, 12, 32'h8000_0000, 32'h8000_0000, 7'h01, 3'd1, 32'h4000_0000);
    isa_rr(prog, 13, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 7'h01, 3'd2, 32'hFFFF_FFFF);
    isa_rr(prog, 14, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 7'h01, 3'd3, 32'hFFFF_FFFE);
    isa_rr(prog, 15, 32'hFFFF_FFF9, 32'd2, 7'h01, 3'd4, 32'hFFFF_FFFD);
    isa_rr(prog, 16, 32'hFFFF_FFF9, 32'd2, 7'h01, 3'd5, 32'h7FFF_FFFC);
    isa_rr(prog, 17, 32'hFFFF_FFF9, 32'd2, 7'h01, 3'd6, 32'hFFFF_FFFF);
    isa_rr(prog, 18, 32'hFFFF_FFF9, 32'd2, 7'h01, 3'd7, 32'h1);
    isa_rr(prog, 19, 32'd5, 32'd0, 7'h01, 3'd4, 32'hFFFF_FFFF);
    isa_rr(prog, 20, 32'd5, 32'd0, 7'h01, 3'd7, 32'd5);
    isa_rr(prog, 21, 32'h8000_0000, 32'hFFFF_FFFF, 7'h01, 3'd4, 32'h8000_0000);
    isa_rr(prog, 22, 32'h8000_0000, 32'hFFFF_FFFF, 7'h01, 3'd6, 32'h0);

    // Immediates
    prog.li(A0, 5);
    prog.addi(A2, A0, -6);
    isa_expect(prog, 30, 32'hFFFF_FFFF);
    prog.sltiu(A2, A0, -6);
    isa_expect(prog, 31, 32'h1);
    prog.slti(A2, A0, -6);
    isa_expect(prog, 32, 32'h0);
    prog.li(A0, 32'hF0F0_F0F0);
    prog.andi(A2, A0, 255);
    isa_expect(prog, 33, 32'h0000_00F0);
    prog.xori(A2, A0, -1);
    isa_expect(prog, 34, 32'h0F0F_0F0F);
    prog.srai(A2, A0, 31);
    isa_expect(prog, 35, 32'hFFFF_FFFF);
    prog.srli(A2, A0, 28);
    isa_expect(prog, 36, 32'h0000_000F);
    prog.slli(A2, A0, 4);
    isa_expect(prog, 37, 32'h0F0F_0F00);
    prog.lui(A2, 32'h1234_5000);
    isa_expect(prog, 38, 32'h1234_5000);
    prog.label("isa_auipc");
    prog.auipc(A2, 32'h0000_1000);
    prog.la(A3, "isa_auipc");
    prog.sub(A2, A2, A3);
    isa_expect(prog, 39, 32'h0000_1000);

    // Loads and stores
    prog.li(A0, 32'h8081_82F3);
    prog.sw(A0, S0, 0);
    prog.lb(A2, S0, 0);
    isa_expect(prog, 40, 32'hFFFF_FFF3);
    prog.lbu(A2, S0, 0);
    isa_expect(prog, 41, 32'h0000_00F3);
    prog.lh(A2, S0, 0);
    isa_expect(prog, 42, 32'hFFFF_82F3);
    prog.lhu(A2, S0, 2);
    isa_expect(prog, 43, 32'h0000_8081);
    prog.lb(A2, S0, 3);
    isa_expect(prog, 44, 32'hFFFF_FF80);
    prog.li(A0, 32'h55);
    prog.sb(A0, S0, 1);
    prog.lw(A2, S0, 0);
    isa_expect(prog, 45, 32'h8081_55F3);
    prog.li(A0, 32'h1234);
    prog.sh(A0, S0, 2);
    prog.lw(A2, S0, 0);
    isa_expect(prog, 46, 32'h1234_55F3);
    prog.li(A0, 32'hCAFE_0004);
    prog.sw(A0, S0, 4);
    prog.lw(A2, S0, 4);
    isa_expect(prog, 47, 32'hCAFE_0004);

    // Branches and jumps
    prog.li(S4, 50);
    prog.li(A0, 32'hFFFF_FFFF);
    prog.li(A1, 1);
    prog.bge(A0, A1, "fail");
    prog.bltu(A0, A1, "fail");
    prog.beq(A0, A1, "fail");
    prog.blt(A0, A1, "isa_taken");
    prog.j("fail");
    prog.label("isa_taken");
    prog.bgeu(A1, A0, "fail");
    prog.bne(A0, A0, "fail");
    prog.li(S4, 51);
    prog.jal(RA, "isa_target");
    prog.label("isa_return");
    prog.j("isa_jumped");
    prog.label("isa_target");
    prog.la(A3, "isa_return");
    prog.bne(RA, A3, "fail");
    prog.jalr(T0, RA, 0);
    prog.label("isa_jumped");

    // CSRs
    prog.li(A0, 32'h1235);
    prog.csrw(CSR_MEPC, A0);
    prog.csrr(A2, CSR_MEPC);
    isa_expect(prog, 60, 32'h1234);
    prog.li(A0, 32'hFFFF_FFFF);
    prog.csrrs(A2, CSR_MIE, A0);
    isa_expect(prog, 61, 32'h0);
    prog.csrrc(A2, CSR_MIE, A0);
    isa_expect(prog, 62, 32'h0003_0888);
    prog.csrr(A2, CSR_MIE);
    isa_expect(prog, 63, 32'h0);
    prog.csrr(A2, 12'h301);
    isa_expect(prog, 64, 32'h4000_1100);
    prog.csrrsi(A2, CSR_MSTATUS, 5'd31);
    isa_expect(prog, 65, 32'h0000_0000);
    prog.csrrci(A2, CSR_MSTATUS, 5'd8);
    isa_expect(prog, 66, 32'h0000_0008);
    prog.csrr(A2, CSR_MSTATUS);
    isa_expect(prog, 67, 32'h0000_0000);

    // Traps, seen through what the handler leaves behind
    prog.li(T3, TRAP_COUNT);
    prog.lw(T4, T3, 0);
    prog.ecall();
    prog.csrr(A2, CSR_MCAUSE);
    isa_expect(prog, 70, 32'd11);
    prog.lw(A2, T3, 0);
    prog.sub(A2, A2, T4);
    isa_expect(prog, 71, 32'd1);
    prog.lw(A0, S0, 1);
    prog.csrr(A2, CSR_MCAUSE);
    isa_expect(prog, 72, 32'd4);
    prog.csrr(A2, CSR_MTVAL);
    isa_expect(prog, 73, RAM_WINDOW + 1);
    prog.word(32'h0000_0000);
    prog.csrr(A2, CSR_MCAUSE);
    isa_expect(prog, 74, 32'd2);
    prog.lw(A0, S2, 8);
    prog.csrr(A2, CSR_MCAUSE);
    isa_expect(prog, 75, 32'd5);
    prog.csrr(A2, CSR_MTVAL);
    isa_expect(prog, 76, ERR_BASE + 8);
    prog.sh(A0, S0, 3);
    prog.csrr(A2, CSR_MCAUSE);
    isa_expect(prog, 77, 32'd6);
    prog.lw(A2, T3, 0);
    prog.sub(A2, A2, T4);
    isa_expect(prog, 78, 32'd5);

    prog.li(S4, ISA_PASS);
    prog.label("fail");
    prog.li(A0, ISA_RESULT);
    prog.sw(S4, A0, 0);
    emit_idle(prog);
    return prog;
  endfunction

  // Program of a directed case by name, null for an unknown name
  function automatic hlsc_tb_asm build_case(string name);
    case (name)
      "store_burst":  return store_burst();
      "nmi_handler":  return nmi_handler();
      "wfi_sequence": return wfi_sequence();
      "status_poll":  return status_poll();
      "error_poll":   return error_poll();
      "isa_check":    return isa_check();
      default:        return null;
    endcase
  endfunction

endpackage
