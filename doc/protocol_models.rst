Protocol models
===============

The store gating, rollback, load replay and interrupt log of the subsystem were
model-checked in Murphi before the RTL was written. There are two models, both
at the smallest size at which the requests collide. ``lsc_msg`` is a
message-level model of the lead core, the trailing core, the subsystem and
memory. ``lsc_pipe`` is a cycle model of the part of the pipeline that reads
protocol state in one cycle and writes it in a later one: ``store_buf`` and its
write check, the ``load_repl`` load queue and the retained side-effecting read
log.

Both run under rumur. ``make model`` calls ``model/run.sh``, which generates the
C verifier, compiles it with ``-O2 -mcx16`` and runs it with a five-minute
limit. A run passes only if the verifier reports no error. An error, an
unreached cover point or a timeout fails it. Generated files go to
``$MODEL_BUILD`` (by default a folder under ``$TMPDIR``), never into the
repository.

.. code-block:: sh

   bash model/run.sh                 # both models
   bash model/run.sh lsc_pipe        # one model

The models are not part of CI.

Message model
-------------

Every rule of ``lsc_msg`` is one step of one agent that consumes or produces one
message. An agent that receives a message its state does not expect stops the
run with an error (read data for a lead that waits for none, device data for a
log entry that expects none, a write response with no released store, a load
queue entry filled twice or filled after the rollback dropped it).

Contents:

- Both cores run the same program of five records (device store, memory store,
  memory load, device load, WFI) and an interrupt handler of one device load
  (a read-to-clear status register). A trap record is a record of its own. The
  cores retire one record per step, obey their fences, send one read at a time
  and only when the fence lets them retire the load, and sleep in WFI until a
  line is driven.
- One interrupt line rises once, at any time. The lead takes it at any enabled
  boundary, the presented latch clears on the trap record and ``irq_sync``
  logs the event. Delivery to the trailing core, and to the lead during a
  replay, uses the three steps of the plan (line, fence to S + 1, drop on the
  trap record).
- ``store_buf`` holds held, verified, sent and answered entries in order.
  Verification of a store waits for its write. Ordinary reads are sent at once
  with a merge snapshot of the youngest matching entry. Device reads wait for
  every device store to be answered.
- The load queue, the retained device read log and the reads in flight follow
  the decisions in the specification (entries freed at verification, log cut at
  the first read never sent, late ordinary data discarded, device data kept and
  filled late, replayed device reads matched in order).
- Up to two transient faults, injected as a corrupted lead record (a corrupted
  store also carries its bad data on the bus, so a younger read can merge it).
  A fault can therefore land at any point, including during a replay.
- Rollback (halt, local answers, flush, state load, replay) and one resync
  request at any time, which drains instead of discarding.
- Memory with one ordinary address and one device whose every read returns a
  fresh value.

Size: store buffer 2, load queue 2, device read log 2, reads in flight 3, event
log 1, two faults.

Cycle model
-----------

Every rule of ``lsc_pipe`` is one clock cycle. A ruleset picks the inputs of the
cycle (lead request, number of records the compare offers, write accepted by the
interconnect, write response, read data, trailing read, flush) and the body
computes every register from the values of the previous cycle.

Contents:

- ``store_buf`` as a circular array with release head and counts of sent,
  verified and held entries. One verified store is issued per cycle when the
  interconnect takes it, and an entry leaves on its response.
- The write check registers hold the two oldest unverified entries and are
  loaded from the next state, so a take in cycle X is seen in X + 1 and a write
  captured in X is first checked in X + 1. The compare takes up to two records
  per cycle and holds at a store whose write is absent. A write whose data
  differs from its record is a lead-bus fault and starts a rollback.
- The merge lookup in three stages: match vector in the cycle of the read,
  youngest match in the next, array read in the third. Read data waits for the
  merge.
- The load queue with a registered filled bit per entry and RAM data written once
  per fill, in-order fills, the trailing read with one cycle of RAM latency, and
  frees at verification.
- The device read log with its cut at the first read never sent, late fills of
  kept entries and matching during the replay.
- Flush: tail cut to the verified pointer, load queue rewound, ordinary reads in
  flight given up, the log cut, the lead restarted at its first unverified
  access.

Size: store buffer 3, load queue 2, device read log 2, reads in flight 2, four
lead accesses of free kind and order per run, one bad write.

Properties
----------

Both models check the following, as assertions at the point where it matters:

- no store reaches memory before its record is verified, and its data is the
  data both cores agreed on;
- memory receives the stores in program order, each exactly once, and all of
  them by the end of a run;
- a rollback discards no store whose record is verified;
- a device read is sent at most once per program position, never before an
  older device store, and a verified device load carries the value the device
  gave for it;
- a verified ordinary load carries the value of the last older store in program
  order, so no data merged from a discarded store survives a rollback;
- the trailing core takes every interrupt at the number the lead logged, and no
  compare, load-address or replay fault occurs on records that agree in fact;
- no interrupt is lost;
- from every reachable state the run can complete (a rumur ``liveness``
  property, which also rules out deadlock and livelock), and no state is stuck.

Cover points confirm that the collisions are reached, among them a halt while a
device read waits on a held device store, a replay with a retained read still
filling, a late ordinary response after a rollback, the lead asleep in WFI
during a replay, a resync with a lead read accepted, two stores verified in one
cycle and full queues.

Results
-------

Final runs, on 8 threads, including the liveness proof:

.. list-table::
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Run time
     - Verdict
   * - ``lsc_msg``
     - 477,183
     - 1,596,216
     - 13 s
     - no error
   * - ``lsc_pipe``
     - 44,967
     - 294,968
     - 19 s
     - no error

We also ran larger or differently sized copies once. ``lsc_pipe`` with five
accesses per run passes with 273,764 states in 171 s, too close to the limit for
the default. ``lsc_msg`` passes with a device read log of one entry (403,583
states, 11 s). With one store buffer entry every property holds (344,829 states)
but the cover point for a held store cut behind a verified one cannot be reached
at that size.

What the models leave out
-------------------------

- Timing. Latency, deadlines, the cut-off and timing faults are not modelled.
  The compare may run at any step once both records exist.
- Two retirements per cycle in ``lsc_msg``, sequence-number wraparound, and the
  lead fence on shim or store buffer occupancy.
- NMIs, wake events, more than one interrupt and the masking of a nearly full
  event log. ``lsc_pipe`` has no interrupts at all.
- Write response errors, illegal access forms, SLVERR reads and load-access
  fault traps.
- Faults that change the path of the re-execution (a branch on a load value),
  so load-address and replay mismatch faults are checked only as false faults.
- Split and detect-only modes, the safe state, the fault manager and the halt
  timeout.
- Byte lanes. Every access is one whole word at one of two addresses.

Findings and decisions
----------------------

The models found three faults in the rules as first written. The fix of each,
and the other rules we had to settle while writing the models, must be carried
into the specification:

1. The replay ends normally when the lead retires the last number it had retired
   before the halt (replay end number), provided every retained log entry and
   event is consumed. A WFI with no logged event is a replay fault only when it
   is numbered before the replay end number. Ending only after a record beyond
   the replay end number counts a false replay fault whenever the record after
   it is a WFI (counterexample 1), and with no WFI rule at all the lead sleeps
   with its lines masked and the replay never ends (counterexample 2).
2. Once a resync drain starts, the lead port accepts no new read. The lead fence
   stays open until the load of every read already accepted has retired, and
   only then closes at the lead's last retired number. A read presented later is
   answered locally at the halt and never sent. Closing the fence at once strands
   a device read that was sent, and the device sees it again after the resync
   (counterexample 3).
3. An interrupt taken on the first record after reset or after a state load has
   its event at the loaded number minus one (0xFFFF after reset). The trailing
   core's last retired number must be reset to 0xFFFF and loaded with the loaded
   number minus one, so that the first delivery step can fire
   (counterexample 4).
4. The lead fence closes at the lead's last retired number in the cycle of the
   fault, so no lead record retires during the halt and no event is logged
   then. The replay end number is the lead's last retired number at the fault.
5. When a replayed device read takes a retained log entry, the entry's load
   queue index is rewritten to the new load queue entry. A late response of a
   kept entry fills the log entry, and the load queue entry too if one is linked.
6. A load queue entry's filled bit is cleared at allocation and by the flush,
   and the flush wins over a fill in the same cycle. A late ordinary response
   never writes the queue.
7. A second transient fault during a replay starts an ordinary rollback. The
   replay end number is taken again, the log is cut again at its first read
   never sent, and both cores' delivery pointers rewind to the oldest
   unverified event.
8. A resync request waits until no rollback or replay is running. A fault during
   the drain starts a rollback, and the resync starts again after the replay.

Counterexamples as directed tests
---------------------------------

Each test runs in lockstep with rollback, with the program of the message model
(device store, memory store, memory load, device load, WFI) unless stated.

**1. WFI right after the replay end number.**
Setup: one device region, the lead's memory store corrupted once.
Sequence: the lead retires records 0 to 3 and the fault at record 1 is detected
before it retires the WFI (record 4). After the rollback the lead re-executes
records 1 to 3, then the WFI.
Expected: the replay ends at record 3 with no replay fault, the lead's lines are
unmasked and an interrupt raised later wakes it. The replay fault counter stays
at zero.

**2. Lead asleep in WFI at the halt.**
Setup: as test 1, with the fault on the WFI record itself.
Sequence: the lead retires the WFI and sleeps, the fault is detected, both cores
are halted and loaded, the lead re-executes the WFI, then an interrupt is raised.
Expected: the replay ends at the WFI, the interrupt is presented to the lead and
taken at the same number by both cores. No hang, no replay fault.

**3. Resync with a device read accepted.**
Setup: one device region. An interrupt whose handler reads a read-to-clear
device register.
Sequence: the lead takes the interrupt and its handler read is accepted and sent.
A resync is requested before the load retires.
Expected: the lead retires the load before the fence closes, the resync
completes, and the device sees the read exactly once. After the resync neither
core reads the register again.

**4. Interrupt on the first record.**
Setup: an interrupt line held high while reset is released, and again before
the last state-load cycle of a rollback.
Sequence: the first record the lead retires is the interrupt trap.
Expected: the event is logged at 0xFFFF (or the loaded number minus one), the
trailing core takes the trap at the same number, and no timing or compare fault
occurs.

Deliberate model bugs
---------------------

To confirm that the models can fail, we planted one protocol bug per key
property in a copy of each model and ran it. These are bugs in the models, not
design faults. Every one was caught:

.. list-table::
   :header-rows: 1

   * - Model
     - Planted bug
     - Property
     - Caught by
   * - ``lsc_msg``
     - held stores may be released
     - no store leaves before its pair matches
     - store left before its pair matched
   * - ``lsc_msg``
     - flush turns answered stores back into verified ones
     - no loss, duplicate or reorder
     - released stores lost, duplicated or reordered
   * - ``lsc_msg``
     - flush cuts at the release head
     - no verified store discarded
     - rollback discarded a verified store
   * - ``lsc_msg``
     - halt answer fills an unsent device read entry, which is kept
     - device data never invented
     - verified device read returned data the device did not give
   * - ``lsc_msg``
     - late ordinary responses not discarded
     - no merged data from a discarded store
     - read data for a load queue entry that does not exist
   * - ``lsc_msg``
     - trailing fence ignores the event hold point
     - same interrupt number on both cores
     - compare fault on records that agree in fact
   * - ``lsc_msg``
     - halt does not answer an open lead read
     - no deadlock
     - deadlock (read waiting on a held device store)
   * - ``lsc_pipe``
     - write check ignores the data
     - no store leaves before its pair matches
     - store left with data the cores did not agree on
   * - ``lsc_pipe``
     - flush cuts at the release head
     - no verified store discarded
     - rollback discarded a verified store
   * - ``lsc_pipe``
     - ordinary reads in flight not given up at the flush
     - no merged data from a discarded store
     - load queue entry written twice
   * - ``lsc_pipe``
     - log not cut at the first read never sent
     - no deadlock
     - deadlock
   * - ``lsc_pipe``
     - write check registers one cycle late
     - each store verified once, with its own record
     - write check paired a record with another store
   * - ``lsc_pipe``
     - filled bit not cleared at allocation or flush
     - each entry written once per fill
     - load queue entry written twice
   * - ``lsc_pipe``
     - replayed device read not matched to its retained entry
     - device read never reissued
     - side-effecting read reissued
