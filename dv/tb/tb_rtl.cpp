// RTL endpoints: the verilated top, host memory (AXI4 slave), register master (AXI4-Lite) and MAC models
#include <algorithm>
#include <memory>

#include "Vvdl_tb_top.h"
#include "tb_bench.h"
#include "tb_cover.h"
#include "tb_lite.h"
#include "tb_mac.h"
#include "verilated.h"
#include "verilated_cov.h"

namespace tb {

// Pointers to one instance's ports on the wrapper
struct Ports {
  CData* rst_n;
  CData *awid, *awlen, *awsize, *awburst, *awvalid, *awready;
  QData* awaddr;
  VlWide<16>* wdata;
  QData* wstrb;
  CData *wlast, *wvalid, *wready;
  CData *bid, *bresp, *bvalid, *bready;
  CData *arid, *arlen, *arsize, *arburst, *arvalid, *arready;
  QData* araddr;
  CData *rid, *rresp, *rlast, *rvalid, *rready;
  VlWide<16>* rdata;
  SData *l_awaddr, *l_araddr;
  CData *l_awvalid, *l_awready, *l_wstrb, *l_wvalid, *l_wready, *l_bresp, *l_bvalid, *l_bready;
  CData *l_arvalid, *l_arready, *l_rresp, *l_rvalid, *l_rready;
  IData *l_wdata, *l_rdata;
  QData* irq_cq;
  CData* irq_err;
  VlWide<16>* tx_data;
  QData* tx_keep;
  CData *tx_last, *tx_valid, *tx_ready;
  VlWide<16>* rx_data;
  QData* rx_keep;
  CData *rx_last, *rx_user, *rx_valid, *rx_ready;
  CData *tck, *trst_n, *tms, *tdi, *tdo, *tdo_en;
};

#define VDL_BIND(p, top, x)                                                                              \
  do {                                                                                                   \
    p.rst_n = &top->x##rst_n;                                                                            \
    p.awid = &top->x##m_axi_awid;                                                                        \
    p.awaddr = &top->x##m_axi_awaddr;                                                                    \
    p.awlen = &top->x##m_axi_awlen;                                                                      \
    p.awsize = &top->x##m_axi_awsize;                                                                    \
    p.awburst = &top->x##m_axi_awburst;                                                                  \
    p.awvalid = &top->x##m_axi_awvalid;                                                                  \
    p.awready = &top->x##m_axi_awready;                                                                  \
    p.wdata = &top->x##m_axi_wdata;                                                                      \
    p.wstrb = &top->x##m_axi_wstrb;                                                                      \
    p.wlast = &top->x##m_axi_wlast;                                                                      \
    p.wvalid = &top->x##m_axi_wvalid;                                                                    \
    p.wready = &top->x##m_axi_wready;                                                                    \
    p.bid = &top->x##m_axi_bid;                                                                          \
    p.bresp = &top->x##m_axi_bresp;                                                                      \
    p.bvalid = &top->x##m_axi_bvalid;                                                                    \
    p.bready = &top->x##m_axi_bready;                                                                    \
    p.arid = &top->x##m_axi_arid;                                                                        \
    p.araddr = &top->x##m_axi_araddr;                                                                    \
    p.arlen = &top->x##m_axi_arlen;                                                                      \
    p.arsize = &top->x##m_axi_arsize;                                                                    \
    p.arburst = &top->x##m_axi_arburst;                                                                  \
    p.arvalid = &top->x##m_axi_arvalid;                                                                  \
    p.arready = &top->x##m_axi_arready;                                                                  \
    p.rid = &top->x##m_axi_rid;                                                                          \
    p.rdata = &top->x##m_axi_rdata;                                                                      \
    p.rresp = &top->x##m_axi_rresp;                                                                      \
    p.rlast = &top->x##m_axi_rlast;                                                                      \
    p.rvalid = &top->x##m_axi_rvalid;                                                                    \
    p.rready = &top->x##m_axi_rready;                                                                    \
    p.l_awaddr = &top->x##s_axil_awaddr;                                                                 \
    p.l_awvalid = &top->x##s_axil_awvalid;                                                               \
    p.l_awready = &top->x##s_axil_awready;                                                               \
    p.l_wdata = &top->x##s_axil_wdata;                                                                   \
    p.l_wstrb = &top->x##s_axil_wstrb;                                                                   \
    p.l_wvalid = &top->x##s_axil_wvalid;                                                                 \
    p.l_wready = &top->x##s_axil_wready;                                                                 \
    p.l_bresp = &top->x##s_axil_bresp;                                                                   \
    p.l_bvalid = &top->x##s_axil_bvalid;                                                                 \
    p.l_bready = &top->x##s_axil_bready;                                                                 \
    p.l_araddr = &top->x##s_axil_araddr;                                                                 \
    p.l_arvalid = &top->x##s_axil_arvalid;                                                               \
    p.l_arready = &top->x##s_axil_arready;                                                               \
    p.l_rdata = &top->x##s_axil_rdata;                                                                   \
    p.l_rresp = &top->x##s_axil_rresp;                                                                   \
    p.l_rvalid = &top->x##s_axil_rvalid;                                                                 \
    p.l_rready = &top->x##s_axil_rready;                                                                 \
    p.irq_cq = &top->x##irq_cq;                                                                          \
    p.irq_err = &top->x##irq_err;                                                                        \
    p.tx_data = &top->x##tx_axis_tdata;                                                                  \
    p.tx_keep = &top->x##tx_axis_tkeep;                                                                  \
    p.tx_last = &top->x##tx_axis_tlast;                                                                  \
    p.tx_valid = &top->x##tx_axis_tvalid;                                                                \
    p.tx_ready = &top->x##tx_axis_tready;                                                                \
    p.rx_data = &top->x##rx_axis_tdata;                                                                  \
    p.rx_keep = &top->x##rx_axis_tkeep;                                                                  \
    p.rx_last = &top->x##rx_axis_tlast;                                                                  \
    p.rx_user = &top->x##rx_axis_tuser;                                                                  \
    p.rx_valid = &top->x##rx_axis_tvalid;                                                                \
    p.rx_ready = &top->x##rx_axis_tready;                                                                \
    p.tck = &top->x##tck;                                                                                \
    p.trst_n = &top->x##trst_n;                                                                          \
    p.tms = &top->x##tms;                                                                                \
    p.tdi = &top->x##tdi;                                                                                \
    p.tdo = &top->x##tdo;                                                                                \
    p.tdo_en = &top->x##tdo_en;                                                                          \
  } while (0)

static void get_beat(const VlWide<16>& wide, uint8_t* bytes) {
  for (int i = 0; i < 16; i++) vdl::put_le(bytes + 4 * i, 4, wide[i]);
}
static void set_beat(VlWide<16>& wide, const uint8_t* bytes) {
  for (int i = 0; i < 16; i++) wide[i] = uint32_t(vdl::get_le(bytes + 4 * i, 4));
}

// Inputs of an instance with no endpoint behind it: held in reset and idle
static void quiet_inputs(Ports& p) {
  *p.rst_n = 0;
  *p.awready = *p.wready = *p.bvalid = *p.arready = *p.rvalid = 0;
  *p.bid = *p.bresp = *p.rid = *p.rresp = *p.rlast = 0;
  *p.l_awvalid = *p.l_wvalid = *p.l_bready = *p.l_arvalid = *p.l_rready = 0;
  *p.l_awaddr = *p.l_araddr = 0;
  *p.l_wdata = 0;
  *p.l_wstrb = 0;
  *p.tx_ready = 0;
  *p.rx_valid = *p.rx_last = *p.rx_user = 0;
  *p.rx_keep = 0;
  *p.tck = 0;
  *p.trst_n = 0;
  *p.tms = 1;
  *p.tdi = 0;
}

// Verilated top with both instances

class VerilatedTop : public ClockDriver {
 public:
  VerilatedTop(uint64_t seed, const std::string& coverage) : coverage_(coverage) {
    context_.reset(new VerilatedContext);
    context_->fatalOnError(false);
    context_->errorLimit(1000000);
    // Random values for every register and memory bit that reset does not set
    context_->randReset(2);
    context_->randSeed(int(seed % 1000000) + 1);
    // Assertions start once reset has been applied through a clock edge, since the
    // random initial state is not a reachable state
    context_->assertOn(false);
    top_.reset(new Vvdl_tb_top(context_.get()));
    Ports a{}, b{};
    Vvdl_tb_top* top = top_.get();
    VDL_BIND(a, top, a_);
    VDL_BIND(b, top, b_);
    quiet_inputs(a);
    quiet_inputs(b);

    // Reset must fall after time zero so that the asynchronous reset of every flop fires
    *a.rst_n = *b.rst_n = 1;
    top_->eval();
    *a.rst_n = *b.rst_n = 0;
    top_->eval();
  }
  ~VerilatedTop() override {
    top_->final();
#if VM_COVERAGE
    if (!coverage_.empty()) context_->coveragep()->write(coverage_.c_str());
#endif
  }
  void low() override {
    top_->clk = 0;
    top_->eval();
  }
  void high() override {
    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);
  }
  long assertion_failures() override { return context_->errorCount(); }
  void enable_assertions() override { context_->assertOn(true); }
  Vvdl_tb_top* top() { return top_.get(); }

 private:
  std::string coverage_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vvdl_tb_top> top_;
};

static VerilatedTop* g_top = nullptr;

ClockDriver* make_clock(uint64_t seed, const std::string& coverage) {
  g_top = new VerilatedTop(seed, coverage);
  return g_top;
}

// Host memory: AXI4 slave with random latency, backpressure and out-of-order reads across IDs

class AxiMemory {
 public:
  AxiMemory(vdl::Memory& memory, const PortConfig& config, vdl::Rng rng, Scoreboard& board, int side)
      : memory_(memory), config_(config), rng_(rng), board_(board), side_(side) {}

  struct ErrorRange {
    uint64_t low, high;
    bool read;
  };
  std::vector<ErrorRange> errors;
  struct SlowRange {
    uint64_t low, high, extra;
  };
  std::vector<SlowRange> slow;
  std::vector<SlowRange> slow_writes;  // extra B latency
  struct Hold {
    uint64_t low, high;
    bool read;
    bool caught = false;
    bool answered = false;
    uint64_t address = 0;
    uint64_t answered_at = 0;
    uint8_t response = 0;
  };
  std::vector<Hold> holds;
  uint64_t reads = 0, writes = 0, read_errors = 0, write_errors = 0;
  size_t peak_bursts = 0, peak_ids = 0;  // read bursts and ARIDs open at once, AR handshake to RLAST
  uint64_t peak_at = 0;

  void reset() {
    reads_.clear();
    aw_.clear();
    w_.clear();
    b_.clear();
    open_.clear();
    extent_.clear();
    current_read_ = -1;
    r_valid_ = b_valid_ = false;
    ar_hold_ = aw_hold_ = w_hold_ = false;
  }

  void answer(size_t index, uint8_t response) {
    Hold& h = holds.at(index);
    if (h.answered) return;
    h.answered = true;
    h.answered_at = now_;
    h.response = response;
    for (Read& r : reads_)
      if (r.hold == int(index)) r.ready_at = now_;
    retime_responses();
  }

  void drive(Ports& p, uint64_t cycle, bool in_reset) {
    if (in_reset) {
      *p.arready = *p.awready = *p.wready = 0;
      *p.rvalid = *p.bvalid = 0;
      return;
    }
    *p.arready = !rng_.chance(config_.stall);
    *p.awready = !rng_.chance(config_.stall);
    *p.wready = !rng_.chance(config_.stall);

    // Read data: a beat once shown stays until taken
    if (!r_valid_ && !rng_.chance(config_.stall)) {
      if (current_read_ < 0 || config_.interleave) current_read_ = pick_read(cycle);
      if (current_read_ >= 0) {
        Read& r = reads_[size_t(current_read_)];
        uint64_t beat = (r.address & ~63ull) + 64ull * uint64_t(r.next);
        uint8_t bytes[64];
        memory_.read(beat, bytes, 64);
        set_beat(*p.rdata, bytes);
        *p.rid = r.id;
        *p.rresp = r.hold >= 0 ? holds[size_t(r.hold)].response : hits(beat, beat + 64, true) ? 2 : 0;
        *p.rlast = r.next + 1 == r.beats;
        r_valid_ = true;
        if (*p.rresp) {
          read_errors++;
          cover("axi_rresp_error");
        }
      }
    }
    *p.rvalid = r_valid_;

    if (!b_valid_ && !b_.empty() && b_.front().ready_at <= cycle && !rng_.chance(config_.stall)) {
      *p.bid = b_.front().id;
      *p.bresp = b_.front().hold >= 0 ? holds[size_t(b_.front().hold)].response : b_.front().resp;
      b_valid_ = true;
    }
    *p.bvalid = b_valid_;
  }

  void sample(Ports& p, uint64_t cycle, bool in_reset) {
    if (in_reset)
      ar_hold_ = aw_hold_ = w_hold_ = false;
    else
      check_stable(p, cycle);
    ar_fire_ = *p.arvalid && *p.arready;
    aw_fire_ = *p.awvalid && *p.awready;
    w_fire_ = *p.wvalid && *p.wready;
    r_fire_ = r_valid_ && *p.rready;
    b_fire_ = b_valid_ && *p.bready;
    if (ar_fire_) ar_ = {uint8_t(*p.arid), *p.araddr, int(*p.arlen) + 1, *p.arsize, *p.arburst};
    if (aw_fire_) aw_now_ = {uint8_t(*p.awid), *p.awaddr, int(*p.awlen) + 1, *p.awsize, *p.awburst};
    if (w_fire_) {
      Beat beat;
      get_beat(*p.wdata, beat.data);
      beat.strobe = *p.wstrb;
      beat.last = *p.wlast;
      w_now_ = beat;
    }
  }

  void commit(uint64_t cycle) {
    now_ = cycle;
    if (ar_fire_) accept_read(cycle);
    if (r_fire_) {
      Read& r = reads_[size_t(current_read_)];
      r_valid_ = false;
      if (++r.next == r.beats) {
        reads_.erase(reads_.begin() + current_read_);
        current_read_ = -1;
      } else if (config_.interleave) {
        current_read_ = -1;
      }
    }
    if (aw_fire_) accept_write(cycle);
    if (w_fire_) w_.push_back(w_now_);
    if (b_fire_) {
      const Response& done = b_.front();
      if (done.hold >= 0 && holds[size_t(done.hold)].response) {
        write_errors++;
        cover("axi_bresp_error");
      }
      if (board_.write_response_hook)
        board_.write_response_hook(side_, done.address, done.length, done.requested_at, cycle);
      open_.erase(b_.front().serial);
      while (extent_.size() > 4096) extent_.erase(extent_.begin());
      b_.pop_front();
      b_valid_ = false;
    }
    apply_writes(cycle);
  }

 private:
  struct Address {
    uint8_t id;
    uint64_t address;
    int beats;
    uint8_t size;
    uint8_t burst;
  };
  struct Read {
    uint8_t id;
    uint64_t address;
    int beats;
    int next;
    uint64_t ready_at;
    int hold;
  };
  struct Write {
    uint8_t id;
    uint64_t address;
    int beats;
    int next;
    uint64_t serial;
    bool error;
    bool cq;
    std::vector<uint64_t> open_before;  // placement writes without a response when this one was issued
    uint64_t requested_at;              // AW handshake
  };
  struct Beat {
    uint8_t data[64];
    uint64_t strobe;
    bool last;
  };
  struct Response {
    uint8_t id;
    uint8_t resp;
    uint64_t ready_at;
    uint64_t serial;
    uint64_t address;
    uint64_t length;
    uint64_t requested_at;
    uint64_t own_ready;  // before waiting behind earlier responses
    int hold;
  };

  // The first armed hold of the direction that the burst touches takes it
  int catch_burst(uint64_t low, uint64_t high, bool read) {
    for (size_t i = 0; i < holds.size(); i++) {
      Hold& h = holds[i];
      if (h.caught || h.read != read || !(low < h.high && h.low < high)) continue;
      h.caught = true;
      h.address = low;
      return int(i);
    }
    return -1;
  }

  // A held response and every one behind it wait until it is answered
  void retime_responses() {
    uint64_t previous = 0;
    for (Response& r : b_) {
      uint64_t ready = r.own_ready;
      if (r.hold >= 0) {
        const Hold& h = holds[size_t(r.hold)];
        ready = h.answered ? std::max(ready, h.answered_at) : UINT64_MAX;
      }
      r.ready_at = std::max(ready, previous);
      previous = r.ready_at;
    }
  }

  bool hits(uint64_t low, uint64_t high, bool read) const {
    for (const ErrorRange& e : errors)
      if (e.read == read && low < e.high && e.low < high) return true;
    return false;
  }

  bool check_burst(const Address& a, const char* channel) {
    bool ok = true;
    uint64_t end = (a.address & ~63ull) + 64ull * uint64_t(a.beats) - 1;
    if (a.burst != 1) ok = false, VDL_ERROR("side %d %s burst type %u, expected INCR", side_, channel, a.burst);
    if (a.size != 6) ok = false, VDL_ERROR("side %d %s size %u, expected 64-byte beats", side_, channel, a.size);
    if (a.beats > 64) ok = false, VDL_ERROR("side %d %s burst of %d beats", side_, channel, a.beats);
    if ((a.address >> 12) != (end >> 12)) {
      ok = false;
      VDL_ERROR("side %d %s burst at %#llx of %d beats crosses a 4 KB boundary", side_, channel,
                (unsigned long long)a.address, a.beats);
    }
    return ok;
  }

  void accept_read(uint64_t cycle) {
    reads++;
    check_burst(ar_, "AR");
    if (reads_.size() >= 64) VDL_ERROR("side %d more than 64 reads outstanding", side_);
    if (reads_.size() >= 15) cover("axi_reads_outstanding_16");
    if (ar_.beats == 64) cover("axi_read_burst_64");
    if (((ar_.address & ~63ull) + 64ull * uint64_t(ar_.beats)) % 4096 == 0) cover("axi_read_ends_at_4k");
    if (ar_.address & 63) cover("axi_read_unaligned");
    uint64_t latency = rng_.range(config_.read_latency_min, std::max(config_.read_latency_min, config_.read_latency_max));
    for (const SlowRange& r : slow)
      if (ar_.address < r.high && r.low < ar_.address + 64ull * uint64_t(ar_.beats)) latency += r.extra;
    int hold = catch_burst(ar_.address, ar_.address + 64ull * uint64_t(ar_.beats), true);
    uint64_t ready_at = hold >= 0 ? UINT64_MAX : cycle + latency;
    reads_.push_back({ar_.id, ar_.address, std::min(ar_.beats, 64), 0, ready_at, hold});
    uint64_t ids = 0;
    for (const Read& r : reads_) ids |= 1ull << r.id;
    peak_bursts = std::max(peak_bursts, reads_.size());
    if (size_t(__builtin_popcountll(ids)) > peak_ids) {
      peak_ids = size_t(__builtin_popcountll(ids));
      peak_at = cycle;
    }
  }

  // The oldest burst of each ID may go; among those that are due, any one
  int pick_read(uint64_t cycle) {
    uint64_t seen = 0;
    std::vector<int> due;
    for (size_t i = 0; i < reads_.size(); i++) {
      uint64_t bit = 1ull << reads_[i].id;
      if (seen & bit) continue;
      seen |= bit;
      if (reads_[i].ready_at <= cycle) due.push_back(int(i));
    }
    if (due.empty()) return -1;
    int pick = due[rng_.below(due.size())];
    if (pick != due[0] && reads_[size_t(pick)].next == 0) cover("axi_read_out_of_order");
    return pick;
  }

  void accept_write(uint64_t cycle) {
    writes++;
    check_burst(aw_now_, "AW");
    if (aw_now_.id != 0) VDL_ERROR("side %d AWID %u, every write must use AWID 0", side_, aw_now_.id);
    Write w{aw_now_.id, aw_now_.address, std::min(aw_now_.beats, 64), 0, ++serial_, false,
            board_.in_cq_ring(side_, aw_now_.address), {}, cycle};
    w.open_before.assign(open_.begin(), open_.end());
    if (aw_now_.beats == 64) cover("axi_write_burst_64");
    if (!w.open_before.empty()) cover("axi_write_behind_open_response");
    if (!w.cq) open_.insert(w.serial);
    aw_.push_back(w);
  }

  void apply_writes(uint64_t cycle) {
    while (!aw_.empty() && !w_.empty()) {
      Write& w = aw_.front();
      Beat beat = w_.front();
      w_.pop_front();
      uint64_t base = (w.address & ~63ull) + 64ull * uint64_t(w.next);
      uint64_t strobe = beat.strobe;
      if (w.next == 0) {
        uint64_t below = (w.address & 63) ? ((1ull << (w.address & 63)) - 1) : 0;
        if (strobe & below) {
          VDL_ERROR("side %d WSTRB %016llx has lanes below the start address %#llx", side_,
                    (unsigned long long)strobe, (unsigned long long)w.address);
          strobe &= ~below;
        }
      }
      bool last = w.next + 1 == w.beats;
      if (w.next == 0 && (strobe & 1) == 0) cover("axi_write_unaligned_start");
      if (last && (strobe >> 63) == 0) cover("axi_write_partial_last");
      if (beat.last != last) {
        VDL_ERROR("side %d WLAST %d on beat %d of a %d-beat burst at %#llx", side_, beat.last, w.next + 1,
                  w.beats, (unsigned long long)w.address);
      }

      // Apply strobed bytes, reporting each contiguous run to the write checker
      for (int i = 0; i < 64;) {
        if (!((strobe >> i) & 1)) {
          i++;
          continue;
        }
        int j = i;
        while (j < 64 && ((strobe >> j) & 1)) j++;
        memory_.write(base + uint64_t(i), beat.data + i, size_t(j - i));
        if (!w.cq) {
          auto& e = extent_[w.serial];
          if (e.second == 0) e.first = base + uint64_t(i);
          e.second = base + uint64_t(j);
        }
        board_.on_write(side_, base + uint64_t(i), uint64_t(j - i), w.requested_at);
        i = j;
      }

      if (w.cq) check_fence(w, beat, base, strobe);
      if (hits(base, base + 64, false)) w.error = true;
      w.next++;
      if (w.next == w.beats) {
        uint64_t latency = rng_.range(1, std::max<uint64_t>(1, config_.write_latency_max));
        uint64_t end = (w.address & ~63ull) + 64ull * uint64_t(w.beats);
        for (const SlowRange& r : slow_writes)
          if (w.address < r.high && r.low < end) latency += r.extra;
        uint64_t own = cycle + latency;
        int hold = catch_burst(w.address, end, false);
        uint64_t ready = hold >= 0 ? UINT64_MAX : own;
        if (!b_.empty()) ready = std::max(ready, b_.back().ready_at);
        if (w.error) {
          write_errors++;
          cover("axi_bresp_error");
        }
        b_.push_back({w.id, uint8_t(w.error ? 2 : 0), ready, w.serial, w.address, end - w.address, w.requested_at,
                      own, hold});
        aw_.pop_front();
      }
    }
  }

  // A receive CQE is issued only after every placement write up to the last one into its
  // message has its response, which also covers every earlier message
  void check_fence(const Write& w, const Beat& beat, uint64_t base, uint64_t strobe) {
    for (int slot = 0; slot < 64; slot += 32) {
      uint8_t opcode = beat.data[slot];
      if (!((strobe >> slot) & 1) || (opcode != 4 && opcode != 5)) continue;
      uint16_t index = uint16_t(vdl::get_le(beat.data + slot + 2, 2));
      uint32_t qpn = uint32_t(vdl::get_le(beat.data + slot + 4, 4));
      const std::vector<vdl::Segment>* ranges = board_.find_receive_ranges(side_, qpn, index);
      if (!ranges) continue;
      uint64_t last = 0;
      for (auto& [serial, extent] : extent_) {
        for (const vdl::Segment& s : *ranges)
          if (extent.first < s.phys + s.length && s.phys < extent.second) last = std::max(last, serial);
      }
      for (uint64_t serial : w.open_before) {
        if (serial > last) continue;
        VDL_ERROR("side %d receive CQE (QPN %u, WQE %u) written at %#llx while placement write %llu, issued "
                  "before the last write into its message (%llu), has no response yet",
                  side_, qpn, index, (unsigned long long)(base + uint64_t(slot)), (unsigned long long)serial,
                  (unsigned long long)last);
        return;
      }
    }
  }

  // A valid held without ready must keep its payload
  void check_stable(Ports& p, uint64_t cycle) {
    (void)cycle;
    if (ar_hold_ && (!*p.arvalid || *p.araddr != ar_held_.address || *p.arlen + 1 != ar_held_.beats ||
                     *p.arid != ar_held_.id))
      VDL_ERROR("side %d AR changed or dropped before ARREADY", side_);
    if (aw_hold_ && (!*p.awvalid || *p.awaddr != aw_held_.address || *p.awlen + 1 != aw_held_.beats))
      VDL_ERROR("side %d AW changed or dropped before AWREADY", side_);
    if (w_hold_ && (!*p.wvalid || *p.wstrb != w_held_strobe_ || (*p.wdata)[0] != w_held_word_))
      VDL_ERROR("side %d W changed or dropped before WREADY", side_);
    ar_hold_ = *p.arvalid && !*p.arready;
    aw_hold_ = *p.awvalid && !*p.awready;
    w_hold_ = *p.wvalid && !*p.wready;
    ar_held_ = {uint8_t(*p.arid), *p.araddr, int(*p.arlen) + 1, 0, 0};
    aw_held_ = {uint8_t(*p.awid), *p.awaddr, int(*p.awlen) + 1, 0, 0};
    w_held_strobe_ = *p.wstrb;
    w_held_word_ = (*p.wdata)[0];
  }

  vdl::Memory& memory_;
  PortConfig config_;
  vdl::Rng rng_;
  Scoreboard& board_;
  int side_;

  std::vector<Read> reads_;
  int current_read_ = -1;
  bool r_valid_ = false, b_valid_ = false;
  std::deque<Write> aw_;
  std::deque<Beat> w_;
  std::deque<Response> b_;
  std::set<uint64_t> open_;  // placement writes without a response
  std::map<uint64_t, std::pair<uint64_t, uint64_t>> extent_;  // bytes written by each placement write
  uint64_t serial_ = 0;
  uint64_t now_ = 0;
  bool ar_fire_ = false, aw_fire_ = false, w_fire_ = false, r_fire_ = false, b_fire_ = false;
  Address ar_{}, aw_now_{};
  Beat w_now_{};
  bool ar_hold_ = false, aw_hold_ = false, w_hold_ = false;
  Address ar_held_{}, aw_held_{};
  uint64_t w_held_strobe_ = 0;
  uint32_t w_held_word_ = 0;
};

// One instance with its host memory, register master and MACs

class RtlEndpoint : public RtlEndpointBase, public PostedWrites {
 public:
  RtlEndpoint(World& world, int side, const PortConfig& config, Scoreboard& board, uint64_t seed)
      : RtlEndpointBase(world, side),
        config_(config),
        rng_(seed),
        memory_(seed * 13 + 5),
        axi_(memory_, config, rng_.fork(1), board, side) {
    Vvdl_tb_top* top = g_top->top();
    if (side == 0)
      VDL_BIND(p_, top, a_);
    else
      VDL_BIND(p_, top, b_);
    *p_.rst_n = 0;
    *p_.trst_n = 0;
    *p_.tck = 0;
    *p_.tms = 1;
    *p_.tdi = 0;
    rx_.paced = config.rx_paced;
  }

  bool is_rtl() const override { return true; }
  vdl::Memory& memory() override { return memory_; }
  bool in_reset() const override { return reset_; }
  uint64_t irq_cq() const override { return *p_.irq_cq; }
  bool irq_err() const override { return *p_.irq_err != 0; }

  void set_reset(bool asserted) override {
    reset_ = asserted;
    *p_.rst_n = asserted ? 0 : 1;
    if (asserted) {
      axi_.reset();
      rx_.reset();
      tx_active_ = false;
      tx_bytes_.clear();
      lite_.clear();
      lite_writes_.clear();
      lite_aw_sent_ = lite_w_sent_ = 0;
      lite_read_active_ = false;
    } else {
      release_pending_ = true;
      // The TAP leaves reset with the first core reset release and stays idle
      *p_.trst_n = 1;
    }
  }

  void inject_error(uint64_t low, uint64_t high, bool read) override { axi_.errors.push_back({low, high, read}); }
  void slow_reads(uint64_t low, uint64_t high, uint64_t extra) override { axi_.slow.push_back({low, high, extra}); }
  void slow_writes(uint64_t low, uint64_t high, uint64_t extra) override {
    axi_.slow_writes.push_back({low, high, extra});
  }
  int hold_next(uint64_t low, uint64_t high, bool read) override {
    axi_.holds.push_back({low, high, read});
    return int(axi_.holds.size()) - 1;
  }
  bool caught(int hold) const override { return axi_.holds.at(size_t(hold)).caught; }
  uint64_t caught_address(int hold) const override { return axi_.holds.at(size_t(hold)).address; }
  void answer(int hold, uint8_t response) override { axi_.answer(size_t(hold), response); }

  void set_tap(bool tck, bool tms, bool tdi) override {
    *p_.tck = tck;
    *p_.tms = tms;
    *p_.tdi = tdi;
  }
  void set_trst(bool asserted) override { *p_.trst_n = asserted ? 0 : 1; }
  bool tdo() const override { return *p_.tdo; }
  bool tdo_enabled() const override { return *p_.tdo_en; }

  void reg_write(uint32_t address, uint32_t value) override {
    if (reset_) {
      VDL_ERROR("side %d register write during reset", side);
      return;
    }
    lite_.push_back({true, address, value, -1});
    wait_lite();
  }
  uint32_t reg_read(uint32_t address) override {
    if (reset_) {
      VDL_ERROR("side %d register read during reset", side);
      return 0;
    }
    lite_.push_back({false, address, 0, -1});
    return wait_lite();
  }
  uint32_t reg_read_first_cycle(uint32_t address) override { return reg_read(address); }

  size_t post_write(uint32_t address, uint32_t value) override {
    if (reset_) VDL_ERROR("side %d register write during reset", side);
    PostedWrite record;
    record.address = address;
    record.data = value;
    record.queued_at = world.cycle;
    posted_.push_back(record);
    if (!reset_) lite_.push_back({true, address, value, long(posted_.size()) - 1});
    return posted_.size() - 1;
  }
  const PostedWrite& posted(size_t index) const override { return posted_.at(index); }
  size_t writes_open() const override {
    size_t queued = 0;
    for (const LiteOp& op : lite_) queued += op.write;
    return queued + lite_writes_.size();
  }

  void drive(uint64_t cycle) override {
    if (release_pending_ && !reset_) {
      release_pending_ = false;
      reset_released_at = cycle;
      if (held_valid_) rx_queue.push_front(held_frame_);
      held_valid_ = false;
    }
    axi_.drive(p_, cycle, reset_);
    drive_lite(cycle);

    // Transmit MAC: line-rate pacing through tready
    tx_pacer_.tick();
    *p_.tx_ready = !reset_ && !tx_paused && tx_pacer_.open() && !rng_.chance(config_.mac_stall);

    // Receive MAC
    rx_.tick();
    if (reset_) {
      // With nothing arriving during reset, the last frame seen before it is sent again
      if (hold_frame_for_release && (held_valid_ || !rx_queue.empty() || !last_frame_.bytes.empty())) {
        if (!rx_queue.empty())
          held_frame_ = rx_queue.back();
        else if (!held_valid_)
          held_frame_ = last_frame_;
        held_valid_ = true;
      }
      rx_queue.clear();
      *p_.rx_valid = 0;
    } else if (rx_.beat_ready(rx_queue)) {
      const Frame& f = rx_.frame();
      uint8_t bytes[64] = {};
      size_t n = rx_.beat_bytes();
      std::copy(f.bytes.begin() + long(rx_.offset()), f.bytes.begin() + long(rx_.offset() + n), bytes);
      set_beat(*p_.rx_data, bytes);
      *p_.rx_keep = n == 64 ? ~0ull : ((1ull << n) - 1);
      *p_.rx_last = rx_.last();
      *p_.rx_user = rx_.last() && f.bad_fcs;
      *p_.rx_valid = 1;
      if (rx_.offset() == 0 && cycle == reset_released_at && first_cycle_frame_at == 0) {
        first_cycle_frame_at = cycle;
        cover("frame_first_cycle_after_reset");
      }
    } else {
      *p_.rx_valid = 0;
    }
  }

  void sample(uint64_t cycle) override {
    axi_.sample(p_, cycle, reset_);
    sample_lite(cycle);

    tx_fire_ = *p_.tx_valid && *p_.tx_ready;
    if (tx_hold_ && !*p_.tx_valid && !reset_) VDL_ERROR("side %d transmit tvalid dropped before tready", side);
    tx_hold_ = *p_.tx_valid && !*p_.tx_ready && !reset_;
    if (tx_hold_) cover("mac_tx_backpressure");
    if (tx_fire_) {
      get_beat(*p_.tx_data, tx_beat_);
      tx_keep_ = *p_.tx_keep;
      tx_last_ = *p_.tx_last;
    }

    rx_fire_ = *p_.rx_valid && *p_.rx_ready;
    if (*p_.rx_valid && !*p_.rx_ready && !reset_ && cycle > reset_released_at + 3) {
      VDL_ERROR("side %d stalled the receive MAC (rx tready low)", side);
    }
    if (reset_ && cycle > 1) {
      bool quiet = !*p_.awvalid && !*p_.arvalid && !*p_.wvalid && !*p_.tx_valid && !*p_.l_awready &&
                   !*p_.l_arready && !*p_.l_wready && !*p_.rx_ready && !*p_.bready && !*p_.rready &&
                   !*p_.l_bvalid && !*p_.l_rvalid;
      if (!quiet && !reset_warned_) {
        reset_warned_ = true;
        VDL_ERROR("side %d drives a valid or ready high while rst_n is low (awvalid %d arvalid %d wvalid %d "
                  "bready %d rready %d tx tvalid %d, AXI-Lite awready %d arready %d wready %d bvalid %d "
                  "rvalid %d, rx tready %d)",
                  side, *p_.awvalid, *p_.arvalid, *p_.wvalid, *p_.bready, *p_.rready, *p_.tx_valid,
                  *p_.l_awready, *p_.l_arready, *p_.l_wready, *p_.l_bvalid, *p_.l_rvalid, *p_.rx_ready);
      }
    }
  }

  void commit(uint64_t cycle) override {
    axi_.commit(cycle);
    reads_open_peak = axi_.peak_bursts;
    read_ids_open_peak = axi_.peak_ids;
    read_ids_peak_at = axi_.peak_at;
    commit_lite(cycle);
    if (tx_fire_) take_tx_beat(cycle);
    if (rx_fire_ && rx_.advance()) {
      rx_done.push_back(rx_.frame());
      last_frame_ = rx_.frame();
    }
  }

 private:
  struct LiteOp {
    bool write;
    uint32_t address;
    uint32_t data;
    long posted;  // index in posted_, or -1 for an access that blocks the caller
  };

  uint32_t wait_lite() {
    lite_result_valid_ = false;
    world.run_until([&] { return lite_result_valid_; }, 100000, "AXI-Lite response");
    return lite_result_;
  }

  // An access starts only when nothing is open, except a posted write, which may join other open
  // writes. AW and W of each open write go out in order, one handshake at a time per channel.
  void drive_lite(uint64_t cycle) {
    if (reset_) {
      *p_.l_awvalid = *p_.l_wvalid = *p_.l_arvalid = 0;
      *p_.l_bready = *p_.l_rready = 0;
      return;
    }
    while (!lite_.empty() && !lite_read_active_) {
      const LiteOp& next = lite_.front();
      bool joins = next.write && next.posted >= 0 && lite_writes_.size() < kPostedDepth;
      for (const LiteOp& open : lite_writes_) joins = joins && open.posted >= 0;
      if (!lite_writes_.empty() && !joins) break;
      lite_op_ = next;
      lite_.pop_front();
      if (lite_op_.write) {
        lite_writes_.push_back(lite_op_);
      } else {
        lite_read_active_ = true;
        lite_ar_done_ = false;
      }
      if (cycle == reset_released_at && first_cycle_register_at == 0) {
        first_cycle_register_at = cycle;
        cover("register_first_cycle_after_reset");
      }
      if (lite_op_.posted < 0) break;
    }

    const LiteOp* address = lite_aw_sent_ < lite_writes_.size() ? &lite_writes_[lite_aw_sent_] : nullptr;
    const LiteOp* data = lite_w_sent_ < lite_writes_.size() ? &lite_writes_[lite_w_sent_] : nullptr;
    if (address && address->posted >= 0 && !posted_[size_t(address->posted)].presented_at)
      posted_[size_t(address->posted)].presented_at = cycle;
    *p_.l_awvalid = address != nullptr;
    *p_.l_awaddr = uint16_t(address ? address->address : lite_op_.address);
    *p_.l_wvalid = data != nullptr;
    *p_.l_wdata = data ? data->data : lite_op_.data;
    *p_.l_wstrb = 0xF;
    *p_.l_bready = 1;
    *p_.l_arvalid = lite_read_active_ && !lite_ar_done_;
    *p_.l_araddr = uint16_t(lite_op_.address);
    *p_.l_rready = 1;
  }

  void sample_lite(uint64_t) {
    l_aw_ = *p_.l_awvalid && *p_.l_awready;
    l_w_ = *p_.l_wvalid && *p_.l_wready;
    l_b_ = *p_.l_bvalid && *p_.l_bready;
    l_ar_ = *p_.l_arvalid && *p_.l_arready;
    l_r_ = *p_.l_rvalid && *p_.l_rready;
    if (l_b_) l_bresp_ = *p_.l_bresp;
    if (l_r_) {
      l_rresp_ = *p_.l_rresp;
      l_data_ = *p_.l_rdata;
    }
  }

  void commit_lite(uint64_t cycle) {
    if (l_aw_ && lite_aw_sent_ < lite_writes_.size()) {
      const LiteOp& op = lite_writes_[lite_aw_sent_++];
      if (op.posted >= 0) posted_[size_t(op.posted)].address_at = cycle;
    }
    if (l_w_ && lite_w_sent_ < lite_writes_.size()) {
      const LiteOp& op = lite_writes_[lite_w_sent_++];
      if (op.posted >= 0) posted_[size_t(op.posted)].data_at = cycle;
    }
    lite_ar_done_ |= l_ar_;

    // Write responses belong to the oldest open write, as AXI4-Lite has no IDs
    if (l_b_ && lite_writes_.empty()) VDL_ERROR("side %d AXI-Lite write response without a request", side);
    if (l_b_ && !lite_writes_.empty()) {
      if (!lite_aw_sent_ || !lite_w_sent_) VDL_ERROR("side %d AXI-Lite B before AW and W", side);
      LiteOp done = lite_writes_.front();
      lite_writes_.pop_front();
      lite_aw_sent_ -= lite_aw_sent_ > 0;
      lite_w_sent_ -= lite_w_sent_ > 0;
      last_write_response_at = cycle;
      if (l_bresp_ != 0) VDL_ERROR("side %d AXI-Lite write at %#x answered %u", side, done.address, l_bresp_);
      if (done.posted >= 0) {
        PostedWrite& record = posted_[size_t(done.posted)];
        record.answered = true;
        record.answered_at = cycle;
        record.response = l_bresp_;
      } else {
        lite_result_valid_ = true;
      }
    }

    if (l_r_ && !lite_read_active_) VDL_ERROR("side %d AXI-Lite read response without a request", side);
    if (l_r_ && lite_read_active_) {
      if (!lite_ar_done_) VDL_ERROR("side %d AXI-Lite R before AR", side);
      if (l_rresp_ != 0) VDL_ERROR("side %d AXI-Lite read at %#x answered %u", side, lite_op_.address, l_rresp_);
      lite_read_active_ = false;
      lite_result_ = l_data_;
      lite_result_valid_ = true;
    }
  }

  void take_tx_beat(uint64_t cycle) {
    int bytes = 0;
    while (bytes < 64 && ((tx_keep_ >> bytes) & 1)) bytes++;
    bool contiguous = bytes == 64 || (tx_keep_ >> bytes) == 0;
    if (!contiguous || bytes == 0 || (!tx_last_ && bytes != 64)) {
      VDL_ERROR("side %d transmit tkeep %016llx on a %s beat", side, (unsigned long long)tx_keep_,
                tx_last_ ? "last" : "middle");
    }
    if (!tx_active_) {
      tx_active_ = true;
      tx_first_beat_ = cycle;
    }
    tx_bytes_.insert(tx_bytes_.end(), tx_beat_, tx_beat_ + bytes);
    tx_pacer_.spend(uint64_t(bytes) + (tx_last_ ? vdl::kWireExtra : 0));
    if (tx_bytes_.size() > 4096 + vdl::kMinFrame) {
      VDL_ERROR("side %d transmit frame longer than %d bytes", side, 4096 + vdl::kMinFrame);
      tx_last_ = true;
    }
    if (tx_last_) {
      SentFrame sent;
      sent.frame.bytes = tx_bytes_;
      sent.first_beat = tx_first_beat_;
      sent.last_beat = cycle;
      tx_done.push_back(sent);
      tx_bytes_.clear();
      tx_active_ = false;
    }
  }

  PortConfig config_;
  vdl::Rng rng_;
  vdl::Memory memory_;
  AxiMemory axi_;
  Ports p_{};
  bool reset_ = true;
  bool release_pending_ = false;
  bool reset_warned_ = false;

  static constexpr size_t kPostedDepth = 16;
  std::deque<LiteOp> lite_;
  std::deque<LiteOp> lite_writes_;  // started, without a response, oldest first
  size_t lite_aw_sent_ = 0, lite_w_sent_ = 0;
  LiteOp lite_op_{};
  bool lite_read_active_ = false, lite_ar_done_ = false;
  std::vector<PostedWrite> posted_;
  bool l_aw_ = false, l_w_ = false, l_b_ = false, l_ar_ = false, l_r_ = false;
  uint8_t l_bresp_ = 0, l_rresp_ = 0;
  uint32_t l_data_ = 0;
  uint32_t lite_result_ = 0;
  bool lite_result_valid_ = false;

  LinePacer tx_pacer_;
  bool tx_fire_ = false, tx_hold_ = false, tx_last_ = false, tx_active_ = false;
  uint8_t tx_beat_[64] = {};
  uint64_t tx_keep_ = 0;
  uint64_t tx_first_beat_ = 0;
  vdl::Bytes tx_bytes_;

  RxMac rx_;
  bool rx_fire_ = false;
  Frame held_frame_, last_frame_;
  bool held_valid_ = false;
};

RtlEndpointBase* make_rtl_endpoint(World& world, int side, const PortConfig& config, Scoreboard& board,
                                   uint64_t seed) {
  if (!g_top) return nullptr;
  return new RtlEndpoint(world, side, config, board, seed);
}

}  // namespace tb
