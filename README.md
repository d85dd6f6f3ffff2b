# vidalia-rdma

vidalia-rdma is a reliable-connection RDMA transport engine in Verilog-2005 for a
transport-research test chip. It sits between a host memory port (512-bit AXI4 master and a
32-bit AXI4-Lite slave) and a 100 GbE MAC (512-bit AXI4-Stream each way), runs at 384 MHz on
ASAP7, and serves 1,024 queue pairs with a 128-PSN selective-repeat window.

```
             AXI4-Lite                                   AXI4 master (host memory)
                 |                                               |
           +-----------+   doorbells   +---------+  WQE, payload +---------+
 irq <-----| vdl_host  |-------------->| vdl_sq  |<------------->| vdl_dma |<---+
           | regs, CQs |<--CQEs--------|  segm.  |               +---------+    |
           +-----------+               +---------+                    ^         |
                 |  commands              |   ^ grants                |         |
                 v                        v   |                       |         |
           +-----------+  ops     +-----------+----+  +-----------+   |  +----------+
           |  vdl_ctx  |<-------->| vdl_sched      |  |  vdl_mpt  |<--+--| vdl_rxo  |
           | contexts, |          | classes, DRR,  |  | regions,  |      | placement|
           | pipeline, |          | pacers         |  | xlate     |----->| compl.   |
           |   pool    |          +----------------+  +-----------+      +----------+
           +-----------+                  |                                  ^
             ^     ^                      v                                  |
    +----------+  +----------+      +-----------+  tx stream    rx stream +-----------+
    | vdl_loss |  | vdl_tmr  |----->|  vdl_txb  |---------> MAC ------->  |  vdl_rxp  |
    | ACKs,RTT |  | timers   |      | framing,  |                         | parse,    |
    +----------+  +----------+      | CRC-32    |                         | buffer    |
          ^-------- ACK/NAK frames -+-----------+                         +-----------+
                                          vdl_obs: counters and the JTAG TAP snapshot
```

This tree is release 1.0 of vidalia-rdma. `.ci/run` passed on commit 1312854, whose RTL is that
of the tree. What was run and what was not is given with each result below.

Every unit is described in `doc/microarchitecture.rst`. What is seen at the ports and
registers is specified in `doc/interface.rst`, and software uses `sw/include/vdl_regs.h`.

## Features

What runs in this build, as exercised by `make test`:

- Reliable-connection WRITE and WRITE with immediate between two instances, messages of 0 bytes
  to 1 MB, MTU 256 to 4,096 bytes, any source and destination alignment, 4 KB and 2 MB pages,
  PSN wrap at 2^24 inside an open window.
- SEND/RECEIVE with receive WQEs matched by message number (`send_basic`). A SEND whose
  receive WQE misses on chip holds up only its own QP inside `vdl_rxo`.
- READ at both ends. The requester sends requests of up to 16 responses clipped to the window
  (never below 8) and places responses out of order through the key the response carries. The
  responder holds 32 READ jobs of many QPs at once and streams each one's responses, preparing
  the next while the current one is sent (`read_send_basic`, `read_live_peer`, `read_loss_*`,
  the counterexample runs `ce*`). An in-order READ request that finds every job taken gets a
  sequence NAK once a job is freed and leaves EPSN where it is (`read_jobs_full`). While 8
  jobs or fewer are free, a QP that holds one gets no other (`qps_target2_reads`). A QP reset
  from RTR drops the jobs it had accepted. READ responses echo their request's timestamp, so a
  QP that only READs takes RTT samples.
- Loss recovery in all three per-QP modes (duplicate ACK, receiver bitmap, timeout) under drop,
  duplication, reordering up to 32 deep, corruption and pauses on the link, with a 128-PSN
  window, SACK bitmaps, the highest cumulative PSN kept apart from UNA, RTT estimation and
  exponential backoff. Retransmissions are prepared two steps ahead per QP with a cursor over
  the message table, so a message's WQE is re-read once per go-back, and a sequence NAK is
  sent for an ahead packet that found no pool block. A retransmission that an ACK covers while
  it waits for its payload is dropped in `vdl_sq`, so at most three covered PSNs start on the
  line later than 23 cycles after the ACK's last beat (`ack_mid_goback_*`).
- MODIFY_QP to RESET ends the connection. Drained rises only once the QP's payload reads of
  granted packets, READ-response payload reads and page-list line reads have returned and its
  last frames have reached `vdl_txb`, and receive WQE reads, parked SENDs, completion records,
  SQ fetches and translations of the old connection that are still in flight are marked and
  dropped. The command stays BUSY until the QP's CQEs on their way are written, and a receive
  CQE not yet taken is dropped (`drain_*`, `reset_rwqe_read`, `reset_sq_fetch_*`,
  `reset_recv_cqe`, `ce12_*`, `ce14_*`). The move sets both rings' producer and consumer
  indices to zero, and a doorbell of the QP written while it is BUSY is applied after it
  (`reset_without_ring_write*`, `reset_doorbell_*`). A QP in RESET fetches nothing. A
  protection failure or AXI error of a WQE or transfer of the connection the QP has left is
  dropped at its source or at the context, and never moves the QP or its next connection to
  ERROR, and a failed stale page-list line read is read again for the requests that wait on it
  (`reset_prot_*`, `reset_axierr_*`, `ce16_*` to `ce20_*`).
- 1,024 QP contexts in a read-modify-write pipeline with per-QPN hazard detection and forwarding,
  the bitmap pool with per-bank class reservations, the QP state machine with error flush and the
  drained flag. Flushed WQEs complete with their own opcode and length, no OK send completion
  follows a FLUSH on one QP, no placement write of a QP is raised once its move to ERROR has
  been reported, and a receive message or READ whose placement write failed completes with
  FLUSH (`receive_write_error`). A SEND longer than its buffer completes its RECV with
  LOCAL_LENGTH and the requester with a remote invalid-request NAK (`send_too_long`). QPs sent
  to ERROR by every cause while doorbells keep coming complete every WQE (`error_storm*`). A
  READ response that is not awaited, such as a late or duplicated copy, is never placed
  (`read_late_copy_*`).
- Host side: AXI-Lite registers and commands, doorbell FIFOs, 64 completion queues with fenced
  CQE writes, ring indexes masked to each ring's size, overflow handling and interrupt
  moderation. The AXI4 master has 64 tagged reads, freed at their last beat, and a 64 KB
  reorder buffer with client quotas that returns WQE and payload reads in request order and
  receive WQE and page-list reads as each completes (`send_blocking_other_qp`). It splits at
  4 KB and packs writes with strobes.
- Translation with a 64-entry cache and, per QP and direction, the current and next page-list
  lines, prefetched. WRITE_REGION completes only once every received packet checked against
  the old entry has been placed and every payload read through it has returned, and a packet
  prepared for sending before the rewrite is translated again (`prot_region_rewrite*`,
  `send_region_rewrite*`). Hit and miss counts are registers.
- A QP waiting for a page-list or receive WQE read keeps a bounded share of the receive slots
  and buffer, and its further packets wait in a hold queue, so the other QPs pass it. The
  waiting QPs together keep at most 12 of the 16 receive slots and 176 of the 256 buffer slots,
  one QP at most 9 of the 32 completion records and at most 6 of the 8 page-list line reads
  (`rx_isolation`, `rx_isolation_three`, `hold_*` and `records_share` unit tests of `vdl_rxo`,
  `fetch_share` of `vdl_mpt`).
- Line side: header build, payload shift-merge, IPv4 checksum and CRC-32 at 64 bytes per cycle,
  and a receive parser that never stalls the MAC and drops with a counted reason.
- Scheduler with eight exact, minimum or best-effort classes, deficit round robin among the QPs
  of a class with per-QP deficits charged at the grant, per-QP pacers and the reserved slot for
  ACKs and for READ responses whose class and QP have deficit. A class of share 0 is served,
  one packet at a time, when no class with a share above 0 can send (`share0_*`). A refill
  adds the same power-of-two multiple of every class's quantum, the least that gives one of
  them a positive deficit, so a class of share 1 alone keeps a 4 KB line busy (`share1_*`),
  also beside a class whose only QP has left its connection or has nothing more to send
  (`away_*`). The multiple and the quanta of a refill come from the same shares, whenever
  CLASS_CFG is written (`share_write_*`).
  `vdl_sq` prepares a QP's next
  packet while its grant waits and grants are admitted by the wire bytes queued, so a QP's
  rate is set by its deficit and not by the loop latency (`qps_mtus_alone`, ten QPs of MTU 256
  to 4,096, and `qps_drr_1024`). The top-level tests run 1 to 1,024 QPs per instance
  (`qps_*`).
- Counters per class and for 64 selected QPs, with retransmissions counted by cause. The JTAG
  TAP takes an atomic snapshot of one QP, which OpenOCD reads out through a remote_bitbang
  server in the `vdl_obs` testbench and in the top-level testbench while both instances carry
  traffic (`tap_snapshot_openocd`). The IDCODE is a parameter whose default names no manufacturer.
- Region checks of key, PD, rights and bounds on received requests and of local keys on sent
  WQEs, with 4 KB, 2 MB and contiguous regions, a remote access NAK and an error of that QP
  alone (`prot_*`). MODIFY_QP rules hold in every state (`modify_qp_states`), QPs sent to
  ERROR in mid-traffic are drained and reused (`qperr_*`), and the TAP is reset under traffic
  (`tap_reset_*`).
- A core reset in mid-traffic with the peer still sending, accesses in the first cycle after it
  (`core_reset_tap_*`), and payload read errors sent with an inverted CRC-32 so the peer drops
  them.

## Running the tests

```
make lint     # Verilator -Wall and slang on the shipped build
make elab     # synthesis front end: no latch, loop, undriven or multiply driven net
make test     # unit testbenches and top-level tests, ending with "N passed, N failed"
make mutants  # planted faults, each applied to a copy of the RTL
make model    # Murphi models of the messages, the context pipeline and the QP lifecycle (outside CI)
make coverage # line, branch and cover point coverage of the unit and top-level tests
make formal   # SymbiYosys proofs and the simulator runs of their properties
make synth    # synthesis of every unit and the full-size design at the slow corner
make pnr      # layout of one block under the OpenROAD flow scripts
make equiv    # netlist equivalence of every unit and common block, and of the routed block
make gls      # gate-level reset check and three top-level tests through the synthesized top
make ci       # lint, elab, test with coverage, coverage report, formal and mutants
```

Every target writes under `build/`, or under the folder that `BUILD=` names. The equivalence
proofs of the mutants are the exception, because their scripts name their folders, and always
work in `build/equiv` and `build/formal/m08`. `make test`, `make coverage`, `make mutants` and
`make formal` use every core unless `JOBS=N`
(`FORMAL_JOBS=N` for the proofs) says otherwise, and `ONLY='regex'` picks top-level tests by name.
`make test COVERAGE=1` builds every testbench with line coverage and keeps the data of the same runs,
and `make coverage` runs that and reports on it. `.ci/run` installs the Debian packages the tests use
(tshark, OpenOCD, zlib and libpcap headers) and runs the stages of `make ci`: lint and elab beside
`make test COVERAGE=1`, then the coverage report on the data of that pass beside formal and the
mutants. It prints each stage's time and fails if any stage fails. A formal proof or a mutant proof
runs only when what it reads has changed since its recorded pass (`formal/proofs.tsv`,
`dv/mutants/proofs.tsv`). A recorded pass is valid only for identical inputs, because every file
the proof reads and the prover's version are hashed with SHA-256, and any change runs the proof
again. `FORMAL_PROVE_ALL=1` and `MUTANT_PROVE_ALL=1` run every proof. The last whole `.ci/run`, of commit
1312854 from a clean clone with an empty HOME, passed in 13 minutes 54 seconds on this
eight-core machine (see Continuous integration in `doc/verification.rst`). The tool
versions and which tool runs each step are in `tools/README.rst`.

## Measured results

| Item | Target | Result | Measured by |
|---|---|---|---|
| Goodput, one QP, 4 KB MTU, 1 MB WRITEs, no loss, host read latency up to 1,000 cycles, 4 KB pages (target 1) | 95 Gb/s | 96.33 Gb/s | `make test` (top-level `goodput`) |
| The same with source and destination at random offsets instead of aligned to 64 bytes | 95 Gb/s | 96.11 Gb/s | `make test` (`goodput_unaligned`) |
| Class shares, four minimum classes 40/30/20/10 %, 200,000 cycles, scheduler alone | within 2 points, Jain >= 0.98 | 39.84/30.08/19.92/10.16 %, Jain 0.9991 to 0.9999 | `make test` (`vdl_sched` unit test `fair`) |
| Class shares through the whole block, 256 QPs in four minimum classes, 1 KB MTU, host read latency 1 to 1,000 cycles (target 2) | within 2 points, Jain >= 0.98, no drop for lack of a pool block or receive buffer | 39.83/30.11/19.92/10.14 %, Jain 0.9923 to 0.9991, no drop | `make test` (`qps_target2`) |
| The same with host read latency 20 to 200 cycles | as above | 39.84/30.08/19.92/10.16 %, Jain 0.9987 to 0.9995, no drop | `make test` (`qps_target2_short`) |
| The same at 20 to 200 cycles with messages of 64 to 6,000 bytes | as above | 39.87/30.08/19.91/10.14 %, Jain 0.9872 to 0.9993 | `make test` (`qps_target2_mixed`) |
| The same at 20 to 200 cycles with reverse traffic | as above | 39.85/30.09/19.92/10.14 %, Jain 0.9985 to 0.9996 | `make test` (`qps_target2_reverse`) |
| The same mix in classes 4 to 7, 64 QPs, one of them exact at 20 % | as above | 39.74/30.13/19.93/10.20 %, Jain 0.9973 to 0.9999 | `make test` (`qps_classes_high`) |
| Isolation, the target 2 mix with 5 % drop in class 0 and a class 0 QP whose ACKs never arrive, host read latency 1 to 1,000 cycles (target 3) | classes 1 to 3 as target 2, class 0 within its pool cap | classes 1 to 3 at 30.10/19.90/10.14 %, Jain 0.9935 to 0.9982, class 0 at its cap of 4 blocks (464 POOL drops in class 0), no receive-buffer drop | `make test` (`qps_target3`) |
| The same with host read latency 20 to 200 cycles | as above | classes 1 to 3 at 30.08/19.92/10.16 %, Jain 0.9940 to 0.9995, no receive-buffer drop, class 0 high-water 4 blocks (660 POOL drops) | `make test` (`qps_target3_short`) |
| Exact (20 %), paced minimum (16 QPs at 1/64 of the line each) and best-effort classes together | 20/25/55 % within 2 points, paced QP within 2 % of its rate | 19.99/25.03/54.98 %, worst paced QP -0.96 % | `make test` (`qps_kinds`) |
| Retransmitted per dropped data packet, bitmap mode, 1 % drop, 10,240 data packets, 256-byte MTU (target 4) | at most 1.05 | 1.000 (94 resent for 94 dropped), 47.97 Gb/s | `make test` (`loss_target_bitmap`) |
| The same in duplicate-ACK and timeout modes | none | duplicate ACK 1.000 (105 for 105), timeout 20.045 (2,666 for 133), each RTO of timeout mode resending every PSN from UNA on | `make test` (`loss_target_dupack`, `loss_target_timeout`) |
| Go-back of 128 PSNs at 1 KB MTU, time over that of 128 new packets | at most 1.25 in the bench | 1.19, with 11 WQE reads for 11 messages | `make test` (`vdl_sq` unit test `go_back`) |
| READ goodput, one QP reading 2 x 1 MB, 4 KB MTU, no loss, host read latency up to 1,000 cycles | none | 96.63 Gb/s | `make test` (`read_goodput`) |
| READs of 64 class 3 QPs in the target 2 mix, 32 READ jobs at the responder | the test's bounds, as target 2 | 39.85/30.09/19.91/10.15 %, Jain 0.9937 to 0.9995 | `make test` (`qps_target2_reads`) |
| Ten backlogged QPs of one minimum class alone on the line, two each at MTU 256, 512, 1,024, 2,048 and 4,096, host read latency 1 to 1,000 cycles, 200,000 cycles | Jain >= 0.98 over bytes, every QP within two quanta (8,460 bytes) of the average, line at least 95 % busy | Jain 1.0000, worst QP +5,780 bytes, line 99.8 % busy | `make test` (`qps_mtus_alone`) |
| 1,024 backlogged WRITE QPs of one minimum class alone on the line, MTUs 256 to 4,096 in turn, four rounds of the class | Jain >= 0.98 over bytes, every QP within two quanta (8,460 bytes) of the average | Jain 0.9968, worst QP -4,475 bytes | `make test` (`qps_drr_1024`) |
| The same on 256 QPs, 12 of them answering READs, four rounds | as above | Jain 0.9984, worst QP +2,603 bytes | `make test` (`qps_drr_reads`) |
| One and two QPs of MTU 256 alone on the line | none | one QP 51.32 packets per 1,000 cycles (61.49 Gb/s on the wire), two QPs 26.12 and 26.14 each | `make test` (`qps_mtu256_one`, `qps_mtu256_two`) |
| Eight QPs on cached translations beside one QP whose every page needs a page-list read at 1,000 cycles of host latency | no drop of the eight, their goodput within 2 % of a run without the slow QP | no drop, 35.367 Gb/s alone and 35.336 Gb/s beside it (-0.09 %, worst QP -0.14 %) | `make test` (`rx_isolation`) |
| The same eight beside three such QPs, each streaming 1 KB WRITEs | as above | no drop, 35.376 Gb/s alone and 35.405 Gb/s beside them (+0.08 %, worst QP +0.15 %) | `make test` (`rx_isolation_three`) |
| Host port reads open at once under 128 QP pairs both ways, host read latency 900 to 1,000 cycles | 64 on either side | 60 at a, 64 at b | `make test` (`axi_reads_64`) |
| Top-level tests | all pass or listed | 578 passed, 0 failed, 21 failing as listed known issues (19 `_model` twins of case M4, 2 runs of case S4); cover points 124 of 124 hit by 356 RTL runs | `make test` |
| Unit testbenches | all pass or listed | 285 passed, 0 failed in 13 suites, 2 failing as listed known issues (`share_small_mtu_slow`, `share_away_single`) | `make test` |
| Full-size `vdl_top` at the slow corner, 2.604 ns | no negative slack | +27 ps estimated before layout, 1,606,007 cells (291,704 registers, 2,184 RAM tiles), 809,299 um2, on the tree's RTL | `make synth-top` |
| Line, branch and cover point coverage of the unit and top-level tests | 90 % each | lines 99.5 % (6,172 of 6,200), branches 98.8 % (2,758 of 2,792), from the data of the test pass itself; cover points as in the top-level row | `make coverage` |
| Mutants (30 in the table, deliberate test bugs) | every one killed, proved equivalent or waived (at most two) | 20 killed, 8 proved equivalent, 2 waived, each mutant run against its killing test alone | `make mutants` |
| Synthesis front end on the shipped build | no latch, combinational loop, undriven or multiply driven net | clean, no warnings | `make elab` |
| Formal proofs and the simulator runs of their properties | all pass | 37 passed (10 proofs and 27 simulator runs); every proof ran on its present inputs before the CI run and is recorded in `formal/proofs.tsv`, so the CI run took its recorded passes | `make formal` |
| Murphi models | under 5 minutes each | message model runs duplicate ACK 117 s (2.87 M states), bitmap 54 s (1.29 M), timeout 31 s (0.86 M) and retry limit 34 s (1.05 M), pipeline model with transmit ops and one pool block 47 s (0.47 M), lifecycle model with two connections and error reports 0.2 s (19,554 states), all on one thread and passing | `make model` |

Per-unit synthesis figures are in `syn/README.rst`, the test plan and cover points in
`doc/verification.rst`, the proofs in `doc/formal.rst` and the model results in
`doc/models.rst`.

## Known issues

Each line is a missing feature, a missed target or a failing test, with its reason. The
failing tests are listed in `dv/tests/known_issues.txt` with their cases in
`dv/tests/failures.md`.

- QPs that wait for host reads on the receive path keep at most 12 of the 16 receive slots and 176
  of the 256 buffer slots between them, one QP at most 8 slots, with further packets in a hold
  queue of 32 and dropped as BUFFER_FULL past that, so the other QPs go on (`rx_isolation`,
  `rx_isolation_three`, `hold_three`). No test reaches the case that the shared cap removes,
  because `rx_isolation_three` and the unit case `hold_three` pass with or without it. The slow
  QPs of `rx_isolation_three` get 19.21 Gb/s together, against 26.18 Gb/s without the cap, which
  we put down to the smaller share of line reads and waiting slots. The two were not measured
  apart. A QP whose first request starts to wait is not held to that cap, so each QP that
  starts to wait once it is reached takes one slot more. The waiting QPs'
  packets that cannot be kept are dropped and resent even with no loss on the link (244 of the
  three slow QPs in `rx_isolation_three`). A QP keeps at most 6 of the 8 page-list line reads, so
  a 4 KB stream that misses on every page gets about 6 pages per read latency, some 80 % of the
  line at 1,000 cycles, and its further packets are dropped (RI-3). That figure is reckoned from
  the limits and was not run at the top level.
- A translation that finds no line read it may start goes round the `vdl_mpt` pipeline again,
  and replays take its first stage ahead of new requests. Five or more such requests, one per
  pipeline stage, would keep every other translation out until a line read returns (RI-7).
  Parking such misses in the miss table until a line read is free is needed to remove this.
- A completion record taken for a message behind a hole is held until the hole is filled. A QP
  keeps at most 8 such records, so its further SENDs and WRITEs with immediate behind the hole
  are dropped and resent (`records_share`).
- A QP that already holds a READ job may take another only while more than 8 of the 32 are
  free, so with few busy QPs up to 8 jobs can stay idle (`read_jobs_full_long` takes 11 % more
  cycles than without the rule). While a job-full NAK of a QP is held for a freed job, every
  other ACK or NAK of that QP waits with it. A duplicate READ request refused for want of a job
  is recovered by the requester's RTO.
- Any WRITE_REGION makes every prepared packet stale, whatever its region, so each is
  translated once more. READ responses are withdrawn and prepared again as well, so a
  responder QP held in RTR does not hold the command back.
- A second copy of a READ response that arrives while its READ is open and its PSN is not below
  UNA is placed again with the same bytes (`read_late_copy_open`, case D1).
- A retransmission dropped because an ACK covered it has already stamped its bitmap round and
  armed the RTO at validation, and it stays charged to its QP and class (RD-3).
- A QP has one grant out, and `vdl_sq` prepares the next packet of the same message while
  that grant waits, so a QP's rate is set by its deficit. After the last packet of a message
  the next message is prepared only once that packet's op has passed, so a QP of
  single-packet messages sends one packet per pass of that loop, and the scheduler does not
  wait for it meanwhile. A minimum class whose only QP sends such messages therefore gets far
  less than its share beside a class of 4,096-byte QPs: 4.4 % of the bytes against a minimum of
  50 % in `qps_share_away_single`, which checks only the other class (review row RD-14, open).
  In the `vdl_sq` unit bench the same mix keeps the line only 83.7 % busy
  (`share_away_single`, case S2, cause not found). A class of one 256-byte QP and one
  4,096-byte QP beside eight 4,096-byte QPs at the same share gets its 50 % of the bytes with
  payload reads of up to 1,000 cycles, but the line is only 82.9 % busy, not 90 %
  (`share_small_mtu_slow`, case S1). A QP that
  catches up on missed rounds can send four 1 KB packets in a row, which at b can fill the
  places shared by QPs that wait for page-list reads, so that another waiting QP's packet is
  dropped (case S3, not seen with the design in the tree).
- A class whose QPs have all ended their messages, with none of them offered its next one yet,
  is absent, and while `vdl_sq` shows a backlog it takes part in every refill of its group with
  the multiple chosen for the other classes, until 63 decisions with both room and a backlog
  have passed. In the `vdl_sched` unit bench, with room and backlog seldom together, a class of
  share 255 beside a backlogged class of share 1 went from -1,200 to 521,040 bytes in one
  refill, and once its QP sends again it can hold its group's refills for about 16,000 cycles.
  This was seen only in that bench and was not run at the top level. Giving the refill only to
  classes that are away would remove it.
- A READ request refused at its op because its QP has 1 to 7 PSNs of window room and the request
  needs more is granted again about every 7 decisions while the window flag stays open, so each
  refusal costs a data slot of the other QPs. This was found by reading the RTL and was not run.
- One QP alone at a 256-byte MTU keeps the line only 74 % busy at any share, about one frame
  every 16 cycles against 12 on the wire (`share1_min_alone_mtu256`,
  `share1_min_share2_alone_mtu256`, case S4, cause not found). A QP's first frame was seen to
  hold a's port for 400 to 920 cycles with host reads of 200 cycles or less, and whether that
  costs other classes line time was not tested.
- A resend whose translation fails is ignored once UNA has passed its PSN, but a stale resend
  prepared again after a region rewrite reports its failure, and a PSN covered only by a
  SACK is not recognised, so such a failure can move a healthy QP to ERROR (review row
  RD-13). The rules of RD-12 and RD-13 are checked by `vdl_sq` and `vdl_ctx` unit cases
  (`retx_refresh`, `retx_covered`, `error_naks`) and by no top-level test.
- A READ response waits while an earlier report of its QP is at the context, so that a copy
  right behind its original is judged after UNA has moved. This costs a context round trip
  per response of one QP. `read_goodput` reaches 96.63 Gb/s at 4 KB MTU with it, and READs at
  small MTUs were not measured.
- In duplicate-ACK mode a lost resend is brought back only by the RTO, which also resends the
  PSNs still in flight, and the duplicate ACKs sent before its copy arrived then start a second
  recovery that resends UNA once more, as the specification asks. So each lost resend costs six
  to twelve more resends, and the figure of `loss_target_dupack` mostly counts how many resends
  the link drops. The test draws its losses per PSN and copy, not frame by frame, so that the
  count does not move with the design's timing (case R1). In timeout mode every RTO resends the
  PSNs in flight from UNA on, and with grants admitted by bytes many of them are in flight, so
  `loss_target_timeout` resends 20.045 per dropped packet.
- Every write uses AWID 0 and at most 16 CQE writes wait for their responses, so once a slow
  write response has 16 CQE writes behind it, the CQEs of every QP wait for it, as the
  specification states (case I1, `completion_isolation`).
- A SEND or WRITE-with-immediate packet refused for want of buffer chunks or a completion
  record is recovered as a loss, and nothing bounds how often one QP's packet can be refused
  while other QPs' messages hold all 32 records. Under overload such a QP can reach its retry
  limit with nothing lost on the link. `axi_reads_64_heavy` (256 QP pairs, SENDs both ways, host
  read latency of 900 to 1,000 cycles, RTO_MIN of 320 cycles) showed this before the fix of
  case G1 moved its timing, and passes now with 1,012 receive-buffer drops at b, so its pass
  shows no bound (case B2). Parked SENDs take turns for their receive WQE reads, so none
  waits behind more than 15 others (`rwqe_wait_*`).
- A doorbell of a QP whose move to RESET is BUSY holds the AXI-Lite write channel until the
  command completes, as the specification orders it, so every later register write waits too.
  The move took 29 cycles from INIT or RTR and 78 from ERROR in the top-level reset runs, and
  it lasts as long as a CQE write of the QP waits for its response (6,000 cycles in
  `reset_doorbell_busy`, where the host holds that response on purpose).
- The first fetch of a new SQ ring waits behind a fetch of the old ring that the host still
  holds, because the WQE client returns reads in request order (about 19,700 cycles in the
  `ce12_*_early` runs).
- CE-11 of the lifecycle model is replayed only approximately at the top level, by
  `drain_pgl_read_receive`, which holds a page-list read of a received WRITE, not of a SEND.
- The message and pipeline models leave AXI errors out. The lifecycle model has the AXI errors
  of its six transfer kinds and a failed send WQE check, but not CQE write errors, send-side
  page-list reads or errors of the second connection (`doc/models.rst`).
- The specification names no event that sets REMOTE_SEQUENCE, leaves open which frames the
  packet and byte counters count, and does not state what a payload read error leaves on the
  line, whether receive WQEs posted while a QP is in ERROR complete, or whether a protection
  failure of a WQE fetched in INIT or RTR moves the QP to ERROR at once or only once it could
  send. The design moves it at once and the reference model in RTS, so the `reset_prot_*`
  runs accept both. The requirements coverage table in `doc/verification.rst` lists these and
  the other gaps of the top-level tests.
- The reference model answers every host transfer with OKAY, so the 19 `_model` twins of the
  `reset_axierr_*`, `ce20_*` and `away_*` runs that need an AXI error cannot run and are listed
  as known failures (case M4). Their RTL runs pass.
- A retransmitted packet is translated again through the `vdl_mpt` cache; only the re-read WQE
  is reused across the PSNs of one message.
- A READ response that places no payload carries the fence of the write before it, and its QP
  is then woken only once the newest such fence has completed, which can be a write of another
  QP. The `vdl_sq` unit test `cmplq` covers two READs that share one fence number.
- Lint, elab and test took 12 minutes 55 seconds of the last `.ci/run` on eight cores, against
  an aim of about ten, and the whole run 13 minutes 54 seconds. The top-level suite took 4,066
  processor-seconds, and its longest test, `qps_drr_1024`, 231 s.
  On two cores (`taskset -c 0,1`) the same commit passed in 51 minutes 59 seconds, with lint,
  elab and test taking 46 minutes 58 seconds.
- Layout (`make pnr`) uses changed views of the platform's fakeram7 and fakeregfile macros,
  which `syn/macro_views.py` writes into the build folder with the M4 supply straps moved clear
  of the pin column, because the router cannot reach pins 24 nm from a strap without spacing
  violations. With them, eight common blocks, ten units and all seven parts of `vdl_sq`
  close at WC and BC with no open or DRC violation (`syn/README.rst`,
  `make pnr PNR_BLOCK=...`), every one on RTL identical to the tree's, with the present
  constraints. `vdl_sched` does not, after five attempts. The fifth, of its present RTL, met
  setup after the clock tree and stopped in global routing with 407,982 tracks of overflow and
  54 % of the die over capacity. The fourth, of the RTL before its last repairs, got through
  global routing with 321,976 tracks of overflow and ended detailed routing with 69,805
  violations, 55 opens and setup at WC 187.2 ps short. Each class runs four searches over the 1,024 QP
  bits, so every ready bit reaches 32 search trees across the die, and the RTL must cut that
  wiring before the unit can be laid out. Large blocks count their port delays from one of
  their own flops, so their ports must be timed again against the real neighbours when
  `vdl_top` is laid out whole.
- The routed netlist of every laid-out block is proved equal to the tree's RTL
  (`make equiv-routed`, table in `syn/README.rst`). `make equiv-sq` proves `vdl_sq` in parts,
  its top with its seven children as black boxes and each child alone, and `vdl_top` is
  checked unit by unit and not as one design. None of the routed netlists has run in a test.
- `make gls` on the netlist of `make synth-top` for the tree's RTL passed: the reset check from
  X (every AXI and stream output low in reset, every control output known for 4,608 cycles after
  it) and `write_basic`, `write_both` and `read_send_basic` (WRITE, SEND and READ both ways)
  with the netlist as side a and RTL as side b. No other test has run on this netlist, and the
  tests run in two states, so only the reset check looks for X.
- Two mutants (M21, M27) are waived with reasons in `dv/mutants/waivers.tsv`, and five
  proofs (M08, M14, M15, M17, M30) hold only at reduced sizes or behind a wrapper, as
  `doc/verification.rst` states (M08 also passed once at full size).
- The pipeline model has one pool block, so two blocks live at once are not explored.
  `doc/models.rst` says what that and its other limits leave out.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one folder per unit, `rtl/vdl.f` lists the shipped build |
| `rtl/include/` | localparam include files shared by every unit |
| `rtl/sva/` | bound SystemVerilog checkers, `rtl/sva/sva.f` |
| `dv/` | unit testbenches, the two-instance C++ testbench, reference model, mutants |
| `doc/` | specification, microarchitecture, design review, verification plan |
| `model/` | Murphi models of the transport messages, the context pipeline and the QP lifecycle |
| `syn/` | constraints and layout settings |
| `sw/include/` | register header for software |
| `tools/` | make include and scripts for the team's synthesis and simulation tools |
