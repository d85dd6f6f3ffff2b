// QP pairs side by side in one test, and the steps the error and protection tests share
#pragma once

#include <algorithm>
#include <cstdio>
#include <functional>
#include <vector>

#include "tb_flow.h"
#include "vdl_regs.h"

namespace tb {

// One QP pair and the messages that cross it
struct Lane {
  vdl::QpConfig qp[2];
  Flow flow;
  bool has_flow = false;
};

inline void use_lane(Bench& b, const Lane& lane) {
  b.qp[0] = lane.qp[0];
  b.qp[1] = lane.qp[1];
}

// With connect the lane comes from Bench::connect, which also makes it the bench's current pair.
// Otherwise it copies the current pair's settings onto new QPNs, in class cls (-1 keeps the class).
inline bool open_lane(Bench& b, Lane& lane, uint32_t qpn_a, uint32_t qpn_b, bool connect, int cls = -1) {
  if (connect) {
    if (!b.connect(qpn_a, qpn_b)) return false;
    lane.qp[0] = b.qp[0];
    lane.qp[1] = b.qp[1];
    return true;
  }
  uint32_t qpns[2] = {qpn_a, qpn_b};
  for (int s = 0; s < 2; s++) {
    vdl::QpConfig c = b.qp[s];
    c.qpn = qpns[s];
    c.remote_qpn = qpns[1 - s];
    c.src_port = uint16_t(0xC000 + qpns[s]);
    if (cls >= 0) c.cls = cls;
    c.sq_base = c.rq_base = 0;
    lane.qp[s] = c;
  }
  for (int s = 0; s < 2; s++)
    if (b.host[s]->setup_qp(lane.qp[s]) != VDL_CST_OK) return false;
  return true;
}

inline void post_lane(Bench& b, Lane& lane, size_t limit) {
  if (!lane.has_flow) return;
  vdl::QpConfig saved[2] = {b.qp[0], b.qp[1]};
  use_lane(b, lane);
  post_some(b, lane.flow, limit);
  b.qp[0] = saved[0];
  b.qp[1] = saved[1];
}

// Posting and polling over several lanes; step runs between slices and may post on its own
inline bool drive_lanes(Bench& b, std::vector<Lane*> lanes, uint64_t limit, const std::function<void()>& step = {}) {
  uint64_t stall_limit = uint64_t(b.opt.num("stall_limit", 300000));
  size_t batch = size_t(b.opt.num("batch", 64));
  uint64_t end = b.world->cycle + limit;
  b.board.last_progress = b.world->cycle;
  while (!b.world->stopped) {
    bool all = true;
    for (Lane* lane : lanes) {
      post_lane(b, *lane, batch);
      all &= !lane->has_flow || lane->flow.done();
    }
    if (step) step();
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

inline uint32_t query_word(Bench& b, int side, uint32_t qpn) { return b.host[side]->query(qpn).results[0]; }

// State and, unless cause is negative, error cause
inline void expect_qp(Bench& b, int side, uint32_t qpn, uint32_t state, int cause) {
  uint32_t word = query_word(b, side, qpn);
  uint32_t seen_state = word & 7, seen_cause = (word >> 4) & 15;
  if (seen_state != state || (cause >= 0 && seen_cause != uint32_t(cause)))
    VDL_ERROR("side %d QP %u: state %u cause %u, expected state %u%s%d", side, qpn, seen_state, seen_cause, state,
              cause >= 0 ? " cause " : "", cause);
}

inline bool wait_drained(Bench& b, int side, uint32_t qpn) {
  return b.world->run_until([&] { return (query_word(b, side, qpn) >> 8) & 1; }, 200000, "drained flag");
}

// A send WQE posted by hand, expected to complete on the sender's send CQ
inline uint16_t post_one(Bench& b, const Lane& lane, int from, const SendWqe& w) {
  uint32_t qpn = lane.qp[from].qpn;
  uint16_t index = b.host[from]->post_send(qpn, w);
  static const uint8_t completion[] = {VDL_COP_SEND, VDL_COP_WRITE, VDL_COP_WRITE_IMM, VDL_COP_READ};
  ExpectedCqe e;
  e.opcode = completion[w.opcode & 3];
  e.wqe_index = index;
  e.cq = lane.qp[from].send_cq;
  b.board.expect(from, qpn, false, e);
  b.host[from]->ring_sq(qpn);
  return index;
}

inline void set_pacer(Bench& b, int side, uint32_t qpn, uint32_t rate, uint32_t burst) {
  vdl::CommandResult r = b.host[side]->command(
      VDL_CMD_SET_PACER, {{VDL_SP_ARG_QPN, qpn}, {VDL_SP_ARG_RATE, rate}, {VDL_SP_ARG_BURST, burst}});
  if (r.status != VDL_CST_OK) VDL_ERROR("side %d SET_PACER of QP %u returned status %u", side, qpn, r.status);
}

inline uint32_t responses_of(uint32_t length, uint32_t mtu) { return std::max<uint32_t>(1, (length + mtu - 1) / mtu); }

}  // namespace tb
