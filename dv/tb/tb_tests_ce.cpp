// Top-level replays of the model counterexamples CE-8, CE-12 and CE-14
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <string>
#include <vector>

#include "tb_lanes.h"
#include "vdl_regs.h"

namespace tb {

namespace {

using vdl::psn_add;
using vdl::psn_before;
using vdl::psn_diff;

// A new connection's PSNs are half the PSN space away from the old ones, so that the peer sees
// any frame of the old connection as outside its window
constexpr uint32_t kFar = 0x800000;

// Rings and page lists of these tests, clear of the host driver's
uint64_t g_pages = 0xF00000000ull;
uint32_t g_region = 3600;

uint64_t take_pages(uint64_t bytes) {
  uint64_t base = g_pages;
  g_pages += (bytes + 4095) / 4096 * 4096;
  return base;
}

Buffer source_buffer(Bench& b, int side, uint64_t length) {
  Buffer r = b.host[side]->create_region(length, b.qp[side].pd, VDL_RIGHT_LOCAL_READ, false,
                                         b.world->rng.below(4096), false);
  for (const vdl::Segment& s : r.translate(r.va, r.length))
    b.endpoint[side]->memory().fill_random(s.phys, s.length, b.world->rng.next());
  return r;
}

Buffer sink_buffer(Bench& b, int side, uint64_t length, uint32_t rights) {
  return b.host[side]->create_region(length, b.qp[side].pd, rights, false, b.world->rng.below(4096), true);
}

// A region of 4 KB pages whose page list sits at an address of our own, so that its line read
// can be held at the host port
struct PageListed {
  Buffer region;
  uint64_t list = 0;
  uint64_t list_bytes = 0;
};

PageListed page_listed_buffer(Bench& b, int side, uint64_t length, uint32_t rights) {
  PageListed l;
  Buffer& r = l.region;
  uint64_t offset = b.world->rng.below(4096);
  r.index = g_region++;
  r.key = (uint32_t(b.world->rng.below(1u << 20)) << 12) | r.index;
  r.pd = b.qp[side].pd;
  r.rights = rights;
  r.va = 0x700000000000ull + (uint64_t(r.index) << 32) + offset;
  r.length = length;
  uint64_t pages = (offset + length + 4095) / 4096;
  for (uint64_t i = 0; i < pages; i++) r.pages.push_back(take_pages(4096));
  l.list = take_pages(8 * pages);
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
  for (const vdl::Segment& s : r.translate(r.va, length)) b.board.allow_writes(side, s.phys, s.phys + s.length);
  return l;
}

vdl::Bytes snapshot(Bench& b, int side, const Buffer& region) {
  return region.read(b.endpoint[side]->memory(), region.va, region.length);
}

size_t changed(Bench& b, int side, const Buffer& region, const vdl::Bytes& before) {
  vdl::Bytes now = snapshot(b, side, region);
  size_t count = 0;
  for (size_t k = 0; k < now.size() && k < before.size(); k++) count += now[k] != before[k];
  return count;
}

// The region must end as it is now, with data written over it at offset from its start
void expect_region(Bench& b, int side, const Buffer& region, uint64_t offset = 0, const vdl::Bytes& data = {}) {
  vdl::Bytes want = snapshot(b, side, region);
  std::copy(data.begin(), data.end(), want.begin() + long(offset));
  uint64_t at = 0;
  for (const vdl::Segment& s : region.translate(region.va, region.length)) {
    b.board.expect_bytes(side, s.phys, vdl::Bytes(want.begin() + long(at), want.begin() + long(at + s.length)));
    at += s.length;
  }
}

bool touches(const Buffer& region, uint64_t address, uint64_t bytes) {
  for (const vdl::Segment& s : region.translate(region.va, region.length))
    if (address < s.phys + s.length && s.phys < address + bytes) return true;
  return false;
}

// QP pair on new QPNs with the bench pair's settings. b's QP goes to RTS and a's to state. INIT
// takes a command of our own because the driver's setup always goes on to RTR.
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
  c.sq_base = take_pages(64ull << c.sq_log);
  c.rq_base = take_pages(32ull << c.rq_log);
  vdl::CommandResult r = b.host[0]->command(
      VDL_CMD_MODIFY_QP,
      {{VDL_MQ_ARG_QPN, c.qpn},
       {VDL_MQ_ARG_MASK, VDL_MQ_STATE | VDL_MQ_PATH | VDL_MQ_SQ | VDL_MQ_RQ | VDL_MQ_BASIC | VDL_MQ_LOSS |
                             VDL_MQ_ACK | VDL_MQ_PSN},
       {VDL_MQ_ARG_STATE, VDL_QPS_INIT},
       {VDL_MQ_ARG_DMAC_LO, uint32_t(c.dst_mac)},
       {VDL_MQ_ARG_DMAC_HI, uint32_t(c.dst_mac >> 32)},
       {VDL_MQ_ARG_DEST_IP, c.dst_ip},
       {VDL_MQ_ARG_SRC_PORT, c.src_port},
       {VDL_MQ_ARG_REMOTE_QPN, c.remote_qpn},
       {VDL_MQ_ARG_SQ_BASE_LO, uint32_t(c.sq_base)},
       {VDL_MQ_ARG_SQ_BASE_HI, uint32_t(c.sq_base >> 32)},
       {VDL_MQ_ARG_SQ_LOG, uint32_t(c.sq_log)},
       {VDL_MQ_ARG_RQ_BASE_LO, uint32_t(c.rq_base)},
       {VDL_MQ_ARG_RQ_BASE_HI, uint32_t(c.rq_base >> 32)},
       {VDL_MQ_ARG_RQ_LOG, uint32_t(c.rq_log)},
       {VDL_MQ_ARG_BASIC, VDL_MQ_BASIC_WORD(c.mtu_code, c.cls, c.send_cq, c.recv_cq, c.pool_cap)},
       {VDL_MQ_ARG_PD, c.pd},
       {VDL_MQ_ARG_LOSS, VDL_MQ_LOSS_WORD(c.loss_mode, c.dupack_threshold, c.retry_limit, c.rnr_limit, c.rnr_delay)},
       {VDL_MQ_ARG_ACK, VDL_MQ_ACK_WORD(c.ack_count, c.ack_time)},
       {VDL_MQ_ARG_SEND_PSN, c.send_psn},
       {VDL_MQ_ARG_RECV_PSN, c.recv_psn}});
  if (r.status != VDL_CST_OK || (r.results[0] & 7) != VDL_QPS_INIT) {
    VDL_ERROR("side a MODIFY_QP %u RESET to INIT returned status %u, state %u", c.qpn, r.status, r.results[0] & 7);
    return false;
  }
  b.host[0]->qps[c.qpn] = c;
  b.board.track_qp(0, c.qpn, c.remote_qpn, c.send_psn, c.mtu());
  return true;
}

uint32_t far_psn(uint32_t psn) { return (psn ^ kFar) & vdl::kPsnMask; }

// b's QP goes through ERROR to RESET once its flush is polled, then both ends are set up again
// with new rings and far PSNs. a's QP must already be in RESET.
bool set_up_again(Bench& b, Lane& lane) {
  uint32_t peer = lane.qp[1].qpn;
  b.board.allow_error(1, peer);
  if ((query_word(b, 1, peer) & 7) != VDL_QPS_ERROR && b.host[1]->modify_state(peer, VDL_QPS_ERROR) != VDL_CST_OK)
    return false;
  if (!wait_drained(b, 1, peer)) return false;
  bool polled = b.world->run_until(
      [&] { return !b.board.outstanding(1, peer, false) && !b.board.outstanding(1, peer, true); }, 20000,
      "the peer's flush completions");
  if (!polled || b.host[1]->modify_state(peer, VDL_QPS_RESET) != VDL_CST_OK) return false;
  b.board.reopen(1, peer);
  b.board.reopen(0, lane.qp[0].qpn);

  for (int s = 0; s < 2; s++) {
    lane.qp[s].send_psn = far_psn(lane.qp[s].send_psn);
    lane.qp[s].sq_base = lane.qp[s].rq_base = 0;
  }
  lane.qp[0].recv_psn = lane.qp[1].send_psn;
  lane.qp[1].recv_psn = lane.qp[0].send_psn;
  if (b.host[1]->setup_qp(lane.qp[1]) != VDL_CST_OK) return false;
  return b.host[0]->setup_qp(lane.qp[0]) == VDL_CST_OK;
}

// Every frame a's QP sends once MODIFY_QP to RESET has returned must pass the test's check. A
// frame counts when its last beat leaves, because the stream can start a frame and then wait for
// its payload.
struct AfterReset {
  uint32_t peer = 0;
  bool armed = false;
  uint64_t armed_at = 0;
  std::function<bool(const vdl::Packet&)> fits;
  std::vector<vdl::Packet> sent;
  int stale = 0;

  void attach(Bench& b) {
    b.board.tx_hook = [this](int side, const vdl::Packet& k, uint64_t cycle) {
      if (side != 0 || k.qpn != peer || !armed) return;
      sent.push_back(k);
      if (fits && fits(k)) return;
      if (stale++ < 5)
        VDL_ERROR("a sent %s %llu cycles after MODIFY_QP to RESET returned, which is no frame of the new "
                  "connection",
                  k.describe().c_str(), (unsigned long long)(cycle - armed_at));
    };
  }
  void arm(Bench& b) {
    armed = true;
    armed_at = b.world->cycle;
  }
};

// Until every expected completion is in, with a stall limit for a hang
bool settle(Bench& b, const char* what) {
  uint64_t stall = uint64_t(b.opt.num("stall_limit", 100000));
  b.board.last_progress = b.world->cycle;
  while (b.board.outstanding_total()) {
    if (b.world->stopped) return false;
    b.world->run(64);
    if (b.world->cycle - b.board.last_progress > stall) {
      VDL_ERROR("hang: %s, no new data, ACK or completion for %llu cycles (%zu WQEs outstanding)", what,
                (unsigned long long)stall, b.board.outstanding_total());
      return false;
    }
  }
  return true;
}

SendWqe send_wqe(uint8_t opcode, uint32_t length, const Buffer& local, uint64_t laddr, const Buffer* remote = nullptr,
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

// Receive WQE on one side, expected to complete with length bytes unless expect is false
uint16_t post_receive(Bench& b, const Lane& lane, int side, const Buffer& buffer, uint32_t capacity, uint32_t length,
                      bool expect) {
  uint32_t qpn = lane.qp[side].qpn;
  RecvWqe r;
  r.addr = buffer.va;
  r.length = capacity;
  r.lkey = buffer.key;
  uint16_t index = b.host[side]->post_recv(qpn, r);
  b.board.receive_ranges(side, qpn, index, buffer.translate(buffer.va, length));
  if (expect) {
    ExpectedCqe e;
    e.opcode = VDL_COP_RECV;
    e.wqe_index = index;
    e.cq = lane.qp[side].recv_cq;
    e.check_length = true;
    e.byte_len = length;
    b.board.expect(side, qpn, true, e);
  }
  b.host[side]->ring_rq(qpn);
  return index;
}

// A read issued at issued_at and held for hold cycles returns no earlier than this
uint64_t held_until(Bench& b, uint64_t issued_at, uint64_t hold) {
  return issued_at + hold + uint64_t(b.opt.num("a_lat_min", b.opt.num("lat_min", 20)));
}

// CE-8: MSN of a SEND that arrived ahead

// a posts a READ of 2 KB (PSNs p and p+1) and a 64-byte SEND (p+2), and the link holds the READ
// request until the SEND has reached b. Then a WRITE (p+3), and once it has completed a SEND (p+4)
// and a WRITE (p+5). Every ACK or NAK of b must count the SENDs whose last PSN lies below the PSN
// it carries, which is 0 while the READ request is held, 1 from its arrival to p+4 and 2 at p+6.
bool test_msn_read_ahead(Bench& b) {
  if (!b.bring_up() || !b.connect(5, 9)) return false;
  uint32_t qpn_a = b.qp[0].qpn;
  uint32_t mtu = b.qp[0].mtu();
  uint32_t p = b.qp[0].send_psn;
  Link& forward = *b.world->link[0];
  uint64_t limit = uint64_t(b.opt.num("step_limit", 40000));

  Flow f = make_flow(b, 0, 5, b.world->rng.fork(7));
  const uint8_t shape[] = {VDL_WOP_READ, VDL_WOP_SEND, VDL_WOP_WRITE, VDL_WOP_SEND, VDL_WOP_WRITE};
  for (size_t i = 0; i < 5; i++)
    if (f.messages[i].opcode != shape[i] || (i > 0 && f.messages[i].length > mtu)) {
      VDL_ERROR("CE-8 takes --ops=read,send,write,send,write with single-packet messages after the READ");
      return false;
    }

  // Last PSN of every message and the MSN an ACK of cumulative PSN e must carry
  std::vector<uint32_t> last;
  uint32_t cursor = p;
  for (const Message& m : f.messages) {
    cursor = psn_add(cursor, responses_of(m.length, mtu));
    last.push_back(psn_add(cursor, -1));
  }
  uint32_t end = cursor;
  uint32_t send_psn = last[1];
  auto msn_for = [&](uint32_t e) {
    uint32_t count = 0;
    for (size_t i = 0; i < f.messages.size(); i++)
      count += f.messages[i].opcode == VDL_WOP_SEND && psn_before(last[i], e);
    return count;
  };

  // Link and taps
  bool held = false, read_at_b = false;
  int sends_at_b = 0;
  uint64_t read_arrived = 0;
  forward.rule = [&](const vdl::Packet& k) {
    if (k.opcode == vdl::kReadRequest && !(k.flags & vdl::kFlagRetx) && !held) {
      held = true;
      return Link::Verdict::kPark;
    }
    return Link::Verdict::kPass;
  };
  b.board.rx_hook = [&](int side, const vdl::Packet& k, uint64_t cycle) {
    if (side != 1) return;
    if (vdl::is_send(k.opcode) && k.psn == send_psn) sends_at_b++;
    if (k.opcode == vdl::kReadRequest && k.psn == p && !read_at_b) {
      read_at_b = true;
      read_arrived = cycle;
    }
  };
  struct Answer {
    uint8_t opcode, syndrome;
    uint32_t psn, msn;
    uint64_t cycle;
    bool send_sacked;
  };
  std::vector<Answer> answers;
  b.board.tx_hook = [&](int side, const vdl::Packet& k, uint64_t cycle) {
    if (side != 1 || k.qpn != qpn_a || !vdl::is_ack_or_nak(k.opcode)) return;
    uint32_t bit = psn_diff(send_psn, k.psn) - 1;
    answers.push_back({k.opcode, k.syndrome, k.psn, k.msn, cycle, bit < 128 && k.sack_bit(int(bit))});
  };

  // READ and SEND, the READ request held until b has the SEND and has answered it
  post_some(b, f, 2);
  bool ok = b.world->run_until([&] { return sends_at_b > 0; }, limit, "the SEND at b");
  ok = ok && b.world->run_until(
                 [&] {
                   for (const Answer& a : answers)
                     if (a.psn == p) return true;
                   return false;
                 },
                 limit, "b's answer to the SEND that arrived ahead");
  forward.unpark(b.world->cycle);
  ok = ok && settle(b, "READ and SEND");

  // WRITE alone, then SEND and WRITE
  if (ok) {
    post_some(b, f, 1);
    ok = settle(b, "WRITE at p+3");
  }
  if (ok) {
    post_some(b, f, 2);
    ok = settle(b, "SEND and WRITE at p+4 and p+5");
  }
  if (ok) b.quiesce(2000);
  if (!held) VDL_ERROR("CE-8: a's READ request never reached the link");

  // Every answer of b against the count below its PSN
  bool ahead_answer = false, after_read = false, at_end = false;
  for (const Answer& a : answers) {
    const char* kind = a.opcode == vdl::kAck ? "ACK" : "NAK";
    if (a.opcode == vdl::kNak && a.syndrome != vdl::kSynSequence) {
      VDL_ERROR("CE-8: b sent a NAK with syndrome %u for PSN p+%u", a.syndrome, psn_diff(a.psn, p));
      continue;
    }
    if (psn_diff(a.psn, p) > psn_diff(end, p)) {
      VDL_ERROR("CE-8: b sent an %s of PSN 0x%06x, outside p to p+%u", kind, a.psn, psn_diff(end, p));
      continue;
    }
    uint32_t want = msn_for(a.psn);
    if (a.msn != want)
      VDL_ERROR("CE-8: b's %s of PSN p+%u at cycle %llu carries MSN %u, expected %u", kind, psn_diff(a.psn, p),
                (unsigned long long)a.cycle, a.msn, want);
    if (a.psn == p && a.msn == 0) ahead_answer = true;
    if (a.opcode == vdl::kAck && a.psn == psn_add(last[2], 1) && a.msn == 1) after_read = true;
    if (a.opcode == vdl::kAck && a.psn == end && a.msn == 2) at_end = true;
  }
  if (!ahead_answer) VDL_ERROR("CE-8: b gave no ACK or NAK of PSN p with MSN 0 while the READ request was held");
  if (!after_read) VDL_ERROR("CE-8: b gave no ACK of PSN p+%u with MSN 1", psn_diff(last[2], p) + 1);
  if (!at_end) VDL_ERROR("CE-8: b gave no ACK of PSN p+%u with MSN 2", psn_diff(end, p));
  if (ok && !read_at_b) VDL_ERROR("CE-8: the READ request for PSN p never reached b");

  expect_memory(b, f, [](size_t) { return true; });
  if (ok) {
    check_state(b, 0, VDL_QPS_RTS);
    check_state(b, 1, VDL_QPS_RTS);
  }
  int sacked = 0;
  for (const Answer& a : answers) sacked += a.psn == p && a.send_sacked;
  std::printf("%s: %zu answers of b, %d of PSN p with the SEND SACKed, READ request at b on cycle %llu\n",
              b.name.c_str(), answers.size(), sacked, (unsigned long long)read_arrived);
  b.board.tx_hook = nullptr;
  b.board.rx_hook = nullptr;
  forward.rule = nullptr;
  return ok;
}

// CE-12: send WQE fetch held across RESET

// a's QP in INIT or RTR posts a 2,000-byte WRITE whose SQ ring read is held, and goes to RESET.
// It is set up again with a new SQ ring and PSNs, and posts a 1,000-byte WRITE and a 500-byte
// SEND while the old read is still held (early) or once it is back (late). Those two must be the
// only requests a sends and complete OK. After the old read is back, a third WRITE must follow
// them as if nothing had been held.
bool test_fetch_new_ring(Bench& b) {
  if (!b.bring_up() || !b.connect(20, 120)) return false;
  RtlEndpointBase* port = b.rtl(0);
  uint64_t hold = uint64_t(b.opt.num("hold", 20000));
  uint64_t reset_after = uint64_t(b.opt.num("reset_after", 1000));
  uint32_t old_length = uint32_t(b.opt.num("length", 2000));
  uint32_t write_length = uint32_t(b.opt.num("new_write", 1000));
  uint32_t send_length = uint32_t(b.opt.num("new_send", 500));
  std::string from = b.opt.str("from", "init");
  bool early = b.opt.str("post", "early") == "early";
  if (from != "init" && from != "rtr") {
    VDL_ERROR("--from is init or rtr, not %s", from.c_str());
    return false;
  }
  if (!early && b.opt.str("post", "") != "late") {
    VDL_ERROR("--post is early or late, not %s", b.opt.str("post", "").c_str());
    return false;
  }
  Lane lane;
  if (!open_pair(b, lane, 5, 9, from == "rtr" ? VDL_QPS_RTR : VDL_QPS_INIT)) return false;
  uint32_t qpn = lane.qp[0].qpn, peer = lane.qp[1].qpn;
  uint32_t mtu = lane.qp[0].mtu();
  b.drops_expected |= 1u << vdl::kDropQpState;

  Buffer src = source_buffer(b, 0, old_length + write_length + send_length + 4096);
  Buffer old_dst = sink_buffer(b, 1, old_length + 4096, VDL_RIGHT_REMOTE_WRITE | VDL_RIGHT_LOCAL_WRITE);
  Buffer dst = sink_buffer(b, 1, 2 * write_length + 4096, VDL_RIGHT_REMOTE_WRITE | VDL_RIGHT_LOCAL_WRITE);
  Buffer recv = sink_buffer(b, 1, send_length + 4096, VDL_RIGHT_LOCAL_WRITE);
  uint64_t ring = lane.qp[0].sq_base, ring_bytes = 64ull << lane.qp[0].sq_log;
  if (port) port->slow_reads(ring, ring + ring_bytes, hold);

  // Frames of the new connection: WRITE, SEND and the later WRITE at their PSNs and addresses
  uint32_t psn = far_psn(lane.qp[0].send_psn);
  uint32_t write_packets = responses_of(write_length, mtu), send_packets = responses_of(send_length, mtu);
  uint32_t later_psn = psn_add(psn, write_packets + send_packets);
  AfterReset watch;
  watch.peer = peer;
  watch.fits = [&](const vdl::Packet& k) {
    uint32_t at = psn_diff(k.psn, psn);
    uint64_t address = k.raddr + k.offset;
    bool in_write = vdl::is_write(k.opcode) && k.rkey == dst.key && address >= dst.va &&
                    address + k.payload.size() <= dst.va + 2 * write_length;
    if (at < write_packets) return in_write && k.raddr == dst.va;
    if (at < write_packets + send_packets) return vdl::is_send(k.opcode);
    if (at < 2 * write_packets + send_packets) return in_write && k.raddr == dst.va + write_length;
    return false;
  };
  watch.attach(b);
  int old_cqes = 0, new_cqes = 0;
  bool reset_done = false;
  std::vector<Cqe> completions;
  b.board.cqe_hook = [&](int side, int, const Cqe& e) {
    if (side != 0 || e.qpn != qpn) return;
    (reset_done ? new_cqes : old_cqes)++;
    if (reset_done) completions.push_back(e);
  };

  // Old WRITE, then RESET while its fetch is held
  uint64_t posted_at = b.world->cycle;
  post_one(b, lane, 0, send_wqe(VDL_WOP_WRITE, old_length, src, src.va, &old_dst, old_dst.va));
  b.world->run(reset_after);
  if (b.host[0]->modify_state(qpn, VDL_QPS_RESET) != VDL_CST_OK) return false;
  watch.arm(b);
  b.host[0]->poll();
  reset_done = true;
  if (old_cqes) VDL_ERROR("QP %u of a gave %d send CQEs before the reset", qpn, old_cqes);
  uint64_t back = port ? held_until(b, posted_at, hold) : 0;

  // New ring, posted while the old fetch is held or after it is back
  if (!set_up_again(b, lane)) return false;
  if (!early && b.world->cycle < back + 2000) b.world->run(back + 2000 - b.world->cycle);
  if (lane.qp[0].send_psn != psn) VDL_ERROR("new send PSN %06x, expected %06x", lane.qp[0].send_psn, psn);
  RecvWqe r;
  r.addr = recv.va;
  r.length = send_length + 64;
  r.lkey = recv.key;
  uint16_t recv_index = b.host[1]->post_recv(peer, r);
  b.board.receive_ranges(1, peer, recv_index, recv.translate(recv.va, send_length));
  ExpectedCqe e;
  e.opcode = VDL_COP_RECV;
  e.wqe_index = recv_index;
  e.cq = lane.qp[1].recv_cq;
  e.check_length = true;
  e.byte_len = send_length;
  b.board.expect(1, peer, true, e);
  b.host[1]->ring_rq(peer);
  uint64_t new_posted_at = b.world->cycle;
  if (port && early && new_posted_at >= back)
    VDL_ERROR("the new WQEs were posted at cycle %llu, after the held fetch could return (%llu), so this is not "
              "the early case",
              (unsigned long long)new_posted_at, (unsigned long long)back);
  uint64_t write_va = src.va + old_length, send_va = write_va + write_length;
  post_one(b, lane, 0, send_wqe(VDL_WOP_WRITE, write_length, src, write_va, &dst, dst.va));
  post_one(b, lane, 0, send_wqe(VDL_WOP_SEND, send_length, src, send_va));
  bool ok = settle(b, "new WRITE and SEND");
  uint64_t done_at = b.world->cycle;

  // Past the held fetch's return, then one more WRITE on the new ring
  if (ok && b.world->cycle < back + 2000) b.world->run(back + 2000 - b.world->cycle);
  size_t frames_before_later = watch.sent.size();
  uint64_t later_va = send_va + send_length;
  if (ok) {
    post_one(b, lane, 0, send_wqe(VDL_WOP_WRITE, write_length, src, later_va, &dst, dst.va + write_length));
    ok = settle(b, "WRITE after the held fetch returned");
  }
  if (ok) b.quiesce(4000);

  // Completions, frames and memory
  const uint8_t opcodes[] = {VDL_COP_WRITE, VDL_COP_SEND, VDL_COP_WRITE};
  const uint32_t lengths[] = {write_length, send_length, write_length};
  if (completions.size() != 3)
    VDL_ERROR("QP %u of a gave %zu send CQEs after the reset, expected 3", qpn, completions.size());
  for (size_t i = 0; i < completions.size() && i < 3; i++) {
    const Cqe& c = completions[i];
    if (c.status != VDL_ST_OK || c.wqe_index != i || c.opcode != opcodes[i] || c.byte_len != lengths[i])
      VDL_ERROR("QP %u of a, new WQE %zu: CQE opcode %u status %u index %u length %u, expected opcode %u OK length %u",
                qpn, i, c.opcode, c.status, c.wqe_index, c.byte_len, opcodes[i], lengths[i]);
  }
  int firsts = 0;
  for (size_t i = 0; i < frames_before_later; i++) firsts += !(watch.sent[i].flags & vdl::kFlagRetx);
  if (firsts != int(write_packets + send_packets))
    VDL_ERROR("a sent %d first transmissions on the new connection before the third WRITE, expected %u", firsts,
              write_packets + send_packets);
  for (size_t i = frames_before_later; i < watch.sent.size(); i++)
    if (psn_diff(watch.sent[i].psn, later_psn) >= write_packets)
      VDL_ERROR("a sent %s after the held fetch returned, expected only the third WRITE at PSN %06x",
                watch.sent[i].describe().c_str(), later_psn);
  vdl::Bytes data = src.read(b.endpoint[0]->memory(), src.va, old_length + write_length + send_length + write_length);
  auto part = [&](uint64_t from_byte, uint32_t length) {
    return vdl::Bytes(data.begin() + long(from_byte), data.begin() + long(from_byte + length));
  };
  vdl::Bytes both = part(old_length, write_length);
  vdl::Bytes later = part(old_length + write_length + send_length, write_length);
  both.insert(both.end(), later.begin(), later.end());
  expect_region(b, 1, dst, 0, both);
  expect_region(b, 1, recv, 0, part(old_length + write_length, send_length));
  expect_region(b, 1, old_dst);
  expect_qp(b, 0, qpn, VDL_QPS_RTS, -1);
  std::printf("%s: RESET from %s, new WQEs posted %lld cycles after the held fetch could return and completed "
              "%llu cycles after posting, %d stray frames\n",
              b.name.c_str(), from.c_str(), port ? (long long)new_posted_at - (long long)back : 0LL,
              (unsigned long long)(done_at - new_posted_at), watch.stale);
  b.board.cqe_hook = nullptr;
  b.board.tx_hook = nullptr;
  return ok;
}

// CE-14: SEND waiting for a receive WQE or a page-list line at RESET

// a's QP in RTR has one receive WQE (buffer A), and the host holds the read of its RQ ring line
// (ring) or the page-list line read of A's region (page_list) while b sends a 1,500-byte SEND.
// a's QP goes from RTR to RESET and gets a new RQ ring with one receive WQE (B), and b sends
// nothing until 20,000 cycles after the held read is back. Until b's new 500-byte SEND arrives,
// neither buffer may be written and no receive CQE may appear. Then B holds the SEND and its CQE
// is the only one.
bool test_send_waiting_at_reset(Bench& b) {
  if (!b.bring_up() || !b.connect(20, 120)) return false;
  RtlEndpointBase* port = b.rtl(0);
  uint64_t hold = uint64_t(b.opt.num("hold", 8000));
  uint64_t reset_after = uint64_t(b.opt.num("reset_after", 1000));
  uint64_t quiet = uint64_t(b.opt.num("quiet", 20000));
  uint32_t old_length = uint32_t(b.opt.num("length", 1500));
  uint32_t new_length = uint32_t(b.opt.num("new_send", 500));
  std::string where = b.opt.str("where", "ring");
  if (where != "ring" && where != "page_list") {
    VDL_ERROR("--where is ring or page_list, not %s", where.c_str());
    return false;
  }
  Lane lane;
  if (!open_pair(b, lane, 5, 9, VDL_QPS_RTR)) return false;
  uint32_t qpn = lane.qp[0].qpn, peer = lane.qp[1].qpn;
  b.drops_expected |= 1u << vdl::kDropQpState;

  // Buffer A, and the held read
  Buffer old_buffer;
  PageListed listed;
  uint32_t rights = VDL_RIGHT_LOCAL_WRITE;
  if (where == "page_list") {
    listed = page_listed_buffer(b, 0, old_length + 64, rights);
    old_buffer = listed.region;
  } else {
    old_buffer = sink_buffer(b, 0, old_length + 64, rights);
  }
  Buffer new_buffer = sink_buffer(b, 0, 2048, rights);
  Buffer peer_src = source_buffer(b, 1, old_length + new_length + 4096);
  uint64_t ring = lane.qp[0].rq_base, ring_bytes = 32ull << lane.qp[0].rq_log;
  if (port) {
    if (where == "ring")
      port->slow_reads(ring, ring + ring_bytes, hold);
    else
      port->slow_reads(listed.list, listed.list + listed.list_bytes, hold);
  }
  vdl::Bytes old_background = snapshot(b, 0, old_buffer);
  vdl::Bytes new_background = snapshot(b, 0, new_buffer);

  // Taps: frames after the reset, writes into either buffer, SENDs and receive CQEs at a
  uint32_t new_epsn = far_psn(lane.qp[1].send_psn);
  AfterReset watch;
  watch.peer = peer;
  watch.fits = [&](const vdl::Packet& k) {
    return vdl::is_ack_or_nak(k.opcode) && psn_diff(k.psn, new_epsn) <= responses_of(new_length, lane.qp[1].mtu());
  };
  watch.attach(b);
  int old_packets = 0;
  uint64_t old_arrived = 0, new_arrived = 0, held_issued = 0;
  bool new_sent = false;
  b.board.rx_hook = [&](int side, const vdl::Packet& k, uint64_t cycle) {
    if (side != 0 || k.qpn != qpn || !vdl::is_send(k.opcode)) return;
    if (!new_sent) {
      old_packets++;
      old_arrived = cycle;
    } else if (!new_arrived) {
      new_arrived = cycle;
    }
  };
  int early_writes = 0;
  b.board.write_hook = [&](int side, uint64_t address, uint64_t bytes) {
    if (side != 0) return;
    bool in_old = touches(old_buffer, address, bytes), in_new = touches(new_buffer, address, bytes);
    if (in_old && (port || watch.armed) && early_writes++ < 3)
      VDL_ERROR("a wrote %llu bytes at %#llx into buffer A on cycle %llu", (unsigned long long)bytes,
                (unsigned long long)address, (unsigned long long)b.world->cycle);
    if (in_new && !new_arrived && early_writes++ < 3)
      VDL_ERROR("a wrote %llu bytes at %#llx into buffer B on cycle %llu, before the new SEND arrived",
                (unsigned long long)bytes, (unsigned long long)address, (unsigned long long)b.world->cycle);
  };
  std::vector<Cqe> before, after;
  bool reset_done = false;
  b.board.cqe_hook = [&](int side, int, const Cqe& e) {
    if (side != 0 || e.qpn != qpn) return;
    if (!reset_done) {
      before.push_back(e);
      return;
    }
    after.push_back(e);
    if (!new_arrived)
      VDL_ERROR("QP %u of a: receive CQE status %u index %u length %u before the new SEND arrived", qpn, e.status,
                e.wqe_index, e.byte_len);
  };

  // Old SEND into A, waiting for the held read
  held_issued = b.world->cycle;
  post_receive(b, lane, 0, old_buffer, old_length + 64, old_length, true);
  post_one(b, lane, 1, send_wqe(VDL_WOP_SEND, old_length, peer_src, peer_src.va));
  int packets = int(responses_of(old_length, lane.qp[1].mtu()));
  if (!b.world->run_until([&] { return old_packets >= packets; }, 20000, "the old SEND at a")) return false;
  b.world->run(reset_after);

  // RTR to RESET
  if (b.host[0]->modify_state(qpn, VDL_QPS_RESET) != VDL_CST_OK) return false;
  watch.arm(b);
  b.host[0]->poll();
  reset_done = true;
  if (port && !before.empty()) VDL_ERROR("QP %u of a gave %zu receive CQEs before the reset", qpn, before.size());
  vdl::Bytes old_at_reset = snapshot(b, 0, old_buffer);
  if (port && changed(b, 0, old_buffer, old_background))
    VDL_ERROR("buffer A was written while its %s read was held", where.c_str());

  // New ring with B, then nothing from b until well after the held read is back
  if (!set_up_again(b, lane)) return false;
  if (lane.qp[0].recv_psn != new_epsn) VDL_ERROR("new expected PSN %06x, expected %06x", lane.qp[0].recv_psn, new_epsn);
  post_receive(b, lane, 0, new_buffer, 2048, new_length, true);
  // The held read is issued between the post and the SEND's arrival, so it is back by the SEND's
  // arrival plus the hold and the longest host latency
  uint64_t read_max = uint64_t(b.opt.num("a_lat_max", b.opt.num("lat_max", 200)));
  uint64_t earliest = port ? held_until(b, held_issued, hold) : b.world->cycle;
  uint64_t back = port ? old_arrived + hold + read_max : b.world->cycle;
  uint64_t send_at = std::max(back, b.world->cycle) + quiet;
  b.world->run(send_at - b.world->cycle);
  size_t old_stray = changed(b, 0, old_buffer, old_at_reset);
  size_t new_stray = changed(b, 0, new_buffer, new_background);
  if (old_stray) VDL_ERROR("%zu bytes of buffer A changed after the reset", old_stray);
  if (new_stray) VDL_ERROR("%zu bytes of buffer B were written before b sent anything new", new_stray);
  if (!after.empty()) VDL_ERROR("QP %u of a gave %zu receive CQEs before the new SEND", qpn, after.size());

  // New SEND into B
  new_sent = true;
  uint64_t new_va = peer_src.va + old_length;
  post_one(b, lane, 1, send_wqe(VDL_WOP_SEND, new_length, peer_src, new_va));
  bool ok = settle(b, "SEND on the new connection");
  if (ok) b.quiesce(4000);

  // Buffers and completions
  vdl::Bytes new_data = peer_src.read(b.endpoint[1]->memory(), new_va, new_length);
  vdl::Bytes seen = new_buffer.read(b.endpoint[0]->memory(), new_buffer.va, new_length);
  size_t missing = 0;
  for (size_t k = 0; k < new_length; k++) missing += seen[k] != new_data[k];
  if (missing) VDL_ERROR("%zu of the %u bytes of the new SEND are not in buffer B", missing, new_length);
  if (after.size() != 1)
    VDL_ERROR("QP %u of a gave %zu receive CQEs after the reset, expected 1", qpn, after.size());
  for (const Cqe& e : after)
    if (e.opcode != VDL_COP_RECV || e.status != VDL_ST_OK || e.wqe_index != 0 || e.byte_len != new_length)
      VDL_ERROR("QP %u of a: receive CQE opcode %u status %u index %u length %u, expected RECV OK index 0 length %u",
                qpn, e.opcode, e.status, e.wqe_index, e.byte_len, new_length);
  {
    vdl::Bytes want = new_background;
    std::copy(new_data.begin(), new_data.end(), want.begin());
    uint64_t at = 0;
    for (const vdl::Segment& s : new_buffer.translate(new_buffer.va, new_buffer.length)) {
      b.board.expect_bytes(0, s.phys, vdl::Bytes(want.begin() + long(at), want.begin() + long(at + s.length)));
      at += s.length;
    }
  }
  if (port) {
    uint64_t at = 0;
    for (const vdl::Segment& s : old_buffer.translate(old_buffer.va, old_buffer.length)) {
      b.board.expect_bytes(0, s.phys,
                           vdl::Bytes(old_background.begin() + long(at), old_background.begin() + long(at + s.length)));
      at += s.length;
    }
  } else {
    expect_region(b, 0, old_buffer);
  }
  expect_qp(b, 0, qpn, VDL_QPS_RTS, -1);
  std::printf("%s: %s read held, RESET %llu cycles after the old SEND arrived, new SEND %llu cycles after the held "
              "read could return, %zu receive CQEs after the reset, %d frames of the old connection\n",
              b.name.c_str(), where.c_str(), (unsigned long long)reset_after,
              (unsigned long long)(new_arrived > earliest ? new_arrived - earliest : 0), after.size(), watch.stale);
  b.board.cqe_hook = nullptr;
  b.board.rx_hook = nullptr;
  b.board.tx_hook = nullptr;
  b.board.write_hook = nullptr;
  return ok;
}

}  // namespace

bool run_ce_test(const std::string& test, Bench& b, bool* ok) {
  if (test == "msn_read_ahead")
    *ok = test_msn_read_ahead(b);
  else if (test == "fetch_new_ring")
    *ok = test_fetch_new_ring(b);
  else if (test == "send_waiting_at_reset")
    *ok = test_send_waiting_at_reset(b);
  else
    return false;
  return true;
}

}  // namespace tb
