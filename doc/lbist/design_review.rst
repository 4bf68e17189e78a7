Logic BIST design review
========================

The logic BIST plan was reviewed before design work by working concrete cases through it:
runs from an unknown power-up state, every way out of a run, resets in mid-load, pin
glitches in the mission and a stuck comparator. Every finding below was fixed in the plan,
and the interface specification describes the fixed behaviour. The last column gives the
result of the named tests in ``make test``.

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
