// vdl_sq and vdl_sched together: byte shares of backlogged QPs with different MTUs in a class
#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <utility>
#include <vector>

#include "Vdut.h"
#include "Vsched.h"
#include "verilated.h"

// Shared definitions the test needs, typed from the include files
namespace vdl {
const int QPS_INIT = 1, QPS_RTR = 2, QPS_RTS = 3;
const int MQ_SQ = 2, MQ_BASIC = 4;
const int ARG_SQ_BASE_LO = 8, ARG_SQ_BASE_HI = 9, ARG_SQ_LOG = 10, ARG_BASIC = 14, ARG_PD = 15;
const int OP_TX_NEW = 0;
const int WOP_WRITE = 1;
const int CLASS_MINIMUM = 1, CLASS_OFF = 3;
const int FRAME_EXTRA = 106 + 4 + 24;
const uint32_t PSN_MASK = 0xFFFFFF;
const uint32_t WINDOW = 128;
const int QUANTUM = 4096 + FRAME_EXTRA;
}  // namespace vdl

// 100 Gb/s at 384 MHz
static const double kLineBytesPerCycle = 100e9 / 8 / 384e6;
static const uint64_t kPhysOffset = 0x100000000000ull;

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
    if ((value >> i) & 1)
      w[bit / 32] |= mask;
    else
      w[bit / 32] &= ~mask;
  }
}
template <size_t N>
static uint64_t get_bits(const VlWide<N>& w, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    if ((w[bit / 32] >> (bit % 32)) & 1) value |= 1ull << i;
  }
  return value;
}
template <size_t N>
static void clear_wide(VlWide<N>& w) {
  for (size_t i = 0; i < N; i++) w[i] = 0;
}

static uint32_t psn_add(uint32_t psn, uint32_t n) { return (psn + n) & vdl::PSN_MASK; }
static uint32_t psn_diff(uint32_t a, uint32_t b) { return (a - b) & vdl::PSN_MASK; }

struct Qp {
  int qpn = 0;
  int cls = 0;
  int mtu_code = 2;
  int log = 4;
  uint32_t length = 0;
  uint64_t base = 0;
  uint32_t posted = 0;
  uint32_t completed = 0;
  uint32_t doorbell_pi = 0;
  bool doorbell_due = false;
  uint32_t next_psn = 0;
  uint32_t una = 0;
  uint32_t msn = 0;
  uint64_t bytes = 0;   // wire bytes of the descriptors in the measured window
  long packets = 0;
};

struct Config {
  std::string name;
  std::vector<int> mtus;        // MTU code of each QP of the measured class
  int measured_class = 0;
  int background_qps = 0;       // QPs with a 1,024-byte MTU in class 0
  int background_mtu = 2;
  double expect_share = -1;     // percent of the bytes for the measured class, when checked
  double share_min = -1;        // least percent of the bytes for the measured class, when checked
  double line_min = 90.0;
  int shares[8] = {255, 0, 0, 0, 0, 0, 0, 0};
  uint32_t length = 16384;      // every WQE a WRITE of this many bytes
  uint32_t background_length = 0;  // WRITE length of the class 0 QPs, when not the same
  long warmup = 20000;
  long measure = 200000;
  int pl_min = 20;              // payload read latency, in order
  int pl_max = 200;
  int ack_delay = 400;
  double jain_min = 0.98;                     // the requirements' bound for target 2
  double spread_limit = 2.0 * vdl::QUANTUM;  // as in the vdl_sched unit test
  bool check_line = true;
  uint32_t seed = 1;
};

class Bench {
 public:
  explicit Bench(const Config& cfg) : cfg_(cfg), rng_(cfg.seed) {
    ctx_ = std::make_unique<VerilatedContext>();
    sq_ = std::make_unique<Vdut>(ctx_.get());
    sched_ = std::make_unique<Vsched>(ctx_.get());
  }
  int run();

 private:
  int range(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng_); }
  void clear_inputs();
  void drive();
  void sample();
  void post(Qp& qp);
  Qp* find(int qpn) {
    for (auto& qp : qps_)
      if (qp.qpn == qpn) return &qp;
    return nullptr;
  }

  Config cfg_;
  std::mt19937 rng_;
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vdut> sq_;
  std::unique_ptr<Vsched> sched_;
  long cycle_ = 0;
  std::vector<Qp> qps_;
  std::map<uint64_t, uint32_t> wqe_length_;
  std::deque<int> cfg_queue_;
  std::deque<std::pair<int, int>> upd_;  // QPN and state
  bool db_taken_ = false;

  struct CtxRsp {
    long due;
    int qpn;
    int op;
    int tag;
    bool ok;
    uint32_t psn;
    uint32_t msn;
  };
  std::deque<CtxRsp> ctx_rsp_;
  struct Ack {
    long due;
    int qpn;
    uint32_t psn;
  };
  std::deque<Ack> acks_;
  struct MptRsp {
    long due;
    int tag;
    uint64_t pa0;
    uint32_t len0;
    uint64_t pa1;
  };
  std::deque<MptRsp> mpt_rsp_;
  struct WqeRead {
    long due;
    uint64_t addr;
    int beats;
  };
  std::deque<WqeRead> wqe_reads_;
  int wqe_beat_ = 0;
  struct PlReturn {
    long due;
    uint64_t addr;
    int beats;
    int taken;
    int tag;
  };
  std::deque<PlReturn> pl_returns_;
  std::deque<int> frames_waiting_;  // payload segments each handed-over frame still waits for
  std::deque<uint32_t> frame_bytes_;
  std::deque<long> frames_due_;
  long last_frame_due_ = 0;
  long grants_ = 0;
};

void Bench::clear_inputs() {
  Vdut* d = sq_.get();
  d->ctx_init_done = 0;
  d->tmr_now_ts = 0;
  d->tmr_tick = 0;
  d->host_qp_wr_valid = 0;
  d->host_qp_wr_qpn = 0;
  d->host_qp_wr_mask = 0;
  clear_wide(d->host_qp_wr_arg);
  d->host_sq_db_valid = 0;
  d->host_sq_db_qpn = 0;
  d->host_sq_db_pi = 0;
  d->host_sq_cqe_ready = 1;
  d->ctx_sq_err_ready = 1;
  d->ctx_sq_req_ready = 1;
  d->ctx_sq_rsp_valid = 0;
  d->ctx_upd_valid = 0;
  d->sched_sq_grant_valid = 0;
  d->dma_sq_wqe_ready = 1;
  d->dma_sq_wqe_rd_valid = 0;
  d->dma_sq_pl_ready = 1;
  d->dma_wr_done_seq = 0;
  d->dma_err_valid = 0;
  d->dma_err_qpn = 0;
  d->dma_err_ready = 1;
  d->mpt_sq_req_ready = 1;
  d->mpt_sq_rsp_valid = 0;
  d->mpt_sq_epoch = 0;
  d->txb_sq_desc_ready = 1;
  d->dma_sq_pl_rd_valid = 0;
  d->txb_sq_pl_rd_ready = 1;
  d->txb_obs_evt_valid = 0;
  d->txb_obs_evt_id = 0;
  d->rxo_sq_rdjob_reserve = 0;
  d->rxo_sq_rdjob_release = 0;
  d->rxo_sq_rdjob_valid = 0;
  d->rxo_sq_rdfence_valid = 0;
  d->rxo_sq_rderr_valid = 0;

  Vsched* s = sched_.get();
  s->ctx_init_done = 0;
  s->tmr_now_ts = 0;
  s->tmr_tick = 0;
  s->host_cfg_tx_enable = 0;
  uint32_t types = 0;
  uint64_t shares = 0;
  for (int c = 0; c < 8; c++) {
    types |= uint32_t(cfg_.shares[c] ? vdl::CLASS_MINIMUM : vdl::CLASS_OFF) << (2 * c);
    shares |= uint64_t(cfg_.shares[c]) << (8 * c);
  }
  s->host_cfg_class_type = types;
  s->host_cfg_class_share = shares;
  for (int c = 0; c < 8; c++) s->host_cfg_class_rate[c] = 0;
  s->host_qp_wr_valid = 0;
  s->host_sched_pacer_valid = 0;
  s->ctx_upd_valid = 0;
  s->sq_sched_prep_valid = 0;
  s->sq_sched_charge_valid = 0;
  s->sq_sched_backlog = 0;
  s->sq_sched_room = 0;
  s->loss_sched_ack_req = 0;
}

// WRITE WQEs into every free ring slot, then one doorbell
void Bench::post(Qp& qp) {
  uint32_t ring = 1u << qp.log;
  while (qp.posted - qp.completed < ring) {
    uint32_t index = qp.posted++;
    uint64_t addr = qp.base + (uint64_t)(index & (ring - 1)) * 64;
    wqe_length_[addr] = qp.length;
  }
  if ((qp.posted & 0xFFFF) != qp.doorbell_pi) {
    qp.doorbell_pi = qp.posted & 0xFFFF;
    qp.doorbell_due = true;
  }
}

void Bench::drive() {
  Vdut* d = sq_.get();
  Vsched* s = sched_.get();
  d->ctx_init_done = cycle_ > 50;
  s->ctx_init_done = cycle_ > 50;
  s->host_cfg_tx_enable = cycle_ > 60;
  d->tmr_now_ts = (uint32_t)cycle_;
  s->tmr_now_ts = (uint32_t)cycle_;

  // Configuration after the sweep, then the QP goes through INIT and RTR to RTS
  d->host_qp_wr_valid = 0;
  if (cycle_ > 1100 && !cfg_queue_.empty() && cycle_ % 7 == 0) {
    Qp& qp = qps_[cfg_queue_.front()];
    cfg_queue_.pop_front();
    d->host_qp_wr_valid = 1;
    d->host_qp_wr_qpn = qp.qpn;
    d->host_qp_wr_mask = (1 << vdl::MQ_SQ) | (1 << vdl::MQ_BASIC);
    clear_wide(d->host_qp_wr_arg);
    put_bits(d->host_qp_wr_arg, 32 * vdl::ARG_SQ_BASE_LO, 32, qp.base & 0xFFFFFFFF);
    put_bits(d->host_qp_wr_arg, 32 * vdl::ARG_SQ_BASE_HI, 32, qp.base >> 32);
    put_bits(d->host_qp_wr_arg, 32 * vdl::ARG_SQ_LOG, 32, qp.log);
    put_bits(d->host_qp_wr_arg, 32 * vdl::ARG_BASIC, 32, qp.mtu_code | (qp.cls << 4));
    put_bits(d->host_qp_wr_arg, 32 * vdl::ARG_PD, 32, 7);
    upd_.push_back({qp.qpn, vdl::QPS_INIT});
    upd_.push_back({qp.qpn, vdl::QPS_RTR});
    upd_.push_back({qp.qpn, vdl::QPS_RTS});
  }

  // Doorbells, one at a time, held until taken
  if (db_taken_) d->host_sq_db_valid = 0;
  if (!d->host_sq_db_valid && cycle_ > 1200 && cfg_queue_.empty()) {
    for (auto& qp : qps_) post(qp);
    for (auto& qp : qps_) {
      if (qp.doorbell_due) {
        qp.doorbell_due = false;
        d->host_sq_db_valid = 1;
        d->host_sq_db_qpn = qp.qpn;
        d->host_sq_db_pi = qp.doorbell_pi;
        break;
      }
    }
  }

  // Acknowledgements in PSN order
  while (!acks_.empty() && acks_.front().due <= cycle_) {
    Ack a = acks_.front();
    acks_.pop_front();
    Qp* qp = find(a.qpn);
    qp->una = psn_add(a.psn, 1);
    upd_.push_back({qp->qpn, vdl::QPS_RTS});
  }

  // Context updates go to both units, one per cycle
  d->ctx_upd_valid = 0;
  if (!upd_.empty()) {
    Qp* qp = find(upd_.front().first);
    int state = upd_.front().second;
    upd_.pop_front();
    d->ctx_upd_valid = 1;
    d->ctx_upd_qpn = qp->qpn;
    d->ctx_upd_state = state;
    d->ctx_upd_class = qp->cls;
    d->ctx_upd_window_open = psn_diff(qp->next_psn, qp->una) < vdl::WINDOW;
    d->ctx_upd_retx_pending = 0;
    d->ctx_upd_una = qp->una;
    d->ctx_upd_next_psn = qp->next_psn;
    d->ctx_upd_epsn = 0;
    d->ctx_upd_to_error = 0;
    d->ctx_upd_err_cause = 0;
  }
  s->ctx_upd_valid = d->ctx_upd_valid;
  s->ctx_upd_qpn = d->ctx_upd_qpn;
  s->ctx_upd_state = d->ctx_upd_state;
  s->ctx_upd_class = d->ctx_upd_class;
  s->ctx_upd_window_open = d->ctx_upd_window_open;
  s->ctx_upd_retx_pending = 0;
  s->ctx_upd_una = d->ctx_upd_una;
  s->ctx_upd_next_psn = d->ctx_upd_next_psn;
  s->ctx_upd_epsn = 0;
  s->ctx_upd_to_error = 0;
  s->ctx_upd_err_cause = 0;

  // Context responses in op order
  d->ctx_sq_rsp_valid = 0;
  if (!ctx_rsp_.empty() && ctx_rsp_.front().due <= cycle_) {
    CtxRsp r = ctx_rsp_.front();
    ctx_rsp_.pop_front();
    d->ctx_sq_rsp_valid = 1;
    d->ctx_sq_rsp_qpn = r.qpn;
    d->ctx_sq_rsp_op = r.op;
    d->ctx_sq_rsp_ok = r.ok;
    d->ctx_sq_rsp_tag = r.tag;
    clear_wide(d->ctx_sq_rsp_res);
    put_bits(d->ctx_sq_rsp_res, 0, 24, r.psn);
    put_bits(d->ctx_sq_rsp_res, 24, 32, (uint32_t)cycle_);
    put_bits(d->ctx_sq_rsp_res, 80, 24, r.msn);
    put_bits(d->ctx_sq_rsp_res, 104, 24, 0);
  }

  // Translations in request order
  d->mpt_sq_rsp_valid = 0;
  if (!mpt_rsp_.empty() && mpt_rsp_.front().due <= cycle_) {
    MptRsp r = mpt_rsp_.front();
    mpt_rsp_.pop_front();
    d->mpt_sq_rsp_valid = 1;
    d->mpt_sq_rsp_tag = r.tag;
    d->mpt_sq_rsp_ok = 1;
    d->mpt_sq_rsp_status = 0;
    d->mpt_sq_rsp_pa0 = r.pa0;
    d->mpt_sq_rsp_len0 = r.len0;
    d->mpt_sq_rsp_pa1 = r.pa1;
  }

  // WQE read data
  d->dma_sq_wqe_rd_valid = 0;
  if (!wqe_reads_.empty() && wqe_reads_.front().due <= cycle_) {
    const WqeRead& r = wqe_reads_.front();
    uint64_t addr = r.addr + 64ull * wqe_beat_;
    d->dma_sq_wqe_rd_valid = 1;
    d->dma_sq_wqe_rd_first = wqe_beat_ == 0;
    d->dma_sq_wqe_rd_last = wqe_beat_ == r.beats - 1;
    d->dma_sq_wqe_rd_err = 0;
    d->dma_sq_wqe_rd_tag = 0;
    clear_wide(d->dma_sq_wqe_rd_data);
    uint32_t length = wqe_length_.count(addr) ? wqe_length_[addr] : 0;
    uint64_t laddr = 0x7000000000ull + (addr & 0xFFFFFFF) * 0x1000;
    put_bits(d->dma_sq_wqe_rd_data, 0, 8, vdl::WOP_WRITE);
    put_bits(d->dma_sq_wqe_rd_data, 32, 32, length);
    put_bits(d->dma_sq_wqe_rd_data, 64, 64, laddr);
    put_bits(d->dma_sq_wqe_rd_data, 128, 32, 0x1234);
    put_bits(d->dma_sq_wqe_rd_data, 192, 64, 0x5000000000ull);
    put_bits(d->dma_sq_wqe_rd_data, 256, 32, 0x4321);
  }

  // Payload beats in read order
  d->dma_sq_pl_rd_valid = 0;
  if (!pl_returns_.empty() && pl_returns_.front().due <= cycle_) {
    const PlReturn& r = pl_returns_.front();
    d->dma_sq_pl_rd_valid = 1;
    d->dma_sq_pl_rd_first = r.taken == 0;
    d->dma_sq_pl_rd_last = r.taken == r.beats - 1;
    d->dma_sq_pl_rd_err = 0;
    d->dma_sq_pl_rd_tag = r.tag;
    clear_wide(d->dma_sq_pl_rd_data);
  }

  // Frames leave at line rate once their payload is in
  d->txb_obs_evt_valid = 0;
  if (!frames_due_.empty() && frames_due_.front() <= cycle_) {
    frames_due_.pop_front();
    d->txb_obs_evt_valid = 1;
    d->txb_obs_evt_id = 0;
  }

  // Scheduler inputs from the registered outputs of vdl_sq, and the other way round
  s->sq_sched_prep_valid = d->sq_sched_prep_valid;
  s->sq_sched_prep_qpn = d->sq_sched_prep_qpn;
  s->sq_sched_prep_new = d->sq_sched_prep_new;
  s->sq_sched_prep_retx = d->sq_sched_prep_retx;
  s->sq_sched_prep_rdresp = d->sq_sched_prep_rdresp;
  s->sq_sched_prep_bytes = d->sq_sched_prep_bytes;
  s->sq_sched_prep_end = d->sq_sched_prep_end;
  s->sq_sched_charge_valid = d->sq_sched_charge_valid;
  s->sq_sched_charge_qpn = d->sq_sched_charge_qpn;
  s->sq_sched_charge_class = d->sq_sched_charge_class;
  s->sq_sched_charge_bytes = d->sq_sched_charge_bytes;
  s->sq_sched_backlog = d->sq_sched_backlog;
  s->sq_sched_room = d->sq_sched_room;
  d->sched_sq_grant_valid = s->sched_sq_grant_valid;
  d->sched_sq_grant_qpn = s->sched_sq_grant_qpn;
  d->sched_sq_grant_kind = s->sched_sq_grant_kind;
}

void Bench::sample() {
  Vdut* d = sq_.get();
  db_taken_ = d->host_sq_db_valid && d->sq_host_db_ready;
  bool measuring = cycle_ >= cfg_.warmup && cycle_ < cfg_.warmup + cfg_.measure;
  if (d->sched_sq_grant_valid) grants_++;

  // Transmit ops: a new packet always fits, because ACKs keep the window open
  if (d->sq_ctx_req_valid && d->ctx_sq_req_ready) {
    Qp* qp = find(d->sq_ctx_req_qpn);
    CHECK(qp && d->sq_ctx_req_op == vdl::OP_TX_NEW, "op %d for QP %d", d->sq_ctx_req_op,
          d->sq_ctx_req_qpn);
    if (qp) {
      CtxRsp r{};
      r.due = cycle_ + 5;
      r.qpn = qp->qpn;
      r.op = d->sq_ctx_req_op;
      r.tag = d->sq_ctx_req_tag;
      uint32_t count = get_bits(d->sq_ctx_req_arg, 0, 5);
      bool start = get_bits(d->sq_ctx_req_arg, 7, 1);
      r.ok = psn_diff(psn_add(qp->next_psn, count - 1), qp->una) < vdl::WINDOW;
      if (r.ok) {
        if (start) qp->msn++;
        r.psn = qp->next_psn;
        r.msn = qp->msn - 1;
        acks_.push_back({cycle_ + cfg_.ack_delay, qp->qpn, qp->next_psn});
        qp->next_psn = psn_add(qp->next_psn, count);
        upd_.push_back({qp->qpn, vdl::QPS_RTS});
      }
      ctx_rsp_.push_back(r);
    }
  }

  // Translation requests
  if (d->sq_mpt_req_valid && d->mpt_sq_req_ready) {
    MptRsp r{};
    long due = cycle_ + range(4, 12);
    if (!mpt_rsp_.empty()) due = std::max(due, mpt_rsp_.back().due + 1);
    r.due = due;
    r.tag = d->sq_mpt_req_tag;
    uint64_t va = d->sq_mpt_req_va;
    uint32_t len = d->sq_mpt_req_len;
    uint32_t room = 4096 - (va & 4095);
    r.pa0 = va + kPhysOffset;
    r.len0 = len < room ? len : room;
    r.pa1 = va + r.len0 + kPhysOffset;
    mpt_rsp_.push_back(r);
  }

  // WQE reads
  if (d->sq_dma_wqe_valid && d->dma_sq_wqe_ready) {
    long due = cycle_ + range(20, 200);
    if (!wqe_reads_.empty()) due = std::max(due, wqe_reads_.back().due);
    wqe_reads_.push_back({due, d->sq_dma_wqe_addr, int(d->sq_dma_wqe_len / 64)});
  }
  if (d->dma_sq_wqe_rd_valid && d->sq_dma_wqe_rd_ready) {
    if (++wqe_beat_ == wqe_reads_.front().beats) {
      wqe_beat_ = 0;
      wqe_reads_.pop_front();
    }
  }

  // Payload reads
  if (d->sq_dma_pl_valid && d->dma_sq_pl_ready) {
    uint64_t addr = d->sq_dma_pl_addr;
    int beats = int(((addr & 63) + d->sq_dma_pl_len + 63) / 64);
    long due = cycle_ + range(cfg_.pl_min, cfg_.pl_max);
    if (!pl_returns_.empty()) due = std::max(due, pl_returns_.back().due);
    pl_returns_.push_back({due, addr, beats, 0, int(d->sq_dma_pl_tag)});
  }
  if (d->dma_sq_pl_rd_valid && d->sq_dma_pl_rd_ready) {
    PlReturn& r = pl_returns_.front();
    if (++r.taken == r.beats) pl_returns_.pop_front();
  }
  if (d->sq_txb_pl_rd_valid && d->txb_sq_pl_rd_ready && d->sq_txb_pl_rd_last) {
    CHECK(!frames_waiting_.empty() && frames_waiting_.front() > 0, "payload for no descriptor");
    if (!frames_waiting_.empty()) frames_waiting_.front()--;
  }

  // Descriptors, counted in the window as the wire sees them
  if (d->sq_txb_desc_valid && d->txb_sq_desc_ready) {
    Qp* qp = find(d->sq_txb_desc_qpn);
    uint32_t bytes = d->sq_txb_desc_pay_len + vdl::FRAME_EXTRA;
    CHECK(qp != nullptr, "descriptor for QP %d", d->sq_txb_desc_qpn);
    if (qp && measuring) {
      qp->bytes += bytes;
      qp->packets++;
    }
    frames_waiting_.push_back(d->sq_txb_desc_seg_count);
    frame_bytes_.push_back(bytes);
  }
  while (!frames_waiting_.empty() && frames_waiting_.front() <= 0) {
    frames_waiting_.pop_front();
    long start = std::max(cycle_, last_frame_due_);
    long due = start + long(std::ceil(frame_bytes_.front() / kLineBytesPerCycle));
    frame_bytes_.pop_front();
    last_frame_due_ = due;
    frames_due_.push_back(due);
  }

  // Completions free ring slots
  if (d->sq_host_cqe_valid && d->host_sq_cqe_ready) {
    Qp* qp = find(d->sq_host_cqe_qpn);
    CHECK(qp && d->sq_host_cqe_status == 0, "CQE for QP %d status %d", d->sq_host_cqe_qpn,
          d->sq_host_cqe_status);
    if (qp) qp->completed++;
  }
  CHECK(!d->sq_ctx_err_valid, "error request for QP %d", d->sq_ctx_err_qpn);
}

int Bench::run() {
  clear_inputs();
  sq_->rst_n = 0;
  sched_->rst_n = 0;
  for (int i = 0; i < 2; i++) {
    sq_->clk = i;
    sched_->clk = i;
    sq_->eval();
    sched_->eval();
  }
  sq_->clk = 0;
  sched_->clk = 0;
  sq_->eval();
  sched_->eval();
  sq_->rst_n = 1;
  sched_->rst_n = 1;

  size_t count = cfg_.mtus.size() + size_t(cfg_.background_qps);
  for (size_t i = 0; i < count; i++) {
    Qp qp;
    qp.qpn = int(i * 37 + 5) % 1024;
    bool measured = i < cfg_.mtus.size();
    qp.cls = measured ? cfg_.measured_class : 0;
    qp.mtu_code = measured ? cfg_.mtus[i] : cfg_.background_mtu;
    qp.base = 0x200000000ull + (uint64_t)i * 0x100000ull;
    qp.length = measured || !cfg_.background_length ? cfg_.length : cfg_.background_length;
    qp.next_psn = qp.una = range(0, 0xFFFFFF);
    qps_.push_back(qp);
    cfg_queue_.push_back(int(i));
  }

  long end = cfg_.warmup + cfg_.measure;
  while (cycle_ < end) {
    sq_->clk = 0;
    sched_->clk = 0;
    sq_->eval();
    sched_->eval();
    drive();
    sq_->eval();
    sched_->eval();
    sample();
    sq_->clk = 1;
    sched_->clk = 1;
    sq_->eval();
    sched_->eval();
    cycle_++;
  }
  sq_->final();
  sched_->final();

  // Every QP is backlogged, so deficit round robin gives each QP of a class the same bytes
  double total = 0, square = 0, line_bytes = 0;
  size_t members = 0;
  for (auto& qp : qps_) {
    line_bytes += double(qp.bytes);
    if (qp.cls != cfg_.measured_class) continue;
    members++;
    total += double(qp.bytes);
    square += double(qp.bytes) * double(qp.bytes);
  }
  double mean = total / double(members);
  double jain = square > 0 ? total * total / (double(members) * square) : 0;
  double worst = 0;
  for (auto& qp : qps_) {
    if (qp.cls != cfg_.measured_class) continue;
    std::printf("- QP %4d MTU %5u: %8llu bytes in %6ld packets (%+.1f %% of the average)\n", qp.qpn,
                256u << qp.mtu_code, (unsigned long long)qp.bytes, qp.packets,
                100.0 * (double(qp.bytes) - mean) / mean);
    worst = std::max(worst, std::fabs(double(qp.bytes) - mean));
  }
  double line = 100.0 * line_bytes / (kLineBytesPerCycle * double(cfg_.measure));
  std::printf("- class %d: %zu QPs, %.1f %% of the bytes, Jain %.4f (bound %.2f), widest stray %.0f "
              "bytes (bound %.0f); line %.1f %% busy, %ld grants\n",
              cfg_.measured_class, members, 100.0 * total / line_bytes, jain, cfg_.jain_min, worst,
              cfg_.spread_limit, line, grants_);
  CHECK(jain >= cfg_.jain_min, "Jain's index %.4f below %.2f", jain, cfg_.jain_min);
  CHECK(worst <= cfg_.spread_limit, "a QP strays %.0f bytes from the average", worst);
  double class_share = 100.0 * total / line_bytes;
  if (cfg_.expect_share >= 0)
    CHECK(std::fabs(class_share - cfg_.expect_share) <= 2.0, "class %d has %.1f %% of the bytes, "
          "expected %.1f %%", cfg_.measured_class, class_share, cfg_.expect_share);
  if (cfg_.share_min >= 0)
    CHECK(class_share >= cfg_.share_min, "class %d has %.1f %% of the bytes, expected at least %.1f %%",
          cfg_.measured_class, class_share, cfg_.share_min);
  if (cfg_.check_line)
    CHECK(line >= cfg_.line_min, "the line is %.1f %% busy, below %.1f %%", line, cfg_.line_min);
  else
    std::printf("- line use not checked with so few QPs\n");
  if (g_errors) {
    std::printf("FAIL %s (%ld mismatches)\n", cfg_.name.c_str(), g_errors);
    return 1;
  }
  std::printf("PASS %s\n", cfg_.name.c_str());
  return 0;
}

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  std::string test = "share_mtus";
  const char* arg = Verilated::commandArgsPlusMatch("test=");
  if (arg && *arg) test = std::string(arg).substr(6);
  Config cfg;
  cfg.name = test;
  if (test == "share_mtus") {
    // Two QPs of each MTU from 256 to 4,096 bytes in a class of a tenth of the line, beside a
    // class of 1,024-byte QPs, as in the fair-sharing target
    cfg.mtus = {0, 1, 2, 3, 4, 0, 1, 2, 3, 4};
    cfg.measured_class = 1;
    cfg.background_qps = 24;
    cfg.shares[0] = 230;
    cfg.shares[1] = 26;
    cfg.measure = 400000;
    cfg.seed = 50;
  } else if (test == "share_mtus_alone") {
    // The same QPs with the whole line to themselves, so that most of them are held at once
    cfg.mtus = {0, 1, 2, 3, 4, 0, 1, 2, 3, 4};
    cfg.measure = 400000;
    cfg.seed = 51;
  } else if (test == "share_pair" || test == "share_three") {
    // One QP at MTU 256 beside one or two with longer packets, alone on the line. The frame
    // builder holds two frames, so a 4,096-byte frame behind a 256-byte one waits for its
    // payload and the line cannot be kept full here.
    cfg.mtus = test == "share_pair" ? std::vector<int>{0, 4} : std::vector<int>{0, 2, 4};
    cfg.measure = 200000;
    cfg.check_line = false;
    cfg.seed = test == "share_pair" ? 53 : 54;
  } else if (test == "share_small_mtu" || test == "share_small_mtu_slow") {
    // A class whose only QP has MTU 256 beside a class of eight 4,096-byte QPs, half the line
    // each. The slow form reads payload with a host latency of up to 1,000 cycles and adds a
    // 4,096-byte QP to the first class.
    bool slow = test == "share_small_mtu_slow";
    cfg.mtus = slow ? std::vector<int>{0, 4} : std::vector<int>{0};
    cfg.measured_class = 1;
    cfg.background_qps = 8;
    cfg.background_mtu = 4;
    cfg.shares[0] = 128;
    cfg.shares[1] = 128;
    cfg.expect_share = 50.0;
    if (slow) {
      cfg.pl_min = 1;
      cfg.pl_max = 1000;
    }
    cfg.seed = slow ? 57 : 56;
  } else if (test == "share_away_single") {
    // Half the line each for a class whose only QP sends single-packet 256-byte WRITEs from a
    // full SQ and a class of four 4,096-byte QPs with long WRITEs, payload read in 500 cycles.
    // The small QP is held by its own loop to a third of the line or so, and its slots must go
    // to the other class, so the line stays busy and the other class takes the rest.
    cfg.mtus = {4, 4, 4, 4};
    cfg.measured_class = 1;
    cfg.length = 1 << 20;
    cfg.background_qps = 1;
    cfg.background_mtu = 0;
    cfg.background_length = 256;
    cfg.shares[0] = 128;
    cfg.shares[1] = 128;
    cfg.share_min = 60.0;
    cfg.line_min = 95.0;
    cfg.pl_min = 500;
    cfg.pl_max = 500;
    cfg.seed = 58;
  } else if (test == "share_1024") {
    // Every QP backlogged, MTUs 256 to 4,096 bytes in turn
    for (int i = 0; i < 1024; i++) cfg.mtus.push_back(i % 5);
    cfg.warmup = 40000;
    cfg.measure = 400000;
    cfg.seed = 55;
  } else {
    std::printf("FAIL unknown test %s\n", test.c_str());
    return 1;
  }
  Bench bench(cfg);
  return bench.run();
}
