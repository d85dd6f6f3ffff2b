// Top-level tests of drained and of host transfers that outlive a move to RESET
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

using vdl::psn_add;
using vdl::psn_diff;

// The new connection's PSNs lie half the PSN space away from the old ones, so that a frame of
// the old connection is outside at the peer and can never be taken for a new one
constexpr uint32_t kFar = 0x800000;

// Pages and page lists these tests place themselves, away from the host driver's
uint64_t g_pages = 0xE00000000ull;
uint32_t g_region = 4000;

uint64_t fresh_pages(uint64_t bytes) {
  uint64_t base = g_pages;
  g_pages += (bytes + 4095) / 4096 * 4096;
  return base;
}

uint64_t fresh_page() { return fresh_pages(4096); }

// A 4 KB page-list region whose list address the test knows, so that its line reads can be held
struct Listed {
  Buffer region;
  uint64_t list = 0;
  uint64_t list_bytes = 0;
};

Listed listed_region(Bench& b, int side, uint64_t length, uint32_t rights, uint64_t offset, bool writable) {
  Listed l;
  Buffer& r = l.region;
  r.index = g_region++;
  r.key = (uint32_t(b.world->rng.below(1u << 20)) << 12) | r.index;
  r.pd = b.qp[side].pd;
  r.rights = rights;
  r.va = 0x700000000000ull + (uint64_t(r.index) << 32) + offset;
  r.length = length;
  uint64_t pages = (offset + length + 4095) / 4096;
  for (uint64_t i = 0; i < pages; i++) r.pages.push_back(fresh_page());
  l.list = fresh_page();
  l.list_bytes = (8 * pages + 63) / 64 * 64;
  for (size_t i = 0; i < r.pages.size(); i++) b.endpoint[side]->memory().write64(l.list + 8 * i, r.pages[i]);

  vdl::CommandResult result = b.host[side]->command(VDL_CMD_WRITE_REGION,
                                                    {{VDL_WR_ARG_INDEX, r.index},
                                                     {VDL_WR_ARG_KEY, r.key},
                                                     {VDL_WR_ARG_PD, r.pd},
                                                     {VDL_WR_ARG_RIGHTS, rights},
                                                     {VDL_WR_ARG_VA_LO, uint32_t(r.va)},
                                                     {VDL_WR_ARG_VA_HI, uint32_t(r.va >> 32)},
                                                     {VDL_WR_ARG_LEN_LO, uint32_t(length)},
                                                     {VDL_WR_ARG_LEN_HI, uint32_t(length >> 32)},
                                                     {VDL_WR_ARG_PHYS_LO, uint32_t(l.list)},
                                                     {VDL_WR_ARG_PHYS_HI, uint32_t(l.list >> 32)},
                                                     {VDL_WR_ARG_MODE, VDL_REGION_VALID}});
  if (result.status != VDL_CST_OK)
    VDL_ERROR("side %d WRITE_REGION %u returned status %u", side, r.index, result.status);
  if (writable)
    for (const vdl::Segment& s : r.translate(r.va, length)) b.board.allow_writes(side, s.phys, s.phys + s.length);
  return l;
}

Buffer source_region(Bench& b, int side, uint64_t length, uint32_t rights) {
  Buffer r = b.host[side]->create_region(length, b.qp[side].pd, rights, false, b.world->rng.below(4096), false);
  for (const vdl::Segment& s : r.translate(r.va, r.length))
    b.endpoint[side]->memory().fill_random(s.phys, s.length, b.world->rng.next());
  return r;
}

Buffer sink_region(Bench& b, int side, uint64_t length, uint32_t rights) {
  return b.host[side]->create_region(length, b.qp[side].pd, rights, false, b.world->rng.below(4096), true);
}

// Expected bytes of [va, va + length) of a region, which are what the pages held with the listed
// pieces (offset from va, data) written over it
void expect_range(Bench& b, int side, const Buffer& region, uint64_t va, uint64_t length,
                  const std::vector<std::pair<uint64_t, vdl::Bytes>>& pieces = {}) {
  std::vector<vdl::Segment> segments = region.translate(va, length);
  vdl::Bytes want;
  for (const vdl::Segment& s : segments)
    for (uint64_t k = 0; k < s.length; k++) want.push_back(b.endpoint[side]->memory().background(s.phys + k));
  for (auto& [offset, data] : pieces)
    for (size_t k = 0; k < data.size() && offset + k < length; k++) want[offset + k] = data[k];
  uint64_t at = 0;
  for (const vdl::Segment& s : segments) {
    b.board.expect_bytes(side, s.phys, vdl::Bytes(want.begin() + long(at), want.begin() + long(at + s.length)));
    at += s.length;
  }
}

// Bytes of a range that differ from the given data, read now
size_t differing(Bench& b, int side, const Buffer& region, uint64_t va, const vdl::Bytes& data) {
  vdl::Bytes seen = region.read(b.endpoint[side]->memory(), va, data.size());
  size_t count = 0;
  for (size_t k = 0; k < data.size(); k++) count += seen[k] != data[k];
  return count;
}

size_t written(Bench& b, int side, const Buffer& region, uint64_t va, uint64_t length) {
  size_t count = 0;
  for (const vdl::Segment& s : region.translate(va, length)) {
    vdl::Bytes seen = b.endpoint[side]->memory().read(s.phys, s.length);
    for (uint64_t k = 0; k < s.length; k++) count += seen[k] != b.endpoint[side]->memory().background(s.phys + k);
  }
  return count;
}

// The bytes of a range as they are now must still be there at the end
void expect_unchanged(Bench& b, int side, const Buffer& region, uint64_t va, uint64_t length) {
  for (const vdl::Segment& s : region.translate(va, length))
    b.board.expect_bytes(side, s.phys, b.endpoint[side]->memory().read(s.phys, s.length));
}

// MODIFY_QP words that take a QP from RESET to INIT, writing the groups in mask
std::map<int, uint32_t> setup_words(const vdl::QpConfig& c, uint32_t mask) {
  std::map<int, uint32_t> words = {{VDL_MQ_ARG_QPN, c.qpn}, {VDL_MQ_ARG_MASK, mask}, {VDL_MQ_ARG_STATE, VDL_QPS_INIT}};
  if (mask & VDL_MQ_PATH) {
    words[VDL_MQ_ARG_DMAC_LO] = uint32_t(c.dst_mac);
    words[VDL_MQ_ARG_DMAC_HI] = uint32_t(c.dst_mac >> 32);
    words[VDL_MQ_ARG_DEST_IP] = c.dst_ip;
    words[VDL_MQ_ARG_SRC_PORT] = c.src_port;
    words[VDL_MQ_ARG_REMOTE_QPN] = c.remote_qpn;
  }
  if (mask & VDL_MQ_SQ) {
    words[VDL_MQ_ARG_SQ_BASE_LO] = uint32_t(c.sq_base);
    words[VDL_MQ_ARG_SQ_BASE_HI] = uint32_t(c.sq_base >> 32);
    words[VDL_MQ_ARG_SQ_LOG] = uint32_t(c.sq_log);
  }
  if (mask & VDL_MQ_RQ) {
    words[VDL_MQ_ARG_RQ_BASE_LO] = uint32_t(c.rq_base);
    words[VDL_MQ_ARG_RQ_BASE_HI] = uint32_t(c.rq_base >> 32);
    words[VDL_MQ_ARG_RQ_LOG] = uint32_t(c.rq_log);
  }
  if (mask & VDL_MQ_BASIC) {
    words[VDL_MQ_ARG_BASIC] = VDL_MQ_BASIC_WORD(c.mtu_code, c.cls, c.send_cq, c.recv_cq, c.pool_cap);
    words[VDL_MQ_ARG_PD] = c.pd;
  }
  if (mask & VDL_MQ_LOSS)
    words[VDL_MQ_ARG_LOSS] = VDL_MQ_LOSS_WORD(c.loss_mode, c.dupack_threshold, c.retry_limit, c.rnr_limit, c.rnr_delay);
  if (mask & VDL_MQ_ACK) words[VDL_MQ_ARG_ACK] = VDL_MQ_ACK_WORD(c.ack_count, c.ack_time);
  if (mask & VDL_MQ_PSN) {
    words[VDL_MQ_ARG_SEND_PSN] = c.send_psn;
    words[VDL_MQ_ARG_RECV_PSN] = c.recv_psn;
  }
  return words;
}

// A QP pair on new QPNs with the settings of the bench's pair. b's QP goes to RTS and a's to
// state, where INIT is reached by a setup command of its own because the driver's goes to RTR.
bool open_pair(Bench& b, Lane& lane, uint32_t qpn_a, uint32_t qpn_b, uint32_t state) {
  uint32_t qpns[2] = {qpn_a, qpn_b};
  for (int s = 0; s < 2; s++) {
    vdl::QpConfig c = b.qp[s];
    c.qpn = qpns[s];
    c.remote_qpn = qpns[1 - s];
    c.src_port = uint16_t(0xC000 + qpns[s]);
    c.sq_base = c.rq_base = 0;
    lane.qp[s] = c;
  }
  if (b.host[1]->setup_qp(lane.qp[1]) != VDL_CST_OK) return false;
  if (state != VDL_QPS_INIT) return b.host[0]->setup_qp(lane.qp[0], state) == VDL_CST_OK;

  vdl::QpConfig& c = lane.qp[0];
  Host& host = *b.host[0];
  c.sq_base = fresh_pages(64ull << c.sq_log);
  c.rq_base = fresh_pages(32ull << c.rq_log);
  uint32_t groups = VDL_MQ_STATE | VDL_MQ_PATH | VDL_MQ_SQ | VDL_MQ_RQ | VDL_MQ_BASIC | VDL_MQ_LOSS | VDL_MQ_ACK |
                    VDL_MQ_PSN;
  vdl::CommandResult r = host.command(VDL_CMD_MODIFY_QP, setup_words(c, groups));
  if (r.status != VDL_CST_OK || (r.results[0] & 7) != VDL_QPS_INIT) {
    VDL_ERROR("side a MODIFY_QP %u RESET to INIT returned status %u, state %u", c.qpn, r.status, r.results[0] & 7);
    return false;
  }
  host.qps[c.qpn] = c;
  b.board.track_qp(0, c.qpn, c.remote_qpn, c.send_psn, c.mtu());
  return true;
}

// The peer's QP through ERROR to RESET once its flush has been polled
bool retire(Bench& b, int side, uint32_t qpn) {
  uint32_t state = query_word(b, side, qpn) & 7;
  if (state != VDL_QPS_RESET) {
    b.board.allow_error(side, qpn);
    if (state != VDL_QPS_ERROR) b.host[side]->modify_state(qpn, VDL_QPS_ERROR);
    if (!wait_drained(b, side, qpn)) return false;
    bool polled = b.world->run_until(
        [&] { return !b.board.outstanding(side, qpn, false) && !b.board.outstanding(side, qpn, true); }, 20000,
        "the peer's flush completions");
    if (!polled) return false;
    if (b.host[side]->modify_state(qpn, VDL_QPS_RESET) != VDL_CST_OK) return false;
  }
  b.board.reopen(side, qpn);
  return true;
}

// Both ends set up again on the same path with new rings and PSNs. a's QP must be in RESET.
bool reconnect(Bench& b, Lane& lane) {
  if (!retire(b, 1, lane.qp[1].qpn)) return false;
  b.board.reopen(0, lane.qp[0].qpn);
  lane.qp[0].send_psn = (lane.qp[0].send_psn ^ kFar) & vdl::kPsnMask;
  lane.qp[1].send_psn = (lane.qp[1].send_psn ^ kFar) & vdl::kPsnMask;
  lane.qp[0].recv_psn = lane.qp[1].send_psn;
  lane.qp[1].recv_psn = lane.qp[0].send_psn;
  for (int s = 0; s < 2; s++) lane.qp[s].sq_base = lane.qp[s].rq_base = 0;
  if (b.host[1]->setup_qp(lane.qp[1]) != VDL_CST_OK) return false;
  return b.host[0]->setup_qp(lane.qp[0]) == VDL_CST_OK;
}

// The same, but a's QP is taken back to INIT with every group except SQ and RQ, so that it keeps
// its rings and relies on RESET alone to start them again at index 0
bool reconnect_keeping_rings(Bench& b, Lane& lane) {
  if (!retire(b, 1, lane.qp[1].qpn)) return false;
  b.board.reopen(0, lane.qp[0].qpn);
  lane.qp[0].send_psn = (lane.qp[0].send_psn ^ kFar) & vdl::kPsnMask;
  lane.qp[1].send_psn = (lane.qp[1].send_psn ^ kFar) & vdl::kPsnMask;
  lane.qp[0].recv_psn = lane.qp[1].send_psn;
  lane.qp[1].recv_psn = lane.qp[0].send_psn;
  lane.qp[1].sq_base = lane.qp[1].rq_base = 0;
  if (b.host[1]->setup_qp(lane.qp[1]) != VDL_CST_OK) return false;

  vdl::QpConfig& c = lane.qp[0];
  Host& host = *b.host[0];
  uint32_t groups = VDL_MQ_STATE | VDL_MQ_PATH | VDL_MQ_BASIC | VDL_MQ_LOSS | VDL_MQ_ACK | VDL_MQ_PSN;
  vdl::CommandResult r = host.command(VDL_CMD_MODIFY_QP, setup_words(c, groups));
  if (r.status != VDL_CST_OK || (r.results[0] & 7) != VDL_QPS_INIT) {
    VDL_ERROR("side a MODIFY_QP %u RESET to INIT without SQ and RQ returned status %u, state %u", c.qpn, r.status,
              r.results[0] & 7);
    return false;
  }
  host.qps[c.qpn] = c;
  b.board.track_qp(0, c.qpn, c.remote_qpn, c.send_psn, c.mtu());
  if (host.modify_state(c.qpn, VDL_QPS_RTR) != VDL_CST_OK) return false;
  return host.modify_state(c.qpn, VDL_QPS_RTS) == VDL_CST_OK;
}

// Data frames that a's QP sends are kept until MODIFY_QP to RESET has completed. After that each
// must be one of the new connection's, by PSN, kind, remote address and key.
struct Allowed {
  uint32_t psn = 0;
  uint32_t count = 0;
  bool (*kind)(uint8_t) = nullptr;
  uint64_t low = 0, high = 0;  // remote address range, unchecked when empty
  uint32_t key = 0;
};

struct Watch {
  uint32_t remote_qpn = 0;
  bool armed = false;
  uint64_t armed_at = 0;
  std::vector<vdl::Packet> before;
  std::vector<Allowed> allowed;
  int stale = 0;
  std::string first_stale;

  bool fits(const vdl::Packet& k) const {
    for (const Allowed& a : allowed) {
      if (psn_diff(k.psn, a.psn) >= a.count || !a.kind(k.opcode)) continue;
      uint64_t at = k.raddr + k.offset;
      if (a.high > a.low && (k.rkey != a.key || at < a.low || at + k.payload.size() > a.high)) continue;
      return true;
    }
    return false;
  }
};

// A frame counts as sent when its last beat has left, because a frame can start on the stream and
// then wait for its payload
void watch(Bench& b, Watch& w) {
  b.board.tx_hook = [&w](int side, const vdl::Packet& k, uint64_t cycle) {
    if (side != 0 || k.qpn != w.remote_qpn || vdl::is_ack_or_nak(k.opcode)) return;
    if (!w.armed || cycle < w.armed_at) {
      w.before.push_back(k);
      return;
    }
    if (w.fits(k)) return;
    if (!w.stale++) w.first_stale = k.describe();
    if (w.stale <= 5)
      VDL_ERROR("a sent %s of the old connection %llu cycles after MODIFY_QP to RESET completed", k.describe().c_str(),
                (unsigned long long)(cycle - w.armed_at));
  };
}

void arm(Bench& b, Watch& w) {
  w.armed = true;
  w.armed_at = b.world->cycle;
}

bool is_write_op(uint8_t op) { return vdl::is_write(op); }
bool is_send_op(uint8_t op) { return vdl::is_send(op); }
bool is_response_op(uint8_t op) { return vdl::is_read_response(op); }

Allowed allow_write(uint32_t psn, uint32_t length, uint32_t mtu, const Buffer& dst, uint64_t va) {
  return {psn, responses_of(length, mtu), is_write_op, va, va + length, dst.key};
}

// Receive WQEs posted by hand, expected on a's receive CQ in ring order
uint16_t post_receive(Bench& b, const Lane& lane, const Buffer& buffer, uint64_t va, uint32_t capacity,
                      uint32_t expected_length, bool expect) {
  uint32_t qpn = lane.qp[0].qpn;
  RecvWqe r;
  r.addr = va;
  r.length = capacity;
  r.lkey = buffer.key;
  uint16_t index = b.host[0]->post_recv(qpn, r);
  b.board.receive_ranges(0, qpn, index, buffer.translate(va, expected_length));
  if (expect) {
    ExpectedCqe e;
    e.opcode = VDL_COP_RECV;
    e.wqe_index = index;
    e.cq = lane.qp[0].recv_cq;
    e.check_length = true;
    e.byte_len = expected_length;
    b.board.expect(0, qpn, true, e);
  }
  return index;
}

SendWqe wqe(uint8_t opcode, uint32_t length, const Buffer& local, uint64_t laddr, const Buffer* remote = nullptr,
            uint64_t raddr = 0) {
  SendWqe w;
  w.opcode = opcode;
  w.length = length;
  w.laddr = laddr;
  w.lkey = local.key;
  if (remote) {
    w.raddr = raddr;
    w.rkey = remote->key;
  }
  return w;
}

// Completions of a's QP as polled, split at the reset
struct Completions {
  uint32_t qpn = 0;
  std::vector<Cqe> before, after;
  bool reset_done = false;
};

void collect(Bench& b, Completions& c) {
  b.board.cqe_hook = [&c](int side, int, const Cqe& cqe) {
    if (side == 0 && cqe.qpn == c.qpn) (c.reset_done ? c.after : c.before).push_back(cqe);
  };
}

// MODIFY_QP to RESET of a's QP in ERROR, tried every step cycles until it is accepted. The held read
// cannot have returned before earliest, so neither drained nor an accepted RESET may come sooner.
bool reset_when_drained(Bench& b, uint32_t qpn, uint64_t earliest, uint64_t error_at, int* refused) {
  uint64_t step = uint64_t(b.opt.num("reset_step", 500));
  uint64_t end = std::max(earliest, b.world->cycle) + 200000;
  bool early_drained = false;
  *refused = 0;
  while (!b.world->stopped) {
    uint32_t word = query_word(b, 0, qpn);
    bool drained = (word >> 8) & 1;
    if ((word & 7) != VDL_QPS_ERROR) {
      VDL_ERROR("QP %u of a shows state %u while it waits to drain, expected ERROR", qpn, word & 7);
      return false;
    }
    if (drained && b.world->cycle < earliest && !early_drained) {
      early_drained = true;
      VDL_ERROR("QP %u of a shows drained %llu cycles after ERROR, while the held read cannot return before "
                "%llu cycles after ERROR",
                qpn, (unsigned long long)(b.world->cycle - error_at), (unsigned long long)(earliest - error_at));
    }
    vdl::CommandResult r = b.host[0]->command(
        VDL_CMD_MODIFY_QP, {{VDL_MQ_ARG_QPN, qpn}, {VDL_MQ_ARG_MASK, VDL_MQ_STATE}, {VDL_MQ_ARG_STATE, VDL_QPS_RESET}});
    if (r.status == VDL_CST_OK) {
      if (b.world->cycle < earliest)
        VDL_ERROR("MODIFY_QP to RESET of QP %u was accepted %llu cycles after ERROR, before the held read could "
                  "return (%llu cycles after ERROR)",
                  qpn, (unsigned long long)(b.world->cycle - error_at), (unsigned long long)(earliest - error_at));
      return true;
    }
    if (r.status != VDL_CST_NOT_DRAINED) {
      VDL_ERROR("MODIFY_QP to RESET of QP %u in ERROR returned status %u", qpn, r.status);
      return false;
    }
    if (drained) VDL_ERROR("MODIFY_QP to RESET of QP %u returned NOT_DRAINED while QUERY_QP showed drained", qpn);
    ++*refused;
    if (b.world->cycle > end) {
      VDL_ERROR("QP %u of a did not drain within 200000 cycles of the held read's return", qpn);
      b.world->stopped = true;
      return false;
    }
    b.world->run(step);
  }
  return false;
}

// The old WQEs of a each complete once with FLUSH before the reset, and nothing of them after it
void check_flushed(const Completions& c, const std::vector<uint16_t>& indices, bool may_complete) {
  if (c.before.size() != indices.size())
    VDL_ERROR("QP %u of a gave %zu send CQEs before the reset for %zu WQEs", c.qpn, c.before.size(), indices.size());
  for (size_t i = 0; i < c.before.size() && i < indices.size(); i++) {
    const Cqe& e = c.before[i];
    bool status_ok = e.status == VDL_ST_FLUSH || (may_complete && e.status == VDL_ST_OK);
    if (e.wqe_index != indices[i] || !status_ok)
      VDL_ERROR("QP %u of a, old WQE %u: CQE for WQE %u with status %u, expected FLUSH", c.qpn, indices[i], e.wqe_index,
                e.status);
  }
}

// Old WRITE packets that left before the reset are placed by the peer, which stays on the old
// connection until then. Every other byte of the old destination keeps what it held.
void expect_old_write(Bench& b, const Watch& w, const Buffer& src, uint64_t src_va, const Buffer& dst, uint64_t dst_va,
                      uint32_t length) {
  std::vector<std::pair<uint64_t, vdl::Bytes>> pieces;
  vdl::Bytes data = src.read(b.endpoint[0]->memory(), src_va, length);
  for (const vdl::Packet& k : w.before) {
    uint64_t at = k.raddr + k.offset;
    if (!vdl::is_write(k.opcode) || at < dst_va || at + k.payload.size() > dst_va + length) continue;
    uint64_t offset = at - dst_va;
    if (!std::equal(k.payload.begin(), k.payload.end(), data.begin() + long(offset)))
      VDL_ERROR("old WRITE packet %s does not carry its source bytes", k.describe().c_str());
    pieces.push_back({offset, k.payload});
  }
  expect_range(b, 1, dst, dst_va, length, pieces);
}

struct NewWork {
  Buffer src, dst, recv;
  uint32_t write_length = 0, send_length = 0;
};

// A WRITE and a SEND of a on the new connection, allowed on the wire and expected exactly at b
NewWork post_new_requests(Bench& b, const Lane& lane, Watch& w) {
  NewWork n;
  n.write_length = uint32_t(b.opt.num("new_write", 2500));
  n.send_length = uint32_t(b.opt.num("new_send", 700));
  uint32_t mtu = lane.qp[0].mtu();
  n.src = source_region(b, 0, n.write_length + n.send_length + 4096, VDL_RIGHT_LOCAL_READ);
  n.dst = sink_region(b, 1, n.write_length + 4096, VDL_RIGHT_REMOTE_WRITE | VDL_RIGHT_LOCAL_WRITE);
  n.recv = sink_region(b, 1, n.send_length + 4096, VDL_RIGHT_LOCAL_WRITE);
  uint32_t psn = lane.qp[0].send_psn;
  w.allowed.push_back(allow_write(psn, n.write_length, mtu, n.dst, n.dst.va));
  w.allowed.push_back({psn_add(psn, responses_of(n.write_length, mtu)), responses_of(n.send_length, mtu), is_send_op});

  RecvWqe r;
  r.addr = n.recv.va;
  r.length = n.send_length + 64;
  r.lkey = n.recv.key;
  uint16_t index = b.host[1]->post_recv(lane.qp[1].qpn, r);
  b.board.receive_ranges(1, lane.qp[1].qpn, index, n.recv.translate(n.recv.va, n.send_length));
  ExpectedCqe e;
  e.opcode = VDL_COP_RECV;
  e.wqe_index = index;
  e.cq = lane.qp[1].recv_cq;
  e.check_length = true;
  e.byte_len = n.send_length;
  b.board.expect(1, lane.qp[1].qpn, true, e);
  b.host[1]->ring_rq(lane.qp[1].qpn);

  post_one(b, lane, 0, wqe(VDL_WOP_WRITE, n.write_length, n.src, n.src.va, &n.dst, n.dst.va));
  post_one(b, lane, 0, wqe(VDL_WOP_SEND, n.send_length, n.src, n.src.va + n.write_length));
  return n;
}

void expect_new_requests(Bench& b, const NewWork& n) {
  vdl::Bytes data = n.src.read(b.endpoint[0]->memory(), n.src.va, n.write_length + n.send_length);
  expect_range(b, 1, n.dst, n.dst.va, n.dst.length,
               {{0, vdl::Bytes(data.begin(), data.begin() + n.write_length)}});
  expect_range(b, 1, n.recv, n.recv.va, n.recv.length, {{0, vdl::Bytes(data.begin() + n.write_length, data.end())}});
}

// Until every expected completion is in, with a stall limit for a hang. The cycles it took go to
// taken, before the quiet time after it.
bool settle(Bench& b, const char* what, uint64_t* taken = nullptr) {
  uint64_t start = b.world->cycle;
  uint64_t stall = uint64_t(b.opt.num("stall_limit", 100000));
  uint64_t limit = uint64_t(b.opt.num("settle_limit", 300000));
  b.board.last_progress = b.world->cycle;
  while (b.board.outstanding_total()) {
    if (b.world->stopped) return false;
    b.world->run(64);
    if (b.world->cycle - start > limit) {
      VDL_ERROR("watchdog: %s, %zu WQEs still outstanding after %llu cycles", what, b.board.outstanding_total(),
                (unsigned long long)limit);
      return false;
    }
    if (b.world->cycle - b.board.last_progress > stall) {
      VDL_ERROR("hang: %s, no new data, ACK or completion for %llu cycles (%zu WQEs outstanding)", what,
                (unsigned long long)stall, b.board.outstanding_total());
      return false;
    }
  }
  if (taken) *taken = b.world->cycle - start;
  b.quiesce(4000);
  return true;
}

void check_new_sends(const Completions& c, const std::vector<std::pair<uint8_t, uint32_t>>& want) {
  if (c.after.size() != want.size())
    VDL_ERROR("QP %u of a gave %zu send CQEs after the reset, expected %zu", c.qpn, c.after.size(), want.size());
  for (size_t i = 0; i < c.after.size() && i < want.size(); i++) {
    const Cqe& e = c.after[i];
    if (e.status != VDL_ST_OK || e.wqe_index != i || e.opcode != want[i].first || e.byte_len != want[i].second)
      VDL_ERROR("QP %u of a, new WQE %zu: CQE opcode %u status %u index %u length %u, expected opcode %u OK length %u",
                c.qpn, i, e.opcode, e.status, e.wqe_index, e.byte_len, want[i].first, want[i].second);
  }
}

uint64_t hold_cycles(Bench& b, uint64_t fallback) { return uint64_t(b.opt.num("hold", int64_t(fallback))); }

// Earliest cycle a read issued after posted_at and held for hold cycles can return
uint64_t held_return(Bench& b, uint64_t posted_at, uint64_t hold) {
  return posted_at + hold + uint64_t(b.opt.num("a_lat_min", b.opt.num("lat_min", 20)));
}

// Drained after a held send-side read

// a's QP in RTS posts one WRITE while the host holds a read it needs: the first payload read
// (payload) or the page-list line read of the source region (page_list). The QP is sent to ERROR
// meanwhile. It must not show drained, and RESET must be refused, until the read can have
// returned. Set up again with new rings and PSNs, it sends a WRITE and a SEND, and no frame of the
// old WRITE may leave after the reset.
bool test_drain_send_read(Bench& b, bool page_list) {
  if (!b.bring_up() || !b.connect(20, 120)) return false;
  RtlEndpointBase* port = b.rtl(0);
  uint64_t hold = hold_cycles(b, 20000);
  uint64_t error_after = uint64_t(b.opt.num("error_after", 2000));
  uint32_t length = uint32_t(b.opt.num("length", 3000));
  Lane lane;
  if (!open_pair(b, lane, 5, 9, VDL_QPS_RTS)) return false;
  uint32_t qpn = lane.qp[0].qpn;
  b.board.allow_error(0, qpn);
  b.drops_expected |= 1u << vdl::kDropQpState;

  // Old WRITE and its held read
  Listed listed;
  Buffer src;
  if (page_list) {
    listed = listed_region(b, 0, length + 4096, VDL_RIGHT_LOCAL_READ, b.world->rng.below(4096), false);
    src = listed.region;
    for (const vdl::Segment& s : src.translate(src.va, src.length))
      b.endpoint[0]->memory().fill_random(s.phys, s.length, b.world->rng.next());
  } else {
    src = source_region(b, 0, length + 4096, VDL_RIGHT_LOCAL_READ);
  }
  Buffer dst = sink_region(b, 1, length + 4096, VDL_RIGHT_REMOTE_WRITE | VDL_RIGHT_LOCAL_WRITE);
  uint64_t src_va = src.va + 40, dst_va = dst.va + 100;
  if (port) {
    if (page_list) {
      port->slow_reads(listed.list, listed.list + listed.list_bytes, hold);
    } else {
      uint64_t first = src.translate(src_va, 1).front().phys;
      port->slow_reads(first, first + 1, hold);
    }
  }

  Watch w;
  w.remote_qpn = lane.qp[1].qpn;
  watch(b, w);
  Completions c;
  c.qpn = qpn;
  collect(b, c);

  // Error, then RESET once drained
  uint64_t posted_at = b.world->cycle;
  uint16_t old_index = post_one(b, lane, 0, wqe(VDL_WOP_WRITE, length, src, src_va, &dst, dst_va));
  b.world->run(error_after);
  uint64_t error_at = b.world->cycle;
  if (b.host[0]->modify_state(qpn, VDL_QPS_ERROR) != VDL_CST_OK) return false;
  uint64_t earliest = port ? held_return(b, posted_at, hold) : 0;
  int refused = 0;
  if (!reset_when_drained(b, qpn, earliest, error_at, &refused)) return false;
  arm(b, w);
  uint64_t reset_after = b.world->cycle - error_at;
  size_t left_before = w.before.size();

  // The peer keeps the old connection a little longer, to take what left before the reset. The
  // flush CQE may still be on its way to memory when drained shows, so it is looked for after that.
  b.world->run(1000);
  b.host[0]->poll();
  check_flushed(c, {old_index}, !port);
  c.reset_done = true;

  // New connection
  if (!reconnect(b, lane)) return false;
  NewWork n = post_new_requests(b, lane, w);
  bool ok = settle(b, "new WRITE and SEND");

  // Completions and memory
  check_new_sends(c, {{VDL_COP_WRITE, n.write_length}, {VDL_COP_SEND, n.send_length}});
  expect_new_requests(b, n);
  expect_old_write(b, w, src, src_va, dst, dst_va, length);
  expect_qp(b, 0, qpn, VDL_QPS_RTS, -1);
  std::printf("%s: RESET refused %d times, accepted %llu cycles after ERROR (held read back no earlier than %llu), "
              "%zu old frames before the reset, %d after%s%s\n",
              b.name.c_str(), refused, (unsigned long long)reset_after,
              (unsigned long long)(earliest > error_at ? earliest - error_at : 0), left_before, w.stale,
              w.stale ? ", first " : "", w.first_stale.c_str());
  return ok;
}

// Drained after a held READ response payload read

// b READs from a's QP, and the host holds the payload read of a's first response. a's QP is sent
// to ERROR and b's with it, so that b places nothing of the old READ. RESET of a must wait for the
// read. Set up again, b READs and WRITEs on the new connection, and a may send no response of the
// old READ after the reset.
bool test_drain_rdresp_read(Bench& b, bool page_list) {
  if (!b.bring_up() || !b.connect(20, 120)) return false;
  RtlEndpointBase* port = b.rtl(0);
  uint64_t hold = hold_cycles(b, 12000);
  uint64_t error_after = uint64_t(b.opt.num("error_after", 2000));
  uint32_t length = uint32_t(b.opt.num("length", 2000));
  Lane lane;
  if (!open_pair(b, lane, 5, 9, VDL_QPS_RTS)) return false;
  uint32_t qpn = lane.qp[0].qpn, peer = lane.qp[1].qpn;
  uint32_t mtu = lane.qp[0].mtu();
  b.board.allow_error(0, qpn);
  b.board.allow_error(1, peer);
  b.drops_expected |= 1u << vdl::kDropQpState;

  // Old READ and its held read
  Listed listed;
  Buffer rsrc;
  if (page_list) {
    listed = listed_region(b, 0, length + 4096, VDL_RIGHT_REMOTE_READ, b.world->rng.below(4096), false);
    rsrc = listed.region;
    for (const vdl::Segment& s : rsrc.translate(rsrc.va, rsrc.length))
      b.endpoint[0]->memory().fill_random(s.phys, s.length, b.world->rng.next());
  } else {
    rsrc = source_region(b, 0, length + 4096, VDL_RIGHT_REMOTE_READ);
  }
  Buffer sink = sink_region(b, 1, length + 4096, VDL_RIGHT_LOCAL_WRITE);
  uint64_t rsrc_va = rsrc.va + 24, sink_va = sink.va + 200;
  if (port && page_list) {
    port->slow_reads(listed.list, listed.list + listed.list_bytes, hold);
  } else if (port) {
    uint64_t first = rsrc.translate(rsrc_va, 1).front().phys;
    port->slow_reads(first, first + 1, hold);
  }

  Watch w;
  w.remote_qpn = peer;
  watch(b, w);
  uint64_t request_at = 0;
  b.board.rx_hook = [&](int side, const vdl::Packet& k, uint64_t cycle) {
    if (side == 0 && k.qpn == qpn && k.opcode == vdl::kReadRequest && !request_at) request_at = cycle;
  };
  Completions c;
  c.qpn = qpn;
  collect(b, c);

  // Error of both QPs, then RESET of a once drained
  post_one(b, lane, 1, wqe(VDL_WOP_READ, length, sink, sink_va, &rsrc, rsrc_va));
  if (!b.world->run_until([&] { return request_at != 0; }, 20000, "the READ request at a")) return false;
  b.world->run(error_after);
  uint64_t error_at = b.world->cycle;
  if (b.host[0]->modify_state(qpn, VDL_QPS_ERROR) != VDL_CST_OK) return false;
  b.host[1]->modify_state(peer, VDL_QPS_ERROR);
  uint64_t earliest = port ? held_return(b, request_at, hold) : 0;
  int refused = 0;
  if (!reset_when_drained(b, qpn, earliest, error_at, &refused)) return false;
  arm(b, w);
  uint64_t reset_after = b.world->cycle - error_at;
  b.host[0]->poll();
  if (!c.before.empty()) VDL_ERROR("QP %u of a, which posted nothing, gave %zu send CQEs", qpn, c.before.size());
  c.reset_done = true;
  size_t left_before = w.before.size();

  // New connection
  if (!reconnect(b, lane)) return false;
  uint32_t new_length = uint32_t(b.opt.num("new_read", 1500));
  uint32_t write_length = uint32_t(b.opt.num("new_write", 1000));
  Buffer new_rsrc = source_region(b, 0, new_length + 4096, VDL_RIGHT_REMOTE_READ);
  Buffer new_sink = sink_region(b, 1, new_length + 4096, VDL_RIGHT_LOCAL_WRITE);
  Buffer peer_src = source_region(b, 1, write_length + 4096, VDL_RIGHT_LOCAL_READ);
  Buffer new_dst = sink_region(b, 0, write_length + 4096, VDL_RIGHT_REMOTE_WRITE | VDL_RIGHT_LOCAL_WRITE);
  w.allowed.push_back({lane.qp[1].send_psn, responses_of(new_length, mtu), is_response_op, new_sink.va,
                       new_sink.va + new_length, new_sink.key});
  post_one(b, lane, 1, wqe(VDL_WOP_READ, new_length, new_sink, new_sink.va, &new_rsrc, new_rsrc.va));
  post_one(b, lane, 1, wqe(VDL_WOP_WRITE, write_length, peer_src, peer_src.va, &new_dst, new_dst.va));
  bool ok = settle(b, "new READ and WRITE of b");

  // Completions and memory

  if (!c.after.empty()) VDL_ERROR("QP %u of a, which posted nothing, gave %zu send CQEs", qpn, c.after.size());
  if (port) {
    expect_range(b, 1, sink, sink.va, sink.length);
  } else {
    // Without a hold the model answers before the error, and b may place the old READ
    vdl::Bytes data = rsrc.read(b.endpoint[0]->memory(), rsrc_va, length);
    uint64_t at = 0;
    for (const vdl::Segment& s : sink.translate(sink_va, length)) {
      vdl::Bytes before(s.length);
      for (uint64_t k = 0; k < s.length; k++) before[k] = b.endpoint[1]->memory().background(s.phys + k);
      b.board.expect_either(1, s.phys, before, vdl::Bytes(data.begin() + long(at), data.begin() + long(at + s.length)));
      at += s.length;
    }
  }
  expect_range(b, 1, new_sink, new_sink.va, new_sink.length,
               {{0, new_rsrc.read(b.endpoint[0]->memory(), new_rsrc.va, new_length)}});
  expect_range(b, 0, new_dst, new_dst.va, new_dst.length,
               {{0, peer_src.read(b.endpoint[1]->memory(), peer_src.va, write_length)}});
  expect_qp(b, 0, qpn, VDL_QPS_RTS, -1);
  expect_qp(b, 1, peer, VDL_QPS_RTS, -1);
  std::printf("%s: RESET refused %d times, accepted %llu cycles after ERROR (held read back no earlier than %llu), "
              "%zu old responses before the reset, %d after%s%s\n",
              b.name.c_str(), refused, (unsigned long long)reset_after,
              (unsigned long long)(earliest > error_at ? earliest - error_at : 0), left_before, w.stale,
              w.stale ? ", first " : "", w.first_stale.c_str());
  return ok;
}

// Drained after a held page-list read of a received WRITE

// b WRITEs into a page-list region of a whose line read the host holds, and a's QP is sent to
// ERROR, and b's with it, while the WRITE waits for its translation. RESET of a must wait for the
// read, nothing of the WRITE may land, and b's WRITE on the new connection must land exactly.
bool test_drain_receive_pgl(Bench& b) {
  if (!b.bring_up() || !b.connect(20, 120)) return false;
  RtlEndpointBase* port = b.rtl(0);
  uint64_t hold = hold_cycles(b, 20000);
  uint64_t error_after = uint64_t(b.opt.num("error_after", 1000));
  uint32_t length = uint32_t(b.opt.num("length", 3000));
  uint32_t new_length = uint32_t(b.opt.num("new_write", 2500));
  Lane lane;
  if (!open_pair(b, lane, 5, 9, VDL_QPS_RTS)) return false;
  uint32_t qpn = lane.qp[0].qpn, peer = lane.qp[1].qpn;
  b.board.allow_error(0, qpn);
  b.board.allow_error(1, peer);
  b.drops_expected |= 1u << vdl::kDropQpState;

  Listed dst = listed_region(b, 0, length + 4096, VDL_RIGHT_REMOTE_WRITE | VDL_RIGHT_LOCAL_WRITE,
                             b.world->rng.below(4096), true);
  Buffer peer_src = source_region(b, 1, length + new_length + 4096, VDL_RIGHT_LOCAL_READ);
  if (port) port->slow_reads(dst.list, dst.list + dst.list_bytes, hold);

  Watch w;
  w.remote_qpn = peer;
  watch(b, w);
  uint64_t arrived_at = 0;
  b.board.rx_hook = [&](int side, const vdl::Packet& k, uint64_t cycle) {
    if (side == 0 && k.qpn == qpn && vdl::is_write(k.opcode) && !arrived_at) arrived_at = cycle;
  };
  Completions c;
  c.qpn = qpn;
  collect(b, c);

  // Error of both QPs, then RESET of a once drained
  post_one(b, lane, 1, wqe(VDL_WOP_WRITE, length, peer_src, peer_src.va, &dst.region, dst.region.va));
  if (!b.world->run_until([&] { return arrived_at != 0; }, 20000, "the WRITE at a")) return false;
  b.world->run(error_after);
  uint64_t error_at = b.world->cycle;
  if (b.host[0]->modify_state(qpn, VDL_QPS_ERROR) != VDL_CST_OK) return false;
  b.host[1]->modify_state(peer, VDL_QPS_ERROR);
  uint64_t earliest = port ? held_return(b, arrived_at, hold) : 0;
  int refused = 0;
  if (!reset_when_drained(b, qpn, earliest, error_at, &refused)) return false;
  arm(b, w);
  uint64_t reset_after = b.world->cycle - error_at;
  b.host[0]->poll();
  c.reset_done = true;

  // With a hold nothing of the WRITE can have landed. The model holds nothing and may place it.
  if (port) {
    expect_range(b, 0, dst.region, dst.region.va, dst.region.length);
  } else {
    expect_unchanged(b, 0, dst.region, dst.region.va, dst.region.length);
  }
  // New connection
  if (!reconnect(b, lane)) return false;
  Buffer new_dst = sink_region(b, 0, new_length + 4096, VDL_RIGHT_REMOTE_WRITE | VDL_RIGHT_LOCAL_WRITE);
  post_one(b, lane, 1, wqe(VDL_WOP_WRITE, new_length, peer_src, peer_src.va + length, &new_dst, new_dst.va));
  bool ok = settle(b, "new WRITE of b");

  // Completions and memory

  if (!c.before.empty() || !c.after.empty())
    VDL_ERROR("QP %u of a, which posted nothing, gave %zu CQEs", qpn, c.before.size() + c.after.size());
  expect_range(b, 0, new_dst, new_dst.va, new_dst.length,
               {{0, peer_src.read(b.endpoint[1]->memory(), peer_src.va + length, new_length)}});
  expect_qp(b, 0, qpn, VDL_QPS_RTS, -1);
  expect_qp(b, 1, peer, VDL_QPS_RTS, -1);
  std::printf("%s: RESET refused %d times, accepted %llu cycles after ERROR (held read back no earlier than %llu), "
              "%d frames of a's QP after the reset\n",
              b.name.c_str(), refused, (unsigned long long)reset_after,
              (unsigned long long)(earliest > error_at ? earliest - error_at : 0), w.stale);
  return ok;
}

// Receive WQE read held across RTR to RESET

// a's QP in RTR has one receive WQE, and the host holds the read of its ring line and the page-list
// read of its buffer's region while b sends a SEND and a WRITE. a's QP goes from RTR to RESET and is
// set up again with a new RQ ring of two receive WQEs. b's SEND on the new connection must land in
// the new ring's first WQE, whose CQE is the only one, and nothing may land in the old buffers.
bool test_reset_rwqe_read(Bench& b) {
  if (!b.bring_up() || !b.connect(20, 120)) return false;
  RtlEndpointBase* port = b.rtl(0);
  uint64_t hold = hold_cycles(b, 8000);
  uint64_t reset_after = uint64_t(b.opt.num("reset_after", 1000));
  uint32_t send_length = uint32_t(b.opt.num("length", 1500));
  uint32_t write_length = uint32_t(b.opt.num("write_length", 1200));
  uint32_t new_length = uint32_t(b.opt.num("new_send", 1000));
  Lane lane;
  if (!open_pair(b, lane, 5, 9, VDL_QPS_RTR)) return false;
  uint32_t qpn = lane.qp[0].qpn, peer = lane.qp[1].qpn;
  b.board.allow_error(1, peer);
  b.drops_expected |= 1u << vdl::kDropQpState;

  Listed old_buffer = listed_region(b, 0, send_length + 4096, VDL_RIGHT_LOCAL_WRITE, b.world->rng.below(4096), true);
  Buffer old_dst = sink_region(b, 0, write_length + 4096, VDL_RIGHT_REMOTE_WRITE | VDL_RIGHT_LOCAL_WRITE);
  Buffer peer_src = source_region(b, 1, send_length + write_length + new_length + 4096, VDL_RIGHT_LOCAL_READ);
  uint64_t ring = lane.qp[0].rq_base, ring_bytes = 32ull << lane.qp[0].rq_log;
  if (port) {
    port->slow_reads(ring, ring + ring_bytes, hold);
    port->slow_reads(old_buffer.list, old_buffer.list + old_buffer.list_bytes, hold);
  }

  Watch w;
  w.remote_qpn = peer;
  watch(b, w);
  Completions c;
  c.qpn = qpn;
  collect(b, c);
  int arrived = 0;
  b.board.rx_hook = [&](int side, const vdl::Packet& k, uint64_t) {
    if (side == 0 && k.qpn == qpn && vdl::is_request(k.opcode)) arrived++;
  };

  // Old SEND and WRITE, waiting for the held reads
  post_receive(b, lane, old_buffer.region, old_buffer.region.va, send_length + 64, send_length, true);
  b.host[0]->ring_rq(qpn);
  post_one(b, lane, 1, wqe(VDL_WOP_SEND, send_length, peer_src, peer_src.va));
  post_one(b, lane, 1, wqe(VDL_WOP_WRITE, write_length, peer_src, peer_src.va + send_length, &old_dst, old_dst.va));
  uint32_t mtu = lane.qp[1].mtu();
  int packets = int(responses_of(send_length, mtu) + responses_of(write_length, mtu));
  if (!b.world->run_until([&] { return arrived >= packets; }, 20000, "the SEND and WRITE at a")) return false;
  b.world->run(reset_after);

  // RTR to RESET
  uint64_t reset_at = b.world->cycle;
  if (b.host[0]->modify_state(qpn, VDL_QPS_RESET) != VDL_CST_OK) return false;
  arm(b, w);
  b.host[0]->poll();
  c.reset_done = true;

  // Nothing of the old connection may land from here on. With the reads held nothing has landed
  // yet, while the model, which holds no read, may have placed both messages before the reset.
  size_t placed_before = written(b, 0, old_buffer.region, old_buffer.region.va, old_buffer.region.length) +
                         written(b, 0, old_dst, old_dst.va, old_dst.length);
  if (port && placed_before)
    VDL_ERROR("%zu bytes of the old requests landed while their reads were held", placed_before);
  expect_unchanged(b, 0, old_buffer.region, old_buffer.region.va, old_buffer.region.length);
  expect_unchanged(b, 0, old_dst, old_dst.va, old_dst.length);
  const Buffer& old_region = old_buffer.region;
  vdl::Bytes old_before = old_region.read(b.endpoint[0]->memory(), old_region.va, old_region.length);
  if (!reconnect(b, lane)) return false;
  uint64_t setup_cycles = b.world->cycle - reset_at;

  // New connection
  Buffer new_buffer = sink_region(b, 0, 2 * 2048 + 4096, VDL_RIGHT_LOCAL_WRITE);
  post_receive(b, lane, new_buffer, new_buffer.va, 2048, new_length, true);
  post_receive(b, lane, new_buffer, new_buffer.va + 2048, 2048, 0, false);
  b.host[0]->ring_rq(qpn);
  b.board.allow_pending_receives(0, qpn);
  uint64_t new_va = peer_src.va + send_length + write_length;
  post_one(b, lane, 1, wqe(VDL_WOP_SEND, new_length, peer_src, new_va));
  bool ok = settle(b, "SEND on the new connection");

  // Buffers and completions
  vdl::Bytes new_data = peer_src.read(b.endpoint[1]->memory(), new_va, new_length);
  size_t missing = differing(b, 0, new_buffer, new_buffer.va, new_data);
  size_t stray = differing(b, 0, old_region, old_region.va, old_before);
  if (missing)
    VDL_ERROR("%zu of the %u bytes of the new SEND are not in the new ring's first receive buffer", missing,
              new_length);
  if (stray) VDL_ERROR("%zu bytes were written into the old ring's receive buffer after the reset", stray);
  if (port && !c.before.empty()) VDL_ERROR("QP %u of a gave %zu CQEs before the reset", qpn, c.before.size());
  expect_range(b, 0, new_buffer, new_buffer.va, new_buffer.length, {{0, new_data}});
  expect_qp(b, 0, qpn, VDL_QPS_RTS, -1);
  std::printf("%s: RESET %llu cycles after the old requests arrived, set up again in %llu cycles, %zu bytes of the "
              "new SEND missing from its buffer, %zu bytes written into the old buffer after the reset, %zu receive "
              "CQEs after it\n",
              b.name.c_str(), (unsigned long long)reset_after, (unsigned long long)setup_cycles, missing, stray,
              c.after.size());
  return ok;
}

// Send WQE fetch held across INIT or RTR to RESET

// a's QP in INIT or RTR posts a WRITE whose SQ ring read the host holds. It goes to RESET and is set
// up again with a new SQ ring and PSNs, where it posts a WRITE and a SEND. Those two must complete
// OK, in order, with their own lengths, and be the only requests a sends.
bool test_reset_sq_fetch(Bench& b) {
  if (!b.bring_up() || !b.connect(20, 120)) return false;
  RtlEndpointBase* port = b.rtl(0);
  uint64_t hold = hold_cycles(b, 8000);
  uint64_t reset_after = uint64_t(b.opt.num("reset_after", 1000));
  uint32_t length = uint32_t(b.opt.num("length", 2000));
  std::string from = b.opt.str("from", "init");
  uint32_t state = from == "rtr" ? VDL_QPS_RTR : VDL_QPS_INIT;
  if (from != "init" && from != "rtr") VDL_ERROR("--from is init or rtr, not %s", from.c_str());
  Lane lane;
  if (!open_pair(b, lane, 5, 9, state)) return false;
  uint32_t qpn = lane.qp[0].qpn;
  b.drops_expected |= 1u << vdl::kDropQpState;

  Buffer src = source_region(b, 0, length + 4096, VDL_RIGHT_LOCAL_READ);
  Buffer dst = sink_region(b, 1, length + 4096, VDL_RIGHT_REMOTE_WRITE | VDL_RIGHT_LOCAL_WRITE);
  uint64_t ring = lane.qp[0].sq_base, ring_bytes = 64ull << lane.qp[0].sq_log;
  if (port) port->slow_reads(ring, ring + ring_bytes, hold);

  Watch w;
  w.remote_qpn = lane.qp[1].qpn;
  watch(b, w);
  Completions c;
  c.qpn = qpn;
  collect(b, c);

  // Old WRITE, then RESET while its fetch is held
  post_one(b, lane, 0, wqe(VDL_WOP_WRITE, length, src, src.va, &dst, dst.va));
  b.world->run(reset_after);
  if (b.host[0]->modify_state(qpn, VDL_QPS_RESET) != VDL_CST_OK) return false;
  arm(b, w);
  b.host[0]->poll();
  c.reset_done = true;
  if (!c.before.empty()) VDL_ERROR("QP %u of a gave %zu send CQEs before the reset", qpn, c.before.size());
  if (!w.before.empty())
    VDL_ERROR("QP %u of a sent %s while in %s", qpn, w.before.front().describe().c_str(), from.c_str());

  // New connection
  if (!reconnect(b, lane)) return false;
  NewWork n = post_new_requests(b, lane, w);
  uint64_t done = 0;
  bool ok = settle(b, "new WRITE and SEND", &done);

  // Completions and memory
  check_new_sends(c, {{VDL_COP_WRITE, n.write_length}, {VDL_COP_SEND, n.send_length}});
  expect_new_requests(b, n);
  expect_range(b, 1, dst, dst.va, dst.length);
  expect_qp(b, 0, qpn, VDL_QPS_RTS, -1);
  std::printf("%s: RESET from %s %llu cycles after the held fetch was posted, new WQEs completed %llu cycles after "
              "posting (held fetch back no earlier than %llu cycles after the reset), %d stray frames%s%s\n",
              b.name.c_str(), from.c_str(), (unsigned long long)reset_after, (unsigned long long)done,
              (unsigned long long)(port ? hold - reset_after : 0), w.stale, w.stale ? ", first " : "",
              w.first_stale.c_str());
  return ok;
}

// Receive completion whose placement write is held across RTR to RESET

// b's SEND is placed into a's only receive WQE while a's QP is in RTR, and the host holds the
// response of that placement write. a's QP goes to RESET, which may write the old CQE before it
// completes or drop it, and is set up again with a new RQ ring and one receive WQE. After the
// command no CQE of the old connection may appear, and b's next SEND must complete that new WQE.
bool test_reset_recv_cqe(Bench& b) {
  if (!b.bring_up() || !b.connect(20, 120)) return false;
  RtlEndpointBase* port = b.rtl(0);
  uint64_t hold = hold_cycles(b, 8000);
  uint64_t reset_after = uint64_t(b.opt.num("reset_after", 200));
  uint32_t length = uint32_t(b.opt.num("length", 500));
  uint32_t new_length = uint32_t(b.opt.num("new_send", 800));
  Lane lane;
  if (!open_pair(b, lane, 5, 9, VDL_QPS_RTR)) return false;
  uint32_t qpn = lane.qp[0].qpn, peer = lane.qp[1].qpn;
  b.board.allow_error(1, peer);
  b.drops_expected |= 1u << vdl::kDropQpState;

  Buffer old_buffer = sink_region(b, 0, length + 4096, VDL_RIGHT_LOCAL_WRITE);
  Buffer peer_src = source_region(b, 1, length + new_length + 4096, VDL_RIGHT_LOCAL_READ);
  std::vector<vdl::Segment> old_ranges = old_buffer.translate(old_buffer.va, length);
  if (port)
    for (const vdl::Segment& s : old_ranges) port->slow_writes(s.phys, s.phys + s.length, hold);

  Watch w;
  w.remote_qpn = peer;
  watch(b, w);
  Completions c;
  c.qpn = qpn;
  bool new_posted = false;
  int late = 0;
  b.board.cqe_hook = [&](int side, int, const Cqe& e) {
    if (side != 0 || e.qpn != qpn) return;
    if (!c.reset_done) {
      c.before.push_back(e);
      return;
    }
    c.after.push_back(e);
    if ((!new_posted || e.byte_len != new_length) && late++ < 3)
      VDL_ERROR("QP %u of a: receive CQE status %u index %u length %u of the old connection, %llu cycles after "
                "MODIFY_QP to RESET completed",
                qpn, e.status, e.wqe_index, e.byte_len, (unsigned long long)(b.world->cycle - w.armed_at));
  };
  // The model's writes do not pass the harness's host port, so with the model at a the SEND's
  // arrival stands for its placement
  uint64_t landed = 0, landed_at = 0;
  b.board.rx_hook = [&](int side, const vdl::Packet& k, uint64_t cycle) {
    if (!port && !w.armed && side == 0 && k.qpn == qpn && vdl::is_send(k.opcode)) {
      landed += k.payload.size();
      landed_at = cycle;
    }
  };
  b.board.write_hook = [&](int side, uint64_t address, uint64_t bytes) {
    if (side != 0 || w.armed) return;
    for (const vdl::Segment& s : old_ranges)
      if (address < s.phys + s.length && s.phys < address + bytes) {
        landed += bytes;
        landed_at = b.world->cycle;
      }
  };

  // Old SEND, placed with its write response held
  post_receive(b, lane, old_buffer, old_buffer.va, length + 64, length, true);
  b.host[0]->ring_rq(qpn);
  post_one(b, lane, 1, wqe(VDL_WOP_SEND, length, peer_src, peer_src.va));
  if (!b.world->run_until([&] { return landed >= length; }, 20000, "the placement of b's SEND at a")) return false;
  b.world->run(reset_after);

  // RTR to RESET
  uint64_t reset_at = b.world->cycle;
  if (b.host[0]->modify_state(qpn, VDL_QPS_RESET) != VDL_CST_OK) return false;
  uint64_t command_cycles = b.world->cycle - reset_at;
  arm(b, w);
  b.host[0]->poll();
  c.reset_done = true;
  for (const Cqe& e : c.before)
    if (e.opcode != VDL_COP_RECV || e.status != VDL_ST_OK || e.wqe_index != 0 || e.byte_len != length)
      VDL_ERROR("QP %u of a: CQE opcode %u status %u index %u length %u before the reset, expected at most the old "
                "RECV with OK and length %u",
                qpn, e.opcode, e.status, e.wqe_index, e.byte_len, length);
  size_t old_before = c.before.size();
  if (!reconnect(b, lane)) return false;

  // New connection
  Buffer new_buffer = sink_region(b, 0, 2048 + 4096, VDL_RIGHT_LOCAL_WRITE);
  post_receive(b, lane, new_buffer, new_buffer.va, 2048, new_length, true);
  b.host[0]->ring_rq(qpn);
  uint64_t new_va = peer_src.va + length;
  new_posted = true;
  post_one(b, lane, 1, wqe(VDL_WOP_SEND, new_length, peer_src, new_va));
  bool ok = settle(b, "SEND on the new connection");

  // Completions and buffers
  if (c.after.size() != 1)
    VDL_ERROR("QP %u of a gave %zu receive CQEs after the reset, expected 1", qpn, c.after.size());
  vdl::Bytes new_data = peer_src.read(b.endpoint[1]->memory(), new_va, new_length);
  size_t missing = differing(b, 0, new_buffer, new_buffer.va, new_data);
  if (missing)
    VDL_ERROR("%zu of the %u bytes of the new SEND are not in the new ring's receive buffer", missing, new_length);
  expect_range(b, 0, new_buffer, new_buffer.va, new_buffer.length, {{0, new_data}});
  expect_range(b, 0, old_buffer, old_buffer.va, old_buffer.length,
               {{0, peer_src.read(b.endpoint[1]->memory(), peer_src.va, length)}});
  expect_qp(b, 0, qpn, VDL_QPS_RTS, -1);
  std::printf("%s: old SEND placed %llu cycles before the reset, RESET took %llu cycles, %zu old CQEs before it and "
              "%zu receive CQEs after it\n",
              b.name.c_str(), (unsigned long long)(reset_at - landed_at), (unsigned long long)command_cycles,
              old_before, c.after.size());
  return ok;
}

// Rings kept across RESET

// The old send WQEs of a each complete once with FLUSH, in post order, and the old receive WQE
// with FLUSH and length 0
void check_old_flushed(const Completions& c, int writes) {
  std::vector<Cqe> sends, receives;
  for (const Cqe& e : c.before) (e.opcode < VDL_COP_RECV ? sends : receives).push_back(e);
  if (sends.size() != size_t(writes) || receives.size() != 1)
    VDL_ERROR("QP %u of a gave %zu send and %zu receive CQEs before the reset, expected %d FLUSH and 1 FLUSH", c.qpn,
              sends.size(), receives.size(), writes);
  for (size_t i = 0; i < sends.size(); i++) {
    const Cqe& e = sends[i];
    if (e.opcode != VDL_COP_WRITE || e.status != VDL_ST_FLUSH || e.wqe_index != i)
      VDL_ERROR("QP %u of a, old WRITE %zu: CQE opcode %u status %u index %u, expected WRITE FLUSH index %zu", c.qpn, i,
                e.opcode, e.status, e.wqe_index, i);
  }
  for (const Cqe& e : receives)
    if (e.opcode != VDL_COP_RECV || e.status != VDL_ST_FLUSH || e.wqe_index != 0 || e.byte_len != 0)
      VDL_ERROR("QP %u of a, old receive WQE: CQE opcode %u status %u index %u length %u, expected RECV FLUSH index 0 "
                "length 0",
                c.qpn, e.opcode, e.status, e.wqe_index, e.byte_len);
}

// a's QP in INIT or RTR posts two WRITEs and one receive WQE and goes to RESET. From INIT the host
// holds the ring reads, and with from=error the QP goes to ERROR instead and drains, flushing them
// all, before the move to RESET. With late_doorbell a third WRITE is posted and its doorbell written
// gap cycles before the command register. The QP is set up again to RTS with new PSNs but without
// its SQ and RQ groups, and posts a new WRITE and a new receive WQE, which must both sit at index 0
// of the same rings. b's SEND must land in the new receive buffer, and the new WRITE must be the
// only request a sends.
bool test_reset_without_ring_write(Bench& b) {
  if (!b.bring_up() || !b.connect(20, 120)) return false;
  RtlEndpointBase* port = b.rtl(0);
  uint64_t hold = hold_cycles(b, 8000);
  uint64_t reset_after = uint64_t(b.opt.num("reset_after", 1000));
  uint64_t gap = uint64_t(b.opt.num("gap", 0));
  bool late_doorbell = b.opt.num("late_doorbell", 0) != 0;
  uint32_t length = uint32_t(b.opt.num("length", 2000));
  uint32_t new_write = uint32_t(b.opt.num("new_write", 2500));
  uint32_t send_length = uint32_t(b.opt.num("new_send", 1000));
  std::string from = b.opt.str("from", "init");
  if (from != "init" && from != "rtr" && from != "error") VDL_ERROR("--from is init, rtr or error, not %s", from.c_str());
  bool via_error = from == "error";
  int old_writes = late_doorbell ? 3 : 2;
  Lane lane;
  if (!open_pair(b, lane, 5, 9, from == "rtr" ? VDL_QPS_RTR : VDL_QPS_INIT)) return false;
  uint32_t qpn = lane.qp[0].qpn, peer = lane.qp[1].qpn;
  uint32_t mtu = lane.qp[0].mtu();
  Host& host = *b.host[0];
  b.drops_expected |= 1u << vdl::kDropQpState;
  if (via_error) b.board.allow_error(0, qpn);

  Buffer src = source_region(b, 0, old_writes * length + new_write + 4096, VDL_RIGHT_LOCAL_READ);
  Buffer old_dst = sink_region(b, 1, old_writes * length + 4096, VDL_RIGHT_REMOTE_WRITE | VDL_RIGHT_LOCAL_WRITE);
  Buffer new_dst = sink_region(b, 1, new_write + 4096, VDL_RIGHT_REMOTE_WRITE | VDL_RIGHT_LOCAL_WRITE);
  Buffer old_recv = sink_region(b, 0, send_length + 4096, VDL_RIGHT_LOCAL_WRITE);
  Buffer new_recv = sink_region(b, 0, send_length + 4096, VDL_RIGHT_LOCAL_WRITE);
  Buffer peer_src = source_region(b, 1, send_length + 4096, VDL_RIGHT_LOCAL_READ);
  uint64_t sq = lane.qp[0].sq_base, sq_bytes = 64ull << lane.qp[0].sq_log;
  uint64_t rq = lane.qp[0].rq_base, rq_bytes = 32ull << lane.qp[0].rq_log;
  if (port && hold) {
    port->slow_reads(sq, sq + sq_bytes, hold);
    port->slow_reads(rq, rq + rq_bytes, hold);
  }

  Watch w;
  w.remote_qpn = peer;
  watch(b, w);
  Completions c;
  c.qpn = qpn;
  collect(b, c);

  // Old WQEs, expected only as flushes
  post_receive(b, lane, old_recv, old_recv.va, send_length + 64, send_length, via_error);
  host.ring_rq(qpn);
  for (int i = 0; i < 2; i++)
    post_one(b, lane, 0,
             wqe(VDL_WOP_WRITE, length, src, src.va + uint64_t(i) * length, &old_dst, old_dst.va + uint64_t(i) * length));
  b.world->run(reset_after);

  // The move, its words staged first so that the third doorbell lies exactly gap cycles ahead of
  // the command register write
  uint32_t target = via_error ? VDL_QPS_ERROR : VDL_QPS_RESET;
  host.stage({{VDL_MQ_ARG_QPN, qpn}, {VDL_MQ_ARG_MASK, VDL_MQ_STATE}, {VDL_MQ_ARG_STATE, target}});
  if (late_doorbell) {
    post_one(b, lane, 0, wqe(VDL_WOP_WRITE, length, src, src.va + 2ull * length, &old_dst, old_dst.va + 2ull * length));
    b.world->run(gap);
  }
  uint64_t command_at = b.world->cycle;
  vdl::CommandResult r = host.issue(VDL_CMD_MODIFY_QP);
  uint64_t command_cycles = b.world->cycle - command_at;
  if (r.status != VDL_CST_OK || (r.results[0] & 7) != target) {
    VDL_ERROR("MODIFY_QP %u of a from %s to state %u returned status %u, state %u", qpn, from.c_str(), target, r.status,
              r.results[0] & 7);
    return false;
  }

  // From ERROR, RESET once drained and every flush polled
  if (via_error) {
    if (!wait_drained(b, 0, qpn)) return false;
    bool polled = b.world->run_until(
        [&] { return !b.board.outstanding(0, qpn, false) && !b.board.outstanding(0, qpn, true); }, 20000,
        "the flush completions of a");
    if (!polled) return false;
    command_at = b.world->cycle;
    if (host.modify_state(qpn, VDL_QPS_RESET) != VDL_CST_OK) return false;
    command_cycles = b.world->cycle - command_at;
  } else {
    host.forget_rings(qpn);
  }
  arm(b, w);
  host.poll();
  c.reset_done = true;
  if (via_error)
    check_old_flushed(c, old_writes);
  else if (!c.before.empty())
    VDL_ERROR("QP %u of a gave %zu CQEs before the reset", qpn, c.before.size());
  if (!w.before.empty())
    VDL_ERROR("QP %u of a sent %s before the reset", qpn, w.before.front().describe().c_str());

  // Same rings, new PSNs
  if (!reconnect_keeping_rings(b, lane)) return false;
  if (lane.qp[0].sq_base != sq || lane.qp[0].rq_base != rq)
    VDL_ERROR("QP %u of a moved its rings across the reset", qpn);
  uint32_t psn = lane.qp[0].send_psn;
  w.allowed.push_back(allow_write(psn, new_write, mtu, new_dst, new_dst.va));

  // New receive WQE and WRITE at index 0, then b's SEND
  uint16_t recv_index = post_receive(b, lane, new_recv, new_recv.va, send_length + 64, send_length, true);
  host.ring_rq(qpn);
  uint64_t write_va = src.va + uint64_t(old_writes) * length;
  uint16_t write_index = post_one(b, lane, 0, wqe(VDL_WOP_WRITE, new_write, src, write_va, &new_dst, new_dst.va));
  if (recv_index != 0 || write_index != 0)
    VDL_ERROR("the driver posted the new receive WQE at %u and the new WRITE at %u, expected 0 for both", recv_index,
              write_index);
  post_one(b, lane, 1, wqe(VDL_WOP_SEND, send_length, peer_src, peer_src.va));
  bool ok = settle(b, "new WRITE of a and SEND of b");

  // Completions
  std::vector<Cqe> sends, receives;
  for (const Cqe& e : c.after) (e.opcode < VDL_COP_RECV ? sends : receives).push_back(e);
  if (sends.size() != 1 || receives.size() != 1)
    VDL_ERROR("QP %u of a gave %zu send and %zu receive CQEs after the reset, expected one of each", qpn, sends.size(),
              receives.size());
  for (const Cqe& e : sends)
    if (e.opcode != VDL_COP_WRITE || e.status != VDL_ST_OK || e.wqe_index != 0 || e.byte_len != new_write)
      VDL_ERROR("QP %u of a: send CQE opcode %u status %u index %u length %u, expected WRITE OK index 0 length %u", qpn,
                e.opcode, e.status, e.wqe_index, e.byte_len, new_write);
  for (const Cqe& e : receives)
    if (e.opcode != VDL_COP_RECV || e.status != VDL_ST_OK || e.wqe_index != 0 || e.byte_len != send_length)
      VDL_ERROR("QP %u of a: receive CQE opcode %u status %u index %u length %u, expected RECV OK index 0 length %u",
                qpn, e.opcode, e.status, e.wqe_index, e.byte_len, send_length);

  // Memory
  vdl::Bytes send_data = peer_src.read(b.endpoint[1]->memory(), peer_src.va, send_length);
  size_t missing = differing(b, 0, new_recv, new_recv.va, send_data);
  if (missing)
    VDL_ERROR("%zu of the %u bytes of b's SEND are not in the new receive buffer", missing, send_length);
  size_t stray = written(b, 0, old_recv, old_recv.va, old_recv.length);
  if (stray) VDL_ERROR("%zu bytes were written into the old receive buffer", stray);
  expect_range(b, 0, new_recv, new_recv.va, new_recv.length, {{0, send_data}});
  expect_range(b, 0, old_recv, old_recv.va, old_recv.length);
  expect_range(b, 1, new_dst, new_dst.va, new_dst.length,
               {{0, src.read(b.endpoint[0]->memory(), write_va, new_write)}});
  expect_range(b, 1, old_dst, old_dst.va, old_dst.length);
  expect_qp(b, 0, qpn, VDL_QPS_RTS, -1);
  expect_qp(b, 1, peer, VDL_QPS_RTS, -1);
  std::string doorbell = late_doorbell ? ", third doorbell " + std::to_string(gap) + " cycles before it" : "";
  std::string path = via_error ? "ERROR after " + std::to_string(c.before.size()) + " flushes" : from;
  std::printf("%s: RESET from %s, the move %llu cycles after the old posts%s, RESET took %llu cycles, %zu send and "
              "%zu receive CQEs after it, %zu bytes of the SEND missing, %zu bytes in the old buffer, %d stray "
              "frames%s%s\n",
              b.name.c_str(), path.c_str(), (unsigned long long)reset_after, doorbell.c_str(),
              (unsigned long long)command_cycles, sends.size(), receives.size(), missing, stray, w.stale,
              w.stale ? ", first " : "", w.first_stale.c_str());
  return ok;
}

}  // namespace

bool run_reset_test(const std::string& test, Bench& b, bool* ok) {
  if (test == "drain_payload_read")
    *ok = test_drain_send_read(b, false);
  else if (test == "drain_rdresp_read")
    *ok = test_drain_rdresp_read(b, false);
  else if (test == "drain_pgl_read") {
    std::string where = b.opt.str("where", "response");
    if (where == "send")
      *ok = test_drain_send_read(b, true);
    else if (where == "response")
      *ok = test_drain_rdresp_read(b, true);
    else if (where == "receive")
      *ok = test_drain_receive_pgl(b);
    else
      VDL_ERROR("--where is send, response or receive, not %s", where.c_str());
  }
  else if (test == "reset_rwqe_read")
    *ok = test_reset_rwqe_read(b);
  else if (test == "reset_sq_fetch")
    *ok = test_reset_sq_fetch(b);
  else if (test == "reset_recv_cqe")
    *ok = test_reset_recv_cqe(b);
  else if (test == "reset_without_ring_write")
    *ok = test_reset_without_ring_write(b);
  else
    return false;
  return true;
}

}  // namespace tb
