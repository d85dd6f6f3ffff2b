Common library
==============

The modules in ``rtl/common`` are the shared parts that every unit builds on:
RAM wrappers, FIFOs, a register slice, synchronizers, the 64-byte CRC-32, and the
search trees behind the arbiters. ``rtl/common.f`` lists them with the include
path, and ``rtl/sva/common_sva.f`` lists the bound checkers. Every clock is
``clk`` and every reset is ``rst_n``, active low and asynchronous.

Modules
-------

.. list-table::
   :header-rows: 1
   :widths: 18 22 25 35

   * - Module
     - Parameters
     - Latency
     - Hazards and rules
   * - ``vdl_ram_1r1w``
     - ``WIDTH``, ``DEPTH``, ``ADDR_W``
     - ``rd_data`` one cycle after ``rd_en``, held until the next ``rd_en``
     - A read of the address written in the same cycle returns the old word. The
       caller forwards the write data if it needs the new one. Contents are not
       reset.
   * - ``vdl_ram_1p``
     - ``WIDTH``, ``DEPTH``, ``ADDR_W``
     - ``rd_data`` one cycle after ``en`` with ``wr_en`` low, held until the
       next ``en``
     - ``rd_data`` is undefined after a write until the next read. Contents are
       not reset.
   * - ``vdl_fifo``
     - ``WIDTH``, ``DEPTH``, ``ADDR_W``
     - a push shows at the output in the next cycle
     - ``DEPTH`` must equal ``2**ADDR_W``. Storage is flops.
   * - ``vdl_fifo_ram``
     - ``WIDTH``, ``DEPTH``, ``ADDR_W``
     - one cycle while the RAM is empty, three through the RAM
     - ``DEPTH`` must equal ``2**ADDR_W``. Adds four words of flops in front of
       the RAM.
   * - ``vdl_skid``
     - ``WIDTH``
     - one cycle
     - Holds two words. Both ``in_ready`` and ``out_valid`` come from flops.
   * - ``vdl_sync``
     - ``WIDTH``, ``STAGES`` (2)
     - ``STAGES`` cycles
     - Bits cross independently, so a bus must be Gray coded or held stable
       by a handshake.
   * - ``vdl_rst_sync``
     - none
     - assert at once, release on the second clock edge
     - One per clock domain, releasing that domain's ``rst_n``.
   * - ``vdl_crc32_64``
     - none (``LATENCY`` = 4)
     - ``out_valid`` four cycles after the ``in_last`` beat
     - One beat per cycle, no backpressure. Beat rules below.
   * - ``vdl_rr_arb``
     - ``N`` (at least 2)
     - grant is combinational, the pointer moves at the clock edge
     - ``grant_index`` is only meaningful while ``grant`` is not zero.
   * - ``vdl_find_next``
     - ``N``, ``IDX_W``
     - combinational
     - ``2**IDX_W`` must be at least ``N``. A ``start`` at or past ``N`` searches
       from bit 0. ``index`` is only meaningful while ``found`` is high.
   * - ``vdl_pri_enc``
     - ``N``, ``IDX_W``
     - combinational
     - ``2**IDX_W`` must be at least ``N``. ``index`` is only meaningful while
       ``found`` is high.

RAM wrappers
------------

Every array larger than 4,096 bits goes through a RAM wrapper. In simulation the
wrapper is a plain array. Synthesis defines ``VDL_RAM_MACROS``, and the wrapper
then tiles the array onto the ASAP7 macros, with ``fakeregfile`` tiles for
``vdl_ram_1r1w`` and ``fakeram7`` tiles for ``vdl_ram_1p``. The
``ram_macro`` unit test compares the tiled wrappers, built with our own macro
models in ``syn/models``, against the plain arrays. ``syn/README.rst`` explains
the tiling.

Neither wrapper resets its contents, so a unit that needs known contents must
sweep them after reset.

Valid/ready FIFOs
-----------------

A word moves when ``valid`` and ``ready`` are both high at a rising edge. Both
FIFOs are first-word fall-through, so ``out_data`` is the head word whenever
``out_valid`` is high. ``count`` is the number of words held, from 0 to
``DEPTH``. ``in_ready`` is a flop and depends only on ``count``, not on
``out_ready``, so a full FIFO refuses a push even in a cycle that pops.

``in_ready`` and ``out_valid`` are low during reset and ``in_ready`` stays low
for the first cycle after reset ends, so no transfer is accepted while the FIFO
is in reset. A push in the first cycle after reset is refused and must be
repeated.

``vdl_fifo_ram`` keeps its words in a ``vdl_ram_1r1w`` and reads them ahead
into a four-word flop queue that drives ``out_data``. A RAM read is issued only
when the queue has room for it and for the read already in flight, so the read
decision uses flops only and ``out_ready`` never reaches the RAM. The four
entries cover the three cycles a credit takes to come back, so one push and one
pop per cycle are sustained. While the RAM and the read stage are empty, a push
goes straight into the queue. For example, a single word pushed into an empty
``vdl_fifo_ram`` is at the output one cycle later, the same as in ``vdl_fifo``.

``vdl_skid`` is a two-entry register slice for breaking a long ``ready`` path. A
word goes to the output register when that register is free or being emptied,
and otherwise into the skid register, which drops ``in_ready`` for the next
cycle. With ``out_ready`` held high it passes one word per cycle.

CRC-32
------

``vdl_crc32_64`` computes the CRC-32 that zlib's ``crc32()`` returns
(reflected polynomial ``0xEDB88320``, initial value and final xor
``0xFFFFFFFF``) over a byte stream delivered 64 bytes per beat. Byte ``k`` of a
beat is ``in_data[8k+7:8k]`` and is taken before byte ``k+1``.

The valid bytes of a beat are ``in_start`` up to ``in_bytes - 1``. On beats
without ``in_first``, ``in_start`` is ignored and counts as 0. The bound checker
asserts these rules:

* ``in_bytes`` is 1 to 64, and is 64 on every beat except the ``in_last`` beat.
* On an ``in_first`` beat, ``in_start`` is below ``in_bytes``.
* The first valid beat after reset or after an ``in_last`` beat has ``in_first``.

For example, the transport header starts at byte 42 of the first beat, so that
beat has ``in_first`` high, ``in_start`` = 42 and ``in_bytes`` = 64. A 10-byte
frame at the same place fits in one beat with ``in_first`` and ``in_last`` both
high, ``in_start`` = 42 and ``in_bytes`` = 52. A new frame may start in the
cycle after an ``in_last`` beat, and idle cycles may occur anywhere.

Every beat is folded in as if it were full, with absent bytes zeroed. The data
goes through a constant 512-to-32 matrix and the running register through the
matrix that advances it by 64 zero bytes. A first beat that starts at byte S
loads a constant instead of the running register, namely the initial value
advanced by the 64 - S bytes that would follow it. After the last beat, the
zero bytes above ``in_bytes`` are taken back out with rewind matrices (the
inverse of the advance), first 0 to 7 bytes and then 0 to 56 bytes in steps of
eight, and the result is inverted. The matrices are generated by
``rtl/common/gen_crc32_tables.py`` into ``vdl_crc32_64_tables.vh``. The script
takes no arguments and must be run again if the table format changes.

.. list-table::
   :header-rows: 1
   :widths: 15 45 40

   * - Stage
     - Work
     - Longest path
   * - 1
     - byte mask, eight 64-bit partial products, first-beat constant
     - mask decode and an XOR tree of up to 64 inputs
   * - 2
     - running register: advance or first constant, xor the partials
     - about six XOR levels, the only loop
   * - 3
     - rewind 0 to 7 bytes
     - row select and an XOR tree of up to 32 inputs
   * - 4
     - rewind 0 to 56 bytes, invert, register ``out_crc``
     - as stage 3

No stage has more than about ten XOR levels after its select, which fits the
2.6 ns cycle. Synthesis and the layout of the block alone both meet it with
positive slack (``syn/README.rst``, ``make synth`` and
``make pnr PNR_BLOCK=common/crc32_64``).

Arbiter and search trees
------------------------

``vdl_pri_enc`` finds the lowest set bit with a binary tree of ``IDX_W`` levels.
Each node keeps whether its half has a set bit and, if it does, the offset of
the lowest one, preferring its lower half. ``vdl_find_next`` runs two such trees
side by side, one over the bits at or after ``start`` and one over the whole
vector, and takes the first if it found anything. With ``N`` = 1024 the path is
a 10-bit compare, then ten mux levels, then one final mux, so a full search fits
in one cycle.

``vdl_rr_arb`` grants the first request at or after its pointer. When
``advance`` is high and something is granted, the pointer moves to the position
after the grant, so the granted requester has the lowest priority in the next
round. With every request high and ``advance`` held high, the grant rotates
through all ``N`` requesters in order.

Checkers
--------

``rtl/sva`` has a checker for ``vdl_fifo``, ``vdl_fifo_ram``, ``vdl_skid``,
``vdl_crc32_64`` and ``vdl_rr_arb``. Each file ends in a ``bind`` by module
name, so every instance in a build that includes ``rtl/sva/common_sva.f`` is
checked. The checkers assert that:

* no push is accepted when full and no pop when empty,
* ``count`` stays in range and follows the handshakes,
* a stalled output holds its data,
* ready and valid are low in reset,
* the RAM FIFO never reads the entry it writes and never overfills its queue,
* the CRC beats follow the rules above and the result comes with its latency,
* a grant is one-hot and only goes to a requester.

A reset held from time zero has no falling edge in simulation, so the flops only
clear at the first clock. The reset checks therefore start once a falling edge
of ``rst_n`` or a clock edge in reset has been seen.

Tests
-----

``dv/unit/common/run.sh``, run from the repository root, builds every test with
Verilator into ``build/common`` and runs it from a random initial state with the
checkers on. It prints one line per test and ends with ``N passed, N failed``.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Stimulus and reference
   * - ``fifo_d2``, ``fifo_d8``, ``fifo_ram_d4``, ``fifo_ram_d32``, ``skid``
     - random push and pop rates from 10 to 100 percent, reset in mid-traffic and
       a push in the first cycle after it, against a queue model. At full rate
       both sides must move a word every cycle.
   * - ``ram_1r1w``, ``ram_1p``
     - random reads and writes against an array, with many same-address reads
       and writes
   * - ``sync_2``, ``sync_3``, ``rst_sync``
     - delay and reset of the flop chains, reset asserted between and at edges
   * - ``crc32_64``
     - every length up to 192 bytes at every start offset, then 1,500 random
       frames of 1 to 9,000 bytes, back to back and with gaps, then resets in
       mid-frame and with results in flight, all against zlib
   * - ``rr_arb_5``, ``rr_arb_8``
     - random requests and advances against a pointer model, and rotation under
       full load
   * - ``find_next_5``, ``find_next_8``, ``find_next_13``, ``find_next_1024``
     - every vector and start for the small sizes, 20,000 random vectors of
       several densities with eight starts each for 1,024, against a plain loop
   * - ``pri_enc_1``, ``pri_enc_8``, ``pri_enc_13``, ``pri_enc_1024``
     - every vector for the small sizes, 20,000 random vectors for 1,024
