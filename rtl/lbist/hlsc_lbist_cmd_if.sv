// Start and abort requests from the register file, and the sequencer's status.
interface hlsc_lbist_cmd_if;
  import hlsc_lbist_pkg::*;

  logic                   start_req;  // accepted START, cycle of the access phase
  logic                   abort_req;  // accepted ABORT, cycle of the access phase
  logic                   busy;
  logic                   run_active;  // a run, not a reset, holds BUSY
  logic                   done;
  logic                   keyon_run;
  logic                   ate_mode;
  logic                   ate_bypass;
  logic                   pin_alarm;
  logic                   pin_event;  // a pin differs from its latched copy in this cycle
  logic                   run_end;  // last cycle of a run, before lbist_done rises
  phase_e                 phase;
  logic   [PATTERN_W-1:0] progress;

  modport regs(
      output start_req,
      output abort_req,
      input busy,
      input run_active,
      input done,
      input keyon_run,
      input ate_mode,
      input ate_bypass,
      input pin_alarm,
      input pin_event,
      input run_end,
      input phase,
      input progress
  );

  modport ctrl(
      input start_req,
      input abort_req,
      output busy,
      output run_active,
      output done,
      output keyon_run,
      output ate_mode,
      output ate_bypass,
      output pin_alarm,
      output pin_event,
      output run_end,
      output phase,
      output progress
  );
endinterface
