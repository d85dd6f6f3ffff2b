Verification
============

The top-level testbench connects two vidalia-rdma instances, a and b, through a
link model and checks them against a transaction-level reference model of one
endpoint. Everything the tests know about the block comes from the interface
specification (doc/interface.rst): the testbench and the model were written from
it and from the top-level port list, never from the RTL. Where the two disagree,
the specification decides, and the failing case goes into
``dv/tests/failures.md`` with the unit we suspect.

Testbench structure
-------------------

``dv/tb/vdl_tb_top.sv`` holds the two instances with every port brought out under
an ``a_`` or ``b_`` prefix. The core clock is shared, and each instance has its own
``rst_n`` and TAP pins, so either one can be reset alone. The C++ harness drives
the clock and, in every cycle, sets the inputs, evaluates with the clock low,
samples every handshake, and then takes the rising edge. The models then act on
the handshakes that completed at that edge.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Part
     - Function
   * - Host memory (``tb_rtl.cpp``)
     - AXI4 slave per instance over a sparse memory. Each read gets a random
       latency between a per-test minimum and maximum, and due bursts of
       different IDs return in random order (same ID in order). Every ready and
       valid of the slave can be held low at random. RRESP and BRESP errors are
       injected by address range.
   * - Register master and host driver (``tb_host.cpp``)
     - AXI4-Lite accesses, the command interface (staging words, ``CMD``, polling
       ``CMD_STATUS``), CQs, regions with scattered pages and a page list, QP
       setup through RESET, INIT, RTR and RTS, SQ and RQ rings in host memory,
       doorbells, and CQ polling by phase bit. The driver uses the software
       header ``sw/include/vdl_regs.h``.
   * - MAC models (``tb_rtl.cpp``, ``tb_mac.h``)
     - Transmit is paced at 100 Gb/s through ``tready``: each cycle earns 32.55
       bytes of credit, and a frame costs its bytes plus 24 for preamble, FCS and
       gap. Receive hands frames over one beat per cycle at the same rate, with
       ``tuser`` on the last beat of a frame whose FCS the link broke.
   * - Link model (``tb_link.cpp``)
     - Latency, random drop, duplication, reordering up to 32 frames deep,
       corruption (reported by the MAC, or hidden behind a good FCS), pauses,
       and drop rules written by a test. Every setting is per direction and
       seeded.
   * - Frame capture (``tb_pcap.cpp``)
     - Every frame sent by either side goes to ``build/tests/NAME.pcap``. At the
       end of the run tshark decodes the file with IPv4 checksum validation on,
       and every frame must decode as Ethernet, IPv4, UDP and data, with a good
       checksum, matching lengths and no expert or malformed mark. zlib's
       ``crc32`` checks each CRC-32 trailer as the frame leaves.
   * - Scoreboard (``tb_check.cpp``)
     - The invariant checkers below, completions, destination memory and
       goodput.
   * - Reference model (``dv/model``)
     - One endpoint at transaction level: registers and commands, QP state
       machine, segmentation, the window, the three loss modes, the responder's
       PSN classes, placement through regions, ACK coalescing, NAKs, READ
       responses and CQE writes.

Either side of the link can be an RTL instance or the reference model. With the
model on one side it is the live peer of the RTL: it consumes the RTL's frames
from the link, places them, and answers with ACKs, NAKs and READ responses by
the specification's rules, while sending its own requests back. With the model
on both sides the testbench runs without any RTL, which we use to check the
harness itself under drops and reordering.

Every RTL run is built with ``--assert`` and all bound checkers, and starts from
random initial values (``--x-initial unique`` and a seeded random reset), so an
undriven or unreset flop shows up as a seed-dependent failure. Assertions are
switched on after 16 cycles of reset, because the random state before the first
clock edge is not one the hardware can reach (Verilator applies an asynchronous
reset only on an edge of the reset net).

Invariants
----------

These are checked in every run, whatever the test.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Invariant
     - How it is checked
   * - Window
     - For each QP the checker keeps the highest cumulative PSN that an ACK
       actually delivered to the requester, held back to the oldest READ PSN
       whose response has not been delivered. No request may leave with its
       last PSN 128 or more above that value. New PSNs must also be used in
       order, without gaps.
   * - Completions
     - Every posted WQE completes exactly once, on its CQ, in post order per QP,
       with the expected opcode, byte length and immediate. A test that expects
       an error allows one failed status followed only by FLUSH. A CQE found
       with no WQE behind it is an error.
   * - Receive fence
     - When a receive CQE is issued, every placement write issued up to and
       including the last write into its message must have its response.
   * - Memory
     - After the run every destination byte matches the source byte for byte.
       Where the specification leaves a message partly placed (after an error),
       each byte must hold either its old or its new value.
   * - Write protection
     - Every byte the block writes must lie in a CQ ring or in the pages of a
       region the test opened for writing with a matching key and PD.
   * - Host and stream protocol
     - INCR bursts of 64-byte beats, at most 64 beats, never across 4 KB, at most
       64 reads outstanding, AWID 0, WLAST on the last beat only, no WSTRB lane
       below the start address, payload held stable while valid waits for
       ready. On transmit, ``tkeep`` is full except on the last beat. Receive
       ``tready`` stays high from the third cycle after ``rst_n`` rises, and
       every valid and ready output is low while ``rst_n`` is low, from the
       second cycle of reset on.
   * - Frames
     - tshark decodes every header with good checksums, and every CRC-32
       trailer matches. Frames with an inverted trailer are counted apart and
       must match the number the test expects.
   * - Progress
     - A run with WQEs outstanding and no new data frame, ACK progress or
       completion for the test's stall limit (300,000 cycles unless set) is a
       hang. Every test also has an overall cycle limit, and every register
       access and command has its own time-out.

Running the tests
-----------------

``dv/tests/run.sh`` builds the model-only testbench with g++ and the RTL
testbench with Verilator into ``build/tb``, runs every line of
``dv/tests/tests.txt`` in parallel, and prints one line per test followed by
``N passed, N failed``. It exits non-zero on any failure. ``ONLY`` selects tests
by a regular expression on their names. With ``COVERAGE=1`` the RTL is built with
line coverage, which in Verilator also counts every branch, and with the
design's own cover properties (``--coverage-line --coverage-user``), and the merged
data is written to ``build/tests/coverage.dat``. Toggle coverage is left out
because it multiplies the build time of the two-instance model.
Each test leaves its log, capture and cover counts in ``build/tests``.

A test line is a name, a seed and ``--key=value`` arguments. An argument that the
test does not read fails the run, so a misspelt option cannot pass silently.
Tests named in ``dv/tests/known_issues.txt`` still run and are reported as known
issues, with the reason from that file, and do not count as failures.

Tests
-----

Unless a test says otherwise, a and b are RTL, one QP connects them, messages
are a random mix of WRITE and WRITE with immediate with random source and
destination alignment, host read latency is 20 to 200 cycles and the MTU is
4,096 bytes.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it checks
   * - model_basic, model_loss_bitmap, model_loss_dupack, model_loss_timeout,
       model_wrap_faults
     - The reference model at both ends, with drops, reordering, duplicates,
       corruption and pauses, in each loss mode and across the PSN wrap. These
       check the harness, the link model and the model itself.
   * - write_basic, write_both
     - Messages up to 64 KB from a to b, and in both directions at once.
   * - write_sizes
     - 1 byte to 1 MB, with sizes on each side of the 1 KB MTU and of powers of
       two.
   * - write_small
     - 64 messages of at most 300 bytes each way at a 256-byte MTU, mostly
       single-packet messages and ACK traffic.
   * - write_aligned
     - Source and destination aligned to 64 bytes.
   * - mtu_256 to mtu_4096
     - Each MTU, with sizes one below, at and one above one and two MTUs.
   * - pages_2m, pages_mix
     - Regions with 2 MB pages, and a mix of 2 MB and 4 KB pages between source
       and destination.
   * - psn_wrap
     - Initial PSNs just below 2^24 in both directions, so the window is open
       across the wrap.
   * - backpressure_axi
     - Every AXI channel held at random 30 % of the time, read latency up to
       1,000 cycles and write responses up to 600 cycles late, which also
       exercises the receive fence.
   * - backpressure_mac
     - Transmit ``tready`` low at random half of the time on top of pacing.
   * - backpressure_all
     - Both of the above with short latencies and link pauses.
   * - latency_long
     - Host read latency of 800 to 1,000 cycles at a 256-byte MTU, so many
       small reads are outstanding at once.
   * - receive_fence
     - Write responses up to 800 cycles late and some reordering on the link,
       so receive CQEs become due while many writes are still open.
   * - random_init_a, _b, _c
     - Short runs in both directions on three more seeds of the random initial
       state.
   * - read_error
     - SLVERR on 64 bytes of one message's payload read. The packet must leave
       with an inverted CRC-32, b must drop it and place none of it, a's QP must
       move to ERROR with cause AXI_ERROR, set ``IRQ_STATUS`` and complete every
       WQE once (then FLUSH) and show drained. b's QP stays in RTS.
   * - core_reset
     - Traffic in both directions, then a core reset of b alone while a still
       sends. In the first cycle after the reset ends a register read and a
       frame are presented. Registers must read their reset values, INIT_DONE
       must read 0 at first, a must run out of retries and flush, and nothing
       from before the reset may land afterwards. Then both sides are set up
       again on new QPs and a clean second round must complete exactly.
   * - live_peer_a, live_peer_b
     - The reference model as the live peer of instance a, then of instance b
       at a 512-byte MTU, with traffic in both directions.
   * - loss_bitmap, loss_dupack, loss_timeout
     - 1 % drop and 2 % reordering in both directions, in each loss mode, with
       the timer tick shortened so that timeouts come quickly.
   * - link_faults
     - Drops, reordering, duplicates, corruption reported by the MAC, corruption
       behind a good FCS (caught by the block's CRC-32 or IPv4 checks) and
       pauses, all at once.
   * - loss_psn_wrap
     - Drops across the PSN wrap at a 256-byte MTU.
   * - live_peer_loss
     - The reference model as the live peer with drops and reordering.
   * - send_basic
     - SENDs in both directions into posted receive buffers, checked against
       the RECV completions and byte counts.
   * - read_send_basic, read_live_peer
     - A random mix of all four operations, and READs with SENDs answered by the
       reference model.
   * - ce1_* to ce4_*
     - The counterexamples CE-1 to CE-4 of the message model, each replayed
       with link rules that drop, hold or release single packets, and each once
       more with the READ at PSN 2^24 - 1. Every case also runs between two
       reference models (``_model``), which checks the scripts and the model
       against the same rules. The table below lists what each case checks on
       top of the invariants.
   * - goodput
     - Target 1: four 1 MB WRITEs on one QP at a 4 KB MTU, no loss, host read
       latency 1 to 1,000 cycles, 4 KB pages. It prints the goodput line and
       fails below 95 Gb/s.

The counterexample cases use a 1 KB MTU, a retry limit of 1, a 16-cycle tick
and the shortest timeouts the tests allow (RTO_MIN 20 ticks, RTO_INIT 100). The
messages are a READ of 2 KB at PSNs p and p+1 and a 64-byte SEND at p+2, after
a 64-byte WRITE at p-1 in the NAK variant of CE-4.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Case
     - Link script and checks
   * - CE-1
     - The first response for p is dropped. After the response for p+1 has
       arrived, ``QUERY_QP`` must show UNA at p. Exactly one READ request is
       resent, for p alone, at offset 0 and one MTU long.
   * - CE-2
     - Duplicate-ACK threshold 2. The READ request is held until the SEND has
       reached b, and the response for p until the response for p+1 and the ACK
       for p+3 have reached a. UNA must then be p+3 at once, a sends no
       retransmission, and its timeout counter stays at 0.
   * - CE-3
     - In each loss mode. The original READ request and every SEND are held,
       and a resent request for p+1 is dropped, until the resent request for p
       has been executed. b's duplicate counter must count only the extra SEND
       copies, never the straddling request.
   * - CE-4
     - The READ request is held until b has SACKed the SEND, and then every
       ACK for p+3 is dropped until a has resent the SEND at UNA, which it must
       do although the SEND is SACKed. The retry count must be 0 at the end. A
       second run drops nothing.
   * - CE-4, NAK variant
     - The WRITE is held until the READ request and the SEND have reached b,
       and b transmits nothing from the READ request on until the resent WRITE
       and READ request have reached it, so its sequence NAK is built naming
       p+3 in place of the last ACK. a must resend the SEND at UNA.

CE-5 to CE-7 are unit tests of vdl_ctx and are not part of this suite.

Goodput is measured at the sender's transmit port, as the payload of every data
frame sent once, divided by the time from the first beat of the first data frame
to the last beat of the last one. It therefore leaves out the start-up latency
(the first WQE fetch and payload read) and counts every stall after it. At a
4 KB MTU the ceiling is 4,096 / 4,230 x 100 = 96.8 Gb/s.

Cover points
------------

The runner counts the cover points below over the whole suite and names every
one that no test hit. The same names are listed, for the runner, in
``dv/tests/cover_points.txt``.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Cover point
     - Hit when
   * - opcode_write_first, _middle, _last, _last_imm, _only, _only_imm,
       opcode_ack
     - That opcode left a block
   * - frame_minimum, frame_maximum
     - A 110-byte frame and a 4,206-byte frame were sent
   * - window_full
     - A request left with PSN 127 above the delivered cumulative ACK
   * - psn_wrap
     - A new request used PSN 0 after PSN 2^24 - 1
   * - retransmission
     - A request PSN was sent again
   * - ack_with_sack
     - An ACK with SACK bits reached the requester
   * - rx_bad_fcs
     - A frame was delivered with ``tuser`` set
   * - crc_inverted
     - A frame left with an inverted CRC-32 trailer
   * - cq_wrap
     - A CQ ring wrapped and its phase bit flipped
   * - region_4k_pages, region_2m_pages
     - A region of that page size was registered
   * - mtu_256 to mtu_4096
     - A QP ran at that MTU
   * - cqe_status_0, cqe_status_1
     - A CQE with status OK, and one with FLUSH
   * - link_drop, link_reorder, link_duplicate, link_pause
     - The link model did that to a frame
   * - axi_read_out_of_order
     - A read burst returned ahead of an older burst of another ID
   * - axi_reads_outstanding_16
     - 16 or more reads were outstanding at once
   * - axi_read_burst_64, axi_write_burst_64
     - A 64-beat burst
   * - axi_read_ends_at_4k
     - A read burst ended exactly at a 4 KB boundary
   * - axi_write_behind_open_response
     - A write was issued while an earlier placement write had no response
   * - axi_write_unaligned_start, axi_write_partial_last
     - A write burst with byte 0 of its first beat disabled, and one with a
       partial last beat
   * - axi_rresp_error
     - A read beat returned SLVERR
   * - mac_tx_backpressure
     - Transmit ``tready`` was low under a valid beat
   * - frame_first_cycle_after_reset, register_first_cycle_after_reset
     - A frame and a register access were presented in the first cycle after a
       core reset

Coverage
--------

``make coverage`` runs ``dv/coverage.sh`` and is part of ``make ci``. Every unit
testbench is built again with Verilator's line coverage (``COVERAGE=1`` in its
``run.sh``) and run as in ``make test``. The model writes its counts when it is
deleted or when the program ends, through ``dv/unit/cover_write.cpp``, which is
linked only into coverage builds, so the testbenches need no change for it. At
the same time fifteen top-level tests run under the coverage build of the
two-instance testbench. The counts are merged and reported for the files of
``rtl/vdl.f``, per unit and in total. The cover points of
``dv/tests/cover_points.txt`` are counted over the same fifteen tests.

The top-level tests are write_basic, write_small, write_sizes, write_aligned,
mtu_2048, pages_mix, psn_wrap, backpressure_all, latency_long, receive_fence,
read_error, core_reset, link_faults, send_basic and live_peer_b. Between them
they hit all 41 cover points and reach every MTU, page size, link fault, AXI
error and reset of the suite. The loss-mode tests are left out, because the
testbenches of ``vdl_ctx``, ``vdl_loss`` and ``vdl_tmr`` reach those paths. We
did not run the whole suite under coverage. With fifteen tests the top-level
part takes about as long as the unit part that runs beside it.

The test build passes ``-O2`` after the optimization level that Verilator
chooses for its run-once code, and with coverage that code registers about
88,000 coverage points. Compiling it at ``-O2`` had not finished after half an
hour on a loaded machine. The coverage run therefore compiles through a small
launcher that appends ``-O0`` for that code and ``-O1`` for the rest.

The report reads the merged Verilator data itself. A line counts when a line
or branch point spans it, and a branch is one arm of an ``if``, a ``case`` or a
conditional operator, told apart by its line, column and arm. Each counts once,
however many instances and parameter sets of its module there are, and is hit
when any test hit it in any of them. Verilator's lcov output lists every
instance of a point apart, so a branch that only the unit testbench reaches
shows there as missed in the top-level instances. We therefore do not use it.

Exclusions are listed in ``dv/coverage_exclusions.txt``, one per line, as a
file, a line or line range, and the reason. The report prints every exclusion
with the number of lines and branches it removed, and names one that removes
nothing. The two entries are the constant functions in the RAM wrappers that
choose the macro tiling (78 lines and 4 branches). They run only at elaboration, so simulation never
counts them.

A figure below 90 % is printed as a miss and listed in the README's known
issues, and it does not fail the run. The run fails when a unit or the
top-level tests write no coverage data, when the merge fails, and when the
report meets a line it cannot parse, no cover point counts or no shipped RTL
file.

The last run of ``make coverage`` gave these figures, with ``JOBS=3`` on the
eight-core machine while other builds kept it loaded. Every unit testbench
passed, and so did the fifteen top-level tests.

.. list-table::
   :header-rows: 1
   :widths: 30 15 35 20

   * - Figure
     - Target
     - Result
     - Verdict
   * - Lines of ``rtl/vdl.f``
     - 90 %
     - 99.2 % (4,473 of 4,508)
     - met
   * - Branches of ``rtl/vdl.f``
     - 90 %
     - 98.3 % (1,926 of 1,960)
     - met
   * - Cover points
     - 90 %
     - 100 % (41 of 41)
     - met

``vdl_top.v`` and ``vdl_rxo_rdjob.v`` hold no coverage points, because they
contain only instances and continuous assignments. The lowest unit is
``vdl_sq`` (94.9 % of branches, 96.4 % of lines), where 15 of the 18 missed
branches are in the retransmission cursor of ``vdl_sq_retx``: a lookup that
finds its message gone, and the ends of the release, re-read and drop steps.
Next comes ``vdl_sched`` (97.3 %), where a READ response never takes an idle
data slot, and no class deficit reaches its floor nor a class token bucket its
cap. ``make coverage`` writes every
missed branch to ``build/coverage/missed_branches.txt``.

The whole run took 25 min 8 s. The top-level part, which runs beside the unit
testbenches, took 25 min 5 s, of which the fifteen tests took about five minutes
and the coverage build of the two-instance testbench the rest. The unit part
took about 25 minutes, a third of it in the 22 common-library models. A second
run with the same figures, with the unit builds of the first left in place, took
16 min 20 s.

Not covered yet
---------------

The suite covers one QP doing WRITE, WRITE with immediate, SEND and READ,
with and without loss. Several QPs, the scheduler targets (2, 3 and 4), pool
exhaustion, protection failures, CQ overflow, interrupts and the TAP snapshot
are not tested at the top level yet, although the reference model and the
harness already handle protection checks and NAKs. The loss tests check
correctness only, and the retransmission ratio of target 4 is not measured
yet. Failing cases, and the tests that found them, are kept in
``dv/tests/failures.md``.
