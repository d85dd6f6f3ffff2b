Protocol models
===============

We checked the transport's message rules and the context pipeline with two Murphi
models before the RTL of ``vdl_ctx`` and ``vdl_loss`` was written. The message
model (``model/msg.m``) plays one requester QP against one responder QP over
links that lose, duplicate and reorder packets. The pipeline model
(``model/ctx_pipe.m``) steps the ``vdl_ctx`` read-modify-write pipeline cycle by
cycle, with a bitmap pool shared by two QPs. Both are written for rumur and run by
``make model``, which is not part of CI.

Each model has one constant per design rule that it checks, true in the design.
Setting one to false must give a counterexample, and each counterexample is kept
as a directed test in ``dv/tests/cases/model_counterexamples.rst`` (CE-1 to CE-7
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

What it leaves out
~~~~~~~~~~~~~~~~~~

- More than one QP, RNR and protection NAKs, receive WQEs and CQ overflow.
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

Running the models
------------------

``make model`` runs ``bash model/run.sh``. The script copies each model into
``build/model``, sets its constants, translates it with rumur, compiles the
verifier with ``cc -O2 -mcx16`` and runs it. It prints the states explored and
the wall time of each run, and exits non-zero when a model fails to build or
finds an error. The message model is checked as four runs, one per start choice.
Every run is single-threaded and runs alone, so its time can be held against the
five-minute limit. A failed run leaves its trace in ``build/model/<run>.log``.

``bash model/run.sh variants`` builds each model once per design rule with that
rule switched off, and passes only if every build finds its counterexample.

The figures below are from runs made the way ``make model`` makes them, one at a
time on one thread, on the 8-core build machine while other jobs were running, so
the times vary from run to run. The duplicate-ACK run was made after the last change
to the message model and was not repeated.

.. list-table:: Results of make model
   :header-rows: 1

   * - Model
     - Run
     - States
     - Wall time
     - Result
   * - Message
     - duplicate ACK
     - 2,867,709
     - 291 s
     - pass
   * - Message
     - bitmap
     - 1,285,238
     - 65 s
     - pass
   * - Message
     - timeout
     - 858,887
     - 70 s
     - pass
   * - Message
     - timeout with retry limit
     - 1,054,804
     - 81 s
     - pass
   * - Pipeline
     - with transmit ops
     - 468,280
     - 62 s
     - pass

The pipeline run was made after the cuts above with the steps of ``make
model``, alone on one thread while the load average of the machine was about
16, and took 71 s with its build. Its three variants, built as ``run.sh
variants`` builds them but on one thread and run one at a time, still give
their counterexamples (CE-5 after 91,126 states, CE-6 after 23,260 and CE-7
after 295,752). The message model runs were not repeated.

.. list-table:: Results of run.sh variants
   :header-rows: 1

   * - Switch set to false
     - Run
     - Counterexample
   * - ``ReadMask``
     - timeout
     - CE-1, UNA passes a READ PSN without its response
   * - ``KeepCumulative``
     - duplicate ACK
     - CE-2, liveness fails
   * - ``StraddleFix``
     - timeout
     - CE-3, UNA passes EPSN
   * - ``ProbeUna``
     - duplicate ACK
     - CE-4, liveness fails
   * - ``WaitOneCycle``
     - pipeline
     - CE-5, written entry differs from the reference
   * - ``FreeAfterWriteBack``
     - pipeline
     - CE-6, a free block is named
   * - ``ZeroOnAllocate``
     - pipeline
     - CE-7, written entry differs from the reference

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
