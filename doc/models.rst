Protocol models
===============

We check the transport's message rules, the context pipeline and the QP
lifecycle with three Murphi models. The message model (``model/msg.m``) plays one
requester QP against one responder QP over links that lose, duplicate and reorder
packets. The pipeline model (``model/ctx_pipe.m``) steps the ``vdl_ctx``
read-modify-write pipeline cycle by cycle, with a bitmap pool shared by two QPs.
The message and pipeline models were checked before the RTL of ``vdl_ctx`` and
``vdl_loss`` was written. The lifecycle model (``model/reset.m``) follows one QP
through ERROR or RESET and a second set-up while DMA transfers of its first
connection are still in flight. All three are written for rumur and run by
``make model``, which is not part of CI.

Each model has one constant per design rule that it checks, true in the design.
Setting one to false must give a counterexample, and each counterexample is kept
as a directed test in ``dv/tests/cases/model_counterexamples.rst`` (CE-1 to CE-15
below).

Message model
-------------

The requester sends new packets in PSN order inside the window, retransmits the
lowest marked PSN one packet at a time, and has an RTO that may fire whenever data
is outstanding. The model has no time, so every early or late timeout is
explored. Per PSN in the window it keeps a retransmit mark and an acknowledged
bit, set by a SACK bit or by the arrival of the PSN's READ response. It also keeps
UNA, next PSN, the highest cumulative PSN received, the duplicate-ACK count and
recovery point, and the bitmap round state. The loss mode is chosen per run.

The responder classifies each request against EPSN as expected, ahead, duplicate
or outside, marks ahead PSNs in a bitmap, and executes READ requests into one
response job. It builds each ACK or NAK from its current state when the reverse
link has room. Each link holds two packets and delivers them in any order. A run
may have one fault, which is a lost packet, a duplicated packet, or an ahead
packet dropped for want of a pool block.

The workload is a WRITE of two packets, a READ of two responses and a SEND of one
packet, five PSNs starting at PSN 10 in a space of 12, so the window wraps through
0. A READ posted while the WRITE is outstanding finds one PSN free and goes out as
two requests, and posted later it goes as one. Data is the message number carried
at each PSN.

.. list-table:: Message model sizes
   :header-rows: 1

   * - Parameter
     - Model
     - Design
   * - Window
     - 3 PSNs
     - 128 PSNs
   * - PSN space
     - 12
     - 2^24
   * - Packets per message
     - 1 or 2
     - any
   * - Packets held by each link
     - 2
     - 32 in the testbench link model
   * - Link faults per run
     - 1
     - any
   * - Duplicate-ACK threshold
     - 2
     - 1 to 15
   * - Retry limit
     - 1, in timeout mode only
     - 0 to 7
   * - READ response jobs at the responder
     - 1
     - 32, shared by every QP

The retry limit behaves the same in every mode, so we explore it in one run. In
the other three runs the QP can never give up, and the progress check then says
that every run can still complete.

.. list-table:: Message model checks
   :header-rows: 1

   * - Property
     - How it is checked
   * - Completion
     - Every message completes exactly once and in post order at both ends. The
       requester never completes a WRITE or SEND before the responder has.
   * - Data
     - EPSN passes a WRITE or SEND PSN only after its data is placed, and UNA
       passes a READ PSN only after its response is placed (DR-1). The placed
       message number must match.
   * - Window
     - No packet, new or retransmitted, leaves with PSN - UNA >= W. A READ request
       counts with its last PSN. The design's test uses PSN arithmetic, and the
       check uses unwrapped counts, so a wrap error shows.
   * - Pointers
     - UNA <= highest cumulative PSN <= EPSN <= next PSN.
   * - Message count
     - The responder's MSN, which every ACK and NAK is built with, equals the
       number of SENDs whose last PSN EPSN has passed.
   * - Unexpected messages
     - A cumulative PSN, SACK bit, NAK PSN or READ response beyond next PSN, a
       READ response for a PSN that is not a READ, a packet of the wrong kind at
       either end, and a READ asked again after its response are errors.
   * - Progress
     - From every reachable state a state can be reached in which both ends have
       completed every message or the requester is in error (rumur's liveness
       check). A state with no enabled rule also fails.

Findings
~~~~~~~~

The awaited READ-response mask of DR-1 holds. Without it (``ReadMask``), the
response for the second PSN of a READ overtakes the first, and UNA passes the
first PSN before its data is placed (CE-1).

UNA must not lose the cumulative PSN it could not use. The first design stopped
UNA at the first awaited READ PSN whatever cumulative PSN an ACK carried, and
dropped the rest. When the responses then arrive, nothing repeats that cumulative
PSN. The PSNs after the READ are already SACKed, so neither the RTO nor any loss
mode sends anything, and the QP stops until the retry limit (CE-2). The requester
must keep the highest cumulative PSN it has received and move UNA up to it when the
awaited responses arrive (``KeepCumulative``). Timeout mode alone recovers, because
it ignores SACK and resends the later PSNs.

A READ request that straddles EPSN stops the QP if it is handled as a duplicate.
The model finds it with reordering alone, with no loss. The original request
(PSNs p and p+1) is held in the link past the RTO, the retransmitted single-PSN
request for p is executed, the one for p+1 is still waiting to leave, and then the
original arrives. Executed again as a duplicate, it sends the response for p+1, so
the requester clears p+1 and never asks for it again, while EPSN stays at p+1 for
ever (CE-3). With the fix (``StraddleFix``), the request is executed and EPSN
moves past its last PSN and every PSN already marked, and all four runs pass.

A lost last ACK stops the QP when UNA is already SACKed. This happens after a
READ, because a READ response acknowledges only up to its own PSN. If the SEND
behind the READ was SACKed and the ACK carrying the final cumulative PSN is lost,
or a pending sequence NAK takes its place, the RTO finds nothing to send (CE-4).
The model finds the second case with no loss at all. An RTO therefore always
resends the PSN at UNA, SACKed or not (``ProbeUna``), and the responder answers the
duplicate with an ACK.

The MSN must count every SEND whose last PSN EPSN passes, also when EPSN passes
it because a hole before it was filled (``MsnCountsPassed``). If the count is
raised only when the expected packet itself ends a SEND, reordering alone loses
one. The READ request for PSNs p and p+1 is overtaken by the SEND at p+2, which
is marked ahead. The READ request then moves EPSN to p+3, past the SEND, and
the MSN stays at 0 for the rest of the connection (CE-8).

What it leaves out
~~~~~~~~~~~~~~~~~~

- More than one QP, RNR and protection NAKs, receive WQEs and CQ overflow.
- WRITE with immediate. Its message counts in the MSN the same way as a SEND.
- Host memory, placement writes and their fences (DR-6).
- Time. Backoff values and RTT samples are not modelled. A bitmap round ends when
  its last marked PSN has left, and the next ACK may open the next round without
  the echo-timestamp test. This allows more retransmissions than the design
  makes, never fewer.
- ACK coalescing. The responder builds an ACK as soon as the reverse link has
  room, so a late ACK appears only behind a full link or through a loss.
- Runs with more than one fault, links deeper than two packets, and READs of
  more than two responses.
- Stale packets that alias. With five PSNs in a space of 12, no packet can be
  old enough to be misclassified.
- Changes of loss mode in RTS.

Pipeline model
--------------

The model holds two QP entries (state and pool handle), one pool block of two
marks, the free list and the six pipeline stages. Each cycle the stages work
in the order below, and at most one op is granted.

.. list-table:: Pipeline stages
   :header-rows: 1

   * - Stage
     - Work
   * - Grant
     - The arbiter's choice for this cycle.
   * - Read
     - The entry read is issued. A read in the cycle the entry is written returns
       the old value.
   * - Read data
     - The entry is back. The read of the QP's pool block is issued with the
       handle of the entry, after forwarding.
   * - Modify 1
     - The input is taken, from the op in write-back if it has the same QP. The
       update is computed, and an allocating op takes its handle from the free
       list here, since only now is it known whether the QP has a block.
   * - Modify 2
     - The result is held.
   * - Write-back
     - The entry and the block are written, a freed handle returns to the free
       list, and the result is forwarded into younger ops of the same QP in
       read, read data and modify 1.

An op in read data waits one cycle when the op in modify 1 has the same QP,
because that op's result only exists once it reaches write-back. The ops behind
it hold, and the grant stage takes a new op only when it is empty.

.. list-table:: Model ops
   :header-rows: 1

   * - Op
     - Client
     - Update
   * - UPDATE
     - transmit, ACK
     - Writes the entry back unchanged and leaves the block alone. Their real
       fields are not kept, but a stale input would still undo an older op.
   * - MARK b
     - receive
     - In RTS, sets mark b in the QP's block, first allocating a block if it has
       none. With the free list empty the mark is dropped.
   * - PASS
     - receive
     - Frees the block once EPSN has passed it.
   * - FAIL
     - timer
     - RTS to ERROR, freeing the block in the same op.
   * - RESET
     - maintenance
     - ERROR back to RTS, standing for the modify QP steps.

The arbiter is represented by its grant, any op or none in each cycle. Every
client may raise a request in any cycle, so every grant sequence can occur under
the fixed priority (receive and ACK, then timer, transmit and maintenance), and
the priority only decides who waits. A grant that the pipeline refuses gives
the same cycle as no grant, so it is not explored as a rule of its own. A RESET
of an RTS QP and a FAIL of a QP in ERROR write their entries back unchanged, as
a transmit op does. Only a MARK writes the block, because in the design only a
receive op's ahead mark raises the pool write. We limit the pipeline to three
ops between grant and write-back. That covers every pair of ops at every
distance and the three ops of the DR-2 case (an old owner's last mark, its free, and
the new owner's allocation).

The model keeps a reference copy of each QP (state, whether it has a block, and
the block's marks) to which each op is applied in grant order as it writes back.
Only the outcome of an allocation is taken from the pipeline. The pipeline is a
shift register, so write-back order is grant order.

.. list-table:: Pipeline model checks
   :header-rows: 1

   * - Property
     - How it is checked
   * - Data
     - The written entry and block equal the reference result, and after every
       cycle both QPs' stored entries and blocks equal their reference copies, so
       a write by one QP into the other's block shows.
   * - Ownership
     - A block is named by at most one QP, counting stored entries and the results
       in modify 2 and write-back. A QP never takes a second block.
   * - Free blocks
     - A free block is not named by a stored entry, is not written by an op in
       flight, and is never freed twice.
   * - Progress
     - No op waits two cycles in a row, so with six fixed stages every op writes
       back at most three cycles late (held once each in grant, read and read
       data).

Findings
~~~~~~~~

The one-cycle wait is needed. Without it (``WaitOneCycle``), two receive ops on a
QP with no block, granted in consecutive cycles, both see no block (CE-5). With
one block in the pool, the first takes it and the second finds the pool empty,
drops its mark and writes the entry back without a block over the first one's
result. With more blocks the QP would end with two. With a block, the second op
loses the first one's mark.

Writing zeros on allocation is the rule that fixes DR-2 (``ZeroOnAllocate``).
Without it, QP B allocates the block QP A has just freed and inherits A's marks
(CE-7). This fails even with the free-after-write-back rule, because A's last
marks are in the block by then.

Returning a freed handle at write-back is stricter than the data needs. When the
handle returns in modify 1 of the freeing op (``FreeAfterWriteBack``), no data is
lost (1,078,180 states with the ownership checks removed, in a run of the
earlier two-block model), because writes land in grant order and the new owner
writes zeros. The handle is, however, on the free list for two cycles while the
stored entry still names it, and a new owner's allocation can be in flight in that
time (CE-6). That breaks the ownership invariants that the snapshot and the bound
assertions rely on, so we keep release at write-back.

A handle freed at write-back can be taken by an allocation in modify 1 of the
same cycle, so a QP that frees its block and allocates again back to back still
finds it. If the design adds a cycle there, such a QP can find the pool empty
and drop one packet, which costs only a retransmission. Otherwise the model's
pool runs dry only while the other QP holds the block, and the mark is then
dropped, as the design drops an ahead packet that finds no block.

Cuts for the time limit
~~~~~~~~~~~~~~~~~~~~~~~

With transmit ops the first version of the model took 442 s on one thread
(1,073,708 states), past the five-minute limit. We cut it in two ways and
brought the block writes closer to the design, and every counterexample below
is still found.

- One pool block instead of two. One block is the smallest pool on which the
  two QPs collide: the old owner's last mark, its free and the new owner's
  allocation (DR-2), a handle freed early (CE-6) and two ops of one QP that
  both find no block (CE-5) all need only the one block. We give up two blocks
  live at once, so a write through a wrong handle into the other QP's live block,
  and the choice of the lowest free block, are no longer explored. With two blocks
  the run had passed 900,000 states with about 245,000 still queued when we stopped
  it.
- Only a MARK carries and writes a block. Every other op leaves the block's
  marks undefined, as its real counterpart neither uses nor writes them. This
  gives up nothing that the design does today, but a change that let another
  op write the block would not be covered. It is a correction rather than a
  cut. With two blocks it did not lower the state count, and the 900,000 states
  above include it.
- A refused grant is not a rule of its own. It gave the same successor as no
  grant, so this saves time only, and the model asserts in every cycle that a
  grant is taken exactly when the rule's guard said so.

The QPs were already a scalarset, so each state and its mirror image are
stored once. The block is not, since the design hands out the lowest free
block, and with one block there is nothing left to permute.

What it leaves out
~~~~~~~~~~~~~~~~~~

- The arbiter's priority and any starvation, which the ``vdl_ctx`` unit testbench
  covers.
- Two pool blocks live at once, and the lowest-free choice between them.
- The init sweep, snapshot, query and modify QP ops.
- Two banks, two blocks per QP, the pool cap and class reservations.
- More than three ops in flight, and more than two QPs.
- The entry fields owned by transmit and ACK ops, and the notifications to
  ``vdl_sched`` and ``vdl_sq``.

Lifecycle model
---------------

The model starts one QP in INIT on its first connection. MODIFY_QP can move it
to ERROR from INIT, RTR or RTS, and to RESET from INIT, from RTR or from ERROR
once drained. From RESET the QP is set up again as the second connection, which
goes through INIT and RTR to RTS and must then finish its work. On each
connection the host posts one WRITE and one receive WQE, and the peer sends one
SEND and one READ request. Every message is one packet. The link is not
modelled, so a packet is checked as it leaves, and the peer's SEND, READ request
and ACK each arrive in one step.

The QP has at most one DMA transfer of each kind in flight, which is the
smallest number at which a transfer of the first connection can meet work of
the second. Each transfer carries the number of the connection it was started
for, so the model can tell when something of the first connection is used on
the second. A transfer can return at any time, before or after any command.

.. list-table:: Transfers in flight
   :header-rows: 1

   * - Transfer
     - Started
     - On return
   * - Send WQE fetch (SQ ring line)
     - For a posted WQE not yet fetched, in any state but RESET
     - The WQE goes into the SQ cache.
   * - WRITE payload read
     - When the WRITE packet is granted, in RTS
     - The packet leaves.
   * - READ response payload read
     - When the response is granted, in RTS
     - The response leaves.
   * - Receive WQE read (RQ ring line)
     - When a received SEND finds no WQE for RQ index 0 in the cache, in RTR or
       RTS
     - The WQE goes into the cache.
   * - Page-list line read
     - When a SEND has its WQE and needs a translation, in RTR or RTS
     - Every SEND waiting for a line can be placed.
   * - Placement write
     - When a SEND is placed, in RTR or RTS
     - The receive CQE is written.

A move to ERROR drops the READ requests not yet granted and the SENDs not yet
requested of the write path. In ERROR, the FLUSH CQEs are written and drained
shows once the design's drain condition holds. ERROR to RESET before that is
refused (NOT_DRAINED) and changes nothing. A move to RESET clears the caches
and the READ requests of the QP and leaves every transfer in flight. The set-up
that follows writes new SQ and RQ groups, so both rings start again at index 0.

The move to RESET takes two steps in the model. At the QP table write the QP
enters RESET, and every transfer and error report of the first connection then
held is marked stale. At the completion the command returns OK, and from then on
the QP can be set up again.

Errors reach the context as reports. A fetched send WQE can fail its protection
check in INIT, RTR or RTS, and every transfer in the table above can return with
an AXI error instead of its data. What failed is not used. A WRITE whose payload
read failed never leaves, a SEND whose line read or placement write failed never
completes with OK, and their WQEs wait to be flushed. A failed SQ or RQ ring read
is made again. Each source queues its reports, and a report then goes to the
context in two steps, each of which can come at any later time. First it leaves
its source, after which the source can no longer drop it. Then it reaches the
context, which moves a QP on the connection of the report to ERROR with cause
LOCAL_PROTECTION (a send WQE's check) or AXI_ERROR. A report that reaches a QP
already in ERROR changes neither its state nor its cause. Only transfers and
WQEs of the first connection fail, so that the second is left to finish.

For example, a send WQE fetched in INIT fails its check, and its report waits in
the send path. MODIFY_QP moves the QP to RESET, completes, and sets it up again
in INIT. The report then reaches the context, which sees a QP in INIT and cannot
tell that the report belongs to the first connection. The design carries no
connection number, so only the stale mark at the source and the QP's state at
the context can keep such a report out.

.. list-table:: Lifecycle model sizes
   :header-rows: 1

   * - Parameter
     - Model
     - Design
   * - Connections of the QP
     - 2
     - any
   * - Transfers of each kind in flight
     - 1
     - 64 DMA reads and 8 page-list line reads, shared by every QP
   * - WQEs per ring
     - 1
     - 2 to 4,096
   * - Packets per message
     - 1
     - any
   * - Peer requests per connection
     - one SEND and one READ
     - any
   * - Error reports held by each source for the QP
     - 1
     - any

.. list-table:: Lifecycle model checks
   :header-rows: 1

   * - Property
     - How it is checked
   * - Ownership
     - A send WQE is granted only on its own connection. A SEND takes only a
       receive WQE of the connection it arrived on.
   * - Data
     - A WRITE packet or READ response leaves only in RTS or ERROR and only for
       the QP's present connection. A SEND is placed only in a buffer of its own
       connection, and a SEND of the first connection is never placed after the
       move to RESET.
   * - Completion
     - No CQE of the first connection is written once the move to RESET has
       completed, and no WQE completes twice.
   * - Drained
     - Drained shows only when no transfer of the QP is in flight and no SEND or
       READ request of it is waiting.
   * - Error reports
     - From the QP table write of the move to RESET on, no report of the first
       connection changes the QP's state or cause. Two cover properties check
       that a report of the present connection still moves the QP to ERROR, one
       with each cause, so the rules do not simply drop every report.
   * - Progress
     - From every reachable state the second connection can reach RTS with its
       WRITE acknowledged, its receive WQE completed, the peer's READ answered
       and nothing in flight (rumur's liveness check). A state with no enabled
       rule also fails.

Findings
~~~~~~~~

Drained must wait for the payload read of a granted WRITE
(``DrainWaitsForPayload``, CE-9), for that of a granted READ response
(``DrainWaitsForResponse``, CE-10) and for page-list line reads
(``DrainWaitsForLine``, CE-11). Each fails the drained check as soon as the
FLUSH CQEs are written. With that check taken out, the first two go on to send
the old WRITE packet or READ response on the second connection. The third finds
nothing more, because a page-list line holds no data of a connection and the
SEND that waited for it was dropped at the move to ERROR. With errors modelled
it still finds nothing more, since an error on such a read is stale and raises
no report (``DropStaleErrors``). We keep the rule all the same, because the
specification has a QP drain only after all of its DMA reads have returned.

A send WQE fetch that returns after RESET must be discarded
(``DropStaleSendFetch``). Otherwise it lands in the new ring as its first WQE,
and the second connection sends the first connection's WRITE (CE-12). A move
from INIT is enough, since WQEs are fetched in INIT.

The same holds for a receive WQE read (``DropStaleReceiveRead``). The old WQE
fills the cache at RQ index 0, which is also the index that the second
connection's first SEND (MSN 0) looks up, so that SEND is placed in the first
connection's buffer (CE-13).

A SEND of the first connection that waits for its receive WQE or its page-list
line must be dropped at the move to RESET (``DropParkedSends``). Kept, it reads
the second connection's ring and takes its first WQE (CE-14), or is placed when
its line returns.

A SEND whose placement write is in flight at the move to RESET must lose its
completion record (``DropOldCompletions``). Kept, its receive CQE is written
after the command, and software takes it for the completion of the second
connection's first receive WQE (CE-15).

Five rules keep an error report of the first connection from changing the QP
once the move to RESET has written the QP table. Each source drops what the
move marked stale, and the context covers the reports that had already left
their source.

An AXI error on a transfer that the move marked stale must raise no report
(``DropStaleErrors``). The data of such a read is already discarded (rule 24),
and its error must go the same way. Kept, the error of an SQ ring read in flight at
a move from INIT reaches the QP once it has been set up again in INIT, and moves
the second connection to ERROR (CE-16). A receive WQE read, page-list line read
or placement write in flight at a move from RTR does the same.

The move must drop every report of the QP still queued at its source
(``DropQueuedReports``). The failed check of a send WQE is one of them, because
the send path holds the failure of a prepared packet until that packet is next
to be sent (Sending in the specification), so it can be held across the move.
Kept, a report queued before the move reaches the QP after the
set-up (CE-17). A report queued in ERROR after the QP has drained is dropped by
the same rule, since drained does not wait for reports.

A report that had left its source before the table write cannot be marked. The
context must drop every report that reaches a QP in RESET
(``ResetIgnoresReports``). No transfer of a QP starts in RESET, so such a report
is always stale and the rule never drops one of the present connection.
Otherwise the report moves the QP from RESET to ERROR, while the command has
returned or will return OK (CE-18).

That rule only helps while the QP is still in RESET. The command must therefore
complete only after every report that had left its source by the table write
has reached the context (``ResetWaitsForReports``). Otherwise such a report
reaches the QP after the set-up, when the context has nothing left to tell it
by (CE-19). A path from the sources to the context whose delay is bounded by
fewer cycles than the command takes from its table write to its completion
meets this rule without a wait. A design that can
mark a report until the context applies it needs neither this rule nor
``ResetIgnoresReports``.

A SEND of the second connection may wait for a page-list line read that the
first connection started, since a line holds no data of a connection. When that
stale read fails, the SEND must not fail its check. It starts a read of its own,
and only an error on that read counts (``RetryStaleLineError``). Otherwise the
SEND fails with AXI_ERROR as Memory regions in the specification states for
every packet waiting for a failed line, and the second connection moves to
ERROR for an error of the first (CE-20).

Choices made in the model
~~~~~~~~~~~~~~~~~~~~~~~~~

- The move to RESET is the QP table write and the completion, between which
  transfers return and reports move as at any other time. The rules about
  transfers are about what may happen once the command has completed, while
  the report check holds from the table write on, because a QP that the
  command leaves in RESET must stay there. The cycles of the command are left
  to the testbench.
- A late return is recognized by the connection number its transfer carries.
  The design may use a generation bit or a count instead, as long as it
  recognizes every return of a transfer started before the move.
- A second transfer of a kind starts only after the first has returned. DMA
  returns each client's reads in order, so the second could not return first.
- "Placed" means requested of the write path, as for the move to ERROR. A
  placement write requested before the move to RESET may still land in the
  first connection's buffer afterwards.
- Drained is a condition, not a latch. A send WQE posted in ERROR after drained
  shows lowers it again until the WQE has been fetched and flushed. The
  specification says that WQEs posted in ERROR are still read, but not whether
  drained can fall.
- A page-list line is not data of a connection, so a line that returns after
  RESET may serve a SEND of the second connection.
- WRITE packets and READ responses are granted in RTS only, since READ
  responses wait in RTR (Receiving in the specification). A move to RESET from
  INIT or RTR therefore never leaves a payload read in flight.
- Receive WQEs are read when a SEND needs one, never ahead.
- A report carries the connection it belongs to, for the checks alone. The
  rules use only the stale mark and the QP's state, which is all the design
  has. A report of a SEND failed by a line read is filed under the read's
  connection, so that a stale line that fails a SEND of the second connection
  is caught.
- A source holds one report of the QP, and a later one is dropped. This changes
  nothing, because the first already moves the QP to ERROR and a QP in ERROR
  keeps its first cause. The specification records the cause but does not say
  that a later report leaves it, and should.
- A failed SQ or RQ ring read is made again, also in ERROR, where it may fail
  once more. The specification does not say what a failed ring read leaves
  behind.

What it leaves out
~~~~~~~~~~~~~~~~~~

- Errors other than those listed above: CQE writes, send-side page-list reads,
  protection failures of received packets other than a SEND failed by its
  line, NAKs, and the retry and RNR limits.
- Packets of other QPs waiting for a page-list line of this QP. The
  specification spares them too when a stale line read fails, and they read
  the line again as the QP's own do.
- The cycles a report takes from its source to the context, which the model
  bounds only by ``ResetWaitsForReports``.
- More than one WQE per ring, messages of more than one packet, CQE order and
  WRITE with immediate.
- Page-list reads on the send side, and the translation cache.
- Packets of the first connection that arrive after the second is set up. The
  model assumes that the new PSNs keep them out (rule 15).
- RNR. The peer sends its SEND only once a receive WQE is posted.
- A second move to RESET, and errors on the second connection.
- Other QPs, DMA tags and the limits on line reads and READ jobs.
- Time, so hold times and the cycles of each command.

Running the models
------------------

``make model`` runs ``bash model/run.sh`` with the build folder (``BUILD``,
``build`` by default). The script copies each model into ``model`` under that
folder, sets its constants, translates it with rumur, compiles the verifier with
``cc -O2 -mcx16`` and runs it. It prints the states explored and the wall time of
each run, and exits non-zero when a model fails to build or finds an error. The
message model is checked as four runs, one per start choice, and the pipeline and
lifecycle models as one run each. Every run is single-threaded and runs alone, so
its time can be held against the five-minute limit. A failed run leaves its trace
in ``model/<run>.log`` under the build folder.

``bash model/run.sh variants`` builds each model once per design rule with that
rule switched off, and passes only if every build finds its counterexample.

The figures below are from one run of ``make model`` on the 8-core build
machine while other jobs were running (load average between 7 and 9), so the
times vary from run to run. It took 5 min 3 s in all, builds included, and
printed the following.

.. code-block:: text

   msg_dup_ack           2867709 states    117.3 s
   msg_bitmap            1285238 states     53.6 s
   msg_timeout            858887 states     31.3 s
   msg_retry_limit       1054804 states     33.9 s
   ctx_pipe               468280 states     47.2 s
   reset                   19554 states      0.2 s

The ``msg_`` lines are the four runs of the message model, ``ctx_pipe`` is the
pipeline model with transmit ops and ``reset`` the lifecycle model with two
connections. Every run passed, and the lifecycle run took 0.2 s. Both cover
properties of the lifecycle model were hit.

``bash model/run.sh variants`` took 1 min 54 s, and every build gave its
counterexample. Built on one thread and run one at a time, the variants stop
after the states below.

.. list-table:: Results of run.sh variants
   :header-rows: 1

   * - Switch set to false
     - Run
     - States
     - Counterexample
   * - ``ReadMask``
     - timeout
     - 2,605
     - CE-1, UNA passes a READ PSN without its response
   * - ``KeepCumulative``
     - duplicate ACK
     - 2,099,985
     - CE-2, liveness fails
   * - ``StraddleFix``
     - timeout
     - 27,979
     - CE-3, UNA passes EPSN
   * - ``ProbeUna``
     - duplicate ACK
     - 2,850,129
     - CE-4, liveness fails
   * - ``WaitOneCycle``
     - pipeline
     - 91,126
     - CE-5, written entry differs from the reference
   * - ``FreeAfterWriteBack``
     - pipeline
     - 23,260
     - CE-6, a free block is named
   * - ``ZeroOnAllocate``
     - pipeline
     - 295,752
     - CE-7, written entry differs from the reference
   * - ``MsnCountsPassed``
     - timeout
     - 2,553
     - CE-8, the MSN misses a SEND that EPSN has passed
   * - ``DrainWaitsForPayload``
     - lifecycle
     - 362
     - CE-9, drained with a WRITE payload read in flight
   * - ``DrainWaitsForResponse``
     - lifecycle
     - 68
     - CE-10, drained with a READ response payload read in flight
   * - ``DrainWaitsForLine``
     - lifecycle
     - 704
     - CE-11, drained with a page-list line read in flight
   * - ``DropStaleSendFetch``
     - lifecycle
     - 765
     - CE-12, a send WQE of the first connection is used on the second
   * - ``DropStaleReceiveRead``
     - lifecycle
     - 2,215
     - CE-13, a SEND takes a receive WQE of another connection
   * - ``DropParkedSends``
     - lifecycle
     - 1,629
     - CE-14, a SEND takes a receive WQE of another connection
   * - ``DropOldCompletions``
     - lifecycle
     - 1,550
     - CE-15, a receive CQE of the first connection after RESET
   * - ``DropStaleErrors``
     - lifecycle
     - 521
     - CE-16, a report of the first connection changes the QP after RESET
   * - ``DropQueuedReports``
     - lifecycle
     - 540
     - CE-17, as CE-16
   * - ``ResetIgnoresReports``
     - lifecycle
     - 195
     - CE-18, as CE-16
   * - ``ResetWaitsForReports``
     - lifecycle
     - 519
     - CE-19, as CE-16
   * - ``RetryStaleLineError``
     - lifecycle
     - 10,756
     - CE-20, as CE-16

Rules for the specification
---------------------------

Each rule below was needed to make a model pass, or was a choice the model had to
make that the first design left open. The specification states each of them, or
the design's own rule where the design differs, as the rule says.

Message rules:

1. The requester keeps the highest cumulative PSN it has received apart from UNA,
   and sets UNA to the lower of that PSN and the first READ PSN whose response
   has not arrived, each time either changes.
2. A READ response for PSN p acknowledges every PSN up to and including p.
3. A READ PSN whose response has arrived counts as acknowledged. It is never
   marked, resent or counted as a hole, and a retransmitted READ request asks for
   the one response of its PSN.
4. A READ request whose first PSN is before EPSN and whose last PSN is at or after
   EPSN is executed in full, and EPSN moves past its last PSN and then past every
   PSN already received.
5. An RTO marks the PSN at UNA even when the SACK bitmap covers it, unless it is a
   READ PSN whose response has arrived.
6. The responder records a sequence-error NAK when it drops an ahead packet,
   whether an ahead READ request or an ahead packet that found no pool block. The
   NAK names the EPSN of the moment it is built, acknowledges nothing, and marks
   its PSN at the requester in every loss mode.
7. Every arrival that moves EPSN past PSNs already received requests an ACK at
   once, an in-order READ request included.
8. In timeout mode the requester ignores SACK bitmaps.
9. A duplicate ACK is an ACK, not a NAK or READ response, whose cumulative PSN
   equals UNA while data is outstanding and no recovery is running.
10. An RTO ends duplicate-ACK recovery and clears the duplicate-ACK count.
    Recovery also ends when UNA reaches the recovery point, whether an ACK or a
    READ response moved it, so that later duplicate ACKs are counted again.
11. Every move of UNA, by an ACK or by a READ response, clears the retry count and
    backoff.
12. A bitmap round ends when its last marked PSN has left or been acknowledged.
    The design ends it by the echo timestamp instead (Loss recovery in the
    specification), which allows fewer retransmissions.
13. An in-order READ request that finds no free response job is dropped without
    moving EPSN or requesting an ACK, and is recovered as a loss. This is the
    model's rule. The design does more, as Receiving in the specification states.
    It drops the request (NOT_READY) with EPSN left where it is, requests an ACK
    and records a sequence NAK, which waits for a freed job or rides on an ACK
    already queued. The requester then resends at once instead of waiting for its
    RTO (``read_jobs_full``).
14. The requester ignores an ACK, NAK or READ response whose PSN is behind UNA by
    at most 2^23. A cumulative PSN, SACK bit, NAK PSN or response PSN beyond next
    PSN is dropped and counted, since a correct peer never sends one. The design
    ignores both kinds and counts neither (Loss recovery in the specification).
15. The network must not hold a packet while its QP advances 2^23 PSNs, or the
    packet can be misclassified.

Pipeline rules:

16. An op reads its entry in the read stage and the QP's pool blocks in the
    read-data stage, with the handles of the entry after forwarding.
17. The op in write-back forwards its entry and blocks into every younger op of
    the same QP in read, read data and modify 1, and no other stage forwards. The
    design does not rely on the RAM returning new data during a write.
18. An op in read data whose QP matches the op in modify 1 waits one cycle. The
    ops behind it hold, and an op is granted only into an empty grant stage.
19. An allocating op takes its handle in modify 1, writes the block as zeros plus
    its own mark, and never uses what it read.
20. A freed handle returns to the free list at the write-back of the freeing op,
    the error transition's included, and an allocation in modify 1 may take it in
    the same cycle.
21. An op never waits two cycles in a row, so every op writes back within eight
    cycles of its grant.

Message count rule:

22. The MSN of an ACK or NAK is the number of SEND and WRITE-with-immediate
    messages whose last PSN EPSN has passed. A message counts when EPSN passes
    its last PSN, whether that packet arrived as the expected one or ahead.

Lifecycle rules:

23. A QP in ERROR writes its FLUSH CQEs and shows drained only once every DMA
    read started for it has returned (WQE fetches, payload reads of granted
    packets and of READ responses, receive WQE reads and page-list line reads),
    its placement writes have had their responses and its granted packets have
    left. ERROR to RESET is refused until then.
24. INIT and RTR may move to RESET with reads in flight. A read of the QP that
    returns after the move to RESET has completed is discarded, and nothing of
    it is cached, used, placed or sent. A page-list line is the exception, since
    it holds no data of a connection and may serve the new one.
25. The move to RESET drops every SEND of the QP that waits for a receive WQE or
    a page-list line, and every completion of the old connection not yet
    written. No CQE of the old connection is written once the command has
    completed.
26. Drained falls again when a send WQE is posted in ERROR, until that WQE has
    been fetched and flushed. This is the model's rule, and the specification
    should say whether the design does the same.
27. An AXI error on a transfer that the move to RESET marked stale raises no
    report.
28. The move to RESET drops every error report of the QP still held at its
    source, the failed check of a send WQE included.
29. A report that reaches a QP in RESET is dropped. A report that reaches a QP
    in ERROR changes neither its state nor its cause.
30. The command to RESET completes only once every report of the QP that had
    left its source by the QP table write has reached the context.
31. When a stale page-list line read fails, the packets of the QP's new
    connection that wait for it do not fail. They start another read, and only
    an error on that one fails them.
