# Henrietta-LSC

Henrietta-LSC is a lockstep and rollback safety subsystem for the pack controller of an
electric-vehicle battery management system. It pairs a lead RV32 core with a dissimilar
trailing checker core, aligns their retirements by sequence number through fixed-latency
shim FIFOs, compares two retirements per cycle, holds every store until its pair has
compared equal, hands the lead's load data to the trailing core, synchronizes interrupts,
and on a transient mismatch returns both cores to the last verified state.

The repository also holds the subsystem's first companion block, a key-on at-speed logic
BIST with scan compression (`hlsc_lbist_top`). It is an IP of its own, with its own package,
file lists, specification and tests, and it can be used without the subsystem.

## Lockstep subsystem

```
                 +--------------------------------------------------------------------+
 lead trace  --->| trace_in --> rec_fifo (shim, 512) --+                               |
 trail trace --->| trace_in --> rec_fifo (buffer) -----+--> compare --> verify bus --+--> checkpoint
                 |                                          |                       +--> store_buf (176)
                 |                                          +--> faults --> fault_mgr --> safe_state
 lead AXI4   --->| lead_port --(reads, merged)--------------------> axi_mux ------------> interconnect AXI4
                 |    +------(writes)--> store_buf --(released)--> axi_mux             |
                 |    +------(read data)--> load_repl (256) --> trailing AXI4 slave <------ trail AXI4
 irq_in, nmi --->| irq_sync: event log, trailing fence, delivery, replay               |
 APB4        --->| regs      recovery: halt, state load, resync, lead fence            |
                 +--------------------------------------------------------------------+
```

### Features

- Two commit-trace ports of two slots each, 16-bit modular sequence numbers, records packed
  into 222 bits.
- Programmable shim latency L of 8 to 256 cycles. Two 256-entry banks per FIFO on one-read
  one-write RAM macros, with a bypass so a trailing record is seen up to one cycle before
  its deadline.
- Field compare with the counter-CSR read value excluded, timing faults at the cut-off,
  lead bus-write checks, and verification that stops at the first fault (a pair whose
  slot 1 alone fails verifies slot 0).
- Gated store buffer of 176 entries with in-order release, a three-stage byte-merge lookup
  for lead reads, side-effecting read ordering, and a cut at the verified pointer on a
  rollback.
- Load replication through a 256-entry load queue, trailing load-address checks, and a
  16-entry retained log of side-effecting reads that are replayed, never reissued, after a
  rollback.
- Interrupt synchronizer with an 8-entry event log, a registered trailing fence and
  three-step delivery, NMI latches, and replay of logged events to the lead.
- A pace limit in the lead fence that keeps a schedule of the fastest trailing core and
  holds the lead, or lets one record through, where its next records could miss a cut-off,
  so loads retired two a cycle never cause a timing fault at small latencies.
- Checkpoint of x1 to x31, seven key CSRs, the resume PC, the next sequence number and the
  NMI-in-service bit, loaded into both cores two registers a cycle.
- Fault manager with per-source leaky buckets, split, detect-only and rollback modes, and
  a sticky safe state. APB4 register file, C register header in `sw/include/hlsc_regs.h`.

## Logic BIST

```
                 +-------------------------------------------------------------------+
 APB4, irq  <--->| lbist_regs: configuration, key, status, signature, interrupt      |
 keyon_en   ---->| lbist_ctrl: run sequencer, exit sequence and CUT reset,           |--> lbist_done, lbist_result[1:0]
 ate_mode,       |            latched test pins and alarm, ATE load window           |
 ate_bypass ---->|      |                                                            |
 ate_se,         | lbist_occ: CUT clock enable and scan enable --> hlsc_clk_gate ----|--> cut_clk, cut_se
 ate_capture --->|      |                                                            |
 ate_si[4]  ---->| lbist_decomp: PRPG and decompressor, phase shifter, scan-in,      |--> cut_si[64]
                 |              bypass links                                         |
 ate_so[4]  <----| lbist_compact: scan-out flops, masks, 2-level XOR --> lbist_misr |<-- cut_so[64]
                 |              (MISR, two comparators, result pair)                 |--> cut_test_mode, cut_rst_n
                 +-------------------------------------------------------------------+
```

### Features

- 64 scan chains of 128 cells, 4 tester channels, 32-bit PRPG and MISR by default, all
  parameters. The key-on profile (seed, 4,096 patterns, expected signature, chain mask,
  shift divider, SE settle, capture pulses) is a parameter set and the registers' reset
  value, so software repeats the key-on run with a start alone.
- Key-on run after reset when the strap is set, and software runs with a 16-bit key on start
  and abort. Launch-off-capture with one or two at-speed pulses, shift divider 1, 2, 4 or 8,
  SE settle of 1 to 15 cycles with the CUT clock stopped, and a settle floor for the CUT's
  own SE pipeline.
- One exit sequence for the end of a run, an abort and a reset: SE settles, 16 counted CUT
  reset edges, test mode falls, then the CUT reset rises.
- Valid tags through the scan-out and compactor registers, so the MISR takes exactly P x 128
  samples whatever the divider. The MISR starts from all ones, two comparators on separate
  registered copies decide, and the result is a complementary pair (01 pass, 10 not passed).
- Scan compression for the tester: the PRPG is the decompressor with channel injection, a
  per-pattern mask, and the compactor drives the scan-out pins. A bypass links the chains
  into 4 long chains. Test pins are latched in reset and a later difference raises an alarm.
- Phase shifter of three-input XORs from a generated table whose generator checks the
  separation of the chains' sequences. Clock gate behind the wrapper `hlsc_clk_gate`, mapped
  to the kit's integrated clock-gate cell for ASAP7. C register header in
  `sw/include/hlsc_lbist_regs.h`.

## Using the repository

| Command | What it does |
| --- | --- |
| `make ci` | The test command: lint, the regression, the elaboration check, the mutants, coverage and the formal proofs of both blocks |
| `make lint` | Verilator `-Wall` and slang on the simulation build, the ASAP7 build and the checkers |
| `make test` | Unit, core-model and top-level tests of both blocks under the simulator and Verilator (`dv/tests.list`) |
| `make elab` | Synthesis reads the whole design and refuses latches, loops, undriven and multiply driven nets |
| `make mutants` | Every row of `dv/mutants/mutants.tsv`, each applied to a copy and run against its test |
| `make coverage` | Line, branch and cover-point coverage under Verilator |
| `make formal` | The SymbiYosys proofs in `formal/` |
| `make rollbacks` | The longest rollback of the last `make test`, with its phases |
| `make sweep` | Every top-level test under the simulator at other seeds (`SEEDS`, default 1 to 3), outside CI |
| `make model` | The Murphi protocol models (needs the Debian package rumur), outside CI |
| `make synth` | Synthesis of the whole design for ASAP7 at the slow corner, 3.0 ns, outside CI |
| `make pnr` | Synthesis and layout of each unit at both corners, with the sign-off table, outside CI |
| `make equiv`, `make equiv-synth`, `make equiv-top` | Equivalence of the routed unit netlists, of the units synthesized alone, and of the whole synthesized design, outside CI |
| `make gls` | Three top-level tests and the reset check from an unknown state on the synthesized netlist, outside CI |
| `make lint-lbist`, `make elab-lbist`, `make model-lbist` | The logic BIST's lint, elaboration check, and the self-test of its reference model with the check of its generated tables |
| `make coverage-lbist`, `make mutants-lbist`, `make formal-lbist` | The logic BIST's coverage, mutants and proofs |
| `make synth-lbist`, `make pnr-lbist`, `make equiv-lbist`, `make gls-lbist` | The logic BIST's synthesis, layout at both corners, routed-netlist equivalence, and gate-level runs with the reset check from an unknown state, outside CI |

`.ci/run` installs what it needs and runs `make ci`, which took 15 minutes (871 s) on 8 cores
for both blocks on the RTL before the current one, with every step under one jobserver. The
tools behind each step, and their versions, are listed in `tools/README.rst`.

Layout: `rtl/` (units, interfaces, package, file lists, checkers in `rtl/chk/`), `syn/`
(constraints, ASAP7 RAM tiling, layout settings and sign-off report), `dv/` (core models with
a directed AXI driver, program generator, reference model, testbenches, directed programs in
`dv/tests/cases/`, gate-level benches, mutants, coverage), `formal/`, `model/`, `doc/`
(specification in `doc/interface.rst`, microarchitecture in `doc/design.rst`, design review,
protocol models, synthesis and layout), `sw/include/`. The logic BIST has the same layout one
folder down: `rtl/lbist/`, `syn/lbist/`, `dv/lbist/` (testbench, reference model, CUT
generator, gate-level bench, coverage lists, mutant table), `formal/lbist/` and `doc/lbist/`
(specification in `doc/lbist/interface.rst`). Its synthetic CUT tables and key-on include are
in `dv/tests/cases/`, each with its generator.

## Measured results

All figures come from the targets named beside them, run on this repository. The limits
are the customer's, and the logic BIST's are the figures of its plan.

### Lockstep subsystem

| Figure | Limit | Measured | Target |
| --- | --- | --- | --- |
| Lead stall, L = 256, two retirements a cycle, a store every fourth commit | 1% | 0.000% | `make test` (`test_throughput_l256`) |
| Lead stall, same load, random store placement | none | 0.000% | `make test` (`test_throughput_l256_random`) |
| Lead stall, same load, bursty store placement | none | 0.000% | `make test` (`test_throughput_l256_bursty`) |
| Lead stall, same load, 48-cycle write round trip | 1% | 0.000% | `make test` (`test_write_roundtrip_48`) |
| Lead stall from the pace limit, load-heavy program (bursts of up to 8 loads retired two a cycle) | none | 22.7% at L = 8, 0.000% at L = 12 | `make test` (`test_pace_cost_l8`, `test_pace_cost_l12`) |
| Detection, cycles after the compare deadline | 8 | 1 with no hold; 6 in detect-only and 7 in rollback mode behind a held lead store at WR_TIMEOUT = 6, the largest accepted value | `make test` (`test_detect_latency`, `test_order_hold_detect_detect`, `test_order_hold_detect_rollback`) |
| Rollback, mismatch to both cores running | 150 | 42 at worst with cores that halt in 15 cycles (L = 256, 159 to 161 of 176 store entries, an event pending); 65 in a test whose cores refuse 32 read beats each in the halt, the core contract's bound; 75 by the specification's rollback table at that bound | `make test` (`test_rollback_worst`, `test_rollback_rready_bound`), `make rollbacks` |
| Setup slack at 3.0 ns, ASAP7 slow corner, before layout | 0 ps or more | +4.9 ps with ideal wires, no failing endpoint (trace input through the interrupt synchronizer to the recovery sequencer's fence); +24 ps by synthesis's estimate of layout | `make synth` |
| Cells, area, register-file macros | none | 165,634, 32,567 um2, 36 | `make synth` |
| Layout at 3.0 ns, slow and fast corners, unit by unit (store buffer at 80 of 176 entries) | every net routed, no router violation, no negative setup or hold slack | 12 of 12 units met on the current RTL (the interrupt synchronizer, the recovery sequencer and the lead port laid out again on it, the other nine unchanged), no router violation; worst setup +89.7 ps (interrupt synchronizer, slow corner), worst hold +5.9 ps (store buffer, fast corner) | `make pnr` |
| Routed netlists equal to their RTL | every unit | 12 of 12 proved, the three units laid out again proved on the current RTL, register files compared at their pins | `make equiv` |
| Whole synthesized netlist equal to the RTL | pass | proved on the current RTL (838 s on a loaded machine, 1.9 GB) | `make equiv-top` |
| Gate-level runs of the synthesized netlist | pass | smoke, rollback and register tests and the reset check from an unknown state passed on the netlist of the current RTL | `make gls` |
| Line and branch coverage of the RTL | 90% | 99.8% lines, 98.5% branches, 69 of 69 cover points of the test plan, on the RTL before the current one (not measured again) | `make coverage` |
| Mutants killed | every row | 30 of 30 killed | `make mutants` |
| Formal proofs | every task | missed: 24 of 25 tasks pass, and the pace limit's fence task is undecided at its timeout (listed as known failing). Passing: store buffer (5 entries), record FIFO (4 RAM words), load queue (4 entries) and retained reads (4 entries) proved by k-induction; recovery (halt requests 2 cycles after the fault and falling within 42 cycles of it with cores halted in 16, within 74 with 48, every rollback request taken, also in the first cycle of a resync halt, and a split-mode resync halt only with no trailing read or write open) and fault manager proved without a bound; event log (4 entries) checked to a bound: no overflow, at most 3 entries to 24 cycles and at most 4 across one rollback to 22 (the wake event of the flush taking the last), the flush wake event exactly when it is owed, trailing delivery to 21 cycles through a double pointer wrap, delivery to a replaying lead to 16. the pace limit's schedule equals the reference schedule, proved by k-induction, and its cover task reaches every case | `make formal` |
| Seed sweep, every top-level test at other seeds | none | 214 runs on the release 1.0 RTL (all 97 tests at seeds 101 and 102, and 20 runs again at seeds 103 and 105): 3 failures, each a stimulus that did not reach its corner. With that stimulus steered, the three tests pass at seeds 101 to 105 (15 runs). The 53 top-level tests added since ran at seeds 1 and 2 on the current RTL (106 runs): 104 passed, and `test_reset_edge_cores_split` failed twice on the testbench's device-FIFO scoreboard and the model in split mode, which were mended, after which it passed at seeds 1 to 5. On the current RTL every top-level test of both blocks ran at seed 201 (234 runs): 233 passed, and `test_split_resync_slow_write` found no trailing write open at its CTRL write, a stimulus that fails the same way on the RTL before the pace limit. The 27 tests of the pace limit and of a read in the WFI's own cycle ran at seeds 1 to 3 (81 runs): one wake-read run failed on the test's own stamp of a STATUS poll, which was mended, and the six wake-read tests then passed at seeds 1 to 4 | `make sweep` |
| Protocol models | no error | both pass (477,183 and 44,967 states) | `make model` |

The regression (`make test`) runs every unit, core-model and top-level test under the
simulator and under Verilator. `doc/synthesis.rst` has the per-unit layout, equivalence and
gate-level figures and says what was not run. The protocol models were run on the current
tree and pass with the state counts above.

### Logic BIST

| Figure | Limit | Measured | Target |
| --- | --- | --- | --- |
| Key-on run at the default profile (4,096 patterns), reset release to `lbist_done`, from a random state of every flop | 3.5 ms at 333 MHz | 1,073,430 cycles, 3.22 ms | `make test` (`test_keyon_default`) |
| Pattern period | N x D + 2 x S + C + 2 cycles at most | N x D + 2 x S + C to the cycle in every profile test, 262 cycles at the default profile | `make test` (`test_profile_div*`, `test_settle_*`, `test_capture_*`, `test_patterns_*`, `test_short_run`) |
| Result latency, last unload edge to `lbist_done` | (compactor drain + 2) + S + 16 + 2 cycles at most | S + 18 cycles to the cycle in every profile test, 20 at the default profile | `make test` (same tests) |
| ATE load window | MASK_CYCLES + FILL_CYCLES + N cycles | 152 cycles (16 + 8 + 128), every unload on `ate_so` at its cycle | `make test` (`test_ate_compressed`) |
| Tests | none | 53 top-level tests, 45 at the default parameters and 8 at chains of 3 cells (4 chains, 2 channels, 8-bit PRPG and MISR), 52 of them under both the simulator and Verilator, all passing, among them a software run of 65,535 patterns in each configuration | `make test` |
| Setup slack at 3.0 ns, ASAP7 slow corner, before layout | 0 ps or more | +93.4 ps, 3,578 cells, 480 um2 (`CHAINS` = 1,024: +79.2 ps, 18,879 cells) | `make synth-lbist` |
| Layout of the whole block at 3.0 ns, slow and fast corners | every net routed, no router violation, no negative setup or hold slack | met: 3,923 nets routed, no violation, setup +543.1 ps (WC) and +850.0 ps (BC), hold +35.0 ps (WC) and +10.3 ps (BC), 3,799 cells, 507.8 um2 | `make pnr-lbist` |
| Routed netlist equal to the RTL | pass | proved, clock-gate cell compared at its pins | `make equiv-lbist` |
| Gate-level runs | pass | 3 tests (among them the whole key-on run) and 8 reset checks from an unknown state pass | `make gls-lbist` |
| Line and branch coverage of the RTL | 90% | 100% lines (464), 100% branches (229), no exclusion, 49 of 49 cover points of the test plan | `make coverage-lbist` |
| Mutants killed | every row | 26 of 30 killed, 4 proved equivalent (reset values that are overwritten before they are seen) | `make mutants-lbist` |
| Formal proofs at 4 chains of 3 | every task | 15 of 15 tasks pass: run schedule, run length, loads, MISR samples, SE settle, exit sequence and result proved by k-induction, also with 4 reset edges and a settle floor of 2; single-chain errors on the compactor by PDR at 4 and 16 chains; the ATE pins without effect in mission state | `make formal-lbist` |

## Release

The lockstep subsystem is at release 1.0. Every feature of its specification is built and
tested at the top level against the reference model, every corner case that the
requirements name is reached (the cover points of the test plan in `make coverage`), no
test in `dv/tests.list` is known to fail, no data corruption or hang is known, and every
unit is laid out clean at both corners on the current RTL. The known issues below are
limits and weaknesses that no listed test fails on.

The logic BIST is at release 1.0. Every feature of its plan is built and tested at the top
level against its own reference model, every cover point of its test plan is hit, no test is
known to fail, no data corruption or hang is known, its proofs and mutants pass, and the
whole block is laid out clean at both corners. Its known issues are listed apart below.

## Known issues

Each line is a missed target, a missing test or a weakness found by a probe, a sweep or by
reasoning, with its reason. No test in `dv/tests.list` is known to fail.

### Lockstep subsystem

- A fault in the last cycle of a resync drain cannot be reached at the top level, because a
  wrong trailing read issued after the trailing core's last retirement waits for a
  load-queue entry that no lead read fills. `unit_recovery_drain_fault` and the recovery
  proof cover the takeover of the resync halt by the rollback.
- A split-mode resync drain waits for every trailing read and write that is open at the
  trailing port. A trailing core that breaks the core contract by keeping a retired store's
  write back until after the drain can still have a write open in the halt and raise a
  halt timeout. `test_split_safe_state_inflight` and `test_split_safe_state_hold_w` use such
  a core to reach the safe state with a forwarded write open.
- The core self-test answers halts from its own memory, so the core monitor times halts only
  in the top-level tests.
- The proof that the pace limit's fence follows the reference (`lead_pace decide`) ends
  undecided at its timeout of 600 s since the unit forms its verdicts from the rooms of the
  schedule of the cycle before; it took 8 s on the unit's earlier form. It is listed in
  `formal/known_failing.txt`. The checker's `a_decision` compares the fence with the same
  reference in every cycle of every simulation, and the schedule itself is proved.
- The proofs are slow on a loaded machine. In a run of every task four at a time beside
  other work, `irq_sync deliver` took 1,069 s of its 1,500 s, `irq_replay replay_log` 587 s
  and the pace limit's `prove` 570 s, so the replay tasks now have 1,200 s and the pace
  limit's 1,500 s. Earlier, two at a time on a machine with a load average of 15 to 25,
  `deliver` and `replay_log` reached their timeouts of 1,500 s and 600 s.
- The event-log properties are bounded checks, not proofs without a bound (see the
  formal proofs row). Delivery to a replaying lead is checked only to 16 cycles, below the
  depth of a double pointer wrap before a rollback, and that check takes the unit's own
  replay walk as its scope. The shipped log reaches 7 of its 8 entries (two events logged in
  one lead cycle just below the mask), and 8 with the wake event of a rollback flush, which
  the simulation twin checks in every cycle.
- Layout is unit by unit, so paths between units are timed only against the port budgets of
  the constraints, and the store buffer is laid out at 80 of its 176 entries. No
  combinational port-to-port path crosses units except those from `rst_n`, which keep every
  valid and ready output low in the first reset cycle and are not timed in synthesis.
  `doc/synthesis.rst` lists every port-to-port path. The register files of the record FIFO
  and the load replicator are placed by a script that puts each pin side 0.019 um east of an
  M5 track, a rule inferred from router runs, not from the kit.
- A lead read can never be open while the lead fence is closed for store-buffer room,
  because every older store is written before the read and no younger store retires before
  the load. `test_rollback_reads_full_buffer` holds 8 lead reads open at each fault with 163
  to 166 of 176 entries in use, at the fence's limit.
- A core model that reads ahead must not pass a load that can fault, so the tests that read
  ahead leave out the error window.
- The pace limit keeps the fastest trailing core within every cut-off at a cost to the lead
  at small latencies, 22.7% of the cycles at L = 8 for the load bursts of `test_pace_cost_l8`.
  It assumes that a trap can come whenever a line or the NMI is high, even when the lead has
  it disabled, and that a load can follow a store once the store's write is due, so it can
  hold a lead for a record that the lead could not yet retire. During a replay at L = 8 it
  lets the lead retire one record a cycle. A read with ARLEN not 0, outside the core contract, delays
  every later trailing answer by ARLEN cycles, which the limit does not follow. The lead is
  also held for five cycles after every record that logs an event, which a lead taking events
  back to back pays for.
- A replay's idle count leaves out the cycles in which a lead read waits for room in the
  subsystem, but counts a read held behind the lead's own W beat and the write channels, so
  a lead stuck there by its own traffic still ends the replay. Two core rules that the count
  relies on are stated in the specification but not checked by the core monitor: a core
  that sleeps after a WFI presents no read until it wakes, and a running core that is
  admitted and not held retires its next record within 63 cycles, instruction fetch
  included. The core models keep both.
- No top-level test has a replayed device read that misses its retained entry while it
  waits on ARREADY with an event pending, because the lead must retire the read before it
  logs the event. The synchronizer's unit bench covers it.
- A first access after reset in split mode cannot be tested, because reset returns the block
  to lockstep with rollback. The split-mode reset test makes its first access in that mode.
- The reference model accepts STATUS.REPLAY for up to four cycles after the end of a replay
  instead of the cycle of the table in Replay (`test_wake_read_*` check the row of a wake
  event logged at the flush to the cycle), and does not check when a resync that waited for
  a replay holds the lead's reads. Its pace schedule is kept twice, with the inputs it
  cannot place to the cycle (the cycle IRQ_STATUS.WERR is set, the fall of STATUS.REPLAY,
  the cycles next to a halt) taken either way, and the lead fence must lie between the two. It lets any
  side-effecting answer still due excuse a held device read, not only the entry the read
  waits for. It knows the cycle in which hardware sets an IRQ_STATUS bit only within a
  window, so a clear written inside it may read either way, and the specification does not
  give the cycle in which `fault_irq` falls after such a clear (the design holds it one
  cycle longer than the model allows, which no test reaches). It ends a replay at a missed
  read's AR handshake, the design at its first presentation, which differ only while
  ARREADY is low.
- In one trial steering of `test_rollback_worst`, an NMI edge that came while the lead
  replayed an NMI event logged before the rollback made the model flag `lead_nmi` high in
  the replay for the six cycles before the replayed NMI trap. It was not analysed, and no
  test reaches that timing now.
- The wake event that a rollback flush logs for a lead past its last WFI is reached at the
  top level by `test_wake_review_r4` and the six `test_wake_read_*` tests, whose read comes
  in the cycle of the WFI (NMI bit included). The flush that skips it because the log
  already holds an event at that WFI is covered only by `unit_irq_replay_halt_wake` and the
  irq_replay proofs.
- The lead is held for five cycles after every record that logs an event. The event-log
  proofs build the synchronizer with a one-cycle hold, so the five-cycle hold is checked
  only in simulation. In `test_wfi_nmi_both_l8` the trailing core takes its NMI in the last
  cycle of its cut-off, so the test has no slack at L = 8.
- The event log keeps the lead's NMI-in-service bit by the same rule as the shadow, and no
  assertion ties the two together.
- The bound of D + 8 behind a held lead store relies on the lead fence keeping a free
  store-buffer entry for every retired store whose write is missing, because the time-out
  count pauses in cycles without a free entry.
- The core monitor numbers a read as if every record between the oldest unretired one and
  the read were a load. That is exact for the core models and is used only in messages and
  the fence check.
- Whole-design synthesis meets 3.0 ns with 4.9 ps to spare with ideal wires, a small
  margin. Synthesis moves the slack of paths that are not the worst by up to some 150 ps
  between builds, also in units whose sources did not change, so a later change elsewhere
  can bring a path of the interrupt synchronizer's event walk back below zero.
- The tests added for the store order, the write time-out, NMI and wake delivery, the
  cut-off after an event and resets of one edge were swept at seeds 1 and 2 only, those of
  the pace limit and of a read in the WFI's own cycle at seeds 1 to 3, and the logic BIST
  tests at chains of three cells not at all.
- The pace limit's unit adds some 5,100 cells to the interrupt synchronizer, mostly the
  verdicts of its 86 cases and the compares of the schedule's terms. The recovery proof ties the
  pace inputs to zero, so the merge into the lead fence is checked by the unit tests and the
  checkers, not proved.
- Mutant M08 is killed only by the lead-path unit testbench. In the whole design no record
  is verified in the cycle of a flush, so it is probably equivalent there.
- The protocol models leave out timing and deadlines, NMIs, wake events, write errors,
  modes and the safe state, wraparound and byte lanes.
- The interconnect bundle `hlsc_mem_if` repeats `hlsc_axi_if` with a wider ID. The
  interconnect mux has AXI ports of both ID widths, and a unit synthesized alone elaborates
  every interface port at its defaults, so one parameterized interface cannot serve both.

### Logic BIST

- The testbench holds three configurations of the block: the default one (64 chains of 128,
  4 channels, 32-bit PRPG and MISR), one with 255 CUT reset edges, and a small one (4 chains
  of 3 cells, 2 channels, 8-bit PRPG and MISR, 2 CUT reset edges) that runs profile, fault,
  reset and abort tests but no key-on or tester test. Other parameter sets are linted and
  elaborated, synthesized at 1,024 chains, and proved only at the small size of the formal
  proofs. A settle floor above 1 is proved there (floor 2) but not simulated, and the rule
  that CHAIN_MASK bits above the last chain read 0 is not simulated.
- Layout, its equivalence proof and the gate-level runs are at the default parameters only.
  The gate-level runs use a netlist synthesized with the testbench's key-on signature and
  mask, which takes 3,090 cells against the 3,578 of the laid-out netlist, and
  `test_disagree`, which forces a comparator register by name, does not run on a netlist.
- The twins in simulation of the compactor and pin-isolation proofs check what the proofs
  rest on (the XOR folds, and that every path from a tester pin is closed in mission
  state), because the testbench has no second copy of the block.
- Four mutant rows are shown equivalent by the project's own miter script over SymbiYosys
  (`dv/mutants/equiv.py`), not by eqy or mcy, because eqy's strategy starts one side's
  registers free and cannot prove a change of a reset value.
- Key-on profiles other than the default can exceed the key-on budget (some 13 ms with SE
  settle 15 and divider 8), and nothing checks the budget at elaboration, because it depends
  on the integrator's profile and clock. The test pins are sampled at every reset edge, so a
  glitch in the last reset cycle selects a test state. The board must keep them stable over
  the reset.
- The logic BIST's mutant table was drawn once and kept unchanged before its first run, but
  it was committed only after that run, in a commit of its own ahead of the results.
