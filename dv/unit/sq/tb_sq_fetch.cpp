// vdl_sq_fetch testbench: prefetch reads and re-reads against a DMA model with in-order return
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <random>
#include <string>

#include "Vfetch.h"
#include "verilated.h"

namespace {

const int kQps = 64;
const int kStoreSlots = 4;
const uint64_t kRingStride = 0x100000;

long g_errors = 0;

#define CHECK(cond, ...)                   \
  do {                                     \
    if (!(cond)) {                         \
      if (g_errors < 20) {                 \
        std::printf("ERROR: " __VA_ARGS__); \
        std::printf("\n");                 \
      }                                    \
      g_errors++;                          \
    }                                      \
  } while (0)

struct Request {
  int qpn;
  int index;
  int count;
  bool retx;
  bool stale;
};

struct Read {
  uint64_t addr;
  int beats;
  uint64_t ready_at;
};

struct Config {
  std::string name;
  int lat_lo = 1;
  int lat_hi = 1000;
  double p_request = 1.0;
  double p_retx = 0.0;
  double p_stall = 0.0;
  double p_setup = 0.0;  // chance of an SQ set-up of a random QP in a cycle
  int requests = 4000;
  int min_peak = 0;
  unsigned seed = 1;
};

class Bench {
 public:
  explicit Bench(const Config& cfg) : cfg_(cfg), rng_(cfg.seed) {}

  int run() {
    reset();
    configure();
    uint64_t limit = 4000000;
    while ((issued_ < cfg_.requests || !expect_.empty() || !queued_.empty() || !retx_.empty()) &&
           cycle_ < limit)
      step();
    CHECK(expect_.empty() && queued_.empty() && retx_.empty(), "%zu reads never completed",
          expect_.size() + queued_.size() + retx_.size());
    CHECK(peak_ >= cfg_.min_peak, "at most %d reads outstanding, expected %d", peak_, cfg_.min_peak);
    std::printf("%s: %d requests, %ld WQEs stored, peak %d reads outstanding, %llu cycles\n",
                cfg_.name.c_str(), issued_, stored_, peak_, (unsigned long long)cycle_);
    if (cfg_.p_setup > 0) {
      std::printf("%s: %ld set-ups, %ld beats of stale reads dropped\n", cfg_.name.c_str(), setups_,
                  stale_beats_);
      CHECK(stale_beats_ > 0, "no read went stale");
    }
    std::printf("%s %s\n", g_errors ? "FAIL" : "PASS", cfg_.name.c_str());
    return g_errors ? 1 : 0;
  }

 private:
  uint64_t ring_base(int qpn) const { return 0x40000000ull + kRingStride * uint64_t(qpn); }

  void clock() {
    dut_.clk = 0;
    dut_.eval();
    dut_.clk = 1;
    dut_.eval();
    cycle_++;
  }

  void clear_inputs() {
    dut_.cfg_valid = 0;
    dut_.setup_valid = 0;
    dut_.req_valid = 0;
    dut_.retx_valid = 0;
    dut_.dma_sq_wqe_ready = 0;
    dut_.dma_sq_wqe_rd_valid = 0;
    dut_.dma_sq_wqe_rd_last = 0;
    dut_.dma_sq_wqe_rd_err = 0;
    dut_.fetched_ready = 0;
    for (int i = 0; i < 16; i++) dut_.dma_sq_wqe_rd_data[i] = 0;
  }

  void reset() {
    clear_inputs();
    dut_.rst_n = 0;
    for (int i = 0; i < 4; i++) clock();
    dut_.rst_n = 1;
    clock();
  }

  void configure() {
    for (int qpn = 0; qpn < kQps; qpn++) {
      dut_.cfg_valid = 1;
      dut_.cfg_qpn = qpn;
      dut_.cfg_base = ring_base(qpn);
      dut_.cfg_log = 4;
      clock();
    }
    dut_.cfg_valid = 0;
    clock();
  }

  bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < p; }
  int pick(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng_); }

  void step() {
    // Requests
    bool want = issued_ < cfg_.requests && chance(cfg_.p_request);
    bool retx = want && chance(cfg_.p_retx);
    Request r{pick(0, kQps - 1), pick(0, 0xFFFF), pick(1, kStoreSlots), retx, false};
    if (retx) r.count = 1;
    dut_.req_valid = want && !retx && dut_.req_room;
    dut_.req_qpn = r.qpn;
    dut_.req_index = r.index;
    dut_.req_count = r.count;
    dut_.retx_valid = retx;
    dut_.retx_qpn = r.qpn;
    dut_.retx_index = r.index;

    // DMA request and data
    dut_.dma_sq_wqe_ready = !chance(cfg_.p_stall);
    bool beat_ready = !dma_.empty() && dma_.front().ready_at <= cycle_ && !chance(cfg_.p_stall);
    dut_.dma_sq_wqe_rd_valid = beat_ready;
    if (beat_ready) {
      uint64_t addr = dma_.front().addr + 64ull * uint64_t(beat_);
      dut_.dma_sq_wqe_rd_data[0] = uint32_t(addr);
      dut_.dma_sq_wqe_rd_data[1] = uint32_t(addr >> 32);
      dut_.dma_sq_wqe_rd_last = beat_ + 1 == dma_.front().beats;
    }
    dut_.fetched_ready = !chance(cfg_.p_stall);
    bool setup = chance(cfg_.p_setup);
    int setup_qpn = pick(0, kQps - 1);
    dut_.setup_valid = setup;
    dut_.setup_qpn = setup_qpn;
    dut_.eval();

    // Sample before the edge
    bool req_take = dut_.req_valid && dut_.req_room;
    bool retx_take = dut_.retx_valid && dut_.retx_ready;
    bool ar_take = dut_.sq_dma_wqe_valid && dut_.dma_sq_wqe_ready;
    bool beat_take = dut_.dma_sq_wqe_rd_valid && dut_.sq_dma_wqe_rd_ready;
    bool fetched_take = dut_.fetched_valid && dut_.fetched_ready;
    if (ar_take) check_read();
    if (beat_take) check_beat();
    if (fetched_take)
      check_done(false, dut_.fetched_qpn, dut_.fetched_count, dut_.fetched_err, dut_.fetched_stale);
    if (dut_.refetched_valid) check_done(true, dut_.refetched_qpn, 1, dut_.refetched_err, false);
    if (req_take) queued_.push_back(r);
    if (retx_take) retx_.push_back(r);
    if (req_take || retx_take) issued_++;

    // A set-up makes every prefetch of its QP taken so far stale, up to its completion
    if (setup) {
      for (Request& q : queued_) q.stale = q.stale || q.qpn == setup_qpn;
      for (Request& q : expect_) q.stale = q.stale || (!q.retx && q.qpn == setup_qpn);
      setups_++;
    }
    if (beat_take) {
      if (dut_.dma_sq_wqe_rd_last) {
        dma_.pop_front();
        beat_ = 0;
      } else {
        beat_++;
      }
    }
    clock();
  }

  // A re-read is taken ahead of queued prefetches and carries tag bit 0.
  void check_read() {
    bool retx = dut_.sq_dma_wqe_tag & 1;
    std::deque<Request>& from = retx ? retx_ : queued_;
    if (from.empty()) {
      CHECK(false, "read at %#llx with no request", (unsigned long long)dut_.sq_dma_wqe_addr);
      return;
    }
    Request r = from.front();
    from.pop_front();
    expect_.push_back(r);
    uint64_t addr = ring_base(r.qpn) + 64ull * uint64_t(r.index & 15);
    CHECK(dut_.sq_dma_wqe_addr == addr, "read at %#llx, expected %#llx",
          (unsigned long long)dut_.sq_dma_wqe_addr, (unsigned long long)addr);
    CHECK(dut_.sq_dma_wqe_len == uint32_t(64 * r.count), "read of %u bytes, expected %d",
          dut_.sq_dma_wqe_len, 64 * r.count);
    CHECK(dut_.sq_dma_wqe_qpn == uint32_t(r.qpn), "read for QP %u, expected %d", dut_.sq_dma_wqe_qpn,
          r.qpn);
    uint64_t latency = uint64_t(pick(cfg_.lat_lo, cfg_.lat_hi));
    uint64_t ready = cycle_ + latency;
    if (!dma_.empty()) ready = std::max(ready, dma_.back().ready_at);
    dma_.push_back({dut_.sq_dma_wqe_addr, int(dut_.sq_dma_wqe_len / 64), ready});
    peak_ = std::max(peak_, int(dma_.size()));
  }

  void check_beat() {
    const Request& r = expect_.front();
    uint64_t addr = dma_.front().addr + 64ull * uint64_t(beat_);
    if (r.retx) {
      CHECK(dut_.retx_wr_en && !dut_.store_wr_en, "re-read beat not written to the re-read buffer");
      CHECK(dut_.retx_wr_addr == uint32_t(r.qpn), "re-read stored for QP %u, expected %d",
            dut_.retx_wr_addr, r.qpn);
      return;
    }
    // A beat in the cycle of the set-up may be stored or not, since the new ring's own fetch
    // writes its slot again before any use
    if (r.stale) {
      CHECK(!dut_.store_wr_en && !dut_.retx_wr_en, "beat of a stale read of QP %d stored", r.qpn);
      stale_beats_++;
      return;
    }
    if (dut_.setup_valid && r.qpn == int(dut_.setup_qpn)) return;
    uint32_t slot = uint32_t(r.index + beat_) & (kStoreSlots - 1);
    uint32_t where = (uint32_t(r.qpn) << 2) | slot;
    uint64_t data = uint64_t(dut_.store_wr_data[0]) | (uint64_t(dut_.store_wr_data[1]) << 32);
    CHECK(dut_.store_wr_en && !dut_.retx_wr_en, "WQE beat not written to the store");
    CHECK(dut_.store_wr_addr == where, "WQE stored at %#x, expected %#x", dut_.store_wr_addr, where);
    CHECK(data == addr, "WQE data %#llx, expected %#llx", (unsigned long long)data,
          (unsigned long long)addr);
    stored_++;
  }

  void check_done(bool retx, uint32_t qpn, uint32_t count, bool err, bool stale) {
    if (expect_.empty()) {
      CHECK(false, "completion for QP %u with no read outstanding", qpn);
      return;
    }
    Request r = expect_.front();
    expect_.pop_front();
    CHECK(r.retx == retx, "%s completion, expected %s", retx ? "re-read" : "prefetch",
          r.retx ? "re-read" : "prefetch");
    CHECK(qpn == uint32_t(r.qpn), "completion for QP %u, expected %d", qpn, r.qpn);
    CHECK(retx || count == uint32_t(r.count), "completion of %u WQEs, expected %d", count, r.count);
    CHECK(!err, "completion with an error");
    CHECK(stale == r.stale, "completion for QP %u %s, expected %s", qpn, stale ? "stale" : "live",
          r.stale ? "stale" : "live");
  }

  Config cfg_;
  std::mt19937 rng_;
  Vfetch dut_;
  uint64_t cycle_ = 0;
  int issued_ = 0;
  int peak_ = 0;
  int beat_ = 0;
  long stored_ = 0;
  long setups_ = 0;
  long stale_beats_ = 0;
  std::deque<Request> queued_;
  std::deque<Request> retx_;
  std::deque<Request> expect_;
  std::deque<Read> dma_;
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  std::string test = "fetch_deep";
  const char* arg = Verilated::commandArgsPlusMatch("test=");
  if (arg && *arg) test = std::string(arg).substr(6);

  Config cfg;
  cfg.name = test;
  if (test == "fetch_deep") {
    // 1 to 1,000 cycles of latency with a request every cycle: the outstanding queue must fill
    cfg.min_peak = 28;
  } else if (test == "fetch_mixed") {
    // Re-reads among the prefetches, with stalls on every handshake
    cfg.p_request = 0.5;
    cfg.p_retx = 0.2;
    cfg.p_stall = 0.3;
    cfg.lat_hi = 300;
    cfg.seed = 2;
  } else if (test == "fetch_setup") {
    // SQ set-ups of random QPs while their prefetches wait in every queue
    cfg.p_request = 0.7;
    cfg.p_retx = 0.1;
    cfg.p_stall = 0.2;
    cfg.p_setup = 0.01;
    cfg.lat_hi = 600;
    cfg.seed = 3;
  } else {
    std::printf("unknown test %s\n", test.c_str());
    return 2;
  }
  Bench bench(cfg);
  return bench.run();
}
