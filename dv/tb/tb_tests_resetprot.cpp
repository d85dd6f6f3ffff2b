// Top-level tests of a send WQE's local protection failure around a move from INIT or RTR to RESET
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "tb_lanes.h"
#include "vdl_regs.h"

namespace tb {

namespace {

using vdl::psn_diff;

// The new connection's PSNs lie half the PSN space away from the old ones
constexpr uint32_t kFar = 0x800000;

// Region indices the host driver never reaches. The bad WQE's key names the first, which no
// command writes, so it stays invalid after the init sweep.
constexpr uint32_t kNoRegion = 4095;
constexpr uint32_t kBusySource = 4094;

// Rings and the busy QPs' contiguous source live here, away from the driver's pages
constexpr uint64_t kRingArea = 0xC00000000ull;
constexpr uint64_t kBusyArea = 0xC80000000ull;

struct Settings {
  std::string from;
  uint32_t state = VDL_QPS_INIT;
  uint64_t latency = 0;
  int64_t delay_from = 0, delay_to = 0;
  bool quick = false;
  bool region = false;
  bool control = false;
  int ahead = 0;
  int busy = 0;
  int busy_writes = 0;
  uint32_t busy_length = 0;
  uint32_t bad_length = 0;
  uint32_t new_length = 0;
  uint64_t watch = 0;
};

// What one QP of a did, keyed by its QPN and its peer's
struct Record {
  bool armed = false;                 // set once the new connection is up
  std::vector<Cqe> old_cqes, new_cqes;
  std::vector<std::string> old_frames;
  uint32_t psn = 0, count = 0;        // the new WRITE's PSNs
  uint64_t low = 0, high = 0;
  uint32_t key = 0;
  int stale = 0;
};

struct Run {
  Settings s;
  uint64_t ring_next = kRingArea;
  std::map<uint32_t, Record> by_qpn;   // a's QPN
  std::map<uint32_t, uint32_t> peer;   // b's QPN to a's
  std::vector<Lane> busy;
  Buffer busy_src, busy_dst, ahead_dst, good_src, good_dst;
  std::vector<int64_t> failed;
  int reported_first = 0;
  int irq_seen = 0;
};

uint64_t fresh_ring(Run& r, uint64_t bytes) {
  uint64_t base = r.ring_next;
  r.ring_next += (bytes + 4095) / 4096 * 4096;
  return base;
}

std::map<int, uint32_t> setup_words(const vdl::QpConfig& c, uint32_t mask, uint32_t state) {
  std::map<int, uint32_t> words = {{VDL_MQ_ARG_QPN, c.qpn}, {VDL_MQ_ARG_MASK, mask}, {VDL_MQ_ARG_STATE, state}};
  words[VDL_MQ_ARG_DMAC_LO] = uint32_t(c.dst_mac);
  words[VDL_MQ_ARG_DMAC_HI] = uint32_t(c.dst_mac >> 32);
  words[VDL_MQ_ARG_DEST_IP] = c.dst_ip;
  words[VDL_MQ_ARG_SRC_PORT] = c.src_port;
  words[VDL_MQ_ARG_REMOTE_QPN] = c.remote_qpn;
  words[VDL_MQ_ARG_SQ_BASE_LO] = uint32_t(c.sq_base);
  words[VDL_MQ_ARG_SQ_BASE_HI] = uint32_t(c.sq_base >> 32);
  words[VDL_MQ_ARG_SQ_LOG] = uint32_t(c.sq_log);
  words[VDL_MQ_ARG_RQ_BASE_LO] = uint32_t(c.rq_base);
  words[VDL_MQ_ARG_RQ_BASE_HI] = uint32_t(c.rq_base >> 32);
  words[VDL_MQ_ARG_RQ_LOG] = uint32_t(c.rq_log);
  words[VDL_MQ_ARG_BASIC] = VDL_MQ_BASIC_WORD(c.mtu_code, c.cls, c.send_cq, c.recv_cq, c.pool_cap);
  words[VDL_MQ_ARG_PD] = c.pd;
  words[VDL_MQ_ARG_LOSS] = VDL_MQ_LOSS_WORD(c.loss_mode, c.dupack_threshold, c.retry_limit, c.rnr_limit, c.rnr_delay);
  words[VDL_MQ_ARG_ACK] = VDL_MQ_ACK_WORD(c.ack_count, c.ack_time);
  words[VDL_MQ_ARG_SEND_PSN] = c.send_psn;
  words[VDL_MQ_ARG_RECV_PSN] = c.recv_psn;
  return words;
}

constexpr uint32_t kAllGroups =
    VDL_MQ_STATE | VDL_MQ_PATH | VDL_MQ_SQ | VDL_MQ_RQ | VDL_MQ_BASIC | VDL_MQ_LOSS | VDL_MQ_ACK | VDL_MQ_PSN;

std::map<int, uint32_t> region_words(const Run& r) {
  const Buffer& s = r.busy_src;
  return {{VDL_WR_ARG_INDEX, s.index},
          {VDL_WR_ARG_KEY, s.key},
          {VDL_WR_ARG_PD, s.pd},
          {VDL_WR_ARG_RIGHTS, s.rights},
          {VDL_WR_ARG_VA_LO, uint32_t(s.va)},
          {VDL_WR_ARG_VA_HI, uint32_t(s.va >> 32)},
          {VDL_WR_ARG_LEN_LO, uint32_t(s.length)},
          {VDL_WR_ARG_LEN_HI, uint32_t(s.length >> 32)},
          {VDL_WR_ARG_PHYS_LO, uint32_t(s.phys_base)},
          {VDL_WR_ARG_PHYS_HI, uint32_t(s.phys_base >> 32)},
          {VDL_WR_ARG_MODE, VDL_REGION_VALID | VDL_REGION_CONTIGUOUS}};
}

SendWqe write_wqe(uint32_t length, uint64_t laddr, uint32_t lkey, const Buffer& dst, uint64_t raddr) {
  SendWqe w;
  w.opcode = VDL_WOP_WRITE;
  w.length = length;
  w.laddr = laddr;
  w.lkey = lkey;
  w.raddr = raddr;
  w.rkey = dst.key;
  return w;
}

void expect_write(Bench& b, const vdl::QpConfig& c, uint16_t index) {
  ExpectedCqe e;
  e.opcode = VDL_COP_WRITE;
  e.wqe_index = index;
  e.cq = c.send_cq;
  b.board.expect(0, c.qpn, false, e);
}

// Frames a sends to the peer QPs of the swept QPs, and their completions. Before a QP's new
// connection is up nothing of it may be sent or completed, and afterwards only the new WRITE.
void install_hooks(Bench& b, Run& r) {
  b.board.tx_hook = [&r](int side, const vdl::Packet& k, uint64_t cycle) {
    if (side != 0 || vdl::is_ack_or_nak(k.opcode)) return;
    auto p = r.peer.find(k.qpn);
    if (p == r.peer.end()) return;
    Record& rec = r.by_qpn[p->second];
    uint64_t at = k.raddr + k.offset;
    bool fits = rec.armed && psn_diff(k.psn, rec.psn) < rec.count && vdl::is_write(k.opcode) && k.rkey == rec.key &&
                at >= rec.low && at + k.payload.size() <= rec.high;
    if (fits) return;
    if (!rec.armed) rec.old_frames.push_back(k.describe());
    if (rec.stale++ < 3)
      VDL_ERROR("QP %u of a sent %s at cycle %llu, %s", p->second, k.describe().c_str(), (unsigned long long)cycle,
                rec.armed ? "which is not the new WRITE" : "before its new connection was set up");
  };
  b.board.cqe_hook = [&r](int side, int, const Cqe& e) {
    if (side != 0) return;
    auto it = r.by_qpn.find(e.qpn);
    if (it == r.by_qpn.end()) return;
    (it->second.armed ? it->second.new_cqes : it->second.old_cqes).push_back(e);
  };
}

// The hooks refer to the test's own records, so they go when the test returns
struct Unhook {
  Bench& b;
  ~Unhook() {
    b.board.tx_hook = nullptr;
    b.board.cqe_hook = nullptr;
  }
};

// IRQ_STATUS.QP_ERROR must stay clear. A set bit is reported with ERR_QP and cleared, so that
// the next point starts clean.
bool irq_clear(Bench& b, Run& r, const char* when, int64_t delay) {
  uint32_t status = b.endpoint[0]->reg_read(VDL_REG_IRQ_STATUS);
  if (!(status & VDL_IRQ_QP_ERROR)) return true;
  uint32_t err = b.endpoint[0]->reg_read(VDL_REG_ERR_QP);
  if (r.irq_seen++ < 5)
    VDL_ERROR("delay %+lld: IRQ_STATUS.QP_ERROR is set %s, ERR_QP names QP %u with cause %u", (long long)delay, when,
              err & 0x3FF, (err >> 16) & 15);
  b.endpoint[0]->reg_write(VDL_REG_IRQ_STATUS, VDL_IRQ_QP_ERROR);
  return false;
}

// QUERY_QP of a's QP at every step until until, each expected in state with cause OK
bool hold_state(Bench& b, uint32_t qpn, uint32_t state, uint64_t until, int64_t delay, uint64_t base,
                uint32_t* seen) {
  do {
    uint32_t word = b.host[0]->query_state(qpn);
    *seen = word;
    if ((word & 7) != state || ((word >> 4) & 15) != VDL_ST_OK) {
      VDL_ERROR("delay %+lld: QUERY_QP of QP %u returned RES0 %#x at +%llu, expected state %u with cause OK",
                (long long)delay, qpn, word, (unsigned long long)(b.world->cycle - base), state);
      return false;
    }
  } while (b.world->cycle < until && !b.world->stopped);
  return true;
}

// A command whose staging words are already written, expected OK with the QP in want
bool issue_expect(Bench& b, uint32_t qpn, uint32_t want, const char* what, int64_t delay, uint64_t base) {
  vdl::CommandResult c = b.host[0]->issue(VDL_CMD_MODIFY_QP);
  if (c.status != VDL_CST_OK || (c.results[0] & 7) != want) {
    VDL_ERROR("delay %+lld: MODIFY_QP %u %s returned status %u and RES0 %#x at +%llu, expected OK in state %u",
              (long long)delay, qpn, what, c.status, c.results[0], (unsigned long long)(b.world->cycle - base), want);
    return false;
  }
  return true;
}

void settle_or_fail(Bench& b, const char* what) {
  uint64_t stall = uint64_t(b.opt.num("stall_limit", 20000));
  uint64_t limit = b.world->cycle + uint64_t(b.opt.num("settle_limit", 60000));
  b.board.last_progress = b.world->cycle;
  while (b.board.outstanding_total() && !b.world->stopped) {
    b.world->run(32);
    if (b.world->cycle > limit || b.world->cycle - b.board.last_progress > stall) {
      VDL_ERROR("watchdog: %s, %zu WQEs still outstanding", what, b.board.outstanding_total());
      b.world->stopped = true;
    }
  }
}

// Busy QPs' WRITEs for one point, expected OK
void post_busy(Bench& b, Run& r) {
  for (size_t i = 0; i < r.busy.size(); i++) {
    const Lane& lane = r.busy[i];
    for (int k = 0; k < r.s.busy_writes; k++) {
      uint64_t offset = (uint64_t(i) * uint64_t(r.s.busy_writes) + uint64_t(k)) * r.s.busy_length;
      post_one(b, lane, 0,
               write_wqe(r.s.busy_length, r.busy_src.va + offset, r.busy_src.key, r.busy_dst, r.busy_dst.va + offset));
    }
  }
}

// One point: a fresh QP of a in INIT or RTR posts the bad WRITE (behind ahead good ones), rings its
// doorbell and, delay cycles after the host read latency has passed from the doorbell's write
// response, is moved to RESET. The QP must then stay in RESET with no error, no CQE and no frame,
// while with region a WRITE_REGION of the busy source follows the move at once. A set-up right
// after must bring it to RTS, where a good WRITE on its new ring completes OK and lands.
bool run_point(Bench& b, Run& r, int index, int64_t delay) {
  const Settings& s = r.s;
  Host& host = *b.host[0];
  uint32_t qpn = 100 + uint32_t(index), peer_qpn = 600 + uint32_t(index);
  r.peer[peer_qpn] = qpn;
  Record& rec = r.by_qpn[qpn];

  // Old and new settings of a's QP, and b's peer set up for the new one
  vdl::QpConfig old_config = b.qp[0];
  old_config.qpn = qpn;
  old_config.remote_qpn = peer_qpn;
  old_config.src_port = uint16_t(0xC000 + qpn);
  old_config.sq_base = fresh_ring(r, 64ull << old_config.sq_log);
  old_config.rq_base = fresh_ring(r, 32ull << old_config.rq_log);
  vdl::QpConfig new_config = old_config;
  new_config.sq_base = fresh_ring(r, 64ull << new_config.sq_log);
  new_config.rq_base = fresh_ring(r, 32ull << new_config.rq_log);
  new_config.send_psn = (old_config.send_psn ^ kFar) & vdl::kPsnMask;
  new_config.recv_psn = (old_config.recv_psn ^ kFar) & vdl::kPsnMask;
  vdl::QpConfig peer = b.qp[1];
  peer.qpn = peer_qpn;
  peer.remote_qpn = qpn;
  peer.src_port = uint16_t(0xC000 + peer_qpn);
  peer.sq_base = peer.rq_base = 0;
  peer.send_psn = new_config.recv_psn;
  peer.recv_psn = new_config.send_psn;
  if (b.host[1]->setup_qp(peer) != VDL_CST_OK) return false;

  // a's QP to INIT, or on to RTR
  vdl::CommandResult c = host.command(VDL_CMD_MODIFY_QP, setup_words(old_config, kAllGroups, VDL_QPS_INIT));
  if (c.status != VDL_CST_OK) {
    VDL_ERROR("delay %+lld: MODIFY_QP %u RESET to INIT returned status %u", (long long)delay, qpn, c.status);
    return false;
  }
  host.qps[qpn] = old_config;
  host.forget_rings(qpn);
  b.board.track_qp(0, qpn, peer_qpn, old_config.send_psn, old_config.mtu());
  if (s.state == VDL_QPS_RTR && host.modify_state(qpn, VDL_QPS_RTR) != VDL_CST_OK) return false;

  // Staging words ahead of the doorbell, so that the command register write alone marks the delay.
  // The move reads only QPN, mask and state, so the quick set-up's words, or WRITE_REGION's above
  // its PD, go in beside them.
  const std::map<int, uint32_t> reset_words = {
      {VDL_MQ_ARG_QPN, qpn}, {VDL_MQ_ARG_MASK, VDL_MQ_STATE}, {VDL_MQ_ARG_STATE, VDL_QPS_RESET}};
  std::map<int, uint32_t> words = reset_words;
  if (s.quick) {
    words = setup_words(new_config, VDL_MQ_STATE, VDL_QPS_RESET);
  } else if (s.region) {
    for (auto& [word, value] : region_words(r))
      if (word > VDL_WR_ARG_PD) words[word] = value;
  }
  host.stage(words);

  // Busy QPs, the good WRITEs ahead and the bad WRITE, then the doorbell
  post_busy(b, r);
  std::vector<uint16_t> old_indices;
  for (int k = 0; k < s.ahead; k++) {
    uint64_t offset = uint64_t(k) * 2048;
    old_indices.push_back(host.post_send(
        qpn, write_wqe(2000, r.busy_src.va + offset, r.busy_src.key, r.ahead_dst, r.ahead_dst.va + offset)));
  }
  uint32_t bad_key = (uint32_t(0x5A5A0 + index) << 12) | kNoRegion;
  old_indices.push_back(host.post_send(
      qpn, write_wqe(s.bad_length, 0x7F0000000000ull + uint64_t(index) * 0x10000, bad_key, r.good_dst, r.good_dst.va)));
  // Expected only as flushes, for a failure reported before the move; the move drops them
  b.board.allow_error(0, qpn);
  for (uint16_t old_index : old_indices) expect_write(b, old_config, old_index);
  host.ring_sq(qpn);
  RtlEndpointBase* port = b.rtl(0);
  uint64_t base = port ? port->last_write_response_at : b.world->cycle;
  uint64_t at = base + uint64_t(int64_t(s.latency) + delay);
  if (b.world->cycle < at) b.world->run(at - b.world->cycle);
  uint64_t written = b.world->cycle;

  // The move. CQEs in the CQ when BUSY is seen clear were written before the command completed.
  b.endpoint[0]->reg_write(VDL_REG_CMD, VDL_CMD_MODIFY_QP);
  uint32_t status = 0;
  bool done = b.world->run_until(
      [&] {
        status = b.endpoint[0]->reg_read(VDL_REG_CMD_STATUS);
        return !(status & VDL_CMD_BUSY);
      },
      20000, "completion of MODIFY_QP to RESET");
  if (!done) return false;
  uint64_t reset_done = b.world->cycle;
  host.poll();
  size_t flushed_before = rec.old_cqes.size();
  uint32_t result = b.endpoint[0]->reg_read(VDL_REG_CMD_RES(0));
  status &= 15;
  host.forget_rings(qpn);

  // The QP may report the failure in INIT or RTR before the move. The move then finds it in ERROR
  // and is refused until it has drained, or is taken if it already has, with every old WQE
  // flushed and the error in IRQ_STATUS and ERR_QP either way.
  bool ok = true;
  bool moved = status == VDL_CST_OK && (result & 7) == VDL_QPS_RESET;
  bool refused = status == VDL_CST_NOT_DRAINED && (result & 7) == VDL_QPS_ERROR &&
                 ((result >> 4) & 15) == VDL_ST_LOCAL_PROTECTION;
  bool failed_first = refused || (moved && flushed_before > 0);
  if (!moved && !refused) {
    VDL_ERROR("delay %+lld: MODIFY_QP %u to RESET returned status %u and RES0 %#x at +%llu, expected OK in RESET, or "
              "NOT_DRAINED in ERROR with LOCAL_PROTECTION",
              (long long)delay, qpn, status, result, (unsigned long long)(reset_done - base));
    ok = false;
  }
  if (refused) {
    uint64_t limit = b.world->cycle + 20000;
    uint32_t word = 0;
    while (!b.world->stopped && !((word = host.query_state(qpn)) >> 8 & 1) && b.world->cycle < limit) b.world->run(32);
    if (!(word >> 8 & 1)) {
      VDL_ERROR("delay %+lld: QP %u, in ERROR before the move, did not drain within 20000 cycles (RES0 %#x)",
                (long long)delay, qpn, word);
      ok = false;
    } else {
      settle_or_fail(b, "the flush of the old WQEs");
      host.poll();
      vdl::CommandResult again = host.command(VDL_CMD_MODIFY_QP, reset_words);
      reset_done = b.world->cycle;
      if (again.status != VDL_CST_OK || (again.results[0] & 7) != VDL_QPS_RESET) {
        VDL_ERROR("delay %+lld: MODIFY_QP %u to RESET once drained returned status %u and RES0 %#x", (long long)delay,
                  qpn, again.status, again.results[0]);
        ok = false;
      }
      if (s.quick) host.stage(setup_words(new_config, VDL_MQ_STATE, VDL_QPS_RESET));
    }
  }
  if (failed_first && ok) {
    if (rec.old_cqes.size() != old_indices.size())
      VDL_ERROR("delay %+lld: QP %u failed before the move and gave %zu CQEs for its %zu old WQEs", (long long)delay,
                qpn, rec.old_cqes.size(), old_indices.size());
    for (size_t k = 0; k < rec.old_cqes.size() && k < old_indices.size(); k++) {
      const Cqe& e = rec.old_cqes[k];
      if (e.opcode != VDL_COP_WRITE || e.status != VDL_ST_FLUSH || e.wqe_index != old_indices[k])
        VDL_ERROR("delay %+lld: QP %u old WQE %u: CQE opcode %u status %u index %u, expected WRITE FLUSH",
                  (long long)delay, qpn, old_indices[k], e.opcode, e.status, e.wqe_index);
    }
    uint32_t irq = b.endpoint[0]->reg_read(VDL_REG_IRQ_STATUS);
    uint32_t err = b.endpoint[0]->reg_read(VDL_REG_ERR_QP);
    if (!(irq & VDL_IRQ_QP_ERROR) || (err & 0x3FF) != qpn || ((err >> 16) & 15) != VDL_ST_LOCAL_PROTECTION)
      VDL_ERROR("delay %+lld: QP %u failed before the move, but IRQ_STATUS reads %#x and ERR_QP %#x", (long long)delay,
                qpn, irq, err);
    b.endpoint[0]->reg_write(VDL_REG_IRQ_STATUS, VDL_IRQ_QP_ERROR);
    rec.old_cqes.clear();
    r.reported_first++;
  }
  b.board.reopen(0, qpn);

  // Quick set-up, or the QP watched in RESET
  uint32_t seen = 0;
  uint64_t until = reset_done + s.watch;
  if (ok && s.quick) {
    host.stage({{VDL_MQ_ARG_MASK, kAllGroups}, {VDL_MQ_ARG_STATE, VDL_QPS_INIT}});
    ok = issue_expect(b, qpn, VDL_QPS_INIT, "RESET to INIT at once", delay, base);
    if (ok) {
      host.stage({{VDL_MQ_ARG_MASK, VDL_MQ_STATE}, {VDL_MQ_ARG_STATE, VDL_QPS_RTR}});
      ok = issue_expect(b, qpn, VDL_QPS_RTR, "INIT to RTR at once", delay, base);
    }
    if (ok) ok = hold_state(b, qpn, VDL_QPS_RTR, until, delay, base, &seen);
  } else if (ok) {
    // WRITE_REGION right after the move, so that it is in flight when a late report would come
    if (s.region) {
      const Buffer& busy = r.busy_src;
      host.stage({{VDL_WR_ARG_INDEX, busy.index}, {VDL_WR_ARG_KEY, busy.key}, {VDL_WR_ARG_PD, busy.pd}});
      vdl::CommandResult w = host.issue(VDL_CMD_WRITE_REGION);
      if (w.status != VDL_CST_OK)
        VDL_ERROR("delay %+lld: WRITE_REGION of the busy source returned status %u", (long long)delay, w.status);
    }
    ok = hold_state(b, qpn, VDL_QPS_RESET, until, delay, base, &seen);
  }
  ok &= irq_clear(b, r, "after the move to RESET", delay);
  host.poll();
  if (!rec.old_cqes.empty()) {
    const Cqe& e = rec.old_cqes.front();
    VDL_ERROR("delay %+lld: QP %u gave %zu CQEs of its old WQEs after the move to RESET, first opcode %u status %u "
              "index %u",
              (long long)delay, qpn, rec.old_cqes.size(), e.opcode, e.status, e.wqe_index);
    ok = false;
  }
  if (!rec.old_frames.empty()) ok = false;

  // The new connection up to RTS
  if (ok) {
    if (!s.quick) {
      vdl::CommandResult n = host.command(VDL_CMD_MODIFY_QP, setup_words(new_config, kAllGroups, VDL_QPS_INIT));
      if (n.status != VDL_CST_OK || (n.results[0] & 7) != VDL_QPS_INIT) {
        VDL_ERROR("delay %+lld: MODIFY_QP %u RESET to INIT after the move returned status %u and RES0 %#x",
                  (long long)delay, qpn, n.status, n.results[0]);
        ok = false;
      }
      if (ok && host.modify_state(qpn, VDL_QPS_RTR) != VDL_CST_OK) ok = false;
    }
  }
  if (ok) {
    host.qps[qpn] = new_config;
    host.forget_rings(qpn);
    b.board.track_qp(0, qpn, peer_qpn, new_config.send_psn, new_config.mtu());
    if (host.modify_state(qpn, VDL_QPS_RTS) != VDL_CST_OK) ok = false;
  }

  // The good WRITE on the new ring
  uint64_t src_va = r.good_src.va + uint64_t(index) * s.new_length;
  uint64_t dst_va = r.good_dst.va + uint64_t(index) * 1024;
  if (ok) {
    rec.armed = true;
    rec.psn = new_config.send_psn;
    rec.count = responses_of(s.new_length, new_config.mtu());
    rec.low = dst_va;
    rec.high = dst_va + s.new_length;
    rec.key = r.good_dst.key;
    Lane lane;
    lane.qp[0] = new_config;
    lane.qp[1] = peer;
    uint16_t wqe_index = post_one(b, lane, 0, write_wqe(s.new_length, src_va, r.good_src.key, r.good_dst, dst_va));
    if (wqe_index != 0)
      VDL_ERROR("delay %+lld: the new WRITE went to index %u of the new ring", (long long)delay, wqe_index);
  }
  settle_or_fail(b, "the point's WRITEs");
  host.poll();
  if (ok) {
    if (rec.new_cqes.size() != 1) {
      VDL_ERROR("delay %+lld: QP %u gave %zu CQEs on the new connection, expected the new WRITE's alone",
                (long long)delay, qpn, rec.new_cqes.size());
      ok = false;
    }
    for (const Cqe& e : rec.new_cqes)
      if (e.opcode != VDL_COP_WRITE || e.status != VDL_ST_OK || e.wqe_index != 0 || e.byte_len != s.new_length) {
        VDL_ERROR("delay %+lld: QP %u new WRITE CQE opcode %u status %u index %u length %u, expected WRITE OK index 0 "
                  "length %u",
                  (long long)delay, qpn, e.opcode, e.status, e.wqe_index, e.byte_len, s.new_length);
        ok = false;
      }
    vdl::Bytes data = r.good_src.read(b.endpoint[0]->memory(), src_va, s.new_length);
    vdl::Bytes landed = r.good_dst.read(b.endpoint[1]->memory(), dst_va, s.new_length);
    size_t missing = 0;
    for (size_t k = 0; k < data.size(); k++) missing += data[k] != landed[k];
    if (missing) {
      VDL_ERROR("delay %+lld: %zu of the %u bytes of QP %u's new WRITE did not land", (long long)delay, missing,
                s.new_length, qpn);
      ok = false;
    }
    uint32_t word = host.query_state(qpn);
    if ((word & 7) != VDL_QPS_RTS || ((word >> 4) & 15) != VDL_ST_OK) {
      VDL_ERROR("delay %+lld: QP %u ended with RES0 %#x, expected RTS with cause OK", (long long)delay, qpn, word);
      ok = false;
    }
  }
  ok &= irq_clear(b, r, "at the end of the point", delay);
  if (!ok) r.failed.push_back(delay);
  std::printf("%s: delay %+lld, RESET written at +%llu, done at +%llu%s, RES0 %#x until +%llu, %s\n", b.name.c_str(),
              (long long)delay, (unsigned long long)(written - base), (unsigned long long)(reset_done - base),
              failed_first ? " after the QP failed first" : "", seen, (unsigned long long)(until - base),
              ok ? "ok" : "FAILED");
  return ok;
}

// Control: the same bad WRITE with no move to RESET. a's QP may report the failure in INIT or RTR
// or only once in RTS, and then must be in ERROR with LOCAL_PROTECTION, flush the WRITE, set
// IRQ_STATUS.QP_ERROR and ERR_QP, send nothing, drain and take RESET.
bool run_control(Bench& b, Run& r) {
  const Settings& s = r.s;
  Host& host = *b.host[0];
  uint32_t qpn = 100, peer_qpn = 600;
  r.peer[peer_qpn] = qpn;
  Record& rec = r.by_qpn[qpn];
  vdl::QpConfig config = b.qp[0];
  config.qpn = qpn;
  config.remote_qpn = peer_qpn;
  config.src_port = uint16_t(0xC000 + qpn);
  config.sq_base = fresh_ring(r, 64ull << config.sq_log);
  config.rq_base = fresh_ring(r, 32ull << config.rq_log);
  vdl::QpConfig peer = b.qp[1];
  peer.qpn = peer_qpn;
  peer.remote_qpn = qpn;
  peer.src_port = uint16_t(0xC000 + peer_qpn);
  peer.sq_base = peer.rq_base = 0;
  peer.send_psn = config.recv_psn;
  peer.recv_psn = config.send_psn;
  if (b.host[1]->setup_qp(peer) != VDL_CST_OK) return false;
  vdl::CommandResult c = host.command(VDL_CMD_MODIFY_QP, setup_words(config, kAllGroups, VDL_QPS_INIT));
  if (c.status != VDL_CST_OK) {
    VDL_ERROR("MODIFY_QP %u RESET to INIT returned status %u", qpn, c.status);
    return false;
  }
  host.qps[qpn] = config;
  host.forget_rings(qpn);
  b.board.track_qp(0, qpn, peer_qpn, config.send_psn, config.mtu());
  if (s.state == VDL_QPS_RTR && host.modify_state(qpn, VDL_QPS_RTR) != VDL_CST_OK) return false;
  b.board.allow_error(0, qpn);

  // The bad WRITE, expected as a FLUSH
  uint32_t bad_key = (0x5A5A0u << 12) | kNoRegion;
  uint16_t index = host.post_send(qpn, write_wqe(s.bad_length, 0x7F0000000000ull, bad_key, r.good_dst, r.good_dst.va));
  expect_write(b, config, index);
  host.ring_sq(qpn);
  RtlEndpointBase* port = b.rtl(0);
  uint64_t base = port ? port->last_write_response_at : b.world->cycle;
  b.world->run(s.latency + s.watch);

  // Reported in INIT or RTR already, or else once in RTS
  uint32_t word = host.query_state(qpn);
  uint64_t first_query = b.world->cycle - base;
  uint32_t first_word = word;
  bool early = (word & 7) == VDL_QPS_ERROR;
  if (!early && ((word & 7) != s.state || ((word >> 4) & 15) != VDL_ST_OK))
    VDL_ERROR("QP %u returned RES0 %#x %llu cycles after its doorbell, expected state %u with cause OK, or ERROR with "
              "LOCAL_PROTECTION",
              qpn, word, (unsigned long long)first_query, s.state);
  if (!early) {
    if (s.state == VDL_QPS_INIT && host.modify_state(qpn, VDL_QPS_RTR) != VDL_CST_OK) return false;
    if (host.modify_state(qpn, VDL_QPS_RTS) != VDL_CST_OK) return false;
    bool failed = b.world->run_until([&] { return (host.query_state(qpn) & 7) == VDL_QPS_ERROR; }, 20000,
                                     "the move to ERROR of the QP with the bad WRITE");
    if (!failed) return false;
  }
  word = host.query_state(qpn);
  if ((word & 7) != VDL_QPS_ERROR || ((word >> 4) & 15) != VDL_ST_LOCAL_PROTECTION)
    VDL_ERROR("QP %u returned RES0 %#x, expected ERROR with cause LOCAL_PROTECTION", qpn, word);
  uint32_t status = b.endpoint[0]->reg_read(VDL_REG_IRQ_STATUS);
  uint32_t err = b.endpoint[0]->reg_read(VDL_REG_ERR_QP);
  if (!(status & VDL_IRQ_QP_ERROR)) VDL_ERROR("IRQ_STATUS.QP_ERROR is clear with QP %u in ERROR", qpn);
  if ((err & 0x3FF) != qpn || ((err >> 16) & 15) != VDL_ST_LOCAL_PROTECTION)
    VDL_ERROR("ERR_QP reads %#x, expected QP %u with cause LOCAL_PROTECTION", err, qpn);

  // Drain, the FLUSH, and RESET
  if (!wait_drained(b, 0, qpn)) return false;
  settle_or_fail(b, "the bad WRITE's FLUSH");
  host.poll();
  if (rec.old_cqes.size() != 1) {
    VDL_ERROR("QP %u gave %zu CQEs, expected the bad WRITE's FLUSH alone", qpn, rec.old_cqes.size());
  } else {
    const Cqe& e = rec.old_cqes.front();
    if (e.opcode != VDL_COP_WRITE || e.status != VDL_ST_FLUSH || e.wqe_index != index || e.byte_len != s.bad_length)
      VDL_ERROR("QP %u: CQE opcode %u status %u index %u length %u, expected WRITE FLUSH index %u length %u", qpn,
                e.opcode, e.status, e.wqe_index, e.byte_len, index, s.bad_length);
  }
  bool reset = host.modify_state(qpn, VDL_QPS_RESET) == VDL_CST_OK;
  b.endpoint[0]->reg_write(VDL_REG_IRQ_STATUS, VDL_IRQ_QP_ERROR);
  std::printf("%s: from %s, RES0 %#x %llu cycles after the doorbell (failure %s), FLUSH polled, RESET %s, %zu frames "
              "sent\n",
              b.name.c_str(), s.from.c_str(), first_word, (unsigned long long)first_query,
              early ? "reported before RTS" : "reported in RTS", reset ? "taken" : "refused", rec.old_frames.size());
  return reset;
}

bool test_reset_prot(Bench& b) {
  Run r;
  Settings& s = r.s;
  s.from = b.opt.str("from", "init");
  if (s.from != "init" && s.from != "rtr") VDL_ERROR("--from is init or rtr, not %s", s.from.c_str());
  s.state = s.from == "rtr" ? VDL_QPS_RTR : VDL_QPS_INIT;
  s.latency = uint64_t(b.opt.num("lat_min", 20));
  if (uint64_t(b.opt.num("lat_max", 200)) != s.latency)
    VDL_ERROR("the host read latency must be fixed: --lat_min and --lat_max differ");
  s.delay_from = b.opt.num("delay_from", -4);
  s.delay_to = b.opt.num("delay_to", 40);
  s.quick = b.opt.num("quick", 0) != 0;
  s.region = b.opt.num("region", 0) != 0;
  s.control = b.opt.num("control", 0) != 0;
  s.ahead = int(b.opt.num("ahead", 0));
  s.busy = int(b.opt.num("busy", 0));
  s.busy_writes = int(b.opt.num("busy_writes", 2));
  s.busy_length = uint32_t(b.opt.num("busy_length", 4096));
  s.bad_length = uint32_t(b.opt.num("length", 1000));
  s.new_length = uint32_t(b.opt.num("new_write", 1000));
  s.watch = uint64_t(b.opt.num("watch", 300));
  if (s.new_length > 1024) VDL_ERROR("--new_write is at most 1024, the spacing of the new WRITEs");
  if (s.delay_to - s.delay_from + 1 > 400) VDL_ERROR("at most 400 delays fit the QPNs of one run");
  if (!b.bring_up() || !b.connect(20, 120)) return false;
  b.drops_expected |= 1u << vdl::kDropQpState;
  install_hooks(b, r);
  Unhook unhook{b};

  // Busy source as a contiguous region, so that WRITE_REGION can write it again unchanged
  uint64_t busy_bytes = uint64_t(std::max(1, s.busy) * std::max(1, s.busy_writes)) * s.busy_length + 4096;
  Buffer& src = r.busy_src;
  src.index = kBusySource;
  src.key = (0x3C3C3u << 12) | kBusySource;
  src.pd = b.qp[0].pd;
  src.rights = VDL_RIGHT_LOCAL_READ;
  src.va = 0x7E0000000000ull + 0x40;
  src.length = busy_bytes;
  src.contiguous = true;
  src.phys_base = kBusyArea + 0x40;
  b.endpoint[0]->memory().fill_random(src.phys_base, busy_bytes, b.world->rng.next());
  vdl::CommandResult w = b.host[0]->command(VDL_CMD_WRITE_REGION, region_words(r));
  if (w.status != VDL_CST_OK) VDL_ERROR("WRITE_REGION of the busy source returned status %u", w.status);
  r.busy_dst = b.host[1]->create_region(busy_bytes, b.qp[1].pd, VDL_RIGHT_REMOTE_WRITE | VDL_RIGHT_LOCAL_WRITE, false,
                                        b.world->rng.below(4096), true);
  r.ahead_dst = b.host[1]->create_region(std::max(1, s.ahead) * 2048ull, b.qp[1].pd,
                                         VDL_RIGHT_REMOTE_WRITE | VDL_RIGHT_LOCAL_WRITE, false, 0, false);
  int points = s.control ? 1 : int(s.delay_to - s.delay_from + 1);
  uint64_t good_bytes = uint64_t(points) * s.new_length;
  r.good_src = b.host[0]->create_region(good_bytes + 4096, b.qp[0].pd, VDL_RIGHT_LOCAL_READ, false,
                                        b.world->rng.below(4096), false);
  for (const vdl::Segment& seg : r.good_src.translate(r.good_src.va, r.good_src.length))
    b.endpoint[0]->memory().fill_random(seg.phys, seg.length, b.world->rng.next());
  r.good_dst = b.host[1]->create_region(uint64_t(points) * 1024 + 4096, b.qp[1].pd,
                                        VDL_RIGHT_REMOTE_WRITE | VDL_RIGHT_LOCAL_WRITE, false,
                                        b.world->rng.below(4096), true);

  // Busy QP pairs, the bench's own pair first
  for (int i = 0; i < s.busy; i++) {
    Lane lane;
    lane.qp[0] = b.qp[0];
    lane.qp[1] = b.qp[1];
    if (i && !open_lane(b, lane, 20 + uint32_t(i), 120 + uint32_t(i), false)) return false;
    r.busy.push_back(lane);
  }

  bool ok = true;
  if (s.control) {
    ok = run_control(b, r);
  } else {
    for (int64_t d = s.delay_from; d <= s.delay_to && !b.world->stopped; d++)
      run_point(b, r, int(d - s.delay_from), d);
  }

  // A late report could still reach a QP long after its point, so every swept QP that came up again
  // must still be in RTS with cause OK, and no QP may have entered ERROR since the last point
  if (!s.control) {
    int late = 0;
    for (auto& [qpn, rec] : r.by_qpn) {
      if (!rec.armed || b.world->stopped) continue;
      uint32_t word = b.host[0]->query_state(qpn);
      if (((word & 7) != VDL_QPS_RTS || ((word >> 4) & 15) != VDL_ST_OK) && late++ < 5)
        VDL_ERROR("QP %u returned RES0 %#x at the end of the run, expected RTS with cause OK", qpn, word);
    }
    irq_clear(b, r, "at the end of the run", s.delay_to);
  }

  // Memory at the end: the busy destination holds its source, and every new WRITE has landed
  if (s.busy) {
    uint64_t busy_used = uint64_t(s.busy) * uint64_t(s.busy_writes) * s.busy_length;
    vdl::Bytes data = src.read(b.endpoint[0]->memory(), src.va, busy_used);
    uint64_t at = 0;
    for (const vdl::Segment& seg : r.busy_dst.translate(r.busy_dst.va, busy_used)) {
      b.board.expect_bytes(1, seg.phys, vdl::Bytes(data.begin() + long(at), data.begin() + long(at + seg.length)));
      at += seg.length;
    }
  }
  for (const Lane& lane : r.busy) expect_qp(b, 0, lane.qp[0].qpn, VDL_QPS_RTS, VDL_ST_OK);
  if (!s.control) {
    vdl::Memory& far = b.endpoint[1]->memory();
    for (int p = 0; p < points; p++) {
      auto it = r.by_qpn.find(100 + uint32_t(p));
      bool posted = it != r.by_qpn.end() && it->second.armed;
      uint64_t dst_va = r.good_dst.va + uint64_t(p) * 1024;
      uint64_t src_va = r.good_src.va + uint64_t(p) * s.new_length;
      vdl::Bytes want;
      if (posted) want = r.good_src.read(b.endpoint[0]->memory(), src_va, s.new_length);
      uint64_t at = 0;
      for (const vdl::Segment& seg : r.good_dst.translate(dst_va, 1024)) {
        vdl::Bytes bytes(seg.length);
        for (uint64_t k = 0; k < seg.length; k++, at++)
          bytes[k] = at < want.size() ? want[at] : far.background(seg.phys + k);
        b.board.expect_bytes(1, seg.phys, bytes);
      }
    }
  }

  if (!s.control) {
    std::string list;
    for (int64_t d : r.failed) list += (list.empty() ? "" : ",") + std::to_string(d);
    std::printf("%s: from %s at a host read latency of %llu, %lld delays from %+lld to %+lld after it, %d with the "
                "failure reported before the move, %zu failed%s%s\n",
                b.name.c_str(), s.from.c_str(), (unsigned long long)s.latency,
                (long long)(s.delay_to - s.delay_from + 1), (long long)s.delay_from, (long long)s.delay_to,
                r.reported_first, r.failed.size(), r.failed.empty() ? "" : ": ", list.c_str());
    if (!r.failed.empty())
      VDL_ERROR("%zu of %lld delays failed", r.failed.size(), (long long)(s.delay_to - s.delay_from + 1));
  }
  return ok && !b.world->stopped;
}

}  // namespace

bool run_resetprot_test(const std::string& test, Bench& b, bool* ok) {
  if (test != "reset_prot") return false;
  *ok = test_reset_prot(b);
  return true;
}

}  // namespace tb
