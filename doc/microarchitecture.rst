Microarchitecture
=================

The twelve units of vidalia-rdma talk to each other over valid/ready and pulse
interfaces. Every inter-unit signal is named ``<source>_<destination>_<name>`` and
is declared once in ``rtl/vdl_top.v``, which is the reference for port lists. The
ports and registers seen from outside are specified in ``interface.rst``. Field
widths, codes and bit positions live in the include files under ``rtl/include``
and are not repeated here.

Everything runs on ``clk`` with the core reset ``core_rst_n``, which is ``rst_n``
synchronized by ``vdl_rst_sync`` (asynchronous assert, synchronous release). Only
``vdl_obs`` also runs logic on ``tck``.

Handshake rules
---------------

Unless a row below says otherwise, an interface is valid/ready. A transfer happens
in a cycle where both are high. Once valid is raised, valid and the payload hold
until the transfer, and valid never depends on ready in the same cycle. Ready may
depend on valid. Every unit drives its outputs to zero while in reset, and every
ready is low while the logic behind it is in reset.

Interfaces with no ready are pulses. The receiver takes them in the cycle they are
asserted, and its design must guarantee room for them.

.. list-table:: Pulse interfaces
   :header-rows: 1

   * - Signals
     - Rule
   * - ``ctx_<client>_rsp_*``, ``ctx_host_rsp_*``
     - One response per accepted request, in request order per client, with the
       request's tag echoed.
   * - ``ctx_upd_*``
     - Sent after every op that changes state, class, UNA, next PSN, EPSN or the
       retransmit mask, with the values after the op. At most one per cycle.
   * - ``host_qp_wr_*``
     - Sent once after the context accepted a modify QP, and for a move to RESET
       only once the CQ path holds no CQE of the QP and every doorbell queued
       before the command has been taken. Each unit copies the argument words it
       owns (SQ and path fields, PD, MTU, class, CQ numbers).
   * - ``mpt_<client>_rsp_*``
     - One response per accepted request. Responses may come back out of request
       order (a miss does not block a later hit). The tag identifies the request.
   * - ``rxo_mpt_free_*``
     - One per slot that ``vdl_rxo`` frees, after the slot's placement writes were
       accepted or its packet was dropped. The tag is the slot number.
   * - ``sq_sched_prep_*``
     - The prepared-packet bits of one QP, sent whenever any of them changes, with
       the wire length of the packet its next grant takes (a retransmission
       first, then a READ response, then a new packet).
   * - ``sched_sq_grant_*``
     - One grant at most every second cycle.
   * - ``sq_sched_charge_*``
     - One charge per grant, in grant order, with zero bytes when the grant
       produced no packet.
   * - ``sq_sched_backlog``
     - A level without handshake, high while eight or more descriptors are queued
       in ``vdl_sq`` or claimed by its ops in flight.
   * - ``sq_sched_room``
     - A level without handshake, high while ``vdl_sq`` has room in its queues for
       one more op and no grant waiting.
   * - ``*_obs_evt_*``
     - One count event per source per cycle. ``vdl_sq`` sends event 2 for every
       retransmission it hands to ``vdl_txb``, and ``vdl_obs`` moves it to the
       cause of the QP's last mark.
   * - ``loss_obs_mark_*``
     - One per ACK, NAK or READ-response result that marked PSNs for
       retransmission or was an RNR NAK, with the cause from the result. An RTO
       expiry marks through the timeouts event of ``vdl_tmr``.
   * - ``*_tmr_*``, ``*_loss_ackq_*``
     - Timer commands and ACK queue pushes. The receivers keep one flag per QP, so
       a repeated command only updates that flag.
   * - ``sq_ctx_drained_*``, ``rxo_ctx_drained_*``
     - Sent once per QP in ERROR, when the unit has completed every WQE of the QP
       with FLUSH and has nothing of it outstanding. When both have arrived and
       ``vdl_mpt`` has no page-list line read of the QP out, the context sets the
       QP's drained flag with an MT_DRAINED op.
   * - ``ctx_mpt_drain_qpn``, ``mpt_ctx_drain_busy``
     - A query without handshake. The QPN comes from a flop of ``vdl_ctx``, and
       ``vdl_mpt`` answers in the same cycle whether a page-list line read started
       for that QP has not yet returned. The context registers the answer.
   * - ``rxo_rxp_free_*``
     - Returns a receive buffer handle. Handles are returned in any order, at the
       earliest in the cycle of the last beat of the handle's read.

Context pipeline
----------------

The context pipeline in ``vdl_ctx`` serves the transmit (``vdl_sq``), receive
(``vdl_rxo``), ACK (``vdl_loss``) and timer (``vdl_tmr``) clients plus the
maintenance port (``vdl_host``), the snapshot port (``vdl_obs``), three error
request ports and its own init sweep. It grants one op per cycle, receive and ACK
first, then timer, transmit and maintenance. The op reads the entry and the QP's two
pool blocks, applies the op's update, writes back and answers the client. Ops on
one QP take effect in grant order, so a client may issue back-to-back ops on one QP
and see each result reflect the one before. Each op's operand and result fields
are listed in ``vdl_ctx.vh``. A request on an error port becomes an MT_ERROR op
with the port's cause. The port of ``vdl_sq`` can also carry a NAK syndrome and
PSN, which the op records for the responder (see READ responses). An MT_ERROR op
for a QP in RESET changes nothing. ``vdl_sq`` fetches and prepares nothing for a QP
in RESET, so such a report can only belong to the connection the QP has left.

The ACK, NAK and READ-response ops keep the highest cumulative PSN in the entry
as an offset above UNA, 8 bits rather than a 24-bit PSN. The op raises it, moves
UNA to the lower of it and the first awaited READ PSN, and takes the move off the
offset, just as the SACK, retransmit and READ masks are shifted by the move. For
example, an ACK for p + 3 while the READ at p still waits leaves UNA at p and the
offset at 3, and the response for p then moves UNA to p + 3 at once.

In bitmap mode the recovery bit of the entry tells whether a round is open. Only
duplicate-ACK mode uses it for recovery, and the 784-bit entry, which is also the
snapshot layout, has no bit to spare. The retransmission and validation ops set
it, and the ACK op compares the echo timestamp with the round time only while it
is set. The 32-bit timestamps wrap every 11.2 s, so a round time left from a quiet
QP would otherwise look newer than every echo for half of that time.

The bitmap pool (256 blocks of 128 bits, even and odd banks) and its free list and
class reservations are part of ``vdl_ctx``, because every allocation and free is
done by a context op. Beside its 128 receive marks a block word holds 128 end bits,
so each bank RAM is 256 bits wide. An ahead packet that ends a SEND or
WRITE-with-immediate message sets its end bit along with its mark.

The responder's message count (the MSN of every ACK and NAK) counts the SEND and
WRITE-with-immediate messages whose last PSN EPSN has passed. A receive op that
moves EPSN adds one for its own packet when that packet ends such a message, and
one for every end bit among the marked PSNs it passes. For example, with EPSN at p,
a SEND ONLY marked ahead at p + 1 and the WRITE at p then arriving, EPSN moves to
p + 2 and the count goes up by one. Counting those bits in modify 2 after the gap
search would not fit the cycle, so we split it. Modify 2 finds the passed PSNs as a
prefix AND of the marks, side by side with the gap search, and counts the end bits
among them in 32 groups of eight. Write-back adds the groups to the count in the
entry. The RAM write and both forwarding paths take the entry after that add, and
no op reads the count before modify 2, so an op that follows on the same QP always
sees it.

The context sets a QP's drained flag only after both drain reports have arrived
and ``vdl_mpt`` has no page-list line read of the QP out, because such a read
would otherwise outlive the QP's return to RESET. A QP with both reports is put on
``ctx_mpt_drain_qpn``, the answer is registered the next cycle, and in the cycle
after that the QP is either handed to the arbiter as an MT_DRAINED op or, when the
answer was busy, marked deferred. Deferred QPs keep their reports and are skipped
by the search, so a busy QP never holds up the others. When the search finds no
other QP, the deferred marks are cleared together and every busy QP is asked
again, about once every four cycles while it is the only one waiting.

The init sweep steps once per cycle through the 4,096 entries of the region table
in ``vdl_mpt``, the longest table, and clears a context entry in each of its first
1,024 steps. ``vdl_sq`` and ``vdl_rxo`` sweep their own per-QP tables in 1,024
cycles and ``vdl_mpt`` its region table in 4,096, all from the same reset, and the
pool's free list is kept in reset flops. So every swept table is clear when
``ctx_init_done`` rises, and it stays high until the next core reset. A unit that
adds a table deeper than 4,096 entries must lengthen the sweep.

DMA clients
-----------

Read requests carry a byte address and a length of 1 to 4,096 bytes. The data comes
back as the 64-byte aligned beats that cover the range, with ``first`` on the first
beat and ``last`` on the last, and with the request's tag on every beat. The client
knows the start offset from its own address. A request whose AXI read returned an
error has ``err`` set on every beat, and ``vdl_dma`` also asks the context to move
the owning QP to error. Transmit payload requests come from ``vdl_sq`` and their
data goes to ``vdl_txb``.

The WQE fetch and payload clients get their reads back in request order. The
receive WQE client (``vdl_rxo``) and the page-list client (``vdl_mpt``) get each
read back as soon as all its data is in, and tell their reads apart by the tag
(the parked entry and the line fetch number). Their requests must lie within one
64-byte line, so each of their reads is a single beat. Both clients keep at most
one read per tag in flight.

.. list-table:: Read clients
   :header-rows: 1

   * - Client
     - Entries
     - Buffer beats
     - Return
   * - WQE fetch
     - 32
     - 232
     - Request order
   * - Payload
     - 64
     - 768 (48 KB)
     - Request order
   * - Receive WQE
     - 16
     - One per entry
     - By tag
   * - Page list
     - 8
     - One per entry
     - By tag

Inside ``vdl_dma`` a read holds two things. The ARID is taken at issue and freed
by the last beat of the read, so it is held only for the host latency, about 500
cycles on average at 1 to 1,000 cycles. The return entry is taken at issue too and
holds the tag, the beat count and the done and error flags until the read has left
the reorder buffer. An in-order client takes its entries and its buffer beats from
its own rings, in request order, which keeps its order however the ARIDs come
back. It returns only the oldest entry, and gets its quota back as it takes each
beat. A by-tag client takes any free entry, and the entry number also fixes its one
beat in the buffer. It returns its complete entries round robin, starting the
search just past the entry it returned last, and frees each as the beat is read
out, so the four-beat output queue is the only other place its data waits. The
return stage reads one beat per cycle for one client, round robin
among the clients that have a complete entry and room in their output queue.

Take the receive WQE client with QP 9's fetch held 20,000 cycles by host memory.
It keeps one ARID and one entry. QP 10's fetches behind it take the other three
ARIDs and further entries and come back as their data arrives, so only QP 9's
SENDs wait.

A write request carries a byte address, a length of 1 to 4,096 bytes and the
owning QP. Its data follows as a packed byte stream (byte 0 of the transfer in lane
0 of the first beat) of ceil(length / 64) beats, the last marked. ``vdl_dma``
aligns the bytes to the address, builds the strobes and splits at 4 KB. When it
accepts a request it returns the write's sequence number. Sequence numbers count
up by one per request across both write clients and wrap at 2^16.
``dma_wr_done_seq`` is the number of writes completed, so a write with number
``s`` is complete once ``(dma_wr_done_seq - s - 1) mod 2^16 < 2^15``. Because all
writes share one AWID, writes complete in request order. A burst is issued only
when the 64-entry response queue has room for it, so at most 64 bursts wait for
their responses at the host port.

An AXI error is reported to the context before any client can see the failed
transfer end. The ARID of a failed read is freed at its last beat like any other,
but its entry is marked complete, and so returned, only once ``vdl_ctx`` has taken
its error request, and ``dma_wr_done_seq`` stops at the number of a failed
write until its request has been taken. So when a client has seen every read of
a QP return and its last write pass the fence, the context already holds every
error of those transfers, and a QP never shows drained while an error request of
its own is still queued in ``vdl_dma``. Because the count can be held back, the
write path stops accepting requests once 1,024 are beyond ``dma_wr_done_seq``.
That test is taken from a register, so one more request can pass, and at most
1,025 writes are accepted beyond ``dma_wr_done_seq``, far inside the 2^15
distance that the fence check needs.

Translation
-----------

``vdl_sq`` (local key, local read) and ``vdl_rxo`` (remote key with remote write,
or local key of a receive WQE with local write) ask ``vdl_mpt`` to check a key, PD,
access rights and range, and to translate it. A response gives up to two physical
segments, ``pa0`` for ``len0`` bytes and then ``pa1`` for the rest, which starts on
a page boundary.

A request also carries the QPN of its packet. ``vdl_mpt`` takes one request a
cycle from either client into a six-stage pipeline: the region read, the key, PD
and rights checks, the page offsets, the bounds check with the line compare, the
hit or miss decision, and the response. Contiguous regions are answered from the
pipeline. For a page-list region the packet needs one or two page entries, which
sit in one line of eight entries or, for the last entry of a line, in two lines.
They can come from three places.

.. list-table:: Page-list entries on chip
   :header-rows: 1

   * - Store
     - Size
     - Filled by
     - Dropped by
   * - Translation cache
     - 64 lines, shared by every QP
     - Every page-list read
     - Replacement, or a WRITE_REGION of the line's region
   * - QP lines
     - Two lines for each QP and direction, 4,096 lines in RAM
     - Page-list reads that the QP started
     - Any WRITE_REGION
   * - Miss table
     - 16 waiting packets, 8 line reads
     - A packet that found its line in neither
     - The line's return

A QP's two lines are kept by the lowest bit of the line number, so the line a
stream is in and the line after it never compete for a slot. Whenever a packet
finds that the line after its own is neither in the QP's other slot nor in the
cache nor already being read, it starts a read of that line for its QP, as long
as two line reads stay free afterwards. For example, a 1 MB WRITE over 4 KB
pages at 4 KB MTU misses line 0 with its first packet and starts reads of lines 0
and 1. Seven packets later the stream enters line 1, finds it in the QP's odd slot,
and starts the read of line 2 into the even slot, about 900 cycles at line rate
before it is needed. With 256 QPs interleaved, each QP keeps its own pair of lines
and the cache no longer has to hold every stream, and a stream misses only on its
first line.

Next-line reads are only started while at most four of the eight line reads are
busy. Many streams can enter new lines at nearly the same time, for example 256
QPs that each write into their own 32 KB chunk and reach the end of it together.
Their demand misses then get every page-list read, because a prefetch made in such
a burst mostly fetches the line that another QP is about to read for itself.

A packet that misses waits in the miss table without holding up later packets. A
line read is made for the QPN of the packet that started it, so an AXI error on it
reaches the right QP. The same owner answers the drain query of the context:
``mpt_ctx_drain_busy`` is high while any line read made for QP
``ctx_mpt_drain_qpn``, on either side, is busy. A read counts from its allocation
until the cycle after its line returns. The answer compares the eight owners with
the query and reads no RAM, and ``vdl_ctx`` registers it before the MT_DRAINED op
uses it. A QP that already has a line read out (each side counted
apart) may start another only while three or more are free, so one QP that misses
on many lines keeps at most six and a QP with none still gets one of the last two.
Stage 3 compares the request's QP with the owners of the busy reads, and stage 4
gates the allocation with the registered result. A miss that may not start its
read goes round the pipeline again, as one that finds no free read does. A line
returning in the cycle a packet reads the QP lines is seen by that packet in the
cache instead, which is written in the same cycle. The valid bits of the QP
lines are flops, so a WRITE_REGION, which first waits for every request and line
read to finish, can drop all of them in one cycle. ``vdl_mpt`` counts each checked
page-list access once, as a hit or a miss, for the XLATE_HITS and XLATE_MISSES
registers.

A region rewrite has to wait for the received packets that were checked against
the old entry. ``vdl_mpt`` keeps a one-bit epoch that flips when the entry is
written, and for each of the 16 ``vdl_rxo`` slots whether it holds an answer and
the epoch it was given in. ``vdl_rxo`` reports each slot it frees
(``rxo_mpt_free_*``), which it does only after the slot's placement writes were
accepted or the packet was dropped. Once no slot of the old epoch is held, we take
``rxo_mpt_fence``, the newest placement write, and complete the command when
``dma_wr_done_seq`` has passed it. New requests are taken during both waits and
answered in the new epoch. One bit is enough because the next command cannot
start before this one has completed, and by then no slot of the older epoch is
left.

The send side cannot simply be waited for, because a prepared packet can sit for
any time behind a closed pacer or window, or in a QP in ERROR. ``vdl_sq`` therefore
keeps, for each QP, a fresh bit for its new-packet row, its retransmission row and
its READ-response row. A row is fresh when its translation was answered in the
current epoch (``mpt_sq_epoch``), and one flip clears every bit. A grant of a stale
new packet or retransmission takes no context op. It reads its row in a cycle
without an op response, charges zero bytes and sends the packet back to
preparation. A new packet goes back through the state loop, which prepares the
same segment again, and a retransmission goes through a refresh queue into
``vdl_sq_prep`` without involving ``vdl_sq_retx``. The queue carries the whole row,
and the row of a resend keeps the local address and key of its message in its sink
fields, which leave as zeros for anything but a READ. ``vdl_sq_prep`` translates
the refresh from that row alone, so it never reads the re-read WQE buffer or moves
the cursor. The buffer may hold another message by then. With PSN 101 of W1 in
row 0 and PSN 105 of W2 in row 1, the buffer holds W2, and a refresh of 101 built
from it would carry W2's address, key and remote address (``vdl_sq`` unit case
``retx_refresh``). READ-response rows are prepared by ``vdl_sq_rdjob``, which
withdraws every row it offered before the flip and prepares the same response again
(see READ responses), so the rewrite waits for a READ response only while its row is
being withdrawn or its grant is already under way, and never for a QP that is held
in RTR.

``vdl_sq`` also counts its work in flight per epoch. An op counts from its
transmit op to its result, which goes through a one-bit FIFO beside the ops, and a
payload read from its result to its last beat. The epoch travels in bit 6 of the
payload read tag, so the last beat of a read, taken by ``vdl_sq`` on its way to
``vdl_txb`` or dropped with a covered retransmission, tells which count to lower.
``sq_mpt_old_busy`` is high while the count of the old epoch is not zero or a
stale READ-response row is left. It comes from registers and sees the flip a
cycle late, so ``vdl_mpt`` looks at it only from the sixth cycle after the flip.
Any rewrite makes every prepared row stale, whatever its region, which costs one
extra translation for each packet that was prepared at that moment.

Transmit path
-------------

``vdl_sq`` offers a QP to ``vdl_sched`` only once its next packet is prepared. On a
grant it issues the context op, then the payload read (one DMA request per
physical segment) and then the descriptor to ``vdl_txb``, so descriptors and
payload data reach ``vdl_txb`` in the same order.

Every QP has two rows for new packets in ``vdl_sq_issue``, the head and the row
ahead. While the head waits for its grant and op, the state loop of
``vdl_sq_main`` asks for the packet one MTU further in the same message, and
``vdl_sq_prep`` translates it into the other row. When the op of the head has
passed, the row ahead becomes the head and the QP is offered again at once, so a
QP's packet rate is set by its grant and op alone and not by a whole preparation
per packet. A packet ahead past the end of its message, or ahead of a READ
request, is reported back as past the end and not made. So is one whose
translation failed, which is translated again once it is the head, because the
QP may enter ERROR only after the packets before it have left. Each row has its own fresh
bit, so a row prepared ahead is never sent through a translation older than a
region rewrite. A QP in ERROR gives up its row ahead, because the flush walk starts
at the head, and it counts as busy until the state loop has taken the result of
its last op.

A QP whose WQE fetch or preparation finds its queue full is kicked and passes
through the state loop again later. Kicked QPs are taken round robin, the next
one found a cycle ahead, so while room is short every QP gets its turn rather
than the lowest QPNs.

WQE fetches and payload reads come back in request order, and at a host latency of
1 to 1,000 cycles a read keeps its ARID for the latency of that read alone. A 1 KB
packet leaves every 35 cycles at 100 Gb/s and usually needs one WQE fetch and one
payload read, so ``vdl_sq`` keeps up to 30 WQE fetches and 30 descriptors
outstanding, and ``vdl_dma`` gives WQE fetches 24 ARIDs and payload 28. The
descriptor gives the payload length, the number of segments (0, 1 or 2) and the
length of the first segment. The start offset of each segment is its physical
address modulo 64, which ``vdl_sq`` puts in bits 5:0 of the payload read tag.
``vdl_dma`` returns the tag with every beat, so ``vdl_txb`` finds each segment's
first byte. ``vdl_txb`` takes its path fields (destination MAC and IP, UDP source
port, remote QPN) from its own table, written from ``host_qp_wr_*``.

The descriptor queue (``vdl_sq_txq``) makes the last check of a retransmission.
Next to each of its 64 entries we keep the QPN, PSN, segment count and a
retransmission bit in flops. Every context update is registered and then
compared with all 64 entries at once, and an entry whose PSN the new UNA has
passed is marked covered. Responses and updates leave the context pipeline from
the same stage in op order, so an entry pushed from a response is always in the
queue before any update of a later op is compared. A covered retransmission at
the head is popped without being offered to ``vdl_txb``. One that is already
offered stays offered until taken, since a valid may not fall before its
handshake. Its payload read was issued long before, so we keep one verdict per
descriptor that reads payload (passed or dropped, one or two segments) in a small
queue, and the payload beats from ``vdl_dma`` go through ``vdl_sq``. Beats of a
passed packet go straight on to ``vdl_txb``, and beats of a dropped one are taken
and thrown away. Only a UNA update drops an entry, because a PSN below UNA can never
be marked again, while a SACKed PSN can be if the receiver drops it later.

We also keep ``vdl_txb`` short of descriptors. A descriptor is offered only while
fewer than two handed-over packets have not yet left the frame builder, which
``vdl_sq`` learns from the frame builder's packet events. Two are enough to keep
the header merger busy at every MTU, and everything behind them can still be
cancelled. For example, with 1 KB packets and an ACK that covers the middle of a
go-back, at most the packet on the wire and the two in the frame builder leave
after the update, and the rest of the covered range is dropped in the queue.

ACK and NAK frames come to ``vdl_txb`` on their own lane from ``vdl_loss``, which
builds them from the context with an ACK build op once ``vdl_sched`` grants its
slot.

Retransmission preparation
--------------------------

``vdl_sq_retx`` turns the context's retransmit-pending bit into prepared
retransmissions. We work in steps, each one PSN: a retransmit op takes the lowest
marked PSN, the message table gives its WQE index and the first PSN of its
message, and the step then waits in a step table until it can be prepared. Every
QP has two step slots and two retransmission rows in ``vdl_sq_issue``. A step holds
its slot from the retransmit op until it is prepared and offered, and then holds a
row until its validation op has run. The slot is free again as soon as the step is
offered, so while two resends of a QP wait for their grants the next two PSNs are
already taken and looked up, and a row that frees is filled by a translation
alone. Up to 16 steps of any QPs are in motion (op, lookup, re-read or
translation) at once, and the queues between the phases are sized for that.

Steps of a QP are released to preparation one at a time and in PSN order, the
older slot first, and only while one of the QP's rows is free, because the
re-read WQE buffer in ``vdl_sq_prep`` holds one WQE per QP. At release we compare
the step's message (WQE index and first PSN) with the QP's cursor, which names
the message whose WQE the re-read buffer holds. A step of the same message goes
straight to translation. A step of another message re-reads its WQE first and
moves the cursor there. A go-back of 128 PSNs over eight messages therefore
costs eight WQE reads, not 128. With one QP at MTU 1,024, 128 resends take 1.19
times as long as 128 new packets (``vdl_sq`` unit case ``go_back``, run with
``dv/unit/sq/run.sh``, 3,619 against 3,029 cycles). When a slot was held until
the resend had run, a step waited for the resend two steps before it and then
about 23 cycles from its op to its offer, and the go-back took 1.40 times as long.

.. list-table:: Per-QP retransmission state
   :header-rows: 1

   * - State
     - Meaning
   * - Slot used, slot stored (two each)
     - A step owns the slot, and its lookup result is in the step table
   * - Older
     - Which used slot holds the older step
   * - Front, front slot
     - The oldest step has been released and is re-read or translated
   * - Rows (0, 1 or 2)
     - Offered steps that wait for their grant or validation op
   * - Row head, rows taken (in ``vdl_sq_issue``)
     - Which row is granted next, and which rows hold a prepared step
   * - Cursor valid, cursor (index, first PSN)
     - The message held by the re-read buffer
   * - Last three PSNs released
     - RAM, checked at release against a PSN taken again

A released step ends when its validation op has run (sent or dropped because an
ACK covered it), when translation fails, or when its QP enters ERROR. A failed
translation is reported to the context with the step's PSN and a resend flag, and
the MT_ERROR op drops the report once UNA has passed that PSN, because the ACK has
cancelled the resend. A failed refresh is always reported, since its row stays
taken until the move to ERROR retracts it. The
validation op also stamps the bitmap round and clears the step's PSN from the
retransmit mask, because a bitmap round can mark a hole again while its
retransmission is still being prepared. A step therefore records, when its op
takes the PSN, how many older steps of its QP have not been validated yet (up to
three: the other slot and two rows). At release it is dropped when its PSN
equals one of the PSNs of that many steps released before it. For example, the
oldest step holds PSN 70 and waits for its grant, an ACK opens a round that marks
70 again, and a younger step takes 70. Without the check, 70 would leave twice
within one round trip. A cursor is cleared when its QP enters ERROR or its SQ is set
up again, and one cursor every 64 cycles ages out, because a WQE index and first PSN
can come back after 2^24 PSNs.

Send completions and flushes
----------------------------

Send CQEs come from the message table in ``vdl_sq_cmpl``. Each QP has 16 slots,
one per WQE index modulo 16, and the first packet of a message writes the slot
with the WQE's opcode, length and PSN range. A QP whose UNA, READ fence or error
state may have moved is marked dirty, and one pass over it completes at most its
oldest message. Dirty QPs are taken round robin, the next one picked a cycle
ahead, so a QP with many messages to complete gets one pass per turn like any
other. The pass returns the freed slot to the state loop, which opens a new
message only while fewer than 16 are open.

Every CQE that a pass produces is ready for the host, so the eight-entry queue
in front of ``vdl_host`` is shared by all QPs and no QP holds up another there.
Only a READ has to wait for a write before its CQE, the placement of its
responses by ``vdl_rxo``. ``vdl_rxo`` reports a READ fence (QP, response PSN and
the write's sequence number) when the placement write is requested, and we keep
the newest fence of each QP. A READ that is acknowledged and fenced stays in its
slot until that write has completed. The later messages of its QP wait behind
it, which keeps post order, and other QPs complete meanwhile.

To know when to look at such a QP again, every fence that is still open when it
arrives also enters a wake queue of 1,024 entries. Fences arrive in write order
and writes complete in order, so the queue is sorted and only its head is
compared with ``dma_wr_done_seq``. The head leaves in the cycle its write
completes and marks its QP dirty. For example, QP 12's READ is fenced by write
8 and QP 5's by write 10, and QP 5's READ is acknowledged first. QP 9's SENDs
complete at once, QP 12 completes as soon as write 8 is done, and QP 5 and its
later messages follow write 10, whenever the host finishes it. A spurious wake
costs one pass, for example when a newer fence of the QP has arrived meanwhile.

A fence that repeats the number queued last, which happens only for a response
that placed nothing, or that finds the queue full marks its QP late instead. Late
QPs are woken together two cycles after the newest late fence has completed.
This is the only case in which a QP waits for a write of another QP. The queue
is about as deep as the 1,025 writes that ``vdl_dma`` accepts beyond
``dma_wr_done_seq`` (see DMA clients), so it fills only when nearly all of them
are READ placements. A fence from before the READ's
first PSN is ignored, because a sequence number kept for more than 2^15 writes
would read as open again.

A QP in ERROR completes every outstanding WQE with FLUSH, and each CQE still
carries its WQE's own opcode and length. Many of those WQEs never sent a packet,
so they have no slot, and some were not even fetched when the error came. We
therefore keep fetching WQEs of an errored QP, and the state loop walks its
segmentation index over them. A WQE that has sent packets already has its slot and
is stepped over. Every other WQE goes through the preparation queue as a flush
request, which reads the WQE store and, instead of translating, queues a flush
entry (opcode and length, marked as a flush) for the message table. The entry
takes the table's write port in a cycle without a message start or a row clear.
The completion side flushes the WQE at its completion index only once that slot
holds the WQE's entry, and only after the state loop has asked for the flush,
which it does once none of the QP's grants, retransmission steps, WQE reads or
translations is outstanding and none of its packets is left between its op result
and the end of its frame. A grant for a new packet stays outstanding until the
state loop has applied the issued event of its op, which reaches the loop a few
cycles after the op result. A pass of the errored QP in between would otherwise
step the walk over the message of the packet just sent, and the late event would
then add that packet's length to the next WQE. For example, a QP with WQEs 10 to
14 posted, 10 partly sent, 11 prepared and 12 to 14 still in host memory
flushes 10 from its own slot, then 11 to 14 as their flush entries arrive, in that order. The walk
needs a free slot like any message, so at most 16 flush entries of a QP wait at
once and a long SQ is flushed as its slots come back. Other QPs keep using the
preparation queue and the table between the flush requests. A flushed READ
whose responses were placed in part waits for its fence like any READ, so no
placement write lands after its CQE.

A packet granted before the move to ERROR still leaves, and it may wait a long
time for its payload. Its op result is the last event the state loop sees of it,
so the loop asks ``vdl_sq_txq`` instead. In every pass the QPN of stage 1 is
compared with the 64 descriptor entries, the eight payload verdicts and the two
frames handed to ``vdl_txb``, each of which keeps its QPN and a live bit in
flops, and with the descriptor being written in that cycle. The registered
answer reaches stage 2 with the pass. A QP that is quiet apart from such packets
kicks itself, so it passes the loop again whenever no other event is waiting and
flushes in the first pass after its last packet has left. For example, a WRITE
whose first payload read the host holds for 20,000 cycles keeps its QP from
flushing and from reporting drained until that read has returned and its frames
have left the frame builder (``vdl_sq`` unit cases ``error_held_write`` and
``error_held_response``). This covers new packets, retransmissions and READ
responses alike.

The DMA holds its write count below a failed write until the context takes the
error, so a READ whose placement write failed is still in its slot at that take.
We watch the take in ``vdl_sq_cmpl`` and keep one flag per QP, set at the take
and cleared when the SQ is set up again or the QP moves to RESET. A CQE of a
flagged QP leaves the queue with FLUSH, whatever its opcode, including a READ
already waiting at its head because its own fence had completed before the failed
write. A CQE of a QP whose move to ERROR has reached ``error_vec`` leaves with
FLUSH too, and a WQE decided while its QP is in ERROR gets FLUSH even when all its
PSNs were acknowledged. So a WRITE that waited behind a READ never completes OK
after that READ has flushed. The status is changed at the queue output only, so
post order and the CQE count are unchanged.

SQ set-up
---------

Writing the SQ group of a QP resets its ring indices in the state loop, while WQE
fetches and translations asked for by the old ring may still be in flight. We
mark those as stale when the set-up pass reaches stage 2 of the loop. The fetch
request and outstanding queues, the preparation request and done queues, the two
preparation stages and the 16 translation tags each keep the QPN and a stale bit
of every entry in flops, and the set-up compares its QPN with all of them at once.
A request still leaving the loop from an older pass enters its queue in the same
cycle or earlier, so it is marked too. No event is taken while the set-up pass is
in stage 1 or 2, which makes every result taken after it a result the marks have
seen. The same pass clears the QP's prepared bits in ``vdl_sq_issue``, so an offer
made by a pass ahead of it cannot leave an old row offered.

A stale fetch writes nothing into the WQE store, and its completion passes the
loop without moving the fetched index. A stale translation writes no row and
reports no protection failure, and its done entry is dropped by the loop. So
with the old ring's WQE read held by the host for 8,000 cycles, the new ring's
WQEs are fetched, prepared and sent at once, and the old read is thrown away when
it returns (``vdl_sq`` unit cases ``setup_held_fetch``, and ``fetch_setup`` for
``vdl_sq_fetch`` alone). Retransmission re-reads and
translations are not marked, because a QP can only be set up again from RESET or
INIT, and a QP reaches those from RTS only through ERROR and a drain.

A move to RESET restarts the ring in the same way. Its QP table write carries no
SQ words, so ``vdl_sq`` sends it into the state loop as a restart (``cfg_restart``
of ``vdl_sq_main``). The restart pass zeroes the producer, fetch, fetched,
segmentation and completion indices like an SQ write but keeps the valid bit and
the ring size, and the fetch table keeps the ring base, because only the SQ group
writes it. The pass sets the stale marks and clears the prepared bits as above,
and the same write resets the QP's message table in ``vdl_sq_cmpl``, its
retransmission cursor and its READ fence. Between the context's move to RESET and
the table write, fetches and translations of the old ring that were asked for
before the context's update reached ``vdl_sq`` may still return. All of that is
stale once the table write arrives. Take a QP in INIT with three WRITEs posted
and the read of their WQEs held by the host. It is moved to RESET, set up again with
new PSNs and no SQ group, and posts two WRITEs at indices 0 and 1 of the same
ring. Only those two are read, sent and completed, as WQEs 0 and 1, and the held
read is dropped when it returns (``vdl_sq`` unit cases ``reset_ring`` and
``reset_ring_error``, the second one after an error and a drain).

A failure already in the error queue of ``vdl_sq_prep`` is marked in the same way,
by the QP table write of a move to RESET and by the set-up pass two cycles later,
and is dropped when it reaches the head, so no failure of the old ring reaches the
context once the command has completed. One that leaves before the table write
finds the QP in RESET, because the command writes the context first, and the
context drops every report for a QP in RESET (``vdl_sq`` unit case
``stale_prep``). The table write also clears a waiting sink failure of the QP.

``vdl_sq`` keeps one bit per QP in ``reset_vec``, set while the context shows
the QP in RESET. Every QP is in RESET after a core reset, so every bit starts set.
The context's update that shows a QP in RESET sets its bit, and any other update
clears it. While the bit is set, a pass of the state loop fetches and prepares
nothing for the QP, and the update that clears the bit kicks the QP, so WQEs
posted in RESET are fetched once the QP is in INIT. A failure found in RESET would
be dropped by the context and leave the WQE failed with the QP never in ERROR.
Unit case ``reset_post`` covers a QP moved back to RESET, and ``reset_first_post``
a QP whose SQ group is written and rung in RESET after a core reset.

Transmit scheduler
------------------

``vdl_sched`` makes one decision every two cycles. In the first cycle every class
searches its members for the next ready QP after the class pointer three times
over: among the QPs with a positive deficit, among those that may still
overdraw, and among all of them. The first search that finds one gives the
class's candidate. In the second cycle the class is chosen by the weighted round
robin over classes, the grant goes out, and a class whose ready QPs have all
spent their deficit starts a new round. Its candidate is granted in that same
decision, so a new round never costs a slot. Everything the decision looks at is in flops: the ready bits,
the class membership and one positive-deficit bit and one overdraw bit per QP.
The deficits themselves are in a RAM. The class settings (type, share and rate) are
registered where they enter ``vdl_sched``, so a written setting takes effect one cycle later
and the decision starts at flops. The backlog flag of ``vdl_sq`` and the time base are
registered there too, so a class sits out on the backlog of the cycle before and the pacer
runs one cycle behind the timer.

Classes of share 0 (spare classes) are served after all others. The exact and
minimum classes with a share above 0 come first, then the best-effort classes with
a share above 0, and the spare classes only when no class of either group has a
candidate in the decision. Spare classes take turns one packet at a time in their
own class order, whatever their type, and an exact spare class is still held to its
rate. A spare class keeps no class deficit, since a quantum of zero would never
give it one. Its deficit is held at zero, so a share written later starts the
class from zero. Its QPs still share its turns by the deficits of their own, and
a READ response of a spare class waits for the class's data turn, because the
reserved slot asks for class deficit. For example, a minimum class of share 0
beside a best-effort class of share 64 whose QPs are paced to 40 % of the line
gets the other 60 % (``vdl_sched`` unit case ``share_zero_minimum``).

A class quantum is small (64 bytes at share 1), and a class of share 1 alone
would need about 66 refills of one quantum after every 4,230-byte frame. We
therefore refill by a power of two, 1 to 8,192 quanta, chosen by parallel
compares and never by a divide. Each class keeps 14 reach bits next to its
deficit, where bit k is set when 2^k quanta bring the deficit above zero. Bit k
is set exactly when the share is above the deficit's magnitude shifted right by
6 + k, so an 8-bit compare per bit does it. The bits are computed from the next
deficit and registered with it, which keeps the adders out of the decision. In
the decision, a class of the group with an eligible QP or an away QP (one held or
busy and not ended) is nearest when no other such class has a reach bit that it
lacks. The lowest reach bit of the nearest classes gives the multiple, and the
nearest classes with an eligible QP are the candidates. Every class of the group
that takes part in the refill gets the same multiple, so the shares stay in exact
proportion. The refill amounts (share shifted left by 6 + k) are added one cycle
after the decision, still before the next one reads the deficits. They take the
shares two cycles late, the same shares the reach bits of the decision were formed
from, so that a CLASS_CFG write between the two cannot pair the multiple of the old
share with the quantum of the new one.

Away classes take part because a class of few QPs often has all of them in
flight. If such a class is nearest, the refill makes no grant, and if it still
has deficit left, its reach bits are all set and the multiple is one. Otherwise
the classes beside it would take its turns each time its QPs were in flight. In
``share_wide`` a class of share 1 beside one of share 255 gets 0.39 % of the
bytes, as it should, and an away class also gets its part of the refill
(``share_small_mtu_slow`` of ``vdl_sq``, 50.1 % for its class). A class deficit
saturates at 524,287 bytes, which only a class that takes refills while it
sends little reaches, such as one whose QPs ended their messages.

A grant is charged in two places. The class is charged at once with the length
``vdl_sq`` gave with the prepared bits, so the next decisions of the class see
it. The QP is held from its grant until the pacer has taken its charge, and
nothing reads its deficit meanwhile, so we read, refill and charge its deficit
only when the charge from the transmit op arrives, with the real length, and
write it back in the cycle the QP is released. A refused op therefore costs the
QP nothing, and the class gets the difference between the two lengths back. The
grant-time lengths wait in a FIFO for their charges, which return in grant order.

A QP's rate is set by its deficit, not by the loop between its grant and its
charge. A QP has one grant out at a time and is held from the grant to its charge,
but ``vdl_sq`` prepares the next packet of the same message while the grant waits
(two rows per QP, see Transmit path), so when the charge arrives the QP is usually
offered again in the same cycle. Up to 8 data or READ grants are out at a time,
counted from the decision to the release that follows the charge, and a grant is
made only while ``vdl_sq`` could run its op at once and the wire bytes of the
packets in its descriptor queue and of the ops in flight are below 36,864
(``sq_sched_room``). ACK grants are subject to neither. Admitting by bytes lets a
QP with short packets take a grant whenever a short packet's worth of room is
free, where room counted in descriptor slots gave it one slot per 4,096-byte
packet of the others. The limit is about 1,130 cycles of line, which covers
payload reads of 1,000 cycles. A deeper queue delays retransmissions, because a
lost packet waits one transit of the queue for the ACK that opens its bitmap
round and another for its resend to leave. At 96 KB the two together outlasted
the RTO in ``bitmap_round_heavy``, and the PSN was resent a second time by the
RTO. The descriptor queue has 64 entries, so slots run out only after bytes with
a mix of 256-byte and 4 KB packets.

.. list-table:: Charge pipeline
   :header-rows: 1

   * - Cycle
     - Step
   * - g
     - decision and grant; the class, QP and prepared length are known
   * - g+1
     - grant registered, prepared-length RAM read
   * - g+3
     - FIFO push
   * - g+4
     - class charged with the prepared length
   * - c
     - charge from the transmit op: deficit RAM read, FIFO pop; with it the
       prepared bits of the QP's next row and the end flag
       (``sq_sched_prep_end``)
   * - c+1 to c+2
     - rounds missed, refill and charge of the QP deficit, class corrected
   * - c+3
     - deficit written back, positive and overdraw bits updated, QP released,
       count of grants out decremented

A new round never sweeps the deficits. It sets the positive, overdraw and refill
bits of every member of the class in one cycle, and increments an 8-bit round
number of the class. At its next charge a QP with its refill bit set gets one
quantum for each round since the round stored with its deficit, at most four and
never above four quanta in all. A QP not charged since reset starts from one
quantum, because its RAM word has never been written.

A round that ended whenever the ready QPs were spent would end early every time a
QP with deficit left is in flight, and that is nearly always the case for a QP
with small packets. We therefore keep a busy bit per QP, set at the grant and
cleared by the next prepared packet, the class's next round, or a context update
that takes the QP out of RTS. A QP is away while it is in RTS and held or busy.
One that left RTS offers nothing until it is set up again, and waiting for it
would hold its class and, through the refill multiple, the whole group. While a member with deficit left is away, the class goes on
with QPs whose deficit is above minus one quantum and starts the round only when
none of those is ready. The READ slot uses the positive bits only, so a READ
response never overdraws.

A QP whose charged packet was the last of its message, or a READ request, has
nothing prepared ahead, and its next message is prepared only after that op. For
it ``vdl_sq`` sets ``sq_sched_prep_end`` with the charge, and we set its ended
bit, which the next grant clears. An ended QP is busy (absent) but not waited for.

While ``vdl_sq`` has a backlog (``sq_sched_backlog``, eight or more descriptors
queued or claimed by ops in flight) we wait for away QPs in two ways. A class
whose ready QPs are all past the overdraw limit sits the decision out while one of
its QPs with deficit left is held, or busy and not ended. A class with no ready QP
at all is away in the same case. A class that sits out or is away with class
deficit left holds back the refill of its group, and the classes of the group
that have spent theirs wait with it instead of starting their next round. The
ACK and READ slots go on. At the refill a class that is absent (any member held
or busy, ended or not) gets its quantum with the others, because it is as
backlogged as they are and would otherwise lose the quantum of that round. A
class sits out, or is absent, at most 63 decisions that could have made a grant,
counted from its last data grant or round start, so a class whose QPs have run
out of work stops holding the others and stops taking refills. A class with no
ready QP and a QP away uses up the same budget when ``vdl_sq`` has no backlog,
because it still holds the refill multiple of its group at one. A QP that stays
busy in RTS with nothing more to offer, such as one after its last resend, would
otherwise hold it there for good.

The rule for ended QPs is what keeps the line busy beside a QP of single-packet
messages. Its next packet takes a whole preparation after each op, and waiting for
it would idle the other classes for most of that time. For example, a class of one
such QP at MTU 256 beside four 4,096-byte QPs of another class at the same share
had the line 62.0 % busy when it was waited for, and 83.7 % with the rule
(``vdl_sq`` unit case ``share_away_single``, which asks for 95 %). A QP with longer
messages has its next packet prepared ahead and is waited for as before, so one
QP at MTU 256 beside one at 4,096 alone on the line gets the same bytes within
1,890 (``share_pair``), and a class whose only QP is at MTU 256 gets its half of
the line beside eight 4,096-byte QPs (``share_small_mtu``, 50.0 %).

.. list-table:: State per QP
   :header-rows: 1

   * - Item
     - Storage
   * - Prepared length (16 bits)
     - RAM, 1,024 words, written with the prepared bits
   * - Deficit (18 bits) and round (8 bits)
     - RAM, 1,024 words, read and written once per charge
   * - Positive, overdraw, refill, fresh, busy, ended and held bits
     - flops, 1,024 each

Each class also keeps its deficit, tokens, pointer and round number, and a 6-bit
count of the decisions it has sat out, all in flops.

READ responses
--------------

A READ request reaches ``vdl_sq`` as a job once its receive op has accepted it
and every placement write issued before it has completed. ``vdl_rxo`` reserves a
job slot before the op (``rxo_sq_rdjob_reserve``, only while
``sq_rxo_rdjob_avail`` is high) and later either delivers the job or hands the
slot back (``rxo_sq_rdjob_release``), so a delivered job is never refused. A job
carries the address to read and its key, the request's PSN, response count and
length, the message offset of its first response, the sink address and key
that every response echoes, and the request's timestamp. The timestamp travels
in the immediate field of each response's row, because a response has no
immediate, and ``vdl_txb`` places it in the echo timestamp of the header. At the
requester ``vdl_rxp`` hands a response's echo on in place of its timestamp, and
``vdl_rxo`` passes it with the response to ``vdl_loss``, whose READ-response op
takes an RTT sample as an ACK does.

``vdl_rxo`` checks each READ request over its whole source range before the op,
with two checks of zero length in ``vdl_mpt``, one at the remote address and one
just past the last byte (remote address plus length). Together they test the key,
the PD, the remote read right and both bounds, and since they translate nothing
they are answered from the ``vdl_mpt`` pipeline without a page-list read. The
second check is issued from the translation request register right after the
first, and the slot is resolved when both have returned, failed if either failed.
A request that fails gets a remote access NAK from its op and its QP moves to
error, so no job is made and no response leaves. ``vdl_sq`` still checks and
translates the source of every response as it prepares it.

``vdl_sq`` holds 32 jobs. One QP has at most eight requests of 16 responses in
its 128-PSN window, so 32 jobs let four QPs each keep a full window of READs
queued, or 32 QPs one request each. A request that finds no slot it may take when
it leaves for its op still runs the op, with a flag (``VDL_A_RX_NO_JOB``) that makes
an expected request record a sequence NAK instead of moving EPSN, and keeps a
duplicate from being executed. The requester therefore resends it after one round trip,
and the receive path never waits for ``vdl_sq`` to free a job. The READ requests
of the same QP behind it arrive ahead and are dropped, and a NAK brings back only
the first of them. ``vdl_rxo_op`` therefore keeps one bit per QP, set by a READ
request dropped with a sequence NAK and cleared by any request accepted in order
that is not a retransmission. While it is set, a retransmitted READ request
carries ``VDL_A_RX_NEXT_NAK``, and once accepted in order it records a sequence
NAK for the new EPSN as well. Jobs of one QP are linked in arrival order and
only the oldest is served, so a QP's responses leave in PSN order while other
QPs interleave with it.

To keep the jobs fair among QPs, ``vdl_rxo_op`` refuses a READ request of a QP
that already holds a job while 8 or fewer jobs are free. It keeps a table of 32
QPNs with one entry for each job it has reserved and ``vdl_sq`` has not freed
yet, so whether the QP of the request in hand holds a job is a compare against 32
registers, with no RAM read and nothing to forward. An entry is added with the
reservation and removed when the op returns without executing the request, or when
``vdl_sq`` frees a job and names its owner (``sq_rxo_rdjob_free_valid`` and
``sq_rxo_rdjob_free_qpn``). Entries of one QP are alike, so any one of them is
removed. The count of entries stands for the jobs taken and is at most 32, because
a reservation needs ``sq_rxo_rdjob_avail``.

Without pacing every refused request would send a NAK and come straight back, and
with 64 QPs on 32 jobs the responder's NAKs took more than half of its line.
``vdl_rxo_op`` therefore sends the ACK-queue request of a refusal to a park queue in
``vdl_loss`` instead of the ACK FIFO. The QP's ACK-pending flag is set all the same,
so nothing else queues an ACK for it, and it is parked once. Every job freed by
``vdl_sq`` adds a wake credit, up to 32, and each credit moves the QP at the head
of the park queue into the ACK FIFO, in a cycle in which no other unit pushes
there. A reservation handed back adds none, because no job was freed. Counting
it would let one freed job wake two QPs, since an ahead READ request can reserve
the job just freed and hand it back. The park queue is a RAM FIFO of 1,024 QPNs,
one per QP, so it never fills.

The per-QP bit of ``vdl_rxo_op`` needs the requests of a QP to reach their ops in
arrival order. While a later request could overtake an earlier one whose
translation was slow, it was dropped as ahead with a NAK for the EPSN in front of
the slow one, and the slow one, accepted in order without the RETX flag, then
cleared the bit. The requester heard of neither drop and waited for its RTO.

The oldest job of each QP keeps one response prepared. We segment it at the
QP's MTU, have ``vdl_mpt`` check and translate its source range (the request's
key, remote read) and offer the finished row to ``vdl_sched`` as READ-response
work. The grant runs the TX_RDRESP op, which checks that the QP is in RTS, and
then the payload read and the descriptor go out like those of any other packet.
The next response is prepared as soon as that op has returned, so preparation
overlaps the transmission of the response before it. For example, a request at
PSN 500 for 5,000 bytes at a 2 KB MTU gives responses at PSNs 500, 501 and 502
(FIRST, MIDDLE, LAST) of 2,048, 2,048 and 904 bytes, at the request's offset plus
0, 2,048 and 4,096.

A QP that enters error stops its jobs. A prepared response that has not been
granted is withdrawn, and a grant already under way finds it withdrawn and sends
nothing, so after the error only packets already handed to ``vdl_txb`` can leave.
The job slots come back once no response of theirs is in preparation.

A response whose source check fails after its request was accepted (the region was
rewritten, or a page-list read failed) must still be NAKed, because the
requester has not acknowledged its PSN. UNA passes a READ PSN only on that PSN's
own response. ``vdl_sq_rdjob`` stops the job at the failed translation and keeps
the response's PSN and the translation status with it. Only one response of a QP
is in preparation at a time, so that PSN is the first one the QP did not send. The
report goes out on the error port with the remote access syndrome and the PSN
(``sq_ctx_err_syn``, ``sq_ctx_err_psn``), and the cause is the translation status
(REMOTE_ACCESS, or AXI_ERROR for a failed page-list read). Send WQE and sink
failures keep the syndrome at zero and the cause at LOCAL_PROTECTION.

In ``vdl_ctx`` the MT_ERROR op of such a report also records the NAK (NAK pending,
syndrome and PSN) and sets ACK pending, but only when the QP is in RTR or RTS. A
protection NAK is always recorded together with the move to ERROR, so there is
none to replace. When ACK pending was clear, the op's write-back raises
``ctx_loss_ackq_valid`` and ``vdl_loss`` queues the QP for an ACK slot, where the
ACK build op sends the NAK as for a failed request. This request shares
``vdl_rxo``'s write port into the ACK queue. Both come straight from the write-back
of an op, and only one op retires per cycle, so they never meet, which the
checker asserts. Once the report is taken, the QP's next job can become the head
and prepare a response before the error update arrives. Its TX_RDRESP op reaches
the context after the MT_ERROR op and is refused, and the update retracts its row
and stops the job, so no response after the failed one leaves.

A QP moved from RTR to RESET loses its jobs in the same way. ``vdl_sq`` takes the
reset from the context update that shows the QP in RESET, stops every job of the
QP and retracts its prepared row, so WRITE_REGION never waits for a row of a
connection that is gone. The retraction is seen a cycle after the update, and no
row of the QP is offered in between, so a row written just before the reset is
already in the prepared bits when the retraction looks for it. Rows are retracted
one per cycle, in cycles without a READ-response result, and the bound checker
allows 128 cycles. A response whose TX_RDRESP op was already granted is refused by
the context, because the QP is no longer in RTS.

A job can still be on its way when its QP is reset, held in ``vdl_rxo`` until the
placement writes before it have completed. ``vdl_rxo_op`` therefore reports every
READ request that its receive op executed, with the QPN, in the cycle the op's
result comes back (``rxo_sq_rdjob_exec_valid``). The context returns op results
and updates in op order, so an execution reported before the update that shows the
QP in RESET belongs to the old connection, and one reported after it to the new
one. Jobs arrive in the same order as their executions, and at most one per job
slot is executed and not yet delivered. ``vdl_sq_rdjob`` keeps a note per execution
in a 32-entry queue, marks every note of a QP when the QP's reset update arrives,
and pops one note per arriving job. A job that arrives against a marked note is
stopped and released without a response. A job of the new connection is never
taken for an old one, however soon the QP goes through RESET, INIT and RTR and
however many reservations are open then. For example, QP 5 executes a READ at PSN
0x103 that waits for its placement writes, and a reservation for a later request
is still open when the QP is reset and set up again. The held job arrives against
a marked note and is dropped. The later request executes on the new connection,
its note is unmarked, and it is answered.

A failed source check is reported only for a job of the connection that is
current, because a job that arrives against a marked note never reaches
translation and a reset clears the reports of its QP that are still waiting. A
report already offered to the context when the reset update arrives is withdrawn,
so the error port of ``vdl_sq`` may drop a request of a QP that is reset
(``vdl_sq`` unit case ``stale_job``). The context can still have taken one while
the reset op was in its pipeline. Its MT_ERROR op then runs after the reset and
finds the QP in RESET, where the context drops every report.

A region rewrite flips the epoch of ``vdl_mpt``, and the transmit side counts every
READ-response row offered before the flip as old until it is sent or retracted.
``vdl_sq_rdjob`` keeps the epoch at which each offered row was translated (or, for
an empty row, offered) and withdraws every row whose epoch differs from the
current one, one per cycle, through the retraction path of ``vdl_sq_issue``. It
shares that path with the QP reset and stays off it in a reset's cycle. The
retraction comes back as for a reset, and the job then prepares the same response
again from the state it kept when that response was started (PSN, offset,
remaining length and address), so the new row is translated through the new entry.
A row whose grant wins the race is sent as it was, and its payload read counts in
the old epoch, which the rewrite waits for anyway. If the new entry no longer
allows the access, the new translation fails and the response is NAKed as above.
Withdrawal needs no help from the QP, so the rewrite waits at most the cycles that
the retraction takes, which ``vdl_sq_rdrow_sva`` bounds at 128 after the flip.

At the requester, ``vdl_sq`` clips each READ request to the window room it last
saw in the context updates, so a request never asks for a response at UNA + 128
or beyond. The rest of the READ goes in the next request, at the next PSN and
offset. A request is not clipped below 8 responses, because a full window would
otherwise be refilled one response per request, and a single QP would then need
up to 128 jobs at the responder.

``vdl_rxo`` places each READ response through ``vdl_mpt`` with the key the
response carries (local write). A response that fails that check is never
placed. It is reported (``rxo_sq_rderr_*``), so that ``vdl_sq`` moves the QP to
error with LOCAL_PROTECTION, only while its PSN is still awaited, and is otherwise
dropped and counted as a DUPLICATE drop. A late copy of a response whose READ has
completed, and whose sink software has since invalidated, therefore leaves a
healthy QP alone.

``vdl_rxo`` cannot see the awaited-response mask, so it keeps its own copy of each
QP's window from the context updates, which carry UNA and the next PSN on every
change. A response counts as awaited when ``PSN - UNA < next PSN - UNA``. The copy
is a RAM of 1,024 words of 48 bits (UNA and the span to the next PSN), cleared by
the init sweep. ``vdl_rxo_place`` places a READ response only while it is awaited,
and one that is not raises no buffer read or write, is not reported to
``vdl_loss``, returns its buffer handle and is counted as a DUPLICATE drop. The
window is read when the response enters placement and again in every later cycle,
and the test is registered, so nothing of a response is raised in its first cycle.

A report moves UNA only once the context has run it, several cycles after it left
placement, and a second copy of the response can enter placement right behind the
first in that time. The window copy would still await it. If the report also
completes the READ, the CQE follows the same update through ``vdl_sq`` and
``vdl_host``, and a write request raised by the copy that the write port held until
the CQE write had been taken would land after the CQE. ``vdl_rxo_place`` therefore
notes the QP of each report it sends in a table of four, in order, and clears the
oldest entry when the context returns the result of a READ response report to
``vdl_loss`` (``ctx_loss_rsp_*``, op ACK_RDRESP). The update that the report causes
comes out of the context in the same cycle. A READ response raises nothing while an
entry of its QP is open, or when the window behind its check was read before the
result came back, so it is judged on a window that holds every earlier report. For
example, the copy of a response at UNA waits for the first copy's result, then
reads a UNA past its PSN and is dropped (DUPLICATE). A response whose sink check
failed waits the same way before it is judged an error or a late duplicate. A
response of another QP does not wait, but responses of one QP in a row each wait
for the result of the one before. A report waits while the table is full. The
bound checker asserts that no buffer read or write of a response is raised while
its QP has a report open.

The test is looser than the mask in one case. A second copy of a response that
has already arrived, for a READ that is still open, falls inside the window while
UNA has not passed it. It is placed again with the same bytes and reported, and
the context ignores the report. If its sink check failed, software invalidated
the region of a READ in progress, and the QP then moves to error as it would on
the READ's other responses.

Receive path
------------

``vdl_rxp`` stores each frame and hands a parsed descriptor to ``vdl_rxo``
(requests and READ responses) or ``vdl_loss`` (ACK and NAK) only after every check
passed. The payload stays in the receive buffer under a handle until ``vdl_rxo``
reads it (packed, byte 0 in lane 0) and frees the handle.

The descriptor queue to ``vdl_rxo`` has an entry for each of the 256 buffer
chunks. Every queued frame holds at least one chunk, so the queue cannot fill
before the buffer does, and a short request that waits behind translation misses
in ``vdl_rxo`` costs a chunk rather than a drop. A 32-entry queue would drop a
start-up burst of READ requests, each missing in the translation cache, as
BUFFER_FULL while most of the buffer is free. Such a drop makes no context op, so
no NAK goes back, and a requester whose requests were all dropped waits for
RTO_INIT. The queue is a RAM FIFO of 256 words of 415 bits.

Inside ``vdl_rxo`` each packet takes one of 16 slots in ``vdl_rxo_ingress``, and
the slot index tags its translation and its context op. Translations come back in
any order, because a miss in ``vdl_mpt`` waits for its page-list read while later
hits go on, and a SEND may wait for its receive WQE. A slot goes to its op only
once it is resolved and every earlier slot of its QP has gone, so the requests of
one QP reach the context in the order they arrived. Without this a READ request
could overtake the WRITE in front of it, be classified ahead and be dropped. Each
slot keeps a 16-bit row of the earlier slots of its QP that have not gone yet. The
row is filled when the slot is taken, from a compare of the packet's QPN with the
QPNs of the waiting slots, and a slot's column is cleared in every row when it
goes. Resolved slots with an empty row take turns, round robin, into a register in
front of the op stage, one a cycle. READ responses take no op and are left out of
the order.

A QP whose request waits for a page-list read holds back only its own later
requests, but they would keep their slots meanwhile, and a single stream at line
rate at a 1 KB MTU would take all 16 slots within about 500 cycles of a 1,000-cycle
read. The descriptor queue is one FIFO, so its head would then stop every QP. We
therefore put ``vdl_rxo_hold`` in front of the slots. A slot *waits* while it is
unresolved, or while an earlier unresolved slot of its QP is still in its row. A
resolved slot with nothing unresolved before it waits only for the op stage and
placement, which serve every QP in turn, so it does not count. The ingress hands
the hold stage each slot's QPN, waiting bit, buffer chunk count and a long-wait
bit, set once the slot has been unresolved for 128 cycles. A cache hit or a
pipeline answer never takes that long, so a long wait is always a host read. The
hold stage counts, in every cycle, the waiting slots of the QP at the queue head, of
the QP that owns the hold queue and of all QPs, and the chunks of all waiting
slots (16 compares, popcounts and a sum of 16 five-bit counts, all from flops).

.. list-table:: Share of waiting QPs
   :header-rows: 1

   * - Resource
     - One waiting QP holds at most
     - All waiting QPs hold at most
   * - Slots
     - 8 waiting slots. A QP takes a slot with fewer than 4 waiting, or with
       fewer than 8 while more than 8 slots are free
     - 12 waiting slots, counted when a QP that already waits takes one
   * - Receive buffer
     - 176 chunks
     - 176 chunks in waiting slots and held packets together, counted likewise
   * - Hold queue
     - all 32 entries, one QP at a time
     - the same
   * - Miss table of ``vdl_mpt`` (16 waits, shared with ``vdl_sq``)
     - one wait per unresolved slot, so 8
     - one wait per unresolved slot, as for slots
   * - Line reads of ``vdl_mpt``
     - 6 of 8, as a QP that holds one never takes the last 2
     - 8
   * - Completion records
     - 8 for messages behind its oldest open one, and one for that
     - 28, the last 4 going only to oldest open messages

A QP with nothing waiting always takes a free slot, so the shared counts can pass
12 slots and 176 chunks by one slot for each QP whose first request starts to wait
there. Keeping the last slots for QPs with nothing waiting, whatever else waits,
would turn those away too, and under the miss load of target 3, where many QPs
each wait for one translation, it dropped their packets (``qps_target3``).

Each cycle the hold stage offers the ingress one packet. This is the hold queue's
head if its owner is under its cap, and otherwise the descriptor queue's head if
its QP is neither the owner nor at its cap. In the same cycle the descriptor queue's
head can instead be moved into the hold queue, which needs no slot. That happens to
every packet of the owner, so that it cannot pass the ones already held, and to a
packet of a QP at its cap while the hold queue is empty, which makes that QP the
owner. When the hold queue empties, it is free for the next QP.

A packet that should be held but cannot be, because the hold queue belongs to
another QP or has no room left (32 entries, or 176 chunks of all waiting QPs),
waits at the head while its QP is under its cap or has no long wait, because then it
is held up for a few cycles only. Once its QP is over its cap in a long wait, the
packet is passed to the ingress marked as a drop instead. It takes a slot for one
pass, outside the op order and never counted as waiting, makes no context op and is
freed by placement as a BUFFER_FULL drop, so the requester recovers it as a
loss. For example, a 1 KB stream behind a 1,000-cycle read keeps 8 waiting slots (32
chunks) and 32 held packets (128 chunks), and packets after that are dropped until
the read returns, while other QPs' packets pass through the free slots.

The hold queue serves one QP, so a second QP in a long wait at its cap loses its
further packets rather than holding the head. Without the long-wait test, a QP
whose translations are merely in flight would be dropped whenever the slots are
short under placement backpressure.

When the context announces that the owner moves to ERROR, or software moves it to
RESET, we cut the owner off. Its held packets then leave one a cycle as drops,
whatever its cap, and so do its packets that reach the head, until the hold queue
is empty. A held packet of an old connection therefore never reaches a new one.
The flush does not wait for the hold queue, because the drops need slots and the
op stage stops while a flush is pending. A region rewrite never waits for a held
packet, because a held packet has not been translated yet.

A SEND first looks up its receive WQE in ``vdl_rxo_rwqe``, which caches eight
WQEs. A SEND that misses, or whose QP already has a SEND waiting, is parked in one
of 16 entries, one per packet slot, so parking never fills up. Parked entries read
their WQEs with several reads in flight, and a SEND that needs a WQE already being
read waits for that read instead of issuing its own, unless that read belongs to a
reset connection. Each QP's parked SENDs form a
chain in arrival order and leave in that order, so a slow WQE read holds up the
later SENDs of its own QP only. An entry whose QP has gone to error reads nothing
and leaves as a failed lookup, and a QP's flush waits until none of its WQE reads is
outstanding.

A SEND that leaves the lookup asks for the translation of its buffer under its slot
tag and with the QPN kept for its slot in ``vdl_rxo_ingress``. By then the head of
the lookup's arrival queue holds a later SEND, often of another QP, or nothing.
``vdl_mpt`` charges the page-list line reads of a translation to its QPN, for the
per-QP cap and for the drain query, so a wrong QPN would let a QP show drained with
a line read for its SEND still out (unit case ``send_owner``, assertion
``a_mpt_req_own_qpn``).

The entries that still need a read take turns round robin for the read request,
and finished entries take turns in the same way to leave. A parked SEND therefore
has at most 15 reads issued ahead of its own, and at most 15 entries leave before
it (assertions ``a_need_turn`` and ``a_ready_turn``). The DMA client has four read
IDs, so with 1,000-cycle host reads a SEND waits about 5,000 cycles at most for
its WQE (unit case ``rwqe_read_turns``, which allows 8,000). A fixed priority is
not enough here. New SENDs take the lowest free entry, so under a steady stream
of misses the low entries are refilled and read again, and a high entry waits for
as long as the load lasts. All that time its SEND keeps its packet slot and its
completion record.

Placement takes the resolved packets in op order, one at a time, and for each
raises the receive-buffer read, one or two placement writes (two when the
destination crosses a page) and a job for the payload mover. A packet can wait
there well after its op accepted it, behind a busy write port. We therefore check
the QP's error flag again before raising each write request, together with an
error announced by the context in that very cycle, so no placement write of a QP
is requested once its move to ERROR has been announced. A request that is already
raised stays up until it is taken, as the write port requires, so at most that
one write of the QP is taken after the announcement. A packet cut this way raises
no further write and pushes no EPSN event, so its message completes with FLUSH in
the QP's flush. Its payload-mover job names the writes that were raised (none, the
first or both), and the mover reads and discards the beats of the rest. A packet
cut before its buffer read and its first write just returns its handle.

Receive CQEs carry the RQ index of the WQE, the message number masked to the RQ
size, and flush CQEs the consumer count masked the same way, so the fifth WQE of a
4-entry RQ completes as index 0. The scanner keeps the RQ size in a table of its
own beside the consumer counts and reads both with the same address, so a flush has
both at once. Only the RQ group writes the size, which lets a move to RESET zero the
consumer count and keep the size.

The status of a receive CQE cannot be settled when the scanner loads it, because its
fence write may still fail. ``vdl_dma`` keeps its count of completed writes below a
failed write until the context has taken the error, so the host can only write a CQE
whose message contains that write after the take. We watch that handshake in
``vdl_rxo_cmpl`` and mark the QP in a flag vector of 1,024 bits, cleared when
software sets up a new RQ or moves the QP to RESET. A CQE loaded for a marked QP
leaves with FLUSH, and so does one that is waiting in the CQE register when its QP's
error is taken. The flag is set for a read error too, and it can turn a message
whose writes all landed into FLUSH when the error is taken before its CQE is
written. The specification allows both, since the QP is then in ERROR. The scanner
never waits for a fence, so completions of other QPs are held only by the one CQE
register, as before.

A SEND packet that runs past its receive buffer fails its check in ``vdl_rxo_ingress``
with cause LOCAL_LENGTH, and its op moves the QP to ERROR with an invalid request
NAK. ``vdl_rxo_op`` notes per slot that the op failed for length. When the context
answers that this op moved the QP to ERROR, the QP and the slot's message number
(kept per slot in ``vdl_rxo_ingress``) go to ``vdl_rxo_cmpl``, which keeps the
number per QP in a RAM of 1,024 words with a flag beside it. The flush walk reads
the word with the consumer count and gives LOCAL_LENGTH to the receive WQE whose
count matches, and FLUSH to the others. The flag is cleared once that CQE is loaded,
and a transfer error turns only an OK CQE in the register to FLUSH, so the
LOCAL_LENGTH CQE keeps its status.

A move to RESET, or a new RQ, ends the QP's receive connection, and nothing of the
old connection may be placed or completed after the command. Packets of it can
still be inside, waiting for a translation, a page-list line or a receive WQE, or
already past their op. The QP table write (``host_qp_wr_*``) therefore marks every
busy slot of the QP stale, with a compare of the 16 slot QPNs. A stale slot skips
its op and leaves placement as a QP_STATE drop, and placement raises no new write
for it. A new packet of the QP does not wait for a stale slot in the op order, so
the new connection is not held up by a read of the old one.

The same write starts the RQ again at index 0. ``vdl_rxo_qp`` writes zero into both
copies of the producer index and takes no doorbell in that cycle, and
``vdl_rxo_cmpl`` writes zero into the consumer count. So after a move to RESET
without an RQ group, message 0 of the new connection names the WQE that software
posts again at index 0. Until the first doorbell after the reset it meets an empty
RQ and gets RNR, even though the old WQEs are still in the ring (``vdl_rxo`` unit
case ``reset_keep_rq``).

A stale SEND in ``vdl_rxo_rwqe`` reads nothing more. One whose WQE read is already
out keeps its entry until the read returns, because the entry number is the read
tag, and then leaves as a failed lookup. Such a read fills neither the WQE cache
nor a SEND of the new connection, and new SENDs never follow it or wait behind it
in their QP's chain. Take QP 7 with the read for message 0 of ring A out when it is
reset and set up with ring B. Message 0 of ring B gets its own read and lands in
ring B's first WQE, and when the read of ring A returns its WQE is dropped
(``vdl_rxo`` unit cases ``reset_rwqe`` and ``rwqe_reset_in_flight``).

The completion side is marked in the same cycle. Records of the QP become stale and
are freed without a CQE, the armed ones at once and the others when placement
settles them. The event queue keeps a copy of each event's QPN, so queued events of
the QP are marked too, and a scan of the QP in progress stops. A stale scan loads
no CQE and writes no consumer count back (unit case ``reset_record``). A receive
CQE of the QP can still wait in the CQE register for its fence. ``vdl_host``
handles it, because the port must hold it until it is taken.

In ``vdl_host`` a move to RESET that the context has accepted keeps the command
busy until the CQ path holds no CQE of the QP before its write request, no send CQE
of the QP waits at the port and the newest CQE write issued up to then has
completed. So every CQE of the QP that was taken in is written before the command
completes. From the first cycle of this hold to the cycle of the QP table write,
a receive CQE of the QP at the port is marked. It waits for its fence as usual and
is then taken and dropped. In the cycle of the table write ``vdl_rxo`` loads no CQE
of the QP, so no CQE of the old connection reaches the port later (``vdl_host``
unit case ``reset_cqe``).

The table write also waits for the doorbell FIFOs. A doorbell written before the
command may still be queued for ``vdl_sq`` or ``vdl_rxo``, and if it were taken after
the restart it would set the producer index of the new ring to the old count. When
a command is written we copy the occupancy of both FIFOs, count each copy down as
entries are taken, and hold the table write until both have reached zero. Entries
queued after the command are not waited for. While a move to RESET is busy, from
the write of ``CMD`` until the command completes, a doorbell write whose QPN
matches the command's QPN is not accepted, so it gets no write response and every
later AXI-Lite write waits behind it. It is taken in the cycle after the table
write at the earliest, and therefore counts from index 0. Doorbells of other QPs
are accepted as usual. A refused command releases the hold with its status
(``vdl_host`` unit case ``reset_doorbell``).

Such a doorbell stalls the write channel for the rest of the command. That is the
context's answer to the modify, a few cycles, followed by the longer of two waits.
The first is for the QP's CQEs in the CQ path and the completion of the newest CQE
write, which takes about the host's write latency and can take longer when a send
CQE of the QP waits at the port for its READ fence. The second is for up to 64
doorbells in each FIFO queued ahead of the command. ``vdl_rxo`` takes one a cycle,
and ``vdl_sq`` takes one in a cycle in which its state loop has no other event, so
64 queued SQ doorbells take at least 64 cycles and more under load. Software that
must not stall the channel waits for BUSY to clear before it rings the QP again.

Timers and time
---------------

``vdl_tmr`` owns the time base. ``tmr_now_ts`` counts core cycles, and ``tmr_tick``
pulses once every ``host_cfg_tick`` cycles. Timer values are in ticks.

The receive op asks for the ACK timer only for the first in-order packet after an
ACK or NAK was built. The wheel restarts a running ACK timer on such a request,
since its old deadline belonged to packets that an ACK has already covered. RTO
timers keep their running deadline on an arm from ``vdl_sq``.

Each command carries the tick count of the cycle it arrived in (``now_tick``), and
the wheel places the timer in the slot of that tick plus N plus one. The tick it
arrived in has already partly gone, so the extra slot is what keeps a timer of N
ticks from expiring before N whole ticks. The expiry then comes between N and N + 1
ticks after the command, plus the walk of the slot. An RTO expiry that leaves
PSNs outstanding is re-armed from the tick of its result with the backoff the
context returned, not from the resend, which leaves later.

Snapshot crossing
-----------------

The TAP in ``vdl_obs_tap`` runs on ``tck`` and the snapshot op in ``vdl_obs_snap`` runs on
``clk``. They share a four-phase handshake. The request goes to the core through a two-flop
``vdl_sync``, and the acknowledge, the held flag and the ready flag come back the same way. The
QPN bus and the 1,040-bit snapshot data have no synchronizer. Each is sampled only once the
handshake has shown that it is stable.

The TAP keeps two copies of the QPN. ``qpn_reg`` takes the value of every Update-DR of
SNAP_QPN, and ``qpn``, the bus to the core, follows it only while no request is open. A request
rises only once ``qpn`` already matches ``qpn_reg``, so the bus has been stable for at least one
``tck`` cycle when the request rises, and it stays put until the request falls. For example, an
Update-DR of QPN 0x2A5 loads ``qpn_reg`` at one ``tck`` edge, ``qpn`` at the next and the
request at the one after. The core samples ``qpn`` on the first ``clk`` edge at which the
synchronized request is high. In the other direction, the core writes the snapshot data on the
edge that raises the acknowledge and leaves it alone until the next request. The TAP loads it at
Capture-DR only after the synchronized acknowledge has been seen.

Both buses therefore need only to settle before the synchronized request or acknowledge is seen
on the other side. ``syn/constraints.sdc`` bounds every path between the clocks to one core
period, so layout times these paths instead of dropping them. In the routed ``vdl_obs`` the
worst of them meets the bound by 2,388 ps at the slow corner (``make pnr PNR_BLOCK=obs``).
``a_snap_qpn_stable`` in the ``vdl_obs`` checker asserts that the QPN bus is stable from one
``tck`` cycle before the request rises until it falls.
