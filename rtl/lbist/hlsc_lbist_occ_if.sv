// Sequencer state to the clock controller, and its step timing and shift edges back.
interface hlsc_lbist_occ_if;
  import hlsc_lbist_pkg::*;

  seq_state_e state;
  seq_state_e next_state;
  logic       window_shift;  // shift part of a compressed load window, tester SE high
  logic       step_last;  // last cycle of a timed step (settle, capture)
  logic       shift_edge;  // this cycle ends with a CUT shift edge
  logic       tester_se;  // ate_se through its input flop

  modport ctrl(
      output state,
      output next_state,
      output window_shift,
      input step_last,
      input shift_edge,
      input tester_se
  );

  modport occ(
      input state,
      input next_state,
      input window_shift,
      output step_last,
      output shift_edge,
      output tester_se
  );

  modport unit(input shift_edge);
endinterface
