// Top-level tests of a failed READ placement at the requester and of completion isolation
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <map>
#include <vector>

#include "tb_cover.h"
#include "tb_lanes.h"
#include "tb_model_endpoint.h"
#include "vdl_regs.h"

namespace tb {

namespace {

using vdl::psn_add;
using vdl::psn_before;
using vdl::psn_diff;

void add_message(Flow& f, uint8_t opcode, uint32_t length, uint64_t src, uint64_t dst) {
  Message m;
  m.opcode = opcode;
  m.length = length;
  m.src = src;
  m.dst = dst;
  f.messages.push_back(m);
}

// Last PSN of every message of a flow, from the first send PSN in post order
std::vector<uint32_t> last_psns(const Flow& f, uint32_t first, uint32_t mtu) {
  std::vector<uint32_t> out;
  uint32_t next = first;
  for (const Message& m : f.messages) {
    next = psn_add(next, responses_of(m.length, mtu));
    out.push_back(psn_add(next, -1));
  }
  return out;
}

void bystander_lanes(Bench& b, std::vector<Lane>& lanes, int count, vdl::Rng rng) {
  lanes.resize(size_t(count));
  for (int i = 0; i < count; i++) {
    Lane& lane = lanes[size_t(i)];
    if (!open_lane(b, lane, uint32_t(20 + i), uint32_t(40 + i), false)) {
      VDL_ERROR("setup of bystander lane %d failed", i);
      return;
    }
    use_lane(b, lane);
    lane.flow = make_flow(b, i % 3 == 2 ? 1 : 0, size_t(b.opt.num("count", 8)), rng.fork(uint64_t(10 + i)));
    lane.has_flow = true;
  }
}

// READ response placement fails at the requester

// a's QP 5 posts a WRITE, a READ of several responses whose sink has one line answered SLVERR,
// then WQEs that must be flushed. Other lanes carry traffic both ways and must not notice.
// With the model at a, the model's own host port gives the error.
bool test_read_sink_write_error(Bench& b) {
  if (!b.bring_up()) return false;
  Lane victim;
  if (!open_lane(b, victim, 5, 9, true)) return false;
  vdl::Rng rng = b.world->rng.fork(7);
  std::vector<Lane> others;
  bystander_lanes(b, others, int(b.opt.num("lanes", 3)), rng.fork(1));

  uint32_t mtu = victim.qp[0].mtu();
  uint32_t pd = victim.qp[0].pd;
  uint32_t read_length = uint32_t(b.opt.num("read_length", 12288));
  Flow& f = victim.flow;
  f.from = 0;
  f.src = b.host[0]->create_region(16384, pd, VDL_RIGHT_LOCAL_READ, false, rng.below(4096), false);
  f.dst = b.host[1]->create_region(16384, pd, VDL_RIGHT_REMOTE_WRITE | VDL_RIGHT_LOCAL_WRITE, false, 0, true);
  f.rsrc = b.host[1]->create_region(read_length + 4096, pd, VDL_RIGHT_REMOTE_READ, false, rng.below(4096), false);
  f.sink = b.host[0]->create_region(read_length + 8192, pd, VDL_RIGHT_LOCAL_WRITE, false, rng.below(4096), true);
  for (const vdl::Segment& s : f.src.translate(f.src.va, f.src.length))
    b.endpoint[0]->memory().fill_random(s.phys, s.length, rng.next());
  for (const vdl::Segment& s : f.rsrc.translate(f.rsrc.va, f.rsrc.length))
    b.endpoint[1]->memory().fill_random(s.phys, s.length, rng.next());

  const size_t failed = 1;
  add_message(f, VDL_WOP_WRITE, 3000, f.src.va, f.dst.va);
  add_message(f, VDL_WOP_READ, read_length, f.rsrc.va + 100, f.sink.va);
  add_message(f, VDL_WOP_WRITE, 2500, f.src.va + 64, f.dst.va + 4096);
  add_message(f, VDL_WOP_READ, 2000, f.rsrc.va, f.sink.va + read_length + 256);
  add_message(f, VDL_WOP_WRITE, 1000, f.src.va + 8, f.dst.va + 8192);
  victim.has_flow = true;
  b.board.allow_error(0, victim.qp[0].qpn);

  // One 64-byte line in the middle of the READ's sink
  const Message& read = f.messages[failed];
  uint64_t line = f.sink.translate(read.dst + read.length / 2, 64).front().phys & ~63ull;
  if (RtlEndpointBase* requester = b.rtl(0))
    requester->inject_error(line, line + 64, false);
  else
    static_cast<ModelEndpoint*>(b.endpoint[0].get())->model.write_errors.push_back({line, line + 64});
  uint32_t read_psn = psn_add(victim.qp[0].send_psn, responses_of(f.messages[0].length, mtu));

  std::vector<Cqe> completions;
  b.board.cqe_hook = [&](int side, int, const Cqe& cqe) {
    if (side == 0 && cqe.qpn == victim.qp[0].qpn && cqe.opcode < 4) completions.push_back(cqe);
  };
  int responses_seen = 0;
  b.board.rx_hook = [&](int side, const vdl::Packet& k, uint64_t) {
    if (side == 0 && k.qpn == victim.qp[0].qpn && vdl::is_read_response(k.opcode) &&
        psn_diff(k.psn, read_psn) < responses_of(read.length, mtu))
      responses_seen++;
  };

  std::vector<Lane*> lanes = {&victim};
  for (Lane& lane : others) lanes.push_back(&lane);
  bool ok = drive_lanes(b, lanes, 4000000);
  if (ok) b.quiesce(3000);

  // Statuses in post order: OK or FLUSH before the READ, FLUSH from the READ on
  if (completions.size() != f.messages.size())
    VDL_ERROR("victim QP gave %zu send CQEs for %zu WQEs", completions.size(), f.messages.size());
  for (size_t i = 0; i < completions.size() && i < f.messages.size(); i++) {
    const Cqe& c = completions[i];
    if (c.wqe_index != f.messages[i].sq_index)
      VDL_ERROR("victim CQE %zu names WQE %u, expected %u", i, c.wqe_index, f.messages[i].sq_index);
    if (i < failed && c.status != VDL_ST_OK && c.status != VDL_ST_FLUSH)
      VDL_ERROR("victim message %zu, before the failed READ, completed with status %u", i, c.status);
    if (i >= failed && c.status != VDL_ST_FLUSH)
      VDL_ERROR("victim message %zu completed with status %u, expected FLUSH%s", i, c.status,
                i == failed ? " (its placement write got SLVERR)" : "");
  }
  if (completions.size() > failed)
    std::printf("READ of %u responses, %d delivered with resends, completed with status %u\n",
                responses_of(read.length, mtu), responses_seen, completions[failed].status);
  cover("read_sink_write_error");
  expect_qp(b, 0, victim.qp[0].qpn, VDL_QPS_ERROR, VDL_ST_AXI_ERROR);
  expect_qp(b, 1, victim.qp[1].qpn, VDL_QPS_RTS, -1);
  b.drops_expected |= 1u << vdl::kDropQpState;

  // Memory: the first WRITE exact when it completed OK, the rest either way
  bool first_ok = !completions.empty() && completions[0].status == VDL_ST_OK;
  expect_memory(b, f, [&](size_t i) { return i == 0 && first_ok; });
  for (Lane& lane : others) {
    expect_memory(b, lane.flow, [](size_t) { return true; });
    expect_qp(b, 0, lane.qp[0].qpn, VDL_QPS_RTS, -1);
    expect_qp(b, 1, lane.qp[1].qpn, VDL_QPS_RTS, -1);
  }
  return ok;
}

// Completion isolation

// a's QP 5 READs into a sink whose write responses come slow_write cycles late. Other lanes complete
// SENDs and WRITEs meanwhile. Their CQEs wait for the READ only through the write port: a send CQE
// appears within allowance cycles of the ACK that covers its last PSN reaching a, and a receive CQE
// at a within allowance cycles of the later of its last packet's arrival and its last placement
// write's response, not counting cycles in which 16 CQE writes or 64 write bursts of a wait for
// their responses. Responses come in issue order, so those cycles follow the slow ones.
constexpr int kCqeWritesOpen = 16;
constexpr int kWritesOpen = 64;

bool test_completion_isolation(Bench& b) {
  if (!b.bring_up()) return false;
  RtlEndpointBase* requester = b.rtl(0);
  if (!requester) {
    VDL_ERROR("this test needs side a to be RTL");
    return false;
  }
  Lane slow;
  if (!open_lane(b, slow, 5, 9, true)) return false;
  vdl::Rng rng = b.world->rng.fork(7);
  std::vector<Lane> others;
  bystander_lanes(b, others, int(b.opt.num("lanes", 3)), rng.fork(1));
  uint64_t extra = uint64_t(b.opt.num("slow_write", 30000));
  uint64_t allowance = uint64_t(b.opt.num("allowance", 2000));

  uint32_t mtu = slow.qp[0].mtu();
  uint32_t pd = slow.qp[0].pd;
  uint32_t read_length = uint32_t(b.opt.num("read_length", 4096));
  Flow& f = slow.flow;
  f.from = 0;
  f.rsrc = b.host[1]->create_region(read_length + 4096, pd, VDL_RIGHT_REMOTE_READ, false, rng.below(4096), false);
  f.sink = b.host[0]->create_region(read_length + 4096, pd, VDL_RIGHT_LOCAL_WRITE, false, rng.below(4096), true);
  for (const vdl::Segment& s : f.rsrc.translate(f.rsrc.va, f.rsrc.length))
    b.endpoint[1]->memory().fill_random(s.phys, s.length, rng.next());
  add_message(f, VDL_WOP_READ, read_length, f.rsrc.va + 40, f.sink.va);
  slow.has_flow = true;
  for (const vdl::Segment& s : f.sink.translate(f.sink.va, f.sink.length))
    requester->slow_writes(s.phys, s.phys + s.length, extra);

  // Per lane: the last PSN of each message and when a first saw it covered or arrived
  struct Track {
    Lane* lane;
    std::vector<uint32_t> last;
    std::vector<uint64_t> due;  // cycle the completion may start from
    std::vector<std::vector<vdl::Segment>> ranges;
    std::vector<size_t> receives;  // messages with a receive CQE at a, in order
    size_t sends_seen = 0, receives_seen = 0;
  };
  std::vector<Track> tracks;
  for (Lane& lane : others) {
    Track t;
    t.lane = &lane;
    int from = lane.flow.from;
    t.last = last_psns(lane.flow, lane.qp[from].send_psn, mtu);
    t.due.assign(lane.flow.messages.size(), 0);
    for (size_t i = 0; i < lane.flow.messages.size(); i++) {
      const Message& m = lane.flow.messages[i];
      t.ranges.push_back(from == 1 ? lane.flow.dst.translate(m.dst, m.length) : std::vector<vdl::Segment>{});
      if (from == 1 && (m.opcode == VDL_WOP_SEND || m.opcode == VDL_WOP_WRITE_IMM)) t.receives.push_back(i);
    }
    tracks.push_back(t);
  }

  uint64_t read_first = 0, read_arrived = 0, read_completed = 0;
  b.board.rx_hook = [&](int side, const vdl::Packet& k, uint64_t cycle) {
    if (side != 0) return;
    if (k.qpn == slow.qp[0].qpn && vdl::is_read_response(k.opcode)) {
      if (!read_first) read_first = cycle;
      read_arrived = cycle;
    }
    for (Track& t : tracks) {
      if (k.qpn != t.lane->qp[0].qpn) continue;
      if (t.lane->flow.from == 0 && k.opcode == vdl::kAck) {
        for (size_t i = 0; i < t.last.size(); i++)
          if (!t.due[i] && psn_before(t.last[i], k.psn)) t.due[i] = cycle;
      } else if (t.lane->flow.from == 1 && vdl::is_request(k.opcode)) {
        for (size_t i = 0; i < t.last.size(); i++)
          if (k.psn == t.last[i]) t.due[i] = std::max(t.due[i], cycle);
      }
    }
  };
  // Every write of a from its AW to its response, CQE writes apart
  std::vector<std::pair<uint64_t, uint64_t>> cqe_writes, all_writes;
  b.board.write_response_hook = [&](int side, uint64_t address, uint64_t length, uint64_t requested_at,
                                    uint64_t cycle) {
    if (side != 0) return;
    all_writes.push_back({requested_at, cycle});
    if (b.board.in_cq_ring(0, address)) cqe_writes.push_back({requested_at, cycle});
    for (Track& t : tracks)
      for (size_t i = 0; i < t.ranges.size(); i++)
        for (const vdl::Segment& s : t.ranges[i])
          if (address < s.phys + s.length && s.phys < address + length) t.due[i] = std::max(t.due[i], cycle);
  };

  // CQE writes requested on a's port while the READ waited, to tell a held completion from a held write
  int send_cqes_inside = 0, receive_cqes_inside = 0;
  b.board.requested_write_hook = [&](int side, uint64_t address, uint64_t length, uint64_t requested_at) {
    if (side != 0 || !b.board.in_cq_ring(0, address) || !read_first || requested_at < read_first || read_completed)
      return;
    for (uint64_t entry = (address + 31) & ~31ull; entry + 32 <= address + length; entry += 32) {
      vdl::Bytes cqe = b.endpoint[0]->memory().read(entry, 8);
      if (vdl::get_le(cqe.data() + 4, 4) != slow.qp[0].qpn) (cqe[0] < 4 ? send_cqes_inside : receive_cqes_inside)++;
    }
  };

  // CQEs are judged at the end, once every write response is known
  struct Appeared {
    const char* kind;
    uint32_t qpn;
    uint16_t index;
    uint64_t due;
    uint64_t at;
  };
  std::vector<Appeared> appeared;
  int inside = 0;
  auto judge = [&](const char* kind, uint32_t qpn, uint16_t index, uint64_t due) {
    if (due && read_first && due >= read_first && !read_completed) inside++;
    appeared.push_back({kind, qpn, index, due, b.world->cycle});
  };
  b.board.cqe_hook = [&](int side, int, const Cqe& cqe) {
    if (side != 0) return;
    if (cqe.qpn == slow.qp[0].qpn) {
      read_completed = b.world->cycle;
      return;
    }
    for (Track& t : tracks) {
      if (cqe.qpn != t.lane->qp[0].qpn) continue;
      if (cqe.opcode < 4 && t.lane->flow.from == 0 && t.sends_seen < t.due.size())
        judge("send", cqe.qpn, cqe.wqe_index, t.due[t.sends_seen++]);
      else if (cqe.opcode >= 4 && t.lane->flow.from == 1 && t.receives_seen < t.receives.size())
        judge("receive", cqe.qpn, cqe.wqe_index, t.due[t.receives[t.receives_seen++]]);
    }
  };

  std::vector<Lane*> lanes = {&slow};
  for (Lane& lane : others) lanes.push_back(&lane);
  bool ok = drive_lanes(b, lanes, 4000000);
  if (ok) b.quiesce(2000);

  // The READ itself waits for its data to be written, so it completes no earlier than the slow responses
  if (!read_completed)
    VDL_ERROR("the slow READ never completed");
  else if (read_completed < read_arrived + extra)
    VDL_ERROR("the READ completed %llu cycles after its last response arrived, before its slowed writes could "
              "have completed (%llu cycles)",
              (unsigned long long)(read_completed - read_arrived), (unsigned long long)extra);
  if (!inside) VDL_ERROR("no other CQE fell due while the READ waited for its writes, so the test shows nothing");
  if (inside) cover("completion_behind_slow_read");

  // Cycles in which no CQE write may start, because 16 CQE writes or 64 write bursts wait for their
  // responses. A response frees its place in the cycle it arrives.
  std::map<uint64_t, std::pair<int, int>> steps;
  for (auto& [from, to] : cqe_writes) {
    steps[from].first++;
    steps[to].first--;
  }
  for (auto& [from, to] : all_writes) {
    steps[from].second++;
    steps[to].second--;
  }
  std::vector<std::pair<uint64_t, uint64_t>> held;
  int open_cqes = 0, open_writes = 0, most_cqes = 0, most_writes = 0;
  for (auto& [cycle, step] : steps) {
    bool was_held = open_cqes >= kCqeWritesOpen || open_writes >= kWritesOpen;
    open_cqes += step.first;
    open_writes += step.second;
    most_cqes = std::max(most_cqes, open_cqes);
    most_writes = std::max(most_writes, open_writes);
    bool is_held = open_cqes >= kCqeWritesOpen || open_writes >= kWritesOpen;
    if (is_held && !was_held) held.push_back({cycle, UINT64_MAX});
    if (was_held && !is_held) held.back().second = cycle;
  }
  if (most_cqes > kCqeWritesOpen)
    VDL_ERROR("%d CQE writes of a waited for their responses at once, at most %d may", most_cqes, kCqeWritesOpen);
  if (most_writes > kWritesOpen)
    VDL_ERROR("%d write bursts of a waited for their responses at once, at most %d may", most_writes, kWritesOpen);

  // Each CQE's delay, less the cycles in which its write could not start
  int late = 0, delayed_by_writes = 0;
  uint64_t worst = 0, worst_held = 0;
  for (const Appeared& c : appeared) {
    if (!c.due) {
      if (late++ < 4)
        VDL_ERROR("%s CQE of QP %u WQE %u before its last PSN was acknowledged or arrived", c.kind, c.qpn, c.index);
      continue;
    }
    uint64_t from = std::min(c.at, c.due), blocked = 0;
    for (auto& [low, high] : held)
      if (low < c.at && from < high) blocked += std::min(high, c.at) - std::max(low, from);
    uint64_t delay = c.at - from - blocked;
    worst = std::max(worst, delay);
    worst_held = std::max(worst_held, blocked);
    if (blocked > allowance) delayed_by_writes++;
    if (delay > allowance && late++ < 4)
      VDL_ERROR("%s CQE of QP %u WQE %u appeared %llu cycles after it was due, %llu of them with its write free "
                "to start, allowance %llu",
                c.kind, c.qpn, c.index, (unsigned long long)(c.at - from), (unsigned long long)delay,
                (unsigned long long)allowance);
  }
  if (!delayed_by_writes) VDL_ERROR("no CQE waited longer than the allowance for open writes, so the test shows nothing");
  std::printf("READ completed %llu cycles after its last response; %zu other CQEs checked, %d due while it waited, "
              "%d send and %d receive CQEs written while it waited, at most %d CQE writes and %d writes open, %d CQEs "
              "held longer than the allowance by open writes (at most %llu cycles), worst remaining delay %llu cycles "
              "against an allowance of %llu\n",
              (unsigned long long)(read_completed - std::min(read_completed, read_arrived)), appeared.size(), inside,
              send_cqes_inside, receive_cqes_inside, most_cqes, most_writes, delayed_by_writes,
              (unsigned long long)worst_held, (unsigned long long)worst, (unsigned long long)allowance);

  expect_memory(b, f, [](size_t) { return true; });
  for (Lane& lane : others) {
    expect_memory(b, lane.flow, [](size_t) { return true; });
    expect_qp(b, 0, lane.qp[0].qpn, VDL_QPS_RTS, -1);
    expect_qp(b, 1, lane.qp[1].qpn, VDL_QPS_RTS, -1);
  }
  expect_qp(b, 0, slow.qp[0].qpn, VDL_QPS_RTS, -1);
  return ok;
}

}  // namespace

bool run_err2_test(const std::string& test, Bench& b, bool* ok) {
  if (test == "read_sink_write_error")
    *ok = test_read_sink_write_error(b);
  else if (test == "completion_isolation")
    *ok = test_completion_isolation(b);
  else
    return false;
  return true;
}

}  // namespace tb
