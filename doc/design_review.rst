Design review
=============

The plan was reviewed before design work started, by reviewers who had only the requirements and
the plan. They worked concrete cases through it and reported the faults they could show. A second
reading of the plan later added the cases numbered R1 to R6. Each row gives the failing case, its
severity, the fix or the reason for none, and the test or run that covers it. Where the feature is
not built yet, the row says so, and the rule stands in the design for when it is built.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A READ waits about 1 µs for its payload while a later WRITE with AckReq on the same QP is
       placed and acknowledged. The requester takes the ACK as the READ's completion and discards
       the late response.
     - serious
     - Responses of one QP leave in PSN order. An ACK of a QP with a READ or atomic response
       pending is sent after that response. As built it travels through the read-response window
       behind the response instead of waiting in the responder bank. The requester takes an ACK
       beyond an unanswered READ as an implicit NAK. A duplicate READ holds no resource, so the
       responder also asks the read responder whether the QP has responses still to leave.
     - Responder unit test ``read_atomic_requests`` (the ACK goes to the read responder while a
       READ holds a resource), read responder unit test ``busy_query``. Top-level
       ``atomic_then_write`` (READ then WRITE with AckReq, atomic then SEND),
       ``one_retry_per_lost_read_response`` (ACK behind a duplicate READ), and requester unit test
       ``read_responses`` for the implicit NAK.
   * - 2
     - Three QPs with 16 outstanding 64 KB READs each fill a 32-entry queue, and READ 33 is
       dropped again and again until the QP times out.
     - serious
     - READ and atomic requests are never dropped. Each QP's requests go to its responder resource
       ring in host memory, and the 32-entry window is refilled from the deferred read ring.
     - Partly built: a new READ that finds the window full waits in its resource ring slot and is
       read back as entries free (``cps_rdr_defer``), with the deferred QPs queued on chip. An ACK,
       NAK or new atomic's answer owed behind it, or finding the window full, is kept with it.
       Duplicate READs and duplicate atomics of such a QP, a second NAK or atomic owed behind the
       same READs, and any QP past the 8-entry header table still hold the receive path
       (``known_issues.rst``). Unit tests ``window_full``, ``ack_window_full`` and
       ``deferred_random``, top-level ``reads_outstanding`` (long run, 3 QPs x 16 outstanding
       64 KB READs, no timeout, no rewind, drop and duplicate counters zero),
       ``reads_outstanding_short`` (4 KB) and the six ``rd_intake_*`` tests of the cases that may
       hold the receive path.
   * - 3
     - Two QPs whose numbers share a set hold both pinnable ways with endless work, and a third QP
       of that set waits in the deferred ring forever. With 8 active entries a ninth busy QP starves
       the same way.
     - serious
     - Residency quantum of 16 WQEs while the deferred ring is not empty. A QP whose set has no
       pinnable way goes back to the ring tail. QPNs are hashed to sets.
     - Top-level ``busy_qps`` at the default and minimum builds: 1.5 times as many busy QPs as
       active entries, with QPNs that alias onto the same sets. Also the scheduler unit test
       ``residency``.
   * - 4
     - 16 KB of landing space holds four 4 KB packets for about 1.6 µs each, which caps WRITE
       throughput near 86 Gb/s.
     - serious
     - 24 KB landing buffer of 64 B slots, freed beat by beat, with one MTU kept for
       retransmissions.
     - ``perf_write_throughput`` (``make perf``), both directions at once.
   * - 5
     - After a NAK, another QP's 4 KB packet starts just before the retransmission's payload lands
       and holds the link for 110 cycles, and a full landing buffer or a CQ miss before the rewind
       adds more.
     - serious
     - Rewind before retirement and CQEs, a landing reserve for retransmissions, and no other
       request or read-response packet starts between a retransmission's read and its start.
     - Built in the scheduler and the builder. The walker applies the rewind as soon as its last
       record is in a four-record buffer, so up to four retired WQEs never make it wait for their
       CQEs, and the builder starts nothing but ACKs while a retransmission is queued. Scheduler unit tests
       ``rewind_mid_message`` (12 cycles from retire request to payload read) and
       ``rewind_with_queued_jobs``, the packet-path unit test for the hold. The retransmission has
       its own lane, translation port and output register in the scheduler, and takes the DMA port
       from a packet read that waits for landing room (``retransmission_passes_stalled_reads``).
       Top-level ``perf_recovery`` (``make perf``) measures the recovery latency under the 8-QP
       WRITE load.
   * - 6
     - At 25 Mpps over 64 QPs, about 96 prefetched and 30 to 55 sent WQEs exceed a 128-entry store.
     - serious
     - 160-entry store of 64 B WQEs. Inline payload lands in the landing buffer and is freed when
       sent.
     - ``perf_message_rate_inline`` (``make perf``).
   * - 7
     - The 768-bit QP context line needs over 800 bits.
     - serious
     - Paths move to an address-handle table with its own cache, CQ and SRQ contexts get their
       own part, and the receive-ring fields move to the common bank.
     - Elaboration-time checks in ``cps_engine`` that each context struct is exactly 256 bits
       (``make lint`` and ``make elab``), and the RAM report of ``make synth``.
   * - 8
     - SENDs at PSNs 100 to 102 reach an empty SRQ. 100 draws an RNR NAK and 101 a sequence-error
       NAK that replaces it, so the requester retries at once and charges the transport retry
       counter until the QP is in ERR.
     - serious
     - An RNR NAK sets the suppression flag, a queued NAK is never replaced, and the requester
       ignores a sequence-error NAK at the PSN of an armed RNR wait.
     - Responder side: top-level ``rnr_recovery_srq`` and the responder unit test. Requester
       side: the requester completion unit test ``rewinds_and_rnr`` sends a sequence-error NAK at
       an armed RNR wait and checks that it is ignored and counted in ``ACK_DROPS``. Top-level
       ``rnr_srq_back_to_back`` (the case itself) and ``rnr_ignores_seq_nak``. The go-back-N
       model (``make model``) replays the failure when the rule is switched off.
   * - 9
     - Sixteen QPs fetch-and-add one counter, and a duplicate of an atomic that still waits on the
       address lock executes too.
     - serious
     - Atomics enter the replay cache as pending when accepted, a duplicate of a pending atomic is
       dropped, and no entry is evicted before its ring write is acknowledged.
     - Read responder unit tests ``test_duplicate_atomic`` (duplicates of pending, done and
       evicted atomics) and ``test_address_lock``. Top-level ``atomic_duplicate`` and
       ``duplicate_atomic_pending`` (a duplicate while the original waits for its host read, and one
       after it completed) and ``atomics_seventeen_qps`` (a duplicate after 16 later atomics).
   * - 10
     - A WRITE First misses the key cache, a SEND with Invalidate lands first, and the old valid
       entry is installed when the read returns.
     - serious
     - Pending fills are poisoned by a matching invalidation, a key read waits for an outstanding
       write to the same entry, translations carry the key generation, and an invalidation is
       reported only after its table write is acknowledged.
     - ``dv/unit/mtt`` (poisoned fills) and top-level ``send_inv_race``.
   * - 11
     - Every QP uses SRQ 0 and CQ 0, which evict each other in a direct-mapped cache.
     - minor
     - CQ and SRQ contexts in their own four-way part, indexed so that equal numbers do not
       collide.
     - Top-level ``shared_cq_srq`` at the default and minimum builds. The rate with a shared SRQ
       and CQ is not measured yet.
   * - 12
     - After a CQ overflow, completions for the other QPs on that CQ have nowhere to go and their
       WQE store entries are never freed.
     - serious
     - Completions aimed at a CQ in error are discarded and counted, and their resources freed.
     - Top-level ``cq_overflow``: every WQE of the QPs on the overflowed CQ ends as a CQE in the
       ring or as one count in ``CQ_DISCARDS``.
   * - 13
     - The key cache row needs about 220 bits, and the second receive WQE of each pair needs
       storage that no table counted.
     - minor
     - Key cache counted at 224 bits, and the 32-entry receive WQE cache is in the budget.
     - The RAM report of ``make synth``. It shows the budget exceeded; see ``known_issues.rst``.
   * - R1
     - A fetch-and-add at PSN 10 reads X while a WRITE to X at PSN 11 is placed, and the atomic then
       writes its stale sum over the WRITE. A later SEND can also complete before a deferred atomic
       has executed.
     - serious
     - Atomics get an execution queue that depends only on host memory, and the responder holds
       that QP's later SENDs and WRITEs until the atomic's write is acknowledged.
     - Responder unit test ``read_atomic_requests`` (a WRITE's placement waits for the atomic's
       done note). Top-level ``atomic_then_write``.
   * - R2
     - Deregistration reports success while WRITE beats translated before it are still queued in
       the DMA, and they land in pages that software has already reused.
     - serious
     - An invalidation is reported only after every access translated before it has finished
       (B received for writes, last R beat for reads).
     - ``dv/unit/mtt`` (invalidation drain) and top-level ``dereg_stream``, ``send_inv_race``,
       ``read_dereg_rkey`` (a READ's R_Key), ``read_dereg_lkey`` (a READ response's L_Key) and
       ``atomic_dereg`` (atomics waiting on the address lock).
   * - R3
     - Sixteen QPs in unlimited RNR retry hold all 160 WQE store entries, and no other QP can fetch
       a WQE.
     - serious
     - A QP entering an RNR wait saves its resume point in the context and gives up its store
       entries, pin and active entry, and is readmitted from a 16-entry wake list when the wheel
       tick reaches its wake tick. With the list full it waits in place.
     - Scheduler unit tests ``rnr_wake_list`` (16 QPs parked, the 17th held in place, and another
       QP completes meanwhile) and ``rnr_hold_and_park``. Top-level ``rnr_waits_free_the_store``.
   * - R4
     - Seventeen pending atomics overflow the 16-entry replay cache, and a duplicate that misses
       it reads a ring entry that does not hold the original value yet.
     - serious
     - Each ring entry holds a pending or done state, set to done with the original value. Pending
       entries may be evicted after the acceptance write, and a duplicate whose ring entry is
       pending is dropped.
     - Read responder unit test ``test_duplicate_atomic`` answers a duplicate from a ring entry
       after the cache entry left. Top-level ``atomics_seventeen_qps``.
   * - R5
     - A responder access error moves the QP to ERR and its new epoch drops the READ responses
       queued before it, so the peer's valid READ ends in retry exhaustion.
     - serious
     - Responder jobs carry a responder epoch that rewinds leave alone. A responder error stops
       new requests at once, and the QP enters ERR only after its pending responses and the NAK
       have been sent.
     - Built. The builder's read-response and ACK queues ignore requester rewinds, and an error
       found while responses are pending is posted when its NAK retires from the window. Responder
       unit test ``read_atomic_requests``, packet-path unit test ``transmit_rules`` (a rewind note keeps
       a read response), top-level ``read_then_bad_write``.
   * - R6
     - A 4 KB retransmission waits for all 64 beats of its payload, which adds 64 cycles to the
       recovery budget.
     - serious
     - A retransmission may start once enough beats have landed to stay ahead of the link, and other
       payload reads pause around it.
     - The builder starts a retransmission on the DMA's early flag. The DMA's flag is not merged
       here, so the engine drives it from the landed flag for now. Top-level ``perf_recovery``
       (``make perf``).

Review of the lock, error, invalidation and event changes
---------------------------------------------------------

The changes that post send CQEs after the QP unlock, hand SEND with Invalidate to a queue, give
failed placement writes a CQE status, add four event queues, report host errors of the deferred
ring, page tables and UC messages, owe a duplicate READ in its QP's header entry and start a
retransmission early were reviewed from the requirements and the changed design and interface
documents alone, after they were built. Rows C2, C3, C4, C5 and C8 are fixed in this version,
and C1 and C7 in part. The others are listed in the known issues.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - A 64 B SEND Only's placement write fails. Its receive CQE left the responder within cycles,
       and the DMA releases it unchanged when the write's error answer comes, so software reads
       status 0 for data the host refused. The QP goes to ERR after it.
     - serious
     - Fixed in part. Placement writes are linked to their message's CQE number, the responder
       marks a number failed at a failed B response, and the DMA sets status 4 as the CQE leaves
       its park. Not fixed: a SEND whose QP reaches ERR before its last packet is still completed
       by the flush with status 5 (known issue).
     - Responder unit test ``late_write_failures``, DMA unit test ``test_failed_cqe_status``,
       ``defect_host_errors_burst`` (passes) and ``defect_placement_write_error`` (its WRITE with
       immediate passes, its SEND is the known issue).
   * - C2
     - QP A's SEND with Invalidate waits behind a deregistration whose DMA fence waits on payload
       reads. Two receive CQEs of other QPs queue behind A's CQE, and every later SEND of any QP is
       refused with an RNR NAK (UC and UD packets dropped) until A's invalidation ends. A peer with
       a short RNR timer and one RNR retry moves its QP to ERR.
     - serious
     - Fixed. The waiting CQE and later CQEs of its QP are set aside in a two-entry side queue, and
       only a SEND with Invalidate or a packet of a QP with a CQE set aside is refused when the
       room is full.
     - Responder unit tests ``invalidation_keeps_qp_order`` (other QPs' CQEs pass, the QP's own
       keep their order) and ``invalidation_rnr`` (the refusals).
   * - C3
     - A requester times out and resends from inside a READ: the duplicate READ finds the window
       full and is owed in its QP's header entry, and the duplicate SEND with AckReq behind it
       needs an ACK after the owed READ, which waits at intake. The request port, ACK stage and lock
       stage stop, so receive waits on transmit, and two engines in that state would deadlock.
     - serious
     - Fixed. A plain ACK that finds an owed NAK, atomic answer or duplicate READ of its QP is kept
       as a second owed answer of the QP's header entry, merged with the QP's later plain ACKs, and
       sent after the first one. Other requests that cannot be sorted at once wait inside the read
       responder while later ones go through the deferred request ring, so intake never waits for
       room on chip.
     - Read responder unit tests ``ack_behind_owed_duplicate`` (three ACKs behind an owed
       duplicate READ taken in 40 cycles, two merged, none through the ring), ``second_owed``,
       ``duplicate_atomic_waits`` and ``ninth_qp``. Top level ``rd_intake_ninth_qp``.
   * - C4
     - A QP_FATAL event waits for its send CQ's lock in the completion unit's intake while a later
       SRQ_LIMIT or context-error event goes straight to event queue 0, so the later event is
       written first.
     - minor
     - Fixed for ``SRQ_LIMIT``, which joins the completion unit's intake as a client of its own
       and passes the CQ stage without a lock, so it stays behind the QP events raised before it.
       Context-error events were later taken out of the intake again, because the context cache
       holds each one in an entry that a waiting CQ lock can need. They may be written first, as
       the interface states.
     - ``order_of_events_without_cq`` (completion unit test), with CQ locks of 60 to 200 cycles.
   * - C5
     - More than 32 placement writes of one QP pass while its receive CQE waits behind an
       invalidation, so the 5-bit write tag wraps and a later failed write can look earlier than
       the CQE, which then gets status 4.
     - minor
     - Fixed. A failure is charged to the CQE number its write was linked to when its message
       ended, not found by comparing tags.
     - Responder unit test ``late_write_failures`` shows that a failed WRITE does not mark the
       next CQE of its QP. No test passes 32 writes behind a waiting CQE.
   * - C6
     - Two lookups wait for one page-table line whose read fails. The first fails and drops the
       line, and the second can read it again and pass. A failed WQE held behind unacknowledged ones
       can also be translated again after a timeout rewind and pass.
     - minor
     - Not fixed. Keep the failed line until the lookups that waited for it have run again.
     - ``test_page_table_failures`` (translation unit) covers one waiting lookup.
   * - C7
     - A READ with an ACK of its QP behind it is not cut by a duplicate READ, so its remaining
       responses arrive after the requester restarted and cause a second implicit NAK and rewind.
     - minor
     - Fixed for plain ACKs. The duplicate cuts the READ and kills the QP's plain ACKs at or after
       its PSN, because the requester sends those requests again. A READ with a NAK or atomic
       answer behind it is still not cut, because the answer must not be lost.
     - Unit test ``duplicate_read_behind_ack`` (the READ is cut and the ACK not sent, and a READ
       with a NAK behind it is kept whole). ``lossy_random_rd`` on seeds 2 to 12, of which only the
       default seed ran with this change.
   * - C8
     - A retransmission's payload read is split into two bursts, and an in-order host returns
       another client's read between them, so the link stream can pause inside the packet.
     - minor
     - Fixed. Every packet now starts only once its whole payload has landed, so no read of another
       client can come between its beats.
     - ``payload_landed_at_pick`` in the builder's checker, bound in every top-level test, and
       ``payload_pauses`` (packet unit test).
   * - C9
     - Five UC messages fail their payload read before their last packet while the builder's
       four-entry table is full, and the fifth WQE is flushed or an earlier WQE is blamed.
     - minor
     - Fixed. The table is gone. The failed packet completes its message with status 2 on the
       builder's completion queue, in order with the QP's other completions, and requester
       completion discards the message's own completion, whose WQE ``sq_ci`` has then passed.
     - ``uc_message_errors`` (packet unit test), eight QPs failing at once.

Review of the pipelined context port and lock stage
---------------------------------------------------

The design of the pipelined context port and responder lock stage (``pipeline_change.rst``) was
reviewed from the requirements and that design alone, before any of its RTL was written. The cases
worked were two QPs meeting on one line, a lock held across a miss, a write-back racing a lookup and
a reset in mid-operation. Every fix below is in the design. The context port is now built (see
Context ports in ``design.rst``) and the responder's lock stage is not, so the fixes and tests that
belong to the responder or to the pipeline model are still open, and the rows say which.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - The intake's peek of the head packet's QP is answered ``CtxRspMiss``, but the lock stage has
       already locked for that packet, and its re-peek comes behind the lock in the port's answer
       order. The next packet's lock is then answered ahead of the re-peek and waits for room that
       the head, still without its WQE, never gives. With A, B and A on one set and two ways
       pinned, B's missed peek waits behind the lock of the third packet, which waits for B's
       release.
     - serious
     - The lock stage issues a packet's lock only once its slot is done (peek answered, WQE
       landed), the rule the head follows today, so a decision never waits for an answer of its
       port but its own lock. A peek on the responder's port protects no line and is answered
       ``CtxRspMiss`` when its line is taken. The pipeline model gets the intake's peeks, re-peeks
       and ``rsp_room_i``, with the switch ``RULE_LOCK_AFTER_PEEK``.
     - Port half built: ``dv/unit/ctx`` ``hit_behind_miss`` (a missing peek answered
       ``CtxRspMiss``) and ``victim_behind_younger`` (a request whose line is taken looks up
       again). Not built: the lock stage's rule, ``dv/unit/rsp`` ``peek_miss_at_head`` and the
       model's ``RULE_LOCK_AFTER_PEEK``.
   * - P2
     - A WRITE Only with R_Key 0x4401 follows a SEND with Invalidate of 0x4401 on the same QP. Its
       early check passes before the SEND is decided, and once the engine has taken the
       invalidation the decision's check against queued invalidations no longer matches, so the
       WRITE is placed although the interface says it always fails.
     - serious
     - The intake issues no check behind a SEND with Invalidate until the SEND has been handed off,
       as it does behind a Middle or Last packet. A later check is then held and failed by the
       translation unit or failed at the decision, as today.
     - Not built (responder). ``dv/unit/rsp`` ``early_check_behind_send_inv``, and top-level
       ``send_inv_race`` for the requirements' case.
   * - P3
     - With the invalidation engine busy with a deregistration and two SENDs with Invalidate
       waiting, a third waits before its lock for invalidation room. The engine takes the first key
       and owes the answer of a later WRITE's early check, which waits behind the third SEND.
       Nothing moves. The CQE-job room gives the same hang, through the scheduler's local
       invalidate and the transmit path.
     - serious
     - Invalidation and CQE-job room are not reserved before the lock. The decision checks them and
       refuses a packet that finds none under its lock, as today (RNR NAK on RC, drop on UC and
       UD). Placement, ACK and atomic table room are still reserved before the lock.
     - Not built (responder). ``dv/unit/rsp`` ``send_inv_room_refusal``.
   * - P4
     - A streams WRITE Middles at a 256 B MTU, so every decision finds a next packet of A and
       bypasses, and A stays locked for the whole stream. A doorbell of D, in A's set with the other
       two ways pinned, finds no victim and is retried for as long as the stream lasts, holding the
       command unit. The proof's rule that a hold ends within ``HoldMax`` cycles does not hold.
     - serious
     - A line is also wanted while a lookup in its set has been retried for lack of a victim in the
       last 16 cycles. The decision then unlocks it, and the lock stage asks for it again only 16
       cycles later, after the retried lookup has been picked again. The proof's client rule
       becomes a hold that ends within ``HoldMax`` cycles after the line is wanted.
     - Not built: ``line_wanted``, the starved set and the bypass. Top-level
       ``bypass_yields_to_miss``, ``dv/unit/rsp`` ``bypass_yields_to_lock``, and the responder's
       checker (16-cycle hold-off). ``dv/unit/ctx`` ``no_victim`` covers the retried lookup itself.
   * - P5
     - A UD SEND Only with a GRH and 100 B of payload has its early check made for 100 B, but
       placement writes 140 B from the WQE's address, 20 B past the end of the region.
     - serious
     - The intake adds 40 bytes to the checked length for ``grh_place``, as the lock stage does
       today.
     - Not built (responder). ``dv/unit/rsp`` ``ud_grh_early_check``.
   * - P6
     - The cycle tables leave out bank conflicts. The posted write of A and the next lock's read
       meet on the same one-port RAMs in cycle 4, which makes a packet take 7 cycles, and the
       check issue and the head read meet on the intake's 1R1W RAMs. The budget also leaves out
       the intake, whose 32 slots each hold a packet for about one host read, about 11 cycles a
       packet over 64 QPs.
     - minor
     - Port reads claim the banks before a new posted write, and a posted write that lost a cycle
       wins the next, so the six cycles hold and the write follows a cycle later. The head read goes
       before a check's read. The tables and the budget are corrected, and the intake is the slowest
       stage at about 11 cycles, 15% inside the 13-cycle target.
     - Port half built: ``dv/unit/ctx`` ``posted_write_races`` (a posted write that loses a cycle to
       a read, with ``late_post_wins`` in ``cps_ctx_chk``) and ``pipelined_hits`` (six cycles on a
       hit). Not built: ``dv/unit/rsp`` ``throughput`` and the budget, which wait for the lock
       stage, and top-level ``perf_message_rate_inline`` (``make perf``), not run.
   * - P7
     - The proof gives every client two holder slots, but the responder's QP client needs three.
       The model's two-request rewind client and the crossed-locks test aim at a case that no
       client of this design can make, while the model leaves out the intake's peeks that share the
       responder's port. The responder uses at most three of its port's five entries.
     - minor
     - The proof gives one client three slots and the others one. The model drops the two-request
       rewind and the in-order grant switch and models the responder's port with the lock stage and
       the intake. ``crossed_locks`` is aimed at the responder against a requester completion lane.
       The port keeps five entries, the depth at which it takes a request every cycle, and the
       design says that three would do for the responder alone.
     - Built: ``make formal`` (three clients, client 0 with three slots, the others one) and
       ``dv/unit/ctx`` ``crossed_locks``. Not built: the model's responder port (``make model``).

The key checks from the intake are built ahead of the responder lock stage of this design, which
is not built yet, and two rows are met differently from the fixes above. For P2
the intake does not stop behind a SEND with Invalidate. Its checks wait in a table until the lock
stage takes them, and when the translation unit accepts one of the responder's invalidations, every
check of the same QP and key index in the table is marked stale and fails its packet at the
decision (``dv/unit/rsp`` ``early_key_checks``). For P5 the intake adds the 40 GRH bytes as stated
(top-level ``ud_basic``). Because the lock stage still holds its line while it waits, a packet is
locked only once its early check is answered, so that the peeks the checks need keep flowing.
