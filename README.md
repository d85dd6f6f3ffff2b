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

Status of this build is listed under "Known issues" below.

## Running the tests

```
make lint     # Verilator -Wall and slang on the shipped build
make elab     # synthesis front end: no latch, loop, undriven or multiply driven net
make test     # unit testbenches and top-level tests, ending with "N passed, N failed"
make mutants  # planted faults, each applied to a copy of the RTL
make model    # Murphi models of the transport and of the context pipeline (outside CI)
make ci       # lint, elab, test and mutants, as run by .ci/run
```

`.ci/run` installs the Debian packages the tests use (tshark, zlib and libpcap headers) and
runs `make ci`. The tool versions and which tool runs each step are in `tools/README.rst`.

## Measured results

## Known issues

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one folder per unit, `rtl/vdl.f` lists the shipped build |
| `rtl/include/` | localparam include files shared by every unit |
| `rtl/sva/` | bound SystemVerilog checkers, `rtl/sva/sva.f` |
| `dv/` | unit testbenches, the two-instance C++ testbench, reference model, mutants |
| `doc/` | specification, microarchitecture, design review, verification plan |
| `model/` | Murphi models |
| `syn/` | constraints and layout settings |
| `sw/include/` | register header for software |
| `tools/` | make include and scripts for the team's synthesis and simulation tools |
