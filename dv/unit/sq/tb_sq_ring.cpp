// vdl_sq testbench for a QP moved to RESET and set up again on its old SQ ring
#include <cstddef>
#include <cstdint>
#include <cstdio>
#include <cstring>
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
const int QPS_RESET = 0, QPS_INIT = 1, QPS_RTR = 2, QPS_RTS = 3, QPS_ERROR = 4;
const int MQ_STATE = 0, MQ_SQ = 2, MQ_BASIC = 4;
const int ARG_STATE = 2, ARG_SQ_BASE_LO = 8, ARG_SQ_BASE_HI = 9, ARG_SQ_LOG = 10, ARG_BASIC = 14,
          ARG_PD = 15;
const int OP_TX_NEW = 0;
const int GRANT_NEW = 0;
const int WOP_WRITE = 1;
const int COP_WRITE = 1;
const int ST_OK = 0, ST_FLUSH = 1, ST_LOCAL_PROTECTION = 6;
const int FLAG_ACK_REQ = 1;
const int OPC_WRITE_FIRST = 0x06, OPC_WRITE_MIDDLE = 0x07, OPC_WRITE_LAST = 0x08, OPC_WRITE_ONLY = 0x0A;
const uint32_t PSN_MASK = 0xFFFFFF;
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

struct Wqe {
  uint32_t length;
  uint64_t laddr;
  uint32_t lkey;
  uint64_t raddr;
  uint32_t rkey;
};

struct Packet {
  uint32_t psn;
  int opcode;
  uint32_t offset;
  uint32_t msg_len;
  uint32_t pay_len;
  uint64_t raddr;
  bool last;
};

struct Cqe {
  uint32_t index;
  int opcode;
  int status;
  uint32_t length;
};

class Bench {
 public:
  Bench(bool error_case, uint32_t seed, bool late_error = false)
      : error_case_(error_case), late_error_(late_error), rng_(seed) {
    ctx_ = std::make_unique<VerilatedContext>();
    dut_ = std::make_unique<Vdut>(ctx_.get());
  }

  int run();

 private:
  int range(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng_); }
  void step();
  void drive();
  void sample();
  void update(int state, bool to_error = false);
  void post(const std::vector<Wqe>& wqes, uint32_t first_index);
  void expect_packets(const Wqe& w, uint32_t& psn);

  static const int kQpn = 5;
  static const int kLog = 4;
  static const int kMtuCode = 2;  // 1,024 bytes
  static const uint64_t kBase = 0x40000;
  static constexpr uint64_t kPhysOffset = 0x100000000000ull;

  bool error_case_;
  bool late_error_;  // an AXI error of the old connection is taken in RESET
  long late_error_at_ = -1;
  std::mt19937_64 rng_;
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vdut> dut_;
  long cycle_ = 0;
  std::map<uint64_t, uint8_t> memory_;

  // QP as the context sees it
  int state_ = vdl::QPS_RESET;
  uint32_t next_psn_ = 0;
  uint32_t una_ = 0;
  uint32_t msn_ = 0;

  // Host pulses and context updates, one a cycle
  bool setup_due_ = false;
  bool restart_due_ = false;
  long restart_at_ = -1;
  struct Upd {
    int state;
    bool to_error;
  };
  std::deque<Upd> upd_;
  std::deque<uint32_t> doorbells_;
  bool db_taken_ = false;

  // WQE reads, answered in order with the ring as it was when the read was issued
  struct WqeRead {
    long due;
    std::vector<uint8_t> data;
    int beats;
  };
  std::deque<WqeRead> wqe_reads_;
  int wqe_beat_ = 0;
  bool hold_first_read_ = false;
  long held_read_back_ = -1;

  // Context, translation and payload replies
  struct Reply {
    long due;
    int tag;
    bool ok;
    uint32_t psn;
    uint32_t msn;
  };
  std::deque<Reply> ctx_rsp_;
  struct MptReply {
    long due;
    int tag;
    uint64_t pa0;
    uint32_t len0;
    uint64_t pa1;
  };
  std::deque<MptReply> mpt_rsp_;
  std::deque<std::pair<long, int>> pl_returns_;
  std::deque<long> frames_due_;

  // Scheduler stand-in and ACKs of the PSNs that may be acknowledged
  bool prep_new_ = false;
  bool held_ = false;
  std::deque<std::pair<long, uint32_t>> acks_;
  uint32_t ack_limit_ = 0;  // PSNs of the first connection that are acknowledged

  // Expected and seen traffic
  std::deque<Packet> expect_packets_;
  std::vector<Cqe> expect_before_;
  std::vector<Cqe> expect_after_;
  std::vector<Cqe> seen_before_;
  std::vector<Cqe> seen_after_;
  long drained_at_ = -1;
  long packets_before_ = 0;
  long packets_after_ = 0;
  uint32_t new_slots_ = 0;  // slots posted on the restarted ring
};

void Bench::update(int state, bool to_error) { upd_.push_back({state, to_error}); }

void Bench::post(const std::vector<Wqe>& wqes, uint32_t first_index) {
  for (size_t i = 0; i < wqes.size(); i++) {
    const Wqe& w = wqes[i];
    uint64_t addr = kBase + ((first_index + i) & ((1u << kLog) - 1)) * 64ull;
    uint8_t bytes[64];
    std::memset(bytes, 0, sizeof(bytes));
    bytes[0] = vdl::WOP_WRITE;
    std::memcpy(bytes + 4, &w.length, 4);
    std::memcpy(bytes + 8, &w.laddr, 8);
    std::memcpy(bytes + 16, &w.lkey, 4);
    std::memcpy(bytes + 24, &w.raddr, 8);
    std::memcpy(bytes + 32, &w.rkey, 4);
    for (int k = 0; k < 64; k++) memory_[addr + k] = bytes[k];
  }
  doorbells_.push_back((first_index + wqes.size()) & 0xFFFF);
}

void Bench::expect_packets(const Wqe& w, uint32_t& psn) {
  uint32_t mtu = 256u << kMtuCode;
  uint32_t units = w.length == 0 ? 1 : (w.length + mtu - 1) / mtu;
  for (uint32_t k = 0; k < units; k++) {
    bool first = k == 0, last = k + 1 == units;
    Packet p{};
    p.psn = psn;
    p.opcode = first ? (last ? vdl::OPC_WRITE_ONLY : vdl::OPC_WRITE_FIRST)
                     : (last ? vdl::OPC_WRITE_LAST : vdl::OPC_WRITE_MIDDLE);
    p.offset = k * mtu;
    p.msg_len = w.length;
    p.pay_len = last ? w.length - p.offset : mtu;
    p.raddr = w.raddr;
    p.last = last;
    expect_packets_.push_back(p);
    psn = psn_add(psn, 1);
  }
}

void Bench::drive() {
  Vdut* d = dut_.get();
  d->ctx_init_done = cycle_ > 50;
  d->tmr_now_ts = (uint32_t)cycle_;
  d->tmr_tick = 0;
  d->dma_wr_done_seq = 1;

  // QP table writes: the SQ group, or a move to RESET without it
  d->host_qp_wr_valid = 0;
  if (setup_due_ || restart_due_) {
    d->host_qp_wr_valid = 1;
    d->host_qp_wr_qpn = kQpn;
    clear_wide(d->host_qp_wr_arg);
    if (setup_due_) {
      d->host_qp_wr_mask = (1 << vdl::MQ_SQ) | (1 << vdl::MQ_BASIC);
      put_bits(d->host_qp_wr_arg, 32 * vdl::ARG_SQ_BASE_LO, 32, kBase);
      put_bits(d->host_qp_wr_arg, 32 * vdl::ARG_SQ_BASE_HI, 32, 0);
      put_bits(d->host_qp_wr_arg, 32 * vdl::ARG_SQ_LOG, 32, kLog);
      put_bits(d->host_qp_wr_arg, 32 * vdl::ARG_BASIC, 32, kMtuCode | (3 << 8));
      put_bits(d->host_qp_wr_arg, 32 * vdl::ARG_PD, 32, 7);
      setup_due_ = false;
    } else {
      // The other words hold what software left in them, which a reset must not use.
      d->host_qp_wr_mask = 1 << vdl::MQ_STATE;
      put_bits(d->host_qp_wr_arg, 32 * vdl::ARG_STATE, 32, vdl::QPS_RESET);
      put_bits(d->host_qp_wr_arg, 32 * vdl::ARG_SQ_BASE_LO, 32, 0xDEAD000);
      put_bits(d->host_qp_wr_arg, 32 * vdl::ARG_SQ_LOG, 32, 9);
      restart_due_ = false;
      restart_at_ = cycle_;
    }
  }

  // Transfer errors taken by the context
  d->dma_err_valid = cycle_ == late_error_at_;
  d->dma_err_qpn = kQpn;
  d->dma_err_ready = cycle_ == late_error_at_;

  // Context updates carry the QP state, UNA and the next PSN
  d->ctx_upd_valid = 0;
  d->ctx_upd_to_error = 0;
  if (!upd_.empty()) {
    Upd u = upd_.front();
    upd_.pop_front();
    state_ = u.state;
    d->ctx_upd_valid = 1;
    d->ctx_upd_qpn = kQpn;
    d->ctx_upd_state = state_;
    d->ctx_upd_class = 0;
    d->ctx_upd_window_open = 1;
    d->ctx_upd_retx_pending = 0;
    d->ctx_upd_una = una_;
    d->ctx_upd_next_psn = next_psn_;
    d->ctx_upd_epsn = 0;
    d->ctx_upd_to_error = u.to_error;
    d->ctx_upd_err_cause = u.to_error ? vdl::ST_LOCAL_PROTECTION : 0;
  }

  // Doorbells, one at a time, held until taken
  if (db_taken_) {
    d->host_sq_db_valid = 0;
    doorbells_.pop_front();
    db_taken_ = false;
  }
  if (!doorbells_.empty()) {
    d->host_sq_db_valid = 1;
    d->host_sq_db_qpn = kQpn;
    d->host_sq_db_pi = doorbells_.front();
  }

  // Context replies
  d->ctx_sq_rsp_valid = 0;
  if (!ctx_rsp_.empty() && ctx_rsp_.front().due <= cycle_) {
    const Reply& r = ctx_rsp_.front();
    d->ctx_sq_rsp_valid = 1;
    d->ctx_sq_rsp_qpn = kQpn;
    d->ctx_sq_rsp_op = vdl::OP_TX_NEW;
    d->ctx_sq_rsp_ok = r.ok;
    d->ctx_sq_rsp_tag = r.tag;
    clear_wide(d->ctx_sq_rsp_res);
    put_bits(d->ctx_sq_rsp_res, 0, 24, r.psn);
    put_bits(d->ctx_sq_rsp_res, 24, 32, (uint32_t)cycle_);
    put_bits(d->ctx_sq_rsp_res, 80, 24, r.msn);
    ctx_rsp_.pop_front();
  }
  d->ctx_sq_req_ready = 1;
  d->ctx_sq_err_ready = 1;

  // Translations
  d->mpt_sq_rsp_valid = 0;
  if (!mpt_rsp_.empty() && mpt_rsp_.front().due <= cycle_) {
    const MptReply& r = mpt_rsp_.front();
    d->mpt_sq_rsp_valid = 1;
    d->mpt_sq_rsp_tag = r.tag;
    d->mpt_sq_rsp_ok = 1;
    d->mpt_sq_rsp_status = 0;
    d->mpt_sq_rsp_pa0 = r.pa0;
    d->mpt_sq_rsp_len0 = r.len0;
    d->mpt_sq_rsp_pa1 = r.pa1;
    mpt_rsp_.pop_front();
  }
  d->mpt_sq_req_ready = 1;
  d->mpt_sq_epoch = 0;

  // WQE read data
  d->dma_sq_wqe_ready = 1;
  d->dma_sq_wqe_rd_valid = 0;
  if (!wqe_reads_.empty() && wqe_reads_.front().due <= cycle_) {
    const WqeRead& r = wqe_reads_.front();
    d->dma_sq_wqe_rd_valid = 1;
    d->dma_sq_wqe_rd_first = wqe_beat_ == 0;
    d->dma_sq_wqe_rd_last = wqe_beat_ == r.beats - 1;
    d->dma_sq_wqe_rd_err = 0;
    d->dma_sq_wqe_rd_tag = 0;
    clear_wide(d->dma_sq_wqe_rd_data);
    for (int i = 0; i < 64; i++) put_bits(d->dma_sq_wqe_rd_data, 8 * i, 8, r.data[64 * wqe_beat_ + i]);
  }

  // Payload as one beat per read, and a frame event a few cycles after each descriptor
  d->dma_sq_pl_ready = 1;
  d->dma_sq_pl_rd_valid = 0;
  d->dma_sq_pl_rd_first = 1;
  d->dma_sq_pl_rd_last = 1;
  d->dma_sq_pl_rd_err = 0;
  clear_wide(d->dma_sq_pl_rd_data);
  if (!pl_returns_.empty() && pl_returns_.front().first <= cycle_) {
    d->dma_sq_pl_rd_valid = 1;
    d->dma_sq_pl_rd_tag = pl_returns_.front().second;
  }
  d->txb_sq_pl_rd_ready = 1;
  d->txb_sq_desc_ready = 1;
  d->txb_obs_evt_valid = 0;
  d->txb_obs_evt_id = 0;
  if (!frames_due_.empty() && frames_due_.front() <= cycle_) {
    frames_due_.pop_front();
    d->txb_obs_evt_valid = 1;
  }
  d->host_sq_cqe_ready = 1;

  // No READ requests arrive
  d->rxo_sq_rdjob_reserve = 0;
  d->rxo_sq_rdjob_release = 0;
  d->rxo_sq_rdjob_exec_valid = 0;
  d->rxo_sq_rdjob_valid = 0;
  d->rxo_sq_rdfence_valid = 0;

  // ACKs advance UNA in order
  while (!acks_.empty() && acks_.front().first <= cycle_) {
    if (state_ == vdl::QPS_RTS && acks_.front().second == una_) {
      una_ = psn_add(una_, 1);
      update(state_);
    }
    acks_.pop_front();
  }

  // Scheduler stand-in: one grant at a time, in RTS only
  d->sched_sq_grant_valid = 0;
  if (state_ == vdl::QPS_RTS && prep_new_ && !held_) {
    d->sched_sq_grant_valid = 1;
    d->sched_sq_grant_qpn = kQpn;
    d->sched_sq_grant_kind = vdl::GRANT_NEW;
    held_ = true;
  }
}

void Bench::sample() {
  Vdut* d = dut_.get();
  db_taken_ = d->host_sq_db_valid && d->sq_host_db_ready;

  if (d->sq_sched_prep_valid && d->sq_sched_prep_qpn == kQpn) prep_new_ = d->sq_sched_prep_new;
  if (d->sq_sched_charge_valid && d->sq_sched_charge_qpn == kQpn) held_ = false;

  // A read issued a few passes after the restart names only slots posted on the new ring
  if (d->sq_dma_wqe_valid && d->dma_sq_wqe_ready) {
    WqeRead r{};
    r.beats = d->sq_dma_wqe_len / 64;
    uint64_t addr = d->sq_dma_wqe_addr;
    CHECK(r.beats >= 1 && r.beats <= 4 && addr >= kBase && addr + 64ull * r.beats <= kBase + (64ull << kLog),
          "WQE read %llx of %d bytes outside the ring", (unsigned long long)addr, d->sq_dma_wqe_len);
    if (restart_at_ >= 0 && cycle_ > restart_at_ + 20)
      CHECK((addr - kBase) / 64 + r.beats <= new_slots_,
            "WQE read of slots %llu to %llu at cycle %ld, after the restart with %u slots posted",
            (unsigned long long)(addr - kBase) / 64, (unsigned long long)(addr - kBase) / 64 + r.beats - 1,
            cycle_, new_slots_);
    for (int i = 0; i < 64 * r.beats; i++) {
      auto it = memory_.find(addr + i);
      r.data.push_back(it == memory_.end() ? 0xEE : it->second);
    }
    r.due = cycle_ + range(5, 40);
    if (hold_first_read_) {
      hold_first_read_ = false;
      r.due = cycle_ + 2500;
      held_read_back_ = r.due;
    }
    if (!wqe_reads_.empty() && wqe_reads_.back().due > r.due) r.due = wqe_reads_.back().due;
    wqe_reads_.push_back(r);
  }
  if (d->dma_sq_wqe_rd_valid && d->sq_dma_wqe_rd_ready) {
    if (++wqe_beat_ == wqe_reads_.front().beats) {
      wqe_beat_ = 0;
      wqe_reads_.pop_front();
    }
  }

  // Context ops for new packets, refused outside RTS
  if (d->sq_ctx_req_valid && d->ctx_sq_req_ready) {
    CHECK(d->sq_ctx_req_op == vdl::OP_TX_NEW, "context op %d", d->sq_ctx_req_op);
    uint32_t count = get_bits(d->sq_ctx_req_arg, 0, 5);
    bool start = get_bits(d->sq_ctx_req_arg, 7, 1);
    Reply r{};
    r.due = cycle_ + range(3, 8);
    if (!ctx_rsp_.empty() && ctx_rsp_.back().due > r.due) r.due = ctx_rsp_.back().due;
    r.tag = d->sq_ctx_req_tag;
    r.ok = state_ == vdl::QPS_RTS;
    if (r.ok) {
      if (start) msn_++;
      r.psn = next_psn_;
      r.msn = msn_ - 1;
      next_psn_ = psn_add(next_psn_, count);
      update(state_);
    }
    ctx_rsp_.push_back(r);
  }
  if (d->sq_mpt_req_valid && d->mpt_sq_req_ready) {
    uint64_t va = d->sq_mpt_req_va;
    uint32_t len = d->sq_mpt_req_len;
    uint32_t room = 4096 - (va & 4095);
    uint32_t len0 = len < room ? len : room;
    long due = cycle_ + range(3, 20);
    if (!mpt_rsp_.empty() && mpt_rsp_.back().due > due) due = mpt_rsp_.back().due;
    mpt_rsp_.push_back({due, int(d->sq_mpt_req_tag), va + kPhysOffset, len0, va + len0 + kPhysOffset});
  }
  if (d->sq_dma_pl_valid && d->dma_sq_pl_ready) {
    long due = cycle_ + range(4, 30);
    if (!pl_returns_.empty() && pl_returns_.back().first > due) due = pl_returns_.back().first;
    pl_returns_.push_back({due, int(d->sq_dma_pl_tag)});
  }
  if (d->dma_sq_pl_rd_valid && d->sq_dma_pl_rd_ready) pl_returns_.pop_front();

  // Descriptors: every packet is one of the expected ones, in PSN order
  if (d->sq_txb_desc_valid && d->txb_sq_desc_ready) {
    frames_due_.push_back(cycle_ + 3);
    uint32_t psn = d->sq_txb_desc_psn;
    (restart_at_ < 0 ? packets_before_ : packets_after_)++;
    CHECK(d->sq_txb_desc_qpn == kQpn, "descriptor for QP %d", d->sq_txb_desc_qpn);
    if (expect_packets_.empty()) {
      CHECK(false, "packet PSN %06x opcode %02x raddr %llx length %u at cycle %ld, none expected", psn,
            d->sq_txb_desc_opcode, (unsigned long long)d->sq_txb_desc_raddr, d->sq_txb_desc_msg_len, cycle_);
    } else {
      Packet p = expect_packets_.front();
      expect_packets_.pop_front();
      CHECK(psn == p.psn && d->sq_txb_desc_opcode == p.opcode && d->sq_txb_desc_offset == p.offset &&
                d->sq_txb_desc_msg_len == p.msg_len && d->sq_txb_desc_pay_len == p.pay_len &&
                d->sq_txb_desc_raddr == p.raddr,
            "packet PSN %06x opcode %02x offset %u length %u/%u raddr %llx at cycle %ld, expected PSN %06x "
            "opcode %02x offset %u length %u/%u raddr %llx",
            psn, d->sq_txb_desc_opcode, d->sq_txb_desc_offset, d->sq_txb_desc_pay_len, d->sq_txb_desc_msg_len,
            (unsigned long long)d->sq_txb_desc_raddr, cycle_, p.psn, p.opcode, p.offset, p.pay_len, p.msg_len,
            (unsigned long long)p.raddr);
    }
    bool acked = restart_at_ >= 0 || ack_limit_ > 0;
    if (restart_at_ < 0 && ack_limit_ > 0) ack_limit_--;
    if (acked) acks_.push_back({cycle_ + range(20, 60), psn});
  }

  // Completions, split at the restart
  if (d->sq_host_cqe_valid && d->host_sq_cqe_ready) {
    CHECK(d->sq_host_cqe_qpn == kQpn && d->sq_host_cqe_cq == 3, "CQE for QP %d CQ %d", d->sq_host_cqe_qpn,
          d->sq_host_cqe_cq);
    Cqe c{d->sq_host_cqe_wqe_index, d->sq_host_cqe_opcode, d->sq_host_cqe_status, d->sq_host_cqe_byte_len};
    (restart_at_ < 0 ? seen_before_ : seen_after_).push_back(c);
  }
  if (d->sq_ctx_drained_valid && d->sq_ctx_drained_qpn == kQpn && drained_at_ < 0) drained_at_ = cycle_;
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

static bool same(const std::vector<Cqe>& seen, const std::vector<Cqe>& expect, const char* when) {
  bool ok = seen.size() == expect.size();
  for (size_t i = 0; i < seen.size(); i++) {
    const Cqe& s = seen[i];
    bool match = i < expect.size() && s.index == expect[i].index && s.opcode == expect[i].opcode &&
                 s.status == expect[i].status && s.length == expect[i].length;
    CHECK(match, "CQE %zu %s the restart: index %u opcode %d status %d length %u, expected %s", i, when, s.index,
          s.opcode, s.status, s.length, i < expect.size() ? "another" : "none");
    ok = ok && match;
  }
  CHECK(seen.size() == expect.size(), "%zu CQEs %s the restart, expected %zu", seen.size(), when, expect.size());
  return ok;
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

  // Old ring: three 2,000-byte WRITEs, and in INIT a fourth posted after the reset was taken
  std::vector<Wqe> old_wqes;
  for (int i = 0; i < 3; i++) old_wqes.push_back({2000, 0x100000ull * (i + 1), 0x11, 0x5000000ull * (i + 1), 0x22});
  Wqe late = {1500, 0x900000, 0x11, 0x9000000, 0x22};
  std::vector<Wqe> new_wqes = {{2500, 0xA00000, 0x33, 0xA000000, 0x44}, {700, 0xB00000, 0x33, 0xB000000, 0x44}};
  uint32_t old_psn = 0xFFFFFE;
  uint32_t new_psn = 0x7FFFF0;

  long reset_at = -1;
  long reopen_at = -1;
  long error_at = -1;
  while (cycle_ < 12000) {
    if (cycle_ == 1100) {
      setup_due_ = true;
      next_psn_ = una_ = old_psn;
      update(vdl::QPS_INIT);
      if (error_case_) {
        update(vdl::QPS_RTR);
        update(vdl::QPS_RTS);
      }
    }
    if (cycle_ == 1200) {
      // In INIT the first WQE read is held past the restart. In RTS the first WRITE is
      // acknowledged and the others are sent but never acknowledged.
      hold_first_read_ = !error_case_;
      post(old_wqes, 0);
      if (error_case_) {
        uint32_t psn = old_psn;
        for (const Wqe& w : old_wqes) expect_packets(w, psn);
        ack_limit_ = 2;
        expect_before_.push_back({0, vdl::COP_WRITE, vdl::ST_OK, 2000});
        expect_before_.push_back({1, vdl::COP_WRITE, vdl::ST_FLUSH, 2000});
        expect_before_.push_back({2, vdl::COP_WRITE, vdl::ST_FLUSH, 2000});
      }
    }

    // The error case moves to ERROR once all six packets are out and the first WQE completed
    if (error_case_ && error_at < 0 && cycle_ > 1200 && expect_packets_.empty() && seen_before_.size() == 1) {
      error_at = cycle_ + 100;
    }
    if (error_at >= 0 && cycle_ == error_at) update(vdl::QPS_ERROR, true);

    // The context takes the reset, then the CQ hold of the command ends and the table write
    // restarts the ring. In INIT a doorbell written before the command is taken in between.
    bool reset_now = error_case_ ? drained_at_ >= 0 && cycle_ == drained_at_ + 50 : cycle_ == 1700;
    if (reset_now) {
      reset_at = cycle_;
      update(vdl::QPS_RESET);
    }
    if (reset_at >= 0 && !error_case_ && cycle_ == reset_at + 10) post({late}, 3);
    if (reset_at >= 0 && cycle_ == reset_at + 40) restart_due_ = true;
    if (reset_at >= 0 && late_error_ && cycle_ == reset_at + 60) late_error_at_ = cycle_;

    // Set up again with new PSNs and no SQ group, then two WQEs from index zero
    if (reset_at >= 0 && cycle_ == reset_at + 100) {
      next_psn_ = una_ = new_psn;
      msn_ = 0;
      update(vdl::QPS_INIT);
      update(vdl::QPS_RTR);
      update(vdl::QPS_RTS);
      reopen_at = cycle_;
    }
    if (reopen_at >= 0 && cycle_ == reopen_at + 20) {
      uint32_t psn = new_psn;
      for (const Wqe& w : new_wqes) expect_packets(w, psn);
      expect_after_.push_back({0, vdl::COP_WRITE, vdl::ST_OK, 2500});
      expect_after_.push_back({1, vdl::COP_WRITE, vdl::ST_OK, 700});
      new_slots_ = new_wqes.size();
      post(new_wqes, 0);
    }
    step();
  }

  CHECK(reset_at >= 0, "the QP was never reset");
  if (error_case_) CHECK(drained_at_ >= 0, "the QP never reported drained after its error");
  if (!error_case_)
    CHECK(held_read_back_ > restart_at_, "the held WQE read came back at %ld, before the restart at %ld",
          held_read_back_, restart_at_);
  same(seen_before_, expect_before_, "before");
  same(seen_after_, expect_after_, "after");
  CHECK(expect_packets_.empty(), "%zu expected packets never left", expect_packets_.size());
  std::printf("- reset at %ld, table write at %ld, %ld packets before and %ld after, %zu and %zu CQEs\n", reset_at,
              restart_at_, packets_before_, packets_after_, seen_before_.size(), seen_after_.size());
  const char* name = late_error_ ? "reset_ring_late_error" : error_case_ ? "reset_ring_error" : "reset_ring";
  if (g_errors) std::printf("FAIL %s (%ld mismatches)\n", name, g_errors);
  else std::printf("PASS %s\n", name);
  return g_errors ? 1 : 0;
}

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  std::string test = "reset_ring";
  for (int i = 1; i < argc; i++) {
    std::string a = argv[i];
    if (a.rfind("+test=", 0) == 0) test = a.substr(6);
  }
  if (test != "reset_ring" && test != "reset_ring_error" && test != "reset_ring_late_error") {
    std::printf("FAIL unknown test %s\n", test.c_str());
    return 1;
  }
  // The late error is taken while the QP is in RESET, after the table write. The context drops
  // it, so the new connection's WQEs must still complete with OK.
  Bench bench(test == "reset_ring_error", test == "reset_ring_error" ? 62 : 61, test == "reset_ring_late_error");
  return bench.run();
}
