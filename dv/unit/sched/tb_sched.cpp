// vdl_sched testbench: a send-queue and line model around the scheduler, checked against the
// eligibility and pacing rules and against the shares the weighted DRR rules predict
#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vdut.h"
#include "Vdut___024root.h"
#include "verilated.h"

namespace vdl {
const int QPS_RTS = 3, QPS_ERROR = 4;
const int CLASS_EXACT = 0, CLASS_MINIMUM = 1, CLASS_BEST_EFFORT = 2, CLASS_OFF = 3;
const int GRANT_NEW = 0, GRANT_RETX = 1, GRANT_RDRESP = 2;
const int NUM_QP = 1024;
const int WIRE_EXTRA = 106 + 4 + 24;
}  // namespace vdl

// 100 Gb/s at 384 MHz
static const double kLineBytesPerCycle = 100e9 / 8 / 384e6;
// Grants the scheduler keeps out between decision and release
static const int kGrantCap = 2;

static long g_errors = 0;
static bool g_counts = false;
#define CHECK(cond, ...)                                          \
  do {                                                            \
    if (!(cond)) {                                                \
      if (g_errors < 12) {                                        \
        std::printf("  mismatch at %s:%d: ", __FILE__, __LINE__); \
        std::printf(__VA_ARGS__);                                 \
        std::printf("\n");                                        \
      }                                                           \
      g_errors++;                                                 \
    }                                                             \
  } while (0)

struct ClassCfg {
  int type = vdl::CLASS_OFF;
  int share = 0;
  uint32_t rate = 0;  // bytes per 1,024 cycles
};

struct QpModel {
  int qpn = 0;
  int cls = 0;
  bool active = false;
  bool backlogged = true;
  bool rts = true;
  bool window = true;
  bool prep_new = false;
  bool prep_rd = false;
  bool read_server = false;  // answers READs: its work is READ responses
  bool held = false;
  uint32_t payload = 1024;
  bool random_size = false;
  uint32_t message = 0;  // message bytes, so the last packet of each is short
  uint32_t message_left = 0;
  uint32_t next_bytes = 0;  // wire length of the prepared packet
  long to_send = -1;        // packets left before it stops offering, -1 for no end
  bool end_last = true;     // its last packet ends a message (not a resend, say)
  long left_rts_at = -100;  // cycle of its last update out of RTS
  long free_at = 0;         // the scheduler releases a QP three cycles after its charge
  // pacer model
  uint32_t rate = 0;   // cycles per 64 bytes, 8.8
  uint32_t burst = 0;  // bytes
  double tat = 0;      // cycles
  // measured
  uint64_t bytes = 0;
  uint64_t window_bytes = 0;
  long grants = 0;
};

struct Config {
  std::string name;
  uint32_t seed = 1;
  long warmup = 20000;
  long measure = 200000;
  double refuse = 0.0;
  double stale = 0.0;       // prepared length reported wrong, corrected at the charge
  long max_wait_limit = -1; // longest wait of an eligible QP for a grant
  int queue_depth = 4;      // packets the send-queue stand-in holds in front of the line
  int backlog_min = 4;      // packets queued that raise sq_sched_backlog
  bool ack_load = false;
  bool check_shares = true;
  double share_tolerance = 2.0;
  double jain_min = 0.98;
  double line_min = 0.9;    // part of the line the measured window must keep busy
  double spread_limit = 8460;  // bytes a QP may stray from its class average, two quanta
  long disable_from = -1;  // host_cfg_tx_enable low from here
  long disable_to = -1;
  long reset_at = -1;      // core reset for three cycles from here
  bool expect_set = false;  // shares given by the test instead of the DRR prediction
  double expect[8] = {0};
  int scenario = 0;         // one of the timed scenarios below, 0 for none
};

// Timed scenarios
const int kAwayLeftRts = 1, kAwayNoBacklog = 2, kShareWriteRefill = 3;

class Bench {
 public:
  explicit Bench(const Config& cfg) : cfg_(cfg), rng_(cfg.seed) {
    ctx_ = std::make_unique<VerilatedContext>();
    dut_ = std::make_unique<Vdut>(ctx_.get());
    qps_.resize(vdl::NUM_QP);
    for (int i = 0; i < vdl::NUM_QP; i++) qps_[i].qpn = i;
  }

  ClassCfg classes[8];
  std::vector<QpModel> qps_;
  int run();
  Config cfg_;
  std::mt19937_64 rng_;

 private:
  bool chance(double p) { return std::uniform_real_distribution<double>(0, 1)(rng_) < p; }
  int range(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng_); }
  void drive();
  void sample();
  uint32_t packet_bytes(QpModel& qp);
  bool pacer_allows(const QpModel& qp) const;
  uint32_t reported_bytes(QpModel& qp) {
    return chance(cfg_.stale) ? (uint32_t)range(vdl::WIRE_EXTRA + 1, vdl::WIRE_EXTRA + 4096)
                              : qp.next_bytes;
  }

  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vdut> dut_;
  long cycle_ = 0;
  bool measuring_ = false;

  struct Pending {
    long due;
    int qpn;
    int kind;
  };
  std::deque<Pending> ops_;
  struct Prep {
    long due;
    int qpn;
  };
  std::vector<Prep> preps_;
  std::deque<int> upd_;
  std::deque<double> wire_;
  double wire_credit_ = 0;
  long last_grant_ = -10;
  int outstanding_ = 0;
  long ack_grants_ = 0;
  long data_grants_ = 0;
  long read_grants_ = 0;
  bool ack_req_ = false;
  int charge_qpn_ = -1;
  uint32_t charge_bytes_ = 0;
  int prep_qpn_ = -1;
  int grant_parity_ = -1;
  uint64_t class_bytes_[8] = {0};
  uint64_t class_window_bytes_[8] = {0};
  uint64_t total_window_bytes_ = 0;
  long idle_slots_ = 0;
  long wait_ = 0;
  long max_wait_ = 0;
  std::deque<long> recent_charges_;  // charges whose release the scheduler has not yet seen

  // Timed scenarios
  void script();
  void script_left_rts();
  void script_no_backlog();
  void script_share_write();
  void offer(QpModel& qp, long packets, bool end_last, long delay);
  void leave_rts(QpModel& qp);
  void check_deficit();
  bool watching_ = true;
  int step_ = 0;
  int trial_ = 0;
  long mark_ = -1;
  long write_at_ = -1;
  long last_prep_due_ = -1;
  int preps_counted_ = 0;
  long trial_grants_ = 0;       // grants of the leaving QP in this trial
  long other_grants_ = 0;       // grants of the other class meanwhile
  long room_decisions_ = 0;
  long worst_ = 0;
  long trial_wait_ = 0;
  int grant_qpn_seen_ = -1;     // QP granted in this cycle, -1 for none
  bool deficit_known_ = false;
  int32_t last_deficit_ = 0;
};

uint32_t Bench::packet_bytes(QpModel& qp) {
  uint32_t payload = qp.payload;
  if (qp.random_size) payload = range(1, qp.payload);
  if (qp.message) {
    if (qp.message_left == 0) qp.message_left = qp.message;
    payload = std::min(payload, qp.message_left);
    qp.message_left -= payload;
  }
  return payload + vdl::WIRE_EXTRA;
}

// Token bucket by the theoretical arrival time, in cycles
bool Bench::pacer_allows(const QpModel& qp) const {
  if (qp.rate == 0) return true;
  double span = (double)qp.burst * qp.rate / 256.0 / 64.0;
  return qp.tat - (double)cycle_ <= span + 1.0;
}

void Bench::drive() {
  Vdut* d = dut_.get();
  if (cfg_.scenario) script();
  d->ctx_init_done = cycle_ > 20;
  d->host_cfg_tx_enable = cycle_ > 40 && !(cycle_ >= cfg_.disable_from && cycle_ < cfg_.disable_to);
  d->tmr_now_ts = (uint32_t)cycle_;
  d->tmr_tick = 0;
  d->host_qp_wr_valid = 0;
  d->host_sched_pacer_valid = 0;
  for (int c = 0; c < 8; c++) {
    d->host_cfg_class_type = (d->host_cfg_class_type & ~(3u << (2 * c))) | (classes[c].type << (2 * c));
  }
  uint64_t share = 0;
  for (int c = 0; c < 8; c++) share |= (uint64_t)classes[c].share << (8 * c);
  d->host_cfg_class_share = share;
  for (int c = 0; c < 8; c++) d->host_cfg_class_rate[c] = classes[c].rate;

  // Pacer commands in the first cycles
  static int pacer_next = 0;
  if (cycle_ > 5 && cycle_ < 5 + 2 * vdl::NUM_QP && cycle_ % 2 == 0) {
    while (pacer_next < vdl::NUM_QP && qps_[pacer_next].rate == 0) pacer_next++;
    if (pacer_next < vdl::NUM_QP) {
      d->host_sched_pacer_valid = 1;
      d->host_sched_pacer_qpn = pacer_next;
      d->host_sched_pacer_rate = qps_[pacer_next].rate;
      d->host_sched_pacer_burst = qps_[pacer_next].burst;
      qps_[pacer_next].tat = cycle_;
      pacer_next++;
    }
  }

  // Context updates
  d->ctx_upd_valid = 0;
  d->ctx_upd_to_error = 0;
  // Nothing is sent while the scheduler is in reset, where it would be lost
  if (!upd_.empty() && d->rst_n) {
    QpModel& qp = qps_[upd_.front()];
    upd_.pop_front();
    d->ctx_upd_valid = 1;
    d->ctx_upd_qpn = qp.qpn;
    d->ctx_upd_state = qp.rts ? vdl::QPS_RTS : vdl::QPS_ERROR;
    d->ctx_upd_class = qp.cls;
    d->ctx_upd_window_open = qp.window;
    d->ctx_upd_retx_pending = 0;
    d->ctx_upd_una = 0;
    d->ctx_upd_next_psn = 0;
    d->ctx_upd_epsn = 0;
    d->ctx_upd_err_cause = 0;
  }

  // Send-queue stand-in: the op returns after a few cycles, then the packet waits for room in
  // a short queue in front of the line. The charge and the cleared prepared bit go together.
  d->sq_sched_charge_valid = 0;
  d->sq_sched_prep_valid = 0;
  d->sq_sched_prep_end = 0;
  d->sq_sched_backlog = wire_.size() >= (size_t)cfg_.backlog_min;
  d->sq_sched_room = wire_.size() < (size_t)cfg_.queue_depth;
  charge_qpn_ = -1;
  prep_qpn_ = -1;
  if (!ops_.empty() && ops_.front().due <= cycle_ && wire_.size() < (size_t)cfg_.queue_depth) {
    Pending op = ops_.front();
    ops_.pop_front();
    QpModel& qp = qps_[op.qpn];
    bool refused = op.kind == vdl::GRANT_NEW && chance(cfg_.refuse);
    // The op of a QP that has left RTS is refused, and its prepared packet is dropped
    if (!qp.rts) {
      refused = true;
      qp.prep_new = false;
      qp.prep_rd = false;
    }
    uint32_t bytes = refused ? 0 : qp.next_bytes;
    d->sq_sched_charge_valid = 1;
    d->sq_sched_charge_qpn = qp.qpn;
    d->sq_sched_charge_class = qp.cls;
    d->sq_sched_charge_bytes = bytes;
    charge_qpn_ = qp.qpn;
    charge_bytes_ = bytes;
    bool more = false;
    if (!refused) {
      wire_.push_back(bytes);
      if (op.kind == vdl::GRANT_RDRESP)
        qp.prep_rd = false;
      else
        qp.prep_new = false;
      if (qp.to_send > 0) qp.to_send--;
      more = qp.backlogged && qp.to_send != 0;
      if (more) preps_.push_back({cycle_ + range(3, 20), qp.qpn});
    }
    d->sq_sched_prep_valid = 1;
    d->sq_sched_prep_qpn = qp.qpn;
    d->sq_sched_prep_new = qp.prep_new;
    d->sq_sched_prep_retx = 0;
    d->sq_sched_prep_rdresp = qp.prep_rd;
    d->sq_sched_prep_bytes = reported_bytes(qp);
    // A QP that has run out of work has nothing on the way after this packet
    d->sq_sched_prep_end = !refused && !more && qp.end_last;
    prep_qpn_ = qp.qpn;
    qp.free_at = cycle_ + 4;
  }
  if (prep_qpn_ < 0 && d->rst_n) {
    for (size_t i = 0; i < preps_.size(); i++) {
      if (preps_[i].due <= cycle_) {
        QpModel& qp = qps_[preps_[i].qpn];
        preps_.erase(preps_.begin() + i);
        if (qp.read_server)
          qp.prep_rd = true;
        else
          qp.prep_new = true;
        qp.next_bytes = packet_bytes(qp);
        d->sq_sched_prep_valid = 1;
        d->sq_sched_prep_bytes = reported_bytes(qp);
        d->sq_sched_prep_qpn = qp.qpn;
        d->sq_sched_prep_new = qp.prep_new;
        d->sq_sched_prep_retx = 0;
        d->sq_sched_prep_rdresp = qp.prep_rd;
        d->sq_sched_prep_end = 0;
        break;
      }
    }
  }

  // The line
  wire_credit_ += kLineBytesPerCycle;
  if (wire_.empty()) wire_credit_ = std::min(wire_credit_, kLineBytesPerCycle);
  while (!wire_.empty() && wire_credit_ >= wire_.front()) {
    wire_credit_ -= wire_.front();
    wire_.pop_front();
  }

  // ACK work
  if (cfg_.ack_load) ack_req_ = cycle_ > 1000;
  d->loss_sched_ack_req = ack_req_;
}

void Bench::sample() {
  Vdut* d = dut_.get();
  // Longest time an eligible QP waits for a grant, with fewer grants out than the cap and room
  // in the send-queue stand-in
  if (cfg_.max_wait_limit >= 0 && d->host_cfg_tx_enable && d->ctx_init_done && measuring_ &&
      watching_) {
    bool eligible = false;
    for (auto& qp : qps_)
      if (qp.active && !qp.held && qp.rts && qp.prep_new && qp.window && cycle_ >= qp.free_at &&
          pacer_allows(qp) && !(d->sched_sq_grant_valid && d->sched_sq_grant_qpn == qp.qpn))
        eligible = true;
    while (!recent_charges_.empty() && recent_charges_.front() < cycle_ - 4)
      recent_charges_.pop_front();
    bool below_cap = outstanding_ + (int)recent_charges_.size() < kGrantCap &&
                     wire_.size() < (size_t)cfg_.queue_depth;
    wait_ = eligible && below_cap ? wait_ + 1 : 0;
    max_wait_ = std::max(max_wait_, wait_);
    trial_wait_ = std::max(trial_wait_, wait_);
  }
  if (d->sched_loss_ack_grant) {
    CHECK(ack_req_, "ACK grant without a request");
    CHECK(d->host_cfg_tx_enable && d->ctx_init_done, "ACK grant while disabled");
    ack_grants_++;
  }
  if (!d->rst_n) CHECK(!d->sched_sq_grant_valid && !d->sched_loss_ack_grant, "grant in reset");
  if (d->sched_sq_grant_valid) {
    CHECK(cycle_ - last_grant_ >= 2, "grants %ld cycles apart", cycle_ - last_grant_);
    CHECK(d->host_cfg_tx_enable && d->ctx_init_done, "grant while disabled");
    int parity = cycle_ & 1;
    if (grant_parity_ < 0) grant_parity_ = parity;
    CHECK(parity == grant_parity_, "grant off the decision cadence");
    last_grant_ = cycle_;
    QpModel& qp = qps_[d->sched_sq_grant_qpn];
    int kind = d->sched_sq_grant_kind;
    CHECK(qp.active, "grant for idle QP %d", qp.qpn);
    CHECK(!qp.held, "QP %d granted again before its charge", qp.qpn);
    // The search runs on the state bits of the cycle before, so a grant may still follow the
    // update that takes its QP out of RTS
    CHECK(qp.rts || cycle_ - qp.left_rts_at <= 3, "QP %d granted outside RTS", qp.qpn);
    CHECK(classes[qp.cls].type != vdl::CLASS_OFF, "grant in a class that is off");
    if (kind == vdl::GRANT_NEW)
      CHECK(qp.prep_new && qp.window, "QP %d granted without a prepared packet", qp.qpn);
    else if (kind == vdl::GRANT_RDRESP)
      CHECK(qp.prep_rd, "QP %d READ grant without a response", qp.qpn);
    else
      CHECK(false, "retransmission grant with none prepared");
    CHECK(pacer_allows(qp), "QP %d granted beyond its pacer (tat %.1f now %ld)", qp.qpn, qp.tat,
          cycle_);
    qp.held = true;
    qp.grants++;
    outstanding_++;
    if (kind == vdl::GRANT_RDRESP)
      read_grants_++;
    else
      data_grants_++;
    ops_.push_back({cycle_ + range(5, 9), qp.qpn, kind});
    grant_qpn_seen_ = qp.qpn;
  } else {
    grant_qpn_seen_ = -1;
  }

  // Charges as seen by the scheduler
  if (charge_qpn_ >= 0) {
    QpModel& qp = qps_[charge_qpn_];
    qp.held = false;
    outstanding_--;
    recent_charges_.push_back(cycle_);
    qp.bytes += charge_bytes_;
    class_bytes_[qp.cls] += charge_bytes_;
    if (measuring_) {
      qp.window_bytes += charge_bytes_;
      class_window_bytes_[qp.cls] += charge_bytes_;
      total_window_bytes_ += charge_bytes_;
    }
    if (qp.rate) {
      double base = std::max(qp.tat, (double)cycle_);
      qp.tat = base + (double)charge_bytes_ * qp.rate / 256.0 / 64.0;
    }
  }

  // Decisions with room since the last grant of the QP that went quiet
  if (cfg_.scenario == kAwayNoBacklog && step_ == 2 && grant_parity_ >= 0 &&
      (cycle_ & 1) != grant_parity_ && d->sq_sched_room && outstanding_ < 8)
    room_decisions_++;
  if (cfg_.scenario == kShareWriteRefill) check_deficit();
}

// X in class 0 of share 255 leaves or goes quiet, Y is alone in a class of share 1
static const int kQpX = 100, kQpY = 600;
static const int kDone = 99;

void Bench::offer(QpModel& qp, long packets, bool end_last, long delay) {
  qp.to_send = packets;
  qp.end_last = end_last;
  preps_.push_back({cycle_ + delay, qp.qpn});
}

void Bench::leave_rts(QpModel& qp) {
  qp.rts = false;
  qp.left_rts_at = cycle_;
  upd_.push_back(qp.qpn);
  preps_.erase(std::remove_if(preps_.begin(), preps_.end(),
                              [&](const Prep& prep) { return prep.qpn == qp.qpn; }),
               preps_.end());
}

void Bench::script() {
  if (cfg_.scenario == kAwayLeftRts) script_left_rts();
  if (cfg_.scenario == kAwayNoBacklog) script_no_backlog();
  if (cfg_.scenario == kShareWriteRefill) script_share_write();
}

// X sends a few packets and is granted once more with nothing prepared behind that packet.
// The update that takes it out of RTS comes 1 to 20 cycles after that grant, so in some trials
// the grant is still held and in others the op has passed. Y alone must then be served as a
// class of share 1 alone is, both while X is out and once X is in RTS again with nothing
// prepared, which a busy bit left over from before would spoil.
void Bench::script_left_rts() {
  static const long kPlacements[] = {1, 2, 4, 7, 12, 20};
  static const int kTrials = 6;
  QpModel& x = qps_[kQpX];
  switch (step_) {
    case 0:
      if (cycle_ < 2000) break;
      watching_ = false;
      trial_grants_ = 0;
      offer(x, -1, false, 10);
      step_ = 1;
      break;
    case 1:
      if (grant_qpn_seen_ == kQpX && ++trial_grants_ == 4) {
        x.to_send = 1;
        mark_ = cycle_;
        step_ = 2;
      }
      break;
    case 2:
      if (cycle_ - mark_ < kPlacements[trial_ % 6]) break;
      leave_rts(x);
      mark_ = cycle_;
      step_ = 3;
      break;
    case 3:
      if (cycle_ - mark_ < 30) break;
      watching_ = true;
      wait_ = 0;
      trial_wait_ = 0;
      mark_ = cycle_;
      step_ = 4;
      break;
    case 4:
      if (cycle_ - mark_ < 1500) break;
      std::printf("- trial %d: update %ld cycles after the grant, longest wait of Y %ld cycles",
                  trial_, kPlacements[trial_ % 6], trial_wait_);
      trial_wait_ = 0;
      x.rts = true;
      upd_.push_back(kQpX);
      mark_ = cycle_;
      step_ = 5;
      break;
    case 5:
      if (cycle_ - mark_ < 400) break;
      std::printf(" out of RTS, %ld back in RTS\n", trial_wait_);
      watching_ = false;
      if (++trial_ < kTrials) {
        trial_grants_ = 0;
        offer(x, -1, false, 10);
        step_ = 1;
      } else {
        step_ = kDone;
      }
      break;
    default:
      break;
  }
}

// X stays in RTS and its last grant is followed by nothing, as after a last resend, and
// vdl_sq never shows a backlog. Class 0 counts as coming until its stall budget of 63
// decisions with room is used up, one decision later Y must be refilled as a class of share 1
// alone, and from then on served at once.
void Bench::script_no_backlog() {
  static const int kTrials = 3;
  static const long kBudget = 63 + 1;
  QpModel& x = qps_[kQpX];
  switch (step_) {
    case 0:
      if (cycle_ < 2000) break;
      watching_ = false;
      trial_grants_ = 0;
      offer(x, 8, false, 10);
      step_ = 1;
      break;
    case 1:
      if (grant_qpn_seen_ == kQpX && ++trial_grants_ == 8) {
        room_decisions_ = 0;
        mark_ = cycle_;
        step_ = 2;
      }
      break;
    case 2:
      if (room_decisions_ < kBudget) break;
      std::printf("- trial %d: %ld decisions with room in %ld cycles after the last grant of X",
                  trial_, room_decisions_, cycle_ - mark_);
      watching_ = true;
      wait_ = 0;
      trial_wait_ = 0;
      mark_ = cycle_;
      step_ = 3;
      break;
    case 3:
      if (cycle_ - mark_ < 3000) break;
      std::printf(", longest wait of Y after them %ld cycles\n", trial_wait_);
      watching_ = false;
      if (++trial_ < kTrials) {
        trial_grants_ = 0;
        offer(x, 8, false, 10);
        step_ = 1;
      } else {
        step_ = kDone;
      }
      break;
    default:
      break;
  }
}

// Class 1 (Y) goes from share 1 to share 255 in a cycle placed from 2 before to 5 after one of
// the next four preparations of Y, and X posts an 8-packet message 20 cycles later. Class 0
// is at share 0 for a few cycles before that, which clears its deficit, so X starts from zero
// whatever class 0 was given while X was idle. Y is back at share 1 once X is done.
// A refill comes in the first decision Y is ready for, two or three cycles after its
// preparation whether or not there is room, and every second one of them finds class 1 spent,
// so the write lands in every cycle around a refill decision of each kind (128 and 4 quanta).
// The deficit of class 1 is checked in every cycle (check_deficit).
//
// Bound on Y's grants while X has work: when the write lands, class 1 holds at most one
// quantum of share 255 (16,320 bytes), since a refill comes only at or below zero and gives at
// most one such quantum or 128 quanta of share 1. Class 0 starts at zero and must be above
// zero before each of X's 8 grants, so it needs more than 7 frames of 4,230 bytes, which two
// refills at a multiple of one cover. Class 1 gets the same two, so at most 48,960 bytes or 12
// grants, plus one decided before X was ready and one per run of class 1 for the charge that
// lands after the next decision: 16. A refill of 128 quanta of share 255 would instead fill
// class 1 to its ceiling, about 124 frames.
void Bench::script_share_write() {
  static const int kTrials = 32;
  static const long kBound = 16;
  QpModel& x = qps_[kQpX];
  QpModel& y = qps_[kQpY];
  switch (step_) {
    case 0:
      if (cycle_ < 2000 || cycle_ - mark_ < 600) break;
      preps_counted_ = 0;
      step_ = 1;
      [[fallthrough]];
    case 1:
      for (const Prep& prep : preps_) {
        if (prep.qpn != kQpY || prep.due <= last_prep_due_) continue;
        last_prep_due_ = prep.due;
        if (++preps_counted_ == 1 + trial_ / 8) {
          write_at_ = prep.due - 2 + trial_ % 8;
          step_ = 2;
        }
      }
      break;
    case 2:
      if (cycle_ < write_at_) break;
      classes[y.cls].share = 255;
      mark_ = cycle_;
      step_ = 3;
      break;
    case 3:
      if (cycle_ - mark_ == 10) classes[x.cls].share = 0;
      if (cycle_ - mark_ == 14) classes[x.cls].share = 255;
      if (cycle_ - mark_ < 20) break;
      offer(x, 8, true, 0);
      trial_grants_ = 0;
      other_grants_ = 0;
      mark_ = cycle_;
      step_ = 4;
      break;
    case 4:
      if (grant_qpn_seen_ == kQpY) other_grants_++;
      if (grant_qpn_seen_ == kQpX) trial_grants_++;
      if (trial_grants_ == 8 || cycle_ - mark_ > 40000) {
        worst_ = std::max(worst_, other_grants_);
        CHECK(trial_grants_ == 8, "trial %d: X sent %ld of 8 packets in 40,000 cycles", trial_,
              trial_grants_);
        CHECK(other_grants_ <= kBound, "trial %d: Y granted %ld times while X had work", trial_,
              other_grants_);
        mark_ = cycle_;
        step_ = 5;
      }
      break;
    case 5:
      if (cycle_ - mark_ < 20) break;
      classes[y.cls].share = 1;
      mark_ = cycle_;
      step_ = ++trial_ < kTrials ? 0 : kDone;
      if (step_ == kDone)
        std::printf("- most grants of Y while X had work: %ld, trials done at cycle %ld\n", worst_,
                    cycle_);
      break;
    default:
      break;
  }
}

// A refill gives class 1 the multiple of the share its reach bits were formed from. Above
// -16,320 bytes one quantum of share 255 brings it above zero, and 128 quanta of share 1 are
// 8,192 bytes, so no cycle may add more than 16,320 there. Nothing in this scenario is
// refunded, so only a refill raises the deficit.
void Bench::check_deficit() {
  int32_t raw = (int32_t)dut_->rootp->vdl_sched__DOT__deficit[qps_[kQpY].cls];
  int32_t deficit = (int32_t)((uint32_t)raw << 12) >> 12;
  if (deficit_known_ && last_deficit_ > -16320)
    CHECK(deficit - last_deficit_ <= 16320, "class %d deficit rose from %d to %d in one cycle",
          qps_[kQpY].cls, last_deficit_, deficit);
  deficit_known_ = dut_->rst_n;
  last_deficit_ = deficit;
}

int Bench::run() {
  Vdut* d = dut_.get();
  d->rst_n = 0;
  d->clk = 0;
  d->host_cfg_class_type = 0;
  d->host_cfg_class_share = 0;
  d->loss_sched_ack_req = 0;
  d->eval();
  d->clk = 1;
  d->eval();
  d->clk = 0;
  d->eval();
  d->rst_n = 1;

  for (auto& qp : qps_) {
    if (!qp.active) continue;
    upd_.push_back(qp.qpn);
    if (qp.to_send != 0) preps_.push_back({200 + range(0, 400), qp.qpn});
  }
  watching_ = cfg_.scenario == 0;

  long end = cfg_.warmup + cfg_.measure;
  while (cycle_ < end) {
    measuring_ = cycle_ >= cfg_.warmup;
    if (cycle_ == cfg_.reset_at) {
      // Reset in mid-traffic: the models forget what was in flight and bring every QP back
      d->rst_n = 0;
      ops_.clear();
      preps_.clear();
      upd_.clear();
      wire_.clear();
      outstanding_ = 0;
      grant_parity_ = -1;
      for (auto& qp : qps_) {
        qp.held = false;
        qp.prep_new = false;
        qp.prep_rd = false;
        if (!qp.active) continue;
        upd_.push_back(qp.qpn);
        preps_.push_back({cycle_ + 3, qp.qpn});
      }
    }
    if (cycle_ == cfg_.reset_at + 3) d->rst_n = 1;
    d->clk = 0;
    d->eval();
    drive();
    d->eval();
    sample();
    d->clk = 1;
    d->eval();
    cycle_++;
  }
  d->final();

  // Shares the weighted DRR rules predict: every backlogged exact or minimum class in
  // proportion to its share, an exact class capped by its rate, best effort only on leftovers
  double predicted[8] = {0};
  {
    double line = kLineBytesPerCycle * cfg_.measure;
    bool busy[8] = {false};
    for (auto& qp : qps_)
      if (qp.active && qp.backlogged) busy[qp.cls] = true;
    double left = line;
    double weight = 0;
    bool capped[8] = {false};
    for (int c = 0; c < 8; c++)
      if (busy[c] && (classes[c].type == vdl::CLASS_EXACT || classes[c].type == vdl::CLASS_MINIMUM))
        weight += classes[c].share;
    // capped exact classes first, then the rest in proportion
    for (int round = 0; round < 8; round++) {
      bool changed = false;
      for (int c = 0; c < 8; c++) {
        if (!busy[c] || capped[c] || classes[c].type != vdl::CLASS_EXACT || weight == 0) continue;
        double fair = left * classes[c].share / weight;
        double cap = (double)classes[c].rate * cfg_.measure / 1024.0;
        if (cap < fair) {
          predicted[c] = cap;
          capped[c] = true;
          left -= cap;
          weight -= classes[c].share;
          changed = true;
        }
      }
      if (!changed) break;
    }
    for (int c = 0; c < 8; c++)
      if (busy[c] && !capped[c] &&
          (classes[c].type == vdl::CLASS_EXACT || classes[c].type == vdl::CLASS_MINIMUM))
        predicted[c] = weight > 0 ? left * classes[c].share / weight : 0;
    double used = 0;
    for (int c = 0; c < 8; c++) used += predicted[c];
    double best_weight = 0;
    for (int c = 0; c < 8; c++)
      if (busy[c] && classes[c].type == vdl::CLASS_BEST_EFFORT) best_weight += classes[c].share;
    for (int c = 0; c < 8; c++)
      if (busy[c] && classes[c].type == vdl::CLASS_BEST_EFFORT)
        predicted[c] = (line - used) * classes[c].share / best_weight;
    double sum = 0;
    for (int c = 0; c < 8; c++) sum += predicted[c];
    for (int c = 0; c < 8; c++) predicted[c] = sum > 0 ? 100.0 * predicted[c] / sum : 0;
    if (cfg_.expect_set)
      for (int c = 0; c < 8; c++) predicted[c] = cfg_.expect[c];
  }

  std::printf("- %s: %ld data grants, %ld READ grants, %ld ACK grants, line use %.1f %%\n",
              cfg_.name.c_str(), data_grants_, read_grants_, ack_grants_,
              100.0 * total_window_bytes_ / (kLineBytesPerCycle * cfg_.measure));
  for (int c = 0; c < 8; c++) {
    if (classes[c].type == vdl::CLASS_OFF && class_window_bytes_[c] == 0) continue;
    double share = total_window_bytes_ ? 100.0 * class_window_bytes_[c] / total_window_bytes_ : 0;
    double sum = 0, squares = 0;
    int n = 0;
    for (auto& qp : qps_) {
      if (!qp.active || qp.cls != c || !qp.backlogged || qp.rate) continue;
      sum += qp.window_bytes;
      squares += (double)qp.window_bytes * qp.window_bytes;
      n++;
    }
    double jain = (n && squares > 0) ? sum * sum / (n * squares) : 1.0;
    double spread = 0;
    for (auto& qp : qps_) {
      if (!qp.active || qp.cls != c || !qp.backlogged || qp.rate) continue;
      spread = std::max(spread, std::fabs((double)qp.window_bytes - sum / n));
    }
    std::printf("- class %d: %.2f %% (predicted %.2f %%), Jain %.4f over %d QPs, spread %.0f B\n",
                c, share, predicted[c], jain, n, spread);
    if (g_counts) {
      for (auto& qp : qps_)
        if (qp.active && qp.cls == c)
          std::printf(" %u:%llu", qp.payload, (unsigned long long)(qp.window_bytes / 1000));
      std::printf("\n");
    }
    if (cfg_.check_shares) {
      CHECK(std::fabs(share - predicted[c]) <= cfg_.share_tolerance,
            "class %d share %.2f %% predicted %.2f %%", c, share, predicted[c]);
      if (n > 1) CHECK(jain >= cfg_.jain_min, "class %d Jain index %.4f", c, jain);
      if (cfg_.spread_limit > 0)
        CHECK(spread <= cfg_.spread_limit, "class %d QP %.0f bytes from the class average", c,
              spread);
    }
  }
  CHECK(total_window_bytes_ > cfg_.line_min * kLineBytesPerCycle * cfg_.measure ||
            !cfg_.check_shares,
        "line not kept busy: %.1f %%",
        100.0 * total_window_bytes_ / (kLineBytesPerCycle * cfg_.measure));

  // Paced QPs stay within rate and burst, and a backlogged one gets close to its rate
  for (auto& qp : qps_) {
    if (!qp.active || qp.rate == 0) continue;
    double allowed = (double)cfg_.measure * 64.0 * 256.0 / qp.rate + qp.burst + 4230;
    double rate_bytes = (double)cfg_.measure * 64.0 * 256.0 / qp.rate;
    std::printf("- paced QP %d: %llu bytes, rate allows %.0f\n", qp.qpn,
                (unsigned long long)qp.window_bytes, rate_bytes);
    CHECK(qp.window_bytes <= allowed, "QP %d sent %llu bytes, pacer allows %.0f", qp.qpn,
          (unsigned long long)qp.window_bytes, allowed);
    CHECK(qp.window_bytes >= 0.9 * rate_bytes, "QP %d sent %llu bytes, well under its rate",
          qp.qpn, (unsigned long long)qp.window_bytes);
  }
  if (cfg_.max_wait_limit >= 0) {
    std::printf("- longest wait of an eligible QP: %ld cycles\n", max_wait_);
    CHECK(max_wait_ <= cfg_.max_wait_limit, "an eligible QP waited %ld cycles", max_wait_);
  }
  if (cfg_.scenario) CHECK(step_ == kDone, "scenario stopped at step %d of trial %d", step_, trial_);
  if (cfg_.ack_load) {
    long slots = (cfg_.warmup + cfg_.measure - 1000) / 4;
    CHECK(ack_grants_ >= slots - 10, "ACK grants %ld of %ld reserved slots", ack_grants_, slots);
    CHECK(data_grants_ > 0, "data starved by ACK work");
  }

  if (g_errors == 0) {
    std::printf("PASS %s\n", cfg_.name.c_str());
    return 0;
  }
  std::printf("FAIL %s (%ld mismatches)\n", cfg_.name.c_str(), g_errors);
  return 1;
}

// Four minimum classes of 64 QPs each at 40/30/20/10
static void fair_mix(Bench& b, int payload, bool random_size) {
  const int shares[4] = {102, 77, 51, 26};
  for (int c = 0; c < 4; c++) {
    b.classes[c].type = vdl::CLASS_MINIMUM;
    b.classes[c].share = shares[c];
  }
  for (int i = 0; i < 256; i++) {
    QpModel& qp = b.qps_[(i * 4 + 3) % 1024];
    qp.active = true;
    qp.cls = i % 4;
    qp.payload = payload;
    qp.random_size = random_size;
  }
}

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  std::string test = "fair";
  const char* arg = Verilated::commandArgsPlusMatch("test=");
  if (arg && *arg) test = std::string(arg).substr(6);

  g_counts = Verilated::commandArgsPlusMatch("counts")[0] != 0;
  Config cfg;
  cfg.name = test;
  const char* measure = Verilated::commandArgsPlusMatch("measure=");
  if (measure && *measure) cfg.measure = std::atol(measure + 9);
  Bench bench(cfg);
  bench.cfg_.name = test;
  if (test == "fair") {
    fair_mix(bench, 1024, false);
  } else if (test == "fair_mixed") {
    // random packet sizes and refused ops
    fair_mix(bench, 4096, true);
    bench.cfg_.refuse = 0.05;
    // Sizes are drawn per packet, so a QP's bytes over the window vary by sampling alone
    bench.cfg_.jain_min = 0.9;
    bench.cfg_.seed = 2;
    bench.rng_.seed(2);
  } else if (test == "fair_read") {
    // class 3 (10 %) serves READs, so its work is READ responses in the reserved slot
    fair_mix(bench, 1024, false);
    for (auto& qp : bench.qps_)
      if (qp.active && qp.cls == 3) qp.read_server = true;
  } else if (test == "exact") {
    // class 0 exact at 20 % of the line, 30 % share; three minimum classes share the rest
    fair_mix(bench, 1024, false);
    bench.classes[0].type = vdl::CLASS_EXACT;
    bench.classes[0].share = 77;
    bench.classes[0].rate = (uint32_t)(0.2 * kLineBytesPerCycle * 1024);
  } else if (test == "best_effort") {
    // class 3 best effort behind three backlogged minimum classes, class 4 best effort idle
    fair_mix(bench, 1024, false);
    bench.classes[3].type = vdl::CLASS_BEST_EFFORT;
    bench.classes[4].type = vdl::CLASS_BEST_EFFORT;
    bench.classes[4].share = 100;
  } else if (test == "pacer") {
    // class 0 holds three paced QPs at 10, 5 and 1 Gb/s and two unpaced ones, so the pacers
    // and not the class share limit the paced QPs; class 1 keeps the line busy
    bench.classes[0].type = vdl::CLASS_MINIMUM;
    bench.classes[0].share = 200;
    bench.classes[1].type = vdl::CLASS_MINIMUM;
    bench.classes[1].share = 56;
    double gbps[3] = {10, 5, 1};
    for (int i = 0; i < 5; i++) {
      QpModel& qp = bench.qps_[100 + 3 * i];
      qp.active = true;
      qp.cls = 0;
      if (i < 3) {
        double bytes_per_cycle = gbps[i] * 1e9 / 8 / 384e6;
        qp.rate = (uint32_t)(64.0 / bytes_per_cycle * 256.0);
        qp.burst = 2 * 1158;
      }
    }
    for (int i = 0; i < 64; i++) {
      QpModel& qp = bench.qps_[500 + i];
      qp.active = true;
      qp.cls = 1;
    }
    bench.cfg_.check_shares = false;
  } else if (test == "best_effort_only") {
    // two best-effort classes, 2:1, share the line when nothing else is backlogged
    bench.classes[5].type = vdl::CLASS_BEST_EFFORT;
    bench.classes[5].share = 100;
    bench.classes[6].type = vdl::CLASS_BEST_EFFORT;
    bench.classes[6].share = 50;
    bench.classes[0].type = vdl::CLASS_MINIMUM;
    bench.classes[0].share = 100;
    for (int i = 0; i < 48; i++) {
      QpModel& qp = bench.qps_[200 + 5 * i];
      qp.active = true;
      qp.cls = i % 2 ? 5 : 6;
    }
  } else if (test == "disable_reset") {
    // tx_enable drops for a while, then a core reset in mid-traffic; the shares are measured
    // after both
    fair_mix(bench, 1024, false);
    bench.cfg_.disable_from = 5000;
    bench.cfg_.disable_to = 9000;
    bench.cfg_.reset_at = 15000;
    bench.cfg_.warmup = 25000;
  } else if (test == "fair_sizes") {
    // 32 QPs per class with MTUs of 256 to 4,096 bytes and messages of 3 1/3 MTU, so every
    // third or fourth packet is short. A QP has one packet out at a time, so with fewer QPs
    // the 256-byte ones of the 40 % class could not reach their share.
    const int shares[4] = {102, 77, 51, 26};
    for (int c = 0; c < 4; c++) {
      bench.classes[c].type = vdl::CLASS_MINIMUM;
      bench.classes[c].share = shares[c];
    }
    for (int i = 0; i < 128; i++) {
      QpModel& qp = bench.qps_[(37 * i + 5) % vdl::NUM_QP];
      qp.active = true;
      qp.cls = i % 4;
      qp.payload = 256u << ((i / 4 + i / 20) % 5);
      qp.message = qp.payload * 3 + qp.payload / 3;
    }
  } else if (test == "few_sizes") {
    // Three QPs of 256, 1,024 and 4,096 bytes alone in a class, so that most of the time all
    // of them are granted or being prepared again. The queue in front of the line is as deep
    // as the descriptor queue of vdl_sq, with the backlog at the same fill.
    bench.cfg_.queue_depth = 30;
    bench.cfg_.backlog_min = 8;
    bench.classes[3].type = vdl::CLASS_MINIMUM;
    bench.classes[3].share = 128;
    const uint32_t payloads[3] = {256, 1024, 4096};
    for (int i = 0; i < 3; i++) {
      QpModel& qp = bench.qps_[40 + 300 * i];
      qp.active = true;
      qp.cls = 3;
      qp.payload = payloads[i];
    }
  } else if (test == "one_qp") {
    // one backlogged QP at 4 KB keeps the line busy and never waits for a decision
    bench.classes[2].type = vdl::CLASS_MINIMUM;
    bench.classes[2].share = 128;
    QpModel& qp = bench.qps_[700];
    qp.active = true;
    qp.cls = 2;
    qp.payload = 4096;
    bench.cfg_.max_wait_limit = 5;
  } else if (test == "one_qp_small") {
    // the same at 256 bytes with short last packets; the send-queue stand-in, not the
    // scheduler, limits one QP here, so only the wait is checked
    bench.classes[5].type = vdl::CLASS_MINIMUM;
    bench.classes[5].share = 10;
    QpModel& qp = bench.qps_[1023];
    qp.active = true;
    qp.cls = 5;
    qp.payload = 256;
    qp.message = 700;
    bench.cfg_.max_wait_limit = 5;
    bench.cfg_.check_shares = false;
  } else if (test == "qp_1024") {
    // every QP backlogged, two minimum classes at 50 %, 256-byte packets
    bench.classes[0].type = vdl::CLASS_MINIMUM;
    bench.classes[0].share = 128;
    bench.classes[7].type = vdl::CLASS_MINIMUM;
    bench.classes[7].share = 128;
    for (int i = 0; i < vdl::NUM_QP; i++) {
      QpModel& qp = bench.qps_[i];
      qp.active = true;
      qp.cls = i % 2 ? 7 : 0;
      qp.payload = 256;
    }
  } else if (test == "all_kinds") {
    // exact class 0 capped at 20 % of the line, minimum class 1 held to 32 % by the pacers of
    // its sixteen QPs, and best-effort classes 3 and 4 at 2:1 on the remaining 48 %
    bench.classes[0].type = vdl::CLASS_EXACT;
    bench.classes[0].share = 77;
    bench.classes[0].rate = (uint32_t)(0.2 * kLineBytesPerCycle * 1024);
    bench.classes[1].type = vdl::CLASS_MINIMUM;
    bench.classes[1].share = 128;
    bench.classes[3].type = vdl::CLASS_BEST_EFFORT;
    bench.classes[3].share = 100;
    bench.classes[4].type = vdl::CLASS_BEST_EFFORT;
    bench.classes[4].share = 50;
    for (int i = 0; i < 16; i++) {
      QpModel& qp = bench.qps_[300 + i];
      qp.active = true;
      qp.cls = 1;
      qp.rate = (uint32_t)(64.0 / (2e9 / 8 / 384e6) * 256.0);
      qp.burst = 2 * 1158;
    }
    const int classes[3] = {0, 3, 4};
    for (int i = 0; i < 48; i++) {
      QpModel& qp = bench.qps_[400 + 7 * i];
      qp.active = true;
      qp.cls = classes[i % 3];
      qp.payload = 256u << (i % 5);
    }
    bench.cfg_.expect_set = true;
    bench.cfg_.expect[0] = 20;
    bench.cfg_.expect[1] = 32;
    bench.cfg_.expect[3] = 32;
    bench.cfg_.expect[4] = 16;
  } else if (test == "read_deficit") {
    // half of the QPs of classes 0 and 3 serve READs; their responses may use the reserved
    // slot only while the QP has deficit, so they get no more than the data QPs beside them
    fair_mix(bench, 1024, false);
    int count[4] = {0, 0, 0, 0};
    for (auto& qp : bench.qps_)
      if (qp.active && (qp.cls == 0 || qp.cls == 3) && count[qp.cls]++ % 2 == 0)
        qp.read_server = true;
  } else if (test == "refund") {
    // one op in ten refused and one prepared length in ten wrong, both put right at the charge
    fair_mix(bench, 1024, false);
    bench.cfg_.refuse = 0.1;
    bench.cfg_.stale = 0.1;
  } else if (test == "ack_slots") {
    fair_mix(bench, 1024, false);
    bench.cfg_.ack_load = true;
    bench.cfg_.check_shares = false;
  } else if (test == "share_zero_alone") {
    // one best-effort class of share 0 and nothing else: it has the whole line
    bench.classes[2].type = vdl::CLASS_BEST_EFFORT;
    bench.classes[2].share = 0;
    for (int i = 0; i < 4; i++) {
      QpModel& qp = bench.qps_[60 + 9 * i];
      qp.active = true;
      qp.cls = 2;
    }
    bench.cfg_.expect_set = true;
    bench.cfg_.expect[2] = 100;
  } else if (test == "share_zero_minimum") {
    // a minimum class of share 0 beside a best-effort class of share 64 whose eight QPs are
    // paced to 40 % of the line: the best-effort QPs get their rate, the minimum class the rest
    bench.classes[0].type = vdl::CLASS_MINIMUM;
    bench.classes[0].share = 0;
    bench.classes[5].type = vdl::CLASS_BEST_EFFORT;
    bench.classes[5].share = 64;
    for (int i = 0; i < 8; i++) {
      QpModel& paced = bench.qps_[500 + i];
      paced.active = true;
      paced.cls = 5;
      paced.rate = (uint32_t)(64.0 / (0.05 * kLineBytesPerCycle) * 256.0);
      paced.burst = 2 * 1158;
      QpModel& open = bench.qps_[10 + 100 * i];
      open.active = true;
      open.cls = 0;
    }
    bench.cfg_.expect_set = true;
    bench.cfg_.expect[0] = 60;
    bench.cfg_.expect[5] = 40;
  } else if (test == "share_zero_beside") {
    // an exact class capped at 30 % and a minimum class paced to 25 % leave 45 % of the line
    // to a best-effort class of share 0
    bench.classes[1].type = vdl::CLASS_EXACT;
    bench.classes[1].share = 77;
    bench.classes[1].rate = (uint32_t)(0.3 * kLineBytesPerCycle * 1024);
    bench.classes[3].type = vdl::CLASS_MINIMUM;
    bench.classes[3].share = 100;
    bench.classes[6].type = vdl::CLASS_BEST_EFFORT;
    bench.classes[6].share = 0;
    for (int i = 0; i < 8; i++) {
      QpModel& exact = bench.qps_[200 + i];
      exact.active = true;
      exact.cls = 1;
      QpModel& paced = bench.qps_[300 + i];
      paced.active = true;
      paced.cls = 3;
      paced.rate = (uint32_t)(64.0 / (0.25 / 8 * kLineBytesPerCycle) * 256.0);
      paced.burst = 2 * 1158;
    }
    for (int i = 0; i < 4; i++) {
      QpModel& spare = bench.qps_[900 + i];
      spare.active = true;
      spare.cls = 6;
    }
    bench.cfg_.expect_set = true;
    bench.cfg_.expect[1] = 30;
    bench.cfg_.expect[3] = 25;
    bench.cfg_.expect[6] = 45;
  } else if (test == "share_zero_below") {
    // a backlogged best-effort class of share 100 keeps a minimum and a best-effort class of
    // share 0 off the line
    bench.classes[4].type = vdl::CLASS_BEST_EFFORT;
    bench.classes[4].share = 100;
    bench.classes[0].type = vdl::CLASS_MINIMUM;
    bench.classes[0].share = 0;
    bench.classes[7].type = vdl::CLASS_BEST_EFFORT;
    bench.classes[7].share = 0;
    for (int i = 0; i < 64; i++) {
      QpModel& qp = bench.qps_[128 + 3 * i];
      qp.active = true;
      qp.cls = 4;
    }
    for (int i = 0; i < 8; i++) {
      QpModel& minimum = bench.qps_[700 + i];
      minimum.active = true;
      minimum.cls = 0;
      QpModel& best = bench.qps_[800 + i];
      best.active = true;
      best.cls = 7;
    }
    bench.cfg_.expect_set = true;
    bench.cfg_.expect[4] = 100;
  } else if (test == "share_zero_pair") {
    // two classes of share 0, one minimum and one best effort, alone on the line take turns
    bench.classes[5].type = vdl::CLASS_BEST_EFFORT;
    bench.classes[5].share = 0;
    bench.classes[6].type = vdl::CLASS_MINIMUM;
    bench.classes[6].share = 0;
    for (int i = 0; i < 16; i++) {
      QpModel& qp = bench.qps_[400 + 11 * i];
      qp.active = true;
      qp.cls = i % 2 ? 5 : 6;
    }
    bench.cfg_.expect_set = true;
    bench.cfg_.expect[5] = 50;
    bench.cfg_.expect[6] = 50;
  } else if (test == "share_one_minimum" || test == "share_one_best") {
    // one class of share 1 alone on the line with one 4 KB QP: a refill must make the class
    // positive at once, so the QP is granted in the first decision it can use
    bench.classes[4].type =
        test == "share_one_minimum" ? vdl::CLASS_MINIMUM : vdl::CLASS_BEST_EFFORT;
    bench.classes[4].share = 1;
    QpModel& qp = bench.qps_[333];
    qp.active = true;
    qp.cls = 4;
    qp.payload = 4096;
    bench.cfg_.max_wait_limit = 5;
    bench.cfg_.line_min = 0.99;
  } else if (test == "share_one_sizes") {
    // the same with packets of 1 to 4,096 bytes drawn per packet, so every frame length meets
    // the refill
    bench.classes[1].type = vdl::CLASS_MINIMUM;
    bench.classes[1].share = 1;
    QpModel& qp = bench.qps_[17];
    qp.active = true;
    qp.cls = 1;
    qp.payload = 4096;
    qp.random_size = true;
    bench.cfg_.max_wait_limit = 5;
    bench.cfg_.check_shares = false;
  } else if (test == "share_small_pair" || test == "share_small_third" ||
             test == "share_small_three") {
    // minimum classes at 1:2, 1:3 and 1:1:2, four 4 KB QPs each, keep their byte proportions
    // over thousands of refills, with the queue in front of the line as deep as the
    // descriptor queue of vdl_sq and the backlog at the same fill
    bench.cfg_.queue_depth = 30;
    bench.cfg_.backlog_min = 8;
    std::vector<int> shares = {1, 2};
    if (test == "share_small_third") shares = {1, 3};
    if (test == "share_small_three") shares = {1, 1, 2};
    for (size_t c = 0; c < shares.size(); c++) {
      bench.classes[2 * c + 1].type = vdl::CLASS_MINIMUM;
      bench.classes[2 * c + 1].share = shares[c];
      for (int i = 0; i < 4; i++) {
        QpModel& qp = bench.qps_[64 * c + 5 * i + 2];
        qp.active = true;
        qp.cls = 2 * c + 1;
        qp.payload = 4096;
      }
    }
    bench.cfg_.share_tolerance = 0.5;
    bench.cfg_.line_min = 0.99;
  } else if (test == "share_small_best") {
    // best-effort classes at 1:3 with packets of 256 to 4,096 bytes, behind the same queue
    bench.cfg_.queue_depth = 30;
    bench.cfg_.backlog_min = 8;
    const int shares[2] = {1, 3};
    for (int c = 0; c < 2; c++) {
      bench.classes[6 + c].type = vdl::CLASS_BEST_EFFORT;
      bench.classes[6 + c].share = shares[c];
    }
    for (int i = 0; i < 16; i++) {
      QpModel& qp = bench.qps_[700 + 13 * i];
      qp.active = true;
      qp.cls = 6 + i % 2;
      qp.payload = 256u << (i / 2 % 5);
    }
    bench.cfg_.share_tolerance = 0.5;
    bench.cfg_.spread_limit = 0;
    bench.cfg_.jain_min = 0.9;
  } else if (test == "share_wide") {
    // shares 255 and 1 side by side with the same queue: the class of share 1 gets its 0.4 %
    // and no more
    bench.cfg_.queue_depth = 30;
    bench.cfg_.backlog_min = 8;
    bench.classes[0].type = vdl::CLASS_MINIMUM;
    bench.classes[0].share = 255;
    bench.classes[7].type = vdl::CLASS_MINIMUM;
    bench.classes[7].share = 1;
    for (int i = 0; i < 5; i++) {
      QpModel& qp = bench.qps_[900 + i];
      qp.active = true;
      qp.cls = i == 4 ? 7 : 0;
      qp.payload = 4096;
    }
    bench.cfg_.share_tolerance = 0.1;
    bench.cfg_.line_min = 0.99;
  } else if (test == "share_full") {
    // one minimum class of share 255 alone keeps the line busy
    bench.classes[3].type = vdl::CLASS_MINIMUM;
    bench.classes[3].share = 255;
    QpModel& qp = bench.qps_[512];
    qp.active = true;
    qp.cls = 3;
    qp.payload = 4096;
    bench.cfg_.max_wait_limit = 5;
    bench.cfg_.line_min = 0.99;
  } else if (test == "away_left_rts" || test == "away_no_backlog" ||
             test == "share_write_refill") {
    // X of class 0 at share 255 and Y alone in a class of share 1, both minimum and 4 KB
    bench.classes[0].type = vdl::CLASS_MINIMUM;
    bench.classes[0].share = 255;
    QpModel& x = bench.qps_[kQpX];
    x.active = true;
    x.cls = 0;
    x.payload = 4096;
    x.to_send = 0;
    int y_class = test == "share_write_refill" ? 1 : 5;
    bench.classes[y_class].type = vdl::CLASS_MINIMUM;
    bench.classes[y_class].share = 1;
    QpModel& y = bench.qps_[kQpY];
    y.active = true;
    y.cls = y_class;
    y.payload = 4096;
    bench.cfg_.check_shares = false;
    bench.cfg_.warmup = 0;
    if (test == "away_left_rts") {
      bench.cfg_.scenario = kAwayLeftRts;
      bench.cfg_.max_wait_limit = 5;
      bench.cfg_.measure = 20000;
    } else if (test == "away_no_backlog") {
      bench.cfg_.scenario = kAwayNoBacklog;
      bench.cfg_.max_wait_limit = 5;
      bench.cfg_.backlog_min = 1 << 20;
      bench.cfg_.measure = 20000;
    } else {
      bench.cfg_.scenario = kShareWriteRefill;
      bench.cfg_.measure = 120000;
      bench.cfg_.queue_depth = 30;
      bench.cfg_.backlog_min = 8;
    }
  } else {
    std::printf("FAIL unknown test %s\n", test.c_str());
    return 1;
  }
  return bench.run();
}
