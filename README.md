# Henrietta-LSC

Henrietta-LSC is a lockstep and rollback safety subsystem for the pack controller of an
electric-vehicle battery management system. It pairs a lead RV32 core with a dissimilar
trailing checker core, aligns their retirements by sequence number through fixed-latency
shim FIFOs, compares two retirements per cycle, holds every store until its pair has
compared equal, hands the lead's load data to the trailing core, synchronizes interrupts,
and on a transient mismatch returns both cores to the last verified state.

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

## Features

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
- Checkpoint of x1 to x31, seven key CSRs, the resume PC, the next sequence number and the
  NMI-in-service bit, loaded into both cores two registers a cycle.
- Fault manager with per-source leaky buckets, split, detect-only and rollback modes, and
  a sticky safe state. APB4 register file, C register header in `sw/include/hlsc_regs.h`.

## Using the repository

| Command | What it does |
| --- | --- |
| `make ci` | The test command: lint, the regression, the elaboration check, the mutants, coverage and the formal proofs |
| `make lint` | Verilator `-Wall` and slang on the simulation build, the ASAP7 build and the checkers |
| `make test` | Unit, core-model and top-level tests under the simulator and Verilator (`dv/tests.list`) |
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

`.ci/run` installs what it needs and runs `make ci`, which took 39 minutes on 8 cores. The
tools behind each step, and their versions, are listed in `tools/README.rst`.

Layout: `rtl/` (units, interfaces, package, file lists, checkers in `rtl/chk/`), `syn/`
(constraints, ASAP7 RAM tiling, layout settings and sign-off report), `dv/` (core models with
a directed AXI driver, program generator, reference model, testbenches, directed programs in
`dv/tests/cases/`, gate-level benches, mutants, coverage), `formal/`, `model/`, `doc/`
(specification in `doc/interface.rst`, microarchitecture in `doc/design.rst`, design review,
protocol models, synthesis and layout), `sw/include/`.

## Measured results

All figures come from the targets named beside them, run on this repository. The limits
are the customer's.

| Figure | Limit | Measured | Target |
| --- | --- | --- | --- |
| Lead stall, L = 256, two retirements a cycle, a store every fourth commit | 1% | 0.000% | `make test` (`test_throughput_l256`) |
| Lead stall, same load, random store placement | none | 0.000% | `make test` (`test_throughput_l256_random`) |
| Lead stall, same load, bursty store placement | none | 0.000% | `make test` (`test_throughput_l256_bursty`) |
| Lead stall, same load, 48-cycle write round trip | 1% | 0.000% | `make test` (`test_write_roundtrip_48`) |
| Detection, cycles after the compare deadline | 8 | 1 | `make test` (`test_detect_latency`) |
| Rollback, mismatch to both cores running | 150 | 42 at worst (both cores 15 cycles to halt, L = 256, 163 of 176 store entries, an event pending), 43 by the worst-case sum within the core contract | `make test` (`test_rollback_worst`), `make rollbacks` |
| Setup slack at 3.0 ns, ASAP7 slow corner, before layout | 0 ps or more | +171.7 ps | `make synth` |
| Cells, area, register-file macros | none | 159,275, 31,848 um2, 36 | `make synth` |
| Layout at 3.0 ns, slow and fast corners, unit by unit (store buffer at 80 of 176 entries) | every net routed, no router violation, no negative setup or hold slack | 12 of 12 units met, no router violation; worst setup +119.4 ps (interrupt synchronizer, slow corner), worst hold +5.4 ps (store buffer, fast corner) | `make pnr` |
| Routed netlists equal to their RTL | every unit | 12 of 12 routed unit netlists proved, register files compared at their pins | `make equiv` |
| Gate-level runs of the synthesized netlist | pass | smoke, rollback and register tests and the reset check from an unknown state pass | `make gls` |
| Line and branch coverage of the RTL | 90% | 99.6% lines, 98.1% branches, 63 of 63 cover points of the test plan | `make coverage` |
| Mutants killed | every row | 30 of 30 killed | `make mutants` |
| Formal proofs | every task | 14 of 15 tasks pass: store buffer (5 entries), record FIFO (4 RAM words) and load queue (4 entries) proved by k-induction, recovery (rollback within 43 cycles) and fault manager proved unbounded, event-log overflow bounded at 18 cycles through a double pointer wrap, delivery at 9; the full-log cover fails (known failing) | `make formal` |
| Protocol models | no error | both pass (477,183 and 44,967 states) | `make model` |

The regression (`make test`) runs every unit, core-model and top-level test under the
simulator and under Verilator. `doc/synthesis.rst` has the per-unit layout, equivalence and
gate-level figures and says what was not run.

## Release

Release 1.0 is not named yet. Every feature of the specification is built and tested at
the top level, and every target is met with its figure, but these items hold it back:

- A WFI loop that wakes at once can raise a false timing fault at L = 8 (the first known
  issue below).
- A lead read accepted in the cycle before a rollback halt can reach the interconnect after
  the halt has answered it. Whether the retained log then keeps its device data has not
  been settled, so a device read repeated after the rollback is not ruled out.
- One formal cover task fails, and two required proofs are missing (see below).

## Known issues

Each line is a failing test, a missed target, a missing test or a weakness found by a
probe or by reasoning, with its reason.

- `test_wfi_loop_l8` (six variants) and `unit_irq_sync_wfi_pairs_l8` fail (listed as known
  failing): an NMI handler or a masked-line loop whose WFI wakes at once logs an event every
  other record, the trailing core needs two cycles per event, and a trailing core that lags
  by L - 2 misses its cut-off at the second event (DR-36). A one-cycle lead hold after each
  event record fixed it, but shifted the lead's timing enough to expose the next item and
  to move two NMI tests off their corner, so it was taken back.
- A lead read accepted in the cycle before a rollback halt is answered locally and still
  reaches the interconnect three cycles after its acceptance, which the reference model
  does not expect (`test_replay_wfi` at seed 3 instead of its listed seed 43, and
  `test_nmi_in_service_rollback` with the lead hold above). Either the lead port's late send
  or the model's bookkeeping is wrong. This has not been settled.
- After a side-effecting read misses its retained entry in a replay while an event still
  waits for the lead, the lead fence can stay closed up to two cycles longer than the
  specification allows, because the sequencer learns of the miss from a registered signal.
  No test combines the two.
- `make formal`: the event-log `fill` cover task fails and is listed in
  `formal/known_failing.txt`. Since the lead is held at a nearly full log, a 4-entry log
  reaches 3 entries at most, and no bound in the specification says whether a full log is
  unreachable. The event-log proofs are bounded (overflow at 18 cycles, through a double
  pointer wrap, and delivery at 9). The retained side-effecting reads of the load queue and
  event delivery to a replaying lead have no formal proof, only their checkers in
  simulation.
- Layout is unit by unit, so paths between units are timed only against the port budgets of
  the constraints, and the store buffer is laid out at 80 of its 176 entries. The register
  files of the record FIFO and the load replicator are placed by a script that puts each pin
  side 0.019 um east of an M5 track, a rule inferred from router runs, not from the kit.
- `make equiv-top`, the proof of the whole synthesized design, passed on the revision before
  the configuration carried the next cycle's mode, and was not repeated after it. The unit
  proofs cover the current RTL.
- The core model keeps one read open at a time and blocks on each load, so no top-level test
  has several trailing answers waiting behind a low RREADY (the lead-path unit test has
  four), and a lead read open at a fault never meets a lead fence closed for store-buffer
  room. The worst-case rollback test holds 159 to 163 of 176 entries, at the fence's limit.
- The core model drives a store's write in the cycle the store retires, while the core
  contract says the cycle after.
- No top-level test has a forwarded trailing read open at the entry to the safe state in
  split mode, because the halt waits for the trailing core's open read. The lead-path unit
  test covers it.
- A first access after reset in split mode cannot be tested, because reset returns the block
  to lockstep with rollback. The split-mode reset test makes its first access in that mode.
- The reference model allows the write-timeout fault up to two cycles after its prediction,
  because the specification does not say whether the count starts in the evaluation cycle.
  It checks that a lead read answer is not late, but not that it is not early.
  `test_mode_swap` checks the switch between the lockstep modes only through STATUS two
  cycles after the write. `test_lockstep_switch_traffic` aims faults at the first cycle
  after the write.
- With an interconnect that answers in the cycle after its address handshake the read path
  adds 3 cycles, not 2, because the merge snapshot takes three cycles.
- At L = 8 a trailing core that lags by more than about 2 cycles before a load misses its
  cut-off, because its read waits for the lead's entry. The slack of L - 2 cycles holds for
  records that are not loads.
- Mutant M08 is killed only by the lead-path unit testbench. In the whole design no record
  is verified in the cycle of a flush, so it is probably equivalent there.
- The protocol models leave out timing and deadlines, NMIs, wake events, write errors,
  modes and the safe state, wraparound and byte lanes.
- The store-buffer checker declares its ports with the package's depth, so it binds only to
  a store buffer of the shipped size. The interconnect bundle `hlsc_mem_if` repeats
  `hlsc_axi_if` with a wider ID, and the lead and trailing write paths still share about a
  dozen lines around the common capture unit.
