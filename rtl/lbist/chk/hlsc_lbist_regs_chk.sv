// Assertions on the APB responder, the start and abort requests and the configuration during a run.
module hlsc_lbist_regs_chk
  import hlsc_lbist_pkg::*;
#(
    parameter int unsigned CHAINS        = 64,
    parameter int unsigned PRPG_W        = 32,
    parameter int unsigned MISR_W        = 32,
    parameter int unsigned SE_SETTLE_MIN = 1
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic                  pready,
    input logic                  pslverr,
    input logic [APB_DATA_W-1:0] prdata,
    input logic                  start_req,
    input logic                  abort_req,
    input logic                  busy,
    input logic                  run_active,
    input logic                  run_end,
    input logic                  ate_mode,
    input logic [  SETTLE_W-1:0] se_settle,
    input logic [ PATTERN_W-1:0] patterns,
    input logic [    PRPG_W-1:0] seed,
    input logic [    MISR_W-1:0] expected,
    input logic [    CHAINS-1:0] chain_mask,
    input logic [DIV_CODE_W-1:0] shift_div_code,
    input logic                  two_pulses,
    input logic [     IRQ_W-1:0] irq_pending,
    input logic                  irq
);

  // APB RESPONDER
  a_not_ready_after_reset :
  assert property (@(posedge clk) !rst_n |=> !pready);

  a_ready_after_first_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> pready);

  a_error_only_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> psel && penable && pready);

  a_data_only_on_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(psel && penable && pready && !pwrite) |-> prdata == '0);

  a_no_data_on_error :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> prdata == '0);

  // REQUESTS
  a_start_checked :
  assert property (@(posedge clk) disable iff (!rst_n)
    start_req |-> !busy && !ate_mode && patterns != '0 && seed != '0 &&
      se_settle >= SETTLE_W'(SE_SETTLE_MIN) && !(&chain_mask));

  a_abort_checked :
  assert property (@(posedge clk) disable iff (!rst_n) abort_req |-> busy && run_active && !run_end);

  a_requests_in_access :
  assert property (@(posedge clk) disable iff (!rst_n)
    start_req || abort_req |-> psel && penable && pwrite && !pslverr);

  // CONFIGURATION HOLDS DURING A RUN
  a_config_stable :
  assert property (@(posedge clk) disable iff (!rst_n) busy |=> $stable(
      {se_settle, patterns, seed, expected, chain_mask, shift_div_code, two_pulses}
  ));

  // INTERRUPT
  // irq is low in the first cycle after reset, however short the reset was
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == $past(rst_n && (|irq_pending)));

endmodule
