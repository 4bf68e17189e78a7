Design review
=============

The architecture was reviewed before design work by working concrete cases through it and
recomputing its budgets. Every finding below except one was fixed in the architecture, and the
interface specification describes the fixed behaviour. DR-14 to DR-18 come from a second
review of the amended plan, and DR-19 to DR-29 from a review of the changed plan, which
worked cases through the specification and the microarchitecture notes. DR-pace-1 to
DR-pace-10 come from a review of the pace limit of the lead fence and of the wake event of
a read in the WFI's own cycle, given only the requirements and the changed specification.
DR-idle-1 to DR-idle-6 come from a review of the changed idle count of a replay, given the
requirements and the changed rule, and from the tests written for it. The last column
gives the result of the named test or run in ``make test``, except DR-11, whose load-queue
assertion runs in every test and whose macro mapping ``make synth`` shows.

.. list-table::
   :header-rows: 1
   :widths: 6 30 10 30 16 8

   * - ID
     - failing case
     - severity
     - fix
     - covered by
     - status
   * - DR-1
     - A change from split to lockstep halts the cores one cycle after the lead retires a
       store. The write is still on its way to the bus and is dropped, although the loaded
       state already contains the store. A latency change in lockstep loses up to 128
       retired, unverified stores the same way.
     - high, data loss
     - A resync drains. The lead fence closes, every retired store is written and
       released, and in lockstep every retired record is verified before the halt. Writes
       are dropped only in a rollback.
     - ``test_resync_stores_in_flight``
     - passes
   * - DR-2
     - A side-effecting read waits behind a held side-effecting store when a fault halts the
       cores. The halt answers it locally, that answer fills its load entry, and after the
       rollback the re-executed read matches the entry. Both cores then use a cell reading
       that the device never gave.
     - high, silent corruption
     - The retained log is cut at the first read that was never sent. A read that was sent
       is kept and filled by its real response.
     - ``test_rollback_se_read_waiting``
     - passes
   * - DR-3
     - The NMI stays presented until its trap record is verified, so the lead enters the
       NMI handler again at later boundaries and overwrites mepc. The trailing core copies
       the same path, so nothing is detected.
     - high, lost context
     - A presented latch clears when the lead's NMI trap record reaches ``trace_in``. The
       event log holds the retained copy.
     - ``test_nmi_once`` at L = 8 and L = 256
     - passes
   * - DR-4
     - Holding the trailing fence at S until trap record S + 1 arrives forbids that record.
       Releasing the fence with the line still high lets the trailing core take the NMI a
       second time at S + 2.
     - high, false fault on every interrupt
     - Three-step delivery. The fence holds at S and the line rises, then the fence opens
       to exactly S + 1, and the line drops when record S + 1 arrives.
     - ``test_irq_delivery_stalls``
     - passes
   * - DR-5
     - At L = 8 a 16-register save retires two stores a cycle, but the port takes one write
       a cycle. The fourteenth write reaches the buffer after its deadline and was flagged
       as a lead-bus fault.
     - high, false fault
     - A missing write holds verification. A lead-bus fault is raised only for a differing
       write, or after a timeout counted in cycles with room. The lead fence closes on
       shim occupancy.
     - ``test_store_burst_l8``
     - passes
   * - DR-6
     - With slow write responses the release queue fills and verified stores stay among the
       held entries. A rollback then discards them, although the shadow has applied them.
     - high, data loss
     - One circular store buffer with release, verified and tail pointers. A rollback cuts
       only at the verified pointer, and verified stores always drain.
     - ``test_rollback_sb_full_werr``
     - passes
   * - DR-7
     - The lead reads device register B, takes an interrupt, and its handler reads the
       read-to-clear status A. After a fault the event queue was emptied and the line, still
       high, was taken at the first boundary. The lead then read A where the log held B, the
       replay ended, A was reissued and B was later read twice.
     - high, device read twice
     - Events stay in the log until verified and are replayed to the lead at their numbers,
       with its live lines masked. An early end of the replay presents a dropped NMI again.
     - ``test_replay_irq_rtc``
     - passes
   * - DR-8
     - A read answered with an error retires as a load-access-fault trap, not as a load, so
       load entries were freed against the wrong records and one entry leaked per error.
     - high, wrong data, then a hang
     - A load-access-fault trap counts as a load-class record and frees one entry.
     - ``test_read_error_wrap``
     - passes
   * - DR-9
     - At L = 256, 128 store entries hold a store at every fourth commit only if an entry is
       free again by t + L. Bursts at the same average rate hold the write channel, and
       random placement exceeds 128 entries about half the time.
     - medium, acceptance figure at risk
     - The entry is free by t + L. Stalls are counted at the core, which has a post-commit
       queue of four. The acceptance test places a store at every fourth commit, and random
       and bursty placement are measured and reported.
     - ``test_throughput_l256``
     - passes
   * - DR-10
     - A 16-entry release queue cannot carry one store every two cycles. At a 32-cycle write
       round trip a released store lives at least 35 cycles, so 16 entries carry 0.46 stores
       a cycle.
     - high, acceptance figure missed
     - 32 more entries for verified stores, in one array of 160.
     - ``test_write_roundtrip_48``
     - passes
   * - DR-11
     - The load queue needed two writes (allocation and fill) and two reads (replay check and
       trailing read) a cycle, and a record was about 261 bits, wider than one macro.
     - medium, not buildable on 1R1W macros
     - Addresses of reads in flight are kept in flops, and each entry is written once at
       fill. The replay check has its own read path. Records are packed into 222 bits.
     - ``make synth`` (36 one-read one-write macros) and the assertion ``a_write_once``
       of the load-replication checker in every test
     - passes
   * - DR-12
     - A cell-monitor read with 150 cycles still to go at the fault makes the rollback last
       at least 181 cycles, because the halt waits for it.
     - high, rollback figure missed
     - The halt answers open reads at once. The late response fills its retained entry in
       the background.
     - ``test_rollback_slow_device``
     - passes
   * - DR-13
     - A cut-off 4 cycles before the deadline and a fence that reacts in 2 cycles leave a
       3-cycle window at L = 8, so records that are in time are flagged as timing faults.
     - medium, false fault at a legal setting
     - A bypass brings the cut-off to one cycle before the deadline, and the trailing fence
       reacts in one cycle.
     - ``test_l8_trailing_stalls``
     - passes
   * - DR-14
     - An ordinary read sent before a rollback took a merge snapshot that included a store
       the rollback then discarded. Its late response, merged with that store, answered the
       re-executed read.
     - high, silent corruption
     - Responses to ordinary reads sent before a rollback are discarded, and the replay
       reissues every ordinary read with a new merge.
     - ``test_late_read_after_rollback``
     - passes
   * - DR-15
     - During a replay the lead reaches a WFI that the faulty path never executed, so no
       event is logged for it. Its live lines are masked, and it sleeps for good.
     - high, hang
     - A lead WFI at a number without a logged event ends the replay and unmasks the lines.
       The end counts as a replay fault unless the WFI is the last record retired before
       the halt.
     - ``test_replay_wfi``
     - fails, known issue
   * - DR-16
     - A corrupted address on an ordinary load ended the replay, because every read was
       matched against the log. The side-effecting reads after it were then reissued.
     - high, device read twice
     - Only side-effecting reads are matched, in order, against the retained side-effecting
       reads. Ordinary reads are always reissued and never end the replay.
     - ``test_replay_addr_mismatch``
     - passes
   * - DR-17
     - The NMI-in-service state was not part of the checkpoint. After a rollback into an NMI
       handler a core can accept a nested NMI and overwrite mepc.
     - high, lost context
     - The checkpoint follows the bit from verified NMI trap and MRET records and loads it
       with the rest of the state.
     - ``test_nmi_in_service_rollback``
     - passes
   * - DR-18
     - The interconnect stalls writes, the store buffer fills with verified stores, and the
       lead's next write finds no room. The hold on its store does not count without room,
       so a divergence behind it is not flagged while the stall lasts.
     - high, detection figure missed
     - The lead fence closes while the free entries do not cover every retired store still
       to be written, plus 8. Every retired store's write then finds room, and a hold ends
       or times out.
     - ``test_write_stall_detection``
     - passes
   * - DR-19
     - At L = 256 with a store every two cycles and a 48-cycle write round trip about 154
       entries are in use, while 160 entries with the fence margin of 8 close the lead fence
       at 152. The lead stalls about 1% of cycles before the fence reaction adds more.
     - high, throughput figure at risk
     - The store buffer has 176 entries, which moves the limit to a write round trip of
       about 80 cycles.
     - ``test_write_roundtrip_48``
     - passes
   * - DR-20
     - A record behind a store whose write is late is evaluated only when the hold ends. A
       hold could last WR_TIMEOUT cycles, up to 16,383, so a divergence on that record could
       be flagged long after its deadline.
     - high, detection figure missed
     - The core contract bounds a conforming lead's write to four cycles after its store
       retires, so no hold occurs at a legal latency. WR_TIMEOUT is limited to 1 to 6 and a
       store's time-out counts from its deadline, so holds do not add up along a backlog
       and every divergence, one behind a late lead write included, shows by D + 8.
     - ``test_detect_latency``, ``unit_compare_s1`` (bound with holds)
     - passes
   * - DR-21
     - The lead takes NMI 1, a second NMI edge sets the latch while the handler runs, and a
       rollback replays NMI 1. Its trap record cleared the latch, so NMI 2 was lost. An
       early replay end that dropped NMI 1 merged it with the latched NMI 2.
     - high, lost interrupt
     - A delivered NMI trap never clears the latch during a replay, and a small pending
       count keeps a dropped NMI apart from a latched one.
     - ``unit_irq_sync`` NMI replay case
     - passes
   * - DR-22
     - Writes dropped during a halt were never captured, so the count of retired but
       unwritten stores grew by up to six per rollback and the lead fence finally stayed
       closed. A read answered locally in a resync halt counted as accepted without a
       retired record.
     - high, hang
     - Both counts restart at every flush, rollback and resync alike.
     - ``unit_store_buf``, ``unit_lead_path``
     - passes
   * - DR-23
     - A corrupted base pointer fills the retained log with 16 kept side-effecting reads. In
       the replay the correct read does not match, needs a free entry as a new read, and is
       never accepted, so the miss is never seen.
     - high, hang
     - Match or miss is decided on the presented read, before the free-entry check, and a
       miss drops the kept entries.
     - ``unit_lead_path`` full-log miss case
     - passes
   * - DR-24
     - With 300-cycle reads, two rollbacks in a row leave 16 orphaned reads in flight. A
       17th read without bookkeeping would take an orphan's response.
     - high, silent corruption
     - Every orphan keeps its in-flight entry until its response returns, and acceptance
       waits for a free entry.
     - ``unit_lead_path`` double-rollback case
     - passes
   * - DR-25
     - Delivery raised the line one cycle before it opened the fence to S + 1. At L = 8 a
       trailing core lagging by six cycles then retired the trap record after its cut-off.
     - medium, false timing fault
     - The line rises and the fence opens to S + 1 in the same cycle.
     - ``test_l8_trailing_stalls``, ``unit_irq_sync_lat8``
     - passes
   * - DR-26
     - The design counted the write timeout in cycles with store-buffer room and the
       specification in cycles in which the write channel could accept a write.
     - medium, false lead-bus fault
     - The specification counts cycles with a free store-buffer entry, as the design does,
       and the core contract keeps BREADY high.
     - ``unit_compare_hold``
     - passes
   * - DR-27
     - After a rollback the correct path may never read the retained device entry and never
       sleep, or it may sleep at an event with a line its mie does not enable. The replay
       then never ends and the lines stay masked.
     - medium, hang
     - The replay ends with a replay fault when the lead retires record E + 64 with entries
       or events left, or after 64 cycles held at an event.
     - ``unit_irq_sync`` progress case
     - passes
   * - DR-28
     - The read path added three cycles, not two, when the interconnect answered in the
       cycle after the address handshake.
     - low, documentation
     - The specification gives both figures. The interconnect port passes lead read data
       through when its buffer is empty.
     - ``unit_lead_path``
     - passes
   * - DR-29
     - A change from rollback to detect-only mode during a replay left the replay end rules
       undefined.
     - low, documentation
     - The end rules run in every mode, and a replay fault in detect-only mode sets the safe
       state.
     - ``unit_irq_sync``
     - passes
   * - DR-30
     - A replay that ended early at a lead WFI with no logged event left the lead fence
       closed at the next logged event for one or two cycles after the WFI, because the
       replay match sees a record one cycle after the commit port.
     - low, lead stall
     - The event hold also checks the records on the lead commit port. A WFI with no event
       at its number, or a record S + 1 that is not the logged event, drops the hold in
       that cycle, so the fence is open in the next one.
     - ``test_replay_wfi``
     - passes
   * - DR-31
     - During a replay the lead port held a side-effecting read that missed its retained
       entry for one cycle before it took the read as new, a wait that the specification
       does not allow.
     - low, lead stall
     - In the miss cycle the retained log drops its kept entries and gives the read the
       entry at the replay pointer, so the read is accepted at once as a new read.
     - ``test_replay_fault``, ``unit_lead_path``
     - passes
   * - DR-32
     - A trailing read with a wrong address was checked only when the answer buffer had
       room. With the trailing core holding RREADY low and four answers waiting, a later
       mismatching read was flagged only after RREADY rose, which can be later than
       8 cycles after its compare deadline.
     - high, late detection
     - The answer buffer has one slot per open trailing read, so every read is checked no
       later than 2 cycles after its AR handshake or its entry's fill, whatever RREADY does.
     - ``unit_lead_path`` (RREADY held low), top-level: ``test_load_addr_rready_low``
     - passes
   * - DR-33
     - In split mode the safe state answered locally a trailing write that had completed on
       the port but was not yet sent, and the specification did not say which trailing
       transfers still reach the interconnect.
     - medium, undefined behaviour
     - A read is forwarded when its AR handshake falls while ``halt_req`` is low, and a write
       when it completes before the cycle after ``safe_state`` rises. Forwarded transfers
       complete on the master and their responses reach the trailing core in order.
     - ``unit_lead_path`` (safe state in split mode), top-level:
       ``test_split_safe_state_inflight``
     - passes
   * - DR-34
     - An NMI handler executes WFI while a second NMI is pending. The NMI is masked in the
       handler, so the lead wakes without a trap and logs a wake event with no lines. The
       trailing core gets nothing at the delivery, sleeps past its cut-off, and correct
       firmware gives a timing fault, which in rollback mode repeats.
     - high, false fault
     - A wake event also records whether ``lead_nmi`` was high from the WFI to the next
       record, and step 2 of its delivery drives the NMI with the lines. The trailing core,
       in the same handler, wakes without a trap and takes the second NMI at the lead's
       NMI event.
     - ``test_nmi_handler_wfi_detect``, ``test_nmi_handler_wfi_rollback``,
       ``unit_irq_sync_nmi_wfi_detect``, ``unit_irq_sync_nmi_wfi_rollback``
     - passes
   * - DR-35
     - A lead that executes WFI in a loop with a line pending (enabled in mie, with
       mstatus.MIE clear) logs one wake event per WFI. The lines stay unmasked after the log
       holds 6 entries, because a lead that has seen a line after its WFI is not masked
       until its next record. The log fills, and the next wake event is dropped, so the
       trailing core sleeps at its WFI past its cut-off.
     - high, false fault
     - The lines stay unmasked for such a lead so that none drops between its wake and its
       next record, and while the log is nearly full the lead fence holds it at its last
       record instead, so each WFI window adds its one entry only when there is room.
     - ``unit_irq_sync_wfi_chain``, formal event-log check, ``log`` task (its lead obeys
       the lead fence)
     - passes (formal check bounded at depth 24)
   * - DR-36
     - An NMI handler idles in a two-record loop (WFI, then a jump back) while a second NMI
       is pending, or any loop does so with a line pending and mstatus.MIE clear. Each WFI
       wakes at once and the lead logs one event a cycle. The trailing core needs two cycles
       for each such event (S after the previous delivery, then S + 1), so a trailing core
       lagging by L - 2 falls one cycle further behind at every event and misses its
       cut-off at the second one at L = 8.
     - high, false fault
     - The lead fence closes at ``lead_last`` for the cycle after a lead record that logs an
       event, so event records are at least two cycles apart and the lag stays constant, at
       one stall cycle per interrupt or wake. The specification gives it as the fourth limit
       of the lead fence and in the cut-off paragraph, the reference model requires it, and
       assertion ``a_event_hold`` checks it in the unit.
     - ``unit_irq_sync_wfi_pairs_l8``, ``unit_irq_sync_lag8_late``, ``test_wfi_loop_l8``
       (jump, load and line loops, in detect-only and rollback modes)
     - passes
   * - DR-37
     - The plan applied the hold for a sleeping lead with a nearly full log without a replay
       exception. A replaying lead woken late by a delivered wake event would then be held
       at S forever, because the oldest entry could not leave.
     - high, hang
     - The hold applies only outside a replay, where entries are appended. During a replay
       the lines are masked and the delivered lines and NMI do not enter the rule. The
       specification says so in its fence list.
     - ``unit_irq_sync_nmi_wfi_rollback``, assertion ``a_full_hold_outside_replay``
     - passes
   * - DR-38
     - When record S + 1 of a wake event with the NMI is an MRET, only the fence at exactly
       S + 1 keeps the trailing core from taking the NMI at S + 2. An NMI that fell later
       than the fence opened would be taken by the trailing core and not by the lead.
     - low, documentation
     - The specification states that the lines and the NMI fall no later than the fence
       passes S + 1, and an assertion checks that nothing is driven outside the open step.
     - ``unit_irq_sync_nmi_mret_detect``, ``unit_irq_sync_nmi_mret_rollback``, assertion
       ``a_trail_quiet_in_hold``
     - passes
   * - DR-39
     - A side-effecting read misses its retained entry in a replay while an event still waits
       for the lead. The load replicator reports the miss from a register, and the event hold
       lasts until the end of the replay reaches the interrupt synchronizer, so the lead
       fence stayed closed two cycles longer than after any other early end.
     - low, lost cycles
     - In the cycle of the registered miss the sequencer opens a lead fence that the event
       alone closed, behind its register, and ignores the event hold, so the fence is open in
       the cycle after the read. The specification states that the read is matched in the
       first cycle it is presented and that the fence is open from the next cycle.
     - ``unit_irq_replay_read_miss``, top-level: ``test_replay_read_miss``, assertions
       ``a_fence_open_at_miss`` and ``a_fence_open_after_miss``
     - passes
   * - DR-40
     - A lead read accepted in the cycle before a rollback halt was taken by the mux in that
       cycle, answered locally in the halt and still sent on the master two cycles into it.
       A read waiting in the mux's skid register, or presented to the mux and not yet taken,
       could also go out at any time after the halt. The retained log marked a side-effecting
       read sent when it was presented, so the device still saw it once, but the reads that
       reached the interconnect after a halt could not be told from the ports.
     - high, late device read
     - No lead read is sent from the cycle ``halt_req`` rises. The lead port presents nothing
       from the cycle before the halt and withdraws a read the mux has not taken, the mux
       takes a lead read only when its AR output register frees in that cycle, and a
       retained entry is marked sent when the mux takes its read. The specification defines
       a send and states the rule under Lead reads.
     - ``test_read_at_halt_l8``, ``test_read_at_halt_l256``, ``test_replay_wfi_s3``,
       ``unit_lead_path_s1``, ``unit_lead_path_s2``, assertions ``a_rd_halt``,
       ``a_se_sent_taken`` and ``a_ar_lead_next``
     - passes
   * - DR-41
     - A side-effecting read to a slow device is kept unfilled by a rollback, and the replay
       ends early (a miss or record E + 64) while its response is still to come. Had the
       dropped entry been given to a new read, the late response would have filled it, and
       both cores would have taken the first read's data for the second address without a
       fault.
     - high, silent corruption
     - None needed in the RTL. A dropped entry with a response due is held as an orphan and
       taken again only after the response returns, which is then discarded, and entries are
       reused in order. The specification now states this under Replay, and the lead-port
       checker tracks every entry from the take of its read to its response.
     - ``test_replay_owed_read``, ``unit_lead_path_s1``, ``unit_lead_path_s2``, assertion
       ``a_se_alloc_owed``
     - passes
   * - DR-42
     - Once a send means the first cycle on the master, a read accepted while the previous
       lead read waits for ARREADY cannot be sent in the cycle after its acceptance, because
       the master offers one AR at a time. A checker written from the old bound flags it,
       and the halt rule named only reads accepted in the cycle before the halt as withheld.
     - medium, false check failure
     - The bound is the later of the cycle after acceptance and the cycle after the previous
       lead read's AR handshake. In split mode a trailing read can go first. Every read not
       sent by the cycle before the halt is withheld, whatever it waited for.
     - ``test_read_path_timing`` (ARREADY low most of the time, sends and answers checked
       to the cycle), ``test_read_at_halt_l8``, ``test_read_at_halt_l256``
     - passes
   * - DR-43
     - At a second rollback, the retained cut "at the first entry whose read was never sent"
       could be read against the replayed read, which a match answers from the entry and
       never sends. The entry would then be cut and its device read sent again.
     - low, documentation
     - The cut counts the device read of the entry, with sends before earlier halts. The RTL
       marks an entry sent once, when the mux takes its first read, and a replay match does
       not clear the mark.
     - ``unit_lead_path_s1``, ``unit_lead_path_s2``
     - passes
   * - DR-44
     - The new read text called every read sent before the halt an orphan, although one
       answered earlier is not, and gave acceptance as the start of the merge snapshot,
       which begins when the master takes the read.
     - low, documentation
     - An orphan is a sent read still open at the halt, and the latency paragraph names the
       cycle before the send.
     - ``unit_lead_path_s1``
     - passes
   * - DR-45
     - A core that presents a side-effecting load for a record 64 or more past its last
       retirement would have that read kept at a rollback. The replay would end at E + 64
       before reaching it, drop the entry and reissue the read, so the device would see it
       twice.
     - medium, device read twice
     - The core rules bound a load's record to at most 32 past the core's last retired
       record, so every kept read is matched before E + 64. Both core models keep to it,
       with at most 8 loads read ahead.
     - core-model monitor check of the bound in every top-level test,
       ``test_open_reads_l8``, ``test_open_reads_l256``
     - passes
   * - DR-46
     - The cut-off paragraph gave the trailing core the L - 2 cycles of slack of normal
       operation at an event too, but then required it to retire S no more than L - 2 cycles
       after the lead. S + 1 takes a trailing cycle of its own, so a trailing core that
       retires S, or S + 1, at its own cut-off makes the next record late by one cycle when
       the lead retired the two in one cycle.
     - medium, documentation
     - The specification gives the slack at S as L - 3 cycles, once, with its reason.
     - ``unit_irq_sync_lag8_late`` (every record at lag L - 1, where exactly the predicted
       records are one cycle late), ``unit_irq_sync_lag8`` (lag L - 2, no record late)
     - passes
   * - DR-47
     - Load-address faults in consecutive cycles, from a run of trailing loads after a
       corrupted base register, made the fault manager request a rollback in two cycles in a
       row. The recovery sequencer shows busy only in the cycle after a request, so the
       second request saw it low. The sequencer ignored the second one, but the fault
       manager's checker failed and a request while the cores were still halted could be
       repeated. The text also left open whether a load-address fault raised after
       ``halt_req`` rose, for a read checked before it, is counted.
     - medium, rollback request
     - A request sets a flag that holds off the next one until the sequencer shows busy or
       the safe state is set. The specification says that a rollback is under way from
       the cycle after its fault, that a load-address fault counts when it is raised before
       ``halt_req`` rises, and that a load-address fault's rollback figures count from that
       raise.
     - ``test_open_reads_fault_l8``, ``test_open_reads_fault_l256``, fault-manager proof
       (``p_rollback_pulse``, ``p_rollback_once``)
     - passes
   * - DR-resync-1
     - A transient fault that reaches the fault manager in the last cycle of a resync drain
       gives its rollback request in the first cycle of the resync halt, when the sequencer
       already shows busy. The sequencer ignored it there, so the resync completed as if
       nothing had happened. The fault was counted in its bucket and recorded as the first
       fault, but neither rolled back nor counted in STAT_ROLLBACK. At the top level a wrong
       trailing read cannot be checked that late, because the drain ends only once the
       trailing core has retired up to ``lead_last`` and every load-queue entry has been
       served, so a later wrong read waits for an entry that no lead read fills.
     - medium, missed recovery
     - A rollback request in the first cycle of a resync halt turns that halt into the
       rollback's halt, with discard from the next cycle and the rollback time counted from
       the fault. The resync request stays pending and runs after the replay. The fault
       manager checker now allows a request in the cycle busy rises, and the recovery
       checker asserts that such a request turns the halt into a rollback.
     - ``unit_recovery_drain_fault`` (load-address fault in the last drain cycle, shown by
       ``halt_next`` high with ``drain``), ``unit_recovery_drain_fault_early``, recovery
       proof (``p_rollback_taken``), fault-manager proof (``p_rollback_not_after_busy``)
     - passes
   * - DR-resync-2
     - In a split-mode resync the halt started while the trailing core still had a
       forwarded read open. A read to a device slower than about 64 cycles kept the
       trailing core from halting and raised a halt timeout, which is permanent and set the
       safe state on a legal mode change.
     - high, safe state without a fault
     - In split mode the drain also waits until no trailing read is presented and every
       forwarded read has had its last beat taken (``fwd_open`` from the load replicator).
       The halt then starts with no forwarded read open and is timed as before. The model
       checks that no forwarded read is open when a split-mode resync halt rises.
       ``test_split_safe_state_reads`` now expects its slow reads to finish before the halt
       and none to be open at the safe state.
     - ``test_split_resync_slow_read`` (a 200-cycle trailing read sent in the cycle before
       the CTRL write), ``test_split_safe_state_reads``, recovery proof
       (``p_split_halt_no_read``)
     - passes
   * - DR-resync-3
     - The core contract did not bound how long a core may hold RREADY low during a halt.
       Each refused beat delays ``halted`` by a cycle, and a test whose cores refused beats
       for 60 cycles of a halt measured an 89-cycle rollback. A longer hold raises a halt
       timeout.
     - medium, documentation and rollback time
     - The contract allows at most 32 cycles of a halt with RVALID high and RREADY low. The
       rollback budget gives H <= 16 + 32 = 48 and a rollback of at most 75 cycles. The core
       monitor flags a 33rd refused beat, and the core models keep the bound.
     - ``test_rollback_rready_bound`` (both cores refuse 32 beats, 65 cycles measured),
       recovery proof task ``prove_rready`` (75 cycles with cores halted within 48 cycles),
       core monitor check in every test
     - passes
   * - DR-irqsplit-1
     - One lead cycle can log two events, a wake event in slot 0 and an IRQ trap in slot 1.
       The cut-off argument counted one event per lead cycle, and a loop that logs such a
       pair in every iteration (a WFI with the interrupts disabled, then an enable, under a
       line that stays high) had not been tested at L = 8.
     - low, untested corner
     - No design change was needed. The WFI retires in a lead cycle before the pair and
       the event hold takes the cycle after it, so the lead spends three cycles per pair, as
       many as the trailing core needs. A trailing core at L - 3 retires the trap record
       L - 2 cycles after the lead. The specification now says why the pair keeps the slack.
     - ``test_wake_trap_pairs_l8_detect``, ``test_wake_trap_pairs_l8_rollback`` (64 pairs,
       trailing core at L - 3, both legs)
     - passes
   * - DR-irqsplit-2
     - ``hlsc_irq_sync`` held 669 lines of logic, above the limit of about 600 for one
       unit.
     - low, maintainability
     - The event log and its replay match moved to ``hlsc_irq_log`` (371 lines), which the
       synchronizer (382 lines) instantiates and reaches through ``hlsc_evt_if``. The
       overflow and match-window assertions moved to ``hlsc_irq_log_chk``, and the mutant
       rows of the log follow their statements.
     - every ``unit_irq_sync`` and ``unit_irq_replay`` test, the interrupt, NMI, WFI, replay
       and event top-level tests, formal tasks of ``irq_sync`` and ``irq_replay``, mutants
       M02 to M04 and M22 to M24
     - passes
   * - DR-arready-1
     - The trailing ARREADY was formed in the cycle from the mux's split-mode grant, which
       depends on the lead port's read presentation. Whole-design synthesis found its worst
       path there, from ``s_lead_araddr`` through the lead port, the load replicator and the
       mux to ``s_trail_arready`` (+117.1 ps), and by its layout estimate the path from
       ``lead_cmt_valid`` through the recovery sequencer to the same output kept 7.5 ps over
       some 18 levels. A core-facing ready that depends on another port's inputs through
       that much logic would not close in a chip, and the unit-by-unit layout does not time
       it.
     - medium, timing
     - The trailing AR channel enters a two-entry skid stage in the load replicator that
       passes a read straight through while empty, so no read takes a cycle longer. ARREADY
       comes from registers: the stage is not full, fewer than 8 reads are open at the port,
       and a halt does not hold the port while a forwarded read is open. Each read carries the
       halt flag of its handshake, which keeps the split-mode forwarding rule. The port limit
       equals the load queue's, so the stage stays empty in lockstep and every lockstep
       timing rule holds as before. The specification states the ARREADY rule, the model
       checks it, and the checker of the load replicator checks the stage's order, payload,
       halt flag, hold and ready.
     - ``test_trail_read_stream`` (back-to-back trailing reads with RREADY high and
       toggling in lockstep, and in split mode), the top-level read, load, split and
       resync tests, ``unit_lead_path_s1``, ``unit_lead_path_s2``, ``make synth``
       (``port_paths.txt``)
     - passes
   * - DR-arready-2
     - Two more port-to-port paths crossed units, both into ``s_lead_arready``. The
       retained log chose the room of a side-effecting read from the lead port's replay
       miss and from a response of the same cycle, so ``s_lead_araddr`` ran through the load
       replicator back to the lead port (+336.3 ps), and ``m_axi_rvalid`` and ``m_axi_rid``
       ran through the mux, the lead port and the load replicator (+332.6 ps).
     - low, timing
     - The log offers its ordinary room alone, and the lead port takes the filled flag of the
       entry at the replay pointer as the room of a read that misses. A response in the
       cycle of the miss is used one cycle later. The remaining port-to-port paths are listed
       with their reasons in the synthesis notes.
     - ``test_replay_read_miss``, ``unit_lead_path_s1``, ``unit_lead_path_s2``, retained-log
       proof, ``make synth`` (``port_paths.txt``)
     - passes
   * - DR-resync2-1
     - A split-mode resync drain waited for the trailing core's forwarded reads but not for
       its writes. A trailing store whose write went to a device that answers more than
       about 64 cycles after the halt request kept the trailing core from halting, and the
       halt timeout set the safe state on a legal mode change. With seed 101 the CTRL write
       in cycle 27534 was followed by the halt request in 27539 with six trailing writes
       unanswered, and by the timeout in 27603.
     - high, safe state without a fault
     - In split mode the drain also waits until no trailing write is open, from the first
       cycle its AW or W is presented up to its B handshake, shown as ``fwd_write_open`` by
       the trailing write side (presented AW or W, the capture queues, ``fwd_cnt_q`` and
       the local answers). The trailing fence and the core contract's write rule leave no
       retired store unwritten at the halt. The recovery checker asserts that no trailing
       write is open as a split-mode resync halt starts, the load replicator checker
       compares ``fwd_write_open`` with a count taken from the trailing handshakes, and the
       model checks the rise. ``test_split_safe_state_inflight`` and its two variants now
       keep the trailing core's last writes back until the halt has started, because a core
       that keeps the contract no longer has a write open at the safe state.
     - ``test_split_resync_slow_write`` (a trailing write answered 200 cycles late is in
       flight at the CTRL write, and the halt request follows its response by one cycle),
       ``test_split_safe_state_inflight``, ``test_split_safe_state_hold_w``, recovery proof
       (``p_split_halt_no_write``)
     - passes
   * - DR-sweepci-1
     - Three top-level tests failed in the seed sweep because their random stimulus did not
       reach the corner they check. ``test_l8_trailing_stalls`` at seed 103 lagged at most
       4 cycles against the 5 it asks for. ``test_open_reads_l256`` and
       ``test_open_reads_fault_l256`` at seed 105 had at most 7 trailing reads open against
       a run of 8. The trailing fence admits a trailing read only once the lead has retired
       its load, so a whole run is open only when the trailing core starts it a run behind
       the lead.
     - low, test stimulus
     - ``test_l8_trailing_stalls`` paces the trailing core at a lag of 5 cycles, with its
       own stalls off, when 1,500 lead records after the resync have gone by without that
       lag, until the model has compared a record at it. The open-read tests at L = 256
       hold the trailing core at the first load of a round, before a stretch of RREADY low,
       until the lead has retired the round's loads, and do so until the trailing core has
       had a whole run open. Each hold has a watchdog of 400 cycles. The checks are
       unchanged.
     - the three tests at seeds 101 to 105 in ``make sweep``
     - passes
   * - DR-sweepci-2
     - ``make ci`` took 44 minutes on 8 cores, against the aim of half an hour. The proofs
       ran first, then the regression, the mutants and coverage one after another. Coverage
       built and ran the Verilator leg of the regression a second time, a mutant's baseline
       had to pass before its rows started, the top testbench's lint ran once for every
       unmodified copy, and the runs of each step went in list order.
     - low, CI time
     - Every step of ``make ci`` runs under one make with ``JOBS`` jobs and shares its
       jobserver, and coverage follows the regression. The regression builds its Verilator
       leg with coverage and coverage merges those runs. Runs, proof tasks and mutant rows
       start longest first, mutant rows run beside their baseline, and unmodified copies of
       one testbench are linted once. The checks, test legs and pass and fail rules are
       unchanged.
     - the 17 unit and core-model tests of the compare, record FIFO, RAM, lead-path and
       store-buffer benches and the core models, regression and coverage at two jobs: 629 s
       before and 388 s after, with the same 32 legs passed and the same coverage figures
     - measured on a subset, no full ``make ci`` run
   * - DR-haltwake-1
     - A lead at WFI E wakes, presents the side-effecting read of E + 1 and a rollback halt
       comes before E + 1 retires. No event is logged at E, and in the replay the lead sleeps
       at E with masked lines while the retained entry keeps the replay from ending. Ending
       it at E instead would send the device read a second time.
     - high, hang
     - A rollback flush logs a wake event at E when the lead's last record is WFI E and
       ``s_lead_arvalid`` was high since that WFI record. The replay wakes the lead at E,
       the retained entry answers the read, and the trailing core gets the same event.
     - ``unit_irq_replay_halt_wake`` (halt swept across the wake, both simulators),
       ``test_wake_review_r4`` (both simulators)
     - passes
   * - DR-haltwake-2
     - With MIE clear the lead presents the load after WFI E in the cycle before the WFI
       retires, and the halt comes before the load retires. A flush rule that counts only
       reads from the WFI's cycle on logs nothing, and the replay hangs as in DR-haltwake-1.
     - high, hang
     - The core contract forbids presenting a read of a record after a WFI before the cycle
       in which that WFI retires, and the flush counts a read of that cycle (DR-pace-1). The
       core monitor checks the rule.
     - the core monitor checks the rule for both cores in every top-level test
     - passes
   * - DR-haltwake-3
     - The read that takes the last retained entry after E ends the replay while the wake
       event at E is still to be passed. The trailing core, asleep at E, never gets it and
       misses the cut-off of E + 1. The end table had no row for an end at E + 1.
     - high, false timing fault
     - A logged event counts as left until its record S + 1 has appeared on the lead port.
       The retained-entry row applies only with no event left, and a row gives the end at
       record E + 1 of the flush event.
     - ``unit_irq_replay_halt_wake`` (both cores pass E + 1 in every round, and
       STATUS.REPLAY falls 4 cycles after record E + 1)
     - passes
   * - DR-haltwake-4
     - A second rollback in a replay, with the lead woken at WFI 300 by its logged event and
       its read presented, would append a second event at 300. The replay then stops at the
       second entry, below ``lead_last``, and the idle rule counts a replay fault. With 7
       entries kept the append is an 8th.
     - high, false replay fault
     - The flush appends only when the log holds no event at E, which is the case exactly
       when the log's walk no longer follows the replay. A checker confirms that no kept
       entry has the WFI's number at the append.
     - ``a_halt_wake_once``, ``a_log_bound`` in every run of the replay benches
     - passes
   * - DR-haltwake-5
     - In its NMI handler with MIE set the lead wakes on a second NMI and presents a load,
       and line 2 rises afterwards. The wake event ORed line 2 up to the record after the
       WFI, so in step 2 the lead (and the trailing core) took an IRQ trap where the lead had
       retired the load.
     - high, device read seen twice, false fault
     - The lines and NMI of a wake event are those seen up to the first cycle after the WFI
       record in which ``s_lead_arvalid`` is high, or up to the record after the WFI, for
       the flush event too.
     - ``unit_irq_replay_halt_wake`` (line 1 rises once the read is presented and must
       reach neither core through an event)
     - passes
   * - DR-haltwake-6
     - A load after WFI E answered with SLVERR retires a trap with laf set at E + 1, which is
       the logged path, but the early-end rule read literally ended the replay at any trap
       at S + 1 of a wake event.
     - medium, wording
     - The rule names an IRQ or NMI trap at S + 1 of a wake event.
     - specification wording, the design already kept a laf trap on the path
     - passes
   * - DR-haltwake-7
     - The delivery formula had no e for the flush event, whose record E + 1 never retired
       before the halt, and the text said the lead re-executes WFI E, which it does not when
       E was verified before the halt.
     - low, wording
     - e is the cycle in which the replaying lead retires E + 1 for the first time. A lead
       resuming at E + 1 is held there until step 2.
     - specification wording
     - passes
   * - DR-haltwake-8
     - After WFI 1 the lead retires WFI 2 and WFI 3 in one cycle, which logs two wake events,
       and presents a read in that same cycle. At 5 entries before that cycle the log then
       holds 7, and the flush event makes it 8, above the bound of 7.
     - high, log bound
     - The read may come in the cycle of WFI 3, because the replay must count it (DR-pace-1).
       The flush event can then take the 8th entry, which the log has, and nothing is
       appended after it before the replay ends. The bound is 7 entries, and 8 after the
       wake event of a rollback flush.
     - irq_replay proof task ``replay_log`` (``p_occupancy`` at 4 of 4 entries,
       ``p_no_overflow``), checker ``a_log_bound``
     - passes
   * - DR-review-1
     - A split-mode resync could wait for ever without a fault. The trailing fence closes at
       ``trail_last`` from the cycle after ``s_lead_arready`` falls, so a trailing read
       accepted just before can belong to a record that the fence no longer admits. The core
       contract asked for RREADY only in a halt, so a core that takes load data only when it
       can retire the load kept RREADY low, the read never closed, and the drain, which has
       no timer, kept the lead fenced. With the new rule taken out of the core models,
       ``test_split_resync_fenced_reads`` saw no halt request 5,000 cycles after the CTRL
       write and no fault.
     - medium, hang without a fault
     - The core contract now asks a core whose fence admits none of its next records to hold
       RREADY low in at most 16 consecutive cycles with RVALID high, outside a halt. The
       core monitor checks the rule in every test and the core models keep it. The resync
       section says why the drain ends. The RTL is unchanged.
     - ``test_split_resync_fenced_reads`` (8 trailing reads open as the fence closes, each
       beat refused for 16 fenced cycles, halt request 140 cycles after the CTRL write), core
       monitor check in every test
     - passes
   * - DR-review-2
     - The rollback figure of 75 cycles could not be derived from the specification. The
       core contract bounded retirement (16 cycles) and refused beats (32) but not the rise
       of ``halted``, so a core idle from h + 10 that raised ``halted`` at h + 62 kept every
       rule and gave 89 cycles. The rollback table let the halt requests rise at D + 3
       (76 cycles), and still showed 20 and 63 cycles for the halt and totals of 45 and 90,
       while the design notes used 16 + R and 75.
     - medium, documentation and rollback time
     - The contract asks for ``halted`` by h + 16 + R, with R the halt cycles with a refused
       beat. The rollback table alone gives the figures: 2 cycles to the halt requests, H of
       at most 16 + R, 3 to the first load cycle, 21 load cycles and 1 to both cores running,
       27 + H and at most 75 in all, 90 at the halt timeout. No rollback fault reaches the
       fault manager before the cycle after ``halt_req`` falls, when ``halted`` is already
       low, so the decide step is 2 in every rollback, and the recovery proof now proves 2.
       The core monitor times the halt, and the core models start no store or read late in
       a halt lag that could not finish in time. The core self-test answers halts from its
       own memory and does not time them.
     - ``test_rollback_rready_bound`` (both cores halted 37 cycles after the request,
       ``halt_req`` high for 61 of the 72 cycles allowed, 65 cycles from the trailing AR
       handshake to the fall), recovery proof tasks ``prove`` and ``prove_rready``, core
       monitor check in every test
     - passes
   * - DR-review-3
     - The register bits after a resync halt was taken over by a rollback were not
       specified. STATUS.ROLLBACK counted from the rise of ``halt_req`` for a rollback, but
       that rise was the resync's, and in the first halt cycle STATUS still showed RESYNC.
       Which IRQ_STATUS bit the fall sets, whether STAT_ROLLBACK counts it and what
       CTRL.RESYNC reads were open, and the design notes said that the sequencer clears
       ``resync_q``, which reads as dropping the request.
     - low, register behaviour
     - From the cycle after the last drain cycle the registers show the rollback: STATUS has
       ROLLBACK high and RESYNC low, the fall sets IRQ_STATUS.ROLLBACK alone and counts in
       STAT_ROLLBACK and STAT_RBTIME, CTRL.RESYNC stays 1, and the resync runs after the
       replay with the pending mode and latency. The sequencer feeds the rollback request
       into ``rb_active`` and ``rs_active`` in the same cycle, and its flag is now
       ``resync_run_q``. The recovery checker and the recovery proof assert the status at a
       takeover.
     - ``unit_recovery_drain_fault``, ``unit_recovery_drain_fault_early`` (the bench now holds
       the register file and reads STATUS over APB from the first halt cycle to the fall,
       then IRQ_STATUS, CTRL, STAT_ROLLBACK and STAT_RBTIME, and again after the resync),
       recovery proof (``p_takeover_status``)
     - passes
   * - DR-review-4
     - The argument that a wake-and-trap pair keeps the trailing slack assumed a lag of at
       most L - 3 at S, one cycle less than the slack at S allows, and the pair tests ran at
       L - 3. The case in which the trap record meets its cut-off in its last cycle was
       neither argued nor tested. At L = 8 a lead that retires the WFI in cycle 100 and the
       pair in 101 (cut-off 108) lets the trailing core retire the WFI in 106, S + 1 in 107
       and the trap in 108.
     - low, untested corner
     - No design change was needed. The specification and the design notes give the
       argument at L - 2 with this example. The pair tests pace the trailing core at L - 2
       and expect a largest lag of exactly L - 1.
     - ``test_wake_trap_pairs_l8_detect``, ``test_wake_trap_pairs_l8_rollback`` (64 pairs,
       largest lag 7 at L = 8, both legs)
     - passes
   * - DR-review-5
     - The specification did not say that the lead's lines and NMI are masked while
       ``halt_req`` is high, although the design masks them. A model built from the
       specification expects ``lead_irq`` to follow a line held high through a 48-cycle
       rollback halt within 4 cycles, where the design drives 0. The reference model did not
       check the lines in a halt.
     - low, documentation
     - The lead presentation lists the halt among the masks, in lockstep, from the cycle
       after ``halt_req`` rises to the cycle in which it falls. The model checks that
       ``lead_irq`` and ``lead_nmi`` are low in every lockstep halt cycle after the rise.
     - ``test_rollback_rready_bound`` (line 0 held high through the halt with mie clear),
       every top-level test with a lockstep halt
     - passes
   * - DR-cutoff-1
     - A trailing record after a wake event whose next record is a load missed its cut-off
       at L = 8 to 12, even for a trailing core two records a cycle fast and never more than
       one cycle behind. The fence admitted only S + 1 until S + 1 appeared on the trailing
       port, and the load replicator answers a trailing read in the third cycle after its
       handshake at the earliest, so at L = 8 a lead that retired S + 1 in cycle 135 and
       S + 2 after its hold in 137 let the trailing core read S + 2 only in 142 and retire it
       in 146, after its cut-off 144. The cut-off paragraph counted the latency of neither
       read.
     - high, false faults and the safe state at legal latencies
     - Step 3 of a trailing delivery also starts in the cycle after a trailing read is
       accepted in step 2. The fence admits only S + 1 then, and the core contract makes the
       core retire that load before any interrupt. The load replicator shows the handshake
       on ``hlsc_trail_rd_if``. The cut-off paragraph gives a load-class record L - 6 cycles
       of slack for its read and states what a trailing core must do to meet every cut-off.
     - ``test_wake_load_cutoff_l8``, ``test_wake_cutoff_random_l8_*`` to ``_l16_*`` (both
       modes), ``unit_irq_sync_reads8``, ``unit_irq_sync_reads_fast`` (both simulators),
       checker ``a_trail_advance_at_s_plus_1``, proof property ``p_read_delivers``
     - passes
   * - DR-cutoff-2
     - Ending the step at the read was not enough for a lead that logs wake events in quick
       succession. A trailing core needs five cycles for an event whose record S + 1 is
       load-class (the read in d, its answer in d + 3, S + 1 retired in d + 4), and the lead
       fence held the lead for one cycle after it. A WFI loop that wakes at once and loads a
       status word after each WFI costs the lead two cycles per iteration, so the trailing
       core fell three cycles further behind at every iteration, until the event log held
       the lead back at six entries. At L = 8 it missed a cut-off within three iterations.
     - high, false faults
     - The lead fence holds the lead for five cycles after every record that logs an event
       (see DR-cutoff-4). Each interrupt and wake-up now costs the lead up to five cycles
       instead of one, which only a lead that takes events back to back notices.
     - checker ``a_event_hold_lasts``, ``unit_irq_sync_reads_fast`` (both simulators),
       ``test_wake_cutoff_random_l8_*`` to ``_l16_*``
     - passes
   * - DR-cutoff-3
     - The cut-off paragraph said that a trailing core that retires S within L - 2 cycles and
       takes the event at once retires S + 1 and the records after it by their cut-offs. The
       fence admits the records after S + 1 only from d + 1, so a load after a non-load wake
       record in the same lead cycle needs S by e + L - 7. At L = 8 a lead that retires the
       WFI in 209 and the ADDI and a read-ahead load in 210 let a trailing core that retired
       the WFI in 215 read the load in 217 and retire it in 221, after its cut-off 217. An IRQ
       trap whose handler starts with a load failed the same way.
     - medium, stated bound wrong
     - The cut-off paragraph gives a plain per-record bound (a load-class record's read by
       P + L - 5) and, for an event, the cycle by which S must be retired for each case of the
       lead cycle of S + 1, from e + L - 2 to e + L - 7. The five-cycle hold keeps the
       handler's load out of the lead cycle of the trap.
     - ``test_wake_review_r1`` (trailing core paced L - 2 behind),
       ``test_wake_cutoff_random_l8_paced_rollback`` and the other paced runs,
       ``unit_irq_sync_reads8``, ``unit_irq_sync_reads_fast`` (both simulators)
     - passes
   * - DR-cutoff-4
     - The claim that the slack does not shrink from one event to the next failed across event
       kinds. At L = 8 with WFI 0x40, ADDI 0x41 and WFI 0x42 followed by a load 0x43 two cycles
       later, a trailing core at the limit of the first (non-load) event retired 0x42 in 207,
       got step 2 of the second event in 208 and read 0x43 past its bound, so 0x43 missed its
       cut-off 209. The one-cycle hold after the first event could not make up the four
       extra cycles of a load-class S + 1.
     - medium, stated rule wrong
     - The lead fence holds the lead for five cycles after every record that logs an event,
       the most the trailing core needs for one event. A trailing core at the bound of one
       event, and otherwise as fast as the fence allows, is then within the bound of the
       next. In the case above the load comes in 206 at the earliest, with cut-off 213.
     - ``test_wake_review_r2`` (trailing core paced L - 3 behind), checker
       ``a_event_hold_lasts``, ``unit_irq_sync_lag8``, ``unit_irq_sync_lag8_late``,
       ``unit_irq_sync_wfi_pairs_l8``, ``test_wake_trap_pairs_l8_*``
     - passes
   * - DR-cutoff-5
     - The first pattern outside the bounds, more than m + L - 6 load-class records in m
       cycles, did not cover a burst after an event. At L = 8 a lead that logged a wake in
       300 (ADDI and a load), was held in 301 and retired four loads in 302 and 303 left the
       fastest trailing core reading the last of them in 307, after its bound 306.
     - medium, stated exception wrong
     - With the five-cycle hold the lead retires nothing for five cycles after the event
       record, so a window that starts at an event never holds more than the rule allows, and
       the rule needs no exception.
     - ``test_wake_review_r3`` (fastest trailing core), ``unit_irq_sync_reads_fast`` (both
       simulators), ``test_wake_cutoff_random_l8_*``
     - passes
   * - DR-cutoff-6
     - A replaying lead was not held after an event, and a side-effecting read answered from
       its retained entry lets it take a wake event with a load-class S + 1 every three
       cycles, against the trailing core's five. At L = 8 a WFI loop with a device read after
       each WFI left two such events for the replay after a rollback, the second missed its
       cut-off, and every later rollback could repeat the fault until the timing source went
       permanent and set the safe state. The text gave no answer latency for a retained read.
     - high, false faults on a legal run, possible safe state
     - A replaying lead is held for five cycles after every record S + 1 it retires on the
       logged path, as outside a replay. The hold does not reach past the end of the logged
       path, so an early end still opens the lead fence as before. The Replay section gives the
       answer of a retained read, in the second cycle after its AR handshake at the earliest.
     - ``unit_irq_replay_*``, ``unit_irq_sync_rollback``, ``unit_irq_sync_reads8`` (both
       simulators), checker ``a_evt_hold_at_event``. ``test_wake_review_r4`` does not reach
       the case, because its fault leaves no event in the log and its replay has only the
       wake event logged at the flush.
     - passes at the unit level
   * - DR-cutoff-7
     - The replay ended early when "the lead traps at S + 1 of a wake event". Read literally, an
       exception at S + 1 after a WFI (a load access fault or ECALL) would end the replay and
       drop the event, and the trailing core would sleep at its WFI past its cut-off. The
       design ends it only for an IRQ or NMI trap.
     - low, documentation
     - The Replay section says the lead takes an IRQ or NMI trap at S + 1 of a wake event.
     - none, wording only
     - fixed
   * - DR-cutoff-8
     - The design notes still said that a wake-and-trap pair takes the trailing core three
       cycles and that a trailing core at L - 2 retires the trap on time. With a load-class
       S + 1 the trailing core needs seven cycles, and S must retire by e + L - 7.
     - low, documentation
     - The design notes give both pair cases and refer to the bounds of the specification.
     - none, documentation only
     - fixed
   * - DR-cutoff-9
     - A trailing core retires a WFI no earlier than five cycles after the lead retired the
       last load before it. A lead that reads past its WFI can log a wake event with a
       load-class S + 1 one cycle after that load and WFI (a load, the WFI and a load in two
       consecutive lead cycles), and no trailing core can then retire the WFI by its bound at
       L = 8 to 10.
     - low, documented limit
     - The pace limit of the lead fence (DR-pace-2) follows the trailing core's reads of the
       loads before the WFI and holds the lead until the load after it can meet its cut-off.
     - ``test_pace_wake_fault_l8``, ``_l9``, ``_l10``
     - passes
   * - DR-pace-1
     - The flush logged the wake event at E only for a read presented after the cycle of WFI
       E. A lead that wakes at once can present the read of E + 1 in that cycle, and a halt
       before E + 1 retires left the replay with a retained entry and no event, so the lead
       slept at E for ever. A first draft of the mend also dropped the contract rule on reads
       after a WFI, which let a read come before the WFI retires and gave the same hang.
     - high, hang
     - The wake lines and the flush event count a read from the cycle of the WFI record on.
       The core contract keeps a read of a record after a WFI from before the cycle in which
       the WFI retires.
     - ``test_wake_read_*``, ``unit_irq_replay_halt_wake_at_wfi`` (both simulators),
       irq_replay proof property ``p_halt_wake``
     - passes
   * - DR-pace-2
     - The trailing AR takes one read a cycle and answers in the third cycle, while the lead
       retires two load-class records a cycle from reads it accepted earlier. At L = 9 a lead
       that retired eight loads in four cycles left the fastest trailing core reading the
       last one in 184 and retiring it in 188, after its cut-off 187. A load shortly before
       an IRQ trap or a WFI does the same through the event.
     - high, false faults, safe state in detect-only mode
     - The lead fence keeps a schedule of the fastest trailing core and holds the lead, or
       lets one record through, when a record it could retire next would miss its cut-off
       in that schedule.
     - ``test_pace_burst_*``, ``test_pace_random_*``, ``test_pace_irq_*``,
       ``test_pace_nmi_l8``, ``test_pace_replay_l8``, ``unit_lead_pace_*``
     - passes
   * - DR-pace-3
     - A replay can end by the idle count while the lead waits at ARREADY. After two
       rollbacks with a device slower than 64 cycles, the open reads and orphans reach 16,
       the lead's next read is refused, the lead retires nothing and the count runs out, so
       a legal lead gets a replay fault.
     - medium, false replay fault
     - A cycle in which a lead read waits for room in the subsystem (ARREADY low for any
       reason but a W beat ahead of its AW, ``port_read_wait`` of the lead port) does not
       count and ends the run of counted cycles. The recovery checker asserts that such a
       cycle clears the count, and the recovery proof that the count never exceeds the
       cycles since the last one.
     - ``unit_recovery_replay_port_hold``, ``test_replay_orphan_hold_l64``,
       ``test_replay_orphan_hold_l1000``, ``test_replay_orphan_hold_thresh1``
     - passes
   * - DR-pace-4
     - The idle count said both that no limit may hold the lead and that the pace limit does
       not stop the count, so its 64th cycle had two readings.
     - medium, specification
     - A cycle counts whether or not the pace limit also holds the lead, which is what the
       design does.
     - none, wording only
     - fixed
   * - DR-pace-5
     - The lines were masked "while ``halt_req`` is high" in one sentence and from the cycle
       after its rise to the cycle of its fall in the next.
     - low, specification
     - The halt mask sentence alone gives the window.
     - none, wording only
     - fixed
   * - DR-pace-6
     - The first draft of the limit considered every record as possibly load-class and every
       record as possibly an event. With a line high and not enabled, a lead at L = 8
       retiring a load and another record each cycle ran at half rate, and a replaying lead
       got one load every five cycles.
     - low, performance
     - The limit considers only the choices that the core contract allows. A load never
       follows a trap, a WFI or a store in the same cycle, and a trap record is never
       load-class.
     - ``test_pace_cost_l8``, ``test_pace_cost_l12``, ``unit_lead_pace_*``
     - passes
   * - DR-pace-7
     - With the fence at ``lead_last`` + 1 a lead with two records ready is held on the
       second, and STAT_STALL did not count the cycle, so the model's stall count could
       exceed it.
     - low, statistics
     - STAT_STALL also counts a cycle in which the pace limit sets the fence to
       ``lead_last`` + 1.
     - ``test_pace_cost_l8``
     - passes
   * - DR-pace-8
     - The nearly-full limit said that nothing is appended during a replay, although a trap
       that leaves the logged path appends its event while STATUS.REPLAY is high.
     - low, specification
     - The limit's reason is the mask, and the Replay section says that the event of such a
       trap is appended in the cycle in which the events left are dropped.
     - none, wording only
     - fixed
   * - DR-pace-9
     - The condition for a possible trap named the synchronized lines without saying that
       ``lead_irq`` of the next cycle is formed from them, and left open whether a WFI
       retired in cycle c counts as the youngest record.
     - low, specification
     - The text gives both.
     - none, wording only
     - fixed
   * - DR-pace-10
     - The schedule let the trailing core read a load in the cycle it is admitted, although a
       real core first writes every older store and reads only in the cycle after that
       write. No miss was shown, but the margin was zero.
     - medium, unproved bound
     - The schedule writes each store in the cycle after it retires, one write a cycle, and
       reads a later load no earlier than the cycle after that write.
     - ``test_pace_random_*`` (stores between the loads), ``unit_lead_pace_*``
     - passes
   * - DR-idle-1
     - A read presented while ordinary, refused at ARREADY, and made side-effecting by a
       region write while it waits needs a retained entry during a replay whose 16 kept
       entries free only when the replay ends. The text matched a read only in its first
       cycle, so with waiting cycles left out of the count the replay would never end.
     - high, hang in the text
     - The text now gives what the lead port does: a read is matched in every cycle in
       which it is presented and side-effecting, so from the region's first cycle it misses
       the next kept entry and ends the replay.
     - ``test_replay_region_wait``
     - passes
   * - DR-idle-2
     - With every port hold left out of the count, a lead that breaks the contract and
       keeps a W beat ahead of its AW, or leaves four responses waiting for BREADY, holds
       itself at its port, and the replay never ends. No other rule ends it, because the
       lead retires nothing and no store is due.
     - high, hang
     - Only waits for room in the subsystem are left out. A read behind the lead's own W
       beat and the write channels count, because a lead that keeps the contract is held
       there for a few cycles.
     - ``test_replay_w_without_aw``
     - passes
   * - DR-idle-3
     - A lead that retires a WFI, presents the next read in the same cycle and then sleeps
       freezes the wake event's lines at that cycle. A later line wakes it, the trailing
       core is never woken, and the replay repeats the sleep.
     - high, hang for a core outside the models' behaviour
     - The core rules state that a core that sleeps after a WFI presents no read until it
       wakes, so a read in the WFI's own cycle comes from a core that woke at once. Both
       core models present it only then.
     - none, the core monitor does not check the rule
     - open in the monitor
   * - DR-idle-4
     - A core whose instruction fetch stalls for 64 cycles in step 1, with no read open and
       no port held, gets a replay fault from the idle count.
     - medium, false replay fault for an integration
     - The core rules state that a running core that is admitted and not held retires its
       next record within 63 cycles, instruction fetch included.
     - none, the core models fetch at once
     - specification only
   * - DR-idle-5
     - The table of replay ends spoke of the 64th cycle without progress, and the text said
       that the lead is never driven an event that an end drops, which an idle end in step
       2 does.
     - low, wording
     - The table speaks of the 64th counted cycle, and the text names the idle end.
     - none, wording only
     - fixed
   * - DR-idle-6
     - A replay whose flush logged a wake event at E, with all 16 retained entries matched
       and still unverified, holds the lead's device read of E + 1 at ARREADY for about
       L - 60 cycles. From L = 125 the old count ended the replay with a fault.
     - medium, false replay fault
     - As DR-pace-3, a wait for a retained entry is a wait for room.
     - ``test_replay_port_hold_retained``
     - passes
