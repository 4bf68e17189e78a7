Logic BIST design review
========================

The logic BIST plan was reviewed before design work by working concrete cases through it:
runs from an unknown power-up state, every way out of a run, resets in mid-load, pin
glitches in the mission and a stuck comparator. Every finding below was fixed in the plan,
and the interface specification describes the fixed behaviour. DR-L6 to DR-L12 come from a
second review, of the specification that settles the plan's open points, which worked cases
cycle by cycle through it. The last column gives the result of the named tests in
``make test``.

.. list-table::
   :header-rows: 1
   :widths: 6 30 10 30 16 8

   * - ID
     - failing case
     - severity
     - fix
     - covered by
     - status
   * - DR-L1
     - The MISR counted unload edges, but the scan-out flop and the registered compactor
       delay each sample by one or two edges depending on the shift divider. The first
       counted edge of load 1 took the last sample of load 0, the CUT's state from
       power-up, and the last sample of the final load never arrived, so key-on failed at
       random in silicon.
     - high
     - Every sample carries a valid tag through the same registers as its data, set on the
       shift edges of loads 1 to P. The MISR advances only on a tagged sample and the
       compare waits for the drain.
     - ``test_keyon_default`` from a random initial state of every flop,
       ``test_profile_div1`` to ``test_profile_div8``, and the checker's count of P x N
       MISR updates per run
     - passes
   * - DR-L2
     - Test mode fell before the CUT reset pulse, so the CUT's outputs showed scan data for
       two cycles. With a long SE settle the 16-cycle pulse held no usable edge, and a
       block reset in mid-load switched SE and the free clock on the same edge and
       released the CUT at once.
     - high
     - One exit sequence for the end of a run, an abort and a reset: clock stop with SE
       low, SE settle, CUT_RST_CYCLES counted reset edges, test mode falls, then the CUT
       reset rises. The reset values start the sequence, and SE settle is limited to 1 to
       15.
     - ``test_abort_*`` and ``test_reset_*`` in every phase, ``test_reset_one_cycle_load``,
       with the CUT monitor's exit-sequence checks
     - passes
   * - DR-L3
     - "No result" (00) became pass (01) with one upset during the run, or with no key-on
       run at all, and a stuck comparator output passed every later run.
     - high
     - Only 01 is pass. Reset, a start, an abort and a failed compare all hold 10. Two
       comparators on separate registered copies must agree for pass, and a disagreement
       is a fail with its own cause.
     - ``test_disagree``, ``test_wrong_expect``, the result checks at reset, during a run
       and after an abort in ``test_abort_*``
     - passes
   * - DR-L4
     - A glitch on ``ate_mode`` swallowed a CUT clock edge outside a run, and a glitch on
       ``ate_bypass`` aborted a key-on run.
     - medium
     - ``ate_mode`` and ``ate_bypass`` are latched in reset only. A later difference sets a
       sticky alarm and the interrupt, and every ATE pin is ignored outside the latched
       ATE states.
     - ``test_pin_glitch_mission``, ``test_pin_glitch_keyon``
     - passes
   * - DR-L5
     - Init loaded the PRPG, but the scan-in flops advanced only on shift edges, so the
       first edge of a run shifted in their old value and the signature depended on the
       previous run.
     - medium
     - Init loads the scan-in flops from the phase shifter of the seeded PRPG. In the
       compressed ATE state they follow the phase shifter during the fill.
     - ``test_keyon_default``, ``test_back_to_back_seeds``, ``test_ate_compressed``
     - passes
   * - DR-L6
     - A CUT whose scan-out stays at 0, or a run with every chain masked, gives all-zero
       samples. A MISR cleared at init then ends at 0, and with EXPECT at its default of 0
       both comparators pass a CUT that shows nothing.
     - high
     - The MISR starts from all ones, so an all-zero response gives a nonzero signature
       that depends on P x N. A start with every chain masked is refused, and so is a
       key-on mask of every chain at elaboration.
     - ``test_dead_cut`` (scan-out held at 0, EXPECT 0, fails with the model's signature),
       ``test_apb_errors``
     - passes
   * - DR-L7
     - Software could lower SE settle below the depth of the integrator's pipeline on
       ``cut_se``. With a 4-stage pipeline and S = 1, the far flops still saw SE high at
       the exit's reset edges, shifted instead of resetting, and the CUT took up its
       mission on scan data.
     - high
     - A parameter ``SE_SETTLE_MIN`` names the CUT's settle need. A start below it is
       refused, the key-on profile and the compressed window must cover it at
       elaboration, and the integrator's pipeline is bound to it.
     - ``test_apb_errors`` (start below the floor refused), the scan-protocol checker in
       every test
     - passes
   * - DR-L8
     - In bypass every cycle with ``ate_se`` high was a shift edge, so the first shifts
       after a capture came before SE had settled and overwrote the response.
     - medium
     - In bypass ``ate_capture`` is the clock request with either value of ``ate_se``, so
       the tester keeps the clock stopped while SE settles.
     - ``test_ate_bypass``, the scan-protocol checker
     - passes
   * - DR-L9
     - STATUS.BUSY fell one cycle before the outcome, so a driver that polled BUSY and read
       RESULT in the same access took a pass for a fail.
     - medium
     - BUSY falls with the outcome in cycle d. An abort in cycle d - 1, when the outcome is
       already fixed, is refused.
     - ``test_apb_errors``, ``test_apb_first_access``
     - passes
   * - DR-L10
     - The values of SIGNATURE, PROGRESS and STATUS.KEYON after reset, the cycle of the
       outcome after an abort, and the rank of ABORT among the causes were not given, so a
       testbench started from a random state could not check them.
     - low
     - All stated: 0 after reset, KEYON set at the init of a key-on run, d = e0 + S +
       CUT_RST_CYCLES + 1 for every exit with CAUSE at RUNNING until then, and the ranking
       ABORT, INCOMPLETE, DISAGREE, MISMATCH.
     - ``test_apb_errors``, ``test_abort_*``, ``test_reset_*``
     - passes
   * - DR-L11
     - With an 8-bit PRPG only 56 tap triples exist, so 64 chains would share stimulus.
     - low
     - CHAINS is limited to 16 for an 8-bit PRPG and 64 for a 16-bit one at elaboration, and
       the table generator refuses two chains with the same triple.
     - ``make lint-lbist`` (the generator's check)
     - passes
   * - DR-L12
     - Legal key-on parameters (S = 15, D = 8) take some 13 ms at 333 MHz, above the key-on
       budget, with no error. A one-cycle glitch on ``ate_mode`` in the last reset cycle is
       latched and takes the block into a test state.
     - low
     - No design change. The budget belongs to the default profile and the chosen clock,
       and the specification now says that the board keeps the test pins stable over the
       whole reset.
     - none
     - not applicable
