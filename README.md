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

Every unit is described in `doc/microarchitecture.rst`. What is seen at the ports and
registers is specified in `doc/interface.rst`, and software uses `sw/include/vdl_regs.h`.

## Features

What runs in this build, as exercised by `make test`:

- Reliable-connection WRITE and WRITE with immediate between two instances, messages of 0 bytes
  to 1 MB, MTU 256 to 4,096 bytes, any source and destination alignment, 4 KB and 2 MB pages,
  PSN wrap at 2^24 inside an open window.
- SEND/RECEIVE with receive WQEs matched by message number (`send_basic`).
- READ at both ends. The requester sends requests of up to 16 responses clipped to the window
  (never below 8) and places responses out of order through the sink key. The responder holds 32 READ jobs
  of many QPs at once and streams each one's responses, preparing the next while the current
  one is sent (`read_send_basic`, `read_live_peer`, the counterexample runs `ce*`).
- Loss recovery in all three per-QP modes (duplicate ACK, receiver bitmap, timeout) under drop,
  duplication, reordering up to 32 deep, corruption and pauses on the link, with a 128-PSN
  window, SACK bitmaps, RTT estimation and exponential backoff.
- 1,024 QP contexts in a read-modify-write pipeline with per-QPN hazard detection and forwarding,
  the bitmap pool with per-bank class reservations, the QP state machine with error flush and the
  drained flag.
- Host side: AXI-Lite registers and commands, doorbell FIFOs, 64 completion queues with fenced
  CQE writes, overflow handling and interrupt moderation; AXI4 master with 64 tagged reads, a
  64 KB reorder buffer with client quotas, 4 KB splitting and strobed write packing.
- Line side: header build, payload shift-merge, IPv4 checksum and CRC-32 at 64 bytes per cycle;
  a receive parser that never stalls the MAC and drops with a counted reason.
- Scheduler with eight exact, minimum or best-effort classes, per-QP pacers and the reserved
  ACK slot; counters per class and for 64 selected QPs; the JTAG TAP with an atomic snapshot of
  one QP, read out by OpenOCD through a remote_bitbang server in the `vdl_obs` testbench and in
  the top-level testbench while both instances carry traffic (`tap_snapshot_openocd`).
- Region checks of key, PD, rights and bounds on received requests and of local keys on sent
  WQEs, with 4 KB, 2 MB and contiguous regions, a remote access NAK and an error of that QP
  alone (`prot_*`); MODIFY_QP rules in every state (`modify_qp_states`); QPs sent to ERROR in
  mid-traffic, drained and reused (`qperr_*`); TAP resets under traffic (`tap_reset_*`).
- A core reset in mid-traffic with the peer still sending, and payload read errors sent with an
  inverted CRC-32 so the peer drops them.

## Running the tests

```
make lint     # Verilator -Wall and slang on the shipped build
make elab     # synthesis front end: no latch, loop, undriven or multiply driven net
make test     # unit testbenches and top-level tests, ending with "N passed, N failed"
make mutants  # planted faults, each applied to a copy of the RTL
make model    # Murphi models of the transport and of the context pipeline (outside CI)
make coverage # line, branch and cover point coverage of the unit and top-level tests
make formal   # SymbiYosys proofs and the simulator runs of their properties
make synth    # synthesis of every unit and the full-size design at the slow corner
make pnr      # layout of one block under the OpenROAD flow scripts
make ci       # lint, elab, test, mutants, coverage and formal, as run by .ci/run
```

`.ci/run` installs the Debian packages the tests use (tshark, zlib and libpcap headers) and
runs `make ci`. The tool versions and which tool runs each step are in `tools/README.rst`.

## Measured results

| Item | Target | Result | Measured by |
|---|---|---|---|
| Goodput, one QP, 4 KB MTU, 1 MB WRITEs, no loss, host read latency up to 1,000 cycles, 4 KB pages | 95 Gb/s | 96.17 Gb/s | `make test` (top-level `goodput`) |
| Class shares, four minimum classes 40/30/20/10 %, 200,000 cycles, scheduler alone | within 2 points, Jain >= 0.98 | 39.83/30.11/19.92/10.14 %, Jain 0.999 to 1.000 | `make test` (`vdl_sched` unit test `fair`) |
| Class shares through the whole block, 256 QPs, 1 KB MTU, host read latency 20 to 200 cycles (target 2) | as above | 39.81/30.08/19.94/10.17 %, Jain 0.9992 to 1.0000 | `make test` (`qps_target2_short`) |
| The same with host read latency 1 to 1,000 cycles (target 2) | as above | 39.86/30.07/19.91/10.17 %, Jain 0.9906 or more, 84.0 % of the line used; missed, 11 BUFFER_FULL drops at the receiver | `make test` (`qps_target2`) |
| The same at 20 to 200 cycles with messages of 64 to 6,000 bytes | as above | 39.81/30.09/19.91/10.20 %, Jain 0.9783 in class 3 (missed), 0.9936 or more in the others | `make test` (`qps_target2_mixed`) |
| The same at 20 to 200 cycles with reverse traffic | as above | 39.91/30.07/19.87/10.16 %, Jain 0.9971 or more | `make test` (`qps_target2_reverse`) |
| Exact (20 %), paced minimum (16 QPs at 1/64 of the line each) and best-effort classes together | 20/25/55 % within 2 points, paced QP within 2 % of its rate | 19.96/24.97/55.07 %, worst paced QP -0.96 % | `make test` (`qps_kinds`) |
| Isolation, 5 % drop in class 0 and a QP whose ACKs never arrive, host read latency 20 to 200 cycles (target 3) | classes 1 to 3 as above, class 0 within its pool cap of 4 blocks | 30.08/19.89/10.17 %, Jain 0.9992 or more, no POOL or BUFFER_FULL drop outside class 0; class 0 high-water 4 blocks | `make test` (`qps_target3_short`) |
| The same with host read latency 1 to 1,000 cycles (target 3) | as above | 30.07/19.93/10.17 %, Jain 0.9928 or more; missed, 5 BUFFER_FULL drops at the receiver, 3 outside class 0; class 0 high-water 4 blocks | `make test` (`qps_target3`) |
| Pool driven empty by one class (corner case) | reserved class never refused, every block returns | hog refused 32 times at 240 blocks, reserved class 0 drops, later class gets all 240 blocks | `make test` (`qps_pool_exhaustion`) |
| Retransmitted / dropped packets in bitmap mode at 1 % drop (target 4) | <= 1.05 | 1.40, missed (duplicate ACK 1.00, timeout 1.03) | `make test` (top-level `loss_target_bitmap`, `_dupack`, `_timeout`) |
| Top-level tests | | 52 passed, 0 failed, 16 known issues | `make test` |
| Class shares through the whole block with 256 QPs (target 2) | as above | not measured | see Known issues |
| Isolation under 5 % drop and a silent peer (target 3) | as above | not measured | see Known issues |
| Retransmitted / dropped packets in bitmap mode at 1 % drop (target 4) | <= 1.05 | not measured | see Known issues |
| READ goodput, one QP reading 4 x 1 MB, 4 KB MTU, no loss, host read latency up to 1,000 cycles, 4 KB pages | none | 96.45 Gb/s (the WRITE run gives 96.35 Gb/s by the same method) | by hand from the capture of one run, see `doc/verification.rst` |
| Top-level tests | | 63 passed, 0 failed, 5 known issues | `dv/tests/run.sh` |
| Full-size `vdl_top` at the slow corner, 2.604 ns | no negative slack | +92 ps estimated before layout, 942,123 cells, 538,468 um2 | `make synth` |
| Line and branch coverage of `rtl/vdl.f`, unit testbenches and 15 top-level tests merged | 90 % each | lines 99.2 %, branches 98.3 % | `make coverage` |
| Cover points of the test plan, same 15 top-level tests | 90 % | 41 of 41 hit | `make coverage` |
| Formal proofs and the simulator runs of their properties | every one passes | 10 proofs and 27 runs pass | `make formal` |
| Mutants (30 drawn, deliberate test bugs) | every one killed, proved equivalent or waived (at most two) | 20 killed, 3 proved equivalent, 2 waived, 5 listed as known issues | `make mutants` |
| Murphi models | under 5 minutes each | message model 148 s (6.2 M states), pipeline model 84 s (1.07 M states) | `make model` |

Per-unit synthesis figures are in `syn/README.rst`, the test plan, cover points and coverage
in `doc/verification.rst`, the proofs and their depths in `doc/formal.rst`, and the model
results in `doc/models.rst`.

## Known issues

Each line is a missing feature, a missed target or a failing test, with its reason.

- READ is not built end to end: `vdl_sq` has no READ-response jobs, so READ requests are never
  answered. The tests `read_send_basic`, `read_live_peer` and the RTL runs of model
  counterexamples CE-1 to CE-4 (`ce*`) fail and are listed in `dv/tests/known_issues.txt`.
- Retransmitted READ requests ask for up to 16 responses from the lost PSN, not only the
  missing ones, and READ requests are not clipped to the window by `vdl_sq` (the context
  refuses them until they fit).
- Target 4 is not measured through the whole block yet. With host read latency of 1 to
  1,000 cycles, 256 QPs of 1 KB WRITEs fill only about 84 % of the line (`qps_target2`),
  because every read holds its ARID until it is returned in request order and WQE fetches
  and payload reads then use up their ARIDs. The shares and Jain's index of targets 2 and 3
  are met, but the receiver still drops a few frames with BUFFER_FULL (`qps_target2`,
  `qps_target3`).
- CQEs of a wrapped SQ or RQ ring carry the unmasked WQE index (`qps_ring_wrap`).
- An assertion on the CQ counters in `vdl_host` fails when many QPs complete on one CQ at
  once (`qps_many_acks`, `qps_target2_reverse`). Completions and data are right.
- READs answered in the target 2 mix (`qps_target2_reads`) wait for READ to be built.
- Targets 2 and 3 are not measured through the whole block: the 256-QP fair-sharing and
  isolation runs are not written yet. Target 2 is met by the scheduler alone.
- Target 4 is missed: at 1 % drop in bitmap mode 274 data packets are resent for 196 dropped
  (1.40), at 24 Gb/s with a 256-byte MTU (`loss_target_bitmap`, case L4).
- ACKs are sent before the coalescing count or time is reached (`ack_by_count`,
  `ack_by_time`, case L1).
- After an SQ or RQ wraps, CQEs carry the WQE index unmasked, for example 16 for index 0 of a
  16-entry ring (`sq_wrap`, case L3).
- `ce2_cumulative_held` and `ce2_wrap` fail: they read UNA with `QUERY_QP` as soon as the held
  READ response reaches the receive port, before the receive path has placed it and moved
  UNA (case F11 in `dv/tests/failures.md`). The rest of each run is correct.
- A READ request that finds all 32 job slots of the responder taken is dropped. In a probe
  where a requester refilled its full window one response per request, the requester then
  never resent the dropped PSN although the responder repeated its ACK, and the run hung.
  Requests are now clipped to no fewer than 8 responses, so one QP cannot fill the store, but
  many QPs can, and the recovery after such a drop has not been found or tested.
- A retransmitted READ request asks for the one response of its PSN, so a READ that lost
  several responses resends one request per lost response.
- The responder checks a READ request's key, PD, right and first response range before it
  accepts the request, and each later response's range when it prepares it. A later response
  that fails (a request running past its region, or a region rewritten meanwhile) moves the
  responder's QP to error with LOCAL_PROTECTION, but no NAK is sent, so the requester ends
  with retry exceeded.
- Targets 2, 3 and 4 are not measured through the whole block: the 256-QP fair-sharing,
  isolation and recovery-ratio runs are not written yet. Target 2 is met by the scheduler alone.
- Within a class the scheduler serves QPs one packet per turn instead of by deficit round robin,
  so QPs of one class are fair in bytes only when their packets have one length
  (`qps_target2_mixed`). A deficit version missed
  the Jain index target in the unit test because a granted QP is held until its charge returns.
- A READ response may take the reserved slot while its QP has no deficit left (second-review
  case R-5), because per-QP deficits are not kept.
- Retransmission is slow: each PSN is one preparation step (WQE re-read, translation, grant),
  one per QP at a time, about 200 cycles each. An RTO round of a full window takes far longer
  than the timeout, so a QP can reach its retry limit having resent only part of the window.
- A sequence NAK is not sent for an ahead packet dropped for lack of a pool block; the design
  requests an ACK instead and relies on the loss mode or the RTO. The message model was checked
  with the NAK (rule 6 in `doc/models.rst`).
- WRITE_REGION waits for every received packet checked against the old entry, but not for
  packets prepared in `vdl_sq` (held by their pacer or with payload reads in flight), which
  may still read through the old translation (second-review case R-1). The specification
  tells software to quiesce the sending QPs first.
- A READ response that fails its sink check is dropped without moving the QP to error.
- Flushed send WQEs that never started report opcode SEND and length 0 in their CQEs.
- WRITE_REGION waits only for translations inside `vdl_mpt`. Packets checked before the
  command, and packets prepared in `vdl_sq` and held by their pacer, still use the old
  translation (second-review case R-1), and their writes land in the old pages after the command
  has completed (`prot_region_rewrite`, `prot_region_rewrite_same_key`). The specification
  tells software to quiesce first.
- Page-list read errors also move QP 0 to ERROR, because translation requests carry no QPN
  (`prot_page_list_error`).
- A READ response that fails its sink check is dropped without moving the QP to error.
- In `vdl_rxo`, a SEND whose receive WQE is not on chip blocks later SENDs until it is fetched,
  those of other QPs included (`send_blocking_other_qp`).
- Flushed send WQEs that never started report opcode SEND and length 0 in their CQEs
  (`prot_local_key`, `prot_local_bounds`, `qperr_*`).
- MODIFY_QP refuses an out-of-range SQ or RQ size in RTR, RTS or ERROR with BAD_ARG, where the
  group rule comes first and gives BAD_FIELD (`modify_qp_states`).
- The CQ assertion `a_pi_behind_alloc` fails when a QP flushes into a CQ that another QP
  completes on (`prot_region_rewrite`).
- Layout (`make pnr`) closes only for `vdl_crc32_64`. Blocks with RAM macros end with router
  DRC violations at the macro pins of the platform's fakeram and fakeregfile views.
- Equivalence of the synthesized and routed netlists, and a gate-level run of the netlist, have
  not been done.
- Five mutants (M08, M14, M15, M17, M30) survive with neither a killing test nor a finished
  equivalence proof; they are listed in `dv/mutants/known_issues.tsv` with the argument still
  to be proved. Two more (M21, M27) are waived with reasons in `dv/mutants/waivers.tsv`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one folder per unit, `rtl/vdl.f` lists the shipped build |
| `rtl/include/` | localparam include files shared by every unit |
| `rtl/sva/` | bound SystemVerilog checkers, `rtl/sva/sva.f` |
| `dv/` | unit testbenches, the two-instance C++ testbench, reference model, mutants |
| `doc/` | specification, microarchitecture, design review, verification plan |
| `model/` | Murphi models of the transport and of the context pipeline |
| `syn/` | constraints and layout settings |
| `sw/include/` | register header for software |
| `tools/` | make include and scripts for the team's synthesis and simulation tools |
