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
   * - Deferred request ring entries
     - The architecture's deferred read ring holds 4 B QPNs and leaves the requests in their
       resource ring slots. The read responder writes whole requests (128 B) to its ring instead,
       because ACKs, NAKs and duplicates have no slot and a ninth QP's header has no place on chip.
       The ring's base register is the deferred read ring's, and its size is set in
       ``DEFER_READ_LOG_SIZE``.
   * - Pipelined responder lock stage
     - The responder's context port keeps five requests in flight, but the responder still issues
       one at a time and ties its answer-room input high, so the small-message rate is unchanged.
       The cache's ``line_wanted`` output and the tag stage's starved-set count, which only the
       lock stage's bypass needs, are not built, and the pipeline model of ``make model`` does not
       have the new port.

   * - Top-level test of the synthesized netlist
     - No target runs a top-level test on the netlist of ``make synth``. In a trial outside the
       repository's targets, the simulator took the two engines' netlists with the platform's
       cell models and our RAM models in about 95 s and 11 GB and then ran about 0.75 cycles a
       second, so a short test that only checks the ports in reset passed in 3 minutes, while
       ``basic_ops`` (about 38,000 cycles) would take some 14 hours. Verilator ran out of memory
       on one engine's netlist.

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
     - The first retransmission leaves 429 cycles after the sequence-error NAK reaches the receive
       port on an otherwise idle engine, against 397 (64 cycles plus one host read of 1 µs). In one
       run with probes printed in requester completion (not kept in the repository), it offered
       the rewind 14 cycles after the receive parser offered it the NAK (44 before its lanes kept a
       QP's lock for the next event), and the scheduler issued the payload read 18 cycles later.
       With the 333 cycles of the host read and the builder's 27 cycles to the link measured in an
       earlier run, that leaves about 37 cycles from the NAK's last beat to the parser's offer,
       which was not traced. The parser's share and the return path now set the figure.
   * - ``long_read_16m_beside_others`` (full run)
     - With a 16 MiB READ streaming, the other QPs' READs (at most 6.1 µs) and SENDs (4.4 µs) meet
       the 7.3 µs bound, but seven of the 16 fetch-and-adds take 7.4 to 10.0 µs, both atomics of
       rounds 2, 4 and 6 and one of round 7. Before the read responder interleaved its responses
       they waited up to 1,352 µs. The 1 MiB case passes with 6.8 µs for its atomics. Where the
       extra 2.7 µs is spent was not traced.
   * - ``atomics_beside_held_send``
     - No SEND of the eight QPs that arrived after the held SEND was completed before it. The held
       SEND waited 4.9 µs, and the arrival times of the other SENDs against that window were not
       traced, so it is not known whether they arrived in time or waited behind it. The unit test
       ``atomic_hold_own_qp`` shows another QP's WRITE and READ passing a held WRITE. The
       fetch-and-adds that ran in reverse order here and in ``atomics_two_qps_in_flight`` came
       from deferred request ring reads that passed each other, and are fixed.
   * - ``rnr_waits_beyond_wake_list`` (outside the CI selection, about 35 minutes a run)
     - The free QP meets its bound (42 µs alone, 52 µs beside the 36 waiting QPs), but 600 µs
       after the receives are posted the waiting QPs still lack 94 of their 360 SEND completions,
       each with 7 to 9 of its 10 done. The design before every RNR wait was parked left 98
       missing, so the shortfall is not caused by the ring. Where the time goes was not traced.
       The scheduler's unit test ``rnr_wake_list`` shows a QP beyond the wake list leaving the
       table and resuming at its wake tick.
   * - ``busy_qps`` at the default build (outside the CI selection)
     - With 96 busy QPs on 64 active entries every QP progresses evenly, but at the stated bound
       of 254 µs the receiver had written 833 of its 960 receive CQEs and the sender had 1,693 of
       its 1,920 completions. Before the responder's key checks started from its intake, the sender
       had 417. The minimum build's version, in CI, passes. Every message of the test registers its
       own memory region, so every translation misses the key and translation caches and takes two
       host reads, about 196 cycles at the test's 200 ns host latency. These figures are from a run
       with the responder's early key checks and four lookups in flight on its translation port,
       as on the scheduler's. The responder's port is now back at one lookup (see the row on it
       below), and ``busy_qps`` was not run again with that. The bound allows 44 cycles a message
       (1,920 messages in 254 µs), and both engines ended at about 50. Four lookups of 196
       cycles would allow one every 49, which fits, but the earlier receiver, with one lookup at a
       time, averaged 73 cycles a message, so most lookups must take less than 196 and the limit
       may lie elsewhere, such as the lock stage taking packets in order or the peeks sharing its
       context port. Which it is was not traced. The scheduler's lookups in flight and the
       responder's early key checks were this bound's second and third attempts, and it stays
       open.
   * - ``error_nak_quantum_spent`` (minimum build)
     - Each of the three QPs has spent its quantum, and after the sequence-error NAK at PSN 12 it
       leaves its entry and is appended to the deferred ring behind the three waiting QPs, which
       take the freed entries. Every error NAK at PSN 14 is held as it should be, but the QP is
       admitted again only once an entry is free. The peer places one WRITE every 2.1 µs, because
       every message registers its own memory region and misses the translation caches, so the
       waiting QPs get their first ACK about 45 µs after their admission. They keep their entries
       until they park on the transport timer, and the test counts those parks as timeouts. 30 µs
       after the NAKs, WRITEs 12 to 14 have no CQE and no ``QP_FATAL`` has been raised, where
       WRITE 14 must end with the NAK's status within 5 µs. With a longer wait, each QP is
       admitted held after a waiting QP parks, and its NAK then acts as specified, 45 to 77 µs
       after it arrived. Even with an entry free at once, the ring read and the held fetch of
       eight WQEs, two per host read, take about 5.3 µs at the test's host latency of 1 µs.
   * - ``error_nak_leaving_for_park`` (minimum build)
     - An error NAK at the second of three unanswered WRITEs is swept in 15 tries across the QP's
       park and exit. 13 tries pass. In one the second WRITE completes 5,076 ns after the NAK,
       where 5 µs is allowed, and in the try of QP 15 it never completes and no ``QP_FATAL`` is
       raised.
   * - ``error_nak_inside_read_after_drain`` (minimum build)
     - A Middle response of a 4-packet READ is taken as an implicit NAK, and the QP, whose quantum
       is spent, then leaves its entry. The remote access error NAK inside the READ that arrives
       just after the exit completes nothing within 5 µs and raises no event, where it must
       complete the READ with status 10 and move the QP to ERR with ``QP_FATAL`` cause 1.
   * - ``error_nak_state_sweep`` (minimum build) and ``error_nak_state_sweep_long`` (outside the
       CI selection)
     - Tries of one or two QPs get an error NAK at a random PSN from ``una_psn`` up to the highest
       PSN sent, in a state drawn at random (seeds 1 and 2, 10 and 60 tries), and each is checked
       5 µs after the NAK. In the CI case, try 1 fails: a QP parked on its timer with three
       one-packet WRITEs gets the NAK at its last PSN sent, which is also ``una_psn``, and the NAK
       completes nothing and raises no ``QP_FATAL`` within 25 µs. The other 13 QPs' tries pass,
       among them a second parked QP and two RNR waits. In the long case 5 of the 7 tries of a
       parked QP fail the same way, with the NAK anywhere from ``una_psn`` to the last PSN sent,
       and the other 67 QP tries pass, 11 RNR waits among them.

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
     - 14.88 Mpps, as in the version before, down from 16.40 in an earlier one. The rate is set by
       the receiving responder's lock stage at about 20 cycles a SEND, which still issues one
       request at a time on its context port and alternates intake peeks with the lock stage's
       lock, read and write-back (see Budgets in ``design.rst``). Since the version at 16.40, the
       context port answers an unlock or write-back three cycles after it is accepted instead of
       one, answers the responder's peeks that miss with ``CtxRspMiss``, and the lock stage waits
       for a packet's early key check before its lock. Which of these costs the 1.5 Mpps was not
       measured. The
       sending engine
       waits on the link for 90% of the run, and alone reaches 41.8 Mpps. Serving the intake's
       peeks on the SRQ client while a QP lock is held was tried and dropped the rate to 3.34 Mpps:
       the prefetch ran further ahead, and the receive WQE cache evicted predicted entries before
       their packets were taken. It was not kept. This target has had two attempts and stays open.
     - ``make perf`` (``perf_message_rate_inline``)
   * - Lines, branches and every cover point of the checkers hit
     - 90% of lines and of branches, every cover point hit
     - ``make coverage`` fails below 90% of lines and 90% of branches. The line and branch target
       is met, with 98.8% and 97.1% of ``rtl/`` from the ``make test`` run of ``.ci/run`` at commit
       1d486ae, whose RTL is this version's final RTL. The cover points are counted from the unit and the
       top-level runs.
       One is a known miss: ``rtl/chk/cps_rsp_hold_chk.sv:78``, a placement job refused because the
       responder's four-entry placement queue is full. No test fills that queue with SENDs or
       WRITEs held behind atomics (the case of the row "Placement queue full of held jobs").
     - ``make coverage``
   * - Timing at 333 MHz, ASAP7 slow corner, synthesis only (missed)
     - 0 ps slack
     - -0.7 ps on the whole engine in the default ``make synth`` of the final RTL, at one
       register of the scheduler's admission note queue (``u_adm.u_note_fifo.count_q``), the only
       failing endpoint. Its path runs from the queue's read pointer through a read mux that
       synthesis leaves driving 103 loads with a 454 ps slew, then through admission's decision
       to the pop. Layout buffers such a net, and the scheduler's layout does not fail there. The
       commit before the final one, whose RTL differs only in the width of the scheduler's WQE
       store, gave +66.2 ps, and the version before this one -5.8 ps at a context cache register.
       The figure moves by more than the margin between runs of nearly the same RTL, because any
       change of the text changes the order in which synthesis meets the gates: the same
       scheduler RTL once gave +117.4, +71.7 and -52.3 ps in three runs. The estimate times wires
       by fan-out alone and before any buffering, so paths within about 100 ps of the clock are
       not settled by it.
     - ``make synth``
   * - Hold at 333 MHz, ASAP7 fast corner, synthesized netlist
     - 0 ps slack
     - -23.1 ps on the whole engine, at 2,850 endpoints: write data and address pins of RAM
       macros, and two registers of the doorbell unit's AXI-Lite port (``b_valid_q`` -1.6 ps,
       ``r_valid_q`` -0.8 ps). The netlist is timed without wires and with an ideal clock, so
       this is a figure before the repair of layout, which adds the hold buffers (the doorbell
       unit's layout has +24.3 ps of hold slack). The setup figure of the same run, +531.3 ps at
       the slow corner, is optimistic for the same reason.
     - ``make timing``
   * - Layout sign-off at 333 MHz: every net routed, no router DRC violation, no negative setup
       slack at WC or hold slack at BC, routed netlist equal to the RTL
     - all eleven units
     - Met by ten of the eleven units. Every unit was laid out from the final RTL, with every net
       routed, no router DRC violation and no wiring fault: ten by one ``make -k -j3 pnr`` run (76
       minutes on 8 cores beside other work), and the scheduler, whose RTL changed after that run
       had started, by ``make pnr-sch``. The context cache meets timing and routes clean, but the
       equivalence check of its routed netlist ends with no answer after 14 minutes: it finds no
       relation between the registers of the RTL and of the netlist, and lists 245 registers of
       the RTL that synthesis found constant and 11 with no partner. This came with the context
       cache's new claim pointers and base registers. The same check of the version before was
       proved equal in one run and ended with no answer in another on a loaded machine. A run of
       the check with the reset named in its job, which ``make pnr`` does not do, was not
       finished. Layout repairs setup with 50 ps and hold with 25 ps to spare
       (``syn/pnr/config.mk``), because the hold buffers that it adds afterwards and the routed
       wires take part of what repair left, and because 10 ps left the context cache's RAM write
       data 10.8 ps short of hold after routing.

       .. list-table::
          :header-rows: 1

          * - Unit
            - Cells synthesized
            - Router DRC violations
            - Setup at WC
            - Hold at BC
            - Equivalence
          * - Doorbell and command (``cps_dbc``)
            - 37,517
            - 0
            - +12.7 ps
            - +24.3 ps
            - equal
          * - Context cache (``cps_ctx``)
            - 77,689
            - 0
            - +50.2 ps
            - +3.9 ps
            - no answer
          * - Send scheduler (``cps_sch``)
            - 276,044
            - 0
            - +34.1 ps
            - +14.6 ps
            - equal
          * - Requester completion (``cps_rqc``)
            - 52,672
            - 0
            - +108.7 ps
            - +23.9 ps
            - equal
          * - Packet builder (``cps_txb``)
            - 73,981
            - 0
            - +80.3 ps
            - +22.9 ps
            - equal
          * - Receive parser (``cps_rxp``)
            - 48,998
            - 0
            - +207.6 ps
            - +22.4 ps
            - equal
          * - Responder (``cps_rsp``)
            - 104,800
            - 0
            - +40.1 ps
            - +23.3 ps
            - equal
          * - Read and atomic responder (``cps_rdr``)
            - 128,339
            - 0
            - +80.5 ps
            - +19.3 ps
            - equal
          * - Translation (``cps_mtt``)
            - 61,622
            - 0
            - +262.8 ps
            - +20.4 ps
            - equal
          * - DMA (``cps_dma``)
            - 108,509
            - 0
            - +102.7 ps
            - +15.9 ps
            - equal
          * - Completions and events (``cps_cqe``)
            - 11,601
            - 0
            - +83.4 ps
            - +24.5 ps
            - equal
     - ``make pnr``, ``make pnr-<unit>``
   * - Flop arrays
     - 40 Kbit
     - 151.7 Kbit: the scheduler 40.2, the read and atomic responder 26.0, the DMA 18.4, the
       responder 17.1, translation 13.7, the builder 12.2, the context cache 8.9, requester
       completion 7.4, the command unit 5.0, the parser 4.5 and the completion unit 2.1. Since the
       150.5 Kbit of the version before, the responder's translation port, which now holds four
       lookups so that key checks of READs and atomics overlap, added to it. This target has had
       three attempts and stays open.
     - ``make synth``
   * - Recovery latency after a dropped 4,096 B packet under the 8-QP WRITE load
     - 64 cycles plus one host read (397 cycles at 1 µs)
     - 459 cycles from the NAK's last beat at the receive port to the retransmission's first beat
       taken on the transmit port, for the one dropped packet of ``perf_recovery`` (measured by
       ``make perf`` on this version and the one before). The same load with four sequence-error
       NAKs for four QPs in turn gave 457, 459, 521 and 522 cycles. Those four figures come from a
       run outside the repository's targets, in which a fault in the handling of a sequence-error
       NAK inside a message that is still being cut was corrected locally. Without that correction
       the third of these messages completes unsent instead. No target of the repository measures
       four NAKs in turn. The one-NAK figure was 430 while a retransmission started on the DMA's
       early flag, and 1,005 before the scheduler's retransmission lane. In one run of that earlier
       version with the host model's AR and R times printed (not kept in the repository), the
       payload read left 44 cycles after the NAK, within the 64, its first beat came back 333 cycles
       later, and the packet's first beat reached the link 52 cycles after that. A retransmission
       now waits for its whole payload to land, so that a slow host can never leave a gap inside the
       packet, and this return path grew by about 30 cycles. Under that rule a 4 KB retransmission
       cannot start before its 64th beat lands, at least 63 cycles after the first, so the target
       cannot be met for a 4 KB packet at a 1 µs host read whatever the path from the NAK to the
       read. Meeting it would need a start before the payload has landed, which a host that pauses
       can turn into a gap. The early build described under "Retransmission waits for its whole
       payload" would give back about 10 cycles. The target stays open.
     - ``make perf`` (``perf_recovery``), ``make test`` (``nak_latency``, ``rewind_mid_message``)
   * - Recovery latency after a lost ACK (met)
     - one timer tick (4.095 µs) past the programmed timeout
     - 2.44 µs past a 65.5 µs timeout (2.54 µs on the version before). The figure moves within the tick with the phase of the
       timer wheel (1.34 µs in an earlier version)
     - ``make perf`` (``perf_recovery``)

Weaknesses found by review, by tests and by reading the design
--------------------------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Weakness
     - Detail
   * - Link faults use one seed
     - The testbench link draws its drop pattern from a seed of 1 in every test, so ``CPS_SEED``
       changes the traffic but not which packet positions are dropped, and the lossy tests explore
       less than their seeds suggest.
   * - Request checks against the posted WQE cover RC only
     - Every RC request is checked against the send WQE that owns its PSN, and against that WQE's
       CQE time. UC and UD requests are checked against the shadow model alone, and the CQE-time
       and READ-buffer checks run on the engines, not in the model pair.
   * - ``DESTROY_QP`` waits for the scheduler entry by polling
     - A destroy of a QP that still holds its scheduler entry runs again, one context lock each
       turn, until the entry's exit has written the send state. The exit comes in every QP state
       (see Command sequencer in ``design.rst``), so the wait ends, but each turn costs a lock on
       context port 0, and a destroy behind a busy issue stage lasts as long as the QP's cut
       packets take to pass it. In ``destroy_in_every_state`` every destroy ended within 0.3 us
       of its opcode write.
   * - Answers without data take three cycles
     - Every request is answered through the port's two answer registers, so an unlock, a pin or a
       posted write is answered three cycles after it is accepted (one before, and one after the
       bank write for a write). Every client waits for these answers today. The top-level tests
       run for the change (ten on the default build and ``basic_ops`` on the minimum build) pass,
       and ``make perf`` was not run after it.
   * - Responder's peeks answered ``CtxRspMiss``
     - A peek on the responder's port that does not find a valid line is now answered
       ``CtxRspMiss`` after starting the fill, as the pipelined design has it. The responder's
       intake already treats an answer other than ``CtxRspOk`` as a slot it cannot predict, so such
       a packet fetches its receive WQE only from the lock stage. The effect on the rates of
       ``make perf`` was not measured.
   * - One posted request every other cycle
     - The responder's release register is free again only in the cycle after its bank write, so
       that port takes a posted request every other cycle (``pipelined_hits``). The lock stage as
       designed posts one write-back a packet, so this was left.
   * - Grant order within a port not asserted
     - Rule 2 of the context port (a lock granted only after the older locks and lookups of its
       port) is tested by ``no_victim`` and ``crossed_locks`` but not asserted in ``cps_ctx_chk``,
       because the checker binds at the cache and does not see the port's entries.
   * - Context lock proof with the grant rule of today's clients
     - The unbounded proof has 3 clients, not the 4 of the design, because with 4 it did not finish
       in the 20 minutes that ``make formal`` gives it. It keeps holds that end within 3 cycles of
       their grant, not the looser rule that the lock stage's bypass will need (a hold that ends
       within that time after another client asks for the line), and its grant bound is 11 cycles,
       one more than one slot a client gives.
   * - SENDs into receive regions that no cache holds
     - Thirty-two SENDs of 100 B to 700 B on eight QPs, each into a receive region registered for
       it alone, had their receive CQEs written up to 52 µs after arrival, about 1.6 µs a SEND, and
       with the regions cached beforehand at most 1.6 µs after arrival. That run had the
       responder's one key lookup at a time. Its checks now start from the intake, still one
       translation in flight in the translation unit, and the case was not measured again. The load tests still use cached regions, so that their bounds judge the case and not
       the key misses.
   * - Four translations in flight on the responder's translation port
     - With four responder translations in flight, ``lossy_random`` failed twice, on the same WRITE
       (B QP 103, WRITE 23 of 1,862 B placed at A with wrong data), also with the lock stage
       comparing the whole lookup and QPN before it uses an early check. With one lookup and
       nothing else changed it passes. The cause, in the translation unit's handling of several
       responder lookups or in how the responder takes their answers, was not found. The port now
       holds four lookups (``RspLookups``), but only key checks alone of READs and atomics
       overlap there. ``cps_rsp_keychk`` sends a translation only when no other lookup is out, so
       the misses of SENDs and WRITEs still do not overlap each other in the unit.
   * - Packets behind a packet with cache misses of its own
     - The lock stage takes packets in order, and the ACK stage looks up one address handle at a
       time. The key checks of the packets behind now overlap the head's, but the head still waits,
       unlocked, for its own receive WQE and key check, and they wait behind it. The figures below
       are from before the early key checks and were not measured again. In ``send_inv_other_qps`` with QP I left cold, the SENDs of the four other QPs waited
       about 3.3 µs behind the SEND with Invalidate's receive WQE, key and page-table reads, then
       1.1 µs while the ACK stage missed QP I's address handle and its four-entry job queue filled,
       and 1.1 µs for the key entry read of a WRITE packet into the invalidated region, whose cache
       slot the invalidation empties. Their second receive CQEs came 5.1 to 5.4 µs after arrival.
       The invalidation itself took 1.1 µs from the hand-off and held none of them. The test now
       warms QP I like the other QPs, as the row above explains.
   * - Sets of the context cache in ``ctx_set_collision``
     - The test picks its QPNs by the set rule of ``design.rst`` (the QPN XOR-folded into 6-bit
       slices at 256 entries) and cannot see that the engine put the lines in one set.
   * - Late ``DEFER_RING_ERROR`` entries after a failed write
     - The event of a failed deferred send ring write no longer waits behind the flushes queued
       in the completion unit, but the job that reports it and appends the QP again still waits
       until no flush note waits to be taken, that is for the end of the flush being written. In
       ``defer_ring_host_errors``, where three idle QPs flush 4,096 WQEs each, the entry came
       49.7 µs after the host's error answer (149 µs before), and the entry of a failed read
       0.4 µs after it (100 µs before). The interface states this bound. Removing the rest needs a
       path for the ring error beside the flush note register of the command unit.
   * - Requests behind one that waits in the read responder
     - A request that cannot be sorted (for example a READ of a ninth QP while eight QPs hold the
       header entries) waits in the sort stage, and every later request of every QP goes through
       the deferred request ring behind it. The ring is read at up to four entries per host round
       trip and handed on at one entry every three cycles, so after a long wait it drains slower
       than a busy requester sends. The ring is used after 8 cycles of any wait of the sort stage,
       host waits such as a full atomic queue included, which was not measured for throughput.
   * - Deferred request ring full
     - When the ring is full, intake waits, and with it the responder's ACK stage and lock stage.
       Software sizes the ring, and no bound on the entries needed is given.
   * - READs lost from the deferred request ring
     - A new READ whose ring entry read fails is dropped, and its responder resource is never given
       back, because the read responder does not know its QP. The QP keeps one resource fewer until
       it is created again, and its ACKs go through the read responder meanwhile. A requester that
       later keeps the QP's whole depth of READs and atomics outstanding draws an invalid request
       NAK (``QP_FATAL`` cause 5). A lost error NAK leaves the QP in RTS until the requester's
       repeat draws it again.
   * - Epoch of a lost ring entry's QP
     - The error request of a failed ring write, or of a new atomic whose ring read failed, names
       the QPN only. If the QP was destroyed and created again since the request was written to
       the ring, the new QP is moved to ERR. For a failed write this is a window of about one host
       write latency, and for a lost atomic it lasts until the ring's read side reaches the entry.
   * - Intake waits after ring failures and for atomics
     - The ring writer waits while eight new atomics are in the ring, and when it comes round to
       the tag of a failed write whose entry has not yet been dropped (32 writes later). Every QP is
       reported busy after a dropped entry until the ring is empty. None of this was measured for
       throughput.
   * - Busy query by QPN bucket
     - The read responder answers the responder's busy query for requests in the ring by the low
       four QPN bits. A QP that shares a bucket with one in the ring is reported
       busy, so its ACKs go through the window behind the ring's requests, later but in order.
   * - Read responses shared by packet
     - The read responder's segmenter serves the QPs in its window round robin one packet each, not
       by bytes, so beside a QP at a 4 KB MTU a QP at 256 B gets a sixteenth of the bytes. A READ
       packet with payload waits while the output queue holds 2 KB of payload, a fixed figure.
   * - Segmenter lane timing
     - The segmenter's packet now comes through an 8:1 lane multiplexer ahead of the header table
       read and the length compare, one mux level more than before on the path into the key
       check offer. ``make synth-rdr`` was not run for this change, so its slack is not known.
   * - ACKs behind pending READ and atomic responses
     - A plain ACK behind a QP's pending responses is folded only into the QP's newest window
       entry, while that is a plain ACK the segmenter has not loaded, or into its owed plain ACK.
       ACKs separated by an atomic or a READ in the window, and every NAK, each take an entry.
   * - Error NAKs through the read responder
     - Every RC error NAK takes a header entry and a window entry of the read responder, so while
       eight other QPs hold every header entry, the NAK waits in the sort stage, and the ACK stage
       waits behind it. The error cause that waits in the context for the NAK's retire note is
       taken by the next error retire note of the QP. If a READ or atomic of the QP fails in the
       read responder ahead of that NAK, its retire note posts the later error's cause, and the
       NAK's own note posts the cause of its NAK code.
   * - Hold buckets shared by QPs
     - Open atomics are counted in 16 buckets by the QPN's four nibbles XORed together. A SEND or
       WRITE also waits for the atomics counted before it of the other QPs in its bucket (QPs 0x12
       and 0x21, for example), and a READ or atomic waits for their held SENDs and WRITEs, until
       those atomics are done.
   * - READ or atomic behind a held SEND or WRITE
     - A READ or an atomic waits at the head of the ACK stage until the held SEND or WRITE before
       it in its bucket has issued its writes. ACKs and
       requests of every QP wait behind it, and once the four-entry ACK queue is full, the lock
       stage waits too. For example, a fetch-and-add, a SEND and a second fetch-and-add of one QP
       hold every QP for the first atomic's host read and write, as before this version.
   * - Placement queue full of held jobs
     - Four SENDs or WRITEs held behind atomics fill the placement queue, and the lock stage then
       waits until one of them is released, so the other QPs wait as well. A WRITE of many
       packets behind an atomic does this.
   * - Owed ring entries found by a walk
     - QPs that owe their flush while the deferred ring is full (of entries of destroyed QPs,
       second entries or entries of failed writes) or has four writes in flight wait for their
       entries in a range of QPNs, which the command unit walks once the ring has room. The walk
       locks every QP from the lowest to the highest of them, so with owing QPs at both ends of the
       QP numbers it takes up to ``QP_LIMIT`` locks, each a host read when the context is not
       cached, and their flushes wait that long. A list of the owing QPNs would avoid the walk,
       but it would need a QPN of storage for every QP that can wait.
   * - Owed flushes wait for scheduler room
     - An owed flush is handed over when its QP's entry pops from the deferred send ring, and pops
       wait until the scheduler has room for a QP, because the entries ahead of it may be QPs that
       wait to send. While every active entry is held by QPs with long sends, the flush-error CQEs
       of the owing QP wait too. Its ``MODIFY_QP`` from SQE to RTS is refused until then.
   * - Recovery lead
     - ``RECOVERY_LEAD`` is applied within the tick before the expiry only, so a lead of one tick
       or more checks the timer at the start of that tick.
   * - Retransmissions after a park
     - A QP readmitted in the middle of a retransmission keeps its end only for the
       sequence-error NAK rule, because its WQEs are fetched again and their last
       PSNs are not known until they are cut. Its resent packets go to the request queue with
       ``retx`` clear, and ACKs and NAKs for packets it has not resent yet are dropped, so the
       recovery of a QP that takes a second loss after its wake can be slower. A rest above 511
       PSNs is kept as 511, and the NAK rule then ends early.
   * - RNR waits beyond the wake list
     - A QP in an RNR wait that finds the 16 wake list slots taken waits in the deferred send ring,
       and each time the ring brings it back before its wake tick it costs a ring read and write
       and four context operations (pin, lock, unlock, unpin) before it goes back. With many such
       QPs and nothing else in the ring, the ring goes round continuously until a slot frees or the
       waits end, which takes host bandwidth and admission slots from other QPs. The doorbells of
       other QPs queue behind the waiting ones, one pass of the ring later.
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
   * - Error NAKs held for a QP without a scheduler entry
     - An error NAK past the send point of a QP with an entry is taken at once, but a QP without
       an entry, or one whose leaving entry has already given up its WQEs, holds the NAK in the
       requester bank until it is admitted again and has fetched its WQEs. A QP in the deferred
       ring is admitted only when its turn comes and an entry is free, so the NAK waits for that.
       ``error_nak_quantum_spent``, ``error_nak_leaving_for_park``,
       ``error_nak_inside_read_after_drain`` and ``error_nak_state_sweep`` fail on this path. The
       first waits for a free entry (see its row), and the causes of the other three were not
       traced. A second error NAK for a QP that already holds one is
       dropped. A held entry whose walk finds no WQE holding the NAK's PSN and has nothing more
       to fetch stays held until a command or a timer rewind moves it. A live walk ahead of the
       send point that runs out of WQEs before the NAK's PSN moves the QP to ERR without the CQE
       of the WQE that holds it. This also happens to a QP that gets the NAK just after its
       readmission, while its first fetch has listed fewer WQEs than reach the NAK's PSN: the
       walk waits for those WQEs to land and retires them with their own lengths, and the WQE
       that holds the PSN is then flushed with status 5 and no ``QP_FATAL`` is raised. This was
       seen in a draft top-level test of that case, which is not in the suite yet. A held QP in SQD that a rewind releases drains to the boundary it
       was admitted with.
   * - Implicit NAKs after the exit's drain
     - Once the exit has emptied a QP's WQE list, requester completion judges implicit NAKs from
       ``implicit_nak`` and from its per-entry flag of a rewind that landed on a READ or atomic.
       The flag is cleared by any send note of the entry, so a note of a packet cut before the
       rewind that comes after its stop clears it early. ``implicit_nak_timeout_on_atomic_exit``
       sweeps a late ACK over 26 delays across the QP's exit after a timeout on its fetch-and-add.
       It passes, but on an earlier version of the responder one delay (3,050 ns after the WRITE
       left) still moved ``una_psn`` past the fetch-and-add, with one timeout, two rewinds and one
       ACK drop counted. That cause was not found, and the window can lie at delays the sweep does
       not try.
   * - Retired WRITE resent after an ACK past the send point
     - ``implicit_nak_past_send_point`` with the test's ACK at the fetch-and-add's PSN injected
       400 ns or 800 ns after the resent compare-and-swap, before the WRITE's retransmission has
       begun, sees the WRITE's PSNs 0x0EB69C to 0x0EB6A1 sent again 0.3 to 2.1 µs after the ACK
       arrived. The cause has not been found yet, and no test of the CI selection sets up this case.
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
   * - Retransmission waits for its whole payload
     - A retransmission, like every packet, starts only once its whole payload has landed, so the
       link sees no gap however slowly the host returns it. Building the packet into the link FIFO
       on the DMA's early flag and holding only the link start until the landed flag would save
       about 10 cycles (the pick, the payload read and the start lag), but the builder would have to
       watch a landed flag that a walked ticket shows for only a few cycles, and the idle payload
       cycles just after it would need their own margin. This is not built, and the DMA's early
       flags are unused.
   * - Fenced writes are one half line
     - A CQE, event entry or MSI write must fit in one aligned 32 B half line, which all of them do
       today. The park keeps one half line per write, and a checker assertion guards the rule.
   * - Host errors reported against the oldest WQE
     - A failed payload read of an RC request completes the oldest unacknowledged WQE with status 2,
       which need not be the WQE whose read failed, because the peer has acknowledged nothing from
       there on. The flush on entering ERR then covers the others.
   * - Payload reads after a UC error completion
     - A UC message whose packet before the last failed its payload read completes with status 2
       at that packet, and its later packets that were already queued still read their payload
       from the WQE's buffer after the CQE is written, until the move to SQE drops them. The data
       goes only into packets that the peer drops, and nothing is written, but software that
       reuses the buffer at once can see it read. ``uc_message_errors`` in ``dv/unit/pkt`` checks
       the builder's completions, and no top-level test fails a UC payload read yet
       (``host_error_outcomes`` fails an RC and a UD one).
   * - Placement write errors after SQE
     - A failed placement write does not move its QP to ERR when the command unit has moved the
       QP's epoch since the write, because the epoch note does not say which state the QP went to.
       A UC QP that reached SQE in that window therefore stays in SQE.
   * - Half a QP context read
     - A QP context is read in two beats written straight into the banks. If only the second beat
       fails, the common and requester banks are good and the responder bank is zeros, so the QP
       keeps its state. ``QP_FATAL`` with cause 10 tells software.
   * - Failed responder resource ring accesses
     - The host error table of ``interface.rst`` does not list the read responder's own slots in
       the responder resource ring, and the engine does not act on their failures beyond counting
       them in ``HOST_ERRORS``. A failed slot write is not seen, and a failed slot read of the
       deferred READ refill is used as it was read, so such a READ can be answered from wrong
       fields (a wrong R_Key then fails it with a remote access NAK). A duplicate atomic's slot
       lookup takes a failed read as a slot that is not done. Found by reading the design, and no
       test fails these accesses.
   * - One local invalidate at a time
     - The scheduler handles one local invalidate at a time, from its cut to its completion, so a
       local invalidate of a second QP waits for the first one's invalidation, a few microseconds
       with a key miss and the DMA fence. Only the QPs with a local invalidate wait, and the
       segmenter picks such a QP again and again while it waits, which costs other QPs some picks.
       Its completion also holds UC and UD last packets of every QP while it waits for the
       completions already handed to the builder, as an error completion does.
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
     - The builder queues compact jobs of 611 bits. In ``make synth-txb`` it has 17,043
       flip-flops, against 19,359 before the link FIFO went from 12 beats to 8 and the ACK queue
       entries lost their fixed opcode, SE and AckReq. The eight ACK queue entries still keep the
       whole 196-bit path of each ACK, because the builder reads no context and a shared path table
       would have to be as deep as the queue to drop no more ACKs than today. The scheduler's
       two-job output buffer still holds ``tx_job_t``.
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
   * - READ responses behind a READ that waits for its answers
     - The last response of a READ and an atomic ACK wait for their writes' answers in their lane,
       with the QP locked, and other QPs' ACKs pass. The wait covers every write in flight, so a
       READ response or atomic ACK of another QP is not started meanwhile. It waits in the other
       lane, and with both lanes taken every later event waits too, for up to one host write
       latency (about 1 µs). An event of the waiting QP at the head of the intake holds the events
       behind it the same way. Waiting for each lane's own writes only would need the write
       answers matched to their jobs, and the failure record kept per QP.
   * - Modules past the split size
     - Two modules hold more than about 600 lines of logic: the scheduler's active table
       (``cps_sch_table``) and the read responder's top (``cps_rdr``, mostly ports and instances).
   * - Dropped READ responses behind unacknowledged WQEs
     - A READ response or atomic ACK that the response checks drop (wrong opcode or position, or no
       READ or atomic at its PSN) still retires the unacknowledged WQEs before it, with their CQEs,
       and moves ``una_psn`` past them, although a dropped response should change nothing. The
       scheduler's walk shows the WQE a response names only after it has retired the WQEs ahead of
       it. Requester completion cannot decide the drop before the walk from ``una_psn``,
       ``next_psn`` and the response alone: with ``una_psn`` 9 and ``next_psn`` 14, a READ
       Middle response at 12 is an implicit NAK (retiring a SEND at 9) when a READ holds 10 to 13,
       and a drop when a 5-packet SEND holds 9 to 13. Keeping the WQEs needs the scheduler to find
       the WQE at the response's PSN before it frees any, for example a walk that looks ahead
       through the store's links without retiring. With the READ or atomic at the head, a dropped
       response changes nothing (``read_response_lengths`` covers both cases).
   * - READs and atomics outstanding across a park
     - The scheduler counts outstanding READs and atomics in its active entry, not in the context
       (``rd_atomic_out`` is never written). A QP parked for an RNR wait rewinds first, so it has
       none outstanding when it leaves, and the count starts again from zero.
   * - Proof sizes against the engine
     - The context lock is proved for 4 clients and 4 lines with holds of at most 2 cycles, and its
       grant bound of 10 cycles holds only there. The checker bound into the engine allows 8,192
       cycles, because holders wait on host memory. The PSN comparison's symmetry under swapped
       inputs has no assertion of its own in the checker, and follows from its before and after
       assertions.
   * - Timeouts seen by the shadow model
     - A shadow model keeps no time, so the testbench tells it of a transport timeout when the
       engine resends ``una_psn``, or an ``una_psn`` that an ACK moved on in the last 20 µs, with
       no NAK to explain it. Only the earliest time of such a timeout is checked, against the
       latest restart the testbench can be sure of: the response that moved ``una_psn`` to the
       resent PSN, or the last request, taken as handed to the builder 10 µs before it left or
       when the shadow made it (at the post or the rewind), whichever is earlier, because the
       builder's request queue can hold a packet for longer under load. A timeout that comes late
       passes.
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
   * - Host errors not posted
     - No top-level test fails a deferred-send-ring entry read or write, or a deferred request
       ring entry write or read. The unit tests of the doorbell unit (``ring_entry_read_fails``,
       ``ring_entry_write_fails``) and of the read responder (``ring_write_error``,
       ``ring_read_error``) cover them. Event entry and MSI write failures are posted at the top
       level by ``eq_write_error``.
   * - Parked QPs
     - ``defect_park_two_acks`` posts a second ACK before the parked QP is admitted again. An ACK
       that comes while the QP leaves its active entry, and one that ends the wait of a QP parked
       in the deferred ring, are not reached at the top level, because the testbench cannot time a
       response to the cycle of the park or see the wake list. The scheduler's unit tests
       ``answer_while_leaving`` and ``answer_while_in_ring`` post them.
   * - Dropped READ responses
     - The endpoint model retires nothing on a READ response or atomic ACK that the response checks
       drop. No directed test puts such a response on the link behind unacknowledged SENDs or WRITEs,
       so only the random tests compare it with the engine.
   * - PSNs after SQE
     - The specification does not say whether a failed or flushed UC or UD WQE uses up PSNs, so
       ``sqe_uc_ud`` and ``host_error_outcomes`` match the UC and UD packets sent after SQE to the
       model's by their contents.
   * - ACKs behind an owed duplicate READ
     - A duplicate READ owed in its QP's header entry makes a later ACK of that QP wait at intake,
       and with it the request port, the ACK stage and the lock stage, which is the usual shape of
       a go-back-N resend from inside a READ. Review row C3.
   * - Failed page-table lines read again
     - Only the first lookup that waited for a failed page-table line is sure to fail. The line is
       then dropped, so a second waiting lookup, or a failed WQE translated again after a rewind,
       can read it again and pass. Review row C6.
   * - Uncut READs behind answers
     - A duplicate READ does not cut a READ with an answer of its QP behind it, so the old
       responses reach the requester after its restart and cost a second rewind. Review row C7.
   * - Receive CQEs set aside behind a slow invalidation
     - A CQE set aside behind a SEND with Invalidate keeps its CQE number, and numbers must not
       wrap before the DMA has looked them up, so once 64 later CQEs of other QPs have been pushed
       while it waits, placement of every CQE waits for the invalidation. An epoch note that comes
       while CQEs are set aside also puts the two CQE queues in strict age order until the side
       queue is empty, so the receive flush can count on them, and other QPs' CQEs then wait for the
       invalidation too. Neither case has a directed test.
   * - Placement failures in a message that is cut by ERR
     - The command unit marks the receive WQE that the QP's context shows as claimed when the
       failure's error request is handled, and the request only says that the failed message was
       still open. If the failed SEND's last packet has already passed the responder's context
       stage and the next SEND has claimed a WQE before placement ends the failed message, the
       next SEND's WQE gets status 4 in the flush (the interface asks for 5) while the failed one
       gets its own status 4 CQE. Telling the two apart needs the responder to name the failed
       message's WQE, or to leave ``msg_open`` clear once the message's last packet has passed its
       context stage, in the error request. The case has no directed test, because the
       completion unit and command unit testbenches cannot order the responder's stages.
   * - RAM macros timed from a typical library
     - The platform gives each RAM macro one typical library, so the macros are timed from it at
       both the slow and the fast corner, in synthesis, in ``make timing`` and in layout. Their
       setup and hold times at WC and BC are not known.
   * - Two arcs of the fast library passed by
     - One timing group from A to Y of ``XOR2x2`` and of ``XNOR2x2`` in the fast corner's library
       has no counterpart in the slow library, which the cells are linked to, and the timer passes
       it by at BC with a warning. Hold through these two cells is timed on their other arcs.
   * - Timing before layout
     - ``make timing`` times a netlist without wires, takes nets of more than 256 loads as ideal
       (203 nets in the whole engine, the synchronized reset's among them), and judges only
       the clock group. Recovery and removal of the reset tree are checked only on a routed unit
       in ``make pnr``, where the completion unit has +1,566.1 ps of recovery and +42.4 ps of
       removal slack, and requester completion +1,224.7 ps and +69.1 ps.
   * - Last flags unknown after reset
     - Started from unknown values (``make gate-reset``), the synthesized engine leaves reset with
       ``m_axi_wlast`` and ``m_axis_tx_tlast`` unknown while their valids are low. AXI allows
       this, but a link or host model that samples the flag without its valid will see x.
   * - Hold buffers behind the input ports
     - Input delays are given against the clock at the port, while the registers behind them see
       the clock tree's latency (230 to 400 ps at WC in the laid-out units), so layout pads every
       border input for hold. Hold repair inserted 31,173 buffers in requester completion (52,672
       cells synthesized), 62,688 in the responder (104,800) and 50,363 in the context cache
       (77,689), which is why the config lets it go past the flow's own cap. These buffers also
       lengthen the border inputs' setup paths by several hundred picoseconds (about 650 ps on the scheduler's closest path). Giving the port delays against a
       clock that follows the tree would save them, once the engine's own tree sets that latency.
   * - Configuration copies unknown before the first clock of reset
     - The command unit drives its configuration ports from register copies without a reset,
       which load the register's reset value at the first clock edge while ``rst_n`` is low. Until
       that edge the ports are unknown. Every reader is held in reset meanwhile, and
       ``make gate-reset`` passes.
   * - Settings a cycle late
     - The read responder takes the response ring's base and the deferred read log's base and
       size, and the context cache its context and address-handle bases, from registers of
       their own, so a write to those registers reaches them a cycle later. Software sets them
       before it enables a QP, and no test writes them under traffic.
   * - Wake ticks written a cycle after the push
     - The scheduler's wake list writes a slot's wake tick a cycle after the push and keeps the
       slot from being due in that cycle, so a QP whose wake tick has already passed when it is
       parked is woken one cycle later than before.
