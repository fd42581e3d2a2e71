Known issues
============

This list holds every feature not built yet, every test that fails, every missed target and every
weakness found by review, a line and a reason each. A release has all its features and no known
data corruption or hang, so this version is not a release.

Features not built yet
----------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - Effect today
   * - Deferred read ring
     - Not built. New READs that find the read-response window full wait in their resource ring
       slots and are read back, with the QPs kept in an on-chip queue of the 8-entry QP header
       table instead of the host ring. ACKs, NAKs and new atomics' answers that find the window
       full or are owed behind deferred READs are kept in the header entry, one per QP, and
       replace a plain ACK kept there. Intake still waits on the window in these cases, and once
       three more requests for the read responder have come behind the waiting one, so do the
       responder's ACK stage and then its lock stage: a request of a ninth QP while all eight
       header entries are taken (an entry is held until the builder has taken its QP's last
       response), a duplicate READ or duplicate atomic that finds the window full or its QP with
       deferred READs, and a second NAK or atomic owed behind the same deferred READs. For
       example, a duplicate READ behind deferred 64 KB READs of its QP holds the receive stream
       until the last of them is back in the window, against the first progress rule. Nothing is
       dropped. The directed tests of these cases are listed below.

Failing tests
-------------

Each of these stays in the suite and is marked as a known issue, so it runs and reports without
failing CI.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``nak_held_in_queue``
     - The first retransmission leaves 459 cycles after the sequence-error NAK reaches the receive
       port on an otherwise idle engine, against 397 (64 cycles plus one host read of 1 µs). A
       stale lookup no longer holds it, which cost up to two host reads (850 cycles before). In one
       run with the host model's AR and R times printed (not kept in the repository), the
       retransmission's payload read left 98 cycles after the NAK, its first beat came back 333
       cycles later, and the packet's first beat reached the link 27 cycles after that. The path
       from the NAK to the read sets the figure. It is 34 cycles over its 64, and it includes the
       retirement of the three WQEs before the lost one. Which stage takes the extra cycles was
       not traced.
   * - DMA unit testbench on the assertion simulator (``make test-sva``, outside CI)
     - ``test_mtt`` and ``test_key_churn`` of ``dv/unit/dma`` fail there, because the answer of
       their first invalidation reads as unknown. They pass on Verilator, and the other unit
       testbenches pass on both simulators. The same two fail on the previous version's tree, so
       this version did not cause it. The unknown value has not been traced.
   * - ``lossy_random_rd`` on seed 6 (``CPS_SEED``, outside the CI selection)
     - Engine B's responder stops freeing its receive-buffer slots at about 45 µs, with READs,
       fetch-and-adds, SENDs and WRITEs of QPs 201 and 203 taken and never finished. The 16 KB
       buffer is full by 108 µs and the receive stream stops, so B's requester completion gets no
       more responses and QP 203 runs out of retries. Seeds 2, 3, 4, 5 and 12 pass on this
       version's merged tree. The responder side has not been traced further.
   * - ``lossy_random_atomics``
     - On its CI seed, engine A's responder answers nothing on either QP after 101.4 µs. Just
       before, a fetch-and-add of QP 302 waited behind earlier atomics of both QPs, and the 1 B
       READ request behind it arrived twice because the link duplicated it. The compare-and-swap
       sent to QP 300 at 99.2 µs and every request of QP 302 from the fetch-and-add on stay
       unanswered, although the peer resends them on each timeout.
       ``duplicate_read_behind_atomics`` posts that pattern on its own and passes, so the trigger
       is not known yet.
   * - ``lossy_random_rd`` on its CI seed
     - The test passes on the previous version's tree and fails since the requester keeps the range
       sent before a rewind and drops repeated NAKs. The wire check reports that engine A's
       responder sent an ACK at PSN 24 ahead of the owed response of the READ that ends at PSN 24,
       so the new request stream leads to it. One requester cause was found and fixed on the way
       (an ACK past the send point rewound a second time to a READ already rewound to). Whether
       the responder sent the ACK out of order or the check's rule for ACKs behind a duplicate READ
       is too tight (see "Duplicate READs and the order of responses" below) has not been traced.
       Seed 3 passes. Seed 2 failed before that fix with rewinds of engine B's QP 203 that the
       shadow model could not explain, and was not run again after it.
   * - ``rd_intake_ninth_qp``
     - Eight QPs hold the read responder's eight QP header entries with READs whose responses
       wait behind a held link. A READ of a ninth QP then waits at intake, three more READs fill
       the request port behind it, and the responder's ACK stage and lock stage stop, so only 4 of
       8 SENDs of another QP are received within 15 µs. The deferred read ring is not built (see
       above).
   * - ``rd_intake_full_dup_read``
     - A duplicate READ that finds the read-response window full waits at intake with the same
       effect, 4 of 8 SENDs received. A duplicate READ holds no resource slot to wait in.
   * - ``busy_qps`` at the default build (outside the CI selection)
     - With 96 busy QPs on 64 active entries every QP progresses evenly, but at the stated bound
       of 254 µs the receiver had taken 1,154 of the 1,920 messages and the sender had 417 of its
       completions. The minimum build's version, in CI, passes. Every message of the test registers
       its own memory region, so every translation misses the key and translation caches and takes
       two host reads, about 196 cycles at the test's 200 ns host latency. The scheduler's
       translation port now keeps four lookups in flight. The responder's port still holds one, and
       in an earlier run cycle counters bound into the units (not kept in the repository) showed
       the receiver's lock stage waiting on a key check (an R_Key or receive-buffer key) for 92%
       of the run. The receiver is therefore the likely limit now, which was not measured again.
       Meeting the bound needs key checks that the responder starts from its intake, ahead of the
       lock stage, as it does its receive WQE reads, with several lookups in flight on its port.
       The scheduler's lookups in flight were this bound's second attempt, and it stays open.

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 34 16 20 30

   * - Target
     - Required
     - Best figure
     - Make target
   * - RDMA WRITE throughput, each direction (met)
     - 95 Gb/s
     - 99.08 and 99.09 Gb/s
     - ``make perf``
   * - 64 B inline RC SENDs over 64 QPs
     - 25 Mpps
     - 16.40 Mpps, set by the receiving responder's lock stage at about 20 cycles a SEND: its
       context port carries one request at a time and alternates intake peeks with the lock
       stage's lock, read and write-back (see Budgets in ``design.rst``). The sending engine
       waits on the link for 90% of the run, and alone reaches 41.8 Mpps. Serving the intake's
       peeks on the SRQ client while a QP lock is held was tried and dropped the rate to 3.34 Mpps:
       the prefetch ran further ahead, and the receive WQE cache evicted predicted entries before
       their packets were taken. It was not kept. This target has had two attempts and stays open.
     - ``make perf`` (``perf_message_rate_inline``)
   * - Every cover point of the checkers hit (lines and branches met)
     - 90% of lines and of branches, every cover point hit
     - ``make coverage`` fails below 90% of lines and 90% of branches. The line and branch target
       is met, with 98.9% and 96.6% of ``rtl/`` from the ``make test`` run of ``.ci/run`` on this
       version's final tree.
       The cover point ``rtl/chk/cps_rsp_place_chk.sv:29`` (GRH placement) is never hit, because
       the responder's unit test sends no UD SEND with a GRH, and the top-level builds, where
       ``ud_grh`` sends them, bind no checkers.
     - ``make coverage``
   * - Timing at 333 MHz, ASAP7 slow corner, synthesis only (met)
     - 0 ps slack
     - +7.9 ps on the whole engine, in the scheduler's SQD drain index (``drain_idx_q``), with the
       worst path of each unit listed in the README. The first run of the merged tree gave
       -53.7 ps in the WQE store's search for its lowest free entry, which synthesis had built as
       one chain over all 160 entries. The search now runs in groups of 16. The margin is thin
       and moves with the netlist: earlier runs of unchanged RTL differed by up to 150 ps.
       Synthesized alone, under 1,200 ps spent outside every border port, the scheduler misses
       by about 240 ps on paths from ``dbc_sch_defer_pending_i`` into the active table's drain
       indices (``make synth-sch``), whose input comes from a flop inside the engine. Requester
       completion alone met the clock by 76.7 ps before the parks joined it (``make synth-rqc``,
       not run again since). The 33-bit ticks, the range kept during a retransmission and the
       five-bit WQE list counters were added after these runs and have not been synthesized.
     - ``make synth``
   * - SRAM at the default parameters
     - 640 Kbit
     - 643.6 Kbit of macros with every unit in, 3.6 Kbit over. The best figure, 627.8 Kbit, was
       measured before the read response window (5.8 Kbit), the responder's wider descriptors
       (atomic compare value and GRH placement, 11.5 Kbit of macros) and its receive WQE landing
       RAM (4.3 Kbit) joined. The translation cache maps 26 Kbit onto 32 Kbit of macros, and the
       DMA write park (11.5 Kbit) has no line in the budget. This target has had two attempts and
       stays open.
     - ``make synth``
   * - Flop arrays
     - 40 Kbit
     - 134.2 Kbit: the scheduler 38.6, the DMA 18.4, the read and atomic responder 16.8, the
       builder 14.0, translation 12.8, the responder 11.9 and the context cache 8.4. The lookup
       rings of translation and the scheduler's retransmission lane added 2.3 Kbit. Queuing compact
       jobs took the builder from 22,838 to 18,147 flops (``make synth-txb``), and the completion
       fields added to every job later put part of that back. This target has had two attempts and
       stays open.
     - ``make synth``
   * - Recovery latency after a dropped 4,096 B packet under the 8-QP WRITE load
     - 64 cycles plus one host read (397 cycles at 1 µs)
     - 430 cycles from the NAK's last beat at the receive port to the retransmission's first
       beat (1,005 before the scheduler's retransmission lane). In one run with the host model's
       AR and R times printed (not kept in the repository), the payload read left 44 cycles after
       the NAK, within the 64, and its first beat came back 333 cycles later. The packet's first
       beat reached the link 52 cycles after that, and this return path sets the figure. A 4 KB
       payload arrives at one beat per cycle and leaves at 0.59, so the builder's early start waits
       for about 27 beats, and the builder and the link model add the rest. Meeting 397 would need
       the path from the NAK to the read under about 12 cycles. The first version gave 1,005 cycles
       and the retransmission lane 430. After these two attempts the target stays open.
     - ``make perf`` (``perf_recovery``), ``make test`` (``nak_latency``, ``rewind_mid_message``)
   * - Recovery latency after a lost ACK (met)
     - one timer tick (4.095 µs) past the programmed timeout
     - 2.54 µs past a 65.5 µs timeout. The figure moves within the tick with the phase of the
       timer wheel (1.34 µs in an earlier version)
     - ``make perf`` (``perf_recovery``)

Weaknesses found by review, by tests and by reading the design
--------------------------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Weakness
     - Detail
   * - ACKs behind pending READ and atomic responses
     - A plain ACK behind a QP's pending responses is folded only into the QP's newest window
       entry, while that is a plain ACK the segmenter has not loaded, or into its owed plain ACK.
       ACKs separated by an atomic or a READ in the window, and every NAK, each take an entry.
   * - Error NAK behind a duplicate READ
     - An error NAK queued behind a duplicate READ's responses has already posted its error, so the
       QP can move to ERR, and drop the queued responses and the NAK, before they are sent. Its
       retire note posts the error a second time, which the command unit ignores.
   * - SENDs and WRITEs behind an atomic
     - The wait for an open atomic is at the head of the responder's placement queue, so it holds
       the placement of every QP behind it for the atomic's host read and write. The table of QPs
       with atomics open has eight entries, and a ninth QP's atomic waits before its lock.
   * - SQ drained events behind long flushes
     - The completion unit takes SQ drained events between flush notes, so a drained event waits
       for the flushes ahead of it, at one CQE a cycle (a full 64K-entry queue takes about 200 µs).
   * - Owed flush with a full deferred ring
     - When the deferred ring is full of entries, some left by destroyed QPs, a job that has to owe
       a flush waits with the QP's lock held until the flush note register is free. Meanwhile the
       command unit takes no error request, so the wait cycle with the completion unit's error
       queue that owed flushes remove can return in this corner. ``owed_flush_with_full_ring``
       covers the wait itself.
   * - Owed flushes wait for scheduler room
     - An owed flush is handed over when its QP's entry pops from the deferred send ring, and pops
       wait until the scheduler has room for a QP, because the entries ahead of it may be QPs that
       wait to send. While every active entry is held by QPs with long sends, the flush-error CQEs
       of the owing QP wait too. Its ``MODIFY_QP`` from SQE to RTS is refused until then.
   * - CQEs posted under the QP lock
     - Requester completion posts a WQE's CQE while its lane holds the QP's lock. If the completion
       unit stops taking CQEs because its error queue to the command unit is full, and the command
       unit waits for that QP's lock to apply an earlier error, the three wait on each other. It
       needs CQ overflows on two other CQs pending at once, and has not been seen in a test.
   * - ACKs past a retransmission's send point
     - Such an ACK retires its WQEs through a rewind to the PSN after it, which advances the
       epoch. Jobs of the QP already queued for the builder are dropped and their payload is read
       again, as after any rewind.
   * - Started WQEs of a parked QP
     - ``park_started`` is four bits wide. Now that READs and atomics do not count toward the
       eight sent WQEs, a QP parked for an RNR wait can have started more than 15 WQEs, and the
       count is then kept as 15. If the QP enters SQD while parked, it drains after the first 15
       of them. No test parks a QP with that many READs outstanding.
   * - Recovery lead
     - ``RECOVERY_LEAD`` is applied within the tick before the expiry only, so a lead of one tick
       or more checks the timer at the start of that tick.
   * - Retransmissions after a park
     - The PSN a QP had reached before its rewind is not kept in the context, so after a park the
       resent packets go to the request queue with ``retx`` clear. They are sent in PSN order
       either way.
   * - Parks on the transport timer
     - A park takes the timeout early, so it counts in ``TIMEOUTS`` even when the peer's ACK then
       comes before the expiry, although that ACK reloads the retry count. The ACK wakes the QP at
       once, but the WQEs are retired only by the ACK of the resent packets, a round trip later,
       and the packets it covered are sent twice. A QP with a READ or atomic
       outstanding, or one draining for SQD, waits in place. A QP woken early does not park again
       before one of its WQEs retires, so if its peer stops answering after the wake it keeps its
       entry until it times out in place. The shadow model knows nothing of
       parks, so a QP parked while its ACK was on the way shows there as an unexplained rewind.
       With a wait of two idle periods before a park, the minimum build's ``busy_qps`` failed
       this way, and the wait is now eight periods.
   * - Scheduler flop arrays
     - The active table, its WQE lists and go-back-N state and the store bookkeeping are 36.7 Kbit
       of flop arrays at the default build, nearly the whole budget for the engine's flop arrays.
       The per-entry context fields (64 x 136 bits) are the largest part. Two of them are read
       for every entry at once and the rest at three index ports, and a RAM for the 127 bits that
       only the segmenter, the fetch and the walker read would take two 64 x 64 register files
       (8 Kbit of macros), more than the SRAM budget has left once the read response window
       joins, so they stay in flops. The SQD drain boundary adds 17 bits per entry (1.1 Kbit at the
       default build). Parks on the transport timer add 664 bits to the scheduler and 384 to the
       timer wheel at the default build. The 33-bit wake ticks of the entries and the wake list
       add 1,360 bits, and the five-bit WQE list counters 320, all counted from the RTL, not from
       a synthesis report.
   * - Early start assumes a steady host
     - A ticket's early bit promises a stream without a gap only if the host returns the rest of
       the payload at one beat every two cycles or faster. A slower host stalls the stream inside
       the packet. The data stays correct.
   * - Fenced writes are one half line
     - A CQE, event entry or MSI write must fit in one aligned 32 B half line, which all of them do
       today. The park keeps one half line per write, and a checker assertion guards the rule.
   * - Host error count backlog
     - A read and a write that fail in the same cycle need two counts, and the counter takes one a
       cycle. The DMA keeps a backlog of up to three, and counts beyond it are lost.
   * - Host errors reported against the oldest WQE
     - A failed payload read of an RC request completes the oldest unacknowledged WQE with status 2,
       which need not be the WQE whose read failed, because the peer has acknowledged nothing from
       there on. The flush on entering ERR then covers the others.
   * - Host errors on a UC message
     - A failed packet other than the last moves the QP to SQE without a CQE. If the last packet is
       sent before the state changes, the WQE completes with status 0 although the peer dropped the
       message.
   * - Placement write errors leave the CQE as it is
     - A failed placement write moves its QP to ERR with a ``QP_FATAL`` event, but the receive CQE
       of the message is already queued behind the write and keeps status 0. The QP is named by a
       table indexed by the low cookie bits, so a QP destroyed and created again within one host
       write latency could be the one moved.
   * - Half a QP context read
     - A QP context is read in two beats written straight into the banks. If only the second beat
       fails, the common and requester banks are good and the responder bank is zeros, so the QP
       keeps its state. ``QP_FATAL`` with cause 10 tells software.
   * - Page-table reads that keep failing
     - A failed page-table line is not installed, and the lookup waiting on it reads it again. A
       region whose page table always fails holds its lookup, and with it its QP, for good.
   * - Deferred ring entries whose read fails
     - The entry is dropped, and its QP keeps ``in_defer_ring`` set, so its doorbells do not
       append it again and it waits until software resets it. A flush that the QP owed is never
       handed over, so its flush-error CQEs are not written.
   * - Failed invalidation writes
     - When the key entry write of an invalidation fails, the invalidation is reported as failed,
       but the key's slot is emptied as after any invalidation, so the next lookup reads the host
       entry, which is still valid, and the region stays usable until software deregisters it
       again.
   * - One host failure waiting per unit
     - Each unit keeps one failure that waits for its event or ERR request (the builder two, the
       completion unit's SRQ queue two). A further failure in that time is counted in
       ``HOST_ERRORS`` only.
   * - Local invalidates hold the scheduler's packet lane
     - A local invalidate waits at the head of the scheduler's packet lane, which is shared by all
       QPs, for its whole invalidation, a few microseconds with a key miss and the DMA fence, and
       it is only queued into an empty lane. Other QPs send only retransmissions meanwhile.
   * - One retransmission at a time in its own lane
     - The scheduler's retransmission lane and its output register hold one packet each, and only
       a QP marked by a rewind is picked for the lane. When the lane is full, another rewound QP
       can be picked for the packet lane, which ends its mark, and the rest of its retransmission
       then queues behind other QPs' packets as before.
   * - Rewind mark of a freed entry
     - The mark is cleared by a pick, not when an entry leaves the table. An entry that leaves with
       its mark set gives the first packet of the next QP to take it the retransmission lane once.
   * - Room check in the cycle of a swap
     - The DMA checks landing room one cycle ahead, against the request offered the cycle before.
       When the scheduler offers a retransmission in place of a waiting packet read, the first
       check uses the room of the read it replaced. That room includes the one-MTU reserve, so the
       retransmission fits whenever the replaced read would have.
   * - Invalidations wait for the scheduler's whole packet port
     - From the cycle after it accepts a request, the invalidation engine waits until every lookup
       that was in the scheduler's packet port then has been taken, up to four, whatever their
       keys. Those of other keys are answered without the invalidation, so this costs time only.
   * - Error completions behind UC and UD sends
     - A local error completion waits until every UC or UD completion already handed to the
       builder is back, and no further UC or UD last packet is handed over meanwhile, so such
       traffic on all QPs pauses for up to a few packet times.
   * - Transmit job queues in flops
     - The builder queues compact jobs, 533 bits before the UC and UD send completions and 78 bits
       more now that such a completion rides on its last packet's job. It had 18,147 flip-flops in
       ``make synth-txb`` at 533 bits (22,838 with whole jobs) and was not measured again. A third
       of them are the 12-beat link FIFO that covers the ICRC latency, and the eight ACK queue
       entries keep the whole path of each ACK. The scheduler's two-job output buffer still holds
       ``tx_job_t``.
   * - Responder descriptor RAM
     - The responder's 32-entry intake holds 291-bit descriptors, 17.4 Kbit of RAM against the
       8 Kbit receive WQE cache line of the budget.
   * - Receive drop counter for a full buffer
     - ``DROP_BUF_FULL`` is never counted, because the receive stream is back-pressured instead.
   * - SEND with Invalidate waits for the invalidation engine
     - The responder holds the QP lock, and with it all receive processing, until the translation
       unit accepts the invalidation. If another invalidation is running, that can take its whole
       drain and DMA fence, a few microseconds. The fence waits for payload reads that wait for
       landing space, which the transmit path frees, so in a corner case receive processing waits
       on the transmit path, against the first progress rule. With two engines back to back, both
       in that state with full links, this could deadlock. No test has met it.
   * - Invalidation drain reaches other keys
     - An invalidation waits for the responder, the atomic unit and requester completion to use or
       drop every translation they hold at acceptance, whatever their keys, because they do not
       report which key each one belongs to. Heavy receive traffic, atomics waiting on the address
       lock and READ responses being placed therefore lengthen every invalidation.
   * - Receive WQEs of a destroyed SRQ in the intake
     - ``DESTROY_SRQ`` clears the SRQ's receive WQE cache entries and takes the second WQE of every
       pair read in flight out of the cache, but a first WQE already landed for a packet in the
       intake keeps its key (SRQ number and index). If a packet of a QP still on that SRQ is in the
       intake across ``DESTROY_SRQ`` and ``CREATE_SRQ``, it can take the old WQE. The verbs rules
       forbid destroying an SRQ with QPs on it, and no test does so.
   * - Pair reads across a clear
     - In the cycle of any epoch note or ``DESTROY_SRQ``, every receive WQE pair read in flight
       loses its second half, whatever its queue, so a busy responder reads some WQEs twice after
       each rewind of any QP.
   * - Unused fields of context lock and unlock requests
     - The doorbell unit's locks carry the line and data of its previous request, and unlocks
       from the doorbell unit and the responder carry write data. Only the fields that
       ``design.rst`` lists are zero and checked.
   * - Duplicate READs and the order of responses
     - An ACK queued before a duplicate READ arrived may still leave ahead of its responses, so the
       wire checker holds an ACK or NAK behind them only when it shows that it was made after the
       duplicate: its PSN lies beyond the expected PSN less one at the duplicate's arrival, more
       ACKs at that PSN leave than the model had made by then, or the duplicate's first response
       packet has already left. A late ACK that the responder coalesced into an earlier one passes.
   * - The last READ response holds the decision stage
     - Requester completion's shared decision stage waits for the last response of a READ to
     - Two modules hold more than about 600 lines of logic: the scheduler's active table
       (``cps_sch_table``) and the read responder's top (``cps_rdr``, mostly ports and instances).
   * - Loose checks of READ responses
     - The payload length of a First or Middle READ response is not checked against the MTU, and
       a Last or Only response shorter than the rest of the READ completes it. A READ response or
       atomic ACK dropped by the response checks leaves the WQEs before it retired but ``una_psn``
       where it was, so the next ACK moves it.
   * - READs and atomics outstanding across a park
     - The scheduler counts outstanding READs and atomics in its active entry, not in the context.
       A QP parked for an RNR wait rewinds first, so it has none outstanding when it leaves, and
       the count starts again from zero.
   * - Cover points only in the unit tests
     - The top-level Verilator builds bind no checkers, so the checkers' cover properties are counted
       in the unit tests alone. The checkers of the doorbell unit, the context cache, the packet
       builder and parser, requester completion, translation and the completion unit have no cover
       property, so those units have no cover point at all.
   * - Proof sizes against the engine
     - The context lock is proved for 4 clients and 4 lines with holds of at most 2 cycles, and its
       grant bound of 10 cycles holds only there. The checker bound into the engine allows 8,192
       cycles, because holders wait on host memory. The PSN comparison's symmetry under swapped
       inputs has no assertion of its own in the checker, and follows from its before and after
       assertions.
   * - Timeouts seen by the shadow model
     - A shadow model keeps no time, so the testbench tells it of a transport timeout when the
       engine resends ``una_psn``, or an ``una_psn`` that an ACK moved on in the last 20 µs, with
       no NAK to explain it. Only the earliest time of such a timeout is checked, with 10 µs of
       slack for the wait between the builder and the link, so a timeout that comes late passes.
       The shadow then spends a retry at its own ``una_psn``, which can differ from the engine's
       count when the ACK lands just after the timeout.
   * - Where recovery latency is measured
     - From the NAK's last beat on the receive stream to the retransmission's first beat taken by
       the link model, which holds two frames and paces at 100 Gb/s. The lost ACK is measured on an
       idle link from the last request's first beat, which leaves after the timer restarted.
   * - Link addressing
     - Multicast and permissive DLIDs are not supported, and QP0 and QP1 get no special treatment.
   * - Event write rate
     - Each event entry waits for the B responses of the CQEs written before it, and only two
       events wait at a time. A third event, with the CQEs behind it, waits in turn, so a burst of
       events separated by CQEs runs at about two events per host write latency.
   * - One event queue
     - The CQ context's ``eqn`` is ignored, and every event goes to the one queue and MSI that the
       registers give.
   * - Local error behind outstanding RC WQEs
     - When an RC WQE fails its local checks while earlier WQEs of the QP wait for their ACK, the
       specification moves ``sq_ci`` past the failed WQE and then flushes from ``sq_ci``, which
       leaves the earlier WQEs without a CQE. The endpoint model writes the error CQE first and
       flushes the earlier ones after it, out of SQ order. No test posts this case, so neither
       behaviour is checked.
   * - PSNs after SQE
     - The specification does not say whether a failed or flushed UC or UD WQE uses up PSNs, so
       ``sqe_uc_ud`` and ``host_error_outcomes`` match the UC and UD packets sent after SQE to the
       model's by their contents.
