// Top-level tests of drained while two QPs receive SENDs that wait on host reads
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

// New PSNs half the PSN space away from the old ones, so that no old frame can pass for a new one
constexpr uint32_t kFar = 0x800000;

// Pages and page lists of these tests, clear of the host driver's and the other tests'
uint64_t g_pages = 0xB00000000ull;
uint32_t g_region = 3400;

uint64_t fresh_page() {
  uint64_t base = g_pages;
  g_pages += 4096;
  return base;
}

// A 4 KB page-list region whose list address we know, so that its line reads can be held
struct Listed {
  Buffer region;
  uint64_t list = 0;
  uint64_t list_bytes = 0;
};

Listed listed_region(Bench& b, int side, uint64_t length, uint32_t rights) {
  Listed l;
  Buffer& r = l.region;
  uint64_t offset = b.world->rng.below(4096);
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
  for (const vdl::Segment& s : r.translate(r.va, length)) b.board.allow_writes(side, s.phys, s.phys + s.length);
  return l;
}

Buffer source_region(Bench& b, int side, uint64_t length) {
  Buffer r = b.host[side]->create_region(length, b.qp[side].pd, VDL_RIGHT_LOCAL_READ, false,
                                         b.world->rng.below(4096), false);
  for (const vdl::Segment& s : r.translate(r.va, r.length))
    b.endpoint[side]->memory().fill_random(s.phys, s.length, b.world->rng.next());
  return r;
}

Buffer sink_region(Bench& b, int side, uint64_t length) {
  return b.host[side]->create_region(length, b.qp[side].pd, VDL_RIGHT_LOCAL_WRITE, false, b.world->rng.below(4096),
                                     true);
}

vdl::Bytes snapshot(Bench& b, int side, const Buffer& region) {
  return region.read(b.endpoint[side]->memory(), region.va, region.length);
}

// The region must end as before holds it, with data written over it from its start
void expect_region(Bench& b, int side, const Buffer& region, const vdl::Bytes& before, const vdl::Bytes& data = {}) {
  vdl::Bytes want = before;
  std::copy(data.begin(), data.end(), want.begin());
  uint64_t at = 0;
  for (const vdl::Segment& s : region.translate(region.va, region.length)) {
    b.board.expect_bytes(side, s.phys, vdl::Bytes(want.begin() + long(at), want.begin() + long(at + s.length)));
    at += s.length;
  }
}

size_t differing(const vdl::Bytes& seen, const vdl::Bytes& want) {
  size_t count = 0;
  for (size_t k = 0; k < seen.size() && k < want.size(); k++) count += seen[k] != want[k];
  return count;
}

bool touches(const Buffer& region, uint64_t address, uint64_t bytes) {
  for (const vdl::Segment& s : region.translate(region.va, region.length))
    if (address < s.phys + s.length && s.phys < address + bytes) return true;
  return false;
}

// A QP pair on new QPNs with the bench pair's settings, both in RTS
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
  for (int s = 1; s >= 0; s--)
    if (b.host[s]->setup_qp(lane.qp[s]) != VDL_CST_OK) return false;
  return true;
}

SendWqe send_wqe(uint32_t length, const Buffer& src, uint64_t laddr) {
  SendWqe w;
  w.opcode = VDL_WOP_SEND;
  w.length = length;
  w.laddr = laddr;
  w.lkey = src.key;
  return w;
}

uint16_t post_receive(Bench& b, const Lane& lane, const Buffer& buffer, uint32_t capacity, uint32_t length) {
  uint32_t qpn = lane.qp[0].qpn;
  RecvWqe r;
  r.addr = buffer.va;
  r.length = capacity;
  r.lkey = buffer.key;
  uint16_t index = b.host[0]->post_recv(qpn, r);
  b.board.receive_ranges(0, qpn, index, buffer.translate(buffer.va, length));
  ExpectedCqe e;
  e.opcode = VDL_COP_RECV;
  e.wqe_index = index;
  e.cq = lane.qp[0].recv_cq;
  e.check_length = true;
  e.byte_len = length;
  b.board.expect(0, qpn, true, e);
  b.host[0]->ring_rq(qpn);
  return index;
}

// The peer's QP through ERROR to RESET once its flush has been polled
bool retire_peer(Bench& b, uint32_t qpn) {
  uint32_t state = query_word(b, 1, qpn) & 7;
  if (state != VDL_QPS_RESET) {
    b.board.allow_error(1, qpn);
    if (state != VDL_QPS_ERROR) b.host[1]->modify_state(qpn, VDL_QPS_ERROR);
    if (!wait_drained(b, 1, qpn)) return false;
    bool polled = b.world->run_until(
        [&] { return !b.board.outstanding(1, qpn, false) && !b.board.outstanding(1, qpn, true); }, 20000,
        "the peer's flush completions");
    if (!polled) return false;
    if (b.host[1]->modify_state(qpn, VDL_QPS_RESET) != VDL_CST_OK) return false;
  }
  b.board.reopen(1, qpn);
  return true;
}

// Both ends set up again with new rings and PSNs. a's QP must be in RESET.
bool reconnect(Bench& b, Lane& lane) {
  if (!retire_peer(b, lane.qp[1].qpn)) return false;
  b.board.reopen(0, lane.qp[0].qpn);
  for (int s = 0; s < 2; s++) {
    lane.qp[s].send_psn = (lane.qp[s].send_psn ^ kFar) & vdl::kPsnMask;
    lane.qp[s].sq_base = lane.qp[s].rq_base = 0;
  }
  lane.qp[0].recv_psn = lane.qp[1].send_psn;
  lane.qp[1].recv_psn = lane.qp[0].send_psn;
  if (b.host[1]->setup_qp(lane.qp[1]) != VDL_CST_OK) return false;
  return b.host[0]->setup_qp(lane.qp[0]) == VDL_CST_OK;
}

// MODIFY_QP to RESET of a's QP in ERROR, tried every step cycles until it is accepted. The held
// read cannot have returned before earliest, so neither drained nor an accepted RESET may come
// sooner.
bool reset_when_drained(Bench& b, const char* name, uint32_t qpn, uint64_t earliest, uint64_t error_at, int* refused) {
  uint64_t step = uint64_t(b.opt.num("reset_step", 500));
  uint64_t end = std::max(earliest, b.world->cycle) + uint64_t(b.opt.num("drain_limit", 40000));
  bool early_drained = false;
  *refused = 0;
  while (!b.world->stopped) {
    uint32_t word = query_word(b, 0, qpn);
    bool drained = (word >> 8) & 1;
    if ((word & 7) != VDL_QPS_ERROR) {
      VDL_ERROR("QP %s (%u) of a shows state %u while it waits to drain, expected ERROR", name, qpn, word & 7);
      return false;
    }
    if (drained && b.world->cycle < earliest && !early_drained) {
      early_drained = true;
      VDL_ERROR("QP %s (%u) of a shows drained %llu cycles after ERROR, while its held read cannot return before "
                "%llu cycles after ERROR",
                name, qpn, (unsigned long long)(b.world->cycle - error_at), (unsigned long long)(earliest - error_at));
    }
    vdl::CommandResult r = b.host[0]->command(
        VDL_CMD_MODIFY_QP, {{VDL_MQ_ARG_QPN, qpn}, {VDL_MQ_ARG_MASK, VDL_MQ_STATE}, {VDL_MQ_ARG_STATE, VDL_QPS_RESET}});
    if (r.status == VDL_CST_OK) {
      if (b.world->cycle < earliest)
        VDL_ERROR("MODIFY_QP to RESET of QP %s (%u) was accepted %llu cycles after ERROR, before its held read could "
                  "return (%llu cycles after ERROR)",
                  name, qpn, (unsigned long long)(b.world->cycle - error_at),
                  (unsigned long long)(earliest - error_at));
      return true;
    }
    if (r.status != VDL_CST_NOT_DRAINED) {
      VDL_ERROR("MODIFY_QP to RESET of QP %s (%u) in ERROR returned status %u", name, qpn, r.status);
      return false;
    }
    if (drained)
      VDL_ERROR("MODIFY_QP to RESET of QP %s (%u) returned NOT_DRAINED while QUERY_QP showed drained", name, qpn);
    ++*refused;
    if (b.world->cycle > end) {
      VDL_ERROR("watchdog: QP %s (%u) of a did not drain within %llu cycles of its held read's return", name, qpn,
                (unsigned long long)(end - std::max(earliest, error_at)));
      b.world->stopped = true;
      return false;
    }
    b.world->run(step);
  }
  return false;
}

// Until every expected completion is in, with a cycle watchdog and a stall limit for a hang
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
  b.quiesce(4000);
  return true;
}

// One receiving QP of a and what it saw
struct Receiver {
  const char* name = "";
  Lane lane;
  Listed old_buffer;
  vdl::Bytes background;
  Buffer peer_src;
  uint64_t posted_at = 0, first_arrival = 0, error_at = 0, reset_at = 0, earliest = 0;
  int packets = 0, refused = 0, stale_writes = 0, stale_frames = 0;
  bool in_error = false, reset_done = false;
  std::vector<std::pair<Cqe, uint64_t>> before, after;
  uint32_t qpn() const { return lane.qp[0].qpn; }
  uint32_t peer() const { return lane.qp[1].qpn; }
};

// Two QPs of a receive a SEND each into page-list regions new to the translation cache. The host
// holds every read of B's RQ ring for ring_hold cycles, so that B's SEND waits for its receive
// WQE, and the page-list line read of A's buffer for hold cycles. The SENDs arrive in the order
// given by --order (ba or ab), and with --second=0 B gets no SEND at all. A is moved to ERROR while its line read is held, and with
// --error=both B follows. Each QP in ERROR must stay undrained and refuse RESET until its own
// held read can have returned, and nothing of its old SEND may be placed or completed after the
// reset. B, unless moved to ERROR, completes its SEND OK only after its ring read is back. Each
// QP reset is set up again with new PSNs and a new RQ ring and must take a new SEND exactly.
bool test_drain_pgl_send(Bench& b) {
  if (!b.bring_up() || !b.connect(20, 120)) return false;
  RtlEndpointBase* port = b.rtl(0);
  uint64_t start = b.world->cycle;
  uint64_t run_limit = uint64_t(b.opt.num("run_limit", 150000));
  uint64_t hold = uint64_t(b.opt.num("hold", 10000));
  uint64_t ring_hold = uint64_t(b.opt.num("ring_hold", 24000));
  uint64_t gap = uint64_t(b.opt.num("gap", 200));
  uint64_t error_after = uint64_t(b.opt.num("error_after", 1000));
  uint64_t turn = uint64_t(b.opt.num("turn", 1000));
  uint64_t lat_min = uint64_t(b.opt.num("a_lat_min", b.opt.num("lat_min", 20)));
  uint32_t length = uint32_t(b.opt.num("length", 1500));
  uint32_t new_length = uint32_t(b.opt.num("new_send", 700));
  std::string order = b.opt.str("order", "ba");
  std::string error = b.opt.str("error", "a");
  if ((order != "ab" && order != "ba") || (error != "a" && error != "both")) {
    VDL_ERROR("--order is ab or ba and --error is a or both, not %s and %s", order.c_str(), error.c_str());
    return false;
  }
  bool both = error == "both";
  bool second = b.opt.num("second", 1) != 0;
  if (both && !second) {
    VDL_ERROR("--error=both needs B's SEND (--second=1)");
    return false;
  }
  b.drops_expected |= 1u << vdl::kDropQpState;

  // QP A is 5 and B is 6 at a, with peers 9 and 10 at b
  Receiver qa, qb;
  qa.name = "A";
  qb.name = "B";
  if (!open_pair(b, qa.lane, 5, 9) || !open_pair(b, qb.lane, 6, 10)) return false;
  std::vector<Receiver*> receivers = {&qa, &qb};
  for (Receiver* r : receivers) {
    r->old_buffer = listed_region(b, 0, length + 64, VDL_RIGHT_LOCAL_WRITE);
    r->background = snapshot(b, 0, r->old_buffer.region);
    r->peer_src = source_region(b, 1, length + new_length + 4096);
  }
  b.board.allow_error(0, qa.qpn());
  b.board.allow_error(1, qa.peer());
  if (both) {
    b.board.allow_error(0, qb.qpn());
    b.board.allow_error(1, qb.peer());
  }

  // Held reads
  uint64_t ring_b = qb.lane.qp[0].rq_base, ring_bytes = 32ull << qb.lane.qp[0].rq_log;
  if (port) {
    port->slow_reads(ring_b, ring_b + ring_bytes, ring_hold);
    port->slow_reads(qa.old_buffer.list, qa.old_buffer.list + qa.old_buffer.list_bytes, hold);
  }

  // Taps: SEND arrivals, writes into the old buffers, a's data frames, receive CQEs
  b.board.rx_hook = [&](int side, const vdl::Packet& k, uint64_t cycle) {
    if (side != 0 || !vdl::is_send(k.opcode)) return;
    for (Receiver* r : receivers)
      if (k.qpn == r->qpn() && !r->reset_done) {
        if (!r->packets++) r->first_arrival = cycle;
      }
  };
  b.board.write_hook = [&](int side, uint64_t address, uint64_t bytes) {
    if (side != 0) return;
    for (Receiver* r : receivers) {
      if (!touches(r->old_buffer.region, address, bytes)) continue;
      bool stale = r->reset_done || (port && (r == &qa || both));
      if (stale && r->stale_writes++ < 3)
        VDL_ERROR("a wrote %llu bytes at %#llx into the old buffer of QP %s on cycle %llu%s",
                  (unsigned long long)bytes, (unsigned long long)address, r->name, (unsigned long long)b.world->cycle,
                  r->reset_done ? ", after its reset" : ", before its held page-list read could return");
    }
  };
  b.board.tx_hook = [&](int side, const vdl::Packet& k, uint64_t) {
    if (side != 0 || vdl::is_ack_or_nak(k.opcode)) return;
    for (Receiver* r : receivers)
      if (k.qpn == r->peer() && r->stale_frames++ < 3)
        VDL_ERROR("QP %s of a, which posted no send WQE, sent %s", r->name, k.describe().c_str());
  };
  b.board.cqe_hook = [&](int side, int, const Cqe& e) {
    if (side != 0) return;
    for (Receiver* r : receivers)
      if (e.qpn == r->qpn()) (r->reset_done ? r->after : r->before).push_back({e, b.world->cycle});
  };

  // Receive WQEs, then the peer's SENDs in the chosen order
  std::vector<Receiver*> arrival = order == "ba" ? std::vector<Receiver*>{&qb, &qa} : std::vector<Receiver*>{&qa, &qb};
  if (!second) arrival = {&qa};
  for (Receiver* r : arrival) {
    r->posted_at = b.world->cycle;
    post_receive(b, r->lane, r->old_buffer.region, length + 64, length);
  }
  for (Receiver* r : arrival) {
    post_one(b, r->lane, 1, send_wqe(length, r->peer_src, r->peer_src.va));
    b.world->run(gap);
  }
  int packets = int(responses_of(length, qa.lane.qp[1].mtu()));
  if (!b.world->run_until([&] { return qa.packets >= packets && (!second || qb.packets >= packets); }, 20000, "both SENDs at a"))
    return false;

  // A to ERROR while its line read is held, then B in turn
  b.world->run(error_after);
  qa.error_at = b.world->cycle;
  if (b.host[0]->modify_state(qa.qpn(), VDL_QPS_ERROR) != VDL_CST_OK) return false;
  qa.in_error = true;
  if (both) {
    b.world->run(turn);
    qb.error_at = b.world->cycle;
    if (b.host[0]->modify_state(qb.qpn(), VDL_QPS_ERROR) != VDL_CST_OK) return false;
    qb.in_error = true;
  }

  // The line read of A is issued after its SEND arrives, and B's ring read after its post
  qa.earliest = port ? qa.first_arrival + hold + lat_min : 0;
  qb.earliest = port ? qb.posted_at + ring_hold + lat_min : 0;

  // Each QP in ERROR to RESET once drained, in the order they failed
  for (Receiver* r : receivers) {
    if (!r->in_error) continue;
    if (!reset_when_drained(b, r->name, r->qpn(), r->earliest, r->error_at, &r->refused)) return false;
    r->reset_at = b.world->cycle;
    b.host[0]->poll();
    r->reset_done = true;
    vdl::Bytes now = snapshot(b, 0, r->old_buffer.region);
    if (port && differing(now, r->background))
      VDL_ERROR("the old buffer of QP %s was written although its held read was due after the move to ERROR",
                r->name);
    // Whatever the old buffer holds at the reset must stay
    expect_region(b, 0, r->old_buffer.region, now);
  }

  // Old receive WQEs. One in ERROR completes once before its reset, with FLUSH when its data
  // could not have been requested before the move. B, if left in RTS, completes OK once its ring
  // read is back.
  for (Receiver* r : receivers) {
    if (r->in_error) {
      if (r->before.size() != 1)
        VDL_ERROR("QP %s of a gave %zu receive CQEs before its reset, expected 1", r->name, r->before.size());
      for (auto& [e, cycle] : r->before) {
        bool flush_only = port != nullptr;
        if (e.wqe_index != 0 || (e.status != VDL_ST_FLUSH && (flush_only || e.status != VDL_ST_OK)))
          VDL_ERROR("QP %s of a: old receive CQE index %u status %u length %u, expected index 0 %s", r->name,
                    e.wqe_index, e.status, e.byte_len, flush_only ? "FLUSH" : "FLUSH or OK");
        if (e.status == VDL_ST_FLUSH && e.byte_len != 0)
          VDL_ERROR("QP %s of a: old receive WQE flushed with byte length %u, expected 0", r->name, e.byte_len);
      }
    }
  }

  // New connections of the QPs that were reset, each with one receive WQE in a new ring
  std::vector<std::pair<Receiver*, Buffer>> fresh;
  for (Receiver* r : receivers) {
    if (!r->reset_done) continue;
    if (!reconnect(b, r->lane)) return false;
    Buffer buffer = sink_region(b, 0, new_length + 64);
    uint16_t index = post_receive(b, r->lane, buffer, new_length + 64, new_length);
    if (index != 0) VDL_ERROR("the new receive WQE of QP %s was posted at index %u, expected 0", r->name, index);
    post_one(b, r->lane, 1, send_wqe(new_length, r->peer_src, r->peer_src.va + length));
    fresh.push_back({r, buffer});
  }
  bool ok = settle(b, "the SENDs still expected");
  if (b.world->cycle - start > run_limit) {
    VDL_ERROR("watchdog: the test took %llu cycles, more than %llu", (unsigned long long)(b.world->cycle - start),
              (unsigned long long)run_limit);
    ok = false;
  }

  // New SENDs and their completions
  for (auto& [r, buffer] : fresh) {
    vdl::Bytes data = r->peer_src.read(b.endpoint[1]->memory(), r->peer_src.va + length, new_length);
    vdl::Bytes seen = buffer.read(b.endpoint[0]->memory(), buffer.va, new_length);
    if (size_t missing = differing(seen, data))
      VDL_ERROR("%zu of the %u bytes of the new SEND on QP %s are not in its new receive buffer", missing, new_length,
                r->name);
    if (r->after.size() != 1)
      VDL_ERROR("QP %s of a gave %zu receive CQEs after its reset, expected 1", r->name, r->after.size());
    for (auto& [e, cycle] : r->after)
      if (e.opcode != VDL_COP_RECV || e.status != VDL_ST_OK || e.wqe_index != 0 || e.byte_len != new_length)
        VDL_ERROR("QP %s of a: receive CQE opcode %u status %u index %u length %u after its reset, expected RECV OK "
                  "index 0 length %u",
                  r->name, e.opcode, e.status, e.wqe_index, e.byte_len, new_length);
    expect_qp(b, 0, r->qpn(), VDL_QPS_RTS, -1);
  }

  // B left in RTS holds its SEND, completed no earlier than its ring read could return
  if (second && !qb.in_error) {
    vdl::Bytes data = qb.peer_src.read(b.endpoint[1]->memory(), qb.peer_src.va, length);
    expect_region(b, 0, qb.old_buffer.region, qb.background, data);
    if (qb.before.size() != 1)
      VDL_ERROR("QP B of a gave %zu receive CQEs, expected 1", qb.before.size());
    for (auto& [e, cycle] : qb.before) {
      if (e.status != VDL_ST_OK || e.byte_len != length)
        VDL_ERROR("QP B of a: receive CQE status %u length %u, expected OK length %u", e.status, e.byte_len, length);
      if (cycle < qb.earliest)
        VDL_ERROR("QP B of a completed its SEND on cycle %llu, before its held ring read could return on cycle %llu",
                  (unsigned long long)cycle, (unsigned long long)qb.earliest);
    }
    expect_qp(b, 0, qb.qpn(), VDL_QPS_RTS, -1);
  }

  for (Receiver* r : receivers) {
    if (r == &qb && !second) continue;
    if (!r->in_error) {
      uint64_t done = r->before.empty() ? 0 : r->before.front().second;
      std::printf("%s: QP %s left in RTS, receive CQE polled %lld cycles after its held ring read could return\n",
                  b.name.c_str(), r->name, r->before.empty() ? 0LL : (long long)done - (long long)r->earliest);
      continue;
    }
    std::printf("%s: QP %s in ERROR, RESET refused %d times and accepted %llu cycles after ERROR (held read back no "
                "earlier than %llu), %zu CQEs before the reset and %zu after, %d late writes, %d data frames\n",
                b.name.c_str(), r->name, r->refused,
                (unsigned long long)(r->reset_at > r->error_at ? r->reset_at - r->error_at : 0),
                (unsigned long long)(r->earliest > r->error_at ? r->earliest - r->error_at : 0), r->before.size(),
                r->after.size(), r->stale_writes, r->stale_frames);
  }
  b.board.rx_hook = nullptr;
  b.board.tx_hook = nullptr;
  b.board.write_hook = nullptr;
  b.board.cqe_hook = nullptr;
  return ok;
}

}  // namespace

bool run_pgl_test(const std::string& test, Bench& b, bool* ok) {
  if (test != "drain_pgl_send") return false;
  *ok = test_drain_pgl_send(b);
  return true;
}

}  // namespace tb
