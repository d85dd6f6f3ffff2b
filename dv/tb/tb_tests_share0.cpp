// Top-level tests of classes of share 0 and of the message count in ACKs
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <map>
#include <vector>

#include "tb_lanes.h"
#include "vdl_regs.h"

namespace tb {

namespace {

using vdl::psn_add;
using vdl::psn_before;

constexpr double kLineBytesPerCycle = 12500.0 / 384.0;
constexpr int kClasses = 8;

// Every class off at both ends, then the classes a test asks for
struct ClassSetting {
  int cls;
  uint32_t type;
  uint32_t share;
  uint32_t rate;
};

void set_classes(Bench& b, const std::vector<ClassSetting>& wanted) {
  for (int side = 0; side < 2; side++) {
    Endpoint& e = *b.endpoint[side];
    for (int c = 0; c < kClasses; c++) e.reg_write(VDL_REG_CLASS_CFG(c), VDL_CLASS_CFG_WORD(VDL_CLASS_OFF, 0));
    for (const ClassSetting& s : wanted) {
      e.reg_write(VDL_REG_CLASS_RATE(s.cls), s.rate);
      e.reg_write(VDL_REG_CLASS_CFG(s.cls), VDL_CLASS_CFG_WORD(s.type, s.share));
    }
  }
}

// Frames and wire bytes that a sent, per QP of b
struct LineCount {
  std::map<uint32_t, uint64_t> frames, wire;
  uint64_t line_wire = 0;
  uint64_t first_data = 0;
  uint64_t from = 0, to = UINT64_MAX;

  void attach(Bench& b) {
    b.board.tx_hook = [this](int side, const vdl::Packet& p, uint64_t cycle) {
      if (side != 0 || vdl::is_ack_or_nak(p.opcode)) return;
      if (!first_data) first_data = cycle;
      frames[p.qpn]++;
      if (cycle < from || cycle >= to) return;
      uint64_t bytes = vdl::wire_bytes(p.payload.size() + size_t(vdl::kMinFrame));
      line_wire += bytes;
      wire[p.qpn] += bytes;
    };
  }
};

// Post on a lane until depth WQEs of it are open
void keep_posted(Bench& b, Lane& lane, size_t depth) {
  size_t open = b.board.outstanding(0, lane.qp[0].qpn, false);
  if (open < depth) post_lane(b, lane, depth - open);
}

// Run with no new posts until every posted WQE has completed
bool run_out(Bench& b, uint64_t limit) {
  uint64_t end = b.world->cycle + limit;
  while (b.board.outstanding_total() && !b.world->stopped) {
    if (b.world->cycle >= end) {
      VDL_ERROR("%zu posted WQEs were still open %llu cycles after the last post", b.board.outstanding_total(),
                (unsigned long long)limit);
      return false;
    }
    b.world->run(64);
  }
  return !b.world->stopped;
}

uint64_t frames_of(const LineCount& count, const Lane& lane) {
  auto it = count.frames.find(lane.qp[1].qpn);
  return it == count.frames.end() ? 0 : it->second;
}

uint64_t wire_of(const LineCount& count, const Lane& lane) {
  auto it = count.wire.find(lane.qp[1].qpn);
  return it == count.wire.end() ? 0 : it->second;
}

// Data of a lane checked exactly when every WQE it posted completed, else old or new bytes
void expect_lane(Bench& b, const Lane& lane) {
  bool complete =
      b.board.outstanding(0, lane.qp[0].qpn, false) == 0 && b.board.outstanding(1, lane.qp[1].qpn, true) == 0;
  expect_memory(b, lane.flow, [complete](size_t) { return complete; });
}

// One best-effort class of share 0 alone

// Every other class is off, and the QP's four WRITEs on an idle line are the only work. They
// must start within first_limit cycles of the doorbell and complete.
bool test_be_alone(Bench& b) {
  if (!b.bring_up()) return false;
  set_classes(b, {{0, VDL_CLASS_BEST_EFFORT, 0, 0}});
  Lane lane;
  if (!open_lane(b, lane, 5, 9, true)) return false;
  vdl::Rng rng = b.world->rng.fork(7);
  lane.flow = make_flow(b, 0, size_t(b.opt.num("count", 4)), rng.fork(1));
  lane.has_flow = true;
  uint64_t first_limit = uint64_t(b.opt.num("first_limit", 20000));

  LineCount count;
  count.attach(b);
  post_lane(b, lane, 64);
  uint64_t rung = b.world->cycle;
  while (!count.first_data && b.world->cycle - rung < first_limit) b.world->run(64);
  bool ok = count.first_data != 0;
  if (!ok) {
    VDL_ERROR("no frame left a within %llu cycles of the doorbell of QP %u, alone in a best-effort class of "
              "share 0",
              (unsigned long long)first_limit, lane.qp[0].qpn);
  } else {
    std::printf("share 0 alone: first frame %llu cycles after the doorbell\n",
                (unsigned long long)(count.first_data - rung));
    ok = run_out(b, uint64_t(b.opt.num("drain_limit", 200000)));
  }
  if (ok) b.quiesce(2000);
  expect_lane(b, lane);
  if (ok) {
    expect_qp(b, 0, lane.qp[0].qpn, VDL_QPS_RTS, -1);
    expect_qp(b, 1, lane.qp[1].qpn, VDL_QPS_RTS, -1);
  }
  b.board.tx_hook = nullptr;
  return ok;
}

// A best-effort class of share 0 beside an exact and a paced minimum class

// Class 1 is exact and capped by its rate, and class 2's one QP is held by its pacer, so
// together they leave more than half of the line. Class 0, best effort of share 0, is
// backlogged and must take the rest: a's port at least busy_min percent busy over the window,
// and class 0 at least be_min percent of the line.
bool test_be_beside(Bench& b) {
  if (!b.bring_up()) return false;
  uint32_t exact_rate = uint32_t(b.opt.num("exact_rate", 6667));
  uint32_t pace_rate = uint32_t(b.opt.num("pace_rate", 2517));
  uint32_t pace_burst = uint32_t(b.opt.num("pace_burst", 2048));
  set_classes(b, {{0, VDL_CLASS_BEST_EFFORT, 0, 0},
                  {1, VDL_CLASS_EXACT, uint32_t(b.opt.num("exact_share", 64)), exact_rate},
                  {2, VDL_CLASS_MINIMUM, uint32_t(b.opt.num("min_share", 128)), 0}});
  Lane best, exact, paced;
  if (!open_lane(b, best, 5, 9, true) || !open_lane(b, exact, 6, 10, false, 1) ||
      !open_lane(b, paced, 7, 11, false, 2))
    return false;
  set_pacer(b, 0, paced.qp[0].qpn, pace_rate, pace_burst);

  vdl::Rng rng = b.world->rng.fork(7);
  size_t count = size_t(b.opt.num("count", 96));
  Lane* lanes[] = {&best, &exact, &paced};
  for (size_t i = 0; i < 3; i++) {
    use_lane(b, *lanes[i]);
    lanes[i]->flow = make_flow(b, 0, count, rng.fork(1 + i));
    lanes[i]->has_flow = true;
  }
  size_t depth = size_t(b.opt.num("depth", 4));
  uint64_t warmup = uint64_t(b.opt.num("warmup", 5000));
  uint64_t cycles = uint64_t(b.opt.num("measure", 30000));
  double busy_min = b.opt.real("busy_min", 95.0);
  double be_min = b.opt.real("be_min", 50.0);

  LineCount line;
  line.attach(b);
  uint64_t start = b.world->cycle;
  bool ok = true;
  while (!line.first_data) {
    for (Lane* l : lanes) keep_posted(b, *l, depth);
    b.world->run(64);
    if (b.world->cycle - start > 100000) {
      VDL_ERROR("no frame left a within 100,000 cycles of the first doorbells");
      ok = false;
      break;
    }
  }
  line.from = line.first_data + warmup;
  line.to = line.from + cycles;
  bool starved = false;
  while (ok && b.world->cycle < line.to && !b.world->stopped) {
    for (Lane* l : lanes) keep_posted(b, *l, depth);
    if (best.flow.done() || exact.flow.done() || paced.flow.done()) starved = true;
    b.world->run(64);
  }
  if (starved) VDL_ERROR("a flow ran out of messages inside the measured window, so the window is not backlogged");
  if (ok) ok = run_out(b, uint64_t(b.opt.num("drain_limit", 100000)));
  if (ok) b.quiesce(2000);

  double capacity = double(cycles) * kLineBytesPerCycle;
  double busy = 100.0 * double(line.line_wire) / capacity;
  double shares[3];
  for (size_t i = 0; i < 3; i++) shares[i] = 100.0 * double(wire_of(line, *lanes[i])) / capacity;
  std::printf("TARGET %s: a's port %.1f %% busy over %llu cycles (bound >= %.0f %%), best effort of share 0 "
              "%.1f %% of the line (bound >= %.0f %%), exact %.1f %% (cap %.1f %%), paced minimum %.1f %%, make test "
              "(%s)\n",
              b.name.c_str(), busy, (unsigned long long)cycles, busy_min, shares[0], be_min, shares[1],
              100.0 * exact_rate / 1024.0 / kLineBytesPerCycle, shares[2], b.name.c_str());
  if (busy < busy_min)
    VDL_ERROR("a's port was %.1f %% busy while the share-0 QP was backlogged, below %.0f %%", busy, busy_min);
  if (shares[0] < be_min)
    VDL_ERROR("the best-effort class of share 0 sent %.1f %% of the line, below %.0f %%", shares[0], be_min);

  for (Lane* l : lanes) expect_lane(b, *l);
  if (ok) {
    for (Lane* l : lanes) {
      expect_qp(b, 0, l->qp[0].qpn, VDL_QPS_RTS, -1);
      expect_qp(b, 1, l->qp[1].qpn, VDL_QPS_RTS, -1);
    }
  }
  b.board.tx_hook = nullptr;
  return ok;
}

// A minimum class of share 0 beside a best-effort class of share 64

// The best-effort QP first sends four WRITEs alone. Then the minimum QP gets four and, delay
// cycles later, the best-effort QP four more. Both QPs must send within first_limit cycles of
// their doorbells, and everything must complete.
bool test_min_blocks(Bench& b) {
  if (!b.bring_up()) return false;
  set_classes(b, {{0, VDL_CLASS_MINIMUM, 0, 0}, {1, VDL_CLASS_BEST_EFFORT, 64, 0}});
  Lane minimum, best;
  if (!open_lane(b, minimum, 5, 9, true) || !open_lane(b, best, 6, 10, false, 1)) return false;
  vdl::Rng rng = b.world->rng.fork(7);
  size_t count = size_t(b.opt.num("count", 4));
  use_lane(b, minimum);
  minimum.flow = make_flow(b, 0, count, rng.fork(1));
  minimum.has_flow = true;
  use_lane(b, best);
  best.flow = make_flow(b, 0, 2 * count, rng.fork(2));
  best.has_flow = true;
  uint64_t first_limit = uint64_t(b.opt.num("first_limit", 20000));
  uint64_t delay = uint64_t(b.opt.num("delay", 3000));

  LineCount line;
  line.attach(b);
  bool ok = true;

  // Best effort alone
  post_lane(b, best, count);
  uint64_t end = b.world->cycle + uint64_t(b.opt.num("drain_limit", 200000));
  while (b.board.outstanding(0, best.qp[0].qpn, false) && b.world->cycle < end) b.world->run(64);
  if (b.board.outstanding(0, best.qp[0].qpn, false)) {
    VDL_ERROR("the best-effort QP %u did not complete its first %zu WRITEs alone", best.qp[0].qpn, count);
    ok = false;
  }

  // Minimum of share 0, then best effort again
  uint64_t best_before = frames_of(line, best);
  post_lane(b, minimum, count);
  uint64_t minimum_rung = b.world->cycle;
  b.world->run(delay);
  post_lane(b, best, count);
  uint64_t best_rung = b.world->cycle;
  b.world->run(first_limit - delay);
  uint64_t minimum_frames = frames_of(line, minimum), best_frames = frames_of(line, best) - best_before;
  std::printf("share 0 minimum: %llu frames of the minimum QP within %llu cycles, %llu of the best-effort QP within "
              "%llu cycles\n",
              (unsigned long long)minimum_frames, (unsigned long long)(b.world->cycle - minimum_rung),
              (unsigned long long)best_frames, (unsigned long long)(b.world->cycle - best_rung));
  if (!minimum_frames)
    VDL_ERROR("the minimum QP %u of share 0 sent no frame within %llu cycles of its doorbell", minimum.qp[0].qpn,
              (unsigned long long)first_limit);
  if (!best_frames)
    VDL_ERROR("the best-effort QP %u sent no frame within %llu cycles of its second doorbell", best.qp[0].qpn,
              (unsigned long long)(first_limit - delay));
  if (!minimum_frames || !best_frames) ok = false;
  if (ok) ok = run_out(b, uint64_t(b.opt.num("drain_limit", 200000)));
  if (ok) b.quiesce(2000);

  expect_lane(b, minimum);
  expect_lane(b, best);
  if (ok) {
    for (Lane* l : {&minimum, &best}) {
      expect_qp(b, 0, l->qp[0].qpn, VDL_QPS_RTS, -1);
      expect_qp(b, 1, l->qp[1].qpn, VDL_QPS_RTS, -1);
    }
  }
  b.board.tx_hook = nullptr;
  return ok;
}

// The MSN of ACKs after a hole is filled

// a sends a WRITE ONLY at PSN p and a SEND ONLY at p+1, and the first copy of the WRITE is
// lost, so the SEND arrives ahead. Once the resend fills the hole, a WRITE, a SEND and a WRITE
// follow one at a time. Every ACK of b must carry the number of SEND and WRITE-with-immediate
// messages whose last PSN is below its cumulative PSN: 1 after the third message, 2 after the
// fifth.
bool test_msn_after_hole(Bench& b) {
  if (!b.bring_up()) return false;
  Lane lane;
  if (!open_lane(b, lane, 5, 9, true)) return false;
  vdl::Rng rng = b.world->rng.fork(7);
  uint32_t length = uint32_t(b.opt.num("length", 100));
  Flow& f = lane.flow;
  f.from = 0;
  uint32_t pd = lane.qp[0].pd;
  f.src = b.host[0]->create_region(8192, pd, VDL_RIGHT_LOCAL_READ, false, rng.below(4096), false);
  f.dst = b.host[1]->create_region(8192, pd, VDL_RIGHT_REMOTE_WRITE | VDL_RIGHT_LOCAL_WRITE, false, rng.below(4096),
                                   true);
  for (const vdl::Segment& s : f.src.translate(f.src.va, f.src.length))
    b.endpoint[0]->memory().fill_random(s.phys, s.length, rng.next());
  const uint8_t ops[] = {VDL_WOP_WRITE, VDL_WOP_SEND, VDL_WOP_WRITE, VDL_WOP_SEND, VDL_WOP_WRITE};
  for (size_t i = 0; i < 5; i++) {
    Message m;
    m.opcode = ops[i];
    m.length = length;
    m.src = f.src.va + 256 * i;
    m.dst = f.dst.va + 1024 * i;
    f.messages.push_back(m);
  }
  lane.has_flow = true;

  // Single-packet messages, so message i is at PSN p+i
  uint32_t first = lane.qp[0].send_psn;
  auto counted_below = [&](uint32_t epsn) {
    uint32_t n = 0;
    for (size_t i = 0; i < f.messages.size(); i++)
      if ((f.messages[i].opcode == VDL_WOP_SEND || f.messages[i].opcode == VDL_WOP_WRITE_IMM) &&
          psn_before(psn_add(first, int(i)), epsn)) n++;
    return n;
  };

  bool dropped = false;
  b.world->link[0]->rule = [&](const vdl::Packet& p) {
    if (!dropped && p.qpn == lane.qp[1].qpn && p.psn == first && vdl::is_write(p.opcode)) {
      dropped = true;
      return Link::Verdict::kDrop;
    }
    return Link::Verdict::kPass;
  };
  struct Ack {
    uint32_t psn, msn;
    uint64_t cycle;
  };
  std::vector<Ack> acks;
  b.board.tx_hook = [&](int side, const vdl::Packet& p, uint64_t cycle) {
    if (side == 1 && p.opcode == vdl::kAck && p.qpn == lane.qp[0].qpn) acks.push_back({p.psn, p.msn, cycle});
  };

  // Messages 0 and 1 together, then one at a time after the earlier ones completed
  uint64_t limit = uint64_t(b.opt.num("drain_limit", 200000));
  uint64_t gap = uint64_t(b.opt.num("gap", 2000));
  bool ok = true;
  for (size_t batch : {2, 1, 1, 1}) {
    post_lane(b, lane, batch);
    ok = run_out(b, limit);
    if (!ok) break;
    b.world->run(gap);
  }
  if (!dropped) VDL_ERROR("the first copy of the WRITE at PSN 0x%06x was never seen on the link", first);
  if (ok) b.quiesce(2000);

  // Every ACK against the count below its cumulative PSN
  std::map<uint32_t, uint32_t> last_msn;
  for (const Ack& a : acks) {
    uint32_t want = counted_below(a.psn);
    last_msn[a.psn] = a.msn;
    if (a.msn != want)
      VDL_ERROR("b's ACK of cumulative PSN p+%u at cycle %llu carries MSN %u, expected %u",
                vdl::psn_diff(a.psn, first), (unsigned long long)a.cycle, a.msn, want);
  }
  for (uint32_t at : {3u, 5u}) {
    uint32_t epsn = psn_add(first, int(at));
    if (!last_msn.count(epsn)) VDL_ERROR("b sent no ACK of cumulative PSN p+%u", at);
  }
  std::printf("msn after hole: %zu ACKs of b, MSN %d at p+3 (expected 1) and %d at p+5 (expected 2)\n", acks.size(),
              last_msn.count(psn_add(first, 3)) ? int(last_msn[psn_add(first, 3)]) : -1,
              last_msn.count(psn_add(first, 5)) ? int(last_msn[psn_add(first, 5)]) : -1);

  expect_lane(b, lane);
  if (ok) {
    check_state(b, 0, VDL_QPS_RTS);
    check_state(b, 1, VDL_QPS_RTS);
  }
  b.board.tx_hook = nullptr;
  b.world->link[0]->rule = nullptr;
  return ok;
}

}  // namespace

bool run_share0_test(const std::string& test, Bench& b, bool* ok) {
  if (test == "share0_be_alone")
    *ok = test_be_alone(b);
  else if (test == "share0_be_beside")
    *ok = test_be_beside(b);
  else if (test == "share0_min_blocks")
    *ok = test_min_blocks(b);
  else if (test == "msn_after_hole")
    *ok = test_msn_after_hole(b);
  else
    return false;
  return true;
}

}  // namespace tb
