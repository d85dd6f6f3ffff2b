// vdl_sq testbench for error reports of a connection that its QP has left
#include <cstddef>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "Vdut.h"
#include "verilated.h"

// Shared definitions the test needs, typed from the include files
namespace vdl {
const int QPS_RESET = 0, QPS_INIT = 1, QPS_RTR = 2;
const int MQ_STATE = 0, MQ_SQ = 2, MQ_BASIC = 4;
const int ARG_STATE = 2, ARG_SQ_BASE_LO = 8, ARG_SQ_BASE_HI = 9, ARG_SQ_LOG = 10, ARG_BASIC = 14,
          ARG_PD = 15;
const int WOP_WRITE = 1;
const int ST_LOCAL_PROTECTION = 6, ST_REMOTE_ACCESS = 9;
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

static const uint32_t kGoodKey = 0x11;
static const uint32_t kBadKey = 0xBAD;
static const int kWqeLatency = 20;
static const int kMptLatency = 10;

// A report as the context took it
struct Report {
  long cycle;
  int qpn;
  int cause;
  int syn;
};

class Bench {
 public:
  Bench() {
    ctx_ = std::make_unique<VerilatedContext>();
    dut_ = std::make_unique<Vdut>(ctx_.get());
  }

  void start();
  void step();
  void setup(int qpn) { host_.push_back({qpn, false}); }
  void restart(int qpn) { host_.push_back({qpn, true}); }
  void update(int qpn, int state) { upd_.push_back({qpn, state}); }
  void post(int qpn, uint32_t index, uint32_t key);
  void job(int qpn, uint32_t psn, uint32_t key);
  void pulse(int qpn) { pulses_.push_back(qpn); }
  int reports(int qpn, long from, long to) const;

  long cycle_ = 0;
  bool hold_ = false;  // context takes no report
  long host_done_ = -1;  // cycle of the last QP table write
  std::vector<Report> seen_;
  std::vector<std::pair<long, int>> failed_;  // cycle and QP of each failed translation request
  std::vector<long> fetched_;  // cycle of each WQE read request
  std::vector<std::pair<long, int>> translated_;  // cycle and QP of each translation request

 private:
  void drive();
  void sample();

  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vdut> dut_;
  std::map<uint64_t, uint8_t> memory_;

  struct HostWr {
    int qpn;
    bool restart;
  };
  struct Upd {
    int qpn;
    int state;
  };
  struct Doorbell {
    int qpn;
    uint32_t pi;
  };
  struct Job {
    int qpn;
    uint32_t psn;
    uint32_t key;
  };
  struct WqeRead {
    long due;
    std::vector<uint8_t> data;
    int beats;
  };
  struct MptReply {
    long due;
    int tag;
    bool ok;
    uint64_t va;
    uint32_t len;
  };
  std::deque<HostWr> host_;
  std::deque<Upd> upd_;
  std::deque<Doorbell> doorbells_;
  bool db_taken_ = false;
  std::deque<Job> reserve_;
  std::deque<Job> deliver_;
  long last_reserve_ = -1;
  std::deque<int> pulses_;
  std::deque<WqeRead> wqe_reads_;
  int wqe_beat_ = 0;
  std::deque<MptReply> mpt_rsp_;

  static uint64_t ring_base(int qpn) { return 0x40000ull + 0x1000ull * qpn; }
};

void Bench::post(int qpn, uint32_t index, uint32_t key) {
  uint64_t addr = ring_base(qpn) + (index & 15) * 64ull;
  uint8_t bytes[64];
  std::memset(bytes, 0, sizeof(bytes));
  uint32_t length = 1000;
  uint64_t laddr = 0x100000ull * (qpn + 1) + 0x1000ull * index;
  uint64_t raddr = 0x5000000ull;
  uint32_t rkey = 0x22;
  bytes[0] = vdl::WOP_WRITE;
  std::memcpy(bytes + 4, &length, 4);
  std::memcpy(bytes + 8, &laddr, 8);
  std::memcpy(bytes + 16, &key, 4);
  std::memcpy(bytes + 24, &raddr, 8);
  std::memcpy(bytes + 32, &rkey, 4);
  for (int k = 0; k < 64; k++) memory_[addr + k] = bytes[k];
  doorbells_.push_back({qpn, (index + 1) & 0xFFFF});
}

void Bench::job(int qpn, uint32_t psn, uint32_t key) { reserve_.push_back({qpn, psn, key}); }

int Bench::reports(int qpn, long from, long to) const {
  int count = 0;
  for (const Report& r : seen_) count += r.qpn == qpn && r.cycle >= from && r.cycle < to;
  return count;
}

void Bench::drive() {
  Vdut* d = dut_.get();
  d->ctx_init_done = cycle_ > 50;
  d->tmr_now_ts = (uint32_t)cycle_;
  d->tmr_tick = 0;
  d->dma_wr_done_seq = 1;
  d->dma_err_valid = 0;
  d->dma_err_qpn = 0;
  d->dma_err_ready = 0;

  // QP table writes, one a cycle: the SQ and basic groups, or a move to RESET alone
  d->host_qp_wr_valid = 0;
  d->host_qp_wr_qpn = 0;
  d->host_qp_wr_mask = 0;
  clear_wide(d->host_qp_wr_arg);
  if (!host_.empty()) {
    HostWr w = host_.front();
    host_.pop_front();
    d->host_qp_wr_valid = 1;
    d->host_qp_wr_qpn = w.qpn;
    if (w.restart) {
      d->host_qp_wr_mask = 1 << vdl::MQ_STATE;
      put_bits(d->host_qp_wr_arg, 32 * vdl::ARG_STATE, 32, vdl::QPS_RESET);
    } else {
      d->host_qp_wr_mask = (1 << vdl::MQ_SQ) | (1 << vdl::MQ_BASIC);
      put_bits(d->host_qp_wr_arg, 32 * vdl::ARG_SQ_BASE_LO, 32, ring_base(w.qpn));
      put_bits(d->host_qp_wr_arg, 32 * vdl::ARG_SQ_BASE_HI, 32, 0);
      put_bits(d->host_qp_wr_arg, 32 * vdl::ARG_SQ_LOG, 32, 4);
      put_bits(d->host_qp_wr_arg, 32 * vdl::ARG_BASIC, 32, 2 | (3 << 8));
      put_bits(d->host_qp_wr_arg, 32 * vdl::ARG_PD, 32, 7);
    }
    host_done_ = cycle_;
  }

  // Context updates, one a cycle
  d->ctx_upd_valid = 0;
  d->ctx_upd_qpn = 0;
  d->ctx_upd_state = 0;
  d->ctx_upd_class = 0;
  d->ctx_upd_window_open = 1;
  d->ctx_upd_retx_pending = 0;
  d->ctx_upd_una = 0;
  d->ctx_upd_next_psn = 0;
  d->ctx_upd_epsn = 0;
  d->ctx_upd_to_error = 0;
  d->ctx_upd_err_cause = 0;
  if (!upd_.empty()) {
    Upd u = upd_.front();
    upd_.pop_front();
    d->ctx_upd_valid = 1;
    d->ctx_upd_qpn = u.qpn;
    d->ctx_upd_state = u.state;
  }

  // Doorbells, one at a time, held until taken
  if (db_taken_) {
    doorbells_.pop_front();
    db_taken_ = false;
  }
  d->host_sq_db_valid = !doorbells_.empty();
  d->host_sq_db_qpn = doorbells_.empty() ? 0 : doorbells_.front().qpn;
  d->host_sq_db_pi = doorbells_.empty() ? 0 : doorbells_.front().pi;

  // The context takes reports unless held, and no other op is asked for
  d->ctx_sq_err_ready = !hold_;
  d->ctx_sq_req_ready = 1;
  d->ctx_sq_rsp_valid = 0;
  d->ctx_sq_rsp_qpn = 0;
  d->ctx_sq_rsp_op = 0;
  d->ctx_sq_rsp_ok = 0;
  d->ctx_sq_rsp_tag = 0;
  clear_wide(d->ctx_sq_rsp_res);
  d->host_sq_cqe_ready = 1;

  // No grants, so nothing is sent
  d->sched_sq_grant_valid = 0;
  d->sched_sq_grant_qpn = 0;
  d->sched_sq_grant_kind = 0;

  // WQE reads, in order
  d->dma_sq_wqe_ready = 1;
  d->dma_sq_wqe_rd_valid = 0;
  d->dma_sq_wqe_rd_first = 0;
  d->dma_sq_wqe_rd_last = 0;
  d->dma_sq_wqe_rd_err = 0;
  d->dma_sq_wqe_rd_tag = 0;
  clear_wide(d->dma_sq_wqe_rd_data);
  if (!wqe_reads_.empty() && wqe_reads_.front().due <= cycle_) {
    const WqeRead& r = wqe_reads_.front();
    d->dma_sq_wqe_rd_valid = 1;
    d->dma_sq_wqe_rd_first = wqe_beat_ == 0;
    d->dma_sq_wqe_rd_last = wqe_beat_ == r.beats - 1;
    for (int i = 0; i < 64; i++) put_bits(d->dma_sq_wqe_rd_data, 8 * i, 8, r.data[64 * wqe_beat_ + i]);
  }

  // Translations, failing for the bad key
  d->mpt_sq_req_ready = 1;
  d->mpt_sq_epoch = 0;
  d->mpt_sq_rsp_valid = 0;
  d->mpt_sq_rsp_tag = 0;
  d->mpt_sq_rsp_ok = 0;
  d->mpt_sq_rsp_status = 0;
  d->mpt_sq_rsp_pa0 = 0;
  d->mpt_sq_rsp_len0 = 0;
  d->mpt_sq_rsp_pa1 = 0;
  if (!mpt_rsp_.empty() && mpt_rsp_.front().due <= cycle_) {
    const MptReply& r = mpt_rsp_.front();
    d->mpt_sq_rsp_valid = 1;
    d->mpt_sq_rsp_tag = r.tag;
    d->mpt_sq_rsp_ok = r.ok;
    d->mpt_sq_rsp_status = r.ok ? 0 : vdl::ST_REMOTE_ACCESS;
    d->mpt_sq_rsp_pa0 = r.va + 0x100000000000ull;
    d->mpt_sq_rsp_len0 = r.len;
    d->mpt_sq_rsp_pa1 = r.va + r.len + 0x100000000000ull;
    mpt_rsp_.pop_front();
  }

  // No payload, descriptors or frames
  d->dma_sq_pl_ready = 1;
  d->dma_sq_pl_rd_valid = 0;
  d->dma_sq_pl_rd_first = 1;
  d->dma_sq_pl_rd_last = 1;
  d->dma_sq_pl_rd_err = 0;
  d->dma_sq_pl_rd_tag = 0;
  clear_wide(d->dma_sq_pl_rd_data);
  d->txb_sq_pl_rd_ready = 1;
  d->txb_sq_desc_ready = 1;
  d->txb_obs_evt_valid = 0;
  d->txb_obs_evt_id = 0;

  // READ jobs: a reservation with its execution, then the job a few cycles later
  d->rxo_sq_rdjob_reserve = 0;
  d->rxo_sq_rdjob_release = 0;
  d->rxo_sq_rdjob_exec_valid = 0;
  d->rxo_sq_rdjob_exec_qpn = 0;
  d->rxo_sq_rdjob_valid = 0;
  d->rxo_sq_rdjob_qpn = 0;
  d->rxo_sq_rdjob_psn = 0;
  d->rxo_sq_rdjob_count = 0;
  d->rxo_sq_rdjob_addr = 0;
  d->rxo_sq_rdjob_key = 0;
  d->rxo_sq_rdjob_offset = 0;
  d->rxo_sq_rdjob_msg_len = 0;
  d->rxo_sq_rdjob_sink_addr = 0;
  d->rxo_sq_rdjob_sink_key = 0;
  d->rxo_sq_rdjob_ts = 0;
  if (!deliver_.empty() && cycle_ >= last_reserve_ + 4) {
    const Job& j = deliver_.front();
    d->rxo_sq_rdjob_valid = 1;
    d->rxo_sq_rdjob_qpn = j.qpn;
    d->rxo_sq_rdjob_psn = j.psn;
    d->rxo_sq_rdjob_count = 1;
    d->rxo_sq_rdjob_addr = 0x700000ull * (j.qpn + 1);
    d->rxo_sq_rdjob_key = j.key;
    d->rxo_sq_rdjob_msg_len = 512;
    d->rxo_sq_rdjob_sink_addr = 0x900000;
    d->rxo_sq_rdjob_sink_key = 0x88;
    deliver_.pop_front();
  } else if (!reserve_.empty() && deliver_.empty() && d->sq_rxo_rdjob_avail) {
    d->rxo_sq_rdjob_reserve = 1;
    d->rxo_sq_rdjob_exec_valid = 1;
    d->rxo_sq_rdjob_exec_qpn = reserve_.front().qpn;
    deliver_.push_back(reserve_.front());
    reserve_.pop_front();
    last_reserve_ = cycle_;
  }
  d->rxo_sq_rdfence_valid = 0;
  d->rxo_sq_rdfence_qpn = 0;
  d->rxo_sq_rdfence_psn = 0;
  d->rxo_sq_rdfence_seq = 0;

  // READ-response sink failures
  d->rxo_sq_rderr_valid = !pulses_.empty();
  d->rxo_sq_rderr_qpn = pulses_.empty() ? 0 : pulses_.front();
  if (!pulses_.empty()) pulses_.pop_front();
}

void Bench::sample() {
  Vdut* d = dut_.get();
  db_taken_ = d->host_sq_db_valid && d->sq_host_db_ready;

  if (d->sq_dma_wqe_valid && d->dma_sq_wqe_ready) {
    fetched_.push_back(cycle_);
    WqeRead r{};
    r.beats = d->sq_dma_wqe_len / 64;
    for (int i = 0; i < 64 * r.beats; i++) {
      auto it = memory_.find(d->sq_dma_wqe_addr + i);
      r.data.push_back(it == memory_.end() ? 0 : it->second);
    }
    r.due = cycle_ + kWqeLatency;
    wqe_reads_.push_back(r);
  }
  if (d->dma_sq_wqe_rd_valid && d->sq_dma_wqe_rd_ready) {
    if (++wqe_beat_ == wqe_reads_.front().beats) {
      wqe_beat_ = 0;
      wqe_reads_.pop_front();
    }
  }

  if (d->sq_mpt_req_valid && d->mpt_sq_req_ready) {
    bool ok = d->sq_mpt_req_key != kBadKey;
    uint32_t len = d->sq_mpt_req_len;
    mpt_rsp_.push_back({cycle_ + kMptLatency, int(d->sq_mpt_req_tag), ok, d->sq_mpt_req_va, len});
    translated_.push_back({cycle_, int(d->sq_mpt_req_qpn)});
    if (!ok) failed_.push_back({cycle_, int(d->sq_mpt_req_qpn)});
  }

  if (d->sq_ctx_err_valid && d->ctx_sq_err_ready)
    seen_.push_back({cycle_, int(d->sq_ctx_err_qpn), int(d->sq_ctx_err_cause), int(d->sq_ctx_err_syn)});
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

void Bench::start() {
  Vdut* d = dut_.get();
  d->rst_n = 0;
  d->clk = 0;
  drive();
  d->eval();
  d->clk = 1;
  d->eval();
  d->clk = 0;
  d->eval();
  d->rst_n = 1;
  while (cycle_ < 1100) step();
}

static long run_until(Bench& b, long cycle) {
  while (b.cycle_ < cycle) b.step();
  return b.cycle_;
}

// A WRITE with a bad key fails its translation in INIT, and its QP is restarted at every delay
// around the failure, with the context taking reports or holding them. No report of the old
// ring may reach the context from the restart on. A failure of QP 6 waits beside it and must
// still be reported, and a failure on the restarted ring is reported once.
static void stale_prep() {
  const int qp = 5, other = 6;
  int delays = 0;
  for (int hold = 0; hold < 2; hold++) {
    for (int delay = -4; delay <= 8; delay++) {
      long errors_before = g_errors;
      Bench b;
      b.start();
      b.setup(qp);
      b.setup(other);
      b.update(qp, vdl::QPS_INIT);
      b.update(other, vdl::QPS_INIT);
      b.hold_ = hold;
      run_until(b, 1150);
      b.post(other, 0, kBadKey);
      b.post(qp, 0, kBadKey);

      // The restart is timed from the translation request of the bad WRITE
      long restart_at = -1;
      while (b.cycle_ < 3000 && restart_at < 0) {
        for (auto& f : b.failed_)
          if (f.second == qp) restart_at = f.first + kMptLatency + delay;
        b.step();
      }
      CHECK(restart_at > b.cycle_, "no translation of the bad WRITE of QP %d", qp);
      b.update(qp, vdl::QPS_RESET);
      run_until(b, restart_at);
      b.restart(qp);
      b.step();
      long table_write = b.host_done_;
      run_until(b, table_write + 6);
      b.hold_ = false;

      // Set up again on the same ring and post a bad WRITE at index zero
      run_until(b, table_write + 60);
      b.update(qp, vdl::QPS_INIT);
      long reposted = b.cycle_;
      b.post(qp, 0, kBadKey);
      run_until(b, table_write + 400);

      int before = b.reports(qp, 0, table_write);
      int old_after = b.reports(qp, table_write, reposted);
      int new_after = b.reports(qp, reposted, b.cycle_);
      CHECK(old_after == 0, "hold %d delay %d: %d reports of QP %d's old ring after its table write at %ld",
            hold, delay, old_after, qp, table_write);
      CHECK(before + old_after <= 1, "hold %d delay %d: %d reports of the old ring", hold, delay,
            before + old_after);
      CHECK(new_after == 1, "hold %d delay %d: %d reports of the restarted ring, expected 1", hold, delay,
            new_after);
      CHECK(b.reports(other, 0, b.cycle_) == 1, "hold %d delay %d: %d reports of QP %d, expected 1", hold,
            delay, b.reports(other, 0, b.cycle_), other);
      for (const Report& r : b.seen_)
        CHECK(r.cause == vdl::ST_LOCAL_PROTECTION && r.syn == vdl::SYN_NONE,
              "report of QP %d with cause %d and syndrome %d", r.qpn, r.cause, r.syn);
      std::printf("- hold %d delay %+d: table write at %ld, reports of QP %d before %d, after %d, new ring %d%s\n",
                  hold, delay, table_write, qp, before, old_after, new_after,
                  g_errors > errors_before ? " (wrong)" : "");
      delays++;
    }
  }
  std::printf("- %d delays\n", delays);
}

// Sink failures of two QPs wait while the context holds reports. QP 5 is reset, with a
// further pulse of the old connection in the cycle of its table write, and only QP 6's failure
// and a later one of QP 5 may follow.
static void stale_sink() {
  const int qp = 5, other = 6;
  Bench b;
  b.start();
  b.setup(qp);
  b.setup(other);
  b.update(qp, vdl::QPS_INIT);
  b.update(other, vdl::QPS_INIT);
  b.hold_ = true;
  run_until(b, 1200);
  b.pulse(qp);
  b.pulse(other);
  run_until(b, 1210);
  b.update(qp, vdl::QPS_RESET);
  run_until(b, 1240);
  b.restart(qp);
  b.pulse(qp);
  b.step();
  long table_write = b.host_done_;
  run_until(b, 1260);
  b.hold_ = false;
  run_until(b, 1300);
  long later = b.cycle_;
  b.pulse(qp);
  run_until(b, 1400);

  CHECK(b.reports(qp, 0, later) == 0, "%d sink reports of QP %d's old connection", b.reports(qp, 0, later), qp);
  CHECK(b.reports(qp, later, b.cycle_) == 1, "%d sink reports of QP %d after the reset, expected 1",
        b.reports(qp, later, b.cycle_), qp);
  CHECK(b.reports(other, 0, b.cycle_) == 1, "%d sink reports of QP %d, expected 1", b.reports(other, 0, b.cycle_),
        other);
  std::printf("- table write at %ld, %zu reports\n", table_write, b.seen_.size());
}

// READ jobs of two QPs in RTR fail their source translation while the context holds reports.
// QP 5 is reset, and only QP 6's failure may follow. QP 5 is then set up again, and a failure
// of its new connection is reported.
static void stale_job() {
  const int qp = 5, other = 6;
  Bench b;
  b.start();
  b.setup(qp);
  b.setup(other);
  b.update(qp, vdl::QPS_INIT);
  b.update(other, vdl::QPS_INIT);
  b.update(qp, vdl::QPS_RTR);
  b.update(other, vdl::QPS_RTR);
  b.hold_ = true;
  run_until(b, 1200);
  b.job(qp, 0x100, kBadKey);
  b.job(other, 0x200, kBadKey);
  while (b.cycle_ < 2000 && b.failed_.size() < 2) b.step();
  CHECK(b.failed_.size() == 2, "%zu failed translations of READ jobs, expected 2", b.failed_.size());
  run_until(b, b.cycle_ + kMptLatency + 20);
  long reset_at = b.cycle_;
  b.update(qp, vdl::QPS_RESET);
  run_until(b, reset_at + 10);
  b.hold_ = false;
  run_until(b, reset_at + 100);
  long later = b.cycle_;
  b.update(qp, vdl::QPS_INIT);
  b.update(qp, vdl::QPS_RTR);
  run_until(b, later + 10);
  b.job(qp, 0x300, kBadKey);
  run_until(b, later + 300);

  CHECK(b.reports(qp, 0, later) == 0, "%d job reports of QP %d's old connection", b.reports(qp, 0, later), qp);
  CHECK(b.reports(qp, later, b.cycle_) == 1, "%d job reports of QP %d's new connection, expected 1",
        b.reports(qp, later, b.cycle_), qp);
  CHECK(b.reports(other, 0, b.cycle_) == 1, "%d job reports of QP %d, expected 1", b.reports(other, 0, b.cycle_),
        other);
  for (const Report& r : b.seen_)
    CHECK(r.syn == vdl::SYN_REMOTE_ACCESS, "job report of QP %d with syndrome %d", r.qpn, r.syn);
  std::printf("- reset at %ld, %zu reports\n", reset_at, b.seen_.size());
}

// A WRITE with a bad key is posted while QP 5 is in RESET after a connection. Nothing of it may
// be fetched or translated before the QP enters INIT, because the context would drop its
// failure in RESET. Once in INIT it fails and is reported once.
static void reset_post() {
  const int qp = 5;
  Bench b;
  b.start();
  b.setup(qp);
  b.update(qp, vdl::QPS_INIT);
  run_until(b, 1150);
  b.update(qp, vdl::QPS_RESET);
  run_until(b, 1180);
  b.restart(qp);
  run_until(b, 1200);
  b.post(qp, 0, kBadKey);
  run_until(b, 1500);
  CHECK(b.failed_.empty(), "%zu translations of QP %d in RESET", b.failed_.size(), qp);
  CHECK(b.reports(qp, 0, b.cycle_) == 0, "%d reports of QP %d in RESET", b.reports(qp, 0, b.cycle_), qp);
  long init_at = b.cycle_;
  b.update(qp, vdl::QPS_INIT);
  run_until(b, 1800);
  CHECK(b.failed_.size() == 1, "%zu failed translations of QP %d after INIT, expected 1", b.failed_.size(), qp);
  CHECK(b.reports(qp, init_at, b.cycle_) == 1, "%d reports of QP %d after INIT, expected 1",
        b.reports(qp, init_at, b.cycle_), qp);
  std::printf("- INIT at %ld, %zu reports\n", init_at, b.seen_.size());
}

// Every QP is in RESET after a core reset. QP 5's SQ group is written then, and a WRITE is
// posted and rung before the QP enters INIT. Nothing of it may be fetched or translated in
// RESET. With a bad key its failure must reach the context once the QP is in INIT, and with a
// good key it must be fetched and translated then.
static void reset_first_post() {
  const int qp = 5;
  for (int bad = 1; bad >= 0; bad--) {
    Bench b;
    b.start();
    b.setup(qp);
    run_until(b, 1120);
    b.post(qp, 0, bad ? kBadKey : kGoodKey);
    run_until(b, 1500);
    CHECK(b.fetched_.empty(), "key %s: %zu WQE reads of QP %d in RESET", bad ? "bad" : "good",
          b.fetched_.size(), qp);
    CHECK(b.translated_.empty(), "key %s: %zu translations of QP %d in RESET", bad ? "bad" : "good",
          b.translated_.size(), qp);
    CHECK(b.seen_.empty(), "key %s: %zu reports in RESET", bad ? "bad" : "good", b.seen_.size());

    long init_at = b.cycle_;
    b.update(qp, vdl::QPS_INIT);
    run_until(b, 1800);
    CHECK(b.fetched_.size() == 1, "key %s: %zu WQE reads of QP %d, expected 1", bad ? "bad" : "good",
          b.fetched_.size(), qp);
    CHECK(b.translated_.size() == 1, "key %s: %zu translations of QP %d, expected 1",
          bad ? "bad" : "good", b.translated_.size(), qp);
    CHECK((int)b.failed_.size() == bad, "key %s: %zu failed translations of QP %d",
          bad ? "bad" : "good", b.failed_.size(), qp);
    CHECK(b.reports(qp, init_at, b.cycle_) == bad, "key %s: %d reports of QP %d after INIT, expected %d",
          bad ? "bad" : "good", b.reports(qp, init_at, b.cycle_), qp, bad);
    for (const Report& r : b.seen_)
      CHECK(r.cause == vdl::ST_LOCAL_PROTECTION && r.syn == vdl::SYN_NONE,
            "report of QP %d with cause %d and syndrome %d", r.qpn, r.cause, r.syn);
    std::printf("- key %s: INIT at %ld, first read at %ld, %zu reports\n", bad ? "bad" : "good", init_at,
                b.fetched_.empty() ? -1L : b.fetched_.front(), b.seen_.size());
  }
}

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  std::string test = "stale_prep";
  for (int i = 1; i < argc; i++) {
    std::string a = argv[i];
    if (a.rfind("+test=", 0) == 0) test = a.substr(6);
  }
  if (test == "stale_prep") stale_prep();
  else if (test == "stale_sink") stale_sink();
  else if (test == "stale_job") stale_job();
  else if (test == "reset_post") reset_post();
  else if (test == "reset_first_post") reset_first_post();
  else {
    std::printf("FAIL unknown test %s\n", test.c_str());
    return 1;
  }
  if (g_errors) std::printf("FAIL %s (%ld mismatches)\n", test.c_str(), g_errors);
  else std::printf("PASS %s\n", test.c_str());
  return g_errors ? 1 : 0;
}
