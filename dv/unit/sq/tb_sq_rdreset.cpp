// vdl_sq testbench for READ-response jobs across a reset of their QP
#include <cstddef>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vdut.h"
#include "verilated.h"

// Shared definitions the test needs, typed from the include files
namespace vdl {
const int QPS_RESET = 0, QPS_INIT = 1, QPS_RTR = 2, QPS_RTS = 3;
const int MQ_SQ = 2, MQ_BASIC = 4;
const int ARG_SQ_BASE_LO = 8, ARG_SQ_LOG = 10, ARG_BASIC = 14, ARG_PD = 15;
const int OP_TX_RDRESP = 3;
const int GRANT_RDRESP = 2;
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
  uint32_t psn;
  uint32_t count;
  uint32_t msg_len;
  uint64_t addr;
};

class Bench {
 public:
  explicit Bench(uint32_t seed) : rng_(seed) {
    ctx_ = std::make_unique<VerilatedContext>();
    dut_ = std::make_unique<Vdut>(ctx_.get());
  }

  int run();

 private:
  int range(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng_); }
  void step();
  void drive();
  void sample();
  void configure();
  void update(int state);
  void reserve(const Job& job, long deliver_at);

  static const int kQpn = 5;
  static const int kMtuCode = 2;  // 1,024 bytes

  std::mt19937_64 rng_;
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vdut> dut_;
  long cycle_ = 0;
  int state_ = vdl::QPS_RESET;

  // Host pulses and context updates, one a cycle
  bool cfg_due_ = false;
  std::deque<int> upd_;

  // READ jobs: a reservation now, the job at its time
  struct Delivery {
    long due;
    Job job;
  };
  std::deque<Job> reserve_due_;
  std::deque<Delivery> deliveries_;
  long reserved_ = 0;
  long delivered_ = 0;

  // Behavioural context, translation and payload return
  struct Reply {
    long due;
    int tag;
    bool ok;
    uint64_t va;
    uint32_t len;
  };
  std::deque<Reply> ctx_rsp_;
  std::deque<Reply> mpt_rsp_;
  std::deque<Reply> pl_returns_;
  std::deque<long> frames_due_;

  // Scheduler stand-in
  bool prep_rdresp_ = false;
  bool held_ = false;
  bool grants_on_ = false;

  // Expected and seen responses
  std::vector<uint32_t> old_psns_;
  std::deque<uint32_t> new_psns_;
  long reset_at_ = -1;
  long prep_clear_at_ = -1;
  long responses_ = 0;
};

void Bench::configure() { cfg_due_ = true; }

void Bench::update(int state) { upd_.push_back(state); }

void Bench::reserve(const Job& job, long deliver_at) {
  reserve_due_.push_back(job);
  deliveries_.push_back({deliver_at, job});
}

void Bench::drive() {
  Vdut* d = dut_.get();
  d->ctx_init_done = cycle_ > 50;
  d->tmr_now_ts = (uint32_t)cycle_;
  d->dma_wr_done_seq = 1;

  // Configuration
  d->host_qp_wr_valid = 0;
  if (cfg_due_) {
    cfg_due_ = false;
    d->host_qp_wr_valid = 1;
    d->host_qp_wr_qpn = kQpn;
    d->host_qp_wr_mask = (1 << vdl::MQ_SQ) | (1 << vdl::MQ_BASIC);
    clear_wide(d->host_qp_wr_arg);
    put_bits(d->host_qp_wr_arg, 32 * vdl::ARG_SQ_BASE_LO, 32, 0x40000);
    put_bits(d->host_qp_wr_arg, 32 * vdl::ARG_SQ_LOG, 32, 4);
    put_bits(d->host_qp_wr_arg, 32 * vdl::ARG_BASIC, 32, kMtuCode);
    put_bits(d->host_qp_wr_arg, 32 * vdl::ARG_PD, 32, 3);
  }

  // Context updates carry the QP state
  d->ctx_upd_valid = 0;
  d->ctx_upd_to_error = 0;
  if (!upd_.empty()) {
    state_ = upd_.front();
    upd_.pop_front();
    d->ctx_upd_valid = 1;
    d->ctx_upd_qpn = kQpn;
    d->ctx_upd_state = state_;
    d->ctx_upd_window_open = 1;
    d->ctx_upd_una = 0;
    d->ctx_upd_next_psn = 0;
    if (state_ == vdl::QPS_RESET && reset_at_ < 0) reset_at_ = cycle_;
  }

  // READ jobs
  d->rxo_sq_rdjob_reserve = 0;
  d->rxo_sq_rdjob_release = 0;
  d->rxo_sq_rdjob_exec_valid = 0;
  d->rxo_sq_rdjob_valid = 0;
  d->rxo_sq_rdfence_valid = 0;
  if (!deliveries_.empty() && deliveries_.front().due <= cycle_ && delivered_ < reserved_) {
    const Job& j = deliveries_.front().job;
    d->rxo_sq_rdjob_valid = 1;
    d->rxo_sq_rdjob_qpn = kQpn;
    d->rxo_sq_rdjob_psn = j.psn;
    d->rxo_sq_rdjob_count = j.count;
    d->rxo_sq_rdjob_addr = j.addr;
    d->rxo_sq_rdjob_key = 0x77;
    d->rxo_sq_rdjob_offset = 0;
    d->rxo_sq_rdjob_msg_len = j.msg_len;
    d->rxo_sq_rdjob_sink_addr = 0x900000;
    d->rxo_sq_rdjob_sink_key = 0x88;
    deliveries_.pop_front();
    delivered_++;
  } else if (!reserve_due_.empty() && d->sq_rxo_rdjob_avail) {
    d->rxo_sq_rdjob_reserve = 1;
    d->rxo_sq_rdjob_exec_valid = 1;
    d->rxo_sq_rdjob_exec_qpn = kQpn;
    reserve_due_.pop_front();
    reserved_++;
  }

  // Context, translation and payload replies
  d->ctx_sq_rsp_valid = 0;
  if (!ctx_rsp_.empty() && ctx_rsp_.front().due <= cycle_) {
    const Reply& r = ctx_rsp_.front();
    d->ctx_sq_rsp_valid = 1;
    d->ctx_sq_rsp_qpn = kQpn;
    d->ctx_sq_rsp_op = vdl::OP_TX_RDRESP;
    d->ctx_sq_rsp_ok = r.ok;
    d->ctx_sq_rsp_tag = r.tag;
    clear_wide(d->ctx_sq_rsp_res);
    ctx_rsp_.pop_front();
  }
  d->ctx_sq_req_ready = 1;
  d->ctx_sq_err_ready = 1;

  d->mpt_sq_rsp_valid = 0;
  if (!mpt_rsp_.empty() && mpt_rsp_.front().due <= cycle_) {
    const Reply& r = mpt_rsp_.front();
    d->mpt_sq_rsp_valid = 1;
    d->mpt_sq_rsp_tag = r.tag;
    d->mpt_sq_rsp_ok = 1;
    d->mpt_sq_rsp_status = 0;
    d->mpt_sq_rsp_pa0 = r.va + 0x100000000000ull;
    d->mpt_sq_rsp_len0 = r.len;
    d->mpt_sq_rsp_pa1 = 0;
    mpt_rsp_.pop_front();
  }
  d->mpt_sq_req_ready = 1;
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

  // Scheduler stand-in: one READ-response grant at a time, once granting is on. Jobs are taken
  // in RTR, where nothing is granted, as their responses wait for RTS.
  d->sched_sq_grant_valid = 0;
  if (grants_on_ && prep_rdresp_ && !held_) {
    d->sched_sq_grant_valid = 1;
    d->sched_sq_grant_qpn = kQpn;
    d->sched_sq_grant_kind = vdl::GRANT_RDRESP;
    held_ = true;
  }
}

void Bench::sample() {
  Vdut* d = dut_.get();
  if (d->sq_sched_prep_valid && d->sq_sched_prep_qpn == kQpn) prep_rdresp_ = d->sq_sched_prep_rdresp;
  if (d->sq_sched_charge_valid && d->sq_sched_charge_qpn == kQpn) held_ = false;
  if (reset_at_ >= 0 && prep_clear_at_ < 0 && !prep_rdresp_) prep_clear_at_ = cycle_;

  if (d->sq_ctx_req_valid && d->ctx_sq_req_ready) {
    CHECK(d->sq_ctx_req_op == vdl::OP_TX_RDRESP, "op %d where only READ responses are prepared",
          d->sq_ctx_req_op);
    bool rts = state_ == vdl::QPS_RTS;
    ctx_rsp_.push_back({cycle_ + range(3, 8), int(d->sq_ctx_req_tag), rts, 0, 0});
  }
  if (d->sq_mpt_req_valid && d->mpt_sq_req_ready)
    mpt_rsp_.push_back(
        {cycle_ + range(4, 40), int(d->sq_mpt_req_tag), true, d->sq_mpt_req_va, uint32_t(d->sq_mpt_req_len)});
  if (d->sq_dma_pl_valid && d->dma_sq_pl_ready)
    pl_returns_.push_back({cycle_ + range(4, 40), int(d->sq_dma_pl_tag), true, 0, 0});
  if (d->dma_sq_pl_rd_valid && d->sq_dma_pl_rd_ready) pl_returns_.pop_front();
  if (d->sq_txb_desc_valid && d->txb_sq_desc_ready) frames_due_.push_back(cycle_ + 3);

  // Every response on the wire belongs to a job taken after the reset, in PSN order
  if (d->sq_txb_desc_valid && d->txb_sq_desc_ready) {
    uint32_t psn = d->sq_txb_desc_psn;
    bool old = false;
    for (uint32_t p : old_psns_) old = old || p == psn;
    CHECK(!old, "response PSN %06x of a job taken before the reset left at cycle %ld", psn, cycle_);
    if (!old) {
      CHECK(!new_psns_.empty() && new_psns_.front() == psn, "response PSN %06x at cycle %ld, want %06x",
            psn, cycle_, new_psns_.empty() ? 0u : new_psns_.front());
      if (!new_psns_.empty() && new_psns_.front() == psn) new_psns_.pop_front();
    }
    responses_++;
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

  // Jobs of the first connection: one taken straight away, one held on its way by its fence
  std::vector<Job> before = {
      {0x100, 4, 3500, 0x2000000}, {0x104, 3, 2100, 0x3000000}, {0x107, 1, 0, 0}, {0x108, 2, 1800, 0x4000000}};
  std::vector<Job> after = {{0x500, 2, 2048, 0x5000000}, {0x502, 1, 700, 0x6000000}};
  for (const Job& j : before)
    for (uint32_t k = 0; k < j.count; k++) old_psns_.push_back(j.psn + k);
  for (const Job& j : after)
    for (uint32_t k = 0; k < j.count; k++) new_psns_.push_back(j.psn + k);

  long reopen_at = -1;
  while (cycle_ < 8000) {
    if (cycle_ == 1100) configure();
    if (cycle_ == 1110) update(vdl::QPS_INIT);
    if (cycle_ == 1115) update(vdl::QPS_RTR);
    if (cycle_ == 1200) {
      for (size_t i = 0; i + 1 < before.size(); i++) reserve(before[i], 1210 + 4 * i);
      reserve(before.back(), 1000000);
    }

    // Reset once the first response is prepared and the rest are queued behind it, and reopen
    // the QP only after the row checker has had its bound
    if (cycle_ > 1300 && reset_at_ < 0 && upd_.empty() && prep_rdresp_ && deliveries_.size() == 1) {
      update(vdl::QPS_RESET);
    }
    if (reset_at_ >= 0 && cycle_ == reset_at_ + 200) {
      configure();
      update(vdl::QPS_INIT);
      update(vdl::QPS_RTR);
      update(vdl::QPS_RTS);
      reopen_at = cycle_ + 3;
    }

    // The held job arrives on the new connection, then the new jobs follow
    if (reopen_at >= 0 && cycle_ == reopen_at + 10) {
      deliveries_.front().due = cycle_;
      for (size_t i = 0; i < after.size(); i++) reserve(after[i], cycle_ + 20 + 4 * i);
      grants_on_ = true;
    }
    step();
  }

  CHECK(reset_at_ >= 0, "the first response was never prepared");
  CHECK(prep_clear_at_ >= 0 && prep_clear_at_ - reset_at_ <= 64,
        "the prepared response of the reset QP was still offered %ld cycles after the reset",
        (prep_clear_at_ < 0 ? cycle_ : prep_clear_at_) - reset_at_);
  CHECK(new_psns_.empty(), "%zu responses of the new connection never left", new_psns_.size());
  std::printf("rdreset: reset at %ld, offer withdrawn after %ld cycles, %ld responses sent\n", reset_at_,
              prep_clear_at_ < 0 ? -1 : prep_clear_at_ - reset_at_, responses_);
  std::printf("%s rdreset\n", g_errors ? "FAIL" : "PASS");
  return g_errors ? 1 : 0;
}

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint32_t seed = 1;
  for (int i = 1; i < argc; i++) {
    std::string a = argv[i];
    if (a.rfind("+seed=", 0) == 0) seed = std::stoul(a.substr(6));
  }
  Bench bench(seed);
  return bench.run();
}
