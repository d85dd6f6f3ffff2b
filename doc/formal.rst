Formal verification
===================

We prove with SymbiYosys the properties that random simulation is most likely to
miss: that queues keep order and lose or repeat nothing, that the context
pipeline never lets an op see a stale entry, that a pool block or a receive
buffer chunk has exactly one owner, that the DMA returns each client's reads in
order, or by tag, within its quotas, and that the snapshot handshake never hands the TAP
unfinished data. Each proof is a small check module in ``formal/`` that wraps
the RTL, adds a reference model or a tracked token, constrains the inputs with
assumptions, and states every property as an immediate assertion or a clocked
``assert property`` of one expression. The same check module also carries the
concurrent form of each property (``|->``, ``|=>``, ``##N``) in a bound checker,
and a random driver runs it in the simulator.

``make formal`` runs ``formal/run.sh`` and is part of ``make ci``. The script
runs the proofs into ``build/formal``, ``FORMAL_JOBS`` at a time (every core
unless set), and prints one line per proof with its result, engine, depth and
wall time. It then runs the concurrent forms in the simulator on seeds 1, 2 and
3, one line per run, and ends with ``N passed, N failed`` over proofs and runs
together. It exits non-zero if a proof fails, is undecided, runs past its
15-minute limit or cannot start, and if a simulator run fails or raises an
assertion. ``make formal-sim`` runs the simulator part alone.

A proof is run only when what it reads has changed since a recorded pass.
``formal/proofs.tsv`` holds, for each proof, a SHA-256 over its name and task,
every file in its folder of ``formal/``, every file its ``.sby`` file copies in
from ``rtl/`` and the version lines of Yosys, SymbiYosys and Bitwuzla. The
prover gives the same answer on the same inputs, so a proof whose hash matches
its line is reported as a pass with "(inputs as at its recorded pass)" and 0 s,
and every other proof runs as before. A cached pass is valid only for
identical inputs, so one changed byte in any of those files, or another tool
version, runs the proof again. A proof that passes writes its line to
``build/formal/proofs.tsv``, which is copied into ``formal/proofs.tsv`` by hand,
so only a pass that was seen is ever recorded. ``FORMAL_PROVE_ALL=1`` runs
every proof whatever its hash. The simulator runs are never cached. The lines
now in the file come from one ``make formal`` with ``FORMAL_JOBS=1`` on this
design, in which all ten proofs passed. That run took 800 s of processor time
with its simulator runs (1,335 s of wall time on the loaded machine), and a
run with every proof recorded took 23 s.

Tracked tokens
--------------

Most properties follow one token instead of modelling the whole block. The
solver chooses the token, for example any word pushed into a FIFO, any request
of any client, any queue pair, any pool block or any receive buffer chunk. The
check then counts what stands ahead of the token and asserts that it comes out
exactly when that count reaches zero, with its own data. Because the choice is
free, a proof over one token covers every token. For example, a FIFO that
dropped word 5 would fail the check that tracks word 5, since word 6 would be at
the head when nothing stood ahead of word 5.

Where a RAM is too large for the solver, its read data are cut and only the
words that a property needs are kept in the check, written and read as the RAM
wrapper does. Every other read returns any value. The real RAM can only narrow
that down, so a property proved this way also holds for the RAM.

Results
-------

These figures come from one run of ``make formal`` with ``FORMAL_JOBS=2`` on the
eight-core machine while other builds kept it fully loaded, so the wall times
run two to three times the CPU times. The whole run took 12 min 31 s, of which
the 27 simulator runs took under a minute, and ended with 37 passed, 0 failed.
The ``dma_read`` row comes from a later run of that task alone, after the
receive WQE and page-list clients moved to return by tag.

.. list-table::
   :header-rows: 1
   :widths: 18 30 16 18 9 9

   * - Proof
     - Unit and size
     - Engine
     - Result
     - Wall
     - CPU
   * - ``fifo``
     - ``vdl_fifo``, 4 words of 4 bits
     - abc pdr
     - pass, unbounded
     - 8 s
     - 2 s
   * - ``fifo_ram``
     - ``vdl_fifo_ram``, 8 words of 4 bits
     - abc pdr
     - pass, unbounded
     - 335 s
     - 98 s
   * - ``skid``
     - ``vdl_skid``, 4 bits
     - abc pdr
     - pass, unbounded
     - 2 s
     - 0 s
   * - ``ctx_hazard``
     - ``vdl_ctx``, full size
     - smtbmc bitwuzla
     - pass, unbounded (k-induction, 12)
     - 257 s
     - 109 s
   * - ``ctx_pool``
     - ``vdl_ctx``, full size, ops on 4 QPs
     - smtbmc bitwuzla
     - pass, unbounded (k-induction, 12)
     - 121 s
     - 102 s
   * - ``dma_read``
     - ``vdl_dma_rd`` and ``vdl_dma_rob``, 2 ARIDs and 8 beats per client
     - smtbmc bitwuzla
     - pass, depth 12
     - 94 s
     - 62 s
   * - ``dma_write``
     - ``vdl_dma_wr``, full size
     - smtbmc bitwuzla
     - pass, depth 16
     - 38 s
     - 19 s
   * - ``rxp_buf``
     - ``vdl_rxp_buf``, full size (256 chunks)
     - smtbmc bitwuzla
     - pass, depth 11
     - 213 s
     - 100 s
   * - ``obs_snap_steady``
     - ``vdl_obs_tap`` and ``vdl_obs_snap``, core reset at the start only
     - smtbmc bitwuzla
     - pass, depth 45 steps
     - 293 s
     - 128 s
   * - ``obs_snap_resets``
     - ``vdl_obs_tap`` and ``vdl_obs_snap``, core reset at any time
     - smtbmc bitwuzla
     - pass, depth 30 steps
     - 91 s
     - 33 s

The proofs need about 11 minutes of CPU time together and no single one more
than about two, so on the eight cores of a CI run ``make formal`` should be
bounded by its longest proof at about three minutes. That figure is an estimate
from the CPU times, not a measured CI run, so every depth was kept as it was. A
deeper bound is not cheap either, because each step of a bounded proof costs
more than the one before it (the eleventh step of ``rxp_buf`` takes more than
half of its time). The depths in the table are the limit of what the proofs say.

Depth is in clock cycles, except for the two snapshot proofs, which run in
multiclock mode and count formal steps (one ``clk`` edge per step).

FIFOs and the register slice
----------------------------

For ``vdl_fifo`` and ``vdl_fifo_ram`` the check keeps its own occupancy and
follows any pushed word. The properties are:

* the tracked word is at the output, with its data, once every word ahead of it
  has been popped, and it stays inside the FIFO until then,
* ``count`` equals pushes minus pops and never exceeds ``DEPTH``,
* ``in_ready`` is high exactly when the FIFO is not full, from the second cycle
  after reset on,
* ``out_valid`` is never high on an empty FIFO, and a held word reaches the
  output at once in ``vdl_fifo`` and within two cycles in ``vdl_fifo_ram``,
* with ``in_valid`` and ``out_ready`` held high from an empty FIFO, a word
  moves on both sides every cycle.

The ``vdl_skid`` check is the same without ``count``. It also proves that the
slice holds at most two words, that ``in_ready`` is low only while both are
full, and that ``in_ready`` is high in any cycle after one with ``out_ready``
high. All three are proved for every reset sequence, resets in mid-traffic
included. The RAM FIFO at eight words covers the bypass, a RAM that runs empty
and refills, and a full prefetch queue. Larger depths only widen the pointers.

Full throughput is proved only when streaming starts from an empty FIFO.
``vdl_fifo_ram`` can lose one output cycle while it holds two words under
back-to-back traffic, as shown under Findings.

Context pipeline
----------------

``ctx_hazard`` runs on the real ``vdl_ctx`` at full size. Its four update
modules are cut, so every op writes back whatever value the solver picks, and
the proof therefore holds for any update function. The init sweep and the
drain report logic are also cut, so ops start in the first cycle on arbitrary
RAM contents and drain ops come at any time for any QP. The reset is applied
only at the start. For a tracked QP and a tracked pool block we prove that:

* an op in modify 2 sees exactly the entry of the tracked QP as the last older
  op left it, the op in write-back included,
* an op that names the tracked block in modify 2 sees the block as the last
  older write left it,
* two ops on one QP are never in modify 1 and modify 2 together, and an op waits
  in read issue for at most one cycle,
* ops on the tracked QP reach write-back in grant order (each carries its
  client's tag), the check's count of them in flight matches the pipeline, and
  each reaches write-back five or six cycles after its grant.

``ctx_pool`` keeps the real update modules and restricts every client to QPs 0
to 3, whose entries start with no blocks. Only the block fields of those
entries are kept. Every other field, and every pool block, reads as any value.
For a tracked block we prove that the pool hands it out only while no QP owns
it, that only its owner frees it, that no write-back makes any other QP claim
it, and that the free list and every stored entry agree with its owner. Two QPs
never hold one block.

Both proofs close by k-induction at length 12. They leave out the init sweep,
resets after the start, and whether the update functions compute the right
values, which the unit and top-level tests check.

DMA
---

``dma_read`` instantiates ``vdl_dma_rd`` and ``vdl_dma_rob``, connected as in
``vdl_dma``, with two ARIDs per client instead of the unit's 4 to 28. Clients 0
and 1 return in request order with four entries and eight buffer beats each, and
clients 2 and 3 return by tag with two one-beat entries each, so that quotas bind
after a few requests. Requests are 1 to 256 bytes anywhere in the low 4 MB, some
of them across a 4 KB boundary, and within one line for the by-tag clients, which
tag each request with its number. The memory model returns a beat of any ARID
that still has beats due, in any interleaving, with the line number as data, and
it may return errors. We prove that:

* the tracked request of the tracked client comes back once, as that client's
  request of the same number for an in-order client or as the return with its
  tag for a by-tag client, as its own lines in order, with ``first`` and
  ``last`` on the right beats and its own tag,
* an ARID is issued again only after every beat of its previous request has
  arrived, except for the second burst of a split request, which follows the
  first at once,
* no client holds more requests or buffer beats than its entries and quota allow
  (for a by-tag client, its entries plus its four-beat output queue),
* reorder-buffer addresses stay inside the client rings.

At depth 12 each client gets its first requests back. ARID reuse and ring wrap
need more cycles, and only the simulator runs reach them.

``dma_write`` runs on ``vdl_dma_wr`` as it is, with writes of 1 to 4,096 bytes
and write responses only for bursts whose address and last data beat were
taken. We prove that each write's sequence number is the count of writes
accepted before it, and that ``dma_wr_done_seq`` moves by at most one per cycle
and is never ahead of, and at most one behind, the writes whose last response
has been taken. A failed write is the one exception. The fence holds at it while
its error request waits for the context, and moves to the writes answered
meanwhile in the cycle after the context takes the request. The context's ready
is left free, so the proof covers an error request that waits any number of
cycles. Write data and strobes are not checked here.

Receive buffer
--------------

``rxp_buf`` runs on ``vdl_rxp_buf`` at its full 256 chunks with the data path
cut and no reads. The parser side is modelled. Frames run from a first beat to
a last one, a frame asks for 1 to 4 chunks at its first beat, and verdicts come
in frame order once a frame has ended. Only a whole chain is kept, with a beat
count that matches its chunks, and up to four kept handles are freed in any
order. The check models where a tracked chunk is: in the free list at a given
position, in the chain being built, waiting for its verdict, or behind a live
handle. Drops and frees are spliced at the front of the list, dropped chain
first. We prove that a pop takes the tracked chunk exactly when the model puts
it at the front, so it is never handed out twice and every drop or free
returns it once and in place. ``free_count`` always equals 256 minus the chunks
out, a kept handle is never one that is still live, a handle is the first chunk
of its chain, and a free reaches the list two cycles after it is issued. The
bound is 11 cycles, in which a chunk is dropped and reused or kept, freed and
reused.

Snapshot handshake
------------------

The snapshot proofs use sby's multiclock mode with ``vdl_obs_tap`` on ``tck``
and ``vdl_obs_snap`` on ``clk``. ``clk`` toggles every step and ``tck`` holds
each level for two to four steps, so a TAP cycle lasts two to four core cycles.
The hardware ratio is about 15, which gives the core even more time. The
snapshot data are eight free bits, zero extended, because every bit takes the
same path. The context answers an accepted snapshot op one to four cycles later.
The TAP starts in any controller state with no snapshot open and may be reset at
any time. The core reset is released off a rising ``clk`` edge, as its
synchronizer does. The core side also drives a ``ready`` level, low from its
reset until it has seen the request low, and the TAP withdraws an open request
while it sees ``ready`` low. We prove that the request rises only while the
acknowledge is low, that the acknowledge rises only for a request the core has
seen, is high only while ``ready`` is, and falls one cycle after the core sees
the request low, and that while the TAP holds ``done`` and ``held``, which is
when a Capture-DR of SNAP_DATA takes the core data, the data equal the snapshot
that the core acknowledged and do not change. ``obs_snap_steady`` applies the
core reset only at the start, and ``obs_snap_resets`` at any time.

Findings
--------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Proof
     - Case
   * - ``obs_snap_resets``
     - A snapshot finishes and the TAP raises ``done`` with ``held`` high. A core
       reset then cleared the snapshot register in ``vdl_obs_snap`` at once, but
       the TAP sees ``held`` fall only two ``tck`` cycles later, so a Capture-DR
       in those two cycles returned all zeros (step 24). The data register is no
       longer reset, since ``held`` already keeps the TAP from capturing before a
       snapshot exists, and it is written only for an acknowledged op.
   * - ``obs_snap_resets``
     - With the data kept, the solver found the next case (step 23). A request
       that is high through a core reset may already have taken its
       acknowledge, and answering it again after the reset raised an acknowledge
       that the TAP took for the next request, whose request then rose while the
       acknowledge was high. The core side now keeps a ``ready`` level low after
       its reset until it has seen the request low, and the TAP withdraws an
       open request when it sees ``ready`` low and raises it again later.
   * - ``obs_snap_resets``
     - The TAP could see ``ready`` low from a reset that ended before the core
       saw its request, withdraw it, and raise it again while the core still
       acknowledged the withdrawn one (step 16). A withdrawn request now stays
       low for four ``tck`` cycles, which covers the core's synchronizer and
       acknowledge when ``tck`` runs at no more than half the core clock, as it
       does in the proof and on the chip.
   * - ``fifo_ram``
     - With ``in_valid`` and ``out_ready`` high, a word that arrives while a RAM
       read is landing goes to the RAM, not the queue. With two words held the
       output then drops for one cycle (cycle 12 of the solver's trace, after
       pushes from cycle 2 and pops from cycle 6). Throughput recovers at once,
       and no data are lost, so we prove full throughput only from an empty
       FIFO.

Concurrent forms in the simulator
---------------------------------

Each folder in ``formal/`` holds, besides its check module and ``.sby`` file,
a bound checker with the concurrent form of every property, a random driver
and a file list. The drivers keep to the proof's assumptions and go further:
20,000 cycles of random traffic with resets in mid-run for the FIFOs, the slice
and ``vdl_ctx`` (real init sweep, real RAMs, eight QPs set up through modify
QP), long request streams for the DMA, and 300 snapshots at the real clock
ratio with TAP resets. The DMA and receive buffer drivers use the same reduced
and modelled environments as their proofs. Every run passes on seeds 1, 2 and
3. The two snapshot runs were repeated after the handshake changes listed under
Findings.

Not covered
-----------

The whole ``vdl_dma`` (its error arbitration and the real quotas), reads of the
receive buffer, the data and strobes of DMA writes, the context update
functions, the init sweep, the host, transmit, scheduler, loss, timer,
translation and placement units have no proof. The bounded proofs say nothing
beyond their depth, and ``dma_read`` in particular does not reach ARID reuse.
