// Unit testbench for vdl_dma: client models, an AXI4 slave memory and a reference checker
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <unordered_map>
#include <vector>

#include "Vvdl_dma.h"
#include "verilated.h"

namespace {

// Interface figures from the specification
constexpr int kNumRd = 4;
constexpr int kLineBytes = 64;
constexpr int kPageBytes = 4096;
constexpr int kMaxBurst = 64;
constexpr int kAxiErrorCause = 7;
const char* const kRdName[kNumRd] = {"wqe", "payload", "rwqe", "pgl"};
const int kIdBase[kNumRd] = {0, 24, 52, 56};
const int kIdCount[kNumRd] = {24, 28, 4, 8};
// Receive WQE and page-list reads are one line each and come back by tag as soon as they are
// complete. Their beats are bounded by the entries plus the four-beat output queue.
const bool kByTag[kNumRd] = {false, false, true, true};
const int kEntries[kNumRd] = {32, 64, 16, 8};
const int kBeatQuota[kNumRd] = {232, 768, 16 + 4, 8 + 4};
// Every line in this range answers with an error, as a region torn down under a QP would
constexpr uint64_t kBadBase = 0x0000BAD000000000ull;
constexpr uint64_t kBadSize = 1ull << 25;

uint64_t mix(uint64_t x) {
  x += 0x9e3779b97f4a7c15ull;
  x = (x ^ (x >> 30)) * 0xbf58476d1ce4e5b9ull;
  x = (x ^ (x >> 27)) * 0x94d049bb133111ebull;
  return x ^ (x >> 31);
}

// Read memory is a fixed pattern, so any address can be read and predicted.
uint8_t pattern_byte(uint64_t addr) {
  return static_cast<uint8_t>(mix((addr >> 3) ^ 0x5bd1e995ull) >> ((addr & 7) * 8));
}

struct Config {
  std::string name;
  uint64_t seed = 1;
  int cycles = 20000;
  int latency_min = 0;
  int latency_max = 0;
  double ar_ready = 1.0;
  double aw_ready = 1.0;
  double w_ready = 1.0;
  double r_valid = 1.0;
  double b_valid = 1.0;
  double rd_ready = 1.0;
  double err_ready = 1.0;
  double rd_rate[kNumRd] = {0.5, 0.5, 0.5, 0.5};
  double wr_rate[2] = {0.5, 0.5};
  double data_valid = 1.0;
  bool out_of_order = true;
  int rd_err_permille = 0;
  int wr_err_permille = 0;
  int resets = 0;
  // Length mode: 0 random mix, 1 aligned 4 KB payload only, 2 short lengths
  int length_mode = 0;
  double min_rd_rate = 0.0;
  double min_wr_rate = 0.0;
  // Page-list reads must not wait behind payload, so their turnaround is bounded.
  uint64_t max_pgl_cycles = 0;
  // Page-list reads as the translation unit makes them, one 64-byte line of page addresses
  bool pgl_lines = false;
  // QP sent to error: a third of the transfers are its own until half the run, those from a
  // quarter of the run fail, and none are issued after half the run. -1 for none.
  int error_qpn = -1;
  // Reads of lines in [slow_low, slow_high) come back this many cycles late.
  uint64_t slow_low = 0;
  uint64_t slow_high = 0;
  uint64_t slow_extra = 0;
  // The first reads of each by-tag client that go to the slow range
  int slow_count = 0;
  // QP table writes: chance per cycle of a move to RESET, and of a write that is not one. With
  // a QPN pool above 0 every transfer names one of that many QPs, so resets meet them in flight.
  double qp_reset_rate = 0.0;
  double qp_other_rate = 0.0;
  int qpn_pool = 0;
  // Failed transfers of the old connection that a run must drop at least
  uint64_t min_stale = 0;
  // Turnaround bound for the by-tag reads outside the slow range, 0 for none
  uint64_t max_tag_cycles = 0;
  // Requests accepted and not yet returned that a client must reach, to show that ARIDs are
  // freed at their last beat and not at the return
  int min_pending[kNumRd] = {0, 0, 0, 0};
  // Returns that must pass an older request of the same by-tag client
  uint64_t min_passed = 0;
};

struct RdReq {
  uint64_t addr;
  uint32_t len;
  uint16_t qpn;
  uint8_t tag;
  bool err;
  int beats;
  uint64_t accepted_at;
  // A page-list read that the translation unit marks as one of an old connection
  bool stale = false;
};

struct WrReq {
  uint64_t addr;
  uint32_t len;
  uint16_t qpn;
  std::vector<uint8_t> data;
};

struct DataBeat {
  uint8_t bytes[kLineBytes];
  bool last;
};

struct RdClient {
  bool presenting = false;
  RdReq cur{};
  std::deque<RdReq> expect;
  int beat = 0;
  int64_t outstanding_beats = 0;
  uint64_t returned_beats = 0;
};

struct WrClient {
  bool presenting = false;
  WrReq cur{};
  std::deque<DataBeat> data;
  bool data_presenting = false;
};

struct RBurst {
  int id;
  uint64_t addr;
  int len;
  int beat;
  uint64_t ready_at;
  uint64_t order;
};

struct ExpAw {
  uint64_t addr;
  int len;
  int req;
  bool last_of_req;
};

struct ExpW {
  uint64_t line;
  uint64_t strb;
  uint8_t data[kLineBytes];
  bool last;
};

struct AwActive {
  uint64_t addr;
  int len;
  int done;
  bool last_of_req;
};

struct BPending {
  uint64_t at;
  bool bad;
  bool last_of_req;
};

class Bench {
 public:
  explicit Bench(const Config& config) : cfg_(config), rng_(config.seed) {
    ctx_ = std::make_unique<VerilatedContext>();
    ctx_->randReset(2);
    ctx_->randSeed(static_cast<int>(config.seed));
    // A failed assertion counts as an error of this test instead of stopping the run.
    ctx_->errorLimit(1000000);
    top_ = std::make_unique<Vvdl_dma>(ctx_.get());
  }

  bool run();

 private:
  bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < p; }
  uint64_t range(uint64_t lo, uint64_t hi) {
    return std::uniform_int_distribution<uint64_t>(lo, hi)(rng_);
  }

  void fail(const char* fmt, const char* detail = "") {
    if (errors_ < 10) {
      std::printf("  cycle %llu: ", static_cast<unsigned long long>(cycle_));
      std::printf(fmt, detail);
      std::printf("\n");
    }
    errors_++;
  }

  bool line_poisoned(uint64_t line, uint64_t salt, int permille) const {
    if (permille == 0) return false;
    return static_cast<int>(mix(line ^ salt ^ cfg_.seed) % 1000) < permille;
  }
  bool in_slow_range(uint64_t line) const {
    return line * kLineBytes >= cfg_.slow_low && line * kLineBytes < cfg_.slow_high;
  }
  static bool in_bad_region(uint64_t addr) { return addr >= kBadBase && addr < kBadBase + kBadSize; }
  bool rd_poisoned(uint64_t line) const {
    return line_poisoned(line, 0x1111, cfg_.rd_err_permille) || in_bad_region(line * kLineBytes);
  }
  bool wr_poisoned(uint64_t burst_addr) const {
    return line_poisoned(burst_addr, 0x2222, cfg_.wr_err_permille) || in_bad_region(burst_addr);
  }
  void pick_error_qp(uint16_t& qpn, uint64_t& addr);
  uint16_t pick_qpn() {
    if (cfg_.qpn_pool > 0) return static_cast<uint16_t>(range(0, cfg_.qpn_pool - 1) * 97 % 1024);
    return static_cast<uint16_t>(range(0, 1023));
  }
  void qp_write_drive();
  void qp_write_sample();
  void note_failed(uint16_t qpn, const char* what);

  uint32_t pick_len(bool cqe);
  uint64_t pick_addr(uint32_t len, bool cqe);
  void reset_state();
  void apply_reset(int cycles);
  void drive();
  void sample();
  void after_edge();
  void check_reset_quiet();
  bool idle() const;

  // Read clients
  void rd_drive(int c);
  void rd_sample(int c, bool req_ready, bool rd_valid);
  // Write clients
  void wr_generate(int c);
  void wr_accept(int c);

  Config cfg_;
  std::mt19937_64 rng_;
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vvdl_dma> top_;
  uint64_t cycle_ = 0;
  uint64_t errors_ = 0;
  bool generating_ = true;
  int asserts_seen_ = 0;
  // Set by a reset, so every client presents a request in the first cycle after it.
  bool force_request_ = false;

  RdClient rd_[kNumRd];
  WrClient wr_[2];
  std::map<uint16_t, int> expect_err_;
  // Error reports taken, and failed transfers returned or counted complete, per QP. A client must
  // never see a failed transfer end before the context has its error report.
  std::map<uint16_t, int> reported_;
  std::map<uint16_t, int> failed_seen_;
  std::vector<std::pair<uint16_t, bool>> wr_owner_;
  uint64_t now_ = 0;
  uint64_t error_qp_reads_ = 0;
  uint64_t error_qp_writes_ = 0;
  // QP table write driven this cycle
  bool qp_wr_valid_ = false;
  bool qp_wr_reset_ = false;
  uint16_t qp_wr_qpn_ = 0;
  uint64_t qp_resets_ = 0;
  uint64_t stale_dropped_ = 0;

  // AXI slave
  std::map<int, std::deque<RBurst>> r_bursts_;
  uint64_t r_order_ = 0;
  bool r_presenting_ = false;
  int r_id_ = 0;
  bool ar_ready_ = false;
  bool aw_ready_ = false;
  bool w_ready_ = false;
  std::deque<ExpAw> exp_aw_;
  std::deque<ExpW> exp_w_;
  std::deque<AwActive> aw_active_;
  std::deque<ExpW> w_pending_;
  std::deque<BPending> b_queue_;
  bool b_presenting_ = false;
  std::unordered_map<uint64_t, std::vector<uint8_t>> memory_;

  // Write bookkeeping
  uint32_t wr_accepted_ = 0;
  uint32_t wr_acked_ = 0;
  uint32_t done_seen_ = 0;

  // Coverage of the run
  uint64_t rd_requests_ = 0;
  uint64_t wr_requests_ = 0;
  uint64_t crossings_ = 0;
  uint64_t err_reports_ = 0;
  uint64_t r_stalls_ = 0;
  uint64_t max_outstanding_[kNumRd] = {};
  uint64_t max_turnaround_[kNumRd] = {};
  uint64_t max_fast_turnaround_[kNumRd] = {};
  uint64_t max_pending_[kNumRd] = {};
  uint64_t passed_[kNumRd] = {};
  int slow_issued_[kNumRd] = {};

  // Throughput
  uint64_t rd_beats_ = 0;
  uint64_t w_beats_ = 0;
  uint64_t window_start_ = 0;
  uint64_t window_rd_beats_ = 0;
  uint64_t window_w_beats_ = 0;
};

uint32_t Bench::pick_len(bool cqe) {
  if (cfg_.length_mode == 1) return kPageBytes;
  if (cqe) return chance(0.8) ? 32 : static_cast<uint32_t>(range(1, 128));
  if (cfg_.length_mode == 2) return static_cast<uint32_t>(range(1, 200));
  switch (range(0, 9)) {
    case 0:
      return 1;
    case 1:
      return static_cast<uint32_t>(range(63, 65));
    case 2:
      return static_cast<uint32_t>(range(127, 129));
    case 3:
      return static_cast<uint32_t>(range(4032, 4096));
    case 4:
      return kPageBytes;
    case 5:
    case 6:
      return static_cast<uint32_t>(range(1, 256));
    default:
      return static_cast<uint32_t>(range(1, kPageBytes));
  }
}

uint64_t Bench::pick_addr(uint32_t len, bool cqe) {
  if (cfg_.length_mode == 1) return range(0, (1ull << 30) - 1) & ~0xfffull;
  uint64_t high = range(0, (1ull << 40) - 1) << 12;
  // Now and then a page number whose increment carries far
  if (chance(0.05)) high = 0x0000ffffffffff000ull & ~0xfffull;
  uint64_t low;
  if (cqe && chance(0.8)) {
    low = range(0, 127) * 32;
  } else {
    switch (range(0, 4)) {
      case 0:
        low = range(0, 63) * kLineBytes;
        break;
      case 1:
        // Ends just past a 4 KB boundary
        low = kPageBytes - (len > 1 ? range(1, len - 1) : 1) % kPageBytes;
        break;
      default:
        low = range(0, kPageBytes - 1);
        break;
    }
  }
  return high + (low & 0xfff);
}

void Bench::reset_state() {
  for (auto& c : rd_) c = RdClient();
  for (auto& c : wr_) c = WrClient();
  expect_err_.clear();
  reported_.clear();
  failed_seen_.clear();
  wr_owner_.clear();
  r_bursts_.clear();
  r_presenting_ = false;
  exp_aw_.clear();
  exp_w_.clear();
  aw_active_.clear();
  w_pending_.clear();
  b_queue_.clear();
  b_presenting_ = false;
  wr_accepted_ = 0;
  wr_acked_ = 0;
  done_seen_ = 0;
}

// Every output must be zero and no transfer accepted while the unit is in reset.
void Bench::check_reset_quiet() {
  Vvdl_dma& t = *top_;
  bool quiet = !t.m_axi_rready && !t.m_axi_arvalid && !t.m_axi_awvalid && !t.m_axi_wvalid &&
               !t.m_axi_bready && !t.dma_ctx_err_valid && !t.dma_sq_wqe_ready &&
               !t.dma_sq_pl_ready && !t.dma_rxo_rwqe_ready && !t.dma_mpt_pgl_ready &&
               !t.dma_sq_wqe_rd_valid && !t.dma_txb_pl_rd_valid && !t.dma_rxo_rwqe_rd_valid &&
               !t.dma_mpt_pgl_rd_valid && !t.dma_rxo_pw_ready && !t.dma_host_cw_ready &&
               !t.dma_rxo_pw_data_ready && !t.dma_host_cw_data_ready && t.m_axi_araddr == 0 &&
               t.m_axi_awaddr == 0 && t.m_axi_arlen == 0 && t.m_axi_awlen == 0 &&
               t.m_axi_arsize == 0 && t.m_axi_awsize == 0 && t.m_axi_arburst == 0 &&
               t.m_axi_awburst == 0 && t.m_axi_wstrb == 0 && !t.m_axi_wlast &&
               t.dma_wr_done_seq == 0 && t.dma_rxo_pw_seq == 0 && t.dma_host_cw_seq == 0 &&
               t.dma_ctx_err_qpn == 0 && t.dma_ctx_err_cause == 0;
  for (int i = 0; i < 16; i++) {
    quiet = quiet && t.m_axi_wdata[i] == 0 && t.dma_sq_wqe_rd_data[i] == 0 &&
            t.dma_txb_pl_rd_data[i] == 0 && t.dma_rxo_rwqe_rd_data[i] == 0 &&
            t.dma_mpt_pgl_rd_data[i] == 0;
  }
  if (!quiet) fail("output not quiet in reset");
}

void Bench::apply_reset(int cycles) {
  top_->rst_n = 0;
  for (int i = 0; i < cycles; i++) {
    top_->clk = 0;
    top_->eval();
    check_reset_quiet();
    top_->clk = 1;
    top_->eval();
    check_reset_quiet();
    cycle_++;
  }
  top_->clk = 0;
  top_->eval();
  reset_state();
  top_->rst_n = 1;
  force_request_ = true;
}

// Port access for the four read clients
#define RD_PORT(c, req, ready, rsp, rsp_ready)       \
  case c:                                            \
    if (write) {                                     \
      t.req##_valid = v;                             \
      t.req##_addr = r.addr;                         \
      t.req##_len = r.len;                           \
      t.req##_qpn = r.qpn;                           \
      t.req##_tag = r.tag;                           \
      t.rsp_ready = out_ready;                       \
    } else {                                         \
      req_ready = t.ready;                           \
      rd_valid = t.rsp##_valid;                      \
      data = t.rsp##_data.data();                    \
      first = t.rsp##_first;                         \
      last = t.rsp##_last;                           \
      err = t.rsp##_err;                             \
      tag = t.rsp##_tag;                             \
      rd_ready = t.rsp_ready;                        \
    }                                                \
    break;

struct RdView {
  bool req_ready;
  bool rd_valid;
  const uint32_t* data;
  bool first;
  bool last;
  bool err;
  uint8_t tag;
  bool rd_ready;
};

void rd_access(Vvdl_dma& t, int c, bool write, bool v, const RdReq& r, bool out_ready,
               RdView* view) {
  bool req_ready = false, rd_valid = false, first = false, last = false, err = false;
  bool rd_ready = false;
  const uint32_t* data = nullptr;
  uint8_t tag = 0;
  switch (c) {
    RD_PORT(0, sq_dma_wqe, dma_sq_wqe_ready, dma_sq_wqe_rd, sq_dma_wqe_rd_ready)
    RD_PORT(1, sq_dma_pl, dma_sq_pl_ready, dma_txb_pl_rd, txb_dma_pl_rd_ready)
    RD_PORT(2, rxo_dma_rwqe, dma_rxo_rwqe_ready, dma_rxo_rwqe_rd, rxo_dma_rwqe_rd_ready)
    RD_PORT(3, mpt_dma_pgl, dma_mpt_pgl_ready, dma_mpt_pgl_rd, mpt_dma_pgl_rd_ready)
    default:
      break;
  }
  if (write && c == 3) t.mpt_dma_pgl_stale = v && r.stale;
  if (view) *view = RdView{req_ready, rd_valid, data, first, last, err, tag, rd_ready};
}

void Bench::pick_error_qp(uint16_t& qpn, uint64_t& addr) {
  if (cfg_.error_qpn < 0) return;
  uint64_t half = static_cast<uint64_t>(cfg_.cycles) / 2;
  bool own = now_ < half && chance(0.3);
  if (!own) {
    if (qpn == cfg_.error_qpn) qpn ^= 1;
    return;
  }
  qpn = static_cast<uint16_t>(cfg_.error_qpn);
  if (now_ >= half / 2) addr = kBadBase + (addr & 0xFFFFFFull);
}

void Bench::note_failed(uint16_t qpn, const char* what) {
  if (++failed_seen_[qpn] > reported_[qpn]) fail("%s of a failed transfer before its error report", what);
}

void Bench::rd_drive(int c) {
  RdClient& cl = rd_[c];
  if (!cl.presenting && generating_ && cfg_.rd_rate[c] > 0 &&
      (force_request_ || chance(cfg_.rd_rate[c]))) {
    RdReq r{};
    r.len = pick_len(false);
    r.addr = pick_addr(r.len, false);
    if (c == 3 && cfg_.pgl_lines) {
      r.len = kLineBytes;
      r.addr &= ~static_cast<uint64_t>(kLineBytes - 1);
    } else if (kByTag[c]) {
      // One line, as the receive WQE and page-list reads are
      uint32_t offset = static_cast<uint32_t>(range(0, kLineBytes - 1));
      r.len = static_cast<uint32_t>(range(1, kLineBytes - offset));
      r.addr = (r.addr & ~static_cast<uint64_t>(kLineBytes - 1)) + offset;
      if (slow_issued_[c] < cfg_.slow_count) {
        slow_issued_[c]++;
        r.addr = cfg_.slow_low + (r.addr % (cfg_.slow_high - cfg_.slow_low));
        r.addr = (r.addr & ~static_cast<uint64_t>(kLineBytes - 1)) + offset;
      }
    }
    r.qpn = pick_qpn();
    pick_error_qp(r.qpn, r.addr);
    r.tag = static_cast<uint8_t>(range(0, 255));
    // A by-tag client names each read in flight by its own tag.
    while (kByTag[c] && std::any_of(cl.expect.begin(), cl.expect.end(),
                                    [&](const RdReq& e) { return e.tag == r.tag; }))
      r.tag = static_cast<uint8_t>(r.tag + 1);
    uint64_t first = r.addr / kLineBytes;
    uint64_t last = (r.addr + r.len - 1) / kLineBytes;
    r.beats = static_cast<int>(last - first + 1);
    r.err = false;
    for (uint64_t line = first; line <= last; line++)
      r.err = r.err || rd_poisoned(line);
    // Runs without QP resets leave the random sequence of the other cases as it was.
    r.stale = c == 3 && cfg_.qp_reset_rate > 0 && chance(0.1);
    cl.cur = r;
    cl.presenting = true;
  }
  rd_access(*top_, c, true, cl.presenting, cl.cur, chance(cfg_.rd_ready), nullptr);
}

void Bench::rd_sample(int c, bool req_ready, bool rd_valid) {
  RdClient& cl = rd_[c];
  RdView view{};
  rd_access(*top_, c, false, false, cl.cur, false, &view);
  (void)req_ready;
  (void)rd_valid;
  if (cl.presenting && view.req_ready) {
    cl.cur.accepted_at = cycle_;
    cl.expect.push_back(cl.cur);
    max_pending_[c] = std::max<uint64_t>(max_pending_[c], cl.expect.size());
    // A failed read marked stale comes back failed and without a report.
    if (cl.cur.err && cl.cur.stale) reported_[cl.cur.qpn]++;
    if (cl.cur.err && !cl.cur.stale) expect_err_[cl.cur.qpn]++;
    if (cl.cur.err && cl.cur.qpn == cfg_.error_qpn) error_qp_reads_++;
    rd_requests_++;
    if (cl.cur.addr / kPageBytes != (cl.cur.addr + cl.cur.len - 1) / kPageBytes) crossings_++;
    cl.presenting = false;
  }
  if (view.rd_valid && view.rd_ready) {
    if (cl.expect.empty()) {
      fail("%s: data with no request outstanding", kRdName[c]);
      return;
    }
    size_t index = 0;
    if (kByTag[c] && cl.beat == 0) {
      while (index < cl.expect.size() && cl.expect[index].tag != view.tag) index++;
      if (index == cl.expect.size()) {
        fail("%s: returned tag names no read in flight", kRdName[c]);
        return;
      }
      // The matched read moves to the front, where the beat checks below look.
      if (index != 0) {
        passed_[c]++;
        RdReq moved = cl.expect[index];
        cl.expect.erase(cl.expect.begin() + static_cast<long>(index));
        cl.expect.push_front(moved);
      }
    }
    const RdReq& r = cl.expect.front();
    uint64_t line_addr = (r.addr / kLineBytes + cl.beat) * kLineBytes;
    bool data_ok = true;
    for (int b = 0; b < kLineBytes; b++) {
      uint8_t got = static_cast<uint8_t>(view.data[b / 4] >> ((b % 4) * 8));
      if (got != pattern_byte(line_addr + b)) data_ok = false;
    }
    if (!data_ok) fail("%s: read data mismatch", kRdName[c]);
    if (view.first != (cl.beat == 0)) fail("%s: first flag wrong", kRdName[c]);
    if (view.last != (cl.beat == r.beats - 1)) fail("%s: last flag wrong", kRdName[c]);
    if (view.err != r.err) fail("%s: err flag wrong", kRdName[c]);
    if (view.tag != r.tag) fail("%s: tag wrong", kRdName[c]);
    if (cl.beat == 0 && r.err) note_failed(r.qpn, "read data");
    cl.outstanding_beats--;
    cl.returned_beats++;
    rd_beats_++;
    if (++cl.beat == r.beats) {
      max_turnaround_[c] = std::max(max_turnaround_[c], cycle_ - r.accepted_at);
      if (kByTag[c] && !in_slow_range(r.addr / kLineBytes))
        max_fast_turnaround_[c] = std::max(max_fast_turnaround_[c], cycle_ - r.accepted_at);
      cl.beat = 0;
      cl.expect.pop_front();
    }
  }
}

void Bench::wr_generate(int c) {
  WrClient& cl = wr_[c];
  if (cl.presenting || !generating_ || cfg_.wr_rate[c] == 0) return;
  if (!force_request_ && !chance(cfg_.wr_rate[c])) return;
  bool cqe = c == 1;
  WrReq r{};
  r.len = pick_len(cqe);
  r.addr = pick_addr(r.len, cqe);
  r.qpn = pick_qpn();
  pick_error_qp(r.qpn, r.addr);
  r.data.resize(r.len);
  for (auto& b : r.data) b = static_cast<uint8_t>(range(0, 255));
  int in_beats = static_cast<int>((r.len + kLineBytes - 1) / kLineBytes);
  for (int k = 0; k < in_beats; k++) {
    DataBeat beat{};
    for (int b = 0; b < kLineBytes; b++) {
      uint32_t index = k * kLineBytes + b;
      // Bytes past the end are don't care, so they are filled with noise.
      beat.bytes[b] = index < r.len ? r.data[index] : static_cast<uint8_t>(range(0, 255));
    }
    beat.last = k == in_beats - 1;
    cl.data.push_back(beat);
  }
  cl.cur = r;
  cl.presenting = true;
}

// Reference split of an accepted write into bursts and strobed beats
void Bench::wr_accept(int c) {
  WrClient& cl = wr_[c];
  const WrReq& r = cl.cur;
  int req = static_cast<int>(wr_accepted_);
  uint64_t first = r.addr / kLineBytes;
  uint64_t last = (r.addr + r.len - 1) / kLineBytes;
  bool bad = false;
  uint64_t burst_start = first;
  for (uint64_t line = first; line <= last; line++) {
    ExpW w{};
    w.line = line;
    for (int b = 0; b < kLineBytes; b++) {
      uint64_t a = line * kLineBytes + b;
      if (a >= r.addr && a < r.addr + r.len) {
        w.strb |= 1ull << b;
        w.data[b] = r.data[a - r.addr];
      }
    }
    bool burst_end = line == last || ((line + 1) % (kPageBytes / kLineBytes)) == 0;
    w.last = burst_end;
    exp_w_.push_back(w);
    if (burst_end) {
      ExpAw aw{burst_start * kLineBytes, static_cast<int>(line - burst_start + 1), req,
               line == last};
      bad = bad || wr_poisoned(aw.addr);
      exp_aw_.push_back(aw);
      burst_start = line + 1;
    }
  }
  if (bad) expect_err_[r.qpn]++;
  if (bad && r.qpn == cfg_.error_qpn) error_qp_writes_++;
  wr_owner_.push_back({r.qpn, bad});
  if (first / (kPageBytes / kLineBytes) != last / (kPageBytes / kLineBytes)) crossings_++;
  wr_requests_++;
  wr_accepted_++;
  cl.presenting = false;
}

// QP table writes. A move to RESET ends every transfer of the QP taken so far, that of this
// cycle included, so their errors are never reported. Other table writes, the move on to INIT
// included, change nothing here.
void Bench::qp_write_drive() {
  Vvdl_dma& t = *top_;
  qp_wr_valid_ = false;
  qp_wr_reset_ = false;
  t.host_qp_wr_valid = 0;
  // Runs without table writes leave the random sequence of the other cases as it was.
  if (cfg_.qp_reset_rate == 0 && cfg_.qp_other_rate == 0) return;
  if (generating_ && chance(cfg_.qp_reset_rate)) {
    qp_wr_valid_ = true;
    qp_wr_reset_ = true;
  } else if (generating_ && chance(cfg_.qp_other_rate)) {
    qp_wr_valid_ = true;
  }
  qp_wr_qpn_ = pick_qpn();
  for (int i = 0; i < 32; i++) t.host_qp_wr_arg[i] = static_cast<uint32_t>(range(0, 0xffffffffu));
  t.host_qp_wr_valid = qp_wr_valid_;
  t.host_qp_wr_qpn = qp_wr_qpn_;
  // Mask bit 0 is the STATE group and ARG2 bits 2:0 the new state, 0 for RESET.
  uint32_t mask = static_cast<uint32_t>(range(0, 255));
  if (qp_wr_reset_) {
    mask |= 1;
    t.host_qp_wr_arg[2] &= ~7u;
  } else if (chance(0.5)) {
    mask &= ~1u;
  } else {
    mask |= 1;
    t.host_qp_wr_arg[2] = (t.host_qp_wr_arg[2] & ~7u) | static_cast<uint32_t>(range(1, 4));
  }
  t.host_qp_wr_mask = mask;
}

void Bench::qp_write_sample() {
  if (!qp_wr_reset_) return;
  qp_resets_++;
  int& pending = expect_err_[qp_wr_qpn_];
  stale_dropped_ += static_cast<uint64_t>(pending);
  // The stale transfers still end at their clients, failed and without a report.
  reported_[qp_wr_qpn_] += pending;
  pending = 0;
}

void Bench::drive() {
  Vvdl_dma& t = *top_;
  for (int c = 0; c < kNumRd; c++) rd_drive(c);
  qp_write_drive();

  // Write clients
  for (int c = 0; c < 2; c++) {
    wr_generate(c);
    WrClient& cl = wr_[c];
    if (!cl.data_presenting && !cl.data.empty() && chance(cfg_.data_valid))
      cl.data_presenting = true;
  }
  auto set_wide = [](VlWide<16>& w, const uint8_t* bytes) {
    for (int i = 0; i < 16; i++)
      w[i] = bytes[4 * i] | (bytes[4 * i + 1] << 8) | (bytes[4 * i + 2] << 16) |
             (static_cast<uint32_t>(bytes[4 * i + 3]) << 24);
  };
  uint8_t zero[kLineBytes] = {};
  t.rxo_dma_pw_valid = wr_[0].presenting;
  t.rxo_dma_pw_addr = wr_[0].cur.addr;
  t.rxo_dma_pw_len = wr_[0].cur.len;
  t.rxo_dma_pw_qpn = wr_[0].cur.qpn;
  t.rxo_dma_pw_data_valid = wr_[0].data_presenting;
  set_wide(t.rxo_dma_pw_data, wr_[0].data_presenting ? wr_[0].data.front().bytes : zero);
  t.rxo_dma_pw_data_last = wr_[0].data_presenting && wr_[0].data.front().last;
  t.host_dma_cw_valid = wr_[1].presenting;
  t.host_dma_cw_addr = wr_[1].cur.addr;
  t.host_dma_cw_len = wr_[1].cur.len;
  t.host_dma_cw_qpn = wr_[1].cur.qpn;
  t.host_dma_cw_data_valid = wr_[1].data_presenting;
  set_wide(t.host_dma_cw_data, wr_[1].data_presenting ? wr_[1].data.front().bytes : zero);
  t.host_dma_cw_data_last = wr_[1].data_presenting && wr_[1].data.front().last;

  // AXI read slave
  ar_ready_ = chance(cfg_.ar_ready);
  t.m_axi_arready = ar_ready_;
  if (!r_presenting_) {
    int best = -1;
    uint64_t best_order = ~0ull;
    std::vector<int> ready_ids;
    for (auto& entry : r_bursts_) {
      if (entry.second.empty()) continue;
      const RBurst& b = entry.second.front();
      if (b.ready_at > cycle_) continue;
      ready_ids.push_back(entry.first);
      if (b.order < best_order) {
        best_order = b.order;
        best = entry.first;
      }
    }
    if (!ready_ids.empty() && chance(cfg_.r_valid)) {
      r_id_ = cfg_.out_of_order ? ready_ids[range(0, ready_ids.size() - 1)] : best;
      r_presenting_ = true;
    }
  }
  t.m_axi_rvalid = r_presenting_;
  if (r_presenting_) {
    const RBurst& b = r_bursts_[r_id_].front();
    uint64_t addr = b.addr + static_cast<uint64_t>(b.beat) * kLineBytes;
    uint8_t bytes[kLineBytes];
    for (int i = 0; i < kLineBytes; i++) bytes[i] = pattern_byte(addr + i);
    set_wide(t.m_axi_rdata, bytes);
    t.m_axi_rid = r_id_;
    t.m_axi_rlast = b.beat == b.len - 1;
    t.m_axi_rresp = rd_poisoned(addr / kLineBytes) ? 2 : 0;
  } else {
    set_wide(t.m_axi_rdata, zero);
    t.m_axi_rid = 0;
    t.m_axi_rlast = 0;
    t.m_axi_rresp = 0;
  }

  // AXI write slave
  aw_ready_ = chance(cfg_.aw_ready);
  w_ready_ = chance(cfg_.w_ready);
  t.m_axi_awready = aw_ready_;
  t.m_axi_wready = w_ready_;
  if (!b_presenting_ && !b_queue_.empty() && b_queue_.front().at <= cycle_ &&
      chance(cfg_.b_valid))
    b_presenting_ = true;
  t.m_axi_bvalid = b_presenting_;
  t.m_axi_bid = 0;
  t.m_axi_bresp = b_presenting_ && b_queue_.front().bad ? 2 : 0;

  t.ctx_dma_err_ready = chance(cfg_.err_ready);
  force_request_ = false;
}

void Bench::sample() {
  Vvdl_dma& t = *top_;
  for (int c = 0; c < kNumRd; c++) rd_sample(c, false, false);

  // Write requests and data
  if (wr_[0].presenting && t.dma_rxo_pw_ready) {
    if (t.dma_rxo_pw_seq != (wr_accepted_ & 0xffff)) fail("placement sequence number wrong");
    wr_accept(0);
  }
  if (wr_[1].presenting && t.dma_host_cw_ready) {
    if (t.dma_host_cw_seq != (wr_accepted_ & 0xffff)) fail("CQE sequence number wrong");
    wr_accept(1);
  }
  if (t.dma_rxo_pw_ready && t.dma_host_cw_ready) fail("two write requests in one cycle");
  if (wr_[0].data_presenting && t.dma_rxo_pw_data_ready) {
    wr_[0].data.pop_front();
    wr_[0].data_presenting = false;
  }
  if (wr_[1].data_presenting && t.dma_host_cw_data_ready) {
    wr_[1].data.pop_front();
    wr_[1].data_presenting = false;
  }

  // AR
  if (t.m_axi_arvalid && ar_ready_) {
    uint64_t addr = t.m_axi_araddr;
    int len = t.m_axi_arlen + 1;
    int id = t.m_axi_arid;
    if (t.m_axi_arsize != 6 || t.m_axi_arburst != 1) fail("AR size or burst type wrong");
    if (addr % kLineBytes) fail("AR address not aligned to 64 bytes");
    if (len > kMaxBurst) fail("AR burst longer than 64 beats");
    if (addr % kPageBytes + static_cast<uint64_t>(len) * kLineBytes > kPageBytes)
      fail("AR burst crosses 4 KB");
    int client = -1;
    for (int c = 0; c < kNumRd; c++)
      if (id >= kIdBase[c] && id < kIdBase[c] + kIdCount[c]) client = c;
    if (client >= 0) {
      rd_[client].outstanding_beats += len;
      max_outstanding_[client] = std::max<uint64_t>(max_outstanding_[client],
                                                     rd_[client].outstanding_beats);
      if (rd_[client].outstanding_beats > kBeatQuota[client])
        fail("%s: read beats outstanding above quota", kRdName[client]);
    }
    uint64_t latency = range(cfg_.latency_min, cfg_.latency_max);
    if (in_slow_range(addr / kLineBytes)) latency += cfg_.slow_extra;
    r_bursts_[id].push_back(RBurst{id, addr, len, 0, cycle_ + 1 + latency, r_order_++});
  }

  // R
  if (r_presenting_ && !t.m_axi_rready) r_stalls_++;
  if (r_presenting_ && t.m_axi_rready) {
    RBurst& b = r_bursts_[r_id_].front();
    if (++b.beat == b.len) r_bursts_[r_id_].pop_front();
    r_presenting_ = false;
  }

  // AW
  if (t.m_axi_awvalid && aw_ready_) {
    if (exp_aw_.empty()) {
      fail("unexpected AW");
    } else {
      const ExpAw& e = exp_aw_.front();
      if (t.m_axi_awaddr != e.addr || t.m_axi_awlen + 1 != e.len || t.m_axi_awid != 0 ||
          t.m_axi_awsize != 6 || t.m_axi_awburst != 1)
        fail("AW does not match the reference split");
      aw_active_.push_back(AwActive{e.addr, e.len, 0, e.last_of_req});
      exp_aw_.pop_front();
    }
  }

  // W
  if (t.m_axi_wvalid && w_ready_) {
    w_beats_++;
    if (exp_w_.empty()) {
      fail("unexpected W beat");
    } else {
      const ExpW& e = exp_w_.front();
      ExpW got{};
      got.line = e.line;
      got.strb = t.m_axi_wstrb;
      got.last = t.m_axi_wlast;
      for (int b = 0; b < kLineBytes; b++)
        got.data[b] = static_cast<uint8_t>(t.m_axi_wdata[b / 4] >> ((b % 4) * 8));
      if (got.strb != e.strb) fail("W strobes differ from the bytes of the write");
      if (got.last != e.last) fail("W last wrong");
      for (int b = 0; b < kLineBytes; b++)
        if ((e.strb >> b & 1) && got.data[b] != e.data[b]) {
          fail("W data mismatch");
          break;
        }
      w_pending_.push_back(got);
      exp_w_.pop_front();
    }
  }

  // B
  if (b_presenting_ && t.m_axi_bready) {
    if (b_queue_.front().last_of_req) wr_acked_++;
    b_queue_.pop_front();
    b_presenting_ = false;
  }

  // Error requests
  if (t.dma_ctx_err_valid && t.ctx_dma_err_ready) {
    uint16_t qpn = t.dma_ctx_err_qpn;
    err_reports_++;
    reported_[qpn]++;
    if (t.dma_ctx_err_cause != kAxiErrorCause) fail("error cause is not the AXI error");
    auto it = expect_err_.find(qpn);
    if (it == expect_err_.end() || it->second == 0) {
      fail("unexpected error report");
    } else {
      it->second--;
    }
  }

  qp_write_sample();
}

void Bench::after_edge() {
  // A W beat lands in memory once its burst address is known.
  while (!aw_active_.empty() && !w_pending_.empty()) {
    AwActive& aw = aw_active_.front();
    const ExpW& w = w_pending_.front();
    if (w.line * kLineBytes != aw.addr + static_cast<uint64_t>(aw.done) * kLineBytes)
      fail("W beat outside its burst");
    auto& line = memory_[w.line];
    line.resize(kLineBytes);
    for (int b = 0; b < kLineBytes; b++)
      if (w.strb >> b & 1) line[b] = w.data[b];
    bool last = w.last;
    w_pending_.pop_front();
    if (++aw.done == aw.len) {
      if (!last) fail("burst ended without W last");
      uint64_t latency = range(cfg_.latency_min, cfg_.latency_max);
      b_queue_.push_back(BPending{cycle_ + 1 + latency,
                                  wr_poisoned(aw.addr),
                                  aw.last_of_req});
      aw_active_.pop_front();
    } else if (last) {
      fail("W last inside a burst");
    }
  }

  // The completion count never passes a write whose responses are not all back.
  uint32_t done = top_->dma_wr_done_seq;
  uint32_t advanced = (done - (done_seen_ & 0xffff)) & 0xffff;
  for (uint32_t n = done_seen_; n < done_seen_ + advanced && n < wr_owner_.size(); n++)
    if (wr_owner_[n].second) note_failed(wr_owner_[n].first, "write completion");
  done_seen_ += advanced;
  if (done_seen_ > wr_acked_) fail("write counted complete before its response");
}

bool Bench::idle() const {
  for (const auto& c : rd_)
    if (c.presenting || !c.expect.empty()) return false;
  for (const auto& c : wr_)
    if (c.presenting || !c.data.empty()) return false;
  for (const auto& e : expect_err_)
    if (e.second) return false;
  return wr_acked_ == wr_accepted_ && done_seen_ == wr_accepted_;
}

bool Bench::run() {
  top_->clk = 0;
  top_->rst_n = 1;
  top_->eval();
  apply_reset(4);

  std::vector<uint64_t> reset_at;
  for (int i = 0; i < cfg_.resets; i++) reset_at.push_back(range(cfg_.cycles / 8, cfg_.cycles));
  window_start_ = cfg_.cycles / 4;

  uint64_t limit = cfg_.cycles + 200000;
  uint64_t start = cycle_;
  while (cycle_ - start < limit) {
    uint64_t now = cycle_ - start;
    now_ = now;
    if (now == static_cast<uint64_t>(cfg_.cycles)) generating_ = false;
    for (uint64_t at : reset_at)
      if (now == at) apply_reset(static_cast<int>(range(1, 5)));
    if (now == window_start_) {
      window_rd_beats_ = rd_beats_;
      window_w_beats_ = w_beats_;
    }
    if (now == static_cast<uint64_t>(cfg_.cycles)) {
      uint64_t span = cfg_.cycles - window_start_;
      double rd_rate = static_cast<double>(rd_beats_ - window_rd_beats_) / span;
      double wr_rate = static_cast<double>(w_beats_ - window_w_beats_) / span;
      std::printf("  read %.3f beats/cycle, write %.3f beats/cycle\n", rd_rate, wr_rate);
      if (rd_rate < cfg_.min_rd_rate) fail("read throughput below target");
      if (wr_rate < cfg_.min_wr_rate) fail("write throughput below target");
    }

    drive();
    top_->clk = 0;
    top_->eval();
    sample();
    top_->clk = 1;
    top_->eval();
    ctx_->timeInc(1);
    cycle_++;
    after_edge();

    if (ctx_->errorCount() > asserts_seen_) {
      asserts_seen_ = ctx_->errorCount();
      fail("assertion failed");
    }
    if (!generating_ && idle()) break;
    if (errors_ > 20) break;
  }
  if (!idle()) fail("traffic did not drain");
  for (int c = 0; c < kNumRd; c++)
    if (rd_[c].outstanding_beats != 0) fail("%s: beats left over after drain", kRdName[c]);
  std::printf("  %llu reads, %llu writes, %llu across 4 KB, %llu errors reported, "
              "%llu R stalls, peak beats held %llu/%llu/%llu/%llu\n",
              static_cast<unsigned long long>(rd_requests_),
              static_cast<unsigned long long>(wr_requests_),
              static_cast<unsigned long long>(crossings_),
              static_cast<unsigned long long>(err_reports_),
              static_cast<unsigned long long>(r_stalls_),
              static_cast<unsigned long long>(max_outstanding_[0]),
              static_cast<unsigned long long>(max_outstanding_[1]),
              static_cast<unsigned long long>(max_outstanding_[2]),
              static_cast<unsigned long long>(max_outstanding_[3]));
  std::printf("  longest turnaround %llu/%llu/%llu/%llu cycles\n",
              static_cast<unsigned long long>(max_turnaround_[0]),
              static_cast<unsigned long long>(max_turnaround_[1]),
              static_cast<unsigned long long>(max_turnaround_[2]),
              static_cast<unsigned long long>(max_turnaround_[3]));
  if (cfg_.error_qpn >= 0) {
    std::printf("  QP %d: %llu failed reads, %llu failed writes\n", cfg_.error_qpn,
                static_cast<unsigned long long>(error_qp_reads_),
                static_cast<unsigned long long>(error_qp_writes_));
    if (error_qp_reads_ < 50 || error_qp_writes_ < 50) fail("too few failed transfers of the QP in error");
  }
  if (cfg_.qp_reset_rate > 0) {
    std::printf("  %llu QP resets, %llu failed transfers of old connections dropped\n",
                static_cast<unsigned long long>(qp_resets_),
                static_cast<unsigned long long>(stale_dropped_));
    if (stale_dropped_ < cfg_.min_stale) fail("too few failed transfers met a QP reset");
  }
  if (cfg_.max_pgl_cycles && max_turnaround_[3] > cfg_.max_pgl_cycles)
    fail("page-list read waited behind other traffic");
  std::printf("  peak requests pending %llu/%llu/%llu/%llu, by-tag returns passing an older "
              "read %llu/%llu\n",
              static_cast<unsigned long long>(max_pending_[0]),
              static_cast<unsigned long long>(max_pending_[1]),
              static_cast<unsigned long long>(max_pending_[2]),
              static_cast<unsigned long long>(max_pending_[3]),
              static_cast<unsigned long long>(passed_[2]),
              static_cast<unsigned long long>(passed_[3]));
  for (int c = 0; c < kNumRd; c++) {
    if (max_pending_[c] < static_cast<uint64_t>(cfg_.min_pending[c]))
      fail("%s: fewer requests pending than the ARIDs freed at the last beat allow", kRdName[c]);
    if (kByTag[c] && cfg_.max_tag_cycles && max_fast_turnaround_[c] > cfg_.max_tag_cycles)
      fail("%s: read waited behind a slow read of its client", kRdName[c]);
  }
  if (passed_[2] + passed_[3] < cfg_.min_passed) fail("by-tag reads returned in request order");
  top_->final();
  return errors_ == 0;
}

#include "tb_dma_order.h"

std::vector<Config> make_tests() {
  std::vector<Config> tests;
  Config c;

  c = Config();
  c.name = "smoke";
  c.seed = 11;
  c.cycles = 3000;
  c.rd_rate[0] = c.rd_rate[1] = c.rd_rate[2] = c.rd_rate[3] = 0.05;
  c.wr_rate[0] = c.wr_rate[1] = 0.05;
  c.out_of_order = false;
  tests.push_back(c);

  c = Config();
  c.name = "random";
  c.seed = 21;
  c.cycles = 40000;
  c.latency_max = 200;
  c.ar_ready = c.aw_ready = c.w_ready = 0.7;
  c.r_valid = c.b_valid = 0.8;
  c.rd_ready = 0.8;
  c.err_ready = 0.7;
  c.data_valid = 0.8;
  c.rd_err_permille = 3;
  c.wr_err_permille = 10;
  tests.push_back(c);

  c = Config();
  c.name = "backpressure";
  c.seed = 31;
  c.cycles = 40000;
  c.latency_min = 20;
  c.latency_max = 600;
  c.ar_ready = c.aw_ready = c.w_ready = 0.3;
  c.r_valid = c.b_valid = 0.4;
  c.rd_ready = 0.3;
  c.err_ready = 0.2;
  c.data_valid = 0.4;
  c.length_mode = 2;
  c.rd_err_permille = 20;
  c.wr_err_permille = 50;
  tests.push_back(c);

  c = Config();
  c.name = "errors";
  c.seed = 41;
  c.cycles = 20000;
  c.latency_max = 30;
  c.err_ready = 0.02;
  c.rd_err_permille = 300;
  c.wr_err_permille = 300;
  c.length_mode = 2;
  tests.push_back(c);

  // A QP goes to error with reads of every client and writes outstanding, its later transfers
  // fail, and the context takes error reports slowly
  c = Config();
  c.name = "qp_error";
  c.seed = 47;
  c.cycles = 24000;
  c.latency_max = 200;
  c.err_ready = 0.05;
  c.rd_rate[0] = c.rd_rate[1] = c.rd_rate[2] = c.rd_rate[3] = 0.1;
  c.wr_rate[0] = c.wr_rate[1] = 0.1;
  c.rd_ready = 0.8;
  c.error_qpn = 613;
  tests.push_back(c);

  c = Config();
  c.name = "reset";
  c.seed = 51;
  c.cycles = 40000;
  c.latency_max = 300;
  c.ar_ready = c.aw_ready = c.w_ready = 0.7;
  c.rd_ready = 0.7;
  c.rd_err_permille = 5;
  c.wr_err_permille = 10;
  c.resets = 4;
  tests.push_back(c);

  c = Config();
  c.name = "read_throughput";
  c.seed = 61;
  c.cycles = 20000;
  c.rd_rate[0] = c.rd_rate[2] = c.rd_rate[3] = 0.0;
  c.rd_rate[1] = 1.0;
  c.wr_rate[0] = c.wr_rate[1] = 0.0;
  c.length_mode = 1;
  c.out_of_order = false;
  c.min_rd_rate = 0.95;
  tests.push_back(c);

  // Host latency at the bound of the target runs
  c = Config();
  c.name = "read_latency_1000";
  c.seed = 65;
  c.cycles = 30000;
  c.latency_min = c.latency_max = 1000;
  c.rd_rate[0] = c.rd_rate[2] = c.rd_rate[3] = 0.0;
  c.rd_rate[1] = 1.0;
  c.wr_rate[0] = c.wr_rate[1] = 0.0;
  c.length_mode = 1;
  c.out_of_order = false;
  c.min_rd_rate = 0.6;
  tests.push_back(c);

  // Payload saturates its quota while page-list reads trickle in.
  c = Config();
  c.name = "pgl_isolation";
  c.seed = 67;
  c.cycles = 30000;
  c.latency_min = 200;
  c.latency_max = 400;
  c.rd_rate[0] = c.rd_rate[2] = 0.0;
  c.rd_rate[1] = 1.0;
  c.rd_rate[3] = 0.01;
  c.wr_rate[0] = c.wr_rate[1] = 0.0;
  c.rd_ready = 0.9;
  c.pgl_lines = true;
  c.max_pgl_cycles = 400 + 200;
  tests.push_back(c);

  c = Config();
  c.name = "write_throughput";
  c.seed = 71;
  c.cycles = 20000;
  c.rd_rate[0] = c.rd_rate[1] = c.rd_rate[2] = c.rd_rate[3] = 0.0;
  c.wr_rate[0] = 1.0;
  c.wr_rate[1] = 0.0;
  c.length_mode = 1;
  c.min_wr_rate = 0.95;
  tests.push_back(c);

  c = Config();
  c.name = "mixed_throughput";
  c.seed = 81;
  c.cycles = 20000;
  c.rd_rate[0] = c.rd_rate[1] = c.rd_rate[2] = c.rd_rate[3] = 1.0;
  c.wr_rate[0] = c.wr_rate[1] = 1.0;
  c.min_rd_rate = 0.9;
  c.min_wr_rate = 0.9;
  tests.push_back(c);

  // QP resets with failed reads and writes of every client in flight and error reports queued,
  // on eight QPs. No error of a transfer taken before its QP's reset may be reported.
  c = Config();
  c.name = "qp_reset_stale";
  c.seed = 83;
  c.cycles = 30000;
  c.latency_min = 20;
  c.latency_max = 400;
  c.err_ready = 0.3;
  c.rd_rate[0] = c.rd_rate[1] = c.rd_rate[2] = c.rd_rate[3] = 0.2;
  c.wr_rate[0] = c.wr_rate[1] = 0.2;
  c.rd_err_permille = 100;
  c.wr_err_permille = 100;
  c.qp_reset_rate = 0.01;
  c.qp_other_rate = 0.01;
  c.qpn_pool = 8;
  c.min_stale = 200;
  tests.push_back(c);

  // The same under AXI and client backpressure, with the context taking errors slowly, so
  // resets meet requests held at issue, second bursts of split writes and full error queues
  c = Config();
  c.name = "qp_reset_backpressure";
  c.seed = 85;
  c.cycles = 30000;
  c.latency_min = 50;
  c.latency_max = 1000;
  c.ar_ready = c.aw_ready = c.w_ready = 0.5;
  c.r_valid = c.b_valid = 0.7;
  c.rd_ready = 0.7;
  c.err_ready = 0.05;
  c.rd_rate[0] = c.rd_rate[1] = c.rd_rate[2] = c.rd_rate[3] = 0.3;
  c.wr_rate[0] = c.wr_rate[1] = 0.3;
  c.rd_err_permille = 50;
  c.wr_err_permille = 50;
  c.qp_reset_rate = 0.005;
  c.qp_other_rate = 0.02;
  c.qpn_pool = 4;
  c.min_stale = 100;
  tests.push_back(c);

  add_order_tests(tests);
  return tests;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  int passed = 0;
  int failed = 0;
  for (const Config& config : make_tests()) {
    if (getenv("CASE") && config.name != getenv("CASE")) continue;
    std::printf("%s\n", config.name.c_str());
    Bench bench(config);
    bool ok = bench.run();
    std::printf("%s %s\n", ok ? "PASS" : "FAIL", config.name.c_str());
    (ok ? passed : failed)++;
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
