// Unit testbench for vdl_obs: random events against a counter reference, and a TAP driver
#include <algorithm>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vvdl_obs.h"
#include "verilated.h"

namespace {

// Figures from the specification
constexpr int kNumSource = 6;
constexpr int kNumClass = 8;
constexpr int kNumSlot = 64;
constexpr int kNumQp = 1024;
constexpr int kSnapBits = 1040;
constexpr uint64_t kCounterMask = (1ull << 48) - 1;
constexpr int kEvtTxPacket = 0, kEvtRxPacket = 1, kEvtRetx = 2, kEvtTimeout = 6, kEvtDuplicate = 7, kEvtPoolHigh = 9;
constexpr int kEvtDropDuplicate = 16 + 12;
constexpr int kSourceSq = 3, kSourceTmr = 4;
constexpr int kCauseRto = 2;
constexpr uint32_t kIdcode = 0x0564C001;
constexpr uint32_t kIrIdcode = 0x1, kIrSnapQpn = 0x8, kIrSnapData = 0x9, kIrBypass = 0xF;

// Time in picoseconds
constexpr uint64_t kClkPeriod = 2604;
constexpr uint64_t kTckPeriod = 40000;

bool counted(int id) { return id <= 11 || (id >= 16 && id <= 31); }

// Counter reference, written from the Counters section of the specification
struct Reference {
  uint64_t cls[kNumClass][64] = {};
  uint64_t slot[kNumSlot][64] = {};
  int qp_class[kNumQp] = {};
  uint32_t select[kNumSlot] = {};
  // Cause of each QP's last retransmission mark, RTO apart
  int cause[kNumQp] = {};
  bool rto_last[kNumQp] = {};

  void clear() {
    for (auto& row : cls)
      for (auto& c : row) c = 0;
    for (auto& row : slot)
      for (auto& c : row) c = 0;
    for (int& c : qp_class) c = 0;
    for (int& c : cause) c = 0;
    for (bool& r : rto_last) r = false;
  }

  // A retransmission from vdl_sq counts under its QP's last mark
  int retx_event(uint32_t qpn) const { return kEvtRetx + (rto_last[qpn] ? kCauseRto : cause[qpn]); }

  static void apply(uint64_t* row, int id, uint32_t bytes) {
    if (counted(id)) {
      if (id == kEvtPoolHigh)
        row[id] = std::max<uint64_t>(row[id], bytes);
      else
        row[id] = (row[id] + 1) & kCounterMask;
    }
    if (id == kEvtTxPacket) row[32] = (row[32] + bytes) & kCounterMask;
    if (id == kEvtRxPacket) row[33] = (row[33] + bytes) & kCounterMask;
  }

  // A QP selected by several slots is counted in the lowest one
  void event(int id, uint32_t qpn, uint32_t bytes) {
    apply(cls[qp_class[qpn]], id, bytes);
    for (int s = 0; s < kNumSlot; s++) {
      if (select[s] == qpn) {
        apply(slot[s], id, bytes);
        break;
      }
    }
  }

  uint64_t read(uint32_t index) const {
    int kind = index >> 14;
    int entity = (index >> 8) & 63;
    int id = index & 63;
    if (!(counted(id) || id == 32 || id == 33)) return 0;
    const uint64_t* row = kind == 0 && entity < kNumClass ? cls[entity] : kind == 1 ? slot[entity] : nullptr;
    if (!row) return 0;
    // A duplicate request is also a DUPLICATE drop
    if (id == kEvtDropDuplicate) return (row[id] + row[kEvtDuplicate]) & kCounterMask;
    return row[id];
  }
};

struct Snapshot {
  uint32_t qpn;
  uint32_t serial;
  std::vector<uint32_t> words;
};

std::vector<uint32_t> snapshot_words(uint32_t qpn, uint32_t serial) {
  std::vector<uint32_t> w(33);
  uint64_t x = (uint64_t(qpn) << 32) ^ serial ^ 0xA5A5A5A5DEADull;
  for (auto& v : w) {
    x = x * 6364136223846793005ull + 1442695040888963407ull;
    v = uint32_t(x >> 29);
  }
  w[0] = qpn | serial << 16;
  w[32] &= 0xFFFF;
  return w;
}

class Bench {
 public:
  explicit Bench(uint64_t seed) : rng_(seed) {
    context_ = std::make_unique<VerilatedContext>();
    context_->randReset(2);
    dut_ = std::make_unique<Vvdl_obs>(context_.get());
    Vvdl_obs& d = *dut_;
    d.clk = 0;
    d.rst_n = 0;
    d.tck = 0;
    d.trst_n = 0;
    d.tms = 1;
    d.tdi = 0;
    select_default();
    drive_core();
    d.eval();
  }

  ~Bench() { dut_->final(); }

  int errors = 0;
  uint64_t cycle = 0;
  Reference ref;
  double event_rate = 0.5;
  bool events_on = false;
  int qp_spread = 16;
  bool core_reset = false;
  int snap_latency = 20;
  double snap_ready_rate = 0.7;
  std::vector<Snapshot> snap_issued;
  uint32_t snap_serial = 1;
  uint64_t events_sent = 0;
  uint64_t retx_counted = 0;

  void error(const char* fmt, ...) __attribute__((format(printf, 2, 3))) {
    errors++;
    if (errors > 10) return;
    std::printf("  cycle %llu: ", static_cast<unsigned long long>(cycle));
    va_list args;
    va_start(args, fmt);
    std::vprintf(fmt, args);
    va_end(args);
    std::printf("\n");
  }

  uint32_t below(uint32_t n) { return n ? std::uniform_int_distribution<uint32_t>(0, n - 1)(rng_) : 0; }
  bool chance(double p) { return std::uniform_real_distribution<double>(0, 1)(rng_) < p; }

  void select_default() {
    for (int s = 0; s < kNumSlot; s++) ref.select[s] = s;
    apply_select();
  }

  void apply_select() {
    for (int s = 0; s < kNumSlot; s++) {
      for (int b = 0; b < 10; b++) {
        int bit = s * 10 + b;
        uint32_t mask = 1u << (bit % 32);
        if ((ref.select[s] >> b) & 1)
          dut_->host_cfg_cnt_qp_sel[bit / 32] |= mask;
        else
          dut_->host_cfg_cnt_qp_sel[bit / 32] &= ~mask;
      }
    }
  }

  // Time: core clock and tck run from one event loop
  void advance_to(uint64_t until) {
    while (true) {
      uint64_t next_clk = next_clk_;
      uint64_t next_tck = tck_running ? next_tck_ : UINT64_MAX;
      uint64_t next = std::min(next_clk, next_tck);
      if (next > until) break;
      now_ = next;
      if (next == next_clk) clock_edge();
      if (next == next_tck) tck_edge();
    }
    now_ = until;
  }

  void run(int cycles) { advance_to(now_ + uint64_t(cycles) * kClkPeriod); }

  bool run_until(const std::function<bool()>& done, int limit, const char* what) {
    for (int i = 0; i < limit; i++) {
      if (done()) return true;
      run(1);
    }
    error("timeout waiting for %s", what);
    return false;
  }

  void set_core_reset(bool active) {
    dut_->rst_n = active ? 0 : 1;
    dut_->eval();
    if (active) {
      ref.clear();
      ctx_pending_.clear();
      read_active_ = false;
      core_in_reset_ = true;
    } else {
      core_in_reset_ = false;
    }
  }

  // Counter reads as the host unit makes them, one pulse and a wait for done
  uint64_t read_counter(uint32_t index, uint64_t* low, uint64_t* high) {
    // Events sent in the last few cycles may still be on their way into the counters
    if (low) *low = ref.read(index);
    if (low) run(4);
    read_index_ = index;
    read_start_ = true;
    read_active_ = true;
    run_until([&] { return !read_active_; }, 2000, "counter read");
    if (high) *high = ref.read(index);
    return read_value_;
  }

  // TAP driver: each step sets TMS and TDI for one tck cycle and returns TDO sampled at its rising edge
  bool tck_running = true;

  int tap_cycle(int tms, int tdi) {
    // With tck low the next edge is a rising one, so the bits go on the pins now
    if (tap_queue_.empty() && !tck_high_) {
      dut_->tms = tms;
      dut_->tdi = tdi;
      dut_->eval();
    }
    tap_queue_.push_back({tms, tdi});
    size_t target = tap_done_ + tap_queue_.size();
    while (tap_done_ < target) advance_to(now_ + kClkPeriod);
    return last_tdo_;
  }

  void tap_reset_tms() {
    for (int i = 0; i < 5; i++) tap_cycle(1, 0);
    tap_cycle(0, 0);
  }

  void trst() {
    dut_->trst_n = 0;
    dut_->eval();
    advance_to(now_ + kTckPeriod);
    dut_->trst_n = 1;
    dut_->eval();
    tap_cycle(0, 0);
  }

  // From Run-Test/Idle back to Run-Test/Idle
  uint32_t shift_ir(uint32_t value) {
    tap_cycle(1, 0);  // Select-DR
    tap_cycle(1, 0);  // Select-IR
    tap_cycle(0, 0);  // Capture-IR
    tap_cycle(0, 0);  // Shift-IR
    uint32_t out = 0;
    for (int i = 0; i < 4; i++) out |= uint32_t(tap_cycle(i == 3, (value >> i) & 1)) << i;
    tap_cycle(1, 0);  // Update-IR
    tap_cycle(0, 0);  // Run-Test/Idle
    return out;
  }

  std::vector<int> shift_dr(const std::vector<int>& in) {
    tap_cycle(1, 0);  // Select-DR
    tap_cycle(0, 0);  // Capture-DR
    tap_cycle(0, 0);  // Shift-DR
    std::vector<int> out;
    for (size_t i = 0; i < in.size(); i++) out.push_back(tap_cycle(i + 1 == in.size(), in[i]));
    tap_cycle(1, 0);  // Update-DR
    tap_cycle(0, 0);  // Run-Test/Idle
    return out;
  }

  std::vector<uint32_t> read_snapshot() {
    shift_ir(kIrSnapData);
    std::vector<int> bits = shift_dr(std::vector<int>(kSnapBits, 0));
    std::vector<uint32_t> words(33, 0);
    for (int i = 0; i < kSnapBits; i++) words[i / 32] |= uint32_t(bits[i]) << (i % 32);
    return words;
  }

  void request_snapshot(uint32_t qpn) {
    shift_ir(kIrSnapQpn);
    std::vector<int> bits;
    for (int i = 0; i < 10; i++) bits.push_back((qpn >> i) & 1);
    shift_dr(bits);
  }

  int tdo_changes_at_rise = 0;
  int tdo_en_outside_shift = 0;
  uint64_t ctx_requests = 0;

 private:
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vvdl_obs> dut_;
  std::mt19937_64 rng_;
  uint64_t now_ = 0;
  uint64_t next_clk_ = kClkPeriod / 2;
  uint64_t next_tck_ = kTckPeriod / 2 + 777;
  bool clk_high_ = false;
  bool tck_high_ = false;
  bool core_in_reset_ = true;
  bool read_start_ = false;
  bool read_active_ = false;
  uint32_t read_index_ = 0;
  uint64_t read_value_ = 0;
  struct CtxReply {
    uint64_t at;
    Snapshot snap;
  };
  std::deque<CtxReply> ctx_pending_;
  std::deque<std::pair<int, int>> tap_queue_;
  size_t tap_done_ = 0;
  int last_tdo_ = 0;

  void clock_edge() {
    Vvdl_obs& d = *dut_;
    clk_high_ = !clk_high_;
    next_clk_ += kClkPeriod / 2;
    if (!clk_high_) {
      d.clk = 0;
      d.eval();
      return;
    }

    // Inputs for the coming rising edge were set after the last one; sample handshakes now
    bool snap_take = d.obs_ctx_snap_valid && d.ctx_obs_snap_ready;
    if (snap_take) {
      Snapshot s{uint32_t(d.obs_ctx_snap_qpn), snap_serial++, {}};
      s.words = snapshot_words(s.qpn, s.serial);
      snap_issued.push_back(s);
      ctx_pending_.push_back({cycle + snap_latency, s});
      ctx_requests++;
    }
    if (d.obs_host_rd_done && !core_in_reset_) {
      if (!read_active_) error("counter read answered without a request");
      read_value_ = d.obs_host_rd_data;
      read_active_ = false;
    }
    bool snap_done_now = d.ctx_obs_snap_done;
    if (snap_done_now && !ctx_pending_.empty()) ctx_pending_.pop_front();

    // Reference: marks presented this cycle apply to a retransmission presented with them, the
    // RTO before the cause of an ACK
    if (!core_in_reset_) {
      if (d.loss_obs_mark_valid) {
        ref.cause[d.loss_obs_mark_qpn] = d.loss_obs_mark_cause;
        ref.rto_last[d.loss_obs_mark_qpn] = false;
      }
      if (sent_valid_[kSourceTmr] && sent_id_[kSourceTmr] == kEvtTimeout) ref.rto_last[sent_qpn_[kSourceTmr]] = true;
    }

    // Reference: events presented this cycle count with the class before this cycle's update
    if (!core_in_reset_ && swept_) {
      for (int s = 0; s < kNumSource; s++) {
        if (!sent_valid_[s]) continue;
        int id = s == kSourceSq && sent_id_[s] == kEvtRetx ? ref.retx_event(sent_qpn_[s]) : sent_id_[s];
        ref.event(id, sent_qpn_[s], sent_bytes_[s]);
        if (id != sent_id_[s]) retx_counted++;
      }
    }
    if (!core_in_reset_ && d.ctx_upd_valid) ref.qp_class[d.ctx_upd_qpn] = d.ctx_upd_class;

    d.clk = 1;
    d.eval();
    cycle++;
    if (!core_in_reset_) {
      core_cycles_++;
      // The counters clear for 2,048 cycles after reset, and events sent meanwhile are not counted
      swept_ = core_cycles_ >= 2048;
    } else {
      core_cycles_ = 0;
      swept_ = false;
    }
    drive_core();
  }

  uint64_t core_cycles_ = 0;
  bool swept_ = false;
  bool sent_valid_[kNumSource] = {};
  int sent_id_[kNumSource] = {};
  uint32_t sent_qpn_[kNumSource] = {};
  uint32_t sent_bytes_[kNumSource] = {};

  void drive_core() {
    Vvdl_obs& d = *dut_;
    for (int s = 0; s < kNumSource; s++) {
      bool valid = events_on && !core_in_reset_ && chance(event_rate);
      // Mostly counted events, with packets and pool marks often, and a few unused codes
      int id = below(36);
      if (chance(0.3)) id = below(2);
      if (chance(0.05)) id = kEvtPoolHigh;
      if (s == kSourceSq && chance(0.5)) id = kEvtRetx;
      if (s == kSourceTmr && chance(0.2)) id = kEvtTimeout;
      uint32_t qpn = chance(0.8) ? below(qp_spread) : below(kNumQp);
      uint32_t bytes = chance(0.5) ? below(65536) : below(300);
      sent_valid_[s] = valid;
      sent_id_[s] = id;
      sent_qpn_[s] = qpn;
      sent_bytes_[s] = bytes;
      if (valid && swept_) events_sent++;
    }
    d.txb_obs_evt_valid = sent_valid_[0];
    d.txb_obs_evt_id = sent_id_[0];
    d.txb_obs_evt_qpn = sent_qpn_[0];
    d.txb_obs_evt_bytes = sent_bytes_[0];
    d.rxp_obs_evt_valid = sent_valid_[1];
    d.rxp_obs_evt_id = sent_id_[1];
    d.rxp_obs_evt_qpn = sent_qpn_[1];
    d.rxp_obs_evt_bytes = sent_bytes_[1];
    d.rxo_obs_evt_valid = sent_valid_[2];
    d.rxo_obs_evt_id = sent_id_[2];
    d.rxo_obs_evt_qpn = sent_qpn_[2];
    d.rxo_obs_evt_bytes = sent_bytes_[2];
    d.sq_obs_evt_valid = sent_valid_[3];
    d.sq_obs_evt_id = sent_id_[3];
    d.sq_obs_evt_qpn = sent_qpn_[3];
    d.sq_obs_evt_bytes = sent_bytes_[3];
    d.tmr_obs_evt_valid = sent_valid_[4];
    d.tmr_obs_evt_id = sent_id_[4];
    d.tmr_obs_evt_qpn = sent_qpn_[4];
    d.tmr_obs_evt_bytes = sent_bytes_[4];
    d.ctx_obs_evt_valid = sent_valid_[5];
    d.ctx_obs_evt_id = sent_id_[5];
    d.ctx_obs_evt_qpn = sent_qpn_[5];
    d.ctx_obs_evt_bytes = sent_bytes_[5];

    // Retransmission marks, sent only once the context sweep is over as vdl_loss does
    d.loss_obs_mark_valid = events_on && !core_in_reset_ && core_cycles_ > 4096 && chance(0.2);
    d.loss_obs_mark_qpn = below(qp_spread);
    d.loss_obs_mark_cause = below(4);

    // Class changes on a few QPs
    // The context sends updates only once its own sweep is over
    d.ctx_upd_valid = events_on && !core_in_reset_ && core_cycles_ > 4096 && chance(0.05);
    d.ctx_upd_qpn = below(qp_spread);
    d.ctx_upd_class = below(kNumClass);
    d.ctx_upd_state = 3;
    d.ctx_init_done = !core_in_reset_ && core_cycles_ > 4096;

    // Counter read pulse
    d.host_obs_rd_valid = read_start_ && !core_in_reset_;
    d.host_obs_rd_index = read_index_;
    read_start_ = false;

    // Context snapshot stand-in
    d.ctx_obs_snap_ready = !core_in_reset_ && d.ctx_init_done && chance(snap_ready_rate);
    d.ctx_obs_snap_done = 0;
    for (int i = 0; i < 33; i++) d.ctx_obs_snap_data[i] = 0;
    if (!ctx_pending_.empty() && ctx_pending_.front().at <= cycle) {
      d.ctx_obs_snap_done = 1;
      for (int i = 0; i < 33; i++) d.ctx_obs_snap_data[i] = ctx_pending_.front().snap.words[i];
    }
  }

  void tck_edge() {
    Vvdl_obs& d = *dut_;
    tck_high_ = !tck_high_;
    next_tck_ += kTckPeriod / 2;
    if (tck_high_) {
      int before = d.tdo;
      d.tck = 1;
      d.eval();
      if (d.tdo != before) tdo_changes_at_rise++;
      if (!tap_queue_.empty()) {
        last_tdo_ = before;
        tap_queue_.pop_front();
        tap_done_++;
      }
    } else {
      d.tck = 0;
      d.eval();
      // New TMS and TDI after the falling edge, held through the next rising edge
      if (!tap_queue_.empty()) {
        d.tms = tap_queue_.front().first;
        d.tdi = tap_queue_.front().second;
      } else {
        d.tms = 0;
        d.tdi = 0;
      }
      d.eval();
    }
  }
};

using Test = std::function<bool(Bench&)>;

const std::vector<int> kReadEvents = [] {
  std::vector<int> v;
  for (int id = 0; id < 36; id++) v.push_back(id);
  v.push_back(63);
  return v;
}();

// Both resets at power-up, the TAP first so its request is low when the core leaves reset
void power_up(Bench& b) {
  b.set_core_reset(true);
  b.trst();
  b.set_core_reset(false);
  b.run(2100);
}

uint32_t counter_index(int kind, int entity, int id) { return uint32_t(kind) << 14 | uint32_t(entity) << 8 | id; }

// Every counter against the reference, with no events in flight
void check_all(Bench& b, const char* when) {
  bool saved = b.events_on;
  b.events_on = false;
  b.run(10);
  int mismatches = 0;
  for (int kind = 0; kind < 4; kind++) {
    int entities = kind == 0 ? 9 : kind == 1 ? 64 : 2;
    for (int entity = 0; entity < entities; entity++) {
      for (int id : kReadEvents) {
        uint32_t index = counter_index(kind, entity, id);
        uint64_t expect = b.ref.read(index);
        uint64_t value = b.read_counter(index, nullptr, nullptr);
        if (value != expect && mismatches++ < 5)
          b.error("%s: counter %04x reads %llu, expected %llu", when, index, static_cast<unsigned long long>(value),
                  static_cast<unsigned long long>(expect));
      }
    }
  }
  if (mismatches > 5) b.error("%s: %d counters differ", when, mismatches);
  b.events_on = saved;
}

bool test_counters(Bench& b, double rate, int spread) {
  power_up(b);
  b.qp_spread = spread;
  b.event_rate = rate;
  // Slots with repeats and QPs outside the event range
  for (int s = 0; s < kNumSlot; s++) b.ref.select[s] = b.chance(0.7) ? b.below(spread) : b.below(kNumQp);
  b.apply_select();
  b.run(4);
  b.events_on = true;
  for (int round = 0; round < 40; round++) {
    b.run(200);
    // Reads under traffic land between the values before and after them
    for (int i = 0; i < 4; i++) {
      int kind = b.below(2);
      uint32_t index = counter_index(kind, kind ? b.below(64) : b.below(8), kReadEvents[b.below(kReadEvents.size())]);
      uint64_t low = 0, high = 0;
      uint64_t value = b.read_counter(index, &low, &high);
      if (value < low || value > high)
        b.error("counter %04x read %llu under traffic, outside [%llu, %llu]", index,
                static_cast<unsigned long long>(value), static_cast<unsigned long long>(low),
                static_cast<unsigned long long>(high));
    }
  }
  check_all(b, "after traffic");
  if (b.events_sent < 1000) b.error("only %llu events sent", static_cast<unsigned long long>(b.events_sent));
  if (b.retx_counted < 100) b.error("only %llu retransmissions counted", static_cast<unsigned long long>(b.retx_counted));
  return b.errors == 0;
}

// Core reset in mid-traffic: counters restart from zero and count again after the sweep
bool test_counter_reset(Bench& b) {
  power_up(b);
  b.qp_spread = 8;
  b.event_rate = 1.0;
  b.events_on = true;
  b.run(3000);
  b.set_core_reset(true);
  b.run(3);
  b.set_core_reset(false);
  // A read in the first cycle after reset, during the sweep
  uint64_t early = b.read_counter(counter_index(0, 0, 0), nullptr, nullptr);
  if (early != 0) b.error("counter reads %llu during the sweep", static_cast<unsigned long long>(early));
  b.run(1500);
  check_all(b, "in the sweep");
  b.run(2500);
  check_all(b, "after the reset");
  return b.errors == 0;
}

uint32_t bits_value(const std::vector<int>& bits, int from, int count) {
  uint32_t v = 0;
  for (int i = 0; i < count; i++) v |= uint32_t(bits[from + i]) << i;
  return v;
}

bool is_not_ready(const std::vector<uint32_t>& w) {
  if (w[0] != 0xFFFFFFFF) return false;
  for (size_t i = 1; i < w.size(); i++)
    if (w[i]) return false;
  return true;
}

void expect_snapshot(Bench& b, const std::vector<uint32_t>& got, const Snapshot& want, const char* what) {
  if (got != want.words)
    b.error("%s: snapshot word 0 %08x, expected QP %u serial %u (%08x)", what, got[0], want.qpn, want.serial,
            want.words[0]);
}

bool test_tap(Bench& b) {
  power_up(b);

  // IDCODE after reset, then the IR capture value
  std::vector<int> id_bits = b.shift_dr(std::vector<int>(32, 0));
  if (bits_value(id_bits, 0, 32) != kIdcode) b.error("IDCODE after TRST %08x", bits_value(id_bits, 0, 32));
  uint32_t captured = b.shift_ir(kIrBypass);
  if ((captured & 3) != 1) b.error("IR capture %x", captured);

  // BYPASS, and an unknown instruction acts as BYPASS
  for (uint32_t ir : {kIrBypass, 0x3u}) {
    b.shift_ir(ir);
    std::vector<int> in = {1, 0, 1, 1, 0, 0, 1, 0, 1};
    std::vector<int> out = b.shift_dr(in);
    if (out[0] != 0) b.error("bypass (IR %x) first bit %d", ir, out[0]);
    for (size_t i = 1; i < in.size(); i++)
      if (out[i] != in[i - 1]) b.error("bypass (IR %x) bit %zu", ir, i);
  }

  // Five TMS-high clocks select IDCODE again
  b.tap_reset_tms();
  id_bits = b.shift_dr(std::vector<int>(32, 0));
  if (bits_value(id_bits, 0, 32) != kIdcode) b.error("IDCODE after a TMS reset %08x", bits_value(id_bits, 0, 32));
  b.shift_ir(kIrIdcode);
  id_bits = b.shift_dr(std::vector<int>(32, 1));
  if (bits_value(id_bits, 0, 32) != kIdcode) b.error("IDCODE by instruction %08x", bits_value(id_bits, 0, 32));

  // A snapshot, read too early and then when finished
  b.snap_latency = 3000;
  b.request_snapshot(0x2A5);
  std::vector<uint32_t> early = b.read_snapshot();
  if (!is_not_ready(early)) b.error("capture before the snapshot finished: word 0 %08x", early[0]);
  b.run(3500);
  if (b.snap_issued.size() != 1) b.error("%zu snapshot ops for one request", b.snap_issued.size());
  else expect_snapshot(b, b.read_snapshot(), b.snap_issued.back(), "first snapshot");
  // A second capture returns the same held data
  expect_snapshot(b, b.read_snapshot(), b.snap_issued.back(), "second capture");

  // TAP reset in the middle of a snapshot, with events counted throughout, then a good one
  b.qp_spread = 8;
  b.events_on = true;
  b.request_snapshot(0x111);
  b.run(200);
  b.trst();
  b.snap_latency = 50;
  b.request_snapshot(0x222);
  std::vector<uint32_t> mid = b.read_snapshot();
  if (!is_not_ready(mid)) b.error("capture after a TAP reset returned data, word 0 %08x", mid[0]);
  b.run(4000);
  if (b.snap_issued.size() != 3 || b.snap_issued[1].qpn != 0x111 || b.snap_issued[2].qpn != 0x222)
    b.error("snapshot ops after a TAP reset: %zu", b.snap_issued.size());
  else expect_snapshot(b, b.read_snapshot(), b.snap_issued[2], "after a TAP reset");
  check_all(b, "counting through a TAP reset");
  b.events_on = false;
  if (b.events_sent < 1000) b.error("only %llu events sent around the TAP reset",
                                    static_cast<unsigned long long>(b.events_sent));

  // Core reset in the middle of a snapshot
  b.snap_latency = 2000;
  b.request_snapshot(0x333);
  b.run(300);
  size_t before = b.snap_issued.size();
  b.set_core_reset(true);
  b.run(10);
  b.set_core_reset(false);
  b.snap_latency = 40;
  std::vector<uint32_t> during = b.read_snapshot();
  if (!is_not_ready(during)) b.error("capture after a core reset returned data, word 0 %08x", during[0]);
  b.run(6000);
  if (b.snap_issued.size() != before + 1 || b.snap_issued.back().qpn != 0x333)
    b.error("snapshot not retried after a core reset (%zu ops)", b.snap_issued.size() - before);
  else expect_snapshot(b, b.read_snapshot(), b.snap_issued.back(), "after a core reset");

  // A capture in each of the first tck cycles after a core reset returns the finished snapshot
  // or the not-ready pattern, never zeros
  for (int delay = 0; delay < 4; delay++) {
    b.request_snapshot(0x100 + delay);
    b.run(300);
    Snapshot want = b.snap_issued.back();
    // The capture edge leaves Capture-DR, delay + 1 tck cycles after the reset
    b.shift_ir(kIrSnapData);
    if (delay <= 1) b.tap_cycle(1, 0);  // Select-DR
    if (delay == 0) b.tap_cycle(0, 0);  // Capture-DR
    b.set_core_reset(true);
    b.run(2);
    b.set_core_reset(false);
    if (delay == 3) b.tap_cycle(0, 0);  // Run-Test/Idle
    if (delay >= 2) b.tap_cycle(1, 0);  // Select-DR
    if (delay >= 1) b.tap_cycle(0, 0);  // Capture-DR
    std::vector<int> bits;
    b.tap_cycle(0, 0);  // Shift-DR
    for (int i = 0; i < kSnapBits; i++) bits.push_back(b.tap_cycle(i + 1 == kSnapBits, 0));
    b.tap_cycle(1, 0);  // Update-DR
    b.tap_cycle(0, 0);  // Run-Test/Idle
    std::vector<uint32_t> words(33, 0);
    for (int i = 0; i < kSnapBits; i++) words[i / 32] |= uint32_t(bits[i]) << (i % 32);
    if (!is_not_ready(words) && words != want.words)
      b.error("capture %d tck after a core reset, word 0 %08x", delay, words[0]);
    b.run(4200);
  }

  // A finished snapshot is not returned once the core has been reset
  b.request_snapshot(0x0F0);
  b.run(300);
  b.set_core_reset(true);
  b.run(10);
  b.set_core_reset(false);
  b.run(100);
  std::vector<uint32_t> lost = b.read_snapshot();
  if (!is_not_ready(lost)) b.error("capture after a core reset following a snapshot, word 0 %08x", lost[0]);

  // Good snapshot after a TMS reset, and the QPN register read back
  b.run(4200);
  b.tap_reset_tms();
  b.request_snapshot(0x3FF);
  b.run(300);
  expect_snapshot(b, b.read_snapshot(), b.snap_issued.back(), "final snapshot");
  b.shift_ir(kIrSnapQpn);
  std::vector<int> qpn_bits = b.shift_dr(std::vector<int>(10, 1));
  if (bits_value(qpn_bits, 0, 10) != 0x3FF) b.error("SNAP_QPN reads %03x", bits_value(qpn_bits, 0, 10));

  if (b.tdo_changes_at_rise) b.error("tdo changed on %d rising edges of tck", b.tdo_changes_at_rise);
  return b.errors == 0;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  struct Case {
    const char* name;
    uint64_t seed;
    Test run;
  };
  std::vector<Case> cases = {
      {"counters_light", 1, [](Bench& b) { return test_counters(b, 0.3, 32); }},
      {"counters_full_rate", 2, [](Bench& b) { return test_counters(b, 1.0, 4); }},
      {"counters_wide", 3, [](Bench& b) { return test_counters(b, 0.7, 1024); }},
      {"counter_reset", 4, test_counter_reset},
      {"tap", 5, test_tap},
  };
  int passed = 0, failed = 0;
  for (const Case& c : cases) {
    if (getenv("CASE") && std::string(c.name) != getenv("CASE")) continue;
    Bench bench(c.seed);
    bool ok = c.run(bench) && bench.errors == 0;
    std::printf("%s %s\n", ok ? "PASS" : "FAIL", c.name);
    (ok ? passed : failed)++;
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
