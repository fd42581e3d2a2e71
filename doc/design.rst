cps_engine design
=================

``cps_engine`` is an InfiniBand transport engine for one 100 Gb/s port. It runs RC, UC and UD queue
pairs between a 512-bit link packet interface and host memory, on one 333 MHz clock (3.0 ns). Up to
65,536 QPs are supported, and their contexts live in host memory. The engine keeps only caches and
bounded work queues on chip, so nothing on chip grows with the QP count.

This document explains the design to a new colleague. The ports, registers and host-memory layouts
are in ``interface.rst``, the review findings in ``design_review.rst``, and what is missing or wrong
in ``known_issues.rst``.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 22 14 64

   * - Unit
     - Module
     - Job
   * - Doorbell and command
     - ``cps_dbc``
     - AXI4-Lite registers, doorbells, the command mailbox, the QP state machine, error-to-ERR
       requests, the deferred send ring and the counters
   * - Context cache
     - ``cps_ctx``
     - QP, CQ and SRQ context lines with write-back, the per-line lock, pinning, and the
       address-handle cache
   * - Send scheduler
     - ``cps_sch``
     - active QP table, round robin, WQE prefetch into the WQE store, segmentation into packet jobs
   * - Packet builder
     - ``cps_txb``
     - job queues and their arbitration, header formatting, payload alignment, PadCnt and ICRC
   * - Receive parser
     - ``cps_rxp``
     - 16 KB receive buffer, ICRC check, header and partition checks, drop counters, dispatch
   * - Responder
     - ``cps_rsp``
     - PSN checks, NAKs and RNR NAKs, SEND and WRITE placement, receive queues, ACK coalescing
   * - Requester completion
     - ``cps_rqc``
     - ACK and NAK handling, WQE retirement, send CQEs, go-back-N rewinds, implicit NAKs, RNR
       waits, the transport timer wheel and retry counts, READ response and atomic ACK placement
   * - Translation and protection
     - ``cps_mtt``
     - key checks, key cache and page translation cache
   * - DMA
     - ``cps_dma``
     - AXI4 read tags, the landing buffer, the write path and its ordering fences
   * - Completion and events
     - ``cps_cqe``
     - CQE writes, CQ indices and overflow, CQ arming, the event queue and MSI writes

READ and atomic requests on RC pass through the responder, which checks their PSN and resources,
to the read and atomic responder (``cps_rdr``), which sends their responses. Requester completion
places the responses that come back.

Shared pieces sit in ``rtl/common``: the RAM wrappers, FIFOs, a skid buffer, the reset synchronizer,
a round-robin arbiter, the 512-bit CRC-32 stage and the wrapped PSN compare. Assertions live in
checker modules under ``rtl/chk`` and are attached with ``bind``, so the design files carry none.

Block diagram
-------------

.. code-block:: text

                 AXI4-Lite                                 link RX
                     |                                        |
                 +-------+   notes   +-------+   jobs    +---------+
                 |  dbc  |---------->|  sch  |---------->|   txb   |----> link TX
                 +-------+           +-------+           +---------+
                     |                 |   |   ^   ACKs       ^
                     |     +-----------+   |   |  +-------+   |     +-------+
                     |     |               |   +--|  rqc  |<--+-----|  rxp  |<-- link RX
                     v     v               v      +-------+   |     +-------+
                 +-----------+         +-------+      |       |         |
                 |    ctx    |<--------|  mtt  |      v       |     +-------+
                 +-----------+         +-------+  +-------+   +-----|  rsp  |
                       |                   |      |  cqe  |<--------+-------+
                       v                   v      +-------+             |
                 +----------------------------------------------------------+
                 |                           dma                            |
                 +----------------------------------------------------------+
                                               |
                                          AXI4 master

Contexts and locks
------------------

A QP context is three 256-bit banks: common state, requester state and responder state. The
context cache keeps each bank in its own one-port RAM, so a lookup of the common bank by the receive
parser can proceed while another unit writes a different bank. The QP part has ``CTX_ENTRIES / 4``
sets of three ways (192 lines at the default of 256 entries). CQ and SRQ contexts have their own
part of ``CTX_ENTRIES / 4`` lines in four ways, indexed so that CQ ``n`` and SRQ ``n`` land in
different sets. Beside them sits a 32-entry read-only cache of address handles. QPNs are hashed to
sets, so that QPs numbered 64 apart do not always collide.

Every context access is a lock, a read, an optional write and an unlock, all by one unit. A lock
holder may wait for host memory, but never for the link, a transmit queue or a third lock. Nor may
it wait for another unit that can itself need that lock, directly or through a unit it waits on.
Locks are always taken QP first, then CQ or SRQ. Because of these rules no cycle of waits can form.
For example, the completion unit can stop taking CQEs while its error queue to the command unit is
full, and the command unit can be waiting for a QP lock. So requester completion must never wait for
the completion unit while it holds a QP lock (see `Send CQEs after the unlock`_). The lock itself is
``cps_ctx_lock``, which grants each line to one client at a time, least recently granted first among
the clients that want the same line. Every client has one holder slot, and the responder's QP client
has three, for a lock stage that holds one line being written back, one being decided and the next
packet's. A client asks for one line at a time and waits while it has no free slot. The responder,
which locks an SRQ line while it holds the QP line, has a second client for SRQ lines, and
requester completion has two clients so that two QPs can be in its pipeline at once. The lock's
mutual exclusion, release and bounded grant are proved formally (``make formal``).

A miss allocates an unlocked and unpinned way, writes the victim back if it is dirty, and fetches
the context. The cache keeps several fills in flight, so one miss does not stop hits to other lines.

Some fields of the context port must be zero when they carry nothing, so that no stale or unknown
value crosses between units. A peek carries its kind and number alone, with ``line``, ``wr_banks``
and ``wdata`` zero. A CQ or SRQ line is one 256-bit bank, and the data that a write or create
carries for one, or a reply returns, is zero above it. A reply that found no line (``BadNum``, ``NoPin``, ``Miss``, or the reply to an
address-handle flush) names line 0. Requester completion's lanes send zero in the fields that their
lock and unlock requests do not use, and the other units' locks and unlocks may still carry stale
values there.

Context ports
~~~~~~~~~~~~~

Each client has its own port (``cps_ctx_port``), which keeps a ring of requests in flight and
answers every request, in request order. The depth is the ``PORT_DEPTH`` parameter of ``cps_ctx``,
one per port. The responder's QP port has five entries, the depth at which a port takes a request in
every cycle on hits. The other ports have one entry, because their clients issue one request at a
time. Today the responder still issues one request at a time too, and its lock stage, which will use
the depth, is not built yet (see `Pipelined lock stage (not built yet)`_).

A port takes two classes of request. Ordered requests go through the lookup and the line lock. Posted
requests name a line that the client holds, skip the lookup and never wait behind an ordered
request. Every request is answered, a posted one with its line and no data, because the existing
clients wait for the answer of an unlock before they go on.

.. list-table::
   :header-rows: 1
   :widths: 20 12 68

   * - Op
     - Class
     - What it does
   * - ``CtxOpLock``
     - ordered
     - Locks the line and reads its banks. The answer carries the data.
   * - ``CtxOpPeek``
     - ordered
     - Reads the banks without a lock. On a port deeper than one, a peek that does not find a valid
       line is answered ``CtxRspMiss`` with line 0 and no data, after it has started the fill if it
       could allocate a way.
   * - ``CtxOpPin``, ``CtxOpUnpin``
     - ordered
     - Pins or unpins the QP line and reads it (scheduler only).
   * - ``CtxOpCreate``, ``CtxOpFlush``
     - ordered
     - Only on ports of depth one (the command unit's).
   * - ``CtxOpWrite``
     - posted
     - Writes the banks of ``wr_banks`` and keeps the lock.
   * - ``CtxOpWriteUnlock``
     - posted
     - Writes the banks and releases the lock in the cycle after the write.
   * - ``CtxOpUnlock``
     - posted
     - Releases the lock.

``ctx_op_e`` is four bits wide for ``CtxOpWrite``. The port keeps these order rules:

1. A port answers its requests in request order.
2. A lock of a port is granted only after every older lock of the port has been granted and every
   older ordered request of the port has finished its lookup.
3. Only the oldest unanswered request reads the banks, so read data is never stored in the port.
4. Posted requests of a port execute in request order and may pass its older ordered requests. A
   client posts only for a line it holds. It asks for a line it holds only after posting its
   release, and that lock then waits for the release.
5. A bank read of a line sees every posted write to that line that was accepted before the read was
   granted.
6. Between clients, the order on one line is the grant order of the lock, least recently granted
   first.

Rule 2 keeps two clients with several locks in flight out of deadlock. If a younger lock could be
granted first, client X could hold line B behind its lock of A while client Y holds A behind its
lock of B, and neither answer could ever be given. With grants in order, every line that a port
holds belongs either to an answered request, which the client releases without waiting for anything
else, or to a request whose older requests all have their lines and wait only for fills.

Pipeline
^^^^^^^^

A lock that hits is answered six cycles after it is accepted, and a peek five. The lookup stages are
shared by all ports, one lookup a cycle, with the ports picked round robin. Within a port the oldest
request still waiting for its lookup goes first.

.. code-block:: text

   cycle        0        1        2        3        4        5        6        7
   Lock A       accept   pick     tags     grant    read     data     answer
   Peek B                accept   pick     tags     -        read     data     answer

``pick`` chooses the port and hashes the number to a set. ``tags`` compares the set's tags and, on
a miss, allocates a way and a fill entry. ``grant`` asks the line lock, ``read`` wins the bank claim,
and ``data`` captures the RAM output in the register that the ports share. The peek needs no grant,
but its read waits a cycle for the older lock's (rule 3), so it is answered in the next cycle. An
entry is freed when its read is granted, and its line and status then travel through two answer
registers beside the data. A request that reads nothing (a posted request, a pin, a miss answer, a
bad number) goes through the same two registers, so an unlock is now answered three cycles after it
is accepted instead of one. The unit test ``pipelined_hits`` measures five hits on the responder's
port accepted in five cycles, the first answered after six and the rest one a cycle.

A read is granted only while the client can take the answer two cycles later. The responder's QP
port has an input for this (``rsp_ctx_rsp_room_i``), which the engine ties high because the
responder does not use it yet. The other ports have none.

Bank claims go in this order: fill beats, a posted write that has already lost a cycle, victim
write-back reads, the install, the ports' ordered accesses round robin, and last a new posted write.
A posted write therefore waits at most one cycle for anything but fill beats and older posted
writes, and its line stays locked meanwhile. A fill beat or an older posted write on the same RAM
delays a read by a cycle.

A port's claim always lies within one part (the three QP RAMs or the CQ RAM), and a port that is
not partial claims its whole part. The RAMs taken ahead of a port's turn therefore follow from the
needs of the ports before it, not from their grants: a partial claim takes what it needs, a CQ claim
leaves the CQ RAM taken whether it won or not, and a whole QP claim wins only as the first QP claim
while the claimants above left the QP RAMs free. This keeps the turns off a chain through each other.
The checker asserts both properties. The responder's room input arrives late in the cycle, so the
bank decides its grants both with and without the responder's read and the room only picks one.

The cache registers the context and address-handle bases from the configuration, because the hold
buffers that layout puts on a border input leave no room for the address sums behind them. A base
written by the host reaches the cache one cycle later. The address-handle cache likewise sums a
handle's address from its registered number while the port looks up.

What a request keeps
^^^^^^^^^^^^^^^^^^^^

An entry keeps the request (``op``, ``kind``, ``num``), the line from the lookup, the answer's
status, a state (waiting for the lookup, in it, waiting for the grant, for the fill, for the read,
or to be answered, and the flush and create steps of the command unit's port), and two flags for a
granted lock and a created line. The five-entry port has three pointers and the release register
beside it. We have not synthesized the cache since this change, so its flop count and slack are not
known (see ``known_issues.rst``).

Misses and the hits behind them
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A miss allocates its way and fill entry in the ``tags`` cycle, and its lock is granted on the
filling line at once. A younger request of the same port looks up meanwhile, and a younger lock is
granted too (rule 2). Its answer follows the miss's answer in the next cycle, because answers keep
request order, so it needs no second trip through the pipeline. Other ports are not held at all. For
example, the responder's port locks A, which misses, then peeks B and locks C, which hit. In the
unit test ``hit_behind_miss`` A is answered 44 cycles after acceptance, B and C in the next two
cycles, and a hit on the scheduler's port is answered in six cycles meanwhile.

A lookup that finds no victim or no free fill entry is retried from ``pick``. Younger requests of
its port may look up meanwhile, but none is granted until the retried one has finished
(``no_victim``).

Victims and pinning
^^^^^^^^^^^^^^^^^^^

A way can be a victim only if it is not filling, pinned or locked and is not a port's protected
line. A port of depth one protects the line of its one request, as the old port did. A deeper port
protects the line of its oldest lock still waiting for its grant, so that lock is never sent back.
Younger requests that have a line but neither a lock nor a read do not protect it. Instead, every
allocation and every line dropped by a flush is compared with the line of each such request, and a
request whose line is taken goes back to its lookup. On a deeper port a peek that is sent back is
answered ``CtxRspMiss``. This way a younger request cannot hold back the victim that an older
request of its port needs.

Pin and unpin act in the ``tags`` stage, one lookup a cycle, so there are never more than two pinned
ways in a set. Only the scheduler pins, on a port of depth one.

Posted writes and the release register
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Every port has a post stage and a release stage. A posted request waits in the post stage until its
banks are written and then spends one cycle in the release stage, which sets the line's dirty mark
and releases the lock. Until then the line is locked and cannot be a victim.

On the responder's QP port the post stage is a release register that also keeps the 768 bits of
data. A posted request is accepted in the cycle it is offered if the register is free, so its ready
depends on the register alone. The register is free again in the cycle after its write, so this
port takes a posted request every other cycle (``pipelined_hits`` measures three unlocks accepted in
cycles 0, 2 and 4). On the other ports the client keeps its data on the port, and a write is
accepted in the cycle after its banks are written, as before.

Rule 5 follows from this. A lock of the line is granted only after the release, so its read comes at
least two cycles after the write. A peek takes no lock, so a peek's bank read is not granted while a
release register holds a write of its line. For example, the responder posts its write-back of A
while the parser peeks A and the scheduler locks A, all in one cycle:

.. code-block:: text

   cycle              0             1             2             3          4        5        6
   rsp                WriteUnlock A
                      accepted
   release register   -             bank write    release,
                                                  dirty mark
   rxp Peek A         accept        pick          tags (hit)    read       data     answer
   sch Lock A         accept        -             pick          tags (hit) grant    read     data ..

The scheduler's lookup waits a cycle for the parser's, since one lookup runs a cycle. The peek and
the lock read the new data, and a miss in A's set can take A as a victim only from cycle 3, when its
write-back carries the new data (``posted_write_races``).

Reset
^^^^^

The engine's one reset clears every port entry, the answer registers, the post and release stages,
the holder slots, the fill entries and the lookup stages in the same cycle. A posted write that has
not reached the banks is lost with the dirty lines, and a fill whose host read is outstanding is
abandoned, as the interface specification says of every reset. A port takes its first request in
the second cycle after reset (``reset_mid_pipeline``).

Checks
^^^^^^

``cps_ctx_lock_chk`` keeps the lines that each client holds. It assumes that a client releases only
a line it holds and that a waiting request keeps its line, and asserts that the locked lines are the
held ones, one holder per line, grants only of free lines to clients with a free slot, and grants
within its bound. A waiting request may be withdrawn. A port does that when its line is flushed or
allocated under it, because a grant of that line would then lock another context, and it asks again
after a new lookup. ``cps_ctx_chk`` asserts
at most the port's depth plus its two answer registers of requests outstanding, no create or flush
on a deeper port, no grant of a line allocated in the same cycle, no withdrawn request without an
allocation or flush in the cycle before, no bank read of a line while a
release register holds a write to it, a posted write that lost a cycle taken in the next unless fill
beats or older posted writes hold its RAMs, a release only of a locked line, a dirty mark only on a
locked line, and no victim that is locked, filling, pinned or protected. Rule 2 is not asserted by a
checker. The unit tests ``no_victim`` and ``crossed_locks`` test it.

Residency
---------

A QP with send work or unacknowledged requests is active. It holds an entry of the scheduler's
active table, which has ``CTX_ENTRIES / 4`` entries, and its context line is pinned. At most two of
the three ways of a set may be pinned, so a received packet always finds a way to fill into.

A doorbell writes the new producer index into the context and passes a note to the scheduler. The
scheduler admits the QP if an active entry is free and its line can be pinned. Otherwise the QPN goes
to the tail of the deferred send ring in host memory. A flag in the context keeps a QP in the ring at
most once. Doorbell intake never waits on residency.

An entry leaves when it is idle, has spent its quantum, is drained for SQD, halted or parked, and
its exit writes ``next_psn``, ``send_idx`` and ``send_offset`` back. A doorbell note that reaches
the entry after it has decided to leave still raises its producer index, and the exit then appends
the QP to the ring, because the send state it writes back predates the note. A readmitted RC QP
starts fetching, sending and retiring at ``sq_ci``. A UC or UD QP can leave while the builder still
owes the completions of WQEs it has cut, so its ``sq_ci`` may lag, and it starts at ``send_idx``
when that lies between ``sq_ci`` and ``sq_pi``. For example, a UC QP that has cut WQEs 15 to 17 and
leaves before their completions holds ``sq_ci`` 15 and ``send_idx`` 18, and it goes on with WQE 18
at the ``next_psn`` it wrote back.

Entries that want to leave are picked round robin, and one exit runs at a time. The pick goes into
a register, and the table reads the leaving entry's send state by that register, so the pick over
the whole table and the read of the send state fall in separate cycles. This costs one cycle per
exit. A pick is taken only while the context sequencer is idle, and it is dropped if its entry no
longer wants to leave.

Residency has a quantum of 16 WQEs. While the deferred ring is not empty, an active QP that has
started 16 WQEs since admission starts no more. It leaves once its requests are acknowledged and
rejoins at the ring tail. A QP popped from the ring whose set has no pinnable way goes back to the
tail, so it does not block the QPs behind it.

Send path
---------

The scheduler serves ready active QPs round robin, one packet per turn. A QP is ready when it has a
WQE to send, fewer than 256 packets are outstanding, fewer than eight WQEs besides its outstanding
READs and atomics are sent and unretired, and no fence, READ and atomic limit or RNR wait holds it.
The READs and atomics are bounded by the initiator depth (up to 16) instead, so a QP lists at most
26 WQEs and the list counters are five bits wide.

The WQE store holds 160 WQEs of 64 B from prefetch until an ACK retires them. Each active QP
prefetches up to two WQEs with one 256 B read. That read brings both 128 B ring slots, and the DMA
puts the two inline payload slots straight into the landing buffer. Segmentation turns the head WQE
into packet jobs: First, Middle, Last or Only, with Immediate or Invalidate on the last packet.
Every packet but the last carries exactly the QP's MTU. The PSN wraps at 2^24. AckReq is set on the
last packet of a message and on every 64th packet inside one.

A READ is one request packet whose PSN span is its response count, and an atomic is one packet.
The segmenter holds the first packet of a READ or atomic while the QP has ``max_rd_atomic`` of them
outstanding, and a fenced WQE while it has any. It counts outstanding READs and atomics per entry in
the WQE list (``rd_out``), which rises when one is sent and falls when requester completion retires
one, so a hold is released by the retirement that brings the count down.

A local invalidate WQE takes no PSN. The segmenter holds it until every earlier WQE of its QP is
retired (``started_unretired`` is 0), which is stricter than a fence, and while another local
invalidate is in hand. The issue stage handles one local invalidate at a time, from the cut to its
report, and the pick skips its QP meanwhile, so the WQEs behind it wait while every other QP keeps
sending. The local invalidate goes through the packet lane behind the packets cut before it. At the
head of the lane it offers its request to the translation unit's invalidation engine and leaves the
lane once the engine takes it. The packets behind it then move on as usual, which matters because
the invalidation waits for the lookups that were in the scheduler's packet port when it was taken.
The answer comes back to a register of the issue stage, which passes the completion (status 0 or 4)
on to requester completion once every UC or UD completion handed to the builder has come back, and
holds further UC and UD last packets while it waits, as for an error completion. In the next cycle
it reports the WQE to the table, which frees its store entry, and the QP can be picked again once
the report has reached the table. If the QP's epoch moves before the completion has left, the
completion is dropped and the WQE is left to the flush.

For example, an RC QP posts a SEND, a local invalidate of a key that misses in the key cache, and a
WRITE. The local invalidate is cut once the SEND is acknowledged and leaves the packet lane as soon
as the invalidation engine takes it. Other QPs' packets leave during the invalidation's few
microseconds, and the WRITE is cut only after the local invalidate's CQE has been handed on.

For a packet with payload the scheduler asks the translation unit for the physical segments and
the DMA for the payload, which lands in the 24 KB landing buffer under a ticket. The job then goes to
the builder with every header field, the payload ticket and the QP's epoch, so the builder never
reads a context.

Transmit
--------

The builder takes jobs from four queues: ACK and NAK, retransmission, read response, and request.
ACKs go first, then retransmissions, then the other two round robin. A packet starts only when its
whole payload has landed, and then streams at one beat per cycle, so there is never a gap inside a
packet. The payload is realigned from its host address to its place after the headers, and the ICRC
is computed on the way out and appended. The scheduler offers a retransmission job to the builder
in the cycle after it issues the payload read, and from that cycle until the retransmission starts
no read response or request packet starts.

Only the final beat of a packet has to wait for the ICRC, which comes 6 cycles after the last beat
enters the ICRC engine. The beat engine writes each beat into the link FIFO as it feeds the ICRC
engine, and the link stage lets a packet onto the link once 7 of its beats are built (``StartLag``,
one more than the ICRC latency), or once its ICRC is known if it is shorter. The rule that keeps the
packet gap-free is that every beat up to the last is either in the FIFO or sure to arrive in time
when the link starts it. We get this from the landing rule: once the payload has landed, the landing
buffer streams it at one beat per cycle from its first beat on, and the header never fills more than
the first two beats, so the only idle payload cycles come before the packet's second beat. From the
seventh beat on the engine gives one beat per cycle unless the FIFO is full, so the FIFO never runs
dry and the last beat finds its ICRC. The FIFO holds 8 beats, one more than the lag, so the engine
does not wait in the cycle the link starts. A slow host only delays the landed flag, and with it the
start of the whole packet.

Within this rule the earliest safe start of a retransmission is the cycle its whole payload has
landed, because a beat that has not landed may take any time to come. Before this design a
retransmission started on the DMA's early flag, after about half of a 4 KB payload's 64 beats had
landed, and a host that paused between bursts left a gap in the packet. It now waits for the landed
flag like every other packet. At a host that returns one beat per cycle this costs a 4 KB
retransmission about 30 cycles: 32 more beats must land, and the start lag is 3 beats shorter. In
``perf_recovery`` the first beat of the retransmission now leaves 459 cycles after the NAK, against
430 before. The builder could win back about 10 of them (the pick, the payload read and the start
lag) by building the packet into the FIFO on the early flag and holding only the link start until
the landed flag, but the landed flag of a ticket that is being walked is set for only a few cycles
before the walk ends, so the builder would have to watch it from the pick on. This is not built. The
DMA still provides the early flags (``dma_txb_early``), and nothing reads them.

A UC or UD send completes in the builder. Its last packet's job carries the completion, and the
beat engine passes it on when it emits the packet's last beat, so the payload has been read in full
before software can see the CQE. The completion goes through a two-entry queue to the scheduler,
which merges it with its own error completions toward requester completion. Room in the queue is
taken at the packet's first beat, so the link never waits for it. A job dropped for its stale epoch
completes nothing and only gives back a count (``txb_sch_cpl_drop``). The scheduler counts the
completions it has handed out. The walker starts the walk of a local error only when that count is
zero, and while such an error waits no further UC or UD last packet is handed out, so the CQEs of
a QP stay in SQ order. The walker never waits on the builder with a walk in hand, because a retire
request of requester completion may be waiting for the walker while requester completion holds
the builder's completions back.

The beat engine also watches the ``error`` flag of the payload beats. A packet with a failed beat
leaves with its ICRC inverted, so the peer drops it, and since the ICRC follows all the payload the
flag is always known by then. A failed UC or UD send completes with status 2 at its first failed
packet (see `Host errors`_). Any other failed request packet is reported by QPN and PSN on
``txb_rqc_err`` to requester completion, which completes the oldest unacknowledged WQE of an RC QP
with status 2 and posts the QP error. Read responses are only spoiled.

When a QP's epoch changes (on ERR or a rewind), its queued jobs with the old epoch are dropped and
their payload slots freed. The epoch note marks the jobs of the QP that are queued at that moment,
including one pushed in the same cycle and one offered at a full queue's input. A note in the cycle
that a job is picked is checked against the queue heads as the job goes to the header stage.

A picked job can still be hit until its first beat leaves, because the link stage may hold a
packet for a while (the start lag, a long packet ahead of it, or a stalled link). So we keep a list
of the packets taken and not yet started (``cps_txb_kill``), oldest first, with each packet's QPN,
epoch, PSN, whether it is a request, and a kill flag. An entry is added as the header stage takes a
live job and removed as the packet's first beat is loaded for the link. Every epoch and retire note
is checked against every request entry with the same hit functions as the queues, and a hit sets
the flag. Responses are never killed here, because the error NAK that moves its QP to ERR is taken
by the builder before that move's epoch note comes.
A killed packet is built as usual, with its payload, so the DMA's beats are drained. Its read of the
landing buffer is not turned into a discard, because an offered read must stay as it is until the
DMA takes it, and the payload came from host memory before the pick anyway. The packet's beats,
ICRC and start token go through the link FIFO, and when its first beat comes up with the flag set
(or with a note in that very cycle) the link stage takes them without loading any of it for the
link, and counts it in ``STALE_JOBS``. A packet whose first beat has left is always finished. For example,
in the builder's unit testbench the first beat of a 17-beat packet is valid on the link 13 cycles
after its pick. A retire note 10 cycles after the pick finds its first beats in the link FIFO, and
they are dropped there with the rest, while a note 13 cycles after the pick lets it go out whole.

The list has eight entries, and the header stage takes no job while it is full. A two-beat packet
with payload stays in it for 14 cycles in the same testbench, whose payload beats come three
cycles after the read, so eight entries keep up with the header stage's one job every two cycles.
In ``make synth-txb`` the list takes 410 registers, and the builder has 17,343 registers and
73,968 cells against 16,929 and 72,937 without it. ``make timing-txb`` gives the builder +127.1 ps
of setup slack at WC. The worst path through the list, from the retire note through the oldest
entry's flag to the drop count, has +348.4 ps.

The beat engine posts a packet's reports at its last beat without waiting for the link stage's
decision. A killed UC or UD last packet therefore still posts its completion. It is discarded
without a CQE, because only entering RESET, SQE or ERR moves the epoch of a UC or UD QP, and a
completion for a QP in one of those states is discarded. A killed request whose payload read
failed still reports the failure, and its QP goes to ERR as for any failed payload read.

The producers hand over the whole ``tx_job_t`` (854 bits), but the queues keep a compact job
(``txb_job_t``, 611 bits). An opcode allows only one combination of extension headers (RETH with or
without ImmDt, DETH with or without ImmDt, ImmDt or IETH alone, AETH with or without the atomic
original, or the AtomicETH), so they are laid out in wire order as the job is queued, in one 28-byte
field, and the header stage takes their length from the opcode. The read-response queue keeps only
the first 12 bytes of that field, which hold an AETH and an atomic original. The arbiter has no
register of its own, and its pick is loaded straight into the header stage's job register, which
takes one job every two cycles. The beat engine reads the built header in place from the header
stage's packet register and releases it with the packet's last beat, so the next header is loaded
in that cycle and a two-beat packet leaves every two cycles.

Every job of the ACK queue is an RC Acknowledge with SE and AckReq clear, so an entry keeps only the
QPN, epoch, path, P_Key index, destination QP, PSN and AETH (304 bits), and the opcode is put back
as the entry leaves. The path (196 bits) is the larger part, and it stays in each entry. The
builder reads no context, and the path comes with each ACK from the responder's address handle
read. A shared table of paths indexed by a few bits would keep the queue exact only with a slot for
every entry, because eight queued ACKs may belong to eight QPs, and a smaller table would drop ACKs
that the queue takes today. Keeping the path by reference would need another read of the address
handle as the ACK leaves, which the builder has no port for.

The builder's registers, counted by ``make synth-txb`` before and after the link FIFO and the ACK
queue entries were cut, are listed below.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Part
     - Before
     - After
   * - Request queue (4 jobs)
     - 2,444
     - 2,444
   * - Retransmission queue (2 jobs)
     - 1,222
     - 1,222
   * - Read-response queue (2 jobs)
     - 966
     - 966
   * - Header stage job register
     - 611
     - 611
   * - ACK queue (8 entries)
     - 2,512
     - 2,432
   * - Built header and lengths
     - 849
     - 849
   * - Link beat FIFO (12 beats before, 8 after)
     - 6,312
     - 4,208
   * - ICRC results (one per FIFO beat)
     - 384
     - 256
   * - Whole builder
     - 19,359
     - 17,043

Go-back-N in the scheduler
--------------------------

Requester completion decides when a QP goes back, and the scheduler does the rest. It first writes a
new epoch into the context and sends an epoch note, and the QP's active entry stops cutting packets
at once. A packet picked in the cycle of the note reads the new epoch one cycle later, from the old
send position, so the table flags it and the issue stage drops it like a packet of the old epoch.
The scheduler then sends a retire request with ``rewind`` set. The retire walker retires the WQEs
that the request acknowledges (those whose last PSN is before the rewound PSN ``p``, none for a
timeout), so the head of the QP's WQE list is then the WQE that holds ``p``. The walker waits until no packet
of the entry is in the segmenter and applies the rewind in one cycle:

- ``send_ptr`` goes back to the list head, and every listed WQE counts as unsent again;
- ``next_psn`` becomes ``p``, and ``send_offset`` becomes ``(p - first PSN of the head) << log2(MTU)``;
- the PSN the QP had reached before the rewind is kept as the end of the retransmission.

The first PSN of every list head is kept in the entry, so the offset needs one subtraction and a
shift. For example, with a 512 B MTU and a WRITE whose first PSN is 0xFFFFFA, a NAK at PSN 0x000002
resumes the WRITE at byte 4,096. A READ resumed part way sends a new request for the rest of its
data, with the RETH address and length moved on by the offset. If the head after the retirement
is a READ or atomic that starts before ``p`` and has been sent, its responses were lost, so the
walker rewinds to its resume point instead: the request's ``resume_psn`` (requester completion's
old ``una_psn``) if that lies inside the READ, and its first PSN otherwise.

A second rewind during a retransmission keeps the first one's end. Requester completion checks
ACKs and sequence-error and RNR NAKs against that end, which the next-PSN lookup returns beside the
live send point (``sch_rqc_retx_end``, valid while ``sch_rqc_retx`` is set). An ACK past the send
point would retire WQEs that the rewind made unsent again, and a retirement never moves the send
point, so requester completion sends it as a rewind to the PSN after the ACK instead. The walker
counts a WQE as sent for a rewind request when its first PSN lies before the request's PSN, since
only a WQE sent once can start there, and its last packet has been cut at least once. The store
keeps a flag beside each entry's last PSN for that, because the PSN field holds the previous WQE's
value until the last packet is cut. Before it frees such a WQE it waits until no packet of the
entry is in the segmenter, and the free also takes the WQE off the unsent and landed counts. The
rewind that follows sets the send pointer, ``next_psn`` and the offset from the new head as usual.
The same path serves a NAK that lies past the send point. A sequence-error NAK at ``una_psn`` while
``sch_rqc_retx`` is set repeats the loss being resent, and is dropped. The flag runs from the epoch
note until the cut of the packet that resends the PSN before the end, which is the packet whose
next PSN reaches the end, and a retransmission that ends exactly there clears it too.

An ACK or response that lies below the send point retires its WQEs with a plain walk, and the send
point and the epoch stay where they are. Resent packets of those WQEs may still wait in the issue
stage or in the builder's queues, with their payload reads still to come, so the walker names each
retired WQE in a retire note (``sch_txb_retire_note``: the QPN and the PSN after the WQE), a cycle
after it frees the store entry. The issue stage's output buffer and the builder's request and
retransmission queues mark every job of that QP before the note's PSN stale, as they do for an
epoch note, and drop it with its payload ticket. The builder also drops a packet that it has
already taken, up to its first beat (see `Transmit`_). Packets still in the issue lanes are checked
at the lane head instead. An RC packet whose PSN lies before the first PSN of its entry's list head
belongs to a retired WQE and is dropped there, before it asks for its payload. The packets after
the ACK keep their place, so the retransmission goes on without a second rewind. For example, with
SENDs at PSNs 0x700 to 0x702 resent and waiting, an ACK at 0x700 drops the resent 0x700 and leaves
0x701 and 0x702 to be sent. Only walker retirements send the note, because the WQE of a UC or UD
send is freed by the issue stage while its packets are still on their way to the link.

Every packet cut below the end of the retransmission is a retransmission. Its job goes to the
builder's retransmission queue and its payload read carries ``retx``. The WQE itself stays in the
store, so a retransmission costs one host read, of its payload. An inline WQE whose payload was
already sent reads the 64 B inline half of its ring slot again, which is also one read.

The retransmission gets its own way through the scheduler, so that it does not queue behind other
QPs' packets whose payload reads wait for landing room. The walker marks the entry it rewinds, and
while the issue stage's retransmission lane (one packet) has room the pick takes marked entries
first. A marked entry's packets go to that lane until one of them is not a retransmission, and a
pick of the entry for the packet lane clears the mark. The issue stage serves the retransmission
lane's head first, with its own translation port, and address-handle lookups for it go ahead of the
packet lane's. Its payload read may also take the scheduler's DMA port from a packet whose read is
still waiting for landing room. The DMA reports when it has begun to take a request (the request is
in its check stage or answered, ``dma_sch_pay_taken``), and until then the scheduler may offer
another one in its place. From then on the DMA holds landing room for the request, so the request
stays offered until its ready whatever becomes of its packet. A packet that turned stale meanwhile
(its epoch moved, or an earlier packet of its QP failed a lookup) is dropped at the ready, and its
ticket goes back on the scheduler's free port, which the DMA serves once the read has landed. If a
hold keeps the packet back when the ready comes (a UC or UD last packet while an error completion or
a local invalidate's completion waits for the completions handed to the builder, or any packet in
the cycle of a local invalidate's report to the table), the issue stage keeps the ticket and the
packet leaves once the hold ends. The packet lane does not give way to a retransmission while it
owes such a request. A retransmission's read may use the landing reserve, so it is taken at once. A
packet of the packet lane never passes a retransmission of its QP, because the packet lane moves
only while the retransmission lane is empty.

Jobs of the old epoch that are still in the scheduler's issue lanes are dropped there without a
payload read. A dropped job whose translation request has not been offered yet takes it out of the
queue unsent, and one whose lookup is in the translation unit cancels it, so a rewind never waits
for a translation of the old epoch.

Jobs whose payload read has been issued wait for the builder in a two-entry output buffer (request
jobs) or in a one-job retransmission register, so a retransmission never waits for room in the
builder's request queue before its read is issued. One of the two is offered at a time, so at most
one sent note leaves per cycle. A head that is already offered stays offered until the builder
takes it, and the retransmission waits for that. A head that has not been offered yet waits behind
the retransmission. Jobs may wait in both places long after an epoch note. Each marks its own jobs
from the same notes while they are not offered, and such a job is dropped there, its payload ticket
going back to the DMA (the head's first, when both are dropped in one cycle). A job already offered
stays offered, so the builder's queue keeps the note that hit its waiting input and marks the job as
it is pushed.

The issue stage reports every job that leaves it, sent, dropped or failed, to the table through a
register, so the table hears of a job a cycle after it leaves. The table then frees the WQE of a UC
or UD send once its last packet has left, counts the job out of its entry and flags a failed lookup.
The register keeps the lane choice, the table view, the drop decision, the head free and the store's
link lookup out of one cycle. Together they would make a path of about 55 gates into the WQE list
pointers (``head`` and ``send_ptr``), whose slack at the slow corner changes sign from one synthesis
run to the next. With the register the worst list pointer had 416.7 ps in the ``make synth`` run of that change. Because a
failed lookup's entry is flagged only when the report arrives, the issue stage drops the entry's
next packet itself in the cycle between, as the table's flag would. The later count only delays a
park or an exit by that cycle.

The scheduler's share of the recovery path, from the retire request to the retransmission's payload
read, is counted below. With no WQE to retire and a 5-cycle translation hit it is 14 cycles.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Stage
     - Cycles
   * - Retire walker: request taken, list head checked, empty record
     - 2, plus 3 per WQE retired
   * - Offset of the rewound PSN, then the rewind written into the entry
     - 2
   * - Pick of the marked entry and the segmenter's three stages
     - 4
   * - Retransmission lane and translation request
     - 1
   * - Translation of the payload address
     - 5 on a hit
   * - Payload read issued with the job
     - 0

Every request packet job of an RC QP that the builder takes, first send or retransmission, is
reported to requester completion on the sent-note port in the same cycle, with the QP's local ACK
timeout code, which the entry loads from the requester bank at admission. Requester completion
restarts the transport timer on it, so the timer runs from the retransmission, not from the rewind.

RNR waits
~~~~~~~~~

An RNR NAK rewinds the same way, and the QP then sends nothing until the timer-wheel tick reaches
the wake tick in the request. If the wake tick has already passed, there is no wait. A QP in a wait
would otherwise hold its active entry, its WQE store entries (up to ten) and its pinned context
line, so sixteen QPs in unlimited RNR retry would fill the 160-entry store. Requester completion
asks for every RNR wait with ``park``, and the scheduler parks the QP instead:

1. The entry leaves the table as soon as no packet of it is in flight. Its store entries are freed,
   and the exit writes ``next_psn``, ``send_idx`` and ``send_offset`` (the resume point) and
   ``rnr_wait`` into the requester bank, then unpins the line. Requester completion has already
   written the wake tick into ``expiry_tick`` under its lock.
2. While the exit holds the lock, the QPN and the wake tick read from the context go into the
   16-entry wake list if it has a free slot. Otherwise the exit appends the QP to the deferred send
   ring.
3. When the tick reaches the wake tick, the wake list hands the QPN to admission, which readmits
   it like a doorbell and resumes it at the saved point. A wake note that reaches admission before
   the exit has freed the entry waits at the head of the note queue.

Admission checks ``rnr_wait`` and ``expiry_tick`` in the context, so neither a doorbell nor a ring
entry brings a waiting QP back early. The doorbell's new producer index is in the context and is
picked up at the wake. Such a note also keeps the QP in the wake list or the ring. If the list
does not hold its QPN, admission pushes it there under the lock, or appends it to the ring again
when the list is full. A QP that waits in the ring comes round once per pass and moves into the
wake list as soon as a slot is free, so nothing on chip grows with the number of waiting QPs. For
example, with 20 QPs in RNR waits, 16 sit in the wake list and 4 go round the ring, each pass
costing a ring read and write and a pin, lock, unlock and unpin of the context, until a slot frees
or the wait ends.

Every exit writes the PSNs between the resume point and the end of a retransmission in progress
into ``act_idx``, which means nothing while the QP holds no entry, and saturates it at 511.
Admission turns it back into an end PSN and sets the entry's resume flag, which ``sch_rqc_resume``
shows. The flag keeps the sequence-error NAK rule going until the packet whose next PSN reaches the
end is cut, and it keeps the end through any rewind meanwhile. The entry does not count as
retransmitting, though. Its WQEs were fetched again into new store entries, whose last PSNs are not
known until they are cut, so the range check stays at the live send point, and an ACK or a
sequence-error NAK never retires a WQE that the entry has not cut. For the same reason the resent
packets go on the request queue. Only an error NAK's walk works out such a WQE's last PSN from its
length (see `Parks on the transport timer`_).

Parks on the transport timer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A QP whose peer has stopped answering would otherwise keep its entry, its pinned line and up to ten
store entries until its timeout, so eight such QPs fill the active table of the smallest build for
as long as their timeout, which code 31 makes about 2.4 hours. Such a QP leaves through the RNR park path, with its timeout taken early and its
retransmission held until the expiry. The wheel cannot follow a QP out of the table, and the wake
list can, so the expiry moves there.

1. The residency module marks an entry as waiting when it is an RC entry in the active state,
   quiet, with packets outstanding, nothing it may pick or prefetch, no packet on its way to the
   link, no READ or atomic outstanding, and no RNR wait, rewind or drain. A four-bit age counts
   idle ticks (every 1,024 cycles) while the entry waits, up to 9, and any break in the wait
   clears it. A packet is on its way from the segmenter's cut until the beat engine has built its
   last beat, or the builder has dropped it at its pick.
2. The issue stage follows each job it hands over by its entry index, in three rings
   (``cps_sch_txq``): one for the request queue, one for the retransmission queue, and one of two
   slots for the header stage and beat engine, which take one job after another. The builder
   reports a cycle late each pick from either queue (``txb_sch_req_pop``, ``txb_sch_retx_pop``),
   whether the pick drops the job (``txb_sch_drop``), and each request packet whose last beat is
   built (``txb_sch_sent``). A pick moves the head of its queue's ring into the third ring unless
   the job is dropped, and a built packet frees that ring's head. A registered flag is raised for
   each entry with a job in a ring or in the issue stage's own output buffer. In
   ``access_nak_under_load`` the last four packets of a QP were handed over by 226 us but reached
   the link only between 240 and 250 us, and a wait counted from the hand-off parked the QP before
   the peer's answers came, so they were dropped.
3. An entry whose age has saturated asks once per wait to park, while the deferred ring is not
   empty and the wake list has room. The request is registered and goes to the timer wheel by
   entry index (``sch_rqc_park_valid``). An entry admitted from an RNR wait or from a park that
   an answer ended early does not ask until one of its WQEs retires. Under load the answer to its
   resend can take as long as the wait before a park (we saw 25 us in ``busy_qps``), and a second
   park would drop that answer and only wake the QP to resend the same packets again.
4. The wheel looks up the entry's bucket. If the entry sits in one, it gets an early timer check
   with ``park`` set and the bucket's tick, and its bucket bit stays. The entry is dropped from
   the request otherwise, for example when its timer has just been stopped.
5. The decision stage takes the check like any other. It parks the QP when the expiry (the later of
   the bucket's and the context's, since a restart by an ACK moves only the context) lies at least
   two ticks past the horizon and ``retry_left`` is not 0. It spends the retry, counts the timeout,
   stops the timer, sets ``rnr_wait`` and ``timer_park`` with the expiry in ``expiry_tick``, and
   sends an RNR-kind retire request at ``una_psn`` with ``rewind`` and ``park``. Otherwise it does
   nothing and the bucket fires at the expiry as usual.
6. From there the RNR park path does the rest: the rewind to ``una_psn``, the exit with the resume
   point and the push into the wake list at the expiry tick, or into the ring when the list has
   filled since the request.

A late answer ends the park early. When a lane finds ``timer_park`` set and an ACK or NAK at or
after ``una_psn``, it clears ``timer_park``, sets ``expiry_tick`` to the current tick and sends the
QPN to the scheduler (``rqc_sch_wake``), with the entry index when the context still shows the QP
active. The lane holds the QP's lock while it does this, so the entry cannot change hands. Where
the wake lands depends on how far the park has gone:

- The QP is out of the table. Its wake list slot is marked due at once, and the wake note goes to
  admission, which now finds the wait over. Each slot has its own mark, so any number of early
  wakes can wait together, and the slot is freed when its note goes out.
- The entry is still leaving. Nothing has to happen in the scheduler, because the exit takes the
  wake tick from the context it locks, not from the rewind, and pushes the slot while it holds that
  lock. An answer decided before the exit's lock therefore gives a slot that is due at once, and one
  decided after it finds the slot already in the list.
- The QP waits in the deferred ring, because the wake list was full at its exit. The wake finds
  no slot, and the ring brings the QP back on its next pass, when admission finds the wait over.

If the park's rewind has not reached the scheduler yet, the answer can still lie inside the range
sent, and it is then also applied like any ACK or NAK. The resent packets are duplicates at the
responder, whose ACK then retires the WQEs through the normal path, so we never need the store of a
QP that is not resident.

An error NAK cannot wait for such an ACK, because the responder that sent it is in ERR and answers
nothing more. Its WQEs can only be completed by the walker, which needs them in the store, so the
NAK goes to the walker when it arrives if the QP has an entry, and at the QP's next admission
otherwise. Nothing waits for a resend or a timer check.

For a QP with an entry, requester completion sends an error NAK whose PSN ``p`` lies at or after
``next_psn`` (after a rewind, in an RNR wait, while a park is leaving, or in a readmitted entry's
resume) as a retire request with ``ahead`` set. The walker then counts every listed WQE that starts
before ``p`` as sent. A WQE's last PSN is the one its cut wrote into the store, and a WQE that was
never cut in this list, because it was fetched again at admission, gets its last PSN from its
length. The walker reads such a WQE from the store and adds its PSN count (``wqe_psn_count`` in
the package) to its first PSN, which costs three cycles per
WQE. When the walker frees it, the head's first PSN moves on by that value, not by the stale one in
the store. From there on the walk is that of any error NAK. The WQEs that end before ``p`` retire,
a READ or atomic left unanswered before ``p`` stops the walk with a gap (the stop note carries the
READ's computed last PSN, so requester completion can tell whether ``p`` lies inside it), and
otherwise the WQE that holds ``p`` fails and the entry halts. A walk that misses the entry, or runs
out of WQEs before ``p``, ends with an empty record as usual.

A QP without an entry holds the NAK in the requester bank instead, and so does one whose walk did
not find the WQE that holds ``p``:

- The NAK's PSN goes into ``next_psn`` and its status class into bits 1:0 of ``send_offset``.
  Neither field means anything to requester completion, and they cost no new context bits.
  ``next_psn`` is dead while the QP holds an entry, because the exit writes it and only admission
  reads it. The resume point of a QP without an entry equals ``una_psn`` whenever a NAK can be
  held, so admission resumes from ``una_psn`` instead. The low offset bits are always zero,
  because every offset is a multiple of the MTU, and admission masks them.
- Requester completion wakes the QP at once, a parked one as by any answer and one in an RNR wait
  by moving its wake tick to the current tick. Every exit keeps a NAK that the context shows under
  the exit's lock, and an exit that does not park puts the QP in the deferred ring, so admission
  always finds it.
- Admission takes a QP that holds a NAK as soon as it comes up, in RTS or SQD, whatever its wake
  tick. Its entry is loaded held: it cuts nothing, resumes nothing and never parks, but it fetches
  its WQEs from ``sq_ci``, with the head's first PSN set from ``una_psn`` and the saved offset,
  and goes on fetching past the usual two until it lists at least 24 WQEs (every WQE it can have
  sent) or reaches ``sq_pi``.
- Once that fetch is over, the entry's index and QPN go to requester completion on ``sch_rqc_nak``
  for one cycle. The QPN comes along because a held entry sends no packet that requester
  completion could learn it from. The lane takes the NAK out of the bank and sends it ahead as
  above. If the store has no room for the whole fetch, the pulse goes out with what is listed, and
  a walk that empties the list before ``p`` makes the entry ask again after its next fetch.
- The entry stays held until the walk fails a WQE, which halts it, or a rewind gives it a send
  point, for example the implicit NAK of a READ that the walk stopped at. Its exit raises no SQ
  drained event, because its QP goes to ERR.

On requester completion's side, the wheel keeps a held bit per entry beside its due set, which no
send note or command clears, and hands the pulsed entry to the intake as a held event, ahead of a
timer check of the same entry. The lane locks the QP and checks that it still holds the entry and
a NAK. The decision stage registers the NAK's PSN and class with the scheduler's next PSN, and the
event goes through the decision and stop stages as that NAK, with ``ahead`` set. From there it is
an ordinary error NAK, except that a READ or atomic before it is asked for again even when its gap
was taken already, because the entry has sent nothing since its admission. The second request
that fails a READ around the NAK's PSN carries ``ahead`` too, because that READ may never have
been cut. The move to ERR clears the class.

The same hold serves an entry that is leaving. An error NAK whose first walk ends with an empty
record and no gap has met a list that the exit has emptied, because an entry lists every WQE it
has sent. The stop stage then puts ``una_psn`` and the retry counts back as they were, writes the
hold, drops the move to ERR and ends an RNR wait as above. This is also how an error NAK inside a
READ reaches the READ after an implicit NAK and the exit's drain. A held event that finds nothing
is not held again, and the QP goes to ERR, so a QP never cycles between admission and hold.

The hold of a QP without an entry is decided from the event and the banks, which come from flops.
On a miss the stop stage only chooses one more set of bank values, and the range that ``taken``
uses is still chosen by the event's kind from compares of registered values. The wheel's held bits
and registered pulse are 87 flops at the default of 64 active entries. In ``make synth-rqc`` the
unit came out 82 flops larger and 88 cells smaller than with the replay at the timer check, with
the placement offset's change below included.

For example, a QP parks on its timer with ``una_psn`` 6 after sending PSNs up to 8, and the peer's
NAK 0x62 at 8 arrives late. The NAK is held and wakes the QP, which is admitted held. The fetch
brings the WQE that ends at 7 and the one at 8, the pulse follows, and the walk completes the first
with status 0 and the second with status 10, after which the QP goes to ERR with cause 1. Nothing
is sent again. In the scheduler's unit testbench a held QP with 30 posted WQEs pulses once, after
its 24th WQE has landed.

Parking costs a lock, the rewind, the exit, and later an admission, a WQE fetch and a payload read,
so a QP parks only once another QP waits for an entry and only after it has waited eight to nine
idle periods (25 to 28 us). In the minimum build's ``busy_qps`` test, where twelve busy QPs share
eight entries, ACKs came up to 10 us after their request, and with a wait of two periods QPs whose
ACK was merely late were parked and sent their last packets twice. A QP that is parked when
it enters SQD comes back at its wake tick to finish its started messages (see `SQD`_).

Receive path
------------

The parser writes each packet into the 16 KB receive buffer as it arrives, extracts the headers from
the first two beats and computes the ICRC in parallel. A packet is released only when its ICRC
passes; a failing packet's space is reclaimed at once. The header checks that need no context come
first, then a read-only lookup of the QP context checks the state, the opcode against the service
type, the P_Key with the membership rule, and the Q_Key on UD. Every failure is dropped and counted
by reason. Passing packets go through one in-order dispatch: requests to the responder, responses to
requester completion.

Responder
---------

Per QP the responder keeps the expected PSN and sorts each request into new, duplicate (up to 2^23
behind, across the wrap) or out of sequence. An out-of-sequence packet draws one sequence-error NAK
for its gap, and a flag in the context silences the rest of the gap until the expected PSN arrives.
A SEND that finds its receive queue or SRQ empty draws an RNR NAK, leaves the expected PSN alone and
sets the same flag. Receive WQEs are read two at a time, and the second one waits in a 32-entry cache.

WRITE packets check the R_Key, rights and bounds through the translation unit on every packet, and
SEND packets translate the receive buffer the same way. Payload goes from the receive buffer straight
to host memory. Duplicates are acknowledged again and never placed. The lock stage is
``cps_rsp_ctl``. Its decision logic sits in ``cps_rsp_decide`` and its key checks in
``cps_rsp_keychk``.

Key checks
~~~~~~~~~~

Most key checks are asked for from the intake, long before the packet reaches the lock stage, so
that a key or page-table miss overlaps the packets ahead. A walker in ``cps_rsp_prefetch`` follows
the context peeks in packet order. For each SEND First or Only whose receive WQE has landed or sits
in the WQE cache, for each WRITE First or Only, and for each READ and atomic, it builds the lookup
the lock stage would make: the WQE's L_Key and address or the R_Key and VA of the RETH or AtomicETH,
the payload length (plus 40 bytes for a UD GRH), and the PD that the peek returned. A READ asks for
a key check alone over its whole DMA length with the remote read right, and an atomic over its
8 bytes with the remote atomic right. WRITEs, READs and atomics are peeked for this reason alone.
The walker reads the descriptor RAM and the landing RAM (or the WQE cache, without taking the entry)
only in cycles that the head and the WQE service leave free, and the head's descriptor and WQE are
held in flops once read, so the walker never disturbs them.

The lock stage starts a packet only once the walker has passed it and its early check, if it has
one, is answered. It waits without a lock, because peeks are only let through while the lock stage
holds no line. Had it waited for a miss under the lock, no peek would pass, the walker would stop at
the first packet it has no PD for, and the checks would go out one at a time as before.

``cps_rsp_keychk`` holds the checks in a table of eight entries, each with its packet's slot and
QPN, the whole lookup, and the answer once it is in. The table takes answers in request order from
the responder's translation port, which is built for the scheduler's ring of lookups and holds
four (``RspLookups``). Only key checks alone overlap there. A translation is sent only when no
other lookup is out, and the lookups behind it wait for its answer, because with four translations
in flight ``lossy_random`` placed one WRITE with wrong data (see the known issues). READ and atomic
checks from the intake therefore overlap each other's key misses, while SEND and WRITE checks
overlap the lock stage's work but not each other's misses. A queue of entry numbers, written as each
request is accepted, tells which entry an answer belongs to. One entry is kept back from the walker
for the lock stage's own lookups, so the head can always make one.

The lock stage looks its head up by slot. When it reaches the key check it compares the entry's
QPN and lookup (key, VA, length, rights and PD) with the packet's QPN and the lookup that the locked
context gives. If they match, it takes the answer, or waits for it. If not, because the QP was rewound, the WQE index moved, the PD changed or the packet
is a middle or last packet that never had one, it drops the entry and makes its own lookup, which
uses the same table. An entry the packet never reached (a duplicate, a packet of a QP in ERR, an
RNR NAK) is dropped at the hand-off. A dropped entry whose answer is still out is freed when the
answer comes. For example, eight WRITE Only packets of eight QPs arrive back to back. The walker
asks for seven checks (the eighth entry is kept back), the port takes them into the unit one after
another, and the lock stage finds each answer in the table, or waits for it unlocked.

An early answer can be older than an invalidation. Two rules keep the outcome right. First, a
translation counts as handed out (``rsp_mtt_keep``) only when the lock stage takes it, in packet
order, so the invalidation engine's count of owed responder translations sees them used in the
order they were kept. Until then the table stands in for a lookup port. When the engine accepts an
invalidation (``mtt_rsp_inv_accept``, with the key index), the table notes which entries hold a
check of that key index (``rsp_mtt_active``) and tells the engine when the last of them has been
taken or dropped (``rsp_mtt_settle``). A check taken in the meantime joins the owed count, so a
packet whose early check beat a deregistration is placed before the deregistration is reported.
This is the same drain that covers the scheduler's lookups in flight, and it needs no change in
the engine's sequence. Second, a SEND with Invalidate must fail the later requests of its QP that
name the region, even when their checks were answered before the SEND was executed. When the
engine accepts one of our invalidations, every entry of the same QP and key index is marked stale,
and a stale check fails its packet with the access error of its kind: a remote access error NAK for
a WRITE, a local protection error for a SEND's receive buffer. Between the hand-off and the
acceptance, the pending-invalidation check of ``cps_rsp_inv`` below covers the same case.

The intake stores each descriptor in 230 bits. Only one extension header comes with a request, so
the RETH, the ImmDt or IETH, the DETH source QP and the fields of the receive CQE share bits, laid
out by opcode. A WRITE Only keeps a flag that its DMA length equals its payload instead of the
length, since that is all the decision uses it for, and the P_Key index of a CQE is taken from the
QP context, which is where the parser found it. An atomic's VA and R_Key are stored like a RETH,
but its two 64-bit operands go to one of four operand slots in flops beside the RAM. While all four
are taken the intake accepts no descriptor at all, so its ready depends on its own state alone.
That waits only on the lock stage, which takes the atomics in turn. For example, when the read
responder takes no request, twelve atomics of one QP fill the ACK stage, its queue and the four
slots, and the packets behind them wait on the link until the read responder takes requests again.

A UD packet with a GRH places the GRH too. The prefetch stage marks such a descriptor
(``grh_place``), and the lock stage checks and translates 40 bytes more than the payload. Placement
cuts the job into up to four pieces, one DMA write each: the GRH part in the first physical segment,
the GRH part in the second, then the payload in each segment. The GRH is read from byte 8 of the
packet's first receive-buffer word, which is the word before the payload's because a UD header with
a GRH is 68 or 72 bytes. For example, a receive buffer that starts 24 bytes before a page boundary
gets 24 GRH bytes in the first page, the other 16 at the start of the second, and the payload behind
them.

When a SEND takes a WQE from an armed SRQ, the decision stage also compares the WQEs left with the
SRQ's ``limit``. If fewer remain, the SRQ context is written back with the limit cleared, and once
that write is answered the SRQN goes to a two-entry queue toward the completion unit, which raises
``SRQ_LIMIT``. The lock stage never waits on that queue, because the completion unit can wait on
the command unit, which can wait on the QP lock that the lock stage holds, so an event that finds it
full is dropped and counted in ``EVENT_DROPS``.

ACKs are coalesced in the builder's ACK queue: a newer ACK for a QP replaces a queued one, but a
queued NAK or RNR NAK is never replaced. If the queue is full the ACK is dropped and counted, because
receive processing must never wait on the transmit path. The peer's timeout or a later ACK covers the
loss.

SEND with Invalidate
~~~~~~~~~~~~~~~~~~~~

A SEND with Invalidate must not make receive processing wait on the transmit path. The
invalidation engine runs one request at a time, and its DMA fence can wait for payload reads that
need landing space, which only the builder frees. So the lock stage never waits for the engine. At
the hand-off it queues the request in ``cps_rsp_inv``, which holds up to two invalidations, and
moves on. Placement writes the SEND's payload like any other, but its CQE does not go into the main
CQE queue (two entries), where it would hold every CQE behind it. ``cps_rsp_cqeq`` sets it aside in
a side queue of two entries, marked to wait for its answer. The answers come back in request order,
which is also the order of the marked CQEs, so the oldest one takes the oldest answer. A failed
invalidation turns that CQE into status 9 and posts the QP's error there.

CQEs of one QP must not pass each other, so every later CQE of the waiting QP goes into the side
queue too, behind it. ``cps_rsp_inv`` keeps the QPN of every CQE bound for the side queue, from the
lock stage's hand-off until the CQE leaves, and the lock stage looks its packet's QPN up there: a hit
marks the job's CQE for the side queue (``cqe_side``). A QP's CQE can still be in the main queue
when its SEND with Invalidate is set aside, so each CQE gets a 7-bit number at its push, and a side
CQE leaves only once it is older than the main queue's head. The main queue does not wait for the
side queue, except in the strict order below and at the number window (see the failed placement
writes). For example, QP A's SEND with Invalidate waits behind a deregistration, A's next SEND
is set aside behind it, and QP B's SENDs are completed in the meantime, their CQEs passing A's.

Placement must never wait for room in the side queue, or a translation that the engine owes could
never reach the DMA. So the lock stage hands off a SEND with Invalidate only while fewer than two
invalidations wait and the side queue has room, and a CQE of a QP found in the list only while the
side queue has room. A packet that finds no room is refused with no change to the context. On RC
that is an RNR NAK at its PSN, and the requester sends it again after its RNR wait. UC and UD
packets are dropped. Packets of other QPs are never refused for this.

The completion unit's receive flush counts the CQEs queued in the responder (main and side, so
the count has three bits) and then waits for that many to leave, which is right only if they leave
in push order. That matters when the flushed QP has a CQE set aside, so an epoch note that comes
while the list is not empty switches the queues to strict age order until it empties: the older
head goes first, even if it waits for an answer. The command unit sends the epoch note in the state
in which it hands the flush over, so the order is in force before the flush counts.

The translation unit only sees an invalidation once it accepts the request. Until then a later
packet of the same QP whose key (the translated key of a SEND or WRITE, or the R_Key of a READ or
atomic) has the same key index is treated as if its key check had failed on the invalidated key,
because the interface promises that such a request always fails. For example, a SEND with
Invalidate of key 0x4401 followed by a WRITE with R_Key 0x4401 on the same QP draws a remote access
error NAK for the WRITE even while the engine is still busy with a deregistration. The same WRITE
on another QP is placed if its key check comes first, as the interface allows.

READ and atomic requests
~~~~~~~~~~~~~~~~~~~~~~~~

READs and atomics go through the same lock stage. A new one first has its R_Key checked (below).
If the check passes, it moves the expected PSN past its response span, bumps the MSN, takes the
resource ring slot in ``resp_res_tail`` and counts itself in ``resp_res_used``. Past the QP's depth,
or as an atomic at a VA that is not a multiple of 8, it is an invalid request instead, and with a
failed check a remote access error. Neither moves the expected PSN or the MSN. A copy of it is
then new again and draws the same NAK with the same MSN. New and duplicate requests
leave the lock stage as jobs of the ACK stage, which looks up the path and hands them to ``cps_rdr``
on ``rsp_rdr_req``. Before it does, it waits until every placement job of the request's hold bucket
(below) handed off before it has issued its writes. The DMA then holds the READ's payload read until
those writes have their B responses (below), so a READ always sees the WRITEs of its QP before it.

We keep the responses of a QP in PSN order without an owed-ACK state. While ``resp_res_used`` is not
zero, the lock stage sends the QP's ACKs and NAKs the same way as a duplicate READ, as window
entries of ``cps_rdr`` with opcode Acknowledge and the AETH syndrome. The window sends them behind
the QP's earlier responses, and they go to the builder's read-response queue, so the ACK queue's
priority cannot move them ahead.

Every RC error NAK (invalid request, remote access error, remote operational error) takes this path,
pending responses or not, and the lock stage posts no QP-to-ERR request for it. The error is posted
when the NAK's retire note comes back, that is once the builder has taken the NAK, so the move to
ERR cannot drop the NAK or the responses before it. Posting it at once would let the epoch note of
the move to ERR mark a NAK still in the ACK queue stale. The ACK queue also drops a NAK that finds
it full, while the read-response queue has a ready. The retire note carries only the NAK code, so
the lock stage keeps the cause in the context (``err_cause``, see the QP context), and the retire
note takes it from there and clears it. For example, a SEND longer than its receive buffer writes
its CQE with status 1 at once, and its invalid request NAK then leaves through the window, and its
retire note posts cause 9 (local length error). A READ or atomic whose error the read responder
finds itself leaves ``err_cause`` at zero, and the NAK code gives the cause.

The lock stage checks a new READ's or atomic's R_Key through the same table as a WRITE's
(``cps_rsp_keychk``) before it counts the request, so a request that fails is never counted and no
answer of the QP needs its MSN corrected later. The check is a key check alone (``check`` in
``mtt_req_t``), which carries the upper length bits in ``len_high``, so a READ of any length is
checked in one lookup over its whole range. The translation unit answers it from the key entry and
the bounds, with no frame and no page-table read. An atomic is checked over its 8 bytes with the
remote atomic right. The check is normally asked for by the intake walker (see `Key checks`_), so
the lock stage finds its answer in the table and several READs of different keys overlap their
key misses. With the responder's transmit link held, 40 READs with 40 distinct R_Keys would
otherwise have waited for a key-entry read and one or two page-table reads each, one READ at a
time, and stalled the SENDs behind them. A failed check, or a pending invalidation of the
key by the QP's own SEND with Invalidate, turns the outcome into a remote access error with the
MSN held in the context, as for a WRITE. These checks never count as kept translations
(``rsp_mtt_keep``), because nothing is placed with them and the read responder translates every
packet again. For example, after MSN 2 a 3,000 B READ at PSN 4 whose R_Key does not exist draws
NAK 0x62 with MSN 2. A copy right behind it finds ``err_cause`` set and is dropped, and a copy that
comes after the retire note, before the QP is in ERR, fails its check again and draws the same
NAK.

The read responder still checks the R_Key of every packet and of every atomic, for the
translation and for the requests the lock stage does not check: duplicates, and invalidations
accepted between the two checks. A duplicate carries the current MSN, so its NAK needs no change.
A new request that fails in the read responder was counted, and stays counted, as the interface
specifies. Its NAK, every later answer and the context all carry the MSN with it, so no stage
corrects an MSN. The same holds for an atomic whose host read or write fails.

An invalid request or remote access error inside a SEND leaves ``place_kind`` at SEND and the
claimed WQE's index in ``qkey``, because the responder does not complete that WQE itself. The
flush of the move to ERR completes it, ahead of the posted WQEs. A length or protection error
completes the WQE with its own CQE and clears ``place_kind``.

A duplicate READ holds no resource, so ``resp_res_used`` can be zero while its responses wait. The
ACK stage therefore also asks ``cps_rdr`` whether it holds responses of the job's QP
(``rsp_rdr_busy_qpn`` and ``rdr_rsp_busy``), in the cycle the path lookup returns, and if so hands
the ACK or NAK over like the ones above. Only the ACK stage hands requests to ``cps_rdr``, so a QP
that is not busy at the lookup cannot become busy before the post. The query names no epoch,
because a rewind of the QP's own requester moves the epoch while the older responses still wait.
``cps_rdr`` folds a plain ACK into the QP's newest owed plain ACK where it can (below), so a stream
of WRITEs behind a long READ costs one window entry rather than one per ACK.

Retire notes (``rdr_rsp_retire``) wait in a 32-entry queue and go through the lock stage ahead of
packets. A note of a new request gives its resource back, and a note with a NAK code from 1 to 3
posts the error, with the cause left in ``err_cause`` or else the one of its NAK code (invalid
request, remote access or remote operational). Other notes of duplicates, and those of plain ACKs,
are dropped at the queue's input. The queue cannot fill, because each note belongs to a window entry that the lock
stage handed off, and notes are served first.

Atomics are counted in 16 hold buckets (``cps_rsp_hold``) chosen by the four nibbles of the QPN
XORed together. Each bucket has a running count of atomics opened and one of atomics done. A new
atomic bumps the opened count of its QP's bucket when the lock stage hands it off, and
``rdr_rsp_atomic_done`` bumps the done count when the read responder reports its write acknowledged.
Both counts are 17 bits wide, which covers every atomic that all QPs of one bucket can hold open
(4,096 QPs times 16 resources), so no atomic ever waits for room. A SEND or WRITE classified while
its bucket has atomics open is marked with the bucket and a target, the bucket's opened count at
that moment. Its placement job is held until the done count reaches the target.

The placement queue holds four jobs, and placement takes the oldest job that is not held and has
no older job of its own QP in the queue, so jobs of other QPs pass a held one. For example, QP 5
sends a fetch-and-add and then a SEND, and QP 9 sends a WRITE behind them. The SEND waits in the
queue for the fetch-and-add's write, while the WRITE of QP 9 is placed at once. A later packet of QP
5 waits behind the SEND even when it is not held itself. Every job carries its push number, so the
queue can tell which jobs are older. When all four entries hold jobs that cannot go, the lock stage
waits for room, as it does behind a slow placement.

The done count only identifies a bucket, not an atomic, so the target is exact only if no atomic of
the bucket counted after the SEND finishes before the SEND is placed. The ACK stage therefore hands a
READ or atomic to ``cps_rdr`` only once every older placement job of the same bucket has issued its
writes. For QP 5 this also keeps a later READ behind the WRITEs before it. A job of another bucket
does not wait, and neither does an ACK or NAK that goes through ``cps_rdr``, just as one sent
straight to the builder never waits for placement. Note that the READ or atomic waits at the head
of the ACK stage, so the jobs of other QPs behind it wait too. The receive flush of the completion
unit waits for the push number of the oldest job that placement has not finished, rather than for
a count of finished jobs, because jobs of different QPs can finish out of order.

The SEND must not wait for the QP's atomics that come after it. Such an atomic is counted when the
lock stage hands it off, but the ACK stage passes it to ``cps_rdr`` only once the SEND's placement
writes are issued, so the target leaves it out. For example, with a fetch-and-add, a SEND and a
compare-and-swap of one QP, the SEND waits for the fetch-and-add alone, and the compare-and-swap
leaves the ACK stage once the SEND is placed.

QPs whose folded QPNs agree share a bucket (QPs 0x12 and 0x21, for example). A SEND of one then
also waits for the other's atomics counted before it, and a READ or atomic of one waits for the
other's held jobs. Both waits end once those atomics are done.

Read and atomic responder
-------------------------

``cps_rdr`` answers RDMA READ and atomic requests. The responder keeps the expected PSN and the
per-QP count of responder resources, sorts each READ or atomic into new or duplicate, and hands it
over on ``rsp_rdr_req`` with everything the response headers need (path, P_Key index, remote QPN,
PD, MTU, MSN and the QP's epoch). A new request also names the slot of the QP's responder resource
ring that it takes (``resource_slot``, below ``RESP_RESOURCES``). ACKs and NAKs that must follow a
pending response come the same way with opcode Acknowledge. ``cps_rdr`` never drops a request for
lack of room. A new READ that finds the window full waits in its resource ring slot and is read
back later, and an ACK or a duplicate READ that finds it full is kept in its QP's header entry.
Anything else that cannot be sorted at once waits in the sort stage while the requests behind it go
to a ring in host memory, so none of them holds the request port.

The unit is split into the intake and deferred request ring (``cps_rdr_spill``), the sort stage
(``cps_rdr_sort``), the QP header table (``cps_rdr_hdr``),
the window and segmenter (``cps_rdr_win``), deferral (``cps_rdr_defer``), the resource ring
(``cps_rdr_ring``), atomic execution (``cps_rdr_atomic``), the replay cache (``cps_rdr_replay``),
the output stage (``cps_rdr_out``) and the arbiter of its host read and key check ports
(``cps_rdr_arb``). ``cps_rdr`` only connects them.

Responses carry the QP's epoch, and the builder's read-response and ACK queues hear only the
command unit's epoch notes. A requester rewind bumps the same epoch, but it leaves the responder's
queued work alone, while a move to ERR or RESET drops it. ``cps_rdr`` hears the command unit's
notes too, to retire the QP's header entry (below).

Ports
~~~~~

Every port but the notes is a valid/ready handshake with the types of ``cps_pkg``.

.. list-table::
   :header-rows: 1
   :widths: 34 12 54

   * - Port
     - Type
     - Use
   * - ``rsp_rdr_req``
     - ``rsp_rdr_req_t``
     - Requests from the responder
   * - ``rsp_rdr_busy_qpn``, ``rdr_rsp_busy``
     - QPN, 1 bit
     - Query without a handshake: the unit holds a request or response of that QP that the
       builder has not taken yet, from a header entry that no epoch note has retired
   * - ``dbc_epoch_note``
     - ``epoch_note_t``, pulse
     - The command unit's epoch notes
   * - ``rdr_mtt_req``, ``mtt_rdr_rsp``
     - ``mtt_req_t``, ``mtt_rsp_t``
     - Key checks of READ packets and atomics, answered in request order
   * - ``rdr_dma_pay_req``, ``dma_rdr_pay_ticket``
     - ``dma_pay_req_t``
     - Payload reads into the landing buffer, the ticket in the handshake cycle
   * - ``rdr_dma_rd_req``, ``dma_rd_rsp``
     - ``dma_rd_req_t``, ``dma_rd_rsp_t``
     - Atomic and ring reads, landing directly (no ready on the response)
   * - ``rdr_dma_wr_req``, ``rdr_dma_wr_beat``, ``dma_rdr_wr_done``
     - ``dma_wr_req_t``, ``dma_wr_beat_t``
     - Atomic results and ring slots, one beat each
   * - ``rdr_txb_rd``
     - ``tx_job_t``
     - Jobs to the builder's read-response queue
   * - ``rdr_rsp_retire``, ``rdr_rsp_atomic_done``, ``rdr_rsp_dup_drop``, ``rdr_rsp_dup_miss``
     - pulses
     - Notes to the responder (below)
   * - ``rdr_dbc_err``
     - ``qp_err_req_t``
     - QPs of lost deferred request ring entries, to ERR with cause 10 (the command unit's port 0)
   * - ``rdr_cqe_ring_err``
     - 16 bits
     - Ring indices of failed ring entry reads, raised as ``DEFER_READ_RING_ERROR``
   * - ``cfg_resp_ring_base``
     - 64 bits
     - Base of the resource rings
   * - ``cfg_defer_read_base``, ``cfg_defer_read_log_size``
     - 64 bits, 5 bits
     - Base and size of the deferred request ring

The unit registers the three settings and uses them a cycle later, so the ring address adders start
from flops. Software sets them up before the engine takes requests.

Intake
~~~~~~

A request passes a skid register, the deferred request ring's switch (``cps_rdr_spill``, below)
and one sort stage (``cps_rdr_sort``), which decides what it needs. The per-QP flags it needs (deferred READs, owed answer, foldable window entry) are taken
from the header table's match vector rather than its encoded index, and the window is told of a
duplicate READ's cut by a term of its own, which keeps both off the stage's ready path.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Request
     - Action
   * - READ, new or duplicate
     - Window entry, and for a new READ a pending slot in the resource ring. A new READ is deferred
       instead of taking a window entry when the window is full or its QP has a deferred READ
       (below), and a duplicate is owed in the QP's header entry in those cases. A duplicate also
       cuts the same QP's older READs when it enters the window.
   * - New atomic
     - Window entry, a pending replay cache entry, a pending ring slot and a place in the execution
       queue, all in one cycle. When the window is full or the QP has deferred READs, the window
       entry is owed in the QP's header entry instead (below).
   * - ACK or NAK
     - Window entry, or written over the QP's newest window entry if both are plain ACKs, or owed
       in the QP's header entry when the window is full or the QP has deferred READs (below).
   * - Duplicate atomic, replay entry done
     - Window entry that answers with the stored original value, or the stored NAK. The atomic is
       not executed again.
   * - Duplicate atomic, replay entry pending
     - Dropped (``rdr_rsp_dup_drop``), because the original's ACK will answer it.
   * - Duplicate atomic, no replay entry
     - The QP's whole ring is read. A done slot with its PSN answers it like a done replay entry, a
       pending slot drops it, and with no such slot it is dropped and reported on
       ``rdr_rsp_dup_miss``. The sort stage waits for the ring read.

Window and segmentation
~~~~~~~~~~~~~~~~~~~~~~~

The read-response window holds 32 entries in a 1R1W RAM. An entry is 182 bits (5.8 Kbit for the
window): the request's kind, PSN, MSN, VA, R_Key and length, with an atomic's replay index or an
ACK's syndrome in place of the R_Key. The fields that are the same for all requests of a QP (path,
P_Key index, remote QPN, PD, MTU, epoch, 267 bits) sit once in an 8-entry header table beside the
window, keyed by QPN. An entry counts every request that names it, from the sort stage until the
retire note of its last response is released, that is until the builder has taken that response. The
same match answers the busy query, together with the requests still ahead of the sort stage (below).
A requester rewind moves the QP's epoch, and the requests after it still join the entry, whose
responses keep the epoch of its first request. That epoch only matters against the command unit's
notes. Such a note with another epoch marks the QP's entry stale (one flop per entry), so the entry
no longer matches and a QP created again under the same number takes a new one. A request of a ninth
QP waits in the sort stage until an entry frees, and the requests behind it go to the deferred
request ring.

Entries leave the window in a different order from the one they came in, so a free entry is taken
from a 32-bit free mask (the lowest free index) and each entry is linked into the list of its QPN.
There are eight lists. A list keeps its QPN and the indices of its oldest and newest entries, and
every entry keeps the index of the next entry of its QPN. A new entry is appended to the list whose
QPN it carries, or starts a free list. Entries of a stale header entry and of the new one of the
same QPN share a list. A new QPN always finds a free list, because every list in use holds an entry,
every entry holds its header entry, and entries of two QPNs never share a header entry.

The segmenter has eight lanes, one per list. A lane loads the oldest entry of its list, holds the
progress of that entry (next PSN, remaining length and VA) and frees the entry when its last
packet leaves. Loads share the RAM's read port, one a cycle, and go round robin to the lanes that
wait for one. A load takes two cycles, as the single segmenter took before. One packet is cut per
cycle, from the current lane, and after every packet the next loaded lane in round robin order
becomes current. The responses of every QP with entries in the window therefore interleave packet
by packet, while the entries of one QP still leave one after another in arrival order, which keeps
each QP's READ responses, atomic ACKs, ACKs and NAKs in PSN order. The current lane stays current
while its packet is offered and not taken, because an offer to the translation port is never
withdrawn. A lane whose atomic still waits for its replay entry is passed over, so an atomic no
longer holds the responses of other QPs.

For example, QP 5 has a 1 MB READ at a 4 KB MTU (256 packets) in the window when QP 9 sends a 64 B
READ and then a fetch-and-add. The READ of QP 9 is appended to a new list, its lane loads it, and
the segmenter cuts QP 5's next packet, then QP 9's Only packet, then QP 5 again. QP 9's lane then
loads the atomic, which is passed over until its replay entry is done, and its atomic ACK leaves
between two packets of QP 5. If QP 5 sends a WRITE with AckReq meanwhile, its ACK is appended to
QP 5's list and leaves after the READ's last packet, as before.

In the top-level test ``long_read_beside_others`` (``make test``), a 1 MiB READ at a 4 KB MTU
streams while three other QPs run 64 B READs, SENDs and fetch-and-adds. Their CQEs were written at
most 4.6 µs (READ), 3.1 µs (SEND) and 6.8 µs (atomic) after their requests left, against the test's
bound of 7.3 µs and up to 83 µs with the single segmenter. The long READ took 87.5 µs.

The lanes cost 8 x 222 flops (the entry without its VA and length, the progress, the length of the
QP's MTU and the lane state), the lists 8 x 27, the next indices 32 x 5, the free mask 32 and the
pointers 13, 2,197 flops in all against 315 for the single segmenter and ring pointers before. The
output stage adds 17 (below). This was counted from the RTL, not from synthesis, and puts the unit's
flop arrays at about 24.8 Kbit. No RAM is added.

A lane takes its MTU from the header table when it loads an entry, through a read port of its own,
and the next VA and remaining length are summed for both packet lengths at once. The header table's
MTU stays out of the path from the current lane to the 64-bit VA adder.

Every packet but the last carries exactly the QP's MTU. Opcodes are First, Middle, Last or Only,
with an AETH on First, Last and Only that carries the request's MSN and an ACK with the invalid
credit count (syndrome ``0x1F``). PSNs wrap at 2^24 inside a response. A zero-length READ gets one Only packet
with no payload and no key check. The last PSN of a READ is its PSN plus ``(length - 1) >> log2(MTU)``,
a shift, so lengths up to 2^31 bytes need no divider.

Each packet with payload asks the translation unit to check its R_Key, remote read right and bounds,
for its own range, when it leaves the segmenter. Packets then wait in an 8-entry queue, in order,
for their answers. A packet that passes sends its two physical segments to the DMA as a payload
request, and its job goes to the builder's read-response queue in the same cycle with the ticket
the DMA returns. A packet that fails becomes a remote access NAK (code 2) at its own PSN with the
MSN of its request, and the rest of that response is dropped. Atomic execution shares the
translation port, and atomics win it unless a packet's request is already on offer. The queue
holds packets of several QPs, so the abort is kept per header entry (one flop each) and cleared by
the entry's last packet. The packets of two entries of one header entry never interleave, so one
flop is enough.

A READ packet with payload is cut only while the packets in the queue carry less than 2 KB of
payload (a 16-bit count). At a 4 KB MTU a long READ therefore keeps one packet in the queue, and an
answer of another QP cut after it waits for that packet and the landing buffer only, not for eight
4 KB packets. The lane whose packet is held this way is passed over like a waiting atomic. The
count only falls while no packet enters, so a packet whose key check is on offer keeps its room.
At a 256 B MTU the queue still fills, so a READ streams at one packet a cycle.

A payload request also waits while an atomic holds a word inside either of its segments, so a READ
never reads a word between an atomic's read and its write.

The translation port's ready does not depend on the bits of the answer. An answer is taken in the
cycle it appears only while no atomic holds a word and both the job queue and the payload port are
ready. Otherwise it is taken from its second cycle on, when a copy of it sits in flops and the lock
compare and the check's status are read from there. This relies on the translation unit keeping an
answer on offer until it is taken. A READ then streams at one packet a cycle as before, and an answer
costs one more cycle while an atomic holds a word. The payload request still goes to the DMA in the
cycle its answer is taken, which the invalidation drain relies on.

Duplicate READs
~~~~~~~~~~~~~~~

A duplicate READ carries its own RETH and PSN and is executed again from them like a new READ, so
it restarts at its PSN even when that PSN lies inside an earlier response. As it is written into
the window, every older READ entry of the same QP is compared against its PSN ``p``:

- an entry whose first PSN is at or after ``p`` is killed and sends nothing more,
- an entry whose range holds ``p`` has its last PSN set to ``p - 1``.

For example, a READ at PSN 100 of ten 256 B packets is on its fourth packet when a duplicate READ at
PSN 105 arrives. The old response ends with PSN 104, and the duplicate sends PSN 105 to 109 as First,
three Middles and Last. Packets already past the segmenter (up to the 8-entry queue and the job skid
register) still go out, and so does the packet whose key check is on offer at the translation port,
because an offer is never withdrawn. The requester ignores them as duplicates of its own restart.

A READ entry that has a NAK or an atomic answer of its QP behind it in the window is not cut. That
answer was owed after the READ's whole response, and a cut would send it after a partial one. For
example, a READ at PSN 27 of two packets is being segmented with a NAK at PSN 29 behind it, and a
duplicate READ at PSN 26 arrives. The READ at 27 still sends both packets, the NAK follows, and the
duplicate's response comes last. The window marks such a READ when it takes the answer, by clearing
the entry's READ flag, so no extra state is needed.

A plain ACK behind a READ does not keep it whole. The duplicate cuts the READ as above and kills
every plain ACK of the QP at or after its PSN, which then sends nothing and gives only its retire
note. The requester sends the acknowledged requests again after its restart, so they are answered
again, and the old responses no longer reach it after the restart and cost it a second rewind. For
example, with a 20-packet READ at PSN 30 and an ACK at PSN 50 behind it, a duplicate READ at PSN
38 ends the READ at PSN 37 and kills the ACK. A plain ACK folded into a window entry moves that
entry's PSN, so the kill compares against the newest ACK.

Atomics
~~~~~~~

Atomics are translated one at a time in arrival order, then each takes an entry of the 8-entry
physical address lock, reads its 8 bytes, computes compare-and-swap or fetch-and-add, and writes
the result. An atomic whose word is locked waits at the head of the queue, so atomics on one word
run in arrival order while up to eight others overlap. The lock entry is freed when the write is
acknowledged, and the replay cache entry is then marked done with the original value. A failed
translation marks it done with a remote access NAK, and a failed host read or write with a remote
operational NAK. The window entry of the atomic waits in its lane until its replay entry is done
and its done slot is written (below), then sends the atomic ACK with the original value in the
AtomicAckETH.

The replay cache has 16 entries keyed by QPN and PSN. An entry is reused only when it is done, its
ACK has left the window and its done slot is written in the ring, so a pending entry is never
evicted and an evicted one can still be found in the ring.

Resource ring
~~~~~~~~~~~~~

Each QP has ``RESP_RESOURCES`` (1 to 16) slots of 32 B at ``resp_ring_base + (QPN x
RESP_RESOURCES + slot) x 32``, laid out as the interface specification gives. A new READ or atomic
is written to its slot as pending when it is
accepted. An atomic's slot is written again, as done with its original value or NAK code, once its
data write and its first slot write are both acknowledged, and its atomic ACK waits for that second
write. The responder hands a slot out again only after the retire note of the request that held
it, so a slot is final before it is reused.

A READ's slot stays pending, and a deferred READ is read back from it. Slot writes use cookies with
bit 11 set, which also sets them apart from the atomics' own reads and writes on the shared ports.

Deferred READs
~~~~~~~~~~~~~~

A new READ goes into the window only when the window has room and no earlier READ of its QP is
deferred. Otherwise ``cps_rdr_defer`` defers it. Its slot write goes out as usual, and the READ is
counted against its QP's header table entry, which it keeps taken like a window entry would. Header
entries with deferred READs wait in an 8-entry queue in the order of their first deferral. The
refill takes the entry at the head and reads its deferred slots back one by one, oldest first, until
none is left. Each slot read is 32 B, reserves a window entry when it is issued, and up to four are
in flight. Reads on different AXI IDs can pass each other, so each read carries one of four buffer
indices in its cookie, lands its slot there, and the slots are handed on in issue order. The slot
gives the READ's PSN, MSN, VA, R_Key and length, and the header entry gives the rest, so the window
entry is the one the READ would have had. A slot handed on is written to the window in the next
cycle, and the sort stage sees no room in that cycle or while reserved entries fill the
window.

A slot is read only after its own write has been taken by the write port, because the DMA orders a
read behind the writes it already holds and no others. Each header entry keeps the sequence number
of its last slot write for this, and the ring reports every pending-slot write it posts.

An ACK, NAK or new atomic's answer owed behind a deferred READ is kept in the QP's header entry
(one per QP) together with the number of deferred READs still to be read ahead of it. One of a QP
without deferred READs that finds the window full is kept the same way, with no READ ahead of it.
A new atomic is executed at once either way, and only its answer waits. The refill sends the owed
answer to the window once those READs are there and no slot read is in flight, so it lands right
behind them, and READs deferred after it follow it. An owed atomic's ring slot lies between the
slots of the deferred READs before and after it, so the refill steps over that slot as the answer
goes. A duplicate atomic of a QP with deferred READs waits in the sort stage until the last of
them is in the window. This keeps the QP's responses in PSN order and every owed answer behind the responses
it follows.

A duplicate READ has no ring slot, so it is owed the same way, with its VA, R_Key and length kept
in the header entry (128 bits more per entry). When it goes to the window it cuts the QP's older
READs at its PSN, as one from the sort stage does. Every READ of the QP deferred before it is in the
window by then, so the cut sees all of them. For example, a QP's 40-packet READ is at the window
head when the link stalls and other QPs fill the window. The requester times out and resends from
packet 20. The duplicate is owed and intake goes on. Once entries free, it enters the window, the
old READ stops after the packets already cut, and the duplicate sends from packet 20.

For example, four QPs post 16 READs each while the builder is stalled, with a WRITE that asks for
an ACK before the last READ of each. The first 32 READs fill the window, and the remaining READs and
the four ACKs are taken at once and deferred. As the builder frees window entries, the refill reads
back the deferred READs of the first QP that deferred, then sends its ACK and its last READ, and goes
on to the next QP.

Owed ACKs are folded. A plain ACK (syndrome ``0x1F``) kept in the header entry is replaced by the
QP's next ACK, NAK or new atomic, which takes over its count of READs ahead as the number of
deferred READs not yet read, so it still lands behind every READ deferred before it. Dropping the
older ACK is safe even with READs deferred between the two, because every READ response and atomic
ACK acknowledges all requests before it. In the window, a plain ACK is written over the QP's newest
entry when that entry is a plain ACK that the segmenter has not loaded. A NAK, atomic answer or
duplicate READ is never replaced, so the next NAK, atomic answer or duplicate READ of a QP that
has one owed waits in the sort stage until it is in the window. A plain ACK is kept as a second
owed answer instead (below).

For example, a QP has a 1 MB READ being segmented and three WRITEs with AckReq arrive behind it.
The first ACK takes a window entry, and the next two are written over it, so one ACK with the last
PSN and MSN follows the READ's last response.

A plain ACK that comes while the QP's owed answer is a NAK, an atomic answer or a duplicate READ is
kept as a second owed answer of the header entry, with its own count of deferred READs ahead of it.
A later plain ACK of the QP replaces it (the later PSN and MSN win). When the first answer goes to
the window, the second takes its place with its count, so it still lands behind every READ that
came before it. This costs 62 flops per entry (PSN, MSN, syndrome, count and a valid bit).

Deferred request ring
~~~~~~~~~~~~~~~~~~~~~

The header table, the owed answers and the window are bounded, so some requests cannot be sorted
on chip at once: a request of a ninth QP while all eight header entries are taken, a duplicate
atomic that finds the window full or its QP with deferred READs, a second NAK, atomic answer or
duplicate READ owed behind the same deferred READs, and a new atomic that finds the replay cache
full. Such a request waits in the sort stage, which is inside ``cps_rdr``. The intake in front of
the sort stage (``cps_rdr_spill``) does not wait for it. Once the sort stage has refused for 8
cycles, the intake writes every request it takes, in arrival order, to the deferred request ring in
host memory, and the sort stage is fed from the ring until the ring is empty again. Only then do
requests go straight to the sort stage again. The intake therefore waits only for the write port
and for a full ring, whose size software sets.

What lives where:

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Place
     - Contents
   * - Host memory, deferred request ring
     - Whole requests as the responder handed them over, 128 B each, in arrival order. Sized by
       ``DEFER_READ_LOG_SIZE``.
   * - Host memory, resource rings
     - Every new READ's and atomic's slot, as before. Deferred READs are read back from them.
   * - On chip, intake
     - The skid register, the write and read pointers of the ring, a landing RAM of four entries
       for ring reads in flight, 16 counts of ring requests by the low four QPN bits for the busy
       query, and the state of the 32 ring writes in flight and of the new atomics in the ring
       (below).
   * - On chip, sort and later
     - The header table, the deferral counts and owed answers, the window, replay cache and
       atomic lock, unchanged.

Each stage waits only for the one after it or for host memory. The ring writer waits for the write
port, which it shares with slot and atomic writes. A ring entry is read only after both its beats
have been taken by the write port, because the DMA orders a read behind the writes it already holds.
Reads are issued while the landing rows have a free entry, up to four in flight, and landed entries
go to the sort stage in ring order. Each read has a tag and AXI ID of its own, so the host may
answer them in any order and may interleave their beats. The read therefore names its landing entry
(the low two bits of its ring pointer) in the low bits of its cookie, every beat is written to the
row that its cookie and ``last`` give, and a landed bit per entry, set by the last beat, lets the
hand-out stage take the entry at the ring's head. For example, with entries 3, 4 and 5 in flight,
the beats of 5 can land first. Entry 5 then waits in its own rows until 3 and 4 have been handed on.
The sort stage waits for the header table, the owed answers, the window and the replay cache, all of
which the builder and host memory free. None of them waits for the intake, so the wait in the sort
stage always ends.

Order is kept because the sort stage sees every request in arrival order, as it did before the
ring: a request goes to the ring exactly while an earlier one is in the ring or still waiting to
be sorted, and the ring is read in order. The busy query also answers for requests in the ring.
Its count is kept per QPN bucket, so a QP that shares a bucket with one in the ring is reported busy
too. Its ACKs then go through the window, behind the ring's requests, which costs latency but never
order.

For example, eight QPs each have a 32 KB READ whose responses wait behind a held link, so they hold
all eight header entries. A ninth QP sends four READs. The first waits in the sort stage for a
header entry, the next two fill the sort stage's skid register, and after 8 cycles the intake
writes the fourth to the ring. A tenth QP's SENDs never reach the read responder, and the
responder's ACK stage and lock stage go on, so all its SENDs are received and acknowledged while
the link is held. When the link is released and the first QP's responses have been taken, its
header entry frees, the ninth QP's READs are sorted, and the one in the ring is read back and
follows them.

For example, a QP has seven 64 KB READs deferred behind a full window and then sends a duplicate
of an atomic whose answer is owed. The duplicate waits in the sort stage until the last of the
deferred READs is in the window, because its answer must follow them. Requests of other QPs behind
it go to the ring, and the responder's intake, ACK stage and lock stage go on. Once the READs are
back in the window, the duplicate is answered from the replay cache, and the ring's requests are
sorted in their order. If a second duplicate of the same atomic arrives meanwhile, it is in the
ring behind the first and is answered the same way.

The ring's intake costs about 650 flops (pointers, the two host addresses, the upper part of the
landed entry and the bucket counts) and 8 x 512 bits of landing rows in flops, and the second owed
ACKs 496 flops, so the unit's flop arrays grow from 17.8 to about 22.9 Kbit. With eight entries in
flight the landing rows took 17.2 Kbit of register-file macros (``make synth``), which put the
engine's SRAM over its budget, so they were halved and moved into flops.

The architecture's deferred read ring holds 4 B QPNs and leaves the requests in their resource ring
slots. ACKs, NAKs and duplicates have no slot, and a ninth QP's header has no place on chip, so we
write whole requests instead. The host memory this needs is given in the interface specification.

Failed ring accesses
~~~~~~~~~~~~~~~~~~~~

The host can fail the write of an entry, and then still hold whatever was there before, an older
entry of the same QP and epoch included, so nothing read back can tell a stale entry from a good one.
We therefore keep the outcome of every write on chip and hand an entry on only after its own write
is answered. Each ring write carries a tag in its cookie (bits 4:0, the low bits of its ring
pointer), and each of the 32 tags has a pending bit, a failed bit and a post bit. The DMA holds 32
plain writes of all clients, so a tag is nearly always free again when the writer comes round to
it, unless a failed entry still holds it. The head entry waits in the hand-out stage while its tag
is pending, and it owns its tag while it is one of the last 32 entries written, because a tag is
reused only after its write is answered and any failure dropped. A failed write sets its tag's post bit, and a post stage reads the QPN kept for the
tag (a 32 x 16 bit RAM written with every write) and sends the QP to the command unit with cause 10,
lowest tag first. When the entry comes up for hand-out it is dropped unread, which frees the tag.

A failed read is seen in the landing rows, where the error flag of the entry's last beat is kept
with the entry, because the DMA flags every beat from the failing one on. The hand-out stage drops
it, offers ``DEFER_READ_RING_ERROR`` with the ring index to the completion unit, and once that is
taken, for a new atomic, offers the QP's error request. The order puts the event entry ahead of the
QP's ``QP_FATAL``. The hand-out stage waits for both handshakes, so failures that come close
together are reported one after the other, in ring order, and none is lost. An entry whose write
failed raises no event, whatever its read returned.

Only new atomics need their QP named after a failed read, because a lost atomic has no slot and its
duplicate would otherwise be dropped for good while the QP stays in RTS. The writer keeps the ring
pointer and QPN of every new atomic in the ring in an 8-entry FIFO, and a ninth new atomic waits at
intake until the oldest has been handed on. A lost READ, ACK or duplicate comes again from the
requester, as the interface specification explains. A lost new READ still holds its responder
resource, which is listed in ``known_issues.rst``.

A dropped entry's QPN is not known, so its bucket count for the busy query cannot be decremented.
After a drop every QP is reported busy until the ring is empty, and then every count starts again
from zero. That costs the latency of the ring for ACKs of other QPs for a while, and never order.

This adds 96 flops of tag bits, the 512-bit QPN RAM (in flops at this size), 264 flops of atomic
records, the 4 landing error bits, the 4 landed bits and about 30 flops of control to the unit.

For example, the ring writes of entries 40 and 41 fail. Their QPs are posted to the command unit
from tags 8 and 9 as their B responses arrive. When entry 40 reaches the hand-out stage it is
dropped without being used, tag 8 is free again, and entry 41 follows. If the read of entry 42
then fails and it held a new compare-and-swap of QP 7, the completion unit takes the event with
index 42 first and the command unit QP 7 after it, and entry 43 is handed on.

Notes to the responder
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Port
     - Meaning
   * - ``rdr_rsp_retire``
     - The builder has taken the last job of a request from its read-response queue, or the
       request sent nothing more. The note waits in an 8-entry queue until the builder's pop
       count (``txb_rdr_rd_pop``) reaches the job, because a response still in that queue could
       be overtaken by an ACK that the responder sends to the ACK queue once the resource is back.
       It carries the QPN, the request's PSN, the duplicate flag and any NAK code. For a new request
       the responder gives back the resource, and after a NAK code from 1 to 3 it moves the QP to
       ERR.
   * - ``rdr_rsp_atomic_done``
     - An atomic's write is acknowledged. The note leaves from a flop, a cycle after the write
       response. The responder releases that QP's later SENDs and WRITEs once none of its
       atomics is open.
   * - ``rdr_rsp_dup_drop``, ``rdr_rsp_dup_miss``
     - One pulse per dropped duplicate atomic. The top level counts both in ``DUP_DROPS``.

Atomic reads and ring reads use the direct-landing client ``DmaClientRdr``, atomics with the lock
entry as cookie and ring reads with bit 11 set. All writes go through one plain write port, which
is held by one write until both its request and its beat are taken.

Not built yet
~~~~~~~~~~~~~

- A request that waits in the sort stage holds every later request of every QP behind it, in
  the ring. The ring is read at up to four entries per host round trip, so a long wait can leave
  the ring to drain slower than requests arrive for a while.
- A full deferred request ring makes the intake wait. Software sizes it.
- A new READ lost to a failed ring read keeps its responder resource, because its QP is not known.
- The refill serves one QP at a time, so a QP that keeps deferring READs delays the QPs queued
  behind it.
- Two writes to one slot (a done write, then the next request's pending write) rely on the DMA
  keeping same-address plain writes in issue order.
- An atomic in its lane waits for its execution and holds the later responses of its own QP for
  about two host round trips. Other QPs' responses pass it.

Unit testbench
~~~~~~~~~~~~~~

``dv/unit/rdr`` drives the request port as the responder would, with at most ``RESP_RESOURCES`` new
requests of a QP outstanding, and models translation (scattered 4 KB pages, keys with PD, rights and
bounds), the payload port with its tickets, host reads and writes, and the builder, each with its
own random backpressure. The host model answers the reads of deferred request ring entries in a
random order among themselves and interleaves their beats, as the DMA may deliver reads of different
AXI IDs, and answers every other read in request order. Its reference (``rdr_ref.py``) gives the
packets every request is owed. A READ cut by a later duplicate is owed only its packets before the
duplicate's PSN and may send more, and a plain ACK at or after the duplicate's PSN may be dropped,
with or without its retire note. Every test also checks the last request in each ring slot against
the layout above. The bound checker ``cps_rdr_chk`` runs in every test. The tests run at
``RESP_RESOURCES`` 16 and 1, and at 1 the tests that need several READs of one QP outstanding are
skipped. A plain ACK is owed unless the QP's next ACK, NAK or atomic answer follows it, because that
one may replace it. The reference expects only each QP's own order, so a deferred READ may leave
after later READs of other QPs. The host model asserts that no slot or ring entry is read back while
its write is still waiting for its data beats, and a host that holds its reads still answers ring
reads.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - ``read_segmentation``
     - READs of 0, 1, MTU - 1, MTU, MTU + 1, 2, 3 and 5 MTUs at every MTU, two QPs per MTU, one of
       them across the PSN wrap. Opcodes, PSNs, AETH, MSN, payload and retire notes.
   * - ``packet_rate``
     - With no backpressure and translation answers 2 to 6 cycles after their requests, the first
       job of a READ leaves 9 cycles after the request is taken, and 64 packets of 256 B leave in 67
       cycles (measured).
   * - ``bad_key_read``
     - A READ without the remote read right and one with an unknown key get a remote access NAK.
   * - ``bad_key_read_copy``
     - After the NAK of a new READ whose key fails in the read responder, a copy of the READ and
       an ACK leave with the MSNs they came with.
   * - ``failed_reads_in_turn``
     - New READs of two QPs fail their key checks in turn, and a copy of the first follows. Every
       NAK carries the MSN its READ counted.
   * - ``request_after_failed_read``
     - A READ of the QP counted after a failed one and its retire note keeps its MSN.
   * - ``duplicate_read_mid_response``
     - A duplicate at packet 20 of a 40-packet READ across the wrap cuts it short and kills the
       next READ of the QP. Both are sent again.
   * - ``interleave_with_duplicate``
     - Two QPs' 40-packet READs, released together, interleave (at least 20 changes of QP), and
       an atomic of a third QP leaves before the second READ ends. A duplicate at packet 20 of the
       first QP's READ cuts that READ and kills its next READ, while the other QP's READ is sent
       whole, once and in PSN order.
   * - ``duplicate_read_behind_ack``
     - A duplicate READ arrives while an older 20-packet READ of its QP is being segmented with a
       plain ACK behind it. The older READ is cut and the ACK is not sent. With a NAK behind the
       READ instead, the READ is not cut and its last packet leaves before the NAK.
   * - ``duplicate_read_window_full``
     - With the builder stalled and the window full, a duplicate at packet 20 of a 40-packet READ
       and a new READ of its QP are taken within 40 cycles. Once the builder runs, the duplicate
       cuts the old READ and the new READ follows it.
   * - ``atomics``
     - Compare-and-swap and fetch-and-add on four QPs, and one with a bad key.
       Returned values and final memory against sequential execution.
   * - ``address_lock``
     - 24 fetch-and-adds of six QPs, 16 of them on one word. No two atomics hold a word at once,
       at least one waits on the lock, and the final sum is right. Then nine atomics on different
       words against a host that holds every read: eight hold the lock and the ninth waits.
   * - ``atomic_host_error``
     - A failed host read gives a remote operational NAK (code 3) and no write.
   * - ``read_waits_on_lock``
     - A READ packet over a held word leaves only after the atomic's write and carries the new
       value.
   * - ``duplicate_failed_atomic``
     - Copies of an atomic with a bad key and of one whose host read fails. A copy close behind
       its original is dropped, and later copies, from the replay cache and from the ring, carry
       the original NAK and the MSN the atomic counted.
   * - ``duplicate_atomic``
     - A duplicate of a pending atomic is dropped, and one of a done atomic is answered with the
       same value without a second write. After 16 atomics of another QP it is answered from the
       ring, and once the QP's ring has moved past its slot it is dropped and reported.
   * - ``mixed_traffic``
     - 150 READs and atomics on eight QPs with every port held back half the time.
   * - ``window_full``
     - Four QPs post ``RESP_RESOURCES`` READs each, with an owed ACK before the last READ of each,
       while the builder is stalled. At 16 resources every request and ACK is taken before the
       builder takes a job, and no slot is read back while the window is full. Then atomics and
       READs of five QPs follow the deferred READs.
   * - ``busy_query``
     - A duplicate READ's QP is busy from intake until the builder has taken its last response,
       while another QP and the same QPN with another epoch are not.
   * - ``ack_fold``
     - Behind a long READ with the builder stalled, plain ACKs fold into the QP's newest plain
       ACK, a NAK is not replaced, and an ACK behind a later READ takes its own entry (three folds).
   * - ``ack_window_full``
     - With the window full, two ACKs and an atomic of a QP without deferred READs are taken within
       60 cycles. The second ACK replaces the first and the atomic the second, and the atomic
       executes once. Skipped below 11 resources.
   * - ``deferred_random``
     - 300 READs, owed ACKs, duplicate READs that restart inside a response, and atomics of eight
       QPs while the builder stalls in bursts of 100 to 600 cycles, so the window fills and drains many
       times. At least one slot is read back. Skipped at ``RESP_RESOURCES`` 1, where eight QPs
       cannot fill the window.
   * - ``ninth_qp``
     - With eight QPs holding the header entries behind the stalled builder, four READs of a ninth
       QP and READs of six more QPs are taken within 300 cycles, some through the ring. Every
       ring entry written is read back once.
   * - ``ring_small``
     - The same with a ring of two entries, which fills (intake waits) and wraps.
   * - ``ring_write_error``
     - Behind a ninth QP's READ, the ring writes of two entries in a row fail, each holding the
       second READ of its QP, and the host model puts the QP's first entry (same QP and epoch) at
       those addresses. Each QP gets one error request with cause 10, neither READ is answered, no
       older entry is answered again, and no event is raised. Skipped at ``RESP_RESOURCES`` 1.
   * - ``ring_read_error``
     - The ring reads of two entries in a row fail, a new READ and a new fetch-and-add. Two events
       come with their ring indices in ring order, then one error request for the atomic's QP,
       neither request is answered, the atomic's word is unchanged, and the entries around them
       are answered.
   * - ``duplicate_atomic_waits``
     - A duplicate of a done atomic that finds the window full, and one of a QP with deferred
       READs, and the requests behind them, are taken within 300 cycles. Both are answered from
       the replay cache after their QP's earlier responses and executed once. Skipped below 11
       resources.
   * - ``second_owed``
     - Behind deferred READs of a QP, a NAK, a second NAK, an atomic and a duplicate READ, and
       READs of six more QPs, are taken within 300 cycles and answered in PSN order. Skipped below
       11 resources.
   * - ``ack_behind_owed_duplicate``
     - Three plain ACKs behind a duplicate READ owed with the window full are taken within 40
       cycles without the ring, two are merged, and the last follows the duplicate's last
       response. Skipped below 11 resources.
   * - ``reset_mid_traffic``
     - Reset during a 2^31-byte READ and an atomic. Nothing moves in reset, and a READ and an atomic
       offered in the first cycle after it are answered.

Requester completion and recovery
---------------------------------

An ACK retires outstanding WQEs in send-queue order up to its PSN, and each signaled WQE gets a CQE.
The scheduler does the bookkeeping of its WQE store and hands the retired WQEs back to this unit in
order, one record per WQE. The rules that decide what each ACK, NAK, RNR NAK and timeout does are
in the interface specification. Here we describe how ``cps_rqc`` carries them out.

The unit is a pipeline of five parts, and the shared stage is cut into three modules:

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - Part
     - Module
     - Job
   * - Intake
     - ``cps_rqc_intake``
     - Takes responses, scheduler completions and timer checks round robin, decodes the AETH,
       looks up the RNR delay, and hands the event to an idle lane whose QP differs.
   * - Lanes (two)
     - ``cps_rqc_lane``
     - Each locks its QP through its own context client, waits for the shared stage, writes the
       context back with the unlock and asks to post. It keeps the lock for the next event of its
       QP, and waits with it for the write answers of a READ or atomic before its last retirement.
   * - Decision and retirement
     - ``cps_rqc_exec``
     - Shared by the lanes. Reads the QP's next PSN from the scheduler and registers it, sends the
       retire requests and turns the records into CQEs. Translates and places READ responses and
       atomic ACKs, and writes the atomic's original value.
   * - Decision
     - ``cps_rqc_decide``
     - Works out the outcome of the event in one cycle from the locked banks (range check, retry
       counts, rewind, RNR wait, timer check, scheduler completion).
   * - Stop
     - ``cps_rqc_stop``
     - Works out what the first walk's stop means: an implicit NAK, taken once per gap, an error
       NAK that fails the READ it lies inside, or a READ response or atomic ACK that goes on to
       placement, and the timer of an ACK or NAK.
   * - Post
     - ``cps_rqc``
     - Posts the error request to the command unit after the unlock, frees the receive buffer slot
       and pulses the counters, one lane per cycle. Counts the open host writes and keeps the
       failed ones.
   * - Timer wheel
     - ``cps_rqc_wheel``
     - Tick divider, 32 buckets over the active entries, and the due set that feeds the intake.

We need two lanes because a context client has one request outstanding and holds at most one line.
A lock that hits takes about seven cycles and a write-back with unlock about three, so one client
alone would spend about 19 cycles per ACK including the decision and the retire round trip. With two
lanes the lock and write-back of one QP overlap the retirement of another. A lane offers its lock
in the cycle it takes the event and asks to post with the write-back's response, which saves two
cycles a lane. The budget is 13 cycles per ACK (25 Mpps of 64 B SENDs, each acknowledged). With the
context cache's hit timing the unit tests measure 9.5 cycles per ACK for 64 QPs with one WQE each
(``ack_rate``) and 12.7 cycles per ACK with a UC completion beside every other ACK (``mixed_rate``),
both run by ``make test``. The decision stage itself is busy for
about 7 cycles of each ACK, most of it the scheduler's record latency, which bounds the rate with
more lanes. The second lane is the context cache's eighth port.

Events of one QP never occupy both lanes, because the intake holds an event while a lane still
works on its QP. So a QP's events are decided in arrival order, and its CQEs leave in send-queue
order. Events of different QPs may finish in either order.

A responder that was held back sends its ACKs and NAKs of one QP back to back, and each of them
would cost a write-back, an unlock and a new lock (about 19 cycles in all) before the next could
start. So when a lane finishes an event without an error to post, it lingers for one cycle with the
lock held. If the intake then holds the next event of the same QP and the CQE queue has room for
it, the lane posts the finished event's buffer free and counts and takes the next event in the
same cycle, without a write-back. The banks written by the events of such a chain are written back
once, with the unlock of the last one. An event with an error to post ends the chain, because the
command unit locks the QP to act on the error. Other clients wait for the line meanwhile, so a chain
ends after eight events, and READ responses and atomic ACKs, which can wait for translation misses
and write answers, neither chain nor are chained. Chained atomic ACKs once kept the lock long enough
for the responder's context request on the same line to pass its 2,000-cycle progress assertion in
``atomics_every_mtu``. A chained event costs about 9 cycles, which the unit test
``nak_behind_acks`` checks with three ACKs and a NAK that take a single lock. ``chains_end`` checks
that ten ACKs take two locks and two atomic ACKs of one QP take two.

Send CQEs after the unlock
~~~~~~~~~~~~~~~~~~~~~~~~~~

The decision stage turns records into CQEs while the lane holds the QP's lock, but it never waits
for the completion unit there. Each CQE goes into a 16-entry queue (``RqcCqeSlots``) that feeds the
completion unit on its own, after the unlock. The queue cannot fill under a lock either, because
the intake hands an event to a lane only while the queue has room for the most CQEs one event can
give (``SentWqeLimit``, 8) beside what the other lane has reserved. A lane reserves 8 slots when it
takes an event, gives one back with each CQE it queues and drops the rest at the end of its
decision. So when the completion unit stops, the lanes finish their events and unlock, and the
next event waits at the intake with no lock held. Two events' worth of slots keep both lanes busy
at the full ACK rate. The room flag is registered from the next count and reservations, so the
dispatch and the lock it offers still start from flops. The unit test ``cqe_port_held`` holds the
CQE port and checks that every lock is released within 60 cycles and that a third event of eight
CQEs is not started, and ``ack_rate`` and ``mixed_rate`` still measure 9.5 and 12.7 cycles per ACK.
The queue keeps 87 bits of each CQE, 1.4 Kbit of flops in all, counted from the RTL (synthesis was
not run again).

Send CQEs stay in SQ order within a QP, because the queue keeps the order of the decisions. The
completion unit keeps flush-error CQEs and the ``QP_FATAL`` and ``SQ_DRAINED`` events behind the
send CQEs that requester completion held when the note or event came up (see `Flush`_).

Recovery latency
~~~~~~~~~~~~~~~~

The requirement gives 64 cycles from a sequence-error NAK's last beat to the payload read of the
retransmission. Our share, from the NAK descriptor's acceptance to the rewind offered to the
scheduler on an idle unit, is 12 cycles (unit test ``nak_latency``):

.. list-table::
   :header-rows: 1
   :widths: 60 20

   * - Stage
     - Cycles
   * - Intake register, then dispatch with the lock offered
     - 1
   * - QP lock, a context hit
     - 7
   * - Grant of the decision stage, the next-PSN lookup and its register
     - 3
   * - Decision, retire request and epoch note registered
     - 1

If the other lane holds the decision stage, the NAK waits for it, which adds at most one retirement
(about 7 cycles for one WQE). A context miss adds a host read, as it does everywhere. The scheduler's
rewind and the payload read issue follow on its side.

A NAK usually comes right behind ACKs of its own QP, because the responder sends what it queued
while its link was held. The NAK then follows them in the lane that holds the QP's lock and needs no
lock of its own. In ``nak_held_in_queue`` three ACKs and the NAK reach the unit 8 cycles apart, and
probes printed from the simulation (not kept in the repository) gave these cycles from the NAK's
offer on the receive parser's port to the rewind offered to the scheduler:

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - Stage
     - Chained
     - Before
   * - Into the intake register, behind the event ahead of it
     - 2
     - 15
   * - Wait for the lane to finish the QP's event ahead (an ACK of one WQE)
     - 8
     - 19
   * - Hand-over to the lane, or QP lock on a context hit
     - 1
     - 7
   * - Grant of the decision stage, the next-PSN lookup and its register
     - 2
     - 2
   * - Decision, retire request and epoch note registered
     - 1
     - 1
   * - Total
     - 14
     - 44

The retransmission's payload read followed 18 cycles after the rewind in both runs, and the
retransmission left 429 cycles after the NAK's last beat reached the receive port, against 459
before. The wait for the event ahead is the part that varies, from 0 on a QP with nothing queued to
one event's decision and records (about 9 cycles for an ACK that retires one WQE). The unit test
``nak_behind_acks`` allows at most 14 cycles from the NAK's acceptance, with three ACKs ahead, and
measures 11 (30 before).

Timer wheel
~~~~~~~~~~~

The wheel has 32 buckets, each a bitmap over the ``CTX_ENTRIES / 4`` active entries, so the timer
costs no storage per QP. Beside it each entry keeps its QPN (learnt from the send notes, so an expiry
can be locked without a lookup) and an exact bit. A send note or a restart clears the entry from
every bucket and sets it in the bucket of its expiry when that is at most 31 ticks ahead. The
position is then exact, and when the bucket comes up the expiry is simply the bucket's tick. A
longer timeout goes 31 ticks ahead instead. When that bucket comes up, the lane finds the expiry not
reached, writes it into the context's ``expiry_tick`` and moves the entry to the bucket of the
expiry, or 31 ticks ahead again, now marked not exact. Later checks read the expiry from the context,
so a stale bucket bit is checked and ignored. A QP that keeps sending keeps moving its bit ahead,
so a long timeout costs no lock at all until 31 ticks pass without a send.

Ticks are 33 bits wide, so the longest timeout (code 31, 2^31 ticks) and the longest RNR delay
(160,000 ticks) stay inside half the counter's range. The wheel itself stores no tick per entry,
so only the tick counter, the events and the scheduler's wake ticks grew. The context has room for
27 bits of ``expiry_tick``. Timeouts up to code 24 and every RNR wake keep the low 26 bits of
their tick, which the decision compares against the low bits of the current tick. Codes 25 to 31
keep tick bits 32:7 rounded up, a step of 128 ticks that is negligible next to 2^25 ticks. A
compare in this form is a 26-bit subtraction, so it costs less than the full tick, and only the
park and the rehome rebuild a full tick from it.

A bucket is scanned ``RECOVERY_LEAD`` cycles before its tick begins. Its bits move to a due set, and
the lowest due entry goes to the intake as a timer check. A send note, restart or stop of the entry
clears its due bit. The tick divider counts ``TIMER_TICK`` cycles and drives ``rqc_sch_tick`` for
the scheduler's RNR wake compare. Its two phase limits (the tick's last cycle and the scan's) are
worked out from the timer registers and registered, because the scan they decide reaches every
bucket bit, and in the whole-engine synthesis the subtraction in front of that fan-out missed the
clock by 135.8 ps. A write to ``TIMER_TICK`` or ``RECOVERY_LEAD`` therefore takes effect a cycle
later.

Once a check has left for the intake it can no longer be pulled back, so each entry also has a
withdrawn bit, cleared when its check leaves and set by any later send note or command for the
entry. The decision ignores a check whose bit is set, because the wheel already holds the newer
expiry. For example, a check leaves at tick 40 for a QP whose timeout has passed, and the scheduler
hands over a new request of that QP two cycles later. The send note puts the entry 2^t + 1 ticks
ahead and sets the bit, so the check that reaches the decision a few cycles later does nothing.

An ACK that repeats an implicit NAK already taken for the same gap must be dropped with the timer
left running. Had the timer been stopped or restarted from the ACK's own PSN, as it is for an ACK
that covers everything sent, the QP would wait forever once the READ's last response and its
re-request were both lost. The decision drops such an ACK itself (see below). Any other ACK that
makes progress decides its timer only when its walk has stopped, because it can still turn out to
be a new implicit NAK, which stops the timer. A remote error NAK waits for the stop too, because
only the walk shows whether it repeats an implicit NAK. Once the stop shows no implicit NAK, an ACK
stops the timer if the scheduler's current next PSN equals the new ``una_psn`` and restarts it
otherwise, and a NAK stops it.

RNR delays are a constant table of the 32 IBA timer values converted to ticks of 4.096 us at
elaboration, so no division is done in hardware and the delay scales with the tick like the ACK
timeout.

Synthesized alone at the slow corner (``make synth-rqc``), the unit has 50,256 cells and 11,012
flops and meets the 3.0 ns clock with 27.4 ps to spare, on a lane's state from the stop note's last
PSN. The stop note's input is taken as arriving 1,200 ps into the cycle. The placement offset once
missed by up to 46.4 ps from the same input, so the stop now registers the READ's first PSN and the
offset is worked out from that flop in the next state. These figures move with the netlist as much
as with the RTL.
The compare of the stop note with the READ's last PSN once also chose the contents of the retire
request register (``retire_q``) and missed by 32 ps there, so the request that fails the READ is now built from the event at the
port instead.
In the whole-engine run (``make synth``, not run again for this version) the unit had 261.7 ps to
spare, on a timer wheel bucket flop.
The wheel's buckets are 2,048 of the flops and its QPN table 1,024, at the default of 64 active
entries. The placement module brings 2,269, most of them its four-beat FIFO.

READ responses, atomic ACKs and implicit NAKs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A READ or atomic stays in the scheduler's WQE store until its last response retires it, so the
store is where we find its local buffer. The retire walker stops at the first READ or atomic it
meets unless the request answers it, and every walk leaves a stop note beside the records: whether
the WQE it stopped at is a READ or atomic that has been sent, its first and last PSN, and the PSN a
rewind went back to. A READ or atomic that a rewind has made unsent again counts as sent as long as
its request was cut once (the store entry's ``cut`` flag), because it still owes its responses. An
ACK beyond it that arrives before the resend, after a timeout for example, is then judged against it
like any other and never moves ``una_psn`` past it. After an implicit NAK, requester completion
needs no walk for that. While ``implicit_nak`` is set, ``una_psn`` sits at the resume PSN of the
READ or atomic. So the decision drops an ACK with progress as the same gap and sends no retire
request, and a sequence-error or RNR NAK keeps ``una_psn`` and asks for its rewind there instead of
at its own PSN. Both still hold after the exit of the QP's entry has emptied its WQE list, when the
walker no longer finds the WQE. A rewind that lands exactly on a READ or atomic at ``una_psn`` (a
timeout, or a NAK at its first PSN) sets no ``implicit_nak``, so requester completion keeps a flag
per scheduler entry instead. Every first walk's stop writes it, and the entry's next send note
clears it. While it is set, the decision takes an ACK with progress as the implicit NAK (a rewind to
``una_psn``) and rewinds a sequence-error or RNR NAK there, without the walk. An error NAK cannot
be judged without the READ, because it may lie inside it, so one whose walk meets the drained list
is held until the QP's next entry has fetched the READ again (see `Parks on the transport timer`_).
The scheduler
keeps its own ``una_psn`` per entry for the window of outstanding PSNs, and the walker writes it the
same way. A walk that stops at such a WQE with the request's PSN beyond it leaves that copy at the
resume PSN, not at the request's PSN plus one. Otherwise a READ waiting at ``next_psn`` to be sent
again would see a window that counts as full and would never be cut. A request with ``peek`` also reads that WQE from the store and adds its opcode, ``laddr``,
``lkey`` and ``length`` to the note. The note stays put until the next walk ends, and requester
completion reads it together with the last record.

The walker learns the stop from what it already looks at. When a walk ends at the head of the list,
the head's fields are there. When it ends by retiring a WQE, the WQE behind it becomes the head, and
its first PSN is the retired WQE's last PSN plus one, so the note is judged in the read cycle from
the copy of the next WQE that the walker keeps anyway. That keeps an ACK's walk as short as it was,
and the unit tests still measure 9.5 cycles per ACK and 12.7 with completions beside them.

After the last record of a walk, the decision stage looks at the note in the same cycle. For an
ACK or NAK it checks for an implicit NAK, and for a READ response or atomic ACK it applies the
checks of the interface specification. An implicit NAK rewrites ``una_psn`` in the lane's copy of
the requester bank, sends the epoch note and a second retire request with ``rewind`` and the
READ's resume PSN. A sequence-error or RNR NAK already carries ``rewind``, so the walker itself
moves the rewind back to the resume PSN (``resume_psn`` in the request is the old ``una_psn``) and
reports it in the note, and the epoch note has gone out before the retire request as usual. So does
an ACK past the retransmission's send point, whose request is a rewind to the PSN after it. The
decision counted nothing for that rewind and left the timer and the retry counts as for an ACK, so
when the note shows an implicit NAK the stop counts one in ``REWINDS``, stops the timer, and keeps
the retry counts and the RNR wait as they were if the resume PSN is the old ``una_psn``.

An error NAK whose PSN lies after the READ's first PSN and at or before its last one is not an
implicit NAK, because the responder has sent it in place of one of the READ's responses. The walker
takes every NAK after an unanswered READ's first PSN as a gap, so the first walk of such a NAK
retires what comes before the READ and leaves the READ in place. The stop stage compares the NAK's
PSN with the READ's last PSN from the note and sends a second retire request, the same NAK with
``exhausted`` set, which is the flag that lets the walker fail an unanswered READ at the head. Its
record carries the READ's error CQE, and the lane then posts the move to ERR. We reuse
``exhausted`` instead of adding a field to the retire request, so the scheduler is unchanged.

A response that passes its checks goes through four more steps of the decision stage: the offset and
the length check (one MTU for a First or Middle response, the exact end of the READ for a Last or
Only one, either failing the READ with status 7 before anything is written), the L_Key translation
on requester completion's own translation port, the write, and for a Last, Only or atomic ACK a
third retire request that answers the WQE and returns its record for the CQE. The payload is written
by ``cps_rsp_place``, the responder's placement module, instantiated inside ``cps_rqc`` with
``Receive`` = 0, so a failed write never blocks its tag waiting for a CQE link. Its jobs carry the packet's place in the receive buffer and the translated segments, with no CQE,
error or invalidation, and it frees the receive buffer slot itself. A First or Middle response is
done once the job is handed over, and the placement streams its payload while the decision stage
serves other events. The atomic's 8 bytes come from the receive descriptor, not from the receive
buffer, so a small register beside the decision stage writes them on the same DMA port, one request
and one beat, once the placement is idle. No placement job starts while that write waits, so the
two writers never meet on the port.

The last response, an atomic ACK and a response that fails a check must not retire their WQE
before every write of the WQE has been answered, but the decision stage does not wait for that.
It hands the lane a note instead (whether a check failed, with its status, and the WQE's first PSN
for a failing retirement) and goes on with the other lane's events. The lane keeps its QP locked
and waits until the placement is idle, the atomic register is empty, the count of open host writes
is zero and the placement module reports no failure pending (``fail_pending_o``: a failed write it
holds or an error request still in its queue). It then asks for the decision stage again, which
sends the third retire request from the note and the lane's event, so the CQE write is fenced
behind those writes in the DMA like any CQE. The wait condition covers every write in flight, not
just the waiting lane's, so while a lane waits, the decision stage takes no READ response or atomic
ACK from the other lane. ACKs, NAKs, timer checks and scheduler completions of other QPs pass.
For example, with a 1 us host write latency the unit test ``acks_pass_read_wait`` retires eight
ACKs of four other QPs while a READ's last response waits about 330 cycles for its answers. The
note is 33 bits per lane. The atomic's address stays in the stage's translation register and its
value in the lane's event, because no other translation starts during the wait, so the atomic
register itself is three bits.

A write of a READ response or atomic result can fail at the host, and the interface specification
then fails the WQE. A failure leaves the placement module's error queue in the cycle it is loaded
as a failure record, so the wait and the record never miss each other.
The placement module already keeps the QPN of each of its writes by the low cookie bits and queues a
failed one as an error request, so we take those requests as failure records instead of passing
them to the command unit. The atomic's own write carries the top cookie bit, which sets a flag of its
own. If the record names the QP being retired, or the flag is set, the retirement becomes an error
one with status 4, and the lane posts the QP's move to ERR with cause 8.

The decision stage is shared by both lanes. A response holds it for the translation and the
hand-over, about 15 cycles on a translation hit. The drain of a 4 KB READ's payload (about 70
cycles) and the host write latency for the answers are spent in the lane.

Completions and events
----------------------

The responder and requester completion hand their completions to ``cps_cqe``, which takes them
round robin into a two-entry queue. For the head it locks the CQ's context line and then serves
every queued completion for that CQ under the one lock, up to eight, one a cycle. Each one either
writes a CQE and advances pi, or is discarded because the CQ is in error or just overflowed. The
same cycle checks the CQ's ``arm``. If the CQE is the one the arm waits for, the arm is cleared in
the copy that goes back with the unlock and a completion event rides along with the CQE. An overflow
carries a CQ error event instead, and posts the QP error to the command unit. Both events take the
CQ's ``eqn`` (its low two bits) as their event queue.

The QP events of the flush stream (QP fatal, last WQE reached and SQ drained) join the intake as
entries of their own, named by the QP's send CQ. The CQ stage serves them under that CQ's lock like
a completion, except that they leave pi, ``arm`` and the error state alone, and they only pick up
the CQ's ``eqn``. We chose this over a table of QP to event queue because the lock path is already
there and these events are rare. If the CQ cannot be locked (a number the context cache refuses),
the event goes to queue 0 rather than being lost. The scheduler passes the send CQN with each SQ
drained event, read from the QP context it has just locked. Failed reads of the read responder's
deferred request ring and SRQ limit notes have no CQ to ask. They join the intake as a fourth
client (a ring read first, then an SRQ note), and when one reaches the head the CQ stage hands it
to the write queue for queue 0 without taking a lock, as it does a ring error. Such an event
therefore waits behind a QP event raised before it, which may be waiting for its send CQ's lock,
and never overtakes it.

Failed context accesses do not enter the intake. The context cache keeps each failure in the miss
entry or write tracker it belongs to until we take it, and the CQ lock at the head of the intake
may need exactly that entry, so a failure that waited in the intake could wait for itself. The
writer takes them straight into its event slots for queue 0 instead, behind failed CQE writes and
ahead of the item queue's events. A failure therefore waits only for a free event slot, which the
DMA's answers to earlier writes free, and never for a CQ lock or the intake. The price is order. A
``QP_FATAL`` or ``CQ_ERROR`` with cause 10 can be written ahead of a QP event raised before it that
still waits for its send CQ's lock.

``cps_cqe_wr`` turns the queue into host writes. A CQE is a fenced 32 B write, so the DMA keeps it
behind the data it reports. Its cookie carries one of 32 tags, busy from the request until the DMA's
done pulse returns the cookie, and a CQE waits if its tag is still busy. An event leaves the item
queue for one of two event slots, with a mask of the tags busy at that moment. That mask is exactly
the CQEs written before the event, so when it clears, the CQE that raised the event and every
earlier one are in memory. Later CQEs go on meanwhile. The entry is then a fenced 16 B write at its
event queue's producer index, or it is dropped and counted when that queue is full. The four queues
share this one write path, and their state is only a 16-bit producer index and an owed-MSI flag
each. The DMA holds a fenced write only behind placement writes, never behind another fenced write,
so the writer itself counts the entries still waiting for their B response. Once no event is waiting
and that count is zero, one fenced 4 B MSI write follows for each queue that owes one, lowest queue
first. The request carries only the queue, in its cookie, and no address or data. The DMA can still
hold it behind placement writes for up to one host write latency, so the registers are read only
when the DMA loads the MSI's AW into its AW register (see the DMA's park below). Events raised while
an earlier entry is still waiting share one MSI per queue. The count is five bits wide, and a
further entry waits while 31 are in flight.

The writer takes a ready event first, then an owed MSI, then the next CQE. The address and full
flag of the oldest event's queue are registered from that queue's producer index, which is safe
because a new entry is decided no sooner than two cycles after the oldest slot changed or the last
entry advanced the index. A failed CQE write remembers the event queue of its tag, so its CQ error
event goes to the CQ's own queue. When both event slots are taken and the next item carries a
third event, the item queue stops until the oldest event's CQEs land, and the CQ stage releases
its lock while that lasts.

Synthesized alone at the slow corner, the completion unit grew with the four queues from 10,055 to
11,203 cells and from 2,408 to 2,617 flops, with 95.9 ps of slack (``make synth-cqe``). With a
mark per failed tag, the failure flags of the queues and the fourth intake client it has 11,445
cells and 2,650 flops, with 46.8 ps of slack on the path into the event queue address
(``eq_addr_q``), which none of these changes touched. Moving failed context accesses from the
intake to the writer's event slots came later and was not synthesized again. Their
registers in the command unit added 546 flops (``make synth-dbc``, 6,703 flops, 205.5 ps of
slack).

The command unit sends a QP-fatal note when an error job has moved a QP to ERR and written its
context back. It holds one note at a time and takes no further error job until the completion unit
has accepted it, so no note is lost and the completion unit never waits on the command unit.

Memory translation and protection
---------------------------------

The key table and the page tables live in host memory. A 32-entry key cache holds region entries and
a translation cache of ``XLATE_ENTRIES`` page-table entries (512 at the default) holds translations,
filled a 64 B line at a time with a prefetch of the next line. A lookup checks the key byte, state,
PD, rights and bounds, and returns at most two physical segments split at a page boundary.

The scheduler has two lookup ports, one for each lane of its issue stage, and the responder, the
read and atomic responder and requester completion have one each. Each port keeps its lookups in a
small ring and answers them in request order: four at once on the scheduler's packet port and on
the responder's port, one on the others. The ports are picked round robin, and within a port the
oldest lookup that is ready to run goes first, so a hit can run while an older lookup of the same
port waits for a fill. Its answer is kept until the older one has been taken. A port can cancel its
oldest lookup, which the scheduler does for a packet that a rewind made stale. A cancelled lookup
that is in the pipeline keeps its place in the ring until it leaves the pipeline, so the place is
not reused under it. Each ring is an instance of ``cps_mtt_port`` in the lookup pipeline
(``cps_mtt_pipe``). It also tells the invalidation engine whether the port holds a lookup of the key
being invalidated.

A lookup goes through a five-stage pipeline: port pick, key-cache match, entry checks and page
arithmetic (two stages), then the answer. A lookup whose key or page-table line is missing starts a
fill through the DMA and waits until a fill of that kind installs, then runs again from the start. A
lookup that reaches the upper half of a page-table line queues a prefetch of the next line of the
region, so a message streamed through a region does not wait on the page table. When several checks
fail, the status reports the first of state, key byte, PD, rights and bounds. A lookup of length
zero passes without a check.

The responder can ask for a key check alone (``check`` set in ``mtt_req_t``). Its length is
``len_high`` and ``len`` together, up to 2^31 bytes, so a whole READ fits in one check. It takes the
key-cache stage like any lookup, key fill included, and the bounds check uses the full length, but
stage 4 answers it with the status alone. It needs no frame, so it never waits for a page-table
fill and returns no segments. For example, a 20,000 B READ at the end of its region is answered
``KeyOk`` or a bounds error as soon as its key entry is in the cache.

Translation cache
~~~~~~~~~~~~~~~~~

The cache has ``XLATE_ENTRIES / 32`` sets of four ways, and each way holds one line of eight page
frames. A line is a 64 B line of host memory, counted from the line that holds the start of the
page table. A table needs only 8 B alignment, so stage 3 adds the entry's place in its first line
(``pt_addr`` bits 5:3) to the page number before splitting it into line and entry. For example, a
table at 0x1020 has page 3 in entry 7 of line 0 and page 4 in entry 0 of line 1. The region's last
line and the prefetch of the next line are counted the same way. The set is the line number XOR the
key index. Tags (key index, key generation, line
number), valid and pending bits are flops. The tag compare runs at the end of the third pipeline
stage, and the hit way addresses one frame RAM of ``XLATE_ENTRIES / 8`` words by 416 bits, which
holds every way of every set. The RAM read of the hit way is the only RAM access of a lookup, and
installs of fills use the same port, which the pipeline never offers to both in one cycle.

A stored tag leaves out the low ``log2(sets)`` bits of the line number. Within one set, every line
of a key has the same low bits (the set XOR the key index's low bits), so the rest of the tag tells
the lines apart, and the checker asserts that every read and allocation set follows from its tag. At
the default this is one 64-word RAM, two 64 x 256 macros (32 Kbit), and 4,928 bits of tag flops (77
a way, 5,184 when the whole tag was kept). The unit has 14,987 registers in ``make synth-mtt``, 256
fewer than before. The larger remaining arrays are the registers of the five lookup ports (2,756),
the key cache's fields and indices (1,248 and 768) and the fill data FIFO (942). The tag's 24-bit
key index could become the key cache slot (5 bits), saving 1,216 bits at the default, but only if a
slot's lines were dropped whenever the slot is given to another key, which the cache does not do
today.

Invalidation
~~~~~~~~~~~~

Deregistration (from ``cps_dbc``), SEND with Invalidate (from ``cps_rsp``) and the local
invalidate WQE (from ``cps_sch``) share one invalidation engine, which runs one request at a time
and gives the three requesters turns. It finds the
key's slot in the key cache, or allocates one and reads the entry, and locks it, so that lookups of
the key wait. While the engine looks for the slot, new lookups of the same key index are held back
at the pipeline's first stage, so a lookup accepted after the invalidation never misses it. A slot
that the engine locks is never offered as a lookup's victim in that cycle. With the slot ready the
engine checks the entry as the interface specifies (the responder's requests also need a remote
right), poisons pending page-table fills of the key and writes bytes 3 to 6 of the host entry with
the invalid state and the next generation, with cookie 0 because only one such write is in flight.
The slot itself is not changed. After the write's B response the slot is emptied, so the next lookup
reads the entry from host memory and fails on its state. A good B for a generation that wraps to
zero also clears every valid bit of the translation cache. After a failed B the next lookup reads
the entry that is still valid, and the poisoned fills are simply read again, so the region stays
usable and a second ``DEREG_MR`` can succeed.

The engine then waits for every translation handed out before the lock to reach the DMA, and puts a
DMA fence behind them. The fence's done pulse releases the answer. A translation is handed out when
its answer is taken by the port. At the scheduler that is the cycle in which the payload request is
accepted by the DMA (or the job is dropped and its lookup cancelled), so the engine only notes, at
acceptance, whether each scheduler port has a lookup of the key in the unit, and waits until that
answer has been taken. The packet port holds up to four lookups, so the unit tells the engine of a
take only when none of the key is left behind it in the acceptance cycle, and from the next cycle
only when the last lookup that was in the port then has been taken. The wait can therefore cover a
few lookups of other keys, which are answered without the invalidation. The
responder keeps translations for a while: in its lock stage, in its four-entry job queue and in
placement. It tells the engine of each one as its lock stage takes it (``rsp_mtt_keep``), and again
when placement's last write request for the packet is accepted by the DMA (``rsp_mtt_used``), or
when it drops one it will not place (``rsp_mtt_drop``). The engine counts the responder's
translations in hand and, at acceptance, owes all of them. Uses take the oldest first and drops
take the newest, so the owed count decreases by one for each use and is clamped to the count in
hand after drops. Answers that wait in the responder's key check table are not in hand yet. The
table reports, at acceptance, whether it holds a check of the key index, and the engine then waits
until the table says the last of those has left it, counting every translation kept meanwhile as
owed (see the responder's key checks). A lookup of the key still in the port at acceptance is
covered both ways.

For example, a SEND with Invalidate is accepted while the engine is busy with a deregistration.
The responder queues the invalidation and unlocks the QP at once, and two WRITE packets of other QPs
are checked and handed to placement behind the SEND. When the engine takes the request it owes
every responder translation still in hand, which may include those two WRITEs. Placement issues
them in order and goes on, the DMA fence follows, and the receive CQE leaves once the answer is in.
Because placement never waits for the answer, a translation owed to the engine always reaches the
DMA.

Two more units keep translations after taking the answer, and the engine counts them the same way,
with its own held and owed counts for each. The read responder's READ payload request goes to the
DMA in the cycle its answer is taken, so like the scheduler's it needs nothing more. Its atomics
are different: an atomic's translation is kept (``rdr_mtt_keep``) until its result write is
accepted by the DMA (``rdr_mtt_used``), after its old value has been read, or until its read fails
and no write follows (``rdr_mtt_drop``). The atomic unit holds up to nine (one in hand and one per
lock entry), and uses and drops them in arrival order. Requester completion keeps the translation of
a READ response or an atomic ACK (``rqc_mtt_keep``) from its decision stage until the last write
request of the placement, or the atomic's result write, is accepted by the DMA (``rqc_mtt_used``).
It holds at most two, one in the decision stage and one in placement, and never drops one, because
an answer that fails its local checks is not kept.

Similarly, a ``DEREG_MR`` of a local buffer can be accepted while requester completion places the
fourth 4 KB response of a 64 KB READ into it, and the fifth response waits in the decision stage
with its answer taken. The engine owes two translations of requester completion. Once both
placements have their last write request accepted, the DMA fence waits for their B responses, and
only then does the command end. The sixth response looks the key up after acceptance, finds it
invalid and completes the READ with a local protection error.

DMA and ordering
----------------

Reads use 32 tags, one per AXI ID. Requests are split into bursts of at most 64 beats that never
cross 4 KB. Every read has its landing space reserved before its address goes out, and RREADY stays
high, so a slow consumer never holds back another's data. Payload lands in the 384-slot landing
buffer, from which the builder streams it and frees it beat by beat. One MTU of slots is kept for
retransmissions. Everything else lands directly in the entry that its consumer reserved.

A payload read marked ``retx`` (a retransmission) is taken ahead of the round robin of read
requesters, may use the reserved slots, and holds back every other payload read until its last beat
has arrived. Direct-landing reads go on meanwhile. A request is taken only when a tag is sure to be
free for it once the splitter's current request has taken its own, and other reads leave the last
tag to retransmissions, so they use 31 tags at most. The splitter therefore never holds a request
waiting for a tag, and a retransmission waits only for the request in hand to issue its bursts
(2 to 4 cycles in the unit test, with every other requester busy).

The payload port's ready comes from a register, one cycle after the read front accepts the
request, so the scheduler's issue stage never waits on the DMA's compare against outstanding
writes. The landing buffer refills its staged ticket no earlier than that cycle, so the ticket
shown with the ready is the one reserved for the request. A payload request therefore takes one
cycle more than a direct-landing read, which the retransmission's 64-cycle budget absorbs.

Each ticket has a landed bit and an early bit for the builder (``dma_txb_landed_o`` and
``dma_txb_early_o``). The early bit is set when a beat of the ticket's last burst has landed and at
least as many beats have landed as are still to come, and it stays set, like the landed bit, until
the builder takes the ticket. For a 4 KB payload in one burst that is after the 32nd beat. If the
host goes on returning the beats at one every two cycles or faster, the rest lands ahead of a
stream of one beat per cycle, so the packet has no gap. The landing buffer never reads a beat, or
the link to the next slot, before it has landed, so a slower host stalls the stream rather than
corrupting it. The builder no longer reads the early bit, because a packet it started early could
pause on the link behind a slow host (see Transmit).

Writes go through one realigning path, one request at a time. Plain writes (placement, context
write-backs, ring appends and key-table writes) take an entry of a 32-entry ring when accepted and
use AXI IDs 0 to 15. Fenced writes (CQEs, event entries and MSI writes) must fit in one aligned 32 B
half line. They are parked in a 32-entry RAM with the plain ring's tail at their acceptance, and once
released they take an entry of a second 32-entry ring on IDs 16 to 31. Each ring allocates in order,
so entries ``i`` and ``i + 16`` share an ID, their bursts reach AW in ring order, and a generation
bit per ID tells which of the two a B response belongs to.

A fenced write waits only for placement writes, which are the plain writes of the responder's and
requester completion's ports. The completion unit's port also counts as a placement port, but every
write of that unit is fenced. The plain ring keeps a data head that steps over retired entries and
over entries of other clients, and a parked write is released once the data head has reached its
mark. Releases are in order, and a released write goes to AW ahead of plain bursts made later. For a
64 B receive SEND with its CQE at a 1 µs write latency, each message holds a plain entry for one
round trip and a park and a fenced entry for one each, so both rings and the park carry about 32
messages per microsecond. The plain ring's tail never passes the data head, which is also what
keeps the sequence numbers between them unambiguous.

A CQE write (a whole 32 B write of the completion unit) is patched as it leaves the park. Its
``place_tag`` bits are zeroed, and when the tag is valid and the responder's failed bit of its
number is set, it is written with status 4 and ``inv_valid`` clear. The bit is looked up in the
cycle after the release and registered, so a released write waits one cycle more before its AW.

An MSI of the completion unit is filled in as it leaves the park. The DMA shows the released head's
cookie to the completion unit, which decodes it and answers in the same cycle with the queue's
``MSI_ADDR`` and ``MSI_DATA`` and whether ``MSI_EN`` and ``EQ_EN`` are both set. When they are, the
MSI takes its line from that address as its AW is loaded into the AW register, and its data and
word position are kept in a register until its W beat, which can trail the W beats of plain bursts
already queued. When they are not, the MSI leaves the park without an AW, a W or a done pulse.

The AW register slice holds two AWs, and the host may hold the one it offers for as long as it
likes. An MSI that took its values on entering the slice could sit behind such an AW while software
changes the registers, so a released MSI waits until ``awvalid`` is low, and plain AWs wait with it
so that they cannot keep the slice busy. It then goes straight into the output register, and the
values it carries are those of the cycle before ``awvalid`` rises. The registers change in the cycle
in which the AXI-Lite B response is first offered, so a register write whose B the host has taken
before the MSI is offered is always seen by the MSI. The cost is a cycle or two per MSI in which no
AW is queued. The queue's registers are chosen by the cookie in the park's read data, so the mux in
front of the AW register has a registered select.

The read and atomic responder's reads (its payload port and its direct-landing port) first pass an
order gate. When a request shows up, the gate notes the plain ring's tail, and it passes the request
on once the data head has reached that mark, that is once every placement write accepted before it
has its B response. Together with the responder, which hands a READ over only after the placement
jobs before it have issued their writes, this makes a READ return the data of the WRITEs before it.
The payload port of the read responder is a second payload requester in the round robin, beside the
scheduler's, and shares its tickets. Only the scheduler's port carries retransmissions.

Reads are checked against every plain write outstanding, and a read waits while one overlaps its
lines. Fenced writes are not checked, because the engine never reads the CQ ring, the event queue or
an MSI address.

A read or write response other than ``OKAY`` is passed on. A direct-landing read marks its response
beats with ``error`` from the failing beat on, so the last beat always tells. A payload ticket
carries the flag on every beat streamed after the failing beat has landed, which is every beat when
the ticket is streamed after it has landed. A write's done pulse comes with an error flag. Each
failed request is counted once in ``HOST_ERRORS`` through the command unit's counters. A read and a
write can fail in one cycle, so the DMA drives two rows of counter pulses, one for reads and one
for writes, and the counters add both. What each client does with the flag is described under
Host errors below.

An invalidation must not be reported while an access translated before it can still touch the
region. For this the DMA takes a fence from the translation unit (``mtt_dma_fence_valid_i`` and
``mtt_dma_fence_ready_o``) and answers with one ``dma_mtt_fence_done_o`` pulse once every write
accepted before the fence has had its last B response and every read accepted before it has had its
last R beat. Accesses accepted in the fence's own cycle or later are not waited for. The fence keeps
a snapshot of the busy read tags and ring entries and clears each bit as that access finishes. A
read that was accepted but has not yet taken a tag (while the address channel is held up) is added
when its first burst takes one, and parked fenced writes are added as they take fenced ring entries,
which they do in order. A parked MSI that is dropped only counts down the parked writes. One fence is open at a time, so the done pulses come in fence order, and a
fence with nothing to wait for is done two cycles after its handshake.

Progress rules
--------------

These rules keep two engines wired back to back free of deadlock.

1. Receive processing never waits on the transmit path. A full ACK queue drops the ACK and counts it.
2. Lock holders wait only on host memory, and locks are taken QP first.
3. Reads never stall RREADY, and receive-side reads never compete with payload for landing space.
4. Doorbell intake never waits on residency, and residency has a quantum, so every QP with work is
   eventually served.
5. The command unit takes error requests at all times, so a unit that waits for room in its error
   queue always gets it. A job that finds no room in the deferred ring leaves its append to the
   job intake and lets the sequencer go on.
6. Failed context accesses leave the context cache without waiting for a CQ lock, so a failure
   held in a miss entry or write tracker never waits for the lock that needs that entry.

Command sequencer
-----------------

The doorbell unit runs every doorbell, error request, deferred-ring append and pop, and command
as one job at a time on context port 0, which takes one request at a time. A job locks its line,
edits it, releases it and may then queue a scheduler note, pulse an epoch note or hand a flush note
to the completion unit. ``cps_dbc_seq`` holds the job state machine, and its pieces sit around it:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Job
   * - ``cps_dbc_take``
     - round robin over the five job classes, and the job registers
   * - ``cps_dbc_start``
     - range checks and the first request of a job
   * - ``cps_dbc_edit``
     - the edit of a locked line by a doorbell, error, pop or destroy
   * - ``cps_dbc_load``
     - parameter block beats of the create commands and ``MODIFY_QP``, and the outcome of
       ``MODIFY_QP``
   * - ``cps_dbc_port``
     - the context request register and the flush note register

A job that can end in a scheduler note starts only when the note FIFO has room, so the sequencer
never waits on the scheduler. It never waits on the completion unit either, because a job that
finds the flush note register taken owes its flush (see `Flush`_).

``DESTROY_QP`` is the one command that can take several turns. A QP whose context is marked
``active`` still holds its scheduler entry, and only the entry's exit writes the send state
(``next_psn``, ``send_idx``) into the line. The first turn moves the QP to RESET and sends the
epoch note that makes the entry leave, and every turn that still finds the mark releases the line
unchanged and puts the command back in the mailbox without ending it. The sequencer then takes
other jobs, such as the deferred-ring appends that the exit may be waiting for, before the next
turn. Once the exit has cleared the mark, the line is flushed, so host memory gets the final send
state and no later lock of the exit can bring the destroyed context back into the cache.

The wait needs no bound of its own, because the exit comes in every state. The epoch note halts the
entry, and a halted entry leaves as soon as its packets already cut have left the issue stage, its
WQE fetch has landed and the walker has emptied its list. An RNR wait, an SQD drain boundary and a
held local error do not keep it, a QP parked for an RNR wait or on its timer holds no entry at all,
and an owed flush belongs to the command unit, not to the entry. The exit then waits only for its
turn in the scheduler's context sequencer, which alternates exits with admissions, and for the QP's
lock, which the destroy gives up every turn. A destroy therefore takes a few host latencies plus
the time the QP's cut packets need to reach the builder. The top-level test
``destroy_in_every_state`` destroys QPs in each of these states.

Errors and state changes
------------------------

A unit that finds an error (a remote NAK, a responder access error, a CQ overflow) posts it to the
command unit, which moves the QP to ERR under its lock and increments its epoch. The scheduler
reports its errors through requester completion, so its error port carries the read responder's
lost ring entries. UC and UD send errors
move the QP to SQE instead. A CQ overflow marks the CQ in error, raises a CQ error event and moves the
QP whose CQE did not fit to ERR, which raises a QP-fatal event behind it. Later completions aimed at a
CQ in error are discarded and counted.

Flush
~~~~~

The flush never reads a WQE. A flush-error CQE names only the QP, the queue and the WQE index, so
all the command unit needs is the range of indices to complete. In the same locked update that
changes the state, it moves ``sq_ci`` to ``sq_pi`` (and ``rq_ci`` to ``rq_pi`` for ERR on a QP
without an SRQ) and writes the two old ranges, the CQ numbers, the QP-fatal cause and a
last-WQE flag into a flush note (``qp_flush_t``). A doorbell to a queue that is being flushed does
the same for the newly posted range. The note goes to the completion unit once the line is written
back.

In the completion unit, ``cps_cqe_flush`` queues two notes and expands the head one: the QP-fatal
event into the write queue, then one CQE request per index into the intake, one a cycle, as a third
client beside the responder and requester completion, and last the last-WQE-reached event. The
flush requests are batched under the CQ lock like any others, so a long flush runs at one CQE a
cycle. The closing event waits until every request that was in the intake queue when it came up
has been served, which puts its entry behind the CQEs it reports. A drained event does not wait for
the flush in progress. It is taken between notes, or between two requests of a range once no
request is left offered, and the range goes on from the same index after the event has joined the
intake. For example, an SQ drained event raised 60 CQEs into a 512-CQE flush is written about a
host write latency later, not after the other 452 CQEs. For example, a QP with 40 WQEs
posted on a 16-entry CQ that overflows writes what fits, raises one ``CQ_ERROR`` and discards and
counts the rest.

Send completions are queued in requester completion under the QP's lock, before the command unit can
take it, but they reach the completion unit only after the unlock. The stream therefore counts the
send CQEs that requester completion holds when a note comes up (``rqc_cqe_queued``) and sends no
flush-error CQE and no QP-fatal event until that many have been taken into the intake. Receive
completions are posted by the responder's placement stage after the QP's lock is released, so the
receive range waits. The responder numbers the jobs it hands to placement and shows the number of
the next job and of the oldest job not finished (4-bit counts, ``rsp_cqe_handed`` and
``rsp_cqe_done``), and how many receive CQEs placement holds in its output queue. The stream marks
the handed count when it takes the note, waits until the finished count is at or past the mark, and
then waits for the CQEs that placement had queued to be taken into the intake. Every receive
completion of a packet checked before the move to ERR then sits ahead of the flush-error CQEs in the
intake.

The finished count does not step by one. When an older job finishes after younger ones, for example
a SEND held behind an atomic, it jumps over all of them and can pass the mark without ever equalling
it (from 7 to 10 past a mark of 9). It trails the handed count by at most six (the four queued
jobs, the one in placement and a cycle of delay) and moves by no more than that in a cycle, so the
stream takes it as at or past the mark while the top bit of ``done - mark`` is clear, and keeps a
flag from the first such cycle. The flag is needed because placement can finish more than eight
jobs during a long send range, and the 4-bit difference then looks like jobs still owed. A note
with an empty receive range does not wait for placement at all.

A lost deferred ring entry reaches the completion unit as a note too, but that note only carries
its ``DEFER_RING_ERROR`` event. ``cps_cqe_flush`` puts it in a two-entry queue of its own and takes
it between notes or between two requests of a range, like a drained event but without a fence, so
it does not wait for the flushes queued ahead of it. For example, a failed ring write reported while
three idle QPs flush 4,096 WQEs each used to wait for all 12,288 CQEs. Now it waits at most for the
flush note register, which a note holds only while the two-note queue is full, that is until the
flush being expanded has ended.

Everything else already happens on the epoch change. The scheduler entry of the QP halts on the
epoch note, empties its WQE list without records, writes back its send state and unpins its line,
so its active entry, pinned line and store entries are free once its queued packets have drained.
Jobs still queued for the builder carry the old epoch and are dropped there. Requester completion
drops ACKs for a QP that is not in RTS or SQD and discards scheduler completions for a QP in RESET,
SQE or ERR, or for a WQE that ``sq_ci`` has already passed, so nothing completes a WQE twice. The receive parser drops packets for the QP as a QP
state error.

A UC or UD QP goes to SQE when a WQE fails its local checks, usually at the translation of its first
packet, by which time the segmenter has already cut that packet and perhaps packets of the WQEs
behind it. When the retire walker completes the failed WQE, the entry's next PSN goes back to the
first PSN of that WQE, which the go-back-N state keeps for every list head. The exit writes it to
the context, so after SQE to RTS the QP's next WQE takes the PSN that the failed one would have
used, and the peer sees no gap.

On RC the same hold keeps a failed WQE behind the WQEs before it that still wait for their ACK.
The entry keeps the failure (the index of the failed WQE and its status) and cuts no more packets,
and the walker completes the failed WQE only once it is the head of the entry's list, that is once
ACKs have retired every earlier WQE. A rewind in the meantime clears the failure, and the
retransmission finds it again. If an earlier WQE fails instead (retries exceeded or a remote error
NAK), its walk halts the entry, so the failed WQE is left to the flush. The scheduler unit test
``local_error_behind_acks`` covers the wait.

The two units never wait on each other in a loop, because the command unit always takes errors.
The completion unit serves a request that overflows its CQ only while its two-entry error queue
has room, flush CQEs included, so it can stop until the command unit drains that queue. The command
unit in turn hands one flush note at a time to the completion unit. If a job needs a flush while
the last note is still waiting in the note register, we do not wait for it. The flush is owed
instead: the job changes the state and the epoch as usual, but leaves ``sq_ci`` and ``rq_ci`` where
they are, sets ``flush_owed`` in the context (with ``flush_cause``, the QP-fatal cause), and appends
the QP to the deferred send ring if ``in_defer_ring`` is clear. The pop of that entry waits for an
empty note register, builds the note from the context as it is then, moves the indices and clears
the mark. So errors, commands and doorbells keep flowing while a long flush runs.

The responder's claim on a receive WQE (``place_kind`` and ``qkey``) no longer counts once the
QP is in ERR, so a QP that owes its flush into ERR keeps two more bits for the pop.
``flush_claim`` records that a SEND held a claimed WQE when the QP entered ERR, so the pop starts
the receive range with it as a direct flush would. ``flush_failed`` records that the error came
with ``msg_open``, so that WQE gets status 4. Both are cleared with ``flush_owed``.

The ring can be full when a QP must owe its flush, because entries of destroyed and re-created
QPs, second entries of ``REQUEUE_QP`` and entries left by failed ring writes take places that no
live QP owns. Four ring writes in flight block an append the same way. Waiting for room inside the
sequencer would bring the loop back, because pops are sequencer jobs that wait for the note
register, the note waits for the completion unit, and the completion unit may wait for the
sequencer to take its error. So the job does everything but the append (the state, the epoch and
the owed flush are written at once) and leaves the append to the job intake (``cps_dbc_take``).
The intake keeps the lowest and the highest QPN that still owe an entry, and once the ring has room
it walks that range one QP per job, taking its turn in the round robin like any other class. Each
step locks the QP and appends it only if it still owes its flush and has no entry, so a QP between
the two ends that owes nothing is released unchanged. A QP that joins during the walk widens the
range, and one below the walk's position restarts it from there. Any number of QPs can therefore owe
an entry at once, and the sequencer never waits for the ring. For example, with QPs 12 and 5 owing
entries the walk visits QPs 5 to 12, appends 5 and 12 and releases the six in between. The cost is a
lock per QP of the range, which is small when the owing QPs lie close together and reaches
``QP_LIMIT`` locks when they lie at both ends.

A ``REQUEUE_QP`` that finds no room is parked whole in a one-entry register of the intake and
reports its status when it has run. The mailbox holds one command at a time and the job of a lost
ring write always finds room, so the register is never taken when a job is parked. The unit tests
``owed_flush_with_full_ring``, ``owed_flush_waits_for_ring_room`` and
``owed_flushes_behind_full_error_queue`` cover the wait, the last with four QPs that owe entries
while the completion unit holds its note behind a full error queue, and
``owed_flush_keeps_failed_claim`` covers the two bits. The range takes 33 flops and the park
register 38. In ``make synth-dbc`` the command unit has 7,033 registers, 27 more than with the
one-entry park of appends, and 80.8 ps of slack.

For example, when five RC QPs with 20,000 WQEs posted each exhaust their retries together, the
first two notes go into the completion unit's two-note queue, the third waits in the note register,
and the last two QPs owe their flushes. Doorbells of other QPs go on meanwhile. The two owed QPs
leave the ring behind any QPs already deferred there, each once the note register is empty again.

A QP with an owed flush takes doorbells into ``sq_pi`` and ``rq_pi`` only, since the pop flushes up
to the producer indices it then finds. An error that moves it from SQE to ERR widens the owed flush
to both queues and records its cause. ``MODIFY_QP`` to RESET drops the owed flush, and
``MODIFY_QP`` from SQE to RTS is refused with ``BAD_STATE`` until the pop has handed the flush
over, because the send queue must not restart on WQEs that are still to be flushed.

SQD
~~~

SQD reuses the machinery of the residency quantum. ``MODIFY_QP`` from RTS to SQD sends the
scheduler a doorbell note with ``drain`` set. If the QP has an active entry, the note sets the
entry's drain flag and a drain boundary: the send index, plus one if a message is in progress or a
packet of the WQE at the send index is being picked in that cycle. The entry may then cut packets
only while its send index differs from the boundary. The send index only moves forward to the
boundary, or back to the oldest unretired WQE on a rewind, so retransmissions still go out. A note
that comes during a retransmission sets the boundary where the send index stood before the rewind
instead, from the count of started WQEs that the go-back-N state keeps, because the WQEs up to
there were started before the drain. For example, a QP that had sent WQEs 4 to 7 and went back to
WQE 4 is at WQE 5 when the note comes, and its boundary is 8, not 6. Prefetch stops. Once the send index is at the boundary and the retire index has caught up with it, every WQE
started before the drain is retired, and the entry leaves the table like an idle one. Its exit locks
the QP anyway to write back the send state, and if the QP is still in SQD it hands an SQ drained
event to the completion unit. Any later note without ``drain`` (a doorbell in RTS, or the return to
RTS) clears the flag, and the QP carries on.

A drain note for a QP without an entry takes a short path in admission: lock, look, unlock. The
event is raised if the QP is still in SQD, not active and not parked for an RNR wait. Admission and
exit start only while the completion unit has room for an event, so the event port needs no
backpressure. The completion unit queues up to four drained events and writes each one behind the
CQEs that were in its intake queue when the event came up, which covers the CQE of the last WQE
retired. Requester completion queues that CQE under the QP's lock, before the exit gets the lock,
and the completion unit waits until the send CQEs held in requester completion when the event came
up are in its intake queue before it starts counting that queue.

A QP that is parked for an RNR wait when the drain note comes has no entry, so the check finds no
event to raise. Admission takes such a QP back at its wake tick even though it is in SQD, so that it
finishes what it had started. The exit of a park writes ``park_started`` into the context, the
number of WQEs from the resume point that had been started before the rewind, and admission loads
the entry with its drain flag set and the boundary at ``sq_ci`` plus that count. The entry sends
those WQEs again, leaves once they are retired, and its exit raises the event. The count is taken
at the rewind from the send index the entry had reached, and it goes down as WQEs at the head are
retired, so a second rewind in the middle of a retransmission keeps the count of the first.

Re-creation
~~~~~~~~~~~

``CREATE_QP`` locks the QP's current context instead of writing a new line blind. After
``DESTROY_QP`` the line is gone from the cache, so the lock fetches the entry that the destroy wrote
back, and the new context takes its epoch plus one. A transmit job left from the old QP therefore
never matches the new one. The cost is one host read per create.

The receive WQE cache does not rely on the epoch alone, because the 8-bit epoch also moves on every
rewind and could come back to an old value. Every epoch note, from the command unit or from requester
completion, clears the cache entries of its QP, and ``DESTROY_SRQ`` clears those of the SRQ, whose
entries carry no epoch (``dbc_rsp_srq_gone``). A pair read that was queued or predicted before a
clear may still bring an old WQE, so in the cycle of any clear every pair read in flight loses its
second half, which is then not cached. The first WQE of such a read is only used when its key
matches the lock stage's request. The SRQ shadow of the prefetch is dropped with its SRQ too, and
the prefetch reads nothing ahead for a QP whose context shows it no longer receives (any state but
RTR, RTS, SQD and SQE), so a packet left in the intake of a destroyed QP caches nothing under the
epoch that ``CREATE_QP`` will move on from without a note.

``DESTROY_QP`` ends only after the old QP's scheduler entry has written its send state (see
`Command sequencer`_). A QP that is created again without a destroy can still have an entry
leaving, and its exit then locks the new context. The entry's epoch follows every epoch note, and
only ``CREATE_QP`` moves the context's epoch without one, so the exit compares the two. If they
differ it clears the ``active`` flag and writes nothing else, and the new QP keeps its own send
state.

Host errors
-----------

Every client of the DMA acts on a failed access, and the interface lists the outcome of each. The
rule is that failed read data is replaced, where it lands, by something that cannot be used as
good. The scheduler stores a failed send WQE with an opcode that no service carries, so the
segmenter completes it with status 2 as it would any bad opcode. The responder keeps a ``failed``
flag with each receive WQE, which the decision stage turns into a local QP operation error. The
translation unit installs a failed key entry as zeros, which is a free entry. A failed page-table
line is installed with a ``failed`` flag, and a lookup that hits it answers ``KeyErrHost``, which
every client treats as a failed key check. The first such hit also drops the line, so the lookups
that waited for it all fail and the next one reads the line again. The context cache writes a
failed bank as zeros and a failed CQ context as a CQ in error, and the address-handle cache keeps
a failed flag with the handle and answers bad. The command unit ends a command whose parameter
block failed with status 0x14.

The packet builder reports a failed RC request to requester completion by its PSN. A UC packet
other than the last is not reported that way, because the QP would go to SQE and the message would
get no CQE. Instead the failed packet completes its message. Every packet's job carries the
completion fields of its WQE, and the beat engine posts them with status 2 and ``early`` set on
the queue it uses for last packets. The error completion therefore stays in SQ order with the QP's
other completions, however many QPs fail at once, and the builder keeps no state for it. The
scheduler passes it on like any other completion, but does not count it as handed back because it
never handed it out. Requester completion writes the CQE with status 2, moves ``sq_ci`` past the
WQE and posts the move to SQE.

The rest of the message goes out until the epoch note drops it, and the peer drops those packets as
a UC message with a PSN gap. If the last packet leaves before the note, its own completion reaches
requester completion with an index that ``sq_ci`` has passed and is discarded, and so is the
completion of a second failed packet of the message. For example, a 3-packet UC SEND whose First
packet fails goes out as First (bad ICRC) and gets its CQE with status 2 at once. Middle and Last
also go out if they were queued before the QP moved, and the completion of the Last packet is
discarded.

The command unit reports a lost deferred ring entry through its flush note register, as a note
with ``ring_error`` set, no ranges and the ring index in place of the QPN. The completion unit
turns it into a ``DEFER_RING_ERROR`` event. A failed entry read is popped and reported at once.
B responses of ring writes come back in write order, so the unit counts them to know each one's
index and keeps the failed indices in a four-entry queue, whose entries become jobs of their own.
A job appends only while the ring writes in flight and the queued failures number fewer than
four, so the queue is never full when a failure comes. A ring append job waits for this at its
start. Any other job that would append (an owed flush) finds out under its lock, and then parks
its append as it does when the ring is full (see `Flush`_).

The QP of a lost entry still has ``in_defer_ring`` set, so no doorbell or error would queue it
again. The host unit keeps the QPN of each of the four ring writes in flight, by the low bits of
its ring index, and the failure queue keeps it with the index. The job of a failed write raises
the event and then locks the QP, and if its flag is still set, appends it again and writes the
flag back set. An owed flush stays in the context (``flush_owed`` and ``flush_cause``) and is handed
over when the new entry pops, as usual. The job starts only while the ring is not full, and the
four-write limit always has room for it, because its own failure has left the queue. A failed
read names no QPN the engine could trust, so software reads it from the ring at the reported index
and sends ``REQUEUE_QP``, which runs the same lock and append. A second entry of one QP does no
harm, because the first pop clears the flag and the second is discarded. The QPNs of the writes in
flight and the wider failure queue add 128 flops. Synthesized alone at the slow corner, the command
unit has 30,790 cells and 6,947 flops, with 58.4 ps of slack from the ring read's response into
the entry count (``make synth-dbc``).

Failures that no CQE reports become events with cause 10. The completion unit keeps the CQN and
event queue of each CQE write's tag, so a failed CQE write raises ``CQ_ERROR`` for its CQ. A failed
tag is marked until its event has an event slot, and the writer gives no new CQE a marked tag, so
any number of failures close together each keep their own CQ. Failures get the event slots ahead
of the item queue's events, so a steady stream of events cannot hold them back. The marks cost 32
flops and a priority pick. A CQE whose turn comes to a marked tag waits for that failure's event,
which needs no CQE to land.

The context cache keeps a failed QP or CQ fill in its miss entry and a failed write-back in its
write tracker, with their kind and number, and offers them to the completion unit one at a time,
fills first. Such an entry or tracker is not given to a new miss or write-back until the
completion unit has taken the failure, so the cache needs no note storage of its own (one flop
per entry), and a burst of failures slows new misses only once all four miss entries or all eight
trackers wait. A failed tracker no longer counts as a write-back under way, so a fill of the same
context does not wait for it. The completion unit takes these failures ahead of its intake, into
the event slots of its writer (see `Completions and events`_). Synthesized alone at the slow corner
(``make synth-ctx``), the context cache has 70,544 cells and 11,662 flops, against 71,419 and
11,670 with the two note registers it had before. Both versions miss alone, by 43.0 ps in the
address-handle cache's stale flags now and by 19.1 ps in a bank's read row before, on paths these
changes do not touch.

The completion unit also watches the B responses of its event entry and MSI writes, whose cookies
carry their queue and an MSI bit. A failed entry write sets that queue's ``EQ_ERR`` flag, and the
writer then drops and counts every event of that queue, as for a full queue, until software clears
``EQ_EN``. A failed MSI write sets ``MSI_ERR`` and changes nothing else. The flags are cleared
while ``EQ_EN`` is 0 and read back through ``EQ_CTRL``.

A failed placement write names its QP through a 32-entry table indexed by the low cookie bits,
which the DMA's 32-entry plain ring keeps unique (``cps_rsp_wrfail``). Each tag also has a bit for
a failure still to be posted, so every failure posts its own error request, and placement does not
reuse a tag whose failure is still waiting for the error queue. An epoch note of the command unit
for the tag's QP sets a third bit, which stops the failure from moving the QP. That covers a QP that
was destroyed and created again within a write latency, since every way to RESET moves the epoch.

A receive CQE leaves the responder as soon as the last write of its message is taken, about one
write latency before the answers come, so a failure has to reach it after it has gone. Every tag
is open from its write until the job that ends its message is posted. That job links the open tags
of its QP to the CQE's number, or closes them when the message has no CQE (a WRITE without
immediate), so a failure is only ever charged to its own message. A failure of a linked tag sets
the failed bit of the CQE's number in a 128-bit vector, and a failure of an open tag is kept until
the link copies it there. The CQE gets status 4 at once if its bit is set when it leaves. Otherwise
it leaves with its number in ``place_tag``, which the completion unit copies into reserved bits of
the CQE, and the DMA looks the bit up again when the CQE write leaves its park, after every B
response of its writes (see the DMA below). The responder sets the bit in the cycle after the
failed B response is reported. The data head passes the CQE's mark in that same cycle, the park
releases the CQE a cycle later and looks the bit up in the cycle after that, so the answer is
always in. A failed open tag blocks its reuse until its message ends,
so the failure cannot be lost. The first epoch note of its QP lifts the block but keeps the
failure, because a job of the old epoch can still be on its way to the post, and a second note
closes the tag.

The QP usually reaches ERR before the rest of a long message arrives, so for a SEND whose middle
packet failed the last packet is dropped and no CQE ever links the tag. We catch that case at the
post. A tag that is still open when its error request is queued sets ``msg_open`` in the request,
and the command unit turns it into ``recv_failed`` in the flush note when the QP holds a claimed
receive WQE (``place_kind`` is SEND on an RC or UC QP). The completion unit's flush then gives the
first receive request of the range, which is that claimed WQE, status 4 in place of 5. This works
with an SRQ too, since the claimed WQE is then the whole range. A WRITE with immediate takes its WQE
only at its last packet, so a failure before that marks nothing.

Numbers are given at push and must not wrap while the DMA may still look one up. The completion
unit and the park hold fewer than 60 CQEs between them, so a push waits while a CQE still in the
responder is 64 numbers behind the next one, which only a set-aside CQE can be. In that case a CQE
of another QP waits too, so an invalidation that is slower than 64 CQEs of other QPs makes
placement wait for it.
Requester completion takes the failures of its own placement writes from the same module and
fails the WQE whose data they carried, as described above.

Latencies and rates as built
----------------------------

The unit testbenches measure these figures and assert bounds on them. They are not the top-level
targets, which ``make perf`` measures.

.. list-table::
   :header-rows: 1
   :widths: 50 22 28

   * - Figure
     - Value
     - Measured by
   * - Context lock on a hit, from request to response
     - 6 cycles
     - ``dv/unit/ctx`` (hit_latency)
   * - Context peek on a hit
     - 5 cycles
     - ``dv/unit/ctx`` (hit_latency)
   * - Hits on the responder's context port, back to back
     - one accepted and one answered a cycle, five in flight
     - ``dv/unit/ctx`` (pipelined_hits)
   * - Posted requests on the responder's context port
     - one every other cycle
     - ``dv/unit/ctx`` (pipelined_hits)
   * - Translation lookup on a hit
     - 5 cycles
     - ``dv/unit/dma``, ``dv/unit/mtt``
   * - Read request to ARVALID, idle DMA
     - 3 cycles
     - ``dv/unit/dma``
   * - Builder's payload read to its first beat
     - 4 cycles, then one beat per cycle
     - ``dv/unit/dma`` (payload stream rate)
   * - ICRC stage, last beat in to CRC out
     - 6 cycles
     - ``dv/unit/pkt`` (infra)
   * - Receive buffer read
     - 2 cycles
     - ``dv/unit/pkt``
   * - Scheduler issue of 64 B inline SENDs over 64 QPs
     - 5.2 cycles per packet
     - ``dv/unit/sch`` (small_send_rate)
   * - Scheduler issue of 4 KB WRITE packets
     - 3.3 cycles apart
     - ``dv/unit/sch`` (write_stream)
   * - Scheduler, rewind request to retransmission payload read, 3-cycle translation
     - 12 cycles
     - ``dv/unit/sch`` (rewind_mid_message)
   * - Responder, 64 B SENDs over 64 QPs
     - 12.8 cycles per packet
     - ``dv/unit/rsp`` (throughput)
   * - Responder, 4 KB WRITE packets
     - 75.3 cycles per packet
     - ``dv/unit/rsp`` (throughput)
   * - CQEs behind 64 B placement writes at a 1 µs write latency
     - 32.8 million per second
     - ``dv/unit/dma`` (fence pipeline)
   * - Releasing B to the parked CQE's AW
     - 5 cycles
     - ``dv/unit/dma`` (fence pipeline)

The context cache hashes a QPN to its set by XOR-folding its 16 bits into slices of the set-index
width. CQ and SRQ numbers fold the same way, with the top set bit inverted for an SRQ, so CQ ``n``
and SRQ ``n`` never share a set. The cache keeps four misses in flight. The responder holds up to 32
packets in its intake while their receive WQEs are fetched, so SENDs to many QPs overlap the host
latency. The DMA keeps 32 reads in flight, one per AXI ID, 32 plain writes and 32 fenced writes, with 32
more fenced writes parked.

Unit borders and layout
-----------------------

Each unit is laid out alone from the engine's SDC, in which a border input arrives 1,200 ps into
the 3,000 ps cycle and a border output must leave 1,200 ps before its end. The border inputs also
meet a clock that the tree delays by 200 to 400 ps, so layout puts up to several hundred
picoseconds of hold buffers behind them. A unit therefore keeps its border paths short, and a few
places are built for it:

- The command unit drives its configuration ports (``dbc_cfg_o`` and the P_Key and GID tables)
  from a second copy of each register (``cps_dbc_cfg_reg``). The copy has no reset, stores the
  value inverted so that the flop's own output drives the port buffer, and loads whatever the
  register loads, so it follows the register from the first clock edge of reset on. Software
  reads back the register itself.
- Requester completion's lanes keep the context banks of their lock answer in registers of their
  own, apart from the banks that the decision writes, and the wheel registers the send note's QPN
  before it fans out to the 64-entry QPN table. Both take the context and scheduler ports off
  paths that hold repair would otherwise have to slow.
- The scheduler's issue stage works out whether it fires for both outcomes of the key check and
  lets the translation's status pick one, because the translation ready answers in the same cycle.
  The recovery block sums the head's first PSN and the end of a resumed retransmission after its
  load register. The wake list writes a slot's wake tick a cycle after the push, and the slot is
  not due in that cycle, so a wake whose tick has already passed leaves one cycle later than the
  push would allow.
- The read responder and the context cache take their ring and context bases from flops (see
  their sections), so a base that software writes takes effect a cycle later.

Budgets
-------

Throughput. The link carries 100 Gb/s, which is 37.5 B per cycle, or 0.59 beats. A 4,096 B WRITE
packet is 4,120 B with headers and ICRC, so payload can reach 99.4 Gb/s against the 95 Gb/s target. A
64 B SEND is 88 B, two beats. At 25 million packets per second the sender has 13 cycles per packet.

Landing buffer. A payload beat is held from its read issue until it is sent: one host latency
(about 1.0 µs), 0.19 µs while a 4 KB packet lands and 0.33 µs on the link, up to 1.62 µs in all. At
95 Gb/s that is 19.3 KB in use, which fits the 20 KB outside the retransmission reserve.

Host reads. At about 1.05 µs per read, 32 tags carry about 30 million reads per second. A 64 B SEND
whose payload is read from host memory costs 1.5 reads per packet, which caps the rate near 20
million packets per second. Inline, it costs half a read, so the small-message figure uses inline
SENDs.

Small-message rate as measured. ``make perf`` (``perf_message_rate_inline``) sends 64 B inline SENDs
over 64 QPs at 14.88 million packets per second on this version (16.40 on the version before,
about 20 cycles a packet), and the receiving engine's responder sets that pace. The breakdown
below is of the version before. Its figures were taken from cycle counters bound into the
responder and the builder for one run of that test (they are not kept in the repository). The lock
stage takes one packet at a time, and its context port carries one request at a time, alternating
the intake's peeks for later packets with the lock stage's own requests. A SEND Only spends about 7
cycles waiting for the port, mostly while a peek is answered, 6 for the locked read, 3 to classify
the packet, take its receive WQE and decide, and 4 to write the context back and unlock. The
32-entry intake stays full, the receive buffer fills, and the link holds the sender back. The
sending engine's scheduler and builder spend 90% of the run waiting for the link. Meeting 25 Mpps
(13 cycles) needs a context port that keeps several requests in flight, since the context cache
answers in order, and a lock stage that locks and reads the next packet's QP while the current one
is written back.

With the payload read from host memory (``perf_message_rate_dma``) the rate is 5.84 million packets
per second, about 57 cycles a packet. Each packet's payload read is issued as its job leaves the
issue stage, and the job then waits in order for the payload to land before the builder takes it.
The reads in flight are therefore bounded by the jobs held between the two points, two in the issue
stage's output buffer and four in the builder's request queue. A counter bound into the sending
engine for one run of the test saw 5.95 reads in flight on average and never more than six, so
each packet waits about 340 cycles (one host read) for six packets. More reads in flight would take
a deeper request queue, at 611 flip-flops a job.

.. list-table:: RAM budget at the default parameters
   :header-rows: 1

   * - RAM
     - Organization
     - Kbit
   * - Receive buffer
     - 256 x 512, 1R1W
     - 128
   * - Landing buffer
     - 384 x 512, 1R1W
     - 192
   * - QP context
     - 192 lines x three 256-bit one-port banks
     - 144
   * - CQ and SRQ context
     - 64 x 256
     - 16
   * - WQE store
     - 160 x 512, 1R1W, as banks of 128 and 32
     - 80
   * - Translation cache
     - 512 x 76 or less
     - 38
   * - Receive WQE cache
     - 32 x 256
     - 8
   * - Key cache
     - 32 x 224 or less
     - 7
   * - Address-handle cache
     - 32 x 184 or less
     - 6
   * - Read-response window (not built yet)
     - 32 x 192 or less
     - 6
   * - Total
     -
     - 625 of 640

The responder's intake has no line in this plan. It keeps 32 descriptors of 230 bits and 32
landed receive WQEs of 129 bits in 1R1W RAMs. The RAM wrapper maps a 32-word RAM onto the 32 x 46
register file, because one of those costs less than a 64 x 64 tile, so the descriptors take 5
macros (7.2 Kbit) and the landed WQEs 3 (4.3 Kbit). Before the descriptor was packed it was 356 bits
in 8 macros. ``make synth`` now reports 639.2 Kbit of macros for the whole engine, against 643.6
Kbit before.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Range
     - What scales with it
   * - ``CTX_ENTRIES``
     - 256
     - 32 to 1,024
     - QP and CQ/SRQ cache sets; the active table is a quarter
   * - ``MAX_QPS``
     - 65,536
     - 64 to 65,536
     - QPN checks and table bounds only
   * - ``RESP_RESOURCES``
     - 16
     - 1 to 16
     - per-QP responder depth
   * - ``XLATE_ENTRIES``
     - 512
     - 64 to 2,048
     - translation cache sets

Pipelined lock stage (not built yet)
------------------------------------

The context port now keeps several requests in flight (see `Context ports`_), but the responder
still issues one request at a time, so the small-message rate above is unchanged. The next change
rebuilds the responder's lock stage to lock and read the next packet's QP while the current packet
is decided, take the context from the stage ahead when both packets belong to one QP, and start the
key checks from the intake, four lookups in flight on its translation port (the checks from the
intake are built, and only key checks alone of READs and atomics overlap on the port, see the
responder's key checks). On paper a 64 B SEND
Only then takes 6 cycles in the lock stage (3 for the same QP), and the intake, which holds each
packet for about one host read, becomes the slowest stage at about 11 cycles against the 13 of the
target. That design, with its hazards, cycle tables, flop count and planned tests, is in
``pipeline_change.rst``, and its review is in ``design_review.rst``. It also needs the
``line_wanted`` output of the cache and the starved-set count of the tag stage, which are not built.

Rules for parts not built yet
-----------------------------

These rules come from the design review and the protocol models. They bind the read and atomic
responder, requester recovery and invalidation when those are built, and each has a planned test
in the test plan.

- Responses of one QP leave in PSN order. An ACK or NAK of a QP with a READ or atomic response
  pending is kept as owed in the responder bank and sent after that response. The requester treats
  an ACK or NAK beyond an unanswered READ or atomic as an implicit NAK for it.
- Requester rewinds leave responder jobs alone, although they move the epoch those jobs carry,
  and only the command unit's epoch notes drop them (see the read responder). A responder error
  stops the QP accepting new requests at once, but the QP enters ERR only after its pending
  responses and the error NAK have been sent, so a valid READ ahead of a bad WRITE still completes.
- Atomics execute from an execution queue that waits only on host memory, never on the read
  response window or the transmit path. While an atomic of a QP has not had its write acknowledged,
  the responder holds that QP's later SENDs and WRITEs, so a WRITE to the same address cannot
  overtake it and a later SEND cannot complete first.
- Every accepted atomic has a responder resource ring entry with a pending or done state, set to
  done together with the original value. A replay cache entry may be evicted once the acceptance
  write is acknowledged. A duplicate atomic that hits a pending entry, in the cache or in the ring,
  is dropped, because the original's response will answer it.
- After any rewind to an unanswered READ or atomic, implicit NAKs from a skipped response or from
  an ACK beyond it are ignored until the response at the rewound PSN arrives. The transport timer
  restarts when the retransmission is sent, not at the rewind.
