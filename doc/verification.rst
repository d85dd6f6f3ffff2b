Verification
============

The top-level testbench connects two vidalia-rdma instances, a and b, through a
link model and checks them against a transaction-level reference model of one
endpoint. Everything the tests know about the block comes from the interface
specification (doc/interface.rst). The testbench and the model were written from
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
     - Transmit is paced at 100 Gb/s through ``tready``. Each cycle earns 32.55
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
       responses with a source check per response from 32 READ jobs shared by
       every QP (a QP that holds a job takes another only while more than 8
       are free, a READ request that finds none it may take is NAKed, and
       until a new request is accepted in order, each resent READ request
       accepted in order is NAKed behind it), job-full NAKs held in order of
       refusal until a job is freed, READ responses sent from QP to QP in
       turn, a response held for a QP in RTR checked again when its region is
       rewritten, CQE writes, and per-QP counters of timeouts, duplicates and
       retransmissions by cause.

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
     - Every posted WQE completes exactly once, on its CQ, in post order per QP.
       A CQE with status OK must carry the expected opcode, and a receive CQE
       also the byte length and immediate. A test that expects an error allows
       one failed status followed only by FLUSH, and the opcode and length of
       those CQEs, like the byte length of send CQEs, are compared only by the
       tests that say so. A CQE found with no WQE behind it is an error.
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

``dv/tests/run.sh`` builds the testbenches into ``tb`` under the build folder
(``BUILD``, ``build`` by default), runs every line of ``dv/tests/tests.txt`` in
parallel, and prints one line per test followed by ``N passed, N failed``. It
exits non-zero on any failure. ``ONLY`` selects tests by a regular expression
that must match a whole test name, and an ``ONLY`` that selects no test fails the
run with "no test matches ONLY=...". ``JOBS`` sets the number of parallel
compiles and tests (all cores by default), and ``OUT`` the folder for the logs
(``tests`` under the build folder by default). Each test leaves its log, capture
and cover counts there, and its log ends with its wall time and its processor
time. The paths below are those of the default build folder.

The harness and the reference model are compiled once, in parallel, into
``build/tb/obj``, and the model-only testbench and the RTL testbench link the
same objects. An object is compiled again only when its source or a harness
header has changed. Each testbench is built only when a selected test needs it,
and the model-only tests run while Verilator builds the RTL testbench. With
``COVERAGE=1`` the RTL testbench is built with line coverage, which in Verilator
also counts every branch, and with the design's own cover properties
(``--coverage-line --coverage-user``). Every RTL test then writes its coverage
data, and those of the run are merged into ``coverage.dat`` in the output folder.
Toggle coverage is left out because it multiplies the build time of the
two-instance model.

Tests start longest first, so that the slowest one never starts last. The runner
takes each test's processor time from its log of the last run, or else from
``dv/tests/test_times.txt``, so a clean clone also starts its long runs first.
That file is a copy of ``build/tests/test_times.txt``, which the runner writes
after every run of the whole suite. A test with no recorded time starts ahead of
the rest. The cover point line counts the tests of this run that have RTL on at
least one side, and the same counts go to ``build/tests/cover_hits.txt`` for the
coverage report. A run between two reference models exercises no RTL, so its
counts are left out, and counts left over from earlier runs are never read.

A test line is a name, a seed and ``--key=value`` arguments. An argument that the
test does not read fails the run, so a misspelt option cannot pass silently.
Tests named in ``dv/tests/known_issues.txt`` still run. Each row there holds the
test's name, a pattern in double quotes (an extended regular expression) and the
reason. A listed test that fails is reported as KNOWN, and not counted as a
failure, only when the testbench printed its own ``FAIL`` line, every error it
counted was printed (the log keeps the first 1,000), and every ``ERROR`` line matches
the pattern. Any other failure of a listed test fails the run, and so does a pass,
because the row must then go. The vdl_sq unit runner reads its listed cases from the same file and
applies the same rule to the ``mismatch`` lines of its benches, which print the
first 12. For example, ``share_small_mtu_slow`` is known while its mismatches are the
class share of 38.9 % or the line at 85.5 % busy, and any other mismatch fails it.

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
   * - ce8_*, ce12_*, ce14_*
     - The counterexamples CE-8, CE-12 and CE-14 of the lifecycle and timeout
       models, described in Counterexamples across a QP reset below.
   * - ce16_* to ce20_*
     - The counterexamples CE-16 to CE-20 of the lifecycle model, listed in
       the table of later cases below.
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

CE-5 to CE-7 are unit tests of vdl_ctx and are not part of this suite. The
later cases are replayed by the tests below. Where a test departs from the case
as written, the last column says how.

.. list-table::
   :header-rows: 1
   :widths: 10 40 50

   * - Case
     - Tests
     - Departure from the case
   * - CE-8
     - ``ce8_msn_read_ahead``, ``_bitmap``, ``_wrap``, ``_peer``, ``_model``
     - None. The runs cover the duplicate-ACK, bitmap and timeout modes.
   * - CE-9
     - ``drain_payload_read``, ``_model``
     - ERROR comes 2,000 cycles after the post, and the new work is a
       2,500-byte WRITE and a 700-byte SEND.
   * - CE-10
     - ``drain_rdresp_read``, ``_model``
     - ERROR comes 2,000 cycles after the request reaches a, and b's new work
       is a 1,500-byte READ and a 1,000-byte WRITE.
   * - CE-11
     - ``drain_pgl_read_receive``, ``_model``
     - A 3,000-byte WRITE into a page-list region, held for 20,000 cycles,
       takes the place of the SEND into a receive WQE.
       ``drain_pgl_read_send`` and ``drain_pgl_read`` hold the line reads of
       the send side and of a READ response.
   * - CE-12
     - ``ce12_fetch_new_ring_late_init``, ``_late_rtr`` (first run),
       ``ce12_fetch_new_ring_early_init``, ``_early_rtr`` (second run), and
       their ``_model`` runs
     - The old read is held for 20,000 cycles, and a third WRITE follows once
       it is back. ``reset_sq_fetch_*`` is a further early run with other
       sizes.
   * - CE-13
     - ``reset_rwqe_read``, ``_model``
     - The page-list read of A's region is held as well, b also sends a
       1,200-byte WRITE, and the new ring has a second receive WQE (C).
   * - CE-14
     - ``ce14_send_waiting_at_reset``, ``ce14_send_waiting_pgl``, ``_model``
     - None.
   * - CE-15
     - ``reset_recv_cqe``, ``_model``
     - b sends an 800-byte SEND on the new connection to show that the new
       receive WQE completes.
   * - CE-16
     - ``ce16_error_in_init_sq``, ``_rwqe``, ``_pgl_recv``, ``_place``, and
       their ``_model`` runs
     - The QP of the SQ run reaches INIT through RTR and a move to RESET,
       because the driver's set-up goes on to RTR. The place run holds the
       response of the SEND's first placement write. QUERY_QP is read every 20
       cycles for 2,000 cycles after the error. The ``reset_axierr_*`` runs
       answer the same transfers in RESET (``_late``), in RTS (``_setup``) and
       while RESET to INIT is BUSY (``_in_init_*``).
   * - CE-17
     - ``reset_prot_init_20``, ``_62``, ``_80``, ``reset_prot_rtr_20``,
       ``_62``, ``_80``, ``reset_prot_quick_init``, ``_quick_rtr`` and
       ``ce17_slverr_init_later_62``, with their ``_model`` runs
     - The move is swept from 4 cycles before to 40 cycles after the host
       read latency has passed from the doorbell's write response, which
       brackets the ring read's return. The ``reset_prot`` runs take the bad
       key cycle by cycle and set the QP up again at once (quick) or 300
       cycles after the move. ``ce17_slverr_init_later_62`` takes the SLVERR
       in steps of 5 cycles from INIT only, sets the QP up 1,000 cycles after
       the move, and reads every QP 20,000 cycles after the last command in
       place of 60,000. A QP whose report reached it before the move fails
       first, and then the move must wait for its flush.
   * - CE-18
     - ``ce18_slverr_rtr_80``, ``_model``; also the ``reset_prot`` runs,
       which watch RESET for 300 cycles
     - Only the SLVERR from RTR at an 80-cycle latency watches RESET for
       2,000 cycles, with the move swept in steps of 4 cycles. QUERY_QP is
       read every 20 cycles once the move has returned, because no command can
       be written while MODIFY_QP is BUSY.
   * - CE-19
     - ``ce19_key_init_62``, ``_model``; also ``reset_prot_quick_init`` and
       ``_quick_rtr``, which go on to RTR at once
     - Only the bad key from INIT at a 62-cycle latency stays in INIT for
       2,000 cycles, with the move swept in steps of 4 cycles. The first
       QUERY_QP follows the completion of INIT by the few cycles a register
       read takes.
   * - CE-20
     - ``ce20_stale_line_error``, ``_other_qp``, ``_own_region``,
       ``ce20_line_error_control``, ``_control_other_qp``,
       ``_control_own_region``, and their ``_model`` runs
     - The new SEND reaches a about 6,500 cycles before the held read is
       answered, and the test also checks that the line is read again. In
       ``_other_qp`` a SEND of a second QP into the same region waits for the
       line as well. In ``_own_region`` the second QP's region only shares
       the page list, and on the present RTL its SEND reads the line for
       itself and is placed at once, so it is no waiter and must simply
       complete. The controls make no move, so every waiter must fail with
       AXI_ERROR. The ``_model`` runs of the controls cannot run, because the
       reference model fails no host transfer (known issue M4).

Goodput is measured at the sender's transmit port, as the payload of every data
frame sent once, divided by the time from the first beat of the first data frame
to the last beat of the last one. It therefore leaves out the start-up latency
(the first WQE fetch and payload read) and counts every stall after it. At a
4 KB MTU the ceiling is 4,096 / 4,230 x 100 = 96.8 Gb/s.

Many QPs, class shares and isolation
------------------------------------

The tests in ``dv/tb/tb_tests_qps.cpp`` set up 1 to 1,024 QP pairs through the
registers. QPN i at a talks to QPN 1023 - i at b, and the QPs of the classes
interleave, so QPN order says nothing about the class. Setup writes only the
staging words whose value changes between commands, which brings a QP up in
about 80 cycles. Every QP keeps a fixed number of WQEs posted (``--depth``, 4
by default), refilled every 64 cycles, so each one stays backlogged. SQ and RQ
rings hold 256 WQEs, so they do not wrap in a target run (``qps_ring_wrap``
covers the wrap). The messages of one direction use one source region and one
destination region. Each QP reads its own 16 KB slice of the source in order
and writes its own 32 KB chunks of the destination, so its transfers are
sequential in memory as a real stream's are, and no two messages overlap. The
invariant checkers (window, completions in post order, receive fence, write
protection, memory) run on every QP as in the single-QP tests.

Class shares are measured on a's transmit port. Every frame except ACK and NAK
is charged its wire length (frame plus 24 bytes of preamble, FCS and gap) to
its QP and class, and the class is also checked against the frame's DSCP. The
measured window starts a warm-up of 20,000 cycles after the first data frame,
so that every QP has its first WQEs fetched, and lasts 200,000 cycles. Each
class's share is its bytes over all bytes in the window. Jain's index of a class
is taken over the bytes of its QPs, (sum x)^2 / (n sum x^2). A target run prints
one ``TARGET`` line per class with the figure and the bound next to it.

The pacer rate of ``SET_PACER`` is read as cycles per 64 wire bytes, the same
bytes the scheduler charges, and a paced QP's rate is its wire bytes in the
window over the window's length.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it checks
   * - qps_small
     - 16 QPs in four classes, WRITE and WRITE with immediate, 20,000 cycles.
       The shares are printed but not bound. This checks the many-QP harness on
       a short run.
   * - qps_target2
     - Target 2: 256 QPs in four minimum classes of 40, 30, 20 and 10 % (shares
       102, 77, 51 and 26 of 256), 1 KB WRITEs at a 1 KB MTU, host read latency
       1 to 1,000 cycles (the bound the target runs allow). Each class within 2
       points of its share and Jain's index at least 0.98 in each class. No
       frame may be dropped for lack of a pool block or receive buffer, read
       from b's per-class drop counters.
   * - qps_target2_short, qps_target3_short
     - qps_target2 and qps_target3 with host read latency of 20 to 200 cycles,
       which tells the effect of long read latency apart from the scheduler's.
   * - qps_target2_mixed
     - As qps_target2_short with WRITE and WRITE with immediate of 64 to 6,000
       bytes, so QPs of one class send packets of different lengths.
   * - qps_target2_reads
     - As qps_target2_short, but class 3 carries READs. b's QPs request and
       a's answer, so a's class 3 bytes are READ responses (DR-9).
   * - qps_target2_reverse
     - As qps_target2_short with every QP also sending WRITEs from b to a, so
       a's port carries ACKs for the reverse traffic between its data (DR-11).
   * - qps_target3
     - Target 3: the mix of qps_target2 with 5 % random drop of class 0's data
       frames, and class 0's first QP never receiving an ACK or NAK. Class 0 has
       a pool reservation of 1 and a limit of 2 blocks per bank, the others 16
       and 32. The default RTO_MIN of 50 ticks (19,200 cycles) is longer than
       the gap between two packets of one class 0 QP (about 5,700 cycles), so a
       loss leaves ahead packets at b, which need pool blocks until the hole is
       repaired. RTO_INIT is 100 ticks, so a QP whose first packets are lost
       before it has an RTT sample still recovers within the run (an ahead
       packet dropped for lack of a block is not SACKed, so only the RTO
       resends it). Classes 1 to 3 must keep the target 2
       bounds and see no POOL or BUFFER_FULL drop at b. b's pool high-water
       counter for class 0 is read every 4,096 cycles and must never pass 4
       blocks. Because the counter only rises, a read also catches a peak
       between two reads. The silent QP is moved to ERROR at the end of the
       window and its WQEs must complete once.
   * - qps_kinds
     - An exact class (20 %, capped by ``CLASS_RATE`` at 6,667 bytes per 1,024
       cycles, 16 QPs), a minimum class whose 16 QPs are each paced at 1/64 of
       the line (``SET_PACER`` rate 32,212, burst 2,048), and a best-effort
       class of 32 QPs. Expected shares are 20, 25 and 55 %, each within 2
       points, and every paced QP within 2 % of its set rate.
   * - qps_pool_exhaustion
     - Three classes at a 256-byte MTU, each QP sending one 10-packet WRITE
       whose first PSN is held back on the link, so b must keep a block in each
       bank for it. First PSNs sit 8 below a block boundary, so the packets
       behind cover both banks. The hog class (128 QPs, no reservation) is
       refused blocks (POOL drops counted), then the reserved class (8 QPs, 8
       blocks reserved per bank) must get its blocks in both banks without a
       drop. The held PSNs are then let through and everything completes. A
       block whose range still holds a QP's EPSN stays with that QP, so b's QPs
       of the first two classes are then moved to ERROR, which returns the rest.
       A third class of 120 QPs then asks for all 240 unreserved blocks, and a
       single POOL drop means a block did not come back.
   * - qps_many_acks
     - 1,024 QPs, one 512-byte WRITE each. b sends nothing until every request
       has reached it, so all 1,024 ACKs are owed at once. Every 97th WRITE
       carries a wrong key, and its NAK (remote access) must reach a, whose QP
       must end in ERROR with REMOTE_ACCESS. Every other QP must end in RTS, so
       none may have run into its retry limit (DR-14).
   * - qps_drr_1024
     - Deficit round robin within a class at full size, with 1,024 QPs in one
       minimum class alone on the line, their MTUs 256, 512, 1,024, 2,048 and
       4,096 bytes in turn by QPN, each keeping two 4 KB WRITEs posted, on
       2 MB pages so that translation at b does not enter the figure. Over
       540,000 cycles Jain's index over the QPs' wire bytes must be at least
       0.98, and every QP must lie within two quanta (8,460 bytes) of the class
       average, as Scheduler states for QPs that stay backlogged.
   * - qps_drr_reads
     - The same mix on 256 QPs over 135,000 cycles, with 12 QPs spread over the
       MTUs carrying READs instead (b requests, a answers), so that READ
       responses take the reserved slot and the data turn beside WRITE data of
       the same class. The same two bounds hold over READ and WRITE QPs alike.

The target 2 and 3 runs print b's BUFFER_FULL drops and its translation miss rate
over the whole run, from ``XLATE_HITS`` and ``XLATE_MISSES`` read after the drain.

The two deficit round robin runs are sized by rounds of their class. Every QP
earns 4,230 bytes per round, so with 1,024 QPs a round is 4,331,520 wire bytes,
or 133,065 cycles at the line rate. A window that ends inside a round leaves
some QPs one quantum ahead of the rest, and at worst half of them, which limits
Jain's index of a perfect scheduler over r rounds to 1 / (1 + 1 / (4 r^2)). That
is 0.98 at 3.5 rounds and 0.985 at four, so the window is four rounds, 540,000
cycles for 1,024 QPs and 135,000 for 256. A shorter window would measure its own
phase rather than the scheduler. The READ run uses 256 QPs because the
responder's 32 READ jobs, and not the QP count, limit how many READ QPs can stay
backlogged. A QP that holds a job takes a second only while more than 8 are
free, so 12 READ QPs with two READs each use at most 24 jobs and never wait for
one. A READ QP that waited for a job would not be backlogged, and the bound
would not apply to it.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Run
     - Result on the present RTL
   * - qps_drr_1024 (seed 511)
     - Passes, with Jain's index and the worst QP (MTU 4,096) as in the README
       (Measured results). The class average is 17,157 bytes, the mean bytes
       per MTU group lie between 16,692 (MTU 4,096) and 17,388 (MTU 512), a's
       port is 99.9 % busy, and b drops nothing for want of a receive buffer.
       328 s of processor time, of which setting up 1,024 QP pairs takes the
       first 165,000 cycles and the drain after the window 285,000.
   * - qps_drr_reads (seed 512)
     - Passes, with Jain's index and the worst QP (a WRITE QP at MTU 2,048) as
       in the README. The class average is 17,003 bytes, the READ QPs' means lie
       between 16,796 and 17,456 bytes, and a's port is 99.1 % busy. 88 s of
       processor time.

Protection, errors, counters and the TAP
----------------------------------------

These tests live in ``dv/tb/tb_tests_prot.cpp``. Most of them run two QP pairs
between the instances (QPs 5 and 9, 6 and 10). One pair is the victim of the
fault, and the other carries traffic in both directions and must finish exactly,
in RTS, so a fault is shown to stay with its own QP. The harness's write check
sees every host write, so a byte that lands outside a region whose key, PD and
rights match fails the run even when the test does not look at that address.

The protection tests post three good WRITEs, wait for their completions, and then
post one bad WRITE of a few packets into a region of its own on b, followed by
more good messages. The region is built by the test with 4 KB pages, 2 MB pages
or as a contiguous range. For a receive-side fault, b must send a remote access
NAK, both QPs must move to ERROR with cause REMOTE_ACCESS, and none of the later
messages may land. For a local fault, a's QP moves to ERROR with cause
LOCAL_PROTECTION, no frame of the bad WQE leaves, and b's QP stays in RTS. As
in the reference model, the bad WQE and every later one complete with FLUSH and
their own opcode and length, and the cause shows in ``QUERY_QP``.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - What it checks
   * - prot_key_4k, prot_pd_2m, prot_rights_contiguous, prot_invalid_4k
     - A remote key with the right index and wrong upper bits, a region of
       another PD, a region without remote write, and an invalid region.
   * - prot_below_2m, prot_above_contiguous, prot_cross_4k, prot_cross_2m
     - A WRITE that starts below the VA base, one that starts at the end, and
       one that runs past the end (at a 1 KB MTU its first packets are inside
       and may land).
   * - prot_local_key, prot_local_bounds
     - A send WQE with a wrong local key, and one whose local range runs past
       the end of its region.
   * - prot_duplicate_invalid
     - A WRITE completes, its region is invalidated, and the same frame is
       replayed into b. b must count a duplicate and a DUPLICATE drop, send an
       ACK, stay in RTS and keep the placed bytes (design review DR-18).
   * - prot_region_rewrite, prot_region_rewrite_same_key
     - b's 1 MB region takes 64 WRITEs of 16 KB, one per page. Once half have
       completed, the region is rewritten with new pages, and one of its old
       pages is handed to another region. No byte may land in an old page once
       the WRITE_REGION command has completed (design review R-1). With a fresh
       key the later WRITEs fail and both QPs go to ERROR. With the same key
       they land in the new pages and every WRITE completes.
   * - prot_page_list_error
     - The page list of b's target region answers SLVERR. b's own QP must move
       to ERROR with AXI_ERROR and ``ERR_QP`` must name it. QP 0 stays in RESET
       and the other pair is untouched.
   * - send_blocking_other_qp
     - b posts QP 10's receive WQEs and rings its doorbell, and 5,000 cycles
       later posts QP 9's, whose RQ ring reads 20,000 cycles late. a then sends
       one SEND to QP 9 and eight to QP 10. All of QP 10's must complete before
       QP 9's.
   * - qperr_command_responder, qperr_command_requester, qperr_remote_nak
     - Host read latency of 600 to 1,000 cycles, so payload reads are
       outstanding, and reordering on the link, so the responder usually holds
       pool blocks (the test does not confirm it at the error). Once a quarter
       of the victim's WQEs have completed, one side's QP is sent to ERROR by
       MODIFY_QP, or a WRITE with a wrong key is posted. No placement write of
       that QP, into its destination or its READ sink, may be requested after
       the error was visible (the command completed, or ``QUERY_QP`` showed
       ERROR). The harness records the AW handshake of every burst, and a beat
       is judged by its burst's AW cycle, because a burst requested before the
       move may still land after it. WQEs posted after the error must flush with their own
       opcode and length. Both sides must drain, their snapshots must show no
       pool block held, and the pair goes back to RESET and RTS on the same
       QPNs and carries a clean second round.
   * - modify_qp_states
     - Every MODIFY_QP group, each value out of range and each target state, on
       a fresh QP in each of the five states, on the RTL and on a standalone
       reference model. Status, result words and a following ``QUERY_QP`` must
       agree. Then, under 1 % drop in both directions, the loss group is
       changed in RTS every 6,000 cycles (accepted) and the MTU (refused with
       BAD_FIELD), and every byte must still arrive.
   * - counters_compare
     - Two pairs in classes 0 and 1 under 1 % drop, one after the other. ACKs
       sent, retransmissions (events 2 to 5 together) and packets and bytes sent
       and received per class, and ACKs and NAKs per selected QP, must equal what
       crossed the ports. Slot 40 of a counts QP 40 from reset, and slot 5 of b
       is moved to QP 50 while QP 50 is idle and must count it from then on.
       Then frames spoiled for each drop reason a test can cause (QP_STATE by a
       QP in RESET) are sent into b to QP 50. Each reason's count must match,
       with every drop before the QPN lookup in the class of QP 0 and in slot 0,
       and the OUTSIDE drops in QP 50's class. Old frames marked CE must show in
       the ECN count of their class only.
   * - tap_snapshot_openocd
     - OpenOCD, through the harness's remote_bitbang server, reads the IDCODE
       and shifts out snapshots of a QP under traffic and of a quiet QP, on each
       instance in turn. The quiet QP must match field by field what its
       settings and its completed flows give (PSNs, message numbers, echo
       timestamp, clear masks, no block held). The busy QP must match its
       settings, and its next PSN, UNA and EPSN must lie between what the ports
       showed at the request and at the capture, which the server finds by
       following the TAP state on the pins (2,000 cycles are allowed for the
       block's own latency).
   * - tap_reset_trst, tap_reset_tms
     - A snapshot request followed by ``trst_n`` low or five TMS-high clocks,
       three times under traffic. The first DR scan after the reset must read the
       IDCODE, a new snapshot must complete, and the traffic must finish
       exactly.
   * - core_reset_tap_write, core_reset_tap_doorbell, core_reset_tap_shift
     - b's core is reset with a snapshot requested and SNAP_DATA selected. In
       the first cycle after the reset a register write (TICK), a doorbell or a
       TAP scan is presented. A capture during the init sweep must return the
       not-ready pattern, the write must stick, the doorbell's response must
       wait for the sweep, and a later snapshot must show the QP in RESET. A
       new pair then carries a clean round.

Every test also checks, in every cycle of a core reset, that no AXI, AXI-Lite or
stream valid or ready output of the instance is high, ``bready`` and
``rready`` of the host port and the AXI-Lite responses included.

The top-level tests do not check the pool's free block count, which no register
shows (only a QP's own blocks show, in its snapshot). Pool high-water is bound
only from above, in ``qps_target3``, and what it measures is checked in the
``vdl_ctx`` and ``vdl_obs`` unit testbenches. ``counter_bounds`` holds the packet and
byte counters of one QP pair within bounds. Timeouts are compared in the
counterexample tests and ``retry_live_acks_*``, and duplicates in the
counterexample tests and ``prot_duplicate_invalid``.

READ and loss recovery
----------------------

These tests live in ``dv/tb/tb_tests_readloss.cpp``. Each one runs first with the
reference model at both ends (the same name with ``_model``), so that a failure
between the instances points at the RTL and not at the script. Unless a line
says otherwise they use a 1 KB MTU, a 16-cycle tick, RTO_MIN of 20 ticks and
RTO_INIT of 100 ticks, so that timeouts come within a few thousand cycles.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it checks
   * - read_loss_first, _middle, _last, _two (each in _bitmap, _dupack,
       _timeout), read_loss_wrap
     - A READ of 9,000 bytes (nine responses) followed by a WRITE. The link
       drops the first copy of response 0, 4 or 8, or of responses 2 and 6.
       Every READ request a sends is checked against the message. Its offset
       is the response index times the MTU, its read address is the source plus
       that offset, its length ends on an MTU step or at the end of the message,
       and its sink address and key are the message's own. A request that asks
       again may only name responses that had not reached a 256 cycles before
       it left. Every lost response must be asked for again and resent at its
       own offset, and the sink must match byte for byte. The wrap case reads
       40,000 bytes in three requests from PSN 2^24 - 8 and loses responses 0,
       17 and 39.
   * - read_mix_bitmap, _dupack, _timeout
     - All four operations in both directions with drops, duplicates,
       reordering, corruption and pauses, 2 MB pages and initial PSNs just
       below 2^24.
   * - read_window
     - READs of 300,000 bytes at 1 % drop. The window invariant holds READ
       requests to the oldest READ PSN still awaiting its response.
   * - read_bad_rkey, read_bad_lkey
     - Two QPs on the same instances. On QP 5, a READ with a remote key that
       differs from the region's in its upper bits, or with such a local key,
       followed by a WRITE. With a bad remote key b must send one remote access
       NAK for the READ's PSN, and both ends of QP 5 end in ERROR, a with cause
       REMOTE_ACCESS. With a bad local key b sends no NAK, a ends in ERROR with
       LOCAL_PROTECTION and b stays in RTS. The sink keeps its old bytes, both
       WQEs complete once in order, and QP 6 carries a full mix of traffic to
       the end and stays in RTS.
   * - read_late_copy_after, _resend, _open, _behind
     - a READs 4,000 bytes (four responses) from b, followed by a WRITE, a READ
       and a SEND. In _after the link keeps a copy of responses 0 and 3. In
       _resend it holds b's whole first answer until a's RTO has resent the
       request and b's second answer has completed the READ. Once the READ's CQE
       is in, software writes a new pattern into the sink, and only then are the
       copies let in. The sink must keep the new pattern, no host write may touch
       it, a must count one DUPLICATE drop per copy, both QPs stay in RTS and the
       later messages are exact. In _open the link loses response 2 and lets in
       copies of responses 0 and 3 while the READ waits for it. The copy of
       response 0 is behind UNA and must be dropped (DUPLICATE) without a write.
       The test prints what happens to the copy of response 3, and the sink must
       match the source at the end. Before the fix of case D1 every copy was
       placed. Now no beat is written into the rewritten sink, and the RTL
       places the copy of response 3 again, as Receiving allows, where the
       model drops it.
       In _behind the MTU is 256, so the READ has 16 responses, and the link
       delivers a copy of each right behind it. Every copy must be dropped
       (DUPLICATE) and the sink must match the source. The copy can enter
       placement before the result of its first copy's report is back, and
       the ``vdl_rxo`` unit case ``read_copies`` checks the same with the
       results held 1 to 16 cycles, so that the copy must wait for it.
   * - read_goodput
     - Two 1 MB READs at a 4 KB MTU with the host settings of the goodput
       test. The goodput of the READ responses is printed beside the WRITE
       figure. There is no stated target for it.
   * - loss_target_bitmap, _dupack, _timeout
     - Target 4: 10,240 data packets at a 256-byte MTU in 40 WRITEs of 64 KB, with
       1 % of the data packets and 1 % of the ACKs dropped at random by the test
       itself. A loss is drawn for each PSN and copy (for an ACK, its
       cumulative PSN and the count of ACKs that carried it), so a change of
       timing in the design does not move a loss to another packet. The tick is
       128 cycles, so RTO_MIN (20 ticks) stays above two round trips and a
       timeout round costs little simulation time. The ratio is retransmitted
       data packets over dropped data packets, and the goodput runs from the
       first data beat to the last completion. The bitmap line is printed as
       ``TARGET 4`` and fails above 1.05. The other two modes print the same
       figures. Each line also gives how many of the drops fell on resends,
       since in duplicate-ACK mode each of those costs an RTO. Each run fails
       with fewer than 10,000 data packets (``--packets_min``). The small MTU
       keeps the run near 125,000 cycles in bitmap mode.
   * - tail_drop_bitmap, _dupack, _timeout
     - The first copy of the last packet of the last message is lost. The QP
       must recover with a retry count of 0 at the end.
   * - ack_mid_goback_timeout, _bitmap
     - One 200,000-byte WRITE with every ACK held, so that the RTO goes back
       over the full window. Once 16 resends have left, the held ACK nearest to
       the middle of the window is delivered, with no other ACK or NAK ahead
       of it. At most three resends of a PSN it covers may start on a's
       transmit port later than 23 cycles after the ACK's last beat reached a,
       the bound of Loss recovery in the specification. The test also prints
       how many covered resends ended after that last beat.
   * - retry_exceeded
     - b never answers QP 5. PSN p must leave once and then once per retry,
       each wait twice the one before (within a tick and 300 cycles), and QP 5
       must end in ERROR with RETRY_EXCEEDED after every WQE completed once in
       order. A resend can wait in the transmit queue behind other QPs'
       frames, which moves it on the wire by that wait. QP 6 is therefore held
       back until the second resend of p and then carries its traffic while
       QP 5 backs off, and it must finish in RTS. Every resend that a gap is
       measured at must come at least 1,000 cycles after any frame of another
       QP, or the run fails as too busy to measure.
   * - retry_live_acks_dupack, _bitmap, _timeout
     - The retry limit while ACKs keep arriving, with retry limits of 2, 3 and
       4. Two 4 KB WRITEs on QP 5 (PSNs p to p+7), and the link drops every
       copy of p. Every 1,000 cycles, less than one RTO, the first copy of p+1
       is replayed into b, which answers at once with an ACK that repeats p and
       SACKs the rest. Such ACKs must neither clear the retry count or backoff
       nor restart the RTO timer, so QP 5 must show ERROR with RETRY_EXCEEDED
       (in ``IRQ_STATUS``, ``ERR_QP`` and ``QUERY_QP``) between the sum of the
       doubling timeouts from the first send of p and that sum plus a tick per
       expiry, within 1,000 cycles. a must count a retransmission by RTO per
       resent PSN: p alone at each expiry that resends in the duplicate-ACK and
       bitmap modes, where the rest is SACKed, and all eight PSNs in timeout
       mode, which the wire must show as well. In the first two modes at least
       one resend must come from the ACKs (duplicate ACK or bitmap round). b
       stays in RTS and sends no NAK.
   * - window_edge
     - A WRITE of 256 PSNs at MTU 256 from p = 2^24 - 64, with every ACK and
       NAK from b held on the link. a must send exactly the 128 new PSNs p to
       p+127 across the wrap and then stop for 4,000 cycles. The held ACK whose
       cumulative PSN is nearest p+40 is then let through alone, and a must send
       exactly the new PSNs up to that PSN plus 127. The window invariant checks
       only the upper edge, so this test also fails a window that is too small.
   * - mac_pause
     - 64 WRITEs of up to 60 KB each way on one QP pair, and a's transmit MAC
       takes nothing for 20,000 cycles three times, 2,000 cycles apart, which
       is several RTOs of b. ACKs have a slot of their own, so a's receive path
       must go on while its transmit waits. At the end of each pause a's EPSN
       must be past every in-order packet of b that reached a 2,000 cycles or
       more before, a must drop nothing of the QP for a full receive buffer,
       and at least one pause must have had such packets. b must count RTO
       expiries, and every message completes exactly in RTS.
   * - rnr_recover, rnr_exceeded
     - A 512-byte SEND with no receive WQE at b. Every copy that reaches b must
       get its own RNR NAK, and no resend may leave before the RNR delay from
       the NAK has passed. In the first test a receive WQE is posted after two
       NAKs and the SEND completes. In the second none is posted, and a must end
       in ERROR with RNR_EXCEEDED after the limit of 3 and one more NAK.
   * - ack_by_count, ack_by_time
     - WRITEs at a 256-byte MTU. The testbench tracks b's expected PSN and fails
       an ACK that covers fewer in-order packets than the count, before the
       coalescing time, with no ACK_REQ, ahead or duplicate packet to ask for
       it. A packet with ACK_REQ asks for an ACK until one passes its PSN,
       because an ACK built just before it arrived may leave after it without
       covering it. The test also fails any in-order packet left without an
       ACK for the coalescing time plus one tick and 128 cycles, the
       allowance for the receive path and the ACK slot. In ack_by_time, a's
       transmit is let through 12 cycles in every 120, so ACKs must come on the
       timer.
   * - loss_mode_change
     - Traffic both ways at 2 % drop while the loss mode of both QPs moves
       through all three modes every 3,000 cycles.
   * - bitmap_round
     - Bitmap mode at 3 % drop and 5 % reordering, with RTO_MIN at 200 ticks.
       A PSN resent a second time must be at least the shortest round trip seen
       on the wire after its previous resend, unless no ACK reached a for
       RTO_MIN, when the RTO may resend it.
   * - bitmap_round_heavy
     - The same at 6 % drop, so that some resends are lost again and the rule
       is checked on second resends (cover point ``bitmap_second_resend``).
   * - long_loss_bitmap, _dupack, _timeout
     - Rounds of WRITEs of 4 to 60 KB both ways at 2 % drop until at least
       200,000 cycles have passed, with a retry limit of 3 (review case
       DR-17). After every round UNA must have moved and the retry count must
       be back at 0, both QPs stay in RTS, and over the run each side must
       count more RTO expiries than the retry limit. A retry count that
       progress does not clear would move the QP to ERROR at the fourth
       timeout. The SQ has 4,096 entries and there are no receive
       completions, so no ring wraps. Between the instances the runs had 12,
       12 and 11 rounds and 13 to 32 timeouts a side, and took about 105 s
       of processor time each on the loaded machine. They ran 2,000,000 cycles before (about 650 s
       each), which showed the same and took a third of the suite.
   * - sq_wrap
     - 40 short messages each way on a 16-entry SQ and RQ, so that the rings
       wrap and the CQE index must follow them.

Every test above passes between the models and between the instances. In
``retry_live_acks_dupack``, ``_bitmap`` and ``_timeout`` QP 5 reaches ERROR 11,233,
23,924 and 49,727 cycles after the first send of p, against schedules of 11,200 to
11,248, 24,000 to 24,064 and 49,600 to 49,680 cycles, which the test allows 1,000
cycles either way, since the RTO starts at the transmit op and the frames are
seen later on the wire. In timeout mode every RTO resends all eight PSNs, so a counts 32
retransmissions by RTO, as the model does. It counted 4, one per expiry, until the
fix of case M1. Each run counts n + 1 timeouts for its retry limit of n (3, 4 and
5), the expiry that moves the QP to ERROR included, as Counters states since case
M2 was decided, and the tests check that count.

``window_edge`` passes. ``mac_pause`` passes, with in-order data of b checked at
the end of all three pauses and 6 RTO expiries at b. These runs took 5 to 23 s
of processor time each.

``read_goodput`` takes its figure on b's transmit port, as the payload of every
READ response after the first over the time from the first response to the last.
The figures of ``read_goodput`` and ``goodput`` are in the README (Measured
results).

READ errors, region rewrites and retransmission causes
------------------------------------------------------

These tests live in ``dv/tb/tb_tests_more.cpp``. They were written from the
specification for error and recovery paths that no earlier test reached. As in the READ and loss tests, each runs first with the reference
model at both ends, and then between the instances, with a 1 KB MTU and a
16-cycle tick.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - What it checks
   * - read_source_past_end, read_source_rewrite
     - QP 5 of a posts a WRITE, a READ whose source at b fails its check, a
       WRITE and a short READ. In the first test the READ of 12 KB runs 3 KB
       past the end of b's region. In the second, b's QP is paced at 16 cycles
       per 64 bytes and the READ of 60 KB has its source region moved to new
       pages under a fresh key once two responses have reached a. b must send a
       remote access NAK and move its QP to ERROR. A READ that runs past the
       region is NAKed at its own PSN and b sends none of its responses. A
       rewritten source is NAKed at the first response b did not send, so with
       responses up to PSN p sent the NAK names p + 1. a's QP must end in ERROR with
       cause REMOTE_ACCESS and every WQE still outstanding at the NAK must
       complete with FLUSH. QPs 6 and 10 carry traffic both ways at the same
       time and must finish exactly, in RTS.
   * - read_response_run_bitmap, _dupack, _timeout,
       read_response_run_cross_bitmap, _dupack, _timeout
     - A READ of 12 responses and a WRITE, with the first copies of responses
       3 to 6 lost. A resent READ request asks for the one response of its PSN,
       so exactly four requests must be resent, one per lost response, each
       with the RETX flag, its own PSN, the offset and address of its response
       and a length of one MTU. The ``cross`` runs read 24 responses, sent as
       requests of 16 and 8, and lose responses 14 to 17 across the two.
   * - receive_write_error
     - Eight 6,000-byte SENDs. b's host port answers SLVERR to the placement
       write that covers one 64-byte line in the middle of the fourth message.
       b's QP must end in ERROR with cause AXI_ERROR, the three RECVs before it
       must complete OK with their data exact or with FLUSH, and the fourth
       RECV and every later one must not complete OK. a's side may end either
       way.
   * - send_region_rewrite
     - a's QP sends eight 8 KB WRITEs of its whole source region, paced at 32
       cycles per 64 bytes. After two have completed, the source region is moved
       to new pages holding the same data (same key), and the old pages go to
       another region and are filled with a marker as soon as the command
       returns. Every data packet that leaves a after that must carry the
       source data, and b's memory must hold it exactly (design review R-1).
       send_region_rewrite_loss drops 10 % of a's frames as well, so that
       retransmissions leave after the command too.
   * - retx_causes_bitmap, _dupack, _timeout
     - b's pool cap is 0 and the link drops the first copy of the second
       packet of each of six 3-packet WRITEs, sent one at a time. The third
       packet finds no block, so b sends a sequence NAK that marks the second,
       and the third is left to the RTO. The test follows a's marks on the
       wire. The first resend of a PSN that a sequence NAK (or, in duplicate-ACK
       mode, the threshold's duplicate ACK or an ACK of its recovery) marked,
       before any RTO resend, counts under the loss mode's cause (bitmap round
       in bitmap mode, duplicate ACK in the others). Every other resend counts
       under RTO, and each run of RTO resends from UNA upwards is one timeout.
       a's per-QP counters must match these counts, with none under RNR. There
       must be at least as many RTO runs as rounds and at least one marked
       resend, and b must send one sequence NAK per round. The same counts
       are read from the model in the ``_model`` run.
   * - read_jobs_full
     - 33 QP pairs, each with one 16 KB READ (one request of 16 responses).
       The link holds every READ request until all 33 have left a and then
       lets them go together, so the last one meets a responder whose 32
       READ-response jobs are taken. b must NAK it. Every NAK b sends must be
       a sequence NAK, b must send at least one, every request a resends must
       have a PSN that a NAK named, and a must count no RTO expiry on any of
       the QPs. Every READ must complete with its data exact. In
       read_jobs_full_long, nine QPs each read 64 KB, four requests each and
       36 in all.
   * - read_wrap_2m_bitmap, _dupack, _timeout
     - Twelve READs of 4 to 60 KB from 2 MB pages, with a's send PSN starting
       64 below the wrap at 2^24 and 2 % drop both ways.
   * - read_write_reorder32
     - READs and WRITEs in both directions, with 5 % of the frames reordered up
       to 32 frames deep.
   * - ack_mid_goback_dupack
     - The go-back test of the READ and loss section in duplicate-ACK mode,
       with the same bound on covered resends after the ACK.
   * - cq_overflow
     - QP 5 of a completes twelve single-packet WRITEs on CQ 2, a ring of 8
       entries that the harness never reads, while QP 6 sends twelve WRITEs
       on CQ 0. The ring must hold exactly the first eight CQEs, OK and in
       order. ``CQ_PI(2)`` must read 8 with the overflow bit, ``IRQ_STATUS``
       CQ_OVERFLOW and QP_ERROR, ``ERR_QP`` QP 5 with cause CQ_OVERFLOW, and
       QP 5 alone must be in ERROR. The first nine WRITEs were acknowledged and
       must be in place. Writing ones to ``IRQ_STATUS`` must clear both bits,
       and ``WRITE_CQ`` on CQ 2 must leave ``CQ_PI(2)`` at 0. QP 5 and its peer
       then go through ERROR and RESET to RTS again and complete twelve
       WRITEs exactly on the cleared CQ. It passes between the models and
       between the instances (6 s of processor time).
   * - cq_interrupts, _model_peer
     - Three QPs of a complete single-packet WRITEs on CQs 2, 3 and 4 of 64
       entries with the interrupt enabled: CQ 2 with a moderation count of 4
       (time 1,000 ticks), CQ 3 with a time of 20 ticks of 16 cycles (count
       64), CQ 4 with a count of 0. The harness follows every CQE write
       response and samples ``irq_cq`` after every clock edge. A CQ's line may
       rise only while armed, once its CQEs written since the arm reach the
       count or its moderation time has run out (see below), and must rise
       within 64 cycles of the count, then stay high until ``CQ_CI`` is written
       with bit 31, after which it must be low within 16 cycles. CQ 2 gets 3
       CQEs (no rise), 1 more (rise), 2 more (still high), a re-arm and 4 more
       (second rise). CQs 3 and 4 get one CQE each. ``irq_cq`` of CQs 0 and 1,
       whose interrupt is off, and ``irq_err`` must stay low throughout. b is
       the other instance, or the reference model in ``_model_peer``.

Completion queues states that the moderation time starts at the first CQE's
write response and counts ticks after it (case M3). ``cq_interrupts`` therefore
lets CQ 3's line rise only more than 19 tick periods after that response and
requires it within 20 tick periods and 4 cycles. The count and count-of-0 rules
keep the 64-cycle allowance above. Both runs pass, with CQ 3's line rising 310 and 322
cycles after its CQE's write response (20 ticks are 320 cycles) and CQ 4's 3
cycles after.

The ``retx_causes`` runs use RTO_MIN of 100 ticks and RTO_INIT of 400 ticks, so
that no RTO fires in the first round before the sequence NAK's resend has been
acknowledged. The READ runs across the PSN wrap do not all hit the ``psn_wrap``
cover point, because a READ request can carry PSN 0 inside its range, but every
run starts 64 PSNs below the wrap and sends well over 128 PSNs.

Between the models every test of this section passes. Between the instances the
``read_response_run``, ``retx_causes``, ``read_wrap_2m``,
``read_write_reorder32``, ``send_region_rewrite`` and ``read_jobs_full`` tests
pass, and ``ack_mid_goback_dupack`` passes with the retransmission changes that
state its bound. The other four (cases T1, T2, T3 and T5 in
``dv/tests/failures.md``) failed when they were written and pass now, after the
fixes those cases describe.

READ placement errors and completion isolation
----------------------------------------------

These tests live in ``dv/tb/tb_tests_err2.cpp``. a's host port makes the fault,
so a is an instance, and b is the other instance or the reference model
(``_model_peer``). The reference model can answer its own placement writes with
an error, so ``read_sink_write_error_model`` runs the first test between two
models as well. Three more QP pairs (20 to 22 on a, 40 to 42 on b) carry
SENDs, WRITEs and WRITEs with immediate, two of them from a and one from b.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - What it checks
   * - read_sink_write_error, _462, _model, _model_peer
     - QP 5 of a posts a WRITE, a READ of 12 responses, a WRITE, a short READ
       and a WRITE. a's host port answers SLVERR to the placement write that
       covers one 64-byte line in the middle of the first READ's sink. The
       READ must complete with FLUSH, as must every later WQE, in post order,
       and the WRITE before it with OK or FLUSH. a's QP must end in ERROR with
       cause AXI_ERROR, b's QP stays in RTS, and the other pairs finish
       exactly, in RTS.
   * - completion_isolation, _model_peer
     - QP 5 of a READs 4 KB into a sink whose write responses come 30,000
       cycles late, and every later write response on a's port waits behind
       them, as the single AWID requires. The READ must complete no earlier
       than 30,000 cycles after its last response arrived. Meanwhile the other
       pairs complete their messages. Each of their send CQEs at a must appear
       within 2,000 cycles of the ACK that covers its last PSN reaching a, and
       each receive CQE at a within 2,000 cycles of the later of its last
       packet's arrival and its last placement write's response. Cycles in
       which 16 CQE writes or 64 write bursts of a wait for their responses are
       not counted, and no more than 16 CQE writes and 64 write bursts may wait
       at once. At least
       one such CQE must fall while the READ waits, and at least one must be
       held longer than the allowance by those limits.

The 16 CQE writes come from Completion queues and the 64 write bursts from Host
memory writes in the specification. Completion queues bounds the wait of a ready
send CQE in passes and CQEs (Waits of a ready send CQE), not in cycles, and gives
no such table for receive CQEs, so the 2,000-cycle allowance is ours. With the
four QPs of a, the table allows at most three passes of other QPs and eight CQEs
ahead, and the allowance covers them, ACK processing, the CQE write and the
16-cycle poll of the harness with room to spare. It is well below the 30,000
cycles of the slowed writes. The receive CQEs at a are bounded by their own write
responses, which the AXI ordering holds behind the slow ones.

``qperr_command_requester_late_beats`` is ``qperr_command_requester`` on seed
6322, where beats of the failed QP land after the error was visible from bursts
requested before it, so the AW rule of the QP error tests is exercised.

The four ``read_sink_write_error`` runs pass. ``read_sink_write_error_462`` runs
the test between the instances on seed 462, where an assertion of a's
retransmission unit failed while every check of the test passed, until the fix
of case E1. Both ``completion_isolation`` runs pass. They failed while
the test allowed no wait for the CQE write limit (case I1 in
``dv/tests/failures.md``).

READ job sharing and READ work across a QP reset
------------------------------------------------

These tests live in ``dv/tb/tb_tests_rdadmit.cpp``. Each runs first between two
reference models (``_model``), which checks the test and the model, and then
between the instances. a is the requester and b the responder throughout.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - What it checks
   * - read_jobs_share, _model
     - 48 QP pairs (10 to 57 on a, 100 to 147 on b) each post six 16 KB
       READs at MTU 1 KB, so every QP has up to six requests at b at once
       against its 32 jobs. Every READ must complete with exact data and
       every QP must end in RTS. In the window from the first READ response
       that every QP has had to the last response of the first QP to finish,
       each QP's READ bytes must lie within 40 percent of the mean and Jain's
       index over the 48 QPs must be at least 0.98. b's job-full NAKs that
       did not ride on a queued ACK must not outnumber its freed jobs plus 32,
       and every NAK must name EPSN.
   * - read_reset_reopen, _model, _model_peer
     - QP 100 of b is set up only to RTR and takes four 16 KB READs of QP 10
       of a, whose responses wait for RTS. QP 10 is sent to ERROR and drains,
       and QP 100 goes to RESET and at once through INIT and RTR to RTS for a
       new QP 11 of a. The first READ of QP 11 must complete with exact data
       and no RTO expiry on QP 11, and no READ response of the old connection
       (to QP 10, or to QP 11 at a PSN outside the new READ) may leave b after
       the reset.
   * - read_rewrite_rtr, _model
     - QP 100 of b, held in RTR, has an 8 KB READ response prepared when
       WRITE_REGION moves the source region to new pages with new data. The
       command must complete within the time of the same command on an idle
       region plus 128 cycles and two host read latencies (400 cycles). Once
       QP 100 reaches RTS the READ must carry the new pages' data.
   * - error_report_reset, _model
     - In eight rounds a fresh QP of b holds a 4 KB READ response in RTR and
       the source region loses its remote read right. b's QP goes to RESET
       0 to 168 cycles after WRITE_REGION completes, from ERROR if the source
       failure was seen first, and is set up again to RTR. It must then show
       RTR, never ERROR.

Jobs freed are counted on the wire as READ responses of b that are the last
(or only) one of their request. A job-full NAK cannot be told from other
sequence NAKs by its bits, so the test replays each QP's READ requests at b. A
request that b answered is known by its responses, which echo its timestamp. It
moved EPSN if it was in order, and an in-order request that b did not answer was
refused for want of a job. Each ACK or NAK echoes the newest request that had
arrived when it was built, which places it among the requests of its QP. A NAK
answers a refusal when a request since the QP's previous reply was refused.

Receiving lets such a NAK ride on an ACK already queued for the QP, and that
NAK waits for no job. Whether an ACK was queued does not show on the wire, so the
test lets a NAK ride whenever another request of its QP came before the refusal
since the previous reply. We read Acknowledgements, as the model does, so that a
reply's build ends the coalescing time of the requests it covers, and a deadline
left from them queues no ACK. The test prints two figures that would show a
design keeping such deadlines, namely its ACKs that answer no request since the
previous reply, and the NAKs that a deadline kept past a build could have
carried. It also prints a closer count, in which only a request that asked for an
ACK at once, reached the coalescing count or arrived a coalescing time before the
refusal lets the NAK ride. Every other NAK of a refusal waited for a freed job. At
every point on b's wire those NAKs must not outnumber the jobs freed so far plus 32.
The last responses of the next 32 frames count as freed as well, because a job is
freed when its last response is handed to the transmit path and that response may
still be queued when the NAK it released is built. Between two models the replay
gives exactly the model's own counts of refusals and job-full NAKs (4,083 and 4,072
on seed 471), and its closer count of rides equals the model's (1, against 9 that
the check lets ride). The refusals replayed between the instances equal b's
NOT_READY count, which the test also requires.

Receiving in the specification states that the block gives no bound on how evenly
READ bandwidth is shared among QPs that compete for jobs, so the window, the 40
percent and the 0.98 are ours. The window starts only when every
QP has had a response, because at the start the first QPs take up to six jobs
each while more than 8 are free, which the admission rule allows. The bound on
WRITE_REGION is our reading of the specification's limit for a response held in
RTR, which names no figure for the command itself.

``error_report_reset`` can only place the reset after WRITE_REGION completes,
because the harness issues one command at a time. Both the instances and the
model move the QP to ERROR while the command runs, since the withdrawn response
is prepared again through the new entry at once, so in every round the reset
comes from ERROR. The test therefore checks a QP set up again after a source
failure, and the race of a late report with the reset is not reached.

The results on the present RTL, with JOBS=2, are in the table below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Run
     - Result
   * - read_jobs_share
     - Passes. Jain's index 0.9991, every QP within 7 percent of the mean.
       4,087 refusals and 4,085 NAKs of refusals, none of which can have ridden
       on an ACK, never ahead of the 4,129 jobs freed plus 32. None of b's ACKs
       answers no request, while a deadline kept past a build could have
       carried 3,037 of the NAKs.
   * - read_jobs_share_model
     - Passes. Jain's index 0.9939, 4,083 refusals and 4,072 NAKs of refusals,
       9 of which may ride, never ahead of the 4,129 jobs freed plus 32.
   * - read_reset_reopen, _model, _model_peer
     - Pass. The new READ is answered 1,545 cycles after it is posted between
       the instances, with no RTO expiry and no old response.
   * - read_rewrite_rtr, _model
     - Pass. WRITE_REGION takes 70 cycles under the held response, as on an
       idle region, against a bound of 598.
   * - error_report_reset, _model
     - Pass, with the reset from ERROR in every round.

Byte sharing at mixed MTUs and receive isolation
------------------------------------------------

These tests live in ``dv/tb/tb_tests_iso.cpp``. Every QP pair writes from a to b,
with QPs 10 and up on a and 110 and up on b, and b only receives and
acknowledges.

The sharing tests put their QPs in one minimum class that has the line to
itself. Each QP keeps four 16 KB WRITEs posted, and host read latency is 1 to
1,000 cycles on both sides. Wire bytes per QP (frame plus 24) are counted on a's
port over a window that starts 20,000 cycles after the first data frame. Within a
class the scheduler gives every QP the same quantum of 4,230 bytes per round,
whatever the class's share, so two quanta are 8,460 bytes. The class share only
sets the class's quantum among classes, which does not matter with one class on
the line.

The isolation test runs eight QP pairs alone and then beside one slow QP, in
one simulation. The eight are in class 0 and each is paced at a twentieth of the
line (``SET_PACER`` rate 10,066, burst 2,048), so together they offer 40 % of the
line in both phases and their goodput can only change if b holds them up. They
write 1 KB messages into contiguous regions, which never need a page-list read.
The slow QP is alone in class 1 (both classes minimum, share 128), keeps 32
WRITEs posted and takes whatever the line has left. Its region at b has 4 KB
pages and a page list. Each WRITE is 4 KB, four packets of 1 KB filling one
page, and consecutive WRITEs land one page-list line apart, so the prefetch of
the next line never helps and no line comes back before 255 others have been
used. b's host read latency is exactly 1,000 cycles, so the first packet of every
page waits that long for its translation and the other three wait behind it. The
WRITEs are 4 KB rather than 1 KB because a QP has at most 16 messages in flight.
With 1 KB WRITEs the slow QP never had more than 16 PSNs outstanding, sent 28 %
of the line and could not fill b's receive buffer. A QP's goodput is its
completed bytes after its first completion in the window over the time from its
first to its last completion there, so the window's edges do not count. The test
also prints the most packets of the slow QP that b held at once, taken and not
yet written to host memory.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it checks
   * - qps_mtus_alone
     - Ten QPs, two each at MTU 256, 512, 1,024, 2,048 and 4,096 bytes, for
       200,000 cycles. Jain's index over their wire bytes must be at least
       0.98, every QP within 8,460 bytes of the class average, and a's port at
       least 95 % busy.
   * - qps_mtu256_one, qps_mtu256_two
     - One and two QPs of MTU 256 alone, for 50,000 cycles. Each QP's packet
       rate is printed as packets per 1,000 cycles and in Gb/s of payload and of
       wire bytes, with no bound. It tells whether one packet in flight is enough
       to carry a QP's share, which the two-quanta bound of the specification
       assumes.
   * - rx_isolation
     - The eight QPs alone for 100,000 cycles, then, 30,000 cycles after the
       slow QP starts, beside it for 100,000 cycles. b's per-class drop
       counters must show no drop of any reason in class 0, and the goodput of
       each of the eight and of all eight together must stay within 2 % of its
       goodput alone. At least half of b's translations in the second window
       must miss, or the slow QP was not slow. Every WQE completes and every
       byte is exact.
   * - rx_isolation_three
     - As ``rx_isolation`` with three slow QPs, each streaming 1 KB WRITEs into
       a region of its own whose every line of page list is read on demand, so
       that the waiting QPs together reach the shared cap of the receive path.

The results on the present RTL are below. The first three rows are from
``ONLY='qps_mtus_alone|qps_mtu256_one|qps_mtu256_two' JOBS=2 bash dv/tests/run.sh``.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Run
     - Result
   * - qps_mtus_alone (seed 491)
     - Passes. Jain's index, the worst QP and the port's load are in the README
       (Measured results). Every QP sends between 648,054 and 655,650 wire bytes
       in the window, 1,663 frames each at MTU 256 and 154 or 155 at MTU 4,096.
   * - qps_mtu256_one (seed 492)
     - The packet rate and the wire rate are in the README. The payload comes to
       40.36 Gb/s.
   * - qps_mtu256_two (seed 493)
     - 26.12 and 26.14 packets per 1,000 cycles (also in the README), 20.54 and
       20.56 Gb/s of payload, 31.29 and 31.32 Gb/s on the wire.
   * - rx_isolation (seed 495)
     - Passes, with the goodput of the eight alone and beside the slow QP as in
       the README (Measured results). b drops no frame of the eight. The slow
       QP sends 32.8 % of the line with up to 64 PSNs outstanding and gets
       25.03 Gb/s, b holds up to 41 of its packets at once and drops 193 of them
       with BUFFER_FULL, which a resends, and 932 of b's 986 translations in the
       window miss. Before the receive path bounded what a waiting QP holds, the
       test failed (case I2).
   * - rx_isolation_three (seed 496)
     - Passes, with the goodput of the eight as in the README. b drops no frame
       of the eight. The three slow QPs send 26.9 % of the line with up to 16
       PSNs outstanding each and get 19.21 Gb/s together, b holds up to 26 of
       their packets at once and drops 244 of them with BUFFER_FULL, and all
       750 of b's translations in the window miss. The same test on the design
       before the shared cap of the waiting QPs and the line-read limit also
       passed (-0.09 %, worst QP -0.17 %), so it does not reach the case that
       the cap removes. The ``vdl_rxo`` unit case ``hold_three`` was written
       for the cap and holds three QPs waiting at once. It passes, and it also
       passed when we ran it on the ``vdl_rxo_hold`` of the design before the
       cap, so no test yet shows an outcome that the cap changes. The cap's
       limits are held by the bound checker of ``vdl_rxo_hold``. The slow QPs
       got 26.18 Gb/s before the cap, which we put down to the smaller share of
       line reads and waiting slots without having measured the two apart.

One QP of MTU 256 alone reaches 61 Gb/s on the wire, six times the tenth of the
line it is owed in ``qps_mtus_alone``, so its own packet loop does not hold it
back there. With the next packet prepared ahead, grants admitted by bytes and
the class wait of the scheduler (case S1), the ten QPs share the bytes evenly
and the port is 99.8 % busy. ``qps_mtus_alone`` and ``qps_mtu256_one`` took 49 s
and 14 s of processor time in the run above, and ``rx_isolation`` and
``rx_isolation_three`` took 92 s and 88 s in their own run.

Case S1 stays open in the ``vdl_sq`` unit bench, whose case
``share_small_mtu_slow`` is listed in ``dv/tests/known_issues.txt``. There a
class of one 256-byte and one 4,096-byte QP beside eight 4,096-byte QPs at the
same share, with payload reads of up to 1,000 cycles, gets 38.9 % of the bytes
instead of 50 %, and the line is 85.5 % busy.

Scheduling beside a slow class and translation of waiting packets
-----------------------------------------------------------------

These tests come from the review of the change that prepares each QP's next new
packet ahead, admits grants by queued wire bytes and lets a class wait for a QP
that is away (design review RD-5, RD-6 and RD-10). They are written from the
requirements and the specification and run against the present design as well,
so that a change of the transmit path is measured against the same bounds.

``qps_share_away_single`` (``--test=class_away`` in ``dv/tb/tb_tests_iso.cpp``) puts
one QP of a in class 0 and four in class 1, both minimum classes with share 128.
The class 0 QP keeps its SQ of 64 WQEs full of single-packet 256-byte WRITEs at
MTU 256, and each class 1 QP keeps two 64 KB WRITEs posted at MTU 4,096. Host read
latency is exactly 500 cycles on both sides. Wire bytes are counted on a's port
over 40,000 cycles that start 10,000 cycles after the first data frame. A QP
whose every head is the last packet of its message goes through grant, op and
the preparation of the next message for every packet, a loop that carries about
a third of the line at MTU 256. The slots it cannot use must go to class 1 (a slot
the chosen QP cannot use goes to the next eligible QP), so a's port must be at
least 95 % busy and class 1 must get at least 60 % of the bytes. The 60 % holds
only while the class 0 QP cannot carry more than about 35 % of the line by
itself. A design whose loop carries more would have to be held to class 1's
minimum instead. The class 1 WRITEs are 64 KB rather than 1 MB so that the
drain after the window stays short. Every head of theirs except one in 16 has a
packet after it. The ``vdl_sq`` unit case ``share_away_single``
(``dv/unit/sq/tb_sq_share.cpp``, with the real ``vdl_sched``) runs the same
classes for 200,000 cycles with 1 MB WRITEs, payload reads of exactly 500 cycles
and the same two bounds.

``send_region_rewrite_mtu256`` and ``send_region_rewrite_slow`` extend
``send_region_rewrite``. a's QP sends one WRITE of its whole source region with
its pacer at 250 cycles per 64 bytes (MTU 256, 4 KB) or 125 cycles per 64 bytes
(MTU 1,024, 8 KB). At MTU 256 the packets leave about 1,500 cycles apart. After
every 4 (or 3) data packets, and 500 (or 1,000) cycles after the last of them,
the source region is moved to new pages with the same data, three times (or
twice) in all. Each rewrite thus meets a
packet that was translated and now waits for its pacer, and in a design that
prepares packets ahead, a second one behind it. As in ``send_region_rewrite``,
the old pages go to another region and are filled with a marker as soon as the
command returns, and every data packet that leaves a after the first rewrite
must carry the source data. Note that the test sees payload on the wire, not
host reads, so a read of an old page whose data is never sent goes unnoticed.
The reference model ignores the pacer, so these two have no model-only run.

``local_prot_tail`` adds the case ``ltail`` to the protection test. After one
good WRITE, a's QP is paced at 255 cycles per 64 bytes, the slowest rate that
SET_PACER takes, with a burst of 64 bytes. It then posts a 3 KB WRITE at MTU
1,024 whose last 1 KB lies past the end of its source region, and two more
WRITEs. Packets 0 and 1 must leave and land at b, packet 2 must never leave,
and the bytes after it at b must stay untouched. a's QP must end in ERROR with
LOCAL_PROTECTION, its first error completion must be the bad WQE's, with FLUSH,
and every WQE must complete once. This is the example of Sending in the
specification, where every packet before the failing one leaves.
``local_prot_tail_model`` runs the same case between two reference models,
which also send packets 0 and 1.

The results on the present RTL, with JOBS=2 under ``taskset -c 0-5``, are below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Run
     - Result
   * - qps_share_away_single (seed 521)
     - Passes. a's port is 100.1 % busy and class 1 gets 96.4 % of the bytes
       (Jain 1.0000 over its four QPs). The class 0 QP sends 120 frames, 3.6 %
       of the bytes. It prepares each single-packet message only after the op of
       the one before, and the scheduler does not wait for it meanwhile, so
       class 1 takes its turns (case S2). 20 s of processor time.
   * - share_away_single (``vdl_sq`` unit)
     - Fails, listed as a known issue (case S2). The line is 86.2 % busy and
       class 1 gets 96.4 % of the bytes.
   * - send_region_rewrite_mtu256 (seed 522)
     - Passes. 12 of the 16 data packets leave after the first of three
       rewrites, all with the source data. 9 s of processor time.
   * - send_region_rewrite_slow (seed 523)
     - Passes. 5 of the 8 data packets leave after the first of two
       rewrites, all with the source data. 6 s of processor time.
   * - local_prot_tail (seed 524), local_prot_tail_model (seed 525)
     - Both pass with packets at offsets 0 and 1,024 on the wire and none at
       2,048. In the RTL run packet 1 leaves 4,512 cycles after packet 0, so it
       waits for its pacer. 4 s of processor time for the RTL run.

Classes of share 0 and the ACK message count
--------------------------------------------

These tests live in ``dv/tb/tb_tests_share0.cpp``. The share-0 tests turn every
class off at both ends (``CLASS_CFG`` = 3) and then set only the classes they
use, with one QP pair per class at MTU 1,024. Every data frame that a sends is
charged its wire length on a's port, as in the many-QP tests. Data and
completions are checked by the scoreboard as in every test, exactly for the QPs
whose WQEs all completed and as old or new bytes for the others.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it checks
   * - share0_be_alone
     - Class 0 best effort of share 0 is the only class on. Its QP posts four
       3,000-byte WRITEs on an idle line. The first frame must leave within
       20,000 cycles of the doorbell and all four must complete.
   * - share0_be_beside
     - Class 0 best effort of share 0, class 1 exact of share 64 capped at 6,667
       bytes per 1,024 cycles, and class 2 minimum of share 128 whose QP is paced
       at 2,517 (cycles per 64 bytes in 8.8). Each caps its class near 20 % of
       the line. Every QP keeps four 16 KB WRITEs posted. Over 30,000 cycles from
       5,000 cycles after the first data frame, a's port must be at least 95 %
       busy and class 0 must send at least 50 % of the line, since the two capped
       classes leave it about 60 %.
   * - share0_min_blocks
     - Class 0 minimum of share 0 and class 1 best effort of share 64. The
       class 1 QP sends four 3,000-byte WRITEs alone. Then the class 0 QP posts
       four and, 3,000 cycles later, the class 1 QP four more. Each QP must send
       a frame within 20,000 cycles of its own doorbell (17,000 for the second
       class 1 batch) and every WRITE must complete.
   * - msn_after_hole, msn_after_hole_model
     - a sends a 100-byte WRITE at PSN p and a 100-byte SEND at p+1, and the
       link drops the first copy of the WRITE, so the SEND arrives ahead. After
       the resend, a WRITE, a SEND and a WRITE follow one at a time, 2,000
       cycles apart. Every ACK of b must carry the number of SEND and
       WRITE-with-immediate messages whose last PSN lies below its cumulative
       PSN, which is 1 at p+2 and p+3 and 2 at p+4 and p+5. The model run checks
       the same values between two reference models.

The specification serves a class of share 0 only when no class with a share above
0 can send, so in each test the share-0 class must take what the others leave.

Drained and transfers across a QP reset
---------------------------------------

These tests live in ``dv/tb/tb_tests_reset.cpp``. a is an instance, and its host
port holds one transfer of QP 5 (a read, or the response of one placement
write). b is the reference model, whose QP 9 is the peer. The test then moves
QP 5 to ERROR and on to RESET as soon as MODIFY_QP takes it, or straight from
INIT or RTR to RESET, and sets both QPs up again on the same path with new rings.
The new PSNs are the old ones with bit 23 flipped, so a frame of the old
connection is outside at the peer and can never pass for new work. The ``_model``
runs put the model at a as well. Its host port holds nothing, so they check the
test and the model, not the hold.

The tests hold the block to these rules of Queue pair state machine in the
specification:

* The QP shows drained only after its DMA reads have returned and its writes
  have completed, and until then MODIFY_QP from ERROR to RESET returns
  NOT_DRAINED.
* In ERROR nothing is granted. A packet granted before the move leaves once its
  payload has been read, before the QP shows drained.
* Once MODIFY_QP to RESET has completed, none of the QP's outstanding WQEs
  completes, and nothing of them is used, placed or sent.

A held read is issued no earlier than the cycle in which the test posts its WQE,
or sees the request that needs it arrive at a. It therefore returns no earlier
than that cycle plus the hold plus the minimum host latency of 20 cycles, and
before then QUERY_QP must not show drained and MODIFY_QP to RESET must be
refused. The test tries the command every 500 cycles. After the reset every data
frame of QP 5 must belong to the new work by PSN, opcode, remote address plus
offset, and key. A frame counts when its last beat leaves, because the transmit
stream can start a frame and then wait for its payload.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - What it checks
   * - drain_payload_read, _model
     - a posts a 3,000-byte WRITE at MTU 1 KB, whose first payload read is held
       for 20,000 cycles, and QP 5 goes to ERROR 2,000 cycles later. Drained and
       NOT_DRAINED as above. The WRITE completes with FLUSH. The packets that
       left before the reset are placed by b exactly, and the rest of the old
       destination is untouched. No old frame leaves after the reset. A new
       2,500-byte WRITE and 700-byte SEND complete OK with their own opcode,
       index and length, and land exactly.
   * - drain_pgl_read_send, _model
     - The same, with the page-list line read of the WRITE's source held
       instead.
   * - drain_rdresp_read, _model
     - b READs 2,000 bytes from QP 5, and the payload read of a's first
       response is held for 12,000 cycles. Both QPs go to ERROR 2,000 cycles
       after the request reaches a. Drained and NOT_DRAINED as above. b's old
       sink is untouched and no response of the old READ leaves after the
       reset. On the new connection b READs 1,500 bytes and WRITEs 1,000, and
       both land exactly.
   * - drain_pgl_read, _model
     - The same, with the page-list line read of the response's source held.
   * - drain_pgl_read_receive, _model
     - b WRITEs 3,000 bytes into a page-list region of a whose line read is
       held for 20,000 cycles. Both QPs go to ERROR 1,000 cycles after the
       WRITE reaches a. Drained and NOT_DRAINED as above. Nothing of the old
       WRITE lands, and b's new 2,500-byte WRITE lands exactly.
   * - reset_rwqe_read, _model
     - QP 5 is in RTR with one receive WQE. The read of its RQ ring and the
       page-list read of its buffer's region are held for 8,000 cycles while b
       sends a 1,500-byte SEND and a 1,200-byte WRITE. 1,000 cycles after they
       arrive, QP 5 goes from RTR to RESET and gets a new RQ ring with two
       receive WQEs. b's new 1,000-byte SEND must land in the first of them,
       its CQE (RECV, OK, index 0, length 1,000) must be the only receive CQE,
       and nothing may land in the old buffers after the reset (nothing at all
       while the reads are held).
   * - reset_sq_fetch_init, _rtr, _model
     - QP 5 in INIT or RTR posts a 2,000-byte WRITE whose SQ ring read is held
       for 8,000 cycles, and goes to RESET 1,000 cycles later. No CQE or frame
       of the old WRITE. On the new ring a 2,500-byte WRITE and a 700-byte SEND
       complete OK, in order, with their own opcode and length. They are the
       only requests a sends, and they land exactly.
   * - reset_recv_cqe, _model
     - b's 500-byte SEND is placed into QP 5's only receive WQE in RTR, and the
       response of that placement write is held for 8,000 cycles. QP 5 goes
       from RTR to RESET 200 cycles after the data landed. Its CQE (RECV, OK,
       index 0, length 500) may be in the CQ when the command has completed,
       and must never appear after that. The only later receive CQE is that of
       b's 800-byte SEND on the new ring (OK, index 0, length 800), whose data
       lands exactly.
   * - reset_without_ring_write, _rtr, _error, _doorbell_0, _doorbell_1,
       _doorbell_5, _doorbell_50, each with a ``_model`` run
     - QP 5 posts two 2,000-byte WRITEs and one receive WQE and moves to RESET,
       from INIT with its ring reads held, from RTR right after the doorbells
       with nothing held (``_rtr``), or from ERROR once drained (``_error``),
       where every old WQE must first complete once with FLUSH. The
       ``_doorbell`` runs post a third WRITE and write its doorbell 0, 1, 5 or
       50 cycles ahead of the command register. The QP is then set up again to
       RTS with new PSNs but without writes of its SQ and RQ groups, so both
       rings start again at index 0. It posts one 2,500-byte WRITE and one
       receive WQE there, and b sends a 1,000-byte SEND. The new WRITE must be
       the only request a sends and complete OK at index 0, b's SEND must land
       in the new receive buffer, and no old WQE may be sent or completed once
       the command has completed.

The hold lengths, the delays before each move and the message sizes are ours.
They keep the held transfer open well past the move. In ``drain_payload_read``
and ``drain_pgl_read_send`` the peer stays on the old connection for 1,000
cycles after the reset, so that it takes what left before it.

Every run of this section and of the share-0 and message-count tests passes on the
present RTL (``ONLY='share0_.*|msn_.*|drain_.*|reset_.*' bash dv/tests/run.sh``).
The seven RTL runs of ``reset_without_ring_write`` failed on the design before a
move to RESET set the ring indices to zero (case R2). Each other RTL run failed on
the design before the repairs of ``vdl_sq``, ``vdl_rxo``, ``vdl_mpt``, ``vdl_host``,
``vdl_ctx`` and ``vdl_sched`` for the defect it names,
except ``drain_pgl_read_send``, which the earlier design already passed. In
``drain_pgl_read_send`` RESET is refused until the held read can have returned.
``share0_be_beside`` keeps a's port 100.1 % busy, with 59.9 % of the line for the
class of share 0.

Counterexamples across a QP reset
---------------------------------

These tests live in ``dv/tb/tb_tests_ce.cpp`` and replay CE-8, CE-12 and CE-14 of
``dv/tests/cases/model_counterexamples.rst``. CE-8 runs between the instances,
with a as the requester. The CE-12 and CE-14 tests are set up as the tests of
the previous section. a is an instance whose host port holds one read of QP 5,
b is the reference model with QP 9, and the new connection uses the old PSNs
with bit 23 flipped. After MODIFY_QP to RESET has returned, every frame that QP 5
sends must belong to the new connection by PSN, opcode, remote address and key.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - What it checks
   * - ce8_msn_read_ahead, _bitmap, _wrap, _peer, _model
     - a posts a 2 KB READ (PSNs p and p+1) and a 64-byte SEND (p+2). The link
       holds the READ request until the SEND has reached b and b has answered
       it. Then a posts a 64-byte WRITE (p+3), and once it has completed a
       64-byte SEND (p+4) and a 64-byte WRITE (p+5). Every ACK and sequence NAK
       of b must carry the number of SENDs whose last PSN lies below its PSN.
       There must be an answer of PSN p with MSN 0, an ACK of p+4 with MSN 1
       and one of p+6 with MSN 2. The runs use duplicate-ACK mode (threshold
       3), bitmap mode, and timeout mode with p at 2^24 - 1. ``_peer`` puts the
       reference model at a.
   * - ce12_fetch_new_ring_early_init, _early_rtr, _early_model
     - QP 5 in INIT or RTR posts a 2,000-byte WRITE whose SQ ring read is held
       for 20,000 cycles, and goes to RESET 1,000 cycles later. It is set up
       again with a new SQ ring and posts a 1,000-byte WRITE and a 500-byte
       SEND before the held read can return (the test fails if it cannot).
       Once the held read can have returned, it posts a third 1,000-byte
       WRITE. No CQE of the old WRITE may appear, the three new WQEs complete
       OK in order with their own opcode, index and length, the first two are
       the only first transmissions before the third, nothing else leaves
       after the held read is back, and every byte lands exactly.
   * - ce12_fetch_new_ring_late_init, _late_rtr, _late_model
     - The same, with the new WRITE and SEND posted 2,000 cycles after the held
       read can have returned.
   * - ce14_send_waiting_at_reset, _model
     - QP 5 in RTR has one receive WQE (buffer A), and the read of its RQ ring
       is held for 8,000 cycles while b sends a 1,500-byte SEND. 1,000 cycles
       after the SEND has arrived, QP 5 goes from RTR to RESET and gets a new
       RQ ring with one receive WQE (buffer B). b sends nothing until 20,000
       cycles after the held read is back, and then a 500-byte SEND. A must
       never be written, B must not be written and no receive CQE may appear
       before that SEND arrives, and afterwards B holds its 500 bytes and its
       CQE (RECV, OK, index 0, length 500) is the only one.
   * - ce14_send_waiting_pgl, _model
     - The same, with A in a page-list region of 4 KB pages and the SEND's
       page-list line read held instead of the ring read.

A held read is back at the latest by the cycle its request reached a plus the
hold plus the longest host read latency (200 cycles), and the CE-14 tests count
their 20,000 quiet cycles from there. With the model at a nothing is held, so
the ``_model`` runs check only the test and the model, and they allow the old
SEND to land in A and complete before the reset.

The results on the present RTL (``ONLY='ce8_.*|ce12_.*|ce14_.*' JOBS=3 bash
dv/tests/run.sh``) are below. Every ``_model`` run passes, and so do the CE-8
runs between the instances.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Run
     - Result on the present RTL
   * - ce8_msn_read_ahead, _bitmap, _wrap, _peer
     - Pass. In duplicate-ACK mode b gives four answers, one of PSN p with the
       SEND SACKed and MSN 0.
   * - ce12_fetch_new_ring_early_init, _early_rtr
     - Pass (case C1). The new ring's first fetch waits about 19,700 cycles
       behind the held fetch of the old ring, because WQE reads return in
       request order.
   * - ce12_fetch_new_ring_late_init, _late_rtr
     - Pass (case C1).
   * - ce14_send_waiting_at_reset
     - Passes (case C2).
   * - ce14_send_waiting_pgl
     - Passes.

Doorbells that meet a move to RESET
-----------------------------------

These tests live in ``dv/tb/tb_tests_ring.cpp`` and take the row of Requests that
meet in the specification for a doorbell and MODIFY_QP to RESET of the same QP. As
in the two sections above, a is an instance with QP 5 in RTR, b is the reference
model with QP 9, and the new connection uses the old PSNs with bit 23 flipped. QP
5 is set up again without its SQ and RQ groups, so its rings restart at index 0
only by the move and the doorbells. Once the command has completed, every data
frame of QP 5 must be one of the new WRITEs by PSN, opcode, remote address plus
offset, and key.

To keep the command BUSY, b first sends a 600-byte SEND into receive WQE 0 of QP
5, and the host holds the write response of its CQE for 6,000 cycles. The
command register is written in the cycle after that CQE's burst has gone out, so
the CQE is on its way to the CQ and the command must wait for it. A doorbell
written then must be answered only after the held response, and ``CMD_STATUS``
read right after its answer must no longer show BUSY. The old CQE must be in the
CQ once the command is done. By default the testbench's AXI-Lite master has one
access open at a time, so in the plain busy runs only the first doorbell written
after the command register is written while the command is BUSY. The doorbells
after it, and the doorbell of another QP, are written once it has been answered.

The overlap runs (``--overlap``) check that later AXI-Lite writes wait behind the
held doorbell. For them the master posts its writes. A posted write is queued
without waiting, and its AW and W are presented as soon as those of the write
ahead have been taken, while that write's response is still pending. Reads and
ordinary writes still start only when no access is open, and every write
response belongs to the oldest open write, as AXI4-Lite has no IDs. Six cycles
after the command register write, the doorbells of QP 5, the SQ doorbell of a
700-byte WRITE of QP 20 and a write of 20 to ``CNT_QP_SEL(63)`` are queued in the
same cycle. Every response must come after the held CQE response and in the
order of the writes. QP 20 must send no frame before the held response and its
WRITE must then complete and land, and ``CNT_QP_SEL(63)`` must read 20 once the
writes are answered.

On the present RTL the port takes one write at a time. It holds AWREADY and
WREADY low for the next write until the response ahead has been taken, so only
the write queued second is on the bus while the held doorbell waits. The three
overlap runs therefore differ in which write that is, and each checks that it
was presented before the first write was answered.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - What it checks
   * - reset_doorbell_busy, _model
     - QP 5 has two receive WQEs and a 1,200-byte WRITE that RTR never sends.
       While the command is BUSY the SQ doorbell of two new 1,500-byte WRITEs
       at indices 0 and 1 is written, then the RQ doorbell of one new receive
       WQE at index 0, then the SQ doorbell of a 700-byte WRITE of QP 20, the
       bench's other QP. Each doorbell is answered after the held CQE and after
       the doorbell before it. After the set-up QP 5 sends only the two new
       WRITEs, which complete OK at indices 0 and 1 with their length, b's
       800-byte SEND lands in the new receive WQE 0 (RECV, OK, index 0, length
       800), and QP 20's WRITE completes and lands. The old WRITE's destination
       and the old receive WQE 1 are never written.
   * - reset_doorbell_busy_rq, _model
     - The same without the WRITEs and QP 20, so the RQ doorbell is the one
       written while the command is BUSY.
   * - reset_doorbell_busy_sq, _model
     - The same with the SQ doorbell alone and no new SEND. Receive WQE 1 of
       the old ring is never written.
   * - reset_doorbell_busy_overlap, _model
     - reset_doorbell_busy with posted writes, queued as SQ and RQ doorbell of
       QP 5, SQ doorbell of QP 20, then ``CNT_QP_SEL(63)``. The RQ doorbell is
       presented while the SQ doorbell waits.
   * - reset_doorbell_busy_overlap_rq, _model
     - reset_doorbell_busy_rq with QP 20's WRITE added, so its SQ doorbell is
       presented while the RQ doorbell of QP 5 waits.
   * - reset_doorbell_busy_overlap_sq, _model
     - reset_doorbell_busy_sq with QP 20's WRITE added and the
       ``CNT_QP_SEL(63)`` write queued ahead of its doorbell, so the register
       write is presented while the SQ doorbell of QP 5 waits.
   * - reset_doorbell_before_0, _1, _5, _model
     - QP 5 posts two 1,500-byte WRITEs and two receive WQEs, and writes the RQ
       and then the SQ doorbell, the SQ doorbell 0, 1 or 5 cycles before the
       command register write. No CQE of them may appear. After the set-up one
       new WRITE and one new receive WQE at index 0, with their own doorbells,
       must be the only work of QP 5. The WRITE completes OK at index 0 and
       b's SEND lands in the new receive WQE 0. The old destinations are never
       written.
   * - reset_doorbell_before_rq, _model
     - The same with the RQ doorbell written last, 0 cycles before the command.

With the model at a the command is never BUSY and its register writes are
applied one at a time, so the ``_model`` runs check the rest of each test and the
model's rings, not the hold. On the present RTL
(``ONLY='reset_doorbell.*' JOBS=2 bash dv/tests/run.sh``) every run passes. The
held doorbell is answered about 5 cycles after the held CQE response, and the
writes behind it 3 to 4 cycles apart. On the design before the repair of case R2
every RTL run failed, with the doorbells answered two cycles after their write and
the old WQEs sent on the new connection.

A class left by its only QP
---------------------------

These tests live in ``dv/tb/tb_tests_away.cpp`` (``--test=away``). Every class is
turned off at both ends but two of one type, minimum or best effort. Class 1 of
share 255 holds QP X alone and class 2 of share 1 holds QP Y alone, both at MTU
4,096 with an ACK for every second packet and host reads of 1 to 200 cycles. X
sends a 12 KB WRITE, or answers a 12 KB READ of b, and is then left in the way
``--leave`` names. 500 cycles after X has settled (its WQE completed and, when it
is in ERROR, drained), Y posts two 256 KB WRITEs and is the only QP with anything
to send. A QP that cannot use its turn never costs the others a slot, and a class
of share 1 alone keeps the line as busy as a class of any other share, so a's
port must be at least 99 % busy from the first beat of Y's fourth frame to the
last beat of its last. This is the measure of ``share1_*_alone``, which
shares its frame record (``dv/tb/tb_line.h``) with these tests.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - How X is left
   * - away_min_control, away_be_control
     - Its WRITE stays inside its regions and completes OK.
   * - away_min_local, away_be_local
     - Its source region is 8 KB long, so the packet at offset 8,192 fails its
       local check and X moves to ERROR with LOCAL_PROTECTION. Exactly the
       packets at offsets 0 and 4,096 must leave.
   * - away_min_modify
     - MODIFY_QP to ERROR. The WRITE starts at page 6 of its source region, and
       the page-list line that its third packet needs (entries 8 to 15) is held at
       a's host port until X has sent two frames and the command has returned.
       The line is then answered with SLVERR, so X leaves RTS with a packet sent
       and never offers another. The cause must stay HOST_REQUEST.
   * - away_min_modify_translated
     - The same with the held line answered OKAY, so the third packet is
       translated after X has left RTS.
   * - away_min_reset
     - As ``away_min_modify``, then MODIFY_QP to RESET once X shows drained.
   * - away_min_nak
     - As ``away_min_modify``, but the destination region at b is 4 KB long, so b
       NAKs the second packet for remote access and X moves to ERROR with
       REMOTE_ACCESS while the line is held. b's QP must also be in ERROR.
   * - away_min_retry
     - The link drops every frame of X. With a retry limit of 1, ``TICK`` 16 and
       an initial RTO of 100 ticks, X resends once and then moves to ERROR with
       RETRY_EXCEEDED.
   * - away_min_resend
     - The link drops the first copy of the packet at offset 4,096, so X's last
       frame is its resend. X stays in RTS and its WRITE completes OK.
   * - away_min_response
     - b READs 12 KB from X, so X's last frames are READ responses. X stays in
       RTS.

Each run has a ``_model`` twin between two reference models, which ignore
classes. The model holds no host transfer, so the twin of
``away_min_modify_translated`` moves X to ERROR after its second frame, and the
twins of ``away_min_modify``, ``away_min_reset`` and ``away_min_nak`` stop at
once, as they cannot fail the line (case M4).

Every RTL run keeps a's port 100.0 % busy (``make test``, or
``ONLY='away_.*' bash dv/tests/run.sh``), and each takes 4 to 6 s of processor
time.

A share written before a refill
-------------------------------

``share_write_min`` and ``share_write_be`` (``dv/tb/tb_tests_sharewrite.cpp``)
write a class share just before a refill of its class. Every class is off at both
ends but class 2 (A, share 255) and class 5 (B, share 1), both minimum or both
best effort. QP Y of class B sends 1 MB WRITEs at MTU 1,024 throughout, with host
reads of 1 to 100 cycles and an ACK for every second packet. In each of 68 trials,
a writes share 255 to B d cycles after the last beat of one of Y's frames, for d
from 0 to 67, and 20 cycles later QP X of class A posts a 32 KB WRITE at MTU 4,096.
Once it completes, B goes back to share 1, and 16 of Y's frames pass before the next
trial, so that B spends a whole quantum.

A refill takes its multiple and its quanta from the same shares, and B's deficit
is above minus one of Y's frames (1,158 bytes) before any refill, so no refill
gives B more than one quantum of share 255 (16,320 bytes). A's deficit is above
-4,230 bytes, so X's eight frames need at most three refills. Up to the end of X's
last frame the line then carries at most the 36,864 bytes of Y already admitted
and one frame more, four quanta of B and one frame more, and X's 33,840 bytes,
138,300 bytes or 4,249 cycles of line. With 600 cycles allowed for X's doorbell,
WQE read and payload reads (``--slack``), every trial must end within 4,849
cycles of the post. Both RTL runs end every trial within 3,389 cycles and take
about 60 s of processor time each (``make test``). A refill that paired the
multiple of share 1 with the quantum of share 255 would give B up to the ceiling
of the class deficit and hold X for some 18,000 cycles.

Unit testbenches
----------------

Each unit with a testbench of its own has a ``run.sh`` in ``dv/unit/<unit>``, run
from the repository root, which works in ``<unit>`` under the build folder
(``BUILD``, ``build`` by default). It builds the unit's model under Verilator with
``--assert`` and the unit's bound checkers, runs the tests at most ``JOBS`` at a
time, prints each test's result and ends with ``N passed, N failed``. Test names
given as arguments run those tests alone and build only the models they need,
for example ``bash dv/unit/sq/run.sh go_back rdnak_axi``. A name that the suite
does not know fails the run. ``COVERAGE=1`` adds ``-f dv/unit/coverage.vc`` to
every build, and the counts go to ``VDL_COVERAGE_DIR``.

Outside the common unit, coverage builds also read ``dv/unit/coverage_trees.vlt``,
which switches coverage off in ``vdl_pri_enc`` and ``vdl_find_next``. Every node of
those trees counts a branch, and with them counted the vdl_sq test ``window``
took 16.3 s of processor time against 1.7 s without coverage. The common unit
testbench keeps them on and counts their lines and branches.

Every test runs in a process of its own, with the arguments and seeds it has in
the whole suite, so a test named alone runs exactly as it does in ``make test``.
The vdl_ctx, vdl_dma, vdl_host, vdl_loss, vdl_obs and vdl_tmr testbenches hold a
table of cases in one program. Their ``run.sh`` reads the case names from that
table and starts the program once per case with ``CASE`` set. Note that a case
written in another form than the table's is not found, and so never runs.

Each model is built once per run. Where several testbenches drive the same RTL,
the first one is built with the model, and the others are compiled and linked
to the same objects through ``dv/unit/link.mk``, which reads the model's own
makefile and so keeps its compiler flags. vdl_sq has five such testbenches,
vdl_sq_cmpl two and vdl_obs three, of which the remote_bitbang server of
``openocd_snapshot`` runs with the assertions of the unit build. The WQE fetch
tests drive vdl_sq_fetch alone, so they have a model of their own. The common
unit builds one model per block and size, 22 in all, and compiles the Verilator
runtime, with its coverage part, once for all of them.

A unit test passes only if it printed its pass line and its program exited with
status 0. A coverage write that fails therefore fails the test. Verilator ends
the program through ``exit()`` when a write fails, and the exit handler of
``dv/unit/cover_write.cpp`` then waited for the lock held by the write, so the
program printed "Aborting..." and hung. The file is now opened first, and a
failure ends the program at once with status 1.

The unit runs are short next to their builds, so the models are compiled at
``-O1`` and the code that runs once (constructors and initial values) at
``-O0``. For vdl_sq, whose 1,024-wide priority encoders and search trees give 10
MB of C++, ``-O2`` took 57 s of processor time on one of the two compile units
against 18 s at ``-O1``, while all vdl_sq tests together took 51 s at ``-O2``. The
vdl_txb sweep is the longest unit run, and ``-O2`` made it 5 % faster, which
does not pay for its build either.

No test, check or assertion was dropped to make the suites faster, and no
measured window changed. The table gives the three longest suites of the last
``make test`` before and after, each run alone with ``JOBS=2`` under ``taskset``
on two cores of the shared eight-core machine, at a load of 20 to 38. The two
vdl_sq runs overlapped in time, and the vdl_txb and vdl_tmr pairs ran one
after the other. The long times of ``make test`` (865 s for vdl_sq, 308 s for
vdl_txb and 271 s for vdl_tmr) come from running at low priority beside the
top-level tests.

.. list-table::
   :header-rows: 1
   :widths: 14 22 22 42

   * - Suite
     - Before (wall, processor)
     - After (wall, processor)
     - What changed
   * - vdl_sq
     - 1,234 s, 739 s
     - 594 s, 327 s
     - one build of vdl_sq instead of five and of vdl_sq_cmpl instead of two,
       ``-O0`` for run-once code, at most ``JOBS`` tests at a time
   * - vdl_txb
     - 111 s, 145 s
     - 158 s, 140 s
     - ``-O0`` for run-once code, at most ``JOBS`` runs at a time
   * - vdl_tmr
     - 69 s, 67 s
     - 82 s, 73 s
     - ``-O0`` for run-once code, one process per case

Only vdl_sq got faster. It was slow because it built the same model five
times. The vdl_txb suite spends two thirds of its time in the sweep of every
payload length at every start offset, about 9 million cycles in eight parts,
and vdl_tmr spends most of its time in one build, so neither has much left to
gain without a smaller test. Their differences above are within the spread of
the shared machine. Note that the old vdl_txb script started all 17 runs at
once, which takes a larger share of two busy cores than two runs do, so its wall
time there looks better than it would on free cores.

Cover points
------------

The runner counts the cover points below over the tests of the suite that have
RTL on at least one side, and names every one that no such test hit. The same names are listed, for the runner, in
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
   * - qps_1024
     - 1,024 QPs were set up on each side
   * - class_exact, class_minimum, class_best_effort
     - QPs ran in a class of that type
   * - pacer_set
     - A QP was paced with ``SET_PACER``
   * - pool_exhausted
     - A class was refused a bitmap block and b counted the POOL drop
   * - pool_class_at_limit
     - A class's pool high-water reached its limit in both banks
   * - protection_key, _pd, _rights, _invalid, _below, _above, _cross,
       _lkey, _lcross, region_contiguous
     - A protection test posted that fault, and built a contiguous region
   * - duplicate_after_invalidate, region_rewrite_under_traffic,
       page_list_read_error, send_waiting_for_receive_wqe
     - The directed case of that name ran to its check
   * - qp_error_by_command, qp_error_by_nak, qp_reused_after_error
     - A QP was sent to ERROR in mid-traffic that way, and one was reused
   * - modify_STATE_done, modify_STATE_refused
     - A MODIFY_QP in each state was carried out, and one was refused
   * - modify_loss_under_traffic, counter_reselect
     - The loss group changed in RTS under traffic, and a counter slot moved
   * - openocd_top_session, snapshot_under_traffic_in_bounds,
       tap_trst_in_snapshot, tap_tms_reset_in_snapshot,
       core_reset_with_tap_mid_snapshot
     - OpenOCD ran against an instance and a busy QP's snapshot was checked,
       and each reset met a snapshot
   * - register_write_first_cycle_after_reset, doorbell_first_cycle_after_reset,
       tap_shift_first_cycle_after_reset
     - That access was presented in the first cycle after a core reset
   * - read_response_lost, read_request_resent
     - A chosen READ response was dropped, and a READ request asked again
   * - rnr_nak, retry_exceeded, tail_drop
     - An RNR NAK was sent, a PSN was resent up to the retry limit, and the
       last packet of a run was lost
   * - ack_by_count, ack_by_time
     - An ACK was sent on the coalescing count, and one on the time
   * - bitmap_second_resend
     - A PSN was resent a second time while the round rule applied
   * - read_source_nak, read_source_rewritten_mid_stream
     - b sent a remote access NAK for a READ whose source check failed, and a
       READ source region was rewritten while its responses streamed
   * - read_request_resent_for_run
     - A READ request was resent after a run of lost responses
   * - receive_write_error, axi_bresp_error
     - A received SEND's placement write got SLVERR, and any write got a
       BRESP error
   * - send_region_rewrite, send_rewrite_packet_after_command,
       send_rewrite_resend_after_command
     - A source region moved to new pages under paced traffic, and a data
       packet and a retransmission left after that command
   * - retransmission_causes_mixed
     - One QP resent PSNs after a sequence NAK and after an RTO
   * - read_jobs_oversubscribed
     - More READ requests reached b at once than it has READ-response jobs
   * - read_jobs_nak
     - b sent a sequence NAK for a READ request that found no READ-response
       job
   * - qp_error_write_requested_before_lands_after
     - A placement beat of a failed QP landed after its error was visible,
       from a burst whose AW came before
   * - read_sink_write_error
     - A READ response's placement write at the requester got SLVERR
   * - completion_behind_slow_read
     - Another QP's CQE appeared while a READ waited for its slowed placement
       writes

Coverage
--------

``make coverage`` runs ``dv/coverage.sh``. It runs ``make test COVERAGE=1``
and reports on the data of those runs. In CI the test stage is already that
run, so the coverage stage only merges and reports (``COVERAGE_REUSE=1``). Every
unit testbench is built with Verilator's line coverage (``COVERAGE=1`` in its
``run.sh``) and writes its counts into its own folder under
``build/coverage/unit``. The model writes its counts when it is deleted or when
the program ends, through ``dv/unit/cover_write.cpp``, which is linked only into
coverage builds, so the testbenches need no change for it. Every RTL test of the
top-level suite runs under the coverage build of the two-instance testbench and
writes its own data, which the runner merges into ``build/tests/coverage.dat``.
The counts are merged and reported for the files of ``rtl/vdl.f``, per unit and
in total. The cover points of ``dv/tests/cover_points.txt`` are counted over the
same RTL runs, from ``build/tests/cover_hits.txt``.

The figures therefore come from the whole suite. An earlier version ran 59
chosen top-level tests a second time under coverage, after ``make test``. The
two-instance coverage build leaves ``rtl/common/vdl_pri_enc.v`` out (see
Continuous integration), so that file is counted from the common unit
testbench alone.

The report reads the merged Verilator data itself. A line counts when a line
or branch point spans it, and a branch is one arm of an ``if``, a ``case`` or a
conditional operator, told apart by its line, column and arm. Each counts once,
however many instances and parameter sets of its module there are, and is hit
when any test hit it in any of them. Verilator's lcov output lists every
instance of a point apart, so a branch that only the unit testbench reaches
shows there as missed in the top-level instances. We therefore do not use it.

Exclusions are listed in ``dv/coverage_exclusions.txt``, one per line, as a
file, a line or line range, and the reason. The report prints every exclusion
with the number of lines and branches it removed, and fails on one that
removes nothing. The two entries are the constant functions in the RAM wrappers that
choose the macro tiling (78 lines and 4 branches). They run only at elaboration, so simulation never
counts them.

The report fails when lines or branches are below 90 %, when a cover point of
the test plan is not hit, when an exclusion matches no point, and when a shipped
file that holds logic (a procedural block or a continuous assignment) has no
coverage point. A file of instances alone, such as ``vdl_top.v``, is named but
passes. The run also fails when a unit or the top-level tests write no coverage
data, when the merge fails, and when the report meets a line it cannot parse, no
cover point counts or no shipped RTL file.

The split by unit below is of the last CI run, of commit ``1312854``, whose test
stage ran the whole suite with coverage (see Continuous integration). Its totals
are in the README (Measured results). Cover points are counted over the top-level
RTL runs.

.. list-table::
   :header-rows: 1
   :widths: 22 26 26

   * - Unit
     - Lines
     - Branches
   * - common
     - 164 of 164, 100.0 %
     - 94 of 94, 100.0 %
   * - ctx
     - 778 of 778, 100.0 %
     - 288 of 288, 100.0 %
   * - dma
     - 230 of 230, 100.0 %
     - 122 of 122, 100.0 %
   * - host
     - 434 of 438, 99.1 %
     - 120 of 124, 96.8 %
   * - loss
     - 188 of 188, 100.0 %
     - 91 of 92, 98.9 %
   * - mpt
     - 459 of 460, 99.8 %
     - 274 of 276, 99.3 %
   * - obs
     - 289 of 289, 100.0 %
     - 123 of 124, 99.2 %
   * - rxo
     - 698 of 706, 98.9 %
     - 367 of 374, 98.1 %
   * - rxp
     - 267 of 267, 100.0 %
     - 89 of 90, 98.9 %
   * - sched
     - 437 of 437, 100.0 %
     - 188 of 192, 97.9 %
   * - sq
     - 1,706 of 1,720, 99.2 %
     - 751 of 764, 98.3 %
   * - tmr
     - 292 of 292, 100.0 %
     - 132 of 132, 100.0 %
   * - txb
     - 230 of 231, 99.6 %
     - 119 of 120, 99.2 %
   * - All of ``rtl/vdl.f``
     - 6,172 of 6,200, 99.5 %
     - 2,758 of 2,792, 98.8 %

The run hit all 124 cover points. ``vdl_top.v`` holds only instances and is
named as a file with no points. ``vdl_rxo_rdjob.v`` held its fence check in
continuous assignments, which Verilator's line coverage does not count unless they
contain a conditional operator, so the fence hold is written as one and counts as a
line and two branches. ``make coverage`` writes every missed branch to
``build/coverage/missed_branches.txt``.

Mutants
-------

``make mutants`` runs ``dv/mutants/run.py`` over the 30 planted faults in
``dv/mutants/mutants.tsv``. A row gives the unit, the RTL line, its old and new
text and the test that kills the fault, as a unit script and a test name
(``dv/unit/sq/run.sh go_back_una``). For each row the script copies ``rtl``,
``dv`` and ``sw`` to ``mutants/<id>`` under the build folder, rewrites the line
there and runs that one test with ``BUILD`` set to the copy's own ``build``
folder, so the test builds the one model it needs there. A failing test kills
the mutant, and so does the test's own cycle watchdog, since it fails the test. A mutant
that does not build, a test name the suite does not know, a run without a
result line and a run past the wall-clock limit of 900 s
(``MUTANT_TIME_LIMIT``) are failures of the run, never kills. The build logs are
searched for compiler and Verilator errors apart from the test output, because a
failed assertion prints ``%Error`` too. Only units listed in
``dv/mutants/admitted.txt`` take part. Mutant ids on the command line
(``python3 dv/mutants/run.py M08 M15``) run those rows alone.

Mutants run side by side, one per job of ``JOBS``, and each builds its model with
one job, so a run takes ``JOBS`` cores. The vdl_sq mutants start first, because
their builds take longest. A killing test must pass on the unchanged RTL. The
unit suites run every test alone, as the mutant runs do, so ``make test``
shows that.

Each test in the table was picked from a run of the whole unit suite against the
mutant with one job, ``python3 dv/mutants/run.py --suite <id>``, which keeps the
logs of every test under ``build/mutants/<id>/build``. The test is the first in
the suite's order that failed. A row drawn later with a whole suite in its test
column runs that suite until its test is picked in the same way. In that run the
20 tested mutants took 1,266 s with ``JOBS=3`` at a load of about 38, and every
one of them was killed. M07 (``ready_after_valid``), M16 (``commands``) and M31
(``tap`` and the TAP path cases) were caught by one or two tests each.

A mutant that no input sequence from reset can tell apart from the RTL has no
test that can fail. It is listed in ``dv/mutants/equivalent.tsv``, and its eqy
proof in ``dv/mutants/equiv/<id>`` runs instead of the test
(``dv/mutants/equiv/run.sh <id>``). RAMs are read through a stand-in of the
wrapper whose array is a black box, so their contents stay uninterpreted. Up to
two survivors may be waived with a reason in ``dv/mutants/waivers.tsv``. Their
test column names the whole unit suite, which they survived. A full run lists
them as waived without running them, and naming one on the command line runs
it against that suite. A survivor with neither a killing test nor a finished
proof goes in ``dv/mutants/known_issues.tsv`` and is reported, not passed.

The eight proofs take 160 to 650 s each on eight cores and about twice that on
two, more than every test of the other mutants together, so a proof is run only
when what it reads has changed. ``dv/mutants/proofs.tsv`` holds, for each proof,
a SHA-256 over its mutant row, ``rtl/include``, ``rtl/common``, the folder of
the mutant's unit, the proof's own folder and scripts, and the prover's version.
``make mutants`` compares the hash of the present tree with it and reports a match
as "proved, inputs as at its recorded pass", and runs every other proof, with a
limit of 2,400 s each. A proof that passes writes its line to
``build/mutants/proofs.tsv``, and the line is copied into ``dv/mutants/proofs.tsv``
by hand, so only a pass that was seen is ever recorded. ``MUTANT_PROVE_ALL=1``
runs every proof whatever its hash. The lines in the file now were computed on
the present tree after all eight proofs had passed on the same files in the CI
run (M06 652 s, M08 158
s, M14 312 s, M15 484 s, M17 499 s, M19 379 s, M25 247 s, M30 258 s, eight jobs).

Several proofs do not finish on the whole unit, so they are cut down in one of
three ways, and each proof file states which.

- A ``sizes`` file next to the proof lists constants to change, and
  ``run.sh`` reads both designs from copies with those values. The argument of
  each such mutant does not depend on the constant.
- Where the changed signal leaves its unit without its valid, a wrapper in the
  proof's folder stands for the consumer and passes the signal on only with its
  valid. That the consumer reads it only then is taken from its RTL, which the
  proof does not read.
- A module that the mutant does not touch is a black box, the same in both
  designs, so only its inputs are proved equal.

.. list-table:: Equivalence proofs
   :header-rows: 1

   * - Mutant
     - Why it cannot be seen
     - What the proof covers
   * - M06
     - ``burst_left_m1`` is reloaded by every command before a beat carries it
     - ``vdl_dma_pack``
   * - M08
     - the extra consumer index reads happen while the scanner is not leaving
       idle, and the scanner takes only the word read as it leaves idle
     - ``vdl_rxo_cmpl`` with a wrapper in place of the two flush tables of
       ``vdl_rxo_qp``, 16 QPs and 8 completion records (``formal/m08/run.sh``)
   * - M14
     - a beat taken while ``tvalid`` is low keeps ``beat_valid`` low, and
       ``vdl_rxp_buf`` reads the beat, its byte count and the chunk claim only
       with ``beat_valid``
     - ``vdl_rxp_parse`` behind such a wrapper, CRC unit as a black box
   * - M15
     - ``read_left`` is loaded by every read request before the reader uses it
     - ``vdl_rxp_buf``, 32 buffer chunks
   * - M17
     - ``cfg_done`` is high only in the first cycle after reset, while the
       command block is idle and no CQ setup is requested
     - ``vdl_host`` with the AXI-Lite and register blocks as black boxes, 16 QPs
       and 4 CQs
   * - M19
     - only bits 12:0 of ``first_len_s2`` are used, and the mutant changes bit
       21 and up
     - ``vdl_mpt`` with its cache, miss and line units as black boxes
   * - M25
     - ``e1_class`` is used only with a counted event, and none reaches stage 1
       in the first cycle after reset
     - ``vdl_obs_bank``
   * - M30
     - ``event_qpn_s1`` reaches the tables and the release only with its valid,
       which is low after reset, and ``vdl_sched`` reads ``release_qpn`` only
       with ``release_valid``
     - ``vdl_sched_pacer`` behind such a wrapper, 16 QPs

The four proofs added last (M14, M15, M17 and M30) were first run row by row
with ``python3 dv/mutants/run.py <id>``, one at a time: M14 in 87 s, M15 in
221 s, M17 in 205 s and M30 in 85 s. ``dv/mutants/known_issues.tsv`` lists no
mutant, since M08 is proved as well.

M08 is proved by a Yosys equivalence run of its own (``formal/m08/run.sh``),
because the partitioned proof could not close the scanner partition by induction. A
wrapper stands in for the two flush tables of ``vdl_rxo_qp`` with their writes left
free, and the three read enables and the words they read are left unmatched, so
every other net is proved equal. It passes in 24 to 41 s at 16 QPs and 8 records,
and the same script passed once on the full-size RTL in 450 s. A control mutant that
really differs (no read for odd QPs) leaves 42 checks open.

The last whole ``make mutants`` is the mutants stage of the CI run (see
Continuous integration). It passed all 30 rows: 20 killed, 8 proved equivalent
from their recorded passes in ``dv/mutants/proofs.tsv``, and 2 waived. The table
below gives that result for each row and the time from the last run that timed
every row. That run was made with ``JOBS=3`` under ``taskset -c 0,1,2`` at a load
of 31 to 38, while the proof limit was still 900 s. It took 1,845 s of wall time
and 2,231 s of processor time. M06 and M15 ran past that limit, which failed the
run, and the limit is 2,400 s since. The 20 killing tests took 34 to 153 s each,
1,444 s together, nearly all of it in the model builds. The eight proofs took
3,917 s together, so the proofs set the length of any run that has to prove
them. Run alone afterwards, at a load of about 20, M15 was proved in 408 s and
M06 in 485 s, and M13 was killed by ``good`` in 43 s.

The runner before this change ran every mutant against its whole unit suite and
was never timed whole. The whole suites, already sped up as above, took 1,266 s
for the 20 tested mutants alone in the pick run, against 1,444 s of summed test
time now spread over three jobs. With every proof taken from its recorded pass,
the mutants stage of CI takes a few minutes (Measured times under Continuous
integration).

.. list-table:: Mutant results
   :header-rows: 1
   :widths: 10 10 44 12 24

   * - Mutant
     - Unit
     - Test or proof
     - CI run
     - Timed run
   * - M01
     - ctx
     - ``random_1`` of ``dv/unit/ctx/run.sh``
     - killed
     - 66 s
   * - M02
     - ctx
     - ``random_1`` of ``dv/unit/ctx/run.sh``
     - killed
     - 73 s
   * - M03
     - ctx
     - ``random_1`` of ``dv/unit/ctx/run.sh``
     - killed
     - 81 s
   * - M04
     - dma
     - ``smoke`` of ``dv/unit/dma/run.sh``
     - killed
     - 67 s
   * - M05
     - dma
     - ``smoke`` of ``dv/unit/dma/run.sh``
     - killed
     - 69 s
   * - M06
     - dma
     - proof, ``dv/mutants/equiv/M06/M06.eqy``
     - proved
     - past 900 s, 485 s alone
   * - M07
     - rxo
     - ``ready_after_valid`` of ``dv/unit/rxo/run.sh``
     - killed
     - 86 s
   * - M08
     - rxo
     - proof, ``formal/m08/run.sh``
     - proved
     - 84 s
   * - M09
     - rxo
     - ``write_one_qp`` of ``dv/unit/rxo/run.sh``
     - killed
     - 81 s
   * - M10
     - txb
     - ``write_ack`` of ``dv/unit/txb/run.sh``
     - killed
     - 74 s
   * - M11
     - txb
     - ``write_ack`` of ``dv/unit/txb/run.sh``
     - killed
     - 54 s
   * - M12
     - txb
     - ``write_ack`` of ``dv/unit/txb/run.sh``
     - killed
     - 61 s
   * - M13
     - rxp
     - ``good`` of ``dv/unit/rxp/run.sh``
     - killed
     - 43 s (run alone)
   * - M14
     - rxp
     - proof, ``dv/mutants/equiv/M14/M14.eqy``
     - proved
     - 343 s
   * - M15
     - rxp
     - proof, ``dv/mutants/equiv/M15/M15.eqy``
     - proved
     - past 900 s, 408 s alone
   * - M16
     - host
     - ``commands`` of ``dv/unit/host/run.sh``
     - killed
     - 69 s
   * - M17
     - host
     - proof, ``dv/mutants/equiv/M17/M17.eqy``
     - proved
     - 844 s
   * - M18
     - mpt
     - ``contig`` of ``dv/unit/mpt/run.sh``
     - killed
     - 52 s
   * - M19
     - mpt
     - proof, ``dv/mutants/equiv/M19/M19.eqy``
     - proved
     - 506 s
   * - M20
     - loss
     - ``random`` of ``dv/unit/loss/run.sh``
     - killed
     - 34 s
   * - M21
     - loss
     - whole suite
     - waived
     - not run
   * - M22
     - tmr
     - ``tick_lengths`` of ``dv/unit/tmr/run.sh``
     - killed
     - 65 s
   * - M23
     - tmr
     - ``tick_lengths`` of ``dv/unit/tmr/run.sh``
     - killed
     - 56 s
   * - M25
     - obs
     - proof, ``dv/mutants/equiv/M25/M25.eqy``
     - proved
     - 205 s
   * - M27
     - sq
     - whole suite
     - waived
     - not run
   * - M28
     - sq
     - ``go_back_una`` of ``dv/unit/sq/run.sh``
     - killed
     - 145 s
   * - M29
     - sched
     - ``fair`` of ``dv/unit/sched/run.sh``
     - killed
     - 59 s
   * - M30
     - sched
     - proof, ``dv/mutants/equiv/M30/M30.eqy``
     - proved
     - 135 s
   * - M31
     - obs
     - ``tap`` of ``dv/unit/obs/run.sh``
     - killed
     - 46 s
   * - M32
     - sq
     - ``go_back_una`` of ``dv/unit/sq/run.sh``
     - killed
     - 153 s

Continuous integration
----------------------

``.ci/run`` installs the Debian packages that the tests use and then runs the
stages below, each with its log in ``build/ci``. ``make ci`` runs the same
stages without the install. At the end it prints every stage's result and wall
time, with the end of the log of each stage that failed, and it exits non-zero
if any stage failed. A stage that cannot run, for example for a missing tool,
a missing result line or coverage data that are not of a whole run, fails.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Stage
     - What runs
   * - lint, elab
     - ``make lint`` and ``make elab``, one core each, beside the test stage
   * - test
     - ``make test COVERAGE=1``, which runs every unit testbench and the whole
       top-level suite, each testbench built once with line coverage
   * - coverage
     - ``make coverage COVERAGE_REUSE=1``, which merges and reports the data the
       test stage wrote, without simulating again
   * - formal, mutants
     - ``make formal`` beside ``make mutants`` and the coverage report. A
       formal proof or a mutant proof runs only when what it reads has changed
       since its recorded pass, so the mutant tests take most of the cores

We simulate once. The test stage builds the two-instance testbench only with
coverage, and that build runs every RTL test. The unit suites get ``COVERAGE=1``
and their own data folder in ``build/coverage/unit``. When every suite has
written data and the whole top-level suite ran, ``dv/run_all.sh`` leaves
``build/coverage/whole_run.txt``, and the coverage stage refuses to report
without it. ``make coverage`` on its own runs ``make test COVERAGE=1`` first, so
its figures also come from the whole suite.

The coverage build is compiled like the test build, with ``-O2`` for the code
that runs every cycle and ``-O0`` for the run-once code, and Verilator groups
the generated files into one compile per job. With coverage on every file it
ran eight times slower than the test build, for one reason we could find. Verilator
turns each arm of a conditional operator into a counted branch, and
``rtl/common/vdl_pri_enc.v`` has one in every node of its search tree. The 1,024-QP
searches of the timer wheel and the SQ are evaluated every cycle, and line 49 of
that file took 68 % of all counter increments. ``dv/tests/coverage.vlt`` therefore
turns coverage off for that file in the two-instance build. Its lines and branches
are counted from the ``pri_enc`` and ``find_next`` cases of the common unit
testbench instead, whose data are merged with the rest. We ran ``loss_bitmap``
(17,591 cycles) with each build side by side on the loaded machine, and counted the
instructions of one short run (10,085 cycles) under callgrind, which the load does
not change. The compile times are processor times with three jobs, without the
harness objects.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Two-instance testbench
     - Compile
     - ``loss_bitmap``, against the test build beside it
     - Short run
   * - Test build, no coverage
     - 724 s, measured earlier with two jobs
     -
     - 3.99 G instructions
   * - Coverage on every file
     - about 20 min
     - 45 s against 5.5 s
     - not run
   * - Coverage without ``vdl_pri_enc.v`` (CI)
     - about 15 min
     - 8.3 s against 8.7 s
     - 5.15 G instructions

A second pair, ``link_faults``, took 14.7 s against 9.1 s, so processor times
on the loaded machine vary by tens of percent. In the short run 0.44 G of the
coverage build's instructions register the coverage points at start-up, so a
cycle costs about 18 % more than in the test build. That costs less than a second
build and a second simulation of the suite, so CI builds the testbench only with
coverage.

Every top-level test runs under the wall-time limit ``TEST_TIMEOUT`` (1,800 s)
as well as its own cycle watchdog (``cycles``) and stall limit
(``stall_limit``). The longest tests take about 210 s of processor time in the
test build and up to 226 s under coverage, so on two cores, sharing each with a
unit build at low priority, they keep a margin of more than five. On the loaded
machine they got a third of a core and took about 700 s, still well inside it.
A test cut short by the limit fails, even when it is listed as a known issue.

Run sizing
~~~~~~~~~~

Each run is as long as what it must show. The three ``long_loss`` runs stop
after 200,000 cycles with a retry limit of 3, which still gives more timeouts
than the limit on each side with UNA moving between them (see READ and loss
recovery). They ran 2,000,000 cycles before and took over a third of the suite's
processor time.

The target 4 runs are sized by the ratio they measure. At 1 % drop, 10,240 data
packets (40 WRITEs of 64 KB) lose about 100, so one needless resend moves the
ratio by about 0.01 and the bound of 1.05 still allows only about five. That
resolves the target, and the three runs print their figures on the same
traffic. With 80 WRITEs they took about 300 s of processor time each, the most
of any test. With 40, ``make test ONLY=loss_target`` took 155 s
(``loss_target_bitmap``, 100 resent for 100 dropped), 176 s
(``loss_target_dupack``) and 115 s (``loss_target_timeout``) under the coverage
build. The model-only runs beside them (``loss_target_*_model``) cost little
and keep 80 WRITEs.

The longest runs after them are the other target runs, which keep their
measured windows: ``qps_target3`` and ``qps_target3_short`` (about 130 s), the five
``qps_target2`` runs (about 110 s) and ``goodput`` (65 s). Of the rest, each
long one is sized by what it must reach. ``qps_kinds`` (100 s) measures the
class kinds and the pacer over the same 200,000-cycle window as target 2.
``qps_many_acks`` (90 s) must bring up all 1,024 QPs, ``qps_pool_exhaustion``
(70 s) must fill the bitmap pool from 256 QPs, and ``read_jobs_share`` (85 s)
already runs six READs on each of 48 QP pairs. These times are processor times
of the test build from one whole ``make test`` on the loaded machine.

Processor time
~~~~~~~~~~~~~~

On two cores CI is bound by its processor time, and on eight cores nearly so,
because every test is short next to a stage. We therefore cut processor time
and measured each change by the processor seconds (user and system) of what it
changes, with ``/usr/bin/time`` or the runners' own ``cpu`` figures, which the
load stretches far less than wall time. They still vary by tens of percent on
the shared machine. The table lists what changed since the previous whole run, which
took 37 minutes 21 seconds on eight cores.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Part
     - Change
     - Processor time
   * - ``make formal``
     - A proof runs only when its inputs changed (``doc/formal.rst``)
     - 800 s for the ten proofs (``make formal`` with ``FORMAL_JOBS=1``),
       23 s when every proof is recorded, with the 27 simulator runs
   * - ``loss_target_*``
     - 40 WRITEs in place of 80 (Run sizing)
     - 446 s for the three (``make test ONLY=loss_target COVERAGE=1``),
       against 911 s in the whole run
   * - Common unit
     - The coverage part of the Verilator runtime is compiled once, not in
       each of the 22 models
     - 262 s for the suite, and each model compiled 6 s of runtime before
   * - vdl_obs unit
     - The OpenOCD server links the unit's model in place of a second build
     - 54 s for the suite
   * - Unit suites
     - Started longest first, by ``dv/unit/suite_times.txt``
     - 1,433 s for the 13 suites, each ``run.sh`` run alone as ``make
       test COVERAGE=1`` runs it, with ``JOBS=1``
   * - ``make mutants``
     - None. The proofs were already run only on changed inputs (Mutants)
     - 1,061 s for the 20 mutant tests and the eight recorded proofs, run in
       two halves by mutant id with ``JOBS=1``. The longest mutant took
       112 s

The coverage build of the two-instance testbench took 838 s with one compile
unit and 856 s with four. We ran Verilator with ``--output-groups`` 1 and 4
and the flags of ``dv/tests/run.sh``, then its makefile, without the harness
objects. The number of compile units, which follows ``JOBS``, therefore costs
nothing measurable and was left alone. The build of ``make test ONLY=goodput
COVERAGE=1 JOBS=1``, harness objects included, took 552 s earlier in the day,
which shows how far the load moves these figures.

Measured times
~~~~~~~~~~~~~~

``.ci/run`` ran twice on clean clones of commit ``1312854`` with an empty HOME,
first with ``JOBS`` left to the eight-core machine, then under ``taskset -c 0,1``,
while nothing else ran. Both ran the formal proofs and mutant proofs from their
recorded passes.

.. list-table::
   :header-rows: 1
   :widths: 30 22 22 26

   * - Stage
     - Eight cores
     - Two cores
     - Note
   * - Package install
     - 5 s
     - 3 s
     - packages already on the machine
   * - lint, elab
     - 31 s and 5 s
     - 44 s and 6 s
     - beside the test stage
   * - test, with coverage
     - 739 s
     - 2,768 s
     - 863 passed, 0 failed, with 23 listed known failures. The top-level
       suite took 4,066 processor-seconds on eight cores.
   * - coverage report
     - 8 s
     - 11 s
     - 124 of 124 cover points hit, beside formal and mutants
   * - formal
     - 78 s
     - 174 s
     - 37 passed
   * - mutants
     - 89 s
     - 348 s
     - 30 passed
   * - Whole ``.ci/run``
     - 13 min 54 s
     - 51 min 59 s
     - 99 min of user and 4 min of system processor time on eight cores

Lint, elab and test thus miss the aim of about ten minutes on eight cores,
because the top-level suite alone needs more processor time than eight cores
give in ten minutes. The whole run meets its aims of 30 minutes on eight cores
and 90 on two.

Netlist equivalence and gate-level runs
---------------------------------------

These are release checks, and like layout they run outside CI. ``make equiv``
proves each synthesized block equal to its RTL, and ``make gls`` runs the
synthesized ``vdl_top`` from X through reset and through one top-level test.

Equivalence
~~~~~~~~~~~

``make equiv`` takes every unit and every common block that ``make synth``
synthesizes on its own, at the same sizes and parameters, and synthesizes it once
more. That run also writes synthesis' inner stages, which the equivalence
checker uses as hints, and gives the same netlist as ``make synth``, except for
``vdl_sq``, which is proved in parts as described below. The
reference is the RTL read with ``VDL_RAM_MACROS`` defined, so each wrapper holds
the same RAM tiles as the netlist. The tiles are boxes in both designs and are
compared at their pins, and their contents are not modelled. The routed netlist of
each block of the layout table from ``make pnr`` is proved against the same reference
(``make equiv-routed``), and ``syn/README.rst`` lists the routed netlists proved so far.

The claim is the one that suits datapath registers without reset. Registers
need not pair one to one, and every power-up state of the netlist must behave
as some power-up state of the RTL. Where the RTL leaves a value open (an
explicit x, or a read past the end of a vector) the netlist may take any value,
and the result line says so for each block where that applied. ``vdl_obs`` has
the core clock and ``tck``, so the check's rule against glitches on clocks and
clears is off there and the crossings between the two clocks are not checked.
Only a proof counts: a difference, an undecided result, a run past the budget
of 1,800 s or a tool error fails the block. The whole ``vdl_top`` is not proved
as one design but unit by unit, so the logic that the top
adds (the reset synchronizer and the wiring between units) is not checked.

``vdl_sq`` is proved in parts, because its flat netlist (369,421 cells) is past
the checker's reach. On the older tree its flat check used the whole budget of
1,800 s and left 139,739 compare points undecided (the first of them
``sq_ctx_drained_qpn``). We now check the top module of ``vdl_sq`` with its
seven children (``vdl_sq_main``, ``vdl_sq_fetch``, ``vdl_sq_prep``,
``vdl_sq_rdjob``, ``vdl_sq_issue``, ``vdl_sq_cmpl`` and ``vdl_sq_retx``) kept as
black boxes in both the RTL and the netlist. The checker compares every input
pin of each box and takes the box outputs as free inputs, so this check covers
all the logic of ``vdl_sq.v`` itself, with its RAM wrapper and priority encoder,
for any behaviour of the children. Each child is then synthesized and checked on
its own. A child's check covers everything below it, for example ``vdl_sq_txq``
inside ``vdl_sq_issue``. The children take no parameters from ``vdl_sq``, so
each one is built at the size that the unit uses. Together the eight checks
prove the netlist made of the top's netlist with each box filled by its child's
netlist, which ``make equiv-sq`` writes to ``build/equiv/sq/netlist.v``.
Synthesis does not optimize across the boxes, so this netlist differs from the
flat one of ``make synth``, and the flat netlist itself is not proved.

Every result below is from this version of the RTL. The first full run was made
on an older tree, before the last changes to ``vdl_sched``, ``vdl_sq``,
``vdl_rxo`` and ``vdl_loss``, and also to ``vdl_ctx``, ``vdl_rxp``, ``vdl_txb``,
``vdl_tmr`` and the common wrappers ``vdl_skid`` and ``vdl_ram_1r1w``, which
every unit instantiates. All of its results have been replaced. The first table
gives the units and common blocks and the second the parts of ``vdl_sq``. The
check time is the checker's own wall time on the shared 8-core machine, at the
number of threads given, and the cell counts are those of the check's own
synthesis. With registers free, the compare points are the block's outputs and
the input pins of its boxes. The runs with one thread were made while other jobs
had the machine. Most units read a constant x or a vector past its end
somewhere, and for those the open values were taken as don't care. The
``vdl_sched`` row is of commit ``5dcd471``, which registers the unit's class
settings, backlog flag and time base at its inputs.

.. list-table::
   :header-rows: 1
   :widths: 26 11 12 11 10 9 21

   * - Block
     - Cells
     - Compare points
     - Result
     - Check (s)
     - Threads
     - Open values as don't care
   * - ``vdl_ctx``
     - 55,217
     - 18,336
     - proved
     - 68
     - 3
     - yes
   * - ``vdl_dma``
     - 71,520
     - 12,259
     - proved
     - 37
     - 3
     - yes
   * - ``vdl_host``
     - 100,505
     - 4,100
     - proved
     - 47
     - 3
     - yes
   * - ``vdl_sched``
     - 208,717
     - 5,854
     - proved
     - 536
     - 2
     - no
   * - ``vdl_txb``
     - 47,482
     - 4,222
     - proved
     - 147
     - 1
     - yes
   * - ``vdl_rxp``
     - 90,836
     - 13,961
     - proved
     - 50
     - 3
     - yes
   * - ``vdl_mpt``
     - 182,482
     - 65,887
     - proved
     - 81
     - 3
     - no
   * - ``vdl_rxo``
     - 127,637
     - 15,445
     - proved
     - 97
     - 3
     - yes
   * - ``vdl_loss``
     - 17,541
     - 4,061
     - proved
     - 51
     - 1
     - yes
   * - ``vdl_tmr``
     - 72,368
     - 14,080
     - proved
     - 492
     - 1
     - yes
   * - ``vdl_obs``
     - 81,663
     - 16,706
     - proved
     - 41
     - 3
     - yes (two clocks, see above)
   * - ``vdl_crc32_64``
     - 7,574
     - 33
     - proved
     - 81
     - 1
     - no
   * - ``vdl_find_next`` (1,024)
     - 5,261
     - 11
     - proved
     - 17
     - 1
     - no
   * - ``vdl_pri_enc`` (1,024)
     - 1,858
     - 11
     - proved
     - 7
     - 1
     - no
   * - ``vdl_rr_arb`` (8)
     - 52
     - 11
     - proved
     - 6
     - 1
     - no
   * - ``vdl_fifo`` (64 x 8)
     - 1,869
     - 70
     - proved
     - 7
     - 1
     - no
   * - ``vdl_fifo_ram`` (512 x 128)
     - 7,911
     - 1,690
     - proved
     - 15
     - 1
     - no
   * - ``vdl_skid`` (512)
     - 3,099
     - 514
     - proved
     - 8
     - 1
     - no
   * - ``vdl_ram_1p`` (64 x 1,024)
     - 302
     - 656
     - proved
     - 6
     - 1
     - no
   * - ``vdl_crc32_64``, routed
     - 8,414
     - 33
     - proved
     - 27
     - 3
     - no

The parts of ``vdl_sq`` are all proved, and the netlist made of them has
396,538 cells:

.. list-table::
   :header-rows: 1
   :widths: 26 11 12 11 10 9 21

   * - Block
     - Cells
     - Compare points
     - Result
     - Check (s)
     - Threads
     - Open values as don't care
   * - ``vdl_sq`` top (children as boxes)
     - 16,724
     - 15,734
     - proved
     - 45
     - 1
     - no
   * - ``vdl_sq_main``
     - 22,177
     - 2,484
     - proved
     - 112
     - 1
     - no
   * - ``vdl_sq_fetch``
     - 4,460
     - 3,062
     - proved
     - 11
     - 1
     - no
   * - ``vdl_sq_prep``
     - 27,788
     - 32,455
     - proved
     - 54
     - 1
     - no
   * - ``vdl_sq_rdjob``
     - 22,413
     - 4,324
     - proved
     - 42
     - 1
     - no
   * - ``vdl_sq_issue``
     - 97,071
     - 35,792
     - proved
     - 102
     - 3
     - yes
   * - ``vdl_sq_cmpl``
     - 51,323
     - 43,469
     - proved
     - 190
     - 1
     - no
   * - ``vdl_sq_retx``
     - 154,589
     - 8,237
     - proved
     - 194
     - 3
     - no

In its first run ``vdl_tmr`` ended without an answer after 4 s, because the head
table of ``vdl_tmr_wheel`` was built 1,024 words deep for the wheel's 768 slots.
Synthesis dropped the two RAM tiles above slot 767, which the logic reached only
through reads of ``head_valid`` past its end, and the checker found two tiles of
the reference with no partner in the netlist. The table is now sized to its 768
slots.

Gate-level runs
~~~~~~~~~~~~~~~

``vdl_top`` has no size parameters (its only parameter is ``IDCODE``), so the
gate-level runs use the full-size netlist of ``make synth-top``. The cells run on
the PDK's RVT models and the tiles on our own models in ``syn/models``. ``make gls``
runs the reset check on the netlist, then builds the top-level testbench with the
netlist as side a and runs each test of ``GLS_TESTS`` through it. It passes only
if the reset check and every test pass, and a step that did not run (a test after a
failed build, or a name missing from ``dv/tests/tests.txt``) counts as failed.

The reset check (``syn/gls/vdl_reset_check.sv``) runs one instance in four
states, so every register and RAM word starts at X. The inputs are held idle at
known values, ``rst_n`` and ``trst_n`` are low for 16 cycles, and then the run
goes on for 4,608 cycles, the init sweep and 512 more. It checks the reset rule
of the specification (every AXI and stream output low while ``rst_n`` is low)
and then, in every cycle after reset, that each control output is known:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Group
     - Outputs
   * - Host memory
     - ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_wlast``, ``m_axi_bready``,
       ``m_axi_arvalid``, ``m_axi_rready``
   * - Registers
     - ``s_axil_awready``, ``s_axil_wready``, ``s_axil_bvalid``,
       ``s_axil_arready``, ``s_axil_rvalid``, ``irq_cq``, ``irq_err``
   * - Line
     - ``tx_axis_tvalid``, ``tx_axis_tlast``, ``rx_axis_tready``
   * - TAP
     - ``tdo_en``

It also checks that ``rx_axis_tready`` is high once the sweep has ended.

The test runs build the top-level testbench with the netlist as side a and the
RTL as side b, so the two sides talk to each other through the link model and
the reference model checks both. The simulator runs this build in two states, as
Verilator does, so side a starts from the harness's seeded random values rather
than from X. The X check is the reset run. ``GLS_TESTS`` holds ``write_basic``
(WRITE and WRITE with immediate from a to b), ``write_both`` (the same both ways)
and ``read_send_basic`` (WRITE, WRITE with immediate, SEND and READ both ways at
MTU 1,024, with 8 READ requests on the line in the run below), and
``make gls GLS_TESTS='<names>'`` runs others.

The results below are from one ``make gls`` on the RTL of commit ``55e5199``,
whose RTL is the tree's, with the netlist of ``make synth-top`` on the same RTL,
whose size is in the README (Measured results). Times are from the shared 8-core machine, with other jobs running,
and processor time is user and system time of the step and everything it started.

.. list-table::
   :header-rows: 1
   :widths: 30 12 20 38

   * - Step
     - Result
     - Wall / processor (s)
     - Figures
   * - Reset check
     - passes
     - 49 / 90
     - every output low in reset and every control output known for the 4,608
       cycles after it, 3.3 GB peak
   * - Testbench build
     - done
     - 69 / 192
     - 9.8 GB peak
   * - ``write_basic``, seed 21
     - passes
     - 65 / 65
     - 17,573 cycles, 87 frames
   * - ``write_both``, seed 22
     - passes
     - 55 / 55
     - 14,071 cycles, 84 frames
   * - ``read_send_basic``, seed 121
     - passes
     - 46 / 46
     - 12,303 cycles, 91 frames

The same three tests with RTL on both sides, run by ``dv/tests/run.sh`` (the
top-level half of ``make test``) with ``ONLY='write_basic|write_both|read_send_basic'``
on the same commit, gave the same cycle and frame counts, and their packet captures
(``build/tests/<test>.pcap``) are byte for byte those of the gate-level runs
(``build/gls/tests/<test>.pcap``). With RTL on both sides they took 3 s each.

The whole ``make gls`` took 4.9 minutes of wall time and 452 s of processor time,
with a peak of 9.8 GB in the testbench build. Synthesis of the netlist by
``make synth-top`` (``SYN_THREADS=3``) took 4.3 minutes more, on a machine shared
with a layout and test runs.

The reset check passes since the output slice of ``vdl_txb`` clears its data,
keep and last in reset and loads its word only with a transfer. On older
netlists ``tx_axis_tdata``, ``tx_axis_tkeep`` and ``tx_axis_tlast`` were X in
reset and ``tx_axis_tlast`` stayed X after it. ``loss_bitmap`` also passed
through an older netlist and was not run on this one. No other test has run
through the netlist.

Transport rules and their checks
--------------------------------

Several rules of the specification were written down after the tests above, from
the RTL and the protocol model. The table names what checks each one.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Rule (section of the specification)
     - Checked by
   * - Packets of a message that leave before one fails its local check
       (Sending)
     - ``local_prot_tail`` and ``local_prot_tail_model``, and ``prot_local_key``
       and ``prot_local_bounds`` for a WQE whose first packet fails
   * - At most 64 write bursts wait for their responses (Host memory writes)
     - ``completion_isolation``, which saw at most 51, and the bound checker of
       ``vdl_dma_wr`` in every RTL run
   * - No packet held while its QP moves 2^23 PSNs on (Receiving)
     - Nothing. It binds the network, and no test holds a frame for anywhere
       near that many PSNs
   * - No bound on how evenly READ bandwidth is shared (Receiving)
     - ``read_jobs_share`` measures the share against bounds of its own
   * - Duplicate ACKs only outside recovery, and when the count starts again
       (Loss recovery)
     - ``random_1`` to ``random_3`` of ``dv/unit/ctx/run.sh``, which compare
       every ACK op with the bench's model of the context
   * - Round time of bitmap mode (Loss recovery)
     - the same ``vdl_ctx`` cases, and ``bitmap_round`` and
       ``bitmap_round_heavy`` for the spacing of resends on the wire
   * - Rounds across a quiet time of more than 2^31 cycles (Loss recovery)
     - ``bitmap_quiet_wrap`` of ``dv/unit/ctx/run.sh``, which steps the
       timestamp input ahead by more than 2^31 cycles after a closed round,
       after a round that an ACK of older packets left with nothing
       outstanding, and before a QP is set up again, and the bound checker's
       ``a_round_open_outstanding``. No top-level test gets near the wrap,
       because the time base of ``vdl_tmr`` starts at 0 at reset and cannot be
       preset
   * - ACKs, NAKs and READ responses outside UNA to the next PSN change nothing
       (Loss recovery)
     - the same ``vdl_ctx`` cases, which send such ops up to 3 PSNs behind UNA
       and beyond the next PSN. At the top level only the link's duplicates and
       reordering deliver them, with no check of their own
   * - What packets, bytes and early drops count, and under which QP
       (Counters)
     - ``counters_compare``
   * - What pool high-water measures (Counters)
     - the ``vdl_ctx`` and ``vdl_obs`` unit testbenches, and ``qps_target3``
       for its bound
   * - Drained only after the QP's reads have returned and its writes
       completed, and nothing granted in ERROR (Queue pair state machine)
     - ``drain_payload_read``, ``drain_rdresp_read``, ``drain_pgl_read*``
   * - Nothing of the outstanding WQEs completes, is placed or is sent once
       MODIFY_QP to RESET has completed (Queue pair state machine)
     - ``drain_*`` from ERROR, ``reset_rwqe_read``, ``reset_sq_fetch_*`` and
       ``reset_recv_cqe`` from INIT or RTR

Requirements coverage at the top level
--------------------------------------

The table takes the requirements item by item and names the top-level tests that
run each one through ``vdl_top`` against the reference model or the harness's
own checkers. The third column says what those tests check, as read in their
sources under ``dv/tb`` (the conditions of their errors), not from their names.
The last column gives what no test checks, and a gap we closed names the test
that now closes it. The tests added for this table are described after it.

.. list-table::
   :header-rows: 1
   :widths: 18 20 37 25

   * - Item
     - Tests
     - What is checked
     - Gap
   * - 1,024 QPs
     - ``qps_many_acks``, ``qps_drr_1024``
     - Every QP of each side is set up and completes its WRITEs exactly.
       WRITEs with a wrong key among them draw remote access NAKs.
     - None.
   * - 8 classes with guaranteed shares
     - ``qps_target2*``, ``qps_kinds``, ``class_spread``,
       ``qps_classes_high``
     - Shares and Jain's index of classes 0 to 3, class kinds on three
       classes. ``class_spread`` runs one QP pair in each of the 8 classes and
       checks the DSCP of every frame. ``qps_classes_high`` measures the shares
       and Jain's index of classes 4 to 7, one of them exact.
     - Classes 4 to 7 carried no frame before ``class_spread``, and their
       shares were not measured before ``qps_classes_high``, which measures
       them over 60,000 cycles, not the 200,000 of target 2.
   * - 128-PSN window
     - Every test, ``window_edge``, ``read_window``
     - No request leaves with its last PSN 128 or more above the delivered
       cumulative ACK. With every ACK held, exactly 128 new PSNs leave.
     - None.
   * - Loss mode chosen per QP at run time
     - ``loss_*``, ``long_loss_*``, ``loss_mode_change``
     - Each mode completes exactly under loss. The LOSS group changes in RTS
       at both ends every 3,000 cycles while traffic completes exactly.
     - After a change, only completion and memory are checked, not which PSNs
       the new mode resends.
   * - A lossy or misbehaving flow takes no bandwidth or reorder state from
       others
     - ``qps_target3*``, ``rx_isolation*``, ``completion_isolation``,
       ``send_blocking_other_qp``, ``error_storm*``
     - Other classes keep the target 2 bounds with no POOL or BUFFER_FULL
       drop. Other QPs keep their goodput beside slow QPs. QPs beside failing
       QPs complete exactly and stay in RTS.
     - The pool cap of the lossy class is judged by the block's own high-water
       counter.
   * - Ethernet, IPv4 and UDP on a configurable port
     - Every test, ``class_spread``
     - tshark decodes every header and checks the IPv4 checksum.
       ``class_spread`` sets ``UDP_PORT`` to 4791 and checks every frame's
       destination port.
     - ``UDP_PORT`` was never changed from its reset value before
       ``class_spread``.
   * - Transport header: opcode, QPN, PSN, MSN, offset
     - Every test through the model's parser, ``live_peer_*``,
       ``read_loss_*``, ``read_response_run_*``
     - The model peer places and answers by the header fields. Resent READ
       requests are checked for PSN, offset, length and address.
     - MSN is checked only through the receive WQE the model peer picks by it.
   * - Remote address and key in every data packet
     - ``live_peer_*``, ``read_live_peer``, ``*_model_peer``
     - The model peer places each packet by its own address and key.
     - None.
   * - CRC-32 trailer
     - Every test, ``link_faults``
     - Each trailer equals zlib's ``crc32`` over header and payload. Corrupted
       frames are dropped.
     - ``read_error`` expects an inverted trailer on a payload read error,
       which the specification does not state.
   * - SEND/RECEIVE, WRITE, WRITE with immediate, READ
     - ``write_*``, ``send_basic``, ``read_send_basic``, ``read_*``,
       ``error_storm*``
     - Completions in post order with opcode, receive byte length and
       immediate, and memory byte for byte.
     - The scoreboard does not compare the byte length of send CQEs, and on a
       CQE with a failed status it compares neither opcode nor length.
       ``error_storm`` compares both on every send CQE of its run.
   * - AXI4 master, 64 reads outstanding, 4 KB splitting
     - Every RTL test, ``latency_long``, ``backpressure_axi``, ``axi_reads_64``
     - Burst length, 4 KB boundary, at most 64 reads outstanding, AWID 0,
       WLAST and WSTRB rules, interleaved and reordered read returns.
       ``axi_reads_64`` counts the reads open at once at the host model.
     - No test showed more than 16 reads outstanding before ``axi_reads_64``,
       which reaches 64 at b and 60 at a.
   * - AXI4-Lite registers and doorbells
     - Every test, ``core_reset``, ``modify_qp_states``, ``register_edges``
     - Reset values, MODIFY_QP and QUERY_QP against the model in every state.
       ``register_edges`` adds unknown command codes, QPNs modulo 1,024, a
       TICK of 0 and unmapped and read-only addresses.
     - BAD_COMMAND, the QPN modulo rule and writes to unmapped addresses were
       untested before ``register_edges``.
   * - AXI4-Stream to a MAC paced at 100 Gb/s
     - Every test, ``backpressure_mac``, ``mac_pause``
     - ``tkeep`` rules, receive ``tready`` high out of reset, ACKs processed
       while the transmit MAC is paused.
     - None.
   * - TAP domain crossed only by the snapshot handshake
     - ``tap_snapshot_openocd``, ``tap_reset_*``, ``core_reset_tap_*``,
       ``tap_snapshot_tck7``
     - Snapshots taken through OpenOCD under traffic lie within what the
       ports showed. TAP resets leave traffic alone. ``tap_snapshot_tck7``
       takes them with TCK at 7 core cycles a period.
     - TCK ran only at 16 core cycles a period before ``tap_snapshot_tck7``.
       TCK edges still fall on core clock edges, so phases within a core
       cycle are not run, and the TAP reset tests run at 16 only.
   * - Exact, minimum and best-effort classes
     - ``qps_kinds``
     - Shares of 20, 25 and 55 % for an exact class held to its rate, a
       minimum and a best-effort class, and every paced QP within 2 % of its
       set rate.
     - None.
   * - Credit spread evenly across each interval
     - ``qps_target2*``, ``qps_kinds``
     - Shares over a 200,000-cycle window.
     - No test measures service over intervals shorter than the window, so an
       exact class that finished its share early in each interval would pass.
   * - A slot the chosen QP cannot use goes to the next eligible QP
     - ``qps_share_away_single``, ``qps_mtus_alone``
     - The other class keeps the line busy.
     - The hand-over in the same cycle is not visible at the ports.
   * - Deficit round robin within a class, token-bucket pacer per QP
     - ``qps_drr_1024``, ``qps_drr_reads``, ``qps_kinds``
     - Jain's index and every QP within two quanta of the class average, the
       paced QP's rate.
     - None.
   * - One decision every two cycles, reserved ACK and READ-response slot
     - ``goodput``, ``read_goodput``, ``mac_pause``
     - Goodput of 95 Gb/s, ACK processing while transmit is held.
     - The decision rate is seen only through goodput.
   * - vdl_ctx: per-QP state machine, hazard forwarding
     - ``modify_qp_states``, every test
     - Every group in every state against the model.
     - Forwarding is seen only through end-to-end results.
   * - vdl_dma: tagged reads, in-order return per client, byte-strobe
       packing
     - ``write_sizes``, random alignment in most tests, ``backpressure_axi``
     - Memory byte for byte at every alignment and size.
     - None.
   * - vdl_host: doorbell FIFO, CQEs in post order to 64 CQs, interrupt
       moderation
     - Every test, ``cq_overflow``, ``cq_interrupts``, ``class_spread``,
       ``cq_overflow_irq*``
     - Post order and CQ number of every CQE. Interrupts by count, by time, on
       every CQE, and after a re-arm. ``cq_overflow_irq*`` follow ``irq_cq``
       and ``irq_err`` through an overflow.
     - Only CQs 0 to 4 were used before ``class_spread``, which uses 30 CQs
       from 0 to 63. The CQ interrupt under an overflow was untested before
       ``cq_overflow_irq`` and ``cq_overflow_irq_time``.
   * - vdl_sq: prefetch, segmentation at MTU 256 to 4,096, 16 messages in
       flight, retransmissions re-read host memory
     - ``mtu_*``, ``write_sizes``, ``send_region_rewrite*``, ``loss_*``
     - Packet sizes at each MTU, resent payload read from the region as it is
       after a rewrite.
     - The specification does not state the limit of 16 messages in flight or
       the prefetch depth of 4 WQEs, so no test can expect them at the ports.
   * - vdl_txb: headers, IPv4 checksum, CRC-32, ACK, NAK and READ responses
     - Every test
     - tshark and zlib on every frame.
     - None.
   * - vdl_rxp: line-rate parsing, PSN classes, ECN count, drops by reason
     - ``write_small``, ``qps_many_acks``, ``counters_compare``,
       ``prot_duplicate_invalidated``, ``drop_order``, ``rx_min_frames*``
     - Ten drop reasons counted as injected, duplicates, ECN CE marks per
       class. ``drop_order`` adds LENGTH and frames with two faults.
     - LENGTH was never injected and the order of reasons never checked
       before ``drop_order``. No test sent back-to-back minimum
       frames at line rate before ``rx_min_frames``, which does so only with
       every translation cached at b.
   * - vdl_mpt: 4,096 regions, key, PD, rights, bounds, 4 KB and 2 MB pages,
       translation cache, page lists
     - ``prot_*``, ``pages_*``, ``rx_isolation*``, ``prot_page_list_error``
     - Each protection fault NAKs or fails locally and moves only its QP to
       ERROR. Every write lands in a region with a matching key and PD.
     - The specification does not give the size of the translation cache, so
       no test checks a miss from its capacity.
   * - vdl_rxo: out-of-order placement, SENDs by MSN, bitmap pool, in-order
       completion
     - ``loss_*``, ``read_write_reorder32``, ``qps_pool_exhaustion``,
       ``qps_target3*``, ``rwqe_wait_*``
     - Memory, completion order, POOL drops per class. ``rwqe_wait_*`` bound
       the time from a SEND's arrival to its RECV while up to 32 QPs wait for
       receive WQE reads at a host of 900 to 1,000 cycles.
     - No test bounded that wait before ``rwqe_wait_*``. Four of them failed on
       the design before the receive WQE reads took turns (case B2).
   * - vdl_loss: ACK coalescing, SACK, duplicate-ACK threshold 1 to 15,
       bitmap rounds, RTT samples
     - ``ack_by_count``, ``ack_by_time``, ``ce2_*``, ``bitmap_round*``,
       ``loss_target_*``, ``loss_dupack_1``, ``loss_dupack_15``,
       ``rto_estimate``
     - ACK timing bounds, no PSN resent twice within the shortest round trip.
       Thresholds 1 and 15 complete exactly under loss. ``rto_estimate``
       compares the first RTO resend with the RTO of the samples taken.
     - Only thresholds 2 and 3 were run before ``loss_dupack_1`` and
       ``loss_dupack_15``, which check completion and memory but not which
       ACK marks UNA. RTT samples and the RTO computed from them were not
       compared with an expected value before ``rto_estimate``. It sees the
       RTO only through the resend time, within a band of about 12 ticks
       after many samples, and SRTT and RTTVAR are not read from the
       snapshot.
   * - vdl_tmr: 1,024 RTO timers, backoff, retry limit
     - ``retry_exceeded``, ``retry_rto_max``, ``retry_live_acks_*``,
       ``long_loss_*``, ``core_reset``
     - Resend gaps double from RTO_INIT and stop at ``RTO_MAX``, ERROR with
       RETRY_EXCEEDED on time, timeouts counted.
     - ``RTO_MAX`` was never set, so the cap on backoff was not reached before
       ``retry_rto_max``.
   * - vdl_obs: counters per class and for 64 selected QPs
     - ``counters_compare``, ``retx_causes_*``, ``ce*``, ``qps_target3*``,
       ``counter_bounds``
     - ACKs, NAKs, retransmissions by cause, timeouts, duplicates, ECN, drops
       by reason, pool high-water, slot reselection. ``counter_bounds`` holds
       packets and bytes sent and received (events 0, 1, 32 and 33) of one QP
       pair between bounds that every reading of the specification allows.
     - The specification leaves open which frames events 0, 1, 32 and 33
       count, so they are checked only within bounds, and only since
       ``counter_bounds``. Class counters of these events are not checked.
   * - TAP and atomic snapshot under traffic
     - ``tap_snapshot_openocd``, ``tap_reset_*``, ``core_reset_tap_*``,
       ``qperr_*``, ``register_edges``
     - IDCODE, snapshot fields within the port bounds, the not-ready pattern,
       no bitmap block held after a drain. ``register_edges`` adds the IR
       capture value and BYPASS.
     - BYPASS was never shifted before ``register_edges``. Snapshots are
       compared with bounds from the ports, not with the reference model.
   * - Target 1, goodput
     - ``goodput``, ``goodput_unaligned``
     - At least 95 Gb/s, with buffers aligned to 64 bytes and at random
       offsets.
     - ``goodput`` runs aligned buffers only, so the requirement that the beat
       capacity covers unaligned payloads was not measured before
       ``goodput_unaligned`` (96.05 Gb/s).
   * - Target 2, fair sharing
     - ``qps_target2``, ``_short``, ``_mixed``, ``_reads``, ``_reverse``
     - Each class within 2 points over 200,000 cycles, Jain's index at least
       0.98.
     - None.
   * - Target 3, isolation
     - ``qps_target3``, ``qps_target3_short``
     - The other classes keep the target 2 bounds, and the lossy class stays
       within its pool cap.
     - As in the isolation row.
   * - Target 4, recovery
     - ``loss_target_bitmap``, ``_dupack``, ``_timeout``
     - At most 1.05 resends per dropped packet in bitmap mode, figures printed
       for all three.
     - None.
   * - Link model, host models, live peer, tshark, zlib, OpenOCD
     - ``link_faults``, ``model_wrap_faults``, ``read_write_reorder32``,
       ``backpressure_*``, ``live_peer_*``, ``tap_snapshot_openocd``
     - As in the rows above.
     - None.
   * - Every WQE completes once in post order, memory byte for byte
     - Every test
     - Index order per QP and queue, CQ number, memory.
     - See the operations row for the fields of send and failed CQEs.
   * - No packet outside its window, no write outside a matching region
     - Every test
     - As in the window and protection rows.
     - None.
   * - PSN wrap inside an open window
     - ``psn_wrap``, ``loss_psn_wrap``, ``window_edge``, ``read_loss_wrap``,
       ``read_wrap_2m_*``, ``ce*_wrap``
     - Traffic and loss recovery across the wrap.
     - None.
   * - An ACK for a range in mid-retransmission
     - ``ack_mid_goback_*``
     - At most three covered PSNs start after the bound.
     - None.
   * - A QP sent to ERROR with DMA reads and pool blocks outstanding
     - ``qperr_*``, ``error_storm*``, ``drain_*``, ``reset_*``,
       ``drain_pgl_send_*``
     - No placement write requested after the error was visible, every WQE
       once, no block held after the drain. ``error_storm`` adds the causes
       below, doorbells that keep coming, and opcode, length and status of
       every send CQE. ``drain_*`` hold one read of the QP across the error,
       and drained and RESET must wait for it. ``drain_*`` and ``reset_*``
       allow no frame, placement or CQE of the old connection after the reset.
       ``drain_pgl_send_*`` hold the page-list line read of one QP's received
       SEND for 10,000 cycles while a second QP's SEND waits 24,000 cycles for
       its receive WQE read, in either arrival order and with one or both QPs
       moved to ERROR. Each QP's drained flag and RESET wait for its own read,
       the SEND left in RTS completes OK only after its read, and a QP set up
       again takes a new SEND exactly on its new ring. ``_one_qp`` runs the
       first QP alone.
     - ``qperr_*`` compare opcode and length only of WQEs posted after the
       error. ``error_storm`` does not
       take a snapshot. No read was held across the error before
       ``drain_*``, and no transfer across a reset before ``reset_*``. No
       page-list read of a received SEND was held across the error before
       ``drain_pgl_send_*``, whose RTL runs failed on the design before the
       repair of case G1. The per-QP cap of 6 of 8 line reads is not driven
       to its limit by them.
   * - Pool exhaustion
     - ``qps_pool_exhaustion``
     - POOL drops counted per class, no deadlock, every block back.
     - None.
   * - A lost READ response
     - ``read_loss_*``, ``read_response_run_*``
     - The resent request names the lost response's PSN, offset, length and
       address.
     - None.
   * - Error causes RETRY_EXCEEDED, RNR_EXCEEDED, REMOTE_ACCESS,
       LOCAL_PROTECTION, AXI_ERROR, CQ_OVERFLOW
     - ``retry_*``, ``rnr_exceeded``, ``prot_*``, ``read_bad_*``,
       ``read_error``, ``prot_page_list_error``, ``receive_write_error``,
       ``cq_overflow``, ``error_storm*``
     - Cause in ``QUERY_QP``, FLUSH completions, and ``ERR_QP`` and
       ``IRQ_STATUS`` in several of them.
     - None.
   * - Error cause HOST_REQUEST
     - ``qperr_command_*``, ``error_storm*``
     - The cause after MODIFY_QP to ERROR, on both sides in ``qperr_command_*``.
     - ``qperr_command_*`` did not read the cause before. They now do, as
       ``qperr_remote_nak`` checks REMOTE_ACCESS on both sides.
   * - Error cause LOCAL_LENGTH
     - ``send_too_long``
     - The receive CQE carries LOCAL_LENGTH with opcode RECV and length 0,
       b's QP moves to ERROR with that cause and nothing lands past the buffer.
     - Untested before ``send_too_long``.
   * - Error cause REMOTE_INVALID
     - ``send_too_long``, ``send_too_long_model``
     - a's QP moves to ERROR with REMOTE_INVALID on the invalid request NAK of
       the long SEND, which completes with FLUSH.
     - None. A SEND longer than its buffer is the only request the
       specification NAKs as invalid.
   * - Error cause REMOTE_SEQUENCE
     - None
     - Nothing.
     - The specification names no event that sets it, so no test can be
       written from it.
   * - ``irq_err`` with ``IRQ_ENABLE``
     - ``error_storm*``
     - Low before any fault is made, high with QP_ERROR and AXI_ERROR enabled
       and set, low once they are cleared.
     - Untested before ``error_storm``.
   * - Each reset alone in mid-traffic, and an access in the first cycle after
     - ``core_reset``, ``core_reset_tap_*``, ``tap_reset_*``
     - Reset values, INIT_DONE, nothing from before the reset lands after it,
       a frame, a register access, a doorbell and a TAP shift in the first
       cycle after the reset.
     - None.
   * - Requests that meet on one QP: a doorbell and MODIFY_QP to RESET
     - ``reset_doorbell_busy``, ``_rq``, ``_sq``, ``reset_doorbell_busy_overlap*``,
       ``reset_doorbell_before_*``, and their ``_model`` runs
     - A doorbell written while the command is BUSY is answered after it, and
       one written before it is cleared. Writes presented behind the held
       doorbell (another QP's doorbell, a register) are answered after it, in
       order, and take effect only then. The QP set up again without its ring
       groups sends and completes exactly the WQEs the new doorbells count
       from index 0, and a SEND lands in the new receive WQE 0.
     - The port takes one write at a time, so only the second queued write is
       on the bus while the held doorbell waits.
   * - A failure of a connection the QP has left: a WQE's protection failure
       and AXI errors of every transfer kind around a move to RESET
     - ``reset_prot_*``, ``reset_axierr_*``, ``ce16_*`` to ``ce20_*``, and their
       ``_model`` runs
     - The QP stays in RESET with cause OK, sets no interrupt and writes no CQE
       when the failure comes after the command, and the connection it is set
       up for later stays healthy and completes its own traffic byte for byte.
       A failure of the present connection still moves the QP to ERROR.
     - The specification does not say whether a protection failure of a WQE
       fetched in INIT or RTR moves the QP to ERROR at once or only once it
       could send, so ``reset_prot_*`` accept both. The reference model fails
       no host transfer, so the twins of the controls cannot run (case M4).

Most of the new tests are in ``dv/tb/tb_tests_storm.cpp``. Each one that the
model can run also runs between two reference models (``_model``), which checks
the test against the specification as the model reads it. The model's host port
makes no read errors, so ``error_storm_model`` leaves out the ``axi`` cause.

``error_storm`` opens two bystander QP pairs with traffic both ways and one victim
pair from a to b for each cause: a WRITE with a wrong remote key, so that b NAKs
it (``nak``), a WRITE with a wrong local key (``lkey``), a host read error on 64
bytes of the next payload (``axi``), MODIFY_QP to ERROR (``modify``), and
MODIFY_QP to ERROR of the responder at b, after which a's QP, with a retry limit
of 1, must end with RETRY_EXCEEDED (``peer``). Each
victim gets one WQE every 100 to 600 cycles, a random mix of all four operations,
and its fault comes after a quarter to a half of its WQEs are posted, while at
least two are open. Its doorbells keep coming after the fault. The host read
latency is 1 to 1,000 cycles. Every send CQE must carry the opcode and length of
its WQE and OK or FLUSH, and a WQE posted once the error was visible, or the
failing one itself, must flush. Each victim must end in ERROR with its cause and
drain, its peer must stay in RTS unless it found the fault, and no placement
write may be requested for a victim after its error was visible. The peers are
then moved to ERROR, and every receive WQE they held must complete. The
specification does not say whether receive WQEs posted while a QP is in ERROR
complete, so those are allowed to stay open. ``error_storm_dense`` runs six
victims with a doorbell every 16 to 200 cycles, and ``error_storm_loss`` the same
with 1 % drop and 3 % reordering on the link. When the link drops the remote
access NAK, the requester can only run out of retries against a peer in ERROR,
so with loss the ``nak`` victim may also end with RETRY_EXCEEDED, and
``error_storm_loss`` sets ``RTO_MAX`` to 400 ticks so that this ends within the
stall limit. On seed 834 the link dropped that NAK, and at the default
``RTO_MAX`` the backed-off retries took longer than the stall limit of 300,000
cycles, so the run reported a hang that the specification allows.
``--trace_qpn=N`` prints every CQE of victim QP N at a and of its peer at b, and
every frame of the pair as it leaves and as it is delivered.

On seed 822 ``error_storm_loss`` once saw three WRITEs with immediate of a QP in
ERROR complete OK after the READ posted before them had flushed (case A2). Their
ACK had arrived just before the QP's move to ERROR, while they waited behind the
READ. The specification now says that such a WQE flushes, and the design does so.
Outside the suite we ran the test binary on 43 more seeds, listed below, before
that change. Apart from the lost NAK of seed 834, none left a WQE without its
completion, which is how the flush-walk hazard of review row RD-11 would show.
After the change we ran seeds 821, 832 and 851 as ``error_storm_loss`` at the
default ``RTO_MAX``, 852, 853 and 855 as ``error_storm_loss``, and 801 and 802 as
``error_storm_dense``, and all passed.

.. list-table::
   :header-rows: 1
   :widths: 20 60 20

   * - Seeds
     - Settings
     - Result
   * - 701 to 708
     - As ``error_storm_dense``, with a second MODIFY_QP victim in place of
       ``peer``
     - Pass
   * - 711 to 713
     - As ``error_storm_loss`` at the default ``RTO_MAX``, with a second
       MODIFY_QP victim in place of ``peer``
     - Pass
   * - 721 to 723
     - Eight victims (four by MODIFY_QP, four by host read errors) at MTU 256,
       a doorbell every 8 to 64 cycles
     - Pass
   * - 801 to 804
     - As ``error_storm_dense``
     - Pass
   * - 811 to 814
     - As ``error_storm``
     - Pass
   * - 821
     - As ``error_storm_loss`` at the default ``RTO_MAX``
     - Pass
   * - 831 to 836
     - As ``error_storm_loss`` at the default ``RTO_MAX``
     - Pass, but for the lost NAK of 834 above
   * - 841 to 846
     - As ``error_storm_dense`` at MTU 4,096 with messages up to 20,000 bytes,
       2 % drop and 5 % reordering
     - Pass
   * - 851 to 858
     - As ``error_storm_loss``
     - Pass

``send_too_long`` posts a receive buffer of 3,000 bytes under a SEND of 5,000
and checks both ends: the LOCAL_LENGTH receive CQE and cause at b, the bytes
past the buffer, and the FLUSH send CQE and REMOTE_INVALID cause at a. Outside
the suite it passed on seeds 901 to 906 with 30 % of the frames reordered
(``--reorder=0.3``), and on seed 613 with the reference model at a and at b in
turn. We did not check whether the packet that ran past the buffer arrived ahead
in any of the reordered runs.
``drop_order`` puts frames with two faults each into b's receive MAC and checks
that every frame is counted once, under the reason that comes first in the drop
table. ``class_spread`` runs one QP pair in each class with its own CQs on UDP
port 4791. ``register_edges`` checks unknown command codes, a QPN of 1,024 and
up, a TICK of 0, unmapped and read-only addresses, the IR capture value and
BYPASS, and then runs a short flow. ``retry_rto_max`` is ``retry_exceeded`` with
``RTO_MAX`` at 300 ticks, so the resend gaps grow from 200 ticks to 300 and stay
there. ``loss_dupack_1`` and ``loss_dupack_15`` are ``loss_dupack`` with the
duplicate-ACK threshold at the ends of its range. ``counter_bounds`` runs a
random mix of all four operations both ways on one QP pair and reads the four
packet and byte events of each QP's counter slot. Packets sent must lie between
the new requests the QP sent and every frame it sent, and bytes sent between
their payload and the wire bytes (frame plus 24) of every frame, and the same
for the frames delivered to it. The reference model keeps no such counters, so
it runs only between the instances. ``goodput_unaligned`` is ``goodput`` with
source and destination at random offsets instead of aligned to 64 bytes.

The results below are from one run of these lines alone (``ONLY`` set to their
names, ``JOBS=2``, the same runner as ``make test``) on the shared machine at a
load of about 17. The model-only runs each took under a second of processor
time. Together the new RTL runs add 146 processor-seconds to the suite. The
error cause checks added to ``qperr_*`` are four ``QUERY_QP`` commands each.
The rows of ``error_storm_loss`` and ``send_too_long`` come from a later run of
those two, in the same way, after cases A1 and A2 were fixed.

.. list-table::
   :header-rows: 1
   :widths: 30 40 15 15

   * - Test
     - Result
     - Cycles
     - Processor s
   * - ``error_storm`` (seeds 602, 603, 604)
     - Pass
     - 31,939 to 38,438
     - 11, 11, 9
   * - ``error_storm_dense``
     - Pass
     - 46,151
     - 13
   * - ``error_storm_loss``
     - Pass
     - 44,189
     - 14
   * - ``send_too_long``
     - Pass
     - 11,635
     - 3
   * - ``drop_order``
     - Pass
     - 43,839
     - 14
   * - ``class_spread``
     - Pass
     - 41,512
     - 13
   * - ``register_edges``
     - Pass
     - 11,509
     - 4
   * - ``retry_rto_max``
     - Pass
     - 31,015
     - 10
   * - ``loss_dupack_1``, ``loss_dupack_15``
     - Pass
     - 15,095 and 14,967
     - 5, 5
   * - ``counter_bounds``
     - Pass
     - 14,247
     - 4
   * - ``goodput_unaligned``
     - Pass, 96.05 Gb/s
     - 4 MB of WRITEs
     - 30

A second set of tests closes more of the gaps in the table. Each is short and
measures one thing, and each that the model can run also runs between two
models or with the model as b's peer.

``qps_classes_high`` is target 2 moved to classes 4 to 7, with classes 0 to 3
off. Classes 4, 5 and 7 are minimum classes with shares of 40, 30 and 10 %, and
class 6 is an exact class of 20 % capped at 6,667 bytes per 1,024 cycles. Each
class has 16 QPs sending 1 KB WRITEs, and shares and Jain's index are measured
over 60,000 cycles after a warm-up of 10,000, against the bounds of target 2.
The reference model keeps no class scheduler, so the test runs only between the
instances.

``rto_estimate`` sends single-packet WRITEs one at a time over a link of fixed
delay (1,500 cycles each way), with every packet acknowledged at once, at a
``TICK`` of 64 cycles. The first copy of WRITEs 0, 1, 2 and 12 is dropped, so
the RTO resends it. Each ACK that moves UNA gives a round trip from its echo
timestamp to its arrival at a, which the test turns into the range of tick
samples the block can take (the arrival may be up to 64 cycles before the
sample). From these it keeps the range of SRTT and RTTVAR by the
specification's formula, both in real numbers and truncated to whole ticks, and
the resend must come within RTO ticks (widened by one tick each way) of the
send, less 200 cycles or plus one tick and 300 cycles for the transmit and
re-read paths. Loss 0 checks ``RTO_INIT`` and the others RTOs after 1, 2 and
12 samples. The test does not read SRTT or RTTVAR themselves.

``rx_min_frames`` sends one 16-byte WRITE on each of 32 QP pairs to warm b's
translation cache, with regions in 2 MB pages, then posts 16 more on each and
parks every request frame on the link until all 512 are there. They are let go
at once, so b's receive MAC offers them back to back at 100 Gb/s (134 to 150
wire bytes each). b must count no drop in any class, a must resend nothing, and
memory and completions must be exact. ``rx_min_frames_stream`` does the same
with b's receive MAC offering a beat every cycle, twice the line rate. The
specification promises only that ``tready`` stays high, so there the drops are
printed and not bound. A first version with 4 KB pages and no warm-up saw 12
BUFFER_FULL drops at b in the burst. The specification allows these once a
request has waited 128 cycles for a host read, such as a page-list read, and
from the ports we cannot tell whether that happened, so the test now warms the
cache and does not cover line rate with translation misses. Each QP
carries 16 frames of the burst, since the requirements give a QP 16 messages
in flight. A first try with 120 WRITEs on each of 4 QPs stopped at 16 per QP.

``axi_reads_64`` runs 128 QP pairs both ways with WRITEs, WRITEs with immediate,
SENDs and 32 READ streams, host latency of 900 to 1,000 cycles, and counts at
each host model the ARIDs between their AR handshake and their last R beat. At
least one side must reach 64. a receives no SENDs in this load, so its receive
WQE fetches stay idle and 60 is its ceiling.

``axi_reads_64_heavy`` doubles that load to 256 QP pairs, 64 of them doing READs,
and replaces the WRITEs from b to a by SENDs, so both sides fetch receive WQEs
at 900 to 1,000 cycles of host latency. The option ``--reverse_ops`` sets the
operation of the reverse streams. The link loses nothing, so every WQE must
complete with OK and every QP must stay in RTS. Reads open at once are not bound
here. The drain may take 600,000 cycles, because receive WQE fetches share four
ARIDs and a SEND that waits for one holds its QP's later packets.

``rwqe_wait_32`` sends single-packet SENDs of 64 to 1,024 bytes from a to b on
32 QP pairs, eight on each, and a QP posts its next SEND, and b the receive WQE
for it, only once the last one has completed at both ends. b's host answers
reads after 900 to 1,000 cycles. Eight READ streams from a and eight WRITE
streams from b each keep four 16 KB messages open, so READ responses and WRITE
payload keep b's read port busy while the SENDs wait for their receive WQE
reads. The SEND QPs are alone in class 1, so b's class counters give their
drops. Every region uses 2 MB pages, which keeps page-list reads to the first
use of each region.

We take the bound from Receiving and Host memory reads. With one SEND open per
QP and at most 32 QPs, no SEND meets a QP cap or runs out of completion records,
and the SENDs and READ requests need at most 160 of the 256 buffer slots, so no
first copy of a SEND may be dropped. A SEND waits behind at most 31 others for a
place and its receive WQE read, and the four ARIDs of these reads are each busy
for the host latency only. The specification gives no order among waiting
reads, so we take them in turn, since otherwise one QP's SEND could be held back
by the others without limit. Its read then returns within ceil(S/4) rounds for
S SEND QPs, and the translation of its buffer, on the 8 page-list ARIDs, within
two more. A round is the largest host latency plus 200 cycles, and 2,000 cycles
are added for placement, the CQE and polling. For 32 QPs at 1,000 cycles that is
14,000 cycles from the SEND's first arrival at b to its RECV CQE, and for 8 QPs
6,800. The RTO floor at the default tick is 19,200 cycles, so a SEND inside the
bound is never resent.

Each run checks that every SEND's RECV completes within the bound, that every
WQE completes with OK in post order and memory is exact, that every QP of
either side stays in RTS, and that b counts no BUFFER_FULL drop in class 1. A
SEND resent after its receive WQE was posted may meet its first copy still
waiting, and Receiving lets b drop it at its QP's cap, so after such a resend
the drop count is only printed. The worst wait to the first placement write
and to the RECV CQE is printed as well. ``rwqe_wait_8`` runs 8 QPs with 16
SENDs each. ``rwqe_wait_high_qpns`` uses QPNs 928 to 1,023. In
``rwqe_wait_burst`` 8 QPs start, and the other 24 post their first SENDs
together 1,500 cycles later, while the first ones wait. ``rwqe_wait_rq_ahead``
posts every receive WQE of a QP at setup. In ``rwqe_wait_rq_late`` b posts each
receive WQE 2,500 cycles after a posts its SEND, so some SENDs arrive first and
get a receiver-not-ready NAK. The wait then counts from the later of arrival
and doorbell, and the bound grows by the RNR delay (4 ticks, 1,536 cycles),
two link latencies and 1,000 cycles, to 16,936. Each has a ``_model`` twin with
the reference model at both ends, where every wait is at most one polling
interval, except after an RNR NAK.

``cq_overflow_irq`` is ``cq_overflow`` with the interrupt of the small CQ
(8 entries) enabled at a moderation count of 4 and ``IRQ_ENABLE`` set to
CQ_OVERFLOW alone. ``irq_cq`` must rise once the fourth CQE is written, stay
high through the overflow, and fall on a write of ``CQ_CI`` with the arm bit.
With CI left at 0 the ring stays full, so it must then stay low. ``irq_err``
may rise only once 8 CQE writes have been requested (the ring is full) and must
stay high until ``IRQ_STATUS`` is cleared. ``cq_overflow_irq_time`` sets the
count to 9, so the dropped CQE, which is not written, must not fire the
interrupt, and it must rise by the moderation time of 200 ticks instead.
``cq_overflow_irq_model_peer`` runs the first with the model as b.

``tap_snapshot_tck7`` is ``tap_snapshot_openocd`` with TCK low for 3 core
cycles and high for 4, instead of 8 and 8, with less traffic.

The results below are from runs of these lines alone (``ONLY``, ``JOBS=2``, the
same runner as ``make test``) on the shared machine. The model-only runs took
under a second of processor time each.

.. list-table::
   :header-rows: 1
   :widths: 30 40 15 15

   * - Test
     - Result
     - Cycles
     - Processor s
   * - ``qps_classes_high``
     - Pass. Shares 39.89, 30.11, 19.86 and 10.14 % for classes 4 to 7,
       Jain's index 1.0000, 0.9998, 0.9999 and 0.9981
     - 100,776
     - 27
   * - ``rto_estimate``
     - Pass. Resends 12,956, 9,538, 7,970 and 3,666 cycles after the send,
       for RTOs of 200, 144 to 154, 120 to 131 and 52 to 64 ticks of 64
       cycles
     - 85,048
     - 24
   * - ``rx_min_frames``
     - Pass. 512 frames in 2,355 cycles (100.2 % of 100 Gb/s), no drop, no
       resend
     - 39,400
     - 10
   * - ``rx_min_frames_stream``
     - Pass. 512 frames in 1,023 cycles, no drop, no resend
     - 40,358
     - 11
   * - ``axi_reads_64``
     - Pass. At most 64 ARIDs open at b, first at cycle 45,723, and 60 at a
     - 170,720
     - 33
   * - ``axi_reads_64_heavy``
     - Pass. No WQE flushed, every QP in RTS, 1,012 receive-buffer drops at b
     - 464,483
     - 92
   * - ``rwqe_wait_32``
     - Pass. Worst wait 6,841 cycles from arrival to RECV, bound 14,000
     - 131,902
     - 35
   * - ``rwqe_wait_8``
     - Pass. Worst wait 2,993 cycles, bound 6,800
     - 126,462
     - 25
   * - ``rwqe_wait_high_qpns``
     - Pass. Worst wait 5,715 cycles, bound 14,000
     - 138,125
     - 27
   * - ``rwqe_wait_burst``
     - Pass. Worst wait 5,851 cycles, bound 14,000
     - 130,369
     - 28
   * - ``rwqe_wait_rq_ahead``
     - Pass. Worst wait 6,693 cycles, bound 14,000
     - 130,788
     - 30
   * - ``rwqe_wait_rq_late``
     - Pass. Worst wait 6,749 cycles, bound 16,936
     - 147,719
     - 30
   * - ``cq_overflow_irq``
     - Pass. ``irq_cq`` rose 75 cycles after the first CQE's write
       response, ``irq_err`` 34 cycles after the ring was full
     - 21,613
     - 6
   * - ``cq_overflow_irq_time``
     - Pass. ``irq_cq`` rose 3,193 cycles after the first CQE's write
       response (200 ticks are 3,200 cycles)
     - 21,994
     - 6
   * - ``cq_overflow_irq_model_peer``
     - Pass
     - 21,007
     - 5
   * - ``tap_snapshot_tck7``
     - Pass. Two OpenOCD sessions of about 24,000 core cycles each
     - 72,357
     - 20

Together the RTL runs add 415 processor-seconds to the suite.

Not covered yet
---------------

The single-QP tests cover WRITE, WRITE with immediate, SEND and READ, with and
without loss, and the protection, error, counter, TAP and reset tests above run
on two QP pairs. The many-QP tests cover targets 2 and 3, class kinds, pacers,
pool exhaustion and a burst of ACKs and NAKs, and ``loss_target_bitmap``
measures target 4. ``cq_overflow`` covers a full CQ and ``cq_interrupts`` the
CQ interrupts with their moderation, and ``error_storm`` checks ``irq_err`` with
``IRQ_ENABLE`` set. ``cq_overflow_irq`` and ``cq_overflow_irq_time`` add the CQ
interrupt under a CQ overflow, and the table above lists the other gaps. The reference model keeps no
class scheduler, pool reservations or class counters, so the many-QP tests need
RTL on both sides. Failing cases, and the
tests that found them, are kept in ``dv/tests/failures.md``.
