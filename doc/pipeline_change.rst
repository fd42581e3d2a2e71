Pipelined context port and responder lock stage
===============================================

This is the design of the next change to the context cache's client ports and the responder's lock
stage. None of it is built yet. Today a port walks one request at a time and the lock stage takes
one packet at a time, which holds the receiving responder at about 20 cycles a 64 B SEND (see
Budgets in ``design.rst``). In the new design a port keeps several requests in flight and answers
them in request order, writes and unlocks are posted, and the lock stage locks and reads the next
packet's QP while the current packet is decided and written back. The key checks of a packet start
from the intake. Nothing that software or the peer sees changes, so the interface specification is
not touched.

Context port
------------

A port takes two classes of request. Ordered requests go through the lookup and are answered in
request order. Posted requests name a line that the client holds, skip the lookup and never wait
behind an ordered request.

.. list-table::
   :header-rows: 1
   :widths: 18 12 70

   * - Op
     - Class
     - What it does
   * - ``CtxOpLock``
     - ordered
     - Locks the line and reads its banks. The answer carries the data.
   * - ``CtxOpPeek``
     - ordered
     - Reads the banks without a lock. On the responder's port a peek that does not find a valid
       line is answered with the new status ``CtxRspMiss`` and no data, after starting the fill if
       it could allocate one.
   * - ``CtxOpPin``, ``CtxOpUnpin``
     - ordered
     - As today.
   * - ``CtxOpCreate``, ``CtxOpFlush``
     - ordered
     - As today, and only on ports of depth one (the command unit's).
   * - ``CtxOpWrite`` (new)
     - posted
     - Writes the banks of ``wr_banks`` and keeps the lock.
   * - ``CtxOpWriteUnlock``
     - posted
     - Writes the banks and releases the lock in the cycle after the write.
   * - ``CtxOpUnlock``
     - posted
     - Releases the lock.

``ctx_op_e`` grows to four bits for the new op. The order rules are:

1. A port answers its ordered requests in request order.
2. A lock of a port is granted only after every older lock of the port has been granted and every
   older ordered request of the port has finished its lookup.
3. The bank read for an answer is issued for the oldest unanswered request only, so read data is
   never stored in the port.
4. Posted requests of a port execute in request order and may pass its older ordered requests. A
   client posts only for a line it holds. It never asks for a line it holds, except one whose
   release it has already posted, and such a lock waits for the release.
5. A bank read of a line sees every posted write to that line that was accepted before the read
   was granted.
6. Between clients, the order on one line is the grant order of the lock, least recently granted
   first, as today.

Rule 2 keeps two clients with several locks in flight out of deadlock. If a younger lock could be
granted first, client X could hold line B behind its lock of A while client Y holds A behind its
lock of B, and neither answer could ever be given. With grants in order, every line that a port
holds belongs either to an answered request, which the client releases without waiting for
anything else, or to a request whose older requests have all finished their lookup and wait only
for fills. The second half of the rule covers a lookup that finds no victim, whose retries then
never wait for a line that a younger request of its own port was granted.

Pipeline
~~~~~~~~

A lock that hits is answered six cycles after it is accepted and a peek five, as today, and a port
takes a new request in every cycle while it has a free entry. The lookup stages are shared by all
ports, one lookup a cycle, with the ports picked round robin as today. Within a port the oldest
request still waiting for its lookup goes first.

.. code-block:: text

   cycle        0        1        2        3        4        5        6        7
   Lock A       accept   pick     tags     grant    read     data     answer
   Peek B                accept   pick     tags     -        read     data     answer

``pick`` chooses the port and hashes the number to a set. ``tags`` compares the set's tags and, on
a miss, allocates a way and a fill entry. ``grant`` asks the line lock, ``read`` wins the bank
claim, and ``data`` captures the RAM output in the shared register. The peek needs no grant, but
its read waits one cycle for the older lock's read (rule 3), so it is answered in the next cycle.
An entry is freed when its read is granted, and its line and status then travel with the data
through two answer registers. A request that reads nothing (a pin, a miss answer, a bad number)
goes through the same two registers, so it stays in order. With five entries a port sustains one
request a cycle on hits.

Each stage does the work of today's port stage of the same name. The new logic in a cycle is the
pick of the oldest waiting entry among five, one compare of each entry's line with the line
allocated in that cycle (below) and the compare of a peek's line with the release register's
line in the bank claim. None of these has an adder, and the tag stage keeps its eight reference
compares, so we expect the cache to keep most of its slack (221 ps at the last synthesis).

A read is granted only while the client can take the answer two cycles later. Each port has a
``rsp_room_i`` input for this, driven from client flops. Every client but the responder ties it
high. The responder raises it when the head request is a peek whose answer the intake can take,
and when it is a lock and the decide stage will be free in time (below).

Bank claims go in this order: fill beats, a posted write that has already lost a cycle, victim
write-back reads, the install, the port reads round robin, and last a new posted write. A posted
write therefore waits at most one cycle for anything but fill beats, and its line stays locked
meanwhile. A fill
beat or an older posted write on the same RAM delays a read by a cycle, so the six cycles hold when
no fill is landing.

What a request in flight keeps
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 22 48

   * - Field
     - Bits
     - Use
   * - ``op``, ``kind``, ``num``
     - 22
     - The request, kept for a retried lookup
   * - ``line``
     - 8 (10 at 1,024 entries)
     - From the lookup
   * - ``status``
     - 2
     - ``Ok``, ``NoPin``, ``BadNum`` or ``Miss``
   * - ``state``
     - 3
     - Waiting for the lookup, for the grant, for the fill or the read, or to be answered

An entry is 35 bits at the default. The responder's QP port has five entries, the depth at which
a port takes a request in every cycle on hits. The responder as designed below has at most three
requests in it (one lock and two intake peeks), so three entries would do for now and save 70
flops, but the port would then take only three requests in five cycles. Every other port keeps one
entry, because its client issues one request at a time and is not changed here. It still uses the
answer registers and the release timing below. The flop count is at the end.

Misses and the hits behind them
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A miss allocates its way and fill entry in the ``tags`` cycle, and its lock is granted on the
filling line at once. A younger request of the same port looks up meanwhile, and a younger lock is
granted too (rule 2). Its answer follows the miss's answer in the next cycle, because answers keep
request order, so it needs no second trip through the pipeline. Other ports are not held at all.
For example, the responder's lock stage locks A, which misses, and the intake then peeks B, which
hits:

.. code-block:: text

   cycle          0        1        2        3        4       ..  F        F+1      F+2      F+3      F+4
   rsp Lock A     accept   pick     tags     grant    (fill)      valid    read     data     answer
   rsp Peek B              accept   pick     tags     -           -        -        read     data     answer

Cycle F is the one in which A's last fill beat is written, about one host read after cycle 2. A
younger lock in B's place would hold B across A's fill, which is a wait on host memory and allowed
by the lock rules. A lock of C by requester completion, accepted in cycle 2, is answered in cycle 8
as if the miss were not there.

A lookup that finds no victim or no free fill entry is retried from ``pick``. Younger requests of
its port may look up meanwhile, but none is granted until the retried one has finished.

Victims and pinning
~~~~~~~~~~~~~~~~~~~

A way can be a victim only if it is not filling, pinned or locked and is not the line of a port's
oldest lock still waiting for its grant, or on a port of depth one of its peek waiting for its read
(one reference a port). Younger requests that have a line but neither a lock nor a read do not
protect it, and neither does a peek on the responder's port. Instead, every allocation and every
drop by a flush is compared with the line of each such request, and a request whose line is taken
goes back to its lookup. The lock never grants a line that is allocated in the same cycle. This
way a younger request cannot hold back the victim that an older request of its port needs. On the
five-entry port a peek that is sent back is answered ``CtxRspMiss``, so only a lock can be retried
there, and rule 2 then keeps every younger lock ungranted until it has its line again.

Pin and unpin act in the ``tags`` stage, one lookup a cycle, so the rule of at most two pinned ways
a set holds as today. Only the scheduler pins, on a port of depth one.

Line lock
~~~~~~~~~

``cps_ctx_lock`` keeps a number of holder slots for each client instead of one: three for the
responder's QP client (the line being written back, the line being decided and the next packet's
line) and one for every other client. A client still asks for one line at a time, its oldest
ungranted lock, so the grant logic and its round robin are unchanged. A release names its line, and
a request waits while its client has no free slot. The cache also tells the responder whether the
line in its decide stage is wanted (``line_wanted``), which decides the bypass below. A line is
wanted while another client asks for it, and while a lookup in its set has been retried for lack
of a victim in the last 16 cycles. For the second case the tag stage keeps the set of the last such
retry and a 16-cycle count.

A grant looks at the holders as they stood at the start of the cycle, so a line released in cycle
t can be granted in cycle t + 1 at the earliest.

Posted writes
~~~~~~~~~~~~~

The responder's port has a release register (op, line, banks and 768 bits of data). A write is
accepted into it in the cycle it is offered if the register is free, so its ready comes from the
register alone. The register writes its banks as the first claimant after fill beats, then frees its
holder slot in the next cycle, the cycle in which the line's dirty mark is set. Until then the line
is locked and cannot be a victim. On the other ports a write is accepted once its banks are written,
as today, and their holder slot is also freed in the cycle after the write.

Rule 5 follows from this. A lock of the line is granted only after the release, so its read comes
at least two cycles after the write. A peek takes no lock, so a peek's bank read is not granted
while the release register holds a write of its line. For example, the responder posts its
write-back of A while the parser peeks A and requester completion locks A:

.. code-block:: text

   cycle              0             1             2             3          4        5        6
   rsp                WriteUnlock A
                      accepted
   release register   -             bank write    slot freed,
                                                  dirty mark
   rxp Peek A         tags (hit)    read held     read          data       answer
   rqc Lock A         tags (hit)    grant held    grant held    grant      read     data     answer
   miss in A's set    -             A locked      A locked      A may be a dirty victim

The peek sees the new data, the lock is granted in cycle 3 and reads it, and a miss in A's set can
take A as a victim only from cycle 3, when its write-back carries the new data. The same holds
when the lock in cycle 3 is the responder's own lock of A for a later packet.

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

``cps_ctx_lock_chk`` keeps a shadow holder set of slots per client. It assumes that a client asks
only with a free slot and releases only a line it holds, and asserts that the locked lines are the
held ones, one holder per line, grants only of free lines and grants within its bound. The port
checker ``cps_ctx_chk`` adds these assertions: answers of a port in request order, a grant only to
a port's oldest ungranted lock and only once every older request has finished its lookup, no grant
of a line allocated in the same cycle, no bank read of a line while a posted write to it waits, a
posted write that waits at most one cycle for reads, a posted line locked until the cycle after its
write, and no victim that is locked, filling, pinned or a port's protected line. The responder's
checker adds that a lock is issued only for a done slot, that no check is issued behind a Middle,
a Last or a SEND with Invalidate that has not been handed off, and that a line released for a
starved set is not locked again by the lock stage within 16 cycles.

The proof in ``make formal`` gives one client three holder slots and the other three clients one
each, with 4 lines, and keeps its properties. The client rule on holds becomes the one the bypass
keeps: a hold ends within ``HoldMax`` cycles after another client has asked for the line (a hold of
a client that releases within ``HoldMax`` of its grant keeps it too). A waiting client is still
passed at most once by every other client, so the grant bound stays 4 x (2 + 1) - 2. If the
unbounded proof runs too long at that size, it drops to 3 clients and the documents will say so.
The starved-set half of ``line_wanted`` is outside the lock module, and the responder's checker and
the test ``bypass_yields_to_miss`` cover it.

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

None of these is written yet. Each will fail until the RTL is built.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - What it will check
   * - ``dv/unit/ctx`` ``pipelined_hits``
     - Five locks and peeks accepted in five cycles on the responder's port, the first answered 6
       cycles after acceptance and the rest one a cycle, in request order
   * - ``dv/unit/ctx`` ``hit_behind_miss``
     - On the responder's port a peek that hits behind a lock that misses is answered in the cycle
       after the lock, and another port's hit is answered in 6 cycles meanwhile
   * - ``dv/unit/ctx`` ``crossed_locks``
     - The responder's port locks B, then A while a requester completion lane holds A, and the
       lane's next lock asks for B. Both finish
   * - ``dv/unit/ctx`` ``posted_write_races``
     - A peek and a lock of a line offered with its posted write, and a miss in its set, read and
       write back the new data. A posted write that loses a cycle to a read wins the next
   * - ``dv/unit/ctx`` ``victim_behind_younger``
     - An older miss takes a line that a younger request of its port had looked up, and the
       younger one looks up again
   * - ``dv/unit/ctx`` ``reset_mid_pipeline``
     - Reset with a posted write, a granted lock on a filling line and a retried lookup in flight.
       Nothing is locked after it, and a request in the first cycle is taken in the second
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
       (an existing test, a known issue today for another reason)
   * - Top-level ``perf_message_rate_inline``
     - The 25 Mpps target (``make perf``)
