// Top-level tests of READ job admission, job-full NAK pacing and READ work across a QP reset or rewrite
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <map>
#include <set>

#include "tb_cover.h"
#include "tb_lanes.h"
#include "tb_model_endpoint.h"
#include "vdl_regs.h"

namespace tb {

namespace {

using Verdict = Link::Verdict;

uint64_t class_counter(Bench& b, int side, int cls, uint32_t event) {
  Endpoint& e = *b.endpoint[side];
  e.reg_write(VDL_REG_CNT_INDEX, VDL_CNT_INDEX_CLASS(cls, event));
  uint64_t low = e.reg_read(VDL_REG_CNT_LO);
  return low | uint64_t(e.reg_read(VDL_REG_CNT_HI)) << 32;
}

const vdl::Model* model_of(Bench& b, int side) {
  if (b.endpoint[side]->is_rtl()) return nullptr;
  return &static_cast<ModelEndpoint*>(b.endpoint[side].get())->model;
}

// Pages the tests place themselves, away from the host driver's and the other tests' pages
uint64_t g_pages = 0xD00000000ull;

uint64_t fresh_page() {
  uint64_t page = g_pages;
  g_pages += 4096;
  return page;
}

// A QP pair copied from the bench's current one; b's QP is left in last_state
bool open_held_lane(Bench& b, Lane& lane, uint32_t qpn_a, uint32_t qpn_b, uint32_t psn, uint32_t last_state) {
  uint32_t qpns[2] = {qpn_a, qpn_b};
  for (int s = 0; s < 2; s++) {
    vdl::QpConfig c = b.qp[s];
    c.qpn = qpns[s];
    c.remote_qpn = qpns[1 - s];
    c.src_port = uint16_t(0xC000 + qpns[s]);
    c.sq_base = c.rq_base = 0;
    lane.qp[s] = c;
  }
  lane.qp[0].send_psn = lane.qp[1].recv_psn = psn;
  if (b.host[0]->setup_qp(lane.qp[0]) != VDL_CST_OK) return false;
  return b.host[1]->setup_qp(lane.qp[1], last_state) == VDL_CST_OK;
}

// One READ of length bytes from the responder's region at offset, into the requester's sink
uint16_t post_read(Bench& b, const Lane& lane, const Buffer& source, uint64_t offset, const Buffer& sink,
                   uint64_t sink_offset, uint32_t length) {
  SendWqe w;
  w.opcode = VDL_WOP_READ;
  w.length = length;
  w.laddr = sink.va + sink_offset;
  w.lkey = sink.key;
  w.raddr = source.va + offset;
  w.rkey = source.key;
  return post_one(b, lane, 0, w);
}

// The sink must end up holding the source bytes as they are now
void expect_read_data(Bench& b, const Buffer& source, uint64_t offset, const Buffer& sink, uint64_t sink_offset,
                      uint32_t length) {
  vdl::Bytes data = source.read(b.endpoint[1]->memory(), source.va + offset, length);
  uint64_t at = 0;
  for (const vdl::Segment& segment : sink.translate(sink.va + sink_offset, length)) {
    b.board.expect_bytes(0, segment.phys, vdl::Bytes(data.begin() + long(at), data.begin() + long(at + segment.length)));
    at += segment.length;
  }
}

// READ jobs shared by many QPs

struct Arrival {
  uint64_t cycle;
  uint32_t psn, count, ts;
};

struct Reply {
  uint64_t cycle;
  uint32_t psn, echo;
  uint8_t opcode, syndrome;
};

enum class Taken { kInOrder, kRefused, kAhead, kDuplicate };

// What b did with each READ request of one QP, replayed from its first EPSN. A request b answered
// moved EPSN past its last PSN when it was in order or straddled EPSN. One it did not answer was
// refused for want of a job when it was in order, and otherwise dropped as ahead or duplicate.
std::vector<Taken> replay_requests(const std::vector<Arrival>& in, const std::set<uint32_t>& answered, uint32_t epsn,
                                   std::vector<uint32_t>* epsn_after) {
  std::vector<Taken> out;
  for (const Arrival& a : in) {
    uint32_t last = vdl::psn_add(a.psn, int64_t(a.count) - 1);
    if (vdl::psn_before(last, epsn)) {
      out.push_back(Taken::kDuplicate);
    } else if (vdl::psn_before(epsn, a.psn)) {
      out.push_back(Taken::kAhead);
    } else if (answered.count(a.ts)) {
      out.push_back(Taken::kInOrder);
      epsn = vdl::psn_add(last, 1);
    } else {
      out.push_back(Taken::kRefused);
    }
    epsn_after->push_back(epsn);
  }
  return out;
}

// Each of 48 QPs of a keeps several 16 KB READs outstanding at b, so b's 32 jobs are always short,
// and every QP must get its share of b's READ bandwidth while all of them are backlogged. Jobs freed
// are counted on the wire as last READ responses of b, and refusals are found by replaying each
// QP's requests at b.
bool test_read_jobs_share(Bench& b) {
  if (!b.bring_up()) return false;
  int qps = int(b.opt.num("qps", 48));
  size_t count = size_t(b.opt.num("count", 4));
  double jain_min = b.opt.real("jain_min", 0.98);
  double spread = b.opt.real("spread", 0.4);
  std::vector<Lane> lanes(static_cast<size_t>(qps));
  vdl::Rng rng = b.world->rng.fork(11);
  for (int i = 0; i < qps; i++) {
    if (!open_lane(b, lanes[size_t(i)], uint32_t(10 + i), uint32_t(100 + i), i == 0)) return false;
    use_lane(b, lanes[size_t(i)]);
    lanes[size_t(i)].flow = make_flow(b, 0, count, rng.fork(uint64_t(i)));
    lanes[size_t(i)].has_flow = true;
  }

  uint64_t demand = 0;
  for (Lane& lane : lanes)
    for (const Message& m : lane.flow.messages) demand += m.length;

  // READ bytes per QP of a while every QP is backlogged: from the first response that every QP has had
  // to the last response of the first QP to be answered in full
  std::map<uint32_t, uint64_t> wanted, got, bytes;
  for (Lane& lane : lanes)
    for (const Message& m : lane.flow.messages) wanted[lane.qp[0].qpn] += m.length;
  std::set<uint32_t> started;
  size_t started_by_end = 0;
  std::map<uint32_t, uint32_t> requester;
  for (Lane& lane : lanes) {
    bytes[lane.qp[0].qpn] = 0;
    requester[lane.qp[1].qpn] = lane.qp[0].qpn;
  }
  uint64_t answered = 0, window_start = 0, window_end = 0;
  uint64_t other_naks = 0;
  // Every READ request that reached b, every ACK and NAK of b, and the requests b answered, by
  // requester QP, for the refusals and the NAKs that may ride on a queued ACK
  std::map<uint32_t, std::vector<Arrival>> arrivals;
  std::map<uint32_t, std::vector<Reply>> replies;
  std::map<uint32_t, std::set<uint32_t>> answered_ts;
  // b's frames in wire order: kFreed for a last READ response, the QPN for a NAK, kOther otherwise
  constexpr uint32_t kFreed = 0xFFFFFFFEu, kOther = 0xFFFFFFFFu;
  std::vector<uint32_t> sent_order;
  std::vector<uint64_t> sent_cycle;
  b.board.rx_hook = [&](int side, const vdl::Packet& k, uint64_t cycle) {
    if (side != 1 || k.opcode != vdl::kReadRequest) return;
    arrivals[requester[k.qpn]].push_back({cycle, k.psn, responses_of(k.msg_len, lanes[0].qp[1].mtu()), k.ts});
  };
  b.board.tx_hook = [&](int side, const vdl::Packet& k, uint64_t cycle) {
    if (side != 1) return;
    bool last = k.opcode == vdl::kReadRespLast || k.opcode == vdl::kReadRespOnly;
    sent_order.push_back(last ? kFreed : k.opcode == vdl::kNak ? k.qpn : kOther);
    sent_cycle.push_back(cycle);
    if (vdl::is_ack_or_nak(k.opcode)) replies[k.qpn].push_back({cycle, k.psn, k.echo_ts, k.opcode, k.syndrome});
    if (k.opcode == vdl::kNak && k.syndrome != vdl::kSynSequence) other_naks++;
    if (!vdl::is_read_response(k.opcode)) return;
    answered_ts[k.qpn].insert(k.echo_ts);
    answered += k.payload.size();
    got[k.qpn] += k.payload.size();
    started.insert(k.qpn);
    if (window_end) return;
    if (window_start) bytes[k.qpn] += k.payload.size();
    if (!window_start && started.size() == lanes.size()) window_start = cycle;
    if (got[k.qpn] >= wanted[k.qpn]) {
      window_end = cycle;
      started_by_end = started.size();
    }
  };

  uint64_t refused_before = class_counter(b, 1, lanes[0].qp[1].cls, 16 + vdl::kDropNotReady);
  uint64_t naks_before = class_counter(b, 1, lanes[0].qp[1].cls, 11);
  std::vector<Lane*> all;
  for (Lane& lane : lanes) all.push_back(&lane);
  bool ok = drive_lanes(b, all, uint64_t(b.opt.num("cycles", 6000000)));
  if (ok) b.quiesce(2000);
  for (Lane& lane : lanes) {
    expect_memory(b, lane.flow, [](size_t) { return true; });
    expect_qp(b, 0, lane.qp[0].qpn, VDL_QPS_RTS, -1);
    expect_qp(b, 1, lane.qp[1].qpn, VDL_QPS_RTS, -1);
  }
  if (answered < demand)
    VDL_ERROR("b answered only %llu of the %llu READ bytes", (unsigned long long)answered, (unsigned long long)demand);
  if (!window_start) {
    VDL_ERROR("a QP had its first READ response only after another QP had all of its READs answered (%zu of %d QPs "
              "had started by then)", started_by_end, qps);
    return false;
  }

  // Share of each QP in the window
  double sum = 0, squares = 0, low = 1e300, high = 0;
  for (auto& [qpn, value] : bytes) {
    sum += double(value);
    squares += double(value) * double(value);
    low = std::min(low, double(value));
    high = std::max(high, double(value));
  }
  double mean = sum / double(qps);
  double jain = squares > 0 ? sum * sum / (double(qps) * squares) : 0;
  std::printf("read_jobs_share: %d QPs, READ bytes per QP in cycles %llu to %llu: mean %.0f, lowest %.0f, highest %.0f\n",
              qps, (unsigned long long)window_start, (unsigned long long)window_end, mean, low, high);
  std::printf("read_jobs_share: Jain's index %.4f (target at least %.2f), every QP within %.0f%% of the mean\n",
              jain, jain_min, 100 * spread);
  if (jain < jain_min) VDL_ERROR("Jain's index of READ bytes per QP is %.4f, below %.2f", jain, jain_min);
  for (auto& [qpn, value] : bytes)
    if (std::fabs(double(value) - mean) > spread * mean)
      VDL_ERROR("QP %u of a got %llu READ bytes in the window, more than %.0f%% from the mean %.0f", qpn,
                (unsigned long long)value, 100 * spread, mean);

  // Job-full NAKs. Each QP's requests at b are replayed from its first EPSN: a request b answered
  // moved EPSN when it was in order, and one in order that b did not answer was refused. A reply is
  // built after the request whose timestamp it echoes and before the next one, so the requests
  // between two replies of a QP are those the later one answers. A NAK answers a refusal when one of
  // them was refused, and every other such NAK waited for a freed job. Whether an ACK was queued
  // at the refusal does not show on the wire, so the check lets a NAK ride whenever another request
  // of its QP came before the refusal since the previous reply. A reply's build ends the coalescing
  // time of the requests it covers, as in the model. The figure printed beside it counts a ride only
  // where a request before the refusal asked for an ACK at once (ahead or duplicate), reached the
  // coalescing count, or arrived a coalescing time before the refusal. Two more figures tell whether
  // b ever keeps a coalescing deadline past a build: the ACKs that answer no request since the
  // previous reply, and the NAKs that such a deadline could have carried (receive path taken as at
  // most 500 cycles).
  if (other_naks) VDL_ERROR("b sent %llu NAKs other than sequence NAKs", (unsigned long long)other_naks);
  uint32_t ack_count = uint32_t(lanes[0].qp[1].ack_count);
  uint64_t ack_cycles = uint64_t(lanes[0].qp[1].ack_time) * b.host_config[1].tick;
  uint64_t left_cycles = ack_cycles + b.host_config[1].tick + uint64_t(b.opt.num("receive_latency", 500));
  uint64_t refusals = 0, refusal_naks = 0, riders = 0, may_ride = 0, unexplained = 0, wrong_psn = 0;
  uint64_t bare_acks = 0, left_over = 0;
  std::map<uint32_t, std::vector<bool>> needs_job, must_wait;
  for (Lane& lane : lanes) {
    uint32_t qpn = lane.qp[0].qpn;
    const std::vector<Arrival>& in = arrivals[qpn];
    std::vector<uint32_t> epsn;
    std::vector<Taken> taken = replay_requests(in, answered_ts[qpn], lane.qp[1].recv_psn, &epsn);
    std::map<uint32_t, size_t> by_ts;
    for (size_t i = 0; i < in.size(); i++) by_ts[in[i].ts] = i;
    for (Taken t : taken) refusals += t == Taken::kRefused;
    size_t begin = 0, last_in_order = SIZE_MAX;
    for (const Reply& r : replies[qpn]) {
      auto found = by_ts.find(r.echo);
      size_t end = found == by_ts.end() ? begin : std::max(begin, found->second + 1);
      auto advance = [&] {
        for (size_t i = begin; i < end; i++)
          if (taken[i] == Taken::kInOrder) last_in_order = i;
        begin = end;
      };
      if (r.opcode != vdl::kNak) {
        bare_acks += end == begin;
        advance();
        continue;
      }
      if (end > 0 && r.psn != epsn[end - 1] && wrong_psn++ < 5)
        VDL_ERROR("b's NAK to QP %u at cycle %llu names PSN %u, while EPSN was %u", qpn, (unsigned long long)r.cycle,
                  r.psn, epsn[end - 1]);
      size_t refused = end;
      for (size_t i = begin; i < end && refused == end; i++)
        if (taken[i] == Taken::kRefused) refused = i;
      bool rider = false;
      if (refused < end) {
        refusal_naks++;
        uint32_t in_order = 0;
        for (size_t i = begin; i < refused; i++) {
          if (taken[i] == Taken::kAhead || taken[i] == Taken::kDuplicate) rider = true;
          if (taken[i] == Taken::kInOrder && (++in_order >= ack_count || in[i].cycle + ack_cycles <= in[refused].cycle))
            rider = true;
        }
        riders += rider;
        bool left = last_in_order != SIZE_MAX && begin > 0 && in[last_in_order].cycle + left_cycles >= in[begin - 1].cycle;
        may_ride += refused > begin;
        left_over += refused == begin && left;
      } else {
        bool cause = false;
        for (size_t i = begin; i < end; i++) cause |= taken[i] == Taken::kAhead || taken[i] == Taken::kInOrder;
        if (!cause && unexplained++ < 5)
          VDL_ERROR("b's NAK to QP %u at cycle %llu answers no refused, ahead or resent request", qpn,
                    (unsigned long long)r.cycle);
      }
      needs_job[qpn].push_back(refused < end && !rider);
      must_wait[qpn].push_back(refused == begin && refused < end);
      advance();
    }
  }

  // NAKs that waited, against the jobs freed before them on the wire plus 32. A freed job's last
  // response may still wait in the transmit queue when the NAK it released passes it, so the frees
  // of the next 32 frames count as well.
  std::vector<uint64_t> freed_by(sent_order.size() + 1, 0);
  for (size_t i = 0; i < sent_order.size(); i++) freed_by[i + 1] = freed_by[i] + (sent_order[i] == kFreed);
  uint64_t freed = freed_by.back();
  auto excess = [&](std::map<uint32_t, std::vector<bool>>& waits, uint64_t* waited, uint64_t* at) {
    uint64_t worst = 0;
    std::map<uint32_t, size_t> nak_index;
    *waited = 0;
    for (size_t i = 0; i < sent_order.size(); i++) {
      uint32_t qpn = sent_order[i];
      if (qpn == kFreed || qpn == kOther) continue;
      size_t index = nak_index[qpn]++;
      if (index >= waits[qpn].size() || !waits[qpn][index]) continue;
      ++*waited;
      uint64_t allowed = freed_by[std::min(sent_order.size(), i + 1 + vdl::kReadJobs)] + vdl::kReadJobs;
      if (*waited > allowed + worst) {
        if (!worst) *at = sent_cycle[i];
        worst = *waited - allowed;
      }
    }
    return worst;
  };
  uint64_t likely_waited = 0, waited = 0, likely_at = 0, first_at = 0;
  uint64_t likely_worst = excess(needs_job, &likely_waited, &likely_at);
  uint64_t worst = excess(must_wait, &waited, &first_at);
  std::printf("read_jobs_share: %llu READ requests refused, %llu NAKs answer a refusal, %llu of them may ride on a "
              "queued ACK and %llu by the closer count, %llu jobs freed. Waiting NAKs ahead of the jobs freed plus "
              "32: %llu at most, or %llu by the closer count\n",
              (unsigned long long)refusals, (unsigned long long)refusal_naks, (unsigned long long)may_ride,
              (unsigned long long)riders, (unsigned long long)freed, (unsigned long long)worst,
              (unsigned long long)likely_worst);
  std::printf("read_jobs_share: %llu ACKs of b answer no request since the previous reply, and a deadline kept past a "
              "build could have carried %llu more NAKs\n",
              (unsigned long long)bare_acks, (unsigned long long)left_over);
  if (worst)
    VDL_ERROR("b sent up to %llu more job-full NAKs that cannot have ridden on an ACK than the jobs freed before "
              "them plus 32, first at cycle %llu (%llu such NAKs against %llu jobs freed)",
              (unsigned long long)worst, (unsigned long long)first_at, (unsigned long long)waited,
              (unsigned long long)freed);

  // The refusals replayed are b's own NOT_READY drops; the model keeps per-QP counters only
  uint64_t not_ready = 0;
  if (b.endpoint[1]->is_rtl()) {
    not_ready = class_counter(b, 1, lanes[0].qp[1].cls, 16 + vdl::kDropNotReady) - refused_before;
    std::printf("read_jobs_share: b counted %llu NOT_READY drops and %llu NAKs sent in class %d\n",
                (unsigned long long)not_ready,
                (unsigned long long)(class_counter(b, 1, lanes[0].qp[1].cls, 11) - naks_before), lanes[0].qp[1].cls);
  }
  if (const vdl::Model* model = model_of(b, 1)) {
    not_ready = model->read_jobs_refused;
    std::printf("read_jobs_share: the model at b refused %llu READ requests, sent %llu job-full NAKs (%llu riding on a "
                "queued ACK), freed %llu jobs\n",
                (unsigned long long)model->read_jobs_refused, (unsigned long long)model->job_full_naks,
                (unsigned long long)model->job_full_riders, (unsigned long long)model->read_jobs_freed);
    if (model->job_full_naks - model->job_full_riders > model->read_jobs_freed + vdl::kReadJobs)
      VDL_ERROR("the model sent %llu waiting job-full NAKs, more than the %llu jobs freed plus %zu",
                (unsigned long long)(model->job_full_naks - model->job_full_riders),
                (unsigned long long)model->read_jobs_freed, vdl::kReadJobs);
  }
  if (not_ready != refusals)
    VDL_ERROR("b dropped %llu READ requests NOT_READY, while %llu refusals were replayed from the wire",
              (unsigned long long)not_ready, (unsigned long long)refusals);
  if (refusal_naks) cover("read_jobs_share_nak");
  return ok;
}


// READ work of a reset responder QP

// b's QP takes READ requests in RTR, so their jobs hold responses that wait for RTS. It is moved
// to RESET and set up again at once for a new requester QP of a, whose first READ must be answered
// without an RTO. No response of the old connection may leave b after the reset. The old
// requester QP is sent to ERROR first and the link left quiet, so that none of its resent requests
// reaches the new connection, where it would be a duplicate and executed again.
bool test_read_reset_reopen(Bench& b) {
  if (!b.bring_up() || !b.connect(20, 120)) return false;
  uint32_t length = uint32_t(b.opt.num("read_length", 16384));
  int reads = int(b.opt.num("reads", 4));
  uint32_t mtu = b.qp[1].mtu();
  Lane old_lane, new_lane;
  if (!open_held_lane(b, old_lane, 10, 100, 0x1000, VDL_QPS_RTR)) return false;
  uint32_t pd = b.qp[0].pd;
  Buffer source = b.host[1]->create_region(uint64_t(reads + 1) * length, pd, VDL_RIGHT_REMOTE_READ, false, 0, false);
  for (const vdl::Segment& segment : source.translate(source.va, source.length))
    b.endpoint[1]->memory().fill_random(segment.phys, segment.length, b.world->rng.next());
  Buffer sink = b.host[0]->create_region(uint64_t(reads + 1) * length, pd, VDL_RIGHT_LOCAL_WRITE, false, 0, true);

  uint64_t reset_at = 0;
  int requests = 0, late = 0;
  std::set<uint32_t> new_psns;
  uint32_t new_psn = 0x7000;
  for (uint32_t i = 0; i < responses_of(length, mtu); i++) new_psns.insert(vdl::psn_add(new_psn, i));
  int stale_requests = 0;
  b.board.rx_hook = [&](int side, const vdl::Packet& k, uint64_t) {
    if (side != 1 || k.opcode != vdl::kReadRequest || k.qpn != 100) return;
    requests++;
    if (reset_at && !new_psns.count(k.psn)) stale_requests++;
  };
  b.board.tx_hook = [&](int side, const vdl::Packet& k, uint64_t cycle) {
    if (side != 1 || !vdl::is_read_response(k.opcode) || !reset_at) return;
    bool stale = k.qpn == 10 || (k.qpn == 11 && !new_psns.count(k.psn));
    if (stale && late++ < 5)
      VDL_ERROR("b sent %s of the old connection %llu cycles after its QP was reset", k.describe().c_str(),
                (unsigned long long)(cycle - reset_at));
  };

  // READs taken while b's QP is in RTR. ACKs of b for the old requester arrive after it is in ERROR.
  b.board.allow_error(0, 10);
  b.drops_expected |= 1u << vdl::kDropQpState;
  for (int i = 0; i < reads; i++) post_read(b, old_lane, source, uint64_t(i) * length, sink, uint64_t(i) * length, length);
  if (!b.world->run_until([&] { return requests >= reads; }, 100000, "READ requests at b")) return false;
  b.world->run(uint64_t(b.opt.num("hold", 2000)));
  cover("read_jobs_held_in_rtr");

  // Old requester to ERROR, then b's QP through RESET to RTS for the new connection
  b.host[0]->modify_state(10, VDL_QPS_ERROR);
  if (!wait_drained(b, 0, 10)) return false;
  b.world->run(uint64_t(b.opt.num("quiet", 4000)));
  reset_at = b.world->cycle;
  if (b.host[1]->modify_state(100, VDL_QPS_RESET) != VDL_CST_OK) return false;
  b.board.reopen(1, 100);
  new_lane.qp[0] = old_lane.qp[0];
  new_lane.qp[0].qpn = 11;
  new_lane.qp[0].remote_qpn = 100;
  new_lane.qp[0].src_port = uint16_t(0xC000 + 11);
  new_lane.qp[0].sq_base = new_lane.qp[0].rq_base = 0;
  new_lane.qp[0].send_psn = new_psn;
  new_lane.qp[1] = old_lane.qp[1];
  new_lane.qp[1].remote_qpn = 11;
  new_lane.qp[1].recv_psn = new_psn;
  new_lane.qp[1].sq_base = new_lane.qp[1].rq_base = 0;
  if (b.host[1]->setup_qp(new_lane.qp[1]) != VDL_CST_OK) return false;
  if (b.host[0]->setup_qp(new_lane.qp[0]) != VDL_CST_OK) return false;
  uint64_t setup_cycles = b.world->cycle - reset_at;

  // First READ of the new connection
  uint64_t offset = uint64_t(reads) * length;
  uint64_t posted_at = b.world->cycle;
  post_read(b, new_lane, source, offset, sink, offset, length);
  bool ok = b.world->run_until([&] { return b.board.outstanding(0, 11, false) == 0; },
                               uint64_t(b.opt.num("answer_limit", 200000)), "the first READ of the new connection");
  uint64_t answered = b.world->cycle - posted_at;
  expect_read_data(b, source, offset, sink, offset, length);
  if (ok) b.quiesce(4000);
  uint64_t timeouts = qp_counter(b, 0, 11, 6);
  if (timeouts) VDL_ERROR("a counted %llu RTO expiries on the new connection, expected none", (unsigned long long)timeouts);
  expect_qp(b, 1, 100, VDL_QPS_RTS, -1);
  expect_qp(b, 0, 11, VDL_QPS_RTS, -1);
  if (late) VDL_ERROR("b sent %d READ responses of the old connection after the reset", late);
  if (stale_requests) VDL_ERROR("%d READ requests of the old connection reached b after the reset", stale_requests);
  std::printf("read_reset_reopen: %d READs held in RTR, set up again in %llu cycles, first new READ answered in %llu "
              "cycles, %llu RTO expiries, %d old responses after the reset\n",
              reads, (unsigned long long)setup_cycles, (unsigned long long)answered, (unsigned long long)timeouts, late);
  return ok;
}

// WRITE_REGION under a READ response prepared for a QP in RTR

// b's QP holds a READ response in RTR while software moves the source region to new pages with new
// data. The command must complete within the specification's bound, which we take as the time of the
// same command on an idle region plus the 128 cycles of the withdrawal and two host read latencies.
// The response sent once the QP reaches RTS carries the new pages' data.
bool test_read_rewrite_rtr(Bench& b) {
  if (!b.bring_up() || !b.connect(20, 120)) return false;
  uint32_t length = uint32_t(b.opt.num("read_length", 8192));
  uint64_t read_latency = uint64_t(b.opt.num("lat_max", 200));
  Lane lane;
  if (!open_held_lane(b, lane, 10, 100, 0x1000, VDL_QPS_RTR)) return false;
  uint32_t pd = b.qp[0].pd;
  uint64_t pages = (length + 4095) / 4096 + 1;
  Buffer source = b.host[1]->create_region(pages * 4096, pd, VDL_RIGHT_REMOTE_READ, false, 0, false);
  for (const vdl::Segment& segment : source.translate(source.va, source.length))
    b.endpoint[1]->memory().fill_random(segment.phys, segment.length, b.world->rng.next());
  Buffer idle = b.host[1]->create_region(4096, pd, VDL_RIGHT_REMOTE_READ, false, 0, false);
  Buffer sink = b.host[0]->create_region(pages * 4096, pd, VDL_RIGHT_LOCAL_WRITE, false, 0, true);

  auto rewrite = [&](Buffer& region, vdl::Rng& rng) {
    std::vector<uint64_t> fresh;
    for (size_t i = 0; i < region.pages.size(); i++) {
      uint64_t page = fresh_page();
      b.endpoint[1]->memory().fill_random(page, 4096, rng.next());
      fresh.push_back(page);
    }
    uint64_t list = fresh_page();
    for (size_t i = 0; i < fresh.size(); i++) b.endpoint[1]->memory().write64(list + 8 * i, fresh[i]);
    uint64_t start = b.world->cycle;
    vdl::CommandResult r = b.host[1]->command(VDL_CMD_WRITE_REGION,
                                              {{VDL_WR_ARG_INDEX, region.index},
                                               {VDL_WR_ARG_KEY, region.key},
                                               {VDL_WR_ARG_PD, region.pd},
                                               {VDL_WR_ARG_RIGHTS, region.rights},
                                               {VDL_WR_ARG_VA_LO, uint32_t(region.va)},
                                               {VDL_WR_ARG_VA_HI, uint32_t(region.va >> 32)},
                                               {VDL_WR_ARG_LEN_LO, uint32_t(region.length)},
                                               {VDL_WR_ARG_LEN_HI, uint32_t(region.length >> 32)},
                                               {VDL_WR_ARG_PHYS_LO, uint32_t(list)},
                                               {VDL_WR_ARG_PHYS_HI, uint32_t(list >> 32)},
                                               {VDL_WR_ARG_MODE, VDL_REGION_VALID}});
    if (r.status != VDL_CST_OK) VDL_ERROR("WRITE_REGION %u returned status %u", region.index, r.status);
    region.pages = fresh;
    return b.world->cycle - start;
  };

  vdl::Rng rng = b.world->rng.fork(21);
  uint64_t idle_cycles = rewrite(idle, rng);
  int requests = 0;
  b.board.rx_hook = [&](int side, const vdl::Packet& k, uint64_t) {
    if (side == 1 && k.opcode == vdl::kReadRequest && k.qpn == 100) requests++;
  };
  post_read(b, lane, source, 0, sink, 0, length);
  if (!b.world->run_until([&] { return requests > 0; }, 100000, "the READ request at b")) return false;
  b.world->run(uint64_t(b.opt.num("hold", 2000)));

  uint64_t cycles = rewrite(source, rng);
  uint64_t bound = idle_cycles + 128 + 2 * read_latency;
  std::printf("read_rewrite_rtr: WRITE_REGION took %llu cycles under a prepared READ response, %llu on an idle "
              "region, bound %llu\n",
              (unsigned long long)cycles, (unsigned long long)idle_cycles, (unsigned long long)bound);
  if (cycles > bound)
    VDL_ERROR("WRITE_REGION under a READ response held in RTR took %llu cycles, more than %llu",
              (unsigned long long)cycles, (unsigned long long)bound);
  cover("read_rewrite_held_response");

  expect_read_data(b, source, 0, sink, 0, length);
  b.host[1]->modify_state(100, VDL_QPS_RTS);
  bool ok = b.world->run_until([&] { return b.board.outstanding(0, 10, false) == 0; }, 200000, "the READ");
  if (ok) b.quiesce(2000);
  expect_qp(b, 0, 10, VDL_QPS_RTS, -1);
  expect_qp(b, 1, 100, VDL_QPS_RTS, -1);
  return ok;
}

// A READ source failure met by a QP reset

// In each round a fresh QP of b holds a READ response in RTR, and the source region loses its
// remote read right. After a delay that grows from round to round, b's QP is moved to RESET and
// set up again to RTR, so that a failure report of the withdrawn response lands before, during
// or after the reset. The QP must then show RTR, as commanded, and never ERROR. The delays are
// counted from the end of WRITE_REGION, because the harness issues one command at a time.
bool test_error_report_reset(Bench& b) {
  if (!b.bring_up() || !b.connect(20, 120)) return false;
  int rounds = int(b.opt.num("rounds", 8));
  uint64_t step = uint64_t(b.opt.num("step", 24));
  uint32_t length = uint32_t(b.opt.num("read_length", 4096));
  uint32_t pd = b.qp[0].pd;
  b.drops_expected |= 1u << vdl::kDropQpState;
  bool ok = true;
  for (int round = 0; round < rounds && ok; round++) {
    uint32_t qpn_a = uint32_t(30 + round), qpn_b = uint32_t(130 + round);
    Lane lane;
    if (!open_held_lane(b, lane, qpn_a, qpn_b, 0x2000, VDL_QPS_RTR)) return false;
    Buffer source = b.host[1]->create_region(length + 4096, pd, VDL_RIGHT_REMOTE_READ, false, 0, false);
    Buffer sink = b.host[0]->create_region(length + 4096, pd, VDL_RIGHT_LOCAL_WRITE, false, 0, true);
    int requests = 0;
    b.board.rx_hook = [&](int side, const vdl::Packet& k, uint64_t) {
      if (side == 1 && k.opcode == vdl::kReadRequest && k.qpn == qpn_b) requests++;
    };
    b.board.allow_error(0, qpn_a);
    post_read(b, lane, source, 0, sink, 0, length);
    if (!b.world->run_until([&] { return requests > 0; }, 100000, "the READ request at b")) return false;
    b.world->run(1000);

    // Remote read taken away, then the reset after this round's delay
    vdl::CommandResult r = b.host[1]->command(VDL_CMD_WRITE_REGION,
                                              {{VDL_WR_ARG_INDEX, source.index},
                                               {VDL_WR_ARG_KEY, source.key},
                                               {VDL_WR_ARG_PD, source.pd},
                                               {VDL_WR_ARG_RIGHTS, VDL_RIGHT_LOCAL_READ},
                                               {VDL_WR_ARG_VA_LO, uint32_t(source.va)},
                                               {VDL_WR_ARG_VA_HI, uint32_t(source.va >> 32)},
                                               {VDL_WR_ARG_LEN_LO, uint32_t(source.length)},
                                               {VDL_WR_ARG_LEN_HI, uint32_t(source.length >> 32)},
                                               {VDL_WR_ARG_PHYS_LO, uint32_t(source.pages[0])},
                                               {VDL_WR_ARG_PHYS_HI, uint32_t(source.pages[0] >> 32)},
                                               {VDL_WR_ARG_MODE, VDL_REGION_VALID | VDL_REGION_CONTIGUOUS}});
    if (r.status != VDL_CST_OK) VDL_ERROR("WRITE_REGION %u returned status %u", source.index, r.status);
    b.world->run(uint64_t(round) * step);
    uint32_t before = query_word(b, 1, qpn_b) & 7;
    if (before == VDL_QPS_ERROR) {
      // The failure came first: the QP drains and is reset from ERROR instead
      cover("read_source_failure_before_reset");
      if (!wait_drained(b, 1, qpn_b)) return false;
    }
    if (b.host[1]->modify_state(qpn_b, VDL_QPS_RESET) != VDL_CST_OK) ok = false;
    b.board.reopen(1, qpn_b);
    vdl::QpConfig again = lane.qp[1];
    again.sq_base = again.rq_base = 0;
    if (b.host[1]->setup_qp(again, VDL_QPS_RTR) != VDL_CST_OK) ok = false;
    b.world->run(2000);
    uint32_t word = query_word(b, 1, qpn_b);
    std::printf("error_report_reset: round %d, reset %llu cycles after WRITE_REGION, state before %u, after setup %u "
                "(cause %u)\n",
                round, (unsigned long long)(uint64_t(round) * step), before, word & 7, (word >> 4) & 15);
    if ((word & 7) != VDL_QPS_RTR)
      VDL_ERROR("round %d: b's QP %u shows state %u cause %u after it was set up again to RTR", round, qpn_b, word & 7,
                (word >> 4) & 15);

    // The requester is flushed so that its READ leaves nothing behind
    b.host[0]->modify_state(qpn_a, VDL_QPS_ERROR);
    if (!wait_drained(b, 0, qpn_a)) return false;
  }
  cover("read_source_failure_around_reset");
  return ok;
}

}  // namespace

bool run_rdadmit_test(const std::string& test, Bench& b, bool* ok) {
  if (test == "read_jobs_share")
    *ok = test_read_jobs_share(b);
  else if (test == "read_reset_reopen")
    *ok = test_read_reset_reopen(b);
  else if (test == "read_rewrite_rtr")
    *ok = test_read_rewrite_rtr(b);
  else if (test == "error_report_reset")
    *ok = test_error_report_reset(b);
  else
    return false;
  return true;
}

}  // namespace tb
