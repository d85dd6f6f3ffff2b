// Top-level tests of a class share written while its class is being refilled
#include <algorithm>
#include <functional>
#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

#include "tb_lanes.h"
#include "vdl_regs.h"

namespace tb {

namespace {

constexpr double kLineBytesPerCycle = 12500.0 / 384.0;
constexpr int kClasses = 8;
constexpr uint64_t kShareBytes = 64;
constexpr uint64_t kLongestFrame = 4230;
constexpr uint64_t kQueuedBytes = 36864;

uint32_t class_type(Bench& b) {
  std::string type = b.opt.str("type", "min");
  if (type == "be") return VDL_CLASS_BEST_EFFORT;
  if (type != "min") VDL_ERROR("unknown class type %s, expected min or be", type.c_str());
  return VDL_CLASS_MINIMUM;
}

// Every class off at both ends but the fast and the bulk class
void set_classes(Bench& b, uint32_t type, int fast, uint32_t fast_share, int bulk, uint32_t bulk_share) {
  for (int side = 0; side < 2; side++) {
    Endpoint& e = *b.endpoint[side];
    for (int c = 0; c < kClasses; c++) e.reg_write(VDL_REG_CLASS_CFG(c), VDL_CLASS_CFG_WORD(VDL_CLASS_OFF, 0));
    e.reg_write(VDL_REG_CLASS_CFG(fast), VDL_CLASS_CFG_WORD(type, fast_share));
    e.reg_write(VDL_REG_CLASS_CFG(bulk), VDL_CLASS_CFG_WORD(type, bulk_share));
  }
}

// A QP pair from a to b in class cls at the given MTU
bool open_pair(Bench& b, Lane& lane, uint32_t qpn_a, uint32_t qpn_b, int cls, uint32_t mtu) {
  uint32_t qpns[2] = {qpn_a, qpn_b};
  uint32_t psn = uint32_t(b.opt.num("psn_ab", 0x100)) + 0x800 * qpn_a;
  for (int s = 0; s < 2; s++) {
    vdl::QpConfig& c = lane.qp[s];
    c = vdl::QpConfig();
    c.qpn = qpns[s];
    c.remote_qpn = qpns[1 - s];
    c.dst_mac = b.host_config[1 - s].mac;
    c.dst_ip = b.host_config[1 - s].ip;
    c.src_port = uint16_t(0xC000 + qpns[s]);
    c.sq_log = int(b.opt.num("sq_log", 6));
    c.rq_log = int(b.opt.num("rq_log", 8));
    c.mtu_code = 0;
    while ((256u << c.mtu_code) < mtu) c.mtu_code++;
    c.cls = cls;
    c.send_cq = 0;
    c.recv_cq = 1;
    c.pd = uint32_t(b.opt.num("pd", 7));
    c.ack_count = int(b.opt.num("ack_count", 2));
    c.ack_time = int(b.opt.num("ack_time", 2));
  }
  lane.qp[0].send_psn = lane.qp[1].recv_psn = psn & vdl::kPsnMask;
  lane.qp[1].send_psn = lane.qp[0].recv_psn = (psn + 0x400) & vdl::kPsnMask;
  for (int s = 0; s < 2; s++)
    if (b.host[s]->setup_qp(lane.qp[s]) != VDL_CST_OK) return false;
  return true;
}

// count WRITEs of length bytes from a to b, each to its own place
void write_flow(Bench& b, Lane& lane, size_t count, uint32_t length, vdl::Rng rng) {
  Flow& f = lane.flow;
  f.from = 0;
  bool page_2m = b.opt.str("page", "4k") == "2m";
  uint32_t pd = lane.qp[0].pd;
  f.src = b.host[0]->create_region(length + 8192, pd, VDL_RIGHT_LOCAL_READ, page_2m, rng.below(4096), false);
  f.dst = b.host[1]->create_region(count * (uint64_t(length) + 128) + 4096, pd,
                                   VDL_RIGHT_REMOTE_WRITE | VDL_RIGHT_LOCAL_WRITE, page_2m, rng.below(4096), true);
  for (const vdl::Segment& s : f.src.translate(f.src.va, f.src.length))
    b.endpoint[0]->memory().fill_random(s.phys, s.length, rng.next());
  uint64_t cursor = f.dst.va;
  for (size_t i = 0; i < count; i++) {
    Message m;
    m.length = length;
    m.src = f.src.va + rng.below(8193);
    m.dst = cursor;
    cursor += length + rng.below(128);
    f.messages.push_back(m);
  }
  lane.has_flow = true;
}

// Frames of the two QPs as they leave a
struct LineWatch {
  uint32_t fast_qpn = 0, bulk_qpn = 0;
  uint64_t fast_frames = 0, fast_last = 0;
  uint64_t bulk_frames = 0, bulk_last = 0;

  void attach(Bench& b) {
    b.board.tx_hook = [this](int side, const vdl::Packet& p, uint64_t cycle) {
      if (side != 0 || vdl::is_ack_or_nak(p.opcode)) return;
      if (p.qpn == fast_qpn) {
        fast_frames++;
        fast_last = cycle;
      } else if (p.qpn == bulk_qpn) {
        bulk_frames++;
        bulk_last = cycle;
      }
    };
  }
};

bool wait_for(Bench& b, const std::function<bool()>& done, uint64_t limit, const char* what) {
  uint64_t end = b.world->cycle + limit;
  while (!done() && !b.world->stopped) {
    if (b.world->cycle >= end) {
      VDL_ERROR("watchdog: %s did not happen within %llu cycles", what, (unsigned long long)limit);
      return false;
    }
    b.world->tick();
  }
  return !b.world->stopped;
}

// A share write that meets a refill
//
// Class A of share 255 and class B of share 1 are the only classes, both of one type. QP Y of B
// keeps 1 MB WRITEs at a 1 KB MTU posted, so B alone is refilled after nearly every frame, with 16
// or 32 quanta of 64 bytes. Each trial writes share 255 to B at a, delay cycles after the last beat
// of one of Y's frames, and gap cycles later QP X of A posts one WRITE. Once it completes B goes
// back to share 1, and we let settle frames of Y pass so that B has spent its larger quantum
// before the next delay is tried.
//
// Bound on X's time from its post to the end of its last frame. Before any refill after the write
// B's deficit is above minus one of Y's frames (1,158 bytes), so whichever share the refill uses,
// it gives B at most 16,320 bytes. A's deficit is above minus one of X's frames (4,230 bytes) and
// its quantum is the same, so X's N frames need at most R = ceil(N x 4,230 / 16,320) refills. The
// transmit queue is in order, and once A has work the line carries only these bytes up to the end
// of X's last frame:
//   frames of Y already granted, below 36,864 bytes plus one frame
//   frames of Y granted later, at most one quantum, R more and one frame of overdraw
//   the N frames of X
// For a 32 KB WRITE that is 138,300 bytes, or 4,249 cycles at 12,500 / 384 bytes a cycle. We add
// slack cycles for X's doorbell and WQE read and for the line to wait on X's payload, at host reads
// of up to 100 cycles. The reference model has no classes and serves lower QPNs first, so X, the
// lower QPN, goes first there and its twin checks only the harness.
bool test_before_refill(Bench& b) {
  if (!b.bring_up()) return false;
  uint32_t type = class_type(b);
  int fast_class = int(b.opt.num("fast_class", 2));
  int bulk_class = int(b.opt.num("bulk_class", 5));
  uint32_t fast_share = 255, bulk_share = uint32_t(b.opt.num("bulk_share", 1));
  uint32_t fast_mtu = uint32_t(b.opt.num("fast_mtu", 4096)), bulk_mtu = uint32_t(b.opt.num("bulk_mtu", 1024));
  uint32_t fast_size = uint32_t(b.opt.num("fast_size", 32768)), bulk_size = uint32_t(b.opt.num("bulk_size", 1 << 20));
  int64_t delay_first = b.opt.num("delay_first", 0), delay_last = b.opt.num("delay_last", 67);
  uint64_t gap = uint64_t(b.opt.num("gap", 20));
  uint64_t settle = uint64_t(b.opt.num("settle", 16));
  uint64_t slack = uint64_t(b.opt.num("slack", 600));
  size_t depth = size_t(b.opt.num("depth", 2));
  size_t trials = size_t(delay_last - delay_first + 1);
  set_classes(b, type, fast_class, fast_share, bulk_class, bulk_share);

  Lane fast, bulk;
  if (!open_pair(b, fast, 5, 9, fast_class, fast_mtu) || !open_pair(b, bulk, 6, 10, bulk_class, bulk_mtu))
    return false;
  vdl::Rng rng = b.world->rng.fork(7);
  write_flow(b, fast, trials, fast_size, rng.fork(1));
  write_flow(b, bulk, size_t(b.opt.num("bulk_count", 16)), bulk_size, rng.fork(2));

  // Bound
  uint64_t quantum = kShareBytes * fast_share;
  uint64_t bulk_frame = vdl::wire_bytes(bulk_mtu + size_t(vdl::kMinFrame));
  uint64_t fast_frames = (fast_size + fast_mtu - 1) / fast_mtu;
  uint64_t fast_wire = 0;
  for (uint64_t k = 0; k < fast_frames; k++)
    fast_wire += vdl::wire_bytes(std::min<uint64_t>(fast_mtu, fast_size - k * fast_mtu) + size_t(vdl::kMinFrame));
  uint64_t refills = (fast_frames * kLongestFrame + quantum - 1) / quantum;
  uint64_t ahead = kQueuedBytes + bulk_frame;
  uint64_t beside = quantum + refills * quantum + bulk_frame;
  uint64_t bound = uint64_t(double(ahead + beside + fast_wire) / kLineBytesPerCycle + 0.5) + slack;

  LineWatch line;
  line.fast_qpn = fast.qp[1].qpn;
  line.bulk_qpn = bulk.qp[1].qpn;
  line.attach(b);
  Endpoint& a = *b.endpoint[0];
  auto keep_bulk = [&] {
    size_t open = b.board.outstanding(0, bulk.qp[0].qpn, false);
    if (open < depth) post_lane(b, bulk, depth - open);
  };

  // Y alone until B runs on its small share
  keep_bulk();
  bool ok = wait_for(b, [&] { return line.bulk_frames >= settle; }, 100000, "the first frames of Y");

  uint64_t trials_start = b.world->cycle;
  uint64_t worst = 0;
  int64_t worst_delay = -1;
  size_t over = 0;
  bool starved = false;
  std::string slow, times;
  for (int64_t delay = delay_first; ok && delay <= delay_last; delay++) {
    keep_bulk();
    uint64_t from = line.bulk_frames;
    ok = wait_for(b, [&] { return line.bulk_frames >= from + settle; }, 100000, "frames of Y at share 1");
    if (!ok) break;

    // Share write, then X's WRITE
    uint64_t write_at = line.bulk_last + 1 + uint64_t(delay);
    b.world->run(write_at - b.world->cycle);
    a.reg_write(VDL_REG_CLASS_CFG(bulk_class), VDL_CLASS_CFG_WORD(type, fast_share));
    if (b.world->cycle < write_at + gap) b.world->run(write_at + gap - b.world->cycle);
    uint64_t posted_at = b.world->cycle;
    uint64_t frames_before = line.fast_frames;
    post_lane(b, fast, 1);
    ok = wait_for(b, [&] {
      return line.fast_frames >= frames_before + fast_frames && !b.board.outstanding(0, fast.qp[0].qpn, false);
    }, 200000, "completion of X's WRITE");
    if (!ok) break;
    uint64_t cycles = line.fast_last - posted_at + 1;
    times += (times.empty() ? "" : " ") + std::to_string(cycles);
    if (cycles > worst) {
      worst = cycles;
      worst_delay = delay;
    }
    if (cycles > bound) {
      over++;
      char text[48];
      std::snprintf(text, sizeof text, "%s%lld (%llu)", slow.empty() ? "" : ", ", (long long)delay,
                    (unsigned long long)cycles);
      slow += text;
      VDL_ERROR("delay %lld: X's %u bytes took %llu cycles from the post to the end of the last frame, above %llu",
                (long long)delay, fast_size, (unsigned long long)cycles, (unsigned long long)bound);
    }
    if (!b.board.outstanding(0, bulk.qp[0].qpn, false)) starved = true;
    a.reg_write(VDL_REG_CLASS_CFG(bulk_class), VDL_CLASS_CFG_WORD(type, bulk_share));
  }
  if (starved) VDL_ERROR("Y had no WRITE open at the end of a trial, so class B was not backlogged");
  if (ok && bulk.flow.done()) VDL_ERROR("Y ran out of WRITEs, raise bulk_count");

  std::printf("trial cycles at each delay: %s\n", times.c_str());
  uint64_t trials_end = b.world->cycle;
  bool model = !a.is_rtl();
  std::printf("TARGET %s: %s classes of share %u and %u, the second written to %u at delays %lld to %lld; X's %u "
              "bytes worst %llu cycles from the post to the end of the last frame, at delay %lld (bound %llu%s), "
              "%zu trials over%s%s, make test (%s)\n",
              b.name.c_str(), type == VDL_CLASS_MINIMUM ? "minimum" : "best-effort", fast_share, bulk_share,
              fast_share, (long long)delay_first, (long long)delay_last, fast_size, (unsigned long long)worst,
              (long long)worst_delay, (unsigned long long)bound, model ? ", the model ignores classes" : "", over,
              slow.empty() ? "" : ": ", slow.c_str(), b.name.c_str());

  // Y's open WRITEs run out before the data is checked
  if (ok) ok = wait_for(b, [&] { return b.board.outstanding_total() == 0; }, 200000, "completion of Y's WRITEs");
  std::printf("trials from cycle %llu to %llu, Y's last WRITE done at %llu\n", (unsigned long long)trials_start,
              (unsigned long long)trials_end, (unsigned long long)b.world->cycle);
  b.board.tx_hook = nullptr;
  if (ok) b.quiesce(2000);
  for (Lane* l : {&fast, &bulk}) {
    expect_memory(b, l->flow, [ok](size_t) { return ok; });
    if (ok) {
      expect_qp(b, 0, l->qp[0].qpn, VDL_QPS_RTS, -1);
      expect_qp(b, 1, l->qp[1].qpn, VDL_QPS_RTS, -1);
    }
  }
  return ok;
}

}  // namespace

bool run_sharewrite_test(const std::string& test, Bench& b, bool* ok) {
  if (test == "share_write_before_refill")
    *ok = test_before_refill(b);
  else
    return false;
  return true;
}

}  // namespace tb
