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
     - 3,578 (713)
     - 18,879 (4,554)
   * - Area
     - 479.9 um2
     - 2,793.0 um2
   * - Worst slack
     - +93.4 ps
     - +79.2 ps
   * - Worst slack by the estimate of layout
     - +22 ps
     - +48 ps
   * - Total negative slack
     - 0 ps
     - 0 ps

Registers take 43 percent of the area at the default size. Most of them, and most of the
logic, scale with ``CHAINS``: the scan-in and scan-out flops, the two masks, and a
three-input XOR per chain in the phase shifter.

The worst paths at the default size are these.

.. list-table::
   :header-rows: 1

   * - Start
     - End
     - Slack
     - Path
   * - ``apb_paddr[7]``
     - ``apb_prdata[0]``
     - +93.4 ps
     - The read data depends on the address in the access cycle. The decode of the
       address and the read multiplexer take most of the 1.14 ns left between the input and
       output budgets.
   * - ``apb_paddr[7]``
     - ``u_occ.timer_q[1]``
     - +693.0 ps
     - A start or abort is decoded from the APB access and reaches the sequencer's timer
       in the same cycle.
   * - ``u_ctrl.state_q[1]``
     - ``u_decomp.prpg_q[2]``
     - +1434.2 ps
     - The worst path between registers. The sequencer state selects how the PRPG steps.

The read path is the only one near the clock in synthesis. Layout, which sizes the cells
of the placed design, leaves more than 500 ps on every port-to-port path (see Layout), so
it needs no change.

Comparator copies
-----------------

The two comparator copies and the two result bits carry a ``dont_touch`` attribute.
Without it synthesis joined each register of the inverted copy with its twin in the plain
copy and took the two values from the two outputs of one flop, and it did the same with the
result bits, so one upset in a result flop could turn 10 into 01. With the attribute every
copy keeps registers and gates of its own, and the result bits come from two flops.

Layout
------

``make pnr-lbist`` synthesizes the whole block with its default parameters, as
``make synth-lbist`` does, and lays out that netlist with the stock OpenROAD flow. The
configuration is ``syn/lbist/layout/config.mk`` and the constraints are those above. The
sign-off report is the subsystem's, and ``syn/layout/report.py`` reads it. The target ends
with that script, which prints one row and fails on any miss.

- The slow corner (WC, SS Liberty views) is the flow's main corner, and every step times
  both it and the fast corner (BC, FF views).
- The clock is 3.0 ns. Layout propagates both clocks, so the clock gate and the clock tree
  count in the CUT paths. The latency of ``cut_clk`` at its port is 129 ps at WC.
- ``rst_n`` gets the budget of the data inputs before the clock tree is built, once the
  resizer has buffered it.
- The core is 40 percent full, square, with a 2 um margin. Pins are spread at least one
  track apart.
- ``LBIST_PARAMS`` is passed on, as in ``make synth-lbist``. All figures below are for the
  default parameters.

The block passes when its clock is 3.0 ns, ``cut_clk`` carries a clock generated from
``clk`` and divided by one, every other port but ``clk`` has a minimum and a maximum delay
in the final constraints, every net of two or more pins has wires, the router reports no
violation, and the setup and hold slacks at both corners are zero or more. For the block
the report script also reads the port list of the final netlist and the clocks and delays
of the final SDC (``--block --clock-output cut_clk``), and it fails on a missing report,
netlist or figure. We checked that it fails when the minimum delay of one port, the
generated clock, or its division by one is taken out of a copy of the final SDC.

.. list-table:: Layout of the whole block, measured by ``make pnr-lbist``
   :header-rows: 1

   * - Figure
     - Value
   * - Cells, synthesis and layout
     - 3,578 and 3,799
   * - Area after layout
     - 507.8 um2
   * - Worst setup slack, WC and BC
     - +543.1 ps and +850.0 ps
   * - Worst hold slack, WC and BC
     - +35.0 ps and +10.3 ps
   * - Total negative slack
     - 0 ps at both corners, setup and hold
   * - Routed nets (unrouted)
     - 3,923 (0)
   * - Router violations
     - 0
   * - Ports without a minimum or maximum delay
     - none but ``clk`` and ``cut_clk``

Cells after layout include the port, hold and clock-tree buffers, and leave out fillers and
taps. The run took about three minutes on three cores.

.. list-table:: Closest paths after layout
   :header-rows: 1

   * - Check
     - Start
     - End
     - Slack
   * - Setup, WC
     - ``apb_paddr[7]``
     - ``apb_pslverr``
     - +543.1 ps
   * - Setup to a CUT port, WC
     - ``u_decomp.cut_si_q[31]``
     - ``cut_si[31]``
     - +1933.4 ps
   * - Hold, BC
     - ``u_compact.so_tag_q``
     - ``u_compact.line_tag_q``
     - +10.3 ps
   * - Hold at a CUT port, BC
     - ``u_ctrl.cut_test_mode``
     - ``cut_test_mode``
     - +56.3 ps

No path of the RTL was changed for timing.

Equivalence
-----------

``make equiv-lbist`` proves the routed netlist of ``make pnr-lbist`` equal to the RTL of the
ASAP7 file list, with the stages of that synthesis, in the same form as the subsystem's
units (Synthesis, section Equivalence). The clock gate is compared
at its pins, not as a black box. The kit's clock-gate cell sits in the reference as well
as in the netlist, so the two instances pair up and the gate's inputs must match. A black
box of that name would shadow the cell in the Liberty files, which the checker refuses, and
the behavioural latch of the RTL model left the netlist's gate with no partner, so neither
form gives a proof. ``clk`` is the only clock.

.. list-table:: Equivalence, measured by ``make equiv-lbist``
   :header-rows: 1

   * - Figure
     - Value
   * - Result
     - proved
   * - Outputs compared
     - 110
   * - Registers, RTL and netlist
     - 724 and 714
   * - Time and memory
     - 7 s, 241 MB

Synthesis found three register bits constant and removed a few others as redundant, which
the proof allows. We checked the proof on a copy of the netlist with the clock gate's
enable tied low, which the checker found not equivalent.

Gate-level simulation
---------------------

``make gls-lbist`` synthesizes the block again with the key-on signature and chain mask of
the testbench, since those are parameters of the block, and simulates that netlist. With
these parameters synthesis builds the block in 3,090 cells. The simulator runs the kit's RVT
cell models with their specify blocks off, so there is no timing, and every register starts
unknown. The key-on test is the exception. It asks for known outputs before the first
clock edge, as the regression starts the RTL from a random state, so in its run the
registers of the cell models start from a random state too.

The testbench takes the netlist through ``dv/lbist/gate.f``. The netlist's top is renamed,
and a wrapper under the RTL's name takes the testbench's parameters. Elaboration stops when
they differ from the values that the netlist was built with. The testbench forces the
comparator copies by their RTL names in one test (``test_disagree``), and the wrapper
declares those names with no register behind them, so that test compiles but fails on the
netlist. It is not in the gate-level set.

The reset check, ``dv/lbist/gate/hlsc_lbist_tb_xreset.sv``, starts from unknown registers
with the APB and the tester idle. The data inputs (APB address, data, strobes, ``ate_si``
and ``cut_so``) are 0, or unknown in some runs. It holds ``rst_n`` low for a given number of
rising edges and then runs 600 cycles, which covers the exit sequence, or the first load and
capture of a key-on run. It reads ``cut_clk`` a quarter period after each edge of ``clk``,
which shows whether the clock-gate enable let the edge through, and the other outputs at the
falling edge. It checks that

- from the first rising edge on and while ``rst_n`` is low, every output holds its reset
  value and ``cut_clk`` runs,
- after reset ``cut_clk``, ``cut_se``, ``cut_test_mode`` and ``cut_rst_n`` follow the exit
  sequence, the key-on load and capture, or the ATE state cycle by cycle as the
  specification gives them (Henrietta-LSC logic BIST interface, sections Reset and the exit
  sequence, and LBIST run),
- ``lbist_done`` is 0, ``lbist_result`` 10, ``irq`` 0, ``ate_so`` 0 and ``apb_pready`` high
  from the second cycle after reset, and ``apb_prdata`` and ``apb_pslverr`` are 0 when the
  data inputs are 0.

Every value is compared with ``!==``, so an unknown control output fails the check.

.. list-table:: Results of ``make gls-lbist`` on the netlist of 3,090 cells
   :header-rows: 1

   * - Run
     - Result
   * - ``test_patterns_2``, seed 111
     - Passed. Two runs of two patterns (D = 2, S = 2, two pulses, and D = 8, S = 1, one
       pulse), 3,973 cycles, 108 checks.
   * - ``test_short_run``, seed 112
     - Passed. One run of 37 patterns, 10,027 cycles, 54 checks.
   * - ``test_keyon_default``, seed 101, registers drawn at random
     - Passed. The whole key-on run of 4,096 patterns, 1,073,430 cycles from reset release
       to ``lbist_done`` (3.22 ms at 3.0 ns), 42 checks, 19 s.
   * - Reset check, mission state, ``rst_n`` low for one rising edge
     - Passed.
   * - Reset check, mission state, eight rising edges, data inputs unknown
     - Passed.
   * - Reset check, key-on run, data inputs unknown
     - Passed.
   * - Reset check, ATE compressed and ATE bypass, data inputs unknown
     - Passed, both.
   * - Reset check on the RTL, mission, key-on and ATE bypass
     - Passed (these runs check the bench).

We saw both checks fail where they should, on copies of an earlier netlist. An XNOR in
place of one XOR made ``test_patterns_2`` fail, and feeding the ``cut_rst_n`` flop from its
own output made the reset check fail from the first cycle. Copies of the bench with a
settle count of 3, or with 15 counted reset edges, failed on the RTL.

Not run
-------

- The layout, proof and gate-level runs at other parameters, such as ``CHAINS`` = 1,024,
  which synthesis builds in 18,879 cells.
- Gate-level simulation of the routed netlist, with or without timing.
- Any design-rule or LVS check beyond the router's own, and IR-drop analysis.
