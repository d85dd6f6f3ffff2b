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

READ is not built end to end (see Known issues).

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
| Goodput, one QP, 4 KB MTU, 1 MB WRITEs, no loss, host read latency up to 1,000 cycles, 4 KB pages | 95 Gb/s | 96.27 Gb/s | `make test` (top-level `goodput`) |
| Class shares, four minimum classes 40/30/20/10 %, 200,000 cycles, scheduler alone | within 2 points, Jain >= 0.98 | 39.83/30.11/19.92/10.14 %, Jain 0.999 to 1.000 | `make test` (`vdl_sched` unit test `fair`) |
| Class shares through the whole block with 256 QPs (target 2) | as above | not measured | see Known issues |
| Isolation under 5 % drop and a silent peer (target 3) | as above | not measured | see Known issues |
| Retransmitted / dropped packets in bitmap mode at 1 % drop (target 4) | <= 1.05 | not measured | see Known issues |
| Top-level tests | | 52 passed, 0 failed, 16 known issues | `make test` |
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
- A READ response that fails its sink check is dropped without moving the QP to error.
- Flushed send WQEs that never started report opcode SEND and length 0 in their CQEs.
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
