vidalia-rdma interface specification
====================================

vidalia-rdma is a reliable-connection transport engine. Software posts work
requests into rings in host memory and rings a doorbell. The block reads the
requests and their payload over its AXI4 master, sends them as UDP/IPv4 frames on
its transmit stream, and places arriving data straight into host memory. Each
queue pair (QP) talks to exactly one remote QP. The block supports 1,024 QPs, 64
completion queues (CQs) and 4,096 memory regions.

Field positions and codes are also given in the localparam files in
``rtl/include`` and in the C header ``sw/include/vdl_regs.h``, and the two always
agree.

Conventions
-----------

* A PSN is 24 bits. PSN arithmetic is modulo 2^24, and "A - B" below is that
  difference. PSN A is *before* B when ``(B - A) mod 2^24`` lies in 1 to 2^23 - 1.
* The window is 128 PSNs. UNA is the requester's oldest unacknowledged PSN and
  EPSN the responder's next expected PSN.
* Host memory structures (WQEs, CQEs, page lists) are little-endian. Header fields
  on the wire are big-endian (network order).
* On the streams, byte k of a beat is ``tdata[8k+7:8k]``.
* Time inside the block is counted in core cycles (timestamps) and in ticks of
  ``REG_TICK`` cycles (timers).

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - Port
     - Dir
     - Function
   * - ``clk``
     - in
     - Core clock, 384 MHz.
   * - ``rst_n``
     - in
     - Core reset, active low. Asserts asynchronously, released through a
       two-flop synchronizer.
   * - ``m_axi_*``
     - out/in
     - AXI4 master to host memory. 64-bit address, 512-bit data, 6-bit IDs.
       INCR bursts of 64-byte beats (``*size`` = 6), at most 64 beats, never
       across a 4 KB boundary. Up to 64 reads outstanding.
   * - ``s_axil_*``
     - in/out
     - AXI4-Lite slave, 16-bit byte address, 32-bit data. Only full-word
       accesses are defined. An unmapped address reads zero and ignores writes,
       with an OKAY response. The port takes one write at a time: the next
       write's address and data are accepted once the response of the one ahead
       has been taken.
   * - ``tx_axis_*``
     - out/in
     - Transmit frames to the MAC (``tdata``, ``tkeep``, ``tlast``, ``tvalid``,
       ``tready``). The frame starts at byte 0 of the first beat. ``tkeep`` is all
       ones except on the last beat, where it marks the low bytes in use. The MAC
       adds the FCS.
   * - ``rx_axis_*``
     - in/out
     - Received frames without FCS, same format, with ``tuser`` on the last beat
       for a bad FCS. ``tready`` is high whenever the core is out of reset, so the
       MAC is never stalled.
   * - ``irq_cq[63:0]``
     - out
     - Level interrupt per CQ (see Completion queues).
   * - ``irq_err``
     - out
     - Level interrupt, high while ``REG_IRQ_STATUS & REG_IRQ_ENABLE`` is non-zero.
   * - ``tck``, ``trst_n``, ``tms``, ``tdi``, ``tdo``, ``tdo_en``
     - in/out
     - IEEE 1149.1 TAP. ``tdo_en`` is high while a data or instruction register
       is shifting.

Host memory reads
~~~~~~~~~~~~~~~~~

Every read in flight has an ARID of its own, and a read that crosses a 4 KB
boundary leaves as two bursts with the same ARID. Host memory may return reads of
different ARIDs in any order and may interleave their beats. Within one ARID the
beats must come in order, as AXI4 requires. An ARID is issued again only after the
last beat of its read has arrived, so it is busy only for the host latency and not
while the data waits inside the block.

The ARIDs are split among four kinds of read, and each kind has its own return
order inside the block.

.. list-table::
   :header-rows: 1

   * - Reads
     - ARIDs
     - Handed on
   * - Send WQE fetches
     - 0 to 23
     - In request order
   * - Transmit payload, READ responses included
     - 24 to 51
     - In request order
   * - Receive WQE fetches
     - 52 to 55
     - Each as soon as its data is in
   * - Page-list lines
     - 56 to 63
     - Each as soon as its data is in

Because receive WQE fetches are not held in order, a slow fetch delays only the
SENDs of its own QP. For example, if the fetch for QP 9 takes 20,000 cycles, the
fetches that QP 10 issues after it come back at the normal latency, and QP 10's
SENDs complete first. Up to 16 SENDs wait for their receive WQE fetches at once, and
they take the four IDs in turn, so a waiting SEND issues its fetch after at most 15
others. In the same way a slow page-list line holds up only the
packets that need that line.

Host memory writes
~~~~~~~~~~~~~~~~~~

Placement writes and CQE writes share the write channels, and every write uses
AWID 0, so the host returns write responses in the order the writes were issued.
A write counts as complete when its response arrives, and a write split at a 4 KB
boundary completes with its second response. At most 64 write bursts wait for their
responses at a time, so once 64 are open the next burst is issued only after the
oldest has its response.

An error response to a read or write moves the QP the transfer was made for to
ERROR with cause AXI_ERROR, unless the QP has been moved to RESET since the block
requested the transfer. Such a transfer belongs to the connection the QP has left,
so its error is ignored, whenever it arrives. The read is still returned as failed
inside the block and the write counts as complete, but the QP does not move to
ERROR and ``IRQ_STATUS.AXI_ERROR`` is not set. Every read or write of the QP that
leaves the AXI master before the MODIFY_QP to RESET completes is of this kind. So
is a page-list read that a translation of the old connection, asked for before the
QP moved on to INIT, starts later. A WQE read that a doorbell starts while the QP
is in RESET belongs to the new connection. For example, a receive WQE read that
QP 5 issued in RTR and that gets SLVERR 2,000 cycles later, after QP 5 was reset
and set up again to RTR, leaves QP 5 in RTR.

Wire format
-----------

Every frame is Ethernet II, IPv4 without options, UDP, the 64-byte transport
header, the payload and a 4-byte CRC-32 trailer. The payload starts at byte 106,
which is byte 42 of the second beat. A frame is 110 bytes plus the payload.

.. list-table:: Ethernet, IPv4 and UDP
   :header-rows: 1

   * - Bytes
     - Field
     - Value
   * - 0-5
     - Destination MAC
     - The QP's path (modify QP, PATH)
   * - 6-11
     - Source MAC
     - ``REG_MAC_HI``, ``REG_MAC_LO``
   * - 12-13
     - EtherType
     - 0x0800
   * - 14
     - Version and IHL
     - 0x45
   * - 15
     - DSCP and ECN
     - DSCP = class x 8 (so the byte is class x 32 + 2), ECN = ECT(0).
       A receiver counts CE marks.
   * - 16-17
     - Total length
     - 96 + payload
   * - 18-19
     - Identification
     - 0
   * - 20-21
     - Flags and fragment offset
     - 0x4000 (DF)
   * - 22
     - TTL
     - 64
   * - 23
     - Protocol
     - 17
   * - 24-25
     - Header checksum
     - RFC 791 ones' complement
   * - 26-29
     - Source IP
     - ``REG_IP_ADDR``
   * - 30-33
     - Destination IP
     - The QP's path
   * - 34-35
     - UDP source port
     - The QP's path
   * - 36-37
     - UDP destination port
     - ``REG_UDP_PORT``
   * - 38-39
     - UDP length
     - 76 + payload
   * - 40-41
     - UDP checksum
     - 0 (allowed for UDP over IPv4)

.. list-table:: Transport header (byte offsets from byte 42 of the frame)
   :header-rows: 1

   * - Bytes
     - Field
     - Use
   * - 0
     - Opcode
     - See the opcode table
   * - 1
     - Flags
     - Bit 0 ACK_REQ (last packet of a message, asks for an ACK now). Bit 1 RETX
       (a retransmission, informational).
   * - 2
     - Version
     - 0x01
   * - 3
     - Syndrome
     - NAK only: 1 sequence error, 2 receiver not ready, 3 remote access error,
       4 invalid request
   * - 4-7
     - Destination QPN
     - 24 bits in bytes 5-7, byte 4 zero. Values of 1,024 and up are dropped.
   * - 8-11
     - PSN
     - 24 bits in bytes 9-11. An ACK carries the cumulative PSN and a NAK the
       NAKed PSN.
   * - 12-15
     - MSN
     - 24 bits in bytes 13-15. A SEND or WRITE with immediate carries the
       number of its message among the QP's SEND and WRITE-with-immediate
       messages, from 0. Other requests carry the number of the message among
       all the QP's messages. An ACK or NAK carries the number of SEND and
       WRITE-with-immediate messages whose last PSN EPSN has passed.
   * - 16-19
     - Offset
     - Byte offset of this packet's payload within the message
   * - 20-23
     - Message length
     - Total bytes of the message (READ request: bytes to read)
   * - 24-31
     - Remote address
     - In a data packet, the base address of the message at the receiver, and
       the packet's data goes to remote address + offset. In a READ request,
       the address to read. In a READ response, the requester's sink address.
   * - 32-35
     - Remote key
     - The key for the remote address (READ response: the sink key)
   * - 36-39
     - Immediate
     - WRITE with immediate only
   * - 40-43
     - Timestamp
     - Core cycle count when the packet was sent (requests)
   * - 44-51
     - Sink address
     - READ request only
   * - 52-55
     - Sink key
     - READ request only
   * - 44-59
     - SACK bitmap
     - ACK only. Bit i (PSN cumulative + 1 + i) is bit i mod 8 of byte 44 + i / 8.
   * - 60-63
     - Echo timestamp
     - In an ACK or NAK, the timestamp of the newest request packet that
       arrived expected, ahead or duplicate. In a READ response, the timestamp
       of the READ request that the response answers, the same in every
       response of that request

.. list-table:: Opcodes
   :header-rows: 1

   * - Code
     - Opcode
     - Payload
   * - 0x00-0x03
     - SEND first, middle, last, only
     - yes (only/last may be empty)
   * - 0x06-0x08
     - WRITE first, middle, last
     - yes
   * - 0x09
     - WRITE last with immediate
     - yes
   * - 0x0A
     - WRITE only
     - yes, may be empty
   * - 0x0B
     - WRITE only with immediate
     - yes, may be empty
   * - 0x0C
     - READ request
     - none
   * - 0x0D-0x10
     - READ response first, middle, last, only
     - yes
   * - 0x11
     - ACK
     - none
   * - 0x12
     - NAK
     - none

The CRC-32 trailer follows the payload at once. It is the value zlib's
``crc32()`` computes over the transport header and payload, sent least
significant byte first. A frame with a wrong trailer is dropped with reason CRC.

A message of L bytes at MTU M (256 << code, 256 to 4,096) is ceil(L / M) packets,
and a message of 0 bytes is one packet. Every packet but the last carries exactly
M bytes. A READ of L bytes takes ceil(L / M) PSNs (one per response) and at least
one.

Registers
---------

.. list-table:: Global registers
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Function
   * - 0x0000
     - ID
     - RO
     - 0x56444C01
     - Block identifier and version
   * - 0x0004
     - CTRL
     - RW
     - 0
     - Bit 0 TX_ENABLE, bit 1 RX_ENABLE. With TX_ENABLE low nothing is granted
       and no frame is started, ACKs and NAKs included. A frame under way
       finishes. With RX_ENABLE low, frames are dropped and counted (NOT_READY).
   * - 0x0008
     - STATUS
     - RO
     - 0
     - Bit 0 INIT_DONE, bit 1 CMD_BUSY
   * - 0x0010
     - MAC_LO
     - RW
     - 0
     - Low 32 bits of the local MAC address (byte 5 of the address in bits 7:0)
   * - 0x0014
     - MAC_HI
     - RW
     - 0
     - Bits 15:0 hold the high 16 bits of the local MAC address (byte 0 in bits
       15:8)
   * - 0x0018
     - IP_ADDR
     - RW
     - 0
     - Local IPv4 address
   * - 0x001C
     - UDP_PORT
     - RW
     - 0x5644
     - Bits 15:0 hold the UDP destination port sent, and the port accepted on
       receive
   * - 0x0020
     - SQ_DOORBELL
     - WO
     -
     - Bits 9:0 QPN, bits 31:16 new SQ producer index
   * - 0x0024
     - RQ_DOORBELL
     - WO
     -
     - Bits 9:0 QPN, bits 31:16 new RQ producer index
   * - 0x0028
     - TICK
     - RW
     - 384
     - Core cycles per timer tick (1 us at 384 MHz). A write of 0 stores 1.
   * - 0x002C
     - RTO_MIN
     - RW
     - 50
     - Lower clamp of the retransmission timeout, in ticks
   * - 0x0030
     - RTO_MAX
     - RW
     - 50000
     - Upper clamp, in ticks (also caps backoff)
   * - 0x0034
     - RTO_INIT
     - RW
     - 1000
     - Timeout used before a QP has an RTT sample, in ticks
   * - 0x0040
     - IRQ_STATUS
     - W1C
     - 0
     - Bit 0 CQ_OVERFLOW, bit 1 QP_ERROR (a QP entered ERROR), bit 2 AXI_ERROR
   * - 0x0044
     - IRQ_ENABLE
     - RW
     - 0
     - Same bits. ``irq_err`` is the OR of the enabled status bits.
   * - 0x0048
     - ERR_QP
     - RO
     - 0
     - Newest QP to enter ERROR: bits 9:0 QPN, bits 19:16 cause
   * - 0x004C
     - XLATE_HITS
     - RO
     - 0
     - Page-list translations that found every page they needed on chip
   * - 0x0050
     - XLATE_MISSES
     - RO
     - 0
     - Page-list translations that waited for a page-list read
   * - 0x0080-0x00FC
     - CMD_ARG0-31
     - RW
     - 0
     - Command staging words
   * - 0x0100
     - CMD
     - WO
     -
     - Bits 3:0 command code. A write starts the command.
   * - 0x0104
     - CMD_STATUS
     - RO
     - 0
     - Bit 31 BUSY, bits 3:0 status of the last command
   * - 0x0140-0x017C
     - CMD_RES0-15
     - RO
     - 0
     - Command results
   * - 0x0200 + 16 c
     - CLASS_CFG(c)
     - RW
     - 0x2001
     - Class c = 0..7. Bits 1:0 type (0 exact, 1 minimum, 2 best effort, 3 off),
       bits 15:8 share in 1/256
   * - 0x0204 + 16 c
     - CLASS_RATE(c)
     - RW
     - 0
     - Exact classes: rate cap in bytes per 1,024 cycles
   * - 0x0208 + 16 c
     - CLASS_POOL(c)
     - RW
     - 0x8000
     - Bits 7:0 reservation and bits 16:8 limit, in bitmap blocks per bank
   * - 0x0400 + 4 i
     - CNT_QP_SEL(i)
     - RW
     - i
     - QPN counted in per-QP counter slot i = 0..63
   * - 0x0500
     - CNT_INDEX
     - RW
     - 0
     - Counter index (see Counters)
   * - 0x0504
     - CNT_LO
     - RO
     -
     - Bits 31:0 of the indexed counter. A read latches bits 47:32 into CNT_HI.
   * - 0x0508
     - CNT_HI
     - RO
     -
     - Bits 47:32 latched by the last CNT_LO read
   * - 0x1000 + 8 q
     - CQ_CI(q)
     - RW
     - 0
     - CQ q = 0..63. Bits 15:0 consumer index. Writing bit 31 re-arms the
       interrupt.
   * - 0x1004 + 8 q
     - CQ_PI(q)
     - RO
     - 0
     - Bits 15:0 producer index, bit 31 overflowed

Commands
--------

Software writes the argument words, then the command code to ``CMD``, and polls
``CMD_STATUS`` until BUSY is clear. A command written while BUSY is set is
ignored, and the staging words must not change while BUSY is set. Commands are held
until the init sweep has ended (see Resets). Every command clears CMD_RES0-15
first. QPN and CQ numbers are taken modulo their range.

.. list-table:: Command codes
   :header-rows: 1

   * - Code
     - Command
     - Arguments
   * - 1
     - MODIFY_QP
     - See below
   * - 2
     - QUERY_QP
     - ARG0 QPN
   * - 3
     - WRITE_REGION
     - ARG0 region index, ARG1 key, ARG2 PD, ARG3 rights, ARG4-5 VA base,
       ARG6-7 length, ARG8-9 physical base or page-list address, ARG10 mode
   * - 4
     - WRITE_CQ
     - ARG0 CQ, ARG1-2 ring base (32-byte aligned), ARG3 log2 of the ring size
       in CQEs (0 disables the CQ, else 1..15), ARG4 moderation count, ARG5
       moderation time in ticks, ARG6 bit 0 interrupt enable
   * - 5
     - SET_PACER
     - ARG0 QPN, ARG1 rate in cycles per 64 bytes as 8.8 fixed point (0 means
       unpaced), ARG2 burst in bytes

.. list-table:: Command status
   :header-rows: 1

   * - Code
     - Meaning
   * - 0
     - OK
   * - 1
     - BAD_STATE: the state transition is not allowed
   * - 2
     - BAD_FIELD: a field may not change in the QP's present state
   * - 3
     - BAD_ARG: a value is out of range
   * - 4
     - NOT_DRAINED: ERROR to RESET before the QP has drained
   * - 5
     - BAD_COMMAND: unknown command code

A refused command changes nothing. MODIFY_QP checks the state transition first,
then which groups may change in the present state, then the values, and reports
the first failure. Ring sizes count as values, so a MODIFY_QP of a QP in RTS
that sets SQ with a log2 size of 13 returns BAD_FIELD, and the same in INIT
returns BAD_ARG. WRITE_REGION returns BAD_ARG for an index of 4,096 or more
and, for a valid region, for a key whose low 12 bits differ from the index, a
range that wraps the address space, or a page-list address that is not 64-byte
aligned.

Modify QP
~~~~~~~~~

ARG0 is the QPN and ARG1 a mask of the groups to change. Groups not in the mask
are left alone.

.. list-table:: Modify QP groups
   :header-rows: 1

   * - Mask bit
     - Group
     - Words
     - States where it may change
   * - 0
     - STATE
     - ARG2 bits 2:0 new state
     - see the state machine
   * - 1
     - PATH
     - ARG3 destination MAC bits 31:0, ARG4 bits 15:0 MAC bits 47:32, ARG5
       destination IP, ARG6 UDP source port, ARG7 remote QPN
     - RESET, INIT, RTR
   * - 2
     - SQ
     - ARG8-9 SQ ring base (64-byte aligned), ARG10 log2 of SQ size (1..12)
     - RESET, INIT
   * - 3
     - RQ
     - ARG11-12 RQ ring base (32-byte aligned), ARG13 log2 of RQ size (1..12)
     - RESET, INIT
   * - 4
     - BASIC
     - ARG14 bits 2:0 MTU code (0..4 for 256..4,096), 6:4 class, 13:8 send CQ,
       21:16 receive CQ, 25:24 pool cap (0, 1 or 2 blocks, 3 is refused), and
       ARG15 PD
     - RESET, INIT
   * - 5
     - LOSS
     - ARG16 bits 1:0 loss mode (0 duplicate ACK, 1 bitmap, 2 timeout), 7:4
       duplicate-ACK threshold (1..15), 10:8 retry limit, 14:12 RNR limit, 31:16
       RNR delay in ticks
     - any but ERROR. Writing it clears the duplicate-ACK count and recovery
       state.
   * - 6
     - ACK
     - ARG17 bits 4:0 coalescing count (1..16), 23:8 coalescing time in ticks
     - any but ERROR
   * - 7
     - PSN
     - ARG18 initial send PSN, ARG19 initial expected PSN
     - RESET, INIT

MODIFY_QP and QUERY_QP return the same result words.

.. list-table:: QP result words
   :header-rows: 1

   * - Word
     - Contents
   * - RES0
     - Bits 2:0 state, 7:4 error cause, bit 8 drained
   * - RES1
     - Next PSN
   * - RES2
     - UNA
   * - RES3
     - EPSN
   * - RES4
     - Bits 2:0 retry count, 6:4 class

Queue pair state machine
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - From
     - Allowed to
     - Notes
   * - RESET (0)
     - INIT, RESET
     - All protocol state is clear in RESET. Doorbells are accepted, and WQEs
       posted in RESET are fetched once the QP is in INIT. Frames for the QP
       are dropped (QP_STATE) without an ACK or NAK.
   * - INIT (1)
     - RTR, RESET
     - Doorbells are accepted and WQEs fetched, nothing is sent. Frames for the
       QP are dropped (QP_STATE) without an ACK or NAK.
   * - RTR (2)
     - RTS, RESET
     - Requests are received and acknowledged, nothing of the QP's own is sent.
   * - RTS (3)
     - ERROR
     - Sends and receives.
   * - ERROR (4)
     - RESET once drained
     - Nothing is granted. A packet granted before the move leaves once its
       payload has been read, before the QP shows drained. Frames for the QP
       are dropped (QP_STATE).

A move to RESET ends the QP's outstanding WQEs and the READ requests it has
executed. Once the command has completed, none of them completes and nothing of
them is used, placed or sent, on this connection or on the one the QP is later
set up for. A failure of a WQE, READ request or transfer that the move has
ended (a protection failure, an AXI error or any other) is dropped, even when it
is found after the command has completed. It never moves the QP to ERROR, neither
in RESET nor on the connection the QP is set up for later. The command stays
BUSY until every CQE of the QP already on its way to a CQ has been written, and
a receive CQE of the QP not yet taken then is dropped. A move to RESET sets both
rings' producer and consumer indices to zero, as writing the SQ or RQ group does.

Any state may also move to ERROR by MODIFY_QP. A QP enters ERROR on its own on a
retry or RNR limit, a NAK for remote access or invalid request, a local
protection failure, an AXI error on one of its transfers, an overflow of one of
its CQs, or a protection failure of a received packet or of a READ response's
source (see Receiving). The cause is recorded and
``IRQ_STATUS.QP_ERROR`` set. Every outstanding WQE of the QP then completes exactly
once with status FLUSH, in post order, after the QP's DMA reads have returned and
its writes have completed. The QP then shows drained. A send WQE stays outstanding
until its CQE has reached the CQ write path, so a WQE whose PSNs were all
acknowledged but whose CQE still waited behind an earlier WQE of the QP also
completes with FLUSH. For example, if WRITEs 8 to 10 are acknowledged while READ 7
before them waits for the placement writes of its responses and the QP then enters
ERROR, all four complete with FLUSH. An OK send completion therefore never follows
a FLUSH on one QP. The receive WQE of a SEND longer than its buffer is the one
exception to FLUSH (see Work requests). The FLUSH CQE of a send WQE carries the
opcode and byte length of its WQE. WQEs that were not yet fetched when the QP
entered ERROR, and WQEs posted while it is in ERROR, are still read from the SQ
ring for that reason, so the ring must stay readable until the QP shows drained.
A receive WQE flushed without a message completes as RECV with byte length 0.

Once the block has recorded a QP's move to ERROR, no new placement write of the
QP is requested, so a write lands after ``QUERY_QP`` shows ERROR only if it was
requested of the AXI write path before the move. A receive message that has not
completed when the QP moves to ERROR completes with OK only if all of its data
was requested before the move and every placement write of it has completed
without an error response, and otherwise with FLUSH. A message with a failed
placement write therefore never completes with OK, and neither does any later
receive WQE of the QP. The same rule holds at the requester for READ: a READ
whose response placement write gets an error response completes with FLUSH, and
so does every later READ of the QP until it moves to RESET. Either status can come for a message whose packets had all
arrived and whose writes all landed.

Memory regions
~~~~~~~~~~~~~~

A region (index 0..4,095) has a 32-bit key, a PD, rights, a VA base and a length.
The low 12 bits of a key select the region and the whole key must match.

.. list-table:: WRITE_REGION rights and mode
   :header-rows: 1

   * - Word
     - Bit 0
     - Bit 1
     - Bit 2
     - Bit 3
   * - ARG3 rights
     - local read
     - local write
     - remote read
     - remote write
   * - ARG10 mode
     - valid
     - 2 MB pages (else 4 KB)
     - contiguous
     -

A contiguous region maps VA to ``physical base + (VA - VA base)``. Otherwise ARG8-9
hold the address of a page list in host memory, an array of 8-byte physical page
addresses where entry i maps the i-th page counted from the page that holds the VA
base. An access passes when the region is valid, the key and PD match, the right is
granted and the whole range lies in [VA base, VA base + length).

Page lists are read in 64-byte lines of eight entries. Every read is made for one
QP, the QP whose packet needed the line or whose packet started it as a prefetch
of the next line. At most 8 line reads are outstanding. A QP (counted apart for
the send and receive sides) that already has one outstanding starts another only
while at least 3 are free, and a prefetch likewise never takes the last 2, so
one QP keeps at most 6 and the last 2 go to QPs with none outstanding. An access
that finds no line read it may start is tried again until one is free. An AXI error on the read moves that QP to ERROR. Every packet
that was waiting for the line, of that QP or another, fails its check with status
AXI_ERROR and is then handled as any other failed check.

A failed line read that belongs to a connection its QP has left (see Host memory
writes) fails no packet. The packets waiting for it, of the QP's new connection or of
another QP, are checked again and start or join another read of the line, while those
of the left connection are dropped without one.

XLATE_HITS and XLATE_MISSES count the accesses to page-list regions that passed
their checks and have a nonzero length, each access once. An access is a hit when
every page it needs is in the translation cache or in its QP's own lines, and a
miss when it has to wait for a page-list read. The miss rate of a run is
XLATE_MISSES / (XLATE_HITS + XLATE_MISSES) over the difference of two readings.
Both counters wrap at 2^32 and clear only on a core reset.

WRITE_REGION changes the entry once every access already being checked has
finished, including its page-list reads, and discards every cached translation of
the region. Accesses checked from then on use the new entry, and packets keep
being received and checked while the command waits for the old entry's users.
The command completes only when every received packet checked against the old
entry has been placed or dropped and each of its placement writes has had its
AXI write response. Only packets checked before the entry changed are waited
for, so the command completes under any traffic, and a packet of a QP in ERROR is
dropped as promptly as any other. For example, software that moves a region to
new pages may hand the old pages to another region as soon as ``CMD_STATUS``
shows the command done, because no write of the block lands in them afterwards.

The send side is covered in the same way, and software need not stop the QPs that
send from a region before rewriting it. A new packet or a retransmission is
translated before it is offered to the scheduler and may then wait any time for its
grant (its pacer, its window or its QP's state can hold it). If any WRITE_REGION
changed an entry after that translation, the grant is charged zero bytes, nothing
is sent, and the packet is translated again and offered later, so its payload is
read through the entry as it is now. This holds for prepared packets of every
region, not only the rewritten one. If the new entry no longer allows the access,
the packet fails its check as on its first translation and the QP moves to ERROR
with a local protection failure. A READ response prepared before the change is
withdrawn and prepared again, so it is also read through the entry as it is now,
whatever the state of its QP. Only a response whose grant was already under way
may still be sent as it was prepared. If the new entry no longer allows the access,
the response fails its source check and is NAKed (see Receiving). The command also
waits until every payload read translated before the change has returned its data.
For example, a QP paced at a low rate has a WRITE prepared from page A of a region,
and software moves the region to page B. When the command completes, page A may be
handed to another region, and the packet's payload is read from page B.

The send side holds WRITE_REGION only for work that finishes by itself. READ
responses prepared before the change are withdrawn within 128 cycles of it. Then
only the payload reads of packets granted before the change remain. They belong
to at most 64 packets (62 admitted to the descriptor queue and two handed to the
frame builder), each with one or two reads, and they take the host read latency and
the time the transmit path needs to take their data. No QP state, pacer, window or
grant can lengthen the wait. For example, a READ response prepared for a QP that software
keeps in RTR no longer holds the command, and it leaves once the QP reaches RTS.

Work requests
-------------

The SQ of a QP is a ring of 64-byte send WQEs and the RQ a ring of 32-byte
receive WQEs, both in host memory, both of a power-of-two size. A ring index is
taken modulo the ring size by masking. Software writes WQEs and then writes the
new producer index (a 16-bit count that wraps) to the doorbell register. A
doorbell that would make more than the ring size outstanding is a software error
whose outcome is not defined. Writing the SQ or RQ group of MODIFY_QP sets that
ring's producer and consumer indices to zero.

.. list-table:: Send WQE
   :header-rows: 1

   * - Bytes
     - Field
   * - 0
     - Opcode: 0 SEND, 1 WRITE, 2 WRITE with immediate, 3 READ
   * - 1-3
     - Reserved, zero
   * - 4-7
     - Length in bytes (0 to 2^31)
   * - 8-15
     - Local address (VA)
   * - 16-19
     - Local key
   * - 20-23
     - Immediate
   * - 24-31
     - Remote address
   * - 32-35
     - Remote key
   * - 36-63
     - Reserved for software, ignored

.. list-table:: Receive WQE
   :header-rows: 1

   * - Bytes
     - Field
   * - 0-7
     - Buffer address (VA)
   * - 8-11
     - Buffer length
   * - 12-15
     - Local key
   * - 16-31
     - Reserved for software, ignored

A SEND names its receive WQE by its MSN: RQ index = MSN masked to the RQ size. A
WRITE with immediate also consumes the next receive WQE, for its CQE only. A SEND
longer than its receive buffer moves the QP to ERROR with cause LOCAL_LENGTH, and
nothing of it lands past the buffer. A packet of the SEND that would write past
the end is not placed and is handled as a request that fails its protection check
(see Receiving), with an invalid request NAK for its PSN. Packets of the SEND
accepted before it are placed only where their placement writes were requested
before the move to ERROR was recorded. In the flush that follows, the receive WQE
of that SEND completes with status LOCAL_LENGTH and byte length 0, in its place in
RQ order, and every other outstanding receive WQE with FLUSH. At the requester the
NAK moves the QP to ERROR with cause REMOTE_INVALID, and the SEND completes with
FLUSH like every other outstanding WQE. For example, a SEND of 5,000 bytes at a
1 KB MTU into a 3,000-byte buffer has at most its first two packets placed, the
NAK names the PSN of its third packet, and the RECV completes with LOCAL_LENGTH.

Completion queues
-----------------

Each of the 64 CQs is a ring of 32-byte CQEs in host memory. The block writes a
CQE and then advances ``CQ_PI``. Bit 0 of byte 31 is the phase bit. It is 1 on
the first pass through the ring and flips on each wrap, so software can poll
memory.

.. list-table:: CQE
   :header-rows: 1

   * - Bytes
     - Field
   * - 0
     - Opcode: 0 SEND, 1 WRITE, 2 WRITE with immediate, 3 READ, 4 RECV (a SEND
       received), 5 RECV_IMM (a WRITE with immediate received)
   * - 1
     - Status (table below)
   * - 2-3
     - WQE index in its ring
   * - 4-7
     - QPN
   * - 8-11
     - Byte length (receives: bytes received)
   * - 12-15
     - Immediate (RECV_IMM)
   * - 16-30
     - Zero
   * - 31
     - Bit 0 phase

.. list-table:: Completion status and error cause
   :header-rows: 1

   * - Code
     - Meaning
   * - 0
     - OK
   * - 1
     - FLUSH: the QP was in ERROR
   * - 2
     - RETRY_EXCEEDED
   * - 3
     - RNR_EXCEEDED
   * - 4
     - REMOTE_ACCESS: a protection failure, NAKed by the peer or found in a
       request or READ response source at this responder
   * - 5
     - REMOTE_INVALID: the peer NAKed an invalid request
   * - 6
     - LOCAL_PROTECTION
   * - 7
     - AXI_ERROR
   * - 8
     - CQ_OVERFLOW
   * - 9
     - LOCAL_LENGTH
   * - 10
     - HOST_REQUEST: moved to ERROR by MODIFY_QP
   * - 11
     - REMOTE_SEQUENCE

Every send WQE completes exactly once on the QP's send CQ, and send completions
of one QP appear in post order. A SEND, WRITE or WRITE with immediate completes
when every one of its PSNs has been acknowledged. A READ completes when all its
responses have arrived and their data has been written to host memory. Either
completes with OK only if its QP has not entered ERROR before its CQE reached the
CQ write path (see Queue pair state machine). Receive
completions (RECV, RECV_IMM) appear on the receive CQ in message order, and only
after every byte of the message is in host memory. A receive CQE is written only
after every placement write issued up to and including the write of the packet
that moved EPSN past the message's last PSN has completed. Because writes complete
in order, that covers every earlier message of the QP, and also a retransmitted
packet that filled a hole below a later SEND. A
plain WRITE produces no receive completion.

Completions of different QPs are not ordered with respect to each other, and a
send CQE reaches the CQ write path without waiting for a write of another QP's
READ. Once a send WQE has met the rule above, and for a READ the write of its
last placed response has completed, its CQE reaches the CQ write path after at
most the following waits:

.. list-table:: Waits of a ready send CQE
   :header-rows: 1

   * - Wait
     - Bound
   * - Wake-ups of READs whose fences were queued ahead of its own (a READ only)
     - 1,024 cycles
   * - Completion passes of other QPs with a completion pending, one each
     - 1,023 passes
   * - CQEs ahead of it in the send completion queue
     - 8 CQEs

A completion pass takes one cycle. Passes wait while an SQ is being set up, for
flush requests and retransmission lookups, and while the send completion queue
is full. The only exception is a READ response that places no payload, which
carries the fence of the write before it. Its QP then waits until the newest such
fence has completed, which can be a write of another QP.

The CQ write path writes the CQEs in the order they reach it, each with one
write burst, and at most 16 of these writes wait for their responses at a time.
A CQE that would be the 17th waits until the oldest of them has its response.
Because the host answers writes in issue order (see Host memory writes), that
response comes only after the responses of every write the block issued before
that CQE, placement writes of any QP included. So a slow write response holds
back the CQEs of every QP once 16 CQE writes have been issued behind it. For
example, if the placement writes of QP 5's READ are answered 30,000 cycles late,
the next 16 CQEs of any QPs are written at once, and the CQEs after them are
written as the responses of those 16 return, about 30,000 cycles later.

WRITE_CQ waits until no CQE is being written, then sets PI, CI and the overflow
bit of the CQ to zero and arms its interrupt. A CQE for a CQ that is disabled is
dropped.

A CQE for a CQ whose ring is full is dropped. The CQ is then marked overflowed
(``CQ_PI`` bit 31), ``IRQ_STATUS.CQ_OVERFLOW`` is set and the QP that produced it
moves to ERROR with cause CQ_OVERFLOW. An overflow that happened before a
MODIFY_QP to RESET of the QP completed never moves the QP to ERROR after that. The
ring is full when the CQEs written or
being written, less CI, are the size or more. A CQE takes its slot before its
write starts, while ``CQ_PI`` moves on only once the write has completed, so a
CQE can find the ring full while PI - CI is still below the size.

Interrupt moderation
~~~~~~~~~~~~~~~~~~~~

``irq_cq[q]`` rises when the CQ is armed and either the number of CQEs written since
the last arm reaches the moderation count, or the moderation time has run out. The
time starts when the write of the first of those CQEs has completed and goes down by
one at every tick after that, so the interrupt rises more than time - 1 and at most
time tick periods after that write response, plus 4 cycles. A count or time of 0
fires on the first CQE. A write of ``CQ_CI`` with bit 31 clears the interrupt and
arms again. A write of ``CQ_CI`` that meets a CQE write in the same cycle is applied
first, so the full check sees the new consumer index.

Transport behaviour
-------------------

Sending
~~~~~~~

A QP in RTS sends the packets of its WQEs in post order, new data never with
``PSN - UNA >= 128``. A READ is sent as READ requests of at most 16 responses each,
clipped to the window, so a long READ is a series of requests with adjoining PSN
ranges. The requester acknowledges READ PSNs only by their own responses: UNA
never passes a READ PSN whose response has not arrived, whatever cumulative PSN
an ACK carries.

Each packet that carries payload is checked against its WQE's local key, with the
local read right, over its own bytes (the local address plus the packet's offset,
for the packet's length), when it is prepared. A QP prepares its next packet and,
within the same message unless it is a READ, the one after it before their
transmit ops, but a failure
is reported only once the failing packet is the next one to be sent. So when
packet k of a message fails, packets 0 to k - 1 have already been handed to the
transmit path, leave as usual
and may be placed by the peer, while packet k and every later packet of the QP never
leave. The QP moves to ERROR with cause LOCAL_PROTECTION, and every WQE still
outstanding completes with FLUSH (see Queue pair state machine). For example, a
3 KB WRITE at a 1 KB MTU whose last 1 KB lies past the end of its source region
sends its packets at offsets 0 and 1,024, and the packet at 2,048 never leaves. A
retransmission is checked in the same way each time it is prepared. When its
first check fails after an ACK has moved UNA past its PSN, the failure is
ignored and the QP stays in RTS, because the ACK cancelled the retransmission.
READ requests
and messages of 0 bytes carry no payload and are not checked when sent, and a
READ's sink is checked on each of its responses (see Receiving).

A READ request of a READ with local address A, remote address R and length L at
MTU M, sent at message offset O for n responses, carries offset O, remote address
R + O, message length min(n x M, L - O), the remote key, and A and the local key
as its sink address and key. The responder answers it with n responses at PSNs
p to p + n - 1, where response k carries offset O + k x M, the request's length as
its message length, A and the sink key as its remote address and key, and
min(M, length - k x M) bytes read from R + O + k x M. The opcodes count within the
request: ONLY for n = 1, otherwise FIRST, MIDDLE and LAST. A request of length 0
gets one ONLY response without payload. A retransmitted READ request asks for
the one response of its PSN.

A new READ request asks for min(16, responses left) responses when the window
has room for them all. With less room it is clipped to the room if the room is
at least 8 PSNs, and otherwise waits. For example, a READ of 40 KB at a 1 KB MTU
with 28 PSNs of room is sent as a request of 16 responses at offset 0 and one of
12 at offset 16,384, and the remaining 12 KB wait until 8 more PSNs are
acknowledged.

Receiving
~~~~~~~~~

The responder classifies each request by ``d = PSN - EPSN``, and it takes the
requests of one QP in the order they arrived, whatever time their protection
checks, page-list reads and receive WQE reads take. A request is therefore never
found ahead because a later request of its QP overtook it. Requests of different
QPs may pass each other. For example, a WRITE at PSN 40 that waits for a
page-list read holds back the READ request at PSN 41 of the same QP, which is
then executed in order, while a WRITE of another QP whose page is cached goes on.

.. list-table::
   :header-rows: 1

   * - Class
     - Condition
     - Action
   * - Expected
     - d = 0
     - Placed, EPSN moves past the packet and past every PSN already received
   * - Ahead
     - 0 < d < 128
     - Placed and marked in a bitmap block, and an ACK is requested at once.
       Without a block it is dropped (POOL) and records a sequence NAK
   * - Duplicate
     - PSN before EPSN
     - Dropped (DUPLICATE), and an ACK is requested at once. A READ request
       is executed again.
   * - Outside
     - otherwise
     - Dropped (OUTSIDE)

A READ request whose first PSN is before EPSN but whose last PSN is at or after
EPSN is handled as expected: it is executed and EPSN moves past its last PSN and
then past every PSN already received. A READ request is executed only in order,
and only after every placement write issued before it has completed, so it reads
the data of an earlier WRITE on the same QP. An ahead READ request is dropped
(OUTSIDE), records a sequence NAK and is recovered as a loss.

The classes tell an old packet from a new one only within half the PSN space. A
packet that arrives after its QP has moved 2^23 PSNs past it is no longer a
duplicate but outside, and one that arrives nearly 2^24 PSNs late can pass as
expected or ahead and be placed. The same holds at the requester, where an old ACK
can fall back into the range from UNA to the next PSN. The network must therefore
deliver or lose every packet before its QP has moved 2^23 PSNs on (EPSN at the
responder, UNA at the requester). At line rate that takes at least 90 ms, the time
of 2^23 frames without payload.

The responder holds 32 READ jobs, shared by all its QPs, and a request keeps its
job until its last response has been handed to the transmit path. A QP that
already holds a job may take another only while more than 8 jobs are free, so
when jobs are scarce the last 8 go to QPs that hold none. A READ request that is
expected or straddles EPSN and finds no job it may take is not executed. It is
dropped (NOT_READY), EPSN stays where it is, an ACK is requested and the QP
records a sequence NAK, as for an ahead packet that finds no pool block. The
requester then resends the PSN at EPSN at once, without waiting for its RTO and
without counting a retry. The receive path never waits for a job to be freed.
A duplicate READ request that finds no job it may take is dropped (DUPLICATE)
with an ACK requested and not executed, and is recovered as a loss. For example,
with EPSN 300 and no job free, a READ request at 300 for one response leaves EPSN
at 300 and a NAK for 300 goes out once a job is freed, and the later requests at
301 and 302 of the same QP, which now arrive ahead, are dropped (OUTSIDE) behind it.

The NAK of such a refusal waits for a job, unless an ACK of the QP is already
queued, which then carries the NAK. The refused QP joins a queue in the order of
refusal, and each time a job becomes free the QP at its head sends its
NAK. Up to 32 freed jobs are counted while no QP waits, and each lets a later
refusal send its NAK at once. A waiting QP sends no other ACK or NAK, and the NAK
names EPSN as it is when the NAK is built. The rate of these NAKs is therefore
bounded by the rate at which jobs are freed, whatever the number of refused
requests. For example, with 26 jobs taken, QP 5 holding one of them and EPSN 40,
a READ request of QP 5 at 40 is refused and QP 5 waits behind QPs 7 and 9. The
third job freed after that sends QP 5's NAK for 40, and the resent request takes a
job if 9 or more are free when it arrives, or if QP 5 no longer holds one.

Jobs are not shared out by QP. A request takes a free job whenever the rule of 8
allows it, and a refused QP gets its NAK in order of refusal but must find a job
free again when its resent request arrives. The block therefore gives no bound on
how evenly READ bandwidth is shared among QPs that compete for jobs. Only a QP
that keeps a job with responses ready is held to the scheduler's bound among the
QPs of its class (see Scheduler).

Because one NAK brings back only the first of such a run of dropped READ requests,
the responder remembers, per QP, that a READ request was dropped with a sequence
NAK. Until a request without the RETX flag is accepted in order, every
retransmitted READ request accepted in order also records a sequence NAK, which
names the new EPSN when it is built. In the example, the resent request at 300 is
executed, EPSN moves to 301 and a NAK for 301 goes out, then one for 302 once 301
is back, and the first new request accepted in order ends it. A NAK that names a
PSN the requester has not sent yet marks nothing there.

A READ request executed while its QP is in RTR keeps its job, and its responses
wait until the QP reaches RTS. If the QP is moved to RESET instead, the requests
it has executed end with the move (see Queue pair state machine), and their jobs
are free again within a bounded time, whether the request had a job yet or was
still waiting for earlier placement writes. A move to ERROR frees the jobs in the
same way. A READ request executed after the QP was set up again is answered,
however soon after the reset that happens and however many requests of the old
connection are still waiting. WRITE_REGION never waits for a response of a reset
QP.

A READ response is placed only if its PSN lies from UNA up to the last PSN sent.
Any other response is a late duplicate, which is never placed, whether its sink
check passes or not, and is dropped (DUPLICATE). For example, when a second copy
of a response arrives after its READ has completed and software has written new
data into the sink, the sink keeps the new data and the QP stays in RTS. A second
copy whose PSN is not yet below UNA can arrive only while a READ is still open.
It is placed again, with the bytes the first copy placed unless the responder's
source changed during the READ, takes no effect at the requester and is not
counted as a drop.

A READ response whose sink check (key, PD, local write, bounds) fails is never
placed. If its PSN lies from UNA up to the last PSN sent, the QP moves to ERROR
with LOCAL_PROTECTION. Otherwise it is a late duplicate and is only dropped
(DUPLICATE). For example, a second copy of a response that arrives after its READ
has completed, when software has already invalidated the sink region, leaves the
QP in RTS.

A request that fails its protection check (key, PD, rights, bounds) is handled by
class. If it is expected or ahead, the QP records a NAK (remote access or invalid
request), sends it and moves to ERROR. If it is duplicate or outside, it is only
dropped.

A READ request is checked on arrival over the whole source range it names, from
its remote address up to the remote address plus its message length, against its
key with the remote read right, a request of length 0 included. One that fails is
handled as above and no response is sent for it. For example, a READ request for
12 KB whose source runs 3 KB past the end of its region gets a remote access NAK
for its PSN, and its QP moves to ERROR before any of its responses leaves. A SEND or
WRITE with immediate that finds no receive WQE posted records a receiver-not-ready
NAK when it is expected, and is dropped (NOT_READY) with an ACK requested when it
is ahead. A recorded NAK replaces an earlier receiver-not-ready or sequence NAK that
has not been sent, and a protection NAK is never replaced.

Each READ response's source range is checked again (key, PD, remote read, bounds)
when the response is prepared, because the region can change after its request
was accepted. A response that fails this check is handled as a failed READ
request. It is not sent, and neither is any later response of the QP. The QP
records a remote access NAK that names the response's PSN, sends it and moves to
ERROR with cause REMOTE_ACCESS, or AXI_ERROR when a page-list read failed, as a
failed request would. The NAK is meaningful to the requester, since UNA passes a
READ PSN only on that PSN's own response. It moves its QP to ERROR with
REMOTE_ACCESS and flushes, and the responses that arrived before the NAK are placed
only where their placement writes were requested before the move to ERROR was
recorded. For example, software moves a region to new pages under a fresh key
while a request at PSN 200 for 16 responses is being answered. If response 203
has left and 204 is checked after the change, the responder sends a NAK for 204.

A dropped ahead packet leaves a hole that no SACK bit shows, which is why it
records a sequence NAK rather than an ACK. The NAK names the EPSN of the moment it
is built, not the dropped PSN, so the requester resends the first missing packet.
For example, with EPSN 40 and PSNs 41 to 60 marked, PSN 70 finding no pool block
sends a NAK for 40.

Packets of different messages of one QP may be placed in any order, because each
packet is placed on arrival. If two messages in one window overlap in host memory,
the outcome of the overlap is either order. Every other byte is exact.

A request *waits* from its arrival until its own translation or receive WQE read
and those of every earlier request of its QP have returned, and a READ response
until its own translation has returned. In this paragraph and the next two, READ
responses count as requests. Up to 16 requests are checked and translated at
once, and a waiting request keeps one of these 16 places and its slots in the
receive buffer. A new request takes a free place if its QP has fewer than 4
waiting requests, or fewer than 8 while more than 8 places are free, so a QP never
has more than 8 waiting requests. The waiting QPs are also held to a shared cap.
A request of a QP that already has a waiting request takes a place only while
fewer than 12 places hold waiting requests, and only while the buffer slots of
every waiting and every held request, its own included, come to at most 176 of
the 256. A request of a QP with no waiting request is not held to the shared cap,
because many QPs that each wait for one translation is the normal state under
translation misses.

Further requests of a QP at either cap go to a hold queue of 32 requests, in
arrival order and with their payload left in the buffer, as long as the buffer
slots of every waiting and held request stay within 176. The hold queue serves
one QP at a time. Once a QP has a request in it, every later request of that QP
goes there too, so the order above is kept, and a held request takes its place
as soon as its QP is back under both caps.

.. list-table:: Receive resources kept by waiting QPs
   :header-rows: 1

   * - Resource
     - One waiting QP keeps at most
     - All waiting QPs keep at most
   * - Places
     - 8
     - 12, plus the first waiting request of each QP that started to wait
       once 12 were reached
   * - Buffer slots
     - 176, its waiting and held requests together
     - 176, plus those of the same first waiting requests
   * - Hold queue
     - 32 requests
     - 32 requests, of one QP
   * - Page-list line reads (see Memory regions)
     - 6 of 8
     - 8, the last 2 only for QPs with none outstanding

The other QPs therefore keep at least 4 places and 80 buffer slots, less what
those first waiting requests take, and their frames never wait behind a waiting
QP.

A request of a QP at either cap that cannot be held, because the hold queue serves
another QP or the hold room is spent, is dropped (BUFFER_FULL) before
classification once one of the QP's requests has waited 128 cycles, which only a
host read takes. It changes no state and is recovered as a loss. Until then it
waits at the head of the receive queue, and so does a request of a QP under its
cap that finds the hold room spent. For example, a QP that streams 1 KB WRITEs
into a page that needs a page-list read of 1,000 cycles keeps 8 waiting requests
(32 buffer slots) and 32 held ones (128 buffer slots), and its further packets are
dropped until the read returns, while every other QP goes on as before. At a 4 KB
MTU the same QP keeps 8 waiting requests (128 buffer slots) and 3 held ones (48),
about 1,400 cycles of line rate. A second QP that waits at the same time keeps
its own waiting requests within the shared cap, and its further packets are
dropped. With three QPs that wait at once, the first may keep 8 places and the
second 4. The third then keeps only its first waiting request, which leaves 3
places to the QPs that do not wait.

When the QP that the hold queue serves moves to ERROR or RESET, its held requests
and its later requests that reach the hold queue are dropped (QP_STATE, or
BUFFER_FULL if the QP is no longer in ERROR) until the hold queue is empty, even
if the QP has been set up again meanwhile. So none of them is placed on a later
connection of the QP.

The last packet of a SEND or WRITE with immediate takes one of 32 completion
records as it is taken in, and keeps it until its receive CQE is written. A
message that is not its QP's oldest open message takes a record only while more
than 4 are free and its QP holds fewer than 8. The oldest open message takes any
free record, so every QP always completes. A last packet that finds no record it
may take is dropped (BUFFER_FULL) before classification and is recovered as a
loss. For example, QP 3 loses one packet and 30 one-packet SENDs arrive behind
it. It keeps records for 8 of them, the others are dropped and resent, and at
least 23 records stay for the other QPs.

Bitmap pool
~~~~~~~~~~~

Ahead packets are marked in a shared pool of 256 blocks of 128 bits, in an even
and an odd bank of 128 blocks. A block holds the 128 PSNs with one value of
PSN[23:7], and its bank is PSN[7], so a QP's window uses at most one block in each
bank. A QP may hold at most its pool cap (0, 1 or 2) of blocks, and with a cap of
0 it accepts in-order packets only. Class reservations and limits
(``CLASS_POOL``) are counted per bank. A class may always take a block in a bank
while it holds fewer than its reservation there, and beyond that, up to its limit,
only while that bank's free blocks exceed the other classes' unused reservations
there. Blocks are returned when EPSN passes them and when the QP enters ERROR or
RESET.
In-order packets never need a block, so a full pool slows a QP but cannot deadlock
it.

Acknowledgements
~~~~~~~~~~~~~~~~

An ACK carries the cumulative PSN (EPSN: every earlier PSN was received), the
SACK bitmap of PSNs EPSN+1 to EPSN+128, the echo timestamp and the MSN. The
responder sends one when the coalescing count of in-order packets is reached,
when a packet carries ACK_REQ, when the coalescing time has passed since the first
unacknowledged in-order packet, and at once after an ahead, duplicate or
hole-filling packet. Requests that meet before the ACK is sent produce one ACK,
built when its slot comes, so it carries the newest state. A NAK takes the place of
the next ACK and is never lost.

Coalescing counts in-order packets only. The first in-order packet after an ACK
or NAK was built starts the QP's ACK timer with the coalescing time, replacing any
deadline left from packets that an earlier ACK covered, and later packets leave
the timer alone. Apart from the timer, ACK_REQ and the immediate cases above,
in-order packets request an ACK only when their count since the last ACK or NAK
reaches the coalescing count.

The timer starts when the packet's receive op is done, shortly after the packet's
last beat arrived, and follows the timer rule below. With a coalescing time of N
ticks, the ACK for that packet is therefore requested no earlier than N x ``TICK``
cycles after the packet arrived, and no later than N + 1 ticks plus the receive
path's latency after it. The frame leaves when its ACK slot comes. For example,
with N = 2 and ``TICK`` = 128 a packet that arrives alone is acknowledged between
256 and about 500 cycles after its last beat, and never sooner unless the count is
reached or an immediate case comes first.

Loss recovery
~~~~~~~~~~~~~

Each QP has one loss mode (modify QP, LOSS).

.. list-table::
   :header-rows: 1

   * - Mode
     - Retransmission
   * - Duplicate ACK
     - A duplicate ACK is an ACK (not a NAK or READ response) whose cumulative
       PSN equals UNA while PSNs are outstanding and no recovery is running. The
       Nth of them (N = threshold) marks UNA and starts recovery. Recovery lasts
       until UNA passes the PSN that was last sent when it began, whether an ACK
       or a READ response moves it, or until an RTO. Each ACK that advances UNA
       during recovery marks the new UNA, and ACKs that repeat UNA during
       recovery are not counted.
   * - Bitmap
     - An ACK marks every PSN from UNA to the highest SACKed PSN that is not SACKed
       (READ PSNs without their response included), if no round is open or its
       echo timestamp is not older than the QP's round time. So each hole is resent
       at most once per measured round trip.
   * - Timeout
     - Only the RTO resends, every PSN from UNA to the last one sent.

The count of duplicate ACKs starts again from 0 when an ACK moves UNA, when
recovery starts, at every RTO and when MODIFY_QP writes the LOSS group. A READ
response that moves UNA leaves the count as it is. For example, with a threshold
of 3 and UNA at 40, three ACKs for 40 mark 40 and start recovery, and further ACKs
for 40 are not counted while it lasts.

The round time of a QP in bitmap mode is the timestamp of its newest
retransmission. A retransmission sets it, and opens a round, when its transmit op
runs and again when it is checked against the context just before it leaves. An
echo timestamp is not older than the round time when the difference between the
two, taken modulo 2^32, is below 2^31. A round ends with the first ACK that echoes
a packet sent at or after the round's last retransmission, about one round trip
after it left, and also when an ACK or READ response leaves no PSN outstanding, at
an RTO and when MODIFY_QP writes the LOSS group. The echo timestamp is compared
only while a round is open, and every ACK qualifies while none is, as it does
after the init sweep or a reset of the QP. So a QP that has not retransmitted for
more than 2^31 cycles (5.6 s) marks its next holes with the first ACK that SACKs
past them, just as it would after a short quiet time.

A NAK acknowledges no PSN. It names one PSN, and UNA moves only on ACKs and READ
responses. A READ response for PSN p acknowledges every PSN up to and including p.
The requester keeps the highest cumulative PSN it has received, from ACKs and READ
responses, apart from UNA. Each ACK or READ response sets UNA to the lower of that
PSN and the first READ PSN still awaiting its response. A SACK bit never moves UNA.
For example, with READ requests at p and p+1 and a SEND at p+2, an ACK for p that
SACKs the SEND and then both READ responses leave UNA at p+2. The SEND completes
on the next ACK for p+3, or the RTO resends it. A READ PSN whose response has
arrived counts as acknowledged and is never resent. ACKs and NAKs are processed
only while the QP is in RTS.

An ACK or NAK takes effect only if its PSN lies from UNA up to the next PSN (the
PSN after the last one sent), and a READ response only if its PSN is a READ PSN
still awaiting its response. Anything else, such as a late or duplicated ACK for a
PSN behind UNA, or an ACK, NAK or response for a PSN beyond the next PSN, changes
nothing at the requester: UNA, the SACK bits, the marks, the duplicate-ACK count,
the RTT estimate and the RTO timer stay as they were. Such an ACK or NAK is not
counted as a drop. In an ACK that takes effect, SACK bits for PSNs at or beyond
the next PSN are ignored. For example, with UNA 100 and next PSN 120, ACKs for 99
and for 121 are both ignored, while an ACK for 120 acknowledges every PSN sent.

In every mode the RTO resends the PSN at UNA, even when it is SACKed, and every
other unacknowledged PSN not covered by the SACK bitmap (all of them in timeout
mode), increments the retry count and doubles the
timeout up to ``RTO_MAX``. In timeout mode the requester ignores the SACK bitmap of
every ACK, so only a cumulative acknowledgement or a READ response unmarks a resend or
drops it at its check. When the retry count exceeds the retry limit, the QP
moves to ERROR with RETRY_EXCEEDED. An ACK that advances UNA clears the retry
count, RNR count and backoff. An ACK that covers a marked PSN unmarks it, so an ACK
that arrives during a retransmission cancels what has not been sent. A
retransmission already prepared is checked against the context when its slot
comes and is dropped if an ACK has covered it. One that passed that check and
waits for its payload is dropped when an ACK moves UNA past its PSN, up to the
moment it is offered to the frame builder. At most two packets are offered or
handed over and not yet through the frame builder at any time, and one more can
wait in its output register without having started on ``tx_axis``.

From 23 cycles after an ACK's last beat on ``rx_axis``, no retransmission that
the ACK covers is handed to the frame builder, so at most three of them start on
``tx_axis`` after that. Each received ACK or NAK still queued ahead of it when it
arrives adds 3 cycles. For example, an ACK for PSN 320 whose last beat arrives in
cycle 1,000 behind no other ACK or NAK lets at most three PSNs below 320 start
after cycle 1,023, and those three were handed over before the ACK took effect. A
SACK bit does not drop a validated retransmission. A dropped retransmission keeps
the charge of its grant, since its class and QP were charged for it at the grant,
and it is not counted as a retransmission. Its PSN is below UNA, so no later mark
can ask for it again. A sequence error NAK marks its PSN. An RNR NAK resends from
its PSN after the QP's RNR delay, counted against the RNR limit.

Retransmissions of one QP leave in the order their PSNs were taken, lowest marked
PSN first, one PSN per packet. Several marked PSNs of one QP are sent back to back,
with the WQE read from host memory again only when the retransmission moves into
another message. A retransmission is timestamped, and times the bitmap round, when
it is checked against the context just before it leaves. If its PSN was marked again
while it was being prepared, it serves that mark too, so the PSN leaves once. A
retransmitted packet has the offset (PSN - first PSN of the message) x MTU, READ
requests included, so a READ resumes at its first missing response. Retransmissions
are charged to the class and QP like new packets.

Each ACK or READ response that advances UNA with a non-zero echo timestamp gives
an RTT sample, measured in whole ticks. A QP that only READs thus leaves RTO_INIT
after its first response, as one that WRITEs does after its first ACK. SRTT and
RTTVAR follow RFC 6298 with gains 1/8 and 1/4, and RTO = SRTT + 4 RTTVAR, clamped to
[RTO_MIN, RTO_MAX] ticks, times 2^backoff.

Timers count tick boundaries. A timer started with N ticks expires at the first
tick boundary more than N x ``TICK`` cycles after it was started, so it runs more
than N and at most N + 1 ticks, and a time of 0 expires at the next boundary.
This holds for the RTO, RNR and ACK timers alike. The expiry's timer op follows
within a few cycles unless many timers expire in the same tick.

The RTO timer of a QP runs while it has PSNs outstanding. The transmit op of a
packet starts it when it is not running, an ACK that advances UNA starts it again
with the new RTO, and an ACK that leaves nothing outstanding stops it. An expiry
that leaves PSNs outstanding starts it again at once with the doubled timeout, so
expiries of a QP that gets no ACK are RTO, 2 RTO, 4 RTO and so on apart, to within
one tick. The resend each expiry causes is a transmit op that comes after the WQE
re-read, and its frame then waits in the transmit queue behind up to 63 packets
(61 in the descriptor queue and two in the frame builder). With long packets it
waits behind fewer, because a grant is admitted only while the wire bytes queued
and granted stay below 36,864.
Resends of one PSN on the wire are therefore 2^backoff RTO apart only to within the
difference of those two waits. For example, with an RTO of 1,600 cycles a resend
that waited 500 cycles longer behind another QP's packets than the next resend is
followed by it about 2,700 cycles later, not 3,200.

Scheduler
---------

Each class is exact, minimum, best effort or off, with a share in 1/256 steps.
Exact and minimum classes share the line by weighted deficit round robin on the
bytes actually sent (frame plus preamble, FCS and gap). A class's quantum is its
share times 64 bytes, a visit sends one packet, and when no backlogged class
has a positive deficit every backlogged class receives its quantum at once.
Service is therefore spread evenly across each round. An exact class is also
capped at its rate. Best-effort classes share what the exact and minimum classes
leave by the same deficit round robin, with quanta from their shares.
A class of share 0 is served only when no class with a share above 0 can send.
Such classes then take turns one packet at a time, whatever their type, and an
exact one is still capped at its rate. They keep no deficit, so their READ
responses wait for a data turn.
A QP is eligible when it is in RTS, its pacer allows it, and it has a
retransmission or a READ response ready, or a new packet ready and its window
open. A QP that cannot use its turn never costs the others a slot.

A refill gives every backlogged class of the group the same multiple of its
quantum, the least power of two from 1 to 8,192 that brings one of them above
zero, and that class is granted in the decision of the refill. A class of share 1
alone therefore keeps the line as busy as a class of any other share. For example,
a class of share 1 at -4,166 bytes after a 4,230-byte frame receives 128 quanta
(8,192 bytes) and sends its next frame at once, and a class of share 2 beside it
that is further from zero receives 16,384 bytes in the same refill. A class
counts as backlogged here when it has an eligible QP or a QP that is away (see
the table below), and only a QP in RTS is away. If every class nearest to zero
is away, the refill makes no grant, and while a backlogged class of the group is
away with deficit left, the multiple is 1, because the others would otherwise take
its turns. A class with no eligible QP stops counting as away after 63 decisions
in a row that could have made a grant, with or without packets waiting in the
transmit queue, so a QP that stays in RTS with nothing more to offer (after its
last resend, for example) holds the multiple at 1 for at most that long. A QP that
leaves RTS stops being away at once. The multiple and the quanta of a refill come
from the same class shares, so a refill decided just after a CLASS_CFG write still
uses the old share for both. A class deficit is held between -262,144 and 524,287
bytes.

Within a class, QPs are served by deficit round robin on the same bytes. Each QP
has a deficit and receives a quantum of 4,230 bytes (the longest frame on the
wire) in every round of its class, and a visit sends one packet, so QPs of one
class that stay backlogged receive equal bytes whatever their packet sizes.

.. list-table:: Deficit round robin within a class
   :header-rows: 1

   * - Rule
     - Value
   * - Quantum per QP and round
     - 4,230 bytes
   * - Eligible for its turn
     - deficit above zero
   * - New round of a class
     - when every eligible QP of the class has spent its deficit, and either no
       QP of the class with deficit left is away (in RTS, with a packet granted
       and not yet through its transmit op, or sent and the next packet of the
       same message not yet prepared) or no eligible QP may overdraw
   * - Class waits for a QP that is away
     - instead of a new round for lack of an eligible QP that may overdraw, while
       8 or more packets wait in the transmit queue, for up to 63 decisions in a
       row
   * - Other classes of the group while a class with deficit left is away
     - wait with it, and the class gets its quantum with theirs at the next
       refill
   * - Overdraw while such a QP is away
     - by QPs whose deficit is above -4,230 bytes, one packet at a time
   * - QP after the last packet of a message
     - not waited for until its next packet is prepared
   * - Rounds credited to a QP that was not served
     - at most 4, and a deficit never above 16,920 bytes
   * - Charge
     - the full wire length of the packet, at the grant. A refused transmit op
       is refunded.

Over any interval, a QP that stays backlogged receives within two quanta (8,460
bytes) of the average of the backlogged QPs of its class. A QP has one packet
granted at a time, and the next packet of the same message is prepared while that
one waits for its grant and transmit op, so a QP's packet rate is set by its
deficit and not by the time it takes to prepare a packet. Up to 8 packets are
granted and not yet through their transmit op, and a grant is made only while the
wire bytes of the packets in the transmit queue and of those granted stay below
36,864, about 1,130 cycles of line. After the last packet of a message the next
message is prepared only once that packet's op has passed, so a QP that sends
single-packet messages gets less than its share when its share asks for more than
one packet per pass of that loop, and the other classes take what it leaves.

Every second decision is a reserved slot for ACK and NAK frames, which are not
charged, and then for READ responses whose class and QP both still have deficit
in the current round. A READ response of a QP without deficit waits for its
class's data turn. READ-response bytes are charged to the class and the QP like
data. An unused slot of either kind falls through to the other.

Each QP has a pacer (SET_PACER) with a rate in cycles per 64 bytes and a burst in
bytes. A rate of zero means unpaced.

Counters
--------

Counters are 48 bits. Reset clears them, and they count every event from 2,048
cycles after reset, half way through the init sweep, so frames dropped NOT_READY
in the second half of the sweep are counted. ``CNT_INDEX`` selects one counter.

.. list-table:: CNT_INDEX fields
   :header-rows: 1

   * - Bits
     - Field
   * - 15:14
     - Kind (0 per class, 1 per selected QP)
   * - 13:8
     - Class (0..7) or slot (0..63)
   * - 5:0
     - Event

.. list-table:: Counter events
   :header-rows: 1

   * - Event
     - Counts
   * - 0
     - Packets sent
   * - 1
     - Packets received
   * - 2-5
     - Retransmissions by cause (duplicate ACK, bitmap round, RTO, RNR)
   * - 6
     - Timeouts
   * - 7
     - Duplicates
   * - 8
     - ECN CE marks
   * - 9
     - Pool high-water
   * - 10
     - ACKs sent
   * - 11
     - NAKs sent
   * - 16 + reason
     - Drops by reason (see Drop reasons)
   * - 32
     - Bytes sent
   * - 33
     - Bytes received

Every event counts in the class that the QP of the event has at that moment, and
in the lowest slot that selects the QP, if any.

Packets sent (0) and bytes sent (32) count the frames of the data path: new and
retransmitted requests, READ requests and READ responses. ACKs and NAKs count only
under 10 and 11. Packets received (1) and bytes received (33) count every frame
that the receive parser hands on to placement, whatever happens to it there, so
they include ACKs, NAKs, READ responses, duplicates and frames that placement drops
later. A frame that the parser drops counts only under its drop reason. Bytes are
whole frames as they cross ``tx_axis`` and ``rx_axis``, 110 plus the payload,
headers and CRC-32 trailer included, without the MAC's FCS, preamble and gap. For
example, a 1 KB WRITE at a 1 KB MTU adds 1 packet and 1,134 bytes to the sender's
sent counts and to the receiver's received counts. Its ACK adds 1 to the
receiver's ACKs sent (10), and 1 packet and 110 bytes to the sender's received
counts.

A frame that the parser drops for any reason other than BUFFER_FULL (NOT_READY in
the init sweep or with RX_ENABLE low, and reasons FCS to QPN) has no QP yet and
counts under QP 0, in QP 0's class and in the lowest slot that selects QP 0. A
BUFFER_FULL drop, and every drop after the parser, counts under the frame's own QP.

Pool high-water (9) is taken at every allocation of a bitmap block. The blocks
that the allocating QP's class holds in both banks after the allocation are
compared with the counter, which keeps the larger. A slot's counter thus keeps the
largest class total seen at its QP's own allocations, not the QP's own blocks.
The counter never falls before a core reset.

A timeout is counted at every RTO expiry that finds PSNs outstanding, the expiry
that moves the QP to ERROR with RETRY_EXCEEDED included, so a QP that exceeds a
retry limit of n counts n + 1.

A retransmission is counted once, when it is handed to the transmit path, under the
cause of the last mark of its QP. An ACK or a sequence NAK marks with the QP's loss
mode (bitmap round in bitmap mode, duplicate ACK in the other two), an RTO expiry
marks with RTO, and an RNR NAK makes the resend at the end of its delay count under
RNR. For example, when the RTO of a QP in bitmap mode fires and an ACK then marks
two more holes, the resends handed on before that ACK count under RTO and every
later one under bitmap round, those left from the RTO included. A request classed
duplicate is counted both under duplicates (7) and as a drop with reason
DUPLICATE.

.. list-table:: Drop reasons
   :header-rows: 1

   * - Code
     - Reason
   * - 0
     - NOT_READY (init sweep, RX_ENABLE low, no receive WQE for an ahead
       SEND, no READ job free for an expected READ request)
   * - 1
     - FCS (``tuser``)
   * - 2
     - MAC (destination is not the local address)
   * - 3
     - ETHERTYPE
   * - 4
     - IP_HEADER (version, IHL, protocol, destination not ``IP_ADDR``)
   * - 5
     - IP_CHECKSUM
   * - 6
     - UDP_PORT
   * - 7
     - LENGTH (a frame shorter than 110 bytes, an IPv4 total length or UDP
       length that disagrees with the frame, or a payload rule: no payload on a
       READ request, ACK or NAK, a payload on the FIRST and MIDDLE packets of a
       SEND, WRITE or READ response, and at most 4,096 bytes)
   * - 8
     - CRC
   * - 9
     - OPCODE (unknown opcode or transport version)
   * - 10
     - QPN
   * - 11
     - BUFFER_FULL
   * - 12
     - DUPLICATE
   * - 13
     - OUTSIDE
   * - 14
     - POOL
   * - 15
     - QP_STATE

When a frame fails several checks, the reason counted is the first in the order of
this table, except that the payload rules of LENGTH are checked after OPCODE
and before QPN. Every request frame handed on to placement holds a receive buffer
slot until its payload has been read, whether or not it has payload.

The receive buffer has 256 slots of 256 bytes. A request or READ response takes
one slot per 256 bytes of payload, at least one, when its first beat arrives, and
it is dropped (BUFFER_FULL) only if too few slots are free at that moment, if
its QP waits at its cap and it cannot be held, or if it ends a message and finds
no completion record it may take (see Receiving). So up to 256 short requests can
wait for placement without a drop, for example a burst of READ requests whose
translations all miss. An ACK or NAK takes no slot, and it is dropped (BUFFER_FULL)
only while 16 others are waiting to be processed.

Resets
------

``rst_n`` resets the core. While it is low, every AXI and stream output is low,
``s_axil_*ready`` and ``rx_axis_tready`` are low, and no transfer is accepted. The
AXI interconnect, host memory and the MAC must be reset with the core, because a
transfer in flight is abandoned.

After ``rst_n`` rises, the block clears every per-QP table and the region table
with an init sweep of 4,096 cycles, one region table entry per cycle, because SRAM
contents are not reset. During the sweep the AXI-Lite port works,
``REG_STATUS.INIT_DONE`` reads 0,
commands and doorbells are held (their write responses wait), frames that arrive
are dropped and counted with reason NOT_READY, and nothing is sent. Every QP then
is in RESET, every region is invalid and every CQ is disabled. Registers return
to the reset values in the register map.

``trst_n`` low, or five ``tck`` cycles with ``tms`` high, resets only the TAP. It
does not disturb traffic. A snapshot that was in progress is abandoned by both
sides. A core reset does not reset the TAP, and a snapshot request that is open
across it is raised again afterwards (see TAP).

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Two context updates of one QP in back-to-back cycles (an ACK and a send, a
       receive and an ACK timer)
     - Both take effect, in the order the block received them. No update is lost.
   * - A doorbell and a MODIFY_QP to ERROR for the same QP
     - The doorbell is applied in the order the two AXI-Lite writes completed. If
       the QP is in ERROR when the doorbell's WQEs are fetched, they complete with
       FLUSH.
   * - A doorbell and a MODIFY_QP to RESET for the same QP
     - The doorbell is applied in the order the two AXI-Lite writes completed. A
       doorbell written before the command is cleared by the move. A doorbell
       written while the command is BUSY waits, with its write response, until the
       command has completed, and then counts from index zero. Later AXI-Lite
       writes wait behind it.
   * - A snapshot and live traffic
     - The snapshot sees the state between two updates, never half of one.
   * - Two messages of one QP in one window writing overlapping memory
     - Either order (see Receiving).
   * - Two requests of one QP, the earlier waiting for a page-list or receive
       WQE read
     - The later one is classified after the earlier one, unless it is dropped
       (BUFFER_FULL) because its QP waits at its cap and it cannot be held (see
       Receiving).
   * - A QP waiting for a page-list or receive WQE read, and requests of other
       QPs
     - The others are taken without waiting for it, within the cap in Receiving.
   * - WRITE_REGION and received packets in flight
     - Packets checked before the entry changes are placed, with their writes
       complete, before the command completes. Later packets use the new entry
       (see Memory regions).
   * - WRITE_REGION and packets prepared for sending
     - A new packet or retransmission granted after the entry changes reads
       through the new entry, and so does a READ response prepared before the
       change unless its grant was already under way. Every payload read through
       the old entry has returned its data before the command completes (see
       Memory regions).
   * - MODIFY_QP to RESET and the QP's outstanding WQEs and executed READ
       requests
     - They end with the move (see Queue pair state machine). A READ request
       executed after the QP is set up again is answered (see Receiving).
   * - ``CQ_CI`` write and a CQE write to that CQ
     - The consumer index is applied first.
   * - Two QPs and one bitmap block (one frees it, the other takes it)
     - The block is handed out only after the free is complete, and is cleared
       for its new owner.
   * - A frame arriving in the first cycle after the init sweep
     - Handled as any later frame.

TAP
---

The instruction register is 4 bits, and IDCODE is the instruction after a TAP
reset.

.. list-table:: TAP instructions
   :header-rows: 1

   * - Instruction
     - Code
     - Data register
   * - IDCODE
     - 0001
     - 32-bit IDCODE register
   * - SNAP_QPN
     - 1000
     - 10-bit register holding the QPN to snapshot
   * - SNAP_DATA
     - 1001
     - 1,040-bit snapshot register
   * - BYPASS
     - 1111
     - Bypass register

Passing Update-DR with SNAP_QPN starts a snapshot of that QP, and Capture-DR with
SNAP_DATA loads the finished snapshot, bit 0 shifting out first. The snapshot is the
whole context entry and the QP's two bitmap blocks, taken in one update slot. The
snapshot layout is the context layout in ``rtl/include/vdl_ctx.vh`` (784 bits),
followed by the even and then the odd block. The highest cumulative PSN is held as
its offset above UNA (8 bits at bit 776).

The IDCODE value is the ``IDCODE`` parameter of ``vdl_top``. Its default,
0x0564C001, has version 0, part number 0x564C, manufacturer identity 0 and bit 0
set. Manufacturer identity 0 is not assigned by JEDEC, so the default names no
manufacturer. A chip that carries a JEDEC identity sets the parameter.

The request crosses to the core clock and the completion back by a four-phase
handshake. A capture returns all ones in the low 32 bits and zeros elsewhere (the
not-ready pattern) until the snapshot has finished, and the same snapshot on every
later capture until the next Update-DR of SNAP_QPN or one of the resets below.
The TAP never captures data from a snapshot that did not finish:

* A TAP reset drops the request. The core side completes the op it started but
  never hands its result over. A TAP reset also withdraws a finished snapshot, so
  captures return the not-ready pattern until the next snapshot has finished.
* A core reset keeps the last finished snapshot in the core's snapshot register,
  so a capture in the first two ``tck`` cycles after it returns that snapshot or
  the not-ready pattern. Later captures return the not-ready pattern.
* A request that is open when the core is reset is withdrawn by the TAP and
  raised again once the core is out of reset. Its op waits for the init sweep,
  so it completes with a snapshot taken after the sweep.

``tck`` must run at no more than half the core clock, because a withdrawn request
is held low for four ``tck`` cycles so that the core sees it fall.
