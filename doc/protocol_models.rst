Protocol models and proofs
==========================

Go-back-N recovery and the responder's PSN state are the two places where a wrong rule loses or
repeats a message without any single unit looking wrong. We check both in Murphi before the
recovery RTL is written, with two small models run by ``make model``. The first works at the
level of link messages between one requester and one responder. The second follows the responder
pipeline cycle by cycle as it reads the expected PSN and NAK state from a context line and writes
them back. Two SymbiYosys proofs, run by ``make formal``, cover the RTL pieces both models lean on:
the wrapped PSN comparison and the context line lock.

Every architecture rule that a model relies on has a switch at the top of the model file
(``RULE_...``). With all switches at 1 both models pass. Clearing a switch replays the
counterexample that the rule fixes, and each of those is listed below with the top-level test
that must cover it.

Results
-------

Both models are compiled by rumur with ``--deadlock-detection stuck --pack-state off`` and built
with ``-O2 -mcx16``. Times are wall clock on an 8-core machine. With two threads the pipeline
model takes 167 s, and ``make model`` stops any model at 300 s.

.. list-table::
   :header-rows: 1
   :widths: 26 16 18 12 28

   * - Run
     - States
     - Rules fired
     - Time
     - Verdict
   * - ``rc_gobackn.m``
     - 916,025
     - 3,428,547
     - 154 s, on a machine shared with other builds
     - no error, every cover hit, liveness proved
   * - ``rsp_pipeline.m``
     - 604,989
     - 7,168,066
     - 144 s
     - no error, every cover hit, liveness proved
   * - ``cps_psn_cmp`` prove
     - all 2^48 input pairs
     -
     - 1 s
     - PASS (k-induction, depth 1)
   * - ``cps_ctx_lock`` prove
     - unbounded
     -
     - 55 s
     - PASS (PDR)

Message-level model (``model/rc_gobackn.m``)
--------------------------------------------

One RC requester and one responder exchange packets over two in-order channels of three packets
each. The channels drop up to two packets and duplicate one, in either direction. PSNs are three
bits wide, so the duplicate region is four PSNs and the requester keeps at most three PSNs
outstanding. The send queue holds five WQEs starting at PSN 6:

.. list-table::
   :header-rows: 1
   :widths: 10 20 14 56

   * - WQE
     - Operation
     - PSNs
     - Notes
   * - 0
     - SEND
     - 6
     - needs a receive WQE
   * - 1
     - READ, 2 packets
     - 7, 0
     - the PSN wraps inside its response
   * - 2
     - WRITE
     - 1
     - its ACK is owed behind the READ response
   * - 3
     - atomic fetch-and-add
     - 2
     - target starts at 0
   * - 4
     - SEND
     - 3
     - needs a receive WQE

The responder's application posts the two receive WQEs at any time, so RNR NAKs occur on either
SEND. The requester's transport timer may fire once early, while packets are still in flight;
after that it fires only when nothing is in flight. The retry limit is 2 and the RNR retry count
is 7 (unlimited).

The responder classifies each request against its expected PSN as new, duplicate (up to half the
PSN space behind, the half point included) or out of sequence. It keeps the NAK suppression flag,
the RQ count, the ACK queue of the QP (two entries, coalescing), the owed ACK or NAK, the queue of
pending READ responses and atomic answers (four entries) and a one-entry atomic replay cache with
pending and done states. The requester keeps the retire and send points, the high-water WQE, the
responses received per READ and atomic, the RNR wait, the retry counters and the completion count.

Checks
~~~~~~

* Every request takes effect at the responder exactly once and in PSN order.
* Every WQE completes exactly once and in send-queue order. A successful SEND or WRITE has been
  delivered, a READ has all its response packets, and an atomic returns the original value 0.
  The model checks every WQE as if it were signaled, since an unsignaled one differs only in the
  CQE that is not written.
* The atomic executes at most once. A duplicate is answered with the original value.
* A response that no outstanding request explains is an error: an ACK or NAK beyond every PSN
  sent, a READ response at a PSN that is no READ, an atomic ACK at a PSN that is no atomic, a NAK
  that names a PSN other than the next unacknowledged request, and a READ restart that the
  responder would take as new.
* A transport retry is charged only for a lost packet, a duplicate or the early timeout. The
  model counts these faults and fails when retries outnumber them. A timeout with nothing in
  flight also needs a lost packet.
* From every reachable state all WQEs can still complete (liveness). Together with stuck-state
  detection this is the deadlock check.

Covers make sure each case happens at least once: RNR wait armed, an out-of-sequence request held
off by the flag that an RNR NAK set, both kinds of implicit NAK, retry exhaustion, an ACK owed
behind a response, ACK coalescing, a duplicate READ cutting an earlier response short, a READ
restarted inside its response, a duplicate atomic while the original is pending and one answered
from the replay cache, an ACK that moves the send point past a rewind, and a sequence-error NAK
repeated while its retransmission is under way.

Left out
~~~~~~~~

One QP, so no interaction between QPs. SEND and WRITE are single packets, so MSN, multi-packet
placement and a PSN wrap inside a request message are not modelled (the READ response wraps).
There is one READ and one atomic, so the initiator depth never binds. Fences, QP epochs and
queued packets dropped by a rewind, UC and UD, credits, RNR retry counts other than 7, and errors
raised by the responder (access errors, CQ overflow) are left out. Time is not modelled: the
timer fires nondeterministically under the rule above, and the RNR timer fires at any time once
armed.

Decisions
~~~~~~~~~

These rules were not fixed by the plan and are needed for the model to pass. They belong in the
specification.

#. A request PSN exactly half the space behind the expected PSN (2^23 in the engine) is a
   duplicate.
#. A duplicate SEND or WRITE is acknowledged with the expected PSN minus one.
#. A new ACK is coalesced only into the QP's newest queued entry, and only when that entry is an
   ACK. After a queued NAK or RNR NAK a new ACK takes its own entry. A full queue drops it.
#. The owed slot holds one entry per QP. A NAK replaces an owed ACK and an owed older NAK. An ACK
   never replaces an owed NAK and is dropped instead.
#. An ACK that was queued before a READ or atomic arrived leaves before that request's response.
   The builder's ACK-first order gives this, because a response waits at least one host read.
#. The transport timer restarts when a retransmission is sent, not at the rewind. The first
   counterexample of the model was two timeouts charged for one lost packet before anything was
   resent.
#. After any rewind to a READ or atomic that lacks its response, further implicit NAKs for it
   (a skipped READ response or an ACK beyond it) are ignored until a response at the rewound PSN
   arrives. A lost retransmission is left to the timer. This extends "taken once per gap" to the
   ACK-beyond case and to rewinds by timeout or NAK.
#. A NAK whose PSN lies beyond an unanswered READ or atomic that is already being retried only
   retires what it acknowledges. Its own rewind is skipped.
#. An ACK that covers WQEs behind the send point after a rewind moves the send point past them,
   and an ACK that covers the PSN of an armed RNR wait cancels the wait.
#. The retry and RNR retry counters are reset whenever a WQE retires.
#. A sequence-error NAK at the oldest unacknowledged PSN that arrives while the retransmission of
   an earlier rewind has not yet reached the highest PSN sent is ignored. That retransmission
   already resends the PSN, so the NAK is a copy, for example one the link duplicated, and charges
   no retry.
#. A READ restart asks for the remaining packets from the first missing PSN. A duplicate READ
   whose earlier response is still queued cuts that response short at the duplicate's PSN, or
   drops it when the duplicate starts at or before its next packet.
#. A duplicate atomic whose answer is done is queued as a replay answer behind the responses
   already pending, so it may leave after responses to later requests.

Counterexamples
~~~~~~~~~~~~~~~

Each row is what the model finds with the named switch cleared.

.. list-table::
   :header-rows: 1
   :widths: 20 52 28

   * - Switch
     - Failing case
     - Rule that fixes it
   * - ``RULE_OWED_ACK``
     - The early timeout resends SEND 6 behind the first copy. The responder acknowledges SEND 6,
       accepts READ 7 and then takes the duplicate SEND 6, whose ACK(0) is coalesced into the
       queued ACK ahead of the READ response. The requester sees ACK 0 before any response and
       retries the READ although nothing was lost.
     - An ACK or NAK of a QP with a response pending is owed and sent after the last pending
       response. This holds for a duplicate's ACK too, and it is never coalesced into an entry
       queued before the response.
   * - ``RULE_RNR_SETS_FLAG``
     - SEND 6 finds the RQ empty and draws an RNR NAK. READ 7, already on the link, draws a
       sequence-error NAK at 6. The requester's RNR timer expires before that NAK arrives, so the
       ignore rule no longer applies, and a transport retry is charged.
     - The RNR NAK sets the NAK suppression flag. Note that the requester's ignore rule alone
       does not fix this case.
   * - ``RULE_IGNORE_SEQ_NAK_AT_RNR``
     - None found. With the flag rule and an in-order link, no sequence-error NAK at the RNR PSN
       is generated after the RNR NAK.
     - Kept as a guard. It costs one compare.
   * - ``RULE_NAK_NOT_OVERWRITTEN``
     - None found at this level: a NAK lost to a coalesced ACK is recovered by a timeout or by the
       next retransmission, which costs only time. The cycle-level model catches it.
     - See the pipeline model.
   * - ``RULE_REPLAY_PENDING_DROP``
     - A duplicate of the atomic reaches the responder while the original waits to execute. It is
       queued as a second execution and the atomic runs twice.
     - The replay entry is made pending when the atomic is accepted, and a duplicate that hits a
       pending entry is dropped.
   * - ``RULE_REPEATED_NAK_IN_REWIND``
     - None found. A duplicated NAK that rewinds a second time charges a retry, and the model's
       fault credit allows one retry per duplicate, so the model passes with the switch cleared.
     - Kept because the engine follows it (decision 11). It saves the retry and the second
       rewind.
   * - ``RULE_IMPLICIT_NAK_ONCE``
     - The early timeout resends SEND 6, and the responder owes ACK 0 for the duplicate behind
       the READ response. The READ response at PSN 7 is lost, the response at 0 is taken as an
       implicit NAK and the READ is re-requested. The owed ACK 0 then arrives and is taken as a
       second implicit NAK, so two retries are charged for one loss.
     - Decision 7 above.

Cycle-level pipeline model (``model/rsp_pipeline.m``)
-----------------------------------------------------

Two QPs have one context line each. A line holds the responder bank (expected PSN and NAK flag)
and a lock. The responder pipeline has four stages, each one request deep:

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Stage
     - Work
   * - lock
     - Waits for the line lock. The grant looks at the lock table as it stood at the start of the
       cycle, so a line unlocked by the write stage is granted one cycle later.
   * - read
     - Issues the read of the responder bank. The bank has one port, so the read waits while the
       write stage writes. A context miss holds the read for one extra cycle.
   * - classify
     - Receives the read data and classifies the PSN as new, duplicate or out of sequence.
   * - write
     - Writes the bank, queues the ACK or NAK and unlocks the line.

The requester's rewind is the second lock client. It waits for the lock, reads at the grant,
holds the line one or two cycles (the second stands for host memory) and then writes its own bank
and unlocks. When both clients want one free line, either may win, which covers round robin and
every other order. Fairness is proved on the lock RTL instead.

The ACK queue has two entries shared by the QPs and is a flop array searched by QPN. A new ACK is
coalesced into the QP's newest entry when that entry is an ACK and is not the head that the
builder takes in the same cycle. Otherwise it is appended, or dropped when the queue is full. The
builder may take the head in any cycle.

Requests arrive at the lock stage in any cycle, for either QP, as new, duplicate or out of
sequence with respect to an in-order reference that takes each request when it arrives. The
requester's window allows one new request per QP beyond the last ACK sent. All PSNs of a QP are
counted from the coverage of its last ACK or NAK on the link, which keeps one copy of each PSN
pattern instead of eight rotations.

Checks: at most one holder per line, and the lock table names exactly the holder; once the
responder is idle the context equals the reference (no lost update of the expected PSN or NAK
flag); ACKs and NAKs of one QP reach the link in PSN order; once the responder and queue are idle,
the newest ACK or NAK of every QP has reached the link unless the full queue dropped it; no NAK is
overwritten; from every state the pipelines and the queue can drain (liveness).

Left out: cache sets, ways, fills, eviction and pinning; CQ and SRQ lines, so the lock order is not
checked here; owed ACKs and read responses, which the message model covers; the rewind's own
data, since it writes another bank and shares only the lock; longer host waits than one cycle.

The one-port stall on the read is the only stall besides the lock, and there is no bypass. With
a two-stage read (issue, data) the lock is what keeps back-to-back requests of one QP apart.
Without the classify stage the one-port stall alone would hide the hazard, so the model keeps it.

Counterexamples
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 50 26

   * - Switch
     - Failing case
     - Rule that fixes it
   * - ``RULE_RESPONDER_LOCKS``
     - A new request at PSN 0 reads the expected PSN 0. An out-of-sequence request of the same
       QP reads the bank one cycle later, before the first write, and writes back expected PSN 0
       with the NAK flag. The update to 1 is lost.
     - The responder locks the line from the read to the write.
   * - ``RULE_NO_COALESCE_INTO_POP``
     - The builder takes the head entry, an ACK of QP 0, in the cycle that a newer ACK of QP 0 is
       coalesced into it. The old PSN is sent and the entry is freed, so the newer ACK is lost.
     - An ACK is not coalesced into the entry that leaves in the same cycle. It is appended.
   * - ``RULE_NAK_NOT_OVERWRITTEN``
     - An out-of-sequence request queues NAK 0. The missing request then arrives, and its ACK 0
       is coalesced over the NAK. The requester never learns that PSN 1 was discarded and waits
       for its timer.
     - A queued NAK or RNR NAK is never overwritten. The ACK takes its own entry.

Test cases
----------

Each counterexample becomes a top-level test. Unless said otherwise, two engines are joined back
to back, the link model drops or duplicates the named packet only, and the expected results
include no QP in error and every CQE in send-queue order.

.. list-table::
   :header-rows: 1
   :widths: 14 46 40

   * - Test
     - Stimulus
     - Expected
   * - Owed ACK after a duplicate
     - SEND then a 2-packet READ on one QP. The link duplicates the SEND after the READ request
       (or the requester's timer is set short enough to resend it) before the READ response
       leaves.
     - On the link, the READ response packets precede every ACK whose PSN is at or beyond the
       READ. No READ retransmission, transport retry count 0, READ data in memory before its CQE.
   * - RNR NAK sets the flag
     - RQ empty. SEND at PSN n followed back to back by a READ or SEND at n+1, RNR retry 7, a
       short RNR timer. Post the receive WQEs after several RNR NAKs.
     - Only RNR NAKs at n, no sequence-error NAK at n while the RNR NAK is pending. Transport
       retry count never charged. Both messages complete in order after the WQEs are posted.
   * - Duplicate atomic while pending
     - Fetch-and-add with the responder's host read for the atomic delayed by 2 µs. The link
       duplicates the atomic request.
     - The target is incremented once. One execution, the requester's result equals the original
       value, and a second duplicate after completion is answered with the same value.
   * - One retry per lost READ response
     - 2-packet READ followed by a WRITE with AckReq. The link drops the first READ response
       packet.
     - One READ re-request, starting at the lost PSN for one packet. The transport retry count
       is charged once and reset when the READ completes. No second retransmission.
   * - Back-to-back requests of one QP
     - Requests of one QP at line rate with a context miss on the first: new, then out of
       sequence, then new again, and the same on a second QP interleaved.
     - Expected PSN and NAK flag in the written context equal those of the in-order reference
       model after every request. One NAK per gap.
   * - ACK coalescing at the queue head
     - Many small WRITEs on one QP while the builder drains the ACK queue slowly, so coalescing
       meets the head entry as it leaves.
     - The last ACK on the link for the QP carries the PSN of the last WRITE. ACK PSNs never
       decrease.
   * - NAK kept in the queue
     - Drop PSN n+1 of a WRITE stream with the ACK queue held by link back-pressure, so the NAK
       at n+1 is still queued when later duplicates or the gap's fill arrive.
     - The NAK at n+1 reaches the link, and the retransmission from n+1 starts within 64 cycles
       plus one host read of it, with no timeout.

Formal proofs
-------------

``formal/cps_psn_cmp.sby`` proves ``cps_psn_cmp`` for every pair of 24-bit inputs against a
reference written with 64-bit integer arithmetic. It also proves that swapping the inputs swaps
the before and after flags, and that exactly one of equal, before, after and half apart holds.
Two PSNs exactly 2^23 apart are neither before nor after each other, and ``diff_o`` is then
-2^23. The responder treats that point as a duplicate, because it tests "neither equal nor after",
and the requester's range checks use the strict flags.

``formal/cps_ctx_lock.sby`` proves ``cps_ctx_lock`` with 4 clients and 4 lines, unbounded (PDR),
under these client rules: a waiting request keeps its line until it is granted or withdrawn (a
context port withdraws one whose line is flushed or allocated), a client does not
request while holding, and a holder releases within 2 cycles of its grant. Releases from clients
that hold nothing are allowed, so a stray or repeated release is covered. The proved properties
are:

* at most one holder per line, counted from grants and releases at the ports;
* a grant goes to a requesting client that holds nothing, for a line that nobody holds, and at
  most one grant per line per cycle;
* ``line_locked_o`` equals the set of held lines in every cycle, so a release frees its own line
  the cycle after and nothing else;
* a request is granted after at most 10 waiting cycles, which is 4 x (2 + 1) - 2. A cover shows
  that a wait of 10 cycles is reached, so the bound is exact.

The same properties run in simulation as concurrent assertions in ``rtl/chk/cps_psn_cmp_chk.sv``
and ``rtl/chk/cps_ctx_lock_chk.sv``. There the grant bound is a parameter (``GrantWaitMax``,
8,192 cycles) because holders wait on host memory.
