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
  runs pass, apart from CE-2 (F11).
- Status of `qps_target2_reads` (seed 303): the suspect is confirmed in part.
  `vdl_rxo_op` dropped an in-order READ request that found all 32 jobs taken
  without a context op, counted as BUFFER_FULL. It now runs the op, which leaves
  EPSN and records a sequence NAK (17,105 such drops at a, counted NOT_READY),
  and the READ requests of that QP dropped behind it are brought back by a NAK
  after each resent one. The run still hangs, with 68 WQEs outstanding: 17 class 3
  QPs of b never get an answer, because a drops 141 of their first requests with
  BUFFER_FULL at start-up (receive buffer, as in F8). Those QPs only READ, so they
  never take an RTT sample (READ responses carry no echo and no ACK moves their
  UNA) and their RTO stays at RTO_INIT, 1,000 ticks or 384,000 cycles, past the
  test's hang limit of 100,000 cycles. Every stuck QP shows retry count 0, so no
  backoff doubled. Class 3's Jain index is 0.61.
- Status of `qps_target2_reads` since READ responses carry the echo timestamp
  and give RTT samples: still hangs (seed 303, cycle 414,189), now with 40 WQEs
  outstanding on 10 class 3 QPs of b. Each of them has UNA at its initial PSN,
  four READ requests sent once at start-up (QP 916: PSNs 1,047 to 1,050 to a's
  QP 107) and no response, ACK or NAK back, with no drop on the link and retry
  count 0. A QP with no response has no sample to take, so its RTO is still
  RTO_INIT (384,000 cycles) and past the hang limit. What remains is why a drops
  those first requests without a NAK. Class 3's Jain index is 0.57.
- Status of `qps_target2_reads`: the hang is found and fixed in `vdl_rxp`. On
  the design of the last status, a's verdict stage dropped QP 107's four
  requests (PSNs 1,047 to 1,050, cycles 45,458 to 45,544) as BUFFER_FULL before
  any context op, so no NAK went back. The 32-entry descriptor queue to
  `vdl_rxo` was full (`rxo_push` needs `rxo_in_ready`, and a frame that passed
  every check gets BUFFER_FULL from `v_drop_reason`), because `vdl_rxo` was held
  behind the translation misses of the start-up burst of READ requests, while
  most of the 256 buffer chunks were free. 120 requests of 44 QPs were dropped
  so between cycles 45,396 and 46,100, and 10 QPs, QP 107 among them, lost all
  four, as many as were stuck. The queue now has an entry per chunk, so a
  request is dropped as buffer full only when no chunk is free, and the bound
  checker asserts that the queue never refuses one. On that design the fix
  leaves no drop and the run ends at cycle 332,225. On the current design the
  run no longer hung even before the fix (56 such drops at start-up, no QP
  losing all four), and with it ends at cycle 355,154. It still fails, for two
  other reasons. Class 3's Jain index is 0.8990, because a finds all 32 READ
  jobs taken for most requests and NAKs each, and the requester resends at once.
  In the measured window a sent 28,125 NAKs, 57.9 % of its line, beside 2,095
  WRITEs and 236 READ responses, and b sent 28,453 READ requests. Before the fix
  QP 107 was refused 616 times and executed 10 requests in the whole run. Each
  class 3 QP gets 1 to 7 responses in the window and the index follows a few
  frames. Suspect: the immediate resend after a job NAK (Receiving) with 256
  requests against 32 jobs (`vdl_rxo_op`, `vdl_sq_rdjob`), and NAKs, which are
  not charged, taking the line from classes 0 to 2. The test list also passes
  `--ops=write`, which this test never reads when `--class_ops` names every
  class, so the harness reports "option --ops is not used by this test".
- Status of `qps_target2_reads` with the arrival order, without the queue fix of each QP's requests in
  vdl_rxo: no longer hangs, and it fails on class 3's Jain index, 0.7974 (3 of 64
  QPs sent nothing in the window), and on the harness error that `--ops` is not
  used by this test. a sends 39,093 NAKs, all sequence NAKs, for 39,697 READ
  requests. With 64 READ QPs and 32 jobs most requests find every job taken and
  are resent at once, so which QP gets a job is a matter of timing (QP 952 got 5
  responses, QP 944 999 NAKs). The receive buffer of b dropped nothing.
- Status of `qps_target2_reads` with fair READ job admission and parked job-full
  NAKs (`vdl_rxo_op`, `vdl_loss`): class 3's Jain index passes, and the test now
  fails only on the harness error that `--ops` is not used by this test. A QP
  that holds a job gets another only while more than 8 are free, and the NAK of
  a refused request waits until a job is freed (Receiving). Counted from the pcap
  of a in the measured window (cycles 64,897 to 264,897), before and after:

  | Figure (qps_target2_reads, seed 303) | Before | After |
  |---|---|---|
  | Class 3 Jain's index | 0.8844 | 0.9827 |
  | Class 3 frames per QP in the window | 0 to 7 | 6 to 11 |
  | NAKs sent by a | 28,101 | 1,416 |
  | READ requests sent by b | 28,460 | 2,495 |
  | READ responses sent by a | 236 | 554 |
  | WRITE frames sent by a | 2,092 | 4,901 |
  | Wire bytes of a, share of the line | 41.4 % | 97.0 % |
  | Run ends at cycle | 355,166 | 315,434 |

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
- Status: fixed. The CQE writer in vdl_host keeps the SQ and RQ ring sizes that
  MODIFY_QP writes and masks the index of each CQE by the size of its ring, and
  vdl_rxo also passes the RQ index masked with RECV, RECV_IMM and flush CQEs
  (unit scenario `ring_wrap`).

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
- Status: the sending side is fixed, the receiving side is not. Each read client
  gets its data in request order, so a read holds its ARID for 700 to 850 cycles
  at 1 to 1,000 cycles of latency, and the 8 ARIDs of WQE fetches allowed one
  single-WQE fetch per 95 cycles. The 8-entry transmit descriptor queue held
  payload reads to about 12 packets as well. WQE fetches now have 24 ARIDs and 30
  reads outstanding, payload has 28 ARIDs and 32 descriptors, and receive WQE
  fetches keep 4. `qps_target2` now gives 39.86/30.07/19.91/10.17 %, Jain 0.9906
  or more, with 84.0 % of the line sent, and `qps_target3` keeps its bounds. On
  the receiving side the QPs reach the ends of their 32 KB chunks together, and
  next-line reads for the following chunk doubled the page-list reads, so vdl_mpt
  now stops them while more than four line reads are busy. That took the drops of
  `qps_target2` from 35 to between 0 and 11 (one run of each design state), and
  `qps_target3` still drops up to 5 frames with BUFFER_FULL. The 8 page-list
  ARIDs, held in request order, are the suspect that is left.
- Status: fixed. vdl_dma now returns page-list and receive WQE reads by tag as
  soon as each is complete, and frees every ARID at the last beat of its read, so
  an ARID is held for the host latency only. In one run of each, `qps_target2`
  sends 100.0 % of the line with 39.86/30.08/19.90/10.16 % and Jain 0.9921 or more,
  and `qps_target3` sends 100.0 % of the line and keeps its bounds. Neither drops a
  frame with BUFFER_FULL. At a, the WQE fetch client reached all 24 of its ARIDs and
  the payload client all 28 of its own, and a request waited for an ARID in 1,944
  and 3,267 cycles of the 314,347 (1,921 and 1,367 of 364,872 in `qps_target3`),
  so the split of the 64 reads was left as it was. The ARID peaks and waits are
  printed by the vdl_dma_rd checker at the end of every simulation.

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
- Status: fixed. vdl_sched now runs deficit round robin among the QPs of a
  class, charged at the grant, and `qps_target2_mixed` passes.
## P1: flushed send WQEs report opcode 0 and length 0 (vdl_sq)

- Stimulus: `prot_local_key` (seed 309) posts a 3,000-byte WRITE with a wrong
  local key behind three good WRITEs. `qperr_command_responder`,
  `qperr_command_requester` and `qperr_remote_nak` (seeds 321 to 323) post two
  WRITEs of 1,000 and 1,777 bytes and a READ of 2,554 bytes into a QP that is
  already in ERROR.
- Expected: every outstanding WQE completes once with FLUSH, and a CQE carries
  the WQE's opcode and byte length (CQE table), as the reference model writes it.
- Seen: status FLUSH and the right WQE index, but opcode 0 (SEND) and length 0
  for every flushed send WQE that never sent a packet. Everything else in these
  tests passes: no late write, each WQE once, both sides drained with no pool
  block in their snapshots, and the QPs reused after RESET.
- Suspect: vdl_sq, the flush path for WQEs that were fetched but never started.
- Status: fixed. An errored QP keeps reading its WQEs, and each WQE that never
  sent a packet gets a flush entry with its opcode and length in the message
  table before it completes. All five tests pass.

## P2: duplicate requests are not counted as DUPLICATE drops (vdl_rxp or vdl_obs)

- Stimulus: `prot_duplicate_invalid` (seed 311). A 512-byte WRITE completes, b
  invalidates its region, and the same frame is sent into b again.
- Expected: the receive classes table drops a duplicate with reason DUPLICATE,
  and the counters have drops by reason (event 16 + 12) per class and per
  selected QP, besides the duplicates event (7).
- Seen: b stays in RTS, keeps the bytes, counts one duplicate on the QP's slot
  and sends an ACK, but neither the QP's slot nor its class counts a DUPLICATE
  drop. Drop counts for other reasons are right (`counters_compare`).
- Suspect: vdl_rxp (drop event for duplicates) or vdl_obs.
- Status: fixed in vdl_obs. A read of the DUPLICATE drops adds the duplicates
  counter, because vdl_rxo sends a duplicate request as the duplicates event
  alone. `prot_duplicate_invalid` passes.

## P3: a page-list read error also moves QP 0 to ERROR (vdl_mpt)

- Stimulus: `prot_page_list_error` (seed 313). The page list of b's target region
  answers SLVERR, and a sends three WRITEs into the region on QP 5 (b's QP 9).
- Expected: the QP whose translation needed the page list (9) moves to ERROR with
  AXI_ERROR and no other QP changes.
- Seen: QP 9 is in ERROR with AXI_ERROR and `ERR_QP` names it, but `QUERY_QP` of
  QP 0, which was never set up, returns RES0 = 0x174 (ERROR, AXI_ERROR, drained).
- Suspect: vdl_mpt, page-list read requests that do not carry their QPN.
- Status: fixed. Translation requests carry their QPN, so a page-list read
  error moves only the QP that needed it to ERROR.
## P4: CQ assertion while a QP flushes into a shared CQ (vdl_host)

- Stimulus: `prot_region_rewrite` (seed 312). QP 5 of a fails with a remote
  access NAK after b's region is rewritten with a fresh key, and flushes its
  outstanding WRITEs into CQ 0, where QP 6 completes too.
- Expected: no assertion fails.
- Seen: `u_a.u_host.u_cq.u_vdl_host_cq_sva.g_cq[0].a_pi_behind_alloc` fails
  535 times around the flush. The same assertion fails on b (73 cycles from cycle
  9,452) in `qperr_command_responder` run by hand on seed 1321, as b's QP 9
  flushes into CQ 0 while QP 10 completes there too.
- Suspect: vdl_host, the CQ writer's producer index against its allocation
  when flush CQEs and ordinary CQEs meet.
- Suspect: vdl_host, the CQ writer's producer index against its allocation.
- Status: fixed with F9 (the checker's bound was wrong).
## P5: MODIFY_QP checks values before the group rule (vdl_host or vdl_ctx)

- Stimulus: `modify_qp_states` (seed 331). MODIFY_QP of the SQ group with a log
  size of 0, and of the RQ group with 13, on a QP in RTR, RTS and ERROR.
- Expected: the command checks the transition, then which groups may change in
  the present state, then the values, and reports the first failure, so
  BAD_FIELD (2), as the reference model returns.
- Seen: BAD_ARG (3). The other 118 cases agree with the model, BASIC, LOSS and
  ACK values out of range included.
- Suspect: the MODIFY_QP checks in vdl_host or vdl_ctx.
- Status: fixed. vdl_host passes a bad ring size to the context as an operand,
  and the context reports it after its state and field checks.
## P6: retransmissions are not counted (vdl_obs or its event sources)

- Stimulus: `counters_compare` (seed 341), two QP pairs in classes 0 and 1 with
  1 % drop in both directions.
- Expected: retransmissions by cause (events 2 to 5) per class add up to the
  request frames that left with the RETX flag.
- Seen: one RETX frame from a in class 1 and two from b in class 0 (after two
  RTO expiries, which the timeouts event does count), and every retransmission
  counter reads 0. ACKs sent per class and per QP, slot reselection and drops by
  reason all match.
- Suspect: the retransmission count events of vdl_sq or vdl_loss, or vdl_obs.
- Status: fixed. vdl_sq raised no event at all. It now sends one for every
  retransmission handed to vdl_txb, and vdl_obs counts it under the cause of the
  QP's last mark, which vdl_loss reports from ACK and NAK results and vdl_tmr
  through its timeouts event. `counters_compare` passes.

## P7: the init sweep is shorter than the counter start (vdl_ctx, vdl_obs or the specification)

- Stimulus: `core_reset_tap_doorbell` (seed 355). b is reset in mid-traffic and
  a doorbell is presented in the first cycle after the reset.
- Expected: the doorbell's response waits for the sweep, which it does. The
  specification gives the sweep as about 4,096 cycles and starts counting 2,048
  cycles after reset so that the sweep's last NOT_READY drops are counted.
- Seen: INIT_DONE reads 1 about 1,030 cycles after the reset, so no NOT_READY
  drop of the sweep can be counted. Either the sweep or the two sentences of the
  specification must change.
- Suspect: vdl_ctx (sweep length) against vdl_obs (counter start).
- Status: fixed in vdl_ctx. `ctx_init_done` rose when the context entries were
  clear, while vdl_mpt still had 3,072 region table entries to clear. The sweep
  now lasts the 4,096 cycles of the region table, and INIT_DONE reads 1 about
  4,100 cycles after reset. `core_reset_tap_doorbell` passes.

## P8: a SEND waiting for its receive WQE holds back another QP (vdl_rxo or vdl_dma)

- Stimulus: `send_blocking_other_qp` (seed 314). b posts eight receive WQEs on QP
  10 and rings its RQ doorbell. 5,000 cycles later it posts one receive WQE on QP
  9, whose RQ ring is read with 20,000 extra cycles of latency. a sends one
  2 KB SEND on QP 5 (to 9) and, 1,000 cycles later, eight on QP 6 (to 10).
- Expected: the SEND waiting for its receive WQE blocks only its own QP, so QP
  10's eight SENDs complete long before QP 9's.
- Seen: QP 9's RECV completes at cycle 30,192 and QP 10's last at 31,248; all of
  QP 10's wait for QP 9's WQE. Data and completions are otherwise exact.
- Suspect: vdl_rxo, which holds later SENDs behind one whose receive WQE is not
  on chip. If QP 10's WQEs are not fetched at its doorbell, the in-order return of
  the receive WQE reads in vdl_dma would hold them back as well.
- Status: open, found by reading after the receive WQE rewrite (the test was not
  run again). vdl_rxo now parks a SEND that misses and holds only its own QP's
  later SENDs, but it reads receive WQEs on demand and not at the doorbell. QP 10's
  SENDs arrive 1,000 cycles after QP 9's, miss, and issue their WQE reads behind
  QP 9's read on the same read client, and vdl_dma returns a client's reads in
  request order, so QP 10's WQEs still come back only after the 20,000-cycle read.
  Either the receive WQE client returns by tag (the reads already carry the park
  entry as their tag) or vdl_rxo reads WQEs ahead at the doorbell.
- Status: fixed. vdl_dma returns the receive WQE client's reads by tag, and
  vdl_rxo matches each to its parked entry by that tag. QP 10's last RECV now
  completes at cycle 12,736 and QP 9's at 31,040.

## P9: writes land in a region's old pages after WRITE_REGION completed (vdl_mpt, vdl_rxo)

- Stimulus: `prot_region_rewrite_same_key` (seed 315). a sends 64 WRITEs of 16 KB
  page by page into a 1 MB region of b (4 KB pages), and b's AXI write channels
  are held at random 60 % of the time. When half have completed, b rewrites the
  region with the same key and new pages, and hands one old page to another
  region. `prot_region_rewrite` (seed 312) does the same with a fresh key.
- Expected: the command completes only after every packet checked against the
  old entry has been placed, so no byte lands in an old page afterwards (design
  review R-1).
- Seen: b writes 64-byte beats into the old pages from 2 to 34 cycles after the
  harness saw the command complete (it reads the result words first, so the gap
  is longer than that). With the same key every WRITE still completes.
- Suspect: the WRITE_REGION completion in vdl_mpt, which does not wait for
  packets already translated and waiting in vdl_rxo or vdl_dma.
- Status: the test gave the new pages writes only once the command had
  returned, while the design may place into them as soon as the entry is written.
  With that corrected, `prot_region_rewrite` and `prot_region_rewrite_same_key`
  pass; the send side of the rewrite (packets prepared in vdl_sq) is still not
  tracked, as the specification states.
## L1: ACKs sent more often than the coalescing count and time allow (vdl_loss or vdl_tmr)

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
- Status: `ack_by_count` passes since the ACK timer restarts when it is armed
  again. `ack_by_time` still fails: an ACK leaves 242 cycles after the first
  uncovered packet, before the 256 cycles of a 2-tick time, so the time still
  seems to run to the second tick boundary rather than two whole ticks.
- Status: fixed. The timer is fixed in the design and the test's bookkeeping
  in the harness. The wheel placed a timer of N ticks in the slot of its start
  tick plus N, so it expired at the Nth tick boundary, between N - 1 and N ticks
  after the packet. It now takes the slot one further, and the specification
  states the rule (Acknowledgements, Loss recovery). The test then failed on its
  own bookkeeping: a timed ACK built just before a packet with ACK_REQ left
  after that packet arrived and cleared the test's request flag without
  covering it. The flag is now cleared only by an ACK whose cumulative PSN
  passes the packet that asked. `ack_by_time` passes (93 ACKs on the time, 12
  asked for) and `ack_by_count` still passes.

## L2: READ requests name the whole message from every PSN (vdl_sq)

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
- Status: fixed for the READ tests, which pass since READ requests are clipped
  to the window and answered. `read_goodput` (four 1 MB READs at a 4 KB MTU)
  still hangs with 2 WQEs outstanding, 324,549 cycles into the run; its cause
  has not been found.
- Status of `read_goodput`: passes. At a, a READ request that misses in the
  translation cache lets the next one of its QP reach the context first, which
  is then dropped as ahead (PSN 368 behind 352 in seed 375). The sequence NAK
  brings back one PSN only, every later request of the window was dropped too,
  and the rest waited for an RTO that stays at RTO_INIT (384,000 cycles) on a QP
  that only READs. `vdl_rxo` now records a sequence NAK behind every resent READ
  request accepted in order while later ones of its QP were dropped, so the run
  recovers without the RTO. It prints 21.98 Gb/s, far below the WRITE figure,
  because a resent READ request asks for one response, so the recovery costs a
  round trip per lost response.

## L3: CQE WQE index not taken modulo the ring size after a ring wraps (vdl_sq, vdl_rxo or vdl_host)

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
- Status: receive side fixed in vdl_rxo, as for F7. The send side is open, and
  `sq_wrap` has not been run again with the receive fix.
- Status: fixed. The CQE writer in vdl_host masks the index by the ring size
  for both sides, and `sq_wrap` passes.
## L4: target 4 missed, 1.40 retransmissions per dropped packet in bitmap mode (vdl_loss, vdl_sq)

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
- Status: fixed by the retransmission work that landed before the cumulative
  PSN change, which already gives the same figure. `loss_target_bitmap` gives
  1.000 (196 retransmitted for 196 dropped, 24.47 Gb/s), and `loss_target_dupack`
  1.014. In the run's pcap no retransmitted PSN had been covered by an ACK
  echoing an earlier packet, so none of the retransmissions was spurious.

## F11: UNA read too early after the held READ response in CE-2 (test timing)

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
- Status: fixed in the test, which now polls UNA for up to 2,000 cycles.
## F12: a READ response moves UNA over a PSN that was only SACKed (vdl_ctx)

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
- Status: fixed. The context keeps the highest cumulative PSN apart from UNA,
  as an offset above it, and a READ response moves UNA only up to the lower of
  that PSN and the first READ PSN still awaited. The three tests pass.

## L5: covered PSNs leave after an ACK that arrived during a go-back (vdl_sq)

- Stimulus: `ack_mid_goback_bitmap` (seed 348) and `ack_mid_goback_timeout`
  (seed 346). An RTO go-back of a full window, and an ACK covering the middle of
  it released while the go-back is being sent.
- Expected: at most four covered PSNs leave after the ACK has arrived (the
  test's allowance for the pipeline, since the specification gives no bound).
- Seen: five covered PSNs leave up to about 150 cycles after the ACK arrived
  (PSN 281 at cycle 12,654 after the ACK for 319 at 12,501). These tests passed
  before the retransmission cursor and the 32-deep transmit descriptor queue
  landed.
- Suspect: retransmissions are validated against the context before their
  payload reads, and up to 32 validated packets wait in vdl_sq for their data,
  so an ACK cannot cancel them. Either the specification states that depth and
  the test allows it, or validation moves closer to the wire.
- Status: fixed. The descriptor queue of `vdl_sq` compares every UNA update with
  each waiting retransmission and drops covered ones with their payload, and at
  most two packets wait in `vdl_txb`. The specification states the bound: at
  most three covered retransmissions leave once the context has processed the
  ACK. The tests allow exactly three, counted from the ACK's last beat at a's
  receive port, because no port shows the UNA update. Both tests pass with 3
  covered PSNs resent after the ACK (seeds 346 and 348).

## L6: the second RTO resend comes early in the retry test (vdl_ctx, vdl_tmr or vdl_sq)

- Stimulus: `retry_exceeded` (seed 350), a peer that never answers.
- Expected: each RTO doubles the interval, so the second resend of PSN 256 comes
  3,200 cycles after the first (backoff 1).
- Seen: it comes 2,708 cycles after the first. The test passed before the
  changes to the context's recovery state, the init sweep and the transmit
  descriptor queue landed.
- Suspect: the first resend leaving later than its transmit op because of the
  deeper transmit queue (the RTO runs from the op, the test measures on the
  wire), or the timer interval itself. Not found yet.
- Status: fixed in the test. PSN 256 left at cycles 5,427, 7,773, 10,513 and
  16,947, and the expiries were RTO, 2 RTO and 4 RTO apart to within a tick. The
  first resend waited in the transmit queue behind about 21 of QP 6's 1 KB
  frames. The specification times every packet at its transmit op, and it now
  states that the RTO timer restarts at the expiry and that resends on the wire
  are 2^backoff RTO apart only to within the difference of their waits in the
  transmit queue. QP 6 is now held back until the second resend of PSN 256 and
  then sends while QP 5 backs off, so every gap is measured between resends
  that find a quiet line, and a run where another QP's frame left within 1,000
  cycles before such a resend fails as unmeasurable. The backoff bounds (a tick
  and 300 cycles) and the RETRY_EXCEEDED checks are unchanged.

## T1: a READ whose source runs past the responder's region gets no NAK (vdl_rxo, vdl_sq)

- Stimulus: `read_source_past_end` (seed 402). QP 5 of a posts a 3,000-byte
  WRITE, a 12 KB READ at a 1 KB MTU whose source runs 3 KB past the end of b's
  16 KB region, another WRITE and a short READ. QPs 6 and 10 carry traffic both
  ways.
- Expected: the READ request fails its protection check on bounds (Receiving),
  so b sends a remote access NAK that names the request's PSN, sends none of
  its responses and moves its QP to ERROR. a's QP moves to ERROR with cause
  REMOTE_ACCESS and its outstanding WQEs complete with FLUSH.
  `read_source_past_end_model` does exactly that (no response, one NAK for
  PSN 259).
- Seen: b accepts the request and sends 9 of the 12 responses, then moves its
  QP to ERROR with cause LOCAL_PROTECTION and sends no NAK. a resends until its
  retry limit and ends with RETRY_EXCEEDED. The other QP pair is unaffected.
- Suspect: the READ request check in vdl_rxo, which seems to check less than
  the request's whole range, and the per-response source check of the
  READ-response job in vdl_sq, which errors the QP without a NAK.
- Status: fixed for the response check in vdl_sq, vdl_ctx and vdl_loss. A
  response whose source check fails after its request was accepted now records
  a remote access NAK for its own PSN, and b's QP moves to ERROR with
  REMOTE_ACCESS, as Receiving now states. `read_source_past_end` passes: 9 of
  12 responses reach a, b sends one remote access NAK and a's QP ends in ERROR
  with REMOTE_ACCESS.
- Status, later: fixed in vdl_rxo. The request's translation covered its first
  response only. A READ request is now checked over its whole source range by
  two zero-length checks, at its remote address and just past its last byte, so
  the failure comes at its op, which records the remote access NAK and moves the
  QP to ERROR. `read_source_past_end` passes (no response of the 12 leaves, one
  remote access NAK, responder cause 4). A source that fails after acceptance is
  case T2.

## T2: a READ whose source region is rewritten mid-stream gets no NAK (vdl_sq)

- Stimulus: `read_source_rewrite` (seed 404). The same lanes, with a 60 KB READ
  (four requests) and b's QP paced at 16 cycles per 64 bytes. Once two
  responses have reached a, b moves the source region to new pages under a
  fresh key.
- Expected: the responses that follow fail their source check, and b answers
  as for a failed READ request: a remote access NAK naming the first response
  it did not send, b's QP in ERROR, a's QP in ERROR with REMOTE_ACCESS and its
  WQEs flushed. The model does this (10 responses sent, one NAK for PSN 269).
- Seen: 6 of 60 responses reach a. b moves its QP to ERROR with cause
  LOCAL_PROTECTION and sends three sequence NAKs for PSN 275 but no remote
  access NAK, and a ends with RETRY_EXCEEDED.
- Suspect: the READ-response job in vdl_sq (source check failure after the
  request was accepted).
- Status: fixed with T1. `read_source_rewrite` passes: 6 of 60 responses reach
  a, b sends one remote access NAK besides the three sequence NAKs, records
  cause REMOTE_ACCESS, and a's QP ends in ERROR with REMOTE_ACCESS.

## T3: a RECV whose placement write got SLVERR completes OK (vdl_rxo, vdl_host)

- Stimulus: `receive_write_error` (seed 411). Eight 6,000-byte SENDs at a 1 KB
  MTU. b's host port answers SLVERR to the write that covers one 64-byte line
  in the middle of the fourth message's buffer.
- Expected: b's QP moves to ERROR with AXI_ERROR, and the fourth RECV does not
  complete OK, because a receive completes only once every byte of its message
  is in host memory. It and every later RECV complete with FLUSH.
- Seen: b's QP is in ERROR with AXI_ERROR, but RECV 3 completes with status OK.
  The three RECVs before it are exact.
- Suspect: the receive completion in vdl_rxo, which waits for the write
  responses but not for their status, or a CQE written by vdl_host before the
  context has recorded the error.
- Status: fixed in vdl_rxo. The receive completion watches the transfer errors
  that the context takes and gives FLUSH to every later receive CQE of the QP,
  also to one already waiting for its fence. The specification now says that a
  message with a failed placement write never completes with OK.
  `receive_write_error` passes.

## T4: a packet reads a region's old pages after WRITE_REGION completed (vdl_sq, vdl_mpt)

- Stimulus: `send_region_rewrite` (seed 414). a's QP is paced at 32 cycles per
  64 bytes and sends eight 8 KB WRITEs of its whole source region. After two
  have completed, the region is moved to new pages holding the same data and
  the same key, and the old pages go to another region and are filled with a
  marker as soon as the command returns.
- Expected: second-review case R-1 on the send side. No packet that leaves
  after the command may carry the marker. The specification still allows a
  packet prepared before the change to read the old pages, and this test fails
  until that sentence and the design change.
- Seen: PSN 273 (offset 1,024) leaves 577 cycles after the command completed
  with marker bytes, and 1,022 bytes of b's destination hold the marker.
  `send_region_rewrite_loss` (seed 442, 10 % of a's frames dropped) shows the
  same for PSN 273, 620 cycles after the command.
- Suspect: packets prepared in vdl_sq, whose payload is read through a
  translation taken before the rewrite.
- Status: fixed on main, where a packet translated before a WRITE_REGION that
  changed an entry is charged zero bytes and translated again, as Memory regions
  now states. Both `send_region_rewrite` and `send_region_rewrite_loss` pass on
  main. T1, T2 and T3 still fail on main as described.

## T5: a READ request beyond the responder's 32 jobs waits for the RTO (vdl_sq)

- Stimulus: `read_jobs_full` (seed 422). 33 QP pairs with one 16 KB READ each
  at a 1 KB MTU (one request of 16 responses). The link holds the 33 requests
  and lets them go together.
- Expected: the request that finds no job is answered or NAKed so that every
  READ completes without an RTO. The specification did not say which then. It
  now gives the NAK (READ responses), and the tests check it.
- Seen: every READ completes with its data exact, but a counts one RTO expiry
  and resends 16 READ requests, one per PSN of the dropped request. In
  `read_jobs_full_long` (seed 440), nine QPs each read 64 KB (four requests,
  36 in all), and a counts 4 RTO expiries, b sends 5 NAKs and a resends 99 READ
  requests before every READ completes.
- Suspect: vdl_sq drops a READ request that finds no free job without a
  context op, so no NAK or ACK is sent for it.
- Status: `read_jobs_full` passes on main (38 sequence NAKs, 37 resent
  requests, no RTO), so the NAK for a request that finds no job is in. The tests
  now require every NAK to be a sequence NAK and every resent request to carry
  a PSN that a NAK named, and the model follows the rule (32 jobs shared by
  every QP). `read_jobs_full_long` still fails on main. For b's QP 100 the four
  requests at 256, 272, 288 and 304 arrive together. b sends two sequence NAKs
  for 256, then an ACK for 288 and the responses of the original requests at
  256 and 272, so it executed those two. No NAK ever names 288, and a resends
  288 to 319 only after its RTO, 43,000 cycles later (4 RTO expiries over the
  nine QPs). Between two models the same run counts no RTO. Suspect: the
  PSN of the NAK recorded for a READ request dropped for want of a job
  (vdl_rxo), which seems to name an EPSN older than the one the drop left.
- Status: fixed in vdl_rxo. The NAK rules held, but the requests of one QP
  reached their ops out of order, because a READ request whose translation
  missed let the next ones pass it. For b's QP 101 the request at 304 overtook
  the one at 288, was dropped as ahead and set the QP's NAK run, and the original
  request at 288, accepted in order without the RETX flag, cleared it. The resent
  304 then got an ACK for 305 instead of a NAK, and 305 to 319 waited for the
  RTO. For QP 100 the requests at 288 and 304 overtook 256, so both NAKs named
  256 while the executed requests left EPSN at 288. The requests of a QP now
  reach their ops in arrival order, and `read_jobs_full_long` passes (144 NAKs,
  140 resent requests, no RTO). The `vdl_rxo` unit case `read_nak_epsn` checks
  that a QP settling short of its last PSN has a NAK naming its EPSN.

## T6: covered PSNs leave after an ACK during a go-back in duplicate-ACK mode (vdl_sq)

- Stimulus: `ack_mid_goback_dupack` (seed 432), the go-back test of case L5 in
  duplicate-ACK mode.
- Expected: at most four covered PSNs leave after the ACK has arrived, the
  allowance the go-back tests keep while the specification gives no bound.
- Seen: 13 covered PSNs leave after the ACK for 320 arrived at cycle 12,730, the
  last (PSN 289) at 13,168. The cause is that of case L5.
- Suspect: vdl_sq, as in L5.
- Status: fixed with L5. On the retransmission branch `ack_mid_goback_dupack`
  passes with 3 covered resends against the allowance of three. On main it
  still fails with 12.


## Q1: placement beats land after a QP's error is visible (vdl_rxo, vdl_dma or the test)

- Stimulus: `qperr_command_requester` (seed 322). MODIFY_QP to ERROR on a's QP 5
  under READ and WRITE traffic with host latency 600 to 1,000 cycles and
  reordering. Seeds 1322 and 2322 pass.
- Expected: no write of the QP lands after its error is visible, except writes
  requested of the AXI write path before the move (QP errors).
- Seen: four 64-byte beats at 0x15cc460c0 to 0x15cc46180 are written 1 to 4
  cycles after the command completed, which looks like one burst already under
  way. The test passed with the same seed before the read return by tag landed
  in vdl_dma, so the timing moved rather than the rule, but this is not
  confirmed.
- Suspect: the test checks each W beat against the cycle the command completed,
  while the specification allows a write that was requested before the move;
  the AW cycle of the burst would tell the two apart. Otherwise the placement
  path in vdl_rxo or vdl_dma.
- Status: open. The test passed again once the drop of covered retransmissions
  and the READ reset landed, which changed the timing, so it stays listed.
- Status with the arrival order of each QP's requests in vdl_rxo: passes
  (seed 322). Nothing in the placement path changed, so it stays listed until
  the AW cycle of the late burst has been checked.
- Status, later: closed as a fault of the test. The harness now records the AW
  handshake of every burst, and each beat is judged by its burst's AW cycle
  against the cycle the error was visible. The check also covers the QP's READ
  sinks now. Seeds 322, 1322, 2322 and 3322 to 12322 in steps of 1,000 pass.
  In seeds 6322, 7322 and 8322 between 12 and 18 beats of the failed QP land
  after the error was visible, every one from a burst whose AW came before it,
  which the old check counted as late. No seed shows a burst requested after
  the move. `qperr_command_requester_late_beats` keeps seed 6322 in the suite.

## F13: class 3 of the mixed-size target 2 run falls just below Jain's bound (vdl_sq or vdl_sched)

- Stimulus: `qps_target2_mixed` (seed 302), the target 2 mix of 256 QPs with
  messages of 64 to 6,000 bytes and host read latency 20 to 200 cycles.
- Expected: each class within 2 points of its share and Jain's index at least
  0.98 in every class.
- Seen: shares 39.86/30.07/19.91/10.16 %, Jain 0.9991, 0.9979, 0.9979 and
  0.9791 in class 3. The run gave 0.9838 or more before the round-robin kicks,
  the drop of covered retransmissions (which also lets a descriptor go to
  vdl_txb only while fewer than two packets wait there) and the read return by
  tag landed. Which of them moved it has not been found.
- Suspect: one prepared new packet per QP, which leaves QPs with short last
  packets behind in a class, as in the known issue of mixed MTUs.
- Status: `qps_target2_mixed` passes on the current design with Jain 0.9803 in
  class 3 (seed 302), after the receive-side changes of the READ work. A change
  that prepared the next new packet at op issue and added a class stall rule gave
  0.9867, but `bitmap_round` then saw a PSN resent twice within one round, and it
  was taken out. The margin is small, so the case stays open.
- Update: with the grant cap of two and the class wait of `vdl_sched` (case S1)
  the run gives Jain 0.9860 in class 3 and 0.9981 to 0.9993 in the others,
  measured before the room flag `sq_sched_room` was added.
- Update: with the next packet prepared ahead and grants admitted by bytes (case S1,
  third attempt) the run gives Jain 0.9872 in class 3 and 0.9970 to 0.9993 in the
  others, against 0.9871 in the README's CI figure of the design before it, so the
  margin did not grow (`dv/tests/run.sh` with `ONLY`).

## S1: QPs with short packets get fewer bytes when few QPs hold the line (vdl_sched, vdl_sq)

- Stimulus: `vdl_sq` unit case `share_mtus_alone` (vdl_sq with the real
  `vdl_sched`): ten backlogged WRITE QPs, two each at MTU 256 to 4,096 bytes, in
  one minimum class that has the line to itself, 400,000 cycles measured. Later
  also `share_pair` (one QP at MTU 256 and one at 4,096) and `share_three` (256,
  1,024 and 4,096), 200,000 cycles each.
- Expected: Jain's index at least 0.98 over the QPs of the class, and every QP
  within two quanta (8,460 bytes) of the class average.
- Seen: Jain 0.6029 in `share_mtus_alone`. Every QP sent about the same number of
  packets, so the QPs with short packets got a fraction of the bytes of the
  others.
- Cause: the scheduler kept up to eight grants out, a QP had one of them, held
  until its charge, and when the line was the bottleneck the grants waited in
  the grant queue of `vdl_sq` for descriptor room. At every decision eight of the
  ten QPs were held, so DRR chose between the other two. With two or three QPs
  every QP was held or being prepared again at nearly every decision, the class
  started a new round for lack of a ready QP that could overdraw, and the QP with
  long packets was refilled before the one with short packets had spent its
  deficit.
- Fixed in `vdl_sched`: at most two data or READ grants are out, so a QP is
  chosen about when `vdl_sq` can run its op, and while `vdl_sq` has eight or more
  descriptors queued or claimed, a class whose ready QPs are past the overdraw
  limit waits, for up to 63 decisions, for a held or busy QP with deficit left
  instead of starting the round. A grant is also made only when `vdl_sq` can run
  its op. `share_mtus_alone` now gives Jain 1.0000, every QP within 1,085 bytes
  of the average, the line 99.1 % busy, and `share_three`
  Jain 1.0000 within 954 bytes. The `vdl_sched` unit case `few_sizes` (three QPs of
  256 to 4,096 bytes behind a 30-packet queue) went from Jain 0.5757 to 1.0000.
  The cap alone, in a copy of the design, fixed `share_mtus_alone` but left two
  QPs of 256 and 4,096 bytes at equal packet counts.
- Status: open for a class of two QPs. In `share_pair` the 256-byte QP sends one
  packet per 35.6 cycles, which is as fast as one QP goes with one packet in
  flight, and gets 43.1 % of the bytes (Jain 0.9815, 348,450 bytes below the
  average, the line 78.0 % busy). A fix needs a QP to hold a second grant, with
  its next packet prepared before the charge of the one before.
- Also open: a class whose only QP has short packets, beside a class of 4,096-byte
  QPs at the same share. In `share_small_mtu` (one QP at MTU 256 in a class of
  half the line, eight 4,096-byte QPs in the other half) the small QP gets 7.8 %
  of the bytes, sending one packet per 207 cycles, and in `share_small_mtu_slow`
  (a 4,096-byte QP added to its class, payload reads of 1 to 1,000 cycles) its
  class gets 13.5 %. A grant is now made only when `vdl_sq` can run its op
  (`sq_sched_room`), which raised the first figure from 4.1 %, but room is counted
  in descriptor slots. When the descriptor queue is full of 4,096-byte packets a
  slot frees only every 130 cycles, and the small QP takes one slot per packet,
  as the others do. Admitting by the bytes queued, with a second grant per QP,
  would let it reach its share.
- Cause of the rest, found with a trace of `share_pair` in the `vdl_sq` unit bench:
  a pass of the 256-byte QP took 36 cycles, 10 from grant to charge and 22 from
  the charge through preparation and translation to the next offer. The next
  packet is prepared only after the charge, so the preparation sits inside every
  pass. Room counted in slots adds to it in `share_small_mtu`, and so does a
  class whose only QP is busy, which has no candidate, so the other class takes
  every slot that comes free and gets the refills without it.
- Tried and not merged: two rows for new packets per QP, the packet one MTU
  ahead of the head prepared while the head waits (reported past the end after
  the last packet of a message or a READ request), grants admitted while the wire
  bytes queued and claimed by ops in flight stay below a limit, a descriptor queue
  of 64, a class with deficit left whose QPs are all away waited for by the
  classes that have spent theirs and given its part of the refill, and the grant
  cap raised to eight. With a 36 KB limit `share_pair` gave Jain 1.0000 within
  105 bytes, `share_small_mtu` 50.0 % with the line 92.5 % busy,
  `share_mtus_alone`, `share_three` and the `vdl_sched` suite passed, and at the
  top level `qps_mtus_alone` passed (Jain 1.0000, worst QP 2,737 bytes below the
  average, port 100.0 % busy), as did `qps_target2`, `qps_target2_short`,
  `qps_target3`, `qps_kinds`, `goodput` (96.33 Gb/s), `read_goodput`,
  `bitmap_round`, `bitmap_round_heavy`, `loss_target_bitmap` (47.90 Gb/s),
  `retx_causes_dupack` and the three `ack_mid_goback` runs. One QP at MTU 256 sent
  52.06 packets per 1,000 cycles (`qps_mtu256_one`). It was not merged because
  the `vdl_sq` unit case `responses_error` then hung (QP 5 waits on WQE 4 after
  400,000 cycles, cause not found), `go_back` took 1.78 times the time of 128
  new packets because new packets got faster and resends did not, `share_small_mtu_slow`
  gave 39.2 %, and `qps_target2_mixed` passed with Jain 0.9835 in class 3, less
  margin than before.
- Found with it: with a 96 KB byte limit `bitmap_round_heavy` (seed 363) resent
  PSNs 266, 268 and 275 twice within the shortest round trip of 505 cycles. A
  single QP at MTU 1,024 then kept about 1,700 cycles of packets queued (the first
  resend of 266 was stamped at 8,408 and left at 10,085). The round that marked
  266 opened only on an ACK echoing a packet stamped after the previous round's
  last resend, one transit of the queue, and the resend took another, so UNA
  stood at 266 for about 3,700 cycles, longer than the RTO of at least 3,200. No
  ACK before the second stamp (10,348) echoed a packet newer than the round's
  resends, so by that reasoning the second resend came from the RTO (the run does
  not log the cause). At 36 KB, near the 34 KB that 30 slots of 1 KB packets held,
  the run passes. A queue deep enough for reads of 1,000 cycles must therefore not
  be much deeper.
- Second attempt, also not merged, on top of the one above. The `responses_error`
  hang came from the state loop, not from the rows ahead. The busy bit of a QP fell
  with the result of its op, but the issued event of that op reached the state loop
  a few cycles later. A kick of the errored QP 5 in between found it quiet, so the
  flush walk stepped past WQE 3, and the late issued event of a WQE 3 packet then
  added its length to the offset of WQE 4. WQE 4 was stepped over as if it had
  sent packets, never got a message entry and never completed. Holding a QP busy until
  the state loop has taken the issued event of its op fixed it, and
  `responses_error`, `error_flush`, `error_flush_deep` and the response cases
  passed. A second retransmission row per QP, with `vdl_sq_retx` preparing the
  next step once the one before is offered, took `go_back` from 5,391 to 4,243
  cycles (1.40 times the 3,029 of 128 new packets, the test allows 1.25). A
  retransmission still waits for the resend two steps before it to free a step
  slot, then about 23 cycles from its retransmit op to its offer. Letting the
  classes that have spent their deficit overdraw while a class is away (RD-2
  restored) gave `share_away_single` the line 84.3 % busy, not 95 %, and dropped
  `share_small_mtu` to 3.3 % and `share_small_mtu_slow` to 7.1 %, so that was
  taken back. The `vdl_sq` unit runs above were with `dv/unit/sq/run.sh`.
  At the top level, with the hang fix and the second retransmission row (the
  class wait kept), 44 of the 46 runs selected with `ONLY` in `dv/tests/run.sh`
  passed, among them `qps_mtus_alone` (Jain 1.0000, port 100.0 % busy), `goodput`
  (96.33 Gb/s) and `qps_share_away_single` (port 100.0 % busy, class 1 94.2 %).
  `qps_target2` (seed 301) and `qps_target3` (seed 305) met their shares but failed
  on receive-buffer drops at b, 3 frames of class 0 in the first and 1 of class 1
  in the second, cause not found. With the class wait kept, the unit case
  `share_away_single` had the line 62.0 % busy. The new-packet rows already had a
  fresh bit each, so a row ahead is not sent through an old translation (review
  RD-6), and the retransmission rows got one each too. A checker that keeps a copy
  of every row's epoch as a count of rewrites, and asks that a translated row that
  passes its op was answered in the current one, held in every run above.
  The present design had the same busy gap, and it is now fixed there. A QP stays
  busy until the state loop has applied the issued event of its op. The `vdl_sq`
  unit cases `error_gap_1` to `error_gap_8` time an error and a doorbell next to
  an op result, and seven of them hung before the fix (review RD-11).
- Third attempt, in the tree. The second attempt was applied to the current design
  with the busy hold of RD-11 as merged, and two things were changed. A retransmission
  step now gives its slot back once it is offered and holds one of two retransmission
  rows until its validation op, so the next two PSNs are taken and looked up while two
  resends wait for their grants. A step remembers how many older steps of its QP were
  not yet validated when it took its PSN (up to three) and is dropped at release when
  its PSN equals one of theirs. `go_back` then took 3,619 cycles against 3,029 for 128
  new packets (1.19, the test allows 1.25), `go_back_qps` 0.98 to 1.02 and `go_back_una`
  1.18. Second, `vdl_sq` flags an op result after the last packet of a message or a
  READ request (`sq_sched_prep_end`), and `vdl_sched` does not wait for such a QP until
  its next packet is prepared, while its class still takes its part of a refill. That
  took `share_away_single` from 62.0 % to 86.2 % busy (case S2). A form that did not
  wait for it while it was granted either gave the same 86.2 %. Two other rules were
  tried and taken out: waiting only for a granted QP and never for one whose next
  packet was still in preparation (`share_pair` and `share_three` fell to Jain 0.74 and
  0.88, because one row ahead is not always ready by the charge), and a backlog counted
  in bytes (16 KB, 24 KB or 27 KB queued) in place of eight descriptors, which left
  `share_away_single` at 86.2 % or 90.5 % and dropped `share_small_mtu` to 40 to 43 %.
  With the design in the tree the `vdl_sq` unit suite (`bash dv/unit/sq/run.sh`) passes
  but for `share_small_mtu_slow` (class 1 at 38.9 %, line 85.5 %) and
  `share_away_single` (line 86.2 %): `share_mtus_alone` Jain 1.0000 within 2,693 bytes,
  line 98.6 % busy; `share_pair` Jain 1.0000 within 1,890 bytes; `share_three` within
  824 bytes; `share_small_mtu` 50.0 % with the line 92.0 % busy; `share_1024` Jain
  0.9855. The
  `vdl_sched` unit suite passes (17 cases). At the top level (`dv/tests/run.sh` with
  `ONLY`, JOBS=3) 59 of 60 selected runs passed, among them `qps_mtus_alone` (Jain
  1.0000, worst QP +5,780 bytes, port 99.8 % busy), `qps_mtu256_one` (51.32 packets per
  1,000 cycles, 31.24 before), `goodput` (96.33 Gb/s), every `qps_target2` and
  `qps_target3` run with no receive-buffer drop, `qps_drr_1024`, `bitmap_round`,
  `bitmap_round_heavy`, the loss targets, `retx_causes_*`, `ack_mid_goback_*`, the error
  runs and `qps_share_away_single` (port 100.1 % busy, class 1 96.4 %). The one failure
  was `local_prot_tail` (case S4). With its fix 28 of 28 selected runs passed: it and its
  model run, the 14 protection runs, the four region rewrite runs, `qps_target2`,
  `qps_target3`, `qps_mtus_alone`, `goodput`, `qps_share_away_single`, `bitmap_round`,
  `error_storm` and `read_error`.
- Status at the top level, measured before the grant cap, the class wait and the room flag: `qps_mtus_alone` (seed 491) runs the same ten QPs
  between the instances, four 16 KB WRITEs posted each and host read latency 1 to
  1,000 cycles, and measures 200,000 cycles on a's port. Expected: Jain's index
  at least 0.98 over wire bytes, every QP within two quanta (8,460 bytes, twice
  the per-QP quantum of 4,230 that Scheduler gives every QP whatever its class's
  share) of the class average, and the port at least 95 % busy. Seen: Jain's
  index 0.6298 with the port 100.0 % busy. Every QP sends 395 or 396 frames (360
  at MTU 4,096), so each QP at MTU 256 gets 154,050 wire bytes against an average
  of 650,882 and each at MTU 4,096 gets 1,522,800. One QP of MTU 256 alone sends
  31.16 packets per 1,000 cycles, 37.33 Gb/s on the wire (`qps_mtu256_one`), and
  two send 17.4 each (`qps_mtu256_two`), so a QP's own packet loop carries its
  tenth of the line almost four times over. What holds it is the wait behind the
  full transmit queue, and Scheduler says that a QP with small packets can fall
  short there. The test keeps the requirement's deficit round robin, so either
  the design or that sentence of the specification has to change.
- Update: since a class in which every QP is away with its deficit spent also takes its
  part of a refill, `share_small_mtu_slow` gives class 1 50.1 % of the bytes, but the line
  is 82.9 % busy against 85.5 % before, below the 90 % the case asks.

## R1: duplicate-ACK resends move with the arrival order of vdl_rxo (retx_causes_dupack, loss_target_dupack)

- Stimulus: `retx_causes_dupack` (seed 418): six rounds, each of which loses
  packets of QP 5 so that one resend follows duplicate ACKs and one an RTO, in
  duplicate-ACK mode.
- Expected: 7 resends counted for duplicate ACK and 7 for RTO, one of each per
  round, as the model and the earlier design gave.
- Seen: 6 counted for duplicate ACK, 8 for RTO and 6 timeouts (`ERROR [33543] QP 5
  counted 6 for duplicate-ACK, expected 7`). Every WQE completes and the data is
  exact.
- Suspect: the arrival order of each QP's received requests in `vdl_rxo`. The
  test passes on the design before that change and fails from its merge on, with
  no other change between the two.
- Cause: the test, not the design. We ran the seed on the current design and on
  the same design with `vdl_rxo_ingress.v` as it was before the arrival order.
  Rounds 1 to 4 match to within 2 cycles. In round 5 a sends PSNs 268 to 270 at
  cycles 23,154 to 23,223 and the link drops 269. On the old design b's ACK for
  269, which the coalescing time of PSN 268 asked for, reaches a at 23,687 and the
  sequence NAK for 269 at 23,703, so UNA moves to 269, the ACK starts the RTO
  again, and the RTO later resends only 270 (26,458). On the current design b
  sends only the NAK for 269 (23,501, at a 23,703). The timer's ACK request and
  the request of the third packet, which found no pool block, met before the frame
  was built, and the NAK took the ACK's place, as Acknowledgements allows. A NAK
  acknowledges no PSN, so a's UNA stays at 268 until the ACK for 270 reaches a at
  24,647. The RTO of 100 ticks, started by the transmit op of 268, has expired by
  then, and a resends 268, 269 and 270 (last beats 24,701 to 24,806), after the
  NAK's own resend of 269 at 24,100.
- a counted this as Counters says, each resend under its QP's last mark: 6 for
  duplicate ACK (the six NAK resends), 8 for RTO (the five third packets and the
  three PSNs of round 5) and 6 timeouts. The test expected a resend of the dropped
  PSN to count under the NAK and every other under RTO. That holds only while the
  ACK for the first packet leaves on its own, which no rule fixes.
- Status: fixed in the test. `retx_causes` now reads the marks from the wire (a
  sequence NAK, and in duplicate-ACK mode the threshold's duplicate ACK and the
  ACKs of its recovery) and expects a resend under the loss mode's cause only
  for the first resend of a marked PSN before any RTO resend. Every other resend
  counts under RTO, and each run of RTO resends from UNA upwards counts as one
  timeout. It also asks for at least one marked resend and at least as many RTO
  runs as rounds. The log now shows b's ACKs and NAKs and a's first copies.
  `retx_causes_dupack` passes, with 6, 8 and 6 expected and counted, and so do
  the bitmap and timeout runs and the three model runs.
- Second stimulus: `loss_target_dupack` (seed 372), the target 4 script in
  duplicate-ACK mode. Its figure rose from 1.005 to 1.167 resends per dropped
  data packet with the same change, and it has no target.
- Seen: on the current design 245 resends for 210 dropped data packets. On the
  same design with the op queue of `vdl_rxo_ingress.v` put back to the order in
  which slots were resolved, 210 for 209. We ran both with the test's wire trace
  (`--trace=1`: a's requests, the link's drops, b's ACKs and NAKs and what
  reached a). Every resend beyond one per drop belongs to an RTO that followed
  a lost resend. The current design lost four resends (PSNs 5274, 7889, 8516 and
  9853), which account for all 35 extra resends, and the other design one (6330,
  one extra). Seed 373 on the current design loses two resends and gives 1.068.
  No NAK left b in any of these runs, since a pool cap of 2 always covers the
  window.
- Cause of the figure: the test, not the design. The link model drew its
  losses frame by frame, so the nth request frame was dropped whatever it
  carried. Up to cycle 167,000 both runs drop the same 53 first copies, but for
  two that fall on a neighbouring PSN (1099 against 1098, 4187 against 4188). Then the
  duplicate-ACK resend of PSN 5274 left at 167,178 between new PSNs 5297 and
  5298 on the current design, and at 167,198 after 5299 on the other, so the
  54th drop hit the resend on one and PSN 5298 on the other. From there on the
  two runs lose different packets. Before that point b sent about as many
  duplicate ACKs on both designs (22 to 31 for each of the first twelve lost
  PSNs), and a marked UNA on the third, as Loss recovery states.
- A lost resend costs six to twelve more resends in duplicate-ACK mode, which
  is what Loss recovery specifies. During recovery the further duplicate ACKs
  mark nothing, so only the RTO sends the PSN again. The RTO resends every PSN
  the last ACK did not SACK, which takes in the 5 to 12 PSNs still in flight.
  The duplicate ACKs that b sent before the RTO's copy arrived then reach the
  threshold once more and resend UNA a third time (5274 at 169,694, 77 cycles
  after the RTO's copy). At 1 % drop a run makes about 200 resends and so loses
  about two of them, and the figure mostly counts how many it lost.
- Status: fixed in the test. `loss_ratio` now draws a loss for each PSN and
  copy, and an ACK's loss by its cumulative PSN and the count of ACKs that
  carried it, so a change of timing no longer moves a loss to another packet.
  Its line also gives how many drops fell on resends. Seed 372 then gives 1.029
  (213 for 207, one lost resend) on the current design and 1.039 (215 for 207,
  the same lost resend) on the design with the resolved order. The model at
  both ends gives 1.535 (seed 371, three lost resends) against 1.599 before. The
  second recovery after an RTO is listed as a known issue in the README, since
  the specification asks for it.

## I1: a READ waiting for its placement writes holds other QPs' send CQEs (vdl_sq)

- Stimulus: `completion_isolation` (seed 453) and
  `completion_isolation_model_peer` (seed 454, b is the reference model). a's
  QP 5 READs 4 KB at a 1 KB MTU into a sink whose write responses come 30,000
  cycles late, and every later write response on a's port waits behind them.
  QPs 20 and 21 of a send SENDs, WRITEs and WRITEs with immediate to b, and QP
  22 of a receives the same from b.
- Expected: the specification gives no bound on how long a completion may
  wait behind another QP's. We read it as no wait beyond its own: each send
  CQE of QPs 20 and 21 within 2,000 cycles of the ACK that covers its last PSN
  reaching a. The READ itself completes no earlier than its writes, and it
  does (about 30,100 cycles after its last response).
- Seen: the send CQEs of QPs 20 and 21 that fall due while the READ waits
  appear only after the READ's CQE, about 30,000 cycles after their ACKs (QP
  21 WQE 6 30,086 cycles late between the instances, QP 20 WQE 4 30,044 cycles
  late against the model). a did write other QPs' send CQEs while the READ
  waited (6 between the instances, 4 against the model), so CQE writes are not
  stopped by the slow write responses as such. The late ones came about as
  long after they were due as the write responses were slowed.
- Suspect: the send completion stage of vdl_sq, which seems to hand out one
  send completion at a time across QPs and to wait at the READ for its
  placement fence.
- Status of `vdl_sq_cmpl`: it now keeps a READ waiting for its fence in its own
  message slot, so a CQE in the shared queue never waits for another QP's fence
  (`vdl_sq` unit case `cmplq` fails before that change and passes after it). The
  test still failed by about as much as before (QP 20 WQE 10 27,495 cycles late,
  seed 454).
- Cause: the CQ write path in `vdl_host_cq` keeps at most 16 CQE writes waiting
  for their responses, and every write uses AWID 0, which the host answers in
  issue order. Once 16 CQE writes had been issued behind the READ's slowed
  placement writes, the next CQE waited for the oldest of them to be answered,
  and so for the slow responses. The test now records every write of a from AW
  to response. On seed 453 at most 16 CQE writes were open at once, 3 CQEs lost
  up to 29,527 cycles while 16 were open, and outside those cycles the worst
  delay was 65 cycles. The limit of 1,024 open writes in `vdl_dma` was never
  reached (at most 42 writes were open).
- Route: the specification. More write IDs would need completion tracked per ID
  behind every CQE and READ fence, which today are numbered in one write order,
  a larger change to `vdl_dma`, `vdl_host` and `vdl_sq` than this case. Completion
  queues now says that at most 16 CQE writes wait for their responses and that a
  CQE that would be the 17th waits for the oldest of them, which waits for every
  earlier write of the block. Host memory writes says that every write uses AWID
  0, that responses come in issue order and that no write is issued while 1,024
  wait.
- Status: the test checks that rule. A CQE may be late by the cycles in which 16
  CQE writes or 1,024 writes of a waited for their responses, and by no more than
  the allowance beyond them. No more than 16 CQE writes may wait at once, and at
  least one CQE must have been held longer than the allowance, so that the test
  shows the limit. Both runs pass. On seed 454, 5 CQEs were held for up to 27,612
  cycles, and the worst delay outside those cycles was 72 cycles.

## E1: retransmission assertion after a READ sink write error (vdl_sq)

- Stimulus: `read_sink_write_error_462`, the `read_sink_write_error` run
  between the instances on seed 462. a's host port answers SLVERR to one line
  in the middle of QP 5's 12-response READ sink, with three other QP pairs
  carrying SENDs, WRITEs and WRITEs with immediate.
- Expected: a's QP moves to ERROR with AXI_ERROR and flushes its WQEs, and no
  assertion fails.
- Seen: every check of the test passes (the READ and the later WQEs complete
  with FLUSH, the other pairs are exact), but the bound checker of a's
  retransmission unit reports `a_resent_offered` failed at cycle 8,283
  (`vdl_sq_retx_sva.sv` line 77). Seeds 451, 461, 463, 464 and 465 of the same
  run, and seeds 452 and 461 to 465 with the reference model as b, pass.
- Suspect: the retransmission path of vdl_sq when a QP with a retransmission
  marked or prepared enters ERROR through a write error. The checker was not
  read, so what it states is not known here.
- Status: fixed in vdl_sq_retx. The error pulse drops a QP's offered
  retransmission, but a grant already under way still runs its op and reports it
  as resent. The report of an offer that is no longer held is now ignored, and the
  checker allows it for a QP in error (cover `c_resent_dropped`).
  `read_sink_write_error_462` passes.

## J1: more job-full NAKs than READ jobs freed plus 32 (vdl_loss)

- Stimulus: `read_jobs_share` (seed 472). 48 QP pairs each post six 16 KB READs
  at a 1 KB MTU, so b's 32 READ jobs are always short. No loss, no reordering.
- Expected: Receiving says that a job-full NAK waits until a job is freed, that
  up to 32 freed jobs are counted while no QP waits, and that a waiting QP sends
  no other ACK or NAK, so b sends at most the jobs freed plus 32 such NAKs.
- Seen: every READ completes with exact data, and the share is even (Jain's
  index 0.9990, every QP within 7 percent of the mean). b frees 4,136 jobs
  (last READ responses) and sends 8,502 sequence NAKs, of which the test counts
  4,190 as job-full, above the bound of 4,168. The rest are 4,117 NAKs that name
  the PSN after a resent READ request, and 195 that repeat the QP's last NAK.
  b's class counters show 4,210 NOT_READY drops and 8,502 NAKs sent. Between two
  reference models on the same stimulus the test counts 4,068 job-full NAKs
  against 4,129 jobs freed, and 38 repeats.
- Suspect: the job-full NAK queue in vdl_loss, or the refusal path of vdl_rxo. A
  NAK recorded by an ahead READ request of a waiting QP, or a refusal whose NAK
  rides on an ACK, may leave without a freed job. The job-full count is taken
  from the wire, because nothing in a NAK marks it as job-full, so it can be off
  by a few NAKs either way.
- Note: Receiving lets the NAK of a refusal ride on an ACK already queued for the
  QP, and such a NAK waits for no freed job. The bound the test checks does not
  allow for them, so the test's bound may be the fault rather than the design.
- Status: the test now counts what Receiving allows, and the design still sends
  more. It replays each QP's READ requests at b from the wire. A request that b
  answered (its responses echo the request's timestamp) moved EPSN if it was in
  order, and an in-order request that b did not answer was refused. Each ACK or
  NAK echoes the newest request that had arrived when it was built, which gives
  the requests between two replies of a QP. A NAK answers a refusal when one of
  those requests was refused, and it may have ridden on a queued ACK only if
  another request of its QP came before that refusal. Every other NAK of a
  refusal waited for a freed job, so at every point on b's wire those NAKs must
  not outnumber the jobs freed (last responses, counting those of the next 32
  frames, which may still have been in the transmit queue) plus 32.
- Seen on seed 472: 4,220 refusals replayed, the same as b's NOT_READY count. All
  4,215 NAKs that answer a refusal answer it as the first request of their QP
  since its last reply, so none can have ridden on an ACK. They run ahead of the
  jobs freed plus 32 by up to 116, first at cycle 58,762, against 4,133 jobs
  freed in all. Every NAK named EPSN as it was when it was built. Between two
  models (seed 471) the replay gives 4,083 refusals and 4,072 NAKs, the model's
  own counts, 9 NAKs that may ride (1 in the closer count, as in the model) and
  no excess.
- One reading would let more NAKs ride. Acknowledgements speaks of a deadline
  left from packets that an earlier ACK covered, without saying whether it can
  still queue an ACK once a reply was built. If it could, a deadline left from
  the request before a refused one could have carried up to 3,098 of the NAKs,
  and no excess would be shown. We read it as the model does, where the build
  ends the deadline. Nothing on the wire suggests that b keeps one, because none
  of b's 58 ACKs in the run answers no request since the previous reply. The
  specification should say which holds.
- Cause: vdl_loss gave a wake credit for each READ job that vdl_sq freed and
  also for each job reservation that vdl_rxo_op handed back
  (`rxo_loss_job_released`). vdl_rxo_op reserves a job for every READ request
  before its context op, and an ahead request, which is never executed, hands the
  reservation back although no job was freed. The ahead requests behind a refused
  one often reserved the job just freed, so that one job woke two or more waiting
  QPs.
- Status: fixed. Only a freed job earns a wake credit now, and the vdl_loss
  checker asserts it (`a_credit_source`). The vdl_loss unit case `returned_jobs`
  (jobs freed rarely, reservations handed back often) failed before the fix with
  5,123 parked QPs built without a job back and passes now. On seed 472
  `read_jobs_share` passes: 4,087 refusals replayed, the same as b's NOT_READY
  count, and 4,085 NAKs that answer one, none of which can have ridden on an ACK,
  against 4,129 jobs freed, with no NAK ahead of the jobs freed plus 32. Jain's
  index is 0.9991. The question of the coalescing deadline above is still open.

## I2: a QP waiting for page-list reads at b fills the receive buffer for every QP (vdl_rxp, vdl_rxo)

- Stimulus: `rx_isolation` (seed 495). Eight QP pairs (a 10 to 17, b 110 to
  117) in class 0, each paced at a twentieth of the line, write 1 KB messages
  into contiguous regions of b, first alone for 100,000 cycles and then beside a
  slow QP (a 40, b 140) in class 1. The slow QP sends 4 KB WRITEs at MTU 1 KB into
  a region of b with 4 KB pages, each WRITE in its own page-list line, and b's
  host read latency is 1,000 cycles, so every page waits for a page-list read.
  No loss on the link.
- Expected: Receiving lets requests of different QPs pass each other and gives
  the example of a WRITE of another QP whose page is cached going on while one
  QP waits for a page-list read, and Host memory reads says a slow page-list line
  holds up only the packets that need it. So the eight are never dropped at b
  and their goodput stays within 2 % of their goodput alone.
- Seen: b drops 37 frames of the eight with BUFFER_FULL (class 0 counter), and
  their goodput falls from 35.34 to 31.60 Gb/s (-10.57 %), QP 17's by 16.11 %.
  The slow QP has up to 64 PSNs outstanding (16 messages of 4 packets), b holds up
  to 56 of its packets at once, taken and not yet written, and drops 59 of them
  with BUFFER_FULL. Every WQE completes and every byte is exact.
- Suspect: nothing bounds what one waiting QP holds of the receive buffer and of
  the places where requests wait for their translation.
- Status: fixed. Receiving now bounds what a waiting QP holds (8 of the 16
  places where requests are checked, and with its held requests 128 of the 256
  buffer slots) and drops its further packets with BUFFER_FULL. With that
  design `rx_isolation` passes: no drop of the eight, goodput 35.34 Gb/s alone
  and 35.29 Gb/s beside the slow QP (-0.16 %, worst QP -0.31 %). b holds up to 33
  packets of the slow QP at once, taken and not yet written (8 waiting and 24
  held make 32), and drops 275 of them, which a resends.

## M1: in timeout mode an RTO resends only the PSNs that the SACK bitmap leaves out (vdl_loss or vdl_sq)

- Stimulus: `retry_live_acks_timeout` (seed 526). QP 5 of a in timeout mode,
  retry limit 4, RTO_INIT 100 ticks of 16 cycles, sends two 4 KB WRITEs at MTU
  1 KB to QP 9 of b, PSNs 256 to 263. The link drops every copy of PSN 256, so b
  places 257 to 263 as ahead packets and SACKs them, and the first copy of PSN
  257 is replayed into b every 1,000 cycles, each drawing an ACK for 256.
- Expected: Loss recovery says that in timeout mode only the RTO resends, every
  PSN from UNA to the last one sent, and that the RTO resends every other
  unacknowledged PSN not covered by the SACK bitmap "(all of them in timeout
  mode)". So each of the four expiries that resend sends PSNs 256 to 263, and a
  counts 32 retransmissions by RTO. The reference model does exactly that
  (`retry_live_acks_timeout_model`: 28 resends of 257 to 263 and 32 counted).
- Seen: each expiry resends PSN 256 alone. PSNs 257 to 263 leave a once, and a
  counts 4 retransmissions by RTO. The retry limit holds: QP 5 reaches ERROR
  with RETRY_EXCEEDED 49,727 cycles after the first send of 256, against a
  schedule of 49,600, and every WQE completes once.
- Suspect: the RTO marking applies the SACK bitmap in every loss mode (vdl_loss),
  or the retransmission cursor skips SACKed PSNs whatever the mode (vdl_sq).
  Nothing is lost in this case, since b holds the SACKed packets. It matters
  for the recovery figures, because `loss_target_timeout` and the timeout runs
  measure a policy that is not the one specified.
- Cause: the check of a prepared retransmission against the context (`vdl_ctx`)
  drops a PSN other than UNA that carries a SACK bit, in every mode, and each
  ACK for 256 SACKed 257 to 263 again. The RTO marked every PSN as specified, and
  the check then dropped all but 256.
- Fixed in `vdl_ctx`: in timeout mode the requester ignores the SACK bitmap of
  every ACK, so its SACK bits hold only what cumulative ACKs and READ responses
  acknowledged, and neither the check nor an ACK drops or unmarks a resend for a
  SACK bit. Loss recovery now says so. `retry_live_acks_timeout` passes, and
  `loss_target_timeout` went from 3.83 to 12.48 resends per dropped packet, since
  every RTO now resends all PSNs from UNA on. The message model already ignored
  SACK bits in timeout mode.

## M2: whether the timeout counter counts the expiry past the retry limit (specification)

- Stimulus: the three `retry_live_acks` runs, each with a retry limit of n.
- Expected: Counters lists event 6 as timeouts and does not say whether the
  expiry that moves a QP to ERROR with RETRY_EXCEEDED is one.
- Seen: the instances count n + 1 timeouts (3, 4 and 5 for limits 2, 3 and 4),
  the reference model n, one per expiry that resends. The tests print both and
  bind neither.
- Suspect: the specification. One sentence in Counters decides it, and then
  the model or the RTL changes.
- Decided in the specification: Counters now says that every RTO expiry with
  PSNs outstanding is a timeout, the one past the retry limit included, as the
  instances count. The reference model counts the same, and `retry_live_acks_*`
  check n + 1.

## M3: where the CQ moderation time starts (specification)

- Stimulus: `cq_interrupts` (seed 543), one CQE on CQ 3 with a moderation count
  of 64 and a time of 20 ticks of 16 cycles.
- Expected: Completion queues says the interrupt rises when the moderation time
  "has passed since the first of them", without saying whether the time starts
  at the CQE's write or its write response, or whether it counts tick
  boundaries as the RTO, RNR and ACK timers do.
- Seen: the instance raises `irq_cq[3]` 310 cycles after the CQE's write
  response, under the 320 cycles of 20 ticks, so it starts the time before the
  response. The test takes the write request as the earliest start and passes.
- Suspect: the specification. A sentence on the start and on tick boundaries
  lets the test bind the rise to within a tick.
- Decided in the specification: Completion queues now says that the time
  starts when the first CQE's write has completed and goes down at every tick
  after that, so the interrupt rises more than time - 1 and at most time tick
  periods after that write response, plus 4 cycles, which is what the instance
  does. `cq_interrupts` checks that window from the write response.

## S2: a class whose only QP sends single-packet WRITEs leaves the line idle in the unit bench (vdl_sched, vdl_sq or the unit bench)

- Stimulus: `vdl_sq` unit case `share_away_single` (vdl_sq with the real
  `vdl_sched`). Class 0 (minimum, share 128) has one QP that keeps its SQ of 16
  WQEs full of 256-byte WRITEs at MTU 256, one packet each. Class 1 (minimum,
  share 128) has four QPs with 1 MB WRITEs at MTU 4,096. Payload reads take
  exactly 500 cycles, and 200,000 cycles are measured after 20,000 of warm-up.
- Expected: a slot the chosen QP cannot use goes to the next eligible QP, and
  Scheduler says that a QP that cannot use its turn never costs the others a
  slot. The class 0 QP goes through grant, op and the preparation of its next
  message for every packet, so it carries at most about a third of the line, and
  the four class 1 QPs, eligible at nearly every decision, take the rest. The
  test asks for the line at least 95 % busy and class 1 at least 60 % of the
  bytes (design review RD-5).
- Seen: the line is 74.5 % busy. Class 1 gets 92.2 % of the bytes (Jain 1.0000,
  264 or 265 packets per QP), so the class 0 QP gets 7.8 %, and the scheduler
  makes 2,230 grants in 220,000 cycles, about one per 98 cycles. The same case
  with payload reads of 20 to 200 cycles, and with 64 KB WRITEs in class 1,
  gives 74.4 % each, so neither the host latency nor the message length sets
  it. The older case `share_small_mtu` (eight 16 KB QPs in class 1, reads of 20
  to 200 cycles) shows the same line figure, 74.5 %, beside its share shortfall
  (case S1).
- The top-level test `qps_share_away_single` of the same classes runs between
  the instances at a host latency of 500 and gets a's port 99.9 % busy, with
  class 1 at 93.7 % and the class 0 QP at 6.3 %. The cause of the difference is
  not known. The unit bench models the frame builder, the DMA engine and the
  translations, so the shortfall may come from those models rather than from
  the design.
- Suspect: the class wait of `vdl_sched`, in which a class with deficit left
  whose QP is away waits up to 63 decisions while 8 or more descriptors are
  queued or claimed. In the window the class 0 QP sends about 970 packets and
  class 1 about 1,060, so the two classes get about as many grants, one per 98
  cycles overall, which such a wait would explain. This is not confirmed, as no
  RTL was read.
- Update: with rows prepared ahead and grants admitted by bytes (case S1, third
  attempt) a class whose QP is away made the classes that had spent their deficit
  wait for it, and the line fell to 62.0 % busy. The class 0 QP is now flagged at the
  op result of each message's last packet and is not waited for until its next packet
  is prepared, and the line is 86.2 % busy, class 1 96.4 % of the bytes (Jain 1.0000),
  1,974 grants (`bash dv/unit/sq/run.sh share_away_single`). Not waiting for it while it
  is granted either left 86.2 %, and neither a backlog of 16 KB or 24 KB queued on top
  of the eight descriptors changed it, so the class wait is no longer what holds the
  line. What does has not been found.
- Update: since class refills come in powers of two of the quanta and a class deficit
  saturates at 524,287 bytes instead of wrapping, the line is 83.7 % busy and class 1
  has 95.6 % of the bytes, 2,025 grants. With the wrap put back in a copy of the design
  the line was 88.4 % busy. The class of the single-packet QP takes refills while it sends
  little, so its deficit used to wrap to a large negative value, which probably made it
  hold the others less often. This is not confirmed with a trace.
- Status: open.

## A1: a SEND longer than its receive buffer completes its RECV with FLUSH, not LOCAL_LENGTH

- Stimulus: `send_too_long` (seed 612). QP 5 at a talks to QP 9 at b at a 1 KB
  MTU, with RTO_INIT 100 ticks of 16 cycles and a retry limit of 1. b posts one
  receive WQE (index 0) with a 3,000-byte buffer, and a posts one SEND of 5,000
  bytes (SQ index 0) on it. A second QP pair (6 and 10) carries eight messages
  each way.
- Expected: Work requests says that a SEND longer than its receive buffer
  completes with status LOCAL_LENGTH and moves the QP to ERROR. So b's receive
  CQE for index 0 carries LOCAL_LENGTH (9), b's QP 9 is in ERROR with cause
  LOCAL_LENGTH, and no byte lands past the buffer. The reference model does
  exactly that (`send_too_long_model`).
- Seen: b's receive CQE for index 0, polled at cycle 6,496, carries status
  FLUSH (1). b's QP 9 is in ERROR with cause LOCAL_LENGTH, nothing lands past
  the buffer, and the other pair completes exactly in RTS. a's SEND completes
  with FLUSH, and a's QP 5 ends in ERROR with cause REMOTE_INVALID (`QUERY_QP`
  RES0 0x154), where the model's requester ends with RETRY_EXCEEDED. The
  specification does not say what the requester sees in this case, so the test
  does not check it.
- Suspect: not named. The case was written from the ports and the
  specification, without reading the RTL.
- Cause: vdl_rxo_ingress marks the packet that runs past the buffer (offset
  2,048, the third) as a failed check with an invalid request NAK and cause
  LOCAL_LENGTH, and vdl_ctx moves the QP to ERROR with that cause. But the op
  frees the SEND's completion record like any failed packet, so nothing keeps
  which receive WQE overflowed, and the flush walk of vdl_rxo_cmpl writes
  FLUSH for every receive WQE from the consumer index on, the overflowed one
  included. The requester ends with REMOTE_INVALID because of that NAK, while
  the model's responder accepted the packet without placing it, so its
  requester ran out of retries against a QP in ERROR.
- Fix: the specification now says what both ends see (Work requests). The
  overflowing packet is handled as a failed request, with an invalid request
  NAK for its PSN, the RECV of that SEND completes with LOCAL_LENGTH and byte
  length 0 in its place in the flush, the other receive WQEs with FLUSH, and
  the requester moves to ERROR with REMOTE_INVALID and flushes the SEND.
  vdl_rxo_op notes per slot that an op failed for length, and when the context
  answers that this op moved the QP to ERROR it passes the QP and the slot's
  MSN (kept per slot in vdl_rxo_ingress) to vdl_rxo_cmpl. vdl_rxo_cmpl keeps
  the MSN per QP in a 1,024-entry RAM with a flag, and its flush walk gives
  LOCAL_LENGTH to the receive WQE whose count matches, then drops the flag. A
  waiting CQE turns to FLUSH on a transfer error only from OK, so a
  LOCAL_LENGTH CQE keeps its status. The model now NAKs the packet the same
  way. The bound checker of vdl_rxo has `a_length_cqe`: a LOCAL_LENGTH CQE is
  a RECV of a QP that moved to ERROR with cause LOCAL_LENGTH, once per move
  (cover `c_length_cqe`). `send_too_long` also checks the requester now: a's
  SEND completes with FLUSH and a's QP ends in ERROR with REMOTE_INVALID.
- Status: fixed. `send_too_long` and `send_too_long_model` pass, and the
  receive CQE carries LOCAL_LENGTH, opcode RECV, WQE 0 and length 0.

## A2: WQEs complete OK after an earlier WQE of their QP flushed (error_storm_loss)

- Stimulus: `error_storm_loss` (seed 822). Two bystander QP pairs carry traffic
  both ways, and six victim pairs from a to b (QPs 20 to 25 at a, 40 to 45 at b)
  each get a random mix of SEND, WRITE, WRITE with immediate and READ of up to
  8,000 bytes, one WQE every 16 to 200 cycles, 32 per QP, at a 1 KB MTU. Host
  read latency is 1 to 1,000 cycles, the link drops 1 % and reorders 3 % of the
  frames in each direction, and the tick is 16 cycles with RTO_INIT 100 ticks
  and RTO_MAX 400 ticks (the run gives the same CQEs at the default RTO_MAX).
  At cycle 11,522 the host port of a starts to answer SLVERR to every read of
  64 bytes at 0x100299180, which lie in the payload of QP 21's WQE 12 (a SEND of
  6 bytes). The other victims are sent to ERROR by other causes at about the
  same time. `--trace_qpn=21` added to the line prints every CQE of QP 21 at a
  and of its peer, QP 41, at b.
- Expected: QP 21 moves to ERROR with cause AXI_ERROR, and every WQE that has
  not completed then completes with FLUSH, in post order (Queue pair state
  machine). A send WQE after a READ cannot complete before it, because UNA never
  passes a READ PSN whose response has not arrived and send completions come in
  post order (Completion queues, Sending). So once WQE 7 has flushed, WQEs 8 and
  later must flush too. The reference model flushes every WQE it has not
  completed when its QP enters ERROR.
- Seen (CQEs as polled every 16 cycles): WQEs 0 to 6 of QP 21 complete OK by
  cycle 15,200. WQE 7, a READ of 1,162 bytes, completes with FLUSH at cycle
  15,456, and `QUERY_QP` shows QP 21 in ERROR at cycle 15,907. WQEs 8, 9 and 10,
  WRITEs with immediate of 45, 1,264 and 387 bytes, then complete with status OK
  at cycles 17,776 to 17,792, and WQEs 11 to 31 with FLUSH. Opcode and length of
  every CQE are right. At b, QP 41 completed the three RECV_IMM of those WRITEs
  with OK at cycles 14,160 to 14,992, and the SEND of WQE 11 with OK at cycle
  15,872, and the bytes at b are right. QP 21 ends in ERROR with cause AXI_ERROR
  and drains. The capture is `build/tests/error_storm_loss.pcap`.
- Frames of the pair (`--trace_qpn=21`, cycles at which the link hands them to
  a): WQE 7 is the READ request at PSNs 271 and 272, and both of its responses
  reach a, at 15,084 and 15,400. WQEs 8 to 10 are PSNs 273 to 276, and ACKs with
  cumulative PSN 276 and 277 reach a at 15,417 and 15,425. WQE 12 is PSN 278,
  whose frame leaves a at 15,587 and never reaches b. So the ACK that covers
  WQEs 8 to 10 arrived within a few tens of cycles of QP 21's move to ERROR,
  and from the ports we cannot tell which came first.
- Open point of the specification: if the move came first, the ACK must be
  ignored (ACKs are processed only in RTS) and OK is wrong on any reading. If
  the ACK came first, WQEs 8 to 10 had met the completion rule but were still
  waiting behind the READ's placement writes, and the specification does not
  say whether such a WQE is "outstanding" and flushes. The reference model and
  the scoreboard flush it. Either way the data of WQEs 8 to 10 reached b and
  was acknowledged, so no data is lost or corrupted.
- No other seed has shown it. The same settings passed on seeds 821, 831 to 833,
  835, 836 and 851 to 858, and without loss on the link on 605 and 801 to 804.
  The seeds run outside the suite are listed in the test plan.
- Suspect: not named. The case was written from the ports and the
  specification, without reading the RTL.
- Cause: the ACK came first. vdl_ctx applies an ACK only to a QP in RTS, so if
  the move had come first UNA would not have passed WQEs 8 to 10, and they
  would have flushed. They waited behind READ 7 in post order. In vdl_sq_cmpl
  a WQE of a QP in ERROR completes once its flush limit is armed, with status
  OK whenever its PSNs were acknowledged (`done_ok`), so WQEs 8 to 10 were
  written with OK when the flush reached them. WQE 7 showed FLUSH only because
  the output of the send completion queue turned a READ CQE to FLUSH once the
  QP's transfer error was taken, and that rule held for READs only. So a READ
  CQE queued with OK could also turn to FLUSH while a WRITE queued behind it
  kept OK.
- Fix: the specification now says that a send WQE stays outstanding until its
  CQE has reached the CQ write path, so an acknowledged WQE still waiting when
  its QP enters ERROR completes with FLUSH (Queue pair state machine,
  Completion queues). vdl_sq_cmpl gives OK only to a WQE whose QP is not in
  ERROR when its completion is decided, and a CQE still in its queue leaves
  with FLUSH once the QP's transfer error is taken or its move to ERROR has
  reached `error_vec`, whatever its opcode. The flush walk of vdl_sq is
  unchanged. The bound checker of vdl_sq_cmpl has `a_no_ok_after_flush`: no
  OK CQE of a QP leaves after a FLUSH CQE of it until the QP is reset or its
  SQ set up again. `a_cqe_status_held` and `a_error_flush` now allow and
  require the turn to FLUSH for every opcode.
- Status: fixed. `error_storm_loss` (seed 822) passes, with WQEs 8 to 31 of
  QP 21 completing with FLUSH.

## W1: bitmap marking stops once the timestamps wrap past an old round time (vdl_ctx)

- Stimulus: `bitmap_quiet_wrap` of `dv/unit/ctx/run.sh` (seed 9), a scripted case
  that drives the context's timestamp input directly. QP 5 in bitmap mode sends
  four PSNs, loses two, resends them and is acknowledged. The timestamp then
  steps ahead by 2^31 + 5,000 cycles, and the QP sends four more PSNs and loses
  two again. Two more phases repeat this after a resend that an ACK of older
  packets made needless, and for the same QP set up again 2^31 + 3,000 cycles
  after reset.
- Expected: Loss recovery says that a round ends with the first ACK that echoes
  a packet sent at or after its last retransmission. Each new pair of holes
  must be marked by the ACK that SACKs past them, not left to the RTO.
- Seen: 3 of 103 checks failed. The ACK after the quiet time, the first ACK of
  the next phase and the ACK of the QP set up late marked nothing, because each
  echo timestamp lay more than 2^31 cycles after the round time and so compared
  as older.
- Cause: the round time was compared with the echo of every ACK and was never
  cleared, except to 0 by the init sweep or a reset of the QP. After a quiet
  time of more than 2^31 cycles (5.6 s) every echo looks older than it until an
  RTO resend stamps it again. A QP set up between 2^31 and 2^32 cycles after
  reset had the same fault from its first loss.
- Fixed in `vdl_ctx`: a retransmission in bitmap mode also sets a round-open
  flag, kept in the recovery bit of the context entry, which only duplicate-ACK
  mode uses. The flag is cleared by an ACK that closes the round, by an ACK or
  READ response that leaves nothing outstanding, at an RTO and when the LOSS
  group is written, and the echo is compared only while it is set. The bound
  checker asserts that no round is open with nothing outstanding
  (`a_round_open_outstanding`). The reference model kept the same round time and
  was changed the same way. All 104 checks now pass.
- Status: fixed.

## D1: a late copy of a READ response is placed over a reused sink (vdl_rxo)

- Stimulus: `read_late_copy_after` (seed 382) and `read_late_copy_resend` (seed
  384). a READs 4,000 bytes from b in four responses. The link keeps a copy of
  responses 0 and 3, or holds b's whole first answer until a's RTO has resent the
  request and b has answered again. Once the READ's CQE is in, software writes a
  new pattern into the sink, and then the copies are let in.
- Expected: Receiving says that a READ response takes effect only if its PSN is
  a READ PSN still awaiting its response, and the reference model drops any other
  as DUPLICATE without placing it. The sink keeps the new pattern, a counts one
  DUPLICATE drop per copy and the QP stays in RTS, as in the model
  (`read_late_copy_after_model`, `read_late_copy_resend_model`). Receiving now
  also says plainly that a response whose PSN does not lie from UNA up to the
  last PSN sent is never placed.
- Seen: every copy was placed. 33 and 67 beats were written into the rewritten
  sink, so 1,941 and 3,989 of its bytes held the old READ data at the end, and no
  DUPLICATE drop was counted. The QPs stayed in RTS and the later messages were
  exact. In `read_late_copy_open` (seed 386) a copy of response 0 that came in
  behind UNA while the READ waited for its lost response 2 was also placed again
  (17 beats, the same bytes), and no drop was counted.
- Cause: `vdl_rxo_place` used its window check only to choose between an error
  and a DUPLICATE drop for a response whose sink check failed. A response whose
  sink check passed was placed whatever its PSN.
- Status: fixed. A READ response is placed and reported only while its PSN lies
  in the window copy, read again in every cycle of the item, and is otherwise
  dropped and counted as DUPLICATE. The three cases now pass with no beat written
  into the rewritten sink and 2 and 4 DUPLICATE drops. In the open case the copy
  of response 0 is dropped and the copy of response 3, not yet below UNA, is
  placed again with the same bytes, which Receiving allows.
- Residual race: a second copy can enter placement right behind the first, before
  the context has run the first copy's report and the update has moved UNA in
  the window copy. Such a copy was judged awaited and raised its buffer read and
  writes. If the report completed the READ and the write port held the copy's
  write request until the CQE write had been taken, the copy landed after the CQE.
  It was found by reading the RTL. The `vdl_rxo` unit case `read_copies` (seed
  30) feeds two copies of each of 80 READ responses on two QPs, back to back or
  1 to 10 cycles apart, and returns each report's result, with UNA moved past the
  response, 1 to 16 cycles after the report. On the design before the fix the
  second copies raised writes (6 unexpected writes and 4 unexpected reports
  before the bench lost track). The top-level `read_late_copy_behind` (seed 388)
  delivers a copy of each of the 16 responses of a READ at MTU 256 right behind
  it. On the design before the fix the READ never completed within 400,000
  cycles, no copy was counted as a DUPLICATE drop, 2,457 bytes of the sink were
  wrong and the QP queries read state 0 at the end. We have not traced that hang.
  No test forces the write port to hold a copy's write until the CQE.
- Fix of the race: `vdl_rxo_place` keeps the QPs of its reports that the context
  has not yet answered (`ctx_loss_rsp_*` with op ACK_RDRESP), and a READ response
  of such a QP raises nothing until the result is back and a window read after it
  has been checked. `read_copies` now passes with every second copy dropped (80
  DUPLICATE drops) and no second write, and `read_late_copy_behind` passes with
  16 DUPLICATE drops and an exact sink, as in the model
  (`read_late_copy_behind_model`). The bound checker asserts that no read or
  write of a response is raised while its QP has a report open
  (`a_rdresp_write_reported`, `a_rdresp_read_reported`).

## B1: the host port did not reach 64 reads outstanding (axi_reads_64)

- Stimulus: `axi_reads_64` (seed 711). 128 QP pairs in four minimum classes,
  a to b with WRITEs and WRITEs with immediate in classes 0 and 2, SENDs in
  classes 1 and 3 and 32 of the QPs doing READs, and b to a with WRITEs on
  every QP. Sizes 64 to 6,000 bytes at MTU 1,024, host read latency 900 to
  1,000 cycles at both ends, 5,000 cycles of warm-up and 20,000 measured, then
  the drain.
- Expected: the requirements give the host port 64 reads outstanding, and the
  specification splits 64 ARIDs among send WQE fetches (24), transmit payload
  (28), receive WQE fetches (4) and page-list lines (8). The test asks that
  one side have 64 ARIDs open at once, counted at the host model from each AR
  handshake to the last R beat of that ARID.
- Seen: at most 60 ARIDs open at once at a, first at cycle 26,858, and 57 at b,
  first at cycle 50,712. The read checker of each instance prints peaks of
  24, 28, 0 and 8 ARIDs by kind at a and 24, 28, 4 and 8 at b, so every kind
  reached its own limit at some time, but not all at once. a receives no SENDs
  in this load, so its receive WQE fetches stay at 0 and 60 is its ceiling.
  Every WQE completed and memory matched.
- Status: closed. On the present RTL `axi_reads_64` passes with 64 ARIDs open
  at once at b (first at cycle 45,723) and 60 at a, so it is off the known-issue
  list. The heavier load is now the test `axi_reads_64_heavy` (case B2).

## B2: with no link loss, QPs of b run into their retry limit because a never takes their first SEND (vdl_rxo or vdl_dma)

- Stimulus: `axi_reads_64_heavy` (seed 712). 256 QP pairs in four minimum
  classes. From a to b the traffic of `axi_reads_64` (WRITEs and WRITEs with
  immediate in classes 0 and 2, SENDs in classes 1 and 3, 64 QPs doing READs),
  and from b to a SENDs on every QP. Sizes 64 to 6,000 bytes at MTU 1,024, host
  read latency 900 to 1,000 cycles at both ends, RTO_INIT 100 and RTO_MIN 20
  ticks of 16 cycles, retry limit 7, no link fault. Each QP keeps four WQEs
  posted until 20,000 cycles after the warm-up, and the drain may take 600,000
  cycles.
- Expected: with nothing lost on the link every WQE completes with OK and every
  QP stays in RTS. Receiving allows BUFFER_FULL drops under load, and each one is
  recovered as a loss, so it may cost time but never a QP.
- Seen: b's QP 845 completes its four WQEs (all four SENDs of its stream) with
  FLUSH at cycle 499,039, and QP 983 at 500,927. Nothing moves after that, and
  the hang check stops the run at cycle 626,769 with the eight receive WQEs of
  the peers at a (QPs 178 and 40) open. b counted 1,064 BUFFER_FULL drops over
  the run. The 3,605 destination bytes at a that differ all lie in the buffers of
  those eight SENDs, where only some packets that arrived ahead were placed.
  Every other WQE completed and its data matched. The two QPs are in the same
  places in every run of the line.
- Trace: a run of the same line with two counter slots selected at setup moved
  the timing, and there QP 973 of b failed instead, at cycle 498,367. `ERR_QP` of
  b showed QP 973 with RETRY_EXCEEDED, and QUERY_QP showed its UNA at PSN 762 and
  a's QP 50 with EPSN 762, both otherwise in RTS. PSN 762 is b's first SEND on
  that QP (SEND ONLY, MSN 0, 112 bytes). It reached a's receive port at cycles
  91,643, 100,534, 110,225, 121,064, 143,140, 194,117 and 295,701, and its later
  PSNs 763 to 766 three times each. a counted 18 BUFFER_FULL drops for QP 50 and
  sent it only two ACKs after the SEND arrived (cycles 205,225 and 300,797), both
  with cumulative PSN 762. a read the RQ ring line of QP 50 that holds WQE 0 only
  at cycle 202,637, 111,000 cycles after the SEND first arrived, and the read
  returned at 203,614. Even after that the copy at 295,701 did not move EPSN. b
  counted 8 timeouts and 15 RTO resends for QP 973, so its backoff ran out at
  the eighth timeout. At a, receive WQE reads waited 252,615 cycles in all for one
  of their four ARIDs (the read checker's figure).
- Cause, first part: `vdl_rxo_rwqe` chose the parked SEND that issues the next
  receive WQE read, and the finished one that leaves, by lowest entry number,
  and a new SEND takes the lowest free entry. With the four read IDs of the
  client busy, the low entries were refilled and read again while a high entry
  waited until the load stopped. A trace of the same line (a copy of the RTL with
  prints, built outside the suite) showed entries 12 to 15 at a waiting 55,000 to
  135,000 cycles, each keeping its packet slot and its completion record
  (QP 244's first SEND held entry 14 from cycle 85,700 to 220,810).
- Why the resend did not move EPSN: it never reached the WQE lookup. In the traced
  run the first SEND of a's QP 178 (PSN 1402, SEND ONLY) was dropped at cycles
  151,395, 199,226 and 296,526 for want of a completion record, although it was
  its QP's oldest message, because all 32 records were held. The WQE line read
  after those drops was for a later message of the QP (WQE 2 at cycle 200,801).
  No stale parked entry and no cache entry left unfilled or unfreed was seen.
- Repair of the first part: both picks take turns round robin (`vdl_rr_arb`), so
  a parked SEND waits behind at most 15 others for its read and to leave, which
  the `vdl_rxo_rwqe` checker asserts. The `vdl_rxo` unit case `rwqe_read_turns`
  (16 entries parked, 1,000-cycle reads, four read IDs) failed on the old logic
  with a SEND waiting 100,190 cycles, and passes now. In the traced run of
  `axi_reads_64_heavy` the longest wait of a parked SEND is now 4,726 cycles.
- Seen after the repair: the test still fails, in the same way on another QP. b's
  QP 921 completes its four SENDs with FLUSH at cycle 489,263, the hang check
  stops the run at 617,873 with the four receive WQEs of a's QP 102 open, and 566
  destination bytes at a differ. The first SEND of QP 102 (PSN 1022, SEND ONLY)
  was dropped in `vdl_rxp` for want of buffer chunks at cycles 82,290, 89,434,
  95,222 and 132,320, and as its QP's oldest message for want of a completion
  record at 192,244 and 286,563. All 32 records at a were held from about
  cycle 140,000 to 210,000, nearly all by messages whose last packet had arrived
  and whose earlier packets were still missing. Over the run a dropped 2,927
  frames in `vdl_rxp` for want of chunks, refused a record 801 times (161 times
  to an oldest message) and dropped 581 packets in the hold stage. It made 1,347
  receive WQE reads for 781 distinct WQEs, since a resent packet usually finds its
  WQE gone from the 8-entry cache. With four read IDs and reads of about 1,000
  cycles, a takes in about four missing SENDs per 1,000 cycles, well below what b
  sends, so drops at a are expected. The specification gives no bound on how
  often one QP's packet may be refused a chunk or a record under such load, and
  the retry limit of 7 ends the QP. A copy with a 32-entry cache, not kept,
  passed this seed with 1,278 reads and 168 refusals to oldest messages, so the
  same refusals remain and the pass shows no repair.
- Status: first part fixed. With the later repair of case G1 (which changes the
  timing of received SENDs' translations) the test passes: no WQE is flushed,
  every QP stays in RTS, b counts 1,012 receive-buffer drops and the run ends at
  cycle 464,483. Its row is removed from `dv/tests/known_issues.txt`. The
  weakness seen after the first repair remains by reasoning: the specification
  and the design give a QP that is refused a record or a chunk under load no
  bound on its wait, so one seed's pass shows no bound. A claim on the next
  free record for a refused oldest message, in the way refused READ requests
  queue for jobs, or more receive WQE read throughput would give one. Listed in
  README Known issues.
- Smaller tests: `rwqe_wait_32` (seed 901). 32 QP pairs carry single-packet
  SENDs of 64 to 1,024 bytes from a to b, eight per QP with one open at a time,
  while eight READ streams from a and eight WRITE streams from b keep b's host
  read port busy. Host read latency is 900 to 1,000 cycles at both ends and the
  link loses nothing. `rwqe_wait_high_qpns`, `rwqe_wait_burst` and
  `rwqe_wait_rq_ahead` (seeds 905, 907 and 909) move the QPs to QPNs 928 to
  1,023, start 24 of the 32 QPs 1,500 cycles late, or post every receive WQE at
  setup.
- Expected: every RECV completes within 14,000 cycles of its SEND's first
  arrival at b (the bound of `rwqe_wait` in the verification plan, ten rounds of
  the host latency plus 200 cycles, and 2,000 cycles more), every WQE with OK,
  and every QP stays in RTS.
- Seen: in each of the four runs 8 or 9 SENDs complete late, and the worst
  waits about 50,000 cycles. Those SENDs are resent once by their RTO, and b
  counts 2 or 3 BUFFER_FULL drops in their class, which Receiving allows for a
  copy that meets its first copy still waiting. Every WQE still completes with
  OK, memory is exact and every QP stays in RTS. At b the receive WQE reads
  waited 52,385 cycles in all for one of their four ARIDs in `rwqe_wait_32`.
  `rwqe_wait_8` (8 QPs, bound 6,800) and `rwqe_wait_rq_late` (bound 16,936)
  pass.

  | Test (seed) | Late SENDs | Worst wait | Worst wait, round-robin reads |
  |---|---|---|---|
  | `rwqe_wait_32` (901) | 9 | 51,116 (QPN 217, SEND 0) | 7,577 |
  | `rwqe_wait_high_qpns` (905) | 8 | 49,962 (QPN 944, SEND 0) | 5,797 |
  | `rwqe_wait_burst` (907) | 9 | 50,784 (QPN 216, SEND 0) | 5,787 |
  | `rwqe_wait_rq_ahead` (909) | 8 | 50,581 (QPN 215, SEND 0) | 6,725 |
  | `rwqe_wait_8` (903) | 0 | 3,025 | 3,025 |
  | `rwqe_wait_rq_late` (911) | 0 | 10,581 | 7,513 |

- Status of the smaller tests: fixed by the round-robin picks above. The last
  column of the table is from that design, where all six pass, and their rows
  are no longer listed.

## S3: a burst of one QP's packets at b fills the shared places of waiting QPs, and another waiting QP's packet is dropped (vdl_rxo, vdl_sched)

- Stimulus: `qps_target2` (seed 301) with the second attempt of case S1 applied to
  the current design, before its third attempt. A trace of the hold stage of
  `vdl_rxo` at b (a copy of the RTL with a print at each drop, built outside the
  suite) and the run's pcap.
- Expected: no frame of a protected class dropped for want of a receive buffer.
- Seen: b dropped two frames with BUFFER_FULL from the hold stage, not from
  `vdl_rxp`, whose chunks never ran out. At cycle 47,376 all 12 shared places for
  waiting QPs were taken, every one by a packet in a long wait (a page-list read):
  four of QP 1019, two each of 1018 and 1015, and one each of 1003, 1002, 1010 and
  1011. QP 1018 owned the hold queue with one packet. The next packet of QP 1003,
  which had one packet waiting, was over its share because the shared places were
  full, the hold queue belonged to another QP, and its wait was long, so it was
  dropped. The pcap shows why QP 1019 had four: after more than 6,600 cycles without a packet it
  sent four within 392 cycles (cycles 46,616 to 47,008), as did QP 1015 (four within
  604), while 93 % of the gaps between two packets of one QP in the run are over
  5,000 cycles. A QP that missed its turns catches up on up to four quanta of 4,230
  bytes, four 1 KB packets, and when few QPs of a class are ready it gets them in a
  row. The trace run printed no translation figures. In the run of the design in the
  tree b translated 94.0 % of the packets from its cache.
- Status: with the design in the tree `qps_target2` and `qps_target3` drop nothing
  at b, so the case was not seen again, but the bound is unchanged. Either the hold
  stage would have to hold more than one QP, or the scheduler would have to spread a
  QP's catch-up over the round.

## S4: a failed translation of the row prepared ahead moves the QP to ERROR before the head leaves (vdl_sq)

- Stimulus: `local_prot_tail` (seed 524), a WRITE whose packets from offset 2,048
  on fall outside the local region, with the third attempt of case S1 before this
  fix (review row RD-10).
- Expected: the packets at offsets 0 and 1,024 leave, and then the QP moves to
  ERROR (Local protection failure).
- Seen: a sent only the packet at offset 0, and 1,021 bytes of b's memory differed.
  `vdl_sq_prep` reported the failed translation of the row ahead (offset 2,048) to
  the context at once, while the packet at 1,024 still waited, so the QP entered
  ERROR and that packet was flushed.
- Fix: a failed translation of a packet asked for ahead is not reported. It goes
  back to the state loop as past the end, so the packet is translated again once it
  is the head, and that failure is reported after the packets before it have left.

## S5: a stale resend is prepared again from the WQE of another message (vdl_sq)

- Stimulus: `vdl_sq` unit case `retx_refresh` (`dv/unit/sq/run.sh retx_refresh`,
  seed 42). One QP at MTU 1,024 with four 4 KB WRITEs W0 to W3 and the ACKs held.
  PSN 1 of W0 and PSNs 5 and 6 of W1 are marked while grants are held, so the
  first two steps fill both retransmission rows from two WQE re-reads and the third
  waits in a slot. A region rewrite then makes both rows stale before either grant
  (review row RD-12).
- Expected: every resend carries the offset, remote address and key of its own
  message, and its payload is read from its own message's local address.
- Seen: PSN 1 left with W1's remote address and key, and its payload was read
  from W1's local address plus 1,024 (0x7000100400 instead of 0x7000000400).
  `vdl_sq_prep` prepared the refresh from the per-QP re-read buffer, which held W1
  since the step of PSN 5 had re-read it.
- Fix: the row of a resend keeps the local address and key of its message in its
  sink fields, the refresh queue carries the whole row, and `vdl_sq_prep`
  translates a refresh from that row alone. The sink fields of a resend that is
  not a READ leave the queue as zeros.
- Status: fixed.

## S6: a resend whose PSN an ACK has covered moves the QP to ERROR when its translation fails (vdl_sq, vdl_ctx)

- Stimulus: `vdl_sq` unit case `retx_covered` (`dv/unit/sq/run.sh retx_covered`,
  seed 43). One QP at MTU 1,024 with four 4 KB WRITEs and the ACKs held. PSN 1 is
  marked, and once its retransmit op has taken it every ACK is released, so all
  four WRITEs complete while the step waits 900 cycles for its WQE re-read. The
  first WRITE's region has meanwhile lost the local read right (review row RD-13).
- Expected: the QP stays in RTS, because the ACK cancelled the resend.
- Seen: after the four CQEs the failed translation was reported to the context as
  a plain local protection error, with no PSN, and the context model moved the
  healthy QP to ERROR.
- Fix: the failure report of a resend's first preparation carries its PSN and a
  resend flag (argument bit 32 of MT_ERROR), and the MT_ERROR op drops it when
  UNA has passed that PSN. A refresh's failure is still always reported (see
  RD-13 in the design review).
- Status: fixed for a resend's first preparation. The drop in `vdl_ctx` is
  checked by the `vdl_ctx` unit case `error_naks` and is not yet run by a
  top-level test.

## Z1: a best-effort class of share 0 is never served (vdl_sched)

- Stimulus: `share0_be_alone` (seed 741). At both ends classes 1 to 7 are off
  (`CLASS_CFG` = 3) and class 0 is best effort of share 0 (`CLASS_CFG` = 2).
  One QP pair (5 to 9) in class 0 at MTU 1,024, four 3,000-byte WRITEs from a,
  and nothing else on the line.
- Stimulus: `share0_be_beside` (seed 742). Class 0 as above, class 1 exact of
  share 64 capped at 6,667 bytes per 1,024 cycles (20 % of the line), and class
  2 minimum of share 128 with its one QP paced at 2,517 (about 20 % of the line).
  One QP per class keeps four 16 KB WRITEs posted. a's port is measured over
  30,000 cycles from 5,000 cycles after the first data frame.
- Expected: `CLASS_CFG` takes any share from 0 to 255. Scheduler says that
  best-effort classes are served when no exact or minimum class can send, and
  that a QP that cannot use its turn never costs the others a slot. Alone, the
  WRITEs must start within 20,000 cycles and complete. Beside the two capped
  classes, class 0 must take what they leave: a's port at least 95 % busy and
  class 0 at least 50 % of the line.
- Seen: alone, no frame leaves a within 20,000 cycles of the doorbell and the
  four WRITEs never complete. Beside the other two, a's port is 40.2 % busy
  (exact 20.0 %, paced minimum 20.2 %, class 0 0.0 %), and class 0's four WQEs
  are still open 100,000 cycles after the last post.
- Suspect: vdl_sched. Scheduler makes a class's quantum proportional to its
  share, so a class of share 0 may never get a positive deficit. The
  specification does not say what share 0 means.
- Status: fixed. `vdl_sched` serves classes of share 0 when no class with a
  share above 0 can send, and both tests pass.

## Z2: a backlogged minimum class of share 0 stops the transmit side (vdl_sched)

- Stimulus: `share0_min_blocks` (seed 743). Classes 2 to 7 off, class 0 minimum
  of share 0 (`CLASS_CFG` = 1) and class 1 best effort of share 64, one QP pair
  in each at MTU 1,024. QP 6 (class 1) first sends four 3,000-byte WRITEs alone,
  which complete. Then QP 5 (class 0) posts four, and 3,000 cycles later QP 6
  posts four more.
- Expected: both QPs send within 20,000 cycles of their doorbells, and all
  twelve WRITEs complete. A minimum class that cannot send must not keep the
  best-effort class off the line.
- Seen: neither QP sends a frame, QP 5 within 20,000 cycles of its doorbell and
  QP 6 within 17,000 cycles of its second one. Eight WQEs stay open.
- Suspect: vdl_sched. The class of share 0 counts as able to send while it has
  work, so best effort waits, and it is itself never served (case Z1).
- Status: fixed with Z1. A backlogged class of share 0 no longer keeps the
  best-effort classes out, and the test passes.

## Z3: the MSN of ACKs misses a SEND whose packet arrived ahead (vdl_ctx or vdl_rxo)

- Stimulus: `msn_after_hole` (seed 752). One QP pair at MTU 1,024 in bitmap
  mode. a posts a 100-byte WRITE (PSN p = 0x100) and a 100-byte SEND (p+1)
  together, and the link drops the first copy of the WRITE, so the SEND arrives
  ahead. Once both have completed and 2,000 more cycles have passed, a sends a
  WRITE (p+2), a SEND (p+3) and a WRITE (p+4), each after the one before has
  completed and 2,000 cycles apart. `msn_after_hole_model` runs the same between
  two reference models.
- Expected: the transport header says that an ACK carries the responder's count
  of completed SEND and WRITE-with-immediate messages. The test counts those
  whose last PSN lies below the ACK's cumulative PSN, so ACKs of cumulative PSN
  p+2 and p+3 carry MSN 1, and p+4 and p+5 carry 2. Counting receive CQEs
  written gives the same values here, because b wrote the SEND's CQE with OK
  once the resend filled the hole. The model run gives 1 and 2.
- Seen: b's ACKs carry MSN 0 at p+2 (cycle 6,395) and p+3 (cycle 9,249), and 1 at
  p+4 (12,249) and p+5 (14,967). Data and completions are otherwise exact. The
  count stays one short for the rest of the connection.
- Suspect: the responder's message count, which seems to count a message only
  when its last packet is the expected one as it arrives, so a message whose last
  packet was marked ahead and then passed when the hole is filled is never
  counted.
- Status: fixed. `vdl_ctx` marks message ends beside the receive marks and counts
  those that EPSN passes, and the test passes.

## C1: a send WQE fetch held across RESET is used on the new SQ ring (vdl_sq)

- Stimulus: `ce12_fetch_new_ring_late_init` (seed 884) and `_late_rtr` (885).
  QP 5 of a in INIT or RTR posts a 2,000-byte WRITE whose SQ ring read the host
  holds for 20,000 cycles, goes to RESET 1,000 cycles later and is set up again
  with a new SQ ring and PSNs (bit 23 flipped). 2,000 cycles after the held read
  can have returned, it posts a 1,000-byte WRITE and a 500-byte SEND.
- Expected: the held WQE is discarded (Queue pair state machine). Only the new
  WRITE and SEND leave, and they complete OK as WQEs 0 and 1.
- Seen: about 19,300 cycles after the reset a sends the old WRITE (WRITE_FIRST
  and WRITE_LAST, length 2,000) at the new PSN 8,388,864, b places it at the
  old address, and it completes OK as new WQE 0 with length 2,000. The new
  WQEs never complete. In `ce12_fetch_new_ring_early_init` and `_early_rtr`
  (seeds 877, 878), which post before the held read can return, no frame leaves
  after the reset, nothing completes for 100,000 cycles, and QP 5 ends in ERROR
  with cause 6.
- Suspect: the WQE prefetch of vdl_sq keeps a fetch issued before RESET.
- Status: fixed. A set-up of the SQ marks the QP's fetches and translations in
  flight stale in vdl_sq, and the four runs pass.

## C2: a receive WQE read held across RESET places the new SEND into the old buffer (vdl_rxo)

- Stimulus: `ce14_send_waiting_at_reset` (seed 880). QP 5 of a in RTR has one
  receive WQE (buffer A), and the host holds its RQ ring read for 8,000 cycles
  while b sends a 1,500-byte SEND. QP 5 goes from RTR to RESET and gets a new
  RQ ring with one receive WQE (buffer B). b sends a 500-byte SEND 20,000
  cycles after the held read is back.
- Expected: A is never written, and the new SEND lands in B, whose CQE (RECV,
  OK, index 0, length 500) is the only one.
- Seen: the new SEND is written into A, 499 of its 500 bytes are missing from B,
  and the one receive CQE says OK, index 0, length 500. Nothing is written
  before the new SEND arrives. `reset_rwqe_read` fails the same way.
- Suspect: the receive WQE cache of vdl_rxo keeps the old ring read at RQ index
  0.
- Status: fixed. A move to RESET marks the QP's parked SENDs and receive WQE
  reads stale in vdl_rxo, and both CE-14 runs pass.

## R2: a QP set up again without a ring write sends the old ring's WQEs (vdl_sq, vdl_rxo or vdl_host)

- Stimulus: `reset_without_ring_write` (seed 887) and its variants `_rtr`,
  `_error` and `_doorbell_0`, `_1`, `_5`, `_50`. a's QP 5 posts two 2,000-byte
  WRITEs and one receive WQE (in INIT with the ring reads held, in RTR with
  nothing held, or in ERROR after drained), moves to RESET, and is set up again
  to RTS with new PSNs but without its SQ and RQ groups. It then posts one
  2,500-byte WRITE and one receive WQE, both at index 0, and b sends a
  1,000-byte SEND.
- Expected: the old WQEs are gone. The new WRITE is the only request a sends and
  completes OK at index 0, and b's SEND lands in the new receive buffer.
- Seen: a sends the old WRITEs (and in the held-read runs READ requests built
  from unwritten ring slots) under the new PSNs, 417 to 8,400 cycles after
  MODIFY_QP to RESET completed, with CQEs at indices 1 and up. b's SEND goes to
  the old receive buffer or is missing, and both QPs end in ERROR. In the
  `_error` run a keeps fetching the whole ring and completing its slots until
  the testbench's cycle watchdog stops the run. Every `_model` twin passes.
- Suspect: the ring indices are set to zero only by a write of the SQ or RQ
  group, not by a move to RESET.
- Status: fixed. The cause was as suspected, and a doorbell queued before the
  command could also be applied after the zeroing. The QP table write of a move
  to RESET now restarts the SQ through the set-up pass of an SQ write (keeping
  the ring base and size) in vdl_sq, and zeroes the RQ producer and consumer
  indices in vdl_rxo, whose RQ size moved to a table of its own. vdl_host holds
  that table write until the doorbells queued before the command have been
  taken, and holds a doorbell of the QP written while the reset is busy until
  the command has completed. All seven runs pass, and the unit cases
  `reset_ring`, `reset_ring_error` (vdl_sq), `reset_keep_rq` (vdl_rxo) and
  `reset_doorbell` (vdl_host) fail before the repair and pass after it.

## R2, doorbell runs: doorbells that meet a move to RESET of their QP (vdl_host, vdl_sq or vdl_rxo)

- Stimulus: `reset_doorbell_busy` (seed 911), `_rq` (913) and `_sq` (915). QP 5
  of a in RTR has two receive WQEs and, except in `_rq`, a 1,200-byte WRITE.
  b's 600-byte SEND lands in receive WQE 0, and the host holds the write
  response of its CQE for 6,000 cycles. MODIFY_QP to RESET is written one cycle
  after that CQE's burst. Five cycles later the SQ doorbell of two new 1,500-byte
  WRITEs (`_rq`: the RQ doorbell of one new receive WQE) is written, both counted
  from index 0. QP 5 is then set up again without its SQ and RQ groups.
  `reset_doorbell_before_0`, `_1`, `_5` (seeds 917, 919, 921) and `_rq` (923)
  write the RQ and SQ doorbells of two old WRITEs and two old receive WQEs 0, 1
  or 5 cycles ahead of the command register write, and after the set-up post
  one WRITE and one receive WQE at index 0.
- Expected: the doorbell written while the command is BUSY gets its write
  response only after the held CQE's response, with the command done. The QP
  sends exactly the new WRITEs, completes them OK at indices 0 and up, and b's
  next SEND lands in the new receive WQE 0. Doorbells written before the command
  are cleared by the move.
- Seen: the doorbells written while the command is BUSY are answered two cycles
  after their write, about 6,000 cycles before the command completes, and
  `CMD_STATUS` still shows BUSY after their responses. The command itself waits
  for the held CQE. After the set-up the old WRITE leaves first under the new
  PSN, 298 to 375 cycles after the move completed, and takes the CQE at index 0
  (length 1,200), while the new WRITE at index 0 never leaves. b's new SEND is
  placed in the new receive WQE 0 but its CQE never comes, and the busy runs
  stop at the stall limit. In the before runs a sends the two old WRITEs under
  the new PSNs about 440 cycles after the move (in `_0` and `_5` also a READ
  request built from an unwritten ring slot). QP 5 ends in ERROR, and in `_1`
  and `_rq` the new WRITE and receive WQE complete with FLUSH. Every `_model`
  twin passes.
- Suspect: as R2 for the ring indices. The doorbell path of vdl_host seems not
  to hold a doorbell whose QP has a MODIFY_QP to RESET BUSY.
- Status: fixed with R2. vdl_host holds a doorbell of the QP written while the
  reset is busy until the command has completed, and holds the table write of
  the move until the doorbells queued before the command have been taken. All
  seven RTL runs pass.

## R2, overlapping writes: AXI-Lite writes presented behind a held doorbell (vdl_host)

- Stimulus: `reset_doorbell_busy_overlap` (seed 925), `_rq` (927) and `_sq`
  (929), the busy runs of R2 with the register master in its posted mode. Six
  cycles after MODIFY_QP to RESET of QP 5 is written (the command is BUSY for
  the held CQE response of about 6,000 cycles), the SQ and RQ doorbells of QP 5
  (`_rq`: the RQ doorbell alone, `_sq`: the SQ doorbell alone), the SQ doorbell
  of a 700-byte WRITE of QP 20 and a write of 20 to `CNT_QP_SEL(63)` (in `_sq`
  ahead of QP 20's doorbell) are queued at once, so each write's AW and W are
  presented while the write ahead of it waits for its response.
- Expected: the first doorbell is answered after the held CQE response, with
  the command done, and every later write is answered after it, in order. QP
  20 sends nothing before the held CQE response and its WRITE then completes,
  and `CNT_QP_SEL(63)` reads 20.
- Seen: the port takes one write at a time. It holds AWREADY and WREADY low for
  the next write until the response of the one ahead has been taken, takes it
  in the next cycle and answers it two cycles later. Every write is answered
  within 17 cycles of the command, about 6,000 cycles before the held CQE
  response, and `CMD_STATUS` still shows BUSY after their responses. QP 20
  sends its WRITE 318 (`_rq`: 458, `_sq`: 203) cycles after the command, while
  the command is BUSY. `CNT_QP_SEL(63)` reads 20. The ring faults of R2 follow.
  Every `_model` twin passes.
- Suspect: as the R2 doorbell runs. The held doorbell is not held, so nothing
  waits behind it.
- Status: fixed with R2. The held doorbell now waits for the command, and
  every write behind it waits with it. All three RTL runs pass.

## G1: a SEND's buffer translation is charged to another QP (vdl_rxo)

- Stimulus: `vdl_rxo` unit case `send_owner` (seed 34). Two QPs at a 256-byte
  MTU, each with its own local-write region. The first packet of a 3,000-byte
  SEND of QP 1 is received and its receive WQE cached. With translation requests
  held for 300 cycles, a 200-byte SEND of QP 0 (a WQE miss) and the other 11
  packets of QP 1's SEND arrive, so QP 1's packets queue in the receive WQE lookup
  while QP 0's WQE read returns.
- Expected: Memory regions says that every page-list line read is made for the QP
  whose packet needed it, and Queue pair state machine says that a QP in ERROR
  shows drained only after its DMA reads have returned. Each buffer translation
  must therefore carry the QPN of its own SEND.
- Seen: QP 0's translation carries QPN 1, and the translation of QP 1's first
  packet carries QPN 512, a value the QP table never held. The data and CQEs are
  otherwise correct, because the unit bench does not model page-list reads.
  `a_mpt_req_own_qpn` fails in `send_owner` and in `reorder`.
- Cause: `vdl_rxo_ingress` took the QPN of a SEND's translation from the head of
  the receive WQE lookup's arrival queue, which by then holds a later SEND or an
  old entry. `vdl_mpt` charges page-list line reads to that QPN, for the per-QP
  cap of 6 of 8 line reads and for the drain query, so a QP could show drained and
  be set up again while a line read for its SEND was still out.
- Repair: the translation request takes the QPN recorded for the SEND's slot, and
  the ingress checker asserts that every translation request carries its slot's
  QPN.
- Top-level stimulus: `drain_pgl_send_two_qps` (seed 941) and its variants
  `_swapped` (943), `_both_error` (945) and `_one_qp` (947). QPs 5 (A) and 6 (B)
  of a are in RTS, each with one receive WQE whose buffer lies in a new 4 KB
  page-list region. The host holds the page-list line read of A's buffer for
  10,000 cycles and every read of B's RQ ring for 24,000 cycles. b sends a
  1,500-byte SEND on B and then on A at MTU 1 KB (A first in `_swapped`, no
  SEND on B in `_one_qp`), and A is moved to ERROR 1,000 cycles after its SEND
  arrived (B follows 1,000 cycles later in `_both_error`).
- Top-level expected: A does not show drained, and MODIFY_QP to RESET returns
  NOT_DRAINED, until its line read can have returned, about 9,000 cycles after
  the move to ERROR.
- Top-level seen, before the repair: in all four runs A showed drained at its
  first query, 62 cycles after ERROR (1,096 in `_both_error`, where it is first
  queried after B's move), and RESET was accepted 100 to 1,134 cycles after
  ERROR. Nothing of the old SEND was placed or completed after the reset, and
  B's SEND completed OK. The `_one_qp` run shows that a second waiting SEND is
  not needed.
- Status: fixed. `send_owner` and the whole `vdl_rxo` unit suite pass, and so
  do the eight `drain_pgl_send_*` runs, in which A's RESET is now refused 15
  to 17 times and accepted 9,096 to 9,654 cycles after ERROR.

## M4: the reference model cannot fail a host transfer (model twins of `reset_axierr_*`, `ce20_*` and `away_*`)

- Stimulus: the `_model` twins of the eight `reset_axierr_*_control` runs and of
  `reset_axierr_sq_rtr_setup_new_error`, `_rwqe_setup_new_first`,
  `_pgl_recv_setup_new_error`, `_place_write_setup_new_first` and
  `_rdresp_setup_new_error`. Each answers one held host transfer of a QP's present
  connection with SLVERR or DECERR.
- Expected: the QP moves to ERROR with cause AXI_ERROR, as Host memory reads and
  Host memory writes state.
- Seen: the reference model answers every host transfer with OKAY, so the bench
  stops at once with "the reference model answers no host transfer of kind ... with
  an AXI error". The RTL runs of the same entries pass.
- Cause: the reference model leaves AXI errors out. The twins stay in the suite
  until it models them.
- The `_model` twins of `ce20_line_error_control`, `_control_other_qp` and
  `_control_own_region` stop in the same way, as they fail a held page-list line
  read of a QP that never left its connection.
- The `_model` twins of `away_min_modify`, `away_min_reset` and `away_min_nak` stop
  in the same way, as they answer the held page-list line read of X's third packet
  with SLVERR once X has left RTS.

## S4: one QP alone at a 256-byte MTU keeps the line 74 % busy (vdl_sq or vdl_sched)

- Stimulus: `share1_min_alone_mtu256` and `share1_min_share2_alone_mtu256`. Every
  class is off but one minimum class of share 1 (or 2) with one QP in RTS at a
  256-byte MTU, two 64 KB WRITEs posted at once, host reads of 1 to 200 cycles,
  the peer acknowledging every second packet.
- Expected: Scheduler says that a QP that cannot use its turn never costs the
  others a slot, and that a QP's packet rate is set by its deficit and not by the
  time it takes to prepare a packet, so a class alone keeps the line busy. The
  test asks for 99 % from the fourth frame on.
- Seen: 74.3 % and 74.2 %, about one frame every 16 cycles against 12 on the
  wire. The same QP at share 255 gives 74.8 % and 74.3 %, and in runs with host
  reads of 1 cycle and shares 4 to 255 the figure stays at 74 to 75 %, so the
  limit does not depend on the share or on the host.
- Cause: not found. It is not the refill of small shares, which the runs at a
  4 KB MTU show fixed (`share1_*_alone` at 100 %). `qps_mtu256_one` measures the
  same rate of one QP at a 256-byte MTU with no target.
