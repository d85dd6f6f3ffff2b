// Top-level tests
#include <cmath>
#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>

#include "tb_cover.h"
#include "tb_flow.h"
#include "vdl_regs.h"

namespace tb {

static uint32_t pick_size(Bench& b, vdl::Rng& rng, size_t i) {
  std::vector<int64_t> sizes = b.opt.list("sizes");
  if (!sizes.empty()) return uint32_t(sizes[i % sizes.size()]);
  // Sizes spread evenly over powers of two between the bounds
  double low = std::log2(double(b.opt.num("size_min", 1)));
  double high = std::log2(double(b.opt.num("size_max", 65536)) + 1);
  double x = low + (high - low) * double(rng.below(1 << 20)) / double(1 << 20);
  return std::max<uint32_t>(1, uint32_t(std::pow(2.0, x)));
}

// ops is one of mix (WRITE and WRITE with immediate), all, or a comma list taken in turn
static uint8_t pick_op(const std::string& ops, vdl::Rng& rng, size_t i) {
  static const std::map<std::string, uint8_t> names = {
      {"write", VDL_WOP_WRITE}, {"imm", VDL_WOP_WRITE_IMM}, {"send", VDL_WOP_SEND}, {"read", VDL_WOP_READ}};
  if (ops == "mix") return rng.chance(0.5) ? VDL_WOP_WRITE : VDL_WOP_WRITE_IMM;
  if (ops == "all") return uint8_t(rng.below(4));
  std::vector<std::string> list;
  size_t start = 0;
  while (start <= ops.size()) {
    size_t comma = ops.find(',', start);
    if (comma == std::string::npos) comma = ops.size();
    list.push_back(ops.substr(start, comma - start));
    start = comma + 1;
  }
  auto it = names.find(list[i % list.size()]);
  if (it == names.end()) {
    VDL_ERROR("unknown operation %s", list[i % list.size()].c_str());
    return VDL_WOP_WRITE;
  }
  return it->second;
}

static bool page_choice(Bench& b, vdl::Rng& rng) {
  std::string page = b.opt.str("page", "4k");
  if (page == "2m") return true;
  if (page == "mix") return rng.chance(0.5);
  return false;
}

Flow make_flow(Bench& b, int from, size_t count, vdl::Rng rng) {
  Flow f;
  f.from = from;
  int to = 1 - from;
  std::string ops = b.opt.str("ops", "mix");
  bool aligned = b.opt.str("align", "random") == "zero";

  std::vector<uint32_t> lengths;
  std::vector<uint8_t> opcodes;
  uint64_t largest = 0, total = 0, read_total = 0;
  for (size_t i = 0; i < count; i++) {
    uint32_t length = pick_size(b, rng, i);
    uint8_t opcode = pick_op(ops, rng, i);
    lengths.push_back(length);
    opcodes.push_back(opcode);
    largest = std::max<uint64_t>(largest, length);
    (opcode == VDL_WOP_READ ? read_total : total) += length + 192;
  }
  uint32_t pd = uint32_t(b.opt.num("pd", 7));
  auto offset = [&] { return aligned ? 0 : rng.below(4096); };
  f.src = b.host[from]->create_region(largest + 8192, pd, VDL_RIGHT_LOCAL_READ, page_choice(b, rng), offset(), false);
  f.dst = b.host[to]->create_region(total + 4096, pd, VDL_RIGHT_REMOTE_WRITE | VDL_RIGHT_LOCAL_WRITE,
                                    page_choice(b, rng), offset(), true);
  if (read_total) {
    f.rsrc = b.host[to]->create_region(largest + 8192, pd, VDL_RIGHT_REMOTE_READ, page_choice(b, rng), offset(),
                                       false);
    f.sink = b.host[from]->create_region(read_total + 4096, pd, VDL_RIGHT_LOCAL_WRITE, page_choice(b, rng),
                                         offset(), true);
  }

  // Source data, written where the pages really are
  for (const vdl::Segment& s : f.src.translate(f.src.va, f.src.length))
    b.endpoint[from]->memory().fill_random(s.phys, s.length, rng.next());
  if (read_total) {
    for (const vdl::Segment& s : f.rsrc.translate(f.rsrc.va, f.rsrc.length))
      b.endpoint[to]->memory().fill_random(s.phys, s.length, rng.next());
  }

  uint64_t cursor = f.dst.va, sink_cursor = f.sink.va;
  for (size_t i = 0; i < count; i++) {
    Message m;
    m.length = lengths[i];
    m.opcode = opcodes[i];
    const Buffer& source = m.read() ? f.rsrc : f.src;
    uint64_t& place = m.read() ? sink_cursor : cursor;
    uint64_t slack = source.length - m.length;
    m.src = source.va + (aligned ? 0 : rng.below(std::min<uint64_t>(slack, 8192) + 1));
    if (aligned) place = (place + 63) / 64 * 64;
    m.dst = place;
    place += m.length + (aligned ? 0 : rng.below(128));
    m.imm = uint32_t(rng.next());
    f.messages.push_back(m);
  }
  return f;
}

// Post what the rings have room for, then ring both doorbells
void post_some(Bench& b, Flow& f, size_t limit) {
  int to = 1 - f.from;
  Host& sender = *b.host[f.from];
  Host& receiver = *b.host[to];
  uint32_t qpn = b.qp[f.from].qpn, peer = b.qp[to].qpn;
  uint32_t rq_size = 1u << b.qp[to].rq_log;
  bool sent = false, received = false;
  size_t batch = 0;
  while (f.posted < f.messages.size() && sender.sq_space(qpn) > 0 && batch < limit) {
    Message& m = f.messages[f.posted];
    if (m.opcode == VDL_WOP_WRITE_IMM || m.opcode == VDL_WOP_SEND) {
      if (b.board.outstanding(to, peer, true) >= rq_size) break;
      RecvWqe r;
      if (m.opcode == VDL_WOP_SEND) {
        r.addr = m.dst;
        r.length = m.length + uint32_t(b.opt.num("recv_slack", 64));
        r.lkey = f.dst.key;
      }
      uint16_t index = receiver.post_recv(peer, r);
      b.board.receive_ranges(to, peer, index, f.dst.translate(m.dst, m.length));
      ExpectedCqe e;
      e.opcode = m.opcode == VDL_WOP_SEND ? VDL_COP_RECV : VDL_COP_RECV_IMM;
      e.wqe_index = index;
      e.cq = b.qp[to].recv_cq;
      e.check_length = true;
      e.byte_len = m.length;
      e.check_imm = m.opcode == VDL_WOP_WRITE_IMM;
      e.imm = m.imm;
      b.board.expect(to, peer, true, e);
      received = true;
    }
    SendWqe w;
    w.opcode = m.opcode;
    w.length = m.length;
    if (m.read()) {
      w.laddr = m.dst;
      w.lkey = f.sink.key;
      w.raddr = m.src;
      w.rkey = f.rsrc.key;
    } else {
      w.laddr = m.src;
      w.lkey = f.src.key;
      w.raddr = m.dst;
      w.rkey = f.dst.key;
    }
    w.imm = m.imm;
    m.sq_index = sender.post_send(qpn, w);
    static const uint8_t completion[] = {VDL_COP_SEND, VDL_COP_WRITE, VDL_COP_WRITE_IMM, VDL_COP_READ};
    ExpectedCqe e;
    e.opcode = completion[m.opcode & 3];
    e.wqe_index = m.sq_index;
    e.cq = b.qp[f.from].send_cq;
    b.board.expect(f.from, qpn, false, e);
    m.posted = true;
    f.posted++;
    batch++;
    sent = true;
  }
  if (received) receiver.ring_rq(peer);
  if (sent) sender.ring_sq(qpn);
}

// Bytes of a destination region that no message targets must keep their old value
static void expect_gaps_untouched(Bench& b, const Flow& f, bool reads) {
  const Buffer& region = reads ? f.sink : f.dst;
  int side = reads ? f.from : 1 - f.from;
  if (region.pages.empty()) return;
  std::vector<std::pair<uint64_t, uint64_t>> used;
  for (const Message& m : f.messages)
    if (m.read() == reads) used.push_back({m.dst, m.dst + m.length});
  std::sort(used.begin(), used.end());
  uint64_t cursor = region.va, end = region.va + region.length;
  used.push_back({end, end});
  for (auto& [low, high] : used) {
    if (low > cursor) {
      for (const vdl::Segment& s : region.translate(cursor, low - cursor)) {
        vdl::Bytes before(s.length);
        for (size_t k = 0; k < s.length; k++) before[k] = b.endpoint[side]->memory().background(s.phys + k);
        b.board.expect_bytes(side, s.phys, before);
      }
    }
    cursor = std::max(cursor, high);
  }
}

void expect_memory(Bench& b, const Flow& f, const std::function<bool(size_t)>& exact) {
  expect_gaps_untouched(b, f, false);
  expect_gaps_untouched(b, f, true);
  for (size_t i = 0; i < f.messages.size(); i++) {
    const Message& m = f.messages[i];
    if (!m.posted) continue;
    int source = m.read() ? 1 - f.from : f.from;
    int target = 1 - source;
    const Buffer& from = m.read() ? f.rsrc : f.src;
    const Buffer& to = m.read() ? f.sink : f.dst;
    vdl::Bytes data = from.read(b.endpoint[source]->memory(), m.src, m.length);
    uint64_t at = 0;
    for (const vdl::Segment& s : to.translate(m.dst, m.length)) {
      vdl::Bytes piece(data.begin() + long(at), data.begin() + long(at + s.length));
      if (exact(i)) {
        b.board.expect_bytes(target, s.phys, piece);
      } else {
        vdl::Bytes before(piece.size());
        for (size_t k = 0; k < piece.size(); k++) before[k] = b.endpoint[target]->memory().background(s.phys + k);
        b.board.expect_either(target, s.phys, before, piece);
      }
      at += s.length;
    }
  }
}

// Run posting and polling until every posted WQE has completed; a stall is a hang
bool drive_flows(Bench& b, std::vector<Flow*> flows, uint64_t limit) {
  uint64_t stall_limit = uint64_t(b.opt.num("stall_limit", 300000));
  size_t batch = size_t(b.opt.num("batch", 64));
  uint64_t end = b.world->cycle + limit;
  b.board.last_progress = b.world->cycle;
  while (!b.world->stopped) {
    bool all = true;
    for (Flow* f : flows) {
      post_some(b, *f, batch);
      all &= f->done();
    }
    if (all && b.board.outstanding_total() == 0) return true;
    b.world->run(64);
    if (b.world->cycle - b.board.last_progress > stall_limit) {
      VDL_ERROR("hang: no new data, ACK or completion for %llu cycles (%zu WQEs outstanding)",
                (unsigned long long)stall_limit, b.board.outstanding_total());
      return false;
    }
    if (b.world->cycle > end) {
      VDL_ERROR("watchdog: traffic did not finish within %llu cycles", (unsigned long long)limit);
      return false;
    }
  }
  return false;
}

void check_state(Bench& b, int side, uint32_t want) {
  vdl::CommandResult r = b.host[side]->query(b.qp[side].qpn);
  uint32_t state = r.results[0] & 7;
  if (r.status != VDL_CST_OK || state != want) {
    VDL_ERROR("side %d QP %u: QUERY_QP status %u state %u cause %u, expected state %u", side, b.qp[side].qpn,
              r.status, state, (r.results[0] >> 4) & 15, want);
  }
}

void print_goodput(Bench& b, int side) {
  const Scoreboard::Traffic& t = b.board.traffic[side];
  if (!t.data_frames) return;
  double seconds = double(t.last_beat - t.first_beat + 1) / 384e6;
  double gbps = double(t.payload) * 8 / seconds / 1e9;
  std::printf("goodput: %.2f Gb/s, make test (%s: one QP, %lld B MTU, %llu bytes in %llu data frames, "
              "host read latency up to %lld cycles, %s pages; target 95 Gb/s)\n",
              gbps, b.name.c_str(), (long long)b.opt.num("mtu", 4096), (unsigned long long)t.payload,
              (unsigned long long)t.data_frames, (long long)b.opt.num("lat_max", 200),
              b.opt.str("page", "4k").c_str());
  if (b.opt.num("goodput_min", 0) && gbps < double(b.opt.num("goodput_min", 0))) {
    VDL_ERROR("goodput %.2f Gb/s is below the target of %lld Gb/s", gbps, (long long)b.opt.num("goodput_min", 0));
  }
}

// WRITE and WRITE with immediate in one or both directions
static bool test_traffic(Bench& b) {
  if (!b.bring_up() || !b.connect(uint32_t(b.opt.num("qpn_a", 5)), uint32_t(b.opt.num("qpn_b", 9)))) return false;
  vdl::Rng rng = b.world->rng.fork(7);
  std::string dir = b.opt.str("dir", "ab");
  size_t count = size_t(b.opt.num("count", 16));
  std::vector<Flow> flows;
  if (dir == "ab" || dir == "both") flows.push_back(make_flow(b, 0, count, rng.fork(1)));
  if (dir == "ba" || dir == "both") flows.push_back(make_flow(b, 1, count, rng.fork(2)));
  std::vector<Flow*> pointers;
  for (Flow& f : flows) pointers.push_back(&f);

  bool ok = drive_flows(b, pointers, uint64_t(b.opt.num("cycles", 3000000)));
  if (ok) b.quiesce(2000);
  for (Flow& f : flows) expect_memory(b, f, [](size_t) { return true; });
  if (ok) {
    check_state(b, 0, VDL_QPS_RTS);
    check_state(b, 1, VDL_QPS_RTS);
  }
  if (b.opt.num("goodput", 0)) print_goodput(b, 0);
  return ok;
}

// A payload read error: the frame leaves with an inverted CRC, the peer drops it, the local QP flushes
static bool test_read_error(Bench& b) {
  if (!b.bring_up() || !b.connect(5, 9)) return false;
  RtlEndpointBase* a = b.rtl(0);
  if (!a) {
    VDL_ERROR("read_error needs side a to be RTL");
    return false;
  }
  vdl::Rng rng = b.world->rng.fork(7);
  size_t count = size_t(b.opt.num("count", 8));
  Flow f = make_flow(b, 0, count, rng.fork(1));
  size_t victim = size_t(b.opt.num("victim", count / 2));
  uint32_t mtu = b.qp[0].mtu();

  // Poison 64 bytes inside the victim's source, in the middle of one packet
  const Message& m = f.messages[victim];
  uint64_t poison_va = m.src + m.length / 2;
  uint64_t poison = f.src.translate(poison_va, 1)[0].phys & ~63ull;
  a->inject_error(poison, poison + 64, true);
  uint32_t bad_packet = uint32_t((poison_va - m.src) / mtu);
  b.board.allow_error(0, b.qp[0].qpn);
  b.board.allow_pending_receives(1, b.qp[1].qpn);
  b.expected_inverted = 1;
  b.inverted_at_least = true;

  // Every WQE completes on a; the QP must end in ERROR
  post_some(b, f, count);
  b.world->run_until([&] { return b.board.outstanding(0, b.qp[0].qpn, false) == 0; }, 2000000,
                     "completion of every WQE after a payload read error");
  b.quiesce(3000);
  check_state(b, 0, VDL_QPS_ERROR);
  check_state(b, 1, VDL_QPS_RTS);
  vdl::CommandResult q = b.host[0]->query(b.qp[0].qpn);
  uint32_t cause = (q.results[0] >> 4) & 15;
  if (cause != VDL_ST_AXI_ERROR) VDL_ERROR("side a QP error cause %u, expected AXI_ERROR (%u)", cause, VDL_ST_AXI_ERROR);
  if (!(q.results[0] & (1u << 8))) VDL_ERROR("side a QP is not drained after its flush (RES0 %08x)", q.results[0]);
  uint32_t irq = b.endpoint[0]->reg_read(VDL_REG_IRQ_STATUS);
  if ((irq & (VDL_IRQ_AXI_ERROR | VDL_IRQ_QP_ERROR)) != (VDL_IRQ_AXI_ERROR | VDL_IRQ_QP_ERROR))
    VDL_ERROR("side a IRQ_STATUS %08x, expected AXI_ERROR and QP_ERROR set", irq);

  // Messages before the victim may or may not have landed; the poisoned packet never does
  expect_memory(b, f, [&](size_t) { return false; });
  uint64_t packet_dst = m.dst + uint64_t(bad_packet) * mtu;
  uint32_t packet_len = std::min<uint32_t>(mtu, m.length - bad_packet * mtu);
  for (const vdl::Segment& s : f.dst.translate(packet_dst, packet_len)) {
    vdl::Bytes before(s.length);
    for (size_t k = 0; k < s.length; k++) before[k] = b.endpoint[1]->memory().background(s.phys + k);
    b.board.expect_bytes(1, s.phys, before);
  }
  return true;
}

// Register values after a reset, before software writes any
static void check_reset_values(Bench& b, int side) {
  struct Value {
    uint32_t address;
    uint32_t value;
  };
  static const Value values[] = {
      {VDL_REG_ID, VDL_ID_VALUE}, {VDL_REG_CTRL, 0},          {VDL_REG_MAC_LO, 0},
      {VDL_REG_MAC_HI, 0},        {VDL_REG_IP_ADDR, 0},       {VDL_REG_UDP_PORT, 0x5644},
      {VDL_REG_TICK, 384},        {VDL_REG_RTO_MIN, 50},      {VDL_REG_RTO_MAX, 50000},
      {VDL_REG_RTO_INIT, 1000},   {VDL_REG_IRQ_STATUS, 0},    {VDL_REG_IRQ_ENABLE, 0},
      {VDL_REG_ERR_QP, 0},        {VDL_REG_CMD_STATUS, 0},    {VDL_REG_CLASS_CFG(0), 0x2001},
      {VDL_REG_CLASS_CFG(7), 0x2001}, {VDL_REG_CLASS_RATE(3), 0}, {VDL_REG_CLASS_POOL(5), 0x8000},
      {VDL_REG_CNT_QP_SEL(0), 0}, {VDL_REG_CNT_QP_SEL(37), 37}, {VDL_REG_CQ_CI(0), 0},
      {VDL_REG_CQ_PI(1), 0},      {0x0FFC, 0},
  };
  for (const Value& v : values) {
    uint32_t seen = b.endpoint[side]->reg_read(v.address);
    if (seen != v.value) {
      VDL_ERROR("side %d register %#06x reads %08x after reset, expected %08x", side, v.address, seen, v.value);
    }
  }
}

// Core reset of side b in mid-traffic with side a still sending, then a clean second round
static bool test_core_reset(Bench& b) {
  if (!b.bring_up() || !b.connect(5, 9)) return false;
  RtlEndpointBase* victim = b.rtl(1);
  if (!victim) {
    VDL_ERROR("core_reset needs side b to be RTL");
    return false;
  }
  vdl::Rng rng = b.world->rng.fork(7);
  size_t count = size_t(b.opt.num("count", 12));
  Flow ab = make_flow(b, 0, count, rng.fork(1));
  Flow ba = make_flow(b, 1, count, rng.fork(2));
  b.board.allow_error(0, b.qp[0].qpn);
  b.board.allow_pending_receives(0, b.qp[0].qpn);

  // The reset comes once a third of a's WQEs have completed, so a still has data in flight
  post_some(b, ab, count);
  post_some(b, ba, count);
  size_t keep = count - count / 3;
  b.world->run_until([&] { return b.board.outstanding(0, b.qp[0].qpn, false) <= keep; }, 2000000,
                     "the first third of a's completions");

  // Reset b alone; a frame and a register read wait for the first cycle after release
  victim->hold_frame_for_release = true;
  victim->set_reset(true);
  b.board.forget(1);
  b.host[1]->reset_software();
  b.world->run(uint64_t(b.opt.num("reset_cycles", 40)));
  victim->set_reset(false);
  uint32_t id = victim->reg_read_first_cycle(VDL_REG_ID);
  if (id != VDL_ID_VALUE) VDL_ERROR("side b ID read in the first cycle after reset gave %08x", id);
  if (victim->first_cycle_register_at != victim->reset_released_at)
    VDL_ERROR("the register read was not presented in the first cycle after reset");
  if (victim->first_cycle_frame_at != victim->reset_released_at)
    VDL_ERROR("no frame was presented in the first cycle after reset");
  uint32_t status = victim->reg_read(VDL_REG_STATUS);
  if (status & VDL_STATUS_INIT_DONE) VDL_ERROR("side b STATUS %08x shows INIT_DONE right after reset", status);
  check_reset_values(b, 1);

  // a keeps retrying into a peer that lost its QP, until the retry limit flushes its WQEs
  b.world->run_until([&] { return b.board.outstanding(0, b.qp[0].qpn, false) == 0; }, 400000,
                     "flush of side a after its peer was reset");
  check_state(b, 0, VDL_QPS_ERROR);
  uint32_t cause = (b.host[0]->query(b.qp[0].qpn).results[0] >> 4) & 15;
  if (cause != VDL_ST_RETRY_EXCEEDED) VDL_ERROR("side a QP error cause %u, expected RETRY_EXCEEDED", cause);

  // Nothing from the first round may have been placed after the reset
  expect_memory(b, ab, [](size_t) { return false; });
  expect_memory(b, ba, [](size_t) { return false; });

  // Second round on fresh QPs
  b.world->run_until([&] { return b.endpoint[1]->reg_read(VDL_REG_STATUS) & VDL_STATUS_INIT_DONE; }, 20000,
                     "end of the init sweep after reset");
  if (!b.host[1]->init(b.host_config[1])) return false;
  b.host[1]->create_cq(0, 10);
  b.host[1]->create_cq(1, 10);
  b.world->run_until([&] { return (b.host[0]->query(b.qp[0].qpn).results[0] >> 8) & 1; }, 200000,
                     "drained flag of side a");
  b.host[0]->modify_state(b.qp[0].qpn, VDL_QPS_RESET);
  b.board.forget(0);
  b.host[0]->reset_software();
  b.host[0]->create_cq(0, 10);
  b.host[0]->create_cq(1, 10);
  if (!b.connect(6, 10)) return false;
  Flow ab2 = make_flow(b, 0, count, rng.fork(3));
  Flow ba2 = make_flow(b, 1, count, rng.fork(4));
  bool ok = drive_flows(b, {&ab2, &ba2}, 3000000);
  if (ok) b.quiesce(2000);
  expect_memory(b, ab2, [](size_t) { return true; });
  expect_memory(b, ba2, [](size_t) { return true; });
  return ok;
}

// Per-QP counter of one side, read through CNT_INDEX (slot i counts QPN i after reset)
uint64_t qp_counter(Bench& b, int side, uint32_t qpn, uint32_t event) {
  Endpoint& e = *b.endpoint[side];
  e.reg_write(VDL_REG_CNT_INDEX, VDL_CNT_INDEX_QP(qpn, event));
  uint64_t low = e.reg_read(VDL_REG_CNT_LO);
  return low | uint64_t(e.reg_read(VDL_REG_CNT_HI)) << 32;
}

// Counterexamples of the message model, replayed between the instances with the requester on a.
// The messages come from the test line: [WRITE 64,] READ 2 KB at PSN p, SEND 64.
static bool test_counterexample(Bench& b) {
  if (!b.bring_up() || !b.connect(5, 9)) return false;
  std::string which = b.opt.str("case", "1");
  bool write_first = which == "4b";
  uint32_t p = vdl::psn_add(b.qp[0].send_psn, write_first ? 1 : 0);
  uint32_t qpn_a = b.qp[0].qpn, qpn_b = b.qp[1].qpn;
  Link& forward = *b.world->link[0];
  Link& backward = *b.world->link[1];
  using Verdict = Link::Verdict;

  // What each side saw, for the checks and the link rules
  struct Seen {
    std::vector<vdl::Packet> read_requests;  // sent by a
    int retx_frames = 0;                     // sent by a with RETX
    int send_retx = 0;                       // SEND at p+2 sent again by a
    int send_at_b = 0;                       // copies of the SEND delivered to b
    bool response[2] = {false, false};       // responses for p and p+1 delivered to a
    bool ack_p3_at_a = false;
    bool send_sacked = false;                // b sent an ACK with the SEND's bit set
    bool retx_write_at_b = false, retx_read_at_b = false;
    uint64_t resumed_at = 0;
  } seen;
  uint32_t send_psn = vdl::psn_add(p, 2);

  b.board.tx_hook = [&](int side, const vdl::Packet& k, uint64_t) {
    if (side == 0) {
      if (k.opcode == vdl::kReadRequest) seen.read_requests.push_back(k);
      if (k.flags & vdl::kFlagRetx) seen.retx_frames++;
      if (vdl::is_send(k.opcode) && k.psn == send_psn && (k.flags & vdl::kFlagRetx)) seen.send_retx++;
    } else if (k.opcode == vdl::kAck) {
      uint32_t bit = vdl::psn_diff(send_psn, k.psn) - 1;
      if (bit < 128 && k.sack_bit(int(bit))) seen.send_sacked = true;
    }
  };
  b.board.rx_hook = [&](int side, const vdl::Packet& k, uint64_t) {
    if (side == 0) {
      if (vdl::is_read_response(k.opcode) && vdl::psn_diff(k.psn, p) < 2) seen.response[vdl::psn_diff(k.psn, p)] = true;
      if (k.opcode == vdl::kAck && k.psn == vdl::psn_add(p, 3)) seen.ack_p3_at_a = true;
    } else {
      if (vdl::is_send(k.opcode) && k.psn == send_psn) seen.send_at_b++;
      if ((k.flags & vdl::kFlagRetx) && vdl::is_write(k.opcode) && k.psn == vdl::psn_add(p, -1))
        seen.retx_write_at_b = true;
      if ((k.flags & vdl::kFlagRetx) && k.opcode == vdl::kReadRequest && k.psn == p) seen.retx_read_at_b = true;
    }
  };

  // Link rules of each case
  bool first_response = true, hold_sends = true, drop_acks = false;
  bool original_read = true, first_write = true, first_retx_p1 = true;
  if (which == "1") {
    backward.rule = [&](const vdl::Packet& k) {
      if (vdl::is_read_response(k.opcode) && k.psn == p && first_response) {
        first_response = false;
        return Verdict::kDrop;
      }
      return Verdict::kPass;
    };
  } else if (which == "2") {
    forward.rule = [&](const vdl::Packet& k) {
      if (k.opcode == vdl::kReadRequest && original_read) {
        original_read = false;
        return Verdict::kPark;
      }
      return Verdict::kPass;
    };
    backward.rule = [&](const vdl::Packet& k) {
      if (vdl::is_read_response(k.opcode) && k.psn == p && first_response) {
        first_response = false;
        return Verdict::kPark;
      }
      return Verdict::kPass;
    };
  } else if (which == "3") {
    forward.rule = [&](const vdl::Packet& k) {
      if (k.opcode == vdl::kReadRequest && !(k.flags & vdl::kFlagRetx) && original_read) {
        original_read = false;
        return Verdict::kPark;
      }
      if (k.opcode == vdl::kReadRequest && (k.flags & vdl::kFlagRetx) && k.psn == vdl::psn_add(p, 1) &&
          first_retx_p1) {
        first_retx_p1 = false;
        return Verdict::kDrop;
      }
      if (vdl::is_send(k.opcode) && hold_sends) return Verdict::kPark;
      return Verdict::kPass;
    };
  } else if (which == "4" || which == "4b") {
    forward.rule = [&](const vdl::Packet& k) {
      if (write_first && vdl::is_write(k.opcode) && first_write) {
        first_write = false;
        return Verdict::kPark;
      }
      if (!write_first && k.opcode == vdl::kReadRequest && original_read) {
        original_read = false;
        return Verdict::kPark;
      }
      return Verdict::kPass;
    };
    backward.rule = [&](const vdl::Packet& k) {
      if (drop_acks && k.opcode == vdl::kAck && k.psn == vdl::psn_add(p, 3)) return Verdict::kDrop;
      return Verdict::kPass;
    };
  } else {
    VDL_ERROR("unknown counterexample case %s", which.c_str());
    return false;
  }

  Flow f = make_flow(b, 0, size_t(b.opt.num("count", 2)), b.world->rng.fork(7));
  post_some(b, f, 16);
  bool drop_once = b.opt.num("drop_last_ack", 0) != 0;
  uint64_t limit = uint64_t(b.opt.num("step_limit", 100000));

  if (which == "1") {
    b.world->run_until([&] { return seen.response[1]; }, limit, "the response for p+1");
    vdl::CommandResult q = b.host[0]->query(qpn_a);
    if (!seen.response[0] && q.results[2] != p)
      VDL_ERROR("CE-1: UNA is %u after the response for p+1, expected p = %u", q.results[2], p);
  } else if (which == "2") {
    b.world->run_until([&] { return seen.send_at_b > 0; }, limit, "the SEND at b");
    forward.unpark(b.world->cycle);
    b.world->run_until([&] { return seen.response[1] && seen.ack_p3_at_a; }, limit,
                       "the response for p+1 and the ACK for p+3 at a");
    backward.unpark(b.world->cycle);
    b.world->run_until([&] { return seen.response[0]; }, limit, "the response for p");
    // Placement and the READ-response op take some cycles after the frame reaches the port,
    // so UNA is polled for a bounded time
    uint64_t deadline = b.world->cycle + 2000;
    vdl::CommandResult q = b.host[0]->query(qpn_a);
    while (q.results[2] != vdl::psn_add(p, 3) && b.world->cycle < deadline) {
      b.world->run(64);
      q = b.host[0]->query(qpn_a);
    }
    if (q.results[2] != vdl::psn_add(p, 3))
      VDL_ERROR("CE-2: UNA is %u once the response for p arrived, expected p+3 = %u", q.results[2],
                vdl::psn_add(p, 3));
  } else if (which == "3") {
    b.world->run_until([&] { return seen.retx_read_at_b; }, limit, "the resent READ request for p at b");
    b.world->run(400);
    hold_sends = false;
    forward.unpark(b.world->cycle);
  } else if (which == "4") {
    // ACKs for p+3 may overtake the responses, so they are dropped from the release on
    b.world->run_until([&] { return seen.send_sacked; }, limit, "b's SACK of the SEND");
    drop_acks = drop_once;
    forward.unpark(b.world->cycle);
    b.world->run_until([&] { return seen.response[0] && seen.response[1]; }, limit, "both READ responses at a");
    b.world->run_until([&] { return !drop_once || seen.send_retx > 0; }, limit, "the RTO resend of the SEND");
    drop_acks = false;
  } else {
    // b sends nothing from the first READ request on, so its sequence NAK is still pending when
    // the resent requests have been executed, and is then built naming p+3
    b.world->run_until([&] { return !seen.read_requests.empty(); }, limit, "the READ request");
    b.endpoint[1]->tx_paused = true;
    b.world->run_until([&] { return seen.send_at_b > 0; }, limit, "the SEND at b");
    forward.unpark(b.world->cycle);
    b.world->run_until([&] { return seen.retx_write_at_b && seen.retx_read_at_b; }, limit,
                       "the resent WRITE and READ request at b");
    b.world->run(300);
    b.endpoint[1]->tx_paused = false;
  }

  bool ok = drive_flows(b, {&f}, 1000000);
  if (ok) b.quiesce(2000);
  expect_memory(b, f, [](size_t) { return true; });
  check_state(b, 0, VDL_QPS_RTS);
  check_state(b, 1, VDL_QPS_RTS);

  // Case checks on what a sent
  if (which == "1") {
    int resent = 0;
    for (const vdl::Packet& k : seen.read_requests) {
      if (!(k.flags & vdl::kFlagRetx)) continue;
      resent++;
      if (k.psn != p || k.offset != 0 || k.msg_len != b.qp[0].mtu())
        VDL_ERROR("CE-1: resent READ request PSN %u offset %u length %u, expected PSN %u, offset 0, one MTU", k.psn,
                  k.offset, k.msg_len, p);
    }
    if (resent != 1) VDL_ERROR("CE-1: %d READ requests resent, expected exactly one", resent);
  }
  if (which == "2") {
    if (seen.retx_frames) VDL_ERROR("CE-2: a sent %d retransmissions, expected none", seen.retx_frames);
    uint64_t timeouts = qp_counter(b, 0, qpn_a, 6);
    if (timeouts) VDL_ERROR("CE-2: a counted %llu RTO expiries, expected none", (unsigned long long)timeouts);
  }
  if (which == "3") {
    uint64_t duplicates = qp_counter(b, 1, qpn_b, 7);
    uint64_t extra_sends = seen.send_at_b > 0 ? uint64_t(seen.send_at_b - 1) : 0;
    if (duplicates != extra_sends)
      VDL_ERROR("CE-3: b counted %llu duplicates, expected %llu (extra SEND copies only, not the straddling READ)",
                (unsigned long long)duplicates, (unsigned long long)extra_sends);
  }
  if ((which == "4" && drop_once) || which == "4b") {
    if (!seen.send_retx) VDL_ERROR("CE-4: the RTO never resent the SACKed SEND at UNA");
  }
  if (which == "4" || which == "4b") {
    uint32_t retry = b.host[0]->query(qpn_a).results[4] & 7;
    if (retry) VDL_ERROR("CE-4: retry count %u at the end, expected 0", retry);
  }
  return ok;
}

int run_test(const Options& opt) {
  std::string name = opt.str("name", "test");
  uint64_t seed = uint64_t(opt.num("seed", 1));
  std::string test = opt.str("test", "traffic");
  vdl::Log::get().quiet = !opt.num("verbose", 0);
  for (const std::string& arg : opt.bad) VDL_ERROR("argument %s is not of the form --key=value", arg.c_str());

  Bench bench(opt, name, seed, opt.str("out", "build/tests"));
  bool ok = bench.build();
  if (ok) {
    if (test == "traffic")
      ok = test_traffic(bench);
    else if (test == "read_error")
      ok = test_read_error(bench);
    else if (test == "core_reset")
      ok = test_core_reset(bench);
    else if (test == "counterexample")
      ok = test_counterexample(bench);
    else if (test.rfind("qps_", 0) == 0)
      ok = run_qps_test(bench, test);
    else if (!run_protection_test(test, bench, &ok) && !run_readloss_test(test, bench, &ok) &&
               !run_more_test(test, bench, &ok) && !run_err2_test(test, bench, &ok) &&
               !run_rdadmit_test(test, bench, &ok) && !run_iso_test(test, bench, &ok) &&
               !run_storm_test(test, bench, &ok) && !run_share0_test(test, bench, &ok) &&
               !run_reset_test(test, bench, &ok) && !run_ce_test(test, bench, &ok) &&
               !run_ring_test(test, bench, &ok) && !run_rwqe_test(test, bench, &ok) &&
               !run_pgl_test(test, bench, &ok) && !run_resetaxi_test(test, bench, &ok) &&
               !run_resetprot_test(test, bench, &ok) && !run_share1_test(test, bench, &ok) &&
               !run_ce20_test(test, bench, &ok) && !run_away_test(test, bench, &ok) &&
               !run_sharewrite_test(test, bench, &ok)) {
      VDL_ERROR("unknown test %s", test.c_str());
      ok = false;
    }
  }
  if (bench.world) bench.finish();
  Cover::get().write(bench.out_dir + "/" + name + ".cover");
  bool pass = ok && vdl::Log::get().errors() == 0;
  std::printf("%s %s (seed %llu, %ld errors)\n", pass ? "PASS" : "FAIL", name.c_str(), (unsigned long long)seed,
              vdl::Log::get().errors());
  return pass ? 0 : 1;
}

}  // namespace tb
