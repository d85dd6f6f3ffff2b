// Top-level tests of QP errors under traffic, receive length and drop checks, classes, counters, registers, TAP
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "tb_cover.h"
#include "tb_lanes.h"
#include "tb_model_endpoint.h"
#include "tb_tap.h"
#include "vdl_regs.h"

namespace tb {

namespace {

const uint8_t kCompletion[] = {VDL_COP_SEND, VDL_COP_WRITE, VDL_COP_WRITE_IMM, VDL_COP_READ};

struct Posted {
  uint8_t opcode = 0;
  uint32_t length = 0;
  uint64_t at = 0;
  bool must_flush = false;
};

// A QP pair whose requester on a is sent to ERROR by one cause while its own doorbells and
// those of every other QP keep coming
struct Victim {
  Lane lane;
  std::string cause;
  uint32_t expected_cause = 0;
  uint32_t peer_cause = 0;
  size_t trigger_after = 0;
  bool triggered = false;
  uint64_t triggered_at = 0;
  uint64_t next_post = 0;
  uint64_t visible_at[2] = {UINT64_MAX, UINT64_MAX};
  bool b_fails = false;
  size_t receives_after_error = 0;
  std::string detail;
};

uint64_t key(int side, uint32_t qpn, uint16_t index) { return uint64_t(side) << 40 | uint64_t(qpn) << 16 | index; }

// Several QP pairs from a to b are each taken to ERROR by their own cause (a remote access NAK, a
// local key failure, a host read error on their payload, MODIFY_QP) while their WQEs are in flight.
// Each keeps being posted to after its error, and two bystander pairs carry traffic both ways.
// Every send CQE must carry its WQE's index, opcode and length, OK only before the error and FLUSH
// for every WQE posted once the error was visible.
bool test_error_storm(Bench& b) {
  if (!b.bring_up()) return false;
  RtlEndpointBase* rtl_a = b.rtl(0);
  vdl::Rng rng = b.world->rng.fork(7);
  size_t count = size_t(b.opt.num("count", 24));
  size_t bystander_count = size_t(b.opt.num("bystander_count", count));
  uint64_t gap_min = uint64_t(b.opt.num("post_gap_min", 100));
  uint64_t gap_max = uint64_t(b.opt.num("post_gap_max", 600));
  std::vector<std::string> causes;
  {
    std::string list = b.opt.str("causes", "nak,lkey,axi,modify,peer");
    size_t start = 0;
    while (start <= list.size()) {
      size_t comma = std::min(list.find(',', start), list.size());
      causes.push_back(list.substr(start, comma - start));
      start = comma + 1;
    }
  }

  // Bystanders first, so that the bench's own pair is one of them
  Lane bystander, bystander_ba, second, second_ba;
  if (!open_lane(b, bystander, 5, 9, true) || !open_lane(b, second, 6, 10, false)) return false;
  use_lane(b, bystander);
  bystander.flow = make_flow(b, 0, bystander_count, rng.fork(1));
  bystander.has_flow = true;
  bystander_ba = bystander;
  bystander_ba.flow = make_flow(b, 1, bystander_count, rng.fork(2));
  use_lane(b, second);
  second.flow = make_flow(b, 0, bystander_count, rng.fork(3));
  second.has_flow = true;
  second_ba = second;
  second_ba.flow = make_flow(b, 1, bystander_count, rng.fork(4));
  std::vector<Lane*> bystanders = {&bystander, &bystander_ba, &second, &second_ba};

  std::vector<Victim> victims(causes.size());
  int retry = b.qp[0].retry_limit, peer_retry = int(b.opt.num("peer_retry", 1));
  for (size_t v = 0; v < causes.size(); v++) {
    Victim& victim = victims[v];
    victim.cause = causes[v];
    if (victim.cause == "nak") {
      victim.expected_cause = victim.peer_cause = VDL_ST_REMOTE_ACCESS;
      victim.b_fails = true;
    } else if (victim.cause == "lkey") {
      victim.expected_cause = VDL_ST_LOCAL_PROTECTION;
    } else if (victim.cause == "axi") {
      victim.expected_cause = VDL_ST_AXI_ERROR;
      if (!rtl_a) {
        VDL_ERROR("cause axi needs side a to be RTL, because the model's host port makes no read errors");
        return false;
      }
    } else if (victim.cause == "modify") {
      victim.expected_cause = VDL_ST_HOST_REQUEST;
    } else if (victim.cause == "peer") {
      victim.expected_cause = VDL_ST_RETRY_EXCEEDED;
      victim.peer_cause = VDL_ST_HOST_REQUEST;
      victim.b_fails = true;
    } else {
      VDL_ERROR("unknown cause %s", victim.cause.c_str());
      return false;
    }
    // The requester of a pair whose responder is sent to ERROR runs out of retries, so its limit
    // is kept short
    b.qp[0].retry_limit = victim.cause == "peer" ? peer_retry : retry;
    if (!open_lane(b, victim.lane, uint32_t(20 + v), uint32_t(40 + v), false)) return false;
    use_lane(b, victim.lane);
    victim.lane.flow = make_flow(b, 0, count, rng.fork(10 + v));
    victim.lane.has_flow = true;
    victim.trigger_after = count / 4 + size_t(rng.below(uint32_t(count / 4 + 1)));
    victim.next_post = b.world->cycle + rng.below(uint32_t(gap_max));
    for (int s = 0; s < 2; s++) {
      b.board.allow_error(s, victim.lane.qp[s].qpn);
      b.board.allow_pending_receives(s, victim.lane.qp[s].qpn);
    }
  }
  if (rtl_a) b.endpoint[0]->reg_write(VDL_REG_IRQ_ENABLE, VDL_IRQ_QP_ERROR | VDL_IRQ_AXI_ERROR);
  // A payload read error may send its packet with a bad trailer, which b then drops, and frames
  // of a QP in ERROR are dropped
  b.inverted_at_least = true;
  b.drops_expected |= 1u << vdl::kDropQpState;

  // Every send WQE of a, with what its CQE must carry
  std::map<uint64_t, Posted> posted;
  std::vector<size_t> recorded(bystanders.size() + victims.size(), 0);
  auto record_flow = [&](Lane& lane, size_t slot) {
    const Flow& f = lane.flow;
    for (; recorded[slot] < f.posted; recorded[slot]++) {
      const Message& m = f.messages[recorded[slot]];
      if (slot >= 4 && (m.opcode == VDL_WOP_SEND || m.opcode == VDL_WOP_WRITE_IMM) &&
          victims[slot - 4].visible_at[1] != UINT64_MAX)
        victims[slot - 4].receives_after_error++;
      Posted p;
      p.opcode = kCompletion[m.opcode & 3];
      p.length = m.length;
      p.at = b.world->cycle;
      posted[key(f.from, lane.qp[f.from].qpn, m.sq_index)] = p;
    }
  };
  // A CQE can come while the doorbell write of its own WQE is still waiting for its response
  auto record_all = [&] {
    for (size_t i = 0; i < bystanders.size(); i++) record_flow(*bystanders[i], i);
    for (size_t i = 0; i < victims.size(); i++) record_flow(victims[i].lane, 4 + i);
  };
  auto find_victim = [&](int side, uint32_t qpn) -> Victim* {
    for (Victim& v : victims)
      if (v.lane.qp[side].qpn == qpn) return &v;
    return nullptr;
  };

  int cqe_faults = 0;
  size_t flushed = 0, ok_after_trigger = 0;
  int64_t trace_qpn = b.opt.num("trace_qpn", -1);
  b.board.cqe_hook = [&](int side, int, const Cqe& c) {
    Victim* traced = trace_qpn >= 0 ? find_victim(0, uint32_t(trace_qpn)) : nullptr;
    if (traced && c.qpn == traced->lane.qp[side].qpn)
      std::printf("cycle %llu: %c's QP %u CQE for WQE %u, opcode %u, status %u, length %u\n",
                  (unsigned long long)b.world->cycle, side ? 'b' : 'a', c.qpn, c.wqe_index, c.opcode, c.status,
                  c.byte_len);
    if (c.opcode >= 4) return;
    auto it = posted.find(key(side, c.qpn, c.wqe_index));
    if (it == posted.end()) {
      record_all();
      it = posted.find(key(side, c.qpn, c.wqe_index));
    }
    if (it == posted.end()) {
      if (cqe_faults++ < 8)
        VDL_ERROR("side %d QP %u: send CQE for WQE %u, which was not posted or already completed", side, c.qpn,
                  c.wqe_index);
      return;
    }
    const Posted& p = it->second;
    if ((c.opcode != p.opcode || c.byte_len != p.length) && cqe_faults++ < 8)
      VDL_ERROR("side %d QP %u WQE %u: CQE opcode %u length %u status %u, expected opcode %u length %u", side,
                c.qpn, c.wqe_index, c.opcode, c.byte_len, c.status, p.opcode, p.length);
    if (c.status != VDL_ST_OK && c.status != VDL_ST_FLUSH && cqe_faults++ < 8)
      VDL_ERROR("side %d QP %u WQE %u: send CQE status %u, expected OK or FLUSH", side, c.qpn, c.wqe_index,
                c.status);
    Victim* v = find_victim(side, c.qpn);
    if (v && c.status == VDL_ST_OK && (p.must_flush || p.at >= v->visible_at[side]) && cqe_faults++ < 8)
      VDL_ERROR("side %d QP %u WQE %u completed OK, posted %s", side, c.qpn, c.wqe_index,
                p.must_flush ? "as the failing WQE" : "after the QP's error was visible");
    if (c.status == VDL_ST_FLUSH) flushed++;
    if (v && v->triggered && c.status == VDL_ST_OK) ok_after_trigger++;
    posted.erase(it);
  };

  // Frames of the traced pair as they leave and as they are delivered
  if (Victim* traced = trace_qpn >= 0 ? find_victim(0, uint32_t(trace_qpn)) : nullptr) {
    auto trace_frame = [&b, traced](const char* what, int side, const vdl::Packet& k, bool sent) {
      if (k.qpn != traced->lane.qp[sent ? 1 - side : side].qpn) return;
      std::printf("cycle %llu: %s %c %s flags %u syndrome %u\n", (unsigned long long)b.world->cycle, what,
                  side ? 'b' : 'a', k.describe().c_str(), k.flags, k.syndrome);
    };
    b.board.tx_hook = [trace_frame](int side, const vdl::Packet& k, uint64_t) {
      trace_frame("sent by", side, k, true);
    };
    b.board.rx_hook = [trace_frame](int side, const vdl::Packet& k, uint64_t) {
      trace_frame("delivered to", side, k, false);
    };
  }

  // No placement write of a failed QP may be requested once its error is visible
  int late = 0, landed_late = 0;
  b.board.requested_write_hook = [&](int side, uint64_t address, uint64_t length, uint64_t requested_at) {
    for (Victim& v : victims) {
      uint64_t visible = v.visible_at[side];
      if (b.world->cycle < visible) continue;
      const Buffer& region = side == 1 ? v.lane.flow.dst : v.lane.flow.sink;
      if (region.pages.empty()) continue;
      for (const vdl::Segment& s : region.translate(region.va, region.length)) {
        if (address >= s.phys + s.length || s.phys >= address + length) continue;
        if (requested_at < visible) {
          landed_late++;
        } else if (late++ < 4) {
          VDL_ERROR("side %d placed %llu bytes at %#llx for QP %u, requested %llu cycles after its error was "
                    "visible",
                    side, (unsigned long long)length, (unsigned long long)address, v.lane.qp[side].qpn,
                    (unsigned long long)(requested_at - visible));
        }
      }
    }
  };

  // The bad WQEs write into the unused tail of the destination, so a byte that lands there fails
  auto bad_write = [&](Victim& v, bool local) {
    const Flow& f = v.lane.flow;
    SendWqe w;
    w.opcode = VDL_WOP_WRITE;
    w.length = uint32_t(b.opt.num("bad_size", 3000));
    w.laddr = f.src.va;
    w.lkey = local ? f.src.key ^ (1u << 12) : f.src.key;
    w.raddr = f.dst.va + f.dst.length - w.length - 64;
    w.rkey = local ? f.dst.key : f.dst.key ^ (1u << 12);
    uint32_t qpn = v.lane.qp[0].qpn;
    uint16_t index = b.host[0]->post_send(qpn, w);
    Posted p;
    p.opcode = VDL_COP_WRITE;
    p.length = w.length;
    p.at = b.world->cycle;
    p.must_flush = true;
    posted[key(0, qpn, index)] = p;
    ExpectedCqe e;
    e.opcode = VDL_COP_WRITE;
    e.wqe_index = index;
    e.cq = v.lane.qp[0].send_cq;
    b.board.expect(0, qpn, false, e);
    b.host[0]->ring_sq(qpn);
  };

  int irq_early = 0;
  auto step = [&] {
    uint64_t now = b.world->cycle;
    bool any_fault = false;
    for (const Victim& v : victims) any_fault |= v.triggered;
    if (rtl_a && !any_fault && rtl_a->irq_err() && irq_early++ < 2)
      VDL_ERROR("irq_err is high at cycle %llu before any fault was made", (unsigned long long)now);
    for (size_t i = 0; i < victims.size(); i++) {
      Victim& v = victims[i];
      Flow& f = v.lane.flow;

      // The fault, once enough WQEs were posted and at least two are still open
      if (!v.triggered && f.posted >= v.trigger_after &&
          (b.board.outstanding(0, v.lane.qp[0].qpn, false) >= 2 || f.done())) {
        v.triggered = true;
        v.triggered_at = now;
        if (v.cause == "nak") {
          bad_write(v, false);
        } else if (v.cause == "lkey") {
          bad_write(v, true);
        } else if (v.cause == "axi") {
          // 64 bytes in the middle of the next message that reads a's memory, or of the last one
          size_t pick = f.posted;
          while (pick < f.messages.size() && f.messages[pick].read()) pick++;
          if (pick == f.messages.size()) pick = f.posted ? f.posted - 1 : 0;
          const Message& m = f.messages[pick];
          uint64_t va = m.read() ? f.src.va : m.src + m.length / 2;
          uint64_t phys = f.src.translate(va, 1)[0].phys & ~63ull;
          rtl_a->inject_error(phys, phys + 64, true);
          char text[96];
          std::snprintf(text, sizeof text, ", read error on 64 bytes at %#llx in message %zu",
                        (unsigned long long)phys, pick);
          v.detail = text;
        } else if (v.cause == "peer") {
          b.host[1]->modify_state(v.lane.qp[1].qpn, VDL_QPS_ERROR);
          v.visible_at[1] = b.world->cycle;
        } else {
          b.host[0]->modify_state(v.lane.qp[0].qpn, VDL_QPS_ERROR);
          v.visible_at[0] = b.world->cycle;
        }
        cover("error_storm_" + v.cause);
      }

      // Doorbells keep coming, one WQE at a time, before and after the fault
      if (!f.done() && now >= v.next_post) {
        post_lane(b, v.lane, 1);
        record_flow(v.lane, 4 + i);
        v.next_post = now + gap_min + rng.below(uint32_t(gap_max - gap_min + 1));
      }
    }

    // Errors become visible through QUERY_QP, sampled every 512 cycles
    if (now % 512 < 64) {
      for (Victim& v : victims) {
        for (int s = 0; s < 2; s++) {
          if (!v.triggered || v.visible_at[s] != UINT64_MAX || (s == 1 && !v.b_fails)) continue;
          if ((query_word(b, s, v.lane.qp[s].qpn) & 7) == VDL_QPS_ERROR) v.visible_at[s] = b.world->cycle;
        }
      }
    }
  };

  // Posting and polling until every WQE of a has completed
  uint64_t stall_limit = uint64_t(b.opt.num("stall_limit", 300000));
  uint64_t end = b.world->cycle + uint64_t(b.opt.num("cycles", 3000000));
  b.board.last_progress = b.world->cycle;
  bool ok = false;
  while (!b.world->stopped) {
    bool all = true;
    for (size_t i = 0; i < bystanders.size(); i++) {
      post_lane(b, *bystanders[i], 64);
      record_flow(*bystanders[i], i);
      all &= bystanders[i]->flow.done();
    }
    step();
    for (Victim& v : victims) all &= v.triggered && v.lane.flow.done();
    if (all && b.board.outstanding_total() == 0) {
      ok = true;
      break;
    }
    b.world->run(64);
    if (b.world->cycle - b.board.last_progress > stall_limit) {
      VDL_ERROR("hang: no new data, ACK or completion for %llu cycles (%zu WQEs outstanding)",
                (unsigned long long)stall_limit, b.board.outstanding_total());
      break;
    }
    if (b.world->cycle > end) {
      VDL_ERROR("watchdog: traffic did not finish by cycle %llu", (unsigned long long)end);
      break;
    }
  }
  if (ok) b.quiesce(2000);
  for (auto& [id, p] : posted) {
    if (cqe_faults++ < 16)
      VDL_ERROR("side %d QP %u WQE %u (opcode %u, %u bytes) never completed", int(id >> 40),
                uint32_t(id >> 16) & 0xFFFFFF, uint32_t(id & 0xFFFF), p.opcode, p.length);
  }

  // Each victim ends in ERROR with its own cause and drains, and its peer stays in RTS unless the
  // fault was the peer's to find
  for (Victim& v : victims) {
    uint32_t qa = v.lane.qp[0].qpn, qb = v.lane.qp[1].qpn;
    // A NAK lost on the link leaves the requester to run out of retries against a peer in ERROR
    uint32_t word = query_word(b, 0, qa), cause = (word >> 4) & 15;
    bool lost_nak_allowed = v.cause == "nak" && b.world->link[1]->config_.drop > 0;
    if ((word & 7) != VDL_QPS_ERROR ||
        (cause != v.expected_cause && !(lost_nak_allowed && cause == VDL_ST_RETRY_EXCEEDED)))
      VDL_ERROR("side 0 QP %u: state %u cause %u, expected state %u cause %u%s", qa, word & 7, cause, VDL_QPS_ERROR,
                v.expected_cause, lost_nak_allowed ? " or RETRY_EXCEEDED" : "");
    if (!wait_drained(b, 0, qa)) ok = false;
    expect_qp(b, 1, qb, v.b_fails ? VDL_QPS_ERROR : VDL_QPS_RTS, v.b_fails ? int(v.peer_cause) : -1);
  }

  // The peers are then sent to ERROR, and every receive WQE they held must complete. The
  // specification does not say whether receive WQEs posted while the QP is in ERROR complete.
  for (Victim& v : victims) {
    uint32_t qb = v.lane.qp[1].qpn;
    if (!v.b_fails) {
      b.host[1]->modify_state(qb, VDL_QPS_ERROR);
      v.visible_at[1] = b.world->cycle;
    }
    if (!wait_drained(b, 1, qb)) ok = false;
  }
  b.world->run(2000);
  for (Victim& v : victims) {
    uint32_t qb = v.lane.qp[1].qpn;
    size_t left = b.board.outstanding(1, qb, true);
    if (left > v.receives_after_error)
      VDL_ERROR("side b QP %u: %zu receive WQEs never completed after the QP drained, %zu of them posted once "
                "its error was visible",
                qb, left, v.receives_after_error);
  }

  // Interrupt: high while a's QP_ERROR and AXI_ERROR bits are set and enabled, low once cleared
  if (rtl_a) {
    uint32_t status = b.endpoint[0]->reg_read(VDL_REG_IRQ_STATUS);
    uint32_t want = VDL_IRQ_QP_ERROR;
    for (const Victim& v : victims)
      if (v.cause == "axi") want |= VDL_IRQ_AXI_ERROR;
    if ((status & want) != want) VDL_ERROR("side a IRQ_STATUS %08x, expected bits %08x set", status, want);
    if (!rtl_a->irq_err()) VDL_ERROR("side a irq_err is low with IRQ_STATUS %08x enabled", status);
    uint32_t err_qp = b.endpoint[0]->reg_read(VDL_REG_ERR_QP);
    Victim* named = find_victim(0, err_qp & 0x3FF);
    uint32_t named_cause = (err_qp >> 16) & 15;
    bool lost_nak = named && named->cause == "nak" && b.world->link[1]->config_.drop > 0 &&
                    named_cause == VDL_ST_RETRY_EXCEEDED;
    if (!named || (named_cause != named->expected_cause && !lost_nak))
      VDL_ERROR("side a ERR_QP %08x names no victim with its cause", err_qp);
    b.endpoint[0]->reg_write(VDL_REG_IRQ_STATUS, VDL_IRQ_CQ_OVERFLOW | VDL_IRQ_QP_ERROR | VDL_IRQ_AXI_ERROR);
    b.world->run(8);
    status = b.endpoint[0]->reg_read(VDL_REG_IRQ_STATUS);
    if (status || rtl_a->irq_err())
      VDL_ERROR("side a IRQ_STATUS %08x irq_err %d after the status was cleared", status, int(rtl_a->irq_err()));
    cover("irq_err_enabled");
  }

  for (Lane* lane : bystanders) {
    expect_memory(b, lane->flow, [](size_t) { return true; });
    expect_qp(b, 0, lane->qp[0].qpn, VDL_QPS_RTS, -1);
    expect_qp(b, 1, lane->qp[1].qpn, VDL_QPS_RTS, -1);
  }
  for (Victim& v : victims) {
    expect_memory(b, v.lane.flow, [](size_t) { return false; });
    if (!v.triggered) VDL_ERROR("QP %u was never sent to ERROR (%s)", v.lane.qp[0].qpn, v.cause.c_str());
  }
  std::printf("error storm: %zu victims, %zu flushed send CQEs, %zu OK send CQEs of victims after their fault, "
              "%d placement beats requested before an error and seen after it\n",
              victims.size(), flushed, ok_after_trigger, landed_late);
  for (Victim& v : victims)
    std::printf("  QP %u (%s): fault at cycle %llu%s, ERROR seen at a %llu, RES0 %08x at a and %08x at b\n",
                v.lane.qp[0].qpn, v.cause.c_str(), (unsigned long long)v.triggered_at, v.detail.c_str(),
                (unsigned long long)v.visible_at[0], query_word(b, 0, v.lane.qp[0].qpn),
                query_word(b, 1, v.lane.qp[1].qpn));
  return ok;
}

// A SEND longer than its receive buffer: the RECV completes with LOCAL_LENGTH, b's QP moves to
// ERROR with that cause, nothing lands past the buffer, a's QP takes the invalid request NAK and
// flushes the SEND, and the other pair goes on
bool test_send_too_long(Bench& b) {
  if (!b.bring_up()) return false;
  Lane victim, bystander, bystander_ba;
  if (!open_lane(b, victim, 5, 9, true) || !open_lane(b, bystander, 6, 10, false)) return false;
  vdl::Rng rng = b.world->rng.fork(7);
  size_t count = size_t(b.opt.num("count", 8));
  uint32_t length = uint32_t(b.opt.num("size", 5000));
  uint32_t buffer = uint32_t(b.opt.num("buffer", 3000));
  use_lane(b, bystander);
  bystander.flow = make_flow(b, 0, count, rng.fork(1));
  bystander.has_flow = true;
  bystander_ba = bystander;
  bystander_ba.flow = make_flow(b, 1, count, rng.fork(2));

  use_lane(b, victim);
  Flow f = make_flow(b, 0, 1, rng.fork(3));
  uint32_t qa = victim.qp[0].qpn, qb = victim.qp[1].qpn;
  b.board.allow_error(0, qa);
  b.board.allow_error(1, qb);
  b.board.allow_pending_receives(1, qb);
  b.drops_expected |= 1u << vdl::kDropQpState;

  // The buffer sits at the start of the destination region, and the bytes after it must keep
  // their old value
  RecvWqe r;
  r.addr = f.dst.va;
  r.length = buffer;
  r.lkey = f.dst.key;
  uint16_t rq_index = b.host[1]->post_recv(qb, r);
  b.host[1]->ring_rq(qb);
  for (const vdl::Segment& s : f.dst.translate(f.dst.va + buffer, f.dst.length - buffer)) {
    vdl::Bytes before(s.length);
    for (size_t k = 0; k < s.length; k++) before[k] = b.endpoint[1]->memory().background(s.phys + k);
    b.board.expect_bytes(1, s.phys, before);
  }
  std::vector<Cqe> receives, sends;
  uint64_t received_at = 0;
  b.board.cqe_hook = [&](int side, int, const Cqe& c) {
    if (side == 1 && c.qpn == qb && c.opcode >= 4 && receives.empty()) received_at = b.world->cycle;
    if (side == 1 && c.qpn == qb && c.opcode >= 4) receives.push_back(c);
    if (side == 0 && c.qpn == qa && c.opcode < 4) sends.push_back(c);
  };
  ExpectedCqe e;
  e.opcode = VDL_COP_RECV;
  e.wqe_index = rq_index;
  e.cq = victim.qp[1].recv_cq;
  b.board.expect(1, qb, true, e);

  SendWqe w;
  w.opcode = VDL_WOP_SEND;
  w.length = length;
  w.laddr = f.src.va;
  w.lkey = f.src.key;
  uint16_t sq_index = post_one(b, victim, 0, w);
  cover("send_longer_than_buffer");

  bool ok = drive_lanes(b, {&bystander, &bystander_ba}, 4000000);
  ok = ok && b.world->run_until([&] { return !receives.empty() && !sends.empty(); }, 400000,
                                "the receive and send CQEs of the long SEND");
  if (ok) b.quiesce(2000);

  if (receives.empty()) {
    VDL_ERROR("b wrote no receive CQE for the long SEND");
  } else {
    const Cqe& c = receives.front();
    if (c.status != VDL_ST_LOCAL_LENGTH || c.wqe_index != rq_index || c.opcode != VDL_COP_RECV || c.byte_len != 0)
      VDL_ERROR("b's receive CQE, polled at cycle %llu: WQE %u opcode %u status %u length %u, expected WQE %u "
                "opcode RECV status LOCAL_LENGTH (%u) length 0",
                (unsigned long long)received_at, c.wqe_index, c.opcode, c.status, c.byte_len, rq_index,
                VDL_ST_LOCAL_LENGTH);
    if (receives.size() != 1) VDL_ERROR("b wrote %zu receive CQEs of QP %u, expected 1", receives.size(), qb);
  }
  expect_qp(b, 1, qb, VDL_QPS_ERROR, VDL_ST_LOCAL_LENGTH);
  expect_qp(b, 0, qa, VDL_QPS_ERROR, VDL_ST_REMOTE_INVALID);
  if (!sends.empty() && (sends.front().wqe_index != sq_index || sends.front().opcode != VDL_COP_SEND ||
                         sends.front().byte_len != length || sends.front().status != VDL_ST_FLUSH))
    VDL_ERROR("a's send CQE: WQE %u opcode %u length %u status %u, expected WQE %u opcode SEND length %u status FLUSH",
              sends.front().wqe_index, sends.front().opcode, sends.front().byte_len, sends.front().status, sq_index,
              length);
  expect_memory(b, bystander.flow, [](size_t) { return true; });
  expect_memory(b, bystander_ba.flow, [](size_t) { return true; });
  expect_qp(b, 0, bystander.qp[0].qpn, VDL_QPS_RTS, -1);
  expect_qp(b, 1, bystander.qp[1].qpn, VDL_QPS_RTS, -1);
  return ok;
}

// Drops of b over all classes. The reference model keeps no class counters, so its own count is used.
uint64_t drop_count(Bench& b, int reason) {
  if (auto* model = dynamic_cast<ModelEndpoint*>(b.endpoint[1].get())) return model->model.drops[size_t(reason)];
  uint64_t sum = 0;
  Endpoint& e = *b.endpoint[1];
  for (int c = 0; c < 8; c++) {
    e.reg_write(VDL_REG_CNT_INDEX, VDL_CNT_INDEX_CLASS(c, 16 + reason));
    uint64_t low = e.reg_read(VDL_REG_CNT_LO);
    sum += low | uint64_t(e.reg_read(VDL_REG_CNT_HI)) << 32;
  }
  return sum;
}

// Frames with two faults each, and one with a bad UDP length alone, into b's receive MAC. Each
// must be counted once, under the reason that comes first in the order of the drop table.
bool test_drop_order(Bench& b) {
  if (!b.bring_up() || !b.connect(5, 9)) return false;
  struct Case {
    const char* name;
    std::vector<std::string> faults;
    int reason;
  };
  const std::vector<Case> cases = {
      {"fcs and mac", {"fcs", "mac"}, vdl::kDropFcs},
      {"mac and ethertype", {"mac", "ethertype"}, vdl::kDropMac},
      {"ethertype and ip checksum", {"ethertype", "ip_checksum"}, vdl::kDropEtherType},
      {"ip destination and ip checksum", {"ip_destination", "ip_checksum"}, vdl::kDropIpHeader},
      {"ip checksum and udp port", {"ip_checksum", "udp_port"}, vdl::kDropIpChecksum},
      {"udp port and udp length", {"udp_port", "udp_length"}, vdl::kDropUdpPort},
      {"udp length", {"udp_length"}, vdl::kDropLength},
      {"udp length and qpn", {"udp_length", "qpn"}, vdl::kDropLength},
      {"crc and opcode", {"crc", "opcode"}, vdl::kDropCrc},
      {"crc and qpn", {"crc", "qpn"}, vdl::kDropCrc},
      {"opcode and qpn", {"opcode", "qpn"}, vdl::kDropOpcode},
      {"qpn and outside", {"qpn", "outside"}, vdl::kDropQpn},
  };
  static const char* names[] = {"NOT_READY", "FCS",    "MAC",         "ETHERTYPE", "IP_HEADER", "IP_CHECKSUM",
                                "UDP_PORT",  "LENGTH", "CRC",         "OPCODE",    "QPN",       "BUFFER_FULL",
                                "DUPLICATE", "OUTSIDE", "POOL",       "QP_STATE"};
  int copies = int(b.opt.num("copies", 2));
  uint64_t before[16];
  for (int r = 0; r < 16; r++) before[r] = drop_count(b, r);

  for (const Case& c : cases) {
    auto has = [&](const char* fault) { return std::find(c.faults.begin(), c.faults.end(), fault) != c.faults.end(); };
    vdl::Packet k;
    k.dst_mac = has("mac") ? b.host_config[1].mac ^ 0x10 : b.host_config[1].mac;
    k.src_mac = b.host_config[0].mac;
    k.src_ip = b.host_config[0].ip;
    k.dst_ip = b.host_config[1].ip;
    k.src_port = b.qp[0].src_port;
    k.dst_port = uint16_t(b.host_config[1].udp_port ^ (has("udp_port") ? 1 : 0));
    k.tos = uint8_t(b.qp[0].cls * 32 + 2);
    k.opcode = has("opcode") ? 0x1F : vdl::kWriteOnly;
    k.qpn = has("qpn") ? 1500 : b.qp[1].qpn;
    k.psn = vdl::psn_add(b.qp[1].recv_psn, has("outside") ? 1000 : -1000);
    vdl::Bytes frame = vdl::build_frame(k, has("crc"));
    if (has("ethertype")) frame[vdl::kEthType] = 0x86;
    if (has("ip_destination")) frame[30] ^= 1;
    if (has("ip_checksum")) frame[24] ^= 0x5A;
    if (has("udp_length")) frame[vdl::kUdpOffset + 5]++;
    Frame f;
    f.bytes = frame;
    f.bad_fcs = has("fcs");
    for (int n = 0; n < copies; n++) b.endpoint[1]->rx_queue.push_back(f);
    b.world->run(1000);

    for (int r = 0; r < 16; r++) {
      uint64_t now = drop_count(b, r);
      uint64_t added = now - before[r];
      uint64_t want = r == c.reason ? uint64_t(copies) : 0;
      if (added != want)
        VDL_ERROR("%s: b counted %llu drops as %s, expected %llu (the frames belong under %s)", c.name,
                  (unsigned long long)added, names[r], (unsigned long long)want, names[c.reason]);
      before[r] = now;
    }
    cover(std::string("drop_order_") + names[c.reason]);
  }
  b.drops_expected = 0xFFFF;
  expect_qp(b, 1, b.qp[1].qpn, VDL_QPS_RTS, -1);
  return true;
}

// One QP pair in each of the 8 classes, each side with its own send and receive CQ spread over
// 0 to 63, traffic both ways on a UDP port set by the test. Every frame must carry its QP's class
// in its DSCP and the configured port, and every CQE must come on its QP's own CQ.
bool test_class_spread(Bench& b) {
  if (!b.bring_up()) return false;
  vdl::Rng rng = b.world->rng.fork(7);
  size_t count = size_t(b.opt.num("count", 6));
  if (!b.connect(5, 9)) return false;
  vdl::QpConfig base[2] = {b.qp[0], b.qp[1]};

  std::vector<Lane> lanes(8), backs(8);
  std::map<uint32_t, int> class_of[2];
  for (int c = 0; c < 8; c++) {
    Lane& lane = lanes[size_t(c)];
    if (c == 0) {
      lane.qp[0] = base[0];
      lane.qp[1] = base[1];
    } else {
      for (int s = 0; s < 2; s++) {
        int cq_send = 8 * c + 2 * s, cq_receive = s ? 8 * c + 7 : 8 * c + 1;
        b.host[s]->create_cq(cq_send, 8);
        b.host[s]->create_cq(cq_receive, 8);
        vdl::QpConfig q = base[s];
        q.qpn = uint32_t(s ? 100 + c : 60 + c);
        q.remote_qpn = uint32_t(s ? 60 + c : 100 + c);
        q.src_port = uint16_t(0xC000 + q.qpn);
        q.cls = c;
        q.send_cq = cq_send;
        q.recv_cq = cq_receive;
        q.sq_base = q.rq_base = 0;
        lane.qp[s] = q;
      }
      for (int s = 0; s < 2; s++)
        if (b.host[s]->setup_qp(lane.qp[s]) != VDL_CST_OK) return false;
    }
    for (int s = 0; s < 2; s++) class_of[s][lane.qp[1 - s].qpn] = c;
    use_lane(b, lane);
    lane.flow = make_flow(b, 0, count, rng.fork(1 + uint64_t(c)));
    lane.has_flow = true;
    backs[size_t(c)] = lane;
    backs[size_t(c)].flow = make_flow(b, 1, count, rng.fork(20 + uint64_t(c)));
  }

  // Class in the DSCP and the configured destination port on every frame
  int wrong = 0;
  uint64_t frames_of[2][8] = {};
  uint16_t port[2] = {b.host_config[1].udp_port, b.host_config[0].udp_port};
  b.board.tx_hook = [&](int side, const vdl::Packet& k, uint64_t) {
    auto it = class_of[side].find(k.qpn);
    if (it == class_of[side].end()) return;
    frames_of[side][it->second]++;
    if ((k.tos != uint8_t(it->second * 32 + 2) || k.dst_port != port[side]) && wrong++ < 4)
      VDL_ERROR("side %d sent %s with DSCP and ECN byte %#04x to port %#06x, expected %#04x and port %#06x", side,
                k.describe().c_str(), k.tos, k.dst_port, it->second * 32 + 2, port[side]);
  };
  for (int s = 0; s < 2; s++)
    if (b.endpoint[s]->reg_read(VDL_REG_UDP_PORT) != b.host_config[s].udp_port)
      VDL_ERROR("side %d UDP_PORT reads %#x, expected %#x", s, b.endpoint[s]->reg_read(VDL_REG_UDP_PORT),
                b.host_config[s].udp_port);

  std::vector<Lane*> all;
  for (int c = 0; c < 8; c++) {
    all.push_back(&lanes[size_t(c)]);
    all.push_back(&backs[size_t(c)]);
  }
  bool ok = drive_lanes(b, all, 4000000);
  if (ok) b.quiesce(2000);
  for (int c = 0; c < 8; c++) {
    for (int s = 0; s < 2; s++) {
      if (!frames_of[s][c]) VDL_ERROR("side %d sent no frame of class %d", s, c);
      expect_qp(b, s, lanes[size_t(c)].qp[s].qpn, VDL_QPS_RTS, -1);
    }
    expect_memory(b, lanes[size_t(c)].flow, [](size_t) { return true; });
    expect_memory(b, backs[size_t(c)].flow, [](size_t) { return true; });
  }
  cover("every_class_and_cq");
  return ok;
}

// Register and TAP cases that no traffic test reaches: unknown command codes, QPNs taken modulo
// 1,024, a TICK of 0, unmapped and read-only addresses, the IR capture value and BYPASS. A short
// flow then shows the block still works.
bool test_register_edges(Bench& b) {
  if (!b.bring_up() || !b.connect(5, 9)) return false;
  for (int s = 0; s < 2; s++) {
    Endpoint& e = *b.endpoint[s];
    Host& host = *b.host[s];

    // Unknown command codes are refused and change nothing
    uint32_t before = query_word(b, s, b.qp[s].qpn);
    for (uint32_t code : {0u, 6u, 9u, 15u}) {
      vdl::CommandResult r = host.command(code, {{0, b.qp[s].qpn}});
      if (r.status != VDL_CST_BAD_COMMAND)
        VDL_ERROR("side %d command code %u returned status %u, expected BAD_COMMAND (%u)", s, code, r.status,
                  VDL_CST_BAD_COMMAND);
    }
    if (query_word(b, s, b.qp[s].qpn) != before) VDL_ERROR("side %d: a refused command changed QP %u", s, b.qp[s].qpn);

    // QPN modulo its range
    vdl::CommandResult direct = host.query(b.qp[s].qpn);
    vdl::CommandResult wrapped = host.command(VDL_CMD_QUERY_QP, {{0, b.qp[s].qpn + 1024}});
    for (int i = 0; i < 5; i++)
      if (wrapped.status != direct.status || wrapped.results[i] != direct.results[i])
        VDL_ERROR("side %d QUERY_QP of QPN %u: status %u RES%d %08x, QPN %u gives status %u %08x", s,
                  b.qp[s].qpn + 1024, wrapped.status, i, wrapped.results[i], b.qp[s].qpn, direct.status,
                  direct.results[i]);

    // TICK of 0 stores 1
    uint32_t tick = e.reg_read(VDL_REG_TICK);
    e.reg_write(VDL_REG_TICK, 0);
    uint32_t stored = e.reg_read(VDL_REG_TICK);
    if (stored != 1) VDL_ERROR("side %d TICK reads %u after a write of 0, expected 1", s, stored);
    e.reg_write(VDL_REG_TICK, tick);

    // Unmapped addresses read zero and ignore writes, and read-only registers ignore writes
    for (uint32_t address : {0x000Cu, 0x0038u, 0x0054u, 0x0180u, 0x0FFCu, 0x2000u, 0xFFFCu}) {
      e.reg_write(address, 0xFFFFFFFFu);
      uint32_t seen = e.reg_read(address);
      if (seen) VDL_ERROR("side %d unmapped address %#06x reads %08x after a write", s, address, seen);
    }
    e.reg_write(VDL_REG_ID, 0);
    if (e.reg_read(VDL_REG_ID) != VDL_ID_VALUE) VDL_ERROR("side %d ID changed on a write", s);
    cover("register_edges");

    // TAP: IR capture, BYPASS and IDCODE
    if (!b.rtl(s)) continue;
    TapDriver tap(b, s);
    tap.reset_by_tms();
    Bits ir = tap.shift_ir(kTapIrBypass);
    if (ir[0] != 1 || ir[1] != 0)
      VDL_ERROR("side %d IR capture shifted out %d then %d first, expected 1 then 0", s, ir[0], ir[1]);
    Bits pattern = bits_of(0xB5A3, 16);
    Bits out = tap.shift_dr(pattern);
    bool good = out[0] == 0;
    for (size_t i = 1; i < pattern.size(); i++) good &= out[i] == pattern[i - 1];
    if (!good) VDL_ERROR("side %d BYPASS shifted out %04llx for %04x, expected a one-bit delay with 0 first", s,
                         (unsigned long long)bits_field(out, 0, 16), 0xB5A3u);
    if (tap.read_idcode() != kTapIdcode) VDL_ERROR("side %d IDCODE after BYPASS reads wrong", s);
    cover("tap_bypass");
  }

  vdl::Rng rng = b.world->rng.fork(7);
  Flow f = make_flow(b, 0, size_t(b.opt.num("count", 4)), rng.fork(1));
  bool ok = drive_flows(b, {&f}, 1000000);
  if (ok) b.quiesce(1000);
  expect_memory(b, f, [](size_t) { return true; });
  return ok;
}

// Packets and bytes sent and received per QP (events 0, 1, 32 and 33). The specification leaves
// open which frames they count, so each must lie between the new requests and every frame of the
// QP, and for bytes between their payload and the wire bytes of every frame.
bool test_counter_bounds(Bench& b) {
  if (!b.bring_up() || !b.connect(5, 9)) return false;
  uint32_t qpn[2] = {b.qp[0].qpn, b.qp[1].qpn};
  auto counter = [&](int side, uint32_t event) {
    Endpoint& e = *b.endpoint[side];
    e.reg_write(VDL_REG_CNT_INDEX, VDL_CNT_INDEX_QP(qpn[side], event));
    uint64_t low = e.reg_read(VDL_REG_CNT_LO);
    return low | uint64_t(e.reg_read(VDL_REG_CNT_HI)) << 32;
  };
  const uint32_t events[4] = {0, 1, 32, 33};
  uint64_t start[2][4];
  for (int s = 0; s < 2; s++)
    for (int i = 0; i < 4; i++) start[s][i] = counter(s, events[i]);

  // Low and high bound of each event at each side, from the ports
  struct Tally {
    uint64_t low[4] = {};
    uint64_t high[4] = {};
  } tally[2];
  std::set<uint32_t> delivered[2];
  b.board.tx_hook = [&](int side, const vdl::Packet& k, uint64_t) {
    if (k.qpn != qpn[1 - side]) return;
    uint64_t wire = vdl::wire_bytes(size_t(vdl::kMinFrame) + k.payload.size());
    tally[side].high[0]++;
    tally[side].high[2] += wire;
    if (vdl::is_request(k.opcode) && !(k.flags & vdl::kFlagRetx)) {
      tally[side].low[0]++;
      tally[side].low[2] += k.payload.size();
    }
  };
  b.board.rx_hook = [&](int side, const vdl::Packet& k, uint64_t) {
    if (k.qpn != qpn[side]) return;
    tally[side].high[1]++;
    tally[side].high[3] += vdl::wire_bytes(size_t(vdl::kMinFrame) + k.payload.size());
    if (vdl::is_request(k.opcode) && delivered[side].insert(k.psn).second) {
      tally[side].low[1]++;
      tally[side].low[3] += k.payload.size();
    }
  };

  vdl::Rng rng = b.world->rng.fork(7);
  size_t count = size_t(b.opt.num("count", 12));
  Flow ab = make_flow(b, 0, count, rng.fork(1)), ba = make_flow(b, 1, count, rng.fork(2));
  bool ok = drive_flows(b, {&ab, &ba}, 2000000);
  if (ok) b.quiesce(3000);
  expect_memory(b, ab, [](size_t) { return true; });
  expect_memory(b, ba, [](size_t) { return true; });

  static const char* names[4] = {"packets sent", "packets received", "bytes sent", "bytes received"};
  for (int s = 0; s < 2; s++) {
    for (int i = 0; i < 4; i++) {
      uint64_t seen = counter(s, events[i]) - start[s][i];
      std::printf("side %c QP %u %s: %llu, bounds %llu to %llu\n", s ? 'b' : 'a', qpn[s], names[i],
                  (unsigned long long)seen, (unsigned long long)tally[s].low[i], (unsigned long long)tally[s].high[i]);
      if (seen < tally[s].low[i] || seen > tally[s].high[i])
        VDL_ERROR("side %d QP %u counted %llu %s, outside %llu to %llu", s, qpn[s], (unsigned long long)seen, names[i],
                  (unsigned long long)tally[s].low[i], (unsigned long long)tally[s].high[i]);
    }
  }
  cover("counter_packets_bytes");
  return ok;
}

}  // namespace

bool run_storm_test(const std::string& test, Bench& b, bool* ok) {
  if (test == "error_storm")
    *ok = test_error_storm(b);
  else if (test == "send_too_long")
    *ok = test_send_too_long(b);
  else if (test == "class_spread")
    *ok = test_class_spread(b);
  else if (test == "counter_bounds")
    *ok = test_counter_bounds(b);
  else if (test == "register_edges")
    *ok = test_register_edges(b);
  else if (test == "drop_order")
    *ok = test_drop_order(b);
  else
    return false;
  return true;
}

}  // namespace tb
