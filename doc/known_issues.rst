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
   * - Flush on entering ERR
     - Outstanding and posted WQEs of a QP that enters ERR get no flush-error CQE.
   * - SQD drain, and the ``SQ_DRAINED``, ``SRQ_LIMIT`` and ``LAST_WQE_REACHED`` events
     - SQD drains nothing. The three event types are defined, but no unit raises them, because SQD
       drain, SRQ limits and the flush on entering ERR are not built.
   * - Local invalidate WQE
     - The send opcode 8 is not handled by the scheduler, so a local invalidate WQE does not
       invalidate its key.
   * - Reaction to host bus errors
     - The DMA counts every read or write answered with a response other than ``OKAY`` and flags it
       to the unit that asked (the ``error`` bit of a read response or payload beat, and the error
       flag beside each write-done pulse). No unit acts on the flag yet: the QP does not go to ERR
       with a local error CQE, no event is raised, and a command does not fail. Failed read data is
       used as it is.
   * - Deferred read ring
     - Not built, and the read-response window is not refilled from the resource ring. When the
       32-entry window or its 8-entry QP header table is full, the read responder holds its request
       port, the responder's ACK stage and then its lock stage wait, and the receive stream is
       back-pressured. For example, three QPs with 16 outstanding 64 KB READs each fill the window
       while the builder sends the first responses, so requests and ACKs of every QP behind them
       wait on the transmit path, against the first progress rule. Nothing is dropped.
   * - UD receive details
     - The GRH of a UD packet is not placed in the first 40 bytes of the receive buffer, and the
       receive CQE has no field that says a GRH was present.

Failing tests
-------------

Each of these stays in the suite and is marked as a known issue, so it runs and reports without
failing CI.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``cq_overflow``
     - The QP whose CQE did not fit goes to ERR, but without the flush its remaining WQEs produce
       no discarded completions, so ``CQ_DISCARDS`` is lower than the specification implies.
   * - ``nak_held_in_queue``
     - The first retransmission leaves about 850 cycles after the sequence-error NAK reaches the
       receive port on an otherwise idle engine, against 64 cycles plus one host read. The
       scheduler's one translation port holds a lookup of a packet that the rewind made stale,
       and in this test every new WRITE misses both the key and the page-table caches, so the
       retransmission's lookup waits up to two host reads for it. The same two reads per new
       WRITE limit an idle QP to one 900 B packet every 2.15 µs, as before this version.
   * - ``one_retry_per_lost_read_response``
     - After the requester's implicit NAK sends the READ and the WRITE behind it again, the responder
       sends the ACK of the duplicate WRITE between the First and Last responses of the duplicate
       READ, against the rule that responses of one QP leave in PSN order. The requester has taken
       the First response, so the ACK lies beyond a new gap and is a second implicit NAK, which asks
       for the READ's last packet again. ``REWINDS`` is 2 against 1.
   * - ``lost_read_retry``
     - A READ's Last response is lost, the WRITE's ACK behind it is taken as an implicit NAK, and
       the request that asks for the last packet again is lost too. The ACKs that follow are the
       same gap and are dropped, as specified, but the transport timer never fires afterwards, so
       nothing is sent again and the QP's three WQEs never complete. The random test
       ``lossy_random_rd`` passes on its CI seed but hangs on seeds 3 and 6 (``CPS_SEED``). Seed 3
       shows this pattern, and seed 6 was not traced.
   * - ``busy_qps`` at the default build (outside the CI selection)
     - With 96 busy QPs on 64 active entries every QP progresses evenly, but only 6 to 8 of 20
       messages per QP had completed at the stated bound of 254 µs (about 2.6 million messages a
       second). The minimum build's version, in CI, passes.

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
     - 99.19 and 99.17 Gb/s
     - ``make perf``
   * - 64 B inline RC SENDs over 64 QPs
     - 25 Mpps
     - 16.38 Mpps
     - ``make perf``
   * - Timing at 333 MHz, ASAP7 slow corner, synthesis only
     - 0 ps slack
     - -76.9 ps on the whole engine with the read responder in (-28.7 ps in a run before the
       last small changes), all of it in one path: from the DMA's read front (``check_job_q``),
       through the combinational ready of the payload request port, into the scheduler's go-back-N
       state (``u_recov.head_first_q``). Every other unit meets the clock in the same run (read
       responder +86 ps, responder +141 ps, DMA +181 ps, translation +91 ps, requester completion
       +148 ps). Registering the payload request's ready, or the scheduler's use of it, is the
       next step.
     - ``make synth``
   * - SRAM at the default parameters
     - 640 Kbit
     - 651.1 Kbit of macros with the read responder in the engine. The WQE store takes 96 Kbit
       of macros for its 80 Kbit, and the DMA write park and the responder's descriptor RAM
       (11.5 Kbit, grown by 64 bits an entry for the atomic compare value) have no line in the
       budget. The read-response window is 32 x 182 bits, 5.8 Kbit of macros against its 6 Kbit.
     - ``make synth``
   * - Flop arrays
     - 40 Kbit
     - 133.9 Kbit, the scheduler's active table and go-back-N state (36.7 Kbit), the responder
       (19.4), the DMA (18.4), the read responder (15.8, half of it its 8-entry queue of cut
       response packets, which holds whole builder jobs) and the builder's job queues (14.6) the
       largest
     - ``make synth``
   * - Recovery latency after a dropped 4,096 B packet under the 8-QP WRITE load
     - 64 cycles plus one host read (397 cycles at 1 µs)
     - 1,005 cycles from the NAK's last beat at the receive port to the retransmission's first
       beat. Requester completion's share is 12 cycles, and the scheduler's, from the retire
       request to the payload read, 12 cycles with a 3-cycle translation plus 3 per WQE the NAK
       retires. Under the load the retransmission waits about 200 cycles for its pick and about
       330 cycles in the issue queue, which is shared by all QPs and kept in order, behind
       packets of other QPs whose payload reads wait for the DMA. Its payload then lands in one
       host read.
     - ``make perf`` (``perf_recovery``), ``make test`` (``nak_latency``, ``rewind_mid_message``)
   * - Recovery latency after a lost ACK (met)
     - one timer tick (4.095 µs) past the programmed timeout
     - 1.61 µs past a 65.5 µs timeout
     - ``make perf`` (``perf_recovery``)

Weaknesses found by review, by tests and by reading the design
--------------------------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Weakness
     - Detail
   * - ACKs behind pending READ and atomic responses
     - While a QP holds a responder resource, each of its ACKs and NAKs takes a read-response window
       entry and is not coalesced, so a stream of WRITEs with AckReq behind a long READ fills the
       window faster.
   * - ACK behind a duplicate READ
     - A duplicate READ holds no resource, so an ACK of a later request of the QP goes to the ACK
       queue and can leave before the duplicate's responses. The requester then takes it as an
       implicit NAK and asks again.
   * - SENDs and WRITEs behind an atomic
     - The wait for an open atomic is at the head of the responder's placement queue, so it holds
       the placement of every QP behind it for the atomic's host read and write. The table of QPs
       with atomics open has eight entries, and a ninth QP's atomic waits before its lock.
   * - Invalidation and READ or atomic in flight
     - The translation unit waits for the lookups of the read responder and of requester completion
       that are in the unit when an invalidation is accepted, but not for their payload reads,
       atomic writes or placements that follow the answer, as it does for the responder's
       placements. An access translated just before an invalidation can still reach host memory
       after the invalidation is reported.
   * - Dropped duplicate atomics
     - ``rdr_rsp_dup_drop`` and ``rdr_rsp_dup_miss`` are not counted in any counter.
   * - Re-creating a QP resets its epoch
     - ``CREATE_QP`` sets the epoch to 0, so a transmit job of a destroyed QP that also had epoch 0
       could still be sent after a quick re-create, and the receive WQE cache, which is keyed by
       QPN and epoch (and by SRQN alone for an SRQ), can hit an entry of the old object.
   * - Timer check in flight
     - A timer check that has left the wheel is not withdrawn by a send note that arrives before
       its lane decides, so a packet sent in those few cycles does not restart the timer and the
       timeout may come up to the lane's latency early.
   * - ACKs behind a rewind
     - After a rewind the outstanding range ends at the retransmission's send point, not at the
       highest PSN sent, so an ACK for a packet sent before the rewind is dropped until the
       retransmission reaches it. Recovery is slower than it could be on a lossy link, and a NAK
       repeated by the link rewinds and spends a retry again.
   * - CQEs posted under the QP lock
     - Requester completion posts a WQE's CQE while its lane holds the QP's lock. If the completion
       unit stops taking CQEs because its error queue to the command unit is full, and the command
       unit waits for that QP's lock to apply an earlier error, the three wait on each other. It
       needs CQ overflows on two other CQs pending at once, and has not been seen in a test.
   * - Timeout codes and RNR delays
     - Timeout codes above 14 act as 14 (67 ms at the default tick), and RNR delays above 32,767
       ticks (codes 0 and 28 to 31) are cut to 32,767 ticks, because ticks are 16 bits wide.
   * - Recovery lead
     - ``RECOVERY_LEAD`` is applied within the tick before the expiry only, so a lead of one tick
       or more checks the timer at the start of that tick.
   * - Retransmissions after an RNR park
     - The PSN a QP had reached before its rewind is not kept in the context, so after a park the
       resent packets go to the request queue with ``retx`` clear. They are sent in PSN order
       either way.
   * - QPs waiting on a transport timeout
     - Such a QP keeps its active entry, pinned line and WQE store entries for the whole wait,
       because the timer wheel runs over active entries. Only RNR waits are parked.
   * - Scheduler flop arrays
     - The active table, its WQE lists and go-back-N state and the store bookkeeping are about
       40 Kbit of flops at the default build (the go-back-N state adds 4.4 Kbit and the wake list
       0.5 Kbit), the whole budget for the engine's flop arrays. Only the duplicated QPN was taken
       out. The per-entry context fields (about 9 Kbit) could move to a RAM that the segmenter
       reads, at the cost of one more pipeline stage.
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
   * - UC and UD send completions
     - They are posted once the last packet's payload read is issued, not once it has been sent.
   * - Transmit job queues in flops
     - Each job-queue entry holds the whole 854-bit job, so the builder has about 22,800 flops,
       most of the 40 Kbit budget for flop arrays.
   * - Responder descriptor RAM
     - The responder's 32-entry intake holds 291-bit descriptors, 17.4 Kbit of RAM against the
       8 Kbit receive WQE cache line of the budget.
   * - Reads past the end of the WQE store's bookkeeping arrays
     - Synthesis lint (``make elab``) warns that five reads of the scheduler's 160-entry store
       arrays (``cps_sch_store``) can pass their end. The index is a store entry number, which
       never reaches 160, but no assertion says so yet.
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
     - An invalidation waits for the responder to place or drop every translation it holds at
       acceptance, whatever their keys, because the responder does not report which key each one
       belongs to. Heavy receive traffic therefore lengthens every invalidation.
   * - Mutant rows 17 and 42 are waived
     - ``make mutants``, which CI runs, kills 35 of the 37 rows of ``dv/mutants/mutants.csv``. Row
       17 survives under its waiver: the fault only sets the halt flag and epoch of a free
       scheduler entry, which allocation overwrites before anything reads them. Row 42 survives
       under its waiver: it moves the last PSN that the read response window keeps for a READ whose
       length is a whole number of MTUs one PSN too far, and the duplicate cut, its only reader,
       then gives the same result. No equivalence proof is used. Rows whose lines went away in
       this version's changes left the table by its rule, and rows for requester completion,
       translation, the completion unit and the read and atomic responder were drawn.
   * - Four-state simulation of some unit testbenches
     - The scheduler and requester-completion testbenches read undefined values on the assertion
       simulator (RAMs never written, request fields that the interface leaves undefined, an
       unreset data register), so ``make test-sva`` fails on them. They pass on Verilator.
   * - Unused fields of context lock and unlock requests
     - The doorbell unit's locks carry the line and data of its previous request, and unlocks
       from the doorbell unit and the responder carry write data. Only the fields that
       ``design.rst`` lists are zero and checked.
   * - Initiator depth of 16
     - ``max_rd_atomic`` is four bits wide, so a QP can have at most 15 READs and atomics
       outstanding although a responder can grant 16 resources. ``reads_outstanding`` therefore
       posts sixteen READs per QP with an initiator depth of 15.
   * - Duplicate READs and the order of responses
     - The wire checker holds every ACK and NAK of a QP behind the responses of its pending new
       READs and atomics, but not behind the responses of a duplicate READ, which the specification
       lets a later duplicate cut short. An ACK that passes a duplicate's responses is caught only
       by its effect, an extra implicit NAK at the requester.
   * - Checks of READ and atomic timing
     - The fence and initiator-depth checks of ``rd_fence_and_depth`` compare when a request left
       the engine with when the last beat of a response entered the other engine. A request that
       leaves in the same cycle as the response arrives counts as after it.
   * - The last READ response holds the decision stage
     - Requester completion's shared decision stage waits for the last response of a READ to
       reach the DMA before it retires the READ, about 70 cycles for 4 KB, and an atomic ACK waits
       for any placement still running. ACKs of other QPs wait behind them.
   * - Local buffers of READ responses and invalidation
     - Requester completion does not report its translations to the invalidation drain, as the
       responder's placement does, so an invalidation of a local key can be reported while a READ
       response is still being written through it.
   * - Loose checks of READ responses
     - The payload length of a First or Middle READ response is not checked against the MTU, and
       a Last or Only response shorter than the rest of the READ completes it. A READ response or
       atomic ACK dropped by the response checks leaves the WQEs before it retired but ``una_psn``
       where it was, so the next ACK moves it.
   * - READs and atomics outstanding across a park
     - The scheduler counts outstanding READs and atomics in its active entry, not in the context
       (``rd_atomic_out`` is never written). A QP parked for an RNR wait rewinds first, so it has
       none outstanding when it leaves, and the count starts again from zero.
   * - Timeouts seen by the shadow model
     - A shadow model keeps no time, so the testbench tells it of a transport timeout when the
       engine resends ``una_psn`` with no NAK to explain it. A timeout that the engine takes while
       an ACK is on its way in would be reported as an unexplained rewind.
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
   * - Events after a dropped QP-fatal event
     - A QP-fatal event dropped on a full event queue is not raised again. Software learns of it
       only from ``EVENT_DROPS``, and no command reads a QP's state back.
