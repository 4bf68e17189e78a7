Logic BIST synthesis
====================

The logic BIST is synthesized on its own for ASAP7 at the slow corner, on RVT cells with the
SS Liberty views, at the block's clock of 3.0 ns (333 MHz). ``make synth-lbist`` builds the
whole block with its default parameters in one run and writes the netlist and the log to
``synth-lbist`` in the build folder. ``LBIST_PARAMS`` overrides parameters of the top, for
example ``make synth-lbist LBIST_PARAMS=CHAINS=1024``.

The ASAP7 file list replaces the behavioural clock gate by a wrapper around the kit's
integrated clock-gate cell ``ICGx1_ASAP7_75t_R``, with its test enable tied low. The block
needs no test enable on the gate, because it drives the CUT clock in every test state
itself. Synthesis keeps the instantiated cell and makes no clock gate of its own.

Constraints
-----------

The CUT's scan flops run on ``cut_clk``, so the CUT ports are timed against that clock. It
is a generated clock of ``clk``, divided by one, declared on the ``cut_clk`` port behind the
clock gate. Once layout propagates the clocks, the delay of the gate counts on both sides of
the CUT paths. Every other port faces a flop on ``clk`` in the APB bridge, the safety manager
or the tester, which takes 30 percent of the period on its side.

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - Clock ``clk``
     - 3000 ps
   * - Clock ``cut_clk``
     - generated from ``clk`` at the clock gate, divided by one
   * - Clock uncertainty, both clocks
     - 60 ps for setup, 20 ps for hold
   * - Inputs but ``clk``, ``rst_n`` and ``cut_so``, against ``clk``
     - 900 ps maximum, 50 ps minimum
   * - Outputs but ``cut_clk`` and the CUT ports, against ``clk``
     - 900 ps maximum, 50 ps minimum
   * - ``cut_so``, against ``cut_clk``
     - 900 ps maximum, 50 ps minimum
   * - ``cut_se``, ``cut_test_mode``, ``cut_rst_n`` and ``cut_si``, against ``cut_clk``
     - 900 ps maximum, 50 ps minimum
   * - Input driver and output load
     - ``BUFx2_ASAP7_75t_R``, 2 fF

``rst_n`` is handled as in the subsystem. It has no buffers until layout resizes the placed
design, so synthesis times data pins only, and layout gives ``rst_n`` the budget of the data
inputs before the clock tree is built. An integrator who pipelines ``cut_se`` on ``clk``
replaces its budget by that of the first pipeline flop.

Results
-------

Slacks are for setup at the slow corner, with ideal clocks, before any repair in layout.
Synthesis does not time hold. The estimate of layout adds wires, the clock tree and port
buffers to the same netlist.

.. list-table:: Whole block, measured by ``make synth-lbist``
   :header-rows: 1

   * - Figure
     - Default parameters
     - ``CHAINS`` = 1,024
   * - Cells (registers)
     - 2,711 (648)
     - 17,574 (4,489)
   * - Area
     - 400.7 um2
     - 2,643.9 um2
   * - Worst slack
     - +143.3 ps
     - +307.5 ps
   * - Worst slack by the estimate of layout
     - +37 ps
     - +168 ps
   * - Total negative slack
     - 0 ps
     - 0 ps

Registers take 47 percent of the area at the default size. Most of them, and most of the
logic, scale with ``CHAINS``: the scan-in and scan-out flops, the two masks, and a
three-input XOR per chain in the phase shifter.

The worst paths at the default size are these.

.. list-table::
   :header-rows: 1

   * - Start
     - End
     - Slack
     - Path
   * - ``apb_paddr[9]``
     - ``apb_prdata[0]``
     - +143.3 ps
     - The read data depends on the address in the access cycle. The decode of the
       address and a select net of 45 loads take 1.0 ns of the 1.14 ns left between the
       input and output budgets.
   * - ``apb_paddr[9]``
     - ``u_ctrl.shift_count_q[4]``
     - +504.8 ps
     - A start or abort is decoded from the APB access and reaches the sequencer's
       counters in the same cycle.
   * - ``u_ctrl.ate_mode_q``
     - ``u_decomp.cut_si_q[1]``
     - +1418.6 ps
     - The worst path between registers. The latched ATE mode selects the source of every
       scan-in flop through nets of some 60 loads.

The read path is the only one near the clock. If layout loses the 37 ps, the address
decode can be taken in the APB setup cycle into a register, which leaves the access cycle
with the read multiplexer alone.

Comparator copies
-----------------

In the current netlist synthesis joins each register of the inverted comparator copy with
its twin in the plain copy, taking the two values from the two outputs of one flop. It does
the same with the two bits of the result. The comparators then share their logic, so the
netlist has neither two independent comparators nor two result flops, and one upset in a
result flop can turn 10 into 01. A ``dont_touch`` attribute on these registers keeps them
apart. With it the block takes 3,546 cells (713 registers) and meets the clock with 161 ps
to spare by the estimate of layout.
