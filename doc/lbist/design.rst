Henrietta-LSC logic BIST design
===============================

The logic BIST is six units around one run sequencer. ``hlsc_lbist_ctrl`` steps through
the phases of a run and tells ``hlsc_lbist_occ`` its next state every cycle. The clock
controller turns that into the CUT clock enable and scan enable, both flops, and tells the
datapath in which cycles a shift edge falls. The decompressor feeds the chains,
the compactor takes their scan-out, and the MISR signs the tagged samples and decides the
result. The register file holds the configuration and checks every request. The top level
holds no logic and only adapts the flat ports to the unit interfaces.

Block overview
--------------

.. list-table::
   :header-rows: 1
   :widths: 20 44 22 14

   * - unit
     - job
     - storage
     - pipeline stages
   * - ``hlsc_lbist_regs``
     - APB4 registers, key and start checks, status, interrupt.
     - Configuration, chain mask, IRQ bits.
     - 0 (decode in the access phase)
   * - ``hlsc_lbist_ctrl``
     - Run sequencer, pattern and shift counters, exit sequence, CUT reset and test
       mode, latched test pins, pin alarm, compressed load window.
     - State, counters, status flags.
     - 1
   * - ``hlsc_lbist_occ``
     - Tester enable flops, settle and capture timer, shift divider, clock enable and
       scan enable, clock gate.
     - Timer, slot counter, two enables.
     - 1, tester pins 2
   * - ``hlsc_lbist_decomp``
     - PRPG and channel injection, phase shifter, scan-in flops, bypass links.
     - PRPG_W + CHAINS + CHANNELS flops.
     - 1
   * - ``hlsc_lbist_compact``
     - Scan-out flops, chain masks, two XOR levels, tester scan-out.
     - 2 x CHAINS + MISR_W + CHANNELS flops.
     - 3
   * - ``hlsc_lbist_misr``
     - MISR, sample counter, comparator copies, result pair and cause.
     - MISR, sample counters, four copies.
     - 1

``hlsc_clk_gate`` is the only latch in the design. Its behavioural model is open while
``clk`` is low and gives ``gclk = clk & latched enable``. Synthesis maps it onto the kit's
integrated clock-gate cell.

The top level checks the parameters at elaboration. Besides the ranges of the
specification it refuses a key-on SE settle count below ``SE_SETTLE_MIN``, a compressed
window whose MASK_CYCLES + FILL_CYCLES fall short of ``SE_SETTLE_MIN``, a key-on mask of
every chain, and more chains than the phase-shifter table holds for the PRPG width (16 for
8 bits, 64 for 16 bits). ``SE_SETTLE_MIN`` itself reaches only the register file and the
checkers.

How the units meet
~~~~~~~~~~~~~~~~~~

- ``cfg_bus`` (``hlsc_lbist_cfg_if``) carries CONFIG, PATTERNS, SEED, EXPECT and
  CHAIN_MASK from the registers. They cannot change while BUSY reads 1.
- ``cmd_bus`` (``hlsc_lbist_cmd_if``) carries the accepted START and ABORT pulses to the
  sequencer and its status back, with the pin event and the run-end pulse for IRQ_STATUS.
- ``occ_bus`` (``hlsc_lbist_occ_if``) carries the sequencer's state and next state to the
  clock controller, and ``step_last``, ``shift_edge`` and the registered ``ate_se`` back.
  The datapath units read ``shift_edge`` from it.
- ``dp_bus`` (``hlsc_lbist_dp_if``) carries the mode flags, init, the unload tag enable,
  the window parts and the compare strobes to the datapath.
- ``chan_bus`` (``hlsc_lbist_chan_if``) carries the registered ``ate_si`` from the
  decompressor to the per-pattern mask.
- ``line_bus`` (``hlsc_lbist_line_if``) carries the compactor lines and their tag to the
  MISR.
- ``res_bus`` (``hlsc_lbist_res_if``) carries the signature, result and cause to STATUS.

Run sequencer
-------------

The sequencer state is the phase of the current cycle. Every CUT port is a flop, so the
clock controller computes the enables for the next cycle from the next state, and every
terminal count is a flag that is ready before the cycle that uses it.

.. list-table::
   :header-rows: 1
   :widths: 18 30 20 32

   * - state
     - cycles
     - PHASE
     - CUT clock and ``cut_se``
   * - ``SEQ_BOOT``
     - r
     - 1 for key-on, else 0
     - reset values
   * - ``SEQ_START``
     - a - 1 of a software start
     - 1
     - free, low
   * - ``SEQ_INIT``
     - a to L(0) - 1
     - 1
     - stopped, high
   * - ``SEQ_LOAD``
     - L(l) to L(l) + N x D - 1
     - 2
     - edge when the slot counter is D - 1, high
   * - ``SEQ_SETTLE_IN``
     - S cycles from L(l) + N x D
     - 3
     - stopped, low
   * - ``SEQ_CAPTURE``
     - C cycles
     - 4
     - free, low
   * - ``SEQ_SETTLE_OUT``
     - S cycles before L(l + 1)
     - 3
     - stopped, high
   * - ``SEQ_EXIT_SETTLE``
     - e0 to e0 + S - 1
     - 5
     - stopped, low
   * - ``SEQ_EXIT_RESET``
     - e0 + S to d - 1
     - 6
     - free, low
   * - ``SEQ_IDLE``, ``SEQ_ATE``
     - mission, ATE state
     - 0, 7
     - free and low, or the tester's

The init actions happen at the end of ``SEQ_START`` (or of ``SEQ_BOOT`` when a key-on run
follows). ``SEQ_LOAD`` ends at the shift edge that the shift counter's last flag marks, and
goes to ``SEQ_EXIT_SETTLE`` when the last-load flag is set. That flag is set at the end of
a capture when the pattern counter equals P - 1, which is kept in a register because
PATTERNS is stable during a run. The settle and capture steps run on a 4-bit down timer in
the clock controller that is loaded on entry to the step and flags its last cycle one
cycle ahead. The exit reset runs on an 8-bit counter loaded with CUT_RST_CYCLES.

``cut_test_mode`` falls when the exit counter is at 1 in the mission, so it is low in the
last cycle of the exit sequence, and ``cut_rst_n`` rises one cycle later, in cycle d. BUSY
is a flop of the next state and falls at the edge where ``cut_rst_n`` rises, so it reads 1
up to d - 1 and 0 from d, together with the outcome. This holds for the exit that follows a
reset as well. A START in cycle d - 1 is refused because BUSY still reads 1, so the
sequencer always leaves the exit sequence for ``SEQ_IDLE`` or ``SEQ_ATE``.

Reset and key-on
~~~~~~~~~~~~~~~~

The pins ``keyon_en``, ``ate_mode`` and ``ate_bypass`` are loaded into flops in every reset
cycle and held afterwards. Every other flop has a synchronous reset, and the clock-enable
flop resets to 1 so that the CUT clock runs free in reset. ``SEQ_BOOT`` decides in cycle r.
A key-on run does its init at E(r), so a = r + 1. Otherwise the next state is
``SEQ_EXIT_SETTLE`` and e0 = r + 1. The key-on flag behind STATUS.KEYON resets to 0 and is
written at every init, with 1 from ``SEQ_BOOT`` and 0 from ``SEQ_START``. In the ATE states
the exit sequence ends in ``SEQ_ATE`` with test mode held high. The pin alarm compares the
pins with the latched copies from cycle r on.

Abort
~~~~~

An accepted ABORT in cycle x sets ``aborted_q`` and ``abort_pending_q`` at E(x). At E(x + 1)
a run that is still before its exit sequence moves to ``SEQ_EXIT_SETTLE``, so e0 = x + 2
and the edge of cycle x + 1 keeps the enable already decided for it. A run already in its
exit sequence runs on, and only the cause changes. When the run's own exit starts in cycle
x + 1 the abort also only sets the cause. The decide strobe of cycle d - 1 reads
``aborted_q``, so an ABORT in that cycle would come too late. The register file refuses it
on the run-end pulse of the same cycle.

Clock controller
----------------

``ate_se`` and ``ate_capture`` pass through one input flop each. In ``SEQ_ATE`` the scan
enable flop takes the registered ``ate_se``, so ``cut_se`` in cycle n + 2 is ``ate_se`` of
cycle n. In the compressed state the clock enable takes the shift part of the load window,
or the registered capture request while the registered scan enable is low. In bypass it
takes the registered capture request alone, whatever the scan enable is. The tester thus
times shifts and captures alike and can hold the clock while ``cut_se`` settles.

In a load the slot counter runs from 0 to D - 1 and wraps through the mask D - 1 (D is a
power of two). The enable for the next cycle is set when the next slot count equals D - 1,
which places the shift edges at L(l) + i x D + D - 1. ``shift_edge`` is the AND of the two
enable flops, so it is true in exactly the cycles that end with a CUT shift edge.

Datapath
--------

PRPG and decompressor
~~~~~~~~~~~~~~~~~~~~~

The PRPG is a Galois register over the polynomial of the package table. At init it takes
SEED, and the scan-in flops take the phase shifter of SEED. At each shift edge of a run
the PRPG steps and the scan-in flops take the phase shifter of the stepped value, so shift
edge n of a run shifts in PS(A^n(SEED)).

In a compressed load window the sequencer counts the window from the registered
``ate_se``. The PRPG is cleared in the mask cycles and then steps with the registered
channel bits injected at stages h x PRPG_W / CHANNELS in every fill and shift cycle. The
scan-in flops take the phase shifter of the current PRPG in the same cycles, so they lag
the PRPG by one step, and shift edge s finds PS(R(FILL_CYCLES + s)).

In bypass the scan-in flop of chain h x G follows the registered ``ate_si[h]`` every cycle,
and the scan-in flop of every other chain is the link flop that takes the previous chain's
``cut_so`` at a shift edge. The link flops and the scan-out flops reset to 0.

Compactor and valid tags
~~~~~~~~~~~~~~~~~~~~~~~~

The scan-out flops take ``cut_so`` at shift edges only, with masked chains forced to 0.
The mask is CHAIN_MASK in a run and the per-pattern mask in the compressed state. The
per-pattern mask is a shift register that takes CHANNELS bits in each mask cycle, so the
bits of mask cycle k end in chains k x CHANNELS to k x CHANNELS + CHANNELS - 1. It is
complete before the first shift of its window and is not touched again until the next
window, whose first mask cycle comes after the last scan-out sample of the current one.

The tag is set with the sample when a shift edge falls in a load after the first (from the
sequencer's unload flag) or in a compressed window. It moves with the data.

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - cycle
     - register
     - contents
   * - n
     - shift edge at E(n)
     - ``cut_so`` is sampled
   * - n + 1
     - scan-out flops
     - masked sample and tag
   * - n + 2
     - compactor lines
     - XOR of chains i mod MISR_W, tag
   * - n + 3
     - MISR or ``ate_so``
     - MISR stepped, or XOR of lines j mod CHANNELS when tagged

In bypass ``ate_so[h]`` is the scan-out flop of the group's last chain, registered once,
which gives the latency of two cycles from the shift edge.

MISR and compare
~~~~~~~~~~~~~~~~

The init sets the MISR to all ones and clears the sample counter, so a CUT whose scan-out
stays 0 never signs to 0, while SIGNATURE reads 0 after reset. The MISR and the sample
counter step on every tagged line in a run. The expected count P x N is a registered
product of PATTERNS and the constant N. Two cycles before the end of the run (cycle d - 2,
the freeze strobe) the four comparator copies and the count check are loaded. The MISR has
taken its last sample by then, because d - 2 = e0 + S + CUT_RST_CYCLES - 1 is at least e0 +
2. In cycle d - 1 (the decide strobe) the two equalities and the cause priority are
evaluated and the result pair and cause are written.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - hierarchical name
     - contents
   * - ``u_misr.copy_a_signature_q``
     - signature, comparator A
   * - ``u_misr.copy_a_expect_q``
     - EXPECT, comparator A
   * - ``u_misr.copy_b_signature_n_q``
     - inverted signature, comparator B
   * - ``u_misr.copy_b_expect_n_q``
     - inverted EXPECT, comparator B

These four are the names the testbench may force to make the comparators disagree. They
are loaded at E(d - 2) and read in cycle d - 1, so a force must hold across cycle d - 1.
The names are relative to ``hlsc_lbist_top``.

The cause is ABORT when the run was aborted, then INCOMPLETE when the pattern or sample
count is short, then DISAGREE, MISMATCH and PASS. Only PASS writes 01.

Registers
---------

Every check is made in the access phase against the state of that cycle, so a START or an
ABORT sees BUSY as STATUS would read it. The access phase is ``psel``, ``penable`` and the
ready flop together, and ``apb_prdata`` and ``apb_pslverr`` are 0 outside it. The accepted
START reaches the sequencer in the same cycle, which puts the init in cycle x + 1. ABORT is
accepted while BUSY is set by a run, which ``run_active`` tells apart from the exit
sequence of a reset, and not in the run's last cycle.

A START also needs PATTERNS and SEED nonzero, CONFIG.SE_SETTLE of at least
``SE_SETTLE_MIN`` and one chain unmasked. The last test is an AND over the CHAIN_MASK flops,
which holds only CHAINS bits, so the bits above read 0 and take no write.

IRQ_STATUS.DONE is set by the run-end pulse of cycle d - 1 and reads 1 from cycle d, with
``lbist_done`` and the fall of BUSY. IRQ_STATUS.ALARM and STATUS.PIN_ALARM are set at the
end of the cycle in which a pin differs. ``irq`` is a flop of the enabled status bits.

How the timing figures are met
------------------------------

- Pattern period T = N x D + 2 x S + C. A load is N x D cycles, each settle S and the
  capture C, and no state adds a cycle between them.
- Run start. A software START accepted in cycle x is taken by the sequencer at E(x),
  ``SEQ_START`` is cycle x + 1 and a = x + 2. BUSY is set at E(x). A key-on run does its
  init in ``SEQ_BOOT``, so a = r + 1.
- Load start L(l) = a + S + l x T. ``SEQ_INIT`` lasts S cycles from a.
- Exit. ``SEQ_LOAD`` of load P leaves at its last shift edge, so e0 = L(P) + N x D. The
  exit takes S cycles with the clock stopped and CUT_RST_CYCLES + 1 free cycles with
  ``cut_rst_n`` low, so d = e0 + S + CUT_RST_CYCLES + 1.
- Result latency. The last unload edge is e0 - 1, and d - (e0 - 1) = S + CUT_RST_CYCLES +
  2. The compare needs only the two cycles before d, which the exit always provides.
- Abort, e0 = x + 2, as described above.
- BUSY reads 1 from x + 1 (or a) to d - 1 and 0 from d.
- ATE window. The window counter sees ``ate_se`` of cycle w in cycle w + 1, where it
  counts mask cycle 0. The enable for shift edge s is set in window cycle MASK_CYCLES +
  FILL_CYCLES + s, so the edge falls in cycle w + MASK_CYCLES + FILL_CYCLES + 2 + s, and its
  sample reaches ``ate_so`` three cycles later. ``cut_se`` rises in cycle w + 2, so the
  first shift edge comes MASK_CYCLES + FILL_CYCLES cycles after it.
- Bypass. A bit on ``ate_si`` in cycle n is in the head scan-in flop in cycle n + 2, when
  the shift edge requested by ``ate_capture`` and ``ate_se`` of cycle n falls.

Timing at 333 MHz
-----------------

Every CUT port and every output except ``cut_clk``, ``apb_prdata`` and ``apb_pslverr`` is a
flop. The longest control path runs from the APB inputs through the START check into the
sequencer's next state and the enable decode. It is a few gates deep because every terminal
count (shift, pattern, timer, exit counter) is a registered flag or a compare on at most 8
bits. The START check's AND over the chain mask (1,024 inputs at most) starts at flops
only, so it settles in parallel with the address decode. The sample counter (28 bits at N =
4,096) and the product P x N are the only wide arithmetic, and each has a full cycle. The
phase shifter is a three-input XOR behind a three-way mux. Each compactor level is one
registered XOR tree (CHAINS / MISR_W inputs per line and MISR_W / CHANNELS per pin). The
two 32-bit equalities and the cause priority fit in the decide cycle.

Assertions
----------

Each unit has a checker module bound to it. They check the start and abort handshakes,
the sequencer's legal states and step lengths, the exit sequence order, the enables in
each state and the tester latency, the PRPG and scan-in flops moving only at their edges,
the tag pipeline and the masked scan-out, the result pair and its cause ranking, BUSY
against the state and the CUT reset release, and the APB responder. The scan protocol at
the CUT ports has a checker of its own bound to the top. In the ATE states it checks that
every bypass edge follows ``ate_capture``, that a compressed window shifts on its own
schedule, that captures follow ``ate_capture`` with ``ate_se`` low, and that no edge falls
within ``SE_SETTLE_MIN`` cycles of a change of ``cut_se``.
