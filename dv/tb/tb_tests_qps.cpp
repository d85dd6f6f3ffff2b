// Many QPs per instance: class setup, backlogged streams, class shares measured on the wire
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "tb_bench.h"
#include "tb_cover.h"
#include "vdl_regs.h"

namespace tb {

namespace {

constexpr uint32_t kEventHighWater = 9;
constexpr uint32_t kEventDrop = 16;
constexpr uint64_t kSlice = 16384;
constexpr uint64_t kChunk = 32768;
constexpr uint64_t kQuantum = 4230;

std::vector<std::string> split(const std::string& text) {
  std::vector<std::string> out;
  size_t start = 0;
  while (start < text.size()) {
    size_t comma = text.find(',', start);
    if (comma == std::string::npos) comma = text.size();
    out.push_back(text.substr(start, comma - start));
    start = comma + 1;
  }
  return out;
}

double jain(const std::vector<double>& x) {
  double sum = 0, squares = 0;
  for (double v : x) {
    sum += v;
    squares += v * v;
  }
  return squares > 0 ? sum * sum / (double(x.size()) * squares) : 0;
}

struct Message {
  uint8_t opcode = VDL_WOP_WRITE;
  uint64_t src = 0;
  uint64_t dst = 0;
  uint32_t length = 0;
};

// Data goes from side data_from to the other side. The requester of a READ stream is the side that
// receives the data.
struct Stream {
  uint32_t qpn[2] = {0, 0};
  int cls = 0;
  int data_from = 0;
  std::string ops = "mix";
  bool feed = true;
  bool exact = true;    // false: each byte may hold its old or its new value
  bool placed = true;   // false: no byte may change
  uint32_t length = 0;  // fixed message length, or 0 for the test's size rule
  uint32_t first_psn = 0;  // first PSN from side 0
  uint32_t mtu = 0;
  uint64_t wire_bytes = 0;
  uint64_t frames = 0;
  // Every QP reads its own slice of the source and writes its own chunks of the destination
  uint64_t src_base = 0, src_offset = 0;
  uint64_t dst_next = 0, dst_end = 0;
  std::vector<Message> messages;
  bool read() const { return ops == "read"; }
  int requester() const { return read() ? 1 - data_from : data_from; }
};

// Source and destination regions for data from one side to the other
struct Lane {
  Buffer src, dst;
  uint64_t cursor = 0;
  bool open = false;
};

struct ClassSetup {
  uint32_t type = VDL_CLASS_MINIMUM;
  uint32_t share = 32;
  uint32_t rate = 0;
  int64_t pool = -1;
  std::string ops;
  int qps = 0;
};

class Fleet {
 public:
  explicit Fleet(Bench& bench) : b(bench), rng(bench.world->rng.fork(77)) {}
  // The hooks and link rules point into this object and the test's locals
  ~Fleet() {
    b.board.tx_hook = nullptr;
    b.board.rx_hook = nullptr;
    b.world->link[0]->rule = nullptr;
    b.world->link[1]->rule = nullptr;
  }

  bool setup();
  void feed();
  // Runs until the cycle given, feeding every stream; a stall or hang is a failure
  bool run_to(uint64_t end, const std::function<void()>& every = nullptr);
  bool drain(uint64_t limit);
  void expect_memory();
  void report_stuck();
  bool check_states(int side, const std::set<uint32_t>& in_error);
  uint64_t counter(int side, uint32_t index);
  int stream_of(int side, uint32_t qpn) const {
    auto it = by_qpn[side].find(qpn);
    return it == by_qpn[side].end() ? -1 : it->second;
  }

  // Measurement on side 0's transmit port, from start for cycles
  void measure(uint64_t start, uint64_t cycles) {
    window_start = start;
    window_end = start + cycles;
  }
  bool report_shares(const std::string& target, const std::vector<double>& expect, const std::set<int>& checked);
  bool report_spread(size_t cls, double quanta_max);

  Bench& b;
  vdl::Rng rng;
  std::vector<ClassSetup> classes;
  std::vector<Stream> streams;
  std::map<uint32_t, int> by_qpn[2];
  Lane lanes[2];
  uint64_t first_data = 0;
  uint64_t window_start = UINT64_MAX, window_end = UINT64_MAX;
  std::vector<uint64_t> class_bytes;
  uint64_t measured_total = 0;
  uint64_t dscp_errors = 0;
  size_t depth = 4;

  Message make_message(Stream& s);
  void post(Stream& s, const Message& m);

 private:
  bool open_lane(int from, uint64_t dst_bytes, uint64_t src_bytes);
};

bool Fleet::open_lane(int from, uint64_t dst_bytes, uint64_t src_bytes) {
  Lane& lane = lanes[from];
  if (lane.open) return true;
  uint32_t pd = uint32_t(b.opt.num("pd", 7));
  bool page_2m = b.opt.str("page", "4k") == "2m";
  lane.src = b.host[from]->create_region(src_bytes, pd, VDL_RIGHT_LOCAL_READ | VDL_RIGHT_REMOTE_READ, page_2m,
                                         rng.below(4096), false);
  lane.dst = b.host[1 - from]->create_region(dst_bytes, pd, VDL_RIGHT_LOCAL_WRITE | VDL_RIGHT_REMOTE_WRITE, page_2m,
                                             rng.below(4096), true);
  for (const vdl::Segment& s : lane.src.translate(lane.src.va, lane.src.length))
    b.endpoint[from]->memory().fill_random(s.phys, s.length, rng.next());
  lane.cursor = lane.dst.va;
  lane.open = true;
  return vdl::Log::get().errors() == 0;
}

// Classes from the test line, then QPs spread over them, then one region pair per direction
bool Fleet::setup() {
  std::vector<std::string> types = split(b.opt.str("types", "min,min,min,min"));
  std::vector<int64_t> shares = b.opt.list("shares");
  std::vector<int64_t> rates = b.opt.list("rates");
  std::vector<int64_t> pools = b.opt.list("pools");
  std::vector<int64_t> counts = b.opt.list("class_qps");
  std::vector<std::string> ops = split(b.opt.str("class_ops", ""));
  size_t qps = size_t(b.opt.num("qps", 256));
  depth = size_t(b.opt.num("depth", 4));
  if (shares.empty()) shares = {102, 77, 51, 26};
  classes.resize(types.size());
  for (size_t c = 0; c < classes.size(); c++) {
    static const std::map<std::string, uint32_t> kinds = {
        {"exact", VDL_CLASS_EXACT}, {"min", VDL_CLASS_MINIMUM}, {"be", VDL_CLASS_BEST_EFFORT}, {"off", VDL_CLASS_OFF}};
    auto it = kinds.find(types[c]);
    if (it == kinds.end()) {
      VDL_ERROR("unknown class type %s", types[c].c_str());
      return false;
    }
    ClassSetup& k = classes[c];
    k.type = it->second;
    k.share = uint32_t(c < shares.size() ? shares[c] : 32);
    k.rate = uint32_t(c < rates.size() ? rates[c] : 0);
    k.pool = c < pools.size() ? pools[c] : -1;
    k.ops = c < ops.size() && !ops[c].empty() ? ops[c] : b.opt.str("ops", "mix");
    k.qps = c < counts.size() ? int(counts[c]) : int(qps / classes.size() + (c < qps % classes.size() ? 1 : 0));
  }
  class_bytes.assign(classes.size(), 0);

  for (int side = 0; side < 2; side++) {
    Endpoint& e = *b.endpoint[side];
    for (size_t c = 0; c < classes.size(); c++) {
      e.reg_write(VDL_REG_CLASS_CFG(c), VDL_CLASS_CFG_WORD(classes[c].type, classes[c].share));
      e.reg_write(VDL_REG_CLASS_RATE(c), classes[c].rate);
      if (classes[c].pool >= 0) e.reg_write(VDL_REG_CLASS_POOL(c), uint32_t(classes[c].pool));
    }
  }

  // QPs of the classes interleave, so that QPN order says nothing about the class
  std::vector<int> remaining;
  for (const ClassSetup& k : classes) remaining.push_back(k.qps);
  size_t total = 0;
  for (int n : remaining) total += size_t(n);
  if (total > 1024) {
    VDL_ERROR("%zu QPs asked for, the block has 1,024", total);
    return false;
  }
  bool reverse = b.opt.num("reverse", 0) != 0;
  std::vector<vdl::QpConfig> configs[2];
  size_t index = 0;
  while (streams.size() < total) {
    for (size_t c = 0; c < classes.size(); c++) {
      if (!remaining[c]) continue;
      remaining[c]--;
      Stream s;
      s.cls = int(c);
      s.ops = classes[c].ops;
      s.qpn[0] = uint32_t(index);
      s.qpn[1] = uint32_t(1023 - index);
      streams.push_back(s);
      index++;
    }
  }
  std::string loss = b.opt.str("loss", "bitmap");
  int mode = loss == "dupack" ? 0 : loss == "timeout" ? 2 : 1;
  int mtu = int(b.opt.num("mtu", 1024));
  std::vector<int64_t> qp_mtus = b.opt.list("qp_mtus");

  // READ streams spread evenly over the QPs, whatever their class
  size_t read_qps = std::min(size_t(b.opt.num("read_qps", 0)), streams.size());
  for (size_t n = 1; n <= read_qps; n++) streams[n * (streams.size() / read_qps) - 1].ops = "read";

  uint32_t psn_base[2] = {uint32_t(b.opt.num("psn_ab", 0x100)), uint32_t(b.opt.num("psn_ba", 0x200))};
  uint32_t psn_step[2] = {uint32_t(b.opt.num("psn_ab_step", 7)), uint32_t(b.opt.num("psn_ba_step", 5))};
  for (size_t i = 0; i < streams.size(); i++) {
    Stream& s = streams[i];
    s.mtu = uint32_t(qp_mtus.empty() ? mtu : qp_mtus[i % qp_mtus.size()]);
    for (int side = 0; side < 2; side++) {
      vdl::QpConfig c;
      c.qpn = s.qpn[side];
      c.remote_qpn = s.qpn[1 - side];
      c.dst_mac = b.host_config[1 - side].mac;
      c.dst_ip = b.host_config[1 - side].ip;
      c.src_port = uint16_t(0xC000 + c.qpn);
      c.sq_log = int(b.opt.num("sq_log", 8));
      c.rq_log = int(b.opt.num("rq_log", 8));
      c.mtu_code = 0;
      while ((256u << c.mtu_code) < s.mtu) c.mtu_code++;
      c.cls = s.cls;
      c.send_cq = 0;
      c.recv_cq = 1;
      c.pool_cap = int(b.opt.num("pool_cap", 2));
      c.pd = uint32_t(b.opt.num("pd", 7));
      c.loss_mode = mode;
      c.dupack_threshold = int(b.opt.num("dupack", 3));
      c.retry_limit = int(b.opt.num("retry", 7));
      c.rnr_limit = 7;
      c.rnr_delay = 10;
      c.ack_count = int(b.opt.num("ack_count", 4));
      c.ack_time = int(b.opt.num("ack_time", 2));
      c.send_psn = uint32_t(psn_base[side] + psn_step[side] * i) & vdl::kPsnMask;
      c.recv_psn = uint32_t(psn_base[1 - side] + psn_step[1 - side] * i) & vdl::kPsnMask;
      configs[side].push_back(c);
    }
    s.first_psn = configs[0].back().send_psn;
    by_qpn[0][s.qpn[0]] = int(i);
    by_qpn[1][s.qpn[1]] = int(i);
  }
  for (int side = 0; side < 2; side++) {
    if (!b.host[side]->setup_qps(configs[side])) return false;
  }
  if (streams.size() == 1024) cover("qps_1024");
  for (const ClassSetup& k : classes) {
    if (!k.qps) continue;
    cover(k.type == VDL_CLASS_EXACT ? "class_exact" : k.type == VDL_CLASS_MINIMUM ? "class_minimum" : "class_best_effort");
  }

  // Regions: the destination holds every byte the run can carry, so no two messages overlap
  uint64_t cycles = uint64_t(b.opt.num("warmup", 20000) + b.opt.num("measure", 200000));
  uint64_t size_max = uint64_t(b.opt.num("size_max", 4096));
  std::vector<int64_t> sizes = b.opt.list("sizes");
  for (int64_t v : sizes) size_max = std::max<uint64_t>(size_max, uint64_t(v));
  uint64_t dst_bytes = cycles * 34 + streams.size() * (depth * size_max + kChunk) + (1 << 20);
  uint64_t src_bytes = streams.size() * kSlice + size_max;
  if (!open_lane(0, dst_bytes, src_bytes)) return false;
  if (reverse && !open_lane(1, dst_bytes, src_bytes)) return false;

  for (size_t i = 0; i < streams.size(); i++) streams[i].src_base = lanes[0].src.va + i * kSlice;

  // With reverse traffic every QP also carries WRITEs (or reverse_ops) from b to a, unmeasured
  if (reverse) {
    std::string reverse_ops = b.opt.str("reverse_ops", "write");
    size_t n = streams.size();
    for (size_t i = 0; i < n; i++) {
      Stream s = streams[i];
      s.data_from = 1;
      s.ops = reverse_ops;
      s.src_base = lanes[1].src.va + i * kSlice;
      streams.push_back(s);
    }
  }

  // Class of every frame side 0 sends, from its DSCP, against the class of its QP
  b.board.tx_hook = [this](int side, const vdl::Packet& p, uint64_t cycle) {
    if (side != 0 || vdl::is_ack_or_nak(p.opcode)) return;
    if (!first_data) first_data = cycle;
    int index = stream_of(1, p.qpn);
    if (index < 0) return;
    Stream& s = streams[size_t(index)];
    int cls = p.tos >> 5;
    if (cls != s.cls && dscp_errors++ < 5)
      VDL_ERROR("side 0 QP %u of class %d sent a frame with DSCP class %d", s.qpn[0], s.cls, cls);
    if (cycle < window_start || cycle >= window_end) return;
    uint64_t wire = vdl::wire_bytes(p.payload.size() + size_t(vdl::kMinFrame));
    s.wire_bytes += wire;
    s.frames++;
    class_bytes[size_t(s.cls)] += wire;
    measured_total += wire;
  };
  return vdl::Log::get().errors() == 0;
}

Message Fleet::make_message(Stream& s) {
  Message m;
  std::vector<int64_t> sizes = b.opt.list("sizes");
  if (s.length) {
    m.length = s.length;
  } else if (!sizes.empty()) {
    m.length = uint32_t(sizes[rng.below(sizes.size())]);
  } else {
    double low = std::log2(double(b.opt.num("size_min", 64)));
    double high = std::log2(double(b.opt.num("size_max", 4096)) + 1);
    double x = low + (high - low) * double(rng.below(1 << 20)) / double(1 << 20);
    m.length = std::max<uint32_t>(1, uint32_t(std::pow(2.0, x)));
  }
  if (s.ops == "read") {
    m.opcode = VDL_WOP_READ;
  } else if (s.ops == "write") {
    m.opcode = VDL_WOP_WRITE;
  } else if (s.ops == "send") {
    m.opcode = VDL_WOP_SEND;
  } else {
    m.opcode = rng.chance(0.5) ? VDL_WOP_WRITE : VDL_WOP_WRITE_IMM;
  }
  Lane& lane = lanes[s.data_from];
  if (s.src_offset + m.length > kSlice) s.src_offset = 0;
  m.src = s.src_base + s.src_offset;
  s.src_offset += m.length;
  if (s.dst_next + m.length > s.dst_end) {
    s.dst_next = lane.cursor;
    s.dst_end = lane.cursor + std::max<uint64_t>(kChunk, m.length);
    lane.cursor = s.dst_end;
  }
  m.dst = s.dst_next;
  s.dst_next += m.length;
  if (lane.cursor > lane.dst.va + lane.dst.length) {
    VDL_ERROR("the destination region of side %d is full", s.data_from);
    b.world->stopped = true;
  }
  return m;
}

void Fleet::post(Stream& s, const Message& m) {
  int requester = s.requester();
  int responder = 1 - requester;
  Lane& lane = lanes[s.data_from];
  Host& sender = *b.host[requester];
  Host& receiver = *b.host[responder];
  if (m.opcode == VDL_WOP_WRITE_IMM || m.opcode == VDL_WOP_SEND) {
    RecvWqe r;
    if (m.opcode == VDL_WOP_SEND) {
      r.addr = m.dst;
      r.length = m.length;
      r.lkey = lane.dst.key;
    }
    uint16_t index = receiver.post_recv(s.qpn[responder], r);
    b.board.receive_ranges(responder, s.qpn[responder], index, lane.dst.translate(m.dst, m.length));
    ExpectedCqe e;
    e.opcode = m.opcode == VDL_WOP_SEND ? VDL_COP_RECV : VDL_COP_RECV_IMM;
    e.wqe_index = index;
    e.cq = 1;
    e.check_length = true;
    e.byte_len = m.length;
    b.board.expect(responder, s.qpn[responder], true, e);
    receiver.ring_rq(s.qpn[responder]);
  }
  SendWqe w;
  w.opcode = m.opcode;
  w.length = m.length;
  if (m.opcode == VDL_WOP_READ) {
    w.laddr = m.dst;
    w.lkey = lane.dst.key;
    w.raddr = m.src;
    w.rkey = lane.src.key;
  } else {
    w.laddr = m.src;
    w.lkey = lane.src.key;
    w.raddr = m.dst;
    w.rkey = lane.dst.key;
  }
  w.imm = uint32_t(rng.next());
  static const uint8_t completion[] = {VDL_COP_SEND, VDL_COP_WRITE, VDL_COP_WRITE_IMM, VDL_COP_READ};
  ExpectedCqe e;
  e.opcode = completion[m.opcode & 3];
  e.wqe_index = sender.post_send(s.qpn[requester], w);
  e.cq = 0;
  b.board.expect(requester, s.qpn[requester], false, e);
  s.messages.push_back(m);
}

// Each stream keeps depth WQEs posted, one doorbell per stream and round
void Fleet::feed() {
  for (Stream& s : streams) {
    if (!s.feed || b.world->stopped) continue;
    int requester = s.requester();
    Host& sender = *b.host[requester];
    bool posted = false;
    while (b.board.outstanding(requester, s.qpn[requester], false) < depth && sender.sq_space(s.qpn[requester])) {
      post(s, make_message(s));
      posted = true;
    }
    if (posted) sender.ring_sq(s.qpn[requester]);
  }
}

bool Fleet::run_to(uint64_t end, const std::function<void()>& every) {
  uint64_t stall_limit = uint64_t(b.opt.num("stall_limit", 100000));
  b.board.last_progress = b.world->cycle;
  while (b.world->cycle < end) {
    if (b.world->stopped) return false;
    feed();
    b.world->run(64);
    if (every) every();
    if (b.world->cycle - b.board.last_progress > stall_limit) {
      VDL_ERROR("hang: no new data, ACK or completion for %llu cycles (%zu WQEs outstanding)",
                (unsigned long long)stall_limit, b.board.outstanding_total());
      b.world->stopped = true;
      return false;
    }
  }
  return true;
}

bool Fleet::drain(uint64_t limit) {
  for (Stream& s : streams) s.feed = false;
  uint64_t stall_limit = uint64_t(b.opt.num("stall_limit", 100000));
  uint64_t end = b.world->cycle + limit;
  b.board.last_progress = b.world->cycle;
  while (b.board.outstanding_total()) {
    if (b.world->stopped) return false;
    b.world->run(64);
    if (b.world->cycle - b.board.last_progress > stall_limit) {
      VDL_ERROR("hang: no new data, ACK or completion for %llu cycles (%zu WQEs outstanding)",
                (unsigned long long)stall_limit, b.board.outstanding_total());
      report_stuck();
      return false;
    }
    if (b.world->cycle > end) {
      VDL_ERROR("watchdog: %zu WQEs still outstanding %llu cycles after posting stopped",
                b.board.outstanding_total(), (unsigned long long)limit);
      report_stuck();
      return false;
    }
  }
  b.quiesce(2000);
  return true;
}

// Requester state of the first QPs that still have WQEs outstanding
void Fleet::report_stuck() {
  int shown = 0;
  for (const Stream& s : streams) {
    int side = s.requester();
    size_t left = b.board.outstanding(side, s.qpn[side], false);
    if (!left || shown++ >= 8) continue;
    vdl::CommandResult r = b.host[side]->query(s.qpn[side]);
    std::printf("side %d QP %u (class %d): %zu WQEs outstanding, state %u cause %u, next PSN %u, UNA %u, "
                "retry count %u; peer EPSN %u\n",
                side, s.qpn[side], s.cls, left, r.results[0] & 7, (r.results[0] >> 4) & 15, r.results[1],
                r.results[2], r.results[4] & 7, b.host[1 - side]->query(s.qpn[1 - side]).results[3]);
  }
}

void Fleet::expect_memory() {
  for (const Stream& s : streams) {
    const Lane& lane = lanes[s.data_from];
    int target = 1 - s.data_from;
    for (const Message& m : s.messages) {
      vdl::Bytes data = lane.src.read(b.endpoint[s.data_from]->memory(), m.src, m.length);
      uint64_t at = 0;
      for (const vdl::Segment& g : lane.dst.translate(m.dst, m.length)) {
        vdl::Bytes piece(data.begin() + long(at), data.begin() + long(at + g.length));
        vdl::Bytes before(piece.size());
        for (size_t k = 0; k < piece.size(); k++) before[k] = b.endpoint[target]->memory().background(g.phys + k);
        if (!s.placed) {
          b.board.expect_bytes(target, g.phys, before);
        } else if (s.exact) {
          b.board.expect_bytes(target, g.phys, piece);
        } else {
          b.board.expect_either(target, g.phys, before, piece);
        }
        at += g.length;
      }
    }
  }
}

// Every QP of one side in RTS, except those expected in ERROR
bool Fleet::check_states(int side, const std::set<uint32_t>& in_error) {
  int bad = 0;
  for (auto& [qpn, index] : by_qpn[side]) {
    uint32_t res0 = b.host[side]->query_state(qpn);
    uint32_t state = res0 & 7;
    uint32_t want = in_error.count(qpn) ? VDL_QPS_ERROR : VDL_QPS_RTS;
    if (state != want && bad++ < 8)
      VDL_ERROR("side %d QP %u: state %u cause %u, expected state %u", side, qpn, state, (res0 >> 4) & 15, want);
  }
  if (bad > 8) VDL_ERROR("side %d: %d QPs in all ended in the wrong state", side, bad);
  return bad == 0;
}

uint64_t Fleet::counter(int side, uint32_t index) {
  Endpoint& e = *b.endpoint[side];
  e.reg_write(VDL_REG_CNT_INDEX, index);
  uint64_t low = e.reg_read(VDL_REG_CNT_LO);
  return low | uint64_t(e.reg_read(VDL_REG_CNT_HI)) << 32;
}

// Bytes of every QP of a class against the class average, by MTU and operation, with a bound in quanta
bool Fleet::report_spread(size_t cls, double quanta_max) {
  std::vector<const Stream*> members;
  double total = 0;
  for (const Stream& s : streams) {
    if (s.cls != int(cls) || s.data_from != 0 || !s.exact) continue;
    members.push_back(&s);
    total += double(s.wire_bytes);
  }
  double average = total / double(members.size());
  std::map<std::pair<std::string, uint32_t>, std::vector<double>> groups;
  const Stream* worst = members[0];
  for (const Stream* s : members) {
    groups[{s->ops, s->mtu}].push_back(double(s->wire_bytes));
    if (std::fabs(double(s->wire_bytes) - average) > std::fabs(double(worst->wire_bytes) - average)) worst = s;
  }
  std::printf("class %zu wire bytes per QP by operation and MTU (class average %.0f):\n", cls, average);
  std::printf("  %-6s %-6s %-5s %-12s %-12s %-12s\n", "ops", "MTU", "QPs", "mean", "lowest", "highest");
  for (auto& [key, bytes] : groups) {
    double sum = 0;
    for (double v : bytes) sum += v;
    std::printf("  %-6s %-6u %-5zu %-12.0f %-12.0f %-12.0f\n", key.first.c_str(), key.second, bytes.size(),
                sum / double(bytes.size()), *std::min_element(bytes.begin(), bytes.end()),
                *std::max_element(bytes.begin(), bytes.end()));
  }
  double off = double(worst->wire_bytes) - average;
  double bound = quanta_max * double(kQuantum);
  std::printf("TARGET %s class %zu: worst QP %u (%s, MTU %u) %+.0f wire bytes from the class average (target within "
              "%.0f, %.0f quanta), make test (%s)\n",
              b.name.c_str(), cls, worst->qpn[0], worst->ops.c_str(), worst->mtu, off, bound, quanta_max,
              b.name.c_str());
  if (std::fabs(off) <= bound) return true;
  int beyond = 0;
  for (const Stream* s : members) beyond += std::fabs(double(s->wire_bytes) - average) > bound;
  VDL_ERROR("class %zu: %d of %zu QPs are more than %.0f wire bytes from the class average, worst QP %u %+.0f", cls,
            beyond, members.size(), bound, worst->qpn[0], off);
  return false;
}

// Share of each class in the wire bytes of side 0, and Jain's index over the QPs of each class
bool Fleet::report_shares(const std::string& target, const std::vector<double>& expect, const std::set<int>& checked) {
  double tolerance = b.opt.real("tolerance", 2.0);
  double jain_min = b.opt.real("jain_min", 0.98);
  double quanta_max = b.opt.real("quanta_max", 0);
  if (!measured_total) {
    VDL_ERROR("no data frame left side 0 in the measured window");
    return false;
  }
  bool ok = true;
  for (size_t c = 0; c < classes.size(); c++) {
    std::vector<double> per_qp;
    for (const Stream& s : streams)
      if (s.cls == int(c) && s.data_from == 0 && s.exact) per_qp.push_back(double(s.wire_bytes));
    double share = 100.0 * double(class_bytes[c]) / double(measured_total);
    double index = jain(per_qp);
    uint64_t fewest = UINT64_MAX, most = 0;
    int idle = 0;
    for (const Stream& s : streams) {
      if (s.cls != int(c) || s.data_from != 0 || !s.exact) continue;
      fewest = std::min(fewest, s.frames);
      most = std::max(most, s.frames);
      idle += s.frames == 0;
    }
    std::printf("class %zu frames per QP in the window: %llu to %llu, %d QPs sent none\n", c,
                (unsigned long long)(per_qp.empty() ? 0 : fewest), (unsigned long long)most, idle);
    bool bound = checked.count(int(c)) > 0;
    std::printf("TARGET %s class %zu: share %.2f %% (target %.0f +- %.0f points), Jain %.4f over %zu QPs "
                "(target >= %.2f)%s, make test (%s)\n",
                target.c_str(), c, share, expect[c], tolerance, index, per_qp.size(), jain_min,
                bound ? "" : ", not bound", b.name.c_str());
    if (!bound) continue;
    if (std::fabs(share - expect[c]) > tolerance) {
      VDL_ERROR("class %zu share %.2f %% is outside %.0f +- %.0f", c, share, expect[c], tolerance);
      ok = false;
    }
    if (index < jain_min) {
      VDL_ERROR("class %zu Jain's index %.4f is below %.2f", c, index, jain_min);
      ok = false;
    }
    if (quanta_max > 0 && !per_qp.empty() && !report_spread(c, quanta_max)) ok = false;
  }
  std::printf("measured window: cycles %llu to %llu, %llu wire bytes from side 0 (%.1f %% of the line)\n",
              (unsigned long long)window_start, (unsigned long long)window_end, (unsigned long long)measured_total,
              100.0 * double(measured_total) / (double(window_end - window_start) * 12500.0 / 384.0));
  return ok;
}

std::vector<double> expected_shares(Bench& b, const Fleet& f) {
  std::vector<int64_t> list = b.opt.list("expect");
  std::vector<double> out;
  for (size_t c = 0; c < f.classes.size(); c++)
    out.push_back(c < list.size() ? double(list[c]) : 100.0 * f.classes[c].share / 256.0);
  return out;
}

// Drops by reason at side 1, the receiver of the measured data
uint64_t class_drops(Fleet& f, int cls, int reason) {
  return f.counter(1, VDL_CNT_INDEX_CLASS(cls, kEventDrop + uint32_t(reason)));
}

// Targets 2 and 3: shares among backlogged classes, optionally with one lossy class and a silent peer
bool test_shares(Bench& b, bool lossy) {
  if (!b.bring_up()) return false;
  Fleet f(b);
  if (!f.setup()) return false;
  uint64_t warmup = uint64_t(b.opt.num("warmup", 20000));
  uint64_t cycles = uint64_t(b.opt.num("measure", 200000));
  std::string target = b.opt.str("target", lossy ? "3" : "2");

  // Lossy class: random drop of its data frames, and one QP whose peer's ACKs never arrive
  int lossy_class = int(b.opt.num("lossy_class", 3));
  double drop = b.opt.real("lossy_drop", 0.05);
  int silent = -1;
  uint64_t lossy_dropped = 0, silenced = 0;
  vdl::Rng drop_rng = b.world->rng.fork(91);
  uint32_t pool_limit = 0;
  if (lossy) {
    for (size_t i = 0; i < f.streams.size(); i++) {
      if (f.streams[i].cls == lossy_class && f.streams[i].data_from == 0) {
        silent = int(i);
        break;
      }
    }
    if (silent < 0 || f.classes[size_t(lossy_class)].pool < 0) {
      VDL_ERROR("the lossy class needs QPs and a pool setting");
      return false;
    }
    pool_limit = (uint32_t(f.classes[size_t(lossy_class)].pool) >> 8) & 0x1FF;
    f.streams[size_t(silent)].exact = false;
    uint32_t silent_qpn = f.streams[size_t(silent)].qpn[0];
    b.board.allow_error(0, silent_qpn);
    b.board.allow_pending_receives(1, f.streams[size_t(silent)].qpn[1]);
    b.world->link[0]->rule = [&](const vdl::Packet& p) {
      if ((vdl::is_request(p.opcode) || vdl::is_read_response(p.opcode)) && (p.tos >> 5) == lossy_class &&
          drop_rng.chance(drop)) {
        lossy_dropped++;
        return Link::Verdict::kDrop;
      }
      return Link::Verdict::kPass;
    };
    b.world->link[1]->rule = [&, silent_qpn](const vdl::Packet& p) {
      if (vdl::is_ack_or_nak(p.opcode) && p.qpn == silent_qpn) {
        silenced++;
        return Link::Verdict::kDrop;
      }
      return Link::Verdict::kPass;
    };
  }

  // The pool high-water of the lossy class is read at side 1 every 4,096 cycles
  uint64_t high_water = 0, next_check = 0;
  uint32_t high_water_index = VDL_CNT_INDEX_CLASS(lossy_class, kEventHighWater);
  auto watch = [&] {
    if (!lossy || b.world->cycle < next_check) return;
    next_check = b.world->cycle + 4096;
    high_water = f.counter(1, high_water_index);
    if (high_water > 2 * pool_limit) {
      VDL_ERROR("class %d pool high-water %llu blocks, above its limit of %u per bank", lossy_class,
                (unsigned long long)high_water, pool_limit);
      b.world->stopped = true;
    }
  };

  // Warm-up from the first data frame, then the measured window
  f.feed();
  if (!b.world->run_until([&] { return f.first_data != 0; }, 100000, "the first data frame")) return false;
  f.measure(f.first_data + warmup, cycles);
  bool ok = f.run_to(f.window_end, watch);
  std::set<uint32_t> errored;
  if (ok && lossy) {
    uint32_t qpn = f.streams[size_t(silent)].qpn[0];
    b.host[0]->modify_state(qpn, VDL_QPS_ERROR);
    errored.insert(qpn);
  }
  if (ok) ok = f.drain(uint64_t(b.opt.num("drain_limit", 400000)));
  watch();

  std::vector<double> expect = expected_shares(b, f);
  std::set<int> checked;
  for (size_t c = 0; c < f.classes.size(); c++)
    if ((!lossy || int(c) != lossy_class) && f.classes[c].qps && b.opt.num("bind", 1)) checked.insert(int(c));
  f.report_shares(target, expect, checked);

  // Pool and receive-buffer drops at the receiver, per class
  uint64_t buffer_total = 0;
  for (size_t c = 0; c < f.classes.size(); c++) {
    uint64_t pool = class_drops(f, int(c), vdl::kDropPool);
    uint64_t buffer = class_drops(f, int(c), vdl::kDropBufferFull);
    buffer_total += buffer;
    bool protected_class = (!lossy || int(c) != lossy_class) && checked.count(int(c));
    if (protected_class && (pool || buffer))
      VDL_ERROR("class %zu lost %llu frames for lack of a pool block and %llu for a full receive buffer", c,
                (unsigned long long)pool, (unsigned long long)buffer);
  }
  // Translation counters from reset, so the rate covers setup and drain as well as the window
  uint64_t hits = b.endpoint[1]->reg_read(VDL_REG_XLATE_HITS);
  uint64_t misses = b.endpoint[1]->reg_read(VDL_REG_XLATE_MISSES);
  std::printf("receive-buffer drops at side 1: %llu; translations at side 1 over the run: %llu hits, %llu misses "
              "(%.1f %% missed)\n",
              (unsigned long long)buffer_total, (unsigned long long)hits, (unsigned long long)misses,
              hits + misses ? 100.0 * double(misses) / double(hits + misses) : 0.0);
  if (lossy && high_water == 2 * pool_limit) cover("pool_class_at_limit");
  if (lossy) {
    std::printf("TARGET %s class %d pool high-water %llu blocks (cap %u per bank, %u in all), %llu frames dropped "
                "on the link, %llu ACKs to QP %u dropped, POOL drops %llu, make test (%s)\n",
                target.c_str(), lossy_class, (unsigned long long)high_water, pool_limit, 2 * pool_limit,
                (unsigned long long)lossy_dropped, (unsigned long long)silenced,
                f.streams[size_t(silent)].qpn[0], (unsigned long long)class_drops(f, lossy_class, vdl::kDropPool),
                b.name.c_str());
  }
  if (f.dscp_errors > 5) VDL_ERROR("%llu frames in all carried the wrong DSCP", (unsigned long long)f.dscp_errors);

  f.expect_memory();
  if (ok) {
    f.check_states(0, errored);
    f.check_states(1, {});
  }
  return ok;
}

// Exact, minimum and best-effort classes together, with every QP of one class paced
bool test_kinds(Bench& b) {
  if (!b.bring_up()) return false;
  Fleet f(b);
  if (!f.setup()) return false;
  int paced_class = int(b.opt.num("pace_class", 1));
  uint32_t rate = uint32_t(b.opt.num("pace_rate", 0));
  uint32_t burst = uint32_t(b.opt.num("pace_burst", 2048));
  for (const Stream& s : f.streams) {
    if (s.cls != paced_class) continue;
    vdl::CommandResult r = b.host[0]->command(
        VDL_CMD_SET_PACER, {{VDL_SP_ARG_QPN, s.qpn[0]}, {VDL_SP_ARG_RATE, rate}, {VDL_SP_ARG_BURST, burst}});
    if (r.status != VDL_CST_OK) VDL_ERROR("SET_PACER for QP %u returned status %u", s.qpn[0], r.status);
    cover("pacer_set");
  }

  uint64_t warmup = uint64_t(b.opt.num("warmup", 20000));
  uint64_t cycles = uint64_t(b.opt.num("measure", 200000));
  f.feed();
  if (!b.world->run_until([&] { return f.first_data != 0; }, 100000, "the first data frame")) return false;
  f.measure(f.first_data + warmup, cycles);
  bool ok = f.run_to(f.window_end);
  if (ok) ok = f.drain(uint64_t(b.opt.num("drain_limit", 400000)));

  std::vector<double> expect = expected_shares(b, f);
  std::set<int> checked;
  for (size_t c = 0; c < f.classes.size(); c++) checked.insert(int(c));
  f.report_shares("kinds", expect, checked);

  // Rate in wire bytes per cycle: the pacer's rate is cycles per 64 bytes in 8.8 fixed point
  double set = rate ? 64.0 * 256.0 / double(rate) : 0;
  double worst = 0;
  uint32_t worst_qpn = 0;
  int paced = 0;
  for (const Stream& s : f.streams) {
    if (s.cls != paced_class || s.data_from != 0) continue;
    double seen = double(s.wire_bytes) / double(cycles);
    double error = set > 0 ? 100.0 * (seen - set) / set : 0;
    if (std::fabs(error) >= std::fabs(worst)) {
      worst = error;
      worst_qpn = s.qpn[0];
    }
    paced++;
  }
  std::printf("TARGET paced QP rate: worst of %d paced QPs is QP %u at %+.2f %% of its set rate of %.4f bytes per "
              "cycle (target within 2 %%), make test (%s)\n",
              paced, worst_qpn, worst, set, b.name.c_str());
  if (!paced || std::fabs(worst) > b.opt.real("pace_tolerance", 2.0))
    VDL_ERROR("paced QP %u ran at %+.2f %% of its set rate", worst_qpn, worst);

  f.expect_memory();
  if (ok) {
    f.check_states(0, {});
    f.check_states(1, {});
  }
  return ok;
}

// 1,024 QPs, each with one small WRITE, whose ACKs and NAKs are all owed at once: side 1 sends nothing
// until every request has reached it. A few WRITEs carry a wrong key and must draw a remote access NAK.
bool test_many_acks(Bench& b) {
  if (!b.bring_up()) return false;
  Fleet f(b);
  if (!f.setup()) return false;
  size_t bad_every = size_t(b.opt.num("bad_every", 97));
  uint32_t length = uint32_t(b.opt.num("length", 512));
  std::set<uint32_t> bad_a, bad_b;
  uint64_t requests_at_b = 0, naks_at_a = 0, naks_sent = 0;
  b.board.rx_hook = [&](int side, const vdl::Packet& p, uint64_t) {
    if (side == 1 && vdl::is_request(p.opcode)) requests_at_b++;
    if (side == 0 && p.opcode == vdl::kNak) {
      naks_at_a++;
      if (!bad_a.count(p.qpn) || p.syndrome != vdl::kSynRemoteAccess)
        VDL_ERROR("NAK with syndrome %u reached QP %u", p.syndrome, p.qpn);
    }
  };
  auto measure = b.board.tx_hook;
  b.board.tx_hook = [&, measure](int side, const vdl::Packet& p, uint64_t cycle) {
    if (side == 1 && p.opcode == vdl::kNak) naks_sent++;
    measure(side, p, cycle);
  };

  b.endpoint[1]->tx_paused = true;
  for (size_t i = 0; i < f.streams.size(); i++) {
    Stream& s = f.streams[i];
    s.feed = false;
    Message m;
    m.opcode = VDL_WOP_WRITE;
    m.length = length;
    Lane& lane = f.lanes[0];
    m.src = lane.src.va + f.rng.below(lane.src.length - length + 1);
    m.dst = lane.cursor;
    lane.cursor += length;
    SendWqe w;
    w.opcode = m.opcode;
    w.length = m.length;
    w.laddr = m.src;
    w.lkey = lane.src.key;
    w.raddr = m.dst;
    w.rkey = lane.dst.key;
    ExpectedCqe e;
    e.opcode = VDL_COP_WRITE;
    e.cq = 0;
    if (bad_every && i % bad_every == bad_every / 2) {
      // Same region index, other key bits: the key check fails
      w.rkey = lane.dst.key ^ 0x5A5000;
      bad_a.insert(s.qpn[0]);
      bad_b.insert(s.qpn[1]);
      b.board.allow_error(0, s.qpn[0]);
      s.exact = false;
      s.placed = false;
    }
    e.wqe_index = b.host[0]->post_send(s.qpn[0], w);
    b.board.expect(0, s.qpn[0], false, e);
    s.messages.push_back(m);
    b.host[0]->ring_sq(s.qpn[0]);
  }
  size_t count = f.streams.size();
  bool ok = b.world->run_until([&] { return requests_at_b >= count; }, uint64_t(b.opt.num("step_limit", 400000)),
                               "every request at side 1");
  b.world->run(2000);
  b.endpoint[1]->tx_paused = false;
  if (ok) ok = f.drain(uint64_t(b.opt.num("drain_limit", 400000)));

  std::printf("many ACKs: %zu QPs, %zu with a bad key, %llu NAKs sent by side 1, %llu delivered to side 0, "
              "%llu ACKs sent, make test (%s)\n",
              count, bad_a.size(), (unsigned long long)naks_sent, (unsigned long long)naks_at_a,
              (unsigned long long)b.board.traffic[1].acks, b.name.c_str());
  if (naks_at_a < bad_a.size())
    VDL_ERROR("%llu NAKs reached side 0, expected one for each of %zu bad keys", (unsigned long long)naks_at_a,
              bad_a.size());

  // Bad keys end in ERROR with REMOTE_ACCESS at the requester; no QP may end with RETRY_EXCEEDED
  if (ok) {
    for (uint32_t qpn : bad_a) {
      uint32_t cause = (b.host[0]->query(qpn).results[0] >> 4) & 15;
      if (cause != VDL_ST_REMOTE_ACCESS)
        VDL_ERROR("side 0 QP %u error cause %u, expected REMOTE_ACCESS (%u)", qpn, cause, VDL_ST_REMOTE_ACCESS);
    }
    f.check_states(0, bad_a);
    f.check_states(1, bad_b);
  }
  f.expect_memory();
  return ok;
}

// The pool driven empty by one class. Every QP's first PSN is held back on the link, so the
// receiver must keep a bitmap block in each bank for it. The hog class (128 QPs, no reservation) asks
// for every block; the reserved class (8 QPs, 8 blocks reserved per bank) must still get its blocks
// in both banks. Once the held PSNs pass, everything completes, and the first two classes' QPs at the
// receiver go to ERROR. A third class of 120 QPs then asks for all 240 unreserved blocks, which it
// only gets if every block came back.
bool test_pool_exhaustion(Bench& b) {
  if (!b.bring_up()) return false;
  Fleet f(b);
  if (!f.setup()) return false;
  int reserved = 0, hog = 1, late = 2;
  std::set<int> holding;
  std::vector<uint64_t> delivered(f.classes.size(), 0);
  b.world->link[0]->rule = [&](const vdl::Packet& p) {
    int index = f.stream_of(1, p.qpn);
    if (index < 0 || !vdl::is_request(p.opcode)) return Link::Verdict::kPass;
    const Stream& s = f.streams[size_t(index)];
    if (holding.count(s.cls) && p.psn == s.first_psn) return Link::Verdict::kDrop;
    return Link::Verdict::kPass;
  };
  b.board.rx_hook = [&](int side, const vdl::Packet& p, uint64_t) {
    int index = f.stream_of(1, p.qpn);
    if (side == 1 && index >= 0 && vdl::is_request(p.opcode)) delivered[size_t(f.streams[size_t(index)].cls)]++;
  };
  uint32_t length = uint32_t(b.opt.num("length", 2560));
  uint32_t mtu = uint32_t(b.opt.num("mtu", 1024));
  uint32_t packets = (length + mtu - 1) / mtu;
  uint64_t limit = uint64_t(b.opt.num("step_limit", 200000));
  for (Stream& s : f.streams) s.feed = false;

  // Posts one message on every QP of a class and waits until all but the held packets arrived
  auto round = [&](int cls) {
    int qps = 0;
    for (Stream& s : f.streams) {
      if (s.cls != cls) continue;
      s.length = length;
      f.post(s, f.make_message(s));
      b.host[0]->ring_sq(s.qpn[0]);
      qps++;
    }
    uint64_t want = delivered[size_t(cls)] + uint64_t(qps) * (packets - 1);
    bool ok = b.world->run_until([&] { return delivered[size_t(cls)] >= want; }, limit, "the packets behind the held PSNs");
    b.world->run(2000);
    return ok;
  };
  auto settle = [&] {
    holding.clear();
    return f.drain(uint64_t(b.opt.num("drain_limit", 300000)));
  };

  holding = {reserved, hog, late};
  bool ok = round(hog);
  uint64_t hog_drops = class_drops(f, hog, vdl::kDropPool);
  if (ok) ok = round(reserved);
  uint64_t reserved_drops = class_drops(f, reserved, vdl::kDropPool);
  uint64_t hog_high = f.counter(1, VDL_CNT_INDEX_CLASS(hog, kEventHighWater));
  if (ok) ok = settle();

  // A block whose range still holds EPSN stays with its QP, so the first two classes' QPs at b are
  // moved to ERROR, which must return every block they still hold
  std::set<uint32_t> errored;
  for (const Stream& s : f.streams) {
    if (!ok || s.cls == late) continue;
    b.host[1]->modify_state(s.qpn[1], VDL_QPS_ERROR);
    errored.insert(s.qpn[1]);
  }
  b.world->run(2000);
  holding = {late};
  if (ok) ok = round(late);
  uint64_t late_drops = class_drops(f, late, vdl::kDropPool);
  uint64_t late_high = f.counter(1, VDL_CNT_INDEX_CLASS(late, kEventHighWater));
  if (ok) ok = settle();

  std::printf("pool exhaustion: POOL drops hog %llu (high-water %llu), reserved %llu, later class %llu "
              "(high-water %llu), make test (%s)\n",
              (unsigned long long)hog_drops, (unsigned long long)hog_high, (unsigned long long)reserved_drops,
              (unsigned long long)late_drops, (unsigned long long)late_high, b.name.c_str());
  if (!hog_drops) VDL_ERROR("the hog class was never refused a block, so the pool was not driven empty");
  if (hog_drops) cover("pool_exhausted");
  if (reserved_drops) VDL_ERROR("the reserved class lost %llu frames for lack of a block", (unsigned long long)reserved_drops);
  if (late_drops) VDL_ERROR("the later class lost %llu frames for lack of a block: blocks did not all return",
                            (unsigned long long)late_drops);
  f.expect_memory();
  if (ok) {
    f.check_states(0, {});
    f.check_states(1, errored);
  }
  return ok;
}

}  // namespace

bool run_qps_test(Bench& b, const std::string& test) {
  if (test == "qps_shares") return test_shares(b, false);
  if (test == "qps_isolation") return test_shares(b, true);
  if (test == "qps_kinds") return test_kinds(b);
  if (test == "qps_many_acks") return test_many_acks(b);
  if (test == "qps_pool_exhaustion") return test_pool_exhaustion(b);
  VDL_ERROR("unknown test %s", test.c_str());
  return false;
}

}  // namespace tb
