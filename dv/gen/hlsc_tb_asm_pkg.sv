package hlsc_tb_asm_pkg;

  import hlsc_tb_base_pkg::*;

  // REGISTER NAMES
  typedef enum logic [4:0] {
    ZERO = 5'd0,
    RA   = 5'd1,
    SP   = 5'd2,
    GP   = 5'd3,
    TP   = 5'd4,
    T0   = 5'd5,
    T1   = 5'd6,
    T2   = 5'd7,
    S0   = 5'd8,
    S1   = 5'd9,
    A0   = 5'd10,
    A1   = 5'd11,
    A2   = 5'd12,
    A3   = 5'd13,
    A4   = 5'd14,
    A5   = 5'd15,
    A6   = 5'd16,
    A7   = 5'd17,
    S2   = 5'd18,
    S3   = 5'd19,
    S4   = 5'd20,
    S5   = 5'd21,
    S6   = 5'd22,
    S7   = 5'd23,
    S8   = 5'd24,
    S9   = 5'd25,
    S10  = 5'd26,
    S11  = 5'd27,
    T3   = 5'd28,
    T4   = 5'd29,
    T5   = 5'd30,
    T6   = 5'd31
  } reg_e;

  // INSTRUCTION FORMATS
  function automatic logic [31:0] enc_r(logic [6:0] funct7, reg_e rs2, reg_e rs1,
                                        logic [2:0] funct3, reg_e rd, logic [6:0] opcode);
    return {funct7, rs2, rs1, funct3, rd, opcode};
  endfunction

  function automatic logic [31:0] enc_i(logic [31:0] imm, reg_e rs1, logic [2:0] funct3,
                                        reg_e rd, logic [6:0] opcode);
    return {imm[11:0], rs1, funct3, rd, opcode};
  endfunction

  function automatic logic [31:0] enc_s(logic [31:0] imm, reg_e rs2, reg_e rs1,
                                        logic [2:0] funct3, logic [6:0] opcode);
    return {imm[11:5], rs2, rs1, funct3, imm[4:0], opcode};
  endfunction

  function automatic logic [31:0] enc_b(logic [31:0] offset, reg_e rs2, reg_e rs1,
                                        logic [2:0] funct3);
    return {offset[12], offset[10:5], rs2, rs1, funct3, offset[4:1], offset[11], 7'b1100011};
  endfunction

  function automatic logic [31:0] enc_u(logic [31:0] imm, reg_e rd, logic [6:0] opcode);
    return {imm[31:12], rd, opcode};
  endfunction

  function automatic logic [31:0] enc_j(logic [31:0] offset, reg_e rd);
    return {offset[20], offset[10:1], offset[11], offset[19:12], rd, 7'b1101111};
  endfunction

  function automatic logic [31:0] enc_csr(logic [11:0] csr, logic [4:0] source, logic [2:0] funct3,
                                          reg_e rd);
    return {csr, source, funct3, rd, 7'b1110011};
  endfunction

  // Upper part of a constant whose lower 12 bits are added as a signed value
  function automatic logic [31:0] hi20(logic [31:0] value);
    return (value + 32'h800) & 32'hFFFF_F000;
  endfunction

  function automatic logic [31:0] lo12(logic [31:0] value);
    return {{20{value[11]}}, value[11:0]};
  endfunction

  // PROGRAM BUILDER
  // Instructions are placed from address base on. A branch or jump to a label
  // not yet placed is patched by link().
  typedef enum logic [1:0] {
    FIX_BRANCH,
    FIX_JAL,
    FIX_HI,
    FIX_LO
  } fix_e;

  typedef struct {
    int unsigned index;
    string       label;
    fix_e        kind;
  } fixup_t;

  class hlsc_tb_asm;
    logic [31:0]  base;
    logic [31:0]  words[$];
    logic [31:0]  labels[string];
    local fixup_t fixups[$];

    function new(logic [31:0] base = IMAGE_BASE);
      this.base = base;
    endfunction

    function logic [31:0] here();
      return base + 32'(4 * words.size());
    endfunction

    function void label(string name);
      if (labels.exists(name)) tb_error($sformatf("label %s placed twice", name));
      labels[name] = here();
    endfunction

    function logic [31:0] addr_of(string name);
      if (!labels.exists(name)) $fatal(1, "no label %s", name);
      return labels[name];
    endfunction

    function void word(logic [31:0] value);
      words.push_back(value);
    endfunction

    // Pads with NOPs up to addr
    function void org(logic [31:0] addr);
      if (addr < here()) $fatal(1, "org %h is behind %h", addr, here());
      while (here() < addr) nop();
    endfunction

    local function void refer(string name, fix_e kind);
      fixup_t fixup;
      fixup.index = words.size();
      fixup.label = name;
      fixup.kind  = kind;
      fixups.push_back(fixup);
    endfunction

    // Resolves every label reference
    function void link();
      foreach (fixups[i]) begin
        logic [31:0] pc;
        logic [31:0] target;
        logic [31:0] insn;
        pc     = base + 32'(4 * fixups[i].index);
        target = addr_of(fixups[i].label);
        insn   = words[fixups[i].index];
        case (fixups[i].kind)
          FIX_BRANCH: insn = enc_b(target - pc, reg_e'(insn[24:20]), reg_e'(insn[19:15]),
                                   insn[14:12]);
          FIX_JAL:    insn = enc_j(target - pc, reg_e'(insn[11:7]));
          FIX_HI:     insn = enc_u(hi20(target), reg_e'(insn[11:7]), insn[6:0]);
          default:    insn = {target[11:0], insn[19:0]};
        endcase
        words[fixups[i].index] = insn;
      end
      fixups.delete();
    endfunction

    // Links and writes the program into the shared image
    function void load();
      link();
      foreach (words[i]) image_write(base + 32'(4 * i), words[i]);
    endfunction

    // ALU
    function void add(reg_e rd, reg_e rs1, reg_e rs2);
      word(enc_r(7'h00, rs2, rs1, 3'd0, rd, 7'b0110011));
    endfunction
    function void sub(reg_e rd, reg_e rs1, reg_e rs2);
      word(enc_r(7'h20, rs2, rs1, 3'd0, rd, 7'b0110011));
    endfunction
    function void sll(reg_e rd, reg_e rs1, reg_e rs2);
      word(enc_r(7'h00, rs2, rs1, 3'd1, rd, 7'b0110011));
    endfunction
    function void slt(reg_e rd, reg_e rs1, reg_e rs2);
      word(enc_r(7'h00, rs2, rs1, 3'd2, rd, 7'b0110011));
    endfunction
    function void sltu(reg_e rd, reg_e rs1, reg_e rs2);
      word(enc_r(7'h00, rs2, rs1, 3'd3, rd, 7'b0110011));
    endfunction
    function void xor_(reg_e rd, reg_e rs1, reg_e rs2);
      word(enc_r(7'h00, rs2, rs1, 3'd4, rd, 7'b0110011));
    endfunction
    function void srl(reg_e rd, reg_e rs1, reg_e rs2);
      word(enc_r(7'h00, rs2, rs1, 3'd5, rd, 7'b0110011));
    endfunction
    function void sra(reg_e rd, reg_e rs1, reg_e rs2);
      word(enc_r(7'h20, rs2, rs1, 3'd5, rd, 7'b0110011));
    endfunction
    function void or_(reg_e rd, reg_e rs1, reg_e rs2);
      word(enc_r(7'h00, rs2, rs1, 3'd6, rd, 7'b0110011));
    endfunction
    function void and_(reg_e rd, reg_e rs1, reg_e rs2);
      word(enc_r(7'h00, rs2, rs1, 3'd7, rd, 7'b0110011));
    endfunction

    // M extension, funct3 0..7 is mul, mulh, mulhsu, mulhu, div, divu, rem, remu
    function void muldiv(logic [2:0] funct3, reg_e rd, reg_e rs1, reg_e rs2);
      word(enc_r(7'h01, rs2, rs1, funct3, rd, 7'b0110011));
    endfunction
    function void mul(reg_e rd, reg_e rs1, reg_e rs2);
      muldiv(3'd0, rd, rs1, rs2);
    endfunction
    function void div(reg_e rd, reg_e rs1, reg_e rs2);
      muldiv(3'd4, rd, rs1, rs2);
    endfunction
    function void rem(reg_e rd, reg_e rs1, reg_e rs2);
      muldiv(3'd6, rd, rs1, rs2);
    endfunction

    function void addi(reg_e rd, reg_e rs1, int imm);
      word(enc_i(imm, rs1, 3'd0, rd, 7'b0010011));
    endfunction
    function void slti(reg_e rd, reg_e rs1, int imm);
      word(enc_i(imm, rs1, 3'd2, rd, 7'b0010011));
    endfunction
    function void sltiu(reg_e rd, reg_e rs1, int imm);
      word(enc_i(imm, rs1, 3'd3, rd, 7'b0010011));
    endfunction
    function void xori(reg_e rd, reg_e rs1, int imm);
      word(enc_i(imm, rs1, 3'd4, rd, 7'b0010011));
    endfunction
    function void ori(reg_e rd, reg_e rs1, int imm);
      word(enc_i(imm, rs1, 3'd6, rd, 7'b0010011));
    endfunction
    function void andi(reg_e rd, reg_e rs1, int imm);
      word(enc_i(imm, rs1, 3'd7, rd, 7'b0010011));
    endfunction
    function void slli(reg_e rd, reg_e rs1, int unsigned shamt);
      word(enc_i(shamt & 31, rs1, 3'd1, rd, 7'b0010011));
    endfunction
    function void srli(reg_e rd, reg_e rs1, int unsigned shamt);
      word(enc_i(shamt & 31, rs1, 3'd5, rd, 7'b0010011));
    endfunction
    function void srai(reg_e rd, reg_e rs1, int unsigned shamt);
      word(enc_i(32'h400 | (shamt & 31), rs1, 3'd5, rd, 7'b0010011));
    endfunction

    function void lui(reg_e rd, logic [31:0] value);
      word(enc_u(value, rd, 7'b0110111));
    endfunction
    function void auipc(reg_e rd, logic [31:0] value);
      word(enc_u(value, rd, 7'b0010111));
    endfunction

    // LOADS AND STORES
    function void load_op(logic [2:0] funct3, reg_e rd, reg_e rs1, int offset);
      word(enc_i(offset, rs1, funct3, rd, 7'b0000011));
    endfunction
    function void lb(reg_e rd, reg_e rs1, int offset);
      load_op(3'd0, rd, rs1, offset);
    endfunction
    function void lh(reg_e rd, reg_e rs1, int offset);
      load_op(3'd1, rd, rs1, offset);
    endfunction
    function void lw(reg_e rd, reg_e rs1, int offset);
      load_op(3'd2, rd, rs1, offset);
    endfunction
    function void lbu(reg_e rd, reg_e rs1, int offset);
      load_op(3'd4, rd, rs1, offset);
    endfunction
    function void lhu(reg_e rd, reg_e rs1, int offset);
      load_op(3'd5, rd, rs1, offset);
    endfunction

    function void store_op(logic [2:0] funct3, reg_e rs2, reg_e rs1, int offset);
      word(enc_s(offset, rs2, rs1, funct3, 7'b0100011));
    endfunction
    function void sb(reg_e rs2, reg_e rs1, int offset);
      store_op(3'd0, rs2, rs1, offset);
    endfunction
    function void sh(reg_e rs2, reg_e rs1, int offset);
      store_op(3'd1, rs2, rs1, offset);
    endfunction
    function void sw(reg_e rs2, reg_e rs1, int offset);
      store_op(3'd2, rs2, rs1, offset);
    endfunction

    // BRANCHES AND JUMPS
    function void branch(logic [2:0] funct3, reg_e rs1, reg_e rs2, string target);
      refer(target, FIX_BRANCH);
      word(enc_b('0, rs2, rs1, funct3));
    endfunction
    function void beq(reg_e rs1, reg_e rs2, string target);
      branch(3'd0, rs1, rs2, target);
    endfunction
    function void bne(reg_e rs1, reg_e rs2, string target);
      branch(3'd1, rs1, rs2, target);
    endfunction
    function void blt(reg_e rs1, reg_e rs2, string target);
      branch(3'd4, rs1, rs2, target);
    endfunction
    function void bge(reg_e rs1, reg_e rs2, string target);
      branch(3'd5, rs1, rs2, target);
    endfunction
    function void bltu(reg_e rs1, reg_e rs2, string target);
      branch(3'd6, rs1, rs2, target);
    endfunction
    function void bgeu(reg_e rs1, reg_e rs2, string target);
      branch(3'd7, rs1, rs2, target);
    endfunction
    function void beqz(reg_e rs1, string target);
      beq(rs1, ZERO, target);
    endfunction
    function void bnez(reg_e rs1, string target);
      bne(rs1, ZERO, target);
    endfunction

    function void jal(reg_e rd, string target);
      refer(target, FIX_JAL);
      word(enc_j('0, rd));
    endfunction
    function void j(string target);
      jal(ZERO, target);
    endfunction
    function void call(string target);
      jal(RA, target);
    endfunction
    function void jalr(reg_e rd, reg_e rs1, int offset);
      word(enc_i(offset, rs1, 3'd0, rd, 7'b1100111));
    endfunction
    function void ret();
      jalr(ZERO, RA, 0);
    endfunction

    // SYSTEM
    function void csrrw(reg_e rd, logic [11:0] csr, reg_e rs1);
      word(enc_csr(csr, rs1, 3'd1, rd));
    endfunction
    function void csrrs(reg_e rd, logic [11:0] csr, reg_e rs1);
      word(enc_csr(csr, rs1, 3'd2, rd));
    endfunction
    function void csrrc(reg_e rd, logic [11:0] csr, reg_e rs1);
      word(enc_csr(csr, rs1, 3'd3, rd));
    endfunction
    function void csrrwi(reg_e rd, logic [11:0] csr, logic [4:0] uimm);
      word(enc_csr(csr, uimm, 3'd5, rd));
    endfunction
    function void csrrsi(reg_e rd, logic [11:0] csr, logic [4:0] uimm);
      word(enc_csr(csr, uimm, 3'd6, rd));
    endfunction
    function void csrrci(reg_e rd, logic [11:0] csr, logic [4:0] uimm);
      word(enc_csr(csr, uimm, 3'd7, rd));
    endfunction
    function void csrr(reg_e rd, logic [11:0] csr);
      csrrs(rd, csr, ZERO);
    endfunction
    function void csrw(logic [11:0] csr, reg_e rs1);
      csrrw(ZERO, csr, rs1);
    endfunction
    function void csrs(logic [11:0] csr, reg_e rs1);
      csrrs(ZERO, csr, rs1);
    endfunction
    function void csrc(logic [11:0] csr, reg_e rs1);
      csrrc(ZERO, csr, rs1);
    endfunction

    function void ecall();
      word(32'h0000_0073);
    endfunction
    function void ebreak();
      word(32'h0010_0073);
    endfunction
    function void mret();
      word(32'h3020_0073);
    endfunction
    function void wfi();
      word(32'h1050_0073);
    endfunction
    function void fence();
      word(32'h0ff0_000f);
    endfunction

    // PSEUDO-INSTRUCTIONS
    function void nop();
      addi(ZERO, ZERO, 0);
    endfunction
    function void mv(reg_e rd, reg_e rs1);
      addi(rd, rs1, 0);
    endfunction

    function void li(reg_e rd, logic [31:0] value);
      if (value == lo12(value)) begin
        addi(rd, ZERO, value);
        return;
      end
      lui(rd, hi20(value));
      if (value[11:0] != 12'd0) addi(rd, rd, lo12(value));
    endfunction

    function void la(reg_e rd, string target);
      refer(target, FIX_HI);
      lui(rd, '0);
      refer(target, FIX_LO);
      addi(rd, rd, 0);
    endfunction
  endclass

endpackage
