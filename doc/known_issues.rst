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
       table instead of the host ring. An ACK owed behind them waits with them. Intake still
       waits on the window, and with it the responder's ACK stage and then its lock stage, in
       four cases: a request of a ninth QP while all eight header entries are taken, an ACK,
       atomic or duplicate READ that finds the window full, a duplicate READ or an atomic of a QP
       with deferred READs, and a second owed ACK of such a QP. For example, an atomic behind 16
       deferred 64 KB READs of its QP holds the receive stream until the last of them is back in
       the window, against the first progress rule. Nothing is dropped.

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
   * - ``lossy_random_rd`` on seed 6 (``CPS_SEED``, outside the CI selection)
     - Engine B's responder stops freeing its receive-buffer slots at about 45 µs, with READs,
       fetch-and-adds, SENDs and WRITEs of QPs 201 and 203 taken and never finished. The 16 KB
       buffer is full by 108 µs and the receive stream stops, so B's requester completion gets no
       more responses and QP 203 runs out of retries. Seeds 1 and 3 pass. The responder side has
       not been traced further.
   * - ``lossy_random_atomics``
     - On its CI seed, engine A's responder answers nothing on either QP after 101.4 µs. Just
       before, a fetch-and-add of QP 302 waited behind earlier atomics of both QPs, and the 1 B
       READ request behind it arrived twice because the link duplicated it. The compare-and-swap
       sent to QP 300 at 99.2 µs and every request of QP 302 from the fetch-and-add on stay
       unanswered, although the peer resends them on each timeout.
       ``duplicate_read_behind_atomics`` posts that pattern on its own and passes, so the trigger
       is not known yet.
   * - ``busy_qps`` at the default build (outside the CI selection)
     - With 96 busy QPs on 64 active entries every QP progresses evenly, but only 6 to 8 of 20
       messages per QP had completed at the stated bound of 254 µs (about 2.6 million messages a
       second). The minimum build's version, in CI, passes. Every message of the test registers its
       own memory region, so every translation misses the key and translation caches and takes two
       host reads, about 196 cycles at the test's 200 ns host latency. The translation unit holds one
       lookup per port, and cycle counters bound into the units for one run (not kept in the
       repository) show the sender's issue stage waiting on a translation for 99% of the run and
       the receiver's lock stage waiting on one (an R_Key or receive-buffer key check) for 92%.
       Meeting the bound needs several lookups in flight per port, and key checks that the
       responder starts from its intake, ahead of the lock stage, as it does its receive WQE reads.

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
   * - Line and branch coverage of ``rtl/``, and the checkers' cover points
     - 90% of lines and of branches, every cover point hit
     - 94.2% of lines and 89.8% of branches, from part of the suite only: the unit tests of the
       packet path, the read responder at 16 resources, the context cache, the scheduler,
       requester completion, the responder and the DMA, and the top-level ``basic_ops``,
       ``psn_wrap`` and ``read_duplicate_mid_response`` at the default build. The whole suite has
       not been run with coverage. The cover point ``rtl/chk/cps_rsp_place_chk.sv:29`` (GRH
       placement) is never hit, because the responder's unit test sends no UD SEND with a GRH,
       and the top-level builds, where ``ud_grh`` sends them, bind no checkers.
     - ``make coverage``
   * - Timing at 333 MHz, ASAP7 slow corner, synthesis only (met)
     - 0 ps slack
     - +32.8 ps on the whole engine, in the context cache's bank read (``rd_row_q``). The worst path
       of each unit in the same run is listed in the README. The margin is thin: the run before,
       with the translation pipeline's page-size select still on one flop, gave -8.1 ps there, and
       an earlier run of the same translation RTL gave +137.9 ps, as the rest of the netlist moved.
       Synthesized alone, under 1,200 ps spent outside every border port, the scheduler missed by
       150 ps before this version's merges (``make synth-units`` was not run again), and requester
       completion meets the clock with 76.7 ps to spare (``make synth-rqc``).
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
     - 131.0 Kbit: the scheduler 37.8, the DMA 18.4, the read and atomic responder 16.5, the
       builder 14.0, the responder 11.9, translation 11.5 and the context cache 8.4. Queuing compact
       jobs took the builder from 22,838 to 18,147 flops (``make synth-txb``), and the completion
       fields added to every job later put part of that back.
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
     - 1.34 µs past a 65.5 µs timeout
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
   * - Dropped duplicate atomics
     - ``rdr_rsp_dup_drop`` and ``rdr_rsp_dup_miss`` are not counted in any counter.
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
   * - SQD with an RNR wait
     - A QP parked for an RNR wait when it enters SQD is not admitted at its wake tick, because the
       scheduler admits only QPs in RTS. It stays parked, with its NAKed message unsent, and raises
       no ``SQ_DRAINED`` until it returns to RTS.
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
     - The active table, its WQE lists and go-back-N state and the store bookkeeping are 36.7 Kbit
       of flop arrays at the default build, nearly the whole budget for the engine's flop arrays.
       The per-entry context fields (64 x 136 bits) are the largest part. Two of them are read
       for every entry at once and the rest at three index ports, and a RAM for the 127 bits that
       only the segmenter, the fetch and the walker read would take two 64 x 64 register files
       (8 Kbit of macros), more than the SRAM budget has left once the read response window
       joins, so they stay in flops. The SQD drain boundary adds 17 bits per entry (1.1 Kbit at the
       default build).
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
   * - Local invalidates hold the scheduler's issue stage
     - A local invalidate waits at the head of the scheduler's issue queue, which is shared by all
       QPs, for its whole invalidation, a few microseconds with a key miss and the DMA fence, and
       it is only queued into an empty issue queue. Other QPs send nothing meanwhile.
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
   * - Mutant row 17 is waived
     - ``dv/mutants/mutants.csv`` has 36 rows. Rows 5, 10, 25, 39, 41 and 42 left the table because
       this version rewrote or moved their lines, and rows 44 to 47 were drawn for the read
       responder's deferral, the flush stream and the atomic hold. Before the deferral was merged,
       ``make mutants`` killed 32 of the 34 rows then in the table, with rows 17 and 42 surviving
       under their waivers. Rows 44 to 47 were killed on their own after it.
       Row 17 survives under its waiver: the fault only sets the halt flag and epoch of a free
       scheduler entry, which allocation overwrites before anything reads them. No equivalence
       proof is used.
   * - Modules past the split size
     - Two modules hold more than about 600 lines of logic: the scheduler's active table
       (``cps_sch_table``) and the read responder's top (``cps_rdr``, mostly ports and instances).
   * - Unused fields of context lock and unlock requests
     - The doorbell unit's locks carry the line and data of its previous request, and unlocks
       from the doorbell unit and the responder carry write data. Only the fields that
       ``design.rst`` lists are zero and checked.
   * - Initiator depth of 16
     - ``max_rd_atomic`` is four bits wide, so a QP can have at most 15 READs and atomics
       outstanding although a responder can grant 16 resources. ``reads_outstanding`` therefore
       posts sixteen READs per QP with an initiator depth of 15.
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
     - The scheduler counts outstanding READs and atomics in its active entry, not in the context
       (``rd_atomic_out`` is never written). A QP parked for an RNR wait rewinds first, so it has
       none outstanding when it leaves, and the count starts again from zero.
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
