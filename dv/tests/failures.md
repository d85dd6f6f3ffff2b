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
- Status: fixed. `vdl_sq` now answers READ requests from its READ-response
  jobs, and `vdl_rxo` places each response at the address and key the response
  header carries (it had taken them from the sink fields, which only a READ
  request carries). `read_send_basic`, `read_live_peer` and the counterexample
  runs pass, apart from CE-2 (F7).

## F7: UNA read too early after the held READ response in CE-2 (test timing)

- Stimulus: `ce2_cumulative_held` (seed 203) and `ce2_wrap` (seed 204). The
  response for p is held until the response for p+1 and the ACK for p+3 have
  reached a. `QUERY_QP` is issued as soon as the response for p reaches a's
  receive port.
- Expected: UNA is p+3.
- Seen: UNA is p. The rest of the run is correct: a sends no retransmission,
  its timeout counter stays at 0, and the READ and the SEND complete with the
  right data. The response is placed (receive buffer, translation, placement
  write) before it reaches the ACK path, and only then does the READ-response
  op move UNA. The query's maintenance op reads the context before that, tens
  of cycles after the frame arrived.
- Suspect: the test, which reads UNA without allowing for the receive path's
  latency. Polling `QUERY_QP` until UNA moves, within a bound, would check the
  rule of the specification without assuming a latency.

## F8: a READ response moves UNA over a PSN that was only SACKed (vdl_ctx)

- Stimulus: `ce4_last_ack_dupack` (seed 209), `ce4_last_ack_bitmap` (seed 210)
  and `ce4_wrap` (seed 214). READ at p and p+1, SEND at p+2. b SACKs the SEND
  in an ACK with cumulative PSN p, then executes the held READ request, and
  every ACK for p+3 is dropped. Both READ responses reach a.
- Expected: the responses acknowledge up to p+1, so UNA is p+2. The SEND is
  still unacknowledged, the RTO resends it although it is SACKed, and b's ACK
  for p+3 then completes it.
- Seen: a never retransmits within the 40,000-cycle watchdog. The READ-response
  op moves UNA over every PSN whose SACK bit is set, so UNA passes the SEND as
  if it had been acknowledged cumulatively, the timer is cancelled and nothing
  is left to resend.
- Suspect: `vdl_ctx` (READ-response op). The specification keeps the highest
  cumulative PSN apart from UNA, and a response moves UNA only up to the lower
  of that PSN and the first READ PSN still awaited. The context would need that
  PSN, where it now uses the SACK bits.
