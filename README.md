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
  one QP, read out by OpenOCD through a remote_bitbang server in the `vdl_obs` testbench.
- A core reset in mid-traffic with the peer still sending, and payload read errors sent with an
  inverted CRC-32 so the peer drops them.

## Running the tests

```
make lint     # Verilator -Wall and slang on the shipped build
make elab     # synthesis front end: no latch, loop, undriven or multiply driven net
make test     # unit testbenches and top-level tests, ending with "N passed, N failed"
make mutants  # planted faults, each applied to a copy of the RTL
make model    # Murphi models of the transport and of the context pipeline (outside CI)
make coverage # line and branch coverage of the RTL from the top-level tests (outside CI)
make formal   # SymbiYosys proofs (outside CI)
make synth    # synthesis of every unit and the full-size design at the slow corner
make pnr      # layout of one block under the OpenROAD flow scripts
make ci       # lint, elab, test and mutants, as run by .ci/run
```

`.ci/run` installs the Debian packages the tests use (tshark, zlib and libpcap headers) and
runs `make ci`. The tool versions and which tool runs each step are in `tools/README.rst`.

## Measured results

| Item | Target | Result | Measured by |
|---|---|---|---|
| Goodput, one QP, 4 KB MTU, 1 MB WRITEs, no loss, host read latency up to 1,000 cycles, 4 KB pages | 95 Gb/s | 96.27 Gb/s | `make test` (top-level `goodput`) |
| Class shares, four minimum classes 40/30/20/10 %, 200,000 cycles, scheduler alone | within 2 points, Jain >= 0.98 | 39.83/30.11/19.92/10.14 %, Jain 0.999 to 1.000 | `make test` (`vdl_sched` unit test `fair`) |
| Class shares through the whole block with 256 QPs (target 2) | as above | not measured | see Known issues |
| Isolation under 5 % drop and a silent peer (target 3) | as above | not measured | see Known issues |
| Retransmitted / dropped packets in bitmap mode at 1 % drop (target 4) | <= 1.05 | not measured | see Known issues |
| READ goodput, one QP reading 4 x 1 MB, 4 KB MTU, no loss, host read latency up to 1,000 cycles, 4 KB pages | none | 96.45 Gb/s (the WRITE run gives 96.35 Gb/s by the same method) | by hand from the capture of one run, see `doc/verification.rst` |
| Top-level tests | | 63 passed, 0 failed, 5 known issues | `dv/tests/run.sh` |
| Full-size `vdl_top` at the slow corner, 2.604 ns | no negative slack | +92 ps estimated before layout, 942,123 cells, 538,468 um2 | `make synth` |
| Line and branch coverage of the RTL from the top-level tests | 90 % each | lines 96.5 %, branches 68.5 % | `make coverage` |
| Mutants (30 drawn, deliberate test bugs) | every one killed, proved equivalent or waived (at most two) | 20 killed, 3 proved equivalent, 2 waived, 5 listed as known issues | `make mutants` |
| Murphi models | under 5 minutes each | message model 148 s (6.2 M states), pipeline model 84 s (1.07 M states) | `make model` |

Per-unit synthesis figures are in `syn/README.rst`, the test plan and cover points in
`doc/verification.rst`, and the model results in `doc/models.rst`.

## Known issues

Each line is a missing feature, a missed target or a failing test, with its reason.

- `ce2_cumulative_held` and `ce2_wrap` fail: they read UNA with `QUERY_QP` as soon as the held
  READ response reaches the receive port, before the receive path has placed it and moved
  UNA (case F7 in `dv/tests/failures.md`). The rest of each run is correct.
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
- A READ response that arrives after its READ has completed, for a sink region that software
  has already invalidated, fails its sink check and moves the requester's QP to error, where
  the specification drops it as a duplicate.
- Targets 2, 3 and 4 are not measured through the whole block: the 256-QP fair-sharing,
  isolation and recovery-ratio runs are not written yet. Target 2 is met by the scheduler alone.
- Within a class the scheduler serves QPs one packet per turn instead of by deficit round robin,
  so QPs of one class are fair in bytes only when they share an MTU. A deficit version missed
  the Jain index target in the unit test because a granted QP is held until its charge returns.
- A READ response may take the reserved slot while its QP has no deficit left (second-review
  case R-5), because per-QP deficits are not kept.
- Per-QP translations behind the 64-entry cache (second-review case R-3) are not built, so 256
  interleaved streams miss the cache on most packets.
- Retransmission is slow: each PSN is one preparation step (WQE re-read, translation, grant),
  one per QP at a time, about 200 cycles each. An RTO round of a full window takes far longer
  than the timeout, so a QP can reach its retry limit having resent only part of the window.
- A sequence NAK is not sent for an ahead packet dropped for lack of a pool block; the design
  requests an ACK instead and relies on the loss mode or the RTO. The message model was checked
  with the NAK (rule 6 in `doc/models.rst`).
- WRITE_REGION waits only for translations inside `vdl_mpt`. Packets checked before the
  command, and packets prepared in `vdl_sq` and held by their pacer, still use the old
  translation (second-review case R-1). The specification tells software to quiesce first.
- Page-list read errors are reported against QP 0, because translation requests carry no QPN.
- In `vdl_rxo`, a SEND whose receive WQE is not on chip blocks later SENDs until it is fetched.
- Flushed send WQEs that never started report opcode SEND and length 0 in their CQEs.
- Layout (`make pnr`) closes only for `vdl_crc32_64`. Blocks with RAM macros end with router
  DRC violations at the macro pins of the platform's fakeram and fakeregfile views.
- Equivalence of the synthesized and routed netlists, and a gate-level run of the netlist, have
  not been done.
- Branch coverage from the top-level tests is 68.5 % against the 90 % target (lines 96.5 %).
  Most uncovered branches are in the common library's generated search trees, and the unit
  testbenches' coverage is not merged in yet. `make coverage` is not run in CI yet.
- Five mutants (M08, M14, M15, M17, M30) survive with neither a killing test nor a finished
  equivalence proof; they are listed in `dv/mutants/known_issues.tsv` with the argument still
  to be proved. Two more (M21, M27) are waived with reasons in `dv/mutants/waivers.tsv`.
- `make formal` ends 9 passed, 1 failed and is not in CI yet. The failing proof
  (`obs_snap_resets`) shows that a TAP capture within two tck cycles of a core reset loads
  zeros instead of the finished snapshot or the not-ready pattern (`vdl_obs_snap` clears its
  data on the core reset). The proofs and their depths are in `doc/formal.rst`.
- The IDCODE value 0x0564C0D1 decodes as a real JEDEC manufacturer code.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one folder per unit, `rtl/vdl.f` lists the shipped build |
| `rtl/include/` | localparam include files shared by every unit |
| `rtl/sva/` | bound SystemVerilog checkers, `rtl/sva/sva.f` |
| `dv/` | unit testbenches, the two-instance C++ testbench, reference model, mutants |
| `doc/` | specification, microarchitecture, design review, verification plan |
| `model/` | Line and branch coverage of the RTL from the top-level tests | 90 % each | lines 96.5 %, branches 68.5 % | `make coverage` |
| Mutants (30 drawn, deliberate test bugs) | every one killed, proved equivalent or waived (at most two) | 20 killed, 3 proved equivalent, 2 waived, 5 listed as known issues | `make mutants` |
| Murphi models |
| `syn/` | constraints and layout settings |
| `sw/include/` | register header for software |
| `tools/` | make include and scripts for the team's synthesis and simulation tools |
