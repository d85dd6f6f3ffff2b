// vdl_sq testbench for READ-response jobs of a QP set up again, and of a rewritten region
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
  Bench(uint32_t seed, std::string test) : rng_(seed), test_(std::move(test)) {
    ctx_ = std::make_unique<VerilatedContext>();
    dut_ = std::make_unique<Vdut>(ctx_.get());
  }

  int run();
  int run_reopen();
  int run_rewrite();

 private:
  int range(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng_); }
  void step();
  void drive();
  void sample();
  void configure();
  void reset_dut();
  void update(int state);
  void reserve(const Job& job, long deliver_at, bool executed = true);
  void execute();

  static const int kQpn = 5;
  static const int kMtuCode = 2;  // 1,024 bytes

  std::mt19937_64 rng_;
  std::string test_;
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
  std::deque<bool> reserve_executed_;
  int executions_due_ = 0;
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

  // Region rewrite: the epoch of vdl_mpt and the payload reads seen after it flipped
  int epoch_ = 0;
  long flip_at_ = -1;
  long old_clear_at_ = -1;
  long stale_reads_ = 0;
  long reads_ = 0;
};

void Bench::configure() { cfg_due_ = true; }

void Bench::update(int state) { upd_.push_back(state); }

// A reservation whose request is not executed yet stays open until execute().
void Bench::reserve(const Job& job, long deliver_at, bool executed) {
  reserve_due_.push_back(job);
  reserve_executed_.push_back(executed);
  deliveries_.push_back({deliver_at, job});
}

void Bench::execute() { executions_due_++; }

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
    d->rxo_sq_rdjob_exec_valid = reserve_executed_.front();
    d->rxo_sq_rdjob_exec_qpn = kQpn;
    reserve_due_.pop_front();
    reserve_executed_.pop_front();
    reserved_++;
  } else if (executions_due_ > 0) {
    d->rxo_sq_rdjob_exec_valid = 1;
    d->rxo_sq_rdjob_exec_qpn = kQpn;
    executions_due_--;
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
    d->mpt_sq_rsp_pa0 = r.va + (epoch_ ? 0x200000000000ull : 0x100000000000ull);
    d->mpt_sq_rsp_len0 = r.len;
    d->mpt_sq_rsp_pa1 = 0;
    mpt_rsp_.pop_front();
  }
  d->mpt_sq_req_ready = 1;
  d->mpt_sq_epoch = epoch_;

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
  if (flip_at_ >= 0 && cycle_ > flip_at_ + 4 && old_clear_at_ < 0 && !d->sq_mpt_old_busy) old_clear_at_ = cycle_;
  if (d->sq_dma_pl_valid && d->dma_sq_pl_ready && flip_at_ >= 0) {
    reads_++;
    if ((d->sq_dma_pl_addr >> 44) != 2) stale_reads_++;
  }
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

void Bench::reset_dut() {
  Vdut* d = dut_.get();
  d->rst_n = 0;
  d->clk = 0;
  d->eval();
  d->clk = 1;
  d->eval();
  d->clk = 0;
  d->eval();
  d->rst_n = 1;
}

// A READ of the first connection is held on its way over a reset, while another reservation
// stays open and is executed only once the QP is in RTS again. The held job must be dropped and
// the later one answered.
int Bench::run_reopen() {
  reset_dut();
  Job taken = {0x100, 3, 2100, 0x2000000};
  Job held = {0x103, 2, 1800, 0x3000000};
  Job later = {0x500, 2, 2048, 0x5000000};
  for (uint32_t k = 0; k < taken.count; k++) old_psns_.push_back(taken.psn + k);
  for (uint32_t k = 0; k < held.count; k++) old_psns_.push_back(held.psn + k);
  for (uint32_t k = 0; k < later.count; k++) new_psns_.push_back(later.psn + k);

  long reopen_at = -1;
  while (cycle_ < 6000) {
    if (cycle_ == 1100) configure();
    if (cycle_ == 1110) update(vdl::QPS_INIT);
    if (cycle_ == 1115) update(vdl::QPS_RTR);
    if (cycle_ == 1200) {
      reserve(taken, 1210);
      reserve(held, 1000000);
      reserve(later, 1000000, false);
    }
    if (cycle_ > 1300 && reset_at_ < 0 && upd_.empty() && prep_rdresp_) update(vdl::QPS_RESET);
    if (reset_at_ >= 0 && cycle_ == reset_at_ + 200) {
      configure();
      update(vdl::QPS_INIT);
      update(vdl::QPS_RTR);
      update(vdl::QPS_RTS);
      reopen_at = cycle_ + 3;
    }

    // The open reservation is executed on the new connection, after the held job's execution.
    if (reopen_at >= 0 && cycle_ == reopen_at + 10) {
      execute();
      deliveries_[0].due = cycle_ + 20;
      deliveries_[1].due = cycle_ + 24;
      grants_on_ = true;
    }
    step();
  }

  CHECK(reset_at_ >= 0, "the first response was never prepared");
  CHECK(new_psns_.empty(), "%zu responses of the request executed after the reset never left",
        new_psns_.size());
  std::printf("reopen: reset at %ld, %ld responses sent\n", reset_at_, responses_);
  std::printf("%s reopen\n", g_errors ? "FAIL" : "PASS");
  return g_errors ? 1 : 0;
}

// A response is prepared while its QP is held in RTR, and then every region is rewritten. The
// rewrite must not wait for the QP, and the response must read through the new translation.
int Bench::run_rewrite() {
  reset_dut();
  Job job = {0x300, 2, 1500, 0x2000000};
  for (uint32_t k = 0; k < job.count; k++) new_psns_.push_back(job.psn + k);

  while (cycle_ < 6000) {
    if (cycle_ == 1100) configure();
    if (cycle_ == 1110) update(vdl::QPS_INIT);
    if (cycle_ == 1115) update(vdl::QPS_RTR);
    if (cycle_ == 1200) reserve(job, 1210);
    if (cycle_ > 1300 && flip_at_ < 0 && prep_rdresp_ && cycle_ > 1400) {
      epoch_ = 1;
      flip_at_ = cycle_;
    }
    if (flip_at_ >= 0 && cycle_ == flip_at_ + 1000) {
      update(vdl::QPS_RTS);
      grants_on_ = true;
    }
    step();
  }

  // Retraction, a new translation of up to 40 cycles and the row write
  const long kBound = 200;
  CHECK(flip_at_ >= 0, "the response was never prepared");
  CHECK(old_clear_at_ >= 0 && old_clear_at_ - flip_at_ <= kBound,
        "the rewrite still waited for the response %ld cycles after it, with the QP in RTR",
        (old_clear_at_ < 0 ? cycle_ : old_clear_at_) - flip_at_);
  CHECK(new_psns_.empty(), "%zu responses never left", new_psns_.size());
  CHECK(reads_ == (long)job.count && stale_reads_ == 0,
        "%ld of %ld payload reads went through the translation from before the rewrite", stale_reads_,
        reads_);
  std::printf("rewrite: rewrite at %ld, waited %ld cycles, %ld responses sent\n", flip_at_,
              old_clear_at_ < 0 ? -1 : old_clear_at_ - flip_at_, responses_);
  std::printf("%s rewrite\n", g_errors ? "FAIL" : "PASS");
  return g_errors ? 1 : 0;
}

int Bench::run() { return test_ == "rewrite" ? run_rewrite() : run_reopen(); }

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint32_t seed = 1;
  std::string test = "reopen";
  for (int i = 1; i < argc; i++) {
    std::string a = argv[i];
    if (a.rfind("+seed=", 0) == 0) seed = std::stoul(a.substr(6));
    if (a.rfind("+test=", 0) == 0) test = a.substr(6);
  }
  Bench bench(seed, test);
  return bench.run();
}
