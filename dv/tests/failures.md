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

## F7: CQEs of a wrapped ring carry the unmasked WQE index (vdl_sq, vdl_rxo or vdl_host)

- Stimulus: `qps_ring_wrap` (seed 309), 4 QPs each way with SQ and RQ rings of 4
  WQEs, 1 KB WRITE and WRITE with immediate messages, 4 WQEs kept posted per QP,
  so both rings wrap within the run.
- Expected: the CQE's WQE index is the index in its ring (Completion queues,
  bytes 2-3), so the fifth WQE of a 4-entry ring completes as index 0. Work
  requests says every ring index is taken modulo the ring size by masking.
- Seen: a's first send CQE after the wrap (QPN 0, cycle 6143) carries index 4,
  then 5, and so on, and b's RECV_IMM CQEs do the same (QPN 1022, index 4 at
  cycle 6527). Before the wrap every index is right, and data and post order
  are otherwise correct. The single-QP tests use rings of 64 WQEs or more and
  never wrap.
- Suspect: the WQE index that vdl_sq and vdl_rxo pass with each completion (the
  16-bit producer count rather than the masked ring index), or the CQE writer in
  vdl_host.
- Status: fixed in vdl_host. The CQE writer keeps the SQ and RQ ring sizes that
  MODIFY_QP writes and masks the index of each CQE by the size of its ring, so
  send and receive CQEs are both right. vdl_sq and vdl_rxo still pass the count.

## F8: with host read latency up to 1,000 cycles, 256 QPs fill 45 % of the line and most QPs starve (vdl_mpt, vdl_sq)

- Stimulus: `qps_target2` (seed 301), 256 QPs in four minimum classes of
  40/30/20/10 %, 1 KB WRITEs at a 1 KB MTU, 4 WQEs posted per QP, each QP reading
  its own 16 KB source slice and writing its own destination chunks (4 KB pages),
  host read latency 1 to 1,000 cycles. `qps_target2_short` is the same run with
  the default latency of 20 to 200 cycles.
- Expected: each class within 2 points of its share and Jain's index at least
  0.98 in every class (target 2), and no frame dropped for a full receive buffer.
- Seen: a's port carries 45.3 % of the line in the measured window. Per class,
  52 to 54 of the 64 QPs send no frame at all in 200,000 cycles while the others
  send up to 170, so Jain's index is 0.08 to 0.09 and the shares are 32.3, 28.3,
  23.9 and 15.6 %. b drops 34 frames with reason BUFFER_FULL (all classes). With
  20 to 200 cycles of latency the same run fills the line and meets the target
  (39.81/30.08/19.94/10.17 %, Jain 0.9992 or more), and with 64 QPs and 1 to
  1,000 cycles the line is again at 45 % with a third of the QPs idle, so the
  loss follows the read latency rather than the QP count. Two 64-QP runs with
  the long latency on one side only (`--a_lat_max=1000 --b_lat_max=200` and the
  reverse, 50,000-cycle window) split the two effects. Long latency at a alone
  gives 45.2 % of the line with 6 to 8 idle QPs per class and no drop at b. Long
  latency at b alone gives the full line, fair shares and 4 BUFFER_FULL drops.
- Suspect: on the sending side, packet preparation in vdl_sq behind translation
  misses in vdl_mpt (second-review case R-3), where each miss costs a page-list
  read at the full host latency and a QP is not offered until its packet is
  translated. On the receiving side, waiting translation misses or placement
  writes hold the receive buffer in vdl_rxp until it overflows. The per-QP
  translations planned for vdl_mpt should be checked against both.

## F9: CQ assertion when 1,024 QPs complete on one CQ at once (vdl_host)

- Stimulus: `qps_many_acks` (seed 308). 1,024 QPs each way, all sharing send CQ 0
  (4,096 CQEs) at a. Every a QP posts one 512-byte WRITE, b transmits nothing
  until all 1,024 requests have reached it, and every 97th WRITE carries a wrong
  key. When b is let go, 1,013 ACKs and 11 NAKs leave at once and a writes 1,024
  CQEs to CQ 0 in a burst.
- Expected: no assertion fails. Everything seen at the ports is right: 11 NAKs
  (remote access) sent and delivered, the 11 QPs end in ERROR with
  REMOTE_ACCESS, every other QP in RTS, every WQE completes once in order, and
  memory is exact.
- Seen: `u_a.u_host.u_cq.u_vdl_host_cq_sva.g_cq[0].a_pi_behind_alloc` fails in
  4,254 consecutive cycles from cycle 179,580, during the completion burst. The
  same assertion fails in 10 cycles from cycle 246,233 of `qps_target2_reverse`
  (seed 304), where a's CQ 0 takes the send completions of 256 backlogged QPs.
  Class shares and every other check pass in that run.
- Suspect: vdl_host CQ producer and allocation counters when CQE writes for many
  QPs are outstanding on one CQ, or the assertion itself.
- Status: the assertion was wrong. A CQE takes its slot when it leaves the room
  check, so the two address stages hold slots as well as the 16 writes in
  flight, and a CQ can be 18 slots ahead of its PI. The specification sets no
  bound there. The bound is now 18, and a further assertion requires the lead
  summed over all CQs to equal the CQEs in those stages and in flight. Both
  `qps_many_acks` and `qps_target2_reverse` now pass.

## F10: QPs of one class share packets, not bytes, when their packet lengths differ (vdl_sched)

- Stimulus: `qps_target2_mixed` (seed 302), the target 2 mix of 256 QPs with
  WRITE and WRITE with immediate of 64 to 6,000 bytes at a 1 KB MTU, so QPs of a
  class send packets of different lengths (short last packets).
- Expected: deficit round robin among the QPs of a class on the bytes sent
  (Scheduler), so Jain's index over the QPs' bytes is at least 0.98 in every
  class.
- Seen: the class shares hold (39.81/30.09/19.91/10.20 %), but every QP of a
  class sends the same number of frames give or take one (12 or 13 in class 3)
  whatever their length, and Jain's index over bytes is 0.9783 in class 3
  (0.9936 to 0.9950 in the others).
- Suspect: vdl_sched serves the QPs of a class one packet per turn instead of
  keeping a deficit per QP.
