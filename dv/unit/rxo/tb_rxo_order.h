// Op order and READ request checks of the vdl_rxo testbench

// Ops by class and READ requests that reached their op ahead of EPSN
struct OpTally {
  long ops = 0, ahead = 0, outside = 0;
  std::map<int, long> by_qp;
};

static void count_ops(Bench& b, OpTally& tally) {
  b.op_hook = [&tally](int q, uint32_t, int cls, uint64_t, uint64_t, bool) {
    tally.ops++;
    tally.by_qp[q]++;
    if (cls == RXC_AHEAD) tally.ahead++;
    if (cls == RXC_OUTSIDE) tally.outside++;
  };
}

// Packets arrive in PSN order while translations return in any order (2 to 30 cycles each) and
// SENDs wait for their receive WQEs. Every request must still reach its op in arrival order, so
// no op finds its PSN ahead of EPSN and every READ runs at the first try, while requests of
// other QPs pass waiting ones.
static void read_in_order(Bench& b) {
  b.jobs_total = 32;
  setup_qps(b, 4, 2);
  start(b);
  OpTally tally;
  count_ops(b, tally);
  traffic(b, 30, true, true, true, 6000);
  b.schedule(0, 0, 0);
  CHECK(b.run_to_completion(1), "packets delivered in order needed a resend");
  b.final_checks(true);
  CHECK(tally.ahead == 0 && tally.outside == 0, "%ld ops ahead and %ld outside of EPSN",
        tally.ahead, tally.outside);
  CHECK(b.overtakes == 0, "%ld ops overtook an earlier request of their QP", b.overtakes);
  CHECK(b.passes > 0, "no op passed an earlier request of another QP");
  std::printf("  %ld ops, %ld passed an earlier request of another QP\n", tally.ops, b.passes);
}

// The first translation of QP 0 is held for 1,500 cycles. QP 0's later requests wait behind it
// and the other QPs go on meanwhile, until QP 0's requests hold every slot.
static void read_held_miss(Bench& b) {
  b.jobs_total = 32;
  setup_qps(b, 3, 2);
  start(b);
  OpTally tally;
  count_ops(b, tally);
  traffic(b, 20, false, false, true, 3000);
  b.mpt_slow_qpn = 0;
  b.mpt_slow_count = 1;
  b.mpt_slow_delay = 1500;
  b.schedule(0, 0, 0);
  for (int i = 0; i < 1200; i++) b.step();
  long held_qp0 = tally.by_qp[0];
  long others = tally.by_qp[1] + tally.by_qp[2];
  CHECK(held_qp0 == 0, "%ld ops of QP 0 went while its first translation was held", held_qp0);
  CHECK(others > 0, "no op of another QP went while QP 0 waited");
  CHECK(b.run_to_completion(1), "packets delivered in order needed a resend");
  b.final_checks(true);
  CHECK(tally.ahead == 0 && tally.outside == 0, "%ld ops ahead and %ld outside of EPSN",
        tally.ahead, tally.outside);
  CHECK(b.overtakes == 0, "%ld ops overtook an earlier request of their QP", b.overtakes);
  std::printf("  %ld ops of QPs 1 and 2 while QP 0 waited, %ld passes in all\n", others, b.passes);
}

// READ requests are checked over their whole range at the request. QP 0 reads up to the last
// byte of its region, QP 1 runs 3 KB past the end and QP 2 starts 1 KB below the base, so the
// requests of QPs 1 and 2 fail with a remote access NAK and their QPs go to error, with no job.
// Each request is checked by two zero-length checks, at its start and just past its end.
static void read_past_end(Bench& b) {
  setup_qps(b, 3, 2);
  start(b);
  const uint64_t region_len = 0x10000;
  int region[3];
  for (int q = 0; q < 3; q++)
    region[q] = b.add_region(b.qp[q].pd, dest_base(q), region_len,
                             RIGHT_REMOTE_READ | RIGHT_REMOTE_WRITE);
  uint32_t key[3];
  for (int q = 0; q < 3; q++) key[q] = b.regions[region[q]].key;
  int good = b.add_message(0, 0, dest_base(0), key[0], 3000);
  good = b.add_message(0, 3, dest_base(0) + region_len - 12288, key[0], 12288);
  b.add_message(0, 0, dest_base(0) + 4096, key[0], 2000);
  b.add_message(0, 3, dest_base(0) + 100, key[0], 700);
  b.add_message(1, 0, dest_base(1), key[1], 3000);
  int past = b.add_message(1, 3, dest_base(1) + region_len - 12288 + 3072, key[1], 12288);
  b.add_message(1, 0, dest_base(1) + 4096, key[1], 2000);
  b.add_message(1, 3, dest_base(1), key[1], 2000);
  int below = b.add_message(2, 3, dest_base(2) - 1024, key[2], 4096);
  b.add_message(2, 0, dest_base(2), key[2], 1000);

  std::map<std::pair<int, uint64_t>, int> checks;
  long read_checks = 0, long_checks = 0;
  b.mpt_hook = [&](int q, int, uint64_t va, uint32_t len, uint32_t access) {
    if (access != RIGHT_REMOTE_READ) return;
    read_checks++;
    if (len != 0) long_checks++;
    checks[{q, va}]++;
  };
  std::map<int, int> failed;
  b.op_hook = [&](int q, uint32_t psn, int cls, uint64_t syn, uint64_t cause, bool ok) {
    if (ok) return;
    failed[q]++;
    CHECK(cls == RXC_EXPECTED && syn == 3 && cause == ST_REMOTE_ACCESS,
          "qp %d psn %u failed with class %d, syndrome %llu, cause %llu", q, psn, cls,
          (unsigned long long)syn, (unsigned long long)cause);
  };
  b.schedule(0, 0, 0);
  b.run_to_completion(4);
  for (int q = 1; q < 3; q++) b.qp[q].next_psn = b.qp[q].epsn;
  b.final_checks(true);

  CHECK(!b.qp[0].error && b.qp[1].error && b.qp[2].error, "QPs in error: %d %d %d",
        b.qp[0].error, b.qp[1].error, b.qp[2].error);
  CHECK(failed[0] == 0 && failed[1] == 1 && failed[2] == 1, "failed checks %d %d %d", failed[0],
        failed[1], failed[2]);
  CHECK(long_checks == 0, "%ld READ checks with a length", long_checks);
  for (int id : {good, past, below}) {
    const Message& msg = b.messages[id];
    const Packet& p = b.all_packets[b.qp[msg.qpn].packet_at[msg.first_psn]];
    int at_start = checks[std::make_pair(msg.qpn, p.raddr)];
    int past_end = checks[std::make_pair(msg.qpn, p.raddr + p.msg_len)];
    CHECK(at_start == 1 && past_end == 1,
          "qp %d READ at %llx: %d checks at its start and %d past its end", msg.qpn,
          (unsigned long long)p.raddr, at_start, past_end);
  }
  std::printf("  %ld READ checks, QPs 1 and 2 in error\n", read_checks);
}

// QP 0 sends four READ requests of 16 responses back to back, with the translation of the first
// held for 300 cycles, and QP 1 one request. Of the four job slots the last request of QP 0 finds
// none. Whenever traffic settles with a QP short of its last PSN, the last sequence NAK it
// recorded must name its EPSN, the PSN the requester has to resend. Requests that overtook the
// first one would record their NAKs for the EPSN before it, and the requester would wait for its
// RTO.
static void read_nak_epsn(Bench& b) {
  setup_qps(b, 2, 0);
  start(b);
  int region[2];
  for (int q = 0; q < 2; q++)
    region[q] = b.add_region(b.qp[q].pd, dest_base(q), 0x100000, RIGHT_REMOTE_READ);
  for (int i = 0; i < 4; i++) {
    b.add_message(0, 3, dest_base(0) + 4096u * i, b.regions[region[0]].key, 4096);
    if (i == 0) b.add_message(1, 3, dest_base(1), b.regions[region[1]].key, 4096);
  }
  b.mpt_slow_qpn = 0;
  b.mpt_slow_count = 1;
  b.mpt_slow_delay = 300;
  long stuck = 0;
  b.round_hook = [&]() {
    for (int q = 0; q < b.num_qp; q++) {
      QpModel& m = b.qp[q];
      if (m.error || m.epsn == m.next_psn) continue;
      stuck++;
      CHECK(m.nak_named == (int64_t)m.epsn, "qp %d settled at EPSN %u, last NAK named %lld", q,
            m.epsn, (long long)m.nak_named);
    }
  };
  b.schedule(0, 0, 0);
  b.job_hold = true;
  for (int i = 0; i < 1500; i++) b.step();
  CHECK(b.no_job_naks > 0, "no READ request found the job slots taken");
  b.job_hold = false;
  b.jobs_free += b.jobs_held;
  b.jobs_held = 0;
  b.final_checks(b.run_to_completion(20));
  CHECK(stuck > 0, "no QP waited for a resend");
  std::printf("  %ld waits for a resend, %ld NAKs for want of a job, %ld for the next request\n",
              stuck, b.no_job_naks, b.next_naks);
}

static bool order_case(Bench& b, const std::string& name) {
  if (name == "read_in_order") read_in_order(b);
  else if (name == "read_held_miss") read_held_miss(b);
  else if (name == "read_past_end") read_past_end(b);
  else if (name == "read_nak_epsn") read_nak_epsn(b);
  else return false;
  return true;
}
