Henrietta-LSC design
====================

Each commit trace enters through a ``trace_in`` of its own. The lead records wait in the
shim FIFO while the trailing records collect in a second FIFO of the same design. The
compare takes both heads at the deadline. Verified records advance the shadow state, release
stores, free load-queue entries and retire interrupt events. Faults go to the fault manager,
which asks the recovery sequencer for a rollback or sets the safe state. The top level holds
no logic and only adapts the flat ports to the unit interfaces.

Block overview
--------------

.. list-table::
   :header-rows: 1
   :widths: 18 36 30 16

   * - unit
     - job
     - storage
     - pipeline stages
   * - ``hlsc_trace_in`` (two)
     - Registers, numbers, classifies, packs and stamps the commit slots.
     - Two 222-bit records and counters in flops.
     - 1
   * - ``hlsc_rec_fifo`` (two)
     - Lead shim and trailing buffer, two records in and two out a cycle.
     - Two RAM banks of 256 x 222 bits, ten records in flops.
     - RAM read 1, bypass 0
   * - ``hlsc_compare``
     - Timebase, deadline, field and write checks, verify bus, faults, shim limit.
     - Two verified records, fault record, hold counter.
     - 1 (D - 1 to D)
   * - ``hlsc_checkpoint``
     - Shadow of the verified state, read by state-load index.
     - 38 x 32 bits plus PC and numbers, about 1,300 flops.
     - 1
   * - ``hlsc_store_buf``
     - Gated store buffer, write check, release, response errors, byte merge.
     - 176 x 72 bits in flops, release register, merge stages.
     - capture 1, release 1, merge 3
   * - ``hlsc_lead_port``
     - AXI slave of the lead core, with write capture, read order, merge and replay.
     - Eight read slots, 16 sent entries, AW, W and B queues.
     - AR 0, R 1
   * - ``hlsc_load_repl``
     - Load queue, trailing AXI slave, retained side-effecting reads, split routing.
     - 256 x 78-bit RAM, 16 retained reads, trailing queues in flops.
     - trailing serve 2
   * - ``hlsc_axi_mux``
     - AXI master to the interconnect.
     - Two-entry skid buffer per channel, four-entry write order.
     - 1, lead R 0
   * - ``hlsc_irq_sync``
     - Synchronizers, lead presentation, delivery, trailing fence. Holds the event log
       (``hlsc_irq_log``) and the pace limit of the lead fence (``hlsc_lead_pace``).
     - Eight 23-bit events, pointers, latches, five schedule counters.
     - sync 2, output 1
   * - ``hlsc_recovery``
     - Rollback, resync and safe-state sequencer, lead fence, state load.
     - State, counters, registered commands.
     - 1
   * - ``hlsc_fault_mgr``
     - Leaky buckets, transient or permanent decision, safe state, first fault.
     - Seven 8-bit buckets and 16-bit leak counters.
     - 1
   * - ``hlsc_regs``
     - APB4 registers, active configuration, statistics, ``fault_irq``.
     - Configuration, status and counters in flops.
     - 1

Two wrappers stand beside the units. ``hlsc_ram_1r1w`` holds the RAMs and ``hlsc_sync`` is
the two-flop synchronizer. Assertions sit in checker modules bound to each unit.

How the units meet
~~~~~~~~~~~~~~~~~~

- ``lead_rec``, ``trail_rec`` (``hlsc_rec_if``) carry numbered records out of ``trace_in``.
- ``lead_head``, ``trail_head`` (``hlsc_head_if``) show the two oldest FIFO records.
- ``time_bus`` (``hlsc_time_if``) carries ``now`` from the compare.
- ``verify_bus`` (``hlsc_verify_if``) carries up to two verified lead records a cycle.
- ``cmp_fault``, ``repl_fault``, ``rcv_fault`` (``hlsc_fault_if``) report faults.
- ``wchk_bus`` (``hlsc_wchk_if``) offers the two oldest held writes to the compare.
- ``sbw_bus`` (``hlsc_sbw_if``) captures a completed lead write into the store buffer.
- ``merge_bus`` (``hlsc_merge_if``) asks the store buffer for a byte snapshot.
- ``rd_bus`` (``hlsc_rd_if``) carries lead reads to the mux and their data back.
- ``wr_bus`` (``hlsc_wr_if``) carries released writes to the mux and their responses back.
- ``lq_bus`` (``hlsc_lq_if``) allocates and fills load-queue entries and offers replays.
- ``werr_bus`` (``hlsc_werr_if``) reports an error response to a released write.
- ``fence_bus`` (``hlsc_fence_if``) gathers the reasons to close the lead fence.
- ``shadow_bus`` (``hlsc_shadow_if``) reads the shadow for the state load.
- ``fm_bus`` (``hlsc_fm_if``) carries the fault manager's decisions and records.
- ``rcv_bus`` (``hlsc_rcv_if``) carries the recovery commands and the replay reports.
- ``lead_rd`` (``hlsc_lead_rd_if``) shows the lead read handshake to the synchronizer.
- ``ctl_bus`` (``hlsc_ctl_if``) carries the resync handshake, status and statistics.
- ``cfg_bus`` (``hlsc_cfg_if``) carries the active configuration from the registers.
- ``lead_axi``, ``trail_axi``, ``mem_axi`` (``hlsc_axi_if``) are the three AXI4 ports.
- ``split_axi`` (``hlsc_axi_if``) carries the trailing traffic to the mux in split mode.
- ``trail_rd`` (``hlsc_trail_rd_if``) shows the trailing AR handshake to the interrupt
  synchronizer.

Trace ingress
-------------

``hlsc_trace_in`` is instantiated once per core, and both instances behave alike. Each slot
is classified from its trap flag, opcode and instruction word, and packed into
``hlsc_rec_t`` (222 bits). Fields that a kind of record does not use are cleared, so stale
lanes of the commit port cannot reach the compare. A store keeps its address in ``val`` and
its data, masked by the strobe, in ``npc``. A trap record keeps mstatus in ``insn``, mcause
in ``val`` and mtval in ``csr_val``.

The commit port is registered once. Valid slots are compacted, so slot 1 alone is taken as
the older record even though the port protocol forbids it (the bound checker flags it).
Numbers come from a 16-bit counter that is reloaded from ``seq_value`` on ``seq_load``. The
stamp is not kept in the output register. It is ``now`` in the cycle the record sits there,
so a record on the commit port in cycle P carries ``now`` of P + 1. ``last_seq`` is
registered, and ``peek_last_seq`` already includes the commit port of the current cycle.
The fences use the latter so that they follow a retirement one cycle later.

Record FIFO
-----------

``hlsc_rec_fifo`` serves as the lead shim and as the trailing buffer. The RAM is split into
two banks of 256 words by pointer parity. The write pointer is loaded with the sequence
number at a state load, so the bank is the sequence parity, and the two records written or
read in one cycle always fall in different banks.

Behind the RAM sit the fetched pair and eight head flops. The fetched pair is either the
registered RAM output or a forward register, which takes a record that was fetched in its
arrival cycle. Reads are issued whenever the head flops have room, so the RAM holds records
only while the flops are nearly full, and the head always shows the two oldest records. In
split mode the FIFO accepts nothing.

The pipeline has three paths:

- A record that arrives while the RAM holds nothing unread skips the RAM and is loaded into
  the forward register of its bank.
- A RAM read takes one cycle, and the fetched pair joins the head flops in the next cycle.
- When nothing is held, the record leaving ``trace_in`` is shown on the head in the same
  cycle. This bypass lets a trailing record that retires L - 1 cycles after its lead
  record still meet its deadline.

The registered 11-bit ``count`` covers both RAM banks and the ten flop records.

Hazards:

- A read of the word written in the same cycle is undefined on the macros. It cannot occur,
  because a word is read only after the cycle it was written in, and a record that is
  wanted in its arrival cycle is forwarded instead of written.
- The FIFO has no full check. The lead fence protects the shim (see the compare), and
  the trailing fence keeps the trailing buffer behind the lead.
- ``flush`` empties the FIFO, and ``seq_load`` one cycle later realigns both pointers with
  the loaded number.

Compare
-------

``hlsc_compare`` owns the timebase, a free-running 16-bit ``now``, and evaluates up to two
pairs a cycle in sequence order at the heads of both FIFOs.

The lead record retired in cycle P has its deadline at D = P + 1 + L. A registered cut
value (``now`` + 1 - L) makes it due in cycle D - 1, where the pair is evaluated. Pops,
store-buffer takes and the hold decision are driven in D - 1. The verify bus and the fault
report are registered and appear in D. Pair 1 is evaluated only when pair 0 passes, and a
fault on pair 1 leaves pair 0 verified.

Each pair is checked in this order:

1. Timing. The trailing record must be on the head and carry a stamp no later than the
   lead stamp plus L - 1. Otherwise it is a timing fault.
2. Fields. kind, trap_kind, laf, pc, insn, npc, rd, val, strb and the CSR group are
   compared, and the result is the 8-bit DIFF mask. val is left out when the lead record
   has cnt_rd set.
3. Lead write. A lead store needs the write offered by the store buffer. If no write is
   there yet, the pair is held. A write that differs in address, strobe or a byte under the
   strobe, or that has an illegal form, is a lead-bus fault.

A hold stops evaluation at that record. ``held_q`` keeps its due state, because the stamp
window can pass while it waits. The time-out count of a store starts from its age, the
cycles since its first due cycle (``cut_q`` minus its stamp, capped at 7), so a store that
waited behind an older hold starts with those cycles spent. Each evaluation that holds it
then adds one when the store buffer has room, the evaluation under way included, and
``hold_count`` carries the count of the held record in slot 0. A store in either slot whose
write is still missing when the count reaches WR_TIMEOUT is a lead-bus fault in that
cycle. Holds therefore never add up along a backlog, and with WR_TIMEOUT at most 6 every
record is judged by D + 4. Timing is judged
from the stamps, so a record evaluated late behind a hold gets the verdict it would have
had at its deadline. After the first fault ``stop_q`` blocks evaluation until the flush.

The shim limit ``shim_full`` is registered from the registered head count and closes the
lead fence one cycle later. The threshold is 512 records. At L = 256 without a hold a record
is counted for L - 1 cycles, so the shim holds 510. Three cycles of commits (count, flag and
fence registers) can still enter after the threshold, and the ten flop records take them.

Checkpoint
----------

``hlsc_checkpoint`` keeps x1 to x31, the seven key CSRs, the resume PC, the next and the
last verified sequence numbers and the NMI-in-service bit in flops. In lockstep it applies
the verify bus, and in split mode the lead records as they leave ``trace_in``.

Both records of a cycle are applied together, and slot 1 wins on the same register or CSR. A
trap record writes mstatus, mepc, mcause and mtval from its overlaid fields. The NMI bit is
walked in slot order, so an NMI trap and an MRET in one cycle leave the value of the younger
one. The resume PC is the next PC of the youngest record, or PC + 4 for a store. Until the
first record is applied it is the PC of lead record 0, so a rollback before any verification
restarts both cores where they began. The read port is combinational and returns two entries
a cycle by state-load index.

Store buffer
------------

``hlsc_store_buf`` is one circular array of 176 entries. An entry is ``hlsc_wr_t`` (address,
data, strobe and the illegal-form bit, 69 bits) with valid, held and side-effecting flags.
The head pointer marks the oldest entry not yet answered, issue the oldest verified entry
not yet sent, ver[0] to ver[3] the oldest held entry and the three after it, and tail the
next entry to write. The held, ready, outstanding and total counts are kept in registers,
so no pointer difference has to wrap at 176. Indexed reads of the array are and-or trees
over the 176 slots, because the depth is not a power of two.

Capture. A completed lead write is captured whenever an entry is free, so the store buffer
stalls the write channel only when all 176 are in use. An illegal write is captured with
``bad`` set, so that the compare can flag it at its record.

Write check. The two oldest held entries are offered to the compare from registers. The
next pair is chosen from the current pair, the entries read ahead at ver[2] and ver[3] and
the write captured in this cycle, according to the number taken. This keeps the array read
out of the compare path and allows two takes a cycle.

Release. Taken entries move from held to ready at the end of D - 1. One ready entry a cycle
is loaded into the release register, with the size derived from the strobe and the data
and strobe placed in the lane of address bit 2. A store whose record verifies in D reaches
``m_axi_aw*`` in D + 2 at the earliest. It leaves the array in the cycle after its response
returns on the master, because the mux registers the response on the lead side. An illegal
entry is not sent. It leaves once it is the oldest and nothing is outstanding. An
error response is registered on ``werr`` with the address of the head entry.

Cut. A flush in lockstep returns the tail to the oldest held entry left after that cycle's
takes, and clears the held entries. Verified and outstanding entries keep draining. Split
mode has no held entries and no cut.

Fence. ``pend`` counts lead store records that have left ``trace_in`` minus the writes
captured. ``sb_full`` closes the lead fence when the free entries fall below pend + 8. The
eight spare entries cover the stores that the fence can no longer stop, so a hold on a
missing write always ends or times out. ``sb_empty`` and ``sb_written`` serve the resync
drain, and ``se_busy`` is high while any valid entry is side-effecting.

Merge. ``hlsc_store_buf_merge`` returns a snapshot three cycles after the request:

1. Address compare. The word address is compared with each valid legal entry, per byte
   lane under its strobe, and with the write captured in the same cycle. The 4 x 176 hit
   bits are registered.
2. Youngest select. Per lane, a balanced tree finds the highest hit below the tail and the
   highest at or above it. Entries below the tail are younger, so that half wins.
3. Byte mux. Each lane takes the byte of its chosen entry, or of the same-cycle write when
   that one hit.

Hazards of the merge:

- A write captured in the request cycle is not yet in the array. It is compared on a
  separate path and wins over the array.
- A slot that is answered after the request and written again before stage 3 would return
  the new data. The old data and index of the slot written in the previous cycle are kept,
  and stage 3 uses them in that case.
- Stores captured after the request are younger than the read and are not seen. The lead
  port sends a read only after all older writes have been captured.

Lead port
---------

``hlsc_lead_port`` contains the write side ``hlsc_lead_port_wr``, the read side
``hlsc_lead_port_rd`` and ``hlsc_lead_port_region``, a combinational match against four base
and mask pairs. It counts accepted reads for the resync and flags stalls for STAT_STALL.

Write side. The capture ``hlsc_wr_capture`` is shared with the trailing write side. AW and W
each have a two-entry queue, so either may lead by two writes. A write completes on beat
AWLEN + 1 whatever WLAST says, and only its first beat is kept, so a malformed burst does
not put later writes out of step. The completed write is offered to the store buffer in the
next cycle with its form and region flag. Its OKAY response is offered in the same cycle
when nothing older waits, and otherwise waits in the capture's four-entry B queue, which
the trailing side uses for its local answers too. During a rollback
halt writes are accepted, answered and dropped, so the store buffer cannot hold up a halt.

Read side. Eight slots hold the accepted reads until their last R beat is taken. A read is
accepted while a slot is free, while the open reads and the orphans together number fewer
than 16, in lockstep while a load-queue entry is free, and for a new side-effecting read
while a retained entry is free. No read is accepted while a resync drains, or while a W
beat waits in the capture queue for its AW (``w_ahead`` from ``hlsc_lead_port_wr``), because
that beat belongs to an older store that the merge cannot see yet. At acceptance a
slot is marked send (to the interconnect), error (an illegal form, answered SLVERR here),
replay (answered from a retained entry during a replay) or drop (accepted during any halt,
answered OKAY with data 0 and never sent).

Reads are presented to the mux in acceptance order. With nothing older waiting, a read is
presented in the cycle it is accepted and reaches ``m_axi_ar*`` in the next cycle. No read
is presented while ``halt_next`` or ``discard`` is high, that is from the cycle before
``halt_req`` rises until the halt ends, and a presented read that the mux has not taken is
withdrawn then. A read that is not on the master by the cycle before the halt is therefore
answered locally and never sent, and its retained entry is cut at the flush. An
ordinary read waits until the accepted writes have been captured (``wr_clear``). A
side-effecting read waits until no write address is queued here and ``se_busy`` is low,
which means that older side-effecting stores have been answered. Later reads queue behind
it. When the mux grants an ordinary read, a merge snapshot is requested, and a three-stage
pipe beside the merge carries the slot it belongs to.

The head slot is answered once its response, and for an ordinary read its snapshot, are
known. A response from the mux can be used in the cycle it arrives. Bytes under the snapshot
mask take the buffered value, and an error response gives data 0 without a merge. The
answer is registered in the R output register, and the same word and response fill the
read's load-queue entry.

The list of reads owed a response has 16 entries, twice the open-read limit, because reads
sent before a rollback can still be on the way afterwards. During a halt the listed reads and
the snapshots in flight are marked orphan. An orphan response is not answered to the lead
but still reaches the retained log.

Latency. With an interconnect that answers two or more cycles after the AR handshake, the
lead sees its data two cycles later than on a direct connection, one on AR and one on R.
The snapshot returns three cycles after the grant, so an interconnect that answers in the
first cycle after the handshake costs one more.

Load replication
----------------

``hlsc_load_repl`` contains the trailing read stage ``hlsc_load_repl_skid``, the load queue
``hlsc_load_repl_queue``, the retained reads ``hlsc_load_repl_log`` and the trailing write
side ``hlsc_load_repl_wr``. It also routes the trailing core's traffic in split mode.

Trailing read stage. Every trailing AR passes a two-entry skid stage. While the stage is
empty a read goes straight through in its handshake cycle, and a read that its route cannot
take at once is stored. ARREADY is formed from registers only: the stage is not full, fewer
than eight reads are open at the port (accepted and without their last beat), and no halt
holds the port while a forwarded read is open or stored. Each read carries the halt flag of
its handshake cycle, which fixes its route even if it leaves the stage during a halt. The
open-read limit of the port equals that of the load queue, so in lockstep the queue always
takes the read at once and the stage stays empty. Only in split mode, where the mux may
give the master to a lead read or an older trailing write is not yet on the master, does a
read wait here, and the two entries keep the
trailing core at one read a cycle across a single-cycle wait.

Load queue. It holds 256 entries of ``hlsc_lq_entry_t`` (78 bits) in ``hlsc_ram_1r1w`` with
four pointers, alloc (lead AR), fill (lead answer), trail (trailing read served) and ver
(oldest unverified). An entry is written once, at its fill, in allocation order. ver
advances by the number of load-class records on the verify bus. A flush sets alloc, fill and
trail to ver, which drops the unverified entries, and late answers for them are ignored.
The depths of the load queue and the retained log are parameters of ``hlsc_load_repl``
whose defaults are the package sizes, so a proof can build them with a few entries.

Trailing reads. Up to eight trailing reads are accepted whether or not their entry is
filled. The oldest one is served when trail differs from fill. The answer queue has one
slot per open read, so serving, and with it the address check, never waits for the trailing
core's RREADY. In the serve cycle the RAM is read at trail. In the next cycle address,
size and length are compared with the RAM word, a mismatch raises the load-address fault
directly from it, and the answer is queued. It leaves as ARLEN + 1 beats with the entry's
data and response. Reads that wait during a rollback halt are answered OKAY with data 0 and
are not checked. Answers already queued are shown the same way from the halt on, except a
beat that was shown and not taken, which keeps its value until it is taken. The RAM cannot read the word being filled, because a read needs trail to
differ from fill.

Retained reads. Sixteen flop entries keep each side-effecting lead read until the verified
pointer of the load queue passes its entry. An entry holds address, size, length, data,
response, load-queue index and the live, sent, filled, kept and orphan flags. Responses are
steered to their entry by index from the lead port's sent list, so a read sent before a
rollback is filled after it. An entry is marked sent when the mux takes its read. A flush
keeps the entries that were sent and drops the rest.
Reads are presented in order, so the kept entries are the oldest and the cut is the head
plus their number. During the replay the next kept entry is offered to the lead port. A
matching read is answered from it, waiting for the fill if needed, and the entry takes the
new load-queue index. A miss or the end of the replay drops the remaining entries. An entry
whose response is still due becomes an orphan, and its slot is not reused until the
response arrives. The read that misses is a new read in the same cycle. It takes the entry
at the replay pointer, which the drop turns into the tail, as soon as that entry is filled,
so the lead port never holds a missed read for the drop. The lead port chooses between this
room and the ordinary one itself, because a choice made here would run from the lead's
ARADDR through this unit back to its ARREADY. A response that arrives in the cycle of the
miss is therefore used one cycle later, from the filled flag.

Trailing writes and split mode. Trailing writes are assembled by their own
``hlsc_wr_capture``. In lockstep they are answered OKAY and dropped. In split mode legal
trailing reads and writes go to the mux on ``split_axi`` and illegal ones are answered here.
Local answers and forwarded transfers are not mixed in flight (at most 8 forwarded reads,
the port's limit, and 8 forwarded writes), so the answers of one ID stay in order. A
trailing read is forwarded only when its handshake falls outside a halt, and a legal one
waits in the stage while a trailing write is in the capture queues (``pending``), so it
never overtakes a write whose W came before its AW. A read once offered to the mux stays
offered, because a write taken after that is younger. The mux then grants a trailing read
only once every trailing write granted before it has its AW and last W beat on the master. When discard
rises, the complete writes in the capture queue (``done_count``) are counted, and these
writes are still forwarded, so a write that completed before the safe state reaches the
interconnect.

For the resync drain the unit shows ``fwd_open`` while a trailing read is presented, waits
in the stage or, once forwarded, lacks its last beat, and ``fwd_write_open`` while a trailing write is
presented, waits in the capture queues (``aw_count``, ``w_count``), is owed a forwarded
response (``fwd_cnt_q``) or has a local answer waiting for BREADY. A write leaves the capture
queues in the cycle it joins the forwarded count or the local answers, so
``fwd_write_open`` has no gap from the first AW or W of a write to its B handshake.

Interconnect port
-----------------

``hlsc_axi_mux`` drives ``m_axi`` through one ``hlsc_axi_mux_skid`` per channel. Its master
side is the bundle ``hlsc_mem_if``, whose IDs carry the source bit, so the unit elaborated on
its own has the same ports as in the top. The skid
buffer has two registers, and both its outputs and its ready come from flops, so the master
outputs are registered. The mux takes a lead read only when the AR output register is free
or empties in that cycle, so the read is on the master in the next cycle and never waits in
the skid register while a halt starts. This makes ``m_axi_arready`` the one interconnect
ready with a path into a unit, the lead port. Lead reads and released writes carry ID 0 and
fixed attributes. In split mode the trailing core's transfers compete with the lead's under
alternating priority and carry ID bit 4. Two counters follow the trailing writes granted and
not yet through (AW handshake, last W handshake on the master), and no trailing read is
granted while either is non-zero, so a trailing read never reaches the interconnect ahead
of an older trailing write.

A four-entry order queue holds each granted write address together with the lead's single
data beat, so W beats follow AW order without a separate request from the store buffer. A
trailing burst ends on the beat count of its AWLEN. Responses are routed by ID bit 4. Lead and
trailing R beats have their own skid buffers, so a trailing beat that waits for the trailing
core never holds up a lead beat, and ``m_axi_rready`` falls only when one of them is full.
Trailing B responses wait in a skid buffer of their own, and a lead B response passes through
one register to the store buffer, which takes it in any cycle. A
lead R beat bypasses its skid buffer when that is empty, so the R path costs no cycle here
and one in the lead port. In lockstep the lead side takes its responses at once, so
``m_axi_rready`` and ``m_axi_bready`` stay high.

Interrupt synchronizer
----------------------

``hlsc_irq_sync`` holds the synchronizers, the lead presentation and the event delivery to
both cores, and computes the trailing fence. The event log with its replay match is a unit of
its own, ``hlsc_irq_log``, instantiated inside the synchronizer and reached through
``hlsc_evt_if``. The log side (modport ``log``) shows the entries, the pointers it owns and
the outcome of the walk over the lead records of the cycle. The delivery side (modport
``dlv``) returns the trailing pointer and the lines and NMI presented to the lead, which the
log needs to free entries and to build wake events. The log also drives the replay reports
on ``rcv_bus`` and ``evt_valid`` and ``evt`` on ``ctl_bus``.

Presentation. A line reaches ``lead_irq`` through two synchronizer flops and one output
register, and line 4 is IRQ_STATUS.WERR. A synchronized NMI edge raises a two-bit pending
count, which drops when the lead's NMI trap record appears on the lead commit port (seen
through ``peek_rec``), so ``lead_nmi`` is low from the next cycle. An NMI trap taken during a
replay never lowers the count, and NMI events dropped at the end of a replay raise it. An
NMI trap on the commit port in the cycle in which the walk leaves the replay is walked as a
new record in the next cycle, so it lowers the count again. In lockstep the lines and NMI
are masked towards the lead while the log holds six or more entries, during a halt and
during a replay. A lead that sleeps after a WFI and has seen a line or the NMI keeps them.
The synchronizer ORs the lines and NMI seen since the WFI (``walk_sleep`` and ``walk_nmi``
from the log, or only those of this cycle for a WFI on the commit port) into ``lead_irq``
and ``lead_nmi`` until the record after the WFI appears on the commit port, so a line that
falls at ``irq_in`` is still presented at that boundary. With the log nearly full the
synchronizer raises ``evt_hold`` at ``peek_last_seq`` instead, so the recovery sequencer
holds the lead at its last record until verification frees entries. The same request is
raised for five cycles after every lead record that logs an event (``event_hold``), the
first from the records on the lead commit port and four from a down counter
(``event_hold_q``). During a replay the counter starts at every record S + 1 that the lead
retires on the logged path. Two lead cycles that log events are therefore at least six
cycles apart. One cycle can still log two events, a wake record in slot 0 followed by a
trap in slot 1.

Event log. Eight entries of ``hlsc_evt_t`` (23 bits) are kept with five pointers: head
(leaves at verification), tptr (next for the trailing core), mptr (next to match in a
replay), rptr (next to deliver to the replaying lead) and tail. The log unit owns head, mptr
and tail, and the delivery owns tptr and rptr. The lead records of a cycle
are walked in slot order. An IRQ or NMI trap record numbered S + 1 appends an event at S. A
WFI followed by a record that is not an interrupt trap appends a wake event with the OR of
the lines presented to the lead in between. A flop beside each entry (``log_nmi_q``) marks
a wake event during which ``lead_nmi`` was high while the lead was in its NMI handler, which
happens when an NMI handler executes WFI with a second NMI pending. The log keeps the lead's
NMI-in-service bit (``in_nmi_q``) from the walked records, and a second copy from the
verified records that is loaded into the first at a rollback, as the shadow's bit is loaded
into the cores. ``sleep_q`` and ``sleep_nmi_q`` carry the lines and the NMI seen since the
WFI across cycles. Up to two events are appended a cycle. An entry leaves when a later
record is verified and the trailing core has taken it.

A lead can wake from a WFI and present a read before a rollback halt stops it short of the
record after the WFI. ``lead_rd`` (``hlsc_lead_rd_if``) brings ``s_lead_arvalid`` from the
lead port to the synchronizer, and the log registers it beside the lines, so that it lines
up with the walk. ``read_q`` is set when a read was presented in or after the cycle of the
youngest WFI record and is cleared with ``wfi_q``. The walk sees a record one cycle after the
commit port, so the read of the WFI's own cycle is the registered one (``lead_read_prev_q``)
in the cycle that walks the WFI, and the walk takes it as the first read after that WFI.
From the cycle after that presentation the lines and the NMI are no longer ORed into
``sleep_q`` and ``sleep_nmi_q``, because the lead is committed to its next records by then.
The lines kept on ``lead_irq`` for a sleeping lead do not follow this rule. They stay high
until the record after the WFI retires. In the flush cycle of a rollback (flush and
discard, not the safe state) the walk appends the wake event of such a WFI at its own
number, unless the walk still follows a replay. A walk on the logged path has matched the
WFI to its own entry, and a walk off it has dropped every entry that no walked record
consumed, so the log holds an event at the WFI exactly when the walk still follows the
replay. The flush loads the match window from the log after that append, so the replay and
both deliveries restart at head with the new entry among the kept ones. The entry is
consumed, as any wake event, when the replaying lead retires the record after the WFI, and
until then ``rp_left_evt`` keeps the replay running.

Delivery steps through hold and open. In hold the fence stays at S. Once the core has
retired S, the line or NMI is driven (for a marked wake event the lines and the NMI) and
the fence opens to exactly S + 1 in the same cycle, which the core may use because it decides from the inputs of that cycle. When
record S + 1 reaches the core's ``trace_in`` the line drops and the fence follows the lead
again, or opens for the next event at once when the core already stands at it. A trailing
read accepted in the open step ends it in the same way, one cycle after the handshake. The
fence admits only S + 1 then, so the read is that of S + 1, and the core contract makes the
core retire it before any interrupt. The load replicator shows the handshake on
``trail_rd``, and without it the reads after S + 1 would wait for the answer of S + 1,
three cycles or more. The trailing core only gets events that the lead has passed.

The trailing core needs up to five cycles from step 2 of an event to the record after S + 1
(a load-class S + 1 is read in d, answered in d + 3 and retired in d + 4), and the records
after S + 1 are admitted only from d + 1. The five-cycle event hold keeps the lead's next
records at least that far behind, so only the records of the lead cycle of S + 1 bound the
trailing core at S, and the lag a trailing core may have at S does not shrink from one event
to the next. The specification gives that bound for each case, from L - 2 cycles after the
lead cycle of S + 1 (S + 1 alone and not load-class) to L - 7 (a load-class record after
S + 1 in that cycle, or a trap at S + 2 after a load-class S + 1). Two events logged in one
lead cycle (a wake event at S and a trap at S + 1) take the trailing core three cycles when
S + 1 is not load-class, and seven when it is.

Trailing fence. The fence is the earlier of the hold point of the next undelivered event and
a lead bound, registered once. The bound is the lead's ``peek_last_seq``, so the fence
follows a lead retirement one cycle later. ``trace_in`` also shows the classified records of
the lead commit port (``peek_valid``, ``peek_rec``), and a trap or post-WFI record there
lowers the bound to the number before it, so the fence never passes an event that has not
reached the log yet. The log entries at the match pointer are prefetched into a three-entry
window, so the trailing side reads flops only. In the cycle before the halt requests rise
(``halt_next`` from the recovery sequencer) the fence closes at ``trail_last`` and keeps that
number until the requests fall, across the reload of the trace counters. In split mode it
also closes at ``trail_last`` from the cycle after ``drain`` rises, so the trailing core stops
at the start of a resync and its forwarded reads and writes finish in the drain.

Replay. After a rollback mptr, rptr and tptr restart at head, and the lead records are
matched against the kept events. A departure ends the replay early and is reported to the
recovery sequencer. The walk sees a record one cycle after the lead commit port, so the
event hold also checks the records on the commit port (``peek_rec``). A WFI with no event at
its number, or a record S + 1 in the open step that is not the logged event, drops
``evt_hold`` at once, and the lead fence is open in the cycle after that record, as for the
end of the replay that it causes. Such a record also keeps the lead's step 2 closed, so the
lead is never driven an event that the end drops. The lead fence request (``evt_hold``,
``evt_seq``) stops the lead at each kept event, and the same three steps deliver it. Both
outcomes of the lead port in a cycle are prepared and the event-number compare only selects
one, which keeps the fence path short. At the end of the replay the rest of the log is dropped, and an NMI among the dropped
events raises the pending count again.

Pace limit
~~~~~~~~~~

``hlsc_lead_pace`` sits inside the synchronizer and is laid out with it. It keeps the
schedule of the fastest trailing core as saturating counts of cycles ahead, so no cycle
number is stored. The schedule of a cycle (``sched``) is formed in that cycle from the
schedule of the cycle before and the records of the cycle before, both registered:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - register
     - content
   * - ``prior_q``
     - the schedule of the cycle before: T of the youngest lead record (``trail``), N, the
       earliest T of a record that is not an event record (``next``, T plus one when two
       records have it), R of the youngest load-class record, W of the youngest store and F
       of the youngest event record
   * - ``prior_case_q``
     - the case of the cycle before, one-hot: its replay flag and no record, one record of
       each of six classes, or two
   * - ``prior_restart_q``
     - the cycle before was a halt or split mode
   * - ``fresh_q``
     - no lead record since the last halt
   * - ``replay_q``
     - STATUS.REPLAY for the records of this cycle
   * - ``pace_en_q``, ``pace_one_q``, ``pace_last_q``
     - decision in force: limit on, one more record allowed, ``lead_last``

A class is a record's kind as the schedule sees it: event record or not, and load-class,
store or other. Placing the records of a case at relative cycle 0 in slot order and then
shifting every value down by one, with a floor of 0, gives the next schedule. A value at 0
stands for any cycle up to the next one. The schedule cannot tell these apart, because every
later admission is at least one cycle ahead. The values are 9 bits wide. A record that the
limit lets through has T at most L - 1 cycles ahead, so a legal lead never saturates them,
and the checker asserts it.

Every value after the records of a case is the largest of a few terms, each a value of the
schedule before or zero plus an offset of up to 12 cycles, and the offsets depend on the
case alone. The unit works them out once for each of the 86 cases with the table's rows
written over offsets. ``prior_case_q`` then picks, for each value, the term of each source,
and a compare of at most six terms gives the value. The case is registered so that the
commit port, whose kinds arrive at 30% of the period and pass through the synchronizer's
event marking, never reaches this arithmetic.

Event records are the IRQ and NMI trap records and the records after a WFI, as the
synchronizer marks them for the trailing fence (``port_evt``), and the replaying lead's
record in step 2 (``lead_advance``). b and g are 3 while STATUS.REPLAY is high. The records of
a cycle take that flag from ``replay_q``, which is registered from the replay of the next
cycle as the recovery sequencer's own registers predict it (high in REPLAY and END, and after
RESUME of a rollback). This keeps the late replay input off the schedule, and the checker
asserts that the flag is exact outside a halt. The schedule starts afresh in every cycle of a
halt and in split mode, and the limit is open in split mode.

The decision for cycle c + 1 is made from the schedule after cycle c and registered, so the
recovery sequencer merges it from registers only. We do not evaluate the choices of the
table one by one. Each reduces to bounds on the values after cycle c, with the shift folded
in. For example, a single load-class record that is not an event is on time exactly when,
counted from cycle c, F ≤ L - 4, R ≤ L - 5, W ≤ L - 5 and N ≤ L. A second load behind it
needs one cycle more on each. The largest of some terms is within a bound exactly when each
term is, so each bound becomes a test of every term. A term, a source plus o, is within
L - j when the source's room, L minus its value in the cycle before, is at least o + j - 1.
The rooms come from registers, so every case's verdict is ready early, and the kinds of this
cycle's records only pick one of 86 verdicts. A WFI or any other record first gives no later
cycles than a load-class record and needs no bound of its own. In a halt the decision comes
from a fresh schedule, which allows one record always and two unless L = 8 and the gaps are 3.
The checker computes the schedule and the decision from the table directly and compares them
with the unit.

Recovery
--------

``hlsc_recovery`` sequences rollback, resync and safe state, and drives the lead fence, both
halt requests and both state-load ports. Its states are IDLE, QUIET, DRAIN, HALT, FLUSH,
LOAD, RESUME, REPLAY, END and SAFE. The port outputs and the commands on ``rcv_bus`` are
registered from the next state.

A rollback runs as follows, counted from the cycle D in which the compare reports the fault
and h, the first cycle in which both ``halted`` inputs are high:

.. list-table::
   :header-rows: 1
   :widths: 14 16 70

   * - cycle
     - state
     - event
   * - D + 1
     - IDLE
     - The fault manager's rollback pulse arrives and the next state is HALT.
   * - D + 2
     - HALT
     - Both ``halt_req`` rise, both fences close at the cores' last numbers and discard is
       asserted.
   * - h + 1
     - FLUSH
     - The store buffer is cut, both FIFOs are emptied, the logs rewind, and the next
       sequence number is taken from the shadow.
   * - h + 2 to h + 22
     - LOAD
     - Index pairs 2k + 1 and 2k + 2 are read from the shadow, then index 41 alone.
       ``seq_load`` is raised in h + 2. The ports show the 21 load cycles from h + 3 to
       h + 23.
   * - h + 24
     - REPLAY
     - Both ``halt_req`` fall and the fences are set for the new state.

The lead fence closes at ``peek_last_seq`` of the closing cycle for a halt, a resync drain,
``shim_full`` or ``sb_full``, and keeps the number it closed at for the whole halt. During a replay it follows the event hold of the interrupt
synchronizer. Outside a replay the same request holds a sleeping lead that keeps its lines
while the event log is nearly full, and holds the lead for five cycles after each record
that logs an event. The load replicator reports a side-effecting read that misses its retained
entry one cycle after the read, and the event hold ends only when ``replay_end`` reaches the
synchronizer a cycle later still. In the cycle of that report the sequencer therefore opens
a fence that the event alone closed behind its register and ignores the event hold, so the
fence is open in the cycle after the read. This puts one gate after the fence register. It is registered once, so a fence computed from the commit port of cycle c
binds the lead in c + 1. It is closed in reset and open from the first cycle after it.

The pace limit comes registered from the synchronizer (``pace_en``, ``pace_seq``), with
``evt_last``, which marks an event hold at ``lead_last`` (the nearly-full hold and the
five-cycle hold). The output takes the pace limit's number unless the sequencer's own fence
is closing (halt, drain, ``shim_full`` or ``sb_full``) or an event hold at ``lead_last``
applies, because those stand at ``lead_last`` themselves. A replay hold at S or S + 1 is never
before ``lead_last`` + 1 outside a halt, since the lead stops at S until step 2 opens, so the
earlier number is found without a compare. A read miss that opens an event fence leaves the
pace limit in force. STAT_STALL counts every cycle in which the pace limit is on, because the
fence then stands at ``lead_last`` or at the pace limit's ``lead_last`` + 1.

A resync passes through QUIET and DRAIN. QUIET waits until the count of accepted lead reads
equals the count of lead load-class records seen since the last flush. DRAIN closes the lead
fence and waits until the retired stores are written and the store buffer is empty, and in
lockstep until the trailing core and the shadow have reached ``lead_last``. In split mode it
waits instead until the load replicator shows ``fwd_open`` and ``fwd_write_open`` low, so no
trailing read or write is open when the halt starts. The drain has no timer. A trailing read
whose record the closed fence no longer admits still closes, because the core contract
makes a fenced core take its read data within 16 cycles, and the core monitor checks it.
HALT and LOAD follow as in a rollback but without discard, and RESUME acknowledges the new
mode and latency to the registers. A rollback decided during QUIET or DRAIN takes over, and
the resync request stays pending until the replay has ended.

Hazards:

- A rollback decided while a core still shows ``halted`` from the previous state load is
  kept in ``pending_q`` until both inputs are low.
- The fault manager decides one cycle after a fault. A fault in the last DRAIN cycle
  therefore gives its rollback pulse in the first HALT cycle of the resync. The sequencer
  marks the running sequence as a rollback there (``resync_run_q`` low), which ends only the
  resync's run and leaves the request pending in the register file, and runs the halt as
  the rollback's, with discard from the next cycle and STAT_RBTIME counted from the fault.
  ``rb_active`` and ``rs_active`` take the pulse into account in the same cycle, so STATUS
  shows the rollback from the rise of ``halt_req``. The drain has left no lead transfer
  open, so the one cycle without discard drops nothing.
- The halt timeout counts from the rise of ``halt_req`` and is reported 64 cycles after it.
  The fault manager then sets the safe state.
- A fault during REPLAY starts a new rollback, whose flush rewinds the logs again.
- The replay also ends early, with a replay fault, when the lead retires record E + 64 while
  retained reads or events are left, or retires nothing for 64 cycles while a logged event
  alone holds its fence, no accepted read waits for its record and no lead read waits for
  room (``port_read_wait`` of the control interface, ARREADY low for any reason but a W
  beat ahead of its AW). A cycle with such a wait restarts the count.
- In SAFE ``halt_req`` and discard stay high, and one flush is issued once both cores are
  halted or the halt has timed out.

STAT_RBTIME counts from 2 in the cycle after the rollback pulse, so it reads the cycles from
D to the fall of ``halt_req``.

Fault manager
-------------

``hlsc_fault_mgr`` takes one report a cycle from each of the compare, the load replication
and the recovery sequencer, and the write-error pulse of the store buffer. Each source is
raised by one unit only, so at most one fault per source arrives in a cycle. Each of the
seven sources has an 8-bit saturating bucket and a 16-bit leak counter, and a fault and a
leak in the same cycle cancel out. A fault is permanent when the bucket after its increment
is at or above the threshold, and a halt timeout is always permanent. The decision is
registered, one cycle after the report. Rollback mode asks for a rollback on a transient
fault from any source except replay and write error, unless a rollback or the safe state is
already running. A flag set by the request holds off the next one until the recovery
sequencer shows busy, which is one cycle later or, with the cores still halted, later still. Detect-only mode sets the safe state on any fault except a write error, and
the other modes on a permanent one. The first-fault record takes the lowest source code of
the cycle and is kept until IRQ_STATUS.FAULT is cleared.

Registers
---------

``hlsc_regs`` decodes the APB address in the setup phase and registers the error flag and
read data, so transfers take no wait states and the access phase only selects registered
values. Writes take effect at the end of the access phase. Mode and latency each have a
requested and an active copy. A change between the two lockstep modes is applied at once,
and any other change waits for the resync acknowledge. The active values, thresholds, leak
periods, WR_TIMEOUT and regions reach the units on ``cfg_bus``. The statistics counters
saturate, and ``fault_irq`` is registered from IRQ_STATUS and IRQ_ENABLE.

Budgets
-------

The measured figures come from ``make test`` on the simulator. Each top-level test prints its
figure on a ``MEASURE`` line, and each rollback on a ``ROLLBACK CYCLES`` line with its phases,
which ``make rollbacks`` reads back.

.. list-table::
   :header-rows: 1
   :widths: 14 18 44 24

   * - figure
     - requirement
     - how the design meets it
     - measured
   * - throughput at L = 256
     - At most 1% lead stall cycles, two retirements a cycle, a store per four commits.
     - The shim holds 510 records against a fence threshold of 512. About 127 stores are
       held at L = 256, and released stores add one entry per two cycles of write round
       trip. The store-buffer fence keeps 8 entries in reserve, so it starts to close
       at a round trip of about 45 cycles.
     - 0.000% (``test_throughput_l256``), also with random and bursty placement and with a
       48-cycle write round trip.
   * - detection latency
     - A fault is flagged no later than 8 cycles after its deadline.
     - The fault manager has the report in D. In detect-only mode ``safe_state`` follows
       in D + 1, in rollback mode ``halt_req`` rises in D + 2, and ``fault_irq`` follows in
       D + 3. Behind a hold the figure counts from the evaluation.
     - At most 1 cycle after the deadline (``test_detect_latency``).
   * - rollback cycles
     - At most 150 cycles from the mismatch to both cores running.
     - See the worst-case sum below. With H, the cycles from the rise of ``halt_req`` until
       both cores are halted, the cores run again 27 + H cycles after D. The core contract
       bounds H, and the halt timeout caps it at 63, which gives 90. A slower core sets the
       safe state.
     - 42 cycles at worst, with both cores taking 15 cycles to halt, L = 256, 163 of 176
       store-buffer entries in use and a logged event pending (``test_rollback_worst``).
       65 cycles with both cores refusing 32 beats in the halt (``test_rollback_rready_bound``).
   * - shim capacity
     - 512 records at L = 256.
     - Two banks of 256 words of 222 bits, plus ten records in flops for the fence
       reaction.
     - ``unit_rec_fifo_s1``, ``unit_rec_fifo_s2``, and the FIFO proof in ``make formal``.
   * - store-buffer capacity
     - 128 entries.
     - 176 entries. At L = 256 about 128 are held and the rest covers the release window,
       up to a write round trip of about 80 cycles. The write channel stalls only when all
       176 are in use.
     - ``unit_store_buf_s1``, ``unit_store_buf_s2``, ``test_store_burst_l256``, and the
       full-buffer rollback of ``test_rollback_sb_full_werr``.
   * - load-queue capacity
     - No stated figure.
     - 256 entries, each held from the lead AR to the verification of its record, plus 16
       retained side-effecting reads. At L = 256 and 48-cycle reads this covers one load
       per two cycles. The eight open reads of the lead port limit the read rate first.
     - ``unit_lead_path_s1``, ``unit_lead_path_s2``.

Worst-case rollback. The phases below are counted from D, the cycle in which the fault
reaches the fault manager, to the first cycle in which both cores run again.

.. list-table::
   :header-rows: 1

   * - phase
     - cycles
     - worst case
   * - fault to the rise of ``halt_req``
     - 2
     - 2
   * - rise of ``halt_req`` to both cores halted (H)
     - H
     - 16 + R by the core contract, 63 before the halt timeout
   * - flush
     - 1
     - 1
   * - state load on the ports
     - 21
     - 21
   * - fall of ``halt_req`` after the last load cycle
     - 2
     - 2
   * - both cores running
     - 1
     - 1
   * - total
     - 27 + H
     - the specification's rollback bound within the contract, 90 at the timeout

Local answers to open reads take place inside H, one beat a cycle from h + 2 at the latest,
so a slow device read adds nothing. R is the number of halt cycles in which a core holds
RREADY low against a valid beat. The core contract asks for ``halted`` by h + 16 + R. With
R = 0 the last local answer is given by h + 9 (eight open reads from h + 2), and a posted
write is answered in the cycle after it completes, so a core can meet 16 cycles by
stopping its stores and loads a few cycles before it stops retiring. The core models
start no store or read that could not finish in time. Each refused beat moves the rest of
the answers one cycle later, which the + R of the rule covers. With R at most 32 the halt
stays 15 cycles below the halt timeout at 63, so such a rollback never times out. The
measured phases of ``test_rollback_worst`` are 2, 15, 3 (flush and the first load cycle),
21 and 1, for 42 cycles.

Clock and reset
---------------

The block has one clock, ``clk``, at 3.0 ns, shared with both cores and the APB. Synthesis
gives each port 30% of the period on the far side. ``irq_in`` and ``nmi_in`` are
the only asynchronous inputs. They enter through ``hlsc_sync`` and carry a false path to the
first flop.

Reset is synchronous and active low. Control flops (valid bits, pointers, counts, states,
flags) are reset, and data payloads (RAM words, array entries, stage data) are not.
Ready and valid outputs are gated with ``rst_n``, so no port accepts or offers a transfer in
reset, and the skid buffers and the store buffer raise ready from the first cycle after it.
``lead_fence_en`` is forced high in reset and is low from the first cycle after. The
trailing fence resets to 0xFFFF. The cut and latency registers of the compare have no reset
value. They follow the latency in each cycle, in reset too.

RAM wrapper and ASAP7 tiling
----------------------------

``hlsc_ram_1r1w`` has one write port and one read port with a registered read, and a
parameterized width and depth. The behavioural model returns the old word when the same
address is read and written in one cycle. The macros leave that case undefined, so callers
avoid it and the bound checker asserts against it.

The ASAP7 version keeps arrays of up to 4,096 bits in flops and tiles larger ones with
``fakeregfile_128x64`` macros (128 words of 64 bits). The width is split into
ceil(WIDTH / 64) columns and the depth into ceil(DEPTH / 128) rows. The low seven address
bits go to all macros, and the upper bits select the row's write and read enables. Bits
of the last column beyond WIDTH are masked off on write. The read row is registered with
the read enable and selects the row outputs in the next cycle, so the read latency stays at
one cycle with a row mux after the macros.

.. list-table::
   :header-rows: 1
   :widths: 36 16 14 16 18

   * - instance
     - width x depth
     - bits
     - columns x rows
     - macros
   * - ``u_fifo_lead`` and ``u_fifo_trail``, two banks each
     - 222 x 256
     - 56,832 per bank
     - 4 x 2
     - 8 per bank, 32
   * - ``u_load_repl`` load queue
     - 78 x 256
     - 19,968
     - 2 x 2
     - 4
   * - total
     -
     - 247,296
     -
     - 36

The FIFO words leave 34 of their 256 macro bits unused and the load-queue words 50 of 128.
No present instance falls under the flop limit.

Seed sweep
----------

The regression runs each top-level test at one seed. ``make sweep`` reruns the top-level
tests on the simulator at other seeds and keeps every other plusarg of the test's line in
``dv/tests.list``. The sweep takes these variables:

- ``SEEDS``, a list or ranges of seeds (``1-20`` or ``3,7,100-110``), 1-3 by default.
- ``TESTS``, names or patterns of tests (``'test_random_detect_*'``), all top-level tests by
  default.
- ``JOBS``, the runs at a time, 2 by default.

A copy of the tree is taken when the sweep starts, so edits and merges made during a sweep
do not reach it. Each run keeps its log in ``build/sweep/runs/<test>/seed<N>/``. A finished
run is reused by a later sweep with the same command and the same simulated files (documents
and the list are not counted), so an interrupted sweep picks up where it stopped. A run that
exceeded its limit is run again. Lines that differ only in name and seed run once.

A run fails when it crashes, exceeds its wall-clock limit of 900 s or ends without the pass
mark. Failures of tests marked known-failing are counted apart. ``build/sweep/sweep.txt``
holds one line per run (test, seed, result, first error line and log), the failures grouped
by their first error line with the numbers masked, and the summary line. The target fails
when any run of a test not marked known-failing fails.

Regression and CI schedule
--------------------------

``dv/run_tests.py`` runs every line of ``dv/tests.list`` on each simulator that the line
names. The Verilator builds start first, the largest first, because most Verilator runs wait
for the top's build. Each run takes one core, and the runs go longest first by the times of
the last run in the same build folder (``durations.tsv``). Runs with no recorded time go
ahead of the others: the Verilator leg first, then the larger testbench and the longer
watchdog. A build verilates on one core and compiles on as many as are free. The runner
writes each result to ``results.tsv`` and the summary line to ``summary.txt``.

``make ci`` runs every step under one make with ``JOBS`` jobs. The proofs, the regression,
the mutants, the lint and the elaboration check run side by side, and coverage follows the
regression. The runners, the proof script and each Verilator compile take a token of make's
jobserver for every core past their own, so the steps together never run more than ``JOBS``
jobs at once. The regression builds its Verilator leg with coverage (``--coverage``), and
coverage merges those runs (``--from``), so each testbench is built and run once under
Verilator. The checks, the test legs and the pass and fail rules are those of ``make test``,
``make mutants``, ``make coverage`` and ``make formal`` run one after another.
