# Top-level test failures

Each case gives the stimulus, what the interface specification expects, what the
RTL did, and the unit we suspect. Seeds and arguments are those of
`dv/tests/tests.txt`, and every log is in `build/tests/NAME.log`. A case stays
here after its fix, with its status, so that the test that found it is known.

## F1: receive buffer assertion under plain traffic (vdl_rxp)

- Stimulus: `write_basic` (seed 21), one QP, WRITE and WRITE with immediate from a
  to b, no loss, no backpressure.
- Expected: no assertion fails.
- Seen: `u_b.u_rxp.u_vdl_rxp_sva.a_no_free_while_read` fails from cycle 4826, as
  the first request frames arrive, and keeps failing in every test that carries
  traffic (5,576 failures over the suite). Data, completions and frames are
  otherwise correct.
- Suspect: vdl_rxp, or the buffer-free handshake from vdl_rxo.
- Status: fixed; every test now runs without an assertion failure.

## F2: counter bank assertion during the init sweep (vdl_obs)

- Stimulus: any RTL test. Reset for 16 cycles, then only AXI-Lite reads of
  `STATUS` while the init sweep runs.
- Expected: no assertion fails.
- Seen: `u_obs.g_bank[0..5].u_bank.u_vdl_obs_bank_sva.a_no_class_update_in_clear`
  fails in both instances during the sweep (cycle 1356 in a, 1509 in b in
  `write_basic`), and again later in traffic.
- Suspect: vdl_obs (counter clear after reset).
- Status: fixed.

## F3: receive CQE written ahead of earlier write responses (vdl_rxo or vdl_host)

- Stimulus: traffic both ways with write responses delayed by up to 800 cycles
  (now `receive_fence`, seed 65), checking each receive CQE against every
  placement write issued before it.
- Expected: Completion queues says that a CQE is written only after the write
  responses of all placement writes issued before it have returned.
- Seen: b's receive CQE for QPN 5, WQE 0 is issued while a placement write
  issued before it (at 0x16dfd67d9, into another message) still has no
  response. No CQE was seen ahead of the responses of writes into its own
  message, so each completed message's data was in place. The RTL appears to
  fence each CQE on its own message's writes only, and either it or the
  sentence in the specification has to change.
- Suspect: vdl_rxo (fence taken for the CQE) or vdl_host (CQE writer).
- Status: the specification now states the fence the design takes (every
  placement write up to the one that moved EPSN past the message), and the
  checker tests that rule. `receive_fence` passes.

## F4: QP never shows drained after an AXI read error (vdl_sq or vdl_ctx)

- Stimulus: `read_error` (seed 81), eight 20,000-byte WRITEs with immediate at a
  1 KB MTU, SLVERR on 64 bytes of the fifth message's payload.
- Expected: the packet leaves with an inverted CRC-32, b drops it, a's QP moves
  to ERROR with cause AXI_ERROR, every WQE completes once, and the QP then shows
  drained.
- Seen: all of that except drained. `QUERY_QP` returns RES0 = 0x74 (ERROR,
  AXI_ERROR, bit 8 clear) 3,000 cycles after the last completion with the link
  idle.
- Suspect: vdl_sq or vdl_rxo (flush done report), or the drained update in
  vdl_ctx.
- Status: fixed; the QP shows drained after its flush.

## F5: requester stops after part of an RTO resend (vdl_tmr, vdl_loss or vdl_sq)

- Stimulus: `core_reset` (seed 82). a sends 16 WRITEs of 60 to 120 KB at a 1 KB
  MTU (TICK 16, RTO_MIN 20, RTO_INIT 100, retry limit 2). b is reset once a
  third of a's WQEs have completed, so its QPs are gone and it answers nothing.
- Expected: a's RTO resends every unacknowledged PSN, the retry count passes
  its limit, the QP moves to ERROR with RETRY_EXCEEDED, and every WQE completes
  (then FLUSH).
- Seen: a sends new PSNs up to 789, the window's end from UNA 662, and around
  cycle 25,000 resends PSNs 662 to 686 with the RETX flag. Then it sends
  nothing more. The QP stays in RTS and 11 WQEs are still outstanding
  400,000 cycles later.
- Suspect: vdl_tmr (RTO not rearmed) or vdl_sq (retransmission stalls part way
  through the marked range).
- Status: fixed. a now reaches RETRY_EXCEEDED and flushes, and the second round
  after the reset completes.

## F6: READ requests are never answered, and READs never complete (vdl_sq, vdl_rxo)

- Stimulus: `read_send_basic` (seed 121) and `read_live_peer` (seed 122): READs
  of up to 20,000 bytes at a 1 KB MTU, mixed with SENDs. In `read_live_peer`
  the reference model is b and answers a's READ requests.
- Expected: the responder executes each in-order READ request and sends one
  READ response per PSN, and the requester completes each READ once its data is
  in the sink, in post order with the SENDs.
- Seen: between the instances, a sends its READ requests (PSN 256 asking for
  two responses, then 258) and b sends neither a response nor an ACK. With the
  model as b, the model answers with ACKs and every READ response, but a
  completes no WQE at all, because the READ heads its send queue. The
  counterexample tests CE-1 to CE-4 fail the same way between the instances,
  while their runs between two reference models pass.
- Suspect: the READ-response job in vdl_sq and the READ placement and fence
  report from vdl_rxo. READ may simply not be built yet.

## F7: ACKs sent more often than the coalescing count and time allow (vdl_loss or vdl_tmr)

- Stimulus: `ack_by_count` (seed 356): 12 WRITEs of 8 KB from a to b at a 256-byte
  MTU, coalescing count 8 and time 4 ticks of 128 cycles, no loss.
  `ack_by_time` (seed 358): the same with a time of 2 ticks, and a's transmit
  let through 12 cycles in every 120, so that packets arrive about 120 cycles
  apart.
- Expected: an ACK is sent when 8 in-order packets have arrived since the last
  one, when a packet carries ACK_REQ, or when the coalescing time has passed
  since the first packet the last ACK did not cover. A timer never expires
  before its deadline.
- Seen: in `ack_by_count`, b sends ACK 272 (covering 264 to 271), then ACK 273
  about 40 cycles later, covering only PSN 272 with no ACK_REQ among them. 15
  such ACKs in the run cover 1 to 7 packets within 47 to 305 cycles. In
  `ack_by_time`, 20 ACKs come 208 to 236 cycles after the first uncovered
  packet arrived, before the 256 cycles of the coalescing time.
- Suspect: the ACK timer in vdl_tmr or vdl_loss. It looks as if the timer is
  not restarted when an ACK goes out on the count, and as if a time of N ticks
  expires at the Nth tick boundary rather than N whole ticks after the packet.
- Status: open.

## F8: READ requests name the whole message from every PSN (vdl_sq)

- Stimulus: `read_loss_middle_bitmap` (seed 304) and the other `read_loss_*`
  tests: a READ of 9,000 bytes at a 1 KB MTU, then a WRITE. `read_window`
  (seed 334) and `read_goodput`: READs of 300,000 bytes and 1 MB.
- Expected: a READ is sent as requests of at most 16 responses, clipped to the
  window, each with the byte offset of its first response, the read address
  plus that offset, and the bytes still to read in that request.
- Seen: a sends one READ request per PSN. The request at PSN 257 has offset
  1,024 and a length of 9,000 (the whole message). A 300,000-byte READ leaves as
  one request at PSN 512 for 293 responses, 165 PSNs past the window, and a
  1 MB READ as one request for 256 responses at a 4 KB MTU. b answers none of
  them (F6), so these READs never complete.
- Suspect: READ segmentation in vdl_sq. READ may simply not be built yet.
- Status: open.

## F9: CQE WQE index not taken modulo the ring size after a ring wraps (vdl_sq, vdl_rxo or vdl_host)

- Stimulus: `sq_wrap` (seed 376): 40 small WRITEs and WRITEs with immediate in
  each direction on a 16-entry SQ and a 16-entry RQ. It was found by
  `long_loss_*` and `loss_target_*`, which post more WQEs than their SQ holds,
  and then by `long_loss_*` again on 256-entry RQs.
- Expected: the CQE gives the WQE index in its ring, so the 17th WQE completes
  with index 0, and every WQE completes once in post order.
- Seen: on a 16-entry SQ, from the 17th WQE on, both sides write send CQEs with
  indices 16, 17, 18 and so on, where 0, 1, 2 were posted. On a 256-entry RQ
  the 257th receive CQE (RECV_IMM) carries index 256. Data is correct.
- Suspect: the WQE index carried from the SQ fetch in vdl_sq, and the RQ index
  taken from the MSN in vdl_rxo, to the CQE writer in vdl_host, kept to 16
  bits instead of masked to the ring size.
- Status: open.

## F10: target 4 missed, 1.40 retransmissions per dropped packet in bitmap mode (vdl_loss, vdl_sq)

- Stimulus: `loss_target_bitmap` (seed 370): 80 WRITEs of 64 KB (20,480 data
  packets) from a to b at a 256-byte MTU, bitmap mode, 1 % of the data packets
  and 1 % of the ACKs dropped at random, TICK 128, RTO_MIN 20 ticks.
- Expected: at most 1.05 retransmitted data packets per dropped data packet.
  The reference model at both ends gives 1.00 on the same script.
- Seen: 274 retransmissions for 196 dropped data packets (1.40), goodput
  24.4 Gb/s. Duplicate-ACK mode gives 1.00 and timeout mode 1.03 on the same
  script, at 24.4 and 23.6 Gb/s.
- Suspect: the one-PSN-at-a-time retransmission path, which holds UNA long
  enough for the RTO to fire and resend PSNs that are still in flight, or the
  round rule in vdl_loss. The timeout-mode figure also differs from the model
  (13.8), because the model's RTO in timeout mode resends SACKed PSNs as well.
- Status: open.
