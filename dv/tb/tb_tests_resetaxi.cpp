// Top-level tests of AXI error responses to host transfers that a move to RESET left in flight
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

// The new connection's PSNs lie half the PSN space away from the old ones, and a little more, so
// that the connection after next does not take the first one's PSNs
constexpr uint32_t kFar = 0x800000;
constexpr uint32_t kStep = 0x1000;

// Pages, page lists and regions these tests place themselves, away from the host driver's
uint64_t g_pages = 0xF00000000ull;
uint32_t g_region = 3000;

uint64_t fresh_pages(uint64_t bytes) {
  uint64_t base = g_pages;
  g_pages += (bytes + 4095) / 4096 * 4096;
  return base;
}

// A region of 4 KB pages whose page list and pages the test knows, so that their reads can be held
struct Listed {
  Buffer region;
  uint64_t list = 0;
  uint64_t list_bytes = 0;
  uint64_t pages_low = 0, pages_high = 0;
};

Listed listed_region(Bench& b, int side, uint64_t length, uint32_t rights, bool writable, bool random_data) {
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
  l.pages_low = fresh_pages(4096 * pages);
  l.pages_high = l.pages_low + 4096 * pages;
  for (uint64_t i = 0; i < pages; i++) r.pages.push_back(l.pages_low + 4096 * i);
  l.list = fresh_pages(4096);
  l.list_bytes = (8 * pages + 63) / 64 * 64;
  vdl::Memory& memory = b.endpoint[side]->memory();
  for (size_t i = 0; i < r.pages.size(); i++) memory.write64(l.list + 8 * i, r.pages[i]);
  if (random_data) memory.fill_random(l.pages_low, 4096 * pages, b.world->rng.next());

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
  if (writable) b.board.allow_writes(side, l.pages_low, l.pages_high);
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

// Lowest and highest page of a region, for a hold on its data
std::pair<uint64_t, uint64_t> page_span(const Buffer& r) {
  uint64_t low = UINT64_MAX, high = 0;
  for (const vdl::Segment& s : r.translate(r.va, r.length)) {
    low = std::min(low, s.phys);
    high = std::max(high, s.phys + s.length);
  }
  return {low, high};
}

// The bytes of a range as they are now must still be there at the end
void expect_unchanged(Bench& b, int side, const Buffer& region) {
  for (const vdl::Segment& s : region.translate(region.va, region.length))
    b.board.expect_bytes(side, s.phys, b.endpoint[side]->memory().read(s.phys, s.length));
}

// A placement write into a buffer of a's old connection must have been requested (its AW
// handshake) before the move to RESET completed, and one requested earlier may still land later.
// The RTL port reports when each write was requested. The model, which has no such port, writes at
// once, so there its old buffers must simply stay as they are.
struct OldBuffers {
  struct Range {
    uint64_t low, high, reset_at;
  };
  std::vector<Range> ranges;
  int late = 0;
};

void watch_old_writes(Bench& b, OldBuffers& old) {
  b.board.requested_write_hook = [&old](int side, uint64_t address, uint64_t length, uint64_t requested_at) {
    if (side != 0) return;
    for (const OldBuffers::Range& r : old.ranges) {
      if (!(address < r.high && r.low < address + length) || requested_at <= r.reset_at) continue;
      if (old.late++ < 3)
        VDL_ERROR("a wrote %llu bytes at %#llx of the old connection's buffer, requested %llu cycles after "
                  "MODIFY_QP to RESET completed",
                  (unsigned long long)length, (unsigned long long)address,
                  (unsigned long long)(requested_at - r.reset_at));
      return;
    }
  };
}

void close_old_buffers(Bench& b, OldBuffers& old, const std::vector<Buffer>& buffers) {
  for (const Buffer& r : buffers) {
    if (!b.rtl(0)) {
      expect_unchanged(b, 0, r);
      continue;
    }
    for (const vdl::Segment& s : r.translate(r.va, r.length))
      old.ranges.push_back({s.phys, s.phys + s.length, b.world->cycle});
  }
}

// Destination bytes must equal the source bytes as they are now
void expect_copy(Bench& b, int to, const Buffer& dst, uint64_t dst_va, int from, const Buffer& src, uint64_t src_va,
                 uint32_t length) {
  vdl::Bytes data = src.read(b.endpoint[from]->memory(), src_va, length);
  uint64_t at = 0;
  for (const vdl::Segment& s : dst.translate(dst_va, length)) {
    b.board.expect_bytes(to, s.phys, vdl::Bytes(data.begin() + long(at), data.begin() + long(at + s.length)));
    at += s.length;
  }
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

// A receive WQE of one side, expected on its receive CQ
uint16_t post_receive(Bench& b, const Lane& lane, int side, const Buffer& buffer, uint32_t capacity,
                      uint32_t length) {
  uint32_t qpn = lane.qp[side].qpn;
  RecvWqe r;
  r.addr = buffer.va;
  r.length = capacity;
  r.lkey = buffer.key;
  uint16_t index = b.host[side]->post_recv(qpn, r);
  b.board.receive_ranges(side, qpn, index, buffer.translate(buffer.va, length));
  ExpectedCqe e;
  e.opcode = VDL_COP_RECV;
  e.wqe_index = index;
  e.cq = lane.qp[side].recv_cq;
  e.check_length = true;
  e.byte_len = length;
  b.board.expect(side, qpn, true, e);
  b.host[side]->ring_rq(qpn);
  return index;
}

// MODIFY_QP words that take a QP from RESET to INIT with every group
std::map<int, uint32_t> init_words(const vdl::QpConfig& c) {
  return {{VDL_MQ_ARG_QPN, c.qpn},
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
          {VDL_MQ_ARG_RECV_PSN, c.recv_psn}};
}

// A QP pair on new QPNs with the bench pair's settings. b's QP goes to RTS and a's to state, where
// INIT takes a command of its own because the driver's setup goes on to RTR.
bool open_pair(Bench& b, Lane& lane, uint32_t qpn_a, uint32_t qpn_b, uint32_t state, uint32_t psn_flip = 0) {
  uint32_t qpns[2] = {qpn_a, qpn_b};
  for (int s = 0; s < 2; s++) {
    vdl::QpConfig c = b.qp[s];
    c.qpn = qpns[s];
    c.remote_qpn = qpns[1 - s];
    c.src_port = uint16_t(0xC000 + qpns[s]);
    c.sq_base = c.rq_base = 0;
    c.send_psn = (c.send_psn ^ psn_flip) & vdl::kPsnMask;
    c.recv_psn = (c.recv_psn ^ psn_flip) & vdl::kPsnMask;
    lane.qp[s] = c;
  }
  if (b.host[1]->setup_qp(lane.qp[1]) != VDL_CST_OK) return false;
  if (state != VDL_QPS_INIT) return b.host[0]->setup_qp(lane.qp[0], state) == VDL_CST_OK;

  vdl::QpConfig& c = lane.qp[0];
  c.sq_base = fresh_pages(64ull << c.sq_log);
  c.rq_base = fresh_pages(32ull << c.rq_log);
  vdl::CommandResult r = b.host[0]->command(VDL_CMD_MODIFY_QP, init_words(c));
  if (r.status != VDL_CST_OK || (r.results[0] & 7) != VDL_QPS_INIT) {
    VDL_ERROR("side a MODIFY_QP %u RESET to INIT returned status %u, state %u", c.qpn, r.status, r.results[0] & 7);
    return false;
  }
  b.host[0]->qps[c.qpn] = c;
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
        "the flush completions");
    if (!polled) return false;
    if (b.host[side]->modify_state(qpn, VDL_QPS_RESET) != VDL_CST_OK) return false;
  }
  b.board.reopen(side, qpn);
  return true;
}

// Until every expected completion is in, with a stall limit for a hang
bool settle(Bench& b, const char* what) {
  uint64_t start = b.world->cycle;
  uint64_t stall = uint64_t(b.opt.num("stall_limit", 20000));
  uint64_t limit = uint64_t(b.opt.num("settle_limit", 200000));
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

// Holds at a's host port. A kind whose transfer the specification does not require in INIT or
// RTR may have nothing caught, and then nothing is answered.
struct Holds {
  RtlEndpointBase* port = nullptr;
  std::vector<int> ids;
  std::vector<std::string> names;
  std::vector<bool> answered;
  std::vector<uint64_t> caught_at;
  int answered_count = 0;
  int64_t answer_in_command = -1;  // answer this many cycles after the next watched command is written
  bool answered_in_command = false;

  void add(uint64_t low, uint64_t high, bool read, const char* name) {
    if (!port) return;
    ids.push_back(port->hold_next(low, high, read));
    names.push_back(name);
    answered.push_back(false);
    caught_at.push_back(0);
  }
  int caught_count() const {
    int count = 0;
    for (int id : ids) count += port->caught(id);
    return count;
  }
  bool any_caught() const {
    for (int id : ids)
      if (port->caught(id)) return true;
    return false;
  }
  void note(uint64_t cycle) {
    for (size_t i = 0; i < ids.size(); i++)
      if (!caught_at[i] && port->caught(ids[i])) caught_at[i] = cycle;
  }
  // Answer every caught transfer not yet answered
  void answer(uint8_t response, uint64_t cycle) {
    note(cycle);
    for (size_t i = 0; i < ids.size(); i++) {
      if (answered[i] || !port->caught(ids[i])) continue;
      port->answer(ids[i], response);
      answered[i] = true;
      answered_count++;
    }
  }
  // Holds never caught are given OKAY, so that they catch nothing later
  void disarm() {
    for (size_t i = 0; i < ids.size(); i++)
      if (!port->caught(ids[i])) port->answer(ids[i], 0);
  }
  std::string describe() const {
    std::string out;
    for (size_t i = 0; i < ids.size(); i++) {
      if (!out.empty()) out += ", ";
      out += names[i];
      out += port->caught(ids[i]) ? " caught" : " not issued";
    }
    return out.empty() ? "no holds" : out;
  }
};

// A MODIFY_QP of a's QP. One still BUSY after limit cycles while transfers are held is an error, and
// they are then answered so that the run can go on.
bool watched_issue(Bench& b, uint32_t state, Holds& holds, uint8_t response, const char* what, uint64_t* took) {
  uint64_t limit = uint64_t(b.opt.num("command_limit", 20000));
  Endpoint& port = *b.endpoint[0];
  uint64_t start = b.world->cycle;
  port.reg_write(VDL_REG_CMD, VDL_CMD_MODIFY_QP);
  bool released = false;
  uint32_t status = 0;
  while (true) {
    status = port.reg_read(VDL_REG_CMD_STATUS);
    if (!(status & VDL_CMD_BUSY)) break;
    if (b.world->stopped) return false;
    uint64_t waited = b.world->cycle - start;
    if (holds.answer_in_command >= 0 && waited >= uint64_t(holds.answer_in_command)) {
      int before = holds.answered_count;
      holds.answer(response, b.world->cycle);
      holds.answered_in_command = holds.answered_count > before;
      holds.answer_in_command = -1;
    }
    if (waited > limit && !released) {
      VDL_ERROR("MODIFY_QP %s still BUSY %llu cycles after it was written, while a's host holds %s", what,
                (unsigned long long)waited, holds.describe().c_str());
      holds.answer(response, b.world->cycle);
      released = true;
    }
    if (waited > 2 * limit) {
      VDL_ERROR("watchdog: MODIFY_QP %s did not complete within %llu cycles", what, (unsigned long long)(2 * limit));
      b.world->stopped = true;
      return false;
    }
  }
  if (took) *took = b.world->cycle - start;
  uint32_t word = port.reg_read(VDL_REG_CMD_RES(0));
  if ((status & 15) != VDL_CST_OK || (word & 7) != state) {
    VDL_ERROR("MODIFY_QP %s returned status %u and state %u", what, status & 15, word & 7);
    return false;
  }
  return true;
}

bool watched_modify(Bench& b, const std::map<int, uint32_t>& args, uint32_t state, Holds& holds, uint8_t response,
                    const char* what, uint64_t* took = nullptr) {
  b.host[0]->stage(args);
  return watched_issue(b, state, holds, response, what, took);
}

std::map<int, uint32_t> reset_words(uint32_t qpn) {
  return {{VDL_MQ_ARG_QPN, qpn}, {VDL_MQ_ARG_MASK, VDL_MQ_STATE}, {VDL_MQ_ARG_STATE, VDL_QPS_RESET}};
}

bool reset_qp(Bench& b, uint32_t qpn, Holds& holds, uint8_t response, uint64_t* took) {
  if (!watched_modify(b, reset_words(qpn), VDL_QPS_RESET, holds, response, "of a's QP to RESET", took)) return false;
  b.host[0]->forget_rings(qpn);
  return true;
}

// a's QP from RESET to RTS, each command watched as above. With same_rings it keeps its ring
// addresses, so that a late answer to an old ring read meets the new connection's ring lines.
bool setup_watched(Bench& b, vdl::QpConfig& c, Holds& holds, uint8_t response, uint32_t last_state) {
  if (!b.opt.num("same_rings", 0)) {
    c.sq_base = fresh_pages(64ull << c.sq_log);
    c.rq_base = fresh_pages(32ull << c.rq_log);
  }
  holds.answer_in_command = b.opt.num("answer_in_init", -1);
  bool done = watched_modify(b, init_words(c), VDL_QPS_INIT, holds, response, "of a's QP from RESET to INIT");
  holds.answer_in_command = -1;
  if (!done) return false;
  for (uint32_t state : {VDL_QPS_RTR, VDL_QPS_RTS}) {
    if (state > last_state) break;
    std::map<int, uint32_t> args = {
        {VDL_MQ_ARG_QPN, c.qpn}, {VDL_MQ_ARG_MASK, VDL_MQ_STATE}, {VDL_MQ_ARG_STATE, state}};
    const char* what = state == VDL_QPS_RTR ? "of a's QP from INIT to RTR" : "of a's QP from RTR to RTS";
    if (!watched_modify(b, args, state, holds, response, what)) return false;
  }
  b.host[0]->qps[c.qpn] = c;
  b.host[0]->forget_rings(c.qpn);
  b.board.track_qp(0, c.qpn, c.remote_qpn, c.send_psn, c.mtu());
  return true;
}

// Both ends set up again to RTS with new PSNs. a's QP must be in RESET.
bool reconnect(Bench& b, Lane& lane, Holds& holds, uint8_t response, uint32_t last_state = VDL_QPS_RTS) {
  if (!retire(b, 1, lane.qp[1].qpn)) return false;
  b.board.reopen(0, lane.qp[0].qpn);
  lane.qp[0].send_psn = (lane.qp[0].send_psn + kFar + kStep) & vdl::kPsnMask;
  lane.qp[1].send_psn = (lane.qp[1].send_psn + kFar + kStep) & vdl::kPsnMask;
  lane.qp[0].recv_psn = lane.qp[1].send_psn;
  lane.qp[1].recv_psn = lane.qp[0].send_psn;
  lane.qp[1].sq_base = lane.qp[1].rq_base = 0;
  if (b.host[1]->setup_qp(lane.qp[1]) != VDL_CST_OK) return false;
  return setup_watched(b, lane.qp[0], holds, response, last_state);
}

// What the error reports of a's host show: IRQ_STATUS and ERR_QP
struct Reports {
  uint32_t irq = 0;
  uint32_t err_qp = 0;
};

Reports read_reports(Bench& b) {
  Reports r;
  r.irq = b.endpoint[0]->reg_read(VDL_REG_IRQ_STATUS);
  r.err_qp = b.endpoint[0]->reg_read(VDL_REG_ERR_QP);
  return r;
}

// Neither QP_ERROR nor a new ERR_QP may come from a transfer of a connection the QP has left
void check_no_report(Bench& b, const Reports& before, const char* when) {
  Reports now = read_reports(b);
  if (now.irq & VDL_IRQ_QP_ERROR)
    VDL_ERROR("IRQ_STATUS %#x %s: QP_ERROR is set, while no QP entered ERROR", now.irq, when);
  if (now.irq & VDL_IRQ_AXI_ERROR)
    VDL_ERROR("IRQ_STATUS %#x %s: AXI_ERROR is set by an error of a connection the QP has left", now.irq, when);
  if (now.err_qp != before.err_qp)
    VDL_ERROR("ERR_QP %#x %s, was %#x: no QP entered ERROR", now.err_qp, when, before.err_qp);
}

// Traffic of the new connection in both directions, through page-list regions at a: a's WRITE and
// SEND to b, and b's WRITE, SEND and READ to a. The regions are written before the old work starts,
// because WRITE_REGION waits for the page-list reads and placement writes under way, the held one
// included.
struct NewWork {
  uint32_t write_length = 0, send_length = 0, read_length = 0;
  Listed a_src, a_dst, a_recv, a_read;
  Buffer b_dst, b_recv, b_src, b_sink;
};

NewWork prepare_new_work(Bench& b) {
  NewWork n;
  n.write_length = uint32_t(b.opt.num("new_write", 2500));
  n.send_length = uint32_t(b.opt.num("new_send", 900));
  n.read_length = uint32_t(b.opt.num("new_read", 1500));
  n.a_src = listed_region(b, 0, n.write_length + n.send_length + 256, VDL_RIGHT_LOCAL_READ, false, true);
  n.a_dst = listed_region(b, 0, n.write_length + 256, VDL_RIGHT_REMOTE_WRITE | VDL_RIGHT_LOCAL_WRITE, true, false);
  n.a_recv = listed_region(b, 0, n.send_length + 256, VDL_RIGHT_LOCAL_WRITE, true, false);
  n.a_read = listed_region(b, 0, n.read_length + 256, VDL_RIGHT_REMOTE_READ, false, true);
  n.b_dst = sink_region(b, 1, n.write_length + 256, VDL_RIGHT_REMOTE_WRITE | VDL_RIGHT_LOCAL_WRITE);
  n.b_recv = sink_region(b, 1, n.send_length + 256, VDL_RIGHT_LOCAL_WRITE);
  n.b_src = source_region(b, 1, n.write_length + n.send_length + 256, VDL_RIGHT_LOCAL_READ);
  n.b_sink = sink_region(b, 1, n.read_length + 256, VDL_RIGHT_LOCAL_WRITE);
  return n;
}

// Without expect_data the work may fail and nothing of it is checked in memory
void post_new_work(Bench& b, const Lane& lane, const NewWork& n, bool expect_data) {
  const Buffer& a_src = n.a_src.region;
  post_receive(b, lane, 1, n.b_recv, n.send_length + 256, n.send_length);
  post_one(b, lane, 0, wqe(VDL_WOP_WRITE, n.write_length, a_src, a_src.va, &n.b_dst, n.b_dst.va));
  post_one(b, lane, 0, wqe(VDL_WOP_SEND, n.send_length, a_src, a_src.va + n.write_length));
  if (expect_data) {
    expect_copy(b, 1, n.b_dst, n.b_dst.va, 0, a_src, a_src.va, n.write_length);
    expect_copy(b, 1, n.b_recv, n.b_recv.va, 0, a_src, a_src.va + n.write_length, n.send_length);
  }

  const Buffer& a_dst = n.a_dst.region;
  const Buffer& a_recv = n.a_recv.region;
  const Buffer& a_read = n.a_read.region;
  post_receive(b, lane, 0, a_recv, n.send_length + 256, n.send_length);
  post_one(b, lane, 1, wqe(VDL_WOP_WRITE, n.write_length, n.b_src, n.b_src.va, &a_dst, a_dst.va));
  post_one(b, lane, 1, wqe(VDL_WOP_SEND, n.send_length, n.b_src, n.b_src.va + n.write_length));
  post_one(b, lane, 1, wqe(VDL_WOP_READ, n.read_length, n.b_sink, n.b_sink.va, &a_read, a_read.va));
  if (!expect_data) return;
  expect_copy(b, 0, a_dst, a_dst.va, 1, n.b_src, n.b_src.va, n.write_length);
  expect_copy(b, 0, a_recv, a_recv.va, 1, n.b_src, n.b_src.va + n.write_length, n.send_length);
  expect_copy(b, 1, n.b_sink, n.b_sink.va, 0, a_read, a_read.va, n.read_length);
}

// The new connection's own transfer of the same kind, which an error must still fail
void hold_new_transfer(Holds& holds, const std::string& kind, const std::string& op, const vdl::QpConfig& c,
                       const NewWork& n) {
  if (kind == "sq") {
    holds.add(c.sq_base, c.sq_base + (64ull << c.sq_log), true, "new SQ ring read");
  } else if (kind == "pgl_send") {
    holds.add(n.a_src.list, n.a_src.list + n.a_src.list_bytes, true, "new source page-list read");
  } else if (kind == "rwqe") {
    holds.add(c.rq_base, c.rq_base + (32ull << c.rq_log), true, "new receive WQE read");
  } else if (kind == "pgl_recv") {
    holds.add(n.a_recv.list, n.a_recv.list + n.a_recv.list_bytes, true, "new receive buffer page-list read");
  } else if (kind == "rdresp") {
    holds.add(n.a_read.pages_low, n.a_read.pages_high, true, "new READ response payload read");
  } else if (op == "send") {
    holds.add(n.a_recv.pages_low, n.a_recv.pages_high, false, "new SEND placement write");
  } else {
    holds.add(n.a_dst.pages_low, n.a_dst.pages_high, false, "new WRITE placement write");
  }
}

// The old connection's work of one kind, with its transfer held at a's host. A send-side kind ends
// with a's doorbell, the others with b's request posted.
void start_old_work(Bench& b, const Lane& lane, const std::string& kind, const std::string& op, bool control,
                    uint32_t length, Holds& holds, std::vector<Buffer>& old_a, std::vector<Buffer>& old_b) {
  if (kind == "sq" || kind == "pgl_send") {
    Buffer dst = sink_region(b, 1, length + 256, VDL_RIGHT_REMOTE_WRITE | VDL_RIGHT_LOCAL_WRITE);
    old_b.push_back(dst);
    uint64_t ring = lane.qp[0].sq_base, ring_bytes = 64ull << lane.qp[0].sq_log;
    if (kind == "sq") {
      Buffer src = source_region(b, 0, length + 256, VDL_RIGHT_LOCAL_READ);
      holds.add(ring, ring + ring_bytes, true, "SQ ring read");
      post_one(b, lane, 0, wqe(VDL_WOP_WRITE, length, src, src.va, &dst, dst.va));
    } else {
      Listed src = listed_region(b, 0, length + 256, VDL_RIGHT_LOCAL_READ, false, true);
      holds.add(src.list, src.list + src.list_bytes, true, "source page-list read");
      post_one(b, lane, 0, wqe(VDL_WOP_WRITE, length, src.region, src.region.va, &dst, dst.va));
    }
  } else {
    Buffer peer_src = source_region(b, 1, length + 256, VDL_RIGHT_LOCAL_READ);
    uint64_t ring = lane.qp[0].rq_base, ring_bytes = 32ull << lane.qp[0].rq_log;
    if (kind == "rwqe") {
      Buffer buffer = sink_region(b, 0, length + 256, VDL_RIGHT_LOCAL_WRITE);
      old_a.push_back(buffer);
      holds.add(ring, ring + ring_bytes, true, "receive WQE read");
      post_receive(b, lane, 0, buffer, length + 256, length);
      post_one(b, lane, 1, wqe(VDL_WOP_SEND, length, peer_src, peer_src.va));
    } else if (kind == "pgl_recv") {
      Listed buffer = listed_region(b, 0, length + 256, VDL_RIGHT_LOCAL_WRITE, true, false);
      old_a.push_back(buffer.region);
      holds.add(buffer.list, buffer.list + buffer.list_bytes, true, "receive buffer page-list read");
      post_receive(b, lane, 0, buffer.region, length + 256, length);
      post_one(b, lane, 1, wqe(VDL_WOP_SEND, length, peer_src, peer_src.va));
    } else if (kind == "rdresp") {
      Listed source = listed_region(b, 0, length + 256, VDL_RIGHT_REMOTE_READ, false, true);
      Buffer sink = sink_region(b, 1, length + 256, VDL_RIGHT_LOCAL_WRITE);
      old_b.push_back(sink);
      if (!control) holds.add(source.list, source.list + source.list_bytes, true, "source page-list read");
      holds.add(source.pages_low, source.pages_high, true, "READ response payload read");
      post_one(b, lane, 1, wqe(VDL_WOP_READ, length, sink, sink.va, &source.region, source.region.va));
    } else if (op == "send") {
      Buffer buffer = sink_region(b, 0, length + 256, VDL_RIGHT_LOCAL_WRITE);
      old_a.push_back(buffer);
      std::pair<uint64_t, uint64_t> span = page_span(buffer);
      holds.add(span.first, span.second, false, "SEND placement write");
      post_receive(b, lane, 0, buffer, length + 256, length);
      post_one(b, lane, 1, wqe(VDL_WOP_SEND, length, peer_src, peer_src.va));
    } else {
      Buffer dst = sink_region(b, 0, length + 256, VDL_RIGHT_REMOTE_WRITE | VDL_RIGHT_LOCAL_WRITE);
      old_a.push_back(dst);
      std::pair<uint64_t, uint64_t> span = page_span(dst);
      holds.add(span.first, span.second, false, "WRITE placement write");
      post_one(b, lane, 1, wqe(VDL_WOP_WRITE, length, peer_src, peer_src.va, &dst, dst.va));
    }
  }

}

// The move to RESET swept over its delay from a's doorbell (send-side kinds) or from the arrival of
// b's request at a (the others), with the transfer held and answered with an error as soon as the
// command has completed. Each step must leave a's QP in RESET with cause OK and no report. The QP
// is then set up once more and carries the new connection's traffic.
bool sweep_reset_axierr(Bench& b, const std::string& kind, const std::string& op, uint32_t state, uint8_t response) {
  RtlEndpointBase* port = b.rtl(0);
  uint64_t first = uint64_t(b.opt.num("first", 0));
  uint64_t step = uint64_t(b.opt.num("step", 3));
  int steps = int(b.opt.num("steps", 12));
  uint64_t quiet = uint64_t(b.opt.num("quiet", 500));
  int64_t latency_low = b.opt.num("lat_min", 20), latency_high = b.opt.num("lat_max", 200);
  uint32_t length = uint32_t(b.opt.num("length", 1200));
  uint64_t catch_limit = uint64_t(b.opt.num("catch_limit", 20000));
  bool send_side = kind == "sq" || kind == "pgl_send";
  const uint32_t qpn = 5, peer = 9;
  b.drops_expected |= 1u << vdl::kDropQpState;
  b.endpoint[0]->reg_write(VDL_REG_IRQ_STATUS, 0xFFFFFFFFu);
  Reports before = read_reports(b);
  NewWork fresh = prepare_new_work(b);

  // No CQE of a's QP between a move to RESET and the next setup, and only OK ones after the last
  bool renewed = false, moved = false;
  int bad_cqes = 0;
  b.board.cqe_hook = [&](int side, int, const Cqe& e) {
    if (side != 0 || e.qpn != qpn || !moved || (renewed && e.status == VDL_ST_OK)) return;
    if (bad_cqes++ < 3)
      VDL_ERROR("a's QP %u wrote CQE opcode %u status %u index %u during the sweep", qpn, e.opcode, e.status,
                e.wqe_index);
  };
  int arrived = 0;
  b.board.rx_hook = [&](int side, const vdl::Packet& k, uint64_t) {
    if (side == 0 && k.qpn == qpn && vdl::is_request(k.opcode)) arrived++;
  };
  OldBuffers old_buffers;
  watch_old_writes(b, old_buffers);

  Lane lane;
  int failed_steps = 0, held_steps = 0, done_steps = 0;
  uint64_t failed_delay = 0;
  for (int i = 0; i < steps && !b.world->stopped; i++) {
    uint64_t delay = first + step * uint64_t(i);
    if (!open_pair(b, lane, qpn, peer, state, (i & 1) ? kFar : 0)) return false;
    moved = false;
    b.board.allow_error(1, peer);
    Holds holds;
    holds.port = port;
    std::vector<Buffer> old_a, old_b;
    arrived = 0;
    start_old_work(b, lane, kind, op, false, length, holds, old_a, old_b);
    b.host[0]->stage(reset_words(qpn));
    if (!send_side && !b.world->run_until([&] { return arrived > 0; }, catch_limit, "b's request at a")) return false;

    // RESET at the chosen delay, then the error at once
    b.world->run(delay);
    if (!watched_issue(b, VDL_QPS_RESET, holds, response, "of a's QP to RESET", nullptr)) return false;
    b.host[0]->poll();
    moved = true;
    b.host[0]->forget_rings(qpn);
    b.board.reopen(0, qpn);
    close_old_buffers(b, old_buffers, old_a);
    for (const Buffer& r : old_b) expect_unchanged(b, 1, r);
    bool held = port && holds.any_caught();
    held_steps += held;
    uint64_t quiet_end = b.world->cycle + quiet;
    while (b.world->cycle < quiet_end && !b.world->stopped) {
      if (port) holds.answer(response, b.world->cycle);
      b.world->run(16);
    }
    if (port) holds.disarm();

    uint32_t word = query_word(b, 0, qpn);
    Reports now = read_reports(b);
    bool bad = (word & 7) != VDL_QPS_RESET || ((word >> 4) & 15) != VDL_ST_OK ||
               (now.irq & (VDL_IRQ_QP_ERROR | VDL_IRQ_AXI_ERROR)) || now.err_qp != before.err_qp;
    if (bad) {
      failed_steps++;
      VDL_ERROR("RESET %llu cycles after the %s: a's QP %u shows state %u cause %u, IRQ_STATUS %#x, ERR_QP %#x "
                  "(%s), expected RESET with cause OK and no report",
                (unsigned long long)delay, send_side ? "doorbell" : "request's arrival", qpn, word & 7,
                (word >> 4) & 15, now.irq, now.err_qp, port ? holds.describe().c_str() : "model");
      failed_delay = delay;
      break;
    }
    if (!retire(b, 1, peer)) return false;
    done_steps++;
  }
  std::string outcome = failed_steps ? ", a's QP left RESET at the delay of " + std::to_string(failed_delay) : "";
  std::printf("%s: %s swept over %d of %d delays from %llu cycles in steps of %llu, host read latency %lld to %lld, "
              "the transfer held at %d of the moves%s\n",
              b.name.c_str(), kind.c_str(), done_steps, steps, (unsigned long long)first, (unsigned long long)step,
              (long long)latency_low, (long long)latency_high, held_steps, outcome.c_str());
  if (failed_steps || b.world->stopped) return false;

  // One more setup, with the new connection's traffic
  if (!open_pair(b, lane, qpn, peer, VDL_QPS_RTS, (steps & 1) ? kFar : 0)) return false;
  renewed = true;
  post_new_work(b, lane, fresh, true);
  bool ok = settle(b, "the new connection's traffic after the sweep");
  expect_qp(b, 0, qpn, VDL_QPS_RTS, VDL_ST_OK);
  check_no_report(b, before, "after the sweep");
  return ok;
}

bool test_reset_axierr(Bench& b) {
  if (!b.bring_up() || !b.connect(20, 120)) return false;
  RtlEndpointBase* port = b.rtl(0);
  std::string kind = b.opt.str("kind", "sq");
  std::string run = b.opt.str("run", "late");
  std::string from = b.opt.str("from", "rtr");
  std::string op = b.opt.str("op", "write");
  uint8_t response = uint8_t(b.opt.num("resp", 2));
  uint64_t catch_limit = uint64_t(b.opt.num("catch_limit", 20000));
  uint64_t wait = uint64_t(b.opt.num("wait", 1500));
  uint64_t answer_after = uint64_t(b.opt.num("answer_after", 200));
  uint64_t quiet = uint64_t(b.opt.num("quiet", 4000));
  uint32_t length = uint32_t(b.opt.num("length", 2000));
  const char* kinds[] = {"sq", "pgl_send", "rwqe", "pgl_recv", "rdresp", "place", "mixed"};
  if (std::find(std::begin(kinds), std::end(kinds), kind) == std::end(kinds)) {
    VDL_ERROR("--kind is sq, pgl_send, rwqe, pgl_recv, rdresp, place or mixed, not %s", kind.c_str());
    return false;
  }
  bool mixed = kind == "mixed";
  if (mixed && run != "late" && run != "setup") {
    VDL_ERROR("--kind=mixed is for a late or setup run");
    return false;
  }
  if (run != "late" && run != "setup" && run != "control" && run != "sweep") {
    VDL_ERROR("--run is late, setup, control or sweep, not %s", run.c_str());
    return false;
  }
  if (response != 2 && response != 3) {
    VDL_ERROR("--resp is 2 (SLVERR) or 3 (DECERR), not %u", response);
    return false;
  }
  bool control = run == "control";
  bool send_side = kind == "sq" || kind == "pgl_send";
  uint32_t state = from == "init" ? VDL_QPS_INIT : from == "rts" ? VDL_QPS_RTS : VDL_QPS_RTR;
  if (!send_side && state == VDL_QPS_INIT) {
    VDL_ERROR("--kind=%s receives a request of b, so a's QP starts in RTR or RTS", kind.c_str());
    return false;
  }
  if (!control && state == VDL_QPS_RTS) {
    VDL_ERROR("--from=rts is for a control only, because RTS cannot move to RESET");
    return false;
  }
  // The specification grants READ responses in RTS only, and does not say whether a send WQE is
  // translated before RTS, so these two may have nothing in flight at the move
  bool required = !(kind == "pgl_send" && state != VDL_QPS_RTS) && !(kind == "rdresp" && state != VDL_QPS_RTS);
  // A run whose new connection then gets an error of its own, which must fail it, after or
  // before the old transfer's error
  bool new_error = b.opt.num("new_error", 0) != 0;
  bool new_first = b.opt.num("new_first", 0) != 0;
  int resets = int(b.opt.num("resets", 1));
  if (resets != 1 && run != "setup") {
    VDL_ERROR("--resets is for a setup run");
    return false;
  }
  if (new_error && run != "setup") {
    VDL_ERROR("--new_error is for a setup run");
    return false;
  }
  if (new_error && !port) {
    VDL_ERROR("the reference model answers no host transfer of kind %s with an AXI error, so the new connection's "
              "error cannot run on it",
              kind.c_str());
    return false;
  }
  if (control && !port) {
    VDL_ERROR("the reference model answers no host transfer of kind %s with an AXI error, so the control cannot "
              "run on it",
              kind.c_str());
    return false;
  }

  if (run == "sweep") return sweep_reset_axierr(b, kind, op, state, response);

  Lane lane;
  if (!open_pair(b, lane, 5, 9, state)) return false;
  uint32_t qpn = lane.qp[0].qpn, peer = lane.qp[1].qpn;
  b.board.allow_error(1, peer);
  if (control) b.board.allow_error(0, qpn);
  b.drops_expected |= 1u << vdl::kDropQpState;
  // A response whose payload read failed may leave with a bad trailer, which the model drops
  if (kind == "rdresp" && control) {
    b.inverted_at_least = true;
    b.drops_expected |= 1u << vdl::kDropCrc;
  }

  // Start clean: IRQ_STATUS is write-one-to-clear
  b.endpoint[0]->reg_write(VDL_REG_IRQ_STATUS, 0xFFFFFFFFu);
  Reports before = read_reports(b);

  // Data frames of a's QP after the reset must be the new connection's, by PSN
  bool armed = false, renewed = false;
  uint64_t armed_at = 0;
  int stale = 0;
  b.board.tx_hook = [&](int side, const vdl::Packet& k, uint64_t cycle) {
    if (side != 0 || k.qpn != peer || vdl::is_ack_or_nak(k.opcode) || !armed) return;
    bool fits = vdl::is_read_response(k.opcode) ? psn_diff(k.psn, lane.qp[1].send_psn) < 64
                                                : psn_diff(k.psn, lane.qp[0].send_psn) < 64;
    if (renewed && fits) return;
    if (stale++ < 5)
      VDL_ERROR("a sent %s of the old connection %llu cycles after MODIFY_QP to RESET completed",
                k.describe().c_str(), (unsigned long long)(cycle - armed_at));
  };
  // After the reset only OK CQEs of the new connection's own WQEs may come
  int old_cqes = 0;
  b.board.cqe_hook = [&](int side, int, const Cqe& e) {
    if (side != 0 || e.qpn != qpn || !armed) return;
    if (renewed && (e.status == VDL_ST_OK || new_error)) return;
    if (old_cqes++ < 3)
      VDL_ERROR("a's QP %u wrote CQE opcode %u status %u index %u %llu cycles after MODIFY_QP to RESET completed%s",
                qpn, e.opcode, e.status, e.wqe_index, (unsigned long long)(b.world->cycle - armed_at),
                renewed ? ", on the new connection" : "");
  };

  OldBuffers old_buffers;
  watch_old_writes(b, old_buffers);

  // The old work and its held transfer
  NewWork fresh;
  if (!control) fresh = prepare_new_work(b);
  Holds holds;
  holds.port = port;
  std::vector<Buffer> old_a, old_b;
  // Several kinds held at once: b's WRITE is placed while b's SEND waits for its receive WQE
  // read and b's READ request waits behind it, and a's own WRITE waits for its SQ ring read
  int wanted = 1;
  if (mixed) {
    start_old_work(b, lane, "place", "write", false, length, holds, old_a, old_b);
    start_old_work(b, lane, "rwqe", op, false, length, holds, old_a, old_b);
    start_old_work(b, lane, "rdresp", op, false, length, holds, old_a, old_b);
    start_old_work(b, lane, "sq", op, false, length, holds, old_a, old_b);
    wanted = 3;
  } else {
    start_old_work(b, lane, kind, op, control, length, holds, old_a, old_b);
  }

  // Until the transfer is held, or for the wait when the kind may have none
  uint64_t posted_at = b.world->cycle;
  if (port && required) {
    if (!b.world->run_until([&] { return holds.caught_count() >= wanted; }, catch_limit, "the transfers to hold"))
      return false;
    b.world->run(100);
  } else {
    b.world->run(wait);
  }
  if (port) holds.note(b.world->cycle);
  uint64_t caught_after = b.world->cycle - posted_at;

  // Control: the error moves a's QP to ERROR with cause AXI_ERROR
  if (control) {
    uint64_t answered_at = b.world->cycle;
    holds.answer(response, b.world->cycle);
    uint32_t word = 0;
    bool entered = b.world->run_until(
        [&] {
          word = query_word(b, 0, qpn);
          return (word & 7) == VDL_QPS_ERROR;
        },
        20000, "a's QP entering ERROR after the AXI error");
    uint64_t took = b.world->cycle - answered_at;
    if (entered) {
      uint32_t cause = (word >> 4) & 15;
      if (cause != VDL_ST_AXI_ERROR)
        VDL_ERROR("a's QP %u entered ERROR with cause %u, expected AXI_ERROR (7)", qpn, cause);
      Reports now = read_reports(b);
      if (!(now.irq & VDL_IRQ_QP_ERROR) || !(now.irq & VDL_IRQ_AXI_ERROR))
        VDL_ERROR("IRQ_STATUS %#x after the AXI error, expected QP_ERROR and AXI_ERROR", now.irq);
      uint32_t want = qpn | (VDL_ST_AXI_ERROR << 16);
      if ((now.err_qp & 0xF03FFu) != want) VDL_ERROR("ERR_QP %#x, expected %#x", now.err_qp, want);
    }
    bool ok = entered && retire(b, 1, peer) && wait_drained(b, 0, qpn) && settle(b, "a's flush");
    if (ok && b.host[0]->modify_state(qpn, VDL_QPS_RESET) != VDL_CST_OK) ok = false;
    std::printf("%s: %s held %llu cycles after posting (%s), answered %s, a's QP in ERROR %llu cycles later\n",
                b.name.c_str(), kind.c_str(), (unsigned long long)caught_after, holds.describe().c_str(),
                response == 2 ? "SLVERR" : "DECERR", (unsigned long long)took);
    return ok;
  }

  // RESET with the transfer held
  uint64_t took = 0;
  if (!reset_qp(b, qpn, holds, response, &took)) return false;
  b.host[0]->poll();
  armed = true;
  armed_at = b.world->cycle;
  b.board.reopen(0, qpn);
  close_old_buffers(b, old_buffers, old_a);
  for (const Buffer& r : old_b) expect_unchanged(b, 1, r);
  size_t held_at_reset = 0;
  if (port)
    for (int id : holds.ids) held_at_reset += port->caught(id);

  Holds new_holds;
  new_holds.port = port;
  if (run == "setup") {
    // With more than one reset, the connections between go only to RTR, from which the next move
    // to RESET is allowed, while the first connection's transfer stays held
    for (int i = 1; i < resets; i++) {
      if (!reconnect(b, lane, holds, response, VDL_QPS_RTR)) return false;
      if (!reset_qp(b, qpn, holds, response, nullptr)) return false;
      b.host[0]->poll();
      b.board.reopen(0, qpn);
    }
    if (!reconnect(b, lane, holds, response)) return false;
    renewed = true;
    if (new_error) {
      b.board.allow_error(0, qpn);
      b.board.allow_error(1, peer);
      b.drops_expected |= 1u << vdl::kDropCrc;
      b.inverted_at_least = true;
      hold_new_transfer(new_holds, kind, op, lane.qp[0], fresh);
    }
    post_new_work(b, lane, fresh, !new_error);
  }

  // The error arrives after the command, and after the new setup in the setup run. A kind that
  // issues its transfer only after the move is answered the same way.
  if (new_error && new_first) {
    if (!b.world->run_until([&] { return new_holds.any_caught(); }, catch_limit, "the new transfer to hold"))
      return false;
    new_holds.answer(response, b.world->cycle);
    b.world->run(100);
  } else {
    b.world->run(answer_after);
  }
  uint64_t answered_at = b.world->cycle;
  if (port) holds.answer(response, b.world->cycle);
  uint64_t quiet_end = b.world->cycle + quiet;
  while (b.world->cycle < quiet_end && !b.world->stopped) {
    b.world->run(64);
    if (port) holds.answer(response, b.world->cycle);
    if (port) new_holds.answer(response, b.world->cycle);
  }
  if (port) holds.disarm();

  if (new_error) {
    uint32_t word = query_word(b, 0, qpn);
    if (!new_holds.answered_count)
      VDL_ERROR("the new connection's transfer (%s) was never issued", new_holds.describe().c_str());
    else if ((word & 7) != VDL_QPS_ERROR || ((word >> 4) & 15) != VDL_ST_AXI_ERROR)
      VDL_ERROR("a's QP %u shows state %u cause %u after its new connection's own transfer got %s, expected ERROR "
                "with cause AXI_ERROR",
                qpn, word & 7, (word >> 4) & 15, response == 2 ? "SLVERR" : "DECERR");
    Reports now = read_reports(b);
    uint32_t want_err = qpn | (VDL_ST_AXI_ERROR << 16);
    if (!(now.irq & VDL_IRQ_QP_ERROR) || !(now.irq & VDL_IRQ_AXI_ERROR) || (now.err_qp & 0xF03FFu) != want_err)
      VDL_ERROR("IRQ_STATUS %#x and ERR_QP %#x after the new connection's error, expected QP_ERROR, AXI_ERROR and "
                "%#x",
                now.irq, now.err_qp, want_err);
    new_holds.disarm();
    bool ok = retire(b, 1, peer) && wait_drained(b, 0, qpn) && settle(b, "the new connection's flush");
    std::printf("%s: %s from %s, old transfers (%s) and new transfer (%s) answered %s, %s first, a's QP state %u "
                "cause %u, %d stale frames\n",
                b.name.c_str(), kind.c_str(), from.c_str(), holds.describe().c_str(), new_holds.describe().c_str(),
                response == 2 ? "SLVERR" : "DECERR", new_first ? "new" : "old", word & 7, (word >> 4) & 15, stale);
    return ok;
  }

  uint32_t want = run == "late" ? VDL_QPS_RESET : VDL_QPS_RTS;
  uint32_t seen = query_word(b, 0, qpn);
  if (port && holds.answered_count && ((seen & 7) != want || ((seen >> 4) & 15) != VDL_ST_OK))
    VDL_ERROR("a's QP %u shows state %u cause %u %llu cycles after the old transfer was answered %s, expected %s "
              "with cause OK",
              qpn, seen & 7, (seen >> 4) & 15, (unsigned long long)(b.world->cycle - answered_at),
              response == 2 ? "SLVERR" : "DECERR", run == "late" ? "RESET" : "RTS on the new connection");
  if (run == "late") {
    bool reported = port && holds.answered_count;
    if (!reported && ((seen & 7) != VDL_QPS_RESET || ((seen >> 4) & 15) != VDL_ST_OK))
      VDL_ERROR("a's QP %u shows state %u cause %u before the new setup, expected RESET with cause OK", qpn,
                seen & 7, (seen >> 4) & 15);
    check_no_report(b, before, "after the late AXI error");
    if (!reconnect(b, lane, holds, response)) return false;
    renewed = true;
    post_new_work(b, lane, fresh, !new_error);
  }

  bool ok = settle(b, "the new connection's traffic");
  uint32_t word = query_word(b, 0, qpn);
  if ((word & 7) != VDL_QPS_RTS || ((word >> 4) & 15) != VDL_ST_OK)
    VDL_ERROR("a's QP %u on the new connection shows state %u cause %u, expected RTS with cause OK", qpn, word & 7,
              (word >> 4) & 15);
  check_no_report(b, before, "at the end");
  uint32_t irq = b.endpoint[0]->reg_read(VDL_REG_IRQ_STATUS);
  std::printf("%s: %s from %s, %llu cycles from posting to the reset, RESET took %llu cycles with %zu transfers held "
              "(%s), %d answered %s%s, IRQ_STATUS %#x at the end, %d stale frames, %d old CQEs\n",
              b.name.c_str(), kind.c_str(), from.c_str(), (unsigned long long)caught_after, (unsigned long long)took,
              held_at_reset, port ? holds.describe().c_str() : "model, nothing held", holds.answered_count,
              response == 2 ? "SLVERR" : "DECERR", holds.answered_in_command ? " while RESET to INIT was BUSY" : "",
              irq, stale, old_cqes);
  return ok;
}

}  // namespace

bool run_resetaxi_test(const std::string& test, Bench& b, bool* ok) {
  if (test != "reset_axierr") return false;
  *ok = test_reset_axierr(b);
  return true;
}

}  // namespace tb
