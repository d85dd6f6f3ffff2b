// vdl_sq testbench for READ responses whose source check fails after the request was accepted
#include <cstddef>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vdut.h"
#include "verilated.h"

// Shared definitions the test needs, typed from the include files
namespace vdl {
const int QPS_INIT = 1, QPS_RTR = 2, QPS_RTS = 3, QPS_ERROR = 4;
const int MQ_SQ = 2, MQ_BASIC = 4;
const int ARG_SQ_BASE_LO = 8, ARG_SQ_LOG = 10, ARG_BASIC = 14, ARG_PD = 15;
const int OP_TX_RDRESP = 3;
const int GRANT_RDRESP = 2;
const int ST_OK = 0, ST_REMOTE_ACCESS = 4, ST_LOCAL_PROTECTION = 6, ST_AXI_ERROR = 7;
const int SYN_NONE = 0, SYN_REMOTE_ACCESS = 3;
}  // namespace vdl

static long g_errors = 0;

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

template <size_t N>
static void put_bits(VlWide<N>& w, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1) w[bit / 32] |= mask;
    else w[bit / 32] &= ~mask;
  }
}

template <size_t N>
static void clear_wide(VlWide<N>& w) {
  for (size_t i = 0; i < N; i++) w[i] = 0;
}

struct Job {
  int qpn;
  uint32_t psn;
  uint32_t count;
  uint32_t msg_len;
  uint64_t addr;
  uint32_t key;
};

// Source regions as the translation unit sees them
struct Region {
  uint64_t base;
  uint64_t length;
  bool valid;
};

class Bench {
 public:
  Bench(const std::string& name, uint32_t seed) : name_(name), rng_(seed) {
    ctx_ = std::make_unique<VerilatedContext>();
    dut_ = std::make_unique<Vdut>(ctx_.get());
  }

  int run();

 private:
  int range(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng_); }
  void step();
  void drive();
  void sample();
  uint32_t psn_of(int qpn, uint64_t va) const;

  enum : int { kVictim = 5, kBystander = 6, kMtuCode = 2 };
  enum : uint32_t { kVictimKey = 0x77, kBystanderKey = 0x66, kMtu = 1024 };

  std::string name_;
  std::mt19937_64 rng_;
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vdut> dut_;
  long cycle_ = 0;

  // Host pulses and context updates, one a cycle
  std::deque<int> cfg_;
  struct Update {
    long due;
    int qpn;
    int state;
    bool to_error;
  };
  std::deque<Update> upd_;
  std::map<int, int> state_;

  // READ jobs, reserved and delivered in order
  std::vector<Job> jobs_;
  size_t reserved_ = 0;
  size_t delivered_ = 0;

  // Translation: the victim's region, changed by the case, and the bystander's
  std::map<uint32_t, Region> regions_;
  bool axi_fault_ = false;

  // Behavioural context, translation and payload return
  struct Reply {
    long due;
    int qpn;
    int tag;
    bool ok;
    int status;
    uint64_t va;
    uint32_t len;
  };
  std::deque<Reply> ctx_rsp_;
  std::deque<Reply> mpt_rsp_;
  std::deque<Reply> pl_returns_;
  std::deque<long> frames_due_;

  // Scheduler stand-in
  std::map<int, bool> prep_rdresp_;
  bool held_ = false;
  int last_grant_ = kBystander;

  // Results
  std::map<int, std::vector<uint32_t>> sent_;
  long first_fail_psn_ = -1;
  int want_cause_ = vdl::ST_REMOTE_ACCESS;
  int reports_ = 0;
  long report_at_ = -1;
};

uint32_t Bench::psn_of(int qpn, uint64_t va) const {
  for (const Job& j : jobs_)
    if (j.qpn == qpn && va >= j.addr && va < j.addr + std::max<uint32_t>(j.msg_len, 1))
      return j.psn + uint32_t((va - j.addr) / kMtu);
  return 0xFFFFFFFF;
}

void Bench::drive() {
  Vdut* d = dut_.get();
  d->ctx_init_done = cycle_ > 50;
  d->tmr_now_ts = (uint32_t)cycle_;
  d->tmr_tick = 0;
  d->dma_wr_done_seq = 1;
  d->host_sq_db_valid = 0;
  d->dma_err_valid = 0;
  d->rxo_sq_rderr_valid = 0;

  // Configuration
  d->host_qp_wr_valid = 0;
  if (!cfg_.empty()) {
    d->host_qp_wr_valid = 1;
    d->host_qp_wr_qpn = cfg_.front();
    d->host_qp_wr_mask = (1 << vdl::MQ_SQ) | (1 << vdl::MQ_BASIC);
    clear_wide(d->host_qp_wr_arg);
    put_bits(d->host_qp_wr_arg, 32 * vdl::ARG_SQ_BASE_LO, 32, 0x40000 + 0x1000 * cfg_.front());
    put_bits(d->host_qp_wr_arg, 32 * vdl::ARG_SQ_LOG, 32, 4);
    put_bits(d->host_qp_wr_arg, 32 * vdl::ARG_BASIC, 32, kMtuCode);
    put_bits(d->host_qp_wr_arg, 32 * vdl::ARG_PD, 32, 3);
    cfg_.pop_front();
  }

  // Context updates carry the QP state
  d->ctx_upd_valid = 0;
  d->ctx_upd_to_error = 0;
  if (!upd_.empty() && upd_.front().due <= cycle_) {
    const Update& u = upd_.front();
    state_[u.qpn] = u.state;
    d->ctx_upd_valid = 1;
    d->ctx_upd_qpn = u.qpn;
    d->ctx_upd_state = u.state;
    d->ctx_upd_to_error = u.to_error;
    d->ctx_upd_err_cause = u.to_error ? want_cause_ : 0;
    d->ctx_upd_window_open = u.state == vdl::QPS_RTS;
    d->ctx_upd_una = 0;
    d->ctx_upd_next_psn = 0;
    upd_.pop_front();
  }

  // READ jobs: reserve while a slot is free, deliver a few cycles later
  d->rxo_sq_rdjob_reserve = 0;
  d->rxo_sq_rdjob_release = 0;
  d->rxo_sq_rdjob_exec_valid = 0;
  d->rxo_sq_rdjob_valid = 0;
  d->rxo_sq_rdfence_valid = 0;
  if (delivered_ < reserved_ && range(0, 3) == 0) {
    const Job& j = jobs_[delivered_];
    d->rxo_sq_rdjob_valid = 1;
    d->rxo_sq_rdjob_qpn = j.qpn;
    d->rxo_sq_rdjob_psn = j.psn;
    d->rxo_sq_rdjob_count = j.count;
    d->rxo_sq_rdjob_addr = j.addr;
    d->rxo_sq_rdjob_key = j.key;
    d->rxo_sq_rdjob_offset = 0;
    d->rxo_sq_rdjob_msg_len = j.msg_len;
    d->rxo_sq_rdjob_sink_addr = 0x900000;
    d->rxo_sq_rdjob_sink_key = 0x88;
    d->rxo_sq_rdjob_ts = 0;
    delivered_++;
  } else if (reserved_ < jobs_.size() && cycle_ > 1200 && d->sq_rxo_rdjob_avail) {
    d->rxo_sq_rdjob_reserve = 1;
    d->rxo_sq_rdjob_exec_valid = 1;
    d->rxo_sq_rdjob_exec_qpn = jobs_[reserved_].qpn;
    reserved_++;
  }

  // Context, translation and payload replies
  d->ctx_sq_rsp_valid = 0;
  if (!ctx_rsp_.empty() && ctx_rsp_.front().due <= cycle_) {
    const Reply& r = ctx_rsp_.front();
    d->ctx_sq_rsp_valid = 1;
    d->ctx_sq_rsp_qpn = r.qpn;
    d->ctx_sq_rsp_op = vdl::OP_TX_RDRESP;
    d->ctx_sq_rsp_ok = r.ok;
    d->ctx_sq_rsp_tag = r.tag;
    clear_wide(d->ctx_sq_rsp_res);
    ctx_rsp_.pop_front();
  }
  d->ctx_sq_req_ready = 1;
  d->ctx_sq_err_ready = range(0, 2) == 0;

  d->mpt_sq_rsp_valid = 0;
  if (!mpt_rsp_.empty() && mpt_rsp_.front().due <= cycle_) {
    const Reply& r = mpt_rsp_.front();
    d->mpt_sq_rsp_valid = 1;
    d->mpt_sq_rsp_tag = r.tag;
    d->mpt_sq_rsp_ok = r.ok;
    d->mpt_sq_rsp_status = r.status;
    d->mpt_sq_rsp_pa0 = r.ok ? r.va + 0x100000000000ull : 0;
    d->mpt_sq_rsp_len0 = r.ok ? r.len : 0;
    d->mpt_sq_rsp_pa1 = 0;
    mpt_rsp_.pop_front();
  }
  d->mpt_sq_req_ready = range(0, 3) != 0;
  d->mpt_sq_epoch = 0;

  // Payload as one beat per read, and a frame event a few cycles after each descriptor
  d->dma_sq_pl_rd_valid = 0;
  d->dma_sq_pl_rd_first = 1;
  d->dma_sq_pl_rd_last = 1;
  d->dma_sq_pl_rd_err = 0;
  if (!pl_returns_.empty() && pl_returns_.front().due <= cycle_) {
    d->dma_sq_pl_rd_valid = 1;
    d->dma_sq_pl_rd_tag = pl_returns_.front().tag;
  }
  d->txb_sq_pl_rd_ready = 1;
  d->txb_obs_evt_valid = 0;
  d->txb_obs_evt_id = 0;
  if (!frames_due_.empty() && frames_due_.front() <= cycle_) {
    frames_due_.pop_front();
    d->txb_obs_evt_valid = 1;
  }
  d->dma_sq_pl_ready = 1;
  d->txb_sq_desc_ready = 1;
  d->host_sq_cqe_ready = 1;
  d->dma_sq_wqe_ready = 1;
  d->dma_sq_wqe_rd_valid = 0;

  // Scheduler stand-in: one READ-response grant at a time, the two QPs in turn
  d->sched_sq_grant_valid = 0;
  if (!held_) {
    int first = last_grant_ == kVictim ? kBystander : kVictim;
    int other = first == kVictim ? kBystander : kVictim;
    int pick = prep_rdresp_[first] ? first : prep_rdresp_[other] ? other : -1;
    if (pick >= 0 && state_[pick] == vdl::QPS_RTS) {
      d->sched_sq_grant_valid = 1;
      d->sched_sq_grant_qpn = pick;
      d->sched_sq_grant_kind = vdl::GRANT_RDRESP;
      held_ = true;
      last_grant_ = pick;
    }
  }
}

void Bench::sample() {
  Vdut* d = dut_.get();
  if (d->sq_sched_prep_valid) prep_rdresp_[d->sq_sched_prep_qpn] = d->sq_sched_prep_rdresp;
  if (d->sq_sched_charge_valid) held_ = false;

  if (d->sq_ctx_req_valid && d->ctx_sq_req_ready) {
    CHECK(d->sq_ctx_req_op == vdl::OP_TX_RDRESP, "op %d where only READ responses are prepared",
          d->sq_ctx_req_op);
    int qpn = d->sq_ctx_req_qpn;
    ctx_rsp_.push_back({cycle_ + range(3, 8), qpn, int(d->sq_ctx_req_tag), state_[qpn] == vdl::QPS_RTS, 0, 0, 0});
  }

  // Translation against the regions of the moment
  if (d->sq_mpt_req_valid && d->mpt_sq_req_ready) {
    uint32_t key = d->sq_mpt_req_key;
    uint64_t va = d->sq_mpt_req_va;
    uint32_t len = d->sq_mpt_req_len;
    int qpn = d->sq_mpt_req_qpn;
    auto it = regions_.find(key);
    bool ok = it != regions_.end() && it->second.valid && va >= it->second.base &&
              va + len <= it->second.base + it->second.length;
    int status = vdl::ST_OK;
    if (axi_fault_ && key == kVictimKey && psn_of(qpn, va) == jobs_[0].psn + 3) {
      ok = false;
      status = vdl::ST_AXI_ERROR;
    } else if (!ok) {
      status = vdl::ST_REMOTE_ACCESS;
    }
    if (!ok && qpn == kVictim && first_fail_psn_ < 0) first_fail_psn_ = psn_of(qpn, va);
    CHECK(ok || qpn == kVictim, "bystander translation at %llx failed", (unsigned long long)va);
    mpt_rsp_.push_back({cycle_ + range(4, 40), qpn, int(d->sq_mpt_req_tag), ok, status, va, len});
  }

  if (d->sq_dma_pl_valid && d->dma_sq_pl_ready)
    pl_returns_.push_back({cycle_ + range(4, 40), 0, int(d->sq_dma_pl_tag), true, 0, 0, 0});
  if (d->dma_sq_pl_rd_valid && d->sq_dma_pl_rd_ready) pl_returns_.pop_front();
  if (d->sq_txb_desc_valid && d->txb_sq_desc_ready) {
    frames_due_.push_back(cycle_ + 3);
    sent_[d->sq_txb_desc_qpn].push_back(d->sq_txb_desc_psn);
  }

  // Error reports: one for the victim, naming the first response that failed
  if (d->sq_ctx_err_valid && d->ctx_sq_err_ready) {
    reports_++;
    report_at_ = cycle_;
    CHECK(d->sq_ctx_err_qpn == kVictim, "error report for QP %d", d->sq_ctx_err_qpn);
    CHECK(d->sq_ctx_err_syn == vdl::SYN_REMOTE_ACCESS, "report syndrome %d, want remote access",
          d->sq_ctx_err_syn);
    CHECK(d->sq_ctx_err_cause == want_cause_, "report cause %d, want %d", d->sq_ctx_err_cause, want_cause_);
    CHECK(long(d->sq_ctx_err_psn) == first_fail_psn_, "report PSN %06x, want %06lx", d->sq_ctx_err_psn,
          first_fail_psn_);
    upd_.push_back({cycle_ + range(4, 7), int(d->sq_ctx_err_qpn), vdl::QPS_ERROR, true});
  }
}

void Bench::step() {
  dut_->clk = 0;
  dut_->eval();
  drive();
  dut_->eval();
  sample();
  dut_->clk = 1;
  dut_->eval();
  cycle_++;
}

int Bench::run() {
  Vdut* d = dut_.get();
  d->rst_n = 0;
  d->clk = 0;
  d->eval();
  d->clk = 1;
  d->eval();
  d->clk = 0;
  d->eval();
  d->rst_n = 1;

  // The victim reads 8 KB in one request and then 2 KB in a second one, the bystander 6 KB
  uint64_t victim_base = 0x2000000, bystander_base = 0x7000000;
  jobs_ = {{kVictim, 0x100, 8, 8192, victim_base, kVictimKey},
           {kBystander, 0x300, 6, 6144, bystander_base, kBystanderKey},
           {kVictim, 0x108, 2, 2048, victim_base + 8192, kVictimKey}};
  regions_[kBystanderKey] = {bystander_base, 6144, true};
  if (name_ == "past_end") {
    // The first request's range runs 3 KB past the region, so its sixth response fails
    regions_[kVictimKey] = {victim_base, 5 * 1024, true};
  } else {
    regions_[kVictimKey] = {victim_base, 16384, true};
    axi_fault_ = name_ == "axi";
    if (axi_fault_) want_cause_ = vdl::ST_AXI_ERROR;
  }

  bool rewritten = false;
  while (cycle_ < 20000) {
    // Set up once the unit's own sweep has ended
    if (cycle_ == 1100) {
      cfg_ = {kVictim, kBystander};
      for (int qpn : {kVictim, kBystander}) {
        upd_.push_back({1110, qpn, vdl::QPS_INIT, false});
        upd_.push_back({1112, qpn, vdl::QPS_RTR, false});
        upd_.push_back({1114, qpn, vdl::QPS_RTS, false});
      }
    }

    // Rewrite: once three responses have left, the region moves under a fresh key
    if (name_ == "rewrite" && !rewritten && sent_[kVictim].size() >= 3) {
      regions_[kVictimKey].valid = false;
      rewritten = true;
    }
    step();
  }

  // The victim's responses left in order and none at or after the failed one. A response
  // whose payload was still being read when the error came may be cut. The bystander sent all
  // of its own.
  CHECK(first_fail_psn_ >= 0, "no source check failed");
  CHECK(reports_ == 1, "%d error reports, want 1", reports_);
  const std::vector<uint32_t>& victim = sent_[kVictim];
  for (size_t i = 0; i < victim.size(); i++)
    CHECK(victim[i] == jobs_[0].psn + i, "victim response %zu has PSN %06x", i, victim[i]);
  CHECK(first_fail_psn_ < 0 || victim.size() <= size_t(first_fail_psn_ - jobs_[0].psn),
        "%zu victim responses left, want at most %ld", victim.size(), first_fail_psn_ - long(jobs_[0].psn));
  const std::vector<uint32_t>& bystander = sent_[kBystander];
  CHECK(bystander.size() == 6, "%zu bystander responses left, want 6", bystander.size());
  for (size_t i = 0; i < bystander.size(); i++)
    CHECK(bystander[i] == jobs_[1].psn + i, "bystander response %zu has PSN %06x", i, bystander[i]);
  CHECK(reserved_ == jobs_.size() && delivered_ == jobs_.size(), "jobs reserved %zu, delivered %zu", reserved_,
        delivered_);
  CHECK(!prep_rdresp_[kVictim], "the victim still offers a READ response");
  std::printf("rdnak %s: first failed PSN %06lx reported at cycle %ld, %zu victim and %zu bystander responses\n",
              name_.c_str(), first_fail_psn_, report_at_, victim.size(), bystander.size());
  std::printf("%s rdnak_%s\n", g_errors ? "FAIL" : "PASS", name_.c_str());
  return g_errors ? 1 : 0;
}

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint32_t seed = 1;
  std::string name = "past_end";
  for (int i = 1; i < argc; i++) {
    std::string a = argv[i];
    if (a.rfind("+seed=", 0) == 0) seed = std::stoul(a.substr(6));
    if (a.rfind("+test=", 0) == 0) name = a.substr(6);
  }
  Bench bench(name, seed);
  return bench.run();
}
