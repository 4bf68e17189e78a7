// APB4 register file with key-protected control, run configuration, status and the interrupt.
module hlsc_lbist_regs
  import hlsc_lbist_pkg::*;
#(
    parameter int unsigned              CHAINS               = 64,
    parameter int unsigned              CHAIN_LEN            = 128,
    parameter int unsigned              CHANNELS             = 4,
    parameter int unsigned              PRPG_W               = 32,
    parameter int unsigned              MISR_W               = 32,
    parameter int unsigned              SE_SETTLE_MIN        = 1,
    parameter int unsigned              CUT_RST_CYCLES       = 16,
    parameter logic        [      31:0] KEYON_SEED           = 32'h2545_F491,
    parameter int unsigned              KEYON_PATTERNS       = 4096,
    parameter logic        [      31:0] KEYON_EXPECT         = '0,
    parameter logic        [CHAINS-1:0] KEYON_CHAIN_MASK     = '0,
    parameter int unsigned              KEYON_SHIFT_DIV      = 2,
    parameter int unsigned              KEYON_SE_SETTLE      = 2,
    parameter int unsigned              KEYON_CAPTURE_PULSES = 2
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   apb_psel,
    input  logic                                   apb_penable,
    input  logic                                   apb_pwrite,
    input  logic                  [APB_ADDR_W-1:0] apb_paddr,
    input  logic                  [APB_DATA_W-1:0] apb_pwdata,
    input  logic                  [           3:0] apb_pstrb,
    input  logic                  [           2:0] apb_pprot,
    output logic                  [APB_DATA_W-1:0] apb_prdata,
    output logic                                   apb_pready,
    output logic                                   apb_pslverr,
    output logic                                   irq,
           hlsc_lbist_cfg_if.regs                  cfg,
           hlsc_lbist_cmd_if.regs                  cmd,
           hlsc_lbist_res_if.regs                  res
);

  localparam int unsigned MASK_WORDS = (CHAINS + 31) / 32;
  localparam int unsigned WORD_W = APB_ADDR_W - 2;
  localparam logic [WORD_W-1:0] MASK_WORD_BASE = REG_CHAIN_MASK[APB_ADDR_W-1:2];
  localparam int unsigned MASK_INDEX_W = (MASK_WORDS > 1) ? $clog2(MASK_WORDS) : 1;

  // REGISTER STATE
  logic [DIV_CODE_W-1:0] shift_div_code_q;
  logic [  SETTLE_W-1:0] se_settle_q;
  logic                  two_pulses_q;
  logic [ PATTERN_W-1:0] patterns_q;
  logic [    PRPG_W-1:0] seed_q;
  logic [    MISR_W-1:0] expect_q;
  logic [    CHAINS-1:0] chain_mask_q;
  logic [     IRQ_W-1:0] irq_status_q;
  logic [     IRQ_W-1:0] irq_enable_q;
  logic                  ready_q;

  // ADDRESS DECODE
  typedef enum logic [2:0] {
    ACC_NONE,    // not mapped
    ACC_RO,
    ACC_WO,
    ACC_RW,
    ACC_CONFIG,  // read-write, refused while busy
    ACC_W1C
  } access_e;

  logic    [   APB_ADDR_W-1:0]       address;
  logic    [       WORD_W-1:0]       word;
  logic    [       WORD_W-1:0]       mask_offset;
  logic                              in_mask;
  logic    [MASK_WORDS*32-1:0]       mask_padded;
  logic    [   MASK_WORDS-1:0][31:0] mask_words;
  logic    [   APB_DATA_W-1:0]       status_word;
  access_e                           access_type;
  logic    [   APB_DATA_W-1:0]       rdata;

  assign address     = {apb_paddr[APB_ADDR_W-1:2], 2'b00};
  assign word        = apb_paddr[APB_ADDR_W-1:2];
  assign mask_offset = word - MASK_WORD_BASE;
  assign in_mask     = word >= MASK_WORD_BASE && mask_offset < WORD_W'(MASK_WORDS);

  // Bits of chains from CHAINS up have no flop and read 0
  always_comb begin
    mask_padded = '0;
    mask_padded[CHAINS-1:0] = chain_mask_q;
  end

  assign mask_words = mask_padded;

  always_comb begin
    status_word = '0;
    status_word[STATUS_BUSY] = cmd.busy;
    status_word[STATUS_DONE] = cmd.done;
    status_word[STATUS_RESULT_LSB+:2] = res.result;
    status_word[STATUS_CAUSE_LSB+:3] = res.cause;
    status_word[STATUS_KEYON] = cmd.keyon_run;
    status_word[STATUS_ATE_MODE] = cmd.ate_mode;
    status_word[STATUS_ATE_BYPASS] = cmd.ate_bypass;
    status_word[STATUS_PIN_ALARM] = cmd.pin_alarm;
    status_word[STATUS_PHASE_LSB+:3] = cmd.phase;
  end

  always_comb begin
    access_type = ACC_RO;
    rdata       = '0;
    case (address)
      REG_ID:        rdata = LBIST_ID_VALUE;
      REG_GEOMETRY:  rdata = {16'(CHAIN_LEN), 16'(CHAINS)};
      REG_WIDTHS:    rdata = {8'(CUT_RST_CYCLES), 8'(MISR_W), 8'(PRPG_W), 8'(CHANNELS)};
      REG_CTRL:      access_type = ACC_WO;
      REG_CONFIG: begin
        access_type = ACC_CONFIG;
        rdata[CONFIG_DIV_LSB+:DIV_CODE_W] = shift_div_code_q;
        rdata[CONFIG_SETTLE_LSB+:SETTLE_W] = se_settle_q;
        rdata[CONFIG_TWO_PULSES] = two_pulses_q;
      end
      REG_PATTERNS: begin
        access_type = ACC_CONFIG;
        rdata       = 32'(patterns_q);
      end
      REG_SEED: begin
        access_type = ACC_CONFIG;
        rdata[PRPG_W-1:0] = seed_q;
      end
      REG_EXPECT: begin
        access_type = ACC_CONFIG;
        rdata[MISR_W-1:0] = expect_q;
      end
      REG_STATUS:    rdata = status_word;
      REG_SIGNATURE: rdata[MISR_W-1:0] = res.signature;
      REG_PROGRESS:  rdata = 32'(cmd.progress);
      REG_IRQ_STATUS: begin
        access_type = ACC_W1C;
        rdata       = 32'(irq_status_q);
      end
      REG_IRQ_ENABLE: begin
        access_type = ACC_RW;
        rdata       = 32'(irq_enable_q);
      end
      default: begin
        if (in_mask) begin
          access_type = ACC_CONFIG;
          rdata       = mask_words[mask_offset[MASK_INDEX_W-1:0]];
        end else begin
          access_type = ACC_NONE;
        end
      end
    endcase
  end

  // TRANSFER CHECKS
  // Every check is made in the access phase against the state of that cycle.
  logic access;
  logic write;
  logic ctrl_write;
  logic start_bit;
  logic abort_bit;
  logic key_ok;
  logic all_masked;
  logic start_ok;
  logic abort_ok;
  logic ctrl_ok;
  logic refused;

  assign access = apb_psel && apb_penable && ready_q && rst_n;
  assign write = access && apb_pwrite;
  assign ctrl_write = apb_pwrite && access_type == ACC_WO;
  assign start_bit = apb_pwdata[CTRL_START];
  assign abort_bit = apb_pwdata[CTRL_ABORT];
  assign key_ok = apb_pwdata[CTRL_KEY_LSB+:16] == LBIST_KEY;
  assign all_masked = &chain_mask_q;
  assign start_ok   = !cmd.busy && !cmd.ate_mode && patterns_q != '0 && seed_q != '0 &&
                      se_settle_q >= SETTLE_W'(SE_SETTLE_MIN) && !all_masked;
  // The outcome is decided in the run's last cycle, so an abort there would come too late
  assign abort_ok = cmd.busy && cmd.run_active && !cmd.run_end;
  assign ctrl_ok = key_ok && (start_bit != abort_bit) && (start_bit ? start_ok : abort_ok);

  always_comb begin
    refused = 1'b0;
    if (access_type == ACC_NONE) begin
      refused = 1'b1;
    end else if (apb_pwrite) begin
      refused = apb_pstrb != 4'b1111 || access_type == ACC_RO ||
                (access_type == ACC_CONFIG && cmd.busy) || (ctrl_write && !ctrl_ok);
    end
  end

  assign apb_pready  = ready_q;
  assign apb_pslverr = access && refused;
  assign apb_prdata  = (access && !apb_pwrite && !refused) ? rdata : '0;

  // Write strobes per register
  logic write_ok;
  logic wr_config;
  logic wr_patterns;
  logic wr_seed;
  logic wr_expect;
  logic wr_mask;
  logic wr_irq_status;
  logic wr_irq_enable;

  assign write_ok      = write && !refused;
  assign wr_config     = write_ok && address == REG_CONFIG;
  assign wr_patterns   = write_ok && address == REG_PATTERNS;
  assign wr_seed       = write_ok && address == REG_SEED;
  assign wr_expect     = write_ok && address == REG_EXPECT;
  assign wr_mask       = write_ok && in_mask;
  assign wr_irq_status = write_ok && address == REG_IRQ_STATUS;
  assign wr_irq_enable = write_ok && address == REG_IRQ_ENABLE;

  assign cmd.start_req = write_ok && ctrl_write && start_bit;
  assign cmd.abort_req = write_ok && ctrl_write && abort_bit;

  // READY
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  // CONFIGURATION
  logic [CHAINS-1:0] chain_mask_next;

  always_comb begin
    chain_mask_next = chain_mask_q;
    for (int c = 0; c < CHAINS; c++) begin
      if (mask_offset[MASK_INDEX_W-1:0] == MASK_INDEX_W'(c / 32)) begin
        chain_mask_next[c] = apb_pwdata[c%32];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shift_div_code_q <= div_code_of(KEYON_SHIFT_DIV);
      se_settle_q      <= SETTLE_W'(KEYON_SE_SETTLE);
      two_pulses_q     <= KEYON_CAPTURE_PULSES == 2;
      patterns_q       <= PATTERN_W'(KEYON_PATTERNS);
      seed_q           <= KEYON_SEED[PRPG_W-1:0];
      expect_q         <= KEYON_EXPECT[MISR_W-1:0];
      chain_mask_q     <= KEYON_CHAIN_MASK;
      irq_enable_q     <= '0;
    end else begin
      if (wr_config) begin
        shift_div_code_q <= apb_pwdata[CONFIG_DIV_LSB+:DIV_CODE_W];
        se_settle_q      <= apb_pwdata[CONFIG_SETTLE_LSB+:SETTLE_W];
        two_pulses_q     <= apb_pwdata[CONFIG_TWO_PULSES];
      end
      if (wr_patterns) begin
        patterns_q <= apb_pwdata[PATTERN_W-1:0];
      end
      if (wr_seed) begin
        seed_q <= apb_pwdata[PRPG_W-1:0];
      end
      if (wr_expect) begin
        expect_q <= apb_pwdata[MISR_W-1:0];
      end
      if (wr_mask) begin
        chain_mask_q <= chain_mask_next;
      end
      if (wr_irq_enable) begin
        irq_enable_q <= apb_pwdata[IRQ_W-1:0];
      end
    end
  end

  // INTERRUPT
  logic [IRQ_W-1:0] irq_set;
  logic [IRQ_W-1:0] irq_clear;

  assign irq_set[IRQ_DONE]  = cmd.run_end;
  assign irq_set[IRQ_ALARM] = cmd.pin_event;
  assign irq_clear          = wr_irq_status ? apb_pwdata[IRQ_W-1:0] : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq          <= 1'b0;
    end else begin
      // A bit set by the hardware in the cycle that software clears it stays set
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      irq          <= |(irq_status_q & irq_enable_q);
    end
  end

  // CONFIGURATION TO THE UNITS
  assign cfg.shift_div_code = shift_div_code_q;
  assign cfg.se_settle      = se_settle_q;
  assign cfg.two_pulses     = two_pulses_q;
  assign cfg.patterns       = patterns_q;
  assign cfg.seed           = seed_q;
  assign cfg.expected       = expect_q;
  assign cfg.chain_mask     = chain_mask_q;

  // Byte lanes within a word and the protection type are not decoded
  logic unused_apb;
  assign unused_apb = ^{apb_pprot, apb_paddr[1:0]};

endmodule
