// vdl_rxo_rwqe testbench: receive WQE lookup with fetches in flight for several QPs
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <iterator>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vrwqe.h"
#include "verilated.h"

namespace {

constexpr int kSlots = 16;
constexpr int kQps = 1024;

long g_errors = 0;

#define CHECK(cond, ...)                                  \
  do {                                                    \
    if (!(cond)) {                                        \
      if (g_errors < 20) {                                \
        std::printf("  mismatch at line %d: ", __LINE__); \
        std::printf(__VA_ARGS__);                         \
        std::printf("\n");                                \
      }                                                   \
      g_errors++;                                         \
    }                                                     \
  } while (0)

struct Wqe {
  uint64_t addr;
  uint32_t len;
  uint32_t key;
};

// Receive WQEs in host memory, a pure function of QP, ring and RQ index. A QP set up again gets a
// new ring (ring 0 to 3), at its own address and with its own WQEs.
Wqe wqe_of(uint32_t qpn, uint32_t msn, uint32_t ring = 0) {
  uint64_t index = msn | (uint64_t(ring) << 8);
  uint64_t mix = (uint64_t(qpn) * 0x9E3779B97F4A7C15ull) ^ (index * 0xC2B2AE3D27D4EB4Full);
  return {mix & 0xFFFFFFFFFFC0ull, uint32_t(256 + (mix >> 40) % 8192), uint32_t(mix >> 13)};
}

uint64_t wqe_address(uint32_t qpn, uint32_t msn, uint32_t ring = 0) {
  return 0x100000000ull + uint64_t(qpn) * 0x10000 + uint64_t(ring) * 0x4000 + (msn & 0xFF) * 32;
}

struct Packet {
  int slot;
  uint32_t qpn;
  uint32_t msn;
  uint32_t pd;
  uint32_t offset;
  uint32_t pay_len;
  bool qp_error;
  bool read_error;
  bool stale;
  uint32_t ring;
  uint64_t serial;
  uint64_t arrival;
};

struct Fetch {
  uint64_t due;
  uint64_t addr;
  uint32_t qpn;
  uint8_t tag;
};

class Bench {
 public:
  explicit Bench(uint64_t seed) : rng_(seed) {
    context_ = std::make_unique<VerilatedContext>();
    dut_ = std::make_unique<Vrwqe>(context_.get());
    for (int s = 0; s < kSlots; s++) free_slots_.push_back(s);
    auto& d = *dut_;
    d.clk = 0;
    d.rst_n = 0;
    idle_inputs();
    d.eval();
    for (int i = 0; i < 4; i++) tick();
    d.rst_n = 1;
    d.eval();
  }

  ~Bench() { dut_->final(); }

  // Knobs
  int fetch_min = 5;
  int fetch_max = 40;
  double send_ready_rate = 1.0;
  double fetch_ready_rate = 1.0;
  int read_ids = 0;  // reads the DMA client may have out, 0 for no limit
  std::map<uint32_t, bool> qp_error;
  std::map<std::pair<uint32_t, uint32_t>, bool> bad_read;  // read error for a QP and RQ index

  uint64_t cycle = 0;
  int reads_issued = 0;
  std::map<uint32_t, int> reads_of;  // reads issued per QP
  std::map<uint32_t, bool> late_error;  // QPs sent to error with SENDs in flight
  std::map<uint32_t, uint32_t> ring_of;  // present ring of each QP
  int reset_qpn = -1;  // QP reset in the next cycle
  std::vector<Packet> done;  // in output order
  int stale_done = 0;
  uint64_t longest_wait = 0;  // cycles from intake to result
  std::map<int, Packet> open;
  std::deque<Packet> to_send;

  bool idle() const { return to_send.empty() && open.empty(); }

  void push(uint32_t qpn, uint32_t msn, uint32_t offset, uint32_t pay_len) {
    Packet p{};
    p.qpn = qpn;
    p.msn = msn;
    p.pd = uint32_t(rng_() & 0xFFFF);
    p.offset = offset;
    p.pay_len = pay_len;
    p.ring = ring_of[qpn];
    p.serial = serial_++;
    to_send.push_back(p);
  }

  void run(int cycles) {
    for (int i = 0; i < cycles; i++) step();
  }

  bool run_until_idle(int limit) {
    for (int i = 0; i < limit; i++) {
      if (idle()) return true;
      step();
    }
    return idle();
  }

 private:
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vrwqe> dut_;
  std::mt19937_64 rng_;
  std::deque<int> free_slots_;
  std::deque<Fetch> fetches_;
  uint64_t serial_ = 0;

  bool chance(double p) { return std::uniform_real_distribution<double>(0, 1)(rng_) < p; }
  int pick(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng_); }

  void idle_inputs() {
    auto& d = *dut_;
    d.host_qp_wr_valid = 0;
    d.host_qp_wr_qpn = 0;
    d.restart_valid = 0;
    d.slot_stale = 0;
    d.req_valid = 0;
    d.send_ready = 0;
    d.rwqe_ready = 0;
    d.rwqe_rd_valid = 0;
    d.rwqe_rd_err = 0;
    d.busy_qpn = 0;
    d.fetch_err = 0;
    d.read_err = 0;
  }

  void tick() {
    auto& d = *dut_;
    d.clk = 1;
    d.eval();
    d.clk = 0;
    d.eval();
  }

  void step() {
    auto& d = *dut_;

    // Request offered this cycle
    bool offer = !to_send.empty() && !free_slots_.empty() && chance(0.7);
    if (offer) {
      Packet& p = to_send.front();
      d.req_valid = 1;
      d.req_slot = free_slots_.front();
      d.req_qpn = p.qpn;
      d.req_msn = p.msn;
      d.req_addr = wqe_address(p.qpn, p.msn, p.ring);
      d.req_pd = p.pd;
      d.req_offset = p.offset;
      d.req_pay_len = p.pay_len;
    } else {
      d.req_valid = 0;
    }
    d.send_ready = chance(send_ready_rate);

    // QP reset, which the ingress answers by marking the QP's slots stale from the next cycle
    d.host_qp_wr_valid = reset_qpn >= 0;
    d.restart_valid = reset_qpn >= 0;
    d.host_qp_wr_qpn = reset_qpn >= 0 ? uint32_t(reset_qpn) : 0;
    uint32_t stale = 0;
    for (const auto& entry : open)
      if (entry.second.stale) stale |= 1u << entry.first;
    d.slot_stale = stale;
    d.busy_qpn = open.empty() ? 0 : std::next(open.begin(), pick(0, int(open.size()) - 1))->second.qpn;
    d.rwqe_ready = chance(fetch_ready_rate) && (read_ids == 0 || int(fetches_.size()) < read_ids);

    // Read data in any order, each read as soon as it is due, named by its tag
    d.rwqe_rd_valid = 0;
    d.rwqe_rd_err = 0;
    auto due_fetch = std::min_element(fetches_.begin(), fetches_.end(),
                                      [](const Fetch& a, const Fetch& b) { return a.due < b.due; });
    if (due_fetch != fetches_.end() && due_fetch->due <= cycle) {
      Fetch f = *due_fetch;
      fetches_.erase(due_fetch);
      d.rwqe_rd_valid = 1;
      d.rwqe_rd_tag = f.tag;
      uint64_t line = f.addr & ~63ull;
      for (int w = 0; w < 16; w++) d.rwqe_rd_data[w] = 0xDEAD0000u + w;
      for (int half = 0; half < 2; half++) {
        uint64_t a = line + half * 32;
        uint32_t qpn = uint32_t((a - 0x100000000ull) / 0x10000);
        uint32_t index = uint32_t((a >> 5) & 0xFF);
        uint32_t ring = uint32_t((a >> 14) & 3);
        Wqe w = wqe_of(qpn, index, ring);
        int base = half * 8;
        d.rwqe_rd_data[base + 0] = uint32_t(w.addr);
        d.rwqe_rd_data[base + 1] = uint32_t(w.addr >> 32);
        d.rwqe_rd_data[base + 2] = w.len;
        d.rwqe_rd_data[base + 3] = w.key;
      }
      uint32_t index = uint32_t((f.addr >> 5) & 0xFF);
      d.rwqe_rd_err = bad_read.count({f.qpn, index}) ? 1 : 0;
    }

    // The error flag follows the QP at the head, as vdl_rxo_qp answers it
    d.eval();
    d.fetch_err = qp_error.count(d.fetch_qpn) ? qp_error[d.fetch_qpn] : 0;
    d.read_err = qp_error.count(d.read_qpn) ? qp_error[d.read_qpn] : 0;
    d.eval();

    // A QP with a WQE read out must show busy, so its flush waits for the read
    bool read_out = false;
    for (const Fetch& f : fetches_) read_out = read_out || f.qpn == d.busy_qpn;
    CHECK(!read_out || d.busy, "QP %u has a WQE read out but is not busy", uint32_t(d.busy_qpn));

    // Sample the handshakes before the edge
    bool req_take = d.req_valid && d.req_ready;
    bool send_take = d.send_valid && d.send_ready;
    bool fetch_take = d.rwqe_valid && d.rwqe_ready;
    int send_slot = d.send_slot;
    bool send_ok = d.send_ok;
    uint64_t send_va = d.send_va;
    uint32_t send_key = d.send_key;
    uint32_t send_pd = d.send_pd;
    uint32_t send_len = d.send_len;
    uint64_t fetch_addr = d.rwqe_addr;
    uint32_t fetch_qpn = d.rwqe_qpn;
    uint8_t fetch_tag = uint8_t(d.rwqe_tag);
    CHECK(!d.rwqe_valid || d.rwqe_len == 32, "receive WQE read of %u bytes", d.rwqe_len);

    tick();
    cycle++;

    if (reset_qpn >= 0) {
      for (auto& entry : open)
        if (entry.second.qpn == uint32_t(reset_qpn)) entry.second.stale = true;
      ring_of[uint32_t(reset_qpn)]++;
      reset_qpn = -1;
    }
    if (req_take) {
      Packet p = to_send.front();
      to_send.pop_front();
      p.slot = free_slots_.front();
      free_slots_.pop_front();
      p.qp_error = qp_error.count(p.qpn) && qp_error[p.qpn];
      p.arrival = cycle;
      open[p.slot] = p;
    }
    if (fetch_take) {
      reads_issued++;
      reads_of[fetch_qpn]++;
      CHECK(fetch_addr == wqe_address(fetch_qpn, uint32_t((fetch_addr >> 5) & 0xFF),
                                      uint32_t((fetch_addr >> 14) & 3)),
            "read of %llx for QP %u", static_cast<unsigned long long>(fetch_addr), fetch_qpn);
      uint64_t due = cycle + pick(fetch_min, fetch_max);
      fetches_.push_back({due, fetch_addr, fetch_qpn, fetch_tag});
    }
    if (send_take) {
      auto it = open.find(send_slot);
      CHECK(it != open.end(), "result for slot %d, which holds no packet", send_slot);
      if (it != open.end()) {
        Packet p = it->second;
        open.erase(it);
        longest_wait = std::max(longest_wait, cycle - p.arrival);
        free_slots_.push_back(p.slot);
        Wqe w = wqe_of(p.qpn, p.msn & 0xFF, p.ring);
        bool failed = p.qp_error || bad_read.count({p.qpn, p.msn & 0xFF});
        bool fits = uint64_t(p.offset) + p.pay_len <= w.len;
        bool either = (late_error.count(p.qpn) || p.stale) && !send_ok;
        CHECK(p.stale || either || send_ok == (!failed && fits), "QP %u msn %u: ok %d", p.qpn, p.msn,
              send_ok);
        if (p.stale) stale_done++;
        if (send_ok && !p.stale) {
          CHECK(send_va == w.addr + p.offset, "QP %u msn %u: address %llx", p.qpn, p.msn,
                static_cast<unsigned long long>(send_va));
          CHECK(send_key == w.key, "QP %u msn %u: key %x", p.qpn, p.msn, send_key);
        }
        CHECK(send_pd == p.pd, "QP %u: PD %x", p.qpn, send_pd);
        CHECK(send_len == p.pay_len, "QP %u: length %u", p.qpn, send_len);
        done.push_back(p);
      }
    }
  }
};

// Per-QP output order follows arrival order, apart from SENDs of a reset connection
void check_order(const Bench& b) {
  std::map<uint32_t, uint64_t> last;
  for (const Packet& p : b.done) {
    if (p.stale) continue;
    if (last.count(p.qpn)) CHECK(p.serial > last[p.qpn], "QP %u: SEND %llu overtook an older one", p.qpn,
                                 static_cast<unsigned long long>(p.serial));
    last[p.qpn] = p.serial;
  }
}

// A SEND whose WQE is still being read holds up its own QP only: cached SENDs of other QPs pass
// it, and their misses are read while it waits
bool test_miss_blocks_own_qp(Bench& b) {
  for (uint32_t qpn = 100; qpn < 104; qpn++) b.push(qpn, 5, 0, 256);
  CHECK(b.run_until_idle(1000), "warm-up lookups still open");
  b.done.clear();
  b.fetch_min = 2000;
  b.fetch_max = 2000;
  b.push(7, 40, 0, 512);
  b.push(7, 40, 512, 512);
  b.push(7, 41, 0, 100);
  for (int i = 0; i < 12; i++) b.push(100 + i % 4, 5, uint32_t(i) * 16, 256);
  b.push(200, 1, 0, 64);
  b.push(201, 1, 0, 64);
  b.run(1500);
  int others = 0;
  for (const Packet& p : b.done) {
    CHECK(p.qpn >= 100 && p.qpn < 104, "QP %u resolved before any read returned", p.qpn);
    others++;
  }
  CHECK(others == 12, "%d of 12 cached SENDs of other QPs went on while one QP waited", others);
  CHECK(b.reads_issued == 4 + 4, "%d WQE reads issued, expected 8", b.reads_issued);
  CHECK(b.run_until_idle(5000), "lookups still open");
  CHECK(b.done.size() == 17, "%zu of 17 SENDs resolved", b.done.size());
  check_order(b);
  return g_errors == 0;
}

// A QP sent to error while its SENDs wait for reads issues no more reads, and its SENDs and
// those of other QPs still resolve
bool test_error_while_parked(Bench& b) {
  b.fetch_ready_rate = 0.0;
  b.push(9, 1, 0, 128);
  b.push(9, 2, 0, 128);
  b.push(9, 2, 128, 128);
  b.push(9, 3, 0, 128);
  b.push(11, 1, 0, 128);
  b.run(200);
  b.qp_error[9] = true;
  b.late_error[9] = true;
  b.fetch_ready_rate = 1.0;
  CHECK(b.run_until_idle(2000), "lookups still open");
  CHECK(b.reads_of[9] <= 1, "%d WQE reads of QP 9 after its error", b.reads_of[9]);
  CHECK(b.reads_of[11] == 1, "%d WQE reads of QP 11", b.reads_of[11]);
  for (const Packet& p : b.done)
    if (p.qpn == 11) CHECK(p.serial == 4, "QP 11 resolved the wrong SEND");
  CHECK(b.done.size() == 5, "%zu of 5 SENDs resolved", b.done.size());
  check_order(b);
  return g_errors == 0;
}

// A QP reset while SENDs of the old connection wait for their WQE reads. The old SENDs keep their
// entries until the reads return and then leave as failed lookups. The new connection's SEND for
// the same message number gets its own read and the new ring's WQE without waiting for them, and
// the old WQEs never enter the cache.
bool test_reset_in_flight(Bench& b) {
  b.fetch_min = 3000;
  b.fetch_max = 3000;
  b.push(7, 0, 0, 1000);
  b.push(7, 1, 0, 1000);
  b.push(12, 4, 0, 200);
  b.run(100);
  CHECK(b.reads_of[7] == 2, "%d WQE reads of QP 7 before the reset", b.reads_of[7]);
  b.reset_qpn = 7;
  b.run(2);
  b.fetch_min = 20;
  b.fetch_max = 20;
  b.push(7, 0, 0, 1000);
  b.run(400);
  bool new_done = false;
  for (const Packet& p : b.done)
    if (p.qpn == 7 && p.ring == 1) new_done = true;
  CHECK(new_done, "the new connection's SEND waited for the old connection's read");
  CHECK(b.stale_done == 0, "%d old SENDs left while their reads were out", b.stale_done);
  CHECK(b.run_until_idle(5000), "lookups still open");
  CHECK(b.stale_done == 2, "%d of 2 old SENDs left", b.stale_done);

  // The old reads have returned, so a second packet of message 0 must find the new WQE.
  int reads = b.reads_of[7];
  b.push(7, 0, 1000, 24);
  b.push(7, 1, 0, 64);
  CHECK(b.run_until_idle(2000), "lookups still open after the old reads returned");
  CHECK(b.reads_of[7] == reads + 1, "%d WQE reads of QP 7 for one cached and one new message",
        b.reads_of[7] - reads);
  CHECK(b.done.size() == 6, "%zu of 6 SENDs resolved", b.done.size());
  check_order(b);
  return g_errors == 0;
}

// Every parked SEND gets its read within a bounded time while the DMA client's four read IDs are
// the bottleneck. A steady stream of misses, one message per QP, keeps all 16 entries parked, and
// each read takes 1,000 cycles. Taking turns, a SEND waits for at most 15 reads ahead of its own,
// about 5,000 cycles. A SEND that waits 8,000 cycles has been passed over.
bool test_read_turns(Bench& b) {
  b.fetch_min = 1000;
  b.fetch_max = 1000;
  b.read_ids = 4;
  for (uint32_t i = 0; i < 400; i++) b.push(300 + i, i % 4, 0, 256);
  CHECK(b.run_until_idle(200000), "lookups still open");
  CHECK(b.done.size() == 400, "%zu of 400 SENDs resolved", b.done.size());
  CHECK(b.longest_wait <= 8000, "a SEND waited %llu cycles for its WQE",
        static_cast<unsigned long long>(b.longest_wait));
  CHECK(b.reads_issued == 400, "%d WQE reads issued, expected 400", b.reads_issued);
  check_order(b);
  return g_errors == 0;
}

// Hits, misses, shared WQEs, read errors and QPs in error under backpressure
bool test_random(Bench& b, double send_ready_rate, int qps) {
  std::mt19937_64 rng(99);
  b.send_ready_rate = send_ready_rate;
  b.fetch_ready_rate = 0.6;
  b.fetch_max = 120;
  b.qp_error[3] = true;
  b.bad_read[{5, 9}] = true;
  std::map<uint32_t, uint32_t> msn;
  for (int i = 0; i < 4000; i++) {
    uint32_t qpn = uint32_t(rng() % qps);
    if (rng() % 4 == 0) msn[qpn]++;
    uint32_t m = msn[qpn];
    if (qpn == 5 && rng() % 8 == 0) m = 9;
    b.push(qpn, m, uint32_t(rng() % 4) * 1024, uint32_t(rng() % 1500));
    if (i % 64 == 0) b.run(int(rng() % 200));
  }
  CHECK(b.run_until_idle(400000), "lookups still open");
  CHECK(b.done.size() == 4000, "%zu of 4000 SENDs resolved", b.done.size());
  check_order(b);
  return g_errors == 0;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  struct Case {
    const char* name;
    uint64_t seed;
    bool (*run)(Bench&);
  };
  const std::vector<Case> cases = {
      {"rwqe_miss_blocks_own_qp", 1, test_miss_blocks_own_qp},
      {"rwqe_error_while_parked", 5, test_error_while_parked},
      {"rwqe_reset_in_flight", 6, test_reset_in_flight},
      {"rwqe_read_turns", 7, test_read_turns},
      {"rwqe_random_few_qps", 2, [](Bench& b) { return test_random(b, 1.0, 6); }},
      {"rwqe_random_backpressure", 3, [](Bench& b) { return test_random(b, 0.4, 24); }},
      {"rwqe_random_many_qps", 4, [](Bench& b) { return test_random(b, 0.8, kQps); }},
  };
  int passed = 0;
  int failed = 0;
  for (const Case& c : cases) {
    g_errors = 0;
    bool ok;
    {
      Bench bench(c.seed);
      ok = c.run(bench) && g_errors == 0;
    }
    std::printf("%s %s\n", ok ? "PASS" : "FAIL", c.name);
    (ok ? passed : failed)++;
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
