Pipelined responder lock stage (not built)
==========================================

This is the design of the next change to the responder's lock stage. It is not built yet. The
pipelined context port that it stands on is built and is described as built in ``design.rst``
(Context ports), with its order rules, pipeline, victims and pinning, line lock slots and release
register. Today the lock stage takes one packet at a time and the responder issues one request at a
time on its port, which holds the receiving responder at about 20 cycles a 64 B SEND (see Budgets in
``design.rst``). In the new design the lock stage locks and reads the next packet's QP while the
current packet is decided and written back, and the key checks of a packet start from the intake.
Nothing that software or the peer sees changes, so the interface specification is not touched.

Two parts of the cache that this design needs were left out of the port change, because only the
bypass below uses them: the ``line_wanted`` output and the tag stage's starved-set count. A line is
wanted while another client asks for it, and while a lookup in its set has been retried for lack of
a victim in the last 16 cycles. For the second case the tag stage keeps the set of the last such
retry and a 16-cycle count.

Responder lock stage
--------------------

The lock stage keeps one context register (``qpc_q``) for the packet in its decide stage and one
lock in flight on its port for the next packet. The next packet's lock is issued in the cycle the
current packet's context arrives, from the QPN flops of the intake slot behind the head, so no
descriptor is read for it. It is issued only once that slot is done, that is once its peek has been
answered and its WQE has landed, which is the rule the head follows today. A packet's decision then
never waits for an answer of the responder's port other than its own lock's, so a lock never stands
in front of a peek that the packet ahead of it needs. A slot whose peek was answered
``CtxRspMiss`` is not done, and its lock waits for the scan's next peek. A waiting retire note of
the read responder takes the lock's place ahead of the next packet, as today.

The decide stage runs the same steps as today on the head packet: classify, the SRQ lock if the QP
uses one, the receive WQE, the key check answer and the decision. The decision writes the new
context straight into the port's release register, which takes the place of ``new_qpc_q``, and the
placement, ACK and invalidation work into registers that are handed off in the next cycle. The head
is popped in the decision cycle, so the next descriptor and its landed WQE are read from the intake
RAMs in that cycle and are ready for the next classify. The hand-off therefore works from its own
registers only.

The next packet's bank read waits for ``rsp_room_i``. The responder raises it once the current
packet has its WQE and its key answer, because its decision then comes in the next cycle, and keeps
it up until the next context has arrived. The answer, two cycles after the read, then lands in
``qpc_q`` after the decision. Room in the placement and ACK queues and in the table of open atomics
is reserved when a packet's lock is issued or it takes the bypass, counting the packet in the
decide stage, so no packet waits for that room while it holds a lock. Room for an invalidation and
for a CQE job behind a waiting invalidation is not reserved. The decision checks it, and a packet
that finds none is refused under its lock as today (an RNR NAK on RC, a drop on UC and UD), because
that room is freed only by invalidation answers, which may wait for checks of later packets.

A 64 B SEND Only of a QP other than the one ahead takes six cycles:

.. code-block:: text

   cycle          0         1         2         3         4        5        6         7         8         9
   packet 0 (A)   answer    classify  WQE, key  decide
                                      room      WriteUnlock A,
                                                pop
   Lock B         accept    pick      tags      grant     read     data     answer
   packet 1 (B)                                                             loaded    classify  WQE, key  decide
   release reg                                            -        write A  slot A
                                                                            freed

The posted write of A loses cycle 4 to Lock B's read on the same RAMs and is made in cycle 5.

A Middle or Last packet waits in the decide stage for its own key check (below), about six cycles
more.

Same QP back to back
~~~~~~~~~~~~~~~~~~~~

When the next packet's QP is the one in the decide stage, no lock is issued. The decision posts a
``CtxOpWrite`` that keeps the lock, and the new context goes into ``qpc_q`` in the same cycle as the
next packet's context (a bypass). The lock for the packet after it is issued in that cycle. If the
line is wanted, the decision posts ``CtxOpWriteUnlock`` instead, and the next packet locks the line
again, so a long run of one QP cannot keep the line from another client or from a miss in its set.
When another client asks for the line, that lock waits for the posted release (rule 4) and then
for the other client, which the round robin puts first. When a miss in the set wants a victim, the
lock stage asks for the line again only 16 cycles after the release. By then the retried lookup
has been picked again (the pick reaches every port within eight cycles) and has taken a free way,
and the next packet of the QP misses and fills like any other. A hold of the responder therefore
ends within one decision of the line being wanted. For packets of A, A and B:

.. code-block:: text

   cycle          0         1         2         3         4         5         6         7        8        9
   packet 0 (A)   answer    classify  WQE, key  decide
                                                Write A,
                                                pop
   packet 1 (A)                                 bypass    classify  WQE, key  decide
                                                                    room      WriteUnlock A,
                                                                              pop
   Lock B                                       accept    pick      tags      grant     read     data     answer
   release reg                                            write A                       -        write A  slot A
                                                                                                          freed

Every packet still writes its banks, so a peek between two packets of a run sees the first one's
claim. A packet of A behind one of B (A, B, A) locks A again as usual. A's release is then done
(cycle 6 of the six-cycle table) well before the new lock's grant (cycle 9), so it costs nothing.

Two QPs on one line
~~~~~~~~~~~~~~~~~~~

QPs A and B hash to one set, whose other two ways are pinned, so B can only take A's line. Packet 0
of A is decided while the lock of B looks up. B's lookup finds no victim, because A's line is
locked, and is retried until the release register frees A's slot. It then takes A's line as a dirty
victim, and B's packet waits for its own fill with nothing else held:

.. code-block:: text

   cycle          0        1        2        3        4        5        6        7      ..  F+3
   packet 0 (A)   answer   ...               decide
   release reg                                        write A  slot A
                                                               freed
   Lock B         accept   pick     tags     pick     tags     pick     tags     grant      answer
                                    retry             retry             A's line,
                                                                        fill

The victim write-back reads the line from cycle 7, after A's write, and the fill engine reads B only
once every write-back has reached the DMA, as today, so host memory has A's new context first.

Intake peeks
~~~~~~~~~~~~

The intake keeps two peeks in flight on the responder's port and works through their answers in
order, so its scan covers a packet in about four cycles. It peeks every First and Only packet, not
only those that take a receive WQE, because the early key check needs the QP's PD. A peek answered
``CtxRspMiss`` leaves its slot not done, the answer of the younger peek is discarded, and the scan
peeks the slot again 64 cycles later. The scan therefore never holds the lock stage's answers while
a line is filled, and the lock stage never locks for a slot whose peek is still to come (above).

The WQE prediction adds to the context's consumer index the claims of older packets that the
context does not show yet. With posted writes a packet is popped before its write reaches the
banks, so the pop no longer tells that the claim is written. Instead a slot stops counting in the
third cycle after its packet's write has been executed by the release register. A peek's data is
read three cycles before its prediction (read, data, answer, predict), and a peek's read is never
granted while a write of its line waits (rule 5), so an older claim is counted if and only if the
peek's data lacks it. The release register tells the intake which of its writes belong to packets,
because retire notes write through it too.

Key checks from the intake
~~~~~~~~~~~~~~~~~~~~~~~~~~

The responder's port of the translation unit keeps four lookups in flight, as the scheduler's
packet port does, so hits pass misses there and their answers are kept in request order. The intake
issues the checks in packet order, ahead of the lock stage. A SEND First or Only is checked once its
predicted WQE has landed, with the WQE's L_Key and address and the packet's length, plus 40 bytes
for a UD GRH (``grh_place``) as the lock stage does today. A WRITE First or Only is checked with its
RETH. Both use the PD from the peek. The intake stops issuing at two kinds of packet. A Middle or
Last packet needs the placement state in the context, so the lock stage issues its check, and the
intake issues no check behind it until then. A SEND with Invalidate must fail the later packets of
its QP that use its key, and a check issued before the SEND is handed off could pass and could not
be failed at the decision once the translation unit has taken the invalidation, so the intake
issues no check behind a SEND with Invalidate until it has been handed off. From then on a later
check is either held and failed by the translation unit or failed by the decision's check against
queued invalidations, as today. The lock stage takes the answers in packet order.

A check reads the packet's descriptor, and for a SEND its landed WQE, from the intake's 1R1W RAMs,
whose read ports also serve the head. The head's read in the decision cycle goes first, and a
check's read takes another cycle. The intake has five or more cycles a packet for it.

Under the lock, the decide stage checks the inputs as it does today. The WQE that the packet claims
must be the predicted one, and the context's PD the peeked one. If either differs, the packet's
answer and those of the checks behind it are taken and dropped as they come (reported on
``rsp_mtt_drop``), the lock stage issues the packet's own check, and the intake issues the later
checks again. An answer for a packet that needs none after all, such as a duplicate, is dropped
alone. The check against queued invalidations is made at the decision from the packet's key, as
today.

Reset in mid-operation
----------------------

The engine has one reset. It clears every port entry, the answer registers, the release register,
the holder slots, the fill entries, the lock stage, the intake's peeks and check tracker and the
translation unit's lookup rings in the same cycle. A posted write that has not reached the banks
is lost with the dirty lines, and a fill whose host read is outstanding is abandoned, as the
interface specification says of every reset. As today, a port takes its first request in the
second cycle after reset, so a request offered in the first cycle waits one cycle. For example, a
reset in cycle 1 of the posted write table, with A's write still in the release register, leaves
nothing locked and A unwritten, and after it a lock of A misses and reads the context that host
memory held before.

Cycle budget
------------

For 25 million packets a second the link gives 13 cycles to a 64 B SEND. These are the receiving
engine's stages for 64 B SEND Only packets over 64 QPs in steady state, every context and key a
hit.

.. list-table::
   :header-rows: 1
   :widths: 54 16 30

   * - Stage
     - Cycles a packet
     - From
   * - Intake, 32 slots each held about 350 cycles (peek, a 1 µs WQE read, check, lock stage)
     - about 11
     - slots over time held
   * - Lock stage, QP other than the one ahead
     - 6
     - six-cycle table
   * - Lock stage, same QP as the one ahead
     - 3
     - bypass table
   * - Intake scan, two peeks in flight
     - about 4
     - its states
   * - Key check, a 5-cycle hit issued ahead
     - hidden
     - translation hit latency
   * - Context lookups (parser peek, intake peek, lock), one a cycle
     - 3
     - shared lookup stages
   * - QP bank RAMs (three reads and one write)
     - 4
     - bank claims
   * - Parser peek, one in flight on its own port
     - 6
     - 5-cycle peek and one cycle to issue the next
   * - Placement of one 64 B write
     - about 5
     - its states, not measured
   * - ACK stage with its address-handle lookup
     - about 6
     - its states, not measured
   * - Receive CQEs behind their data writes at a 1 µs write latency
     - 10.2
     - ``dv/unit/dma`` (fence pipeline, 32.8 million a second)

Every packet of this load waits for a WQE read of its own. A pair read brings the QP's next WQE
too, but over 64 QPs that WQE is needed 64 packets later, and the 32-entry receive WQE cache has
evicted it by then. The intake then holds each packet for about one host read, so its 32 slots
carry a packet about every 11 cycles. That is the slowest stage, ahead of the CQE write fence at
10.2 cycles, and the 13 cycles are met with about 15% to spare once this is built. A QP that uses
an SRQ adds the SRQ lock and its write-back to the decide stage, about nine cycles, and that case
has no target.

Flops
-----

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Part
     - Flops
   * - Responder's QP port: 5 entries, pointers, 2 answer registers
     - 206 (44 today)
   * - Each of the other 7 ports: 1 entry, 2 answer registers
     - 59 (44 today)
   * - Release register, less the lock stage's ``new_qpc_q`` and ``wr_banks_q``
     - 11 more
   * - Two more holder slots for the responder's QP client
     - 18
   * - Responder: answer routing (8), second peek (7), retry counter (6), check issue and slot
       stop pointers (10), check tracker (31), less the request and answer registers of
       ``cps_rsp_keychk`` (290)
     - 228 fewer
   * - Starved set and its count in the tag stage (12), the lock stage's 16-cycle hold-off and its
       line (13)
     - 25
   * - Translation unit: 3 more lookup ring entries on the responder's port
     - about 1,110
   * - Total
     - about 1,200 more

The four lookups on the translation port are most of the cost. Two would hold the 6-cycle rate on
hits for a third of it, but would overlap only two key misses.

Checks, proof and model
-----------------------

The checks and the proof of the context port are built (see Context ports in ``design.rst`` and
Formal proofs in ``test_plan.rst``). Two things came out differently from this design. The proof
keeps the client rule that a hold ends within ``HoldMax`` cycles of its grant, because the bypass
that needs the looser rule is not built, and it needs ``HoldMax`` of 3 for client 0 to fill its
three slots. At that size it did not finish with four clients within the 20 minutes of
``make formal``, so it has three. Its grant bound is one cycle longer than 4 x (HoldMax + 1) - 2, because a client that
asks while it holds lines can be granted in the same cycle as the holder of the line it then asks
for, and two clients granted together keep their order. Grant order within a port (rule 2) is
tested (``no_victim``, ``crossed_locks``) but not asserted by a checker.

The responder's checker, still to be written, adds that a lock is issued only for a done slot, that
no check is issued behind a Middle, a Last or a SEND with Invalidate that has not been handed off,
and that a line released for a starved set is not locked again by the lock stage within 16 cycles.
The starved-set half of ``line_wanted`` is outside the lock module, and the responder's checker and
the test ``bypass_yields_to_miss`` will cover it.

The pipeline model of ``make model`` gets the responder's port with both of its users: the lock
stage with one lock in flight, and the intake with two peeks, ``CtxRspMiss`` answers and re-peeks.
It also gets ``rsp_room_i``, the decide stage's wait for the packet's WQE and key check, the bypass
from the write stage for a request of the same QP, and a release register that frees the lock in
the cycle after its write, which may lose a cycle to a read. The rewind client stays at one request,
as requester completion's lanes are. Three new switches each replay a counterexample. Without
``RULE_LOCK_AFTER_PEEK`` the lock of a packet whose peek missed is answered ahead of its re-peek,
the decide stage waits for that peek behind the next lock, and the liveness property fails. Without
``RULE_BYPASS`` a same-QP request reads the bank before the release register has written it, and
the expected PSN update is lost. Without ``RULE_HOLD_UNTIL_WRITTEN`` a request of A behind one of B
locks A before A's write, with the same loss. If the model runs past five minutes at two QPs, the
intake keeps one peek in flight, and the documents will say so.

Rule 2 cannot be broken by the clients as designed here, because only the responder's port has
more than one request and its lock stage has one lock in flight. It stays, for the next client that
keeps several locks in flight, and the port checker asserts it.

Tests
-----

The context cache's tests of this change are written and pass. They are listed with the others in
``test_plan.rst`` (Context cache unit tests). None of the responder's tests below is written yet, and
each will fail until its RTL is built.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - What it will check
   * - ``dv/unit/rsp`` ``peek_miss_at_head``
     - A SEND of an uncached QP ahead of one of a cached QP, and packets of A, B and A on one set
       with the other two ways pinned. Every packet is placed, and no lock is issued for a slot
       that is not done
   * - ``dv/unit/rsp`` ``same_qp_back_to_back``, ``two_qps_one_line``
     - The bypass and retried victim tables, against the responder's reference
   * - ``dv/unit/rsp`` ``bypass_yields_to_lock``
     - While a QP streams, the bench asks for its line, and the next decision unlocks it and the
       lock stage locks it again after the other client
   * - ``dv/unit/rsp`` ``early_key_mismatch``
     - A packet whose predicted WQE is wrong drops its check and those behind it, and is placed
       with the right one
   * - ``dv/unit/rsp`` ``ud_grh_early_check``
     - A UD SEND with a GRH whose region ends 20 B short of the GRH and payload fails its check and
       writes nothing
   * - ``dv/unit/rsp`` ``early_check_behind_send_inv``
     - A WRITE Only with the key of the SEND with Invalidate ahead of it on the same QP draws a
       remote access NAK while the invalidation engine is idle
   * - ``dv/unit/rsp`` ``send_inv_room_refusal``
     - With the invalidation engine held, two SENDs with Invalidate waiting and checks of later
       packets in the translation port, a third SEND with Invalidate gets an RNR NAK and the packets
       behind it go on
   * - ``dv/unit/rsp`` ``throughput``
     - The existing test with the bench's cache answering as the new port does, 64 B SENDs at 13
       cycles or fewer
   * - Top-level ``bypass_yields_to_miss``
     - A 1 MiB WRITE at a 256 B MTU streams into QP A while a doorbell of a QP in A's set, whose
       other two ways are pinned, is posted on the receiving engine. The doorbell's first packet
       leaves within 10 µs and the WRITE completes
   * - Top-level ``send_inv_race``
     - The requirements' case of a SEND with Invalidate aimed at a key that an in-flight WRITE uses
       (an existing test)
   * - Top-level ``perf_message_rate_inline``
     - The 25 Mpps target (``make perf``)
