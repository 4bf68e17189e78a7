Henrietta-LSC logic BIST interface
==================================

The logic BIST ``hlsc_lbist_top`` tests a circuit under test (CUT) whose flops the
integrator has stitched into scan chains. After reset, and on request from software, it
loads pseudo-random patterns into the chains, applies at-speed capture pulses, compacts the
unloaded responses into a MISR and compares the signature with an expected value. The
result reaches the safety manager as a complementary pair in the cycle in which the CUT
leaves reset, so the safety manager decides whether the CUT may take up its mission. In manufacturing test the same decompressor and compactor serve a tester as scan
compression, or the chains are linked into a few long chains in bypass mode.

The block is an IP of its own. It shares no package, interface or file list with the
lockstep subsystem. Constants, polynomials and register offsets are those of the package
``hlsc_lbist_pkg``, and the phase-shifter table is the generated package
``hlsc_lbist_phase_pkg``.

Conventions
-----------

- Every port is synchronous to ``clk``. "Cycle n" is one period of ``clk``, and a signal's
  value in cycle n is the value sampled at the rising edge E(n) that ends it. A flop
  written at E(n) shows its new value in cycle n + 1.
- A CUT edge in cycle n is a rising edge of ``cut_clk`` at E(n). It happens exactly when the
  clock-gate enable flop holds 1 in cycle n. A shift edge is a CUT edge with ``cut_se`` high
  in that cycle, and a capture edge one with ``cut_se`` low.
- N is CHAIN_LEN, D the shift divider (1, 2, 4 or 8), S the SE settle count (1 to 15), C
  the number of capture pulses (1 or 2) and P the pattern count of a run.
- Chain c holds cells 0 (scan-in end) to N - 1 (scan-out end). A shift edge moves
  ``cut_si[c]`` into cell 0 and every cell k into cell k + 1. ``cut_so[c]`` is cell N - 1.
  The CUT shifts and the block samples ``cut_so`` at the same edge, so a sample holds the
  value that cell N - 1 had before the edge.

Parameters
----------

.. list-table::
   :header-rows: 1
   :widths: 26 14 60

   * - parameter
     - default
     - meaning
   * - ``CHAINS``
     - 64
     - Scan chains. A multiple of ``CHANNELS``, and either a multiple of ``MISR_W`` or a
       divisor of it. At most 1,024.
   * - ``CHAIN_LEN``
     - 128
     - Cells in the longest chain. The integrator pads shorter chains. 2 to 4,096.
   * - ``CHANNELS``
     - 4
     - Tester scan channels. Divides ``PRPG_W`` and ``MISR_W``.
   * - ``PRPG_W``, ``MISR_W``
     - 32, 32
     - PRPG and MISR widths, each 8, 16 or 32.
   * - ``SE_SETTLE_MIN``
     - 1
     - Fewest SE settle cycles the CUT needs, 1 to 15. The integrator's pipeline on
       ``cut_se`` must reach every scan flop within this many cycles.
   * - ``CUT_RST_CYCLES``
     - 16
     - Counted CUT reset edges of the exit sequence, 2 to 255.
   * - ``KEYON_SEED``
     - 0x2545_F491
     - Key-on profile, and the reset value of SEED. Nonzero in its low PRPG_W bits.
       SEED holds only those bits.
   * - ``KEYON_PATTERNS``
     - 4,096
     - Key-on pattern count, reset value of PATTERNS. 1 to 65,535.
   * - ``KEYON_EXPECT``
     - 0
     - Expected key-on signature, reset value of EXPECT. It is fixed with the CUT netlist.
   * - ``KEYON_CHAIN_MASK``
     - 0
     - Static chain mask of the key-on profile, CHAINS bits, reset value of CHAIN_MASK. It
       leaves at least one chain unmasked.
   * - ``KEYON_SHIFT_DIV``
     - 2
     - Shift divider D of the key-on profile: 1, 2, 4 or 8.
   * - ``KEYON_SE_SETTLE``
     - 2
     - SE settle count S of the key-on profile, ``SE_SETTLE_MIN`` to 15.
   * - ``KEYON_CAPTURE_PULSES``
     - 2
     - Capture pulses C of the key-on profile, 1 or 2.

``CHAINS`` is at most 16 with an 8-bit PRPG and at most 64 with a 16-bit one, because the
phase-shifter table holds distinct tap sets only for so many chains. MASK_CYCLES +
FILL_CYCLES (below) is at least ``SE_SETTLE_MIN``. An illegal parameter value stops
elaboration with an error.

Ports
-----

Every output comes from a flop, except ``apb_prdata`` and ``apb_pslverr``, which also
depend on the APB inputs of the same cycle, and ``cut_clk``, which is the gated clock. The
"reset" column gives the value that an output holds from the first reset edge, the rising
edge of ``clk`` at which ``rst_n`` is first sampled low, for as long as ``rst_n`` stays
low.

.. list-table::
   :header-rows: 1
   :widths: 22 6 12 8 52

   * - port
     - dir
     - width
     - reset
     - description
   * - ``clk``
     - in
     - 1
     -
     - Block clock, about 333 MHz. It is also the CUT's clock.
   * - ``rst_n``
     - in
     - 1
     -
     - Synchronous reset, active low.
   * - ``keyon_en``
     - in
     - 1
     -
     - Strap. Sampled while ``rst_n`` is low. A key-on run follows reset when the sampled
       value is 1 and the latched ATE mode is off.
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``
     - in
     - 1 each
     -
     - APB4 control.
   * - ``apb_paddr``
     - in
     - 12
     -
     - Byte address. Bits 1:0 are ignored.
   * - ``apb_pwdata``
     - in
     - 32
     -
     - Write data.
   * - ``apb_pstrb``
     - in
     - 4
     -
     - Write strobes. A write with any strobe low is refused (PSLVERR).
   * - ``apb_pprot``
     - in
     - 3
     -
     - Ignored.
   * - ``apb_prdata``
     - out
     - 32
     - 0
     - Read data, valid in the access phase of a read. 0 in every other cycle.
   * - ``apb_pready``
     - out
     - 1
     - 0
     - Low in reset and in the first cycle after it, high in every other cycle. No access
       waits.
   * - ``apb_pslverr``
     - out
     - 1
     - 0
     - Error of an access, in its access phase.
   * - ``irq``
     - out
     - 1
     - 0
     - Level interrupt, one cycle after a bit of IRQ_STATUS and IRQ_ENABLE are both set.
   * - ``lbist_done``
     - out
     - 1
     - 0
     - The latest run has ended. Cleared when a run starts.
   * - ``lbist_result``
     - out
     - 2
     - 10
     - 01 passed, 10 not passed. 00 and 11 never occur.
   * - ``ate_mode``, ``ate_bypass``
     - in
     - 1 each
     -
     - Test pins. Latched while ``rst_n`` is low, compared with the latched copy after.
   * - ``ate_se``, ``ate_capture``
     - in
     - 1 each
     -
     - Tester scan enable and capture request, used only in a latched ATE mode.
   * - ``ate_si``
     - in
     - CHANNELS
     -
     - Tester scan-in channels, used only in a latched ATE mode.
   * - ``ate_so``
     - out
     - CHANNELS
     - 0
     - Tester scan-out channels. 0 outside the latched ATE modes.
   * - ``cut_clk``
     - out
     - 1
     - runs
     - ``clk`` through the clock gate. Runs free in reset.
   * - ``cut_se``
     - out
     - 1
     - 0
     - Scan enable.
   * - ``cut_test_mode``
     - out
     - 1
     - 1
     - Holds the CUT's outputs and blocks the CUT's own resets.
   * - ``cut_rst_n``
     - out
     - 1
     - 0
     - Reset request to the CUT, active low. It acts whatever ``cut_test_mode`` is.
   * - ``cut_si``
     - out
     - CHAINS
     - 0
     - Scan-in of every chain.
   * - ``cut_so``
     - in
     - CHAINS
     -
     - Scan-out of every chain.

``cut_se`` has a high fanout and the integrator may pipeline it, on ``clk`` and never on
``cut_clk``, so long as it reaches every scan flop within ``SE_SETTLE_MIN`` cycles. A start
with a smaller SE settle count is refused, so every S that the block uses covers the
pipeline.

Operating states
----------------

After reset the block is in one of three states, chosen by the pins sampled in reset:

.. list-table::
   :header-rows: 1
   :widths: 22 14 64

   * - latched pins
     - state
     - behaviour
   * - ``ate_mode`` = 0
     - mission
     - The CUT clock runs free, ``cut_se`` and ``cut_test_mode`` are low and ``cut_rst_n``
       is high. Software may start an LBIST run. A key-on run follows reset when
       ``keyon_en`` was sampled high.
   * - ``ate_mode`` = 1, ``ate_bypass`` = 0
     - ATE compressed
     - The tester loads patterns through the decompressor and observes the compactor.
   * - ``ate_mode`` = 1, ``ate_bypass`` = 1
     - ATE bypass
     - The chains are linked into CHANNELS long chains.

The pins are sampled at every reset edge and the last sample holds until the next reset,
so the board keeps them stable over the whole reset. From the first cycle after reset, a cycle in
which ``ate_mode`` or ``ate_bypass`` differs from its latched copy sets STATUS.PIN_ALARM
and IRQ_STATUS.ALARM. After reset the pins never change the state, so a glitch on a test pad cannot take over
the CUT clock. To enter test, the tester sets the pins and then resets the block.

Reset and the exit sequence
---------------------------

Every way out of a run, and every reset, ends in one exit sequence, so the CUT never starts
its mission on scan data. Let e0 be the first cycle of the sequence:

1. From cycle e0 the CUT clock is stopped and ``cut_se`` is low. Cycles e0 to e0 + S - 1
   pass with no CUT edge.
2. From cycle e0 + S ``cut_rst_n`` is low and the CUT clock runs free. The edges of cycles
   e0 + S to e0 + S + CUT_RST_CYCLES - 1 are the counted reset edges.
3. In cycle e0 + S + CUT_RST_CYCLES ``cut_test_mode`` falls while ``cut_rst_n`` is still
   low, so the CUT gets one more reset edge. From cycle e0 + S + CUT_RST_CYCLES + 1
   ``cut_rst_n`` is high.

The sequence thus takes S + CUT_RST_CYCLES + 1 cycles, and the CUT clock runs free from
cycle e0 + S on.

While ``rst_n`` is low every output holds its reset value, so the CUT clock runs free with
``cut_se`` low, ``cut_rst_n`` low and ``cut_test_mode`` high. Let r be the first cycle
after reset, the first cycle in which ``rst_n`` is high. The CUT gets an edge in cycle r as
well. Edges in reset and in cycle r are not counted and may fall inside the settle time of
``cut_se``, which the reset changed. Then:

- if a key-on run follows, it starts with its init in cycle r (below);
- otherwise the exit sequence runs with e0 = r + 1 and S taken from CONFIG.SE_SETTLE, which
  holds its reset value. In mission state it ends with ``cut_test_mode`` low. In the ATE
  states ``cut_test_mode`` stays high and ``cut_rst_n`` still rises, and the CUT clock
  stops after the reset edge of cycle e0 + S + CUT_RST_CYCLES. From then on it moves only
  on the tester's commands, and the CUT holds its reset state until the first of them. The tester pins are
  followed from cycle r + S + CUT_RST_CYCLES + 2, in which ``cut_rst_n`` rises. The tester
  holds ``ate_se`` and ``ate_capture`` low up to and including that cycle.

A reset in the middle of a run therefore gives the CUT at least CUT_RST_CYCLES reset edges
after the reset ends, counted from the point where ``cut_se`` has settled, before the
mission can start. STATUS.BUSY reads 1 during the exit sequence that follows a reset, from
cycle r + 1 up to the cycle before ``cut_rst_n`` rises (r + S + CUT_RST_CYCLES + 1). That sequence does not raise ``lbist_done``,
which stays 0 until a run ends.

LBIST run
---------

A run starts by key-on or by a software start (CTRL.START). Let a be the first cycle of the
run. For a key-on run a = r + 1. For a software start whose APB access phase is in cycle x,
a = x + 2. In cycle a - 1 the controller is in init, and at E(a - 1):

- the PRPG is loaded with SEED and the scan-in flops with the phase shifter of SEED, so the
  first shift edge takes a known bit on every chain;
- the MISR is set to all ones, and the pattern counter and the sample counter are cleared;
- ``cut_se``, ``cut_test_mode`` and ``cut_rst_n`` become 1 and the CUT clock stops;
- ``lbist_done`` becomes 0 and the result 10 with cause RUNNING, and STATUS.KEYON becomes 1
  for a key-on run and 0 for a software run.

The run then takes P patterns. Load l (l = 0 to P) starts in cycle

    L(l) = a + S + l x T, with the pattern period T = N x D + 2 x S + C.

Within every load and capture window:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - cycles
     - activity
   * - L(l) + i x D + D - 1, i = 0 to N - 1
     - shift edges of load l, with ``cut_se`` high
   * - L(l) + N x D
     - ``cut_se`` low with the clock stopped (for l < P)
   * - L(l) + N x D + S + k, k = 0 to C - 1
     - capture edges of pattern l, at full rate (for l < P)
   * - L(l) + N x D + S + C
     - ``cut_se`` high with the clock stopped, S cycles before load l + 1 (for l < P)

No CUT edge happens in any other cycle of the run. ``cut_se`` changes only at the cycles
named in the table, and the clock is stopped for S cycles after every change, so no edge
falls within S cycles of an SE change. The PRPG and the scan-in flops advance only at shift
edges, so ``cut_si`` changes only right after an edge.

The load of pattern l unloads the response to pattern l - 1. Load 0 unloads the CUT's
state from before the run, which can be unknown, and never reaches the MISR. After the
capture of pattern P - 1 the final load P unloads its response. Its shift-in bits stay in
the chains until the exit sequence resets the CUT.

The exit sequence follows load P with e0 = L(P) + N x D, in the cycle after the last shift
edge. Meanwhile the compactor drains, the MISR takes its last sample and the two
comparators decide. ``lbist_done``, ``lbist_result``, STATUS.DONE, STATUS.RESULT,
STATUS.CAUSE and IRQ_STATUS.DONE take the outcome in cycle d = e0 + S + CUT_RST_CYCLES +
1, the cycle in which ``cut_rst_n`` rises. STATUS.BUSY reads 1 from cycle x + 1 (cycle a
for a key-on run) to cycle d - 1, and 0 from cycle d, together with the outcome. Every exit
of a run, also after an abort, has d = e0 + S + CUT_RST_CYCLES + 1, and STATUS.CAUSE reads
RUNNING until d.

Timing figures
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 36 40 24

   * - figure
     - value
     - default profile
   * - pattern period T
     - N x D + 2 x S + C
     - 262 cycles
   * - result latency, last unload edge to ``lbist_done``
     - S + CUT_RST_CYCLES + 2
     - 20 cycles
   * - run, first cycle a to the cycle d in which ``lbist_done`` rises
     - d - a = 2 x S + P x T + N x D + CUT_RST_CYCLES + 1
     - 1,073,429 cycles
   * - key-on run, first cycle after reset r to d
     - d - r = d - a + 1
     - 1,073,430 cycles, 3.22 ms at 3.0 ns

The plan's budgets are a pattern period of at most N x D + 2 x S + C + 2 cycles, a result
latency of at most (compactor drain + 2) + S + CUT_RST_CYCLES + 2 cycles, and a key-on run
within 3.5 ms of reset release at 333 MHz. The figures above meet all three.

Valid tags and the MISR
~~~~~~~~~~~~~~~~~~~~~~~

Every scan-out sample carries a valid tag through the same registers as its data. The tag
is set on the shift edges of loads 1 to P and clear in every other cycle. The MISR advances
only on a tagged sample, so it takes exactly P x N samples whatever D is, the samples of
load 0 never reach it, and the last sample of load P always does. The sample of the shift
edge in cycle n is in the scan-out flops in cycle n + 1, in the compactor lines in cycle
n + 2, and in the MISR in cycle n + 3.

Result
~~~~~~

The result is a complementary pair: 01 passed, 10 not passed. STATUS.CAUSE says why.

.. list-table::
   :header-rows: 1
   :widths: 10 16 74

   * - CAUSE
     - name
     - meaning
   * - 0
     - NONE
     - No run since reset. Result 10.
   * - 1
     - RUNNING
     - A run is under way. Result 10.
   * - 2
     - PASS
     - Every pattern ran and both comparators found the signature equal to EXPECT. Result 01.
   * - 3
     - MISMATCH
     - Both comparators found the signature different from EXPECT. Result 10.
   * - 4
     - DISAGREE
     - The two comparators disagreed. Result 10.
   * - 5
     - ABORT
     - The run was aborted. Result 10.
   * - 6
     - INCOMPLETE
     - The pattern counter or the sample counter did not reach P or P x N. Result 10.

The two comparators each work on their own registered copy of the signature and of EXPECT.
The second copy is stored inverted. The copies and the two result bits carry a
``dont_touch`` attribute, because synthesis otherwise merges a register with its inverted
twin into one flop and drives both result bits from it. Pass needs both
comparators to find the copies equal, and the counters complete. The causes rank ABORT,
INCOMPLETE, DISAGREE, MISMATCH, the first that applies. 00 and 11 are never written, so one flipped bit
never turns a result into a pass, and the safety manager treats every value but 01 as not
passed. The result and ``lbist_done`` hold until the next run starts or reset.

Abort
~~~~~

CTRL.ABORT with the key, written while a run is under way and before cycle d - 1, ends the
run with result 10 and cause ABORT, whatever phase it is in. If the access phase is in cycle x and the run has not
yet reached its exit sequence, the exit sequence starts with e0 = x + 2. If the run's own
exit sequence starts in cycle x + 1, it goes on unchanged. The CUT can still
get the edge of cycle x + 1. An abort that arrives during the exit sequence of a run (after
the final load, during the compare, or during the reset edges) lets the sequence run on
unchanged and only sets the outcome. The outcome is fixed in cycle d - 1, so an abort whose
access phase is in that cycle is refused with PSLVERR, as is an abort during the exit
sequence that follows a reset, because no run is under way.

Scan compression for the tester
-------------------------------

The tester pins pass through one input flop each. ``ate_se`` and ``ate_capture`` reach the
CUT with a latency of two cycles: a cycle n in which the tester drives ``ate_capture`` high
with ``ate_se`` low gives a capture edge in cycle n + 2, and ``cut_se`` in cycle n + 2 is
``ate_se`` of cycle n. In both ATE states ``cut_test_mode`` is high and ``cut_rst_n`` high
once the exit sequence after reset has ended.

Compressed state
~~~~~~~~~~~~~~~~

A load window starts when the tester raises ``ate_se``. Let w be the first cycle in which
the tester drives it high after at least one cycle low, and v(k) the channel bits that it
drives on ``ate_si`` in cycle w + k. The window has three parts, with MASK_CYCLES = CHAINS
/ CHANNELS and FILL_CYCLES = PRPG_W / CHANNELS:

1. Mask, k = 0 to MASK_CYCLES - 1. Bit h of v(k) sets the per-pattern mask of chain k x
   CHANNELS + h. The mask applies to the unload of this window.
2. Fill, k = MASK_CYCLES to MASK_CYCLES + FILL_CYCLES - 1. The PRPG is cleared at the start
   of the window and takes the channel bits. With R(0) = 0 and j = k - MASK_CYCLES:

       R(j + 1) = A(R(j)) xor INJ(v(k)),

   where A is one PRPG step and INJ places bit h of v(k) on PRPG stage h x PRPG_W /
   CHANNELS.
3. Shift, k = MASK_CYCLES + FILL_CYCLES + s, s = 0 to N - 1. The injection goes on as in
   step 2. Shift edge s is in cycle w + MASK_CYCLES + FILL_CYCLES + 2 + s, and every chain c
   takes the phase shifter of R(FILL_CYCLES + s). After the window, chain c cell p thus
   holds PS_c(R(FILL_CYCLES + N - 1 - p)). The bits of the last cycle, v(MASK_CYCLES +
   FILL_CYCLES + N - 1), reach no chain.

The window lasts MASK_CYCLES + FILL_CYCLES + N cycles (152 at the defaults). After it the
CUT clock stays off until ``ate_se`` falls. A fall of ``ate_se`` inside a window ends the
window: if the tester drives it low first in cycle n, the window's shift edges that fall in
cycles up to n + 1 still happen and no later one does, and the next rise starts a new
window. Between the rise of ``cut_se`` in cycle w + 2 and the first shift edge the window
leaves MASK_CYCLES + FILL_CYCLES cycles, which covers the SE pipeline. While the tester holds ``ate_se`` low,
every cycle with ``ate_capture`` high gives one capture edge two cycles later, so the
tester forms the at-speed pulse pair and its own settle cycles. ``ate_capture`` is ignored
while ``ate_se`` is high.

The unload of shift edge s of a window is masked with that window's mask, compacted to
CHANNELS bits and shown on ``ate_so`` in cycle w + MASK_CYCLES + FILL_CYCLES + 5 + s.
``ate_so`` is 0 in every other cycle. The first window after reset unloads the CUT's reset
state.

Because the chains get a linear function of the injected bits, the tester finds the
channel bits for a pattern's care bits by solving a system over GF(2). A pattern whose care
bits give equations of too low a rank has no solution, which becomes likely as the care
bits approach the number of free variables, and the pattern generator splits it. The
tester leaves at least one cycle between the last shift edge of a window and a capture
edge, so that no capture is taken as the second edge of an at-speed pair.

Bypass state
~~~~~~~~~~~~

The chains are linked into CHANNELS long chains of G = CHAINS / CHANNELS chains each. Long
chain h is, in shift order: chain h x G, a link flop, chain h x G + 1, a link flop, and so on
up to chain h x G + G - 1, followed by its scan-out flop. The link flops and the scan-out
flop take their input at shift edges only, so the long chain has G x N + G - 1 stages from
``cut_si[h x G]`` to the scan-out flop.

In bypass ``ate_capture`` is the tester's clock request whatever ``ate_se`` is. A cycle n
in which the tester drives ``ate_se`` and ``ate_capture`` high gives a shift edge in cycle
n + 2, and chain h x G takes the bit that the tester drove on ``ate_si[h]`` in cycle n. With
``ate_se`` low, ``ate_capture`` gives capture edges as in the compressed state. The tester
thus keeps the clock stopped for at least ``SE_SETTLE_MIN`` cycles after every change of
``ate_se``, as the CUT's SE pipeline needs. The bit that the shift edge in cycle m takes
from the last chain of long chain h is on ``ate_so[h]`` from cycle m + 2, and changes only
two cycles after a later shift edge. No mask and no PRPG are used, and the link and
scan-out flops are 0 after reset.

PRPG, phase shifter, compactor and MISR
---------------------------------------

The PRPG and the MISR are internal-XOR (Galois) registers of width W over the polynomial
p(x) = x^W + sum of POLY[i] x^i, with POLY[0] = 1:

.. list-table::
   :header-rows: 1
   :widths: 12 44 44

   * - W
     - polynomial
     - POLY (bits W - 1 to 0)
   * - 8
     - x^8 + x^6 + x^5 + x^4 + 1
     - 0x71
   * - 16
     - x^16 + x^15 + x^13 + x^4 + 1
     - 0xA011
   * - 32
     - x^32 + x^22 + x^2 + x + 1
     - 0x0040_0007

One step with input vector u (zero for the PRPG outside compressed ATE mode) is:

    next[0] = s[W - 1] xor u[0]

    next[i] = s[i - 1] xor (POLY[i] and s[W - 1]) xor u[i], for i = 1 to W - 1

The PRPG advances once per shift edge in a run, and once per fill and shift cycle of a
compressed load window. In a run, shift edge n of the run (counting every shift edge of
loads 0 to P from 0) gives chain c the bit PS_c(A^n(SEED)).

The phase shifter gives chain c the XOR of three PRPG bits, PS_c(s) = s[t0] xor s[t1] xor
s[t2], with the taps from ``hlsc_lbist_phase_pkg``. A committed script generates that table
and checks that the three taps of a chain differ and that, for the default PRPG and 64
chains, no two chains receive sequences that overlap within CHAIN_LEN x 4,096 shifts. For
1,024 chains three taps of a 32-bit PRPG cannot keep that distance, and the table holds
them at least 16,384 shifts apart.

The compactor has two registered levels. The scan-out flop of chain i, forced to 0 when the
chain is masked, feeds line i mod MISR_W. Line j feeds scan-out pin j mod CHANNELS. An
error in one unmasked chain in one shift cycle therefore changes exactly one MISR line and
one pin. In an LBIST run the static CHAIN_MASK applies and the lines feed the MISR. In the
compressed ATE state the per-pattern mask applies and the pins drive ``ate_so``. Lines
above CHAINS - 1 (when CHAINS is less than MISR_W) are 0.

The MISR is set to all ones at the init of a run and steps with u = the compactor lines on
every tagged sample. Because it does not start from zero, a CUT whose scan-out stays at 0
gives a signature that depends on P x N and is not 0, so a zero EXPECT left at its default
never passes a dead CUT. The signature is its value after the last sample.

Registers
---------

APB4, 32-bit registers, 12-bit address, no wait states. Every field not named reads 0.

.. list-table::
   :header-rows: 1
   :widths: 10 16 8 66

   * - offset
     - name
     - access
     - fields
   * - 0x000
     - ID
     - RO
     - 0x4C42_0100: block code 0x4C42, version 1.0.
   * - 0x004
     - GEOMETRY
     - RO
     - [15:0] CHAINS, [31:16] CHAIN_LEN.
   * - 0x008
     - WIDTHS
     - RO
     - [7:0] CHANNELS, [15:8] PRPG_W, [23:16] MISR_W, [31:24] CUT_RST_CYCLES.
   * - 0x010
     - CTRL
     - WO
     - [0] START, [1] ABORT, [31:16] KEY. Reads 0. The key is 0xB157.
   * - 0x014
     - CONFIG
     - RW
     - [1:0] SHIFT_DIV (D = 1, 2, 4, 8), [7:4] SE_SETTLE (S), [8] TWO_PULSES (C = 2 when
       set). Reset: the key-on profile.
   * - 0x018
     - PATTERNS
     - RW
     - [15:0] P. Reset: ``KEYON_PATTERNS``.
   * - 0x01C
     - SEED
     - RW
     - [PRPG_W - 1:0]. Reset: ``KEYON_SEED``.
   * - 0x020
     - EXPECT
     - RW
     - [MISR_W - 1:0]. Reset: ``KEYON_EXPECT``.
   * - 0x024
     - STATUS
     - RO
     - [0] BUSY, [1] DONE, [3:2] RESULT, [6:4] CAUSE, [7] KEYON (the latest run was a
       key-on run, 0 after reset), [8] ATE_MODE, [9] ATE_BYPASS (latched), [10] PIN_ALARM (sticky until
       reset), [14:12] PHASE.
   * - 0x028
     - SIGNATURE
     - RO
     - [MISR_W - 1:0] the MISR. 0 after reset.
   * - 0x02C
     - PROGRESS
     - RO
     - [15:0] capture windows completed in the current or latest run, 0 after reset. It
       reads l + 1 from cycle L(l) + N x D + S + C.
   * - 0x030
     - IRQ_STATUS
     - W1C
     - [0] DONE (a run ended), [1] ALARM (pin alarm).
   * - 0x034
     - IRQ_ENABLE
     - RW
     - [0] DONE, [1] ALARM. Reset 0.
   * - 0x100 + 4 x k
     - CHAIN_MASK[k]
     - RW
     - Bit b masks chain 32 x k + b. k = 0 to ceil(CHAINS / 32) - 1. Reset:
       ``KEYON_CHAIN_MASK``. Bits of chains from CHAINS up read 0 and ignore writes.

STATUS.PHASE: 0 idle, 1 init (cycle a - 1 to L(0) - 1, and a key-on run's cycle r), 2 load
(L(l) to L(l) + N x D - 1), 3 settle (the SE settle cycles between a load and a capture,
and between a capture and the next load), 4 capture, 5 exit settle (e0 to e0 + S - 1), 6 exit reset (e0 + S to d - 1), 7 ATE (an ATE
state, after its exit sequence). A read returns the phase of its access cycle.

Every register reads and writes in one access. A read of a configuration register during a
run returns its value. IRQ_STATUS.DONE reads 1 from cycle d. IRQ_STATUS.ALARM and STATUS.PIN_ALARM read 1 from
the cycle after the first cycle in which a pin differs. IRQ_STATUS bits are cleared by
writing 1. A set and a clear in the same cycle leave the bit set.

Errors
~~~~~~

An access that is refused returns PSLVERR in its access phase and changes nothing.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - case
     - outcome
   * - write with a strobe low
     - PSLVERR
   * - unmapped address, or write to a read-only register
     - PSLVERR
   * - CTRL with a wrong key, with START and ABORT both set, or with neither
     - PSLVERR
   * - START while STATUS.BUSY reads 1, or in an ATE state
     - PSLVERR, no run
   * - START with PATTERNS or SEED zero, CONFIG.SE_SETTLE below ``SE_SETTLE_MIN``, or every
       chain masked in CHAIN_MASK
     - PSLVERR, no run
   * - ABORT while no run is under way (STATUS.BUSY 0, or the exit sequence of a reset), or in
       cycle d - 1 of a run
     - PSLVERR
   * - ABORT with the key during a run
     - exit sequence starts (see Abort), result 10, cause ABORT
   * - write to CONFIG, PATTERNS, SEED, EXPECT or CHAIN_MASK while STATUS.BUSY reads 1
     - PSLVERR, no change
   * - ``ate_mode`` or ``ate_bypass`` differs from its latched copy
     - STATUS.PIN_ALARM and IRQ_STATUS.ALARM set, the pins ignored
   * - block reset during a run
     - reset values from the first reset edge, then the exit sequence or a key-on run;
       result 10, cause NONE

Writes of zero to PATTERNS, SEED or SE_SETTLE, and of a mask of every chain, are stored.
Only a start checks them.
