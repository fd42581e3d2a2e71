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
   * - Read and atomic responder
     - A received READ or atomic request is dropped and counted in ``DROP_UNSUPPORTED``. READ and
       atomic WQEs are sent, but their responses are dropped by requester completion, so such a
       WQE never completes and its QP stays active.
   * - Implicit NAK for READ and atomic requests
     - An ACK or NAK beyond an unanswered READ or atomic should rewind to it and never complete it.
       Requester completion does not apply this rule yet, because the retire records do not say
       where the scheduler stopped at such a WQE and no READ response is placed yet.
   * - Flush on entering ERR
     - Outstanding and posted WQEs of a QP that enters ERR get no flush-error CQE.
   * - SQD drain, and the ``SQ_DRAINED`` and ``LAST_WQE_REACHED`` events
     - SQD drains nothing. The two event types are defined, but no unit raises them, because SQD
       drain and the flush on entering ERR are not built.
   * - Responder epoch and owed ACKs
     - The design-review rules R1, R4 and R5 and finding 1 belong to the read and atomic
       responder and stand in the design for when it is built into the engine.
   * - Read and atomic responder in the engine
     - ``cps_rdr`` is built and passes its own unit testbench (READ segmentation, duplicate READ
       restart, atomics under the address lock, the replay cache and the resource ring), but it is
       not instantiated in ``cps_engine`` yet. It has no deferred read ring, so a full 32-entry
       window holds its request port, and the window entry carries the whole path (455 bits,
       14.2 Kbit against 6 Kbit in the budget).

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
     - -382 ps on the whole engine after this version's merge, all of it in one path: from the DMA's
       read front (``check_job_q``), through the combinational ready of the payload request port,
       into the scheduler's go-back-N state (``u_recov.head_first_q``). Every other unit meets the
       clock in the same run (context cache +67 ps, responder +87 ps, DMA +136 ps, requester
       completion +330 ps). Registering the payload request's ready, or the scheduler's use of it,
       is the next step.
     - ``make synth``
   * - SRAM at the default parameters
     - 640 Kbit
     - 643.9 Kbit of macros. The WQE store takes 96 Kbit of macros for its 80 Kbit, and the DMA
       write park and the responder's descriptor RAM have no line in the budget.
     - ``make synth``
   * - Flop arrays
     - 40 Kbit
     - 114.5 Kbit, the scheduler's active table and go-back-N state (36.7 Kbit), the DMA (18.1),
       the responder (17.4) and the builder's job queues (13.8) the largest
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
       append it again and it waits until software resets it.
   * - Failed invalidation writes
     - When the key entry write of an invalidation fails, the invalidation is reported as failed,
       but the key's slot is emptied as after any invalidation, so the next lookup reads the host
       entry, which is still valid, and the region stays usable until software deregisters it
       again.
   * - One host failure waiting per unit
     - Each unit keeps one failure that waits for its event or ERR request (the builder two, the
       completion unit's SRQ queue two). A further failure in that time is counted in
       ``HOST_ERRORS`` only.
   * - Local invalidates hold the scheduler's issue stage
     - A local invalidate waits at the head of the scheduler's issue queue, which is shared by all
       QPs, for its whole invalidation, a few microseconds with a key miss and the DMA fence, and
       it is only queued into an empty issue queue. Other QPs send nothing meanwhile.
   * - Error completions behind UC and UD sends
     - A local error completion waits until every UC or UD completion already handed to the
       builder is back, and no further UC or UD last packet is handed over meanwhile, so such
       traffic on all QPs pauses for up to a few packet times.
   * - Transmit job queues in flops
     - Each job-queue entry holds the whole job, 854 bits before this version and 932 now that a
       UC or UD completion rides on its last packet's job, so the builder had about 22,800 flops,
       most of the 40 Kbit budget for flop arrays, and now has about 700 more. Only a UC or UD
       last packet uses the 78 completion bits, and the number was not measured again with
       ``make synth``.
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
     - ``make mutants``, which CI runs, kills 32 of the 34 rows of ``dv/mutants/mutants.csv``.
       Rows 5, 25 and 39 left the table in this version because the host error, GRH and SRQ event
       work changed their lines. Row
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
   * - Recovery cases with READs and atomics
     - The go-back-N model's counterexamples for owed ACKs, implicit NAKs and duplicate atomics
       have no top-level test, because the engine sends no READ or atomic requests yet and the
       endpoint model has no READ or atomic requester.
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
