Henrietta-LSC interface
=======================

Henrietta-LSC pairs a lead RV32 core with a trailing checker core of a different
microarchitecture. Both cores run the same program. Every retirement of either core
arrives on its commit-trace port and is numbered. The lead copy waits for a programmed
latency L of 8 to 256 cycles and is then compared with the trailing copy of the same
number. Only the lead core reaches the interconnect. Its load data is handed to the
trailing core, and its stores wait in the store buffer until their retirement compares
equal. A shadow copy of the architectural state follows the verified retirements. On a
transient fault both cores are halted and loaded with that state, and execution resumes
from it.

Constants, record types and register offsets are those of the package ``hlsc_pkg``. Sizes
that are internal to the block are given here only where a port shows them.

Conventions
-----------

- All ports are synchronous to ``clk`` except ``irq_in`` and ``nmi_in``. "Cycle t" is one
  period of ``clk``, and a signal's value in cycle t is the value sampled at the rising
  edge that ends it. A transfer on a valid and ready pair completes in the cycle in which
  both are high.
- Sequence numbers are 16 bits and are compared modulo 2^16. Number a is before number b
  when (b - a) mod 2^16 lies in 1 to 2^15 - 1 (``seq_before``). "At or before" adds a = b
  (``seq_at_or_before``). "The earlier of" two numbers uses the same order.
- L is the active latency. ``lead_last`` in cycle c is the number of the youngest record
  that appeared on the lead commit port before cycle c, and ``trail_last`` the same for the
  trailing core. Both are 0xFFFF after reset, and the number loaded as SL_SEQ minus one
  after a state load.

Modes
-----

.. list-table::
   :header-rows: 1
   :widths: 12 10 78

   * - mode
     - CTRL.MODE
     - behaviour
   * - split
     - 0
     - The cores run independently. Nothing is compared. The trailing core's traffic goes
       to the interconnect and both cores get the interrupt inputs directly.
   * - detect-only lockstep
     - 1
     - Records are compared and stores are gated. Every fault except a released-write
       error sets the safe state.
   * - lockstep with rollback
     - 2
     - As detect-only, but a transient fault starts a rollback. This is the reset mode.

The reset latency is 64 cycles.

Ports
-----

Outputs are driven from flops, except ``apb_prdata``, ``apb_pslverr`` and the ready outputs
of the two AXI slaves, which can also depend on inputs of the same cycle. The AXI valid and
ready outputs and ``apb_pready`` are low in every cycle in which ``rst_n`` is low, so no
transfer takes place. The "reset" column gives the value that an output holds from the first
reset edge, the rising edge of ``clk`` at which ``rst_n`` is first sampled low, for as long as
``rst_n`` stays low.

Clock, reset and status
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 10 52

   * - port
     - dir
     - width
     - reset
     - description
   * - ``clk``
     - in
     - 1
     -
     - Core clock, about 333 MHz, shared with both cores and APB.
   * - ``rst_n``
     - in
     - 1
     -
     - Synchronous reset, active low, for the whole block.
   * - ``irq_in``
     - in
     - 4
     -
     - External interrupt lines, level, asynchronous. Each level must be held for at least
       two ``clk`` periods.
   * - ``nmi_in``
     - in
     - 1
     -
     - Non-maskable interrupt, asynchronous. A rising edge requests one NMI. High and low
       levels must each last at least two ``clk`` periods.
   * - ``safe_state``
     - out
     - 1
     - 0
     - Safe state to the contactor logic. Sticky until reset.
   * - ``fault_irq``
     - out
     - 1
     - 0
     - OR of the IRQ_STATUS bits that are enabled in IRQ_ENABLE.

APB4 slave
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 10 52

   * - port
     - dir
     - width
     - reset
     - description
   * - ``apb_psel``
     - in
     - 1
     -
     - Must be low in every cycle in which ``rst_n`` is low.
   * - ``apb_penable``
     - in
     - 1
     -
     -
   * - ``apb_pwrite``
     - in
     - 1
     -
     -
   * - ``apb_paddr``
     - in
     - 12
     -
     - Byte address.
   * - ``apb_pwdata``
     - in
     - 32
     -
     -
   * - ``apb_pstrb``
     - in
     - 4
     -
     - Must be 4'b1111 on a write.
   * - ``apb_pprot``
     - in
     - 3
     -
     - Ignored.
   * - ``apb_prdata``
     - out
     - 32
     - 0
     - Valid in the access phase of a read. Zero on a write or an error.
   * - ``apb_pready``
     - out
     - 1
     - 0
     - High in every cycle outside reset. Transfers take no wait states.
   * - ``apb_pslverr``
     - out
     - 1
     - 0
     - Valid in the access phase. See the register section for the cases.

Commit trace
~~~~~~~~~~~~

Each core has its own copy of these inputs, prefixed ``lead_`` or ``trail_`` (written C
below). Every field is an array over the two slots, [1:0]. The port has no handshake and
is sampled in every cycle. Slot 0 holds the older record, and slot 1 may be valid only
when slot 0 is.

.. list-table::
   :header-rows: 1
   :widths: 26 8 8 58

   * - port
     - dir
     - width
     - description
   * - ``C_cmt_valid``
     - in
     - 2
     - A record retires in this slot.
   * - ``C_cmt_pc``
     - in
     - 2 x 32
     - PC of the instruction, or mepc on a trap slot.
   * - ``C_cmt_npc``
     - in
     - 2 x 32
     - Next PC, or the handler address on a trap slot.
   * - ``C_cmt_insn``
     - in
     - 2 x 32
     - Instruction word. Ignored on a trap slot.
   * - ``C_cmt_rd_we``
     - in
     - 2
     - A destination register is written.
   * - ``C_cmt_rd``
     - in
     - 2 x 5
     - Destination index.
   * - ``C_cmt_rd_val``
     - in
     - 2 x 32
     - Value written to the destination.
   * - ``C_cmt_st_we``
     - in
     - 2
     - The instruction is a store. Not used by the subsystem (a checker asserts that it
       equals a store opcode).
   * - ``C_cmt_st_addr``
     - in
     - 2 x 32
     - Store byte address, as the store will present it on the data port.
   * - ``C_cmt_st_data``
     - in
     - 2 x 32
     - Store data in its word lanes (the byte at address a sits in lane a[1:0]).
   * - ``C_cmt_st_strb``
     - in
     - 2 x 4
     - Store byte lanes within the 32-bit word.
   * - ``C_cmt_csr_we``
     - in
     - 2
     - A CSR is written, including the mstatus change of MRET.
   * - ``C_cmt_csr_addr``
     - in
     - 2 x 12
     - CSR address.
   * - ``C_cmt_csr_val``
     - in
     - 2 x 32
     - New CSR value.
   * - ``C_cmt_trap``
     - in
     - 2
     - The slot is a trap entry (a trap record).
   * - ``C_cmt_cause``
     - in
     - 2 x 32
     - mcause of a trap slot.
   * - ``C_cmt_mtval``
     - in
     - 2 x 32
     - mtval of a trap slot.
   * - ``C_cmt_mstatus``
     - in
     - 2 x 32
     - mstatus after trap entry, on a trap slot.

Fence, halt, state load and interrupts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Again one copy per core, prefixed ``lead_`` or ``trail_``.

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 12 50

   * - port
     - dir
     - width
     - reset
     - description
   * - ``C_fence_en``
     - out
     - 1
     - 1
     - The fence is in force.
   * - ``C_fence_seq``
     - out
     - 16
     - 0xFFFF
     - With ``C_fence_en`` high, the core may retire record n only if n is at or before
       ``C_fence_seq``.
   * - ``C_halt_req``
     - out
     - 1
     - 0
     - Halt request, level.
   * - ``C_halted``
     - in
     - 1
     -
     - The core has stopped and its data port is idle.
   * - ``C_sl_valid``
     - out
     - 2
     - 0
     - State-load entries in this cycle, slot 1 only with slot 0.
   * - ``C_sl_idx``
     - out
     - 2 x 6
     - 0
     - State-load index (table below).
   * - ``C_sl_data``
     - out
     - 2 x 32
     - 0
     - State-load value.
   * - ``C_irq``
     - out
     - 5
     - 0
     - Interrupt lines to the core, level. Lines 3:0 follow ``irq_in``, line 4 is the
       released-write error interrupt.
   * - ``C_nmi``
     - out
     - 1
     - 0
     - NMI to the core, level.

Core-side AXI4 slaves
~~~~~~~~~~~~~~~~~~~~~

Each core has a 64-bit AXI4 slave, ``s_lead_*`` and ``s_trail_*``, with 4-bit IDs. All AXI4
signals are present (AW, W, B, AR and R channels, with ``len``, ``size``, ``burst``,
``lock``, ``cache``, ``prot`` and ``qos``). ``burst``, ``lock``, ``cache``, ``prot`` and
``qos`` are ignored. Reset values are 0 for every output.

Interconnect AXI4 master
~~~~~~~~~~~~~~~~~~~~~~~~

``m_axi_*`` carries the same signals with 5-bit IDs. ID bit 4 is the source (0 lead, 1
trailing).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - field
     - value
   * - lead reads and released stores
     - ID 5'b00000, ``len`` 0, ``size`` as the lead presented it, ``burst`` INCR,
       ``lock`` 0, ``cache`` 4'b0000, ``prot`` 3'b001, ``qos`` 0, ``wlast`` 1.
   * - trailing traffic in split mode
     - ID {1, the trailing ID}. The other fields are passed on unchanged.
   * - ``m_axi_rready``, ``m_axi_bready``
     - High in lockstep. In split mode they can be low while a trailing response waits for
       the trailing core.

The subsystem never withdraws a transfer it has started on the master, except in reset.

Retirement records
------------------

``trace_in`` turns each valid slot into one record of type ``hlsc_rec_t`` (222 bits).
Fields that never occur together share bits, so that the record fits the 256-bit limit of a
FIFO word.

Classification
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - slot content
     - kind
     - notes
   * - ``C_cmt_trap`` high
     - TRAP
     - trap_kind from mcause, see below
   * - opcode 0000011
     - LOAD
     -
   * - opcode 0100011
     - STORE
     -
   * - opcode 1110011, funct3 not zero
     - CSR
     - cnt_rd set when ``is_counter_csr(insn[31:20])`` and rd is not x0
   * - insn 32'h1050_0073
     - WFI
     -
   * - insn 32'h3020_0073
     - MRET
     -
   * - anything else
     - OTHER
     - ALU, branch, jump, fence

On a trap record, trap_kind is EXC when mcause bit 31 is clear, NMI when mcause equals
32'h8000_0000, and IRQ otherwise. laf is set when trap_kind is EXC and mcause is 5. A
load-class record is a LOAD record or a trap record with laf set.

``is_counter_csr`` is true for cycle, time and instret (0xC00 to 0xC02) and their upper
halves (0xC80 to 0xC82), and for mcycle and minstret (0xB00, 0xB02) and their upper halves
(0xB80, 0xB82).

Fields
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 12 8 24 22 22

   * - field
     - bits
     - width
     - ordinary record
     - store record
     - trap record
   * - seq
     - 221:206
     - 16
     - sequence number
     - same
     - same
   * - ts
     - 205:190
     - 16
     - timestamp
     - same
     - same
   * - kind
     - 189:187
     - 3
     - classification
     - STORE
     - TRAP
   * - trap_kind
     - 186:185
     - 2
     - NONE
     - NONE
     - EXC, IRQ or NMI
   * - cnt_rd
     - 184
     - 1
     - counter-CSR read
     - 0
     - 0
   * - laf
     - 183
     - 1
     - 0
     - 0
     - load access fault
   * - slot
     - 182
     - 1
     - commit slot
     - same
     - same
   * - pc
     - 181:150
     - 32
     - PC
     - PC
     - mepc
   * - insn
     - 149:118
     - 32
     - instruction
     - instruction
     - new mstatus
   * - npc
     - 117:86
     - 32
     - next PC
     - store data
     - handler address
   * - rd
     - 85:81
     - 5
     - destination, 0 if none
     - 0
     - 0
   * - val
     - 80:49
     - 32
     - destination value, 0 if none
     - store address
     - mcause
   * - strb
     - 48:45
     - 4
     - 0
     - store lanes
     - 0
   * - csr_we
     - 44
     - 1
     - CSR written
     - CSR written
     - 0
   * - csr_addr
     - 43:32
     - 12
     - CSR address, 0 if none
     - same
     - 0
   * - csr_val
     - 31:0
     - 32
     - new CSR value, 0 if none
     - same
     - mtval

``trace_in`` clears every field the slot does not use, so that stale port values never
reach the compare. The destination fields are 0 when ``C_cmt_rd_we`` is low or rd is x0.
The CSR fields are 0 when ``C_cmt_csr_we`` is low. Store-data bytes outside the strobe are
0. A store's next PC is not recorded, because it is always PC + 4.

Compare
~~~~~~~

A pair compares equal when kind, trap_kind, laf, pc, insn, npc, rd, val, strb, csr_we,
csr_addr and csr_val are equal, except that val is left out when the lead record has
cnt_rd set. seq is equal by construction, and ts and slot are not compared. A compare
fault reports which groups differ in FF_DIFF.

.. list-table::
   :header-rows: 1
   :widths: 25 10 65

   * - DIFF bit
     - bit
     - fields
   * - KIND
     - 0
     - kind, trap_kind, laf
   * - PC
     - 1
     - pc
   * - INSN
     - 2
     - insn
   * - NPC
     - 3
     - npc
   * - RD
     - 4
     - rd
   * - VAL
     - 5
     - val
   * - STRB
     - 6
     - strb
   * - CSR
     - 7
     - csr_we, csr_addr, csr_val

Reads of mip are compared like any CSR read. The two cores see different interrupt lines,
so lockstep firmware must not read mip (the tests do not).

Sequence numbers, timestamps and deadlines
-------------------------------------------

Both cores and both ``trace_in`` units count from 0 after reset, so the first record
retired after reset is number 0. Slot 0 takes the next number and slot 1 the one after.
After a state load the next record of each core has the loaded SL_SEQ value. Wraparound
is ordinary operation.

A 16-bit counter ``now`` runs freely from reset. A record on a commit port in cycle P is
stamped with ``now`` of cycle P + 1, which is the cycle it spends in ``trace_in``. Every
comparison of stamps uses the signed 16-bit difference.

For a lead record on the lead port in cycle P, the deadline is D = P + 1 + L. The pair is
evaluated in cycle D - 1 and the outcome takes effect in cycle D, unless verification is
held at an older record. Pairs are evaluated in sequence order, at most two per cycle.

Cut-off. A trailing record is on time when it is on the trailing commit port no later than
cycle P + L - 1, that is L - 1 cycles after its lead record. A record that arrives in the
last allowed cycle is still seen, because the trailing FIFO passes a record to its head in
the cycle it leaves ``trace_in``. The trailing fence admits a record one cycle after its lead
record at the earliest (see Fences), so a record that is not load-class has L - 2 cycles of
slack at every latency.

A load-class record also waits for its read. The read can be presented from the first cycle
in which the fence admits the record, and the load replicator answers it in the third cycle
after its AR handshake at the earliest. The entry is always filled by then, because the lead
port fills it before the lead's own answer. While RREADY is high and the reads are single
beats, every answer comes exactly in the third cycle after its handshake, one a cycle. A
trailing core therefore meets the cut-off of a load-class record when it presents the read
no later than cycle P + L - 5, keeps RREADY high, and retires the record no later than the
cycle after the R beat. The read has L - 6 cycles of slack, 2 at L = 8. A read of an illegal
form with ARLEN not 0 is answered with ARLEN + 1 beats and delays every later answer by
ARLEN cycles.

At an interrupt event the trailing fence admits S + 1 from cycle d of step 2, where
d = max(u + 1, e + 2), or max(u + 1, e + 3) in a replay (see Three-step delivery). It admits
the records after S + 1 from d + 1 at the earliest, because step 3 starts in the cycle after
S + 1 is retired or its read is accepted. The lead fence holds the lead for five cycles after
every record that logs an event (see Fences), so the lead retires nothing in cycles e + 1 to
e + 5, and the records it retires later are admitted in time for their own bounds. The one
exception is an event logged while STATUS.REPLAY is still high after the lead has left the
logged path (a trap that ends the replay early, or the record after a WFI retired in the
replay). The lead is not held after it, and the table below does not apply to the records
that follow it. The pace limit below still holds for them. A trailing core that takes the
event in the cycle it is driven (it retires S + 1 in d, or presents its read in d) therefore
meets the bounds of S + 1 and of every later record when it retires S no later than the cycle
below. The cycle depends on the records that the lead
retired in cycle e from S + 1 on.

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - records of lead cycle e from S + 1 on
     - S retired by
   * - S + 1 alone, not load-class
     - e + L - 2
   * - S + 1 not load-class, then a record that is not load-class (for example a WFI, or the
       trap of a second event)
     - e + L - 3
   * - S + 1 load-class, alone or followed by a record that is neither load-class nor the
       trap of a second event
     - e + L - 6
   * - a load-class record after S + 1, or the trap of a second event after a load-class
       S + 1
     - e + L - 7

The last row is reached, for example, when a load follows a non-load wake record in the same
lead cycle. Its read is admitted in d + 1 and is due by e + L - 5. A replaying lead retires
S + 1 alone in its cycle, so in a replay only the first and third rows apply. The bounds
need L of 8 or more, because d is e + 2 at the earliest, and e + 3 in a replay.

The five-cycle hold covers the trailing core's longest event, five cycles from d to the
next record when S + 1 is load-class (the read in d, its answer in d + 3, S + 1 retired in
d + 4). A trailing core that retires S at its bound at one event, and the records after it
as soon as the fence allows, is therefore within the bound of the next event, so the slack
does not shrink from one event to the next. For example, at L = 8 a lead whose record 0x10 is
a WFI retires the load 0x11 in cycle 135, is held in cycles 136 to 140, and retires the loads
0x12 and 0x13 in 141. A trailing core that retired 0x10 by 136 gets step 2 in 137 and
presents the read of 0x11 in that cycle. Step 3 starts in 138. The answer comes in 140 and
0x11 retires in 141, before its cut-off 142. The reads of 0x12 and 0x13 are accepted in 142
and 143 and answered in 145 and 146, and both loads retire by 147, before their cut-off 148.
A pair with S + 1 not load-class shows the second row. At L = 8 a lead that retires the WFI
in cycle 100 and the pair in 101 lets the trailing core retire the WFI in 106, S + 1 in 107
and the trap in 108, the cut-off of the pair. A pair with a load-class S + 1 shows the last
row. At L = 8 a lead that retires the WFI in cycle 100, and the load S + 1 and the trap S + 2
in 101, lets a trailing core that retires the WFI in 102 read S + 1 in 103, get the answer in
106, retire S + 1 in 107 and take the trap in 108, the cut-off of the pair.

Pace limit. The trailing AR takes one read a cycle and answers it in the third cycle, while
the lead can retire two load-class records a cycle from reads it accepted earlier, and can get
some answers sooner than the trailing core (a read of an illegal form, or a retained read in
a replay). Without a limit a burst of loads, or a load shortly before an event, pulls the
trailing core past a cut-off at small L. The lead fence therefore paces the lead against a
schedule of the trailing core at its fastest (see Pace limit under Fences), and a trailing
core that keeps that schedule or runs ahead of it meets every cut-off at every latency. The
schedule is that of a core that:

- presents the read of each load-class record in the first cycle in which the record is
  admitted and its previous read has been presented, one read a cycle, and keeps RREADY high.
- retires a load-class record in the fourth cycle after its read, in the cycle after its R
  beat.
- retires every other record in the cycle in which it is admitted.
- retires in order and at most two records a cycle.
- writes each store in the cycle after it retires, one write a cycle, and presents no read
  before the cycle after the write of every older store.
- takes each event in the cycle in which its step 2 opens.

A read with ARLEN not 0 is outside the core contract. Its extra beats delay every later
trailing answer by ARLEN cycles, which the schedule does not follow, so the cut-offs after it
are not promised.

Outcomes, checked in this order for each record:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - outcome
     - condition
   * - timing fault
     - The trailing record was not on time by the cut-off. This holds even when the pair is
       evaluated late behind a hold, because the test uses the stamps.
   * - compare fault
     - The pair differs in a compared field.
   * - held
     - A lead store whose write has not reached the store buffer. Verification stops at
       this record and resumes when the write arrives. This is not a fault.
   * - lead-bus fault
     - A lead store whose write differs from its record (address, strobe, or a byte under
       the strobe), whose write had an illegal form, or whose write is still missing when
       its time-out count reaches WR_TIMEOUT (see Detection below).
   * - verified
     - Otherwise. For a store, the write also matched.

The k-th lead write belongs to the k-th lead STORE record, and the k-th lead read belongs
to the k-th lead load-class record. A store's record address is compared with AWADDR,
its strobe with the WSTRB lanes selected by AWADDR bit 2, and its data with the bytes of
that lane under the strobe.

Verification stops at the first fault. In a pair in which only slot 1 fails, the slot 0
record is verified (its store is released and the shadow applies it) and the slot 1
record is not.

Detection. A fault is reported to the fault manager in the cycle after the record is
evaluated, which is cycle D unless a hold delayed the evaluation. The port-visible effect
(``halt_req`` in rollback mode, ``safe_state`` in detect-only mode, IRQ_STATUS.FAULT)
follows no later than three cycles after the report. The requirement is D + 8.

A lead that follows the core contract presents a store's write at most four cycles after
the store retires, and the lead fence keeps a free entry for it, so at every legal latency
the write is in the store buffer before its record is evaluated and no hold occurs. A hold
therefore means a late lead write. A record is first evaluated in cycle D - 1 when no older
record is held, and records behind a held store are evaluated when the hold ends, at most
two a cycle. An evaluation sees a write from the second cycle after the write completes
(the later of its AW handshake and its last W beat), because the store buffer captures the
write in the next cycle and registers its check window.

The time-out count of a store runs from its deadline, not from its first evaluation. It
takes every cycle from D - 1 up to the store's first evaluation, also when an older hold
delayed that evaluation, and then every evaluation that holds the store in a cycle in which
the store buffer has a free entry, the first evaluation included. A store whose write is
still missing when the count reaches WR_TIMEOUT is a lead-bus fault, reported in the next
cycle, which is D + WR_TIMEOUT - 1 when the buffer has room throughout.

A store first evaluated late behind a hold therefore has no more time than one evaluated
in D - 1, and the delays of successive holds do not add up. When the store buffer has room
throughout, every record is evaluated by D + WR_TIMEOUT - 2, its fault is reported by
D + WR_TIMEOUT - 1 and shows at the ports by D + WR_TIMEOUT + 2. WR_TIMEOUT is 1 to 6, so
every divergence shows by D + 8, one behind a held store included. For example, with
WR_TIMEOUT = 6 and two records a cycle, a store with D = 100 whose write is first seen in
its evaluation in cycle 104 is verified then. A mismatching record behind it with D = 101
is evaluated in 105, reported in 106 and shows at the ports by 109. A later store with
D = 102 is first evaluated in 106 with a count of 6 already, so a missing write is flagged
in that evaluation and shows at the ports by 110.

Fences
------

A core obeys its fence in the same cycle: with ``C_fence_en`` high in cycle c, a record
retired in cycle c must be numbered at or before ``C_fence_seq`` of cycle c. The fence
outputs are registered, so a fence computed from the commit ports of cycle c appears in
cycle c + 1.

.. list-table::
   :header-rows: 1
   :widths: 34 12 54

   * - situation
     - fence_en
     - fence_seq
   * - reset
     - 1
     - 0xFFFF, which admits nothing
   * - lead, normal operation
     - 0
     - don't care
   * - lead, shim or store-buffer limit
     - 1
     - ``lead_last``
   * - lead, asleep with its lines kept and the event log nearly full
     - 1
     - ``lead_last``
   * - lead, the five cycles after a record that logs an event, or in a replay after a
       record S + 1 of a logged event
     - 1
     - ``lead_last``
   * - lead, pace limit
     - 1
     - ``lead_last``, or ``lead_last`` + 1 when one more record is allowed
   * - lead, halt (rollback, resync or safe state) and resync drain
     - 1
     - ``lead_last`` at the closing
   * - lead, replay with a logged event at S still to deliver
     - 1
     - the earlier of S (S + 1 in step 2 of its delivery) and any limit above
   * - trailing, lockstep
     - 1
     - the earlier of ``lead_last`` and the hold point of the oldest undelivered event (S,
       or S + 1 in step 2)
   * - trailing, halt
     - 1
     - ``trail_last`` at the closing
   * - trailing, split mode, resync
     - 1
     - ``trail_last``, from the cycle after ``s_lead_arready`` is held low
   * - trailing, split mode
     - 0
     - don't care

The lead fence is low from the first cycle after reset. It closes for five limits:

- the lead shim cannot take two records a cycle for the fence's reaction time. The shim
  holds at most 2L records while verification is not held, so this limit is reached only
  during a store hold.
- the store buffer's free entries are fewer than the lead stores retired but not yet
  written, plus 8. This keeps room for every retired store's write, so a hold on a missing
  write always ends or times out.
- in lockstep and outside a replay, the event log holds 6 or more entries while the lead
  keeps its lines after a WFI (see Lead presentation). The fence closes in the cycle in
  which the lines would otherwise have been masked and stays closed until the log holds
  fewer than 6 entries. Without it a program whose record after each WFI is again a WFI
  would add one entry a cycle. During a replay the lines are masked, so this limit never
  holds a replaying lead.
- in lockstep, for five cycles after a cycle in which the lead commit port carried a record
  that logs an event (an IRQ or NMI trap record, or the record after a WFI). During a replay
  the limit follows instead every record S + 1 that the lead retires on the logged path (see
  Replay), and it does not hold the lead between the end of that path and the fall of
  STATUS.REPLAY. The trailing core admits nothing after S + 1 before step 3 and takes up to
  five cycles for an event, so without the limit a lead that logs events in quick
  succession, such as a WFI loop that wakes at once, would pull the trailing core past its
  cut-offs (see Cut-off). Each interrupt and wake-up costs the lead at most five cycles.
- in lockstep, the pace limit below.

When two limits apply, the fence takes the earlier number.

Pace limit
~~~~~~~~~~

The pace limit keeps the schedule of the fastest trailing core given under Cut-off, in which
each lead record r retired in cycle P has an admission cycle A(r), a read cycle R(r) when it
is load-class, and a trailing cycle T(r). The records are taken in order, and r' is the lead
record before r:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - record
     - schedule
   * - event record
     - A(r) = max(T(r') + 1, P + g, F)
   * - any other record
     - A(r) = max(P + b, F)
   * - load-class
     - R(r) = max(A(r), R + 1 of the previous load-class record, W + 1 of the previous
       store), T(r) = max(R(r) + 4, N)
   * - not load-class
     - T(r) = max(A(r), N)
   * - store
     - W(r) = max(T(r) + 1, W + 1 of the previous store)

N is T(r'), or T(r') + 1 when two records of the schedule already have that trailing cycle.
F is the admission floor of the last event record, R(r) + 1 when that record is load-class and
T(r) + 1 otherwise. b is 1 and g is 2, and both are 3 for a record retired while STATUS.REPLAY
is high, which covers the later step 2 of a replay and the trailing fence held by a dropped
event. An event record is an IRQ or NMI trap record, a record after a WFI, and a record that a
replaying lead retires in step 2 of a logged event. The schedule is kept in lockstep only and
starts afresh in every cycle with ``halt_req`` high, because both cores resume together.
W is the cycle in which the schedule writes a store.

In cycle c the limit takes the records of cycle c into the schedule and sets the fence of
cycle c + 1. For every choice of the next records that the lead could retire in c + 1, with
P = c + 1, it computes their trailing cycles:

- The fence is open when every choice of one or two records gives T ≤ P + L - 1.
- Otherwise the fence stands at ``lead_last`` + 1 when every single record gives
  T ≤ P + L - 1, so the lead can retire one record.
- Otherwise it stands at ``lead_last``.

.. list-table:: Records the pace limit considers for cycle c + 1
   :header-rows: 1
   :widths: 45 55

   * - first record
     - second record
   * - load-class, when the youngest record is not a WFI
     - load-class, or an event record that is not load-class
   * - event record that is not load-class
     - event record that is not load-class
   * - load-class event record, when the youngest record is a WFI or no record has retired
       since the last halt
     - load-class, or an event record that is not load-class
   * - WFI, when the youngest record is not a WFI
     - event record that is not load-class

Here the youngest record is the lead's last record after the records of cycle c. An event
record that is not load-class (a trap record, or a record after a WFI) is considered only when
a line or the NMI can reach the lead in c + 1, because the lead decides from its inputs of
that cycle. The limit assumes this when, in cycle c, a line of ``irq_in`` after its
synchronizer or IRQ_STATUS.WERR is high, an NMI is pending or a synchronized edge of
``nmi_in`` arrives, STATUS.REPLAY is high, a halt is running, or the youngest record is a
WFI. ``lead_irq`` and ``lead_nmi`` of cycle c + 1 are formed from these values of cycle c.
Other records need not be considered. A record that is neither load-class nor an event record
gives no later cycles than a load-class one in its place. A load cannot follow a trap, a WFI or
a store in the same cycle, because its read is presented no earlier than the cycle in which
the trap or the WFI retires, or the cycle after the write of the store, and its answer comes
later. An IRQ or NMI trap record is never load-class.

A lead that retires nothing lets the schedule catch up, and a single record then meets its
cut-off at every legal L, so the limit never holds the lead for long, and it never holds an
idle lead at ``lead_last`` for more than five cycles. It acts only where the lead retires
load-class records faster than the trailing core can read them, or close to an event or a
store, at small L.

An event is undelivered from the cycle after its lead record S + 1 appears on the lead port
until step 3 of its delivery starts, so the trailing fence of that first cycle already holds
at S. The trailing fence therefore never passes an undelivered event.

Halt and state load
-------------------

The same protocol serves rollback, resync and the safe state. In cycle h ``C_halt_req``
rises for both cores together, and both fences close at the cores' last numbers. A core
stops retiring, writes out its post-commit stores, waits for every response, and raises
``C_halted``. While ``halt_req`` is high the subsystem behaves as follows:

- In a rollback and in the safe state, every read of either core that is open or
  presented is answered locally with OKAY and data 0, in order, one beat a cycle, starting
  no later than h + 2. A beat that is valid in cycle h - 1 and not taken keeps its value
  until it is taken, and every later beat is a local answer. Every write is accepted, answered OKAY and dropped. A dropped lead
  write always belongs to an unverified store, because verification waits for the write.
  Trailing reads are not checked. Trailing transfers that split mode forwarded to the
  interconnect are the exception (see Split mode under Data ports).
- In a resync, reads accepted from cycle h on are answered locally in the same way and
  never sent. Transfers accepted before h complete normally. In a resync out of split mode,
  trailing writes presented after h still go to the interconnect with ID bit 4 set,
  because they belong to stores the trailing core has already retired.

The subsystem never waits for the interconnect during a halt, except for the trailing
core's forwarded transfers in split mode. A split-mode resync waits for the trailing core's
reads and writes in its drain, so none of them is open when its halt starts (see Resync).
If a core has not raised ``C_halted`` by cycle h + 63, a halt-timeout fault is raised in
cycle h + 64.

State load starts no later than 3 cycles after the first cycle in which both ``halted``
inputs are high. It takes exactly 21 consecutive cycles with identical values to both
cores. In load cycle k (0 to 19), slot 0 carries index 2k + 1 and slot 1 index 2k + 2. In
cycle 20 only slot 0 is valid, with index 41. ``halt_req`` falls for both cores in the
cycle after the last load cycle, and the fences are set for the new state in the same
cycle. In the safe state no state is loaded and ``halt_req`` stays high.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - index
     - value
   * - 1 to 31
     - x1 to x31
   * - 32 to 38
     - mstatus, mie, mtvec, mscratch, mepc, mcause, mtval
   * - 39
     - resume PC
   * - 40
     - next sequence number in bits 15:0, upper bits 0
   * - 41
     - NMI-in-service in bit 0, upper bits 0

The core lowers ``halted`` within 2 cycles after ``halt_req`` falls and resumes at the
loaded PC. The subsystem raises ``halt_req`` again only after both ``halted`` inputs are
low.

Shadow state
~~~~~~~~~~~~

The shadow applies verified lead records in sequence order, up to two a cycle:

- a register write (x0 ignored, slot 1 wins on the same index). A counter-CSR read applies
  the lead's value.
- a CSR write to a key CSR (mstatus, mie, mtvec, mscratch, mepc, mcause, mtval), including
  the mstatus of MRET.
- a trap record: mepc from pc, mcause from val, mtval from csr_val, mstatus from insn. An
  NMI trap record sets NMI-in-service.
- an MRET record clears NMI-in-service.
- the resume PC becomes the record's next PC (PC + 4 for a store), and the next sequence
  number becomes seq + 1.

After reset every shadow entry is 0, except that the resume PC is the PC of lead record 0
until a record is verified. In split mode the shadow applies every lead record as it
retires.

Interrupts
----------

Lead presentation
~~~~~~~~~~~~~~~~~

``irq_in`` passes a two-flop synchronizer. A change reaches ``lead_irq`` within 4 cycles
when nothing masks it. Line 4 is IRQ_STATUS.WERR, which reaches ``lead_irq[4]`` within 2
cycles of being set. In lockstep, lines 4:0 are masked towards the lead while the event
log holds 6 or more of its 8 entries, while a replay runs, and by the halt mask.
The halt mask holds the live lines and the NMI low from the cycle after ``halt_req`` rises
to the cycle in which it falls, so a line that stays high through a halt reaches the lead
only after it. Step 2 of an event delivered to a replaying lead is not masked, and it ends at
the flush. A lead that has retired a WFI, has not retired the record after it,
and has seen a line or the NMI since the cycle of the WFI record keeps every line and the
NMI that it has seen since then, so that none drops between its wake and its next
boundary. They stay high on ``lead_irq`` and ``lead_nmi`` even when the line falls at
``irq_in``, up to and including the cycle in which the record after the WFI retires, unless
the halt or replay mask holds them low. The log mask does not apply to them, and the lead
fence holds such a lead instead while the log holds 6 or more entries (see Fences).

A synchronized rising edge of ``nmi_in`` makes an NMI pending for the lead, and
``lead_nmi`` is driven while one is pending, under the same masks. An NMI trap record of
the lead takes one pending NMI in the cycle it appears on the lead port. When none is left,
``lead_nmi`` is low from the next cycle, so the lead takes each NMI once. An edge while an
NMI is pending is merged into it. An edge while the lead is in its NMI handler makes an NMI
pending again, and the lead takes it after its MRET. A replay can add pending NMIs, and
up to three are kept (see Replay).

Event log
~~~~~~~~~

In lockstep an 8-entry log records where the lead took each interrupt or woke from WFI:

- IRQ event at S when the lead retires an IRQ trap record numbered S + 1. The line is the
  one whose IRQ_CAUSE code equals mcause[4:0] (codes 3, 7, 11, 16 and 17 for lines 0 to 4).
  A cause outside the table logs no line.
- NMI event at S when the lead retires an NMI trap record numbered S + 1.
- wake event at S when a lead WFI numbered S is followed by a record S + 1 that is not an
  IRQ or NMI trap. Its lines are the OR of ``lead_irq`` from the cycle of the WFI record to
  the cycle of record S + 1, or to the first cycle from the cycle of the WFI record on in which
  ``s_lead_arvalid`` is high, whichever comes first. Its NMI bit is set when the lead is in its NMI handler at
  the WFI and ``lead_nmi`` was high in any of those cycles.
- wake event at E at the flush of a rollback, when the lead's last record at the halt is a
  WFI numbered E, ``s_lead_arvalid`` was high in the cycle of the WFI record or later, and
  the log holds no event at E. Its lines and NMI bit are formed as above.

A lead that presents a read is committed to the records up to that load, because the read
cannot be withdrawn, so the lines it sees from the next cycle on take no part in its wake.
In the last case the read belongs to a record after E, because a load retires only after its
answer, which comes no earlier than the cycle after its read is accepted. The lead retires
that load before it takes any interrupt, so the lead woke at E without a trap
and record E + 1 is no IRQ or NMI trap. The halt came before E + 1 retired, but the read may
already have reached a side-effecting device, so the replay must wake the lead at E again
(see Replay). The log already holds an event at E only when a replaying lead was woken
there by that event. A resync never logs this event, because its halt waits until every
accepted read has retired its record. The safe state logs nothing at its flush.

An entry leaves the log when lead record S + 1 is verified. The log never overflows. It
holds at most 7 entries, and 8 only after the wake event of a rollback flush. The lines are
masked from 6 entries on, but a lead at 5 entries can still log two events in one cycle, the
wake event of the record after its WFI and the event of a second record in slot 1 (an IRQ or
NMI trap record, or the record after a WFI in slot 0). The lead fence then holds the lead
for five cycles and the mask has taken effect, so no event follows.
LAST_EVENT shows the most recent entry logged. It shows a wake event as kind 2 whether or
not its NMI bit is set.

A wake event logged at the flush is at most the 8th entry. The lead presents its read in the
cycle of its WFI record or later with the lead fence open, so no record of the five cycles
before logged an event, and the mask of a log with 6 or more entries had taken effect. A lead
that retires records in the cycle of its WFI decides from lines that were not masked, so the
log held at most 5 entries before that cycle and at most 7 after its records (a WFI that
wakes at once, then two more WFIs in one cycle). Nothing is logged between
that cycle and the halt. A replaying lead on the logged path is woken at a WFI only by the
event logged there, so nothing is appended for it.

A wake event with the NMI bit comes from a lead in its NMI handler that executes WFI while
a second NMI is pending. The pending NMI wakes the lead, which takes no trap until its
MRET. Such a wake takes nothing from the pending NMIs. The lead takes that NMI later as an
NMI trap record, which logs its own NMI event. The trailing core is in the same handler
when the wake event is delivered, so the NMI wakes it without a trap, and it takes the
second NMI once, at that NMI event.

A lead outside its NMI handler can also see ``lead_nmi`` before record S + 1 without
trapping, when it had committed to that record before the NMI arrived (a load whose read
was accepted, see Rules for both cores). Its wake event has no NMI bit, and the lead takes
the NMI after S + 1 as an NMI trap record with its own NMI event. The synchronizer follows
the NMI-in-service bit from the lead's records as the shadow does (see Shadow state), and at
a rollback it restarts from the shadow's bit.

Three-step delivery
~~~~~~~~~~~~~~~~~~~~

An event at S is delivered to the trailing core, and during a replay to the lead, in three
steps:

1. The fence holds at S.
2. In cycle d the recorded lines, or the NMI, are driven on the core's inputs, and in the
   same cycle the fence opens to exactly S + 1. A wake event drives its lines, and also
   the NMI when its NMI bit is set. The core decides from its inputs of that cycle, so it
   can retire S + 1 at once. That record must be the trap record (for a wake, the record
   after the WFI).
3. In the cycle after record S + 1 appears on the core's port, the lines and the NMI drop
   and the fence follows its normal rule again, up to the next event. For the trailing core
   this also happens in the cycle after a trailing read is accepted (``s_trail_arvalid``
   and ``s_trail_arready`` high) while step 2 is open. The fence admits nothing after S + 1
   in step 2, so that read is the read of S + 1, and by the core contract the core retires
   S + 1 as that load before it takes any interrupt. Its decision at S + 1 is therefore
   made, and it can present the reads of S + 2 onwards while the read of S + 1 is open. The
   lines never drop later than the fence passes S + 1, so a core whose record S + 1 is an
   MRET does not take the NMI of a wake event after it.

Let u be the cycle in which the core retired S (or, when it resumed from a state load right
after S, the cycle in which ``halt_req`` fell), and e the cycle in which the lead record
S + 1 that created the event appeared on the lead port:

- For the trailing core, d is max(u + 1, e + 2). When a replay runs in cycle e + 1
  (STATUS.REPLAY), d is max(u + 1, e + 3), where e is the cycle in which the replaying
  lead retired S + 1 again, or for the first time for a wake event logged at the flush.
- For the replaying lead, d is u + 1.

The delivered record is compared with the lead's like any other, so a trailing core that
does not take the interrupt at S + 1 gives a compare fault. Events are delivered one at a
time in log order. An example at L = 16, with an IRQ on line 2 taken by the lead at
S = 100:

.. list-table::
   :header-rows: 1
   :widths: 8 22 16 16 12 26

   * - cycle
     - lead port
     - trailing port
     - trail_fence_seq
     - trail_irq[2]
     - note
   * - 10
     - 99, 100
     -
     - 98
     - 0
     -
   * - 11
     -
     -
     - 100
     - 0
     - fence follows the lead
   * - 12
     - 101 (IRQ trap)
     -
     - 100
     - 0
     - e = 12
   * - 13
     -
     -
     - 100
     - 0
     - fence holds at S, lead held in 13 to 17
   * - 14
     -
     - 98
     - 100
     - 0
     -
   * - 15
     -
     - 99, 100
     - 100
     - 0
     - u = 15
   * - 16
     -
     - 101 (IRQ trap)
     - 101
     - 1
     - step 2, d = 16, the trailing core takes it
   * - 17
     -
     -
     - 101
     - 0
     - step 3
   * - 18
     - 102, 103
     -
     - 101
     - 0
     -
   * - 19
     -
     -
     - 103
     - 0
     - fence follows the lead

Lead record 101 has D = 12 + 1 + 16 = 29, so trailing record 101 was due by cycle 27. The
tightest case has the lead retire S and S + 1 in one cycle e and the trailing core retire S
in e + L - 2. Then d = e + L - 1, and S + 1 meets its cut-off in the last allowed cycle. When
S + 1 is a load, the tightest case has the trailing core retire S in e + L - 6 and present
the read of S + 1 in d = e + L - 5. Step 3 starts in e + L - 4, the answer comes in
e + L - 2, and S + 1 retires in e + L - 1.

Because a sleeping lead keeps what it has seen (see Lead presentation), the lines of a wake
event are exactly those the lead had seen when it committed to record S + 1, also for a
line that drops by itself before the lead reaches that boundary.

Split mode
~~~~~~~~~~

Both cores get the synchronized lines unmasked. Each core has its own pending NMI, set by a
synchronized rising edge and taken by that core's NMI trap record in the cycle it appears on
the core's port. Nothing is logged and no event is delivered.

Data ports
----------

Rules for both cores
~~~~~~~~~~~~~~~~~~~~

- A core presents its data accesses in program order.
- A store reaches the port after it retires, through a post-commit queue of four entries.
- A load is presented only when the core will retire it. Its record must be admitted by the
  fence in that cycle, and once its read is presented the core retires that record as its
  next load-class record before it takes any interrupt. No read of a record after a WFI is
  presented before the cycle in which that WFI retires, and a core that sleeps after the WFI
  presents none until it wakes, so a read in the WFI's own cycle comes from a core that
  woke at once. The record is
  numbered at most 32 after the last record the core has retired, so that a replay reaches
  every retained read before record E + 64 (see Replay).
- A running core that its fence admits, that is not asleep and that waits neither at its
  data port nor for an answer retires its next record within 63 cycles, instruction fetch
  included, because a replay ends by its idle count after 64 such cycles (see Replay).
- A read is presented only after the last W beat of every older write has been accepted in
  an earlier cycle.
- At most 8 reads of a core are accepted and not yet retired.
- An access is a single beat of one, two or four naturally aligned bytes. A 32-bit value
  sits in the 64-bit data lanes selected by address bit 2.

Illegal forms are answered as follows, in every mode:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - form
     - answer
   * - read with ARLEN not 0, ARSIZE above 2, or an address not aligned to the size
     - ARLEN + 1 beats of SLVERR with data 0, RLAST on the last, in order with the core's
       other reads. The read is never sent and is never side-effecting. A lead read of this
       form takes a load-queue entry like any read, so the trailing core gets the same
       SLVERR.
   * - write with AWLEN not 0, AWSIZE above 2, a misaligned address, WSTRB other than
       exactly the addressed bytes, or WLAST low on the single beat
     - Every beat is accepted (AWLEN + 1 beats, whatever WLAST says) and one OKAY response
       is given. The write
       never reaches the interconnect. In lockstep a lead write of this form becomes a
       lead-bus fault at its store record.

Lead writes
~~~~~~~~~~~

AW and W are independent, and either may lead the other by up to two writes. A write is
complete when its AW and its last W beat have been accepted. It enters the store buffer in
the cycle after it completes, later only while the buffer is full or four responses are
waiting for BREADY, or behind an older write held in this way. An illegal form of several
beats enters one cycle later when two of its W beats were accepted before its AW. Writes are
answered OKAY in order from the cycle they enter, with BID equal to AWID. One write can
complete every cycle. The write channels wait only when the store buffer's 176 entries are
all in use or four responses are waiting for BREADY.

A store is released to the interconnect in order, no earlier than the cycle after its
record is verified, and leaves the buffer in the cycle after its response returns. In split
mode a store is released without waiting for verification. A store is side-effecting when
its address lies in an enabled region at the cycle it enters the buffer.

An error response (SLVERR or DECERR) to a released store is a released-write error. It
sets IRQ_STATUS.WERR, which drives line 4 to both cores, and records the store's address
and response in WERR_ADDR and WERR_RESP when no earlier error is recorded. It is counted
in its bucket and causes neither a rollback nor the safe state. The store still leaves the
buffer. No released store is ever retried, lost, duplicated or reordered.

Lead reads
~~~~~~~~~~

A lead read is accepted while fewer than 8 lead reads are open (accepted and not yet
answered), a load-queue entry is free and, for a side-effecting read, one of the 16
retained-read entries is free. A side-effecting read that will be answered from a retained
entry during a replay needs no new one. No lead read is accepted while a W beat accepted in
an earlier cycle still waits for its AW. The store of that beat is older than the read, and
only its AW lets it enter the store buffer, so the read waits at ARREADY for the AW. It can
be accepted from the cycle after that AW handshake and is then merged with the store like
any other. Responses return in request order with RID equal
to ARID. RDATA carries the addressed 32-bit word in the lane selected by address bit 2 and
zero in the other lane.

A read that was sent before a rollback and answered locally during its halt is an orphan until
the interconnect answers it. A lead read is also accepted only while the open reads and the
orphans number fewer than 16 together. One rollback leaves at most 8 orphans, so this limit
stalls the lead only when a second rollback follows before the interconnect has answered the
orphans of the first. The stall then lasts until enough of them have been answered.

A lead read is sent in the first cycle in which it is offered on the master. Let h be the
cycle in which ``halt_req`` rises. From cycle h until ``halt_req`` falls no lead read is
sent. A read that was not sent by cycle h - 1 is answered locally and never sent, whatever
it waited for. A read sent by cycle h - 1 stays on the master until the interconnect takes
it, and it is an orphan if it is still open at the halt. The reads that reach the
interconnect are therefore fixed in the cycle before the halt, and the retained log is cut
at the flush on the same boundary (see Rollback), so the device of a side-effecting read
sees it exactly once. Either it was sent before the halt and the replay
answers it from its entry, or it was not and the re-execution sends it.

A read is side-effecting when its address matches an enabled region at the cycle it is
accepted. Region i matches when REGIONi_CTRL.EN is set and (addr & MASK) equals (BASE &
MASK).

Ordinary read. It is sent on the master no later than the cycle after it is accepted or the
cycle after the AR handshake of the lead read sent before it, whichever is later, unless
older reads are still waiting to be sent. In split mode a trailing read can take the master
first. Lead reads are sent in the order they were accepted. The returned word is merged
with the store buffer: each byte of the word that a store still in the buffer wrote is
replaced by the youngest such store's byte. Stores of an illegal form are never merged. On
an error response the data is 0 and no merge applies. The read path adds 2 cycles to the
interconnect's latency when the interconnect answers 2 or more cycles after its AR
handshake, and 3 when it answers in the next cycle, because the merge snapshot takes three
cycles from the cycle before the read is sent.

Side-effecting read. It is never merged. It is sent only when no side-effecting store is
left in the store buffer, so it waits for every older side-effecting store to be verified,
released and answered. A device register therefore always sees the write before the read.
Later reads wait behind it.

Replication to the trailing core
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In lockstep each lead read takes the next entry of the 256-entry load queue. The entry is
written once, when the merged data and response are known, with the read's address,
ARSIZE, ARLEN, data, response and side-effecting flag. An entry is freed when its
load-class record is verified. The trailing core's reads are served from these entries in
order:

- The trailing AR is accepted whenever fewer than 8 trailing reads are open (accepted and
  not yet given their last R beat). ARREADY is driven from registers and never depends on
  the AR signals of the same cycle. The R beats wait until the entry is filled.
- ARADDR, ARSIZE and ARLEN are checked against the entry. A difference is a load-address
  fault, and the trailing core still gets the entry's word and response, in the lane of its
  own ARADDR bit 2.
- The answer is ARLEN + 1 beats with the entry's data and response, in order, with RID
  equal to ARID.

Trailing writes in lockstep are accepted, answered OKAY and dropped. The trailing core's
stores are checked through its trace.

Split mode
~~~~~~~~~~

Lead reads take no load-queue entry. Lead stores pass through the store buffer for order
and merge and are released at once. Legal trailing reads and writes go to the master with
ID bit 4 set, and their responses are passed back. They are never merged with lead stores,
and their order against lead traffic is free.

A halt or the safe state decides for each trailing transfer whether it is forwarded or
answered locally. Let h be the cycle in which ``halt_req`` rises, and d the cycle after the
one in which ``safe_state`` rises.

- A legal read is forwarded when its AR handshake falls in a cycle in which ``halt_req`` is
  low. A read accepted while ``halt_req`` is high, from cycle h on, is answered locally with
  OKAY and data 0.
- A legal write is forwarded when it completes before cycle d, that is when the later of its
  AW handshake and its last W beat falls before d. Writes that complete during a resync halt
  are still forwarded. A write that completes in cycle d or later is answered OKAY and
  dropped.
- A forwarded transfer completes on the master, in the safe state too, and its response is
  passed to the trailing core unchanged, error responses included.
- Responses to the trailing core stay in AXI order, in order for each ID. A read presented
  while ``halt_req`` is high is accepted only after the last R beat of every forwarded read.
  An illegal read is accepted as any other, and its local answer follows the last R beat of
  every forwarded read before it. A local write response follows the responses of every
  forwarded write.
- A legal trailing read goes to the master only after every trailing write that has an AW
  or a W beat accepted before it. Its AR handshake on the master follows the AW handshake
  and the last W handshake of each such write on the master, one whose W came before its
  AW included. Ordering the read after those writes is then up to the interconnect, as it
  would be for the trailing core on its own.
- The trailing AR follows the limit of 8 open reads as in lockstep. Up to three accepted
  reads can also wait to be offered on the master, for example while lead reads take it or
  while older trailing writes are not yet on it, one behind the read on the master and two
  at the port. ARREADY is low while two wait at the port, so always while three wait. It is
  never low while no trailing read is open.

Faults
------

.. list-table::
   :header-rows: 1
   :widths: 16 6 48 30

   * - source
     - code
     - raised when
     - FF_INFO.SEQ, SLOT and FF_PC
   * - compare
     - 0
     - a pair differs (cycle D)
     - record number, lead slot, lead PC
   * - timing
     - 1
     - a trailing record missed its cut-off (cycle D)
     - record number, lead slot, lead PC
   * - load address
     - 2
     - a trailing read differs from its entry, no later than 2 cycles after its AR
       handshake or the entry's fill, whichever is later, whatever RREADY does
     - 0, 0, trailing ARADDR
   * - lead bus
     - 3
     - a lead write differs from its record, has an illegal form, or timed out
     - record number, lead slot, lead PC
   * - replay
     - 4
     - a replay ends early
     - 0, 0, 0
   * - write error
     - 5
     - a released store is answered SLVERR or DECERR
     - 0, 0, 0
   * - halt timeout
     - 6
     - a core is not halted 64 cycles after ``halt_req``
     - 0, 0, 0

Sources 0 to 4 are off in split mode. After the fault that starts a rollback, sources 0, 1
and 3 are silent because verification stops. After a load-address fault that reaches the
fault manager in cycle F, records evaluated up to cycle F + 1 are still verified, or raise
their own faults. A load-address fault is counted when it is raised before ``halt_req``
rises, and from that cycle trailing reads are no longer checked. Because it is raised up to
2 cycles after its AR handshake or fill, a wrong trailing read whose later event falls in
one of the two cycles before the rise may go uncounted. At most one fault per source is
counted in a cycle.

Leaky buckets
~~~~~~~~~~~~~

Each source has an 8-bit bucket that saturates at 255. A fault adds one. While the bucket
is not zero a leak counter counts cycles, and when it reaches the source's LEAK period the
bucket loses one and the counter restarts. The counter is held at zero while the bucket is
zero, and restarts when LEAK is written. LEAK = 0 means no leak. A fault and a leak in the
same cycle both apply.

A fault is permanent when the bucket value after its increment is at or above the source's
THRESH, and transient otherwise. THRESH values 0 and 1 therefore make every fault of that
source permanent. A halt timeout is always permanent, and a released-write error is never
acted on, whatever their buckets hold.

.. list-table::
   :header-rows: 1
   :widths: 28 16 18 20 18

   * - source
     - split
     - detect-only
     - rollback, transient
     - rollback, permanent
   * - compare, timing, load address, lead bus
     - not raised
     - safe state
     - rollback
     - safe state
   * - replay
     - not raised
     - safe state (only after a change to detect-only during a replay)
     - none (the replay ends)
     - safe state
   * - write error
     - interrupt only
     - interrupt only
     - interrupt only
     - interrupt only
   * - halt timeout
     - safe state
     - safe state
     - safe state
     - safe state

The action is that of the mode in force in the cycle in which the fault reaches the fault
manager. A CTRL.MODE write whose access phase is that cycle takes effect one cycle later, so
the old mode governs the fault.

A transient fault during a rollback is counted and starts nothing new, because the rollback
already returns to the last verified state. A permanent one sets the safe state. A rollback
is under way from the cycle after the fault that starts it, which covers the cycles before
``halt_req`` rises and any wait for the cores to lower ``halted``. Faults in consecutive
cycles therefore start one rollback. When several sources report in one cycle, all are
counted, the strongest action is taken, and the first-fault record takes the lowest source
code.

Safe state
~~~~~~~~~~

The safe state is sticky until reset. ``safe_state`` rises, both ``halt_req`` rise and stay
high, unverified stores are discarded, verified stores are still released and drain, and
the compare stops, so no record is verified after the cycle in which ``safe_state`` rises.
Reads are answered locally and writes dropped, as in a rollback halt, except that trailing
transfers forwarded in split mode still complete on the master. No state is loaded, and no
resync or rollback starts again.

Rollback
--------

A transient fault in rollback mode starts a rollback. Cycle figures count from the cycle
the fault reaches the fault manager. This is cycle D for a record fault, and for a
load-address fault the cycle in which it is raised (see Faults).

.. list-table::
   :header-rows: 1
   :widths: 40 24 36

   * - step
     - cycles
     - port-visible event at its end
   * - decide, raise halt requests, close fences
     - 2
     - both ``halt_req`` rise
   * - cores stop, drain their post-commit queues and halt
     - H, at most 16 + R
     - both ``halted`` high
   * - flush (store buffer cut at the verified store, FIFOs emptied, logs rewound)
     - 3
     - first ``sl_valid``
   * - state load
     - 21
     - both ``halt_req`` fall, in the cycle after the last of 21 ``sl_valid`` cycles
   * - resume
     - 1
     - both cores running
   * - total
     - 27 + H, at most 75
     - requirement 150

Both ``halt_req`` rise in cycle D + 2, or in D + 1 when a resync halt is taken over (see
Resync). A rollback decided while a core still shows ``halted`` from the previous state load
waits for it, but no fault that starts a rollback reaches the fault manager before the
cycle after ``halt_req`` falls, and by then the core has lowered ``halted`` (see Halt and
state load). H is the number of cycles from the rise of ``halt_req`` until both ``halted``
inputs are high, and R is the larger of the two cores' counts of halt cycles with a
refused R beat. By the core contract R is at most 32, so H is at most 48. A core that does
not halt by h + 63 raises a halt timeout and sets the safe state, so no rollback takes more
than 90 cycles.

The figures do not depend on interconnect latency, because open reads are answered
locally. STAT_RBTIME records the cycles from the fault to the fall of ``halt_req``, 26 + H,
and IRQ_STATUS.ROLLBACK is set when ``halt_req`` falls.

At the flush:

- Unverified stores are discarded. Verified stores, released or not, keep draining in
  order.
- The load queue is cut back to its oldest unverified entry, so every unverified entry is
  dropped. Responses still to come for ordinary reads are discarded when they return.
- The retained side-effecting reads keep their unverified entries up to, not including,
  the first one whose device read was never sent, counting sends before earlier halts.
  That one and every later one are dropped. An entry that a replay matched keeps the send
  of the read it was made for. A kept entry whose response has not returned is filled when
  it does.
- The event log keeps its unverified entries, all marked undelivered, and the wake event of
  a lead that woke from its last WFI is appended to them (see Event log).

Replay
~~~~~~

After a rollback both cores re-execute from the last verified state, and the lead replays
what it did before. Let E be ``lead_last`` at the halt. During the replay:

- The lead's live interrupt lines and NMI are masked. The lead fence stops the lead at each
  logged event, and the event is delivered to the lead by the three steps above. Step 2
  does not open in a cycle in which a lead record on the port ends the replay early (see
  below), so a lead that ends the replay with a record is never driven an event that the
  end drops. An end by the idle count can drop an event whose step 2 is open, which the
  lead has not taken. The trailing core gets
  the same events as in normal operation.
- An NMI that the lead takes at a logged NMI event repeats one it took before the rollback,
  so its trap record takes no pending NMI.
- Each lead side-effecting read is matched, in order, against the next retained entry. If
  ARADDR, ARSIZE and ARLEN are equal, the read is answered from the entry once it is
  filled, in the second cycle after its AR handshake at the earliest, and is never
  reissued. Its new load-queue entry gets the same data and response.
  Otherwise the replay ends early and the read proceeds as new. The read is matched in every
  cycle in which it is presented and side-effecting, from the first, whether or not it is
  accepted then, so a read that a region change makes side-effecting while it waits is
  matched from that cycle. After a miss the lead fence is open from the next cycle unless a
  limit closes it.
- Ordinary reads are always reissued with a new merge and never end the replay.

The replay ends early, counting one replay fault, when:

- A side-effecting read does not match its retained entry.
- The lead's record S + 1 at an IRQ or NMI event is not that trap, or the lead takes an IRQ
  or NMI trap at S + 1 of a wake event.
- The lead retires a WFI numbered n, with no event logged at n, and n is not E.
- The lead retires record E + 64 while a retained entry or an event is left.
- The lead is held at an event for 64 consecutive counted cycles. A replay cycle counts
  when the lead retires nothing in it, a logged event alone sets its fence, at S in step 1
  or at S + 1 in step 2 (no halt or other limit), every read accepted from the lead since
  the last flush, up to the cycle before, belongs to a load-class record that it retired two
  or more cycles before, and no read of the lead waits for room in the subsystem in that
  cycle. A read waits for room when ``s_lead_arvalid`` is high and ``s_lead_arready`` low
  for any reason of Lead reads other than a W beat that waits for its AW (the limit of 8
  open reads, the limit of 16 open reads and orphans, a load-queue entry or a retained-read
  entry). A cycle that does not count ends the run, and the next cycle that counts starts
  a new run of 64. A cycle counts whether or not the pace limit also holds the lead. A
  stall that starts in the cycle after the lead retires the loads of its last accepted
  reads counts from its second cycle. This ends, for example, a replay in which the lead
  sleeps at a wake event whose lines its mie no longer enables.

  A lead that waits for room is held by the subsystem, which frees the room as the
  interconnect answers and the trailing core verifies, so the count does not run however
  long that takes. A read behind the lead's own W beat and the write channels are held by
  the lead's own traffic. For a lead that keeps the core contract these holds last a few
  cycles, and a lead stuck there is ended by the count.

A trap record that ends a replay early is logged as a new event. Such a record is an IRQ
trap, because the NMI reaches a replaying lead only in step 2 of a logged NMI event, whose
NMI trap record stays on the logged path, or of a wake event with the NMI bit, at which the
lead is in its NMI handler. An NMI trap record that appears on the lead port in the last
cycle in which STATUS.REPLAY is high is new as well. Its NMI event is dropped with the rest
and becomes pending again, and the trap record takes that pending NMI, so the lead takes
each NMI once.

These rules apply in both lockstep modes, so a change to detect-only during a replay
leaves them in force.

The replay ends normally once record E has been retired (or was already verified at the
resume) and no retained entry or event is left. A WFI numbered E with no event ends it
normally, because no read of a later record was presented before the halt, so nothing the
lead did past the WFI reached the interconnect. When a read was presented, the wake event at
E is in the log. The replaying lead sleeps at WFI E (or, when E was verified before the
halt, resumes at E + 1 and is held there), is woken by step 2 of that event and retires
E + 1, whose read is answered from its retained entry when it had been sent, and the
trailing core gets the same event at E. A logged event counts as left until its record
S + 1 has appeared on the lead port, so that replay ends with record E + 1.
At any end, the rest of both logs
is dropped and the live lines and NMI are unmasked. A dropped retained entry whose response
is still to come stays taken until the response returns, and that response is discarded.
Entries are reused in order, so a new side-effecting read that needs this entry waits for
the response. A trap record that leaves the logged path appends its event in the cycle in
which the events left are dropped, so the log never overflows. The events
left are dropped in the cycle after a lead record that leaves the
logged path appears on the lead port, and at the other ends in the last cycle in which
STATUS.REPLAY is high. A dropped event can still hold the trailing fence in the cycle after
it is dropped, which for a record that left the path is the second cycle after that record.
Each NMI event among the dropped ones becomes pending again, in addition to any NMI already
pending, up to three in all, so the lead takes each of them.

STATUS.REPLAY is high from the resume until the end. It falls in the cycle in which the
live lines and NMI reach the lead again, a fixed number of cycles after the event that
completes the end:

.. list-table::
   :header-rows: 1
   :widths: 58 30 12

   * - event
     - counted from
     - cycles
   * - record E, in a lead cycle that also takes the last logged event
     - its lead cycle
     - 4
   * - record E, otherwise
     - its lead cycle
     - 3
   * - a read that takes the last retained entry after record E, with no event left
     - its AR handshake
     - 3
   * - record E + 1 of a wake event at E logged at the flush
     - its lead cycle
     - 4
   * - a record off the logged path
     - its lead cycle
     - 4
   * - record E + 64
     - its lead cycle
     - 3
   * - a read that misses its retained entry
     - the first cycle it is presented and side-effecting
     - 3
   * - the 64th counted cycle at an event
     - that cycle
     - 2
   * - nothing left at the resume
     - the fall of ``halt_req``
     - 2

Resync
------

A resync loads one state into both cores without a fault and drops nothing. It applies a
pending mode change into or out of split mode and a new latency. It starts when CTRL.RESYNC
is set and no rollback or replay is running:

1. ``s_lead_arready`` is held low from the second cycle after the access phase of the CTRL
   write, or, for a request that waited for a rollback and its replay, from the cycle after
   STATUS.REPLAY falls. Reads already accepted complete normally. In split mode the
   trailing fence closes at ``trail_last`` from the next cycle, so the trailing core stops
   early.
2. Once the lead has retired the load-class record of every accepted read, the lead fence
   closes at ``lead_last``.
3. The subsystem waits until every retired lead store has been written and the store buffer
   is empty. In lockstep it also waits until the trailing core has retired up to
   ``lead_last`` and every record is verified. In split mode it also waits until no
   trailing read or write is open (see below), however long the interconnect takes to
   answer.
4. Both cores are halted, and the shadow, which now equals the lead's state, is loaded into
   both.
5. ``halt_req`` falls. The mode and latency that CTRL and LATENCY hold in the first load
   cycle take effect from this cycle, and IRQ_STATUS.RESYNC is set.

In split mode a trailing transfer is open, as seen on the ``s_trail_*`` ports, in these
cycles:

.. list-table::
   :header-rows: 1
   :widths: 12 44 44

   * - transfer
     - open from
     - open up to and including
   * - read sent on the master
     - the first cycle with ``s_trail_arvalid`` high for it
     - the cycle in which its last R beat is taken (RVALID, RREADY and RLAST high)
   * - read answered locally
     - the first cycle with ``s_trail_arvalid`` high for it
     - its AR handshake
   * - write, sent or answered locally
     - the first cycle with ``s_trail_awvalid`` or ``s_trail_wvalid`` high for it
     - the cycle in which its response is taken (BVALID and BREADY high)

A write is therefore open while its AW or W waits to be accepted, while its other channel
is still to come, while it waits to be sent on the master or for the interconnect's
response, and while that response waits for BREADY. A write of an illegal form is open in
the same way and closes within a few cycles. The drain ends only in a cycle in which no
trailing transfer is open, so ``halt_req`` rises in the cycle after one with none open.

Let c be the first cycle in which ``s_lead_arready`` is held low. The trailing fence closes
from c + 1, so the trailing core retires its last store by cycle c, and ``halt_req`` rises
no earlier than c + 2. By the core contract the write of that store is presented in cycle
c + 1, or, behind an older write, in the cycle after the older write completes, while the
older write is still open. No retired trailing store is therefore left unwritten when the
halt starts.

The drain takes about L cycles plus the time to answer the open reads and released stores,
and in split mode the trailing core's reads and writes. A trailing read accepted before the
trailing fence closes can belong to a record that the fence no longer admits. The core
cannot retire that load before the halt, but the core contract makes it take the read's
beats, so the read closes once the interconnect has answered. There is no fixed bound, but
the halt is still timed. Because no trailing transfer is open when ``halt_req`` rises, a
split-mode resync halt never waits for the interconnect, and a trailing core that keeps the
core contract halts well within the halt timeout, whatever the device latency.

A transient fault found during the drain starts a rollback instead, and the resync runs
after that rollback and its replay. This includes a fault that reaches the fault manager
in the last cycle of the drain, the cycle x before ``halt_req`` rises. The halt that rises
in cycle x + 1 is then the rollback's halt. Its rollback figures count from the fault, and
reads and writes are answered locally from one cycle after the rise, which drops nothing
because the drain has left no lead transfer open. The registers show the rollback from
cycle x + 1:

- STATUS.ROLLBACK is high and STATUS.RESYNC low until ``halt_req`` falls.
- The fall sets IRQ_STATUS.ROLLBACK, not IRQ_STATUS.RESYNC, adds one to STAT_ROLLBACK and
  loads STAT_RBTIME with the cycles from the fault.
- CTRL.RESYNC still reads 1. The request stays pending, and STATUS.RESYNC rises again when
  its drain restarts after the replay.
- The mode and latency held in CTRL and LATENCY are not applied at this fall. They take
  effect at the end of the resync that follows.

Registers
---------

APB transfers take no wait states. A write takes effect at the end of its access phase, so
a read in the next transfer sees it. Reserved bits read as 0 and ignore writes. When the
hardware sets a W1C bit in the same cycle that software clears it, the bit stays set.

PSLVERR is raised, with read data 0 and no effect, for:

- An address that is not mapped, or not a multiple of 4.
- A write with ``apb_pstrb`` other than 4'b1111.
- A write to a read-only register.
- A write of an illegal value (CTRL.MODE = 3, a LATENCY word outside 8 to 256 or a
  WR_TIMEOUT word outside 1 to 6, bits above the field included).

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 14 50

   * - offset
     - register
     - access
     - reset
     - contents
   * - 0x000
     - ID
     - RO
     - 0x484C_0100
     - identification
   * - 0x004
     - CTRL
     - RW
     - 0x0000_0002
     - mode request and resync request
   * - 0x008
     - LATENCY
     - RW
     - 0x0000_0040
     - [8:0] latency for the next resync, 8 to 256
   * - 0x00C
     - STATUS
     - RO
     - 0x0040_0002
     - active mode and latency, busy flags
   * - 0x010
     - IRQ_STATUS
     - W1C
     - 0
     - interrupt status
   * - 0x014
     - IRQ_ENABLE
     - RW
     - 0
     - [4:0] enables, same bits as IRQ_STATUS
   * - 0x018
     - WR_TIMEOUT
     - RW
     - 0x0000_0006
     - [2:0] lead-write time-out, 1 to 6, counted from the deadline
   * - 0x01C
     - LAST_VSEQ
     - RO
     - 0x0000_FFFF
     - last verified record
   * - 0x020
     - FF_INFO
     - RO
     - 0
     - first fault
   * - 0x024
     - FF_DIFF
     - RO
     - 0
     - [7:0] differing groups of the first fault
   * - 0x028
     - FF_PC
     - RO
     - 0
     - lead PC or address of the first fault
   * - 0x02C
     - LAST_EVENT
     - RO
     - 0
     - last interrupt event logged
   * - 0x030
     - WERR_ADDR
     - RO
     - 0
     - address of the recorded write error
   * - 0x034
     - WERR_RESP
     - RO
     - 0
     - [31] valid, [1:0] response of the recorded write error
   * - 0x040
     - STAT_ROLLBACK
     - RO
     - 0
     - rollbacks completed
   * - 0x044
     - STAT_STALL
     - RO
     - 0
     - lead stall cycles
   * - 0x048
     - STAT_VERIFY
     - RO
     - 0
     - records verified by the compare (none in split mode)
   * - 0x04C
     - STAT_REPLAY
     - RO
     - 0
     - replay faults
   * - 0x050
     - STAT_RBTIME
     - RO
     - 0
     - cycles of the last rollback
   * - 0x080 + 4s
     - BUCKETs
     - RO
     - 0
     - [7:0] bucket of source s (0 to 6)
   * - 0x0A0 + 4s
     - THRESHs
     - RW
     - 0x0000_0004
     - [7:0] threshold of source s
   * - 0x0C0 + 4s
     - LEAKs
     - RW
     - 0x0000_0400
     - [15:0] leak period of source s in cycles, 0 for no leak
   * - 0x100 + 16i
     - REGIONi_BASE
     - RW
     - 0
     - base address of region i (0 to 3)
   * - 0x104 + 16i
     - REGIONi_MASK
     - RW
     - 0
     - address bits compared where 1
   * - 0x108 + 16i
     - REGIONi_CTRL
     - RW
     - 0
     - [0] EN

Every other offset is unmapped, including 0x038, 0x03C, 0x054 to 0x07C, 0x09C, 0x0BC,
0x0DC to 0x0FC, 0x10C + 16i and 0x140 upwards.

The statistics counters are 32 bits, saturate at 2^32 - 1 and are cleared only by reset.
WR_TIMEOUT stops at 6 so that every divergence, one behind a held store included, shows at
the ports no later than 8 cycles after its deadline (see Sequence numbers, timestamps and
deadlines).
Thresholds, leak periods, WR_TIMEOUT and regions take effect in the cycle after the write.
A change of a region applies to accesses accepted from then on.

Fields
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 10 16 10 48

   * - register
     - bits
     - field
     - access
     - description
   * - CTRL
     - 1:0
     - MODE
     - RW
     - Requested mode (0 split, 1 detect-only, 2 rollback). A change between modes 1 and 2
       while one of them is active takes effect in the cycle after the write, and a
       rollback already running completes. A change into or out of split mode waits for
       the next resync.
   * - CTRL
     - 4
     - RESYNC
     - W1S
     - Requests a resync. Reads 1 until that resync completes. A request in the safe state,
       or one still pending when the safe state is entered, is dropped.
   * - STATUS
     - 1:0
     - MODE
     - RO
     - Active mode.
   * - STATUS
     - 2
     - SAFE
     - RO
     - Safe state.
   * - STATUS
     - 3
     - ROLLBACK
     - RO
     - From the rise of ``halt_req`` for a rollback until it falls, or until the cycle after
       ``safe_state`` rises. A resync halt taken over by a rollback counts from its first
       cycle (see Resync).
   * - STATUS
     - 4
     - RESYNC
     - RO
     - From the start of a resync drain until ``halt_req`` falls at its end, or until the
       cycle after ``safe_state`` rises. A rollback that takes the resync over clears it from
       the rise of the rollback's ``halt_req``.
   * - STATUS
     - 5
     - REPLAY
     - RO
     - A replay runs.
   * - STATUS
     - 6
     - PENDING
     - RO
     - CTRL.MODE or LATENCY differs from the active value and waits for a resync.
   * - STATUS
     - 24:16
     - LATENCY
     - RO
     - Active latency.
   * - IRQ_STATUS
     - 0
     - FAULT
     - W1C
     - Set by any fault event. Clearing it also clears the first-fault record, so the next
       fault is recorded.
   * - IRQ_STATUS
     - 1
     - SAFE
     - W1C
     - Set when the safe state is entered. Clearing it leaves the safe state in force.
   * - IRQ_STATUS
     - 2
     - WERR
     - W1C
     - Set by a released-write error. Drives line 4 to both cores. Clearing it also clears
       WERR_ADDR and WERR_RESP.
   * - IRQ_STATUS
     - 3
     - ROLLBACK
     - W1C
     - Set when a rollback completes.
   * - IRQ_STATUS
     - 4
     - RESYNC
     - W1C
     - Set when a resync completes.
   * - LAST_VSEQ
     - 15:0
     - SEQ
     - RO
     - Number of the last verified record (in split mode, the last lead record).
   * - LAST_VSEQ
     - 31
     - VALID
     - RO
     - A record has been verified since reset.
   * - FF_INFO
     - 15:0
     - SEQ
     - RO
     - Record number, see the fault table.
   * - FF_INFO
     - 20
     - SLOT
     - RO
     - Lead commit slot of the record.
   * - FF_INFO
     - 26:24
     - SRC
     - RO
     - Source code.
   * - FF_INFO
     - 31
     - VALID
     - RO
     - A fault is recorded.
   * - FF_DIFF
     - 7:0
     - DIFF
     - RO
     - Differing groups of a compare fault, 0 for other sources.
   * - FF_PC
     - 31:0
     - PC
     - RO
     - See the fault table.
   * - LAST_EVENT
     - 15:0
     - SEQ
     - RO
     - S of the event.
   * - LAST_EVENT
     - 17:16
     - KIND
     - RO
     - 0 IRQ, 1 NMI, 2 wake.
   * - LAST_EVENT
     - 28:24
     - LINES
     - RO
     - Line taken, or lines seen while asleep.
   * - LAST_EVENT
     - 31
     - VALID
     - RO
     - An event has been logged since reset.

Reset
-----

The block has one clock domain and one reset. ``rst_n`` must be asserted together with the
resets of both cores and of the interconnect, and must be low for at least one rising edge.

A reset in mid-traffic abandons everything: open transfers on every port get no response,
every queue is emptied, stores not yet released are lost, a write in flight on the
interconnect is forgotten, the logs and the shadow are cleared, and every register returns
to its reset value, the safe state included.

In the first cycle with ``rst_n`` high the AXI slaves and APB accept transfers, the commit
ports are sampled, ``lead_fence_en`` is low, and the trailing fence still admits nothing
until the lead retires record 0. The first record of each core is number 0. The master
starts no transfer in that cycle.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - case
     - outcome
   * - lead read against a held or released store to the same word
     - Merged. For each byte the youngest buffered store wins. A released store merges
       until the cycle after its response returns.
   * - lead read presented while the W beat of an older store waits for its AW
     - Not accepted until that AW is accepted. The read is then merged with the store.
   * - side-effecting read against an older side-effecting store
     - The read waits until that store has been verified, released and answered.
   * - two stores to one address
     - Released in order. A later read merges the younger one.
   * - released-write error during a rollback
     - Recorded and raised as usual. Verified stores keep draining and unverified ones are
       discarded. The rollback is not disturbed.
   * - fault in the same cycle as a pending interrupt
     - The interrupt is not lost. A level line is still asserted and an NMI stays
       pending. One already taken is in the event log and is replayed at its number.
       Either is taken again after the rollback.
   * - fault on slot 1 of a pair whose slot 0 matches
     - Slot 0 is verified and slot 1 is not. The rollback resumes at slot 1's number.
   * - APB write to MODE or LATENCY in mid-traffic
     - Held until the next resync, except a change between the two lockstep modes, which
       applies at once.
   * - trailing read that arrives before the lead's entry is filled
     - Accepted. Its R beats wait for the fill.
   * - NMI while the NMI handler is in service
     - The NMI is pending and ``lead_nmi`` is presented. The lead takes it after its MRET.
       More edges in the meantime give one NMI.
   * - interrupt while the event log is nearly full
     - The lines and NMI are masked to the lead until the log holds fewer than 6 entries.
       A level line still asserted and a pending NMI are taken then.
   * - second transient fault during a rollback
     - Counted, nothing new starts.
   * - resync request during a rollback or replay
     - Waits until both have ended.
   * - write to IRQ_STATUS in the cycle a bit is set
     - The bit stays set.
   * - change of a region while reads and stores are in the buffer
     - Accesses keep the side-effecting flag they got when accepted.
   * - lead read presented while ``halt_req`` is high
     - Answered locally, never sent.

Lead stalls
-----------

A lead stall cycle is a cycle outside reset with ``lead_halt_req`` low in which the
subsystem holds the lead:

- ``lead_fence_en`` is high and ``lead_fence_seq`` equals ``lead_last``, or the pace limit
  sets it to ``lead_last`` + 1, or
- ``s_lead_arvalid`` is high and ``s_lead_arready`` is low, or
- ``s_lead_awvalid`` is high and ``s_lead_awready`` is low, or ``s_lead_wvalid`` is high
  and ``s_lead_wready`` is low.

STAT_STALL counts these cycles. The acceptance test counts, in the lead core model and
outside halts, the cycles in which the model had a record ready and did not retire it
because of its fence, or could not go on because a read or write was not accepted (its
post-commit queue full behind a write that is not accepted included). That count must be at most 1% of the cycles from the first to the last
retirement, with both cores retiring two records a cycle, a store at every fourth commit
and L = 256. The model's count can never exceed STAT_STALL, and the test checks this. The
same test reports its figure for random and bursty store placement at the same average
rate, without a limit.

Core model contract
-------------------

Both core models are RV32IM with Zicsr in machine mode, with instruction fetch outside the
subsystem. Beyond the data-port rules above, each model:

- Retires 0 to 2 records a cycle and obeys its fence in the same cycle.
- Reports an exception as its trap record alone, and retires a trap with mcause 5 only for
  a read answered with an error.
- Takes an interrupt at a boundary where it is enabled, deciding from the input values of
  that cycle, and clears mstatus.MIE on trap entry.
- Keeps an NMI-in-service bit, set on taking an NMI and cleared by any MRET, and takes no
  NMI while it is set.
- Retires WFI and then sleeps until a line enabled in mie is high or the NMI is high, and
  never wakes otherwise. A halt request also ends the sleep.
- Stops retiring within 16 cycles of ``halt_req``, loads state only while halted, and
  resets x1 to x31 and the key CSRs to 0.
- While ``halt_req`` is high, holds RREADY low in at most 32 cycles in which RVALID is
  high, counted over the whole halt.
- Raises ``halted`` no later than cycle h + 16 + R, where h is the cycle in which
  ``halt_req`` rises and R the number of cycles from h on in which the core held RREADY low
  against a valid beat. In split mode the cycles in which a forwarded read or write of the
  core still waits for the interconnect are added. The rollback figures rest on this rule
  (see Rollback).
- Outside a halt, while its fence is in force and admits none of its next records, holds
  RREADY low in at most 16 consecutive cycles in which RVALID is high. A split-mode resync
  closes the trailing fence while reads of the trailing core can still be open for records
  that it may no longer retire, and its drain waits for their last beats.
- Presents the write of its oldest retired store on AW and W in the cycle after the store
  retires or after the previous write completes, whichever is later, and keeps BREADY
  high, so the lead's write reaches the store buffer at most four cycles after its store
  retires.
