Test plan
=========

Verification rests on one transaction-level model of a whole endpoint (``dv/model``), written from
``interface.rst`` without reference to the RTL. Two engines run back to back in
``cps_tb_top``, joined through a Python link model paced at 100 Gb/s that drops, corrupts and
duplicates packets on fixed seeds. Each engine has its own host memory with a 1 µs read latency,
and writes are answered at once unless a test sets a write latency, which can be longer for AXI IDs
0 to 15 than for IDs 16 to 31, as a host may finish writes of different IDs in any order. Each
engine is shadowed by the model, which gets the same software actions and the same received
packets. Every link packet is written to a capture file, and tshark must decode each one cleanly
with the model's opcode, PSN, P_Key and DestQP.

Every top-level test checks, besides its own points, that each packet matches the model field by
field with a correct ICRC, PktLen and PadCnt, that every signaled WQE gives exactly one CQE in
send-queue order, that the CQE streams and the whole data area of host memory equal the model's, that
the drop and NAK counters equal the model's, and that the host port stays within its AXI rules and
touches only memory that software allocated. The link and host channels carry random back-pressure,
and a cycle watchdog ends every test.

The requests are also checked against software's own record of its send queues, which needs no
model. Each RC request must be the packet at its PSN of the WQE that owns that PSN, counting from the
QP's initial PSN in posting order. Its opcode must fit its place in the message, and its RETH,
AtomicETH, immediate and payload must come from the WQE and from the buffer's bytes at posting time.
A READ request at a PSN inside its READ carries the WQE's VA plus the PSN offset times the MTU and
the bytes that remain. Once a send CQE has been written to host memory, no request of that WQE or
of an earlier one of its QP may be offered on the transmit stream. Each engine write into a region
that holds READ or atomic results must stay inside a READ or atomic buffer, a posted receive buffer
or a window that the peer's WRITEs and atomics name.

In the recovery tests the shadow model also follows the requester's rewinds. A request sent behind
the engine's own send point must be explained by a sequence-error or RNR NAK that the model took at
that PSN, or else it is a transport timeout at ``una_psn``, which the model is then told of because
a shadow keeps no time. Such a timeout must leave at least the QP's ACK timeout less one tick and
10 µs after the last request the engine sent, because the timer restarts when a request is handed
to the builder, and with the timer off it is an error. Any other step back is an error. The first
request after an RNR NAK must come no sooner than the NAK's delay less one tick. ``ACK_DROPS``,
``TIMEOUTS``, ``REWINDS`` and ``RNR_WAITS`` are compared with the model's in the directed tests.
The random tests leave them out, because they depend on where the engine's send point stood when
each response came, which a shadow cannot see. Stray ACKs and NAKs are put on the link by the test
where the responder never sends them.

READ responses and atomic ACKs are checked against the responder's shadow model. Each READ response
packet must be the packet at its PSN of a READ that the model executed, either the original or a
duplicate that restarted inside it, and each atomic ACK must carry the original value of the
atomic's one execution. In every test an ACK or NAK whose PSN reaches the last PSN of a pending
READ or atomic response must leave after that response. A duplicate READ releases the responses
queued from its PSN on, because the requester asks for them again. Its own response holds back
every ACK and NAK of the QP that was made after the duplicate arrived. An ACK made before it may
still leave first, so such an ACK is told apart by its PSN, beyond the expected PSN less one at the
duplicate's arrival, or by number, once more ACKs at that PSN have left than the model had made, or
by leaving after the duplicate's first response packet.

The hardest units also have testbenches of their own under ``dv/unit``, each against a Python
reference written from the rules of its unit. The bound checkers run with every simulation. In the
responder's testbench, ``early_key_checks`` gives the translation model a 300-cycle answer time and
sends two WRITE Only packets on each of eight QPs, which must be placed as the reference says. It
then sends a SEND with Invalidate and a WRITE of the same QP into the invalidated region, whose
check is answered before the invalidation is accepted, and the WRITE must draw a remote access
error NAK. Last, eight QPs each take a 3,000 B READ with the slow answers. At least four key checks
must be out at once, and the READs must reach the read responder within a third of the time that
one check at a time takes. The translation model fails any lookup sent while a translation is out,
and any translation sent beside another lookup.

Some rules are checked only there. A failed payload read of a UC packet before the message's last
one is covered by ``uc_message_errors`` in ``dv/unit/pkt``, where the messages of eight QPs fail
one after another and each failed packet posts its message's completion with status 2, and by
``scheduler_completions`` in the requester completion unit test, where that completion gives the
only CQE of its WQE and the completions that follow it for the same WQE are discarded. At the top
level, ``uc_read_errors_beyond_four`` fails the first payload read of six UC QPs' SENDs at once.

Waits between units that only line up in rare timing are tested at the unit level, where the
testbench holds one side still. The completion unit test ``context_failures_behind_lock`` answers
the CQ lock only after four context failures have been taken, with the intake full of
completions for that CQ. The command unit tests ``owed_flush_with_full_ring`` and
``owed_flush_waits_for_ring_room`` block the deferred ring while a flush note waits, and check
that the QP owes its flush at once, that an error request of the completion unit is taken during
the wait, and that the parked append runs once a pop or a write response makes room.
``owed_flush_keeps_failed_claim`` checks that an owed flush still starts with the receive WQE a
SEND had claimed and gives it status 4 when the error marked its message failed. The completion
unit test ``placement_runs_past_long_send_range`` lets placement finish its jobs one a cycle during
a 300-CQE send range until the 4-bit job counts have run 9 past the note's mark, and checks that
the receive range still starts, and that notes without a receive range flush while placement lags.
``placement_count_jumps`` makes the finished count jump past the mark without meeting it (from 7
to 10 past 9, and across the wrap), once in a long send range after which it runs 12 past, and
checks that the receive range starts each time but not while the count is five jobs behind.
``msi_waits_for_entry_response`` holds an entry's B for 200 cycles while the testbench changes
``MSI_DATA`` or clears ``MSI_EN`` or ``EQ_EN``, and checks that the MSI follows the B with the new
value or is not written. Every test of that unit fails an MSI issued before the B of an entry
written ahead of it.
``ring_error_during_long_flush`` checks that a lost ring entry's ``DEFER_RING_ERROR`` is written
in the middle of a 772-CQE flush, ahead of a second long note that was waiting. The top-level
tests cannot hold these waits, so they run the same paths only in their ordinary timing.

The scheduler's recovery rules that depend on how far a QP has cut are tested in its unit test,
where requester completion is a model. ``nak_inside_message_being_cut`` fills store entries with
short SENDs first, so that the entry of a 24-packet WRITE holds an older WQE's last PSN, and then
rewinds to the WRITE's second packet while the rest is still being cut. The walk must not retire the
WRITE. ``retransmission_ends_at_highest_sent`` checks that a retransmission ending exactly at the
highest PSN sent clears ``sch_rqc_retx``. ``retransmission_kept_across_park`` parks a QP on an RNR
NAK in the middle of a 32-packet retransmission, reads the 32 left from ``act_idx`` in the context,
and checks the resumed entry's flags after the wake, and the requester completion unit test
``repeated_nak_after_readmission`` checks that such an entry drops a repeated NAK.
``no_resend_after_retire`` holds two resent SENDs in the scheduler, retires them with an ACK and
fails if either leaves afterwards or if more than the one offered to the builder reaches it.
``resend_past_partial_ack`` holds three resent SENDs and acknowledges only the first, which must
not leave while the other two must. The builder's share of the rule is tested in ``dv/unit/pkt``.
``notes_after_take`` moves a retire note, a requester epoch note and a command epoch note cycle by
cycle from before the pick of a two-beat and of a 17-beat packet to past its first beat. The
packet must be dropped exactly when the note comes before its first beat is valid on the link,
its payload read must be a discard exactly when the job was stale at its pick, and no payload beat
may be left over. A packet whose payload read waits for the DMA, and one held in the link FIFO
behind a stalled one, are dropped too.

The read responder's unit test ``test_atomics_two_qps_one_line`` sends 16 fetch-and-adds of each
of two QPs back to back, each QP on its own word of one host line, so the later ones pass through the
deferred request ring. Every atomic must return the running sum of its QP's adds before it, in PSN
order. ``test_rdr`` answers the deferred request ring's entry reads in random order among
themselves and every other read in order, and ``test_rdr_reads_reordered`` runs every test of the
unit again with a host model that lets any read pass the others, as reads on different AXI IDs
may. With the deferred READ refill pairing its slots with reads in issue order, as it did before,
that run fails from ``test_mixed_traffic`` on.

The responder's error NAKs are checked at the unit level, where the testbench plays the read
responder. ``error_nak_goes_before_err`` sends an unknown R_Key, a SEND longer than its buffer and a
SEND Middle out of order on three RC QPs with no READ pending. Each NAK must go to the read
responder with the MSN unchanged, no error request may leave before the NAK's retire note, and then
each QP's error request must carry its own cause (4, 9 and 5). ``invalid_request_keeps_send_claim``
checks that an invalid request inside a SEND leaves ``place_kind`` and the claimed WQE's index in
the context, and ``uc_bad_length_returns_wqe`` that a SEND Middle of the wrong length abandons a UC
SEND, whose receive WQE then goes back to the RQ or is flushed on an SRQ. ``misaligned_atomic_twice``
sends a fetch-and-add at a VA that is not a multiple of 8 twice back to back. Both copies must go to
the read responder as invalid request NAKs with the MSN from before them, and the context must keep
its expected PSN and MSN and take no resource. ``failed_read_not_counted`` sends a READ whose
R_Key does not exist. It must go to the read responder as a remote access NAK with the MSN from
before it, the context must keep its expected PSN and MSN, and a copy of the READ and a duplicate
WRITE sent after the retire note must go out with that MSN. ``failed_reads_in_turn`` and
``failed_atomics_in_turn`` send such a READ, or an atomic without the atomic right or past its
region, to two QPs back to back and a copy of the first right behind, and every NAK must carry
the MSN from before the request. ``read_copy_before_cut`` sends a failing READ and its copy back
to back to one QP, and ``long_read_checked_over_its_range`` checks that a 20,000 B READ is
checked in one key check over its whole range. In the read responder's testbench every answer must
carry the MSN of its request, a NAK of a new READ or atomic included, because such a request was
counted before the read responder saw it. ``test_duplicate_failed_atomic`` sends copies of an atomic
with a bad key and of one whose host read fails, first close behind the original and then from the
replay cache and the ring, and every NAK must carry the original's MSN.
``test_failed_reads_in_turn`` and ``test_request_after_failed_read`` check that a failure of one QP
changes no MSN of another and no MSN of a later request. ``test_busy_query`` checks that an ACK
under the epoch of a requester rewind keeps the QP busy and that only the command unit's epoch note
clears it.

Top-level tests
---------------

``make test`` runs the tests marked CI below. The others run with ``-m full`` or ``make perf``.

.. list-table::
   :header-rows: 1
   :widths: 22 14 64

   * - Test
     - Builds
     - What it checks
   * - ``ports_in_reset``
     - default, min, max (CI)
     - Outputs low in reset, an access on every port in the first cycles after reset
   * - ``basic_ops``
     - default, min, max (CI)
     - SEND, SEND with immediate, WRITE and WRITE with immediate at 0, 1, MTU-1, MTU and MTU+1 B,
       both directions, RC and UC
   * - ``ud_basic``
     - default (CI)
     - UD SENDs up to one MTU, with and without a GRH. A GRH in the first 40 bytes of the receive
       buffer with the payload behind it, the CQE's ``grh`` flag and byte length, a page boundary
       inside the GRH and inside the payload, and a buffer too short for GRH and payload
   * - ``mtu_sweep``
     - default (CI), max
     - Every MTU from 256 to 4,096 B around its boundaries
   * - ``inline_sends``
     - default (CI)
     - Inline SEND and WRITE from 0 to 64 B mixed with non-inline ones
   * - ``unsignaled``
     - default (CI)
     - Unsignaled WQEs give no CQE, a signal-all QP signals all
   * - ``shared_cq_srq``
     - default (CI), min
     - 16 QPs share one send CQ, and on the other engine one SRQ and one receive CQ
   * - ``psn_wrap``
     - default, max (CI)
     - PSNs cross 2^24 inside messages
   * - ``rnr_recovery``, ``rnr_recovery_srq``
     - default (CI)
     - RNR NAK on an empty RQ or SRQ, completion once receives are posted
   * - ``drop_checks``
     - default, min (CI)
     - ICRC corruption, link-bad packets, DLID, P_Key, two limited members and UD Q_Key, each
       counted exactly, nothing placed
   * - ``duplicates``
     - default (CI)
     - Duplicated requests are acknowledged again and placed once
   * - ``cq_overflow``
     - default (CI)
     - A CQ shared by four QPs overflows while QPs on another CQ finish. Every WQE of the four QPs
       ends as a CQE in the ring or as one count in ``CQ_DISCARDS``, the flush-error CQEs of the QP
       that went to ERR among them
   * - ``reset_engine_mid_traffic``
     - default (CI)
     - One engine reset alone while sending, accesses queued during reset taken after it
   * - ``random_initial_state``
     - default (CI)
     - ``basic_ops`` from a random initial state of every flop
   * - ``busy_qps``
     - min (CI), default
     - 1.5 times as many busy QPs as active entries, with aliasing QPNs, every QP done within a
       stated bound
   * - ``large_messages``
     - default
     - Messages of 1 to 2 MiB with a fast host
   * - ``lossy_rc``
     - default
     - Drops, corruption and duplicates in both directions, every RC message delivered once, in
       order
   * - ``lossy_random``
     - default (CI)
     - Random RC SENDs and WRITEs, with and without immediate, 0 B to 16 MTUs, on QPs of two MTUs,
       both ways through a link that drops, corrupts and duplicates. Every message delivered once
       and in order, no write outside a registered region, one CQE per signaled WQE in SQ order,
       and each QP's requests in PSN order between rewinds
   * - ``lossy_random_long``
     - default
     - The same on five QPs of every MTU with 60 messages each way per QP, on another seed
   * - ``nak_in_wrapped_message``
     - default (CI)
     - A packet lost in a SEND whose PSNs cross 2^24, then one in a WRITE. Go-back-N resumes at the
       lost PSN and its byte offset, the packets before it are never resent, two rewinds and no
       timeout
   * - ``lost_ack``
     - default (CI)
     - The only ACK of a WRITE is lost. One timeout and one rewind, the whole message resent from
       ``una_psn``, and the retransmission within one tick of the ACK timeout after the last request
   * - ``lost_ack_short_tick``
     - default (CI)
     - The same with ``TIMER_TICK`` at 200 cycles, below ``RECOVERY_LEAD``, and a timeout of 32
       ticks, so the timer is seen to follow the register
   * - ``lost_nak``
     - default (CI)
     - A request and its sequence-error NAK are both lost. The timer alone recovers, resending from
       the lost PSN
   * - ``retry_exhaustion``
     - default (CI)
     - Every request of a QP is lost. ``retry_init`` timeouts, then status 12 on the WQE even though
       it is unsignaled, and the QP in ERR
   * - ``rnr_exhaustion``
     - default (CI)
     - A SEND to an empty RQ with RNR retry 2. Three RNR NAKs, two RNR waits, then status 13
   * - ``rnr_srq_back_to_back``
     - default (CI)
     - SENDs back to back to an empty SRQ with RNR retry 7 (design review 8, go-back-N model rule
       ``RULE_RNR_SETS_FLAG``). RNR NAKs only at the first PSN, no sequence-error NAK, no transport
       retry spent, all complete in order once receives are posted
   * - ``rnr_waits_free_the_store``
     - default (CI)
     - Sixteen QPs with full send queues wait on RNR NAKs with unlimited retry while a seventeenth
       completes 16 messages in at most twice its time alone plus 20 µs (design review R3)
   * - ``rnr_wake_list_full``
     - default (CI)
     - The same with seventeen waiting QPs, one more than the wake list holds, so one of them
       waits in the deferred ring. An eighteenth QP must still finish within the same bound
   * - ``rnr_waits_beyond_wake_list``
     - default (CI)
     - The same with 36 waiting QPs of ten SENDs each. The twenty beyond the wake list would hold
       more than the 160 store entries if they kept their active entries
   * - ``timeouts_park``
     - min (CI)
     - Ten QPs whose peer drops every request fill the eight active entries and wait on 4.2 ms
       timeouts. They park while others wait for an entry, and a QP with a live peer completes 12
       messages in at most twice its time alone plus 30 µs. One early timeout per park, none
       expired
   * - ``late_ack_after_park``
     - min (CI)
     - A QP whose ACK is held back parks on its timer beside QPs with a dead peer. The late ACK
       wakes it, it resends from ``una_psn``, and both WRITEs complete with status 0 within 100 µs,
       the resent packets counted as duplicates at the peer
   * - ``rnr_ignores_seq_nak``
     - default (CI)
     - A sequence-error NAK at ``una_psn`` put on the link during an RNR wait is ignored and counted
       in ``ACK_DROPS`` (go-back-N model rule ``RULE_IGNORE_SEQ_NAK_AT_RNR``)
   * - ``ack_range``
     - default (CI)
     - ACKs and NAKs put on the link outside the outstanding range across the PSN wrap, and
       reserved syndromes, are dropped, counted and change nothing
   * - ``nak_held_in_queue``
     - default (CI)
     - A NAK held in the ACK queue by a stalled link while the rest of the gap arrives still leaves
       and recovers without a timeout (pipeline model rule ``RULE_NAK_NOT_OVERWRITTEN``)
   * - ``acks_at_queue_head``
     - default (CI)
     - Small WRITEs while the link stalls now and then. ACK PSNs never go back and the last covers the
       last WRITE (pipeline model rule ``RULE_NO_COALESCE_INTO_POP``)
   * - ``gaps_on_two_qps``
     - min (CI)
     - WRITEs of two QPs interleaved at line rate after enough other QPs that their contexts start
       cold, one loss on each. One NAK per gap and no timeout (pipeline model rule
       ``RULE_RESPONDER_LOCKS``)
   * - ``nak_inside_message_being_cut``
     - default (CI)
     - A 2-packet WRITE loses its first packet and recovers, then a 60-packet WRITE loses its
       seventh, whose NAK arrives while the WRITE is still being cut. The QP goes back into the
       WRITE, every packet reaches the peer, two rewinds, and no packet of a WQE leaves after its
       CQE
   * - ``seq_nak_after_full_retransmission``
     - default (CI), min (CI)
     - Sixteen packets sent, a loss at the fifth, and in the retransmission a loss at the
       fourteenth, whose NAK at ``una_psn`` comes after the highest PSN has been resent. The NAK is
       taken at once: two rewinds, no timeout and no ACK drop, at a ``TIMER_TICK`` of 16 cycles
   * - ``rnr_wait_keeps_retransmission_end``
     - default (CI), min (CI)
     - A timeout rewinds eight WRITEs (PSNs 0 to 31) to PSN 0, and the test answers the resend
       with an RNR NAK. After the wait a sequence-error NAK at PSN 12 arrives before PSN 31 is
       resent, so it is dropped. One RNR wait, one ACK drop, and the loss recovered by a second
       timeout
   * - ``no_resend_after_ack_retires``
     - min (CI)
     - Two SENDs whose ACKs are lost are resent on a timeout, and the test puts an ACK of both on
       the link while the second one's payload is read again. Nothing of either leaves after its
       CQE, and the second buffer, which software then reuses, is not read after the CQE
   * - ``late_responses_under_load``
     - min (CI)
     - Fifteen RC QPs, more than the active entries, send SENDs, WRITEs of two to five packets,
       READs and fetch-and-adds while A's link ready is held low in bursts of 3 to 25 µs. The link
       holds every response for up to 8 µs, one in five for 26 to 39 µs so that QPs park, and drops
       or doubles a few. One QP's WRITE at PSN 8 has an absent R_Key, and B drops the two WRITEs
       behind it in ERR. Every signaled WQE completes once, the bad WRITE with status 10 and the two
       behind it flushed, no request leaves after its WQE's CQE, READ and fetch-and-add results
       match, and each QP's PSNs follow the rewinds that NAKs, timeouts and parks explain
   * - ``error_nak_while_parked``
     - min (CI), known issue
     - Three QPs park on their timers with three one-packet WRITEs unacknowledged, and each gets an
       error NAK (0x61, 0x62, 0x63) at its second PSN. The first WRITE completes with status 0, the
       second with status 9, 10 or 11, the third is flushed, each QP raises ``QP_FATAL`` with cause
       1, and neither of the first two WRITEs is sent again
   * - ``error_nak_after_rewind``
     - min (CI), known issue
     - A sequence-error NAK at the third of eight WRITEs rewinds the QP, and a remote access error
       NAK at the seventh follows it. WRITEs one to six complete with status 0, the seventh with
       status 10 and the eighth is flushed, with ``QP_FATAL`` cause 1, one rewind and no ACK drop
   * - ``error_nak_during_rnr_wait``
     - min (CI), known issue
     - Four SENDs to a peer with two receive WQEs, and a remote operational error NAK at the third
       SEND's PSN while the QP waits out the RNR NAK. The first two complete with status 0, the
       third with status 11 and the fourth is flushed, with ``QP_FATAL`` cause 1 and no resend
   * - ``implicit_nak_past_send_point``
     - default (CI)
     - A compare-and-swap, a 16-packet WRITE and a fetch-and-add lose every answer and time out.
       The ACK at the fetch-and-add's PSN arrives while the retransmission is inside the WRITE. It
       is an implicit NAK: the WRITE retires, the fetch-and-add is sent again at its own PSN, and
       ``REWINDS`` counts it beside the timeout
   * - ``implicit_nak_past_send_point_read``
     - min (CI)
     - A 3-packet READ at 0x3F, a 16-packet WRITE and a SEND time out, and the READ's responses are
       lost again. The ACK at the SEND's PSN arrives while the retransmission is inside the WRITE.
       It is an implicit NAK for the READ, which is asked for again, and ``REWINDS`` counts it
       beside the timeout
   * - ``implicit_nak_across_exit``
     - min (CI)
     - QP 28 has started sixteen WQEs, the last a READ, three WRITE packets and a fetch-and-add, and
       another QP waits for an entry. After a timeout and the READ's answer, the ACK at the
       fetch-and-add's PSN is an implicit NAK, and the QP leaves its entry. The link doubles that
       ACK every ten cycles until the waiting QP is in, every copy is counted in ``ACK_DROPS``,
       and the readmitted QP sends the fetch-and-add at its own PSN and completes it
   * - ``uc_resend_after_readmission``
     - min (CI)
     - A UC QP cuts its last WQE while its link is held, leaves the active table and is readmitted
       by the next doorbell before that WQE completes. Every WQE starts exactly one message, in
       ring order
   * - ``doorbell_per_wqe``
     - default (CI)
     - Sixteen RC QPs post eight 64 B SENDs each, one doorbell per WQE, each doorbell rung 0 to
       870 ns after the ACK of the previous SEND leaves the peer, with a 120 ns host. Every WQE is
       sent and completed and no doorbell is dropped
   * - ``rnr_waiters_leave_room``
     - default (CI)
     - Sixty-eight QPs with unlimited RNR retry each post ten SENDs to an empty receive queue. The
       test keeps the RNR NAKs (40,000 cycles) on the link until every active entry is taken and
       delivers them together. The four QPs left in the deferred ring send within 5,000 cycles,
       and ERR then flushes every WQE
   * - ``perf_recovery``
     - default
     - A 4,096 B packet dropped under the 8-QP WRITE load: the first retransmission leaves within 64
       cycles plus one host read of the NAK's last beat entering the receive port. A lost ACK on
       an idle link: the retransmission leaves within one tick past the ACK timeout
   * - ``perf_write_throughput``
     - default
     - WRITE throughput both ways, 8 QPs, 1 MiB messages, 4 KB MTU (target 95 Gb/s)
   * - ``perf_message_rate_inline``
     - default
     - 64 B inline RC SENDs over 64 QPs (target 25 Mpps), with the non-inline and shared-SRQ
       figures beside it

   * - ``uc_drops``
     - default (CI)
     - Responder behaviour: a UC message that loses its First, a Middle, its Last or its Only packet
       on the link is discarded, the responder takes up again at the next First or Only, a SEND
       that finds the receive queue empty is dropped, and no ACK or NAK is sent
   * - ``ud_paths``
     - default (CI)
     - CQE: UD receive completions carry the source QP, SLID, SL and P_Key index, with and without
       a GRH and through an SRQ. Responder behaviour: a receive buffer too short completes with a
       local length error. Send path: a UD SEND over one MTU completes with a local length error
   * - ``pkey_members``
     - default (CI)
     - Wire format: two limited members of a partition never talk on RC, UC or UD, a full and a
       limited member talk either way, a differing partition number is dropped on UC, and an entry
       whose low 15 bits are zero never matches, each packet counted once in ``DROP_PKEY``
   * - ``send_inv_race``
     - default (CI)
     - Memory invalidation: a SEND with Invalidate names the R_Key of a WRITE that another QP is
       streaming, sent before, with and during the WRITE. The placed packets are a prefix of the
       WRITE, no write lands after the receive CQE, a cut WRITE completes with a remote access
       error, and the old key then fails. An invalid key, another PD or a key without remote
       rights completes the receive with status 9 and leaves the entry alone
   * - ``dereg_stream``
     - default (CI)
     - Memory invalidation: ``DEREG_MR`` while 4 KB WRITE packets are placed into the region. No
       write lands after the command reports success, and a second ``DEREG_MR`` of the key fails
       with status 0x11. The key index registered again over other pages takes a WRITE there while
       the old key fails, and a SEND into a deregistered receive buffer draws a remote operational
       error NAK and a local protection error completion
   * - ``cq_events``
     - default (CI)
     - Events: arming for the next and the next solicited CQE, one event per arm, an arm that never
       weakens, disarming, an error CQE on a CQ armed for solicited completions, ``QP_FATAL``
       causes 1 and 4, each entry after the B of the CQEs before it, and MSIs that follow their
       entries
   * - ``eq_overflow``
     - default (CI)
     - Events: a full event queue drops and counts in ``EVENT_DROPS``, a dropped event still
       disarms, the queue's second pass, no entry while ``EQ_EN`` is 0, no MSI while ``MSI_EN`` is
       0, and a CQ overflow raising ``CQ_ERROR`` and then ``QP_FATAL`` with cause 6
   * - ``msi_at_issue``
     - default (CI)
     - Events: B's entries and MSIs on AXI write IDs 16 to 31. The host holds every B response for
       600 ns once an entry's data arrives, and software writes a register meanwhile. The MSI
       follows the entry's B, carries an ``MSI_DATA`` written during the hold, and is not issued
       when ``MSI_EN`` was cleared during the hold
   * - ``host_errors``
     - default (CI)
     - Ports and timing: a SEND's payload read and a CQE write answered ``SLVERR`` count once each
       in ``HOST_ERRORS``. The SEND's packet is dropped by the peer for its ICRC, its WQE completes
       with status 2 and ``QP_FATAL`` cause 7 follows. The failed CQE write raises ``CQ_ERROR``
       with cause 10. Another QP then runs clean
   * - ``local_invalidate_keys``
     - default (CI)
     - Local invalidate WQEs on RC and UC: the key entry in host memory written invalid with the
       next generation, a CQE with opcode 5 in SQ order, a SEND behind it with the key failing with
       status 4 and ``QP_FATAL`` cause 8, and a wrong key byte or protection domain failing with
       status 4 and the entry unchanged
   * - ``qp_flush``
     - default (CI)
     - State changes: a QP entering ERR flushes its posted receive WQEs and its outstanding send
       WQEs in ring order with flush-error CQEs, a doorbell in ERR flushes the WQEs it posts, packets
       to the QP are dropped as ``DROP_QP_STATE``, and a QP on an SRQ raises ``LAST_WQE_REACHED``
       and leaves the SRQ alone
   * - ``sqd_drain``
     - default (CI)
     - State changes: SQD in the middle of a WRITE stream stops at a message boundary, raises
       ``SQ_DRAINED`` once, sends nothing more, accepts an attribute change, and finishes the queue
       after the return to RTS
   * - ``sqd_rnr_wait``
     - default (CI)
     - State changes: a QP parked for an RNR wait enters SQD, sends both started SENDs at its wake
       tick, starts no WQE posted in SQD, raises ``SQ_DRAINED`` once after their CQEs, and sends
       the rest after the return to RTS
   * - ``sqe_flush``
     - default (CI)
     - State changes: a local protection error moves a UC QP to SQE, the WQEs behind it and one
       posted in SQE are flushed with no event, and the QP runs again after the return to RTS, all
       against the model

   * - ``read_atomic_basic``
     - default (CI)
     - READs of 0, 1, MTU-1, MTU, MTU+1 and 3 MTU+5 B both ways, compare-and-swap that hits and
       misses, fetch-and-add across 2^64. Returned values and targets against values the test
       computes, and each READ's data and atomic's value written before its CQE
   * - ``read_mtu_sweep``
     - default (CI)
     - READs around one and several MTUs at every MTU, with a fetch-and-add on each QP
   * - ``atomics_every_mtu``
     - default (CI)
     - At every MTU and both ways, READs of 0 and 1 B, a compare-and-swap that hits and one that
       misses, a fetch-and-add that carries past 2^32 and a READ of two MTUs behind them. Returned
       values and targets against values the test computes
   * - ``read_large``
     - default
     - READs of 3 MiB at a 4 KB MTU and 1 MiB at a 256 B MTU with a fast host
   * - ``read_large_every_mtu``
     - default
     - READs of 2 MiB and a few bytes at MTUs of 512, 1,024 and 2,048 B at once, with a fast host
   * - ``read_psn_wrap``
     - default (CI)
     - A READ response whose PSNs cross 2^24, then a fetch-and-add, a WRITE and a READ after it
   * - ``read_duplicate_mid_response``
     - default (CI)
     - A READ response loses a middle packet. The next one is an implicit NAK, and the READ is asked
       for again from the lost PSN with its RETH moved on, while the first response is still being
       sent. Then a READ request that the link duplicates. One rewind, no timeout
   * - ``atomic_duplicate``, ``duplicate_atomic_pending``
     - default (CI)
     - A fetch-and-add that the link duplicates while the original waits for its host read (2 µs
       in the second), and the same request again after it completed. One execution, every atomic
       ACK carries the original value, and each copy without one is counted in ``DUP_DROPS``
       (go-back-N model rule ``RULE_REPLAY_PENDING_DROP``, design review 9)
   * - ``atomic_then_write``
     - default (CI)
     - On one QP a READ then a WRITE, a fetch-and-add then a WRITE to its address and a SEND, and a
       compare-and-swap then a WRITE and a SEND. The WRITEs win, each SEND completes after the
       atomic before it wrote, and nothing is sent again (design review 1 and R1)
   * - ``atomics_seventeen_qps``
     - default (CI)
     - Seventeen QPs fetch-and-add powers of two to one counter, each request duplicated on the
       link. The returned values form one order of execution, and the first atomic sent again after
       sixteen later ones gets its first value (design review 9 and R4)
   * - ``read_then_bad_write``
     - default (CI)
     - A 1 MiB READ then a WRITE with an R_Key nobody registered. The READ completes with its data,
       the WRITE with status 10 (design review R5)
   * - ``rd_errors``
     - default (CI)
     - Completion statuses, one QP each: a READ with a bad R_Key (10), a misaligned atomic (9), a
       READ into a buffer whose L_Key fails (4) and an atomic with a local length other than 8 B
       (1)
   * - ``read_dereg_rkey``
     - default (CI)
     - ``DEREG_MR`` of the R_Key of a 64 KB READ while it is answered (design review R2). No read
       beat of the source comes after the command's status. The responder's remote access error
       NAK lies inside the READ's PSNs, and the READ's CQE, with status 10, is polled within 5 µs
       of that NAK leaving the responder, with no READ request for it after the NAK. A later READ
       with the key also fails with 10
   * - ``nak_inside_read``
     - default (CI)
     - A 4 KB READ at a 1 KB MTU whose third response is lost and whose fourth is replaced by a
       remote access error NAK at its PSN. The READ completes with status 10 within 5 µs of the
       NAK, its first two responses stay in the local buffer, and there is no rewind and no new
       READ request
   * - ``read_dereg_lkey``
     - default (CI)
     - ``DEREG_MR`` of the L_Key of a 64 KB READ's local buffer while its responses are placed
       (design review R2). No write into the buffer comes after the command's status, the READ
       completes with status 4, and a later READ into the buffer also fails with 4
   * - ``atomic_dereg``
     - default (CI)
     - ``DEREG_MR`` of a region while fetch-and-adds on one word from eight QPs, one outstanding
       per QP, wait on the address lock or for their write (design review R2). No atomic write
       lands after the command's status, each QP's atomics succeed up to some WQE, the next fails
       with status 10 and the rest are flushed, and the word holds the count of successful
       additions
   * - ``rd_service_matrix``
     - default (CI)
     - A READ WQE on UC completes with status 2. READ and atomic requests put on the link to UC and
       UD QPs are dropped and counted in ``DROP_OPCODE``
   * - ``reads_outstanding``, ``reads_outstanding_short``
     - default, default (CI)
     - Three QPs post sixteen READs each, 64 KB or 4 KB, an initiator depth of 15. All complete
       with no timeout, no rewind and no request dropped (design review 2)
   * - ``rd_fence_and_depth``
     - default (CI)
     - With an initiator depth of 2, never more than two READs and atomics without their last
       response on the link, and a fenced WRITE leaves only after every response before it arrived
   * - ``rd_one_resource``
     - min (CI)
     - One responder resource and an initiator depth of one: READs, fetch-and-adds, SENDs and
       WRITEs on two QPs
   * - ``owed_ack_after_duplicate``
     - default (CI)
     - A copy of a SEND reaches the responder behind a READ request. Its ACK leaves after the READ
       response, and the READ is not asked for again (go-back-N model rule ``RULE_OWED_ACK``)
   * - ``rnr_flag_before_read``
     - default (CI)
     - A SEND to an empty RQ and a READ behind it. Only RNR NAKs, no sequence-error NAK and no
       timeout, and both complete once a receive is posted (rule ``RULE_RNR_SETS_FLAG``)
   * - ``one_retry_per_lost_read_response``
     - default (CI)
     - The counterexample of rule ``RULE_IMPLICIT_NAK_ONCE``: a SEND copy owes its ACK behind a
       2-packet READ whose first response packet is lost. One rewind, the READ is asked for again
       once, and the responses to that request leave ahead of the ACKs of the requests behind it
   * - ``lost_read_retry``
     - default (CI)
     - A READ's Last response and then its re-request are lost. The ACKs behind it are the same
       gap, the transport timer sends the request again, and everything completes after one
       timeout
   * - ``lossy_random_rd``
     - default (CI)
     - ``lossy_random`` with READs, fenced READs and fetch-and-adds mixed in, on their own QPs.
       Every counter ends at the sum of its additions. Seeds 2 to 12 (``CPS_SEED``) were run by
       hand and pass. Seeds 9, 11 and 12 ran on this tree. Seeds 4 to 8 and 10 ran before the
       change to the duplicate READ cut, and seeds 2 and 3 before the owed duplicate READ as well
   * - ``read_write_errors``
     - default (CI)
     - The host fails the write of a READ's second response on one QP and of a fetch-and-add's
       original value on another. Each WQE completes with status 4 once its last response is
       placed, its QP raises ``QP_FATAL`` with cause 8 and the SEND behind it is flushed, and a READ
       on a third QP completes
   * - ``lossy_random_atomics``
     - default (CI)
     - Compare-and-swap that hits and misses and fetch-and-add mixed with READs, SENDs and WRITEs
       both ways through the lossy link. Each QP has its own target word, so every returned value
       and every final word is known from the send-queue order
   * - ``lossy_reads_atomics_mixed``
     - min (CI)
     - READs of one byte to five MTUs, compare-and-swap, fetch-and-add, SENDs and WRITEs both ways on
       four RC QPs of different MTUs, one READ or atomic in flight per QP, through a link that drops
       3% of the packets each way and nothing else. Returned values and final words come from the
       send-queue order, and completions and host memory are compared with the models
   * - ``duplicate_read_behind_atomics``
     - default (CI)
     - Two QPs queue atomics while host reads take 2 µs, and a 1 B READ request behind a waiting
       fetch-and-add is duplicated by the link. Every request is answered and the atomics return
       the values the test computes
   * - ``send_between_atomics``
     - default (CI)
     - A fetch-and-add, a SEND, a WRITE and a compare-and-swap of one QP while host reads take
       2 µs, so the SEND and WRITE wait for the first atomic while the second is already counted.
       Everything completes, and the compare-and-swap returns the fetch-and-add's result
   * - ``atomics_nine_qps_sends``
     - default (CI)
     - Nine QPs each send a fetch-and-add on a word of their own and a SEND behind it, all at once,
       while host reads take 2 µs. Every atomic returns its word's first value, and each SEND's
       receive CQE is written at B after its own atomic's write
   * - ``atomics_two_qps_in_flight``
     - default (CI)
     - Two QPs keep up to 16 fetch-and-adds each in flight, 32 and 8 in all, each QP on a word of
       its own. Each atomic returns the running sum of its QP's adds before it
   * - ``rd_intake_ninth_qp``, ``rd_intake_full_ack``, ``rd_intake_full_atomic``,
       ``rd_intake_full_dup_read``, ``rd_intake_deferred_atomic``, ``rd_intake_second_ack``
     - default (CI)
     - The first progress rule at the read responder's intake. B's link is held for 60 µs, so READ
       responses wait, and the case's request reaches B: a READ of a ninth QP while eight QPs have
       32 KB READs pending, an ACK, an atomic or a duplicate READ of a QP while five QPs fill the
       window, an atomic behind seven deferred 64 KB READs of its QP, or a second ACK owed behind
       deferred READs. Three READs of another QP follow it, enough to fill the request port of the
       read responder if the case's request is not taken. Eight inline SENDs of a third QP must
       then all be received within 15 µs, before the link is released, and no READ response may
       have left B by then. Everything completes afterwards
   * - ``err_under_traffic``
     - default (CI)
     - QP states: both QPs of an RC pair are moved to ERR by command while SENDs and WRITEs run both
       ways. Each side's signaled WQEs complete with success up to some WQE and every later one,
       posted in ERR included, with a flush error in SQ order. Every receive WQE completes once,
       the unused ones flushed in RQ order. Every message completed with success reached the peer,
       nothing lands after the move, no request leaves after it, ``DROP_QP_STATE`` counts the
       packets that arrived during or after the command, and no event is raised
   * - ``err_on_srq``
     - default (CI)
     - QP states: a QP on an SRQ is moved to ERR while SENDs arrive. It raises one
       ``LAST_WQE_REACHED``, flushes at most the WQE of a message in progress, and leaves the other
       SRQ WQEs to a second QP on the SRQ
   * - ``err_mid_message``
     - default (CI)
     - QP states: a SEND loses its last packet and the receiving QP is moved to ERR. The receive
       WQE the SEND took and the two behind it complete with flush errors in RQ order
   * - ``invalid_request_mid_send``
     - default (CI)
     - QP states: the link lengthens the last packet of a two-packet SEND to 260 B at a 256 B MTU.
       The receiving QP answers with an invalid request NAK, and its four receive WQEs complete
       with flush errors in RQ order, the one the SEND First took first. The SEND completes with
       status 9
   * - ``fatal_then_flush``
     - default (CI)
     - QP states and events: a remote access error NAK completes the WRITE with status 10, then
       ``QP_FATAL`` cause 1 and the flush of three WQEs and two receive WQEs, and the responder
       raises cause 4 and flushes its receive WQEs. CQEs, events and MSIs match the model, and
       the requester's ``QP_FATAL`` entry is issued after the B of the failed WQE's CQE
   * - ``flush_full_cq``
     - default (CI)
     - QP states: ten posted receive WQEs flushed into a four-entry CQ give four flush CQEs, one
       ``CQ_ERROR``, six ``CQ_DISCARDS`` and no ``QP_FATAL``. Send WQEs posted in ERR are flushed by
       their doorbell
   * - ``sqd_under_traffic``
     - default (CI)
     - QP states: SQD under traffic both ways. One ``SQ_DRAINED``, raised after the last request
       sent was acknowledged, no request between it and the move back to RTS, some WQEs left for
       after it, illegal moves out of SQD refused, and every WQE complete in order
   * - ``sqe_uc_ud``
     - default (CI)
     - QP states: a UC SEND with a bad L_Key and a UD SEND over one MTU complete with their errors
       and move their QPs to SQE. Later WQEs, and those posted in SQE, complete with flush errors,
       the receive queues keep taking the peer's SENDs, SQE to SQE is refused, SQE to RTS resumes,
       and no event is raised
   * - ``sqe_flush_overflow``
     - default (CI)
     - QP states: a UC QP in SQE flushes six SENDs posted in SQE into a four-entry send CQ. The
       CQ holds the error CQE and three flush CQEs, raises ``CQ_ERROR`` and discards the other
       three. The error of the flush CQE that overflowed moves the QP on to ERR with ``QP_FATAL``
       cause 6 and the flush of its two receive WQEs
   * - ``qp_recreate``
     - default (CI)
     - QP states: both QPs of a pair are destroyed while a WRITE and SENDs are in flight and
       created again at once with new rings and PSNs. No packet of the old QP leaves after its
       ``DESTROY_QP``, none of its data lands after the peer's, and the new QPs run clean
   * - ``destroy_writes_send_state``
     - default, min (CI)
     - QP states: six RC QP pairs are destroyed right after their CQEs, while they still hold
       their scheduler entries. The QP context table read back after each ``DESTROY_QP`` holds
       the final ``next_psn``, ``una_psn``, ``send_idx`` and ``sq_ci`` with ``active`` clear. The
       QPs are created again with new PSNs, and their second destroy writes the new final state
       and an epoch two above the first
   * - ``destroy_in_every_state``
     - min (CI)
     - QP states: RC QPs are destroyed while they wait for ACKs from a peer that drops every
       request, in SQD with WQEs unacknowledged, in ERR with their flush owed, just after an RNR
       NAK, and parked on their transport timer. Every ``DESTROY_QP`` ends within 20 us, and the
       context table then holds the send state of the QP's last exit with ``active`` clear. The
       QPs are created again, carry traffic, and their second destroy writes the exact final state
       and an epoch two above the first
   * - ``srq_recreate``
     - default (CI)
     - QP states: an SRQ whose WQE 1 sits in the receive WQE cache is destroyed and created again
       under its number. WQE 1 of the new ring is found only through the cache, and both SENDs land
       in the new ring's buffers, none in the old ones
   * - ``uc_ud_send_completions``
     - default (CI)
     - CQE: the write address of every UC and UD send CQE is issued after the last beat of every
       read of its payload, with host read jitter
   * - ``local_invalidate``
     - default (CI)
     - Memory invalidation: a local invalidate WQE, and a WRITE with its key that then fails with a
       remote access error and places nothing. An RC QP posts a SEND from region K, a local
       invalidate of K and a SEND from K at once: the first SEND and the invalidate complete and
       the second fails with a local protection error. A local invalidate of another PD's region
       fails, and the key entries and ``QP_FATAL`` events match the model
   * - ``srq_limit``
     - default (CI)
     - Events: ``SRQ_LIMIT`` once per arm, from the SEND that leaves fewer WQEs than the limit, an
       arm above the posted count that fires at the next SEND, a limit of 0 that disarms, and a
       limit given to ``CREATE_SRQ``, with entries and MSIs matching the model
   * - ``host_error_outcomes``
     - default (CI)
     - Ports and timing, against the model: an RC and a UD SEND whose payload reads fail leave with
       an inverted ICRC that the peer drops and counts, complete with status 2, and move the RC QP
       to ERR with ``QP_FATAL`` cause 7 and the UD QP to SQE, and later WQEs are flushed. A failed
       receive CQE write raises ``CQ_ERROR`` with cause 10 and the next CQE takes the next slot
   * - ``ud_grh``
     - default (CI)
     - CQE: UD SENDs of 0 B to one MTU with and without a GRH into buffers of exactly the size they
       need. The GRH as received fills the first 40 bytes, the payload follows, the CQE's ``grh``
       bit and length follow, a buffer one byte short gives a local length error, and nothing is
       written past the datagram
   * - ``defect_local_err_behind_acks``
     - default (CI)
     - Three RC QPs with two SENDs and two WRITEs sent and their ACKs held back, then a WQE that
       fails its local checks (an L_Key of no region, a buffer past its region, a region of another
       PD), then two more WQEs. Nothing from the failed WQE on is sent, and the CQEs come in SQ
       order: status 0 for the earlier WQEs, 4 for the failed one (written unsignaled too), 5 for
       the later ones, with ``QP_FATAL`` cause 8. Behind a peer that never answers, the oldest WQE
       ends with status 12 and only the retry-exceeded ``QP_FATAL`` is raised
   * - ``defect_read_resp_length``
     - default (CI)
     - A READ Middle response one beat short and a READ Last response of 4 B, changed on the link
       with a good ICRC. Each unsignaled READ completes with status 7, its QP is in ERR (a later
       SEND is flushed), and no byte of the changed packet reaches the buffer
   * - ``defect_sixteen_reads``
     - default (CI)
     - ``max_rd_atomic`` 16 against 16 responder resources. Of seventeen READs posted while the
       responder's link is held, exactly sixteen leave before the first response arrives, and all
       complete with no timeout, rewind or duplicate
   * - ``defect_timeout_codes``
     - default (CI)
     - ``TIMER_TICK`` of one cycle. A timeout code of 16 resends a WRITE whose ACK was lost 2^16
       ticks after it, and an RNR NAK with code 31 delays the resend by 120,000 ticks, each within
       one tick plus the host read of the payload
   * - ``defect_repeated_nak``
     - default (CI)
     - A sequence-error NAK duplicated by the link on a QP with one retry gives one rewind, no
       status 12, and each PSN from the lost one resent once. ACKs held back across a timeout and
       its rewind retire their WQEs when they come, and no request at or before an ACK's PSN leaves
       later than 4 µs after that ACK arrived
   * - ``defect_send_inv_links_full``
     - default (CI)
     - Both engines stream 64 KB WRITEs on four QPs each way, each WRITE followed on its QP by a
       SEND with Invalidate of a region of the receiver, so each engine receives them while its
       transmit path is full. All complete within 400 µs, every receive CQE has status 0 and
       ``inv_valid`` with its R_Key, and every named key ends invalid
   * - ``defect_host_errors_burst``
     - default (CI)
     - Six QPs meet failed host accesses within a few cycles: RC SEND and WRITE payload reads
       (status 2, cause 7), the middle packet of a UC SEND (status 2, QP in SQE), a receive CQE
       write (``CQ_ERROR`` cause 10), and placement writes of a SEND (receive status 4) and a WRITE
       (cause 10). ``HOST_ERRORS`` is exactly 3 at each engine
   * - ``defect_placement_write_error``
     - default (CI)
     - A failed placement write in the middle of a three-packet SEND and of a WRITE with immediate.
       Each receive CQE has status 4, the QPs go to ERR with ``QP_FATAL`` cause 10, the receive
       behind the SEND is flushed, and the host keeps no byte of the failed writes
   * - ``defect_owed_placement_write_error``
     - default (CI)
     - The same failed SEND while four QPs that software has just moved to ERR, with 1,500
       posted receives each, hold the flush note register. A ``QUERY_QP`` of the SEND's QP as soon
       as it is in ERR shows the owed flush. The claimed receive WQE still completes with status
       4 and the one behind it with status 5, and the four long flushes match the model
   * - ``defect_page_table_read_error``
     - default (CI)
     - Every page-table read of a SEND's source region fails. Within 200 µs the SEND gets an error
       CQE (status other than 0) or its QP a ``QP_FATAL`` event, and a second QP completes eight
       messages meanwhile
   * - ``defect_page_table_offset``
     - default (CI)
     - Regions of 4 KB and 2 MB pages whose page tables start 0x08 to 0x38 bytes into a 64 B line.
       WRITEs read their local buffers from later pages, one across a page boundary, and WRITEs
       and a SEND of the peer are placed through such regions. Payloads and placed bytes match
       the model
   * - ``defect_dereg_write_error``
     - default (CI)
     - A ``DEREG_MR`` whose key entry write the host fails ends with status 0x11. A SEND and a WRITE
       from the region then complete with status 0, and a second ``DEREG_MR`` succeeds and leaves
       the entry invalid with generation 1
   * - ``defect_park_two_acks``
     - min (CI)
     - A QP parked on its timer beside QPs with a dead peer gets two ACKs back to back, the second
       before it is admitted again. Both WRITEs complete with status 0 within 100 µs
   * - ``long_read_beside_others``, ``long_read_16m_beside_others``
     - default (CI), default (full)
     - A 1 MiB READ (16 MiB in the full run) at a 4 KB MTU streams while three other QPs run 64 B
       READs, 64 B SENDs and fetch-and-adds in rounds over the first half of its time on the link,
       from regions cached beforehand. Each of their WQEs has its CQE written within 7.3 µs of its
       request leaving A: five host reads of 1.06 µs (QP and CQ contexts at both ends and the
       payload, receive WQE or atomic read) and six 4 KB packets of the landing buffer ahead of it
       on the link. The fetch-and-adds return the running sum, and every READ has its data
   * - ``atomics_beside_sends``
     - default (CI)
     - Thirty-two fetch-and-adds on one word of one QP, while eight other QPs send four SENDs each
       from and into cached regions. The host model cannot slow one address, so the atomics are
       slow by their number, and the last atomic ACK must leave after the last SEND. Each receive
       CQE is written within 5.1 µs of its SEND's arrival at B (three host reads and 32 SENDs at
       the lock stage's 20 cycles), each send CQE within 7.2 µs of its request leaving A, and the
       atomics return the running sum
   * - ``atomics_beside_held_send``
     - default (CI), known issue
     - The case above with eight atomics in flight on the first QP, and a tenth QP that sends eight
       fetch-and-adds on a word of its own once five of the first QP's have arrived, then a SEND
       that B must hold until the last of them has written. The held SEND's receive CQE must come
       after that write, at least one SEND of the eight QPs that arrived after the held SEND must
       have its receive CQE written before it, and the bounds above hold
   * - ``local_invalidate_under_traffic``
     - default (CI)
     - A 16 KB SEND from region K, a local invalidate of K and another SEND on one QP, while four
       other QPs stream four 32 KB WRITEs each from cached regions. From the ACK of the first
       SEND to the local invalidate's CQE, no gap between two packets of the other QPs is longer
       than 1.23 µs (one host read and two 1 KB packets). The CQE has opcode 5 and status 0, and
       the key entry ends invalid. The CQE must come within 5.3 µs of that ACK (five host reads:
       the key entry, the key-table write, the last read translated before it, the CQ context and
       one for the scheduler to reach the WQE)
   * - ``ctx_set_collision``
     - default (CI)
     - Three QPs on each engine whose QPNs fold to one set of the context cache (the 16 QPN bits
       XOR-folded into 6-bit slices at 256 entries), with sixteen SENDs and WRITEs of 100 B to
       5,350 B both ways on each at once. Everything is delivered once and in order, and every
       completion and counter matches the model
   * - ``ack_behind_dup_read``
     - default (CI)
     - A 2 KB READ and a SEND on one QP, with the READ's two responses dropped once, so the
       SEND's ACK is an implicit NAK and the READ and SEND are sent again. B's link is held from
       the resent READ, and eight inline SENDs of another QP must all be received within 15 µs
       while it is held. After the resent READ, the ACK that covers the SEND leaves after the
       READ's last response packet
   * - ``send_inv_other_qps``
     - default (CI)
     - A 256 KB WRITE into region K of B, and once four of its packets have left, a SEND with
       Invalidate of K on another QP and four inline SENDs on each of four more QPs into cached
       regions. Every QP of the case, the SEND with Invalidate's included, has its context,
       address handle and receive region cached by one SEND first. None of those get an RNR NAK, ``RNR_NAKS`` stays 0, and each receive CQE is
       written within 4.1 µs of its SEND's arrival (three host reads and 16 SENDs at the lock
       stage). The WRITE's landed packets are a prefix and none lands after the invalidation's
       CQE, it completes with status 0 or 10 to match, and K ends invalid
   * - ``eq_write_error``
     - default (CI)
     - Two event queues on B fed by COMPLETION events. A failed entry write of queue 0 sets
       ``EQ_ERR`` and no other bit changes, the queue's next two events are dropped and counted in
       ``EVENT_DROPS`` while queue 1 takes its own, and clearing ``EQ_EN`` clears ``EQ_ERR`` and
       restarts the queue at entry 0. A failed MSI write of queue 1 sets ``MSI_ERR``, its entries
       go on, the next MSI is issued and lands with the new ``MSI_DATA``, and ``MSI_ERR`` stays
       until ``EQ_EN`` is cleared. ``HOST_ERRORS`` counts 2, and each register and counter is
       compared with the model's
   * - ``rd_dup_atomic_behind_deferred``
     - default (CI)
     - QP D runs a fetch-and-add to its end. Five QPs then fill the read-response window while
       B's link is held, QP C posts seven 64 KB READs and a fetch-and-add, and D three 64 KB READs,
       all deferred. A copy of each atomic request is put on the link, C's while its atomic is
       pending and D's long after it was answered, so D's is answered again from the replay
       cache. Three READs of another QP follow. Eight inline SENDs of a third QP must all be
       received within 15 µs while the link is held, each atomic runs once and returns 0, D's
       atomic is answered exactly twice, and every READ completes with its data
   * - ``defer_ring_host_errors``
     - default (CI)
     - Three idle QPs at B flush 4,096 WQEs each on ``MODIFY_QP`` to ERR, so a fourth QP moved to
       ERR right behind them owes its flush and goes to the deferred send ring (``QUERY_QP`` must
       show ``flush_owed``). The host fails that entry's write: ``DEFER_RING_ERROR`` names the
       index written, with cause 10, within 300 µs (the time is reported), and the QP's five
       flush-error CQEs follow without software help. Then the first read of a new owed QP's entry fails: the event names an entry of the
       line read, the QP still owes its flush 20 µs later and writes no CQE, and once software
       reads the QPN at that index and issues ``REQUEUE_QP`` its CQEs follow in ring order. Every
       idle QP's 4,096 CQEs are read from its CQ ring, ``HOST_ERRORS`` is 2, and ``REQUEUE_QP``
       at or above ``QP_LIMIT`` ends with 0x11
   * - ``placement_error_owed_flush``
     - default (CI)
     - Three idle QPs at B flush 4,096 WQEs each, and right behind them four QPs of A send a
       24-packet SEND whose first placement write at B fails. Each of B's QPs raises ``QP_FATAL``
       cause 10, its claimed receive WQE completes with status 4 and ``byte_len`` 0 and the three
       behind it with status 5 in RQ order, within 500 µs of the SENDs' doorbells because they
       follow the idle QPs' 12,288 flush CQEs (the time is reported as ``cut_cqes_after_us``), and
       at least one of their flushes must have gone through the deferred send ring.
       ``HOST_ERRORS`` is 4
   * - ``uc_read_errors_beyond_four``
     - default (CI)
     - Six UC QPs at A each send a six-packet SEND whose first packet's payload read fails, all at
       once. The spoiled first packet of each is sent, and the ones after it may be. Each WQE
       completes with status 2 against the model, each QP is in SQE by ``QUERY_QP`` with no event,
       ``HOST_ERRORS`` is 6, a WRITE posted in SQE is flushed, and after SQE to RTS a SEND on
       each QP completes with status 0
   * - ``msi_and_entry_errors``
     - default (CI)
     - Event queue 2 of B with COMPLETION events. Three MSI writes fail in a row: each entry is
       written, one MSI is issued after each, ``MSI_ERR`` is set and stays set after the host
       recovers, and the next MSI lands with the new ``MSI_DATA``. An entry write then fails:
       ``EQ_ERR`` is set too, the next two events write no entry and no MSI and count in
       ``EVENT_DROPS`` while queue 3 goes on. Clearing ``EQ_EN`` clears both bits, and the queue
       starts again at entry 0. Registers and counters are compared with the model's
   * - ``rd_ring_host_errors``
     - default (CI)
     - Eight QPs hold the read responder's header entries behind B's held link and a ninth QP's
       later READs go to the deferred request ring. The host fails the first entry write: the
       ninth QP goes to ERR with ``QP_FATAL`` cause 10 and the READ of that entry is never
       answered. The case runs again with another ninth QP and the first read of the first entry
       written fails: ``DEFER_READ_RING_ERROR`` (0x07) names that slot with cause 10 and no
       ``QP_FATAL`` follows, the requester sends the dropped READ again, and every READ completes
       with its data. The second case's entries follow the first case's in the ring, so the slot
       is not 0. ``HOST_ERRORS`` is 2. B's model has no ring, so the test moves the first ninth QP
       to ERR in the model as its entry write fails, and the model then counts the requester's
       repeats as ``DROP_QP_STATE``
   * - ``send_last_over_mtu``
     - default, min (CI)
     - An RC SEND First of 256 B (MTU 256 B) takes receive WQE 0, and the link lengthens its SEND
       Last to 260 B. B answers NAK 0x61 at the Last's PSN with MSN 0 and raises ``QP_FATAL``
       cause 5, and receive WQEs 0 to 3 complete with status 5 in RQ order, the claimed WQE 0
       first. A's SEND completes with status 9 and A raises ``QP_FATAL`` cause 1
   * - ``atomic_nak_keeps_msn``
     - default, min (CI)
     - On three QPs a SEND (MSN 1) is followed by an atomic that fails at B: a compare-and-swap at
       a VA that is not a multiple of 8, a fetch-and-add whose R_Key lacks the atomic right, and
       one past its region. The NAKs are 0x61, 0x62 and 0x62 at the atomic's PSN, each with MSN 1,
       the atomics complete with status 9, 10 and 10, the target is unchanged, and ``QP_FATAL``
       causes 5, 4 and 4 at B and 1 at A are written
   * - ``doubled_atomic_nak``
     - default, min (CI)
     - Two QPs of B (MTU 256 B) answer a compare-and-swap at PSN 0 and a 700 B READ at PSNs 1 to
       3, so their MSN is 2. A fetch-and-add at PSN 4 then fails, on QP 59 at a VA that is not a
       multiple of 8 and on QP 25 for lack of the atomic right, and the link delivers each twice
       back to back. Every NAK of either is 0x61 or 0x62 at PSN 4 with MSN 2, one or two of them,
       and ``QP_FATAL`` causes 5 and 4 at B and 1 at A are written
   * - ``doubled_read_nak``
     - default, min (CI)
     - As ``doubled_atomic_nak``, with a 300 B READ at PSN 4 whose R_Key does not exist in place
       of the fetch-and-add. Every NAK is 0x62 at PSN 4 with MSN 2, and ``QP_FATAL`` cause 4 at
       B and 1 at A are written
   * - ``doubled_error_naks``
     - default, min (CI), known issue
     - Seven QPs of A (MTU 256 B) each send two to five good requests (SENDs, a 2-packet WRITE, a
       2-packet READ, a fetch-and-add) and then one request that B refuses, which the link delivers
       twice back to back: a READ whose R_Key does not exist, a READ past the end of its region, a
       WRITE whose R_Key does not exist, a fetch-and-add at a VA that is not a multiple of 8, a
       fetch-and-add whose R_Key does not exist, a SEND longer than its receive buffer and a SEND
       whose receive buffer's L_Key does not exist. One or two NAKs (0x62, 0x62, 0x62, 0x61, 0x62,
       0x61, 0x63) come at the refused request's PSN, every one with the MSN of the good requests,
       and every ACK, READ response and atomic ACK carries the MSN of the good messages up to its
       PSN. The receive WQEs of the two SENDs complete with status 1 and 4, A's WQEs with the
       NAK's status, and ``QP_FATAL`` causes 4, 4, 4, 5, 4, 9 and 8 at B and 1 at A are written
   * - ``create_qp_clears_run_time_fields``
     - default, min (CI)
     - ``CREATE_QP`` is given a block with ``msn`` 0x5A5A5A and ``resp_res_tail`` 11. The first
       SEND is acknowledged with MSN 1, and the READ behind it writes responder resource slot 0 of
       its QP and is answered with MSN 2
   * - ``qp_limit_lowered_and_restored``
     - default, min (CI)
     - An RC QP n sends one SEND, and 0, 100 or 200 cycles after its CQE write
       ``QP_LIMIT`` is set to n, each delay on a QP of its own. 3,000 cycles later the limit goes
       back to ``MAX_QPS``, and a SEND posted then must be sent and complete with status 0
   * - ``dereg_failed_key_write``
     - default, min (CI)
     - The host answers the key entry write of a ``DEREG_MR`` with SLVERR once, for a region whose
       key a SEND has just used and for one never used. Each command ends with 0x11 and the host
       entry still reads valid, a SEND from each region then completes with status 0, and a second
       ``DEREG_MR`` of each ends with 0x02 and leaves the entry invalid. ``HOST_ERRORS`` is 2
   * - ``event_writes_on_completion_ids``
     - default, min (CI)
     - A ``COMPLETION`` event of an armed CQ and the ``QP_FATAL`` events of a WRITE with an absent
       R_Key, on both engines. Every CQE, event entry and MSI is written on an AXI ID from 16 to
       31, and the entries and MSIs keep the ordering rules
   * - ``msi_waits_for_entry_b``
     - default, min (CI)
     - The host answers A's writes on AXI IDs 16 to 31 about 150 cycles after their data and those
       on IDs 0 to 15 about 250 cycles after, with ``MSI_EN`` set. An RC QP exhausts its retries
       with two WQEs behind the failing one (``QP_FATAL`` cause 2), and then a CQ of four entries
       overflows (``CQ_ERROR``, then ``QP_FATAL`` cause 6). Each MSI is issued after the B
       response of every entry it follows, and never without an entry that no earlier MSI covered
   * - ``msi_registers_at_issue``
     - default, min (CI)
     - B's event queue 1 has ``MSI_EN`` set and the host answers writes 120 cycles after their
       data. As soon as the AW of a ``COMPLETION`` entry is seen, software clears ``MSI_EN``, and
       no MSI may follow. With ``MSI_EN`` set again, software changes ``MSI_DATA`` as soon as the
       next entry's AW is seen, before its B, and the one MSI must carry the new value
   * - ``flushes_after_access_errors``
     - default, min (CI)
     - Fourteen RC QPs of B with four receive WQEs each, host reads of 300 to 400 cycles. A sends
       each a 6,000 B READ, and once every READ request has left, QPs 2, 6, 10 and 14 a WRITE with
       an absent R_Key, and QPs 4, 8 and 12 a fetch-and-add and a 64 B SEND. Each WRITE draws NAK
       0x62 at its PSN with MSN 1, and each of the four QPs raises ``QP_FATAL`` cause 4 at B and
       cause 1 at A and flushes its four receive WQEs in RQ order. A later ``MODIFY_QP`` of QP 1
       to ERR flushes its four receive WQEs too
   * - ``acks_in_order_across_rewind``
     - default (CI)
     - B's QP 64 (MTU 2,048 B) takes one-packet READs, the first round at PSNs 0xFFFFEF and
       0xFFFFF0, a WRITE with immediate and a SEND with SE, with B's host reads at 6 µs so that the
       READ responses wait. B's own two WRITEs of each round are lost, and once A's READs and WRITE
       have reached B the test puts a sequence-error NAK on the link, so B's requester rewinds. The
       three rounds ring A's SEND 1.5 µs and 0.3 µs before the NAK and 0.3 µs after it. Every ACK
       must leave after the READ responses at earlier PSNs and in PSN order
   * - ``access_nak_under_load``
     - min (CI)
     - Sixteen RC QPs of B (48 to 63) take READs, WRITEs, SENDs and fetch-and-adds. QP 54 takes
       four 2-packet SENDs from PSN 0 and then a WRITE Only at PSN 8 with an absent R_Key and no
       READ pending. B must send NAK 0x62 at PSN 8 with MSN 4, A's WRITE completes with status 10
       (a retry error means the NAK was lost), and ``QP_FATAL`` causes 1 and 4 are written
   * - ``access_nak_three_rounds``
     - min (full)
     - The same with three rounds of a READ, a WRITE, a SEND and a fetch-and-add on each of the
       other fifteen QPs, so every signaled WQE of the busier load must still get its one CQE
   * - ``failed_reads_two_qps``
     - default (CI)
     - B's RC QPs 0x60 and 0x61 (MTU 1,024 B) have answered two SENDs each, so their MSN is 2. The
       link then delivers back to back a 3,000 B READ to 0x60 whose R_Key does not exist, the same
       to 0x61, and a copy of 0x60's READ. Every answer is NAK 0x62 at the READ's PSN with MSN 2
       (one for 0x61, one or two for 0x60), both QPs are in ERR by ``QUERY_QP`` 30 µs later, and
       ``QP_FATAL`` cause 4 is written for each. B's answers are dropped on the link, so A never sees them
   * - ``failed_atomics_two_qps``
     - default (CI)
     - The same pattern on fresh QP pairs with a fetch-and-add or compare-and-swap whose R_Key does
       not exist or lacks the atomic right, the copy of the first atomic 0 or 120 ns behind the
       second, and four more rounds of a failing READ with a failing atomic between it and its
       copy. Every NAK is 0x62 with MSN 2 and the targets are unchanged
   * - ``requests_behind_failed_read``
     - default (CI)
     - A 3,000 B READ with an absent R_Key at PSN p, then a 64 B WRITE Only with AckReq or a valid
       100 B READ at p + 3, 0 to 400 ns after the READ or 0 to 900 ns after its NAK has left, one
       QP each. The NAK carries MSN 2, and an answer to the later request, if one comes, follows the
       NAK and carries MSN 3 (an ACK for the WRITE, a READ response Only for the READ)
   * - ``failed_read_copy_back_to_back``
     - default (CI)
     - A 3,000 B READ whose R_Key does not exist, that runs past its region, or whose region lacks
       the remote read right, followed back to back by its copy, on an idle responder and again
       right behind another QP's valid 16 KB READ. Each failing QP answers NAK 0x62 with MSN 2, once
       or twice and nothing else, and the valid READ's response carries MSN 3
   * - ``msi_enable_held_aw``
     - min (CI), default, max (full)
     - B's event queue 1 has ``MSI_EN`` set and RC QP 0x31 has its receive CQ armed on it. The host
       takes an AW of B in about 2% of the cycles and answers writes 120 cycles after their data.
       Each try, A sends eight 4,096 B WRITEs on QP 0x36 and a 16 B SEND on QP 0x31, and software
       clears ``MSI_EN`` 0 to 588 cycles after the host took the ``COMPLETION`` entry's data, one try
       each 12 cycles. No MSI may be first offered (``awvalid``) after the write that cleared
       ``MSI_EN`` was answered
   * - ``msi_data_held_aw``
     - min (CI), default, max (full)
     - The same with ``MSI_DATA`` changed instead. An MSI first offered after the write was
       answered carries the new value, and one offered before the write started the old one

``known_issues.rst`` lists the tests that fail today. They stay in the suite and report as
expected failures.

Context cache unit tests
------------------------

``dv/unit/ctx/test_ctx.py`` drives the cache at 32 entries against a Python host memory and a
reference of every context's last written value. A lock's data must equal the reference, and a
peek's must be a value the context held while the peek was in flight, or exactly the reference where
the test writes nothing meanwhile.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - What it checks
   * - ``random_traffic``
     - 30,000 cycles of locks, posted writes and unlocks, peeks, pins, creates, flushes and
       address-handle reads from six ports, then every touched context flushed and compared in host
       memory. Peeks on the responder's port may be answered ``CtxRspMiss``.
   * - ``hit_latency``
     - A lock hit answered in 6 cycles, a peek hit in 5, a hit beside another port's miss in 8 or
       fewer
   * - ``host_failures``
     - Failed fills and write-backs reported once each while the completion unit holds its ready low
   * - ``pipelined_hits``
     - Three locks and two peeks that hit, offered back to back on the responder's port: accepted in
       five cycles, the first answered 6 cycles after acceptance, the five answers in five cycles and
       in request order. Three posted unlocks, one with data, read back by the next lock and peek.
   * - ``hit_behind_miss``
     - A peek and a lock that hit, behind a lock that misses on the responder's port, answered in the
       two cycles after the miss's answer, while a scheduler hit is answered in 8 cycles or fewer. A
       peek of an uncached line answered ``CtxRspMiss`` with line 0, and a peek after its fill
       answered in 5 cycles.
   * - ``lowered_limit_spares_pinned_line``
     - ``QP_LIMIT`` lowered below a QP whose line the scheduler has pinned. The scheduler's lock,
       write-unlock and unpin of it succeed, while its pin and another port's lock of it are refused
       (``CtxRspBadNum``), and the QP is usable again once the limit is raised.
   * - ``crossed_locks``
     - The responder's port locks B, then A while a requester completion lane holds A, and the
       lane's next lock asks for B. Neither lock is answered while the other client holds its line,
       and both finish.
   * - ``posted_write_races``
     - A write-unlock posted on the responder's port with a parser peek and a scheduler lock of the
       line in the same cycle: both read the new data. A posted write that keeps the lock on the
       scheduler's port, a write-unlock behind it with the responder's lock waiting, a peek on the
       responder's port behind its own posted write, and a flush that writes the last data to host
       memory.
   * - ``lock_behind_flush``
     - The command port's flush and the scheduler's lock wait for a line that a lane holds. The
       flush is granted first and drops the line, the scheduler's request is withdrawn exactly once
       and looks up again, and its lock fills the context anew and is answered after the flush.
   * - ``no_victim``
     - A lock whose set has two ways pinned and the third locked is retried, the younger lock behind
       it takes no grant (the scheduler locks that line within 20 cycles meanwhile), and the answers
       come in order once the third way is released.
   * - ``victim_behind_younger``
     - A retried older lock takes the way that a younger lock of its port had looked up. The younger
       lock looks up again, waits for the older line's posted release, fills again and is answered
       second with the data written back by the previous holder.
   * - ``reset_mid_pipeline``
     - Reset in the cycle after a write-unlock was posted, with a lock granted on a filling line and
       a retried lookup on the responder's port. No line is locked in reset, a request offered in the
       first cycle after reset is taken in the second, and the line then reads what host memory held
       before the write.

Bound checkers
--------------

The top-level builds read ``rtl/cps_chk.f`` after the design in all three parameter sets, and each
unit build reads the checkers of its own unit, so a checker is bound into every instance of its
module that a test simulates. A failed assertion stops the simulation with an error, and the test
fails with it.

The checkers cost the top-level tests about a tenth of their time. We ran five default tests with
and without them, each pair side by side on the shared and loaded machine, and timed each run from
start to end:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Test
     - Without checkers
     - With checkers
   * - ``basic_ops``
     - 72.9 s
     - 77.5 s
   * - ``psn_wrap``
     - 17.5 s
     - 20.4 s
   * - ``mtu_sweep``
     - 68.4 s
     - 75.4 s
   * - ``rnr_recovery``
     - 25.6 s
     - 31.8 s
   * - ``read_atomic_basic``
     - 54.9 s
     - 55.4 s

The default build with the checkers took 8.6 minutes against 6.4 without them, built side by side.

Formal proofs
-------------

``make formal`` runs the SymbiYosys proofs of the wrapped PSN comparison (``cps_psn_cmp``) and the
context line lock (``cps_ctx_lock``). It then runs the same properties, written as concurrent SVA in
the bound checkers, on the simulator with assertions, in the two unit tests whose designs contain
the modules (``test_ctx`` and ``test_rsp``). A proof that
fails or stays undecided fails the target, and so does a failed assertion in simulation.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Property
     - Proof size
     - Concurrent SVA
   * - PSN comparison: difference, equal, before and after against a wide-integer reference
     - 24-bit PSNs, every input pair (no state, so one step is complete)
     - ``cps_psn_cmp_chk``: ``diff_matches``, ``equal_matches``, ``before_matches``,
       ``after_matches``
   * - PSN comparison: exactly one of equal, before, after and half apart, and a difference of
       -2^23 at the half point
     - the same
     - ``flags_exclusive``, ``half_is_neither``, ``half_diff_most_negative``
   * - PSN comparison: swapping the inputs swaps before and after
     - the same
     - none of its own. It follows from ``before_matches`` and ``after_matches``, which every
       instance checks.
   * - Context lock: one holder per line, one grant per line and cycle
     - 3 clients, client 0 with three holder slots and the others one, 4 lines, holds of up to 3
       cycles, unbounded (PDR). With 4 clients the proof did not finish in the 20 minutes that
       ``make formal`` gives it, and a 3-slot client needs holds of 3 cycles to fill its slots.
     - ``cps_ctx_lock_chk``: ``one_holder_per_line``, ``one_grant_per_line``
   * - Context lock: a grant goes to a requesting client with a free slot, for a free line
     - the same, with a client asking only while it has a free slot as an assumption
     - ``grant_needs_request``, ``grant_needs_free_slot``, ``grant_only_free_line``
   * - Context lock: the locked lines are exactly the held ones, so no release is lost or doubled
     - the same, with a release naming a held line as an assumption
     - ``locked_lines_held``, ``grant_locks_line``, ``release_frees_line``, with
       ``release_only_held_line`` as an assumption
   * - Context lock: a request waits at most 11 cycles for its grant
     - the same (``Clients * (HoldMax + 1) - 1``), with a waiting request keeping its line until it
       is granted or withdrawn as an assumption
     - ``grant_within_bound``, at 8,192 cycles, because holders in the engine wait on host memory,
       with ``request_line_held`` as an assumption

The cover tasks reach the half point, both wrap directions and equality of the comparison, and for
the lock two clients asking for one line, the longest wait of client 0 (11 cycles) and one less for
a one-slot client, client 0 holding three lines, every line locked at once, and a line granted to
one client in the cycle after another client withdrew its request for it. The bound is one
cycle longer than the ``Clients * (HoldMax + 1) - 2`` of one slot a client. A client that may ask
while it holds lines can be granted a line in the same cycle as the holder of the line it then asks
for, and two clients granted together keep their order, so that holder may take the line once more
ahead of it. On the
shared eight-core machine ``make formal`` took 31 s for the proofs in one run and 4 minutes in
another under heavier load (the lock's PDR proof varies the most), and 39 s and 110 s for the two
unit tests. A planted fault in each module (the PSN difference off by one bit, a grant for a held
line) was caught by the checker's assertions on the simulator (``diff_matches``, and
``grant_only_free_line`` with ``one_holder_per_line``).

Coverage
--------

Coverage is collected by Verilator from the runs that ``make test`` does anyway. With
``CPS_COVERAGE=1`` in its environment, every unit and top-level model is built with
``--coverage-line`` and ``--coverage-user`` into ``build/cov/sim``, and every run writes its
``coverage.dat`` beside its results file. ``make coverage`` then merges them with
``verilator_coverage``, writes annotated sources to ``build/cov/report/annotated`` and prints the
figures per unit and in all. ``make ci`` and CI run the suite this way, once.

Coverage costs simulation time. We ran ``psn_wrap`` and ``read_duplicate_mid_response`` four times
each way on the default build, side by side on a shared and loaded machine, and the coverage build
used 21% more CPU time in all (2% to 41% from pair to pair). The coverage build of ``cps_tb_top``
itself took about 10 minutes against 8. A ``make test`` with coverage should therefore take about a
quarter longer than one without.
In ``.ci/run`` on this version's final tree, ``make test`` with coverage ran its 251 entries in 11
minutes on eight workers, and the whole run took 22 minutes.

The figures cover ``rtl/`` without the checkers in ``rtl/chk``, as Verilator classes its coverage
points. A line counts as run when a point on it was hit. A branch is one arm of an ``if``, the
unwritten ``else`` included, or of a conditional operator, while the inner arms of an ``else if``
chain and the items of a ``case`` count as lines. Continuous assignments without a conditional
operator carry no point. ``dv/coverage/exclusions.txt`` lists the lines left out, each row with its
reason, by file and by the text of a line or of the first and last lines of a range, so a row
follows its lines when the file changes. A row that matches nothing fails the report, so rows do not
outlive their lines.

The target is 90% of lines and 90% of branches. A figure under it passes only while the Targets
table of ``known_issues.rst`` gives the miss for ``make coverage`` as ``N% of lines`` and ``N% of
branches``, and a figure under those fails. A results file without a data file beside it fails too.

The cover points are the ``cover property`` statements of the checkers. Verilator counts them with
``--coverage-user``, and ``make coverage`` lists each with its hit count, summed over the unit and
top-level runs and over every instance. A cover point that was never hit fails, unless the
``make coverage`` row of the known issues names it. Each checker covers the main events of its
unit:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Checker
     - Cover points
   * - ``cps_dbc_chk``
     - QP create and flush on the context port, a key invalidation, a flush note taken and one
       kept waiting, an epoch note, a push to and a read from the deferred send ring, and two or
       more QPs in that ring
   * - ``cps_ctx_chk``
     - A line fill, an allocation, a write-back, two locks held at once, a pinned line, two ports
       asking in the same cycle, and a posted write that lost a cycle
   * - ``cps_txb_chk``
     - A retransmission job, a READ response job, a request with a GRH, a payload read that is
       discarded, and the link holding a packet mid-way
   * - ``cps_rxp_chk``
     - A packet with a GRH to the responder, a response to requester completion, a packet with
       ``tuser`` set, and the receive stream held between packets
   * - ``cps_rqc_chk``
     - A rewind, an RNR park, a timeout, a QP error request, a READ response placement, an atomic
       result written back, and both lanes busy
   * - ``cps_mtt_chk``
     - An answer of two segments and a key error on each port, a key fill, a page-table fill, an
       invalidation done and one refused, and a fence that waits
   * - ``cps_cqe_chk``
     - Intake from each of the three clients, two clients at once, a flush CQE, an error request
       and an SQ drained event
   * - ``cps_rsp_chk``, ``cps_rsp_place_chk``, ``cps_rsp_hold_chk``
     - An RNR NAK, a sequence-error NAK, a placement write at an offset, a GRH placed ahead
       of a UD payload, a placement job that passes an older one, a held job released, and the
       placement queue full
   * - ``cps_rdr_chk``
     - The atomic lock and the read-response window full, a payload read of two segments, a
       retirement, a deferred READ and its push, an ACK folded into a window entry, a deferred
       request ring entry dropped after a failed write and one after a failed read, an error
       request of a lost entry taken, and packets of two segmenter lanes back to back
   * - ``cps_sch_chk``
     - A payload read of two segments and one for a retransmission, an empty retirement record,
       an error completion, a store written and read in one cycle, a rewind inside a WQE, an RNR
       hold, a park, a local invalidate completion, a packet job taken while a local invalidate
       waits for its answer, a taken payload read freed because its packet turned stale, and a
       payload ticket kept through a hold
   * - ``cps_dma_rd_front_chk``
     - The payload request port ready again within four cycles

The corner cases of the requirements (a PSN wrap inside a message, a duplicate READ mid-response,
a duplicate atomic, RNR on an empty SRQ and SEND with Invalidate against a WRITE in flight) are
top-level tests above, not cover points.

Mutants
-------

``dv/mutants/mutants.csv`` holds one-line faults, each with the old and new text of its line and
the unit test that should catch it. They are deliberate test bugs: ``make mutants`` plants each one
in its own copy of ``rtl/`` and ``dv/`` under ``build/mutants`` and runs the named test there, and
none of them is ever applied to the design. The test first runs once on a clean copy, which must
pass. A row is then judged as follows.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Result
     - Counts as
   * - killed
     - a pass. The test failed once the simulation had started, a cycle watchdog included.
   * - survived
     - a pass only with a proof in ``dv/mutants/equiv`` that eqy runs and completes in the same
       target, or with a note beginning ``waived:``, at most two rows in all.
   * - not built, timed out
     - a failure. A build error or the wall-clock limit (``MUTANT_TIMEOUT``) is no kill.
   * - line gone
     - a failure. The old text is looked for in its file, nearest the recorded line, so a line that
       moved is still found. A row whose line is gone, or which no longer builds, leaves the table
       by a commit of its own, with a comment that keeps its number used.

The first 30 rows were drawn once, before any run, by an earlier and longer version of the draw
script (it is in the history of ``dv/mutants``). It scanned every file of a unit for continuous and
procedural assignments and if conditions, split them into control and datapath lines, drew each
unit's share with ``shuf -n`` and ``--random-source=dv/mutants/random_source.bin``, and picked the
fault from the operators that applied to the line by bytes of the same file. The RTL has changed
since, so no draw today gives those rows again, and the table is kept as it was committed. Its
``result`` and ``note`` columns hold the first run. Rows 9, 15 and 24 survived that run and are now
killed by the context-port rules of ``design.rst``, and row 14 by the same rule for replies. Row 20
was proved equivalent then, but the retire request has since gained fields that only its default
sets, so the proof no longer holds and the requester-completion test now kills the row.

Later draws only add rows: ``dv/mutants/draw.sh UNIT CLASS COUNT TEST FILE...`` appends rows with
new numbers, drawn with ``shuf`` from the same random source and a fixed list of operators.

Netlist checks
--------------

Two checks run on netlists rather than RTL, outside CI, because they need the synthesized engine
(``make synth``) or a routed unit.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Target
     - Checks
   * - ``make gate-reset``
     - ``cps_reset_from_x_tb`` runs the synthesized engine with the platform's cell models and no
       cell timing, so every register starts unknown. Reset is held for 4 cycles and released
       with every input idle, and from the cycle after the synchronizer lets go each valid and
       ready of the register, host-memory and link ports must be known for 8 cycles. The last flags
       are payload and are checked only while their valid is asserted. With the resets of the
       packet builder's registers tied off in a copy of the netlist, the check failed on
       ``m_axis_tx_tvalid``.
   * - ``make pnr-<unit>``
     - The routed unit is proved equal to its RTL. The proof takes the RTL's unknown values as
       free, so the netlist may hold any value where the RTL has an x.
