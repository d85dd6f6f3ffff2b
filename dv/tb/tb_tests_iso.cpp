// Top-level tests of byte sharing among QPs of mixed MTU
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "tb_cover.h"
#include "tb_lanes.h"
#include "vdl_regs.h"

namespace tb {

namespace {

constexpr double kLineBytesPerCycle = 12500.0 / 384.0;
constexpr double kCoreGhz = 0.384;
constexpr uint64_t kQuantum = 4230;
constexpr uint64_t kSourceBytes = 65536;

double jain(const std::vector<double>& x) {
  double sum = 0, squares = 0;
  for (double v : x) {
    sum += v;
    squares += v * v;
  }
  return squares > 0 ? sum * sum / (double(x.size()) * squares) : 0;
}

void set_class(Bench& b, int cls, uint32_t type, uint32_t share) {
  for (int side = 0; side < 2; side++) b.endpoint[side]->reg_write(VDL_REG_CLASS_CFG(cls), VDL_CLASS_CFG_WORD(type, share));
}

// A QP pair from a to b with its own MTU and class. b's QP only receives.
bool open_pair(Bench& b, Lane& lane, uint32_t qpn_a, uint32_t qpn_b, uint32_t mtu, int cls, uint32_t psn) {
  uint32_t qpns[2] = {qpn_a, qpn_b};
  for (int s = 0; s < 2; s++) {
    vdl::QpConfig& c = lane.qp[s];
    c = vdl::QpConfig();
    c.qpn = qpns[s];
    c.remote_qpn = qpns[1 - s];
    c.dst_mac = b.host_config[1 - s].mac;
    c.dst_ip = b.host_config[1 - s].ip;
    c.src_port = uint16_t(0xC000 + qpns[s]);
    c.sq_log = int(b.opt.num("sq_log", 6));
    c.rq_log = 2;
    c.mtu_code = 0;
    while ((256u << c.mtu_code) < mtu) c.mtu_code++;
    c.cls = cls;
    c.send_cq = 0;
    c.recv_cq = 1;
    c.pd = 7;
  }
  lane.qp[0].send_psn = lane.qp[1].recv_psn = psn & vdl::kPsnMask;
  lane.qp[1].send_psn = lane.qp[0].recv_psn = (psn + 0x1000) & vdl::kPsnMask;
  for (int s = 0; s < 2; s++)
    if (b.host[s]->setup_qp(lane.qp[s]) != VDL_CST_OK) return false;
  return true;
}

// A backlogged WRITE stream from a to b over one QP pair
struct Stream {
  Lane lane;
  Buffer src;
  Buffer* dst = nullptr;
  uint32_t length = 0;
  size_t depth = 4;
  bool feed = false;
  std::function<uint64_t(uint64_t)> place;  // destination address of the nth message

  struct Sent {
    uint64_t src, dst;
    uint32_t length;
  };
  std::vector<Sent> sent;

  // Wire and payload bytes of a's frames in the measured window
  uint64_t wire_bytes = 0;
  uint64_t payload = 0;
  uint64_t frames = 0;

  uint32_t qpn_a() const { return lane.qp[0].qpn; }
  uint32_t qpn_b() const { return lane.qp[1].qpn; }
};

class Streams {
 public:
  explicit Streams(Bench& bench) : b(bench), rng(bench.world->rng.fork(23)) {}
  ~Streams() {
    b.board.tx_hook = nullptr;
    b.board.cqe_hook = nullptr;
  }

  Stream& add(uint32_t qpn_a, uint32_t qpn_b, uint32_t mtu, int cls, uint32_t length, size_t depth) {
    streams.emplace_back();
    Stream& s = streams.back();
    s.length = length;
    s.depth = depth;
    if (!open_pair(b, s.lane, qpn_a, qpn_b, mtu, cls, 0x100 + 0x40 * uint32_t(streams.size()))) failed = true;
    s.src = b.host[0]->create_region(kSourceBytes, 7, VDL_RIGHT_LOCAL_READ, false, rng.below(4096), false);
    for (const vdl::Segment& g : s.src.translate(s.src.va, s.src.length))
      b.endpoint[0]->memory().fill_random(g.phys, g.length, rng.next());
    return s;
  }

  void post(Stream& s) {
    uint64_t n = s.sent.size();
    Stream::Sent m;
    m.length = s.length;
    m.src = s.src.va + (n * s.length) % (kSourceBytes - s.length + 1);
    m.dst = s.place(n);
    SendWqe w;
    w.opcode = VDL_WOP_WRITE;
    w.length = m.length;
    w.laddr = m.src;
    w.lkey = s.src.key;
    w.raddr = m.dst;
    w.rkey = s.dst->key;
    ExpectedCqe e;
    e.opcode = VDL_COP_WRITE;
    e.cq = 0;
    e.wqe_index = b.host[0]->post_send(s.qpn_a(), w);
    b.board.expect(0, s.qpn_a(), false, e);
    s.sent.push_back(m);
  }

  void feed() {
    for (Stream& s : streams) {
      if (!s.feed || b.world->stopped) continue;
      bool posted = false;
      while (b.board.outstanding(0, s.qpn_a(), false) < s.depth && b.host[0]->sq_space(s.qpn_a())) {
        post(s);
        posted = true;
      }
      if (posted) b.host[0]->ring_sq(s.qpn_a());
    }
  }

  bool run_to(uint64_t end) {
    uint64_t stall_limit = uint64_t(b.opt.num("stall_limit", 100000));
    b.board.last_progress = b.world->cycle;
    while (b.world->cycle < end) {
      if (b.world->stopped) return false;
      feed();
      b.world->run(64);
      if (b.world->cycle - b.board.last_progress > stall_limit) {
        VDL_ERROR("hang: no new data, ACK or completion for %llu cycles (%zu WQEs outstanding)",
                  (unsigned long long)stall_limit, b.board.outstanding_total());
        b.world->stopped = true;
        return false;
      }
    }
    return true;
  }

  bool drain(uint64_t limit) {
    for (Stream& s : streams) s.feed = false;
    std::vector<Lane*> lanes;
    for (Stream& s : streams) lanes.push_back(&s.lane);
    bool ok = drive_lanes(b, lanes, limit);
    if (ok) b.quiesce(2000);
    return ok;
  }

  void expect_memory() {
    for (const Stream& s : streams) {
      for (const Stream::Sent& m : s.sent) {
        vdl::Bytes data = s.src.read(b.endpoint[0]->memory(), m.src, m.length);
        uint64_t at = 0;
        for (const vdl::Segment& g : s.dst->translate(m.dst, m.length)) {
          b.board.expect_bytes(1, g.phys, vdl::Bytes(data.begin() + long(at), data.begin() + long(at + g.length)));
          at += g.length;
        }
      }
    }
  }

  int stream_of_b(uint32_t qpn) const {
    for (size_t i = 0; i < streams.size(); i++)
      if (streams[i].qpn_b() == qpn) return int(i);
    return -1;
  }

  Bench& b;
  vdl::Rng rng;
  std::deque<Stream> streams;
  bool failed = false;
};

// Byte sharing among backlogged QPs of one class

// Every QP of one minimum class writes from a to b at its own MTU, with four 16 KB WRITEs kept
// posted. Wire bytes per QP are counted on a's port over the measured window.
bool test_mtu_shares(Bench& b) {
  if (!b.bring_up()) return false;
  std::vector<int64_t> mtus = b.opt.list("qp_mtus");
  uint64_t warmup = uint64_t(b.opt.num("warmup", 20000));
  uint64_t cycles = uint64_t(b.opt.num("measure", 200000));
  uint32_t length = uint32_t(b.opt.num("length", 16384));
  size_t depth = size_t(b.opt.num("depth", 4));
  bool bound = b.opt.num("bind", 1) != 0;
  double jain_min = b.opt.real("jain_min", 0.98);
  double busy_min = b.opt.real("busy_min", 95.0);
  if (mtus.empty()) {
    VDL_ERROR("the test needs --qp_mtus");
    return false;
  }
  set_class(b, 0, VDL_CLASS_MINIMUM, uint32_t(b.opt.num("share", 255)));

  // One destination region at b, handed out to the QPs in 128 KB chunks
  uint64_t chunk = 131072;
  uint64_t dst_bytes = uint64_t(double(warmup + cycles + 100000) * kLineBytesPerCycle) + mtus.size() * 2 * chunk;
  Streams f(b);
  Buffer dst = b.host[1]->create_region(dst_bytes, 7, VDL_RIGHT_LOCAL_WRITE | VDL_RIGHT_REMOTE_WRITE, false,
                                        f.rng.below(4096), true);
  uint64_t cursor = dst.va;
  for (size_t i = 0; i < mtus.size(); i++) {
    Stream& s = f.add(uint32_t(10 + i), uint32_t(110 + i), uint32_t(mtus[i]), 0, length, depth);
    s.dst = &dst;
    s.feed = true;
    auto next = std::make_shared<uint64_t>(0);
    auto end = std::make_shared<uint64_t>(0);
    s.place = [&, next, end, length, chunk](uint64_t) {
      if (*next + length > *end) {
        *next = cursor;
        *end = cursor + chunk;
        cursor += chunk;
        if (cursor > dst.va + dst.length) {
          VDL_ERROR("the destination region at b is full");
          b.world->stopped = true;
        }
      }
      uint64_t at = *next;
      *next += length;
      return at;
    };
  }
  if (f.failed) return false;

  uint64_t first_data = 0, window_start = UINT64_MAX, window_end = UINT64_MAX, line_bytes = 0;
  b.board.tx_hook = [&](int side, const vdl::Packet& p, uint64_t cycle) {
    if (side != 0) return;
    if (!vdl::is_ack_or_nak(p.opcode) && !first_data) first_data = cycle;
    if (cycle < window_start || cycle >= window_end) return;
    uint64_t wire = vdl::wire_bytes(p.payload.size() + size_t(vdl::kMinFrame));
    line_bytes += wire;
    int index = f.stream_of_b(p.qpn);
    if (index < 0 || !vdl::is_write(p.opcode)) return;
    Stream& s = f.streams[size_t(index)];
    s.wire_bytes += wire;
    s.payload += p.payload.size();
    s.frames++;
  };

  f.feed();
  if (!b.world->run_until([&] { return first_data != 0; }, 100000, "the first data frame")) return false;
  window_start = first_data + warmup;
  window_end = window_start + cycles;
  bool ok = f.run_to(window_end);
  if (ok) ok = f.drain(uint64_t(b.opt.num("drain_limit", 600000)));

  // Shares of the window
  std::vector<double> bytes;
  double total = 0;
  for (const Stream& s : f.streams) {
    bytes.push_back(double(s.wire_bytes));
    total += double(s.wire_bytes);
  }
  double average = total / double(bytes.size());
  double index = jain(bytes);
  double busy = 100.0 * double(line_bytes) / (double(cycles) * kLineBytesPerCycle);
  std::printf("%-8s %-6s %-10s %-12s %-12s %-10s\n", "QP of a", "MTU", "frames", "wire bytes", "from average",
              "Gb/s");
  for (const Stream& s : f.streams) {
    std::printf("%-8u %-6u %-10llu %-12llu %+-12.0f %-10.2f\n", s.qpn_a(), s.lane.qp[0].mtu(),
                (unsigned long long)s.frames, (unsigned long long)s.wire_bytes, double(s.wire_bytes) - average,
                double(s.payload) * 8 * kCoreGhz / double(cycles));
  }
  std::printf("measured window: cycles %llu to %llu, a's port %.1f %% busy\n", (unsigned long long)window_start,
              (unsigned long long)window_end, busy);

  if (!bound) {
    // Packet rate of the QPs alone, a figure with no bound
    for (const Stream& s : f.streams) {
      double per_kilocycle = 1000.0 * double(s.frames) / double(cycles);
      std::printf("TARGET %s QP %u at MTU %u alone with %zu QPs: %.2f packets per 1,000 cycles, %.2f Gb/s of "
                  "payload, %.2f Gb/s on the wire (figure only, no target), make test (%s)\n",
                  b.name.c_str(), s.qpn_a(), s.lane.qp[0].mtu(), f.streams.size(), per_kilocycle,
                  double(s.payload) * 8 * kCoreGhz / double(cycles),
                  double(s.wire_bytes) * 8 * kCoreGhz / double(cycles), b.name.c_str());
    }
  } else {
    double worst = 0;
    uint32_t worst_qpn = 0;
    for (const Stream& s : f.streams) {
      double off = double(s.wire_bytes) - average;
      if (std::fabs(off) > std::fabs(worst)) {
        worst = off;
        worst_qpn = s.qpn_a();
      }
    }
    std::printf("TARGET %s: Jain %.4f over %zu QPs of MTU 256 to 4,096 (target >= %.2f), worst QP %u %+.0f bytes "
                "from the class average (target within %llu, two quanta), line %.1f %% busy (target >= %.0f %%), "
                "make test (%s)\n",
                b.name.c_str(), index, bytes.size(), jain_min, worst_qpn, worst,
                (unsigned long long)(2 * kQuantum), busy, busy_min, b.name.c_str());
    if (index < jain_min) VDL_ERROR("Jain's index %.4f over wire bytes is below %.2f", index, jain_min);
    if (std::fabs(worst) > double(2 * kQuantum))
      VDL_ERROR("QP %u sent %+.0f wire bytes from the class average, more than two quanta (%llu)", worst_qpn, worst,
                (unsigned long long)(2 * kQuantum));
    if (busy < busy_min) VDL_ERROR("a's port was %.1f %% busy in the window, below %.0f %%", busy, busy_min);
  }
  if (!total) VDL_ERROR("no data frame left a in the measured window");

  f.expect_memory();
  if (ok) {
    for (const Stream& s : f.streams) {
      expect_qp(b, 0, s.qpn_a(), VDL_QPS_RTS, -1);
      expect_qp(b, 1, s.qpn_b(), VDL_QPS_RTS, -1);
    }
  }
  return ok;
}

}  // namespace

bool run_iso_test(const std::string& test, Bench& b, bool* ok) {
  if (test == "mtu_shares")
    *ok = test_mtu_shares(b);
  else
    return false;
  return true;
}

}  // namespace tb
