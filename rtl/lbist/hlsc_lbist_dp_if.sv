// Sequencer controls of the scan datapath.
interface hlsc_lbist_dp_if;

  logic lbist;  // latched ATE mode off
  logic compressed;  // latched ATE compressed state
  logic bypass;  // latched ATE bypass state
  logic init;  // init cycle of a run
  logic unload;  // loads 1 to P, whose samples carry a valid tag
  logic window_mask;  // mask part of a compressed load window
  logic window_step;  // fill or shift part of a compressed load window
  logic freeze;  // load the comparator copies
  logic decide;  // last cycle of a run, the result is written at its end
  logic aborted;
  logic patterns_complete;  // the pattern counter reached P

  modport ctrl(
      output lbist,
      output compressed,
      output bypass,
      output init,
      output unload,
      output window_mask,
      output window_step,
      output freeze,
      output decide,
      output aborted,
      output patterns_complete
  );

  modport unit(
      input lbist,
      input compressed,
      input bypass,
      input init,
      input unload,
      input window_mask,
      input window_step,
      input freeze,
      input decide,
      input aborted,
      input patterns_complete
  );
endinterface
