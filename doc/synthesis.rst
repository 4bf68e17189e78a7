Synthesis
=========

The subsystem is synthesized for ASAP7 at the slow corner, on RVT cells with the SS Liberty
views, at the stated clock of 3.0 ns (333 MHz). ``make synth`` builds the whole design in
one run. Every unit keeps its border and is built in place with the timing of the whole
design, so each unit has figures of its own and can later be proved equal to its RTL on
its own. The record FIFOs and the load queue reach the kit's one-read one-write register
file (``fakeregfile_128x64``) through the RAM wrapper.

Constraints
-----------

The constraints give every port a budget against a flop of the core, the interconnect or
the APB bridge on the far side.

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - Clock ``clk``
     - 3000 ps
   * - Clock uncertainty
     - 60 ps for setup, 20 ps for hold
   * - Input delay on every input but ``clk`` and ``rst_n``
     - 900 ps maximum, 50 ps minimum
   * - Output delay on every output
     - 900 ps maximum, 50 ps minimum
   * - Input driver and output load
     - ``BUFx2_ASAP7_75t_R``, 2 fF

The reset input ``rst_n`` reaches every register and has no buffers until the layout
resizes the placed design. Synthesis and the floorplan therefore time data pins only, and
the layout gives ``rst_n`` the same budget as the data inputs before the clock tree is built.

There is one exception. ``irq_in`` and ``nmi_in`` are asynchronous and enter through
two-flop synchronizers, so paths from them are false paths. Hold uncertainty is lower than
setup uncertainty because hold is checked on one clock edge, where jitter cancels.

Results
-------

All figures below were measured by ``make synth``. Slacks are for setup at the slow corner,
with ideal clocks and wire loads estimated from fan-out, before any repair in layout.
Synthesis does not time hold.

.. list-table:: Whole design, measured by ``make synth`` on the current RTL
   :header-rows: 1

   * - Figure
     - Value
   * - Cells (registers)
     - 165,634 (28,511)
   * - Area, cells and macros
     - 32,567 um2
   * - Register-file macros
     - 36
   * - Worst slack
     - +4.9 ps
   * - Total negative slack
     - 0 ps
   * - Failing endpoints
     - none

Each record FIFO holds its two banks in 16 macros (two rows of 128 words by four columns of
64 bits per bank), and the load queue holds its 256 entries in four (two rows by two
columns). No other array crosses the 4,096-bit limit of the RAM wrapper, so the remaining
storage is in flops.

A unit's worst slack is that of the worst path ending on one of its registers or macro
pins. Paths that start in another unit are counted where they end.

.. list-table:: Units, measured by ``make synth`` on the current RTL
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um2)
     - Macros
     - Worst slack (ps)
     - Worst path
   * - ``u_trace_lead``
     - 2,139
     - 288.0
     - 0
     - 860.2
     - ``lead_cmt_insn`` to ``rec_q``
   * - ``u_trace_trail``
     - 2,133
     - 286.5
     - 0
     - 981.3
     - ``trail_cmt_insn`` to ``rec_q``
   * - ``u_fifo_lead``
     - 11,539
     - 6,178.6
     - 16
     - 461.2
     - lead FIFO ``fetch_forward_q`` to ``stage_q``
   * - ``u_fifo_trail``
     - 11,483
     - 6,153.3
     - 16
     - 478.7
     - lead FIFO ``fetch_forward_q`` to ``count_q``
   * - ``u_compare``
     - 3,049
     - 418.8
     - 0
     - 786.6
     - lead FIFO ``fetch_forward_q`` to ``fault_info_q``
   * - ``u_store_buf``
     - 89,661
     - 11,984.4
     - 0
     - 200.1
     - lead FIFO ``fetch_forward_q`` to ``sb_full_q``
   * - ``u_lead_port``
     - 8,058
     - 1,105.3
     - 0
     - 236.0
     - ``lead_cmt_valid`` to the read slot's ``sent_mem``
   * - ``u_load_repl``
     - 11,558
     - 2,743.6
     - 4
     - 188.0
     - ``lead_cmt_valid`` to the retained log's ``sent_q``
   * - ``u_axi_mux``
     - 3,680
     - 550.7
     - 0
     - 301.2
     - ``lead_cmt_valid`` to the AR skid register
   * - ``u_irq_sync``
     - 9,549
     - 1,105.5
     - 0
     - 96.7
     - the trace input's ``rec_q`` to the replay pointer ``rptr_q``
   * - ``u_checkpoint``
     - 6,303
     - 929.9
     - 0
     - 1153.5
     - ``mode_act_q`` of the registers to ``pc_q``
   * - ``u_recovery``
     - 1,232
     - 152.1
     - 0
     - 4.9
     - the trace input's ``rec_q`` through the event walk to ``fence_en_q``
   * - ``u_fault_mgr``
     - 1,926
     - 219.3
     - 0
     - 892.5
     - ``apb_paddr`` to ``ff_q``
   * - ``u_regs``
     - 3,320
     - 450.8
     - 0
     - 793.4
     - ``s_lead_araddr`` to ``stat_stall_q``

Paths fixed
-----------

- ``u_regs``, ``stat_stall_q``: a lead stall is known only late in the cycle, after the
  lead port has compared its request with the buffer, and it entered the 32-bit
  saturating add as its carry. ``make synth`` measured 89.0 ps of slack before the change,
  the smallest margin in the units that are finished. The counters now form their sums
  from the register alone and let the event select one of them, which gives 859.0 ps. The
  counters count exactly as before, and a check of the old and new add over all inputs
  found them equal.
- ``s_trail_arready``: the trailing ARREADY was taken from the mux's split-mode grant, which
  depends on whether the lead port presents a read in the same cycle. The worst path of the
  design ran from ``s_lead_araddr`` through the lead port, the load replicator and the mux
  to ``s_trail_arready`` at 117.1 ps, and by the layout estimate of synthesis the path from
  ``lead_cmt_valid``, through the trace input, the recovery sequencer's halt decision, the
  lead port and the mux, kept 7.5 ps over some 18 levels. The trailing AR channel now
  enters a two-entry skid stage in the load replicator, and ARREADY is formed from its
  registers and the count of open reads. Only ``rst_n`` still reaches ``s_trail_arready``.
- ``s_lead_arready``: the retained log chose the room for a side-effecting read from the
  lead port's replay miss, and counted a response of the same cycle. That made a path from
  ``s_lead_araddr`` through the load replicator back to ``s_lead_arready`` (+336.3 ps), and
  one from ``m_axi_rvalid`` and ``m_axi_rid`` through the mux, the lead port and the load
  replicator to it (+332.6 ps). The lead port now makes that choice itself from registered
  flags of the log, so a response that arrives in the cycle of the miss is used one cycle
  later.
- ``u_irq_sync``, the replay match window: at a rollback flush the window was loaded from
  the log's next state, behind the walk of the lead records and the wake event that a flush
  can append, and every walk began with an add and a compare of the match pointer against
  the tail. The whole design missed the clock by 190.2 ps into the window registers, and by
  70.9 ps into the recovery sequencer's fence number through the walk. The window is now
  loaded from the log flops in the cycle after the flush, a halt cycle in which no lead
  record arrives, and a register counts the entries from the match pointer to the tail.
- ``u_irq_sync``, the pace limit of the lead fence: the schedule placed the two records of
  a cycle one behind the other, with the second behind each kind of the first at once, and
  then checked the next choices against L, all in one cycle from the schedule registers.
  Two builds of that form missed the clock by 270.7 ps and 242.1 ps, on 16 endpoints. The
  unit now forms the schedule of a cycle from the schedule and the one-hot case of the
  cycle before, both registered, so the commit port never reaches the arithmetic, and it
  checks each value against L by its terms, each a register plus an offset that the case
  alone gives. Every case's verdict comes from registers, and the kinds of the records only
  pick one. The decision of every cycle is the same as before.
- ``u_recovery``, ``fence_seq_q``: synthesis merged the two increments of the lead's event
  number in the synchronizer behind the select by ``lead_advance``, which comes late with
  the commit port, and the top bit's carry then missed by 36.7 ps. Each log entry's increment
  is now formed from the log registers.
- The replay's idle count now depends on ``s_lead_arready``, which depends on
  ``s_lead_araddr``. The recovery sequencer formed its halt request for the next cycle from
  its whole next state, so a path ran from ``s_lead_araddr`` through the lead port, the
  sequencer, the mux and the load replicator into its AR skid register (-30.4 ps). The halt
  and drain outputs now come from the next state without the replay's end, which leads to
  neither.


Paths that miss
---------------

No path misses the clock. The worst runs from the trace input's records through the
synchronizer's event walk into the recovery sequencer's fence at +4.9 ps. Synthesis gives
up time that a path does not need for area, so the slack of paths that are not the worst
one moves between builds, by up to some 150 ps in units whose sources did not change.

Synthesis also estimates the layout of the whole design (wires, clock tree and port
buffers). By that estimate the design keeps 24 ps on the current RTL, on a path from
``lead_cmt_valid`` to the retained log's ``sent_q`` in the load replicator.

Port-to-port paths
------------------

``make synth`` lists every combinational path from an input to an output in
``port_paths.txt`` beside the netlist, grouped by bus, with the deepest chain of cells and
the units whose cells it passes, and prints the worst path of each group in its log. The
paths that remain are these. Depth counts cells, slack is that of the worst bit.

.. list-table:: Port-to-port paths, measured by ``make synth`` on the current RTL
   :header-rows: 1

   * - From
     - To
     - Depth
     - Slack (ps)
     - Reason
   * - ``apb_psel``, ``apb_penable``
     - ``apb_prdata``
     - 3
     - 763.0
     - The register file answers without wait states, so the read data of the access phase
       is gated by its own select and enable. Only ``u_regs``.
   * - ``apb_psel``, ``apb_penable``
     - ``apb_pslverr``
     - 2
     - 997.1
     - As above.
   * - ``s_lead_araddr``
     - ``s_lead_arready``
     - 17
     - 358.9
     - A side-effecting read needs a free retained entry, and in a replay a read that
       matches its retained entry needs none, so acceptance depends on the region match and
       the replay match of the address. Only ``u_lead_port``.
   * - ``s_lead_arsize``
     - ``s_lead_arready``
     - 11
     - 629.2
     - As above, through the legality and replay match of the size. Only ``u_lead_port``.
   * - ``s_lead_arlen``
     - ``s_lead_arready``
     - 12
     - 585.8
     - As above, through the legality and replay match of the length. Only ``u_lead_port``.
   * - ``rst_n``
     - every valid and ready output, ``s_lead_bid`` and the trailing R and B payload
     - 3 to 13
     - not timed
     - Every valid and ready output is low in every reset cycle, the first one included,
       before the registers clear at the first rising edge. The gate sits in the unit that
       drives the output and also in the unit behind it: the mux for the trailing R, B, AW
       and W channels, the store buffer for the lead write channel and the load replicator
       for ``s_lead_arready``.

Synthesis sets no input delay on ``rst_n``, so these paths are untimed there, and layout
gives ``rst_n`` the budget of a data input before the clock tree is built.

Gate-level simulation
---------------------

``make gls`` simulates the netlist of ``make synth`` (and runs ``make synth`` first when the
netlist is older than the sources). The simulator runs the kit's RVT cell models from
``$FLOW_HOME/platforms/asap7/verilog/stdcell`` with their specify blocks off, so there is no
timing, and every register starts unknown. No random start state is drawn. The register-file
macros run on our own model, ``syn/asap7/fakeregfile_128x64.sv``. An unknown write enable,
or an unknown write address with the enable high, makes every word unknown, and an unknown
read enable or address, or a read of the word being written, returns X.

The top-level testbench takes the netlist in place of the RTL through ``dv/gate.f``. That
list holds the package, the cell models and the testbench, and leaves out the RTL and the
bound checkers, which attach to modules inside the units. The testbench refers to no signal
inside the subsystem, so it needed no change for the gate build. A test passes on its own
checks (reference model, monitors and end-of-test summary) with the same seed and plusargs
as in the regression list.

The reset check, ``dv/gate/hlsc_tb_xreset.sv``, starts from unknown registers with every
input idle: no valid, select, interrupt or halted input is high, and the payload inputs are
0, or unknown in one run. It holds ``rst_n`` low for a given number of rising edges and then
runs 300 cycles. Outputs are read at the falling edge. It checks that

- from the first rising edge on and while ``rst_n`` is low, every output that the port
  tables give a reset value holds it,
- in the first cycle after reset ``lead_fence_en`` is low and the trailing fence is in force
  at 0xFFFF,
- in every cycle after reset every control output below is 0 or 1, ``apb_pready`` is high,
  and with idle inputs no valid output, halt request or safe state rises.

Outputs are not checked before the first rising edge, because the reset is synchronous.

.. list-table:: Control outputs
   :header-rows: 1

   * - Group
     - Outputs
   * - Status
     - ``safe_state``, ``fault_irq``
   * - APB
     - ``apb_pready``, ``apb_pslverr``
   * - Each core (``lead_``, ``trail_``)
     - ``fence_en``, ``fence_seq``, ``halt_req``, ``sl_valid``, ``irq``, ``nmi``
   * - Core-side AXI slaves (``s_lead_``, ``s_trail_``)
     - ``awready``, ``wready``, ``bvalid``, ``arready``, ``rvalid``
   * - Interconnect master
     - ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_arvalid``, ``m_axi_bready``,
       ``m_axi_rready``

The other outputs carry payload (read data, state-load index and data, IDs, addresses,
lengths, responses, ``wlast`` and ``rlast``). Those with a reset value are checked against it
in reset, and after reset they may be unknown.

.. list-table:: Results of ``make gls`` on the netlist of 165,634 cells of the current RTL
   :header-rows: 1

   * - Run
     - Result
   * - ``test_smoke_detect``, seed 1
     - Passed. 18,921 cycles, 6,490 records verified, 1,029 stores released, no fault.
   * - ``test_rollback_time``, seed 31
     - Passed. 41,092 cycles, 6 faults injected, 6 rollbacks with state loads.
   * - ``test_regs``, seed 16
     - Passed. 10,269 cycles, register reads and writes over APB.
   * - Reset check, ``rst_n`` low for one rising edge
     - Passed, no output unknown.
   * - Reset check, eight rising edges
     - Passed, every reset value held from the first edge.
   * - Reset check, one rising edge, payload inputs unknown
     - Passed, no output unknown.
   * - Reset check on the RTL, payload 0 and unknown
     - Passed (this run checks the testbench).

We saw both checks fail where they should, on copies of an earlier netlist. Inverting the
XOR cells of the compare unit made the smoke test fail with a false safe state at cycle 74,
and feeding the safe-state register from its own output made the reset check fail on
``safe_state``, the fences and the halt requests.

Equivalence
-----------

Every netlist is proved equal to its RTL unit by unit, in the form in which the unit is laid
out: synthesized alone as the top, with its interfaces flattened into ports. The reference
is built from the RTL of the ASAP7 file list with the same top and parameters. The
register-file macros stay black boxes and are compared at their pins. The proof is one way,
so every power-up state of the netlist must act as some power-up state of the RTL. Registers
may be merged or dropped as synthesis did, and an unknown value in the RTL gives the netlist
no freedom. ``clk`` is the only clock. The stages that synthesis wrote guide the search and
are not trusted. A proof passes only when the checker exits 0 within 3,600 s. A difference,
an undecided proof, a refused input or a missing netlist fails the target.

- ``make equiv`` proves the routed netlist that ``make pnr`` left for every unit, with the
  stages of that unit's own synthesis, and fails when a unit has none. The store buffer is
  laid out, and so proved, at the reduced size that ``PNR_PARAMS_hlsc_store_buf`` gives
  (80 entries).
- ``make equiv-synth`` synthesizes every unit alone, as ``make pnr`` does, and proves that
  netlist. The store buffer is built at the same reduced size.
- ``make equiv-top`` proves the whole netlist of ``make synth``, in which every unit has
  the configuration that the top gives it, with a budget of 7,200 s.
- ``make equiv-routed-<module>`` and ``make equiv-synth-<module>`` run one unit.

.. list-table:: Units synthesized alone, measured by ``make equiv-synth``
   :header-rows: 1

   * - Unit
     - Cells
     - Registers, RTL and netlist
     - Outputs compared
     - Macro pins compared
     - Time (s)
     - Result
   * - ``hlsc_trace_in``
     - 2,089
     - 478, 444
     - 924
     - 0
     - 3
     - proved
   * - ``hlsc_rec_fifo``
     - 11,506
     - 2,270, 2,270
     - 457
     - 2,336
     - 7
     - proved
   * - ``hlsc_compare``
     - 2,894
     - 554, 553
     - 530
     - 0
     - 4
     - proved
   * - ``hlsc_lead_port``
     - 7,850
     - 1,744, 1,713
     - 402
     - 0
     - 3
     - proved
   * - ``hlsc_load_repl``
     - 11,341
     - 2,871, 2,871
     - 437
     - 584
     - 6
     - proved
   * - ``hlsc_axi_mux``
     - 3,655
     - 1,048, 1,046
     - 356
     - 0
     - 4
     - proved
   * - ``hlsc_irq_sync``
     - 9,027
     - 501, 501
     - 90
     - 0
     - 6
     - proved
   * - ``hlsc_checkpoint``
     - 6,133
     - 1,282, 1,281
     - 96
     - 0
     - 6
     - proved
   * - ``hlsc_recovery``
     - 1,154
     - 227, 215
     - 296
     - 0
     - 1
     - proved
   * - ``hlsc_fault_mgr``
     - 1,869
     - 239, 239
     - 126
     - 0
     - 4
     - proved
   * - ``hlsc_regs``
     - 3,225
     - 719, 718
     - 489
     - 0
     - 4
     - proved
   * - ``hlsc_store_buf`` (80 entries)
     - 38,109
     - 6,645, 6,632
     - 326
     - 0
     - 35
     - proved

Times are wall-clock times on a shared machine, with two threads for each proof. The
register counts differ where synthesis merged registers or found them constant. The rows of
the lead port, the interrupt synchronizer and the recovery sequencer come from ``make
equiv-synth-<unit>`` of each on the current RTL, the
others from one ``make equiv-synth`` over all twelve units on an earlier RTL whose other
units are unchanged. The store
buffer at its full size of 176 entries also proved in an earlier run, with ``make
equiv-synth-hlsc_store_buf PNR_PARAMS_hlsc_store_buf=``, and was not proved again.

``make equiv-top`` proved the whole netlist of ``make synth`` (165,634 cells) equal to the
current RTL in 838 s on a loaded machine and 1.9 GB, with 606 outputs, 28,629 and 28,511
registers, and 36 macros (5,256 pins) compared.

``make equiv`` proved the routed netlists of all twelve units of the layout below equal to
their RTL, and ``syn/equiv_summary.sh`` reported 12 proved. The lead port, the interrupt
synchronizer and the recovery sequencer were laid out again on the current RTL and proved
with ``make equiv-routed-<unit>`` of each, the other nine units are unchanged since their
proof. Each proof took 3 to 33 s,
the record FIFO with its 2,336 register-file pins and the load replicator with its 584
compared at the pins.

Layout
------

The whole design has about 166,000 cells, more than one layout of the flow takes, so
``make pnr`` lays it out unit by unit. Each of the twelve unit modules of the top is
synthesized alone as the top, with the libraries and settings of ``make synth``, and its
interfaces become flat ports, one vector for each modport member (``cfg.cfg``,
``lead_head.pop``). The stock OpenROAD flow then places and routes that netlist from the one
configuration in ``syn/layout/`` and the SDC of the whole design. ``make -j2 pnr`` runs two
units at a time and ends with ``syn/layout/report.py``, which prints the table below.

- The store buffer is laid out at 80 of its 176 entries (``DEPTH=80``), which gives 38,133
  cells in synthesis. Every other unit is laid out at full size.
- The slow corner (WC, SS Liberty views) is the flow's main corner, and every step times
  both it and the fast corner (BC, FF views). The register file has one Liberty view, which
  both corners use.
- The clock is 3.0 ns and every port has the budgets of the constraints above. The reset
  gets its budget before the clock tree is built, once the resizer has buffered it.
- A unit alone has up to 2,900 port bits, so pins take every track of M4 and M6 on the
  top and bottom edges and of M5 and M7 on the sides.
- The core is 40 percent full, and each register file has a 2 um halo. The record FIFO and
  the load replicator have their register files placed by a script in ``syn/layout/``, the
  record FIFO with the core 35 percent full (see below).

A unit passes when its clock is 3.0 ns, every port but the clock has a minimum and a
maximum delay, every net of two or more pins has wires, the router reports no violation,
and the setup and hold slacks at both corners are zero or more. The report script fails on
any miss, on a missing report and on a figure that it cannot read.

.. list-table:: Layout of each unit, measured by ``make pnr``
   :header-rows: 1

   * - Unit
     - Cells (synthesis)
     - Cells (layout)
     - Area (um2)
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
     - Routed nets (unrouted)
     - Router violations
   * - ``hlsc_trace_in``
     - 2,089
     - 3,781
     - 409.6
     - 420.6
     - 11.5
     - 788.9
     - 12.4
     - 4,506 (0)
     - 0
   * - ``hlsc_rec_fifo``
     - 11,506
     - 21,100
     - 7063.0
     - 606.2
     - 61.6
     - 906.2
     - 12.7
     - 22,459 (0)
     - 0
   * - ``hlsc_compare``
     - 2,894
     - 5,327
     - 589.9
     - 109.3
     - 17.4
     - 644.7
     - 15.5
     - 6,403 (0)
     - 0
   * - ``hlsc_lead_port``
     - 7,850
     - 9,682
     - 1236.1
     - 280.4
     - 26.5
     - 731.9
     - 8.5
     - 10,331 (0)
     - 0
   * - ``hlsc_load_repl``
     - 11,341
     - 16,886
     - 3227.6
     - 257.1
     - 44.8
     - 726.4
     - 12.2
     - 17,556 (0)
     - 0
   * - ``hlsc_axi_mux``
     - 3,655
     - 5,151
     - 666.4
     - 804.6
     - 16.7
     - 971.4
     - 11.5
     - 5,591 (0)
     - 0
   * - ``hlsc_irq_sync``
     - 9,027
     - 9,751
     - 1118.6
     - 89.7
     - 42.7
     - 631.1
     - 7.8
     - 10,055 (0)
     - 0
   * - ``hlsc_checkpoint``
     - 6,133
     - 7,818
     - 1053.2
     - 526.8
     - 30.5
     - 842.6
     - 14.3
     - 8,634 (0)
     - 0
   * - ``hlsc_recovery``
     - 1,154
     - 1,734
     - 186.1
     - 422.5
     - 18.6
     - 794.3
     - 16.4
     - 1,954 (0)
     - 0
   * - ``hlsc_fault_mgr``
     - 1,869
     - 2,425
     - 255.5
     - 864.8
     - 23.8
     - 1490.9
     - 15.7
     - 2,775 (0)
     - 0
   * - ``hlsc_regs``
     - 3,225
     - 4,361
     - 530.1
     - 737.4
     - 21.3
     - 947.3
     - 15.0
     - 4,689 (0)
     - 0
   * - ``hlsc_store_buf`` (80 entries)
     - 38,109
     - 42,891
     - 5750.0
     - 850.1
     - 37.2
     - 1002.2
     - 5.9
     - 43,049 (0)
     - 0

Cells after layout include the port, hold and clock-tree buffers, and leave out fillers and
taps. Slacks are worst slacks, and the total negative slack is 0 ps in every routed unit.
The closest paths are setup at WC in the interrupt synchronizer (89.7 ps) and hold at BC in
the store buffer (5.9 ps).

The rows of the lead port, the interrupt synchronizer and the recovery sequencer come from
``make pnr-<unit>`` of each on the current RTL, and ``report.py`` reported each met. The
other rows come from one ``make -j3 pnr PNR_CORES=2`` over all twelve units on an earlier
RTL whose other units are unchanged, which took about 12 minutes. The load
replicator keeps hold repair aimed 10 ps above zero (``HOLD_SLACK_MARGIN`` in its block of
the layout settings), because it once missed hold at BC by 0.4 ps on an input that reaches
the write data of a register file through hold buffers.

Register files
~~~~~~~~~~~~~~

Every unit routes clean and meets timing at both corners. The two units with register
files needed settings of their own, because every pin of the register file lies on M4 along
one long side (its pin side), and the router cannot reach these pins from a narrow channel.

The load replicator (4 register files) showed 222 violations in one ``make pnr`` run,
between two register files turned pin side to pin side. A 10 um halo on the pin sides
cleared them, but after a later RTL change the same setting left 314 violations, so its
register files are now placed by the record FIFO's script, two to a column.

The record FIFO (16 register files) did not route with automatic placement of its register
files. Each run ended detailed routing with violations, and nearly all of them lay on M4 at
the pins of register files:

- 2 um halo, core 40 percent full: 667 violations in an earlier run and 1,504 in the full
  run, mostly in the 2 to 4 um channels where a pin side faces another register file.
- 5 um halo on the pin sides, core 30 percent full: 1,545.
- 10 um halo on the pin sides, core 40 percent full: 1,433. Every channel was 10 um or more,
  yet the violations stayed at the pins of 9 of the 16 register files.

The record FIFO therefore has its register files placed by ``macro_columns.tcl``
(``MACRO_PLACEMENT_TCL``), with the core 35 percent full. All sixteen face west (R0) in
six columns of up to three, and each pin side faces its own 13 um channel, whose far side
is the core edge or the back of the next column. The violations turned out to depend on
where the pin side falls between the vertical M5 tracks. At some offsets the router runs
its M4 wire past the pin into the register file, too close to the register file's own
supply shapes. With the columns at arbitrary positions, 12 of the 16 register files
still had such violations (some 2,100 after nine router passes, when the run was stopped).
Register files whose pin side lay 0.009 to 0.029 um east of an M5 track had few or no
violations in these runs, so the script puts every pin side 0.019 um east of one. The unit
then routed with no violation.

The store buffer's verified pointer is fed by the compare's take request in another unit.
In layout that path is cut at the ports of both units, and each part meets its port budget.
The whole path is timed only in the synthesis of the whole design (see above).

Limits of the layout
~~~~~~~~~~~~~~~~~~~~

- The whole design, so paths between units are timed against the port budgets only.
- The store buffer at its full 176 entries.
- No design-rule or LVS check beyond the router's own, and no IR-drop analysis.
- Gate-level simulation of the routed netlists. The synthesized netlist is simulated (see
  above).
