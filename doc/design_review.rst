Design review
=============

The architecture plan was reviewed before design work by reviewers who had no part
in it and were given only the requirements and the plan. Each finding below was
shown with a failing case, and the plan was changed before the RTL was written. A
second reading of the plan later added the R rows, and the Murphi models
(``doc/models.rst``) the M rows. Two later changes of the architecture
were reviewed in the same way, each by a reviewer who had no part in it and was
given the requirements, the plan and the written change: the hold stage that
bounds what a waiting QP keeps of the receive path (RI rows) and the cap of two
outstanding grants with the class wait in the scheduler (RD-1 to RD-4). A third change,
rows prepared ahead with grants admitted by bytes, was reviewed from its written
description (RD-5 to RD-10). Two builds of it did not pass the whole suite, and the third is
in the tree. Its findings stay here with what the built design does about each. A second
reading of that change as written, by another reviewer with no part in it, added RD-12 to
RD-15. RD-12, RD-13 and RD-15 were then checked against the RTL and fixed, and RD-14 is
open. The shared cap of the
waiting QPs, the per-QP limits on completion records and line reads, and row RI-7
came later from working the RI cases through the design while fixing them, and have not been
read by an outside reviewer, nor have RS-1 and RS-2, which came from a sweep of a move to
RESET against a failing WQE and from the lifecycle model's error reports, nor SC-1 and SC-2,
which came from top-level runs of the scheduler's power-of-two refill. The last column names the test or run that covers the finding. A
test marked *planned* is not in the suite yet.

.. list-table::
   :header-rows: 1
   :widths: 6 40 7 27 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - A READ at PSNs 100-103 is followed by a WRITE at 104. The ACK of the WRITE
       carries cumulative 105 before any READ response arrives, the requester
       moves UNA to 105 and completes the READ with no data, and a lost response
       is never asked for again.
     - high
     - An awaited READ-response mask in the context. UNA never passes a READ PSN
       whose response has not arrived, and only responses clear those bits.
     - Message model CE-1 (``make model``); top-level ``ce1_response_overtakes``,
       ``ce1_wrap`` and the lost-response tests ``read_loss_*``
   * - DR-2
     - QP A frees pool block 17 with bits set, QP B allocates it within the
       pipeline depth, reads the stale bits, and jumps EPSN over PSNs it never
       received.
     - high
     - An allocating op writes the block as zeros plus its own mark. A freed block
       returns to the free list only after the freeing op's write-back, and every
       free is a context op.
     - Pipeline model CE-7 (``make model``); ``vdl_ctx`` unit test, two QPs on
       one block
   * - DR-3
     - The payload read of a SEND's last packet returns SLVERR and the peer
       completes the SEND with wrong data under a valid CRC.
     - high
     - The read error travels with the beats. The packet leaves with an inverted
       CRC-32 and the QP moves to error.
     - ``vdl_txb`` unit test; top-level ``read_error``
   * - DR-4
     - Modify QP changes the MTU mid-WRITE and a retransmission computes its
       offset with the new MTU. Changing class with a pool block held leaks the
       block.
     - high
     - MTU, class, PD and CQs change only in RESET or INIT. Loss mode and limits
       may change in RTS and clear the recovery state. Anything else is refused.
     - ``vdl_ctx`` unit test (modify rules); top-level ``modify_qp_states`` (every
       group in every state) and ``loss_mode_change`` (loss mode changed in RTS
       under traffic)
   * - DR-5
     - Frames arrive in the first cycles after a core reset and run receive ops
       on entries the init sweep has not cleared.
     - high
     - The init sweep is the only context client. Until it ends, frames are
       dropped and counted, commands and doorbells are held, and the scheduler
       and timers are idle.
     - ``vdl_rxp`` unit test (drops before init); top-level ``core_reset``
   * - DR-6
     - WRITE PSN 10 is lost and SEND PSN 11 placed. The retransmitted 10 moves
       EPSN to 12 and the SEND's CQE is written while 10's data is still in
       flight.
     - high
     - Each receive completion is fenced with the write sequence number taken
       after the write of the packet that moved EPSN past it.
     - ``vdl_dma`` unit test (fences); top-level ``receive_fence``, whose
       checker holds every receive CQE against the write responses
   * - DR-7
     - The last packet of the last WRITE is lost. The RTO marks it, but with no
       new work the scheduler never picks the QP and it fails with retry
       exceeded.
     - high
     - A QP is ready when a retransmission or READ response is prepared, or a new
       packet is prepared and its window is open.
     - ``vdl_sched`` unit test; top-level ``tail_drop_bitmap``,
       ``tail_drop_dupack`` and ``tail_drop_timeout``
   * - DR-8
     - In bitmap mode a hole's retransmission leaves later than one SRTT after
       the round began, so the next ACKs still show the hole and it is sent
       twice.
     - high
     - A new round opens only on an ACK whose echo timestamp is not older than
       the previous round's last retransmission. Packets are stamped at the
       transmit op.
     - ``vdl_ctx`` unit test; top-level ``bitmap_round`` (no hole resent twice
       within one measured round trip under reordering) and the target 4 run
       ``loss_target_bitmap`` (1.000 retransmissions per dropped packet)
   * - DR-9
     - A 10 % class answering large READs takes every reserved slot and about
       half the line.
     - high
     - A READ response takes the reserved slot only while its class has deficit,
       and is charged to its class.
     - ``vdl_sched`` unit tests ``fair`` and ``read_deficit``; the target 2 run
       with READs ``qps_target2_reads``
   * - DR-10
     - A 1 MB WRITE with 4 KB pages misses the translation cache on every packet
       at both ends, so goodput falls far below 95 Gb/s.
     - high
     - Line-sized cache entries with next-line prefetch per stream, transmit
       translation before the QP is offered, non-blocking receive misses. A
       receive miss holds only the later requests of its own QP, which keep their
       receive slots while they wait.
     - ``vdl_mpt`` unit test; top-level ``goodput`` (target 1, 4 KB pages)
   * - DR-11
     - Minimum classes earned time credit with shares summing to 100 %, so any
       uncharged wire use leaves the split to the tie-break.
     - high
     - Weighted DRR over classes on the bytes actually sent. A time-based bucket
       only for exact classes.
     - ``vdl_sched`` unit test (class shares); target 2 runs ``qps_target2_short``
       and ``qps_target2_reverse`` (reverse traffic on the link)
   * - DR-12
     - A 32 KB read reorder buffer covers only about 650 cycles of host latency
       at line rate.
     - medium
     - 64 KB reorder buffer with a 48 KB transmit-payload quota. Target runs state
       their latency bound.
     - ``vdl_dma`` unit test; top-level ``goodput`` at up to 1,000 cycles
   * - DR-13
     - A lossy QP's retransmissions wait on WQE re-reads and translation misses
       in the one ordered transmit stream and idle the line for every class.
     - high
     - Retransmissions are prepared before the QP is offered.
     - ``vdl_sq`` unit tests ``go_back`` and ``go_back_qps``; target 3 run
       ``qps_target3_short`` and ``qps_target3`` (host read latency up to 1,000
       cycles)
   * - DR-14
     - An ACK queue that drops when full also drops NAKs, and a lost
       remote-access NAK ends as retry exceeded.
     - medium
     - A per-QP ACK-pending flag and a FIFO that holds each QP once. ACKs and NAKs
       are built from the context when sent.
     - Top-level ``qps_many_acks`` (1,024 QPs owing ACKs and NAKs at once)
   * - DR-15
     - A toggle handshake for the snapshot makes a phantom request after a TAP
       reset, and a core reset returns reset data as a snapshot.
     - medium
     - Four-phase level handshake. Each side returns to idle when the other's
       level falls. After a core reset the core holds a ready level low until
       it sees the request low, and the TAP withdraws and later repeats an open
       request. The snapshot register is not reset.
     - ``vdl_obs`` unit test ``tap`` (TAP reset and core reset in mid-snapshot,
       captures in the first tck cycles after a core reset), proof
       ``obs_snap_resets``; top-level ``tap_reset_trst``, ``tap_reset_tms`` and
       ``core_reset_tap_*``
   * - DR-16
     - A READ request of 16 responses sent at UNA+120 puts responses outside the
       window.
     - medium
     - READ requests are clipped to the window room, never below 8 responses, and
       the rest of the READ goes in the next request.
     - Testbench window checker on every packet of every top-level test;
       ``vdl_sq`` unit test ``read_window`` (clipped requests against slow ACKs)
   * - DR-17
     - Nothing cleared the retry count on progress, so recovered timeouts add up
       until a healthy QP fails.
     - medium
     - An ACK that advances UNA clears the retry count and backoff.
     - ``vdl_ctx`` unit test; top-level ``long_loss_bitmap``, ``long_loss_dupack``
       and ``long_loss_timeout`` (2 % drop for 200,000 cycles with a retry limit
       of 3, more timeouts than the limit and UNA moving after every one)
   * - DR-18
     - A protection failure on a duplicate packet moved a healthy QP to error.
     - medium
     - The check result is an operand of the receive op. Only an expected or ahead
       packet turns a failure into a NAK and an error.
     - ``vdl_ctx`` unit test; top-level ``prot_duplicate_invalid``
   * - R-1
     - A region is rewritten to new pages while its old translation is cached, so
       a later WRITE lands in memory that software has freed.
     - high
     - WRITE_REGION discards the region's cached lines after its page-list reads
       finish, and completes only when every received packet checked against the
       old entry is placed and its writes are complete. On the send side a
       prepared packet translated before the rewrite is translated again at its
       grant, and the command waits for every payload read and READ response
       translated before it.
     - ``vdl_mpt`` unit tests ``rewrite`` (misses pending), ``rewrite_in_use``
       (slots held, late frees, traffic during the wait) and ``rewrite_sq_busy``;
       ``vdl_sq`` unit tests ``rewrite`` and ``rewrite_responses``; top-level
       ``prot_region_rewrite`` (no write into an old page once the command has
       completed)
   * - R-2
     - A delayed READ request whose range straddles EPSN is taken as a duplicate,
       executed without moving EPSN, and the QP never recovers.
     - high
     - A READ request that starts before EPSN and ends at or after it is handled
       as expected and moves EPSN past its end.
     - Message model CE-3 (``make model``); ``vdl_ctx`` unit test; top-level
       ``ce3_straddle_*`` and ``ce3_wrap``
   * - R-3
     - With 256 active QPs every packet misses the 64-entry translation cache and
       eight outstanding misses carry only 28 % of line rate.
     - high
     - Two page-list lines per QP and direction in RAM beside the cache, the
       next line prefetched for the QP, all dropped by a region rewrite.
     - ``vdl_mpt`` unit tests ``lines_256`` (warm miss rate printed) and
       ``prefetch_lines``; target 2 runs ``qps_target2_short`` and ``qps_target2``
       (host read latency up to 1,000 cycles)
   * - R-4
     - Class reservations ignored the two pool banks, so a lossy class can take
       every even block and another class's reserved packet is dropped.
     - medium
     - Reservations, limits and free counts are kept per bank.
     - ``vdl_ctx`` unit test (pool per bank); top-level ``qps_pool_exhaustion``
   * - R-5
     - READ responses in the reserved slot ignore DRR between QPs, so one QP takes
       most of its class's share.
     - medium
     - A READ response takes the reserved slot only while its class and its QP
       both have positive deficit, and otherwise waits for its class's data turn.
     - ``vdl_sched`` unit test ``read_deficit``; top-level ``qps_target2_reads``
       (64 READ-only QPs in class 3) and ``read_jobs_share``
   * - M-1
     - Found by the message model. An ACK's cumulative PSN lies beyond a READ PSN
       still awaiting its response. UNA stops at the READ PSN, the rest of the
       cumulative PSN is forgotten, the later PSNs are already SACKed and nothing
       repeats them, so the QP stalls until retry exceeded.
     - high
     - The context keeps the highest cumulative PSN apart from UNA, and UNA is the
       lower of it and the first awaited READ PSN. SACK bits never move UNA.
     - Message model CE-2 (``make model``); top-level ``ce2_cumulative_held`` and
       ``ce2_wrap``
   * - M-2
     - Found by the message model. The final ACK is lost while the PSN at UNA is
       already SACKed. The RTO marks only PSNs not SACKed, so it resends nothing
       and the responder never acknowledges again.
     - high
     - Every RTO resends the PSN at UNA.
     - Message model CE-4 (``make model``); ``vdl_ctx`` unit test; top-level
       ``ce4_*``
   * - M-3
     - Found by the pipeline model. Without the one-cycle wait, two back-to-back
       ops of one QP with no block both allocate and the QP holds two blocks of
       one bank.
     - high
     - The wait on a QPN match with the op one modify stage ahead, as planned.
     - Pipeline model CE-5 (``make model``); ``vdl_ctx`` unit test, whose cases
       must each see at least 100 same-QP ops back to back
   * - M-4
     - Found by the lifecycle model. A SEND misses on a page-list line and the host
       holds the line read. The QP is moved to RESET and set up again, and a SEND of
       the new connection that needs the same line waits for the held read, which
       then fails with SLVERR. The read is stale, so its error report is dropped,
       but the waiting SEND still failed its check with AXI_ERROR and the new
       connection moved to ERROR for an error of the old one. A packet of another
       QP waiting for the line failed in the same way.
     - high
     - Fixed. A failed line read with a stale mark fails none of its waiters. Each
       waiter goes round the pipeline again through a retry register in
       ``vdl_mpt_miss.v``, ahead of new requests, and starts or joins another read
       charged to its own QP under the usual limits. A waiter of the left
       connection is answered failed instead and dropped by its requester, because
       its own reads are stale too and a line that keeps failing would send it
       round for ever. The stale read counts against its QP until it returns.
     - Lifecycle model CE-20 (``make model``); ``vdl_mpt`` unit cases
       ``stale_line_error`` and ``stale_reads_fail``, both of which failed before
       the fix. Checker assertion ``a_stale_error_fails_none``. Top-level
       ``ce20_stale_line_error`` and ``ce20_stale_line_error_other_qp``, which
       failed before the fix
   * - RI-1
     - A SEND waits for its receive WQE read with a WRITE of the same QP behind
       it, already answered, and WRITE_REGION starts. If the translation unit took
       no request during the drain, the SEND could never be translated and the
       command would never complete.
     - high
     - None needed. The command accepts requests again in its second phase, so
       the SEND is translated and the drain ends. Withdrawn once the phases were
       shown.
     - Top-level ``prot_region_rewrite`` and ``send_region_rewrite``, which do
       not build the exact sequence of the case
   * - RI-2
     - Two QPs wait for host reads at once. The second one is capped while the
       first owns the hold queue, so the head of the receive queue waits about
       1,280 cycles and a healthy QP waits with it.
     - medium
     - A capped request that cannot be held is dropped (BUFFER_FULL) once one of
       its QP's requests has waited 128 cycles. A request of a QP that already
       waits takes a place only while fewer than 12 places wait and the waiting
       and held requests of all QPs take at most 176 buffer slots, so three QPs
       waiting at once keep 12 places and the others at least 4 (less one for
       each further QP whose first request waits).
     - ``vdl_rxo`` unit tests ``hold_two`` and ``hold_three``, which fails on
       the design before the shared cap; top-level ``rx_isolation_three``,
       which passes on both designs and so does not reach the case
   * - RI-3
     - At a 4 KB MTU the 8 waiting requests of one QP already take its 128
       buffer slots, so its ninth packet is dropped in a run with no loss.
     - medium
     - The room of the waiting QPs is one shared budget of 176 buffer slots, so a
       QP that waits alone keeps 8 waiting and 3 held packets of 4 KB, about
       1,400 cycles at line rate, and the others keep 80 slots. Its line reads
       are now capped at 6 (RI-5), which at 1,000 cycles covers about 6 pages
       of 4 KB per read time, so a stream that misses on every page still loses
       packets. A page-list prefetch covers a stream that goes through its pages
       in order.
     - Known issue for a stream that misses on every 4 KB page; not run at the
       top level
   * - RI-4
     - One QP with a hole and 28 single-packet messages behind it takes all
       completion records but the reserve of 4, and other QPs then complete one
       message at a time. Older than the hold stage, which makes it more frequent.
     - medium
     - A message that is not its QP's oldest open one takes a record only while
       more than 4 are free and its QP holds fewer than 8, so one QP keeps at
       most 9 and the others at least 23. The rule is in the specification.
     - ``vdl_rxo`` unit test ``records_share``
   * - RI-5
     - One QP that misses on 8 different page-list lines takes every line read of
       the translation unit for a host read, and other QPs' misses wait that long.
     - medium
     - A QP (per side) that already has a line read out starts another only
       while 3 or more are free, and a prefetch never takes the last 2, so one
       QP keeps at most 6 and the last 2 go to QPs with none.
     - ``vdl_mpt`` unit test ``fetch_share``
   * - RI-6
     - A QP is sent to ERROR, shows drained while its packets are held, and is
       reset and set up again with EPSN inside the held range, so an old packet
       is placed on the new connection.
     - high
     - When the QP that the hold queue serves leaves RTR and RTS, its held and
       arriving requests are dropped until the hold queue is empty.
     - ``vdl_rxo`` unit tests ``hold_reset`` and ``hold_error``
   * - RI-7
     - Found by reasoning. Three waiting QPs hold 8 line reads and have 5 more
       translations that miss on lines of their own. Each goes round the
       ``vdl_mpt`` pipeline again, a replay takes stage 0 ahead of new requests,
       and one period of the loop is 5 cycles, so no translation of any other QP
       enters until a line read returns.
     - medium
     - None yet. Such misses would have to wait in the miss table for a free
       line read instead of going round. The shared cap of RI-2 still lets the
       receive side have 12 waiting translations and more, so the case arises
       whenever more than 12 of them miss on lines of their own.
     - Known issue; not seen in ``rx_isolation_three``, whose other QPs keep
       their goodput
   * - RD-1
     - A class whose only QP has 256-byte packets sits beside a class of 4 KB QPs
       at the same share. One grant per QP and room counted in descriptors give
       the small QP one packet per 207 cycles, 7.8 % of the bytes instead of 50 %.
     - high
     - Fixed for reads of 20 to 200 cycles. The QP's next packet is prepared ahead
       of its op and grants are admitted by bytes, and the class gets 50.0 %. With
       a 4 KB QP added to the class and reads of 1 to 1,000 cycles it gets 38.9 %
       with the line 85.5 % busy, so that case stays open.
     - ``vdl_sq`` unit tests ``share_small_mtu`` and ``share_pair`` (pass),
       ``share_small_mtu_slow`` (known issue, case S1)
   * - RD-2
     - A class that waits for a busy QP while it holds class deficit blocks the
       refill of every other class, so their ready QPs wait too.
     - medium
     - Changed with the rows prepared ahead. The classes that have spent their
       deficit now wait with a class that sits out or is away with deficit left,
       so that a class of one QP with short packets gets its share. The wait is
       bounded to 63 decisions that could have made a grant, needs a backlog of
       eight descriptors, and is not made for a QP that ended a message. The
       case stands for those decisions.
     - ``vdl_sched`` unit test ``few_sizes``; ``vdl_sq`` unit tests ``share_three``,
       ``share_small_mtu`` and ``share_away_single`` (known issue, case S2)
   * - RD-3
     - A retransmission that an ACK covers while it waits in the descriptor queue
       is dropped but stays charged to its QP and class.
     - low
     - None. It moves bytes only within the lossy QP's own share.
     - Known issue
   * - RD-4
     - The 8-bit round number of a QP could alias after 256 missed rounds.
     - low
     - None needed. The refill bit catches the wrap and a refill is capped at
       four quanta. Withdrawn.
     - None, as no fault was shown
   * - RD-5
     - Proposed change. Class 0 has one QP of single-packet 256-byte
       WRITEs, class 1 four QPs of 4 KB WRITEs, both at 50 %. Nothing is prepared
       ahead after a message's last packet, so class 0 is away nearly always, and
       class 1, having spent its deficit, waits for it. The line is about 67 %
       busy.
     - high
     - Narrowed. ``vdl_sq`` flags an op result after the last packet of a message
       (``sq_sched_prep_end``), and such a QP is not waited for until its next
       packet is prepared, though its class still takes its part of a refill. The
       unit bench went from 62.0 % to 86.2 % busy, still below the 95 % it asks.
       What holds the rest has not been found (case S2).
     - ``vdl_sq`` unit test ``share_away_single``, known issue (case S2);
       top-level ``qps_share_away_single``
   * - RD-6
     - Proposed change. One fresh bit per QP for two rows of new packets would let
       the row prepared ahead be sent through a translation older than a
       WRITE_REGION.
     - high
     - Fixed by design. Every row has its own fresh bit, and the bound checker of
       ``vdl_sq_issue`` keeps a copy of every row's epoch as a count of rewrites
       and asserts that a translated row passing its op was answered in the
       current one.
     - Top-level ``send_region_rewrite``, ``send_region_rewrite_mtu256``,
       ``send_region_rewrite_slow`` and ``send_region_rewrite_loss``
   * - RD-7
     - Proposed change. The specification still said two grants out and
       preparation after the op, and did not describe the wait for an away
       class.
     - medium
     - Fixed. The specification gives one grant per QP with the next packet of
       the message prepared ahead, 8 grants out, the byte limit of 36,864, the
       wait for an away class and the rule for a QP that ended a message.
     - Review of the text only
   * - RD-8
     - Proposed change. With 32 descriptors and a mix of 256-byte and 4 KB
       packets, the queue runs out of slots before bytes and covers about 700
       cycles of line, less than a 1,000-cycle payload read.
     - low
     - Fixed. The descriptor queue has 64 entries.
     - Top-level ``qps_mtus_alone`` and ``goodput``
   * - RD-9
     - Proposed change. When the row ahead becomes the head or an op is refused,
       the prepared bits do not change, so the scheduler is not told and the QP's
       busy bit and prepared length can go stale.
     - low
     - Fixed. Every op result sends the prepared bit and length of the row that
       is now the head, read from the row the head pointer will name, and a row
       prepared ahead while its QP is held sends its bits once it is offered.
     - ``vdl_sq`` unit tests ``share_*``; the charge checks of ``vdl_sched``
   * - RD-10
     - Proposed change. A failed translation of the row ahead sends the QP to
       ERROR before the head is sent, so what reaches the wire before a local
       protection failure depends on timing.
     - low
     - Fixed. A failed translation of the row ahead is not reported to the
       context. It goes back to the state loop as past the end, and the packet is
       translated again once it is the head, which reports the failure. The first
       build of the third attempt reported it at once, and ``local_prot_tail``
       failed (case S4).
     - Top-level ``local_prot_tail``
   * - RD-11
     - Found while building the change. A QP's busy bit drops when its op result
       returns, but the issued event reaches the state loop of ``vdl_sq`` a few
       cycles later. A kick of a QP in ERROR in that gap steps the flush walk
       past a WQE, the late event then adds its length to the next WQE, and
       that WQE never completes (``responses_error`` hung).
     - high
     - Fixed. A new-packet result keeps its QP busy in the issue stage until the
       state loop has applied its issued event, and the bound checker asserts
       that the loop never applies an issued event to a QP it sees as idle. The
       present design had the same gap before this fix.
     - ``vdl_sq`` unit cases ``error_gap_1`` to ``error_gap_8``, seven of which
       hung before the fix
   * - RD-12
     - Bitmap mode, MTU 1,024. WRITE W1 holds PSNs 100 to 103 and W2 holds 104 to
       107. Steps take 101, 105 and then 106. 101 is released, re-reads W1 and is
       offered in row 0, then 105 is released, re-reads W2 (the cursor now names
       W2) and is offered in row 1. The QP's pacer is closed, and a WRITE_REGION
       of any region makes both rows stale. The grant of 101 sends it through the refresh queue
       into ``vdl_sq_prep``, which translates it again from the re-read WQE without
       ``vdl_sq_retx``, so with no compare against the cursor. The only re-read WQE
       the text keeps is the per-QP buffer, which holds W2, so PSN 101 leaves with
       W2's key and address plus 1,024. If the refresh instead reads W1 into the
       buffer, the cursor still names W2. Then 101 is sent, row 0 frees before the
       grant of 105, and step 106, waiting in a slot, is released, matches the
       cursor and goes straight to translation with W1's address plus 2,048.
       Either way the peer ACKs a packet with wrong bytes and the WRITE completes
       OK, against the byte-for-byte invariant.
     - high
     - Fixed. The first case was real: the refresh queue carried only index,
       offset, MTU, PSN and MSN, and ``vdl_sq_prep`` read the WQE of a refresh
       from the per-QP re-read buffer. The second was not, because only a
       re-read answer writes the cursor (``u_cursor`` in ``vdl_sq_retx.v``), never
       a refresh. The row of a resend now keeps its local address and key in
       its sink fields, the refresh queue carries the whole row, and
       ``vdl_sq_prep`` translates a refresh from the row alone (``saved_s1``). The
       sink fields of a resend that is not a READ leave as zeros. Case S5.
     - ``vdl_sq`` unit case ``retx_refresh``, which failed before the fix.
       Planned: the top-level bitmap run of the same sequence, checked against
       the model's memory
   * - RD-13
     - Bitmap mode, MTU 1,024, WRITE W5 at PSNs 200 to 203 from region R1. The link
       delays 200 to 203 behind 204 to 211, and the ACK for 200 that SACKs 204 to
       211 marks 200 to 203. Steps take 200 and 201, and 200 waits about 900 cycles
       for its WQE re-read. Meanwhile the originals arrive, an ACK for 212 moves UNA
       past W5, W5 completes, and software then rewrites R1 without the local read
       right, which Memory regions allows at any time. The re-read returns, step 200
       is translated through the new entry and fails, and a failed translation ends
       the step and is reported, so the QP moves to ERROR with LOCAL_PROTECTION and
       every later WQE flushes. Loss recovery says that an ACK arriving during a
       retransmission cancels what has not been sent, so nothing should leave and
       the QP should stay in RTS.
     - medium
     - Fixed for a resend's first preparation. The failure report from
       ``u_err_fifo`` in ``vdl_sq_prep.v`` carried only the QPN, and MT_ERROR in
       ``vdl_ctx_upd_mt.v`` moved the QP to ERROR with no regard to UNA. The
       report now carries the PSN and a resend flag (MT_ERROR argument bit 32),
       and MT_ERROR drops it once UNA has passed the PSN. Case S6. Still open: a
       failed refresh (a stale resend prepared again, for example after the same
       rewrite) is always reported, because its row stays taken until the error
       retracts it, and a PSN covered only by a SACK is not recognized.
     - ``vdl_sq`` unit case ``retx_covered``, which failed before the fix, with
       the context's drop modelled by the bench, and ``vdl_ctx`` unit case
       ``error_naks``, whose resend reports name PSNs on both sides of UNA and
       whose model drops the covered ones. Planned: the top-level bitmap
       run with the originals held back, a WQE latency of 900 cycles and a
       WRITE_REGION after the CQE
   * - RD-14
     - Class 0 (minimum, 50 %) has one QP of single-packet 256-byte WRITEs (390 bytes
       on the wire), and class 1 (minimum, 50 %) four QPs of 4 KB packets (4,230
       bytes). Class 1 keeps the wire bytes at the 36,864 limit, so room opens only
       when a 4 KB frame leaves, once per 130 cycles. The class 0 QP is ready then
       and takes the grant, but 390 bytes leave the room open, and at the next
       decision it is held and class 1 takes a 4 KB grant, which closes the room
       again. It ended its message, so it is never waited for, and the deficit
       its class is given at each refill buys nothing. Class 0 is therefore held to
       about one packet per 4 KB frame, near 8.4 % of the bytes at most. Case S2
       gives class 1 96.4 % of the bytes in ``share_away_single`` and
       ``qps_share_away_single``, so class 0 gets 3.6 %. The requirements
       guarantee a minimum class its share, and Scheduler excuses the shortfall
       without a bound.
     - medium
     - Open. Proposed: let the row ahead take the first packet of the next WQE
       already fetched, with the message table slot still opened at its op, so
       that the QP is only held from grant to charge and is waited for as in
       ``share_small_mtu`` (50.0 %). Scheduler then drops the exception.
     - Planned: ``qps_share_away_single`` and ``share_away_single`` checking class
       0 at 48 % or more of the bytes
   * - RD-15
     - The specification still carries figures of the design before this change. A
       model written from Sending expects no page-list read for packet k + 1 before
       the transmit op of packet k, while the row ahead makes that read. Loss
       recovery bounds the wait of a resend at 32 packets, but 64 packets of 256
       bytes hold 24,960 wire bytes, so with the 64-entry queue full a resend waits
       behind 63. Memory regions bounds the payload reads that hold WRITE_REGION at
       32 (the descriptor queue), which now holds 64 packets of one or two reads
       each.
     - low
     - Fixed in the specification. Sending says that the next packet and the one
       after it within its message are prepared ahead, with a failure reported
       only once the failing packet is next. Loss recovery bounds the wait at 63
       packets (61 admitted to the descriptor queue by ``claimed_desc`` below
       ``DESC_DEPTH - 2`` in ``vdl_sq_issue.v`` and two in the frame builder,
       ``FRAME_LIMIT`` in ``vdl_sq_txq.v``), fewer with long packets because of
       ``BYTES_LIMIT`` (36,864). Memory regions bounds the reads at those of 64
       packets, one or two each.
     - Review of the text against the RTL only
   * - RS-1
     - A QP in INIT posts a 1,000-byte WRITE whose local key names no region, and
       MODIFY_QP to RESET is written 76 cycles after the doorbell, with host reads
       of 62 cycles. The translation fails while the command waits, and its report
       is already in ``u_err_fifo`` of ``vdl_sq_prep.v``, which the restart did not
       mark. MT_ERROR in ``vdl_ctx_upd_mt.v`` applied a report without a syndrome
       in any state, so the QP went from RESET to ERROR. With the command 4 cycles
       later the report came after the command and the QP never showed drained,
       so it could not be reset again. The sweep found the window for every host
       latency from 20 to 80 cycles, from INIT and from RTR.
     - high
     - Fixed. A report of a connection the QP has left is dropped. A failure in
       ``u_err_fifo`` is marked by the QP table write of the move to RESET and by
       the set-up pass two cycles later, and is dropped at the head. The same
       table write clears a waiting sink failure of the QP, and a READ-response
       failure waiting at the context port is withdrawn when the context reports
       the move. The context drops every report for a QP in RESET, which covers
       the cycles from its own write of RESET to the table write, because the
       command writes the context first. So that no failure of a new WQE is found
       in RESET and dropped, ``vdl_sq`` fetches and prepares nothing for a QP
       in RESET, from a core reset on as well. A transfer error taken while the QP is
       in RESET no longer turns its later CQEs to FLUSH. The context covers the
       reports of ``vdl_dma``, ``vdl_host`` and ``vdl_mpt`` only while the QP is
       in RESET, and RS-2 gives their own marks.
     - ``vdl_sq`` unit cases ``stale_prep`` (the table write at 13 delays around
       the failure, with the context taking reports or holding them),
       ``stale_sink``, ``stale_job``, ``reset_post``, ``reset_first_post`` and
       ``reset_ring_late_error``, and ``vdl_ctx`` unit case
       ``reset_error_reports``, all of which failed before the fix. Checker
       ``vdl_sq_stale_sva``. Top-level ``reset_prot_*`` (sweeps from INIT and
       RTR at host latencies of 20, 62 and 80 cycles, a quick set-up, a loaded
       context), whose sweep, quick and loaded runs failed before the fix, and
       ``ce17_*``, ``ce18_*`` and ``ce19_*``, written after it
   * - RS-2
     - A QP in INIT or RTR has a receive WQE, payload or page-list read, a
       placement or CQE write, or a CQ overflow report in flight. It is moved to
       RESET and set up again, and the transfer then fails with SLVERR or DECERR.
       ``vdl_dma`` or ``vdl_host_cq`` reported the error against the QPN, and the
       new connection moved to ERROR for an error of the old one.
     - high
     - Fixed. The QP table write of the move to RESET marks the QP's transfers in
       ``vdl_dma`` (held requests, ARIDs in flight, the address and response
       queues, both error queues) and its queued overflow reports in
       ``vdl_host_cq``. ``vdl_mpt`` marks the QP's requests and line fetches at
       the moves to RESET and INIT and passes the mark to ``vdl_dma`` with the
       line read. A marked error is dropped at its queue.
     - ``vdl_dma`` unit cases ``qp_reset_stale`` and ``qp_reset_backpressure``,
       ``vdl_mpt`` case ``qp_reset_pgl``, ``vdl_host`` case ``reset_overflow``,
       all of which failed before the fix, and the checker assertions
       ``a_no_report_after_reset``, ``a_pgl_stale_after_reset`` and
       ``a_no_overflow_after_reset``. Top-level ``reset_axierr_*`` (every kind
       of transfer, late and after a new set-up, with sweeps of the move), 37 of
       whose 48 RTL runs failed before the fix, and ``ce16_*``, written after it
   * - SC-1
     - Class A (minimum, share 255) holds QP X and class B (minimum, share 1) QP
       Y, both at MTU 4,096. X sends two packets of a WRITE and fails the local
       check of the third, so it moves to ERROR between its grant and its next
       preparation. Its busy bit stayed set, so class A counted as coming for
       good, with deficit left, and held the refill multiple of the group at one.
       Its stall budget ran down only while ``vdl_sq`` showed a backlog, which a
       class refilled one quantum per decision never builds. Y alone kept the line
       88.9 % busy. The same held for every way X leaves RTS with no further
       packet offered, and for a QP that stays in RTS after its last resend or
       READ response.
     - high
     - Fixed. A QP out of RTS is never busy, held or absent for the class rules,
       and a context update that takes it out of RTS clears its busy bit. A class
       with no ready QP that counts as coming uses up its stall budget of 63
       decisions with room whether or not ``vdl_sq`` has a backlog.
     - Top-level ``away_*`` (local failure, MODIFY_QP to ERROR, RESET, NAK, retry
       limit, last resend, last READ response, and controls), whose RTL runs other
       than the controls and ``away_min_modify_translated`` failed before the fix.
       ``vdl_sched`` unit cases ``away_left_rts`` and ``away_no_backlog``, which
       failed before it, and assertion ``a_busy_in_rts``
   * - SC-2
     - Class B of share 1 is refilled by a multiple of 16 or 32 quanta after each
       of its QP's 1 KB frames, and software writes share 255 to B's CLASS_CFG.
       The multiple came from reach bits formed from the share of the cycle before
       the decision, while the amount was formed a cycle after it from the share
       of that cycle. A write between the two gave B 32 quanta of share 255
       (522,240 bytes), the class deficit saturated, and class A waited about
       16,000 cycles.
     - high
     - Fixed. The refill amount takes its quanta from the shares the reach bits
       of the decision were formed from, two cycles late.
     - Top-level ``share_write_min`` and ``share_write_be`` (68 trials each), both
       of which failed before the fix. ``vdl_sched`` unit case
       ``share_write_refill``, which failed before it, and assertion
       ``a_refill_amount``
