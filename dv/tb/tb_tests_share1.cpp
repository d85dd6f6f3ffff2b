// Top-level tests of small class shares: one class alone on the line, and classes side by side
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "tb_lanes.h"
#include "tb_line.h"
#include "vdl_regs.h"

namespace tb {

namespace {

constexpr int kClasses = 8;
constexpr uint64_t kQuantum = 4230;

uint32_t class_type(Bench& b) {
  std::string type = b.opt.str("type", "min");
  if (type == "exact") return VDL_CLASS_EXACT;
  if (type == "be") return VDL_CLASS_BEST_EFFORT;
  if (type != "min") VDL_ERROR("unknown class type %s, expected min, be or exact", type.c_str());
  return VDL_CLASS_MINIMUM;
}

const char* type_name(uint32_t type) {
  static const char* names[] = {"exact", "minimum", "best-effort", "off"};
  return names[type & 3];
}

// Every class off at both ends, then the wanted ones. The rate only matters to an exact class.
void set_classes(Bench& b, const std::vector<int>& classes, uint32_t type, const std::vector<int64_t>& shares,
                 uint32_t rate) {
  for (int side = 0; side < 2; side++) {
    Endpoint& e = *b.endpoint[side];
    for (int c = 0; c < kClasses; c++) e.reg_write(VDL_REG_CLASS_CFG(c), VDL_CLASS_CFG_WORD(VDL_CLASS_OFF, 0));
    for (size_t i = 0; i < classes.size(); i++) {
      e.reg_write(VDL_REG_CLASS_RATE(classes[i]), rate);
      e.reg_write(VDL_REG_CLASS_CFG(classes[i]), VDL_CLASS_CFG_WORD(type, uint32_t(shares[i])));
    }
  }
}

// A QP pair from a to b in class cls, with the bench's MTU, ACK and loss settings
bool open_pair(Bench& b, Lane& lane, uint32_t qpn_a, uint32_t qpn_b, int cls) {
  uint32_t qpns[2] = {qpn_a, qpn_b};
  uint32_t psn = uint32_t(b.opt.num("psn_ab", 0x100)) + 0x800 * qpn_a;
  for (int s = 0; s < 2; s++) {
    vdl::QpConfig& c = lane.qp[s];
    c = vdl::QpConfig();
    c.qpn = qpns[s];
    c.remote_qpn = qpns[1 - s];
    c.dst_mac = b.host_config[1 - s].mac;
    c.dst_ip = b.host_config[1 - s].ip;
    c.src_port = uint16_t(0xC000 + qpns[s]);
    c.sq_log = int(b.opt.num("sq_log", 6));
    c.rq_log = int(b.opt.num("rq_log", 8));
    int mtu = int(b.opt.num("mtu", 4096));
    c.mtu_code = 0;
    while ((256 << c.mtu_code) < mtu) c.mtu_code++;
    c.cls = cls;
    c.send_cq = 0;
    c.recv_cq = 1;
    c.pd = uint32_t(b.opt.num("pd", 7));
    c.ack_count = int(b.opt.num("ack_count", 2));
    c.ack_time = int(b.opt.num("ack_time", 2));
  }
  lane.qp[0].send_psn = lane.qp[1].recv_psn = psn & vdl::kPsnMask;
  lane.qp[1].send_psn = lane.qp[0].recv_psn = (psn + 0x400) & vdl::kPsnMask;
  for (int s = 0; s < 2; s++)
    if (b.host[s]->setup_qp(lane.qp[s]) != VDL_CST_OK) return false;
  return true;
}

// Post on a lane until depth WQEs of it are open
void keep_posted(Bench& b, Lane& lane, size_t depth) {
  size_t open = b.board.outstanding(0, lane.qp[0].qpn, false);
  if (open < depth) post_lane(b, lane, depth - open);
}

bool run_out(Bench& b, uint64_t limit) {
  uint64_t end = b.world->cycle + limit;
  while (b.board.outstanding_total() && !b.world->stopped) {
    if (b.world->cycle >= end) {
      VDL_ERROR("watchdog: %zu posted WQEs were still open %llu cycles after the last post",
                b.board.outstanding_total(), (unsigned long long)limit);
      return false;
    }
    b.world->run(64);
  }
  return !b.world->stopped;
}

void expect_done(Bench& b, const std::vector<Lane*>& lanes, bool ok) {
  for (Lane* l : lanes) {
    bool complete =
        b.board.outstanding(0, l->qp[0].qpn, false) == 0 && b.board.outstanding(1, l->qp[1].qpn, true) == 0;
    expect_memory(b, l->flow, [complete](size_t) { return complete; });
  }
  if (!ok) return;
  for (Lane* l : lanes) {
    expect_qp(b, 0, l->qp[0].qpn, VDL_QPS_RTS, -1);
    expect_qp(b, 1, l->qp[1].qpn, VDL_QPS_RTS, -1);
  }
}

// One class alone on an idle line

// count WRITEs posted at once on the lane, run until they complete, with the class at share
struct AloneRun {
  size_t frames = 0, slow_frame = 0, gap_frame = 0;
  uint64_t slow_cycles = 0, gap = 0, resent = 0;
  double busy = 0, busy_whole = 0, cycles_a_frame = 0;
};

bool run_alone(Bench& b, Lane& lane, int cls, uint32_t type, uint32_t share, uint32_t rate, size_t skip,
               vdl::Rng rng, AloneRun* out) {
  set_classes(b, {cls}, type, {int64_t(share)}, rate);
  lane.flow = make_flow(b, 0, size_t(b.opt.num("count", 2)), rng);
  lane.has_flow = true;
  LineRecord line;
  line.attach(b);
  post_lane(b, lane, lane.flow.messages.size());
  if (!lane.flow.done())
    VDL_ERROR("only %zu of %zu WRITEs fit the send queue", lane.flow.posted, lane.flow.messages.size());
  bool ok = run_out(b, uint64_t(b.opt.num("drain_limit", 400000)));
  if (ok) b.quiesce(2000);
  b.board.tx_hook = nullptr;

  out->frames = line.frames.size();
  line.slowest(&out->slow_frame, &out->slow_cycles, &out->gap_frame, &out->gap);
  out->resent = line.resent;
  out->busy = line.busy(skip);
  out->busy_whole = line.busy(0);
  out->cycles_a_frame = out->frames > skip ? double(line.span(skip)) / double(out->frames - skip) : 0;
  if (out->frames <= skip)
    VDL_ERROR("only %zu data frames left a at share %u, too few to measure after the first %zu", out->frames, share,
              skip);
  if (line.resent) VDL_ERROR("a resent %llu frames on a link without loss", (unsigned long long)line.resent);
  expect_done(b, {&lane}, ok);
  return ok;
}

// Every class but one is off, and its one QP has count WRITEs posted at once. A QP that cannot
// use its turn never costs the others a slot, and here there are no others, so a's port must be
// at least busy_min percent busy whatever the class's share. Payload is read after the grant,
// so the first frames stretch on the wire while their reads and page-list lines come back. The
// bound therefore runs from the first beat of frame skip to the last beat of the last frame, and
// the figure from the first frame is printed beside it.
//
// With against, the same QP then repeats the run with its class at that share, and the first
// run must keep the port within one point as busy, since the share of a class alone must not
// change how busy it keeps the line.
bool test_alone(Bench& b) {
  if (!b.bring_up()) return false;
  int cls = int(b.opt.num("class", 3));
  uint32_t type = class_type(b);
  uint32_t share = uint32_t(b.opt.num("share", 1));
  uint32_t against = uint32_t(b.opt.num("against", 0));
  uint32_t rate = uint32_t(b.opt.num("rate", type == VDL_CLASS_EXACT ? 40000 : 0));
  double busy_min = b.opt.real("busy_min", 99.0);
  size_t skip = size_t(b.opt.num("skip", 4));

  Lane lane;
  if (!open_pair(b, lane, uint32_t(b.opt.num("qpn_a", 5)), uint32_t(b.opt.num("qpn_b", 9)), cls)) return false;
  vdl::Rng rng = b.world->rng.fork(7);
  AloneRun run;
  bool ok = run_alone(b, lane, cls, type, share, rate, skip, rng.fork(1), &run);

  bool model = !b.endpoint[0]->is_rtl();
  std::printf("TARGET %s: %s class %d of share %u alone%s, %u B MTU, %zu data frames, a's port %.1f %% busy from "
              "frame %zu to the end of the last (bound >= %.0f %%), %.1f cycles a frame; from the first frame "
              "%.1f %% busy, slowest frame %zu of %llu cycles, longest idle %llu cycles before frame %zu, make test "
              "(%s)\n",
              b.name.c_str(), type_name(type), cls, share, model ? " (the model ignores classes)" : "",
              lane.qp[0].mtu(), run.frames, run.busy, skip, busy_min, run.cycles_a_frame, run.busy_whole,
              run.slow_frame, (unsigned long long)run.slow_cycles, (unsigned long long)run.gap, run.gap_frame,
              b.name.c_str());
  if (run.frames > skip && run.busy < busy_min)
    VDL_ERROR("a's port was %.1f %% busy with one %s class of share %u alone, below %.0f %%", run.busy,
              type_name(type), share, busy_min);

  if (ok && against) {
    AloneRun reference;
    ok = run_alone(b, lane, cls, type, against, rate, skip, rng.fork(2), &reference);
    std::printf("TARGET %s: the same QP at share %u keeps a's port %.1f %% busy from frame %zu (%.1f cycles a frame), "
                "and at share %u %.1f %% (bound within 1 point of it), make test (%s)\n",
                b.name.c_str(), against, reference.busy, skip, reference.cycles_a_frame, share, run.busy,
                b.name.c_str());
    if (reference.frames > skip && run.busy < reference.busy - 1.0)
      VDL_ERROR("a's port was %.1f %% busy with the class alone at share %u and %.1f %% at share %u, more than one "
                "point apart",
                run.busy, share, reference.busy, against);
  }
  return ok;
}

// Backlogged classes of one type side by side

// Each class of shares has qps QPs that keep depth WRITEs posted. Over the measured window the
// classes' wire bytes must be in proportion to their shares to within tolerance points, the QPs
// of each class within two quanta of their class average, and a's port at least busy_min percent
// busy. The reference model has no class scheduler and serves its QPs in a fixed order, so a
// model at a gets the byte split printed and only the port check.
bool test_split(Bench& b) {
  if (!b.bring_up()) return false;
  uint32_t type = class_type(b);
  std::vector<int64_t> shares = b.opt.list("shares");
  std::vector<int> classes;
  for (size_t i = 0; i < shares.size(); i++) classes.push_back(int(1 + i));
  uint32_t rate = uint32_t(b.opt.num("rate", type == VDL_CLASS_EXACT ? 40000 : 0));
  size_t qps = size_t(b.opt.num("qps", 2));
  size_t count = size_t(b.opt.num("count", 40));
  size_t depth = size_t(b.opt.num("depth", 3));
  uint64_t warmup = uint64_t(b.opt.num("warmup", 5000));
  uint64_t cycles = uint64_t(b.opt.num("measure", 30000));
  double tolerance = b.opt.real("tolerance", 2.0);
  double busy_min = b.opt.real("busy_min", 99.0);
  if (shares.size() < 2 || shares.size() > 7) {
    VDL_ERROR("the test needs --shares with 2 to 7 classes");
    return false;
  }
  set_classes(b, classes, type, shares, rate);

  std::vector<Lane> lanes(shares.size() * qps);
  std::vector<Lane*> all;
  std::map<uint32_t, size_t> class_of;
  vdl::Rng rng = b.world->rng.fork(7);
  for (size_t i = 0; i < lanes.size(); i++) {
    Lane& l = lanes[i];
    size_t k = i / qps;
    if (!open_pair(b, l, uint32_t(20 + i), uint32_t(60 + i), classes[k])) return false;
    l.flow = make_flow(b, 0, count, rng.fork(1 + i));
    l.has_flow = true;
    class_of[l.qp[1].qpn] = k;
    all.push_back(&l);
  }

  LineRecord line;
  line.attach(b);
  uint64_t start = b.world->cycle;
  bool ok = true;
  while (line.frames.empty()) {
    for (Lane* l : all) keep_posted(b, *l, depth);
    b.world->run(64);
    if (b.world->cycle - start > 100000) {
      VDL_ERROR("watchdog: no frame left a within 100,000 cycles of the first doorbells");
      ok = false;
      break;
    }
  }
  line.from = line.frames.front().last + warmup;
  line.to = line.from + cycles;
  bool starved = false;
  while (ok && b.world->cycle < line.to && !b.world->stopped) {
    for (Lane* l : all) {
      keep_posted(b, *l, depth);
      if (l->flow.done()) starved = true;
    }
    b.world->run(64);
  }
  if (starved) VDL_ERROR("a QP ran out of messages inside the measured window, so the window is not backlogged");
  if (ok) ok = run_out(b, uint64_t(b.opt.num("drain_limit", 200000)));
  if (ok) b.quiesce(2000);

  // Class bytes against shares
  bool model = !b.endpoint[0]->is_rtl();
  std::vector<double> class_wire(shares.size(), 0);
  for (auto& [qpn, wire] : line.qp_wire) {
    auto it = class_of.find(qpn);
    if (it != class_of.end()) class_wire[it->second] += double(wire);
  }
  double total = 0, share_sum = 0;
  for (size_t k = 0; k < shares.size(); k++) {
    total += class_wire[k];
    share_sum += double(shares[k]);
  }
  double busy = 100.0 * double(line.window_wire) / (double(cycles) * kLineBytesPerCycle);
  std::string split;
  double worst = 0;
  for (size_t k = 0; k < shares.size(); k++) {
    double want = 100.0 * double(shares[k]) / share_sum;
    double seen = total > 0 ? 100.0 * class_wire[k] / total : 0;
    char text[96];
    std::snprintf(text, sizeof text, "%sclass %d share %lld %.1f %% (expected %.1f %%)", k ? ", " : "",
                  classes[k], (long long)shares[k], seen, want);
    split += text;
    if (std::fabs(seen - want) > std::fabs(worst)) worst = seen - want;
    if (!model && total > 0 && std::fabs(seen - want) > tolerance)
      VDL_ERROR("%s class %d of share %lld sent %.1f %% of the class bytes, expected %.1f %% within %.1f points",
                type_name(type), classes[k], (long long)shares[k], seen, want, tolerance);
  }
  std::printf("TARGET %s: %s classes %s; worst %+.1f points (bound %.1f%s), QPs of a class %s, a's port %.1f %% "
              "busy over %llu cycles (bound >= %.0f %%), make test (%s)\n",
              b.name.c_str(), type_name(type), split.c_str(), worst, tolerance,
              model ? ", not checked as the model has no class scheduler" : "",
              model ? "not checked" : "within two quanta of their class average", busy,
              (unsigned long long)cycles, busy_min, b.name.c_str());
  if (!total) VDL_ERROR("no data frame left a in the measured window");
  if (busy < busy_min)
    VDL_ERROR("a's port was %.1f %% busy over the window with every class backlogged, below %.0f %%", busy,
              busy_min);
  if (line.resent) VDL_ERROR("a resent %llu frames on a link without loss", (unsigned long long)line.resent);

  // QPs of one class against the class average
  for (size_t k = 0; k < shares.size() && !model; k++) {
    double average = class_wire[k] / double(qps);
    for (size_t j = 0; j < qps; j++) {
      uint32_t qpn = lanes[k * qps + j].qp[1].qpn;
      double off = double(line.qp_wire[qpn]) - average;
      if (std::fabs(off) > double(2 * kQuantum))
        VDL_ERROR("QP %u of class %d sent %+.0f wire bytes from its class average, more than two quanta (%llu)",
                  lanes[k * qps + j].qp[0].qpn, classes[k], off, (unsigned long long)(2 * kQuantum));
    }
  }

  expect_done(b, all, ok);
  b.board.tx_hook = nullptr;
  return ok;
}

}  // namespace

bool run_share1_test(const std::string& test, Bench& b, bool* ok) {
  if (test == "share1_alone")
    *ok = test_alone(b);
  else if (test == "share1_split")
    *ok = test_split(b);
  else
    return false;
  return true;
}

}  // namespace tb
