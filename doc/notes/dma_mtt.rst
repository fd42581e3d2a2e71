Host memory: DMA engine and translation unit
============================================

The DMA engine (``cps_dma``) is the only master on the host AXI4 port. Reads
from the units land either directly in the requesting unit, through the
shared response bus, or in the landing buffer, from which the packet builder
streams payload. Writes from the units are realigned to the host address and
ordered by a table of outstanding writes. The translation unit (``cps_mtt``)
checks memory keys and turns virtual ranges into physical segments, reading
key entries and page tables through the DMA.

Reads
-----

A read request names a byte range. The engine reads every 64 B line that the
range touches, so beat 0 is the line holding the first byte. Requests from
the five direct-landing ports and the payload port are taken round robin, one
per two cycles, so a stream of payload requests never starves context, WQE,
key or command reads.

Each accepted request takes one of the 32 tags, and every burst of the
request carries that tag as its AXI ID. Bursts are at most 64 beats and never
cross a 4 KB boundary. Because the bursts of one request share an ID, the
slave returns the request's beats in order, and the engine needs no reorder
buffer. Different requests complete in any order, and their beats may be
interleaved.

The response bus carries one beat per cycle with the client, cookie, beat
index (the line number within the request, modulo 64) and a last flag. A
request of more than 64 lines therefore repeats beat indices; only a 4096 B
read that starts off a line boundary has 65 lines.

Landing buffer
^^^^^^^^^^^^^^

The landing buffer has 384 slots of 64 B. A payload request is accepted only
when slots for all of its beats are free, and 65 slots (one 4 KB MTU off a
line boundary) are held back for requests with ``retx`` set. The ticket shown
on ``dma_sch_pay_ticket`` is taken from a free-ticket pool in advance, so the
scheduler learns it in the cycle of the handshake. Slots are taken from a
free-slot pool as beats arrive and are chained into a list per ticket. The
builder's read walks the list at one beat per cycle and returns each slot to
the pool as its beat leaves the buffer, and the next ticket starts in the
cycle after the last beat of the previous one.

A WQE read with ``land_odd`` set reserves one slot and one ticket for every
odd beat. Each even beat goes out on the response bus with the ticket of the
odd beat that follows it, and the odd beat lands under that ticket. When the
request ends on an even beat, that beat has no ticket. The last flag is on
the last beat that goes out on the bus.

A ticket read, discard or free starts only once the ticket has fully landed.
The read and free ports each enter through a two-entry register slice, so
their readies come from flops and never depend on the request in the same
cycle. A request whose ticket has not landed waits at the head of its slice.
A discard walks the list without reading the data.

========================================  ==================================
Figure                                    Value
========================================  ==================================
Read tags (requests in flight)            32
Request valid to ARVALID, idle engine     3 cycles
R beat to response bus                    2 cycles
Ticket read handshake to first beat       4 cycles
Payload stream rate                       1 beat per cycle, also across
                                          tickets
Landing slots, retransmission reserve     384, 65
========================================  ==================================

Writes
------

A write request gives the host address, the length, the byte offset of the
first data byte in the first source beat, a fence flag and a cookie. Its
``ceil((src_off + len) / 64)`` source beats follow on the data channel. The
engine takes one request at a time, round robin, and rotates each source
beat once as it arrives. An output beat is made of the rotated previous and
current source beats, so the data path runs at one beat per cycle. Output
beats are cut into bursts at 4 KB boundaries and at 64 beats, with strobes on
the first and last beat. Each burst's address is queued in the same cycle as
its first data beat. ``dma_<c>_wr_done`` pulses with the cookie when the last
B response of the request has arrived. Error responses (RRESP, BRESP) are not
reported.

The outstanding write table has 32 entries, one for each AXI write ID. A
request holds an entry from its acceptance until its last B response, and the
entry index is the AXI write ID of all its bursts. A new write waits for a
free entry.

Fences
^^^^^^

A fenced write (a CQE, and later an event entry or an MSI) goes to AW only
after every plain write accepted before it, from any client, has its last B
response. It does not wait for the B of earlier fenced writes, and plain
writes accepted after it may reach AW first.

A fenced request is accepted and realigned like any other and takes its table
entry at once. The entry records a wait mask with one bit for each plain
entry outstanding at that moment. When a write retires, we clear its bit in
every mask, and an entry with an empty mask is released. Instead of the plain
queues, the bursts of a fenced request go to a park, with their addresses in
a flop queue and their beats in a RAM. The head of the park goes to AW as
soon as its entry is released, ahead of any plain burst waiting then, so
fenced writes leave in the order they were accepted. An order queue, written
as each burst is passed to the AW register, tells W which source the next
burst's beats come from, so W keeps AW order.

Take a responder that writes payload P1 and CQE C1, then P2 and C2. C1's mask
holds P1 and whatever else was outstanding, and C2's mask holds P2 and P1 if
P1 has not retired. P2 passes C1 while C1 is parked. C1 goes when P1 retires
and C2 when P2 retires, whether or not C1's B has come back.

A full park stalls the realigner, and the requests behind the fenced one wait
with it. This cannot deadlock, because the head of the park waits only for
writes that have already left the realigner.

Each pair of a data write and its CQE keeps table entries busy for about
three B round trips: one for the data, and one each for the CQE parked and in
flight. With 32 entries and a 1 µs B latency this allows about 10 million
CQEs per second behind data writes, so the size of the table, not the fence,
bounds the CQE rate.

========================================  ==================================
Figure                                    Value
========================================  ==================================
Outstanding writes (AXI write IDs)        32
Park                                      16 burst addresses, 16 beats
                                          (16 × 577 bit RAM)
Releasing B to fenced AW, AWREADY high    3 cycles
64 data writes and CQEs, 333-cycle B      2,463 cycles, 8.7 million CQEs/s
========================================  ==================================

Read after write
^^^^^^^^^^^^^^^^

A read is compared with the table before it is accepted. If any outstanding
write touches a 64 B line of the read (either segment of a payload read), the
read is refused and its port is skipped until some write retires. Lines are
compared modulo 2^24 (1 GB of address), so a false match is possible but a
missed one is not. A write accepted in the same cycle as a read is treated as
later than the read. A parked fenced write holds its entry, so a read of its
lines waits for it like any other.

Rules for the clients
---------------------

* Every ``land_odd`` beat and payload beat needs a ticket, so ``land_odd`` is
  only honoured on the sch read port.
* A fenced write is not ordered after the B of an earlier fenced write. A
  client that needs that order, such as an MSI after its event entry, waits
  for the first write's done pulse before it asks for the second.
* A payload request has ``seg0_len`` of at least 1 and at most 65 beats in
  all. Its beats are the lines of segment 0 followed by the lines of
  segment 1. Segment 1 follows segment 0 byte for byte only when segment 0
  ends on a line boundary and segment 1 starts on one, which page splits
  from the translation unit always give.

Translation
-----------

Lookups from sch and rsp share one pipeline. Each port has at most one
lookup inside the unit, so answers come back in request order. A lookup
matches the key cache (32 entries, fully associative on the key index),
checks the entry, does the page arithmetic, and matches the translation
cache, where its answer is registered. On a hit in both caches the answer is
valid five cycles after the request handshake.

The translation cache holds ``XLATE_ENTRIES`` page frames as lines of eight
(one 64 B page-table line), four ways by ``XLATE_ENTRIES / 32`` sets. Each
line is tagged by key index, key generation and line number. Sharing one tag
among eight frames keeps the default cache at 32 Kbit. A tag per frame
would need about 130 bits per frame, 66 Kbit, beyond the SRAM budget. A
lookup that touches the upper half of a line queues a prefetch of the next
line when that line is still inside the region.

A miss in either cache allocates a slot or way as pending, sends one 64 B
read, and parks the lookup until a fill of that kind is installed. The key
cache picks its next victim (an empty slot, else the next slot round robin
that is neither locked nor filled since its last use) a cycle ahead, and
checks it again when a miss takes it. For one cycle after each key fill is
allocated there is no victim, and a key miss in that cycle retries. The key
table base and every page-table address must be 64 B aligned.

Checks are made in this order, and the first that fails gives the status:
key state valid, key byte, PD, rights (``need`` must be a subset of the
entry's rights), bounds (``va`` to ``va + len`` inside the region). There is
no key table size, so no index error is reported. A lookup of length 0 is
answered Ok with no segments and reads nothing. The first segment ends at the
page boundary (4 KB, or 2 MB when the entry's ``page_2m`` is set); the
second starts a page. Lookups must not be longer than 4096 bytes.

Key entries whose state is not valid are used only by the lookups that read
them and are then dropped from the cache, so a key that software registers
later is read afresh.

Invalidation
^^^^^^^^^^^^

An invalidation from dbc finds the key in the cache, filling it if needed,
and locks its slot. Lookups that reach the key stage while the slot is
locked wait. If a fill of the key is already in flight when the invalidation
arrives, the slot is locked anyway, so that fill's data serves no lookup
before the invalidation has acted on it. The invalidation fails (``ok`` = 0)
when the entry is not valid, the key byte differs, or ``check_pd`` is set and
the PD differs. Otherwise the slot is marked invalid with the next
generation, pending page-table fills of the key are poisoned, and bytes 3 to
6 of the host entry are rewritten: the state (invalid), the rights byte and
the page-size byte as cached, with their reserved bits cleared, and the new
generation. The answer is sent after that write's B response, and the slot
is then emptied, so the next lookup of the key reads the host entry. When the
generation wraps to 0 every translation line is dropped, so a line left from
256 invalidations earlier can never match again. Software that registers a
key again at the same index must keep the generation field that the engine
wrote.

Lookups translated before an invalidation
"""""""""""""""""""""""""""""""""""""""""

A lookup is judged by the key state it sees when it passes the key stage.
Lookups that passed that stage before the invalidation locked the slot are
answered from the old entry, even if their answer is delivered after the
invalidation was accepted. Every lookup that reaches the key stage after the
lock, including a lookup that was parked on a fill and runs again, fails
with a state error. Once ``mtt_dbc_inv_rsp`` has been given, every later
lookup of the key fails. The unit does not track what its clients do with
answers they already hold: a placement write translated before the
invalidation may still be issued after the invalidation's answer, and only
the fenced CQE that follows it is ordered behind it.
