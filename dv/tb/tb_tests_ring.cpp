// Top-level tests of doorbells that meet a move to RESET of the same QP
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "tb_lanes.h"
#include "tb_lite.h"
#include "vdl_regs.h"

namespace tb {

namespace {

using vdl::psn_add;
using vdl::psn_diff;

// New PSNs half the PSN space away from the old ones, so that no old frame can pass for a new one
constexpr uint32_t kFar = 0x800000;

Buffer source_region(Bench& b, int side, uint64_t length) {
  Buffer r = b.host[side]->create_region(length, b.qp[side].pd, VDL_RIGHT_LOCAL_READ, false,
                                         b.world->rng.below(4096), false);
  for (const vdl::Segment& s : r.translate(r.va, r.length))
    b.endpoint[side]->memory().fill_random(s.phys, s.length, b.world->rng.next());
  return r;
}

Buffer sink_region(Bench& b, int side, uint64_t length, uint32_t rights) {
  return b.host[side]->create_region(length, b.qp[side].pd, rights, false, b.world->rng.below(4096), true);
}

// The whole region must end as its pages were, with the listed pieces (offset from the region's
// VA, data) written over it
void expect_region(Bench& b, int side, const Buffer& region,
                   const std::vector<std::pair<uint64_t, vdl::Bytes>>& pieces = {}) {
  std::vector<vdl::Segment> segments = region.translate(region.va, region.length);
  vdl::Bytes want;
  for (const vdl::Segment& s : segments)
    for (uint64_t k = 0; k < s.length; k++) want.push_back(b.endpoint[side]->memory().background(s.phys + k));
  for (auto& [offset, data] : pieces)
    for (size_t k = 0; k < data.size() && offset + k < want.size(); k++) want[offset + k] = data[k];
  uint64_t at = 0;
  for (const vdl::Segment& s : segments) {
    b.board.expect_bytes(side, s.phys, vdl::Bytes(want.begin() + long(at), want.begin() + long(at + s.length)));
    at += s.length;
  }
}

// Bytes of [va, va + data size) that differ from data now
size_t differing(Bench& b, int side, const Buffer& region, uint64_t va, const vdl::Bytes& data) {
  vdl::Bytes seen = region.read(b.endpoint[side]->memory(), va, data.size());
  size_t count = 0;
  for (size_t k = 0; k < data.size(); k++) count += seen[k] != data[k];
  return count;
}

SendWqe write_wqe(uint32_t length, const Buffer& src, uint64_t laddr, const Buffer& dst, uint64_t raddr) {
  SendWqe w;
  w.opcode = VDL_WOP_WRITE;
  w.length = length;
  w.laddr = laddr;
  w.lkey = src.key;
  w.raddr = raddr;
  w.rkey = dst.key;
  return w;
}

SendWqe send_wqe(uint32_t length, const Buffer& src, uint64_t laddr) {
  SendWqe w;
  w.opcode = VDL_WOP_SEND;
  w.length = length;
  w.laddr = laddr;
  w.lkey = src.key;
  return w;
}

RecvWqe recv_wqe(const Buffer& buffer, uint64_t va, uint32_t capacity) {
  RecvWqe r;
  r.addr = va;
  r.length = capacity;
  r.lkey = buffer.key;
  return r;
}

void expect_send(Bench& b, const vdl::QpConfig& c, int side, uint8_t opcode, uint16_t index) {
  ExpectedCqe e;
  e.opcode = opcode;
  e.wqe_index = index;
  e.cq = c.send_cq;
  b.board.expect(side, c.qpn, false, e);
}

void expect_receive(Bench& b, const vdl::QpConfig& c, int side, uint16_t index, const Buffer& buffer, uint64_t va,
                    uint32_t length) {
  b.board.receive_ranges(side, c.qpn, index, buffer.translate(va, length));
  ExpectedCqe e;
  e.opcode = VDL_COP_RECV;
  e.wqe_index = index;
  e.cq = c.recv_cq;
  e.check_length = true;
  e.byte_len = length;
  b.board.expect(side, c.qpn, true, e);
}

// QP 5 of a in RTR and QP 9 of b in RTS, with the settings of the bench's pair
bool open_pair(Bench& b, Lane& lane, uint32_t qpn_a, uint32_t qpn_b) {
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
  return b.host[0]->setup_qp(lane.qp[0], VDL_QPS_RTR) == VDL_CST_OK;
}

// b's QP through ERROR to RESET once its flush has been polled, and both queues of a's QP cleared
// in the scoreboard, so that the new connection's WQEs can be expected before it is set up
bool retire_peer(Bench& b, Lane& lane) {
  uint32_t peer = lane.qp[1].qpn;
  b.board.allow_error(1, peer);
  if (b.host[1]->modify_state(peer, VDL_QPS_ERROR) != VDL_CST_OK) return false;
  if (!wait_drained(b, 1, peer)) return false;
  bool polled = b.world->run_until(
      [&] { return !b.board.outstanding(1, peer, false) && !b.board.outstanding(1, peer, true); }, 20000,
      "the peer's flush completions");
  if (!polled || b.host[1]->modify_state(peer, VDL_QPS_RESET) != VDL_CST_OK) return false;
  b.board.reopen(1, peer);
  b.board.reopen(0, lane.qp[0].qpn);
  return true;
}

// Both ends up again with new PSNs. b gets new rings, and a's QP goes from RESET to RTS with every
// group but SQ and RQ, so that it keeps its rings and the indices the move and the doorbells left.
bool reconnect_keeping_rings(Bench& b, Lane& lane) {
  for (int s = 0; s < 2; s++) lane.qp[s].send_psn = (lane.qp[s].send_psn ^ kFar) & vdl::kPsnMask;
  lane.qp[0].recv_psn = lane.qp[1].send_psn;
  lane.qp[1].recv_psn = lane.qp[0].send_psn;
  lane.qp[1].sq_base = lane.qp[1].rq_base = 0;
  if (b.host[1]->setup_qp(lane.qp[1]) != VDL_CST_OK) return false;

  const vdl::QpConfig& c = lane.qp[0];
  Host& host = *b.host[0];
  std::map<int, uint32_t> words = {
      {VDL_MQ_ARG_QPN, c.qpn},
      {VDL_MQ_ARG_MASK, VDL_MQ_STATE | VDL_MQ_PATH | VDL_MQ_BASIC | VDL_MQ_LOSS | VDL_MQ_ACK | VDL_MQ_PSN},
      {VDL_MQ_ARG_STATE, VDL_QPS_INIT},
      {VDL_MQ_ARG_DMAC_LO, uint32_t(c.dst_mac)},
      {VDL_MQ_ARG_DMAC_HI, uint32_t(c.dst_mac >> 32)},
      {VDL_MQ_ARG_DEST_IP, c.dst_ip},
      {VDL_MQ_ARG_SRC_PORT, c.src_port},
      {VDL_MQ_ARG_REMOTE_QPN, c.remote_qpn},
      {VDL_MQ_ARG_BASIC, VDL_MQ_BASIC_WORD(c.mtu_code, c.cls, c.send_cq, c.recv_cq, c.pool_cap)},
      {VDL_MQ_ARG_PD, c.pd},
      {VDL_MQ_ARG_LOSS, VDL_MQ_LOSS_WORD(c.loss_mode, c.dupack_threshold, c.retry_limit, c.rnr_limit, c.rnr_delay)},
      {VDL_MQ_ARG_ACK, VDL_MQ_ACK_WORD(c.ack_count, c.ack_time)},
      {VDL_MQ_ARG_SEND_PSN, c.send_psn},
      {VDL_MQ_ARG_RECV_PSN, c.recv_psn},
  };
  vdl::CommandResult r = host.command(VDL_CMD_MODIFY_QP, words);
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

// Data frames of a's QP. Those that leave once the move has completed must be new WRITEs, by PSN
// range, remote address and key.
struct Watch {
  uint32_t remote_qpn = 0;
  bool armed = false;
  uint64_t armed_at = 0;
  size_t before = 0;
  std::string first_before;
  uint32_t psn = 0, count = 0;
  uint64_t low = 0, high = 0;
  uint32_t key = 0;
  int stale = 0;
  uint32_t other_qpn = 0;
  uint64_t other_from = 0, other_first_at = 0;

  bool fits(const vdl::Packet& k) const {
    uint64_t at = k.raddr + k.offset;
    return psn_diff(k.psn, psn) < count && vdl::is_write(k.opcode) && k.rkey == key && at >= low &&
           at + k.payload.size() <= high;
  }
};

void watch(Bench& b, Watch& w) {
  b.board.tx_hook = [&w](int side, const vdl::Packet& k, uint64_t cycle) {
    if (side != 0 || vdl::is_ack_or_nak(k.opcode)) return;
    if (w.other_from && k.qpn == w.other_qpn && cycle >= w.other_from && !w.other_first_at) w.other_first_at = cycle;
    if (k.qpn != w.remote_qpn) return;
    if (!w.armed) {
      if (!w.before++) w.first_before = k.describe();
      return;
    }
    if (w.fits(k)) return;
    if (w.stale++ < 5)
      VDL_ERROR("a sent %s, not a new WRITE, %llu cycles after MODIFY_QP to RESET completed", k.describe().c_str(),
                (unsigned long long)(cycle - w.armed_at));
  };
}

// Completions of a's QP as polled, split at the move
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

// Until every expected completion is in, with a stall limit and a cycle watchdog
bool settle(Bench& b, const char* what) {
  uint64_t start = b.world->cycle;
  uint64_t stall = uint64_t(b.opt.num("stall_limit", 30000));
  uint64_t limit = uint64_t(b.opt.num("settle_limit", 60000));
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
  b.quiesce(2000);
  return true;
}

// Sends and receives of a's QP on the new connection: writes WRITEs at indices 0 up, then at most
// one RECV at index 0, each OK with its length
void check_new_completions(const Completions& c, int writes, uint32_t write_length, int receives,
                           uint32_t send_length) {
  std::vector<Cqe> sends, recvs;
  for (const Cqe& e : c.after) (e.opcode < VDL_COP_RECV ? sends : recvs).push_back(e);
  if (sends.size() != size_t(writes) || recvs.size() != size_t(receives))
    VDL_ERROR("QP %u of a gave %zu send and %zu receive CQEs on the new connection, expected %d and %d", c.qpn,
              sends.size(), recvs.size(), writes, receives);
  for (size_t i = 0; i < sends.size(); i++) {
    const Cqe& e = sends[i];
    if (e.opcode != VDL_COP_WRITE || e.status != VDL_ST_OK || e.wqe_index != i || e.byte_len != write_length)
      VDL_ERROR("QP %u of a, new WRITE %zu: CQE opcode %u status %u index %u length %u, expected WRITE OK index %zu "
                "length %u",
                c.qpn, i, e.opcode, e.status, e.wqe_index, e.byte_len, i, write_length);
  }
  for (const Cqe& e : recvs)
    if (e.opcode != VDL_COP_RECV || e.status != VDL_ST_OK || e.wqe_index != 0 || e.byte_len != send_length)
      VDL_ERROR("QP %u of a, new receive: CQE opcode %u status %u index %u length %u, expected RECV OK index 0 "
                "length %u",
                c.qpn, e.opcode, e.status, e.wqe_index, e.byte_len, send_length);
}

uint64_t now(Bench& b, int side) {
  RtlEndpointBase* port = b.rtl(side);
  return port ? port->last_write_response_at : b.world->cycle;
}

// Doorbells while the move is BUSY

// a's QP 5 in RTR has two receive WQEs and, unless only the RQ is rung, one shorter WRITE that RTR
// never sends. b's SEND lands in receive WQE 0, and the host holds the write response of its CQE.
// Once that CQE's burst is out, MODIFY_QP to RESET is written, so the command stays BUSY for the
// hold. While it is BUSY the SQ doorbell of two new WRITEs and the RQ doorbell of one new receive
// WQE, both from index 0, are written, and then the SQ doorbell of a WRITE of the bench's QP 20.
// Each write response must come after the held CQE's response with the command done. Set up again
// without its SQ and RQ groups, QP 5 must send exactly the two new WRITEs, complete them at indices
// 0 and 1, and take b's next SEND into the new receive WQE 0. With overlap the doorbells and a write
// of CNT_QP_SEL(63) (ahead of QP 20's doorbell with register_first) are all queued at once on the
// RTL's register master, so that the next one is presented while the first waits, and QP 20 must
// send nothing before the held CQE's response.
bool test_doorbell_busy(Bench& b) {
  if (!b.bring_up() || !b.connect(20, 120)) return false;
  RtlEndpointBase* port = b.rtl(0);
  uint64_t hold = uint64_t(b.opt.num("hold", 6000));
  std::string rings = b.opt.str("rings", "both");
  if (rings != "both" && rings != "sq" && rings != "rq") VDL_ERROR("--rings is both, sq or rq, not %s", rings.c_str());
  bool ring_sq = rings != "rq", ring_rq = rings != "sq";
  bool ring_other = b.opt.num("other", 1) != 0;
  bool overlap = b.opt.num("overlap", 0) != 0;
  bool register_first = overlap && b.opt.num("register_first", 0) != 0;
  PostedWrites* lite = overlap && port ? dynamic_cast<PostedWrites*>(port) : nullptr;
  if (overlap && port && !lite) VDL_ERROR("the register master of side a cannot post writes");
  uint32_t select_value = 20;
  uint32_t old_length = uint32_t(b.opt.num("old_send", 600));
  uint32_t write_length = uint32_t(b.opt.num("new_write", 1500));
  uint32_t send_length = uint32_t(b.opt.num("new_send", 800));
  int writes = ring_sq ? 2 : 0;
  uint32_t old_write = 1200, other_length = 700;

  Lane other;
  other.qp[0] = b.qp[0];
  other.qp[1] = b.qp[1];
  Lane lane;
  if (!open_pair(b, lane, 5, 9)) return false;
  const vdl::QpConfig& qa = lane.qp[0];
  uint32_t qpn = qa.qpn, peer = lane.qp[1].qpn;
  Host& host = *b.host[0];
  b.drops_expected |= 1u << vdl::kDropQpState;

  Buffer old_recv = sink_region(b, 0, 2048, VDL_RIGHT_LOCAL_WRITE);
  Buffer new_recv = sink_region(b, 0, send_length + 1024, VDL_RIGHT_LOCAL_WRITE);
  Buffer src = source_region(b, 0, 3 * write_length + other_length + 4096);
  Buffer old_dst = sink_region(b, 1, old_write + 1024, VDL_RIGHT_REMOTE_WRITE | VDL_RIGHT_LOCAL_WRITE);
  Buffer dst = sink_region(b, 1, 2 * write_length + 1024, VDL_RIGHT_REMOTE_WRITE | VDL_RIGHT_LOCAL_WRITE);
  Buffer other_dst = sink_region(b, 1, other_length + 1024, VDL_RIGHT_REMOTE_WRITE | VDL_RIGHT_LOCAL_WRITE);
  Buffer peer_src = source_region(b, 1, old_length + send_length + 4096);

  Watch w;
  w.remote_qpn = peer;
  watch(b, w);
  Completions c;
  c.qpn = qpn;
  collect(b, c);

  // The slot of the old receive CQE, whose write response the host holds
  int cq_log = int(b.opt.num("cq_log", 10));
  uint64_t slot = host.cq_base(qa.recv_cq) + 32ull * (host.cq_ci(qa.recv_cq) & ((1u << cq_log) - 1));
  uint64_t cqe_issued_at = 0, cqe_answered_at = 0;
  if (port) port->slow_writes(slot, slot + 32, hold);
  b.board.write_hook = [&](int side, uint64_t address, uint64_t length) {
    if (side == 0 && address < slot + 32 && slot < address + length && !cqe_issued_at) cqe_issued_at = b.world->cycle;
  };
  b.board.write_response_hook = [&](int side, uint64_t address, uint64_t length, uint64_t, uint64_t cycle) {
    if (side == 0 && address < slot + 32 && slot < address + length && !cqe_answered_at) cqe_answered_at = cycle;
  };

  // Old connection: two receive WQEs and a WRITE that stays in RTR, then b's SEND into WQE 0
  host.post_recv(qpn, recv_wqe(old_recv, old_recv.va, 1024));
  host.post_recv(qpn, recv_wqe(old_recv, old_recv.va + 1024, 1024));
  expect_receive(b, qa, 0, 0, old_recv, old_recv.va, old_length);
  host.ring_rq(qpn);
  if (ring_sq) {
    host.post_send(qpn, write_wqe(old_write, src, src.va + 2ull * write_length, old_dst, old_dst.va));
    host.ring_sq(qpn);
  }
  host.stage({{VDL_MQ_ARG_QPN, qpn}, {VDL_MQ_ARG_MASK, VDL_MQ_STATE}, {VDL_MQ_ARG_STATE, VDL_QPS_RESET}});
  post_one(b, lane, 1, send_wqe(old_length, peer_src, peer_src.va));
  bool landed = b.world->run_until(
      [&] { return port ? cqe_issued_at != 0 : !c.before.empty(); }, 20000, "the receive CQE of b's old SEND");
  if (!landed) return false;

  // The move, then the doorbells while it is BUSY
  uint64_t command_at = b.world->cycle;
  b.endpoint[0]->reg_write(VDL_REG_CMD, VDL_CMD_MODIFY_QP);
  bool busy = (b.endpoint[0]->reg_read(VDL_REG_CMD_STATUS) & VDL_CMD_BUSY) != 0;
  if (port && !busy)
    VDL_ERROR("MODIFY_QP %u to RESET was done %llu cycles after its write, while the CQE burst of the QP issued "
              "before it has no write response yet",
              qpn, (unsigned long long)(b.world->cycle - command_at));
  host.forget_rings(qpn);
  for (int i = 0; i < writes; i++)
    host.post_send(qpn, write_wqe(write_length, src, src.va + uint64_t(i) * write_length, dst,
                                  dst.va + uint64_t(i) * write_length));
  if (ring_rq) host.post_recv(qpn, recv_wqe(new_recv, new_recv.va, send_length + 64));

  struct Answer {
    std::string what;
    uint64_t written_at, answered_at;
    long posted;
  };
  std::vector<Answer> answers;
  auto write = [&](const std::string& what, uint32_t address, uint32_t value) {
    uint64_t at = b.world->cycle;
    if (lite) {
      answers.push_back({what, at, 0, long(lite->post_write(address, value))});
    } else {
      b.endpoint[0]->reg_write(address, value);
      answers.push_back({what, at, now(b, 0), -1});
    }
  };
  // Producer indices as the rings stand after forget_rings, and QP 20's ring is fresh
  if (ring_sq) write("SQ doorbell of QP 5", VDL_REG_SQ_DOORBELL, VDL_DOORBELL(qpn, writes));
  if (ring_rq) write("RQ doorbell of QP 5", VDL_REG_RQ_DOORBELL, VDL_DOORBELL(qpn, 1));
  if (register_first) write("write of CNT_QP_SEL(63)", VDL_REG_CNT_QP_SEL(63), select_value);
  uint64_t other_va = src.va + 2ull * write_length + write_length;
  if (ring_other) {
    uint32_t other_qpn = other.qp[0].qpn;
    uint16_t index = host.post_send(other_qpn, write_wqe(other_length, src, other_va, other_dst, other_dst.va));
    expect_send(b, other.qp[0], 0, VDL_COP_WRITE, index);
    w.other_qpn = other.qp[1].qpn;
    w.other_from = command_at;
    write("SQ doorbell of QP 20", VDL_REG_SQ_DOORBELL, VDL_DOORBELL(other_qpn, index + 1));
  }
  if (overlap && !register_first) write("write of CNT_QP_SEL(63)", VDL_REG_CNT_QP_SEL(63), select_value);
  if (lite) {
    b.world->run_until([&] { return lite->writes_open() == 0; }, 100000, "the write responses of the posted writes");
    for (Answer& a : answers) {
      const PostedWrite& record = lite->posted(size_t(a.posted));
      if (record.presented_at) a.written_at = record.presented_at;
      a.answered_at = record.answered ? record.answered_at : 0;
      if (!record.answered) VDL_ERROR("the %s has no write response", a.what.c_str());
    }
    if (answers.size() < 2 || !answers[1].written_at || answers[1].written_at >= answers[0].answered_at)
      VDL_ERROR("the register master presented no write while the %s waited for its response",
                answers[0].what.c_str());
  }
  uint32_t status = b.endpoint[0]->reg_read(VDL_REG_CMD_STATUS);
  if (status & VDL_CMD_BUSY)
    VDL_ERROR("MODIFY_QP %u to RESET is still BUSY after the write responses of the doorbells written while it was "
              "BUSY",
              qpn);
  b.world->run_until([&] { return !(b.endpoint[0]->reg_read(VDL_REG_CMD_STATUS) & VDL_CMD_BUSY); }, 20000,
                     "completion of MODIFY_QP to RESET");
  status = b.endpoint[0]->reg_read(VDL_REG_CMD_STATUS);
  uint32_t state = b.endpoint[0]->reg_read(VDL_REG_CMD_RES(0)) & 7;
  if ((status & 15) != VDL_CST_OK || state != VDL_QPS_RESET)
    VDL_ERROR("MODIFY_QP %u to RESET returned status %u, state %u", qpn, status & 15, state);
  if (port) {
    uint64_t previous = 0;
    for (const Answer& a : answers) {
      if (!cqe_answered_at || a.answered_at < cqe_answered_at)
        VDL_ERROR("the %s, written %llu cycles after the command, was answered before the held CQE write response, "
                  "while MODIFY_QP to RESET must stay BUSY until then",
                  a.what.c_str(), (unsigned long long)(a.written_at - command_at));
      if (a.answered_at < previous)
        VDL_ERROR("the %s was answered before the doorbell written ahead of it", a.what.c_str());
      previous = a.answered_at;
    }
    if (overlap && w.other_first_at && (!cqe_answered_at || w.other_first_at < cqe_answered_at))
      VDL_ERROR("QP 20 of a sent its WRITE %llu cycles after the command, before the held CQE write response, while "
                "its doorbell must wait behind the doorbell held by MODIFY_QP to RESET",
                (unsigned long long)(w.other_first_at - command_at));
  }
  if (overlap) {
    uint32_t selected = b.endpoint[0]->reg_read(VDL_REG_CNT_QP_SEL(63));
    if (selected != select_value)
      VDL_ERROR("CNT_QP_SEL(63) reads %u after its write was answered, expected %u", selected, select_value);
  }

  // The old CQE was on its way before the move, so it must be in the CQ once the move is done
  host.poll();
  c.reset_done = true;
  w.armed = true;
  w.armed_at = b.world->cycle;
  if (c.before.size() != 1)
    VDL_ERROR("QP %u of a gave %zu CQEs up to the end of the move, expected the old RECV alone", qpn,
              c.before.size());
  for (const Cqe& e : c.before)
    if (e.opcode != VDL_COP_RECV || e.status != VDL_ST_OK || e.wqe_index != 0 || e.byte_len != old_length)
      VDL_ERROR("QP %u of a: CQE opcode %u status %u index %u length %u up to the move, expected RECV OK index 0 "
                "length %u",
                qpn, e.opcode, e.status, e.wqe_index, e.byte_len, old_length);
  if (w.before) VDL_ERROR("QP %u of a sent %s while in RTR", qpn, w.first_before.c_str());

  // New connection, on the rings as the doorbells left them
  if (!retire_peer(b, lane)) return false;
  for (int i = 0; i < writes; i++) expect_send(b, qa, 0, VDL_COP_WRITE, uint16_t(i));
  if (ring_rq) expect_receive(b, qa, 0, 0, new_recv, new_recv.va, send_length);
  if (!reconnect_keeping_rings(b, lane)) return false;
  w.psn = lane.qp[0].send_psn;
  w.count = uint32_t(writes) * responses_of(write_length, qa.mtu());
  w.low = dst.va;
  w.high = dst.va + 2ull * write_length;
  w.key = dst.key;
  if (ring_rq) post_one(b, lane, 1, send_wqe(send_length, peer_src, peer_src.va + old_length));
  bool ok = settle(b, "new connection of QP 5");

  // Completions and memory
  check_new_completions(c, writes, write_length, ring_rq ? 1 : 0, send_length);
  vdl::Bytes old_data = peer_src.read(b.endpoint[1]->memory(), peer_src.va, old_length);
  vdl::Bytes new_data = peer_src.read(b.endpoint[1]->memory(), peer_src.va + old_length, send_length);
  size_t missing = ring_rq ? differing(b, 0, new_recv, new_recv.va, new_data) : 0;
  if (missing)
    VDL_ERROR("%zu of the %u bytes of b's new SEND are not in receive WQE 0 of the new ring", missing, send_length);
  expect_region(b, 0, old_recv, {{0, old_data}});
  expect_region(b, 0, new_recv, ring_rq ? std::vector<std::pair<uint64_t, vdl::Bytes>>{{0, new_data}}
                                        : std::vector<std::pair<uint64_t, vdl::Bytes>>{});
  expect_region(b, 1, dst, {{0, src.read(b.endpoint[0]->memory(), src.va, uint64_t(writes) * write_length)}});
  expect_region(b, 1, old_dst);
  if (ring_other) expect_region(b, 1, other_dst, {{0, src.read(b.endpoint[0]->memory(), other_va, other_length)}});
  expect_qp(b, 0, qpn, VDL_QPS_RTS, -1);
  expect_qp(b, 1, peer, VDL_QPS_RTS, -1);

  if (port)
    std::printf("%s: rings %s, MODIFY_QP to RESET written %llu cycles after the held CQE burst, whose response came "
                "at +%llu cycles;",
                b.name.c_str(), rings.c_str(), (unsigned long long)(command_at - cqe_issued_at),
                (unsigned long long)(cqe_answered_at ? cqe_answered_at - command_at : 0));
  else
    std::printf("%s: rings %s, MODIFY_QP to RESET written after the old receive CQE, with no write held;",
                b.name.c_str(), rings.c_str());
  for (const Answer& a : answers) {
    std::printf(" %s %s at +%llu, answered at +%llu", a.what.c_str(), lite ? "presented" : "written",
                (unsigned long long)(a.written_at - command_at), (unsigned long long)(a.answered_at - command_at));
    if (lite) {
      const PostedWrite& record = lite->posted(size_t(a.posted));
      std::printf(" (AW taken at +%llu, W at +%llu)", (unsigned long long)(record.address_at - command_at),
                  (unsigned long long)(record.data_at - command_at));
    }
    std::printf(";");
  }
  if (overlap && ring_other && w.other_first_at)
    std::printf(" QP 20 sent its first frame at +%llu;", (unsigned long long)(w.other_first_at - command_at));
  std::printf(" %zu send and receive CQEs after the move, %d stray frames\n", c.after.size(), w.stale);
  return ok;
}

// Doorbells just before the move

// a's QP 5 in RTR posts two WRITEs and two receive WQEs and writes their RQ and SQ doorbells, the
// last of them gap cycles before the command register write of MODIFY_QP to RESET (last names which
// one). Both are cleared by the move. Set up again without its SQ and RQ groups, QP 5 posts one WRITE
// and one receive WQE at index 0 with new doorbells. The WRITE must be the only request it sends and
// complete OK at index 0, and b's SEND must land in the new receive WQE 0.
bool test_doorbell_before(Bench& b) {
  if (!b.bring_up() || !b.connect(20, 120)) return false;
  uint64_t gap = uint64_t(b.opt.num("gap", 0));
  std::string last = b.opt.str("last", "sq");
  if (last != "sq" && last != "rq") VDL_ERROR("--last is sq or rq, not %s", last.c_str());
  uint32_t write_length = uint32_t(b.opt.num("new_write", 1500));
  uint32_t send_length = uint32_t(b.opt.num("new_send", 800));
  Lane lane;
  if (!open_pair(b, lane, 5, 9)) return false;
  const vdl::QpConfig& qa = lane.qp[0];
  uint32_t qpn = qa.qpn, peer = lane.qp[1].qpn;
  Host& host = *b.host[0];
  b.drops_expected |= 1u << vdl::kDropQpState;

  Buffer old_recv = sink_region(b, 0, 2048, VDL_RIGHT_LOCAL_WRITE);
  Buffer new_recv = sink_region(b, 0, send_length + 1024, VDL_RIGHT_LOCAL_WRITE);
  Buffer src = source_region(b, 0, 3 * write_length + 4096);
  Buffer old_dst = sink_region(b, 1, 2 * write_length + 1024, VDL_RIGHT_REMOTE_WRITE | VDL_RIGHT_LOCAL_WRITE);
  Buffer dst = sink_region(b, 1, write_length + 1024, VDL_RIGHT_REMOTE_WRITE | VDL_RIGHT_LOCAL_WRITE);
  Buffer peer_src = source_region(b, 1, send_length + 4096);

  Watch w;
  w.remote_qpn = peer;
  watch(b, w);
  Completions c;
  c.qpn = qpn;
  collect(b, c);

  // Old WQEs and their doorbells, the last one gap cycles ahead of the command register write
  host.stage({{VDL_MQ_ARG_QPN, qpn}, {VDL_MQ_ARG_MASK, VDL_MQ_STATE}, {VDL_MQ_ARG_STATE, VDL_QPS_RESET}});
  for (int i = 0; i < 2; i++) {
    host.post_recv(qpn, recv_wqe(old_recv, old_recv.va + 1024ull * uint64_t(i), 1024));
    host.post_send(qpn, write_wqe(write_length, src, src.va + write_length * uint64_t(1 + i), old_dst,
                                  old_dst.va + write_length * uint64_t(i)));
  }
  if (last == "sq") {
    host.ring_rq(qpn);
    host.ring_sq(qpn);
  } else {
    host.ring_sq(qpn);
    host.ring_rq(qpn);
  }
  b.world->run(gap);
  vdl::CommandResult r = host.issue(VDL_CMD_MODIFY_QP);
  if (r.status != VDL_CST_OK || (r.results[0] & 7) != VDL_QPS_RESET) {
    VDL_ERROR("MODIFY_QP %u RTR to RESET returned status %u, state %u", qpn, r.status, r.results[0] & 7);
    return false;
  }
  host.forget_rings(qpn);
  host.poll();
  c.reset_done = true;
  w.armed = true;
  w.armed_at = b.world->cycle;
  if (!c.before.empty()) VDL_ERROR("QP %u of a gave %zu CQEs up to the end of the move", qpn, c.before.size());
  if (w.before) VDL_ERROR("QP %u of a sent %s while in RTR", qpn, w.first_before.c_str());

  // New connection and new doorbells
  if (!retire_peer(b, lane)) return false;
  if (!reconnect_keeping_rings(b, lane)) return false;
  w.psn = lane.qp[0].send_psn;
  w.count = responses_of(write_length, qa.mtu());
  w.low = dst.va;
  w.high = dst.va + write_length;
  w.key = dst.key;
  uint16_t recv_index = host.post_recv(qpn, recv_wqe(new_recv, new_recv.va, send_length + 64));
  expect_receive(b, qa, 0, recv_index, new_recv, new_recv.va, send_length);
  host.ring_rq(qpn);
  uint16_t write_index = post_one(b, lane, 0, write_wqe(write_length, src, src.va, dst, dst.va));
  if (recv_index != 0 || write_index != 0)
    VDL_ERROR("the driver posted the new receive WQE at %u and the new WRITE at %u, expected 0 for both", recv_index,
              write_index);
  post_one(b, lane, 1, send_wqe(send_length, peer_src, peer_src.va));
  bool ok = settle(b, "new connection of QP 5");

  // Completions and memory
  check_new_completions(c, 1, write_length, 1, send_length);
  vdl::Bytes send_data = peer_src.read(b.endpoint[1]->memory(), peer_src.va, send_length);
  size_t missing = differing(b, 0, new_recv, new_recv.va, send_data);
  if (missing)
    VDL_ERROR("%zu of the %u bytes of b's SEND are not in receive WQE 0 of the new ring", missing, send_length);
  expect_region(b, 0, old_recv);
  expect_region(b, 0, new_recv, {{0, send_data}});
  expect_region(b, 1, dst, {{0, src.read(b.endpoint[0]->memory(), src.va, write_length)}});
  expect_region(b, 1, old_dst);
  expect_qp(b, 0, qpn, VDL_QPS_RTS, -1);
  expect_qp(b, 1, peer, VDL_QPS_RTS, -1);
  std::printf("%s: %s doorbell %llu cycles before the command register write, %zu send and receive CQEs after the "
              "move, %zu bytes of the SEND missing, %d stray frames\n",
              b.name.c_str(), last == "sq" ? "SQ" : "RQ", (unsigned long long)gap, c.after.size(), missing, w.stale);
  return ok;
}

}  // namespace

bool run_ring_test(const std::string& test, Bench& b, bool* ok) {
  if (test == "reset_doorbell_busy")
    *ok = test_doorbell_busy(b);
  else if (test == "reset_doorbell_before")
    *ok = test_doorbell_before(b);
  else
    return false;
  return true;
}

}  // namespace tb
