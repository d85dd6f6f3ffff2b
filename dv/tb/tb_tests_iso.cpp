// Top-level tests of byte sharing among QPs of mixed MTU and of receive isolation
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
constexpr uint32_t kEventNaks = 11;
constexpr uint32_t kEventDrop = 16;
constexpr uint64_t kSourceBytes = 65536;

const char* const kDropNames[] = {"NOT_READY", "FCS", "MAC", "ETHERTYPE", "IP_HEADER", "IP_CHECKSUM",
                                  "UDP_PORT", "LENGTH", "CRC", "OPCODE", "QPN", "BUFFER_FULL",
                                  "DUPLICATE", "OUTSIDE", "POOL", "QP_STATE"};

double jain(const std::vector<double>& x) {
  double sum = 0, squares = 0;
  for (double v : x) {
    sum += v;
    squares += v * v;
  }
  return squares > 0 ? sum * sum / (double(x.size()) * squares) : 0;
}

uint64_t class_counter(Bench& b, int side, int cls, uint32_t event) {
  Endpoint& e = *b.endpoint[side];
  e.reg_write(VDL_REG_CNT_INDEX, VDL_CNT_INDEX_CLASS(cls, event));
  uint64_t low = e.reg_read(VDL_REG_CNT_LO);
  return low | uint64_t(e.reg_read(VDL_REG_CNT_HI)) << 32;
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

// Region on physically contiguous memory, which never needs a page-list read
uint64_t g_contiguous = 0xE00000000ull;
uint32_t g_region = 3000;

Buffer contiguous_region(Bench& b, int side, uint64_t length, uint32_t rights, vdl::Rng& rng) {
  Buffer buf;
  buf.index = g_region++;
  buf.key = uint32_t(rng.below(1u << 20)) << 12 | buf.index;
  buf.pd = 7;
  buf.rights = rights;
  buf.va = 0x500000000000ull + (uint64_t(buf.index) << 32) + 64 * rng.below(64);
  buf.length = length;
  buf.contiguous = true;
  buf.phys_base = g_contiguous + (buf.va & 4095);
  g_contiguous += (length + 8191) / 4096 * 4096;
  vdl::CommandResult r = b.host[side]->command(VDL_CMD_WRITE_REGION,
                                               {{VDL_WR_ARG_INDEX, buf.index},
                                                {VDL_WR_ARG_KEY, buf.key},
                                                {VDL_WR_ARG_PD, buf.pd},
                                                {VDL_WR_ARG_RIGHTS, rights},
                                                {VDL_WR_ARG_VA_LO, uint32_t(buf.va)},
                                                {VDL_WR_ARG_VA_HI, uint32_t(buf.va >> 32)},
                                                {VDL_WR_ARG_LEN_LO, uint32_t(length)},
                                                {VDL_WR_ARG_LEN_HI, uint32_t(length >> 32)},
                                                {VDL_WR_ARG_PHYS_LO, uint32_t(buf.phys_base)},
                                                {VDL_WR_ARG_PHYS_HI, uint32_t(buf.phys_base >> 32)},
                                                {VDL_WR_ARG_MODE, VDL_REGION_VALID | VDL_REGION_CONTIGUOUS}});
  if (r.status != VDL_CST_OK) VDL_ERROR("side %d WRITE_REGION %u returned status %u", side, buf.index, r.status);
  if (rights & VDL_RIGHT_REMOTE_WRITE) b.board.allow_writes(side, buf.phys_base, buf.phys_base + length);
  return buf;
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
    b.board.rx_hook = nullptr;
    b.board.write_hook = nullptr;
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

// A minimum class whose only QP is held by its own loop beside a backlogged minimum class

// Class 0 has one QP that keeps its SQ full of single-packet WRITEs, and class 1 has QPs with
// long WRITEs at a large MTU, half the line each. The small QP cannot use every turn of its
// class, and every turn it cannot use must go to class 1, so a's port stays busy and class 1
// takes what class 0 leaves.
bool test_class_away(Bench& b) {
  if (!b.bring_up()) return false;
  uint32_t small_mtu = uint32_t(b.opt.num("small_mtu", 256));
  uint32_t small_size = uint32_t(b.opt.num("small_size", 256));
  size_t small_depth = size_t(b.opt.num("small_depth", 1 << b.opt.num("sq_log", 6)));
  int long_qps = int(b.opt.num("long_qps", 4));
  uint32_t long_mtu = uint32_t(b.opt.num("long_mtu", 4096));
  uint32_t long_size = uint32_t(b.opt.num("long_size", 65536));
  size_t long_depth = size_t(b.opt.num("long_depth", 2));
  std::vector<int64_t> shares = b.opt.list("shares");
  if (shares.size() != 2) shares = {128, 128};
  uint64_t warmup = uint64_t(b.opt.num("warmup", 10000));
  uint64_t cycles = uint64_t(b.opt.num("measure", 40000));
  double busy_min = b.opt.real("busy_min", 95.0);
  double long_min = b.opt.real("long_share_min", 60.0);
  set_class(b, 0, VDL_CLASS_MINIMUM, uint32_t(shares[0]));
  set_class(b, 1, VDL_CLASS_MINIMUM, uint32_t(shares[1]));

  // One destination region at b, handed out to the QPs in chunks
  Streams f(b);
  uint64_t chunk = std::max<uint64_t>(131072, 2 * uint64_t(long_size));
  uint64_t dst_bytes =
      uint64_t(double(warmup + cycles + 100000) * kLineBytesPerCycle) + uint64_t(long_qps + 1) * 2 * chunk;
  Buffer dst = b.host[1]->create_region(dst_bytes, 7, VDL_RIGHT_LOCAL_WRITE | VDL_RIGHT_REMOTE_WRITE, false,
                                        f.rng.below(4096), true);
  uint64_t cursor = dst.va;
  auto placed = [&](Stream& s) {
    uint32_t length = s.length;
    auto next = std::make_shared<uint64_t>(0);
    auto end = std::make_shared<uint64_t>(0);
    s.dst = &dst;
    s.feed = true;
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
  };
  placed(f.add(10, 110, small_mtu, 0, small_size, small_depth));
  for (int i = 0; i < long_qps; i++) placed(f.add(uint32_t(11 + i), uint32_t(111 + i), long_mtu, 1, long_size, long_depth));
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

  // Bytes of each class in the window
  double class_bytes[2] = {0, 0};
  std::vector<double> long_bytes;
  std::printf("%-8s %-6s %-6s %-10s %-12s %-10s\n", "QP of a", "class", "MTU", "frames", "wire bytes", "Gb/s");
  for (size_t i = 0; i < f.streams.size(); i++) {
    const Stream& s = f.streams[i];
    int cls = i == 0 ? 0 : 1;
    class_bytes[cls] += double(s.wire_bytes);
    if (cls == 1) long_bytes.push_back(double(s.wire_bytes));
    std::printf("%-8u %-6d %-6u %-10llu %-12llu %-10.2f\n", s.qpn_a(), cls, s.lane.qp[0].mtu(),
                (unsigned long long)s.frames, (unsigned long long)s.wire_bytes,
                double(s.wire_bytes) * 8 * kCoreGhz / double(cycles));
  }
  double total = class_bytes[0] + class_bytes[1];
  double busy = 100.0 * double(line_bytes) / (double(cycles) * kLineBytesPerCycle);
  double long_share = total > 0 ? 100.0 * class_bytes[1] / total : 0;
  std::printf("class_away %s: a's port %.1f %% busy (bound >= %.0f %%), class 0 %.1f %% and class 1 %.1f %% of the "
              "bytes (bound for class 1 >= %.0f %%), Jain %.4f over class 1, window cycles %llu to %llu, make test "
              "(%s)\n",
              b.name.c_str(), busy, busy_min, total > 0 ? 100.0 * class_bytes[0] / total : 0, long_share, long_min,
              jain(long_bytes), (unsigned long long)window_start, (unsigned long long)window_end, b.name.c_str());
  if (!total) VDL_ERROR("no data frame left a in the measured window");
  if (!f.streams.front().frames) VDL_ERROR("class 0 sent nothing in the window, so it never held a slot");
  if (busy < busy_min) VDL_ERROR("a's port was %.1f %% busy in the window, below %.0f %%", busy, busy_min);
  if (long_share < long_min)
    VDL_ERROR("class 1 had %.1f %% of the bytes in the window, below %.0f %%", long_share, long_min);

  f.expect_memory();
  if (ok) {
    for (const Stream& s : f.streams) {
      expect_qp(b, 0, s.qpn_a(), VDL_QPS_RTS, -1);
      expect_qp(b, 1, s.qpn_b(), VDL_QPS_RTS, -1);
    }
  }
  return ok;
}

// Receive isolation

// Slot n of a region whose 4 KB pages are read line by line from its page list. Consecutive slots
// skip a line, so the prefetch of the next line never serves the next message, and a line comes
// back only after every other line was used, long after the translation cache has let it go.
uint64_t missing_slot(const Buffer& region, uint64_t n, uint32_t length) {
  uint64_t lines = region.length / 32768;
  uint64_t pass = n / (lines / 2);
  uint64_t line = 2 * (n % (lines / 2)) + pass % 2;
  uint64_t page = (pass / 2) % 8;
  uint64_t part = (pass / 16) % (4096 / length);
  return (region.va & ~uint64_t(32767)) + line * 32768 + page * 4096 + part * length;
}

// Goodput of one QP from its completions in a window: the bytes after the first completion over
// the time from the first completion to the last, so the window's edges do not count
struct Completions {
  std::vector<uint64_t> at;
  double rate(uint64_t start, uint64_t end, uint32_t length) const {
    auto first = std::lower_bound(at.begin(), at.end(), start);
    auto last = std::lower_bound(at.begin(), at.end(), end);
    if (last - first < 2) return 0;
    return double(last - first - 1) * length / double(*(last - 1) - *first);
  }
};

// One QP of a streams WRITEs into a region of b whose every page needs a page-list read at b's host
// latency of 1,000 cycles, while eight paced QP pairs on contiguous regions carry traffic. The eight
// run alone first and then beside the slow QP, and their goodput is compared. The slow QP sends 4 KB
// messages of 1 KB packets, one page each, because a QP has at most 16 messages in flight and 16
// packets would never fill b's receive buffer. With --slow_qps=N there are N slow QPs, each with
// its own region.
bool test_rx_isolation(Bench& b) {
  if (!b.bring_up()) return false;
  int others = int(b.opt.num("others", 8));
  int slow_qps = int(b.opt.num("slow_qps", 1));
  uint32_t mtu = uint32_t(b.opt.num("mtu", 1024));
  uint32_t length = uint32_t(b.opt.num("length", 1024));
  uint32_t slow_length = uint32_t(b.opt.num("slow_length", 4096));
  uint32_t rate = uint32_t(b.opt.num("pace_rate", 10066));
  uint32_t burst = uint32_t(b.opt.num("pace_burst", 2048));
  uint64_t warmup = uint64_t(b.opt.num("warmup", 20000));
  uint64_t slow_warmup = uint64_t(b.opt.num("slow_warmup", 30000));
  uint64_t cycles = uint64_t(b.opt.num("measure", 100000));
  size_t slow_depth = size_t(b.opt.num("slow_depth", 32));
  double tolerance = b.opt.real("tolerance", 2.0);
  int quiet_class = 0, slow_class = 1;
  set_class(b, quiet_class, VDL_CLASS_MINIMUM, 128);
  set_class(b, slow_class, VDL_CLASS_MINIMUM, 128);

  Streams f(b);
  std::vector<Buffer> regions;
  regions.reserve(size_t(others + slow_qps));
  uint64_t other_bytes = uint64_t(double(warmup + slow_warmup + 2 * cycles + 200000) * kLineBytesPerCycle / 8);
  for (int i = 0; i < others; i++) {
    Stream& s = f.add(uint32_t(10 + i), uint32_t(110 + i), mtu, quiet_class, length, 4);
    regions.push_back(contiguous_region(b, 1, other_bytes, VDL_RIGHT_LOCAL_WRITE | VDL_RIGHT_REMOTE_WRITE, f.rng));
    s.dst = &regions.back();
    s.place = [&b, &s, length](uint64_t n) {
      if ((n + 1) * length > s.dst->length) {
        VDL_ERROR("the destination region of QP %u at b is full", s.qpn_b());
        b.world->stopped = true;
      }
      return s.dst->va + n * length;
    };
    s.feed = true;
    set_pacer(b, 0, s.qpn_a(), rate, burst);
  }
  std::vector<Stream*> slows;
  for (int k = 0; k < slow_qps; k++) {
    Stream& slow = f.add(uint32_t(40 + k), uint32_t(140 + k), mtu, slow_class, slow_length, slow_depth);
    regions.push_back(b.host[1]->create_region(uint64_t(b.opt.num("slow_region", 16 << 20)), 7,
                                               VDL_RIGHT_LOCAL_WRITE | VDL_RIGHT_REMOTE_WRITE, false, 0, true));
    slow.dst = &regions.back();
    slow.place = [&slow, slow_length](uint64_t n) {
      uint64_t slots = slow.dst->length / slow_length;
      if (n >= slots) VDL_ERROR("the slow QP's region at b has only %llu slots", (unsigned long long)slots);
      return missing_slot(*slow.dst, n % slots, slow_length);
    };
    slows.push_back(&slow);
  }
  if (f.failed) return false;
  auto slow_of = [&slows](uint32_t qpn, bool at_b) -> Stream* {
    for (Stream* s : slows)
      if ((at_b ? s->qpn_b() : s->qpn_a()) == qpn) return s;
    return nullptr;
  };

  // Completions of every QP at a, and what the slow QP sends
  std::map<uint32_t, Completions> done;
  b.board.cqe_hook = [&](int side, int, const Cqe& cqe) {
    if (side == 0 && cqe.opcode == VDL_COP_WRITE && cqe.status == 0) done[cqe.qpn].at.push_back(b.world->cycle);
  };
  // Packets of the slow QP that b took and has not yet written, from their arrival to the first write
  // into their slot. A packet that b drops is never written on that arrival.
  struct Slot {
    uint64_t arrived = 0;
    bool written = true;
  };
  std::map<uint64_t, std::pair<Stream*, uint64_t>> slot_at;  // 1 KB line of host memory to packet
  std::map<std::pair<Stream*, uint64_t>, Slot> slots;
  std::vector<std::pair<uint64_t, int>> held;
  b.board.rx_hook = [&](int side, const vdl::Packet& p, uint64_t cycle) {
    Stream* slow = side == 1 && vdl::is_write(p.opcode) ? slow_of(p.qpn, true) : nullptr;
    if (!slow) return;
    uint64_t n = vdl::psn_diff(p.psn, slow->lane.qp[0].send_psn);
    uint64_t packets = (slow_length + mtu - 1) / mtu;
    if (n / packets >= slow->sent.size()) return;
    slot_at[slow->dst->translate(slow->sent[n / packets].dst + n % packets * mtu, 1)[0].phys >> 10] = {slow, n};
    slots[{slow, n}].arrived = cycle;
    slots[{slow, n}].written = false;
  };
  b.board.write_hook = [&](int side, uint64_t address, uint64_t) {
    if (side != 1) return;
    auto found = slot_at.find(address >> 10);
    if (found == slot_at.end()) return;
    Slot& slot = slots[found->second];
    if (slot.written) return;
    slot.written = true;
    held.push_back({slot.arrived, 1});
    held.push_back({b.world->cycle, -1});
  };
  uint64_t first_data = 0, slow_frames = 0, slow_resent = 0;
  std::map<Stream*, uint32_t> slow_next, slow_acked;
  for (Stream* s : slows) slow_next[s] = slow_acked[s] = s->lane.qp[0].send_psn;
  uint32_t most_outstanding = 0;
  b.board.tx_hook = [&](int side, const vdl::Packet& p, uint64_t cycle) {
    if (side == 1 && p.opcode == vdl::kAck) {
      Stream* s = slow_of(p.qpn, false);
      if (s && vdl::psn_before(slow_acked[s], p.psn)) slow_acked[s] = p.psn;
    }
    if (side != 0 || !vdl::is_write(p.opcode)) return;
    if (!first_data) first_data = cycle;
    Stream* s = slow_of(p.qpn, true);
    if (!s) return;
    slow_frames++;
    if (p.flags & vdl::kFlagRetx) slow_resent++;
    if (!vdl::psn_before(p.psn, slow_next[s])) slow_next[s] = vdl::psn_add(p.psn, 1);
    most_outstanding = std::max(most_outstanding, vdl::psn_diff(slow_next[s], slow_acked[s]));
  };

  // The eight alone
  f.feed();
  if (!b.world->run_until([&] { return first_data != 0; }, 100000, "the first data frame")) return false;
  uint64_t alone_start = first_data + warmup, alone_end = alone_start + cycles;
  bool ok = f.run_to(alone_end);

  // The eight beside the slow QP
  uint64_t hits_before = b.endpoint[1]->reg_read(VDL_REG_XLATE_HITS);
  uint64_t misses_before = b.endpoint[1]->reg_read(VDL_REG_XLATE_MISSES);
  for (Stream* s : slows) s->feed = true;
  uint64_t beside_start = alone_end + slow_warmup, beside_end = beside_start + cycles;
  if (ok) ok = f.run_to(beside_start);
  uint64_t slow_frames_start = slow_frames;
  if (ok) ok = f.run_to(beside_end);
  uint64_t slow_frames_window = slow_frames - slow_frames_start;
  uint64_t hits = uint32_t(b.endpoint[1]->reg_read(VDL_REG_XLATE_HITS) - hits_before);
  uint64_t misses = uint32_t(b.endpoint[1]->reg_read(VDL_REG_XLATE_MISSES) - misses_before);
  if (ok) ok = f.drain(uint64_t(b.opt.num("drain_limit", 1000000)));

  // Goodput of each of the eight, alone and beside the slow QP
  double alone_sum = 0, beside_sum = 0, worst = 0;
  uint32_t worst_qpn = 0;
  std::printf("%-8s %-16s %-16s %-8s\n", "QP of a", "alone (Gb/s)", "beside (Gb/s)", "change");
  for (const Stream& s : f.streams) {
    if (slow_of(s.qpn_b(), true) == &s) continue;
    const Completions& c = done[s.qpn_a()];
    double alone = c.rate(alone_start, alone_end, length);
    double beside = c.rate(beside_start, beside_end, length);
    double change = alone > 0 ? 100.0 * (beside - alone) / alone : -100.0;
    std::printf("%-8u %-16.3f %-16.3f %+-8.2f\n", s.qpn_a(), alone * 8 * kCoreGhz, beside * 8 * kCoreGhz, change);
    alone_sum += alone;
    beside_sum += beside;
    if (std::fabs(change) > std::fabs(worst)) {
      worst = change;
      worst_qpn = s.qpn_a();
    }
  }
  double slow_rate = 0;
  for (Stream* s : slows) slow_rate += done[s->qpn_a()].rate(beside_start, beside_end, slow_length);
  std::sort(held.begin(), held.end());
  int holding = 0, most_held = 0;
  for (auto& [cycle, step] : held) most_held = std::max(most_held, holding += step);
  double total_change = alone_sum > 0 ? 100.0 * (beside_sum - alone_sum) / alone_sum : -100.0;

  // Drops at b by reason, the eight in class 0 and the slow QP in class 1
  std::vector<uint64_t> quiet_drops, slow_drops;
  for (uint32_t r = 0; r < uint32_t(vdl::kNumDropReasons); r++) {
    quiet_drops.push_back(class_counter(b, 1, quiet_class, kEventDrop + r));
    slow_drops.push_back(class_counter(b, 1, slow_class, kEventDrop + r));
  }
  std::string slow_list;
  for (uint32_t r = 0; r < uint32_t(vdl::kNumDropReasons); r++) {
    if (slow_drops[r]) slow_list += std::string(slow_list.empty() ? "" : ", ") + kDropNames[r] + " " + std::to_string(slow_drops[r]);
    if (quiet_drops[r])
      VDL_ERROR("b dropped %llu frames of the other QPs (class %d) with reason %s", (unsigned long long)quiet_drops[r],
                quiet_class, kDropNames[r]);
  }
  std::printf("%d slow QP%s from %u: %llu WRITE frames sent in the window (%.1f %% of the line, %llu resent in the run), "
              "goodput %.3f Gb/s, up to %u PSNs outstanding, at most %d of their packets taken by b and not yet written, b's drops %s, %llu NAKs, b's "
              "translation misses %llu of %llu in the window\n",
              slow_qps, slow_qps > 1 ? "s" : "", slows[0]->qpn_a(), (unsigned long long)slow_frames_window,
              100.0 * double(slow_frames_window * vdl::wire_bytes(mtu + size_t(vdl::kMinFrame))) /
                  (double(cycles) * kLineBytesPerCycle),
              (unsigned long long)slow_resent,
              slow_rate * 8 * kCoreGhz, most_outstanding, most_held, slow_list.empty() ? "none" : slow_list.c_str(),
              (unsigned long long)class_counter(b, 1, slow_class, kEventNaks), (unsigned long long)misses,
              (unsigned long long)(hits + misses));
  std::printf("TARGET %s: %d other QPs %.3f Gb/s alone and %.3f Gb/s beside the slow QP%s (%+.2f %%), worst QP %u "
              "%+.2f %% (target within %.0f %%), b dropped %llu BUFFER_FULL and %llu POOL frames of theirs "
              "(target none), make test (%s)\n",
              b.name.c_str(), others, alone_sum * 8 * kCoreGhz, beside_sum * 8 * kCoreGhz, slow_qps > 1 ? "s" : "",
              total_change, worst_qpn,
              worst, tolerance, (unsigned long long)quiet_drops[vdl::kDropBufferFull],
              (unsigned long long)quiet_drops[vdl::kDropPool], b.name.c_str());
  if (std::fabs(worst) > tolerance)
    VDL_ERROR("QP %u's goodput beside the slow QP is %+.2f %% of its goodput alone", worst_qpn, worst);
  if (std::fabs(total_change) > tolerance)
    VDL_ERROR("the other QPs' goodput beside the slow QP is %+.2f %% of their goodput alone", total_change);

  // The stimulus must have done what the test needs of it
  if (misses * 2 < hits + misses || !misses)
    VDL_ERROR("only %llu of b's %llu translations in the window missed, so the slow QP was not slow",
              (unsigned long long)misses, (unsigned long long)(hits + misses));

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
  else if (test == "rx_isolation")
    *ok = test_rx_isolation(b);
  else if (test == "class_away")
    *ok = test_class_away(b);
  else
    return false;
  return true;
}

}  // namespace tb
