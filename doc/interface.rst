cps_engine interface
====================

This is what software and the link layer see of ``cps_engine``: its ports, registers, doorbells,
commands and host-memory layouts, and the outcome wherever two requests meet on one object. It is
written so that a testbench and a driver can be built from it alone. The design behind it is in
``design.rst``.

Ports and timing
----------------

Every port is synchronous to ``clk`` (333 MHz). All channels follow the AXI valid/ready rules: a
transfer happens on a rising edge where both are high, an asserted valid stays asserted with stable
payload until the transfer, and no valid waits for ready.

.. list-table::
   :header-rows: 1
   :widths: 28 8 14 50

   * - Port
     - Dir
     - Width
     - Use
   * - ``clk``
     - in
     - 1
     - The only clock.
   * - ``rst_n``
     - in
     - 1
     - Active low. Asserts asynchronously and is released through a two-flop synchronizer.
   * - ``s_axil_*``
     - slave
     - 16 address, 32 data
     - AXI4-Lite: registers, doorbells, commands and counters.
   * - ``m_axi_*``
     - master
     - 64 address, 512 data, 5 ID
     - AXI4 host memory: contexts, WQEs, payload, CQEs, key and page tables, rings, event
       entries and MSI writes.
   * - ``m_axis_tx_*``
     - master
     - 512 data, 64 keep
     - Link transmit. ``tdata``, ``tkeep``, ``tlast``.
   * - ``s_axis_rx_*``
     - slave
     - 512 data, 64 keep
     - Link receive. ``tdata``, ``tkeep``, ``tlast``, ``tuser``.

The AXI4 master issues INCR bursts of full 64 B beats (``size`` 6), at most 64 beats long, never
crossing a 4 KB boundary. Writes of a partial line use ``wstrb``. Read IDs are tags 0 to 31 and
responses with different IDs may come back in any order. ``rready`` and ``bready`` are high
whenever the engine is out of reset, so the host never sees read data held back.

Write IDs 0 to 15 carry placement, context, ring and key-table writes, and IDs 16 to 31 carry CQEs,
event entries and MSI writes. Several writes may be outstanding on one ID, and their B responses
must come back in AW order, as AXI4 requires. A CQE, event entry or MSI write is issued only after
the B response of every placement write accepted before it, so software that sees a CQE also sees
the data it reports. Context, ring and key-table writes do not hold it back, because software does
not read those while the engine owns them.

A read or write response other than ``OKAY`` is never ignored. It is counted in ``HOST_ERRORS``,
once per request however many bursts failed, and a read and a write that fail in the same cycle
both count. The unit that asked for the access acts on it as the table below gives. Data of a
failed read is never used. Where a WQE reports the failure it completes with status 2, local QP
operation error, which is the completion status the IBA gives for an internal error found while a
work request is processed, and the QP goes to ERR with ``QP_FATAL`` cause 7 (to SQE, with no event,
for a send-side error of a UC or UD QP, as for any other send error). A failure that no CQE can
report raises an event with cause 10 (host bus error) instead.

.. list-table:: Reaction to a failed host access
   :header-rows: 1
   :widths: 28 72

   * - Access
     - Outcome
   * - Send WQE read
     - The WQE is not sent. It completes with status 2, byte length 0 and opcode 0, and
       the QP goes to ERR (cause 7). A failed inline payload slot is handled as a payload read.
   * - Payload read of a request packet
     - The packet leaves with its ICRC inverted, so the peer drops it (``DROP_ICRC``). On RC the
       oldest unacknowledged WQE completes with status 2, because the peer has acknowledged none of
       the packets from there on, and the QP goes to ERR (cause 7). A UC or UD send completes with
       status 2 once its first failed packet has been built, and the QP goes to SQE. This holds
       for any number of QPs whose messages fail at once. Packets of the message after the failed
       one may still be sent until the QP has moved, and the peer drops them as a UC message with
       a PSN gap. Their payload may be read after the CQE is written.
   * - Payload read of a READ response
     - The response leaves with its ICRC inverted. The requester recovers by its own timeout.
   * - Receive WQE read
     - The SEND that needs the WQE completes it with status 2, nothing is placed, the peer gets a
       remote operational error NAK (code 3) on RC, and the QP goes to ERR (cause 7).
   * - Placement write
     - Every failed write moves its QP to ERR with ``QP_FATAL`` cause 10, each failure on its own.
       The receive CQE of the message that the write belonged to is written with status 4 (local
       protection error) and ``inv_valid`` = 0 in place of status 0, however late the error comes,
       because the CQE write waits for the B responses of the placement writes before it. It is
       never written with status 0, and the failure of another message, of the same QP or not,
       never gives a CQE status 4. If the QP reaches ERR before the message's last packet, the
       last packet is dropped, and the flush completes the receive WQE that the SEND had taken
       (from the RQ or the SRQ) with status 4 and ``byte_len`` 0, also when the QP owes its flush.
       On an RQ the WQEs behind it get status 5, and on an SRQ they stay with the SRQ. A WRITE
       with immediate cut that way had taken no WQE, so every WQE posted to the RQ gets status
       5. A WRITE without immediate has no CQE, so only the QP moves. A
       failure of a QP whose epoch the command unit has moved since the write (an error, a reset or
       a destroy) moves nothing, so a QP created again with the same number is never the one
       moved.
   * - READ response or atomic result write at the requester
     - The WQE completes with status 4, local protection error, once its last response is placed,
       and the QP goes to ERR with ``QP_FATAL`` cause 8 (see READ responses and atomic ACKs).
   * - Key entry read
     - The entry is taken as free, so the lookup fails as a key in the invalid state (the outcome
       is that of any key check that fails).
   * - Page-table read
     - Every lookup that waited for the line fails as a failed key check does, with the access
       error of its kind: a local buffer completes its WQE with status 4 (local protection error)
       and the QP goes to ERR, and a remote request gets a remote access error NAK. The next
       lookup of the line reads it again, so a line that keeps failing holds no lookup.
   * - Key entry write of an invalidation
     - The invalidation fails: ``DEREG_MR`` ends with status 0x11 and a SEND with Invalidate
       completes as a failed invalidation. The engine's copy of the key is not changed, and later
       lookups read the entry as host memory holds it.
   * - QP context read
     - The failed bank is taken as zeros, so a QP whose common bank failed is in RESET.
       ``QP_FATAL`` is raised with cause 10, and the QP is not moved to ERR.
   * - CQ context read
     - The CQ is taken as being in its error state, so its completions are discarded and counted,
       and ``CQ_ERROR`` is raised with cause 10.
   * - SRQ context read
     - The SRQ is taken as not valid. No event is raised.
   * - QP or CQ context write-back
     - ``QP_FATAL`` or ``CQ_ERROR`` is raised with cause 10.
   * - Address-handle read
     - Lookups of the handle answer bad until it is evicted or invalidated, so a send that uses it
       completes with status 2 and the QP goes to ERR (cause 7).
   * - CQE write
     - ``CQ_ERROR`` is raised for the CQ with cause 10. The CQ stays as it was.
   * - Command parameter block read
     - The command ends with status 0x14 and changes nothing.
   * - Deferred send ring entry read
     - The entry is dropped and ``DEFER_RING_ERROR`` is raised with the entry's ring index and
       cause 10. It is not read again. Software queues its QP again with ``REQUEUE_QP`` (see
       `Deferred send ring`_).
   * - Deferred send ring write
     - ``DEFER_RING_ERROR`` is raised with the entry's ring index and cause 10, and the engine
       appends the QP again. The entry pops later with whatever the host holds there.
   * - Deferred request ring entry write
     - The QP whose request the entry holds goes to ERR with ``QP_FATAL`` cause 10. The entry is
       dropped unused when its turn comes, whatever the host holds there (see `Deferred request
       ring`_).
   * - Deferred request ring entry read
     - The entry is dropped and ``DEFER_READ_RING_ERROR`` is raised with the entry's ring index and
       cause 10. It is not read again. A dropped new atomic also moves its QP to ERR with
       ``QP_FATAL`` cause 10 (see `Deferred request ring`_).
   * - Event entry write
     - ``EQ_ERR`` of the queue is set, and the queue drops its events until ``EQ_EN`` is cleared
       and set again (see `Failed event writes`_).
   * - MSI write
     - ``MSI_ERR`` of the queue is set. MSIs go on being written.

The context cache, the completion unit, the doorbell unit, translation, the read responder and
the packet builder report every failure, however many come close together. A failure that comes while an earlier
one still waits for its event or ERR request waits behind it (see Known issues for the responder,
which still keeps one).

Each link stream carries one whole packet per ``tlast``, from the first LRH byte through the ICRC,
with no VCRC. Byte 0 of a packet is ``tdata[7:0]`` of its first beat. ``tkeep`` is all ones on
every beat but the last, where it is contiguous from byte 0. On transmit, once a packet's first beat
is valid its beats follow on consecutive cycles unless ``tready`` is low. On receive, ``tuser`` on
the last beat marks a packet the link layer found bad, and the engine drops it. The receive stream
is back-pressured only when the 16 KB receive buffer is full.

Reset
-----

While reset is asserted every ``valid`` and ``ready`` output is low, so no port accepts a transfer
while the logic behind it is in reset. A reset discards all on-chip state, including dirty context
lines, queued packets and outstanding reads, and returns every register to its reset value. An AXI4
transaction that was outstanding when reset asserted is abandoned, so the host-memory model must
tolerate lost responses. ``rst_n`` also resets the far ends of the AXI4, AXI4-Lite and stream ports
(the host interconnect, the AXI4-Lite master and the link layer), so no response, write beat or
stream beat of a transfer begun before the reset reaches the engine afterwards. Software re-creates
its QPs, CQs, SRQs and address handles after a reset. The peer sees a QP that stops answering, and
its requests time out.

Every port is ready to take a transfer from the third rising edge of ``clk`` after ``rst_n`` rises,
the two-flop synchronizer taking the first two. The engine issues nothing on the host port until a
doorbell, command or received packet asks for it.

Registers
---------

All registers are 32 bits wide and decoded on address bits 15:2. Write address and write data may
arrive in either order. One write and one read are in flight at a time, and a read returns its data
two cycles after the AR handshake. Read-write registers honour ``wstrb`` byte by byte. An unmapped
address answers a read with zero and ``SLVERR``, and a write with ``SLVERR`` and no change. A write
to a read-only register is ignored and answered ``OKAY``. A read of a doorbell returns zero.

.. list-table::
   :header-rows: 1
   :widths: 14 20 10 12 44

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x43500100
     - Engine identifier.
   * - 0x004
     - ``CTRL``
     - RW
     - 0
     - Bit 0 enables the engine.
   * - 0x008
     - ``STATUS``
     - RO
     - 0
     - Bit 0 a command runs, 1 the doorbell queue is not empty, 2 the deferred send ring is not
       empty, 3 the context sequencer is busy, 4 a deferred-ring write awaits its response.
   * - 0x010
     - ``PORT_LID``
     - RW
     - 0
     - Base LID in bits 15:0, whose low LMC bits are zero, and LMC in bits 18:16.
   * - 0x014
     - ``QP_LIMIT``
     - RW
     - ``MAX_QPS``
     - Bits 16:0. QPNs at or above it are refused. A larger value is stored as ``MAX_QPS``.
       A QP that holds a scheduler entry when the limit is lowered below it still has its send
       state written back when the entry leaves.
   * - 0x018
     - ``TIMER_TICK``
     - RW
     - 1365
     - Bits 15:0, timer tick in cycles (4.096 us at the reset value).
   * - 0x01C
     - ``RECOVERY_LEAD``
     - RW
     - 400
     - Bits 15:0, how many cycles before its expiry tick the transport timer is checked.
   * - 0x024
     - ``DEFER_READ_LOG_SIZE``
     - RW
     - 0
     - Bits 4:0. The deferred request ring holds 2^n entries of 128 B. A value above 16 is stored
       as 16.
   * - 0x040 to 0x07C
     - table bases
     - RW
     - 0
     - Low and high words, in this order: QP context, CQ context, SRQ context, address handle,
       memory key, responder resource ring, deferred send ring, deferred request ring. The last
       is 128 B aligned.
   * - 0x080 + 0x20n, 0x084 + 0x20n
     - ``EQ_BASE_LO``, ``_HI``
     - RW
     - 0
     - Base address of event queue ``n`` (0 to 3). Bits 3:0 are ignored.
   * - 0x088 + 0x20n
     - ``EQ_CTRL``
     - RW
     - 0
     - Bits 3:0 ``LOG_SIZE``, event queue ``n`` holds 2^``LOG_SIZE`` entries. Bit 8 ``EQ_EN``
       enables its event entries. Bit 9 ``MSI_EN`` enables its MSI writes. Bit 10 ``EQ_ERR``
       (read-only) is set when an entry write of the queue failed, and bit 11 ``MSI_ERR``
       (read-only) when an MSI write failed. Both stay set until software writes ``EQ_EN`` = 0.
   * - 0x08C + 0x20n
     - ``EQ_CI``
     - RW
     - 0
     - Bits 15:0, consumer index of event queue ``n``, written by software.
   * - 0x090 + 0x20n, 0x094 + 0x20n
     - ``MSI_ADDR_LO``, ``_HI``
     - RW
     - 0
     - Host address of the MSI write of event queue ``n``. Bits 1:0 are ignored.
   * - 0x098 + 0x20n
     - ``MSI_DATA``
     - RW
     - 0
     - The 32-bit value of the MSI write of event queue ``n``.
   * - 0x100 + 16i + 4w
     - ``GID[i]``
     - RW
     - 0
     - Sixteen source GIDs. Word ``w`` = 0 holds GID bits 127:96, ``w`` = 3 bits 31:0.
   * - 0x200 + 4i
     - ``PKEY[i]``
     - RW
     - 0xFFFF for ``i`` = 0, else 0
     - Sixteen P_Keys in bits 15:0. Bit 15 is the membership bit (1 full, 0 limited). An entry
       whose low 15 bits are zero never matches.
   * - 0x400
     - ``SQ_DOORBELL``
     - WO
     -
     - QPN in bits 15:0, new SQ producer index in bits 31:16.
   * - 0x404
     - ``RQ_DOORBELL``
     - WO
     -
     - QPN in bits 15:0, new RQ producer index in bits 31:16.
   * - 0x408
     - ``SRQ_DOORBELL``
     - WO
     -
     - SRQN in bits 15:0, new producer index in bits 31:16.
   * - 0x40C
     - ``CQ_DOORBELL``
     - WO
     -
     - CQN in bits 15:0, new consumer index in bits 31:16.
   * - 0x410
     - ``CQ_ARM``
     - WO
     -
     - CQN in bits 15:0, arm type in bits 17:16 (0 none, 1 any, 2 solicited).
   * - 0x414
     - ``SRQ_ARM``
     - WO
     -
     - SRQN in bits 15:0, new SRQ ``limit`` in bits 31:16 (0 disarms).
   * - 0x500
     - ``CMD_OPCODE``
     - RW
     - 0
     - Bits 7:0. A write starts the command.
   * - 0x504
     - ``CMD_OBJECT``
     - RW
     - 0
     - QPN, CQN, SRQN, address-handle number or key.
   * - 0x508, 0x50C
     - ``CMD_PARAM_LO``, ``_HI``
     - RW
     - 0
     - Host address of the parameter block.
   * - 0x510
     - ``CMD_STATUS``
     - RO
     - 0
     - Bits 7:0, status of the last command.
   * - 0x514
     - ``CMD_RESULT``
     - RO
     - 0
     - Result of the last successful ``QUERY_QP``: the QP state in bits 2:0 and ``flush_owed`` in
       bit 3.
   * - 0x800 + 4i
     - ``COUNTER[i]``
     - RO, write clears
     - 0
     - Counters 0 to 27, saturating at 2^32 - 1. A pulse in the cycle of a clear is kept.

Doorbells
---------

A producer index counts WQEs posted, modulo 2^16. Software writes the WQEs into the ring first and
then rings the doorbell. The slot of index ``i`` is ``i mod 2^size``. A doorbell enters an
8-entry queue and its B response does not wait for the context update. When the queue is full the
write is held off. Doorbells are applied in the order written, each under the lock of its context.

.. list-table::
   :header-rows: 1
   :widths: 12 22 30 36

   * - Doorbell
     - Context change
     - Effect
     - Dropped and counted (counter 20) when
   * - SQ
     - ``sq_pi``
     - The scheduler is told, if the QP is in RTS.
     - QPN at or above ``QP_LIMIT``, or the QP is in RESET
   * - RQ
     - ``rq_pi``
     -
     - QPN at or above ``QP_LIMIT``, or the QP is in RESET
   * - SRQ
     - SRQ ``pi``
     -
     - the SRQ's ``valid`` bit is clear
   * - CQ
     - CQ ``ci``
     -
     - the number is refused
   * - CQ_ARM
     - CQ ``arm``
     - Arms the CQ for one completion event (see Events).
     - the number is refused
   * - SRQ_ARM
     - SRQ ``limit``
     - Arms the SRQ limit event (see Events).
     - the SRQ's ``valid`` bit is clear

An index that is not ahead of the context's value in ring order, that is, where (new - old) mod
2^16 is not between 1 and 2^15 - 1, is ignored without counting. Two doorbells for one queue that
arrive out of order are therefore harmless, and the larger index wins. An SQ doorbell to a QP that
is not in RTS only records the index. The scheduler hears of the work when a ``MODIFY_QP`` moves the
QP into RTS.

Commands
--------

Software writes ``CMD_OBJECT`` and the parameter address, then ``CMD_OPCODE``. ``CMD_STATUS`` reads
0x01 (busy) until the command ends. While a command runs, writes to the mailbox are ignored.
A failed command changes nothing.

.. list-table::
   :header-rows: 1
   :widths: 8 18 74

   * - Code
     - Command
     - Effect
   * - 0x00
     - ``NOP``
     - Ends with success.
   * - 0x01
     - ``CREATE_QP``
     - Object is the QPN. The 128 B parameter block (128 B aligned) gives the context. The
       engine locks the QP's current context (the cached line, or the QP context table entry,
       which ``DESTROY_QP`` wrote back) and replaces all three banks. It sets ``state`` = RESET,
       ``epoch`` = the old context's ``epoch`` plus one (modulo 256), ``una_psn`` = ``next_psn``,
       ``retry_left`` and ``rnr_retry_left`` from their initial values, and clears its own
       run-time fields.
   * - 0x02
     - ``MODIFY_QP``
     - Object is the QPN. Locks the QP, reads the 128 B block and applies the fields that the mask
       selects, after checking the state transition.
   * - 0x03
     - ``DESTROY_QP``
     - Moves the QP to RESET, writes its context back to host memory and drops it from the cache.
       A QP that still holds a scheduler entry is written back only after the entry has left with
       its send state, so the command stays busy until the QP's queued packets have left.
   * - 0x04, 0x05
     - ``CREATE_CQ``, ``DESTROY_CQ``
     - Installs the 32 B CQ context from the block (32 B aligned), or writes it back and drops it.
   * - 0x06, 0x07
     - ``CREATE_SRQ``, ``DESTROY_SRQ``
     - The same for an SRQ. Create sets ``valid`` and destroy clears it.
   * - 0x08, 0x09
     - ``CREATE_AH``, ``DESTROY_AH``
     - Software writes the address handle into its table first. Both drop any cached copy.
   * - 0x0A
     - ``DEREG_MR``
     - Object is the key. Invalidates the region as described in `Memory invalidation`_.
   * - 0x0B
     - ``QUERY_QP``
     - Object is the QPN. Locks the QP and writes its state and ``flush_owed`` to ``CMD_RESULT``.
       It changes nothing, and a QPN at or above the limit ends with status 0x11.
   * - 0x0C
     - ``REQUEUE_QP``
     - Object is the QPN. Locks the QP, and if its ``in_defer_ring`` is set, appends it to the
       deferred send ring again (see `Deferred send ring`_). A QP with the flag clear is left
       as it is. A QPN at or above the limit ends with status 0x11.

.. list-table:: Command status
   :header-rows: 1

   * - Value
     - Meaning
   * - 0x00
     - No command since reset
   * - 0x01
     - Busy
   * - 0x02
     - Success
   * - 0x10
     - Unknown opcode
   * - 0x11
     - Bad object: number at or above the limit, refused by the context cache, or a key the
       translation unit refuses
   * - 0x12
     - Illegal state transition
   * - 0x13
     - Bad parameter: block misaligned, ``svc`` = 3 or ``mtu`` outside 1 to 5
   * - 0x14
     - Host error: the read of the parameter block was answered with a response other than
       ``OKAY``

A QP parameter block holds a 256-bit mask in bytes 0 to 31, then the common, requester and responder
banks in the context layout. ``MODIFY_QP`` changes only the fields whose mask bit is set. Mask bit
``n`` is bit ``n mod 8`` of byte ``n / 8``. Bits 22 to 255 are ignored, and the fields that the
engine owns are never changed.

.. list-table:: MODIFY_QP mask bits
   :header-rows: 1
   :widths: 8 20 72

   * - Bit
     - Name
     - Fields
   * - 0
     - STATE
     - ``state``
   * - 1
     - SVC
     - ``svc``
   * - 2
     - MTU
     - ``mtu``
   * - 3
     - PKEY_INDEX
     - ``pkey_index``
   * - 4
     - REMOTE_QPN
     - ``remote_qpn``
   * - 5
     - AHN
     - ``ahn``
   * - 6
     - PD
     - ``pd``
   * - 7
     - RQ_RING
     - ``rq_base``, ``rq_log_size``, ``use_srq``, ``srqn``
   * - 8
     - RQ_INDEX
     - ``rq_pi``, ``rq_ci``
   * - 9
     - CQS
     - ``recv_cqn``, ``send_cqn``
   * - 10
     - SIG_ALL
     - ``sig_all``
   * - 11
     - MIN_RNR_TIMER
     - ``min_rnr_timer``
   * - 12
     - SQ_RING
     - ``sq_base``, ``sq_log_size``
   * - 13
     - SQ_INDEX
     - ``sq_pi``, ``sq_ci``, ``send_idx``, ``send_offset``
   * - 14
     - SQ_PSN
     - ``next_psn``, and ``una_psn`` gets the same value
   * - 15
     - MAX_RD_ATOMIC
     - ``max_rd_atomic``
   * - 16
     - RETRY
     - ``retry_init``, and ``retry_left`` gets the same value
   * - 17
     - RNR_RETRY
     - ``rnr_retry_init``, and ``rnr_retry_left`` gets the same value
   * - 18
     - TIMEOUT
     - ``timeout``
   * - 19
     - RQ_PSN
     - ``epsn``
   * - 20
     - MSN
     - ``msn``
   * - 21
     - QKEY
     - ``qkey``
   * - 22
     - RESP_DEPTH
     - ``resp_depth``

The QP states are RESET (0), INIT (1), RTR (2), RTS (3), SQD (4), SQE (5) and ERR (6). The legal
transitions are RESET to INIT, INIT to INIT, INIT to RTR, RTR to RTS, RTS to RTS, RTS to SQD, SQD to
RTS, SQD to SQD, SQE to RTS, any state to ERR and any state to RESET. Without mask bit 0 the
requested state is the current one, so a change of attributes alone is refused in RTR and SQE. SQE
is entered only through an error. The transition is checked before the parameters.

Entering RESET, SQE or ERR from another state increments the QP's epoch, so that its queued packets
are dropped. Entering RTS from another state tells the scheduler of any posted WQEs.

Errors found by the engine move the QP to ERR, or to SQE for a send-side error on a UC or UD QP.
An error for a QP already in RESET or ERR is ignored.

SQD
~~~

``MODIFY_QP`` from RTS to SQD stops the send queue at a message boundary. A message whose first
packet the scheduler has made into a transmit job is finished, though that packet may still wait in
the scheduler and the builder. A retransmission that a NAK or a timeout asks for is still sent, and
no later WQE is started. WQEs posted in SQD wait. When every WQE started
before the boundary has been retired (acknowledged on RC, completed on UC and UD), the engine raises
``SQ_DRAINED`` for the QP, once, behind the CQEs of those WQEs. A QP with nothing outstanding raises
it right after the command. The receive side works as in RTS.

``MODIFY_QP`` from SQD to SQD may change any field that the mask selects. The scheduler loads the
fields it keeps (``mtu``, ``ahn``, ``pkey_index``, ``remote_qpn``, ``pd``, ``timeout``,
``max_rd_atomic``, the send ring) when it next admits the QP, which after ``SQ_DRAINED`` is the
return to RTS, so software changes them after the event. ``MODIFY_QP`` from SQD to RTS resumes at
the first WQE not started. Going back to RTS before the event cancels it.

For example, a QP that has sent packets 1 to 3 of a 5-packet WRITE (WQE 7) when it enters SQD sends
packets 4 and 5, starts no WQE 8, and raises ``SQ_DRAINED`` after the CQE of WQE 7.

A QP that waits out an RNR NAK or a parked transport timeout when it enters SQD still sends at its
wake tick. It sends again from the PSN it went back to, finishes every message that it had started
before the wait, and raises ``SQ_DRAINED`` once they are acknowledged. For example, a QP whose SEND
in WQE 3 draws an RNR NAK after WQEs 3 and 4 were sent, and which enters SQD during the wait, sends
WQEs 3 and 4 again at its wake tick, starts no WQE 5, and raises ``SQ_DRAINED`` after the CQE of
WQE 4.

Epoch
~~~~~

The epoch is never reset. ``CREATE_QP`` carries it on from the QP's previous context, so a transmit
job, a receive WQE cache entry or a context line stamped by a destroyed QP never matches the QP
created in its place, unless 256 epoch changes happen while the stale item is still queued. The
destroyed QP's send state is never written into the new QP's context.

A request packet whose epoch moves before its first beat is valid on the transmit stream is not
sent, and one whose first beat has left is sent whole. A response (ACK, NAK, READ response or atomic
ACK) is dropped for its epoch only until the builder takes it, because an error NAK moves its own QP
to ERR as soon as it has been taken, and it must still be sent. Once the DMA has taken a payload read from the
scheduler, the read is issued and its landing buffer space is used by exactly that packet or given
back after the read has landed, so a stale packet never leaks landing space or hands its payload to
another packet.

Flush
~~~~~

The reference documents give the work request, WQE and CQE model (*InfiniBand transport layer:
QP, segmentation and reassembly, transport services and partitions*, section 3) but not the QP
state machine or the flush, so the rules below are our own, after the usual verbs behaviour.

A QP that enters ERR from INIT, RTR, RTS, SQD or SQE, by an error or by ``MODIFY_QP``, flushes its
queues. In the same context update as the state change, ``sq_ci`` is set to ``sq_pi`` and, unless
the QP uses an SRQ, ``rq_ci`` to ``rq_pi``. Every WQE that these indices skip, outstanding or only
posted, gets a flush-error CQE. If an error moved the QP (not for ``MODIFY_QP``), the completion
unit raises ``QP_FATAL``. Its entry is written after the B responses of the QP's CQEs written before
the error, and the flush-error CQEs may be written before or after it. The completion unit writes,
in this order:

1. one CQE per send WQE from the old ``sq_ci`` to ``sq_pi`` - 1, in ring order, on ``send_cqn``;
2. one CQE per receive WQE from the old ``rq_ci`` to ``rq_pi`` - 1, in ring order, on
   ``recv_cqn`` (none for a QP on an SRQ, whose WQEs stay with the SRQ), preceded by the CQE of
   the receive WQE that a SEND still in progress has claimed, described below;
3. for a QP on an SRQ, the ``LAST_WQE_REACHED`` event.

A SEND First claims its receive WQE, and ``rq_ci`` (or the SRQ's ``ci``) moves past it, but its
CQE waits for the SEND Last. If the QP enters ERR while an RC or UC SEND is in progress
(``place_kind`` 1 in the responder bank), that WQE is outstanding too, and it gets a flush-error CQE
ahead of the posted ones. Its index is the one the responder keeps in the low 16 bits of ``qkey``.
On an RQ it is the WQE just before the old ``rq_ci``, so step 2 starts one WQE earlier. On an SRQ
it is the SRQ WQE that the SEND took, and it is the only receive CQE of the flush. For example, an
RC QP with ``rq_ci`` 1 and ``rq_pi`` 3 whose SEND First took WQE 0, and whose last packet never
came, gets flush-error CQEs for receive WQEs 0, 1 and 2 when it enters ERR.

A UC or UD QP that enters SQE flushes its send queue the same way (step 1 only), and its receive
queue keeps working. A QP that leaves RESET for ERR has nothing posted and flushes nothing.

Flush-error CQEs are written for every WQE, signaled or not, and they follow every completion of
the QP that was under way when it changed state: send completions of WQEs retired before the
change, and receive completions of packets checked before it. WQEs posted while the QP stays in ERR
(either queue) or in SQE (send queue) are flushed by their doorbell, which moves both indices to the
new producer index. Their flush-error CQEs follow those of earlier flushes of the QP. Packets that arrive
for a QP in ERR are dropped and counted in ``DROP_QP_STATE``, and its ACKs in ``ACK_DROPS``.

A flush-error CQE follows the rules of any other CQE. On a CQ in error it is discarded and counted
in ``CQ_DISCARDS``. If it finds its CQ full, the CQ enters its error state, raises ``CQ_ERROR``
and moves its QP to ERR with cause 6. A QP already in ERR is left as it is. A UC or UD QP whose SQE
flush overflows its CQ goes from SQE to ERR, raises ``QP_FATAL`` and then flushes its receive queue
and any send WQEs posted since the SQE.

For example, a QP with ``sq_ci`` 10, ``sq_pi`` 13, ``rq_ci`` 4 and ``rq_pi`` 6 that exhausts its
retries gets the CQE of WQE 10 with status 12, then flush-error CQEs for send WQEs 11 and 12 and
receive WQEs 4 and 5, and ``QP_FATAL`` with cause 2, whose entry follows the B response of the CQE
of WQE 10 and may land before or after the flush-error CQEs. A later SQ doorbell with index 15 adds
flush-error CQEs for send WQEs 13 and 14.

The command unit hands the completion unit one flush at a time. A QP that needs a flush while the
one before is still waiting to be taken owes it. Its state and epoch change at once, but ``sq_ci``
and ``rq_ci`` keep their values, ``flush_owed`` is set with the QP-fatal cause in ``flush_cause``,
and the QP is appended to the deferred send ring. When its entry pops, the flush is handed over for
the ranges from the consumer indices to the producer indices at that time, in the order given
above, and the indices move. Until then:

- a doorbell of the QP moves only its producer index, and the owed flush covers the new WQEs;
- an error that moves the QP from SQE to ERR makes the owed flush cover both queues, with the
  ``QP_FATAL`` event of that error;
- ``MODIFY_QP`` to RESET drops the owed flush, and no CQE is written for it;
- ``MODIFY_QP`` from SQE to RTS is refused with status ``BAD_STATE``, and software retries it once
  the flush-error CQEs of the SQE have started to arrive.

An owed flush can therefore be written after the flushes of QPs that entered ERR after it. The
order within one QP is kept. An owed flush into ERR keeps the receive WQE that a SEND had claimed
when the QP entered ERR, and its status (step 2 above, and the placement write in `Ports and
timing`_), so it writes the same CQEs as a flush handed over at once.

A QP that is not queued finds the ring full only when the ring holds entries of destroyed QPs,
second entries of ``REQUEUE_QP`` or entries of failed writes (see `Deferred send ring`_). Its
state, epoch and owed flush are written at once all the same, and the engine appends it once pops
have made room, so its flush is handed over when that entry pops. Any number of QPs can wait for
an entry this way, and error requests, doorbells and commands are taken meanwhile.

Deferred send ring
------------------

The ring holds ``MAX_QPS`` entries of 4 B (QPN in bits 15:0). The engine appends a QP that has
work but cannot become active, and pops the head when the scheduler has room. A QP parked for an
RNR wait or on its transport timer can wait in the ring too, when the scheduler has no room to
keep it on chip, and it is appended again each time it pops before its wake tick. The context flag
``in_defer_ring`` keeps a QP in the ring at most once. An entry whose QP has the flag clear when
popped (a QP destroyed and created again while queued) is discarded. The ring also carries owed
flushes (see `Flush`_). A pop hands over the flush that its QP owes, so it waits while a flush is
waiting to be taken by the completion unit.

When the host fails the read or the write of an entry, the engine raises ``DEFER_RING_ERROR``
with the entry's index (an index, not a QPN, in the event's number field). The QP it held keeps
``in_defer_ring`` set, and a flush it owes stays in its context (``flush_owed``), so the QP has to
be appended again to be scheduled and to have its flush handed over:

- after a failed write the engine appends the QP again itself, because it knows the QPN it wrote;
- after a failed read software reads the QPN at that index of the ring and issues ``REQUEUE_QP``
  with it, which appends the QP again if its flag is still set.

When the new entry pops, the QP is scheduled and its owed flush is handed over as for any other
entry. A ``REQUEUE_QP`` of a QP that is not lost is harmless. A QP with the flag clear is left
alone, and one that is still queued gets a second entry, which is discarded when it pops after the
first. Software can therefore issue ``REQUEUE_QP`` after every ``DEFER_RING_ERROR``, even for an
entry whose write failed and which holds whatever the host left there. That entry pops as the QPN
it holds, and a QP with its flag set is then scheduled early, which is harmless too. For example,
QP 12 in ERR that owes its flush is queued at index 5, and the read of index 5 fails. Software gets
``DEFER_RING_ERROR`` with number 5, reads 12 there and issues ``REQUEUE_QP`` 12, and the
flush-error CQEs of QP 12 are written once its new entry pops. At most four ring writes are in
flight, so that every failed write can be reported and appended again.

The event does not wait for flushes queued ahead of it, but it can wait for one. The engine hands a
failed write's event to the completion unit, and appends the QP again, only once no flush is waiting
to be taken by the completion unit, so it can wait for the end of the flush that is being written
when the failure comes (one flush-error CQE a cycle while the host takes the CQE writes, up to
65,535 WQEs for each queue). A failed read is found by a pop, which waits for the same thing, so
its event follows the failed read at once.

Deferred request ring
---------------------

The read responder sorts READ and atomic requests, and the ACKs and NAKs owed behind their
responses, in arrival order. When one of them cannot be sorted at once for lack of room on chip
(for example a READ of a ninth QP with responses waiting while eight other QPs hold responses, or
a duplicate atomic behind deferred READs of its QP), it waits inside the read responder, and every
request after it is written to the deferred request ring and read back in order. The responder's
intake, its ACK stage and its lock stage therefore wait only for host memory. Nothing is dropped,
and the responses, ACKs and NAKs of one QP leave in PSN order.

Software allocates the ring before it enables the engine: 128 B times 2^``DEFER_READ_LOG_SIZE``
at the deferred request ring base, 128 B aligned. The engine alone writes and reads the entries,
whose layout is its own. The testbench uses 2^10 entries (128 KB). When the ring is full, intake
waits until an entry has been read back. Intake also waits while eight new atomics are in the
ring, and when it reaches the 32nd entry after one whose write failed before that entry has been
dropped (see `Failed ring accesses`_). The ring is empty whenever the engine is idle, so its
size may be changed while the engine is disabled and idle.

Entries are numbered in the order they are written, from 0 after reset, and the count goes on when
the ring empties. Entry ``i`` is written to slot ``i mod 2^DEFER_READ_LOG_SIZE``, at the ring base
plus 128 B times the slot, and that slot is the entry's ring index. For example, if the first
burst of deferred requests after reset wrote entries 0 to 2, the next burst starts at slot 3.

A plain ACK owed behind a QP's pending responses, or behind an owed duplicate READ, NAK or atomic
answer, is merged with the plain ACK already owed there, so the one sent carries the later PSN and
MSN. It leaves after those responses and never waits at intake.

Failed ring accesses
~~~~~~~~~~~~~~~~~~~~

Every failed write or read of a ring entry is counted in ``HOST_ERRORS`` and handled on its own,
however many come close together. An entry is handed on only after the B response of its own
write, so the engine always knows whether the host holds it.

When the host answers the write of an entry with an error, the QP whose request the entry holds
goes to ERR with ``QP_FATAL`` cause 10, as after a failed placement write. The error is posted when
the B response arrives, and it changes nothing if the QP is already in ERR or RESET. When the
entry's turn comes it is dropped without being used, whatever the host holds at that address (an
older entry of the same QP and epoch included), so its request is never executed. Its read is
still issued, and a failure of that read is counted but raises no event, because the QP's
``QP_FATAL`` already reports the loss. The entries before and after it, of every QP, are handed on
as usual.

When the host answers the read of an entry with an error, the entry is dropped and
``DEFER_READ_RING_ERROR`` is raised on event queue 0 with cause 10 and the entry's ring index (its
slot, whose address the failed read named) in the number field. The entry is not read again, and the
entries after it are handed on as usual. The engine does not know the QP of most dropped entries,
so what follows depends on the request the entry held:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Dropped request
     - Outcome
   * - New READ
     - Nothing is sent for it. The requester rewinds to the READ when an answer to a later READ or
       atomic of the QP arrives (an implicit NAK), or else when its transport timer expires, and
       sends the READ again. The responder takes that as a duplicate READ and answers it from its
       own RETH. The READ's responder resource is not given back until the QP is created again, so
       the QP keeps one resource fewer. A requester that later keeps the QP's whole depth of READs
       and atomics outstanding then draws an invalid request NAK, and the QP goes to ERR.
   * - Duplicate READ
     - Nothing is sent for it. The requester sends it again after its timeout, and the repeat is
       answered.
   * - New atomic, aligned or not
     - The QP goes to ERR with ``QP_FATAL`` cause 10, after the ``DEFER_READ_RING_ERROR`` entry.
       The atomic is never executed. Its repeats from the requester find the QP in ERR and are
       dropped (``DROP_QP_STATE``), so the requester's WQE ends in error once its retries are
       spent. The engine keeps the QPN of every new atomic in the ring for this, so a dropped new
       atomic never leaves its QP in RTS.
   * - Duplicate atomic
     - Nothing is sent for it. The requester sends it again after its timeout, and the repeat is
       answered from the replay cache or the resource ring, or dropped while the original is still
       executing, as usual.
   * - ACK or NAK
     - Nothing is sent for it. A later ACK of the QP acknowledges the same requests, or else the
       requester's timeout makes it send the request again, which is answered again. An error NAK that was dropped therefore moves the QP to ERR only when the
       repeat draws it again.

For example, with a ring of 2^10 entries, the reads of entries 1,029 and 1,030 fail. Two
``DEFER_READ_RING_ERROR`` entries are written to event queue 0, with numbers 5 and 6, and
``HOST_ERRORS`` grows by two. If entry 5 held a new fetch-and-add of QP 40, a ``QP_FATAL`` of
QP 40 with cause 10 follows the first of them.

Host-memory layouts
-------------------

Every layout is little-endian. Bit ``n`` of an entry is bit ``n mod 8`` of byte ``n / 8``. Fields
not listed are reserved and must be written as zero. Addresses stored in contexts omit their
low bits, as the field names say (``rq_base`` holds address bits 63:5).

.. list-table:: Tables
   :header-rows: 1
   :widths: 30 20 50

   * - Table
     - Entry
     - Address of entry ``n``
   * - QP context
     - 96 B used of 128 B
     - QP context base + 128 n
   * - CQ context, SRQ context
     - 32 B
     - base + 32 n
   * - Address handle
     - 32 B
     - base + 32 n
   * - Send queue ring
     - 128 B: WQE then inline slot
     - ``sq_base`` + 128 (i mod 2^``sq_log_size``)
   * - Receive queue and SRQ rings
     - 32 B
     - ring base + 32 (i mod 2^size)
   * - Completion queue ring
     - 32 B
     - CQ base + 32 (i mod 2^size)
   * - Memory key table
     - 64 B
     - key base + 64 (key bits 31:8)
   * - Page table
     - 8 B
     - ``pt_addr`` + 8 p, p the page number within the region
   * - Responder resource ring
     - 32 B
     - base + 32 (QPN x ``RESP_RESOURCES`` + slot)
   * - Deferred send ring
     - 4 B (QPN in bits 15:0)
     - base + 4 (i mod ``MAX_QPS``)
   * - Deferred request ring
     - 128 B, engine's own
     - base + 128 (i mod 2^``DEFER_READ_LOG_SIZE``)
   * - Event queue
     - 16 B
     - EQ base + 16 (i mod 2^``LOG_SIZE``)

QP context
~~~~~~~~~~

The 96 B context is three 32 B banks: common state (bytes 0 to 31), requester state (32 to 63) and
responder state (64 to 95). Software initializes all three with ``CREATE_QP``. The engine owns them
afterwards, and host memory is up to date only after ``DESTROY_QP``.

Common bank:

=========  ===============  ==========================================================
Bits       Field            Meaning
=========  ===============  ==========================================================
2:0        state            QP state, encoded as above
4:3        svc              0 RC, 1 UC, 2 UD
7:5        mtu              IBA MTU code, 1 (256 B) to 5 (4,096 B)
11:8       pkey_index       index into the P_Key table
35:12      remote_qpn       destination QP for RC and UC
51:36      ahn              address handle of the path (RC and UC)
67:52      pd               protection domain
75:68      epoch            incremented on every change that stales queued packets
134:76     rq_base          receive ring address bits 63:5
139:135    rq_log_size      log2 of the receive ring entries
155:140    rq_pi            receive producer index (written by the RQ doorbell)
171:156    rq_ci            receive consumer index (engine)
187:172    recv_cqn         CQ for receive completions
203:188    send_cqn         CQ for send completions
219:204    srqn             SRQ, when ``use_srq`` is set
220        use_srq          receive WQEs come from the SRQ
221        in_defer_ring    the QP is queued in the deferred send ring (engine)
222        sig_all          every send WQE completes with a CQE
227:223    min_rnr_timer    RNR timer code sent in RNR NAKs
232:228    resp_res_used    responder resources in use (engine)
236:233    resp_res_tail    resource ring slot of the next new READ or atomic (engine)
241:237    resp_depth       responder depth, the QP's negotiated number of responder
                            resources; 0, or a value above
                            ``RESP_RESOURCES``, means ``RESP_RESOURCES``
245:242    flush_cause      QP-fatal cause of an owed flush, 0 for none (engine)
246        flush_owed       the QP owes a flush, see `Flush`_ (engine)
247        flush_claim      the owed flush starts with the receive WQE that a SEND had
                            claimed when the QP entered ERR (engine)
248        flush_failed     that WQE completes with status 4 (engine)
=========  ===============  ==========================================================

Requester bank:

=========  ===============  ==========================================================
Bits       Field            Meaning
=========  ===============  ==========================================================
56:0       sq_base          send ring address bits 63:7
61:57      sq_log_size      log2 of the send ring entries
77:62      sq_pi            send producer index (written by the SQ doorbell)
93:78      sq_ci            oldest unretired WQE (engine)
117:94     next_psn         PSN of the next new packet; software sets the initial PSN here.
                            While ``active`` is clear, the resume point or the PSN of
                            a held error NAK (engine)
141:118    una_psn          oldest unacknowledged PSN; software sets it equal to ``next_psn``
157:142    send_idx         WQE being segmented, or where a parked QP resumes (engine)
188:158    send_offset      byte offset within it (engine). Bits 1:0 are the status of a held
                            error NAK until the QP's next entry takes it, 0 for none;
                            software writes 0
189        active           the QP holds a scheduler entry (engine)
198:190    act_idx          that entry, and while ``active`` is clear, the PSNs that the
                            QP's retransmission has still to resend, up to 511 (engine)
203:199    max_rd_atomic    initiator depth, 0 to 16 (0 acts as 1, above 16 as 16)
206:204    retry_init       transport retry count
209:207    rnr_retry_init   RNR retry count, 7 is unlimited
212:210    retry_left       (engine)
215:213    rnr_retry_left   (engine)
220:216    timeout          IBA local ACK timeout code
221        rnr_wait         parked for an RNR wait until ``expiry_tick`` (engine)
222        timer_armed      (engine)
249:223    expiry_tick      expiry or wake tick (engine). With bit 26 clear, bits 25:0 are tick
                            bits 25:0 of a tick less than 2^25 ticks from now. With bit 26
                            set, bits 25:0 are tick bits 32:7, rounded up, which the
                            engine uses for timeout codes 25 to 31
250        implicit_nak     an implicit NAK was taken and ``una_psn`` has not moved since
                            (engine)
251        timer_park       parked with its transport timeout taken early (engine)
255:252    park_started     WQEs from ``send_idx`` that a parked QP had started (engine)
=========  ===============  ==========================================================

Responder bank:

=========  ===============  ==========================================================
Bits       Field            Meaning
=========  ===============  ==========================================================
23:0       epsn             expected PSN; software sets the peer's initial PSN here
47:24      msn              message sequence number (engine)
111:48     place_va         placement address of the message in progress (engine)
143:112    place_key        its key (engine)
174:144    place_remain     bytes left in the receive buffer or RDMA range (engine)
205:175    recv_bytes       bytes placed so far (engine)
237:206    qkey             Q_Key checked on UD
239:238    place_kind       0 idle, 1 SEND, 2 WRITE (engine)
240        rnr_suppress     an RNR NAK was sent for this gap (engine)
241        nak_suppress     a sequence-error NAK was sent for this gap (engine)
242        owed_ack         not used; the engine leaves it zero
246:243    err_cause        ``QP_FATAL`` cause of an RC error whose NAK has not yet started
                            (engine)
=========  ===============  ==========================================================

CQ and SRQ contexts
~~~~~~~~~~~~~~~~~~~

Software may use CQ and SRQ numbers below ``MAX_QPS``. ``CREATE_CQ`` and ``CREATE_SRQ`` refuse a
number at or above it with status 0x11, whatever ``QP_LIMIT`` holds.

=========  ===============  ==========================================================
Bits       CQ field         Meaning
=========  ===============  ==========================================================
58:0       base             CQ ring address bits 63:5
63:59      log_size         log2 of the CQ entries
79:64      pi               producer index (engine)
95:80      ci               consumer index (written by the CQ doorbell)
111:96     disc_count       completions discarded while in error (engine)
112        in_error         the CQ overflowed (engine)
114:113    arm              arm state
122:115    eqn              event queue of the CQ's events (bits 116:115, see Events)
=========  ===============  ==========================================================

=========  ===============  ==========================================================
Bits       SRQ field        Meaning
=========  ===============  ==========================================================
58:0       base             SRQ ring address bits 63:5
63:59      log_size         log2 of the SRQ entries
79:64      pi               producer index (written by the SRQ doorbell)
95:80      ci               consumer index (engine)
111:96     limit            limit for the SRQ limit event
127:112    pd               protection domain
128        valid            the SRQ exists
=========  ===============  ==========================================================

Address handle
~~~~~~~~~~~~~~

=========  ===============  ==========================================================
Bits       Field            Meaning
=========  ===============  ==========================================================
15:0       dlid             destination LID
19:16      sl               service level
26:20      src_path_bits    the low LMC bits of the SLID
30         grh              send a GRH
34:31      sgid_index       source GID table index
162:35     dgid             destination GID
182:163    flow_label       GRH flow label
190:183    tclass           GRH traffic class
198:191    hop_limit        GRH hop limit
=========  ===============  ==========================================================

Send WQE
~~~~~~~~

A send-queue slot is 128 B: the 64 B WQE and a 64 B inline payload slot. A WQE with
``inline_data`` set and a length of at most 64 B takes its payload from the slot, and its
``laddr`` and ``lkey`` are ignored.

=========  ===============  ==========================================================
Bits       Field            Meaning
=========  ===============  ==========================================================
3:0        opcode           0 SEND, 1 SEND with immediate, 2 SEND with invalidate, 3 WRITE,
                            4 WRITE with immediate, 5 READ, 6 compare-and-swap,
                            7 fetch-and-add, 8 local invalidate
12         signaled         produce a CQE on success
13         solicited        set SE in the last packet
14         inline_data      payload is in the inline slot
15         fence            wait for earlier READs and atomics
63:32      length           message length in bytes, up to 2^31
95:64      imm_inv          immediate data, or the R_Key to invalidate
127:96     lkey             local key of the buffer
191:128    laddr            local virtual address
223:192    rkey             remote key (RDMA and atomics)
287:224    raddr            remote virtual address
351:288    swap_add         swap or add operand
415:352    compare          compare operand
439:416    ud_remote_qpn    UD destination QP
479:448    ud_qkey          UD Q_Key
495:480    ud_ahn           UD address handle
=========  ===============  ==========================================================

Receive WQE
~~~~~~~~~~~

=========  ===============  ==========================================================
Bits       Field            Meaning
=========  ===============  ==========================================================
63:0       laddr            buffer virtual address
95:64      lkey             buffer local key
127:96     length           buffer length in bytes
=========  ===============  ==========================================================

CQE
~~~

A CQE is written with one 32 B write, after every write of the data it reports. Its owner bit is 1
on the first pass through the ring, 0 on the second, and so on, so software polls the entry at its
consumer index until the owner bit matches the pass it expects. CQEs carry the WQE index, not a
work-request ID, and software keeps its own table from index to request.

A flush-error CQE (status 5) names its WQE only: ``qpn``, ``wqe_idx``, ``is_recv`` and ``status``
are valid, ``opcode`` is 0 for a send WQE and 0x80 for a receive WQE, and every other field is 0.

=========  ===============  ==========================================================
Bits       Field            Meaning
=========  ===============  ==========================================================
7:0        opcode           0 SEND, 1 WRITE, 2 READ, 3 compare-and-swap, 4 fetch-and-add,
                            5 local invalidate, 0x80 receive, 0x81 receive of WRITE with
                            immediate
15:8       status           completion status
16         imm_valid        ``imm_inv`` holds immediate data
17         inv_valid        ``imm_inv`` holds the R_Key that this SEND invalidated
18         is_recv          receive completion
19         solicited        the last packet had SE set
20         grh              a UD receive: a GRH was placed in the first 40 bytes
39:24      qpn              local QP
55:40      wqe_idx          send or receive queue index of the WQE (SRQ index for an SRQ)
87:56      byte_len         bytes received, a placed GRH included (receive completions), or
                            the message length
119:88     imm_inv          immediate data or invalidated key
143:120    src_qp           source QP (UD)
159:144    slid             source LID (UD)
167:164    sl               service level (UD)
171:168    pkey_index       P_Key index (UD)
255        owner            owner bit
=========  ===============  ==========================================================

Completion statuses use the ibverbs numbering: 0 success, 1 local length error, 2 local QP
operation error, 4 local protection error, 5 flush error, 7 bad response, 8 local access error,
9 remote invalid request, 10 remote access error, 11 remote operation error, 12 transport retry
exceeded, 13 RNR retry exceeded.

Event entry
~~~~~~~~~~~

An event entry is 16 B. Its owner bit follows the same rule as a CQE's: 1 on the first pass
through the event queue, 0 on the second, and so on.

=========  ===============  ==========================================================
Bits       Field            Meaning
=========  ===============  ==========================================================
7:0        event_type       see the table below
31:8       number           the CQN, QPN, SRQN or ring index that the event names
35:32      cause            for ``QP_FATAL``, ``CQ_ERROR``, ``DEFER_RING_ERROR`` and
                           ``DEFER_READ_RING_ERROR``, the error that raised it, else 0
127        owner            owner bit
=========  ===============  ==========================================================

.. list-table:: Event types
   :header-rows: 1
   :widths: 8 22 14 56

   * - Type
     - Name
     - Number
     - Raised when
   * - 0x00
     - ``COMPLETION``
     - CQN
     - An armed CQ gets the CQE that its arm asked for.
   * - 0x01
     - ``CQ_ERROR``
     - CQN
     - A CQE does not fit and the CQ enters its error state.
   * - 0x02
     - ``QP_FATAL``
     - QPN
     - An error found by the engine moves the QP to ERR.
   * - 0x03
     - ``SQ_DRAINED``
     - QPN
     - A QP that entered SQD from RTS has retired every WQE it started.
   * - 0x04
     - ``SRQ_LIMIT``
     - SRQN
     - A receive WQE taken from an armed SRQ leaves fewer WQEs posted than its ``limit``.
   * - 0x05
     - ``LAST_WQE_REACHED``
     - QPN
     - A QP on an SRQ has entered ERR, after the flush-error CQEs of its send queue.
   * - 0x06
     - ``DEFER_RING_ERROR``
     - ring index
     - The host answered the read or the write of a deferred send ring entry with an error.
   * - 0x07
     - ``DEFER_READ_RING_ERROR``
     - ring index
     - The host answered the read of a deferred request ring entry with an error.

The ``QP_FATAL`` causes are: 1 remote error NAK, 2 transport retries exceeded, 3 RNR retries
exceeded, 4 responder access error, 5 responder invalid request, 6 CQ overflow, 7 local operation
error, 8 local protection error, 9 local length error, 10 host bus error. A ``CQ_ERROR`` has cause
0 for an overflow and 10 for a failed host access.

Responder resource ring
~~~~~~~~~~~~~~~~~~~~~~~

Each QP has ``RESP_RESOURCES`` slots of 32 B. The engine writes a new READ or atomic to its slot as
pending when it accepts it, and an atomic's slot again as done once its result is written, before
the atomic is answered. A READ accepted while the read-response window is full is read back from
its slot later, so software must not change a slot. A slot is reused only after the request that
held it has retired.

=========  ===============  ==========================================================
Bits       Field            Meaning
=========  ===============  ==========================================================
31:0       len              READ length, 0 for an atomic
63:32      rkey             READ R_Key, 0 for an atomic
127:64     va_orig          READ virtual address, or the atomic's original value once done
151:128    msn              MSN of the request's responses
175:152    psn              PSN of the request
177:176    state            0 empty, 1 pending, 2 done
178        atomic           the request is an atomic
183:179    nak_code         NAK code of a done atomic, 0 if it succeeded
=========  ===============  ==========================================================

Memory key entry
~~~~~~~~~~~~~~~~

=========  ===============  ==========================================================
Bits       Field            Meaning
=========  ===============  ==========================================================
7:0        key_byte         must equal key bits 7:0
23:8       pd               protection domain
25:24      state            0 free, 1 valid, 2 invalid
35:32      rights           bit 0 local write, 1 remote write, 2 remote read, 3 remote atomic
40         page_2m          pages are 2 MB (else 4 KB)
55:48      generation       advanced by the engine on invalidation
119:56     base_va          first virtual address of the region
183:120    length           region length in bytes
247:184    pt_addr          physical address of the page table
=========  ===============  ==========================================================

A page-table entry is the 8 B physical address of its page. Page ``p`` of a region covers the
virtual addresses from ``base_va`` rounded down to the page size, plus ``p`` pages.

Wire format
-----------

The engine sends and accepts IBA packets with an LRH, an optional GRH, the BTH and the extension
headers that the opcode calls for, as the InfiniBand packet-format reference describes. Opcodes and
AETH syndromes use the encodings of scapy's RoCE layer and tshark's InfiniBand dissector.

- The LRH has VL 0, LVer 0 and the SL of the path. LNH is 2 without a GRH and 3 with one. PktLen
  counts 4-byte words from the first LRH byte through the ICRC.
- The SLID is the port LID with the path's source path bits as its low LMC bits.
- The BTH carries the path's P_Key from the QP's P_Key table entry, M = 0, TVer 0, and PadCnt so
  that payload plus pad is a multiple of four bytes. Pad bytes are zero.
- ACKs carry the invalid credit count (0x1F). The requester ignores credit fields.
- The ICRC is zlib's CRC-32 over the packet from the first LRH byte through the last pad byte,
  with the LRH VL bits, the GRH traffic class, flow label and hop limit, and the BTH reserved byte
  replaced by ones. It is sent least significant byte first.

A received packet is dropped, and exactly one counter incremented, when a check fails. The checks
that need no context come first, in this order: ``tuser`` (counter 3), ICRC (2), header fields such
as LVer, LNH, TVer and the GRH version and next header (4), an opcode that is not defined for its
transport (10), lengths, that is PktLen, PadCnt, the GRH payload length, a payload over 4,096 B or on
an opcode that carries none (4), DLID (5), DGID (6) and DestQP at or above ``QP_LIMIT`` (11). Then the QP's context
is read and the engine checks a QP number that the context cache refuses (11), the QP state (9), the
opcode against the service type (10), the P_Key (7) and, on UD, the Q_Key (8).

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - Counter
     - Name
     - Meaning
   * - 0
     - ``RX_PACKETS``
     - packets passed to the responder or requester
   * - 1
     - ``TX_PACKETS``
     - packets started on the link
   * - 2
     - ``DROP_ICRC``
     - ICRC mismatch
   * - 3
     - ``DROP_LINK_BAD``
     - ``tuser`` set on the last beat
   * - 4
     - ``DROP_HEADER``
     - a header field or a length is wrong
   * - 5
     - ``DROP_DLID``
     - DLID differs from the port LID outside the LMC bits
   * - 6
     - ``DROP_DGID``
     - the GRH DGID is not in the GID table
   * - 7
     - ``DROP_PKEY``
     - P_Key low 15 bits differ from the QP's entry, or both are limited members
   * - 8
     - ``DROP_QKEY``
     - UD Q_Key differs from the QP's Q_Key
   * - 9
     - ``DROP_QP_STATE``
     - a request to a QP not in RTR, RTS, SQD or SQE, or a response to a QP not in RTS, SQD or SQE
   * - 10
     - ``DROP_OPCODE``
     - the opcode is undefined, or not allowed for the QP's service type
   * - 11
     - ``DROP_DEST_QP``
     - DestQP at or above ``QP_LIMIT``, or refused by the context cache
   * - 12
     - (reserved)
     - reads 0. A full receive buffer holds the link's receive stream back, so no packet is
       dropped for it and there is nothing to count
   * - 13
     - ``DROP_UNSUPPORTED``
     - never counted; READ and atomic requests on RC go to the responder
   * - 14
     - ``ACK_QUEUE_FULL``
     - ACKs dropped because the ACK queue was full
   * - 15
     - ``DUP_REQUESTS``
     - duplicate requests
   * - 16
     - ``SEQ_NAKS``
     - sequence-error NAKs sent
   * - 17
     - ``RNR_NAKS``
     - RNR NAKs sent
   * - 18
     - ``CQ_DISCARDS``
     - completions discarded for a CQ in error
   * - 19
     - ``STALE_JOBS``
     - transmit jobs dropped for a stale epoch or a retired WQE
   * - 20
     - ``DOORBELL_DROPS``
     - doorbells dropped
   * - 21
     - ``ACK_DROPS``
     - ACKs and NAKs received outside the QP's outstanding PSN range
   * - 22
     - ``TIMEOUTS``
     - transport timeouts taken by the requester
   * - 23
     - ``REWINDS``
     - go-back-N rewinds, for a sequence-error NAK, a timeout or an implicit NAK (an RNR NAK's
       rewind is not counted)
   * - 24
     - ``RNR_WAITS``
     - RNR NAKs received and waited out
   * - 25
     - ``HOST_ERRORS``
     - host read and write requests answered with a response other than ``OKAY``, one count per
       request
   * - 26
     - ``EVENT_DROPS``
     - event entries lost to a full event queue
   * - 27
     - ``DUP_DROPS``
     - duplicate atomics left unanswered, because the original is still executing or no record of
       it is left

The receive stream drops ``tready`` only between packets, when the receive buffer has fewer than 66
free words, 64 packets are held, or 8 packets wait for dispatch. Beats past the 66th of a packet
are not stored and the packet is dropped as a header error.

Responder behaviour
-------------------

For an RC request the responder compares the PSN with the expected PSN. A packet at the expected PSN
is new. One between 1 and 2^23 behind it, across the wrap, is a duplicate: it is acknowledged again
with the expected PSN minus one and the current MSN, whether or not it asks for an ACK, and is never
placed. A packet ahead of the expected PSN is out of sequence. The first one of a gap draws a
sequence-error NAK carrying the expected PSN, and the rest of the gap is dropped silently until the
expected PSN arrives.

A SEND First or Only, or a WRITE with immediate, takes a receive WQE from the RQ or SRQ. If none is
posted it draws an RNR NAK with the QP's ``min_rnr_timer``, and the expected PSN stays where it was.
Later packets of the gap are dropped silently, as after a sequence-error NAK. Error NAKs (invalid
request, remote access error, remote operational error) and RNR NAKs carry the PSN of the packet that
caused them and leave the MSN unchanged.

An ACK is sent for a request with AckReq set, for every duplicate and with every NAK. A plain ACK
still queued for the link may be replaced by a newer ACK or NAK of its QP, and a NAK never is. The
MSN counts completed messages. UC requests get no ACK or NAK. A UC packet out of sequence, or one
whose length is wrong for the message in progress, abandons that message. An abandoned SEND gives
its receive WQE back to the RQ, or completes it with a flush error on an SRQ. UD SENDs are single
packets with no PSN check.

A UD SEND whose packet carries a GRH places the 40 GRH bytes, as received, in the first 40 bytes of
the receive buffer and the payload behind them, so the buffer must hold the payload plus 40 bytes.
The receive CQE then has ``grh`` set and a byte length that counts the 40 GRH bytes. Without a GRH
the payload starts at the first byte of the buffer. The GRH is placed only on UD. The
reference texts give the GRH's layout and its 40 bytes (*RDMA-InfiniBand packet format analysis,
part two*, section 2.2.2, Global Route Header), but not where a receiver puts it, so this rule is
the one verbs software expects. For example, a 100 B UD SEND with a GRH into a 4,096 B buffer at
address A writes the GRH at A to A + 39 and the payload at A + 40 to A + 139, and its CQE reports
140 bytes.

A request is an invalid request (NAK code 1, and the QP goes to ERR) when its opcode is out of order
within a message, a First or Middle packet does not carry exactly the MTU, a Last or Only packet
carries more, or a WRITE's total does not match the RETH length. A SEND longer than its receive
buffer completes the receive WQE with a local length error, draws an invalid request NAK (code 1),
and the QP goes to ERR with cause 9. A WRITE whose R_Key, rights or bounds fail draws a remote
access error NAK (code 2), and the QP goes to ERR. A zero-length WRITE is not checked against its
R_Key. A SEND whose receive buffer's L_Key fails draws a remote operational error NAK (code 3),
completes the receive WQE with a local protection error, and the QP goes to ERR with cause 8. A copy
of a request that drew an error NAK, such as one the link duplicated, can arrive before the QP has
entered ERR. A copy of a READ or atomic may draw the NAK again. While an error NAK decided by the
lock stage has not yet left, requests at the expected PSN are dropped, so the copy of a SEND that
took the only receive WQE draws no RNR NAK.

READ and atomic requests
~~~~~~~~~~~~~~~~~~~~~~~~

READ, compare-and-swap and fetch-and-add requests are accepted on RC only. On UC and UD they are
dropped as opcode errors (counter 10). They follow the PSN rules above, with these additions.

- A new READ or atomic is checked against its R_Key before it counts: the key, the PD, the
  remote read or remote atomic right, and the bounds of the whole READ or of the atomic's 8 bytes.
  A zero-length READ is not checked. A request that passes moves the expected PSN past its whole
  response, that is by ``ceil(length / MTU)``, or by one for a zero-length READ or an atomic. It
  counts as a message, so the MSN goes up by one, and its responses carry the new MSN. A request
  that fails draws a remote access error NAK (code 2), and the QP goes to ERR. It moves neither
  the expected PSN nor the MSN, so its NAK and every later answer of the QP carry the MSN from
  before it. For example, after MSN 2 a READ at PSN 4 whose R_Key does not exist draws NAK 0x62
  with MSN 2, and so does a copy of it that arrives before the QP has entered ERR.
- A READ or atomic that passed its check stays counted when its response fails later. That
  happens when an invalidation of its region is accepted after the check, so a READ packet or the
  atomic is translated after it (see `Memory invalidation`_), and when an atomic's host read or
  write fails. The NAK and every later answer of the QP carry the MSN with the request in it. For
  example, after MSN 2 a 3,000 B READ at PSN 4 (MTU 1,024 B) passes its check, and a
  ``DEREG_MR`` of its region is accepted before its second packet is translated. The first packet
  leaves with MSN 3, the second is replaced by NAK 0x62 at PSN 5 with MSN 3, and a copy of the READ
  that arrives before the QP has entered ERR is answered with MSN 3 too.
- A new READ or atomic takes a responder resource of its QP. With ``resp_res_used`` already at the
  QP's depth (``resp_depth``, see the QP context), the request is an invalid request (NAK code 1)
  and the QP goes to ERR. A READ longer than 2^31 bytes is an invalid request too. The resource is
  given back once the request's last response has started on the link.
- A duplicate READ is executed again from its own RETH and PSN, even when that PSN lies inside an
  earlier response, and its responses carry the current MSN. Responses of the same QP's older READs
  that are not yet cut into packets stop just before the duplicate's PSN. Such a response is sent
  whole instead when an ACK, NAK or atomic answer of the QP was queued behind it. A duplicate READ
  that arrives while the read-response window is full takes effect when it enters the window, so
  the older responses it stops are those not yet cut into packets at that time.
- A duplicate atomic is never executed again. It is answered with the original value and the MSN
  of the first execution, or dropped while that execution is still in progress, because the
  original's ACK answers it. A dropped duplicate is counted in ``DUP_DROPS``.
- An atomic whose virtual address is not a multiple of 8 is an invalid request (NAK code 1). It
  moves neither the expected PSN nor the MSN and takes no resource, so a copy of it draws the same
  NAK with the same MSN.
- A compare-and-swap whose compare fails writes the original value back unchanged.

Responses leave in this form:

- READ responses are First, Middle and Last, or Only, at consecutive PSNs from the request's PSN,
  across the 2^24 wrap. Every packet but the last carries exactly the MTU, and a zero-length READ
  gets one Only packet with no payload. First, Last and Only carry an AETH with syndrome 0x1F (ACK,
  invalid credit count) and the MSN. Middle packets carry no AETH.
- An atomic is answered with an Atomic Acknowledge at its PSN, with syndrome 0x1F, the MSN and the
  8-byte original value in the AtomicAckETH.
- A READ packet whose R_Key, remote read right or bounds fail is replaced by a remote access error
  NAK (code 2) at its own PSN, nothing more of that READ is sent, and the QP goes to ERR. An atomic
  whose key check fails is answered with the same NAK, and one whose host read or write fails with
  a remote operational error NAK (code 3).

Responses of one QP, ACKs and NAKs included, leave in PSN order. Responses of different QPs are
interleaved packet by packet, so a long READ of one QP does not hold the responses of another. While a READ or atomic of the QP
still holds a resource, or any response of the QP (a duplicate READ's included) has not yet been
handed to the link, its ACKs and NAKs are queued behind those responses instead of in the ACK
queue. There a plain ACK still queued may be replaced by the QP's next ACK, NAK or atomic
answer, even with READ responses between them, because those responses acknowledge every request
before them. A NAK, RNR NAK or atomic answer is never replaced. An error NAK always takes this path, and the
error that moves the QP to ERR is posted only after the NAK has started on the link, so the NAK and
the responses before it are still sent. A requester rewind does not drop queued ACKs or responses; a move to ERR
or RESET does.

While an atomic of a QP has not had its write acknowledged, the placement writes and completions
of that QP's later SENDs and WRITEs wait, so they land after the atomic's write. SENDs and WRITEs
of other QPs are placed and completed meanwhile. A READ's payload and an atomic's read are read
only after every placement write of their QP received before them has its B response, so they see
that data. Against a placement write of another QP received before them the order is free.

Requester completion and recovery
---------------------------------

Requester completion takes the responses to an RC QP's requests (ACK, NAK and RNR NAK packets,
READ responses and atomic ACKs), the scheduler's own completions (UC and UD sends, and WQEs that
fail their local checks) and the expiries of the transport timer. Events of one QP are handled one after another in the order they
reach the unit, and the CQEs of one QP are written in send-queue order. Events of different QPs may
overlap, so the order of CQEs between QPs is free.

Two PSNs of the requester bank define what is outstanding: ``una_psn``, the oldest unacknowledged
PSN, and ``next_psn``, the PSN of the next new request packet. A WQE is retired when its last
packet is acknowledged. It is then never sent again, and a signaled WQE (or any WQE of a QP with
``sig_all``) gets a CQE with status 0, its opcode, its SQ index and its length. Retirement moves
``sq_ci`` past the WQE. The CQE of a WQE is never written before the WQE is retired.

Range check
~~~~~~~~~~~

All PSN arithmetic is modulo 2^24. An ACK with PSN ``p`` is taken when ``p`` lies in the range from
``una_psn - 1`` to ``next_psn - 1``, that is when ``(p - una_psn + 1) mod 2^24`` is at most
``(next_psn - una_psn) mod 2^24``. A NAK or RNR NAK is taken when ``p`` lies from ``una_psn`` to
``next_psn - 1``. Every other ACK or NAK is dropped and counted in ``ACK_DROPS``, and so is any ACK
or NAK for a QP that is not RC or not in RTS or SQD. A dropped ACK or NAK changes nothing. For
example, with ``una_psn`` 0xFFFFFE and ``next_psn`` 0x000003, ACKs at 0xFFFFFD to 0x000002 are
taken and an ACK at 0x000003 or 0xFFFFFC is dropped. During a retransmission the range of ACKs,
sequence-error NAKs and RNR NAKs ends at the highest PSN sent instead (see `Go-back-N rewind`_),
and so does the range of error NAKs at all times (see `Error NAKs`_).

The MSN and the credit count of the AETH are not checked. The responder of this engine always
advertises an invalid credit count, and the requester never waits for credits.

ACK
~~~

An ACK at ``p`` retires every outstanding WQE whose last PSN is at or before ``p``, and
``una_psn`` becomes ``p + 1`` if that is after it. The ACK makes progress when ``una_psn`` moves.
Progress reloads ``retry_left`` from ``retry_init`` and ``rnr_retry_left`` from
``rnr_retry_init``, and ends an RNR wait. An ACK that repeats ``una_psn - 1`` retires nothing and
changes nothing.

NAK codes
~~~~~~~~~

A NAK or RNR NAK at ``p`` first retires every outstanding WQE whose last PSN is before ``p``, with
CQEs as for an ACK, and ``una_psn`` becomes ``p``. The progress rule above applies to this step.
What follows depends on the AETH syndrome.

.. list-table::
   :header-rows: 1
   :widths: 12 26 14 48

   * - Syndrome
     - Meaning
     - CQE status
     - Effect
   * - 0x60
     - PSN sequence error
     - none
     - Go-back-N rewind to ``p``, which spends one transport retry (below).
   * - 0x61
     - invalid request
     - 9
     - The WQE that holds ``p`` completes with the status, and the QP goes to ERR.
   * - 0x62
     - remote access error
     - 10
     - As for 0x61.
   * - 0x63
     - remote operational error
     - 11
     - As for 0x61.
   * - 0x64
     - invalid RD request
     - 9
     - As for 0x61.
   * - 0x65 to 0x7F
     - reserved
     - 11
     - As for 0x61.
   * - 0x20 to 0x3F
     - RNR NAK, bits 4:0 the timer code
     - none
     - RNR wait and rewind to ``p``, which spends one RNR retry (below).

An AETH whose bits 7:5 are 010 or 1xx is reserved: the packet is dropped and counted in
``ACK_DROPS``. The failing WQE's CQE is written even if the WQE is not signaled. The move to ERR is made by the
command unit after the CQE, so the flush of the QP's other WQEs (status 5) follows it. If no
outstanding WQE holds ``p``, the QP still goes to ERR. A remote error NAK does not change the
epoch itself, because entering ERR does.

Error NAKs
~~~~~~~~~~

The error NAKs are the syndromes 0x61 to 0x7F. The responder that sends one has gone to ERR and
answers no retransmission, so an error NAK is taken whenever ``p`` lies from ``una_psn`` up to the
highest PSN the QP has sent. That holds while the QP is parked, waits out an RNR NAK or is leaving
its scheduler entry, and after a rewind or a park has moved ``next_psn`` back before ``p``. A QP
without a scheduler entry counts as having sent the PSNs from ``una_psn`` up to its resume point
(``next_psn``), and beyond it the PSNs of a retransmission that it keeps in ``act_idx`` (at most
511). A parked QP's resume point is ``una_psn``.

Such a NAK acts when it arrives, as the table above says, also when ``p`` lies at or after
``next_psn``. The WQEs before ``p`` count as sent even where a rewind made them unsent again, so
they retire with their CQEs, the WQE that holds ``p`` completes with the NAK's status and the QP
goes to ERR. The WQE that holds ``p`` is not sent again. A QP without an entry holds the NAK in
the requester bank until its WQEs are back in the scheduler, and so does a QP whose entry is
leaving and has already given up its WQEs. ``next_psn`` then keeps ``p`` and bits 1:0 of
``send_offset`` its status (1 for status 9, 2 for 10, 3 for 11). Nothing is counted, and the QP
is woken at once. A park on the
transport timer ends as for any answer (see `Parks on the transport timer`_), and an RNR wait ends
with its wake tick set to the current tick. A QP that waits in the deferred send ring comes back
on its next pass. The QP is admitted again without sending anything, fetches its WQEs, and the
NAK then acts as above, with the WQEs before ``p`` counted as sent. A QP holds one error NAK at a
time, and a second one for a QP without an entry is dropped and counted in ``ACK_DROPS``. A move
to ERR by requester completion drops a held NAK, and ``next_psn`` then returns to the ``una_psn``
that the QP had before the event. ``MODIFY_QP`` to RESET drops a held NAK too.

For example, a QP has sent WRITEs of one packet each at PSNs 0 to 7 when a sequence-error NAK at 2
rewinds it. An invalid request NAK at 6 that arrives while the retransmission is at 3 completes
WRITEs 2 to 5 with status 0 and WRITE 6 with status 9 at once, the QP goes to ERR with cause 1,
and WRITE 7 is flushed with status 5. A QP that parks on its timer with ``una_psn`` 6 after sending
PSNs up to 8, and then receives the peer's late NAK 0x62 at 8, holds the NAK and is woken. Once it
has been admitted again and has fetched its WQEs, the WQE that ends at 7 completes with status 0,
the WQE at 8 with status 10, and the QP goes to ERR with cause 1. Neither WQE is sent again.

Retry counts
~~~~~~~~~~~~

The transport timer exists to catch both a request that never reached the responder and a NAK that
was lost on the way back (the reference text "InfiniBand transport layer: QP, segmentation,
transport services and partitions", section 6, "How reliability is achieved: PSN / ACK / NAK /
retransmission"). That text does not say which events spend the retry count, so the engine uses this
rule, and the design review case of an RNR wait overtaken by a sequence-error NAK depends on it:

- A transport timeout and a sequence-error NAK each spend one from ``retry_left``. When
  ``retry_left`` is already 0, the retry is exhausted instead: the WQE that holds the PSN completes
  with status 12 and the QP goes to ERR with cause 2. A ``retry_init`` of 7 is seven retries, not
  unlimited.
- An RNR NAK spends one from ``rnr_retry_left`` unless ``rnr_retry_init`` is 7, which is unlimited.
  When ``rnr_retry_left`` is already 0, the WQE that holds ``p`` completes with status 13 and the
  QP goes to ERR with cause 3. An RNR NAK does not spend the transport retry count.
- Progress (``una_psn`` moving forward, by an ACK or by the retirement step of a NAK) reloads both
  counts. The reload comes before the spend, so a sequence-error NAK that also makes progress leaves
  ``retry_left`` at ``retry_init - 1``.

Go-back-N rewind
~~~~~~~~~~~~~~~~

A rewind to PSN ``p`` advances the QP's epoch (the common bank's ``epoch``, modulo 256) and makes
the scheduler send again from ``p``: from the WQE that holds ``p``, at byte offset ``(p - first PSN
of that WQE) x MTU``. Packets of the QP still queued for transmit under the old epoch are dropped
and counted in ``STALE_JOBS``. Every packet from ``p`` up to the last one sent before the rewind is
sent again with its original PSN, opcode, headers and payload, the payload read again from host
memory (an inline WQE is read again with its payload). A rewind counts one in ``REWINDS``. A
rewind completes no WQE, so the WQE that holds ``p`` gets its CQE only when a later ACK covers its
last PSN.

After a rewind to ``p``, ``next_psn`` is ``p`` again and moves on as the retransmission is sent,
but the range that ACKs, sequence-error NAKs and RNR NAKs are checked against still ends at the
highest PSN sent before the rewind. An ACK for a packet sent before the rewind retires the WQEs it
covers and moves ``una_psn`` as usual, also when the retransmission has not reached it yet. In
that case the retransmission goes on from the PSN after the ACK, which costs no retry and counts no
rewind (the epoch advances, as for any move of the send point), unless the ACK is an implicit NAK.
For example, with WRITEs at PSNs 0x600
to 0x60B sent and a rewind to 0x600, an ACK at 0x607 that arrives while the retransmission is at
0x602 completes the WQEs up to 0x607 and the QP sends 0x608 to 0x60B again. An ACK for a packet
that the retransmission has already resent retires its WQEs without moving the send point. Resent
packets of those WQEs whose first beat has not left yet are dropped, and no payload read for them
is issued after the retirement. In the same example, an ACK at 0x601 that arrives while the
retransmission is at 0x605 completes the WQEs up to 0x601, drops a resent 0x600 or 0x601 that has
not left, and the QP goes on from 0x605. A NAK at a PSN up to the highest sent rewinds there in
the same way. READ responses and atomic ACKs are still checked against ``next_psn``, and so is
every response other than an error NAK while the QP is parked or waits out an RNR NAK. Error NAKs
follow `Error NAKs`_.

A sequence-error NAK whose PSN equals ``una_psn`` is not taken as a new loss from the rewind until
the retransmission has handed the packet of the highest PSN sent before it to the packet builder.
It is dropped and counted in ``ACK_DROPS``, spends no retry and does not rewind again. A NAK that
the link duplicates is the usual case. Once it has handed that packet to the builder, the same NAK
is taken again, also when the QP has nothing new to send, and also while the packet's payload is
still being read.

A sequence-error NAK is ignored, and counted in ``ACK_DROPS``, when its PSN equals ``una_psn``
while an RNR wait is armed (``rnr_wait`` set and the wake tick not reached). Without this rule, a
responder that answers the SEND after an RNR-NAKed one with a sequence-error NAK would spend the
transport retries of a QP whose RNR retry is unlimited.

RNR wait
~~~~~~~~

An RNR NAK that does not exhaust its count sets ``rnr_wait``, stops the transport timer, counts one
in ``RNR_WAITS`` and rewinds to ``p`` as above, without counting in ``REWINDS``, except that nothing
is sent for the QP until the timer tick reaches the wake tick, which is the tick of the NAK plus the
delay from the table below. The delay is the IBA RNR NAK timer value of the AETH's five-bit code,
converted to ticks of 4.096 us and rounded up, so it scales with ``TIMER_TICK`` like the ACK
timeout. While a QP waits it gives up its scheduler entry, so any number of QPs waiting at once
never keep another QP from sending. A QP that has given up its entry has nothing outstanding for the
range check (``next_psn`` counts as ``una_psn``), so until it is readmitted at its wake tick only an
ACK at ``una_psn - 1`` and an error NAK as in `Error NAKs`_ are taken, and every other ACK or NAK
is dropped.

.. list-table::
   :header-rows: 1
   :widths: 10 18 14 10 18 14

   * - Code
     - Delay (ms)
     - Ticks
     - Code
     - Delay (ms)
     - Ticks
   * - 0
     - 655.36
     - 160,000
     - 16
     - 2.56
     - 625
   * - 1
     - 0.01
     - 3
     - 17
     - 3.84
     - 938
   * - 2
     - 0.02
     - 5
     - 18
     - 5.12
     - 1,250
   * - 3
     - 0.03
     - 8
     - 19
     - 7.68
     - 1,875
   * - 4
     - 0.04
     - 10
     - 20
     - 10.24
     - 2,500
   * - 5
     - 0.06
     - 15
     - 21
     - 15.36
     - 3,750
   * - 6
     - 0.08
     - 20
     - 22
     - 20.48
     - 5,000
   * - 7
     - 0.12
     - 30
     - 23
     - 30.72
     - 7,500
   * - 8
     - 0.16
     - 40
     - 24
     - 40.96
     - 10,000
   * - 9
     - 0.24
     - 59
     - 25
     - 61.44
     - 15,000
   * - 10
     - 0.32
     - 79
     - 26
     - 81.92
     - 20,000
   * - 11
     - 0.48
     - 118
     - 27
     - 122.88
     - 30,000
   * - 12
     - 0.64
     - 157
     - 28
     - 163.84
     - 40,000
   * - 13
     - 0.96
     - 235
     - 29
     - 245.76
     - 60,000
   * - 14
     - 1.28
     - 313
     - 30
     - 327.68
     - 80,000
   * - 15
     - 1.92
     - 469
     - 31
     - 491.52
     - 120,000

A QP that gives up its entry during a retransmission keeps the number of PSNs still to resend in
``act_idx``, and the rule for a sequence-error NAK at ``una_psn`` holds after the readmission until
the QP has handed the packet of the highest PSN sent before the rewind to the packet builder. A
rest above 511 PSNs is kept as 511, so the rule then ends 511 PSNs after the resume point. Until it
has handed that packet to the builder, a readmitted QP checks ACKs, sequence-error NAKs and RNR
NAKs against its live send point, like the other responses, also after a later rewind. For
example, a QP that had sent PSNs 0 to 31, took an RNR NAK at 0 and parked, drops a sequence-error
NAK at 12 (its ``una_psn``) after the wake until it has handed PSN 31 to the builder again, but
drops an ACK at 20 while it has only resent up to 15.

Transport timer
~~~~~~~~~~~~~~~

Time is counted in ticks. The tick counter starts at 0 when reset ends and advances by one every
``TIMER_TICK`` cycles (a value of 0 counts as 1). At the reset value of 1,365 cycles a tick is
4.095 us at 333 MHz, the 4.096 us unit of the IBA local ACK timeout. The tick counter is 33 bits
wide and compared across its wrap, so every expiry and wake tick lies well inside half its range.

The QP's ``timeout`` code ``t`` gives an ACK timeout of 2^t ticks. Code 0 means no timer, and codes
1 to 31 are all taken in full, so code 31 is 2^31 ticks (about 2.4 hours at the default tick). A
restart at tick ``N`` sets the expiry tick
to ``N + 2^t + 1``, so the timeout never ends early. The timer of a QP restarts on each of these
events:

- a request packet of the QP, new or retransmitted, is handed to the packet builder;
- an ACK makes progress and requests stay outstanding.

It stops when an ACK leaves nothing outstanding, on a rewind (it restarts with the first
retransmission), on an RNR wait (it restarts when sending resumes), and when the QP goes to ERR.
An ACK or NAK that is dropped, an implicit NAK taken again for the same gap included, leaves the
timer as it was.

The timer is checked ``RECOVERY_LEAD`` cycles before its expiry tick begins, or at the start of the
tick before it if ``RECOVERY_LEAD`` is not less than ``TIMER_TICK``. A lead of 0 acts as 1. The lead covers the host read
of the retransmission's payload, so at the reset value (400 cycles, one host read latency of about
1 us plus 64 cycles) the retransmission leaves close to the start of the expiry tick, within one
tick of the programmed timeout. A check finds a timeout when the QP is still RC in RTS or SQD,
still has requests outstanding, and is not in an RNR wait. A timeout spends one transport retry as
above. Unless that exhausts the count, it advances the epoch, rewinds to ``una_psn``, and counts
one in ``TIMEOUTS`` and one in ``REWINDS``. If a restart moved the expiry, the check finds no
timeout and nothing is counted. This holds for a restart or a stop that comes after the check has
started, until the check is decided, so a packet handed to the builder in that time is never
followed by an early timeout.

Parks on the transport timer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A QP that only waits for acknowledgments can give up its scheduler entry, its WQE store entries
and its pinned context line, so that QPs whose peer has stopped answering never keep the other QPs
from sending. The engine parks an RC QP in RTS when all of these hold:

- it has requests outstanding and can send nothing more for now (nothing is left to send, or its
  PSN window, its limit of sent WQEs or its residency quantum holds it);
- none of its packets waits in the scheduler or in the builder;
- it has no READ or atomic outstanding and no RNR wait;
- if it came back from an RNR wait, or from a park that a response ended early, a WQE has retired
  since;
- it has waited this way for eight full idle periods of 1,024 cycles, the deferred send ring is
  not empty, and a wake list slot is free;
- its transport timer runs, the expiry tick lies at least two ticks after the tick of the next
  timer check, and ``retry_left`` is not 0.

The wait therefore starts once the builder has passed the last beat of the QP's last packet to its
link stage, or has dropped that packet, not when the scheduler hands the packet over. Under load a
packet can wait in the builder for tens of microseconds.

A park takes the timeout early. It spends one from ``retry_left``, counts one in ``TIMEOUTS`` and
one in ``REWINDS``, advances the epoch and rewinds to ``una_psn`` as a timeout does. It then sets
``rnr_wait`` and ``timer_park``, and ``expiry_tick`` keeps the expiry of the timer. The QP sends
nothing until the tick counter reaches that tick. It is then admitted again, fetches its WQEs and
sends from ``una_psn``, so its retransmission leaves about two host reads after the start of the
expiry tick, later than after a timeout taken in place, whose check comes ``RECOVERY_LEAD`` cycles
before the tick. A QP that does not meet the rules keeps its entry and times out in place.

While a QP is parked, ``next_psn`` equals ``una_psn``, as for an RNR wait, unless it holds an error
NAK. An ACK, NAK or RNR NAK whose PSN is at or after ``una_psn`` ends the park at once, because it
shows that the peer is alive. It is counted in ``ACK_DROPS``, except for an error NAK up to the
highest PSN sent, which is held and completes its WQE as soon as the QP is back in the scheduler
(see `Error NAKs`_). An ACK reloads the retry counts, and so does a NAK whose PSN is after
``una_psn``. The QP is admitted again and sends from ``una_psn``, unless it holds an error NAK.
The responder answers that retransmission as duplicates, and its ACK retires the WQEs. For
example, a QP that parks with two WRITEs of two packets each outstanding (PSNs 100 to 103), and
then receives the peer's late ACK at PSN 103, sends PSNs 100 to 103 again, and both WRITEs
complete with the ACK of the resent packets. Any other response to a parked QP is dropped.

The same holds from the moment the park is decided, not only once the QP has left the scheduler.
An ACK or NAK that arrives while the QP is still leaving its entry, and a second one before the QP
is admitted again, each wake the QP, and none leaves it to wait for its expiry. One that arrives before the
scheduler has rewound the QP and that lies inside the range sent is applied as it would be to an
active QP, and it wakes the QP as well.

Scheduler completions
~~~~~~~~~~~~~~~~~~~~~

The scheduler completes a UC or UD WQE once the builder has made the last beat of its last packet,
so the whole payload has been read from host memory before software can see the CQE and reuse the
buffer. A UC WQE one of whose earlier packets failed its payload read completes with status 2 at
that packet instead (see the reaction to a failed host access under `Ports and timing`_). The
scheduler also completes any WQE that fails its local checks (status 1, 2 or 4). Each such
completion moves ``sq_ci`` past the WQE and writes a CQE when the status is not 0 or the WQE is
signaled or the QP has ``sig_all``. A status other than 0 then moves the QP to ERR with cause 9
for status 1, 8 for status 4 and 7 otherwise, or a UC or UD QP to SQE. A completion for a QP in
RESET, SQE or ERR is discarded without a CQE, because the flush has completed the WQE, and so is a
completion for a WQE that ``sq_ci`` has already passed, so that a WQE completes once. A UC or UD
packet dropped because its QP's epoch moved completes nothing, and its WQE is left to the flush.
When a WQE fails its local checks, ``next_psn`` goes back to the WQE's first PSN, so a UC or UD QP
that returns from SQE to RTS sends its next WQE with that PSN. Packets of the failed WQE that had
already been sent (a later packet failing its bounds check) are not taken back.

The CQEs of one QP stay in SQ order. A WQE that fails its local checks behind UC or UD sends still
on their way to the link completes after them: while such a completion waits, the scheduler hands
the builder no further UC or UD last packets until every one already handed over has completed.

On RC the failed WQE likewise waits for the WQEs before it. When it fails while earlier WQEs of
the QP are sent but not yet acknowledged, the QP sends nothing from the failed WQE on, and the
earlier WQEs complete as their ACKs arrive, with status 0 CQEs for the signaled ones. Once the last
of them has retired, the failed WQE completes with its status (1, 2 or 4), its CQE written even if
it is not signaled, and the QP goes to ERR, so every later WQE gets a flush-error CQE (status 5).
Timeouts and NAKs in the meantime act as usual. A rewind sends the earlier WQEs again and stops at
the failed WQE once more. If the earlier WQEs end in an error of their own instead (transport or
RNR retries exceeded, or a remote error NAK), that WQE completes with its status and the QP goes to
ERR from there, and the failed WQE is flushed with status 5 like the WQEs behind it. Either way
every signaled WQE gets exactly one CQE, in SQ order. With no earlier WQE outstanding the failed
WQE completes at once.

For example, a QP posts a SEND of 600 B (signaled), a WRITE of 300 B (unsignaled), a WRITE whose
L_Key does not exist (unsignaled) and a SEND (signaled), with a 256 B MTU. The first five packets
leave and nothing of the last two WQEs does. When the ACK of the fifth packet arrives, the QP
writes the CQE of WQE 0 with status 0, then the CQE of WQE 2 with status 4, goes to ERR with
cause 8, and writes the CQE of WQE 3 with status 5.

READ and atomic requests
~~~~~~~~~~~~~~~~~~~~~~~~

A READ WQE is sent as one READ request packet whose RETH carries ``raddr``, ``rkey`` and
``length``. It takes as many PSNs as it will get response packets, ``length`` divided by the MTU
and rounded up, and at least one, so a zero-length READ takes one PSN. A compare-and-swap or
fetch-and-add WQE is sent as one packet with an AtomicETH (``raddr``, ``rkey``, ``swap_add`` and
``compare``) and takes one PSN. Both ask for an ACK. Both exist only on RC. On UC or UD the WQE
completes with status 2 and the QP goes to ERR, as for any other scheduler completion with an
error.

A READ or atomic is outstanding from its request until its WQE is retired. A new READ or atomic is
not sent while the QP already has ``max_rd_atomic`` of them outstanding (a ``max_rd_atomic`` of 0
acts as 1, and one above 16 as 16). READs and atomics do not count toward the eight sent and
unacknowledged WQEs a QP may have, so a QP can have 16 of them outstanding against a responder
that grants 16 resources, besides up to eight SENDs and WRITEs. A WQE with ``fence`` set is not started while any earlier READ or atomic of its QP is
outstanding. Other WQEs, earlier SENDs and WRITEs that are not yet acknowledged included, never
hold up a fenced WQE. Both holds keep the QP's later WQEs waiting too, because WQEs are sent in
send-queue order.

A READ that is rewound to a PSN ``p`` after its first PSN ``f`` is asked for again from there: the
new request has PSN ``p``, VA ``raddr + (p - f) x MTU`` and length ``length - (p - f) x MTU``.

READ responses and atomic ACKs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A READ response (First, Middle, Last or Only) or an atomic ACK with PSN ``p`` is taken when ``p``
lies from ``una_psn`` to ``next_psn - 1``, as for a NAK. Otherwise it is dropped and counted in
``ACK_DROPS``. A response that is taken acknowledges every earlier request: each outstanding WQE
whose last PSN is before ``p`` is retired with its CQE, up to the oldest unanswered READ or atomic,
which stays. What follows depends on that oldest unretired WQE, with first PSN ``f`` and last PSN
``l``. Its resume PSN ``r`` is ``una_psn`` if that lies after ``f``, and ``f`` otherwise.

- If it is not a READ or atomic, the response is dropped and counted in ``ACK_DROPS``.
- If ``r`` is before ``p``, some responses are missing, and the response is an implicit NAK
  (below). It is not placed.
- Otherwise ``p`` equals ``r``. A READ response must answer a READ WQE and an atomic ACK an atomic
  WQE, and a Last, Only or atomic ACK must come at ``l`` and a First or Middle before it. If not,
  the response is dropped and counted in ``ACK_DROPS``.

A response dropped by these checks changes neither ``una_psn`` nor any WQE when the READ or atomic
it names is the oldest unretired WQE. When earlier WQEs are still unacknowledged, the engine can
only see the WQE that the response names after it has retired them. A dropped response then still
retires those WQEs with their CQEs, and ``una_psn`` moves past them as an ACK of the last one would
(the retry counts reload and the transport timer restarts or stops). This case needs a peer that
answers with the wrong opcode or position, and it is listed as a known issue.

A response that passes these checks makes progress as an ACK at ``p`` would: ``una_psn`` becomes
``p + 1``, the retry counts reload, an RNR wait ends and the transport timer restarts or stops. Its
payload is then written to host memory at byte offset ``(p - f) x MTU`` of the WQE's local buffer,
that is at VA ``laddr + (p - f) x MTU``, translated with ``lkey`` and the QP's PD. The key must
grant local write and cover the payload, as ``Memory key entry`` describes. An atomic ACK writes its
8-byte original value, least significant byte first, at ``laddr``. The AETH of a response is not
checked.

A First or Middle READ response must carry exactly one MTU of payload, and a Last or Only response
must end the READ exactly, so that ``(p - f) x MTU`` plus its payload length equals the WQE's
``length``. A response that breaks this rule, short or long, completes the READ with status 7 (bad
response) as the table below gives, and none of its payload is written. For example, a READ of
600 B with a 256 B MTU takes three PSNs. A Middle response of 320 B, or a Last response of 80 B or
96 B, fails it, while the First and Middle responses already written stay in the buffer. A
zero-length READ is answered by an Only response with no payload.

A Last or Only response, or an atomic ACK, then retires its WQE. Its CQE carries status 0, the
opcode 2, 3 or 4, and the WQE's ``length`` as the byte count, and is written only after every
write of the WQE's data has its B response, so software that sees the CQE sees the data. An ACK
never retires a READ or atomic, whatever its PSN.

A response that fails a local check completes its WQE with an error CQE, written even if the WQE is
not signaled, and the QP goes to ERR. The WQEs before it are retired with their CQEs first, as for
any response that is taken. So does a WQE one of whose data writes the host answers with
an error (``SLVERR`` or ``DECERR``). The reference text gives no completion statuses, so we take
status 4 from the ibverbs numbering, where local protection error is the requester's status for a
local buffer it cannot use and local access error (8) is reported by the responder. The write
failure is judged when the last response or the atomic ACK has been placed and every write of the
WQE has its answer, so the CQE comes after all of them.

.. list-table::
   :header-rows: 1
   :widths: 50 14 14 22

   * - Failing check
     - CQE status
     - ERR cause
     - Data written
   * - A First or Middle response is not one MTU, or a Last or Only response does not end the
       READ exactly
     - 7
     - 9
     - none of this packet
   * - The L_Key check fails, or the atomic's 8 bytes cross a 4 KB page
     - 4
     - 8
     - none of this packet
   * - The host fails a write of any response of the WQE, or the atomic's write
     - 4
     - 8
     - what the host kept

Earlier responses of the READ stay where they were written. A NAK at a READ's or atomic's own PSN
completes it with the status of the NAK codes table, as for any other WQE, and so does an error NAK
at a later PSN of the READ (below).

Error NAK inside a READ
~~~~~~~~~~~~~~~~~~~~~~~

A responder that fails a READ after it has started answering it (the region was deregistered, for
example) sends the error NAK in place of the response packet it could not send, with that packet's
PSN, and sends nothing more of the READ. A remote access error NAK ends the READ with an error
completion and is never retried. Our own responder does the same ("READ and atomic requests" above).
The transport reference text, "InfiniBand transport layer: QP, segmentation, transport services and
partitions", section 6, does not cover errors in the middle of a READ response. The rule is taken
from *InfiniBand Network Architecture*, chapter 17, section "Nak Errors".

So an error NAK (syndrome 0x61 to 0x7F) at ``p`` is not an implicit NAK when the oldest unanswered
WQE is a READ with first PSN ``f`` and last PSN ``l`` and ``p`` lies after ``f`` and at or before
``l``. It is handled as a NAK at the READ's own PSN would be. The WQEs before the READ retire with
their CQEs, ``una_psn`` becomes ``p``, the READ completes with the status of the NAK codes table,
the transport timer stops and the QP goes to ERR with cause 1. Nothing is rewound and no retry count
is spent. This holds whether or not some of the READ's responses were lost before the NAK, and
whether or not an implicit NAK was already taken for the READ. An atomic takes one PSN, so no NAK
can lie inside it. A sequence-error or RNR NAK inside a READ, which no responder sends, is still an
implicit NAK.

For example, a READ of 64 KB with a 4 KB MTU takes PSNs 0x200 to 0x20F. Its responses at 0x200 to
0x204 are written, and the responder then fails the key check for the packet at 0x205 and sends a
remote access error NAK at 0x205. The READ completes with status 10, the QP goes to ERR, and the
data of the first five responses stays in the local buffer.

Implicit NAK
~~~~~~~~~~~~

Responses of one QP come back in PSN order, so a response for a later PSN means that the responses
still owed by an earlier READ or atomic were lost. These events are implicit NAKs for the oldest
unanswered READ or atomic, with first PSN ``f`` and resume PSN ``r`` as above:

- an ACK at ``p`` where ``f`` is at or before ``p``;
- a NAK or RNR NAK at ``p`` where ``f`` is before ``p``, except an error NAK inside a READ, as
  described above;
- a READ response or atomic ACK at ``p`` where ``r`` is before ``p``.

The event first retires the WQEs before the READ or atomic, with their CQEs, as it would
otherwise. Then ``una_psn`` becomes ``r``, and the QP rewinds to ``r`` as after a sequence-error
NAK: the epoch advances, the transport timer stops and one is counted in ``REWINDS``. An implicit
NAK does not spend ``retry_left``, because only a later response can cause one. Its progress goes
only as far as ``r``: the retry counts reload and an RNR wait ends if ``r`` is after the old
``una_psn``, and otherwise they keep the values they had before the event. A remote error NAK that
is an implicit NAK (one after the READ's last PSN, or after an atomic) is otherwise ignored, so its WQE is sent again and the QP does not go to ERR. A
sequence-error or RNR NAK rewinds to ``r`` instead of ``p``, and its retry counts are handled as for
a NAK at ``p``, reload and spend included. An RNR wait still applies. A NAK that exhausts a retry count is never an implicit NAK.
It completes the READ or atomic with status 12 or 13. A timeout is never an implicit NAK either. It
rewinds to ``una_psn``, which is ``r`` when the oldest unanswered READ has part of its responses.

An implicit NAK is taken once per gap. It sets ``implicit_nak``, and progress clears it. While it is
set, an event that would be an implicit NAK with ``r`` equal to ``una_psn`` is dropped and counted
in ``ACK_DROPS``, after the WQEs before the READ or atomic have been retired. A sequence-error NAK or
an RNR NAK is not dropped this way, and neither is an error NAK that the QP held (see `Error
NAKs`_), because the QP has sent nothing since it was admitted again.

For example, take a READ of 600 B at PSNs 0x101 to 0x103 with a 256 B MTU, and ``una_psn`` 0x101.
The First response at 0x101 is written at ``laddr`` and moves ``una_psn`` to 0x102. The Middle
response at 0x102 is lost. The Last response at 0x103 is then an implicit NAK: the READ is asked for
again from 0x102, at ``raddr + 256`` for 344 B. A second copy of the Last response at 0x103, still
on the link, is dropped as the same gap. The new responses at 0x102 and 0x103 are written at
``laddr + 256`` and ``laddr + 512``, and the Last one completes the READ.

Fields and counters
~~~~~~~~~~~~~~~~~~~

Requester completion writes these context fields, always under the QP's lock: ``una_psn``,
``sq_ci``, ``retry_left``, ``rnr_retry_left``, ``rnr_wait``, ``timer_armed``, ``expiry_tick``,
``implicit_nak``, ``timer_park``, and for a held error NAK ``next_psn`` and bits 1:0 of
``send_offset`` in the requester bank, and ``epoch`` in the common bank. While
an RNR wait or a park is armed, ``expiry_tick`` holds its wake tick.

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Counter
     - Name
     - Counts one for each
   * - 21
     - ``ACK_DROPS``
     - ACK, NAK, READ response or atomic ACK dropped by the range check, the QP state or the
       response checks, sequence-error NAK ignored at an armed RNR wait, implicit NAK not taken
       again for the same gap, and ACK or NAK other than an error NAK that ends a park on the
       transport timer
   * - 22
     - ``TIMEOUTS``
     - timeout that rewinds (not one that exhausts the retry count), and park on the
       transport timer
   * - 23
     - ``REWINDS``
     - rewind for a sequence-error NAK, a timeout or an implicit NAK
   * - 24
     - ``RNR_WAITS``
     - RNR NAK that starts a wait (not one that exhausts the count)

Memory invalidation
-------------------

A region is invalidated by the ``DEREG_MR`` command, by a received SEND with Invalidate, or by a
local invalidate WQE (send opcode 8, key in ``imm_inv``). The key names the region as for any
lookup: bits 31:8 index the key table and bits 7:0 must equal the entry's ``key_byte``. A SEND with
Invalidate names its key in the IETH, which only SEND Last with Invalidate and SEND Only with
Invalidate carry, and the responder invalidates that region when it executes the SEND
(*RDMA-InfiniBand packet format analysis, part two*, section 2.1, the ninth extended transport
header, and section 2.2.12, Invalidate Extended Transport Header). The R_Key is the credential that
registration issues and that the responder checks before it touches memory (*InfiniBand transport
layer: QP, segmentation and reassembly, transport services and partitions*, section 8.2, step 4).
The reference documents say no more than this, so the checks below and the outcome of a failed
check are our own rules.

.. list-table:: Invalidation checks
   :header-rows: 1
   :widths: 40 20 20 20

   * - Check against the key entry
     - ``DEREG_MR``
     - SEND with Invalidate
     - Local invalidate
   * - ``state`` is 1 (valid)
     - yes
     - yes
     - yes
   * - ``key_byte`` equals key bits 7:0
     - yes
     - yes
     - yes
   * - ``pd`` equals the QP's PD
     - no
     - yes (receiving QP)
     - yes (sending QP)
   * - ``rights`` grant remote write, read or atomic
     - no
     - yes
     - no

When every check passes, the engine writes ``state`` = 2 (invalid) and ``generation`` plus one
(modulo 256) into the key entry, with one 4-byte write of bytes 3 to 6, and marks the region invalid
on chip. Page-table lines of the region that are cached or still being read are not used for the
key again, as long as its generation is not taken back (see the end of this section).
From then on every lookup of the key fails as a key in the invalid state: a remote request draws a
remote access error NAK (code 2) and its QP goes to ERR, a receive buffer draws a remote operational
error NAK (code 3) with a local protection error completion, and a send WQE completes with a local
protection error (status 4).

The invalidation is reported only when the key-table write has its B response and every host access
translated before the invalidation has finished, that is, every write has its B response and every
read has its last R beat. An access counts as translated before the invalidation when its key check
was made before the key was locked for the invalidation. Lookups that reach the translation unit
after it accepted the invalidation always see it.

.. list-table:: Outcome of an invalidation
   :header-rows: 1
   :widths: 22 39 39

   * - Source
     - Checks pass
     - A check fails
   * - ``DEREG_MR``
     - Command status 0x02.
     - Command status 0x11. The entry is not written.
   * - SEND with Invalidate
     - The receive CQE has status 0, ``inv_valid`` = 1 and the R_Key in ``imm_inv``, and is written
       after the report point above.
     - The entry is not written. The payload is placed and the SEND is acknowledged as usual. The
       receive CQE has status 9 (remote invalid request), ``inv_valid`` = 0 and the R_Key in
       ``imm_inv``, and the QP goes to ERR with cause 5.
   * - Local invalidate
     - The send CQE has opcode 5, status 0 and byte length 0, and is written after the report
       point above. A local invalidate that is not signaled, on a QP without ``sig_all``, writes
       no CQE.
     - The entry is not written. The send CQE has opcode 5 and status 4 (local protection error),
       and the QP goes to ERR with cause 8, or to SQE on UC.

Receive processing never waits for a SEND with Invalidate, and neither do other QPs. While a QP's
SEND with Invalidate waits for its invalidation, SENDs and WRITEs with immediate of other QPs are
received, placed and completed as usual, their CQEs written without waiting for it. Receive CQEs of
the waiting QP are written after it, in order. The responder holds up to two invalidations that are
not yet reported, and sets aside up to two receive CQEs: those of the waiting SENDs with
Invalidate and those of their QPs behind them. A SEND with Invalidate that finds two invalidations
held or both places taken, and a packet of a QP with a CQE set aside that would add a receive CQE
while both places are taken, is refused without any change to the QP. On RC it draws an RNR NAK
with the QP's ``min_rnr_timer`` at its own PSN, consumes no receive WQE, and is accepted when the
requester sends it again. On UC and UD it is dropped. For example, with two SENDs with Invalidate
of QP A waiting behind a busy deregistration, a further SEND of A, and a SEND with Invalidate of
any QP, gets an RNR NAK, while SENDs of QP B are placed and their CQEs written, and WRITEs without
immediate of every QP are placed and acknowledged as usual.

A local invalidate WQE is carried on RC and UC QPs, and on UD it fails its local checks with
status 2. It takes no PSN and sends no packet. On RC it starts once every earlier WQE of the QP has
been acknowledged, and it holds the QP's later WQEs until its invalidation is reported, so its CQE
sits in SQ order and the accesses of the WQEs before it have finished by then. For example, an RC
QP that posts a 3,000 B SEND from region K, a local invalidate of K and a SEND from K gets a
status 0 CQE for the first SEND, then the local invalidate's, and the second SEND completes with
status 4 because K is invalid by the time it is translated. Other QPs keep sending while a local
invalidate waits. The engine handles one local invalidate at a time, so a local invalidate of a
second QP starts after the first one's CQE.

The engine itself never writes the entry back to valid. Software registers the region again, after
the invalidation was reported, by writing a valid entry that keeps the generation the engine wrote
or a later one. A lookup made after that reads the new entry from host memory. An entry written
with an older generation can hit page-table lines cached before the invalidation.

Events
------

Events reach software through four event queues in host memory, and an MSI write of the queue
tells software that new entries are there. Each queue has its own registers (``EQ_BASE``,
``EQ_CTRL``, ``EQ_CI``, ``MSI_ADDR`` and ``MSI_DATA`` of queue ``n`` at 0x20 ``n`` past those of
queue 0), its own producer index and owner pass, and its own MSI. Software sets ``EQ_BASE``,
``EQ_CTRL.LOG_SIZE`` and ``EQ_CI``, and the MSI registers, before it sets ``EQ_EN``. A queue that
software does not use stays disabled.

Choosing the queue
~~~~~~~~~~~~~~~~~~

Bits 1:0 of a CQ context's ``eqn`` name the event queue of that CQ, and the engine ignores bits 7:2,
so software writes 0 to 3 there. Every event goes to exactly one queue:

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Event
     - Queue
   * - ``COMPLETION``, ``CQ_ERROR``
     - The queue of the CQ.
   * - ``QP_FATAL``, ``SQ_DRAINED``, ``LAST_WQE_REACHED``
     - The queue of the QP's send CQ (``send_cqn``), whichever queue its receive CQ uses.
   * - ``SRQ_LIMIT``
     - Queue 0, because an SRQ has no CQ of its own.
   * - ``DEFER_RING_ERROR``, ``DEFER_READ_RING_ERROR``
     - Queue 0, because a ring entry names no CQ.
   * - ``QP_FATAL`` and ``CQ_ERROR`` of a failed context read or write-back
     - Queue 0, because the context that leads to the queue could not be read.
   * - A QP event whose send CQ the context cache refuses to lock (a CQN out of range, for example)
     - Queue 0.

For example, a QP with send CQ 61 (``eqn`` 2) and receive CQ 60 (``eqn`` 1) gets its send
completion events on queue 2, its receive completion events on queue 1, and its ``QP_FATAL`` and
``SQ_DRAINED`` on queue 2. Software that wants one queue for everything gives every CQ ``eqn`` 0.

Arming
~~~~~~

A ``CQ_ARM`` doorbell sets the CQ's ``arm`` field. Type 1 (any) asks for an event on the next CQE
written to the CQ. Type 2 (solicited) asks for an event on the next solicited CQE, which is a
receive CQE with ``solicited`` set, or any CQE whose status is not success. Type 0 disarms. An arm
never weakens one that is already set: type 2 on a CQ armed with type 1 leaves it at type 1. Type 3
is ignored.

The first CQE written after the arm that matches it raises exactly one ``COMPLETION`` event, and the
CQ is disarmed in the same context update, so every further event needs a new ``CQ_ARM``. A
completion discarded because its CQ is in error raises no event and leaves the arm set. An arm takes
effect for CQEs written after the doorbell's context update. A CQE that was already in the ring
raises nothing, so software arms first and then polls the CQ once more, as usual with verbs.

Sources
~~~~~~~

The engine raises every event type today.

- ``CQ_ERROR`` is raised once, by the completion that finds the CQ full (its producer index is
  2^``log_size`` ahead of ``ci``). The CQ enters its error state, and that completion is discarded.
  The QP of the discarded completion is then moved to ERR, which raises a ``QP_FATAL`` with cause 6
  behind the ``CQ_ERROR`` entry. A failed CQE write, CQ context read or CQ context write-back also
  raises ``CQ_ERROR``, with cause 10 (see the host port).
- ``QP_FATAL`` is raised when an error found by any unit (the causes listed with the event entry)
  moves a QP to ERR. An error that finds the QP already in RESET or ERR, an error that moves a UC or
  UD QP to SQE, and a ``MODIFY_QP`` to ERR raise no event. The entry follows the B responses of the
  QP's CQEs written before the error, and its flush-error CQEs may land before or after it. A failed
  QP context read or write-back raises ``QP_FATAL`` with cause 10 without moving the QP.
- ``DEFER_RING_ERROR`` is raised, with cause 10, when the host fails the read or the write of a
  deferred send ring entry (see `Deferred send ring`_). It names no QP or CQ.
- ``DEFER_READ_RING_ERROR`` is raised, with cause 10, when the host fails the read of a deferred
  request ring entry (see `Deferred request ring`_). It names no QP or CQ.
- ``LAST_WQE_REACHED`` is raised when a QP on an SRQ enters ERR, by an error or by ``MODIFY_QP``,
  once its flush-error CQEs are written. The responder takes no SRQ WQE for the QP after that.
- ``SQ_DRAINED`` is raised as `SQD`_ describes. Its entry, like that of ``LAST_WQE_REACHED``, is
  issued after the B response of every CQE that the completion unit had accepted when the event
  came up.
- ``SRQ_LIMIT`` is raised by an SRQ whose ``limit`` is not 0 when a SEND takes a receive WQE from it
  and fewer than ``limit`` WQEs remain posted, that is when (pi - ci) mod 2^16 after the take is
  below ``limit``. The same context update writes ``limit`` = 0, so the event is raised once per
  arm. Software arms the SRQ with the ``limit`` of ``CREATE_SRQ`` or with an ``SRQ_ARM`` doorbell,
  after posting WQEs. An SRQ armed with a limit above its posted count raises the event at the next
  WQE taken. For example, an SRQ with 6 WQEs posted and armed with a limit of 3 raises it when the
  fourth SEND leaves 2 posted. The reference texts say nothing of an SRQ limit, so this rule is our
  own, and it follows the verbs SRQ limit. The event may be dropped like any other
  (``EVENT_DROPS``), and an event that finds the responder's two-entry queue toward the completion
  unit full is dropped and counted the same way.

Writing the event queue
~~~~~~~~~~~~~~~~~~~~~~~

Events are written in the order the engine raises them, each with one 16 B write at ``EQ_BASE`` +
16 (pi mod 2^``LOG_SIZE``) of its queue, where pi is that queue's producer index. Pi starts at 0 and
advances by one for every entry written to the queue. Software reads the entry at its consumer index
until the owner bit shows the pass it expects, and writes the index of the next entry it will read
to ``EQ_CI``. The order holds across queues too: two events of different queues are written in the
order they were raised. It also holds between QP events and ``SRQ_LIMIT``. For example, a
``QP_FATAL`` whose send CQ's context has to be read from host memory is written before an
``SRQ_LIMIT`` raised after it, which waits for it. The one exception is an event with cause 10 for
a failed context access (``QP_FATAL`` or ``CQ_ERROR`` in queue 0), which can be written ahead of
QP events raised before it that still wait for their send CQ's context. Failed context accesses
keep their order among themselves.

An event entry is written only after the B response of every CQE that the engine wrote before the
event was raised. CQEs are issued in the order they are produced, so on the AXI channels this
means:

- a ``COMPLETION`` entry is issued after the B responses of the CQE that raised it and of every CQE
  issued before that one, so software that reads the entry finds those CQEs in memory;
- a ``CQ_ERROR`` entry is issued after the B response of every CQE written to that CQ;
- CQEs issued after the one that raised an event may land before or after its entry.

While a queue's ``EQ_EN`` is 0 no entry or MSI is written to it, its events are discarded without
being counted, and its pi is held at 0. A ``COMPLETION`` event disarms its CQ all the same. Software that clears ``EQ_EN`` to move or resize the queue writes ``EQ_CI`` = 0 before
it sets ``EQ_EN`` again. ``EQ_BASE`` and ``LOG_SIZE`` are changed only while ``EQ_EN`` is 0.

Failed event writes
~~~~~~~~~~~~~~~~~~~

An event entry write that the host answers with an error sets ``EQ_ERR`` (bit 10 of the queue's
``EQ_CTRL``). From then on the queue discards its events, each counted in ``EVENT_DROPS`` as for
a full queue, and writes no entry or MSI for them, until software clears ``EQ_EN`` and sets it
again. Writing ``EQ_EN`` = 0 clears ``EQ_EN`` and ``pi`` as usual, and ``EQ_ERR`` with them, so
software writes ``EQ_CI`` = 0 before it enables the queue again. Entries written after the failed
one and before its error answer came back stay in the queue. The other queues are not affected.

An MSI write that fails sets ``MSI_ERR`` (bit 11) and changes nothing else, so MSIs go on being
written and ``MSI_ERR`` stays set until ``EQ_EN`` is cleared. Both failures are counted in
``HOST_ERRORS`` like any other.

Event queue overflow
~~~~~~~~~~~~~~~~~~~~

A queue is full when its pi - ``EQ_CI`` (mod 2^16) equals 2^``LOG_SIZE``. An event raised for a
full queue is dropped: no entry and no MSI is written for it, and ``EVENT_DROPS`` (counter 26) is
incremented. Nothing else changes, and the other queues go on taking their events. The engine goes on raising events and writes them as soon as
``EQ_CI`` shows room, so the queue holds the events before the gap and after it. A dropped
``COMPLETION`` event has still disarmed its CQ, so software that sees ``EVENT_DROPS`` grow re-arms
and polls each of its CQs. A dropped ``QP_FATAL`` leaves its QP in ERR all the same, and software
finds such QPs by reading their state with ``QUERY_QP``.

MSI writes
~~~~~~~~~~

An MSI is one 4 B write of the queue's ``MSI_DATA`` to its ``MSI_ADDR`` (one beat, with ``wstrb``
set for those 4 bytes), sent while the queue's ``MSI_EN`` is 1. Each queue owes its own MSI after an
entry is written to it. MSIs are coalesced over back-to-back events. After writing an entry the
engine sends the MSIs owed, unless another event has already been raised and its entry is not
written yet, and in that case they follow the last entry of the run, lowest queue first. So, for
each queue, while its ``MSI_EN`` stays 1:

- every entry written is followed by an MSI, and an MSI is never issued without an entry before it
  that no earlier MSI covered;
- there are at most as many MSIs as entries written, and exactly as many when each event is raised
  after the MSI of the one before it has been issued;
- an MSI is issued on the AXI write channels only after the B response of every entry it follows,
  so software that takes the interrupt finds those entries in memory;
- a dropped event sends no MSI of its own.

An MSI uses the register values at the time it is issued. Clearing a queue's ``MSI_EN`` cancels an
MSI that is owed but not yet issued. An MSI is issued when its AW is first offered (``awvalid``
rises), and a cancelled MSI offers neither its AW nor its W beat. A write to ``EQ_CTRL``,
``MSI_ADDR`` or ``MSI_DATA`` whose AXI-Lite B response the host has taken before then is seen by the
MSI, however long the host holds ``awready`` low. Once the AW is offered, it and the W beat stay
unchanged until the host takes them, as AXI requires, so a register write after that point applies
to the next MSI.

Reset
~~~~~

A reset clears every event register, sets the pi of every queue to 0 and discards events not yet
written, and any MSI owed. The ``arm`` of a CQ lives in its context and is lost with it.

Requests that meet
------------------

Two SQ doorbells for one QP
    Both update ``sq_pi`` in order. The scheduler sees the newer index. WQEs are sent in ring order.

An RQ doorbell and a SEND for one QP
    The order is free. If the SEND is checked first and finds the ring empty, it gets an RNR NAK and
    the peer retries.

A command and traffic on one QP
    The command takes the QP's context lock, so it falls between two packets. Packets queued for
    transmit before a change to ERR or RESET are dropped by their stale epoch. A received packet
    checked before the change is completed under the old state.

A flush and the completions of its QP
    A send completion posted before the move to ERR or SQE comes before the flush-error CQEs, and
    one that requester completion handles after it is discarded without a CQE, because the flush
    has completed that WQE. A receive completion of a packet checked before the move to ERR also
    comes before the flush-error CQEs of the receive queue.

A CQE and its data
    A CQE is written only after every earlier data write has its B response, so software that sees
    the owner bit change also sees the data.

A CQ_ARM and a CQE on one CQ
    Both take the CQ's context lock, and the order is free. If the CQE is written first, it raises
    no event and the arm waits for the next one.

An SRQ_ARM and a SEND taking a WQE from the SRQ
    Both take the SRQ's context lock, and the order is free. If the SEND comes first, it sees the
    old limit, and the new one is checked at the next WQE taken.

A UC or UD send and the reuse of its buffer
    The CQE is written after the builder has made the last beat of the last packet, so the payload
    has been read in full. A buffer reused after the CQE is seen never changes a packet sent.

A failed host access and the QP's later work
    The QP goes to ERR (or SQE) after the failure is seen, which can take a host latency. Packets
    of the QP that are built meanwhile are sent, and completions that reach requester completion
    before the state change are written as usual.

An event and an EQ_CI write
    The full check uses ``EQ_CI`` as it stands when the entry is about to be written. An ``EQ_CI``
    write that lands first makes room for it.

Two units on one context line
    Each unit locks the line for a read, an optional write and an unlock, so their updates never
    interleave. Which unit goes first is free.

An invalidation and traffic on the same key
    Whichever the translation unit sees first goes first. Packets of a WRITE whose key check came
    earlier are placed, and they land before the invalidation is reported. Later packets, of any QP,
    draw a remote access error NAK, so a WRITE message can be cut short with its first packets
    placed. No write or read through the key reaches host memory after the command status or the
    receive CQE of the invalidation. The responder checks the key of a SEND or WRITE that starts a
    message as soon as the packet has arrived and its receive WQE or PD is known, so such a packet
    can be checked before an invalidation that the engine accepts while the packet still waits
    behind others, and is then placed.

A SEND with Invalidate and the next request of its QP
    From the SEND on, the responder takes the key as invalid for every later request of the QP
    that names a key of the same region (bits 31:8), until the translation unit has the
    invalidation. A WRITE, READ or atomic that follows the SEND with Invalidate in PSN order and
    uses the same R_Key therefore always fails with a remote access error NAK, and a SEND whose
    receive buffer uses that key completes with status 4.

Two invalidations of one key
    They are handled one at a time in the order the translation unit accepts them. The second finds
    the key invalid and fails.
A response and a timer check of one QP
    They are handled in the order they reach requester completion. A check that follows an ACK
    which restarted the timer finds the expiry moved and does nothing. A timeout that is taken
    first rewinds, and the ACK is then checked against the rewound range.

A response and a QP's move to ERR
    A response handled before the command unit has moved the QP to ERR acts under the old state,
    so an ACK that arrives just after a remote error NAK can still retire WQEs and write CQEs.

A doorbell or command and a reset
    An access accepted before reset asserts is lost with the rest of the state.

A response and a park of one QP
    They are handled in the order they reach requester completion. A response taken before the
    park acts on the resident QP, and one taken after it ends the park as described in `Parks on
    the transport timer`_, also while the QP is still leaving its entry. An error NAK taken after
    the park is held as well, and completes its WQE with its status once the QP has resent past
    it (see `Error NAKs`_).

An SQ doorbell and an RNR wait on one QP
    The new ``sq_pi`` is written to the context at once. The QP sends nothing before its wake tick,
    then resends from the PSN of the RNR NAK and goes on to the new WQEs.

A rewind and packets of the QP already queued for transmit
    Every queued packet of the QP carries the old epoch and is dropped, in the scheduler or in the
    builder, so the link sees the QP's packets in PSN order from the rewound PSN on.

A READ and a WRITE of one QP to the same bytes
    The READ's payload is read after the WRITE's placement has its B response, so a READ that
    follows a WRITE in PSN order returns the WRITE's data.

An atomic and a later SEND or WRITE of its QP
    The SEND or WRITE is placed and completed only after the atomic's write is acknowledged.

Atomics of different QPs on one 8-byte word
    They execute one at a time, in the order the engine accepted them, and each sees the result of
    the one before.

A READ and an atomic on one word
    A READ's payload read waits while an atomic holds a word inside it, so it sees the word either
    before the atomic's read or after its write.

An ACK and a READ response of one QP
    The ACK of a request after the READ leaves after the READ's last response packet, also when
    the READ is a duplicate. If a duplicate READ at or before the ACK's PSN arrives while both
    still wait, the older READ's response ends before the duplicate's PSN and a plain ACK is not
    sent, because the requester sends those requests again. A NAK or atomic answer is always sent,
    after the older READ's whole response.

