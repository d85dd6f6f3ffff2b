Microarchitecture
=================

This page describes how the twelve units of vidalia-rdma talk to each other. The
ports and registers seen from outside are in ``interface.rst``. Field widths, codes
and bit positions live in the include files under ``rtl/include`` and are not
repeated here. Every inter-unit signal is named ``<source>_<destination>_<name>``
and is declared once in ``rtl/vdl_top.v``, which is the reference for port lists.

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
     - Sent once after the context accepted a modify QP. Each unit copies the
       argument words it owns (SQ and path fields, PD, MTU, class, CQ numbers).
   * - ``mpt_<client>_rsp_*``
     - One response per accepted request. Responses may come back out of request
       order (a miss does not block a later hit). The tag identifies the request.
   * - ``sq_sched_prep_*``
     - The prepared-packet bits of one QP, sent whenever any of them changes.
   * - ``sched_sq_grant_*``
     - One grant at most every second cycle.
   * - ``sq_sched_charge_*``
     - One charge per grant, with zero bytes when the grant produced no packet.
   * - ``*_obs_evt_*``
     - One count event per source per cycle.
   * - ``*_tmr_*``, ``*_loss_ackq_*``
     - Timer commands and ACK queue pushes. The receivers keep one flag per QP, so
       a repeated command only updates that flag.
   * - ``sq_ctx_drained_*``, ``rxo_ctx_drained_*``
     - Sent once per QP in ERROR, when the unit has completed every WQE of the QP
       with FLUSH and has nothing of it outstanding. When both have arrived, the
       context sets the QP's drained flag with an MT_DRAINED op.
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
are listed in ``vdl_ctx.vh``.

The bitmap pool (256 blocks of 128 bits, even and odd banks) and its free list and
class reservations are part of ``vdl_ctx``, because every allocation and free is
done by a context op.

After the init sweep has cleared every entry, the pool and the free list,
``ctx_init_done`` rises and stays high until the next core reset.

DMA clients
-----------

Read requests carry a byte address and a length of 1 to 4,096 bytes. The data comes
back as the 64-byte aligned beats that cover the range, in request order per
client, with ``first`` on the first beat and ``last`` on the last. The client
knows the start offset from its own address. A request whose AXI read returned an
error has ``err`` set on every beat, and ``vdl_dma`` also asks the context to move
the owning QP to error. Transmit payload requests come from ``vdl_sq`` and their
data goes to ``vdl_txb``.

A write request carries a byte address, a length of 1 to 4,096 bytes and the
owning QP. Its data follows as a packed byte stream (byte 0 of the transfer in lane
0 of the first beat) of ceil(length / 64) beats, the last marked. ``vdl_dma``
aligns the bytes to the address, builds the strobes and splits at 4 KB. When it
accepts a request it returns the write's sequence number. Sequence numbers count
up by one per request across both write clients and wrap at 2^16.
``dma_wr_done_seq`` is the number of writes completed, so a write with number
``s`` is complete once ``(dma_wr_done_seq - s - 1) mod 2^16 < 2^15``. Because all
writes share one AWID, writes complete in request order.

Translation
-----------

``vdl_sq`` (local key, local read) and ``vdl_rxo`` (remote key with remote write,
or local key of a receive WQE with local write) ask ``vdl_mpt`` to check a key, PD,
access rights and range, and to translate it. A response gives up to two physical
segments: ``pa0`` for ``len0`` bytes, then ``pa1`` for the rest, which starts on a
page boundary.

Transmit path
-------------

``vdl_sq`` offers a QP to ``vdl_sched`` only once its next packet is prepared. On a
grant it issues the context op, then the payload read (one DMA request per
physical segment) and then the descriptor to ``vdl_txb``, so descriptors and
payload data reach ``vdl_txb`` in the same order. The descriptor gives the payload
length, the number of segments (0, 1 or 2) and the length of the first segment.
The start offset of each segment is its physical address modulo 64, which
``vdl_sq`` puts in bits 5:0 of the payload read tag. ``vdl_dma`` returns the tag
with every beat, so ``vdl_txb`` finds each segment's first byte. ``vdl_txb``
takes its path fields (destination MAC and IP, UDP source port, remote QPN) from
its own table, written from ``host_qp_wr_*``.

ACK and NAK frames come to ``vdl_txb`` on their own lane from ``vdl_loss``, which
builds them from the context with an ACK build op once ``vdl_sched`` grants its
slot.

READ responses
--------------

A READ request reaches ``vdl_sq`` as a job once its receive op has accepted it
and every placement write issued before it has completed. ``vdl_rxo`` reserves a
job slot before the op (``rxo_sq_rdjob_reserve``, only while
``sq_rxo_rdjob_avail`` is high) and later either delivers the job or hands the
slot back (``rxo_sq_rdjob_release``), so a delivered job is never refused. A job
carries the address to read and its key, the request's PSN, response count and
length, the message offset of its first response, and the sink address and key
that every response echoes.

``vdl_sq`` holds 32 jobs. One QP has at most eight requests of 16 responses in
its 128-PSN window, so 32 jobs let four QPs each keep a full window of READs
queued, or 32 QPs one request each. A request that finds no slot is dropped and
the requester recovers it as a loss. Jobs of one QP are linked in arrival order
and only the oldest is served, so a QP's responses leave in PSN order while other
QPs interleave with it.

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
The job slots come back once no response of theirs is in preparation. A response
whose source check fails after its request was accepted (the range ran past the
region, or the region was rewritten) moves the QP to error with
LOCAL_PROTECTION, because no NAK can be sent for a request already acknowledged.

At the requester, ``vdl_sq`` clips each READ request to the window room it last
saw in the context updates, so a request never asks for a response at UNA + 128
or beyond. The rest of the READ goes in the next request, at the next PSN and
offset. A request is not clipped below 8 responses, because a full window would
otherwise be refilled one response per request, and a single QP would then need
up to 128 jobs at the responder. ``vdl_rxo`` places each READ response through ``vdl_mpt`` with the key
the response carries (local write). A response that fails that check is never
placed, and ``vdl_rxo`` reports it (``rxo_sq_rderr_*``) so that ``vdl_sq`` moves
the QP to error with LOCAL_PROTECTION.

Receive path
------------

``vdl_rxp`` stores each frame and hands a parsed descriptor to ``vdl_rxo``
(requests and READ responses) or ``vdl_loss`` (ACK and NAK) only after every check
passed. The payload stays in the receive buffer under a handle until ``vdl_rxo``
reads it (packed, byte 0 in lane 0) and frees the handle.

Timers and time
---------------

``vdl_tmr`` owns the time base: ``tmr_now_ts`` counts core cycles and ``tmr_tick``
pulses once every ``host_cfg_tick`` cycles. Timer values are in ticks.
