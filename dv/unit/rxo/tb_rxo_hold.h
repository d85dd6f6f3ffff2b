// Share of a waiting QP: scenarios of the vdl_rxo testbench

// What we see of QP 0 and of the others while QP 0's first translation is held
struct HoldTally {
  long ops_slow = 0, ops_other = 0;
  long taken_slow = 0, drops_slow = 0, drops_other = 0;
  long head_wait = 0, longest_wait = 0;
  int waiting_index = -1000000;
};

static void watch_hold(Bench& b, HoldTally& tally) {
  const int drop_buffer_full = EVT_DROP_BASE + 11;
  b.op_hook = [&tally](int q, uint32_t, int, uint64_t, uint64_t, bool) {
    if (q == 0) tally.ops_slow++;
    else tally.ops_other++;
  };
  b.intake_hook = [&b, &tally](int index) {
    if (b.packet_of(index).qpn == 0) tally.taken_slow++;
  };
  b.event_hook = [&tally, drop_buffer_full](int id, int q) {
    if (id != drop_buffer_full) return;
    if (q == 0) tally.drops_slow++;
    else tally.drops_other++;
  };
}

// One cycle, timing how long the packet at the head of the descriptor queue waits
static void hold_step(Bench& b, HoldTally& tally) {
  bool pending = b.pkt_pending;
  int index = b.pkt_index;
  b.step();
  if (!pending) return;
  if (b.pkt_pending && b.pkt_index == index) {
    if (tally.waiting_index != index) tally.head_wait = 0;
    tally.waiting_index = index;
    tally.head_wait++;
    if (tally.head_wait > tally.longest_wait) tally.longest_wait = tally.head_wait;
  }
}

// QP 0 streams WRITEs and SENDs while its first translation is held for 3,000 cycles, and QPs 1
// to 3 carry their own traffic. QP 0 may keep at most 8 waiting slots (checked by the bound
// assertions) and its later packets go to the hold queue, so no packet waits at the head of the
// descriptor queue for more than 1,000 cycles, with the packets of every QP behind it, and none
// of the other QPs' packets is dropped meanwhile.
// QP 0 keeps more packets than it has slots, and once its hold room is spent its further
// packets are dropped as BUFFER_FULL and resent. Every byte must land exactly.
static void hold_share(Bench& b) {
  const uint64_t held = 3000;
  setup_qps(b, 4, 2);
  start(b);
  HoldTally tally;
  watch_hold(b, tally);
  traffic(b, 60, true, true, false, 4000);
  b.mpt_slow_qpn = 0;
  b.mpt_slow_count = 1;
  b.mpt_slow_delay = held;
  b.schedule(0, 0, 0);
  for (uint64_t i = 0; i < held; i++) hold_step(b, tally);
  long ops_slow = tally.ops_slow, ops_other = tally.ops_other;
  long kept = tally.taken_slow - tally.drops_slow;
  long drops_other = tally.drops_other;
  CHECK(ops_slow == 0, "%ld ops of QP 0 went while its first translation was held", ops_slow);
  CHECK(ops_other > 0, "no op of another QP went while QP 0 waited");
  CHECK(tally.longest_wait <= 1000, "a packet waited %ld cycles at the head", tally.longest_wait);
  CHECK(kept > 8, "QP 0 kept only %ld packets while it waited", kept);
  CHECK(tally.drops_slow > 0, "QP 0 never ran out of hold room");
  CHECK(drops_other == 0, "%ld packets of other QPs dropped as BUFFER_FULL", drops_other);
  b.final_checks(b.run_to_completion(8));
  std::printf("  while QP 0 waited: %ld ops of QPs 1 to 3, longest head wait %ld cycles, QP 0 "
              "kept %ld packets and lost %ld\n",
              ops_other, tally.longest_wait, kept, tally.drops_slow);
}

// As above, with QP 0 moved to ERROR while packets of it are held. Its held packets then enter
// their slots, are dropped for its state and return their handles, and no write of QP 0 is
// raised after the error was announced. The other QPs complete.
static void hold_error(Bench& b) {
  const uint64_t held = 2000;
  setup_qps(b, 3, 2);
  start(b);
  HoldTally tally;
  watch_hold(b, tally);
  traffic(b, 40, false, true, false, 3000);
  b.mpt_slow_qpn = 0;
  b.mpt_slow_count = 1;
  b.mpt_slow_delay = held;
  b.schedule(0, 0, 0);
  for (int i = 0; i < 1200; i++) hold_step(b, tally);
  long kept = tally.taken_slow - tally.drops_slow;
  long drops_other = tally.drops_other;
  CHECK(kept > 8, "QP 0 kept only %ld packets before its error", kept);
  b.qp[0].error = true;
  b.upd_queue.push_back({0, true});
  for (int i = 0; i < 200; i++) hold_step(b, tally);
  b.run_to_completion(6);
  b.qp[0].next_psn = b.qp[0].epsn;
  b.final_checks(true);
  CHECK(b.late_writes == 0, "%ld writes of QP 0 after its error", b.late_writes);
  CHECK(drops_other == 0, "%ld packets of other QPs dropped as BUFFER_FULL", drops_other);
  std::printf("  QP 0 kept %ld packets when it went to error, %ld ops of it in all\n", kept,
              tally.ops_slow);
}

// QPs 0 and 1 both wait 3,000 cycles for their first translation while QPs 2 and 3 carry
// traffic. The hold queue serves one of them, and the other, once its wait is long, has its
// packets beyond its share dropped instead of waiting at the head. So no packet waits at the
// head for more than 1,000 cycles, QPs 2 and 3 lose nothing meanwhile, and every byte lands.
static void hold_two(Bench& b) {
  const uint64_t held = 3000;
  const int drop_buffer_full = EVT_DROP_BASE + 11;
  setup_qps(b, 4, 2);
  start(b);
  HoldTally tally;
  watch_hold(b, tally);
  long drops_busy = 0;
  b.event_hook = [&tally, &drops_busy, drop_buffer_full](int id, int q) {
    if (id != drop_buffer_full) return;
    if (q < 2) drops_busy++;
    else tally.drops_other++;
  };
  traffic(b, 50, false, true, false, 4000);
  b.mpt_slow_qpn = 0;
  b.mpt_slow_count = 1;
  b.mpt_slow_more[1] = 1;
  b.mpt_slow_delay = held;
  b.schedule(0, 0, 0);
  for (uint64_t i = 0; i < held; i++) hold_step(b, tally);
  long drops_other = tally.drops_other;
  CHECK(tally.longest_wait <= 1000, "a packet waited %ld cycles at the head", tally.longest_wait);
  CHECK(drops_busy > 0, "neither waiting QP ran out of room");
  CHECK(drops_other == 0, "%ld packets of QPs 2 and 3 dropped as BUFFER_FULL", drops_other);
  b.final_checks(b.run_to_completion(8));
  std::printf("  while QPs 0 and 1 waited: longest head wait %ld cycles, %ld of their packets "
              "dropped\n",
              tally.longest_wait, drops_busy);
}

// QPs 0, 1 and 2 all wait 3,000 cycles for their first translation while QPs 3 and 4 carry
// traffic. QP 0 starts alone and takes 8 waiting slots while most slots are free, then QPs 1 and
// 2 send all their packets, and then QPs 3 and 4 theirs and QP 0 the rest. Each waiting QP keeps its own share, but together they keep at most
// 12 waiting slots and 176 buffer chunks, each QP's first waiting slot aside (checked by the
// bound assertions), so QPs 3 and 4 always find a slot. No packet waits at the head for more
// than 1,000 cycles, QPs 3 and 4 lose nothing meanwhile, and every byte lands.
static void hold_three(Bench& b) {
  const uint64_t held = 3000;
  const int drop_buffer_full = EVT_DROP_BASE + 11;
  setup_qps(b, 5, 2);
  start(b);
  HoldTally tally;
  watch_hold(b, tally);
  long drops_busy = 0;
  b.event_hook = [&tally, &drops_busy, drop_buffer_full](int id, int q) {
    if (id != drop_buffer_full) return;
    if (q < 3) drops_busy++;
    else tally.drops_other++;
  };
  b.op_hook = [&tally](int q, uint32_t, int, uint64_t, uint64_t, bool) {
    if (q < 3) tally.ops_slow++;
    else tally.ops_other++;
  };
  traffic(b, 50, false, true, false, 4000);
  b.mpt_slow_qpn = 0;
  b.mpt_slow_count = 1;
  b.mpt_slow_more[1] = 1;
  b.mpt_slow_more[2] = 1;
  b.mpt_slow_delay = held;
  size_t half = b.all_packets.size() / 2;
  auto qp_of = [&b](size_t i) { return b.all_packets[i].qpn; };
  for (size_t i = 0; i < half; i++)
    if (qp_of(i) == 0) b.to_send.push_back((int)i);
  for (size_t i = 0; i < b.all_packets.size(); i++)
    if (qp_of(i) == 1 || qp_of(i) == 2) b.to_send.push_back((int)i);
  for (size_t i = 0; i < b.all_packets.size(); i++)
    if (qp_of(i) > 2 || (qp_of(i) == 0 && i >= half)) b.to_send.push_back((int)i);
  for (uint64_t i = 0; i < held; i++) hold_step(b, tally);
  long drops_other = tally.drops_other, ops_other = tally.ops_other;
  CHECK(tally.longest_wait <= 1000, "a packet waited %ld cycles at the head", tally.longest_wait);
  CHECK(ops_other > 0, "no op of QPs 3 and 4 went while QPs 0 to 2 waited");
  CHECK(drops_busy > 0, "no waiting QP ran out of room");
  CHECK(drops_other == 0, "%ld packets of QPs 3 and 4 dropped as BUFFER_FULL", drops_other);
  b.final_checks(b.run_to_completion(8));
  std::printf("  while QPs 0 to 2 waited: %ld ops of QPs 3 and 4, longest head wait %ld cycles, "
              "%ld of their packets dropped\n",
              ops_other, tally.longest_wait, drops_busy);
}

// QP 0 is moved to RESET and set up again, resuming at the same EPSN, while packets of it are
// held behind a translation held for 2,000 cycles. The held packets belong to the old
// connection, so none of them may reach its op, even though its PSN is still expected. They are
// dropped and sent again later, and every byte still lands. The 8 oldest packets of QP 0 that
// wait at the reset may sit in slots rather than in the hold queue, and those are not checked.
static void hold_reset(Bench& b) {
  const uint64_t held = 2000;
  setup_qps(b, 3, 2);
  start(b);
  HoldTally tally;
  watch_hold(b, tally);
  std::vector<uint32_t> open_psns;  // PSNs of QP 0 taken in and not yet at their op, oldest first
  std::set<uint32_t> stale;         // those that were held at the reset
  bool after_reset = false;
  long stale_ops = 0;
  b.intake_hook = [&b, &tally, &open_psns](int index) {
    if (index < 0 || b.packet_of(index).qpn != 0) return;
    tally.taken_slow++;
    open_psns.push_back(b.packet_of(index).psn);
  };
  b.op_hook = [&](int q, uint32_t psn, int, uint64_t, uint64_t, bool) {
    if (q != 0) return;
    if (after_reset && stale.count(psn)) stale_ops++;
    open_psns.erase(std::remove(open_psns.begin(), open_psns.end(), psn), open_psns.end());
  };
  traffic(b, 40, false, true, false, 3000);
  b.mpt_slow_qpn = 0;
  b.mpt_slow_count = 1;
  b.mpt_slow_delay = held;
  b.schedule(0, 0, 0);
  for (int i = 0; i < 1200; i++) hold_step(b, tally);
  CHECK(open_psns.size() > 16, "only %zu packets of QP 0 waiting at the reset", open_psns.size());
  for (size_t i = 8; i < open_psns.size(); i++) stale.insert(open_psns[i]);

  // RESET, then back to RTS, in two cycles of traffic. The RQ starts again at index zero, so
  // the receive WQEs, whose slots still hold them, are posted again with a doorbell. None of QP
  // 0's messages has completed, so the new connection completes them from index 0 as before.
  QpModel& m = b.qp[0];
  CHECK(m.next_cqe == 0, "QP 0 gave %u CQEs before its reset", m.next_cqe);
  b.dut->host_qp_wr_valid = 1;
  b.dut->host_qp_wr_qpn = 0;
  b.dut->host_qp_wr_mask = 1 << MQ_STATE;
  for (int w = 0; w < 32; w++) b.dut->host_qp_wr_arg[w] = 0;
  hold_step(b, tally);
  b.dut->host_qp_wr_arg[MQ_ARG_STATE] = 3;
  b.dut->host_qp_wr_mask = (1 << MQ_STATE) | (1 << MQ_BASIC);
  b.dut->host_qp_wr_arg[MQ_ARG_BASIC] = (uint32_t)m.mtu_code | ((uint32_t)m.cq << 16);
  b.dut->host_qp_wr_arg[MQ_ARG_PD] = m.pd;
  hold_step(b, tally);
  b.dut->host_qp_wr_valid = 0;
  m.pi = 0;
  b.ring(0);
  after_reset = true;
  size_t waiting = stale.size();

  for (uint64_t i = 0; i < held + 1000; i++) hold_step(b, tally);
  CHECK(stale_ops == 0, "%ld packets of QP 0 from before its reset reached their op", stale_ops);
  after_reset = false;
  b.final_checks(b.run_to_completion(8));
  std::printf("  %zu packets of QP 0 held at its reset, %ld of them reached an op after it\n",
              waiting, stale_ops);
}

static bool hold_case(Bench& b, const std::string& name) {
  if (name == "hold_share") hold_share(b);
  else if (name == "hold_two") hold_two(b);
  else if (name == "hold_three") hold_three(b);
  else if (name == "hold_reset") hold_reset(b);
  else if (name == "hold_error") hold_error(b);
  else return false;
  return true;
}
