// Top-level tests of READ job admission, job-full NAK pacing and READ work across a QP reset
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

const vdl::Model* model_of(Bench& b, int side) {
  if (b.endpoint[side]->is_rtl()) return nullptr;
  return &static_cast<ModelEndpoint*>(b.endpoint[side].get())->model;
}

// READ jobs shared by many QPs

// Each of 48 QPs of a keeps several 16 KB READs outstanding at b, so b's 32 jobs are always
// short, and every QP must get its share of b's READ bandwidth while all of them are backlogged. Jobs freed are counted on the wire as last READ
// responses of b. A sequence NAK of b counts as a job-full NAK unless it names the PSN after a
// resent READ request that reached b (the NAK of a run of resent requests), or repeats
// the QP's last NAK with no resent request at that PSN in between (an ahead request dropped after
// the NAK left).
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
  uint64_t sequence_naks = 0, run_naks = 0, repeat_naks = 0, other_naks = 0, last_responses = 0;
  std::map<uint32_t, std::set<uint32_t>> run_psns;
  std::map<uint32_t, uint32_t> last_nak;
  std::map<uint32_t, bool> asked_again;
  b.board.rx_hook = [&](int side, const vdl::Packet& k, uint64_t) {
    if (side != 1 || k.opcode != vdl::kReadRequest || !(k.flags & vdl::kFlagRetx)) return;
    uint32_t qpn = requester[k.qpn];
    uint32_t next = vdl::psn_add(k.psn, responses_of(k.msg_len, lanes[0].qp[1].mtu()));
    run_psns[qpn].insert(next);
    if (last_nak.count(qpn) && last_nak[qpn] == k.psn) asked_again[qpn] = true;
  };
  b.board.tx_hook = [&](int side, const vdl::Packet& k, uint64_t cycle) {
    if (side != 1) return;
    if (k.opcode == vdl::kNak) {
      bool repeat = last_nak.count(k.qpn) && last_nak[k.qpn] == k.psn && !asked_again[k.qpn];
      if (k.syndrome != vdl::kSynSequence)
        other_naks++;
      else if (run_psns[k.qpn].erase(k.psn))
        run_naks++;
      else if (repeat)
        repeat_naks++;
      else
        sequence_naks++;
      last_nak[k.qpn] = k.psn;
      asked_again[k.qpn] = false;
      return;
    }
    if (!vdl::is_read_response(k.opcode)) return;
    if (k.opcode == vdl::kReadRespLast || k.opcode == vdl::kReadRespOnly) last_responses++;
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

  // Job-full NAK pacing
  std::printf("read_jobs_share: b sent %llu job-full NAKs (bound %llu), %llu NAKs of resent runs and %llu repeated "
              "NAKs, and freed %llu jobs\n",
              (unsigned long long)sequence_naks, (unsigned long long)(last_responses + vdl::kReadJobs),
              (unsigned long long)run_naks, (unsigned long long)repeat_naks, (unsigned long long)last_responses);
  if (other_naks) VDL_ERROR("b sent %llu NAKs other than sequence NAKs", (unsigned long long)other_naks);
  if (sequence_naks > last_responses + vdl::kReadJobs)
    VDL_ERROR("b sent %llu sequence NAKs, more than the %llu jobs freed plus %zu", (unsigned long long)sequence_naks,
              (unsigned long long)last_responses, vdl::kReadJobs);
  if (const vdl::Model* model = model_of(b, 1)) {
    std::printf("read_jobs_share: the model at b refused %llu READ requests, sent %llu job-full NAKs, freed %llu jobs\n",
                (unsigned long long)model->read_jobs_refused, (unsigned long long)model->job_full_naks,
                (unsigned long long)model->read_jobs_freed);
    if (model->job_full_naks > model->read_jobs_freed + vdl::kReadJobs)
      VDL_ERROR("the model sent %llu job-full NAKs, more than the %llu jobs freed plus %zu",
                (unsigned long long)model->job_full_naks, (unsigned long long)model->read_jobs_freed, vdl::kReadJobs);
  }
  if (sequence_naks) cover("read_jobs_share_nak");
  return ok;
}

}  // namespace

bool run_rdadmit_test(const std::string& test, Bench& b, bool* ok) {
  if (test == "read_jobs_share")
    *ok = test_read_jobs_share(b);
  else
    return false;
  return true;
}

}  // namespace tb
