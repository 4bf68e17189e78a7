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
| `make ci` | The test command: lint, the regression, the elaboration check and the mutants whose tests exist |
| `make lint` | Verilator `-Wall` and slang on the simulation build, the ASAP7 build and the checkers |
| `make test` | Unit, core-model and top-level tests under the simulator and Verilator (`dv/tests.list`) |
| `make elab` | Synthesis reads the whole design and refuses latches, loops, undriven and multiply driven nets |
| `make mutants` | The rows of `dv/mutants/mutants.tsv` whose killing test exists |
| `make coverage` | Line, branch and cover-point coverage under Verilator |
| `make formal` | The SymbiYosys proofs in `formal/` |
| `make model` | The Murphi protocol models (needs the Debian package rumur), outside CI |
| `make synth` | Synthesis for ASAP7 at the slow corner, 3.0 ns, outside CI |

`.ci/run` installs what it needs and runs `make ci`. The tools behind each step, and their
versions, are listed in `tools/README.rst`.

Layout: `rtl/` (units, interfaces, package, file lists, checkers in `rtl/chk/`), `syn/`
(constraints, ASAP7 RAM tiling, layout settings), `dv/` (core models, program generator,
reference model, testbenches, directed programs in `dv/tests/cases/`, mutants, coverage),
`formal/`, `model/`, `doc/` (specification in `doc/interface.rst`, microarchitecture in
`doc/design.rst`, design review, protocol models, synthesis), `sw/include/`.

## Measured results

All figures come from the targets named beside them, run on this repository. The limits
are the customer's.

| Figure | Limit | Measured | Target |
| --- | --- | --- | --- |
| Lead stall, L = 256, two retirements a cycle, a store every fourth commit | 1% | 0.000% | `make test` (`test_throughput_l256`) |
| Lead stall, same load, random store placement | none | 0.000% | `make test` (`test_throughput_l256_random`) |
| Lead stall, same load, bursty store placement | none | 0.000% | `make test` (`test_throughput_l256_bursty`) |
| Lead stall, same load, 48-cycle write round trip | 1% | 0.000% | `make test` (`test_write_roundtrip_48`) |
| Detection, cycles after the compare deadline | 8 | 2 | `make test` (`test_detect_latency`, `test_rollback_time`) |
| Rollback, mismatch to both cores running | 150 | 30 | `make test` (`test_rollback_time`) |
| Setup slack at 3.0 ns, ASAP7 slow corner, before layout | 0 ps or more | +68.8 ps | `make synth` |
| Cells, area, register-file macros | none | 157,485, 31,637 um2, 36 | `make synth` |
| Line and branch coverage of the RTL | 90% | 99.6% lines, 98.0% branches | `make coverage` |
| Mutants killed | every runnable row | 30 of 30 killed | `make mutants` |
| Formal proofs | every task | 6 of 6 pass (fault manager unbounded, store buffer bounded at 14 cycles, FIFO at 13) | `make formal` |
| Protocol models | no error | both pass (477,183 and 44,967 states) | `make model` |

The regression (`make test`) runs every unit, core-model and top-level test under the
simulator and under Verilator. Layout, equivalence of the netlist and gate-level
simulation were not run, so no figure of them is given.

## Known issues

Each line is a failing test, a missed target, a missing test or a weakness found by a
probe or by reasoning, with its reason.

- `test_replay_wfi` fails (listed as known failing): after a replay ends early at a lead WFI
  that has no logged event, the lead fence stays closed for one or two cycles more than the
  specification allows. The lead wakes and the replay ends as specified.
- `test_replay_fault` fails (listed as known failing): the lead port holds a side-effecting
  read that misses its retained entry for one cycle before it accepts it as a new read,
  which the specification does not list as a reason to wait. All other checks of the test
  hold.
- No top-level test drives illegal read or write forms, a lead write that never arrives
  (the write timeout), or an AXI write in the first cycle after reset, because the core
  model cannot issue them. The lead-path unit testbench drives illegal forms, and the
  compare unit testbench drives missing writes and the timeout.
- Five cover points of the test plan are not hit, each listed with its reason in
  `dv/coverage/cover_points.txt`: the WFI-and-NMI corner as the covergroup defines it, a
  replay fault at the top level (only in the known-failing test), the trace-ingress wrap
  cover, and two split-mode cover points of the interconnect port (trailing bursts and
  back-to-back write responses), which the core model does not produce.
- The store-buffer and FIFO proofs are bounded (14 and 13 cycles) at full size, because the
  units have no size parameter, so full and wrapped pointers rest on simulation.
- With an interconnect that answers in the cycle after its address handshake the read path
  adds 3 cycles, not 2, because the merge snapshot takes three cycles.
- At L = 8 a trailing core that lags by more than about 2 cycles before a load misses its
  cut-off, because its read waits for the lead's entry. The slack of L - 2 cycles holds for
  records that are not loads.
- A load-address fault is reported later than 2 cycles after the trailing read when the
  trailing core holds RREADY low.
- An NMI handler that executes WFI while a second NMI is pending lets the lead wake without
  a trap. The wake event then carries no lines, so the trailing core can sleep until a
  timing fault.
- In split mode in the safe state, trailing reads and writes already forwarded to the
  interconnect complete there instead of being answered locally.
- The write-capture logic of the lead port and of the trailing port is written twice
  (AW and W queues, burst drain). One shared submodule would serve both.
- Mutant M08 is killed only by the lead-path unit testbench. In the whole design no record
  is verified in the cycle of a flush, so it is probably equivalent there.
- The protocol models leave out timing and deadlines, NMIs, wake events, write errors,
  modes and the safe state, wraparound and byte lanes.
- There is no `make pnr` target yet, and layout, equivalence of the netlists, hold timing,
  the fast corner and gate-level simulation were not run. The design has about 157,000
  cells, so layout must go unit by unit from the one configuration in `syn/layout/`.
