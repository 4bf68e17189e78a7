// Proof harness for the fault manager decisions.
module hlsc_fault_mgr_proof
  import hlsc_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input hlsc_cfg_t                  cfg_in,
    input logic                       rcv_busy,
    input logic                       rcv_safe,
    input logic                       cmp_valid,
    input hlsc_fault_t                cmp_info,
    input logic                       repl_valid,
    input hlsc_fault_t                repl_info,
    input logic                       rcv_valid,
    input hlsc_fault_t                rcv_info,
    input logic                       werr_valid,
    input logic                       ff_clear,
    input logic        [NUM_FSRC-1:0] leak_restart
);

  // UNIT
  hlsc_cfg_if cfg ();
  hlsc_rcv_if rcv ();
  hlsc_fault_if cmp_fault ();
  hlsc_fault_if repl_fault ();
  hlsc_fault_if rcv_fault ();
  hlsc_werr_if werr ();
  hlsc_fm_if fm ();

  assign cfg.cfg          = cfg_in;
  assign rcv.busy         = rcv_busy;
  assign rcv.safe         = rcv_safe;
  assign rcv.discard      = 1'b0;
  assign rcv.drain        = 1'b0;
  assign rcv.flush        = 1'b0;
  assign rcv.seq_load     = 1'b0;
  assign rcv.seq_value    = '0;
  assign rcv.replay       = 1'b0;
  assign rcv.replay_end   = 1'b0;
  assign cmp_fault.valid  = cmp_valid;
  assign cmp_fault.info   = cmp_info;
  assign repl_fault.valid = repl_valid;
  assign repl_fault.info  = repl_info;
  assign rcv_fault.valid  = rcv_valid;
  assign rcv_fault.info   = rcv_info;
  assign werr.valid       = werr_valid;
  assign werr.addr        = '0;
  assign werr.resp        = 2'b10;
  assign fm.ff_clear      = ff_clear;
  assign fm.leak_restart  = leak_restart;

  hlsc_fault_mgr dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .rcv       (rcv),
      .cmp_fault (cmp_fault),
      .repl_fault(repl_fault),
      .rcv_fault (rcv_fault),
      .werr      (werr),
      .fm        (fm)
  );

  // RESET AND INPUTS
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
    assume (!cmp_valid || cmp_info.src != 3'd7);
    assume (!repl_valid || repl_info.src != 3'd7);
    assume (!rcv_valid || rcv_info.src != 3'd7);
  end

  // HISTORY
  logic halt_timeout;
  logic safe_kept_q;
  logic timeout_seen_q;

  assign halt_timeout = (cmp_valid && cmp_info.src == FSRC_HALTTO) ||
      (repl_valid && repl_info.src == FSRC_HALTTO) || (rcv_valid && rcv_info.src == FSRC_HALTTO);

  logic rollback_kept_q;
  logic busy_kept_q;
  logic requested_q;  // rollback requested, recovery not yet busy

  always_ff @(posedge clk) begin
    safe_kept_q     <= rst_n && fm.safe;
    timeout_seen_q  <= rst_n && halt_timeout;
    rollback_kept_q <= rst_n && fm.rollback;
    busy_kept_q     <= rst_n && rcv_busy;
    requested_q     <= rst_n && (requested_q || fm.rollback) && !rcv_busy && !rcv_safe && !fm.safe;
  end

  // PROPERTIES
  always_ff @(posedge clk) begin
    if (started_q) begin
      p_safe_sticky : assert (!safe_kept_q || fm.safe);
      p_rollback_not_safe : assert (!(fm.rollback && fm.safe));
      p_halt_timeout_safe : assert (!timeout_seen_q || fm.safe);
      p_rollback_pulse : assert (!(rollback_kept_q && fm.rollback));
      p_rollback_once : assert (!(requested_q && fm.rollback));
      // A request may meet busy only in the cycle busy rises, at the start of a resync halt
      p_rollback_not_after_busy : assert (!(busy_kept_q && fm.rollback));
    end
  end

  // TRAFFIC
  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      c_rollback : cover (fm.rollback);
      c_rollback_as_busy_rises : cover (fm.rollback && rcv_busy && !busy_kept_q);
      c_safe_by_bucket : cover (fm.safe && !timeout_seen_q && cfg_in.mode == MODE_ROLLBACK);
      c_rollback_then_safe : cover (fm.safe && safe_kept_q && $past(fm.rollback, 2));
      c_fault_while_requested :
      cover (requested_q && !rcv_busy && cmp_valid && cmp_info.src == FSRC_COMPARE &&
             cfg_in.mode == MODE_ROLLBACK);
    end
  end

endmodule
