// Top-level tests of SENDs that wait for their receive WQE reads at a slow host
#include <algorithm>
#include <cstdio>
#include <map>

#include "tb_cover.h"
#include "tb_lanes.h"
#include "vdl_regs.h"

namespace tb {

namespace {

uint64_t class_counter(Bench& b, int side, int cls, uint32_t event) {
  Endpoint& e = *b.endpoint[side];
  e.reg_write(VDL_REG_CNT_INDEX, VDL_CNT_INDEX_CLASS(cls, event));
  uint64_t low = e.reg_read(VDL_REG_CNT_LO);
  return low | uint64_t(e.reg_read(VDL_REG_CNT_HI)) << 32;
}

constexpr int kSendClass = 1;
constexpr uint64_t kSlot = 1024;

// One QP pair carrying single-packet SENDs from a to b, one SEND open at a time
struct SendLane {
  Lane lane;
  Buffer source, target;
  std::vector<uint32_t> lengths;
  size_t posted = 0;
  uint64_t next_at = 0;
  std::vector<uint64_t> rung, arrived, placed, completed;
  std::vector<uint32_t> copies, copies_posted;  // all copies, and those after the RQ doorbell
  std::vector<std::pair<size_t, uint64_t>> receive_due;  // message, cycle of its RQ doorbell
};

// One QP pair keeping a few equal messages open, to load b's host read port
struct LoadLane {
  Lane lane;
  int from = 0;
  uint8_t opcode = VDL_WOP_READ;
  Buffer source, target;
  uint32_t length = 0;
  size_t depth = 0;
  size_t posted = 0;
};

uint32_t receive_index(const SendLane& s, size_t message) {
  return uint32_t(message) & ((1u << s.lane.qp[1].rq_log) - 1);
}

void post_receive(Bench& b, SendLane& s, size_t message, bool ring) {
  RecvWqe r;
  r.addr = s.target.va + message * kSlot;
  r.length = s.lengths[message];
  r.lkey = s.target.key;
  uint32_t qpn = s.lane.qp[1].qpn;
  uint16_t index = b.host[1]->post_recv(qpn, r);
  b.board.receive_ranges(1, qpn, index, s.target.translate(r.addr, r.length));
  ExpectedCqe e;
  e.opcode = VDL_COP_RECV;
  e.wqe_index = index;
  e.cq = s.lane.qp[1].recv_cq;
  e.check_length = true;
  e.byte_len = r.length;
  b.board.expect(1, qpn, true, e);
  if (ring) {
    b.host[1]->ring_rq(qpn);
    s.rung[message] = b.world->cycle;
  }
}

void post_load(Bench& b, LoadLane& l) {
  size_t open = b.board.outstanding(l.from, l.lane.qp[l.from].qpn, false);
  while (open < l.depth) {
    uint64_t slot = (l.posted % l.depth) * l.length;
    SendWqe w;
    w.opcode = l.opcode;
    w.length = l.length;
    if (l.opcode == VDL_WOP_READ) {
      w.laddr = l.target.va + slot;
      w.lkey = l.target.key;
      w.raddr = l.source.va;
      w.rkey = l.source.key;
    } else {
      w.laddr = l.source.va;
      w.lkey = l.source.key;
      w.raddr = l.target.va + slot;
      w.rkey = l.target.key;
    }
    post_one(b, l.lane, l.from, w);
    l.posted++;
    open++;
  }
}

// Many QPs of a send single-packet SENDs to b, whose host answers reads after up to lat_max cycles
// while READ responses to a and WRITEs from b keep its read port busy. Each SEND must be placed
// and completed within a bound taken from Receiving and Host memory reads.
bool test_rwqe_wait(Bench& b) {
  if (!b.bring_up()) return false;
  size_t senders = size_t(b.opt.num("send_qps", 32));
  size_t second = size_t(b.opt.num("second_qps", 0));
  uint64_t second_at = uint64_t(b.opt.num("second_at", 3000));
  size_t readers = size_t(b.opt.num("read_qps", 8));
  size_t writers = size_t(b.opt.num("write_qps", 8));
  size_t count = size_t(b.opt.num("count", 8));
  uint32_t qpn_a = uint32_t(b.opt.num("qpn_a", 100));
  uint32_t qpn_b = uint32_t(b.opt.num("qpn_b", 200));
  uint32_t size_min = uint32_t(b.opt.num("size_min", 64));
  uint32_t mtu_bytes = uint32_t(b.opt.num("mtu", 1024));
  uint64_t gap_max = uint64_t(b.opt.num("gap_max", 500));
  std::string rq = b.opt.str("rq", "with");
  uint64_t rq_delay = uint64_t(b.opt.num("rq_delay", 2500));
  uint64_t latency_min = uint64_t(b.opt.num("b_lat_min", b.opt.num("lat_min", 20)));
  uint64_t latency = uint64_t(b.opt.num("b_lat_max", b.opt.num("lat_max", 200)));
  uint64_t tick = uint64_t(b.opt.num("tick", 384));
  uint64_t rnr_delay = uint64_t(b.opt.num("rnr_delay", 10));
  uint64_t link = uint64_t(b.opt.num("latency", 200));
  uint32_t pd = uint32_t(b.opt.num("pd", 7));
  uint32_t qpn_last = std::max(qpn_a, qpn_b) + 64 + uint32_t(readers + writers) - 1;
  if (senders > 32 || count > 256 || mtu_bytes > kSlot || (rq != "with" && rq != "ahead" && rq != "late") ||
      std::min(qpn_a, qpn_b) < 2 || qpn_last > 1023) {
    VDL_ERROR("rwqe_wait takes at most 32 SEND QPs, 256 SENDs each, an MTU of at most 1,024, --rq=with, ahead "
              "or late, and QPNs from 2 to 1,023");
    return false;
  }

  // Classes: the SEND QPs alone in class 1, so that its drop counters are theirs
  for (int s = 0; s < 2; s++) {
    b.endpoint[s]->reg_write(VDL_REG_CLASS_CFG(0), VDL_CLASS_CFG_WORD(VDL_CLASS_MINIMUM, 128));
    b.endpoint[s]->reg_write(VDL_REG_CLASS_CFG(kSendClass), VDL_CLASS_CFG_WORD(VDL_CLASS_MINIMUM, 127));
  }

  // QP pairs
  vdl::Rng rng = b.world->rng.fork(41);
  std::vector<SendLane> sends(senders);
  std::vector<LoadLane> loads(readers + writers);
  Lane first;
  if (!open_lane(b, first, 1, 1, true)) return false;
  std::map<uint32_t, size_t> by_qpn;
  for (size_t i = 0; i < senders; i++) {
    SendLane& s = sends[i];
    if (!open_lane(b, s.lane, qpn_a + uint32_t(i), qpn_b + uint32_t(i), false, kSendClass)) return false;
    by_qpn[s.lane.qp[1].qpn] = i;
    for (size_t m = 0; m < count; m++)
      s.lengths.push_back(size_min + uint32_t(rng.below(mtu_bytes - size_min + 1)));
    s.source = b.host[0]->create_region(kSlot, pd, VDL_RIGHT_LOCAL_READ, true, rng.below(4096), false);
    s.target = b.host[1]->create_region(count * kSlot, pd, VDL_RIGHT_LOCAL_WRITE, true, rng.below(4096), true);
    for (const vdl::Segment& g : s.source.translate(s.source.va, s.source.length))
      b.endpoint[0]->memory().fill_random(g.phys, g.length, rng.next());
    s.rung.assign(count, 0);
    s.arrived.assign(count, 0);
    s.placed.assign(count, 0);
    s.completed.assign(count, 0);
    s.copies.assign(count, 0);
    s.copies_posted.assign(count, 0);
    s.next_at = b.world->cycle + (i >= senders - second ? second_at : 0) + rng.below(gap_max + 1);
    if (rq == "ahead") {
      for (size_t m = 0; m < count; m++) post_receive(b, s, m, m + 1 == count);
      std::fill(s.rung.begin(), s.rung.end(), b.world->cycle);
    }
  }
  for (size_t i = 0; i < loads.size(); i++) {
    LoadLane& l = loads[i];
    bool read = i < readers;
    if (!open_lane(b, l.lane, qpn_a + 64 + uint32_t(i), qpn_b + 64 + uint32_t(i), false, 0)) return false;
    l.from = read ? 0 : 1;
    l.opcode = read ? VDL_WOP_READ : VDL_WOP_WRITE;
    l.length = uint32_t(b.opt.num(read ? "read_size" : "write_size", 16384));
    l.depth = size_t(b.opt.num("load_depth", 4));
    int data_side = read ? 1 : l.from, place_side = 1 - data_side;
    l.source = b.host[data_side]->create_region(l.length, pd, read ? VDL_RIGHT_REMOTE_READ : VDL_RIGHT_LOCAL_READ,
                                                true, rng.below(4096), false);
    l.target = b.host[place_side]->create_region(l.depth * l.length, pd,
                                                 read ? VDL_RIGHT_LOCAL_WRITE : VDL_RIGHT_REMOTE_WRITE, true,
                                                 rng.below(4096), true);
    for (const vdl::Segment& g : l.source.translate(l.source.va, l.source.length))
      b.endpoint[data_side]->memory().fill_random(g.phys, g.length, rng.next());
  }

  // Where each SEND arrives, lands and completes at b
  std::map<uint64_t, std::pair<size_t, size_t>> placement;  // phys start -> lane, message
  std::map<uint64_t, uint64_t> placement_end;
  for (size_t i = 0; i < senders; i++)
    for (size_t m = 0; m < count; m++)
      for (const vdl::Segment& g : sends[i].target.translate(sends[i].target.va + m * kSlot, sends[i].lengths[m])) {
        placement[g.phys] = {i, m};
        placement_end[g.phys] = g.phys + g.length;
      }
  b.board.rx_hook = [&](int side, const vdl::Packet& k, uint64_t cycle) {
    if (side != 1 || !vdl::is_send(k.opcode)) return;
    auto it = by_qpn.find(k.qpn);
    if (it == by_qpn.end()) return;
    SendLane& s = sends[it->second];
    size_t m = size_t(vdl::psn_diff(k.psn, s.lane.qp[0].send_psn));
    if (m >= count) return;
    if (!s.arrived[m]) s.arrived[m] = cycle;
    s.copies[m]++;
    if (s.rung[m] && cycle >= s.rung[m]) s.copies_posted[m]++;
  };
  b.board.write_hook = [&](int side, uint64_t address, uint64_t) {
    if (side != 1) return;
    auto it = placement.upper_bound(address);
    if (it == placement.begin()) return;
    --it;
    if (address >= placement_end[it->first]) return;
    SendLane& s = sends[it->second.first];
    if (!s.placed[it->second.second]) s.placed[it->second.second] = b.world->cycle;
  };
  b.board.cqe_hook = [&](int side, int, const Cqe& c) {
    if (side != 1 || c.opcode != VDL_COP_RECV) return;
    auto it = by_qpn.find(c.qpn);
    if (it == by_qpn.end()) return;
    SendLane& s = sends[it->second];
    for (size_t m = 0; m < count; m++)
      if (receive_index(s, m) == c.wqe_index && s.rung[m] && !s.completed[m]) {
        s.completed[m] = b.world->cycle;
        break;
      }
  };

  // Posting: a SEND once its QP's last one has completed at both ends
  auto step = [&] {
    uint64_t now = b.world->cycle;
    bool sending = false;
    for (SendLane& s : sends) {
      for (size_t k = 0; k < s.receive_due.size();) {
        if (now >= s.receive_due[k].second) {
          post_receive(b, s, s.receive_due[k].first, true);
          s.receive_due.erase(s.receive_due.begin() + long(k));
        } else {
          k++;
        }
      }
      if (s.posted < count) sending = true;
      if (s.posted == count || now < s.next_at || !s.receive_due.empty()) continue;
      size_t receives_left = rq == "ahead" ? count - s.posted : 0;
      if (b.board.outstanding(0, s.lane.qp[0].qpn, false) ||
          b.board.outstanding(1, s.lane.qp[1].qpn, true) > receives_left)
        continue;
      size_t m = s.posted;
      if (rq == "with") post_receive(b, s, m, true);
      if (rq == "late") s.receive_due.push_back({m, now + rq_delay});
      SendWqe w;
      w.opcode = VDL_WOP_SEND;
      w.length = s.lengths[m];
      w.laddr = s.source.va;
      w.lkey = s.source.key;
      post_one(b, s.lane, 0, w);
      s.posted++;
      s.next_at = now + rng.below(gap_max + 1);
    }
    if (sending)
      for (LoadLane& l : loads) post_load(b, l);
  };
  cover("send_waiting_for_receive_wqe");
  uint64_t stall_limit = uint64_t(b.opt.num("stall_limit", 100000));
  uint64_t limit = uint64_t(b.opt.num("limit", 2000000));
  uint64_t end = b.world->cycle + limit;
  bool ok = true;
  b.board.last_progress = b.world->cycle;
  for (;;) {
    step();
    bool all = true;
    for (const SendLane& s : sends) all &= s.posted == count && s.receive_due.empty();
    if (all && b.board.outstanding_total() == 0) break;
    if (!all && !b.board.outstanding_total()) b.board.last_progress = b.world->cycle;
    b.world->run(64);
    if (b.world->cycle - b.board.last_progress > stall_limit) {
      VDL_ERROR("hang: no new data, ACK or completion for %llu cycles (%zu WQEs outstanding)",
                (unsigned long long)stall_limit, b.board.outstanding_total());
      ok = false;
      break;
    }
    if (b.world->cycle > end) {
      VDL_ERROR("watchdog: SENDs did not finish within %llu cycles", (unsigned long long)limit);
      ok = false;
      break;
    }
  }
  if (ok) b.quiesce(2000);
  b.board.rx_hook = nullptr;
  b.board.write_hook = nullptr;
  b.board.cqe_hook = nullptr;

  // Bound: a SEND waits for at most every other SEND QP's receive WQE read, four at a time, each
  // busy for the host latency only, then for one translation. Page-list lines and READ responses
  // have ARIDs of their own.
  uint64_t round = latency + 200;
  uint64_t bound = (uint64_t(senders + 3) / 4 + 2) * round + 2000;
  uint64_t late_extra = rq == "late" ? rnr_delay * tick + 2 * link + 1000 : 0;
  uint64_t worst_placed = 0, worst_completed = 0, over = 0, sends_seen = 0;
  uint32_t worst_qpn = 0, worst_message = 0, copies_max = 0, copies_posted_max = 0;
  for (SendLane& s : sends) {
    uint32_t qpn = s.lane.qp[1].qpn;
    for (size_t m = 0; m < s.posted; m++) {
      if (!s.arrived[m]) {
        VDL_ERROR("side 1 QPN %u: SEND %zu never arrived", qpn, m);
        continue;
      }
      sends_seen++;
      copies_max = std::max(copies_max, s.copies[m]);
      copies_posted_max = std::max(copies_posted_max, s.copies_posted[m]);
      uint64_t from = std::max(s.arrived[m], s.rung[m]);
      if (s.placed[m] && s.placed[m] > from) worst_placed = std::max(worst_placed, s.placed[m] - from);
      if (!s.completed[m]) {
        VDL_ERROR("side 1 QPN %u: SEND %zu arrived at cycle %llu and its RECV never completed", qpn, m,
                  (unsigned long long)s.arrived[m]);
        continue;
      }
      uint64_t wait = s.completed[m] > from ? s.completed[m] - from : 0;
      if (wait > worst_completed) {
        worst_completed = wait;
        worst_qpn = qpn;
        worst_message = uint32_t(m);
      }
      if (wait > bound + late_extra && over++ < 8)
        VDL_ERROR("side 1 QPN %u: SEND %zu completed %llu cycles after it arrived, bound %llu", qpn, m,
                  (unsigned long long)wait, (unsigned long long)(bound + late_extra));
    }
  }
  if (over > 8) VDL_ERROR("%llu SENDs completed after the bound", (unsigned long long)over);
  std::printf("rwqe wait: host reads of b take %llu to %llu cycles, %zu SEND QPs, %llu SENDs, worst arrival to placement %llu cycles, worst arrival to RECV "
              "%llu cycles (QPN %u, SEND %u), bound %llu, most copies of one SEND %u\n",
              (unsigned long long)latency_min, (unsigned long long)latency, senders, (unsigned long long)sends_seen, (unsigned long long)worst_placed,
              (unsigned long long)worst_completed, worst_qpn, worst_message, (unsigned long long)(bound + late_extra),
              copies_max);

  // No SEND is dropped for buffer room, unless an RTO resend met a copy still waiting at b, which
  // Receiving lets b drop at the QP's cap
  uint64_t full = class_counter(b, 1, kSendClass, 16 + vdl::kDropBufferFull);
  if (copies_posted_max > 1)
    std::printf("rwqe wait: b dropped %llu SENDs with BUFFER_FULL, not checked as a SEND was resent after its "
                "receive WQE was posted\n", (unsigned long long)full);
  else if (full)
    VDL_ERROR("b dropped %llu SENDs with BUFFER_FULL, expected none", (unsigned long long)full);
  for (const SendLane& s : sends)
    for (int side = 0; side < 2; side++) expect_qp(b, side, s.lane.qp[side].qpn, VDL_QPS_RTS, -1);
  for (const LoadLane& l : loads)
    for (int side = 0; side < 2; side++) expect_qp(b, side, l.lane.qp[side].qpn, VDL_QPS_RTS, -1);

  // Every byte arrives
  for (SendLane& s : sends) {
    vdl::Bytes data = s.source.read(b.endpoint[0]->memory(), s.source.va, kSlot);
    for (size_t m = 0; m < s.posted; m++) {
      uint64_t at = 0;
      for (const vdl::Segment& g : s.target.translate(s.target.va + m * kSlot, s.lengths[m])) {
        b.board.expect_bytes(1, g.phys, vdl::Bytes(data.begin() + long(at), data.begin() + long(at + g.length)));
        at += g.length;
      }
    }
  }
  for (LoadLane& l : loads) {
    int data_side = l.opcode == VDL_WOP_READ ? 1 : l.from;
    vdl::Bytes data = l.source.read(b.endpoint[data_side]->memory(), l.source.va, l.length);
    for (size_t k = 0; k < std::min(l.posted, l.depth); k++) {
      uint64_t at = 0;
      for (const vdl::Segment& g : l.target.translate(l.target.va + k * l.length, l.length)) {
        b.board.expect_bytes(1 - data_side, g.phys, vdl::Bytes(data.begin() + long(at), data.begin() + long(at + g.length)));
        at += g.length;
      }
    }
  }
  return ok;
}

}  // namespace

bool run_rwqe_test(const std::string& test, Bench& b, bool* ok) {
  if (test != "rwqe_wait") return false;
  *ok = test_rwqe_wait(b);
  return true;
}

}  // namespace tb
