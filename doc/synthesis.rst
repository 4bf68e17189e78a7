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
   * - Input delay on every input but ``clk``
     - 900 ps maximum, 50 ps minimum
   * - Output delay on every output
     - 900 ps maximum, 50 ps minimum
   * - Input driver and output load
     - ``BUFx2_ASAP7_75t_R``, 2 fF

There is one exception. ``irq_in`` and ``nmi_in`` are asynchronous and enter through
two-flop synchronizers, so paths from them are false paths. Hold uncertainty is lower than
setup uncertainty because hold is checked on one clock edge, where jitter cancels.

Results
-------

All figures below were measured by ``make synth``. Slacks are for setup at the slow corner,
with ideal clocks and wire loads estimated from fan-out, before any repair in layout.
Synthesis does not time hold.

.. list-table:: Whole design
   :header-rows: 1

   * - Figure
     - Value
   * - Cells (registers)
     - 149,175 (26,645)
   * - Area, cells and macros
     - 30,545 um2
   * - Register-file macros
     - 36
   * - Worst negative slack
     - -256.0 ps
   * - Total negative slack
     - -4,447.9 ps
   * - Failing endpoints
     - 28, all in ``u_irq_sync``

Each record FIFO holds its two banks in 16 macros (two rows of 128 words by four columns of
64 bits per bank), and the load queue holds its 256 entries in four (two rows by two
columns). No other array crosses the 4,096-bit limit of the RAM wrapper, so the remaining
storage is in flops.

A unit's worst slack is that of the worst path ending on one of its registers or macro
pins. Paths that start in another unit are counted where they end.

.. list-table:: Units
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um2)
     - Macros
     - Worst slack (ps)
     - Worst path
   * - ``u_trace_lead``
     - 1,980
     - 272.3
     - 0
     - 724.4
     - ``lead_cmt_valid`` to ``next_seq_q``
   * - ``u_trace_trail``
     - 1,960
     - 271.5
     - 0
     - 548.2
     - ``trail_cmt_valid`` to ``next_seq_q``
   * - ``u_fifo_lead``
     - 11,535
     - 6,177.4
     - 16
     - 609.7
     - ``stage_count_q`` to ``count_q``
   * - ``u_fifo_trail``
     - 11,534
     - 6,160.0
     - 16
     - 526.3
     - lead FIFO ``stage_count_q`` to ``count_q``
   * - ``u_compare``
     - 2,929
     - 412.3
     - 0
     - 845.8
     - ``rst_n`` to ``cut_q``
   * - ``u_store_buf``
     - 81,403
     - 10,924.6
     - 0
     - 304.6
     - lead FIFO ``stage_count_q`` to ``sb_full_q``
   * - ``u_lead_port``
     - 7,916
     - 1,088.6
     - 0
     - 311.3
     - ``s_lead_araddr`` to ``u_rd.slot_data``
   * - ``u_load_repl``
     - 10,177
     - 2,546.7
     - 4
     - 385.7
     - ``u_log.head_q`` to ``u_log.tail_q``
   * - ``u_axi_mux``
     - 3,243
     - 480.7
     - 0
     - 573.7
     - ``rst_n`` to ``u_r_skid.skid_q``
   * - ``u_irq_sync``
     - 3,872
     - 472.1
     - 0
     - -256.0
     - ``mptr_q`` to ``trail_irq_q``
   * - ``u_checkpoint``
     - 6,322
     - 933.4
     - 0
     - 737.9
     - register file ``mode_act_q`` to ``pc_q``
   * - ``u_recovery``
     - 1,036
     - 129.5
     - 0
     - 293.7
     - interrupt synchronizer ``mptr_q`` to ``fence_en_q``
   * - ``u_fault_mgr``
     - 1,838
     - 214.9
     - 0
     - 897.6
     - ``rst_n`` to ``leak_count_q``
   * - ``u_regs``
     - 3,412
     - 460.0
     - 0
     - 859.0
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

Paths that miss
---------------

All 28 failing endpoints lie in the interrupt synchronizer. Every one starts at the match
pointer ``mptr_q``, which selects three log entries for the replay walk of the two lead
slots. The walk decides the next tail and match pointer and the log writes, and the
trailing side then reads these same-cycle values (``mptr_next``, ``tail_next`` and
``log_next``) to deliver events and to move the trailing fence.

.. list-table::
   :header-rows: 1

   * - Endpoint
     - Slack (ps)
   * - ``trail_irq_q``
     - -256.0
   * - ``trail_nmi_q``
     - -224.5
   * - ``trail_fence_seq_q``
     - -189.6
   * - ``tptr_q``
     - -100.7
   * - ``tstep_q``
     - -21.5

The recovery sequencer's ``fence_en_q`` ends the same walk through the lead fence request
and still meets with 293.7 ps.

We propose two changes to the unit's owner, in this order:

- Prefetch the three entries at the match pointer and their retained flags into registers,
  computed from the next pointer and ``log_next``. The walk then starts at flops instead
  of an eight-way read, and the cycle behaviour is unchanged.
- Let the trailing delivery and the trailing fence read the registered log, match pointer
  and tail. An entry then reaches the trailing side one cycle after the lead logs it. This
  removes the walk from every failing path, but it moves the cycle in which
  ``trail_irq`` can rise when the trailing core already waits at the event's number, and
  the trailing fence must then hold the trailing core one record earlier for that cycle.
  It needs the owner's check against the interrupt delivery rules of the interface
  specification before it is taken.

What was run
------------

- ``make synth`` on the whole design, which also wrote the figures above.
- ``make lint-rtl`` and ``make elab`` after the change to the register file, both clean
  for that unit. No unit test of the register file is in the suite yet.

What was not run:

- No layout of the whole design and no ``make pnr``. The layout settings were tried on the
  compare unit alone, which reached a routed layout. No figure of that trial is recorded
  here, because no make target measured it.
- No hold timing, no fast corner, no equivalence proof of the netlist and no gate-level
  simulation.
