// Unit testbench for vdl_host: AXI4-Lite driver, unit stand-ins and a completion queue reference
#include <algorithm>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vvdl_host.h"
#include "verilated.h"

namespace {

// Register map and codes from the specification
constexpr uint32_t kRegId = 0x0000;
constexpr uint32_t kRegCtrl = 0x0004;
constexpr uint32_t kRegStatus = 0x0008;
constexpr uint32_t kRegMacLo = 0x0010;
constexpr uint32_t kRegMacHi = 0x0014;
constexpr uint32_t kRegIpAddr = 0x0018;
constexpr uint32_t kRegUdpPort = 0x001C;
constexpr uint32_t kRegSqDoorbell = 0x0020;
constexpr uint32_t kRegRqDoorbell = 0x0024;
constexpr uint32_t kRegTick = 0x0028;
constexpr uint32_t kRegRtoMin = 0x002C;
constexpr uint32_t kRegRtoMax = 0x0030;
constexpr uint32_t kRegRtoInit = 0x0034;
constexpr uint32_t kRegIrqStatus = 0x0040;
constexpr uint32_t kRegIrqEnable = 0x0044;
constexpr uint32_t kRegErrQp = 0x0048;
constexpr uint32_t kRegCmdArg0 = 0x0080;
constexpr uint32_t kRegCmd = 0x0100;
constexpr uint32_t kRegCmdStatus = 0x0104;
constexpr uint32_t kRegCmdRes0 = 0x0140;
constexpr uint32_t kRegClassBase = 0x0200;
constexpr uint32_t kRegCntQpSel = 0x0400;
constexpr uint32_t kRegCntIndex = 0x0500;
constexpr uint32_t kRegCntLo = 0x0504;
constexpr uint32_t kRegCntHi = 0x0508;
constexpr uint32_t kRegCqBase = 0x1000;
constexpr uint32_t kIdValue = 0x56444C01;
constexpr uint32_t kBusy = 1u << 31;

constexpr uint32_t kCmdModify = 1, kCmdQuery = 2, kCmdRegion = 3, kCmdWriteCq = 4, kCmdPacer = 5;
constexpr uint32_t kCstOk = 0, kCstBadState = 1, kCstBadField = 2, kCstBadArg = 3, kCstBadCommand = 5;
constexpr uint32_t kOpModify = 0xC, kOpQuery = 0xD;
constexpr uint32_t kStAxiError = 7, kStCqOverflow = 8, kStRetry = 2;
constexpr int kNumCq = 64;
constexpr int kDbDepth = 64;

uint32_t reg_cq_ci(int q) { return kRegCqBase + 8 * q; }
uint32_t reg_cq_pi(int q) { return kRegCqBase + 8 * q + 4; }

// Bit access on Verilator wide values
template <typename W>
uint64_t get_bits(const W& words, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    if ((words[bit / 32] >> (bit % 32)) & 1) value |= 1ull << i;
  }
  return value;
}

template <typename W>
void set_bits(W& words, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1)
      words[bit / 32] |= mask;
    else
      words[bit / 32] &= ~mask;
  }
}

template <std::size_t N>
std::vector<uint32_t> to_words(const VlWide<N>& wide) {
  std::vector<uint32_t> out(N);
  for (std::size_t i = 0; i < N; i++) out[i] = wide[i];
  return out;
}

// Context result layout of MT_MODIFY and MT_QUERY
struct CtxResult {
  uint32_t status = 0;
  uint32_t state = 0;
  uint32_t cause = 0;
  bool drained = false;
  uint32_t next_psn = 0;
  uint32_t una = 0;
  uint32_t epsn = 0;
  uint32_t retry = 0;
  uint32_t cls = 0;
};

struct CtxRequest {
  uint32_t qpn;
  uint32_t op;
  std::vector<uint32_t> arg;
};

struct Cqe {
  int cq = 0;
  uint32_t qpn = 0;
  uint32_t opcode = 0;
  uint32_t status = 0;
  uint32_t index = 0;
  uint32_t length = 0;
  uint32_t imm = 0;
  int64_t fence = -1;  // absolute number of the fence write, -1 for none
  int source = 0;
};

struct DmaWrite {
  uint64_t number;
  bool cqe;
  uint64_t addr;
  uint32_t qpn;
  uint64_t complete_at;
  bool has_data;
};

class Bench {
 public:
  explicit Bench(uint64_t seed) : rng_(seed) {
    context_ = std::make_unique<VerilatedContext>();
    context_->randReset(2);
    dut_ = std::make_unique<Vvdl_host>(context_.get());
    dut_->clk = 0;
    dut_->rst_n = 0;
    dut_->eval();
  }

  ~Bench() { dut_->final(); }

  // Settings
  double cw_ready_rate = 1.0;
  double cw_data_rate = 1.0;
  int write_latency_min = 2;
  int write_latency_max = 30;
  double sq_db_rate = 1.0;
  double rq_db_rate = 1.0;
  double bready_rate = 1.0;
  double rready_rate = 1.0;
  double ctx_ready_rate = 1.0;
  double err_ready_rate = 1.0;
  int ctx_latency = 6;
  int tick_period = 8;
  uint64_t init_at = 20;

  int errors = 0;
  uint64_t cycle = 0;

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

  bool chance(double p) { return std::uniform_real_distribution<double>(0, 1)(rng_) < p; }
  uint32_t below(uint32_t n) { return n ? std::uniform_int_distribution<uint32_t>(0, n - 1)(rng_) : 0; }
  uint32_t word() { return static_cast<uint32_t>(rng_()); }

  // Reset control
  void reset(int cycles = 5) {
    dut_->rst_n = 0;
    dut_->eval();
    in_reset_ = true;
    clear_models();
    for (int i = 0; i < cycles; i++) step();
    // Release between edges, as the synchronizer in front of the core does
    dut_->rst_n = 1;
    in_reset_ = false;
    init_at = cycle + init_delay;
  }
  int init_delay = 20;

  // Cycle
  void step() {
    drive();
    dut_->clk = 0;
    dut_->eval();
    sample();
    dut_->clk = 1;
    dut_->eval();
    cycle++;
  }

  void run(int cycles) {
    for (int i = 0; i < cycles; i++) step();
  }

  bool run_until(const std::function<bool()>& done, int limit, const char* what) {
    for (int i = 0; i < limit; i++) {
      if (done()) return true;
      step();
    }
    error("timeout waiting for %s", what);
    return false;
  }

  // AXI4-Lite master
  struct AxiWrite {
    uint32_t addr;
    uint32_t data;
    bool done = false;
    bool addr_done = false;
    uint64_t response_at = 0;
  };
  struct AxiRead {
    uint32_t addr;
    uint32_t data = 0;
    bool done = false;
  };

  std::shared_ptr<AxiWrite> start_write(uint32_t addr, uint32_t data) {
    auto w = std::make_shared<AxiWrite>();
    w->addr = addr;
    w->data = data;
    writes_.push_back(w);
    return w;
  }

  std::shared_ptr<AxiRead> start_read(uint32_t addr) {
    auto r = std::make_shared<AxiRead>();
    r->addr = addr;
    reads_.push_back(r);
    return r;
  }

  void write(uint32_t addr, uint32_t data) {
    auto w = start_write(addr, data);
    run_until([&] { return w->done; }, 20000, "a register write response");
  }

  uint32_t read(uint32_t addr) {
    auto r = start_read(addr);
    run_until([&] { return r->done; }, 20000, "a register read");
    return r->data;
  }

  void expect_read(uint32_t addr, uint32_t expect, const char* name) {
    uint32_t value = read(addr);
    if (value != expect) error("%s (0x%04x) reads 0x%08x, expected 0x%08x", name, addr, value, expect);
  }

  // Command helper, returns the status word
  uint32_t command(uint32_t code, const std::map<int, uint32_t>& args) {
    for (auto& [index, value] : args) write(kRegCmdArg0 + 4 * index, value);
    write(kRegCmd, code);
    uint32_t status = 0;
    run_until(
        [&] {
          status = read(kRegCmdStatus);
          return !(status & kBusy);
        },
        200, "command completion");
    return status;
  }

  // Stand-in state visible to tests
  std::deque<CtxResult> ctx_answers;
  std::vector<CtxRequest> ctx_requests;
  struct QpWrite {
    uint32_t qpn;
    uint32_t mask;
    std::vector<uint32_t> arg;
  };
  std::vector<QpWrite> qp_writes;

  // SQ and RQ ring sizes (log2) of the QPs that CQEs name, as set by MODIFY_QP
  std::map<uint32_t, std::pair<int, int>> rings;
  std::vector<uint32_t> ring_qps;

  void set_rings(uint32_t qpn, int sq_log, int rq_log) {
    uint32_t mask = (sq_log ? 1u << 2 : 0) | (rq_log ? 1u << 3 : 0);
    uint32_t status = command(kCmdModify, {{0, qpn}, {1, mask}, {10, uint32_t(sq_log)}, {13, uint32_t(rq_log)}});
    if ((status & 15) != kCstOk) error("MODIFY_QP of the rings of QP %u returned %u", qpn, status & 15);
    auto& r = rings[qpn];
    if (sq_log) r.first = sq_log;
    if (rq_log) r.second = rq_log;
    if (std::find(ring_qps.begin(), ring_qps.end(), qpn) == ring_qps.end()) ring_qps.push_back(qpn);
  }

  // The CQE carries the WQE index taken modulo the size of the ring it came from
  uint32_t ring_index(const Cqe& c) const {
    auto it = rings.find(c.qpn);
    int log = it == rings.end() ? 16 : (c.source == 0 ? it->second.first : it->second.second);
    return c.index & ((1u << log) - 1);
  }
  std::vector<std::vector<uint32_t>> mpt_writes;
  std::deque<uint32_t> mpt_answers;
  int mpt_latency = 10;
  struct Pacer {
    uint32_t qpn, rate, burst;
  };
  std::vector<Pacer> pacers;
  std::vector<std::pair<uint32_t, uint32_t>> sq_doorbells;
  std::vector<std::pair<uint32_t, uint32_t>> rq_doorbells;
  std::vector<std::pair<uint32_t, uint32_t>> err_requests;
  std::deque<Cqe> sources[2];
  std::vector<Cqe> taken[2];
  bool hold_db = false;

  // Context updates to drive, one per cycle
  struct Update {
    uint32_t qpn;
    bool to_error;
    uint32_t cause;
  };
  std::deque<Update> updates;

  // Write numbering, shared by CQE writes and stand-in placement writes
  uint64_t write_number = 0;
  uint64_t writes_done = 0;
  std::deque<DmaWrite> dma_writes;
  std::deque<std::pair<uint64_t, int>> placements;  // latency requests
  std::map<uint64_t, std::vector<uint8_t>> memory;  // 32-byte lines

  // A stand-in placement write, numbered like the CQE writes
  int64_t placement(int latency) {
    placements.push_back({0, latency});
    run_until([&] { return placements.empty(); }, 1000, "placement issue");
    return int64_t(last_placement_);
  }

  // Completion queue reference
  struct CqModel {
    bool enabled = false;
    uint64_t base = 0;
    int log = 0;
    uint32_t pi = 0;        // CQEs written
    uint32_t ci = 0;        // consumer index as confirmed by a write response
    uint32_t handed = 0;    // CQEs handed to the sources
    uint32_t completed = 0; // CQE writes completed in host memory
    bool overflowed = false;
    std::deque<Cqe> expect[2];
  };
  CqModel cqs[kNumCq];

  void setup_cq(int q, uint64_t base, int log, uint32_t mod_count, uint32_t mod_time, bool irq) {
    uint32_t status = command(kCmdWriteCq, {{0, uint32_t(q)},
                                            {1, uint32_t(base)},
                                            {2, uint32_t(base >> 32)},
                                            {3, uint32_t(log)},
                                            {4, mod_count},
                                            {5, mod_time},
                                            {6, irq ? 1u : 0u}});
    if ((status & 15) != kCstOk) error("WRITE_CQ %d returned %u", q, status & 15);
    CqModel& m = cqs[q];
    m = CqModel();
    m.enabled = log != 0;
    m.base = base;
    m.log = log;
  }

  // Hand a CQE to a source; the reference queue is per CQ and source
  void post(const Cqe& cqe) {
    sources[cqe.source].push_back(cqe);
    cqs[cqe.cq].expect[cqe.source].push_back(cqe);
    cqs[cqe.cq].handed++;
  }

  bool irq_cq(int q) const { return (dut_->irq_cq >> q) & 1; }
  bool irq_err() const { return dut_->irq_err; }
  Vvdl_host* dut() { return dut_.get(); }
  bool readies_low() const {
    return !dut_->s_axil_awready && !dut_->s_axil_wready && !dut_->s_axil_arready && !dut_->host_sq_cqe_ready &&
           !dut_->host_rxo_cqe_ready && !dut_->host_dma_cw_valid && !dut_->host_ctx_req_valid &&
           !dut_->host_sq_db_valid;
  }

  uint64_t counter_value(uint32_t index) const {
    return (uint64_t(index) * 0x9E3779B97F4Aull + 0x123456789ABull) & ((1ull << 48) - 1);
  }

 private:
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vvdl_host> dut_;
  std::mt19937_64 rng_;
  bool in_reset_ = true;
  int reset_edges_ = 0;
  std::deque<std::shared_ptr<AxiWrite>> writes_;
  std::deque<std::shared_ptr<AxiRead>> reads_;
  std::shared_ptr<AxiWrite> write_wait_;
  std::shared_ptr<AxiRead> read_wait_;
  struct PendingCtx {
    uint64_t at;
    CtxResult result;
  };
  std::deque<PendingCtx> ctx_pending_;
  std::deque<std::pair<uint64_t, uint32_t>> mpt_pending_;
  std::deque<std::pair<uint64_t, uint32_t>> obs_pending_;
  uint64_t last_placement_ = 0;
  bool place_now_ = false;
  bool cw_ready_ = false;
  bool data_ready_ = false;
  std::deque<uint64_t> data_owner_;  // CQE writes waiting for their data beat

  void clear_models() {
    writes_.clear();
    reads_.clear();
    write_wait_.reset();
    read_wait_.reset();
    ctx_pending_.clear();
    mpt_pending_.clear();
    obs_pending_.clear();
    sources[0].clear();
    sources[1].clear();
    dma_writes.clear();
    data_owner_.clear();
    placements.clear();
    updates.clear();
    write_number = 0;
    writes_done = 0;
    for (auto& m : cqs) m = CqModel();
  }

  void drive() {
    Vvdl_host& d = *dut_;
    d.ctx_init_done = !in_reset_ && cycle >= init_at;
    d.tmr_tick = tick_period > 0 && (cycle % tick_period) == 0;
    d.tmr_now_ts = uint32_t(cycle);

    // AXI4-Lite requests
    if (!write_wait_ && !writes_.empty()) write_wait_ = writes_.front();
    d.s_axil_awvalid = write_wait_ && !write_wait_->addr_done;
    d.s_axil_wvalid = d.s_axil_awvalid;
    d.s_axil_awaddr = write_wait_ ? write_wait_->addr : 0;
    d.s_axil_wdata = write_wait_ ? write_wait_->data : 0;
    d.s_axil_wstrb = 0xF;
    d.s_axil_bready = chance(bready_rate);
    if (!read_wait_ && !reads_.empty()) read_wait_ = reads_.front();
    d.s_axil_arvalid = read_wait_ && !read_started_;
    d.s_axil_araddr = read_wait_ ? read_wait_->addr : 0;
    d.s_axil_rready = chance(rready_rate);

    // Context stand-in
    d.ctx_host_req_ready = chance(ctx_ready_rate);
    d.ctx_host_rsp_valid = 0;
    for (int i = 0; i < 8; i++) d.ctx_host_rsp_res[i] = 0;
    if (!ctx_pending_.empty() && ctx_pending_.front().at <= cycle) {
      const CtxResult& r = ctx_pending_.front().result;
      d.ctx_host_rsp_valid = 1;
      set_bits(d.ctx_host_rsp_res, 0, 4, r.status);
      set_bits(d.ctx_host_rsp_res, 4, 3, r.state);
      set_bits(d.ctx_host_rsp_res, 7, 4, r.cause);
      set_bits(d.ctx_host_rsp_res, 11, 1, r.drained);
      set_bits(d.ctx_host_rsp_res, 12, 24, r.next_psn);
      set_bits(d.ctx_host_rsp_res, 36, 24, r.una);
      set_bits(d.ctx_host_rsp_res, 60, 24, r.epsn);
      set_bits(d.ctx_host_rsp_res, 84, 4, r.retry);
      set_bits(d.ctx_host_rsp_res, 88, 3, r.cls);
      // Noise outside the defined fields
      set_bits(d.ctx_host_rsp_res, 100, 32, 0xFFFFFFFF);
    }
    d.ctx_host_err_ready = chance(err_ready_rate);

    d.mpt_host_wr_done = 0;
    d.mpt_host_wr_status = 0;
    if (!mpt_pending_.empty() && mpt_pending_.front().first <= cycle) {
      d.mpt_host_wr_done = 1;
      d.mpt_host_wr_status = mpt_pending_.front().second;
    }

    d.obs_host_rd_done = 0;
    d.obs_host_rd_data = 0;
    if (!obs_pending_.empty() && obs_pending_.front().first <= cycle) {
      d.obs_host_rd_done = 1;
      d.obs_host_rd_data = counter_value(obs_pending_.front().second);
    }

    d.sq_host_db_ready = !hold_db && chance(sq_db_rate);
    d.rxo_host_db_ready = !hold_db && chance(rq_db_rate);

    // Context updates
    d.ctx_upd_valid = 0;
    d.ctx_upd_to_error = 0;
    if (!updates.empty()) {
      d.ctx_upd_valid = 1;
      d.ctx_upd_qpn = updates.front().qpn;
      d.ctx_upd_to_error = updates.front().to_error;
      d.ctx_upd_err_cause = updates.front().cause;
      d.ctx_upd_state = updates.front().to_error ? 4 : 3;
    }

    // CQE sources
    drive_source(0);
    drive_source(1);

    // DMA stand-in, one new write per cycle
    place_now_ = !placements.empty();
    cw_ready_ = !place_now_ && chance(cw_ready_rate);
    d.dma_host_cw_ready = cw_ready_;
    d.dma_host_cw_seq = uint16_t(write_number);
    data_ready_ = chance(cw_data_rate);
    d.dma_host_cw_data_ready = data_ready_;
    d.dma_wr_done_seq = uint16_t(writes_done);
  }

  bool read_started_ = false;

  void drive_source(int s) {
    Vvdl_host& d = *dut_;
    bool valid = !sources[s].empty();
    Cqe c = valid ? sources[s].front() : Cqe();
    uint16_t fence = uint16_t(c.fence);
    if (s == 0) {
      d.sq_host_cqe_valid = valid;
      d.sq_host_cqe_cq = c.cq;
      d.sq_host_cqe_qpn = c.qpn;
      d.sq_host_cqe_opcode = c.opcode;
      d.sq_host_cqe_status = c.status;
      d.sq_host_cqe_wqe_index = c.index;
      d.sq_host_cqe_byte_len = c.length;
      d.sq_host_cqe_imm = c.imm;
      d.sq_host_cqe_fence = fence;
    } else {
      d.rxo_host_cqe_valid = valid;
      d.rxo_host_cqe_cq = c.cq;
      d.rxo_host_cqe_qpn = c.qpn;
      d.rxo_host_cqe_opcode = c.opcode;
      d.rxo_host_cqe_status = c.status;
      d.rxo_host_cqe_wqe_index = c.index;
      d.rxo_host_cqe_byte_len = c.length;
      d.rxo_host_cqe_imm = c.imm;
      d.rxo_host_cqe_fence = fence;
    }
  }

  void sample() {
    Vvdl_host& d = *dut_;
    if (in_reset_) {
      // Flops start random, so the check begins after the first clock edge in reset
      if (reset_edges_ > 0 && !readies_low()) error("a ready or valid is high in reset");
      reset_edges_++;
      return;
    }
    reset_edges_ = 0;

    // AXI4-Lite
    if (d.s_axil_awvalid && d.s_axil_awready) {
      if (!d.s_axil_wready) error("awready without wready");
      write_wait_->addr_done = true;
    }
    if (d.s_axil_bvalid && d.s_axil_bready) {
      if (!write_wait_ || !write_wait_->addr_done) {
        error("write response without a write");
      } else {
        write_wait_->done = true;
        on_write_done(*write_wait_);
        writes_.pop_front();
        write_wait_.reset();
      }
    }
    if (d.s_axil_arvalid && d.s_axil_arready) read_started_ = true;
    if (d.s_axil_rvalid && d.s_axil_rready) {
      if (!read_wait_ || !read_started_) {
        error("read data without a read");
      } else {
        read_wait_->data = d.s_axil_rdata;
        read_wait_->done = true;
        reads_.pop_front();
        read_wait_.reset();
        read_started_ = false;
      }
    }

    // Context
    if (d.host_ctx_req_valid && d.ctx_host_req_ready) {
      CtxRequest r;
      r.qpn = d.host_ctx_req_qpn;
      r.op = d.host_ctx_req_op;
      r.arg = to_words(d.host_ctx_req_arg);
      ctx_requests.push_back(r);
      CtxResult answer;
      if (!ctx_answers.empty()) {
        answer = ctx_answers.front();
        ctx_answers.pop_front();
      }
      ctx_pending_.push_back({cycle + ctx_latency, answer});
    }
    if (d.ctx_host_rsp_valid) ctx_pending_.pop_front();
    if (d.host_ctx_err_valid && d.ctx_host_err_ready) err_requests.push_back({d.host_ctx_err_qpn, d.host_ctx_err_cause});

    if (d.host_qp_wr_valid) {
      QpWrite q;
      q.qpn = d.host_qp_wr_qpn;
      q.mask = d.host_qp_wr_mask;
      q.arg = to_words(d.host_qp_wr_arg);
      qp_writes.push_back(q);
    }
    if (d.host_mpt_wr_valid) {
      mpt_writes.push_back(to_words(d.host_mpt_wr_arg));
      uint32_t status = 0;
      if (!mpt_answers.empty()) {
        status = mpt_answers.front();
        mpt_answers.pop_front();
      }
      mpt_pending_.push_back({cycle + mpt_latency, status});
    }
    if (d.mpt_host_wr_done) mpt_pending_.pop_front();
    if (d.host_sched_pacer_valid)
      pacers.push_back({d.host_sched_pacer_qpn, d.host_sched_pacer_rate, d.host_sched_pacer_burst});
    if (d.host_obs_rd_valid) obs_pending_.push_back({cycle + 3 + below(5), d.host_obs_rd_index});
    if (d.obs_host_rd_done) obs_pending_.pop_front();

    if (d.host_sq_db_valid && d.sq_host_db_ready) sq_doorbells.push_back({d.host_sq_db_qpn, d.host_sq_db_pi});
    if (d.host_rxo_db_valid && d.rxo_host_db_ready) rq_doorbells.push_back({d.host_rxo_db_qpn, d.host_rxo_db_pi});

    if (!updates.empty()) updates.pop_front();

    // CQE sources, checking the fence against the writes done this cycle
    for (int s = 0; s < 2; s++) {
      bool ready = s == 0 ? d.host_sq_cqe_ready : d.host_rxo_cqe_ready;
      if (!ready) continue;
      if (sources[s].empty()) {
        error("source %d ready without a CQE", s);
        continue;
      }
      Cqe c = sources[s].front();
      sources[s].pop_front();
      if (c.fence >= 0 && writes_done <= uint64_t(c.fence))
        error("CQE for CQ %d taken before its fence write %lld completed", c.cq, static_cast<long long>(c.fence));
      taken[s].push_back(c);
    }

    // DMA requests
    if (place_now_) {
      int latency = placements.front().second;
      placements.pop_front();
      last_placement_ = write_number;
      dma_writes.push_back({write_number, false, 0, 0, cycle + latency, true});
      write_number++;
    } else if (d.host_dma_cw_valid && cw_ready_) {
      uint64_t addr = d.host_dma_cw_addr;
      if (d.host_dma_cw_len != 32) error("CQE write of %u bytes", d.host_dma_cw_len);
      uint64_t latency = write_latency_min + below(write_latency_max - write_latency_min + 1);
      // Writes complete in issue order, so a later one never finishes first
      uint64_t at = cycle + latency;
      if (!dma_writes.empty() && dma_writes.back().complete_at > at) at = dma_writes.back().complete_at;
      dma_writes.push_back({write_number, true, addr, d.host_dma_cw_qpn, at, false});
      data_owner_.push_back(write_number);
      write_number++;
    }
    if (d.host_dma_cw_data_valid && data_ready_) {
      if (data_owner_.empty()) {
        error("CQE data beat without a request");
      } else {
        uint64_t number = data_owner_.front();
        data_owner_.pop_front();
        if (!d.host_dma_cw_data_last) error("CQE data beat without last");
        for (auto& w : dma_writes) {
          if (w.number != number) continue;
          w.has_data = true;
          std::vector<uint8_t> line(32);
          for (int i = 0; i < 32; i++) line[i] = uint8_t(d.host_dma_cw_data[i / 4] >> ((i % 4) * 8));
          for (int i = 8; i < 16; i++)
            if (d.host_dma_cw_data[i]) error("CQE data beyond byte 31");
          check_cqe(w.addr, line, w.qpn);
          memory[w.addr] = line;
        }
      }
    }

    // Completions in issue order
    while (!dma_writes.empty() && dma_writes.front().complete_at <= cycle && dma_writes.front().has_data) {
      const DmaWrite& w = dma_writes.front();
      if (w.cqe) {
        int q = cq_of(w.addr);
        if (q >= 0) cqs[q].completed++;
      }
      dma_writes.pop_front();
      writes_done++;
    }
  }

  void on_write_done(const AxiWrite& w) {
    if (w.addr >= kRegCqBase && w.addr < kRegCqBase + 8 * kNumCq && (w.addr & 4) == 0)
      cqs[(w.addr - kRegCqBase) / 8].ci = w.data & 0xFFFF;
  }

  int cq_of(uint64_t addr) const {
    for (int q = 0; q < kNumCq; q++) {
      const CqModel& m = cqs[q];
      if (m.enabled && addr >= m.base && addr < m.base + (32ull << m.log)) return q;
    }
    return -1;
  }

  void check_cqe(uint64_t addr, const std::vector<uint8_t>& e, uint32_t request_qpn) {
    int q = cq_of(addr);
    if (q < 0) {
      error("CQE written to 0x%llx, outside every ring", static_cast<unsigned long long>(addr));
      return;
    }
    CqModel& m = cqs[q];
    uint32_t size = 1u << m.log;
    uint64_t expect_addr = m.base + 32ull * (m.pi & (size - 1));
    if (addr != expect_addr)
      error("CQ %d CQE at 0x%llx, expected slot at 0x%llx", q, static_cast<unsigned long long>(addr),
            static_cast<unsigned long long>(expect_addr));
    uint8_t phase = ((m.pi >> m.log) & 1) ? 0 : 1;
    uint32_t qpn = e[4] | e[5] << 8 | e[6] << 16 | uint32_t(e[7]) << 24;
    uint32_t index = e[2] | e[3] << 8;
    uint32_t length = e[8] | e[9] << 8 | e[10] << 16 | uint32_t(e[11]) << 24;
    uint32_t imm = e[12] | e[13] << 8 | e[14] << 16 | uint32_t(e[15]) << 24;
    bool matched = false;
    for (int s = 0; s < 2 && !matched; s++) {
      if (m.expect[s].empty()) continue;
      const Cqe& c = m.expect[s].front();
      if (c.qpn == qpn && c.opcode == e[0] && c.status == e[1] && ring_index(c) == index && c.length == length &&
          c.imm == imm) {
        matched = true;
        m.expect[s].pop_front();
      }
    }
    if (!matched) error("CQ %d CQE (qpn %u index %u) is not the next one of either source", q, qpn, index);
    if (request_qpn != qpn) error("CQE write request names QPN %u, CQE holds %u", request_qpn, qpn);
    for (int i = 16; i < 31; i++)
      if (e[i]) error("CQ %d CQE byte %d is %u, expected 0", q, i, e[i]);
    if (e[31] != phase) error("CQ %d CQE %u phase byte %u, expected %u", q, m.pi, e[31], phase);
    m.pi++;
  }
};

using Test = std::function<bool(Bench&)>;

// Register reset values and read-back
bool test_registers(Bench& b) {
  Vvdl_host& d = *b.dut();
  b.init_delay = 400;
  b.reset();

  // Access in the first cycle after reset, during the init sweep
  b.expect_read(kRegId, kIdValue, "ID");
  b.expect_read(kRegStatus, 0, "STATUS during the sweep");
  b.expect_read(kRegCtrl, 0, "CTRL");
  b.expect_read(kRegMacLo, 0, "MAC_LO");
  b.expect_read(kRegMacHi, 0, "MAC_HI");
  b.expect_read(kRegIpAddr, 0, "IP_ADDR");
  b.expect_read(kRegUdpPort, 0x5644, "UDP_PORT");
  b.expect_read(kRegTick, 384, "TICK");
  b.expect_read(kRegRtoMin, 50, "RTO_MIN");
  b.expect_read(kRegRtoMax, 50000, "RTO_MAX");
  b.expect_read(kRegRtoInit, 1000, "RTO_INIT");
  b.expect_read(kRegIrqStatus, 0, "IRQ_STATUS");
  b.expect_read(kRegIrqEnable, 0, "IRQ_ENABLE");
  b.expect_read(kRegErrQp, 0, "ERR_QP");
  b.expect_read(kRegCmdStatus, 0, "CMD_STATUS");
  b.expect_read(kRegCntIndex, 0, "CNT_INDEX");
  for (int i = 0; i < 32; i++) b.expect_read(kRegCmdArg0 + 4 * i, 0, "CMD_ARG");
  for (int i = 0; i < 16; i++) b.expect_read(kRegCmdRes0 + 4 * i, 0, "CMD_RES");
  for (int c = 0; c < 8; c++) {
    b.expect_read(kRegClassBase + 16 * c, 0x2001, "CLASS_CFG");
    b.expect_read(kRegClassBase + 16 * c + 4, 0, "CLASS_RATE");
    b.expect_read(kRegClassBase + 16 * c + 8, 0x8000, "CLASS_POOL");
  }
  for (int i = 0; i < 64; i++) b.expect_read(kRegCntQpSel + 4 * i, i, "CNT_QP_SEL");
  for (int q = 0; q < kNumCq; q++) {
    b.expect_read(reg_cq_ci(q), 0, "CQ_CI");
    b.expect_read(reg_cq_pi(q), 0, "CQ_PI");
  }
  if (d.host_cfg_tick != 384 || d.host_cfg_rto_max != 50000 || d.host_cfg_udp_port != 0x5644)
    b.error("configuration outputs differ from the reset values");
  if (d.host_cfg_class_type != 0x5555) b.error("class types %04x after reset", d.host_cfg_class_type);
  b.run_until([&] { return b.read(kRegStatus) == 1; }, 1000, "INIT_DONE");

  // Read-back and outputs
  b.write(kRegCtrl, 0xFFFFFFFF);
  b.expect_read(kRegCtrl, 3, "CTRL");
  if (!d.host_cfg_tx_enable || !d.host_cfg_rx_enable) b.error("CTRL enables not at the outputs");
  b.write(kRegMacLo, 0x33445566);
  b.write(kRegMacHi, 0xABCD1122);
  b.expect_read(kRegMacHi, 0x1122, "MAC_HI");
  if (d.host_cfg_mac != 0x112233445566ull) b.error("MAC output %012llx", static_cast<unsigned long long>(d.host_cfg_mac));
  b.write(kRegIpAddr, 0x0A000001);
  if (d.host_cfg_ip != 0x0A000001) b.error("IP output %08x", d.host_cfg_ip);
  b.write(kRegUdpPort, 0x1234ABCD);
  b.expect_read(kRegUdpPort, 0xABCD, "UDP_PORT");
  b.write(kRegTick, 0);
  if (d.host_cfg_tick != 1) b.error("a TICK of 0 does not act as 1");
  b.write(kRegTick, 77);
  b.expect_read(kRegTick, 77, "TICK");
  b.write(kRegRtoMin, 5);
  b.write(kRegRtoMax, 6000);
  b.write(kRegRtoInit, 700);
  if (d.host_cfg_rto_min != 5 || d.host_cfg_rto_max != 6000 || d.host_cfg_rto_init != 700)
    b.error("RTO outputs %u %u %u", d.host_cfg_rto_min, d.host_cfg_rto_max, d.host_cfg_rto_init);
  for (int c = 0; c < 8; c++) {
    uint32_t cfg = b.word(), rate = b.word(), pool = b.word();
    b.write(kRegClassBase + 16 * c, cfg);
    b.write(kRegClassBase + 16 * c + 4, rate);
    b.write(kRegClassBase + 16 * c + 8, pool);
    b.expect_read(kRegClassBase + 16 * c, cfg & 0xFF03, "CLASS_CFG");
    b.expect_read(kRegClassBase + 16 * c + 4, rate, "CLASS_RATE");
    b.expect_read(kRegClassBase + 16 * c + 8, pool & 0x1FFFF, "CLASS_POOL");
    if (((d.host_cfg_class_type >> (2 * c)) & 3) != (cfg & 3) ||
        ((d.host_cfg_class_share >> (8 * c)) & 0xFF) != ((cfg >> 8) & 0xFF) ||
        get_bits(d.host_cfg_class_rate, 32 * c, 32) != rate || ((d.host_cfg_pool_resv >> (8 * c)) & 0xFF) != (pool & 0xFF) ||
        get_bits(d.host_cfg_pool_limit, 9 * c, 9) != ((pool >> 8) & 0x1FF))
      b.error("class %d outputs do not match the registers", c);
  }
  for (int i = 0; i < 64; i += 7) {
    uint32_t qpn = b.word();
    b.write(kRegCntQpSel + 4 * i, qpn);
    b.expect_read(kRegCntQpSel + 4 * i, qpn & 0x3FF, "CNT_QP_SEL");
    if (get_bits(d.host_cfg_cnt_qp_sel, 10 * i, 10) != (qpn & 0x3FF)) b.error("counter slot %d output", i);
  }
  b.write(kRegIrqEnable, 0xFF);
  b.expect_read(kRegIrqEnable, 7, "IRQ_ENABLE");

  // Unmapped and read-only addresses
  b.write(0x0054, 0x12345678);
  b.expect_read(0x0054, 0, "unmapped 0x0054");
  b.write(0x2000, 0x12345678);
  b.expect_read(0x2000, 0, "unmapped 0x2000");
  b.expect_read(0x020C, 0, "class hole");
  b.write(kRegId, 0);
  b.expect_read(kRegId, kIdValue, "ID after a write");
  b.write(kRegCmdRes0, 5);
  b.expect_read(kRegCmdRes0, 0, "CMD_RES0 after a write");
  b.expect_read(kRegSqDoorbell, 0, "SQ_DOORBELL");

  // Staging words
  uint32_t staged[32];
  for (int i = 0; i < 32; i++) {
    staged[i] = b.word();
    b.write(kRegCmdArg0 + 4 * i, staged[i]);
  }
  for (int i = 0; i < 32; i++) b.expect_read(kRegCmdArg0 + 4 * i, staged[i], "CMD_ARG");

  // Counter readout
  for (int i = 0; i < 6; i++) {
    uint32_t index = b.word() & 0xFFFF;
    b.write(kRegCntIndex, index);
    uint64_t value = b.counter_value(index);
    b.expect_read(kRegCntLo, uint32_t(value), "CNT_LO");
    b.expect_read(kRegCntHi, uint32_t(value >> 32), "CNT_HI");
    b.expect_read(kRegCntHi, uint32_t(value >> 32), "CNT_HI again");
  }
  return b.errors == 0;
}

// Interrupt status and ERR_QP
bool test_irq_status(Bench& b) {
  b.reset();
  b.run(30);
  b.write(kRegIrqEnable, 0x2);
  b.updates.push_back({12, false, 0});
  b.run(4);
  b.expect_read(kRegIrqStatus, 0, "IRQ_STATUS after a plain update");
  if (b.irq_err()) b.error("irq_err without status");
  b.updates.push_back({345, true, kStRetry});
  b.run(4);
  b.expect_read(kRegIrqStatus, 0x2, "IRQ_STATUS after an error");
  b.expect_read(kRegErrQp, 345 | kStRetry << 16, "ERR_QP");
  if (!b.irq_err()) b.error("irq_err low with QP_ERROR enabled");
  b.updates.push_back({1000, true, kStAxiError});
  b.run(4);
  b.expect_read(kRegIrqStatus, 0x6, "IRQ_STATUS after an AXI error");
  b.expect_read(kRegErrQp, 1000 | kStAxiError << 16, "ERR_QP");
  b.write(kRegIrqStatus, 0x2);
  b.expect_read(kRegIrqStatus, 0x4, "IRQ_STATUS after a clear");
  if (b.irq_err()) b.error("irq_err high with only a disabled bit set");
  b.write(kRegIrqEnable, 0x4);
  b.run(2);
  if (!b.irq_err()) b.error("irq_err low with AXI_ERROR enabled");
  b.write(kRegIrqStatus, 0x7);
  b.run(2);
  if (b.irq_err()) b.error("irq_err high after clearing");

  // An error in the cycle of the clear keeps its bit
  auto w = b.start_write(kRegIrqStatus, 0x2);
  b.run_until([&] { return w->addr_done; }, 50, "write accept");
  for (int i = 0; i < 3; i++) b.updates.push_back({7, true, kStRetry});
  b.run_until([&] { return w->done; }, 50, "write response");
  b.run(3);
  b.expect_read(kRegIrqStatus, 0x2, "QP_ERROR set around the clear");
  return b.errors == 0;
}

// Commands
uint64_t packed_field(const CtxRequest& r, int lsb, int width) { return get_bits(r.arg, lsb, width); }

bool test_commands(Bench& b) {
  b.init_delay = 300;
  b.reset();
  b.ctx_ready_rate = 0.5;

  // A command written during the init sweep waits for it
  b.write(kRegCmdArg0, 5);
  auto early = b.start_write(kRegCmd, kCmdQuery);
  b.run(150);
  if (early->done) b.error("command write answered during the init sweep");
  if (!b.ctx_requests.empty()) b.error("command started during the init sweep");
  b.run_until([&] { return early->done; }, 1000, "the held command");
  b.run_until([&] { return !(b.read(kRegCmdStatus) & kBusy); }, 100, "QUERY_QP");
  if (b.ctx_requests.size() != 1 || b.ctx_requests[0].op != kOpQuery || b.ctx_requests[0].qpn != 5)
    b.error("QUERY_QP during the sweep did not run once after it");

  // MODIFY_QP with every group
  for (int trial = 0; trial < 12; trial++) {
    std::map<int, uint32_t> args;
    for (int i = 0; i < 20; i++) args[i] = b.word();
    args[0] = b.word() & 0xFFFF;
    args[1] = b.word() & 0xFF;
    args[10] = 1 + b.below(12);
    args[13] = 1 + b.below(12);
    CtxResult answer;
    answer.status = trial % 3 == 0 ? kCstOk : (trial % 3 == 1 ? kCstBadField : kCstBadState);
    answer.state = b.below(5);
    answer.cause = b.below(12);
    answer.drained = b.chance(0.5);
    answer.next_psn = b.word() & 0xFFFFFF;
    answer.una = b.word() & 0xFFFFFF;
    answer.epsn = b.word() & 0xFFFFFF;
    answer.retry = b.below(8);
    answer.cls = b.below(8);
    b.ctx_answers.push_back(answer);
    size_t before = b.ctx_requests.size();
    size_t writes_before = b.qp_writes.size();
    uint32_t status = b.command(kCmdModify, args);
    if ((status & 15) != answer.status) b.error("MODIFY_QP status %u, context answered %u", status & 15, answer.status);
    if (b.ctx_requests.size() != before + 1) {
      b.error("MODIFY_QP made %zu context requests", b.ctx_requests.size() - before);
      continue;
    }
    const CtxRequest& r = b.ctx_requests.back();
    if (r.op != kOpModify || r.qpn != (args[0] & 0x3FF)) b.error("MODIFY_QP op %u qpn %u", r.op, r.qpn);
    struct Field {
      int lsb, width;
      uint64_t value;
      const char* name;
    } fields[] = {
        {0, 8, args[1] & 0xFF, "mask"},
        {8, 3, args[2] & 7, "state"},
        {11, 3, args[14] & 7, "MTU"},
        {14, 3, (args[14] >> 4) & 7, "class"},
        {17, 6, (args[14] >> 8) & 63, "send CQ"},
        {23, 6, (args[14] >> 16) & 63, "receive CQ"},
        {29, 2, (args[14] >> 24) & 3, "pool cap"},
        {31, 16, args[15] & 0xFFFF, "PD"},
        {47, 2, args[16] & 3, "loss mode"},
        {49, 4, (args[16] >> 4) & 15, "dupACK threshold"},
        {53, 3, (args[16] >> 8) & 7, "retry limit"},
        {56, 3, (args[16] >> 12) & 7, "RNR limit"},
        {59, 16, args[16] >> 16, "RNR delay"},
        {75, 5, args[17] & 31, "ACK count"},
        {80, 16, (args[17] >> 8) & 0xFFFF, "ACK time"},
        {96, 24, args[18] & 0xFFFFFF, "send PSN"},
        {120, 24, args[19] & 0xFFFFFF, "receive PSN"},
        {144, 1, 0, "ring size refused"},
        {145, 111, 0, "spare"},
    };
    for (const Field& f : fields) {
      int width = f.width > 64 ? 64 : f.width;
      if (packed_field(r, f.lsb, width) != f.value || (f.width > 64 && packed_field(r, f.lsb + 64, f.width - 64)))
        b.error("MODIFY_QP operand %s packed wrong", f.name);
    }
    uint32_t res0 = answer.state | answer.cause << 4 | (answer.drained ? 1u << 8 : 0);
    b.expect_read(kRegCmdRes0, res0, "RES0");
    b.expect_read(kRegCmdRes0 + 4, answer.next_psn, "RES1");
    b.expect_read(kRegCmdRes0 + 8, answer.una, "RES2");
    b.expect_read(kRegCmdRes0 + 12, answer.epsn, "RES3");
    b.expect_read(kRegCmdRes0 + 16, answer.retry | answer.cls << 4, "RES4");
    b.expect_read(kRegCmdRes0 + 20, 0, "RES5");
    bool wrote = b.qp_writes.size() == writes_before + 1;
    if (answer.status == kCstOk) {
      if (!wrote) {
        b.error("MODIFY_QP OK without a QP table write");
      } else {
        const auto& q = b.qp_writes.back();
        if (q.qpn != (args[0] & 0x3FF) || q.mask != (args[1] & 0xFF)) b.error("QP table write qpn %u mask %u", q.qpn, q.mask);
        for (int i = 0; i < 20; i++)
          if (q.arg[i] != args[i]) b.error("QP table write word %d is %08x, expected %08x", i, q.arg[i], args[i]);
      }
    } else if (b.qp_writes.size() != writes_before) {
      b.error("refused MODIFY_QP wrote the QP tables");
    }
  }

  // Ring sizes out of range, only in masked groups. The context orders this value check after
  // its state and field checks, so the host passes it along and reports the context's answer.
  const uint32_t bad_logs[] = {0, 13, 100, 0x80000001u};
  const uint32_t answers[] = {kCstBadArg, kCstBadState, kCstBadField, kCstBadArg};
  int trial = 0;
  for (uint32_t bad : bad_logs) {
    for (int group = 2; group <= 3; group++) {
      size_t writes_before = b.qp_writes.size();
      std::map<int, uint32_t> args = {{0, 9}, {1, 1u << group}, {10, 4}, {13, 4}};
      args[group == 2 ? 10 : 13] = bad;
      CtxResult answer;
      answer.status = answers[trial++ % 4];
      answer.state = 1;
      answer.next_psn = 77;
      b.ctx_answers.push_back(answer);
      uint32_t status = b.command(kCmdModify, args);
      if ((status & 15) != answer.status)
        b.error("ring log %u in group %d gave status %u, context answered %u", bad, group, status & 15, answer.status);
      if (b.ctx_requests.back().op != kOpModify || packed_field(b.ctx_requests.back(), 144, 1) != 1)
        b.error("ring log %u in group %d not marked in the modify operand", bad, group);
      if (b.qp_writes.size() != writes_before) b.error("refused ring size wrote the QP tables");
      b.expect_read(kRegCmdRes0 + 4, 77, "RES1 of a refused modify");
    }
  }
  {
    std::map<int, uint32_t> args = {{0, 9}, {1, 0x01}, {10, 0}, {13, 99}};
    b.ctx_answers.push_back(CtxResult());
    uint32_t status = b.command(kCmdModify, args);
    if ((status & 15) != kCstOk || b.ctx_requests.back().op != kOpModify ||
        packed_field(b.ctx_requests.back(), 144, 1) != 0)
      b.error("unmasked ring sizes were checked");
  }

  // QUERY_QP
  {
    CtxResult answer;
    answer.state = 3;
    answer.epsn = 0xABCDEF;
    answer.cls = 6;
    b.ctx_answers.push_back(answer);
    size_t writes_before = b.qp_writes.size();
    uint32_t status = b.command(kCmdQuery, {{0, 0x7FF}});
    if ((status & 15) != kCstOk) b.error("QUERY_QP status %u", status & 15);
    if (b.ctx_requests.back().op != kOpQuery || b.ctx_requests.back().qpn != 0x3FF) b.error("QUERY_QP request");
    b.expect_read(kRegCmdRes0, 3, "QUERY RES0");
    b.expect_read(kRegCmdRes0 + 12, 0xABCDEF, "QUERY RES3");
    b.expect_read(kRegCmdRes0 + 16, 6 << 4, "QUERY RES4");
    if (b.qp_writes.size() != writes_before) b.error("QUERY_QP wrote the QP tables");
  }

  // WRITE_REGION
  for (uint32_t answer : {kCstOk, kCstBadArg}) {
    std::map<int, uint32_t> args;
    for (int i = 0; i < 11; i++) args[i] = b.word();
    b.mpt_answers.push_back(answer);
    size_t before = b.mpt_writes.size();
    uint32_t status = b.command(kCmdRegion, args);
    if (status != answer) b.error("WRITE_REGION status %08x, expected %u", status, answer);
    if (b.mpt_writes.size() != before + 1) {
      b.error("WRITE_REGION made %zu region writes", b.mpt_writes.size() - before);
      continue;
    }
    const auto& a = b.mpt_writes.back();
    for (int i = 0; i < 11; i++)
      if (a[i] != args[i]) b.error("WRITE_REGION word %d is %08x, expected %08x", i, a[i], args[i]);
  }

  // BUSY while the region command waits, and a second command is ignored
  {
    b.mpt_latency = 100;
    b.mpt_answers.push_back(kCstOk);
    size_t before = b.mpt_writes.size();
    size_t ctx_before = b.ctx_requests.size();
    b.write(kRegCmd, kCmdRegion);
    if (!(b.read(kRegCmdStatus) & kBusy)) b.error("CMD_STATUS.BUSY low while the region command waits");
    if (!(b.read(kRegStatus) & 2)) b.error("STATUS.CMD_BUSY low while busy");
    b.write(kRegCmd, kCmdQuery);
    b.write(kRegCmd, 9);
    b.run_until([&] { return !(b.read(kRegCmdStatus) & kBusy); }, 300, "WRITE_REGION");
    b.run(20);
    if (b.mpt_writes.size() != before + 1 || b.ctx_requests.size() != ctx_before)
      b.error("a command written while busy was not ignored");
    b.expect_read(kRegCmdStatus, kCstOk, "status after ignored commands");
    b.mpt_latency = 10;
  }

  // SET_PACER, WRITE_CQ range and unknown codes
  {
    size_t before = b.pacers.size();
    uint32_t status = b.command(kCmdPacer, {{0, 0x1402}, {1, 0x180}, {2, 9000}});
    if (status != kCstOk || b.pacers.size() != before + 1) b.error("SET_PACER");
    else if (b.pacers.back().qpn != 0x002 || b.pacers.back().rate != 0x180 || b.pacers.back().burst != 9000)
      b.error("SET_PACER fields");
    b.expect_read(kRegCmdRes0, 0, "RES0 after SET_PACER");
    status = b.command(kCmdWriteCq, {{0, 3}, {3, 16}});
    if (status != kCstBadArg) b.error("WRITE_CQ log 16 gave %08x", status);
    for (uint32_t code : {0u, 6u, 7u, 15u}) {
      status = b.command(code, {});
      if (status != kCstBadCommand) b.error("command code %u gave %08x", code, status);
    }
    status = b.command(kCmdWriteCq, {{0, 3}, {1, 0x10000}, {3, 15}});
    if (status != kCstOk) b.error("WRITE_CQ log 15 gave %08x", status);
    b.expect_read(reg_cq_pi(3), 0, "CQ_PI after WRITE_CQ");
  }
  return b.errors == 0;
}

// Doorbell FIFOs
bool test_doorbells(Bench& b) {
  b.init_delay = 200;
  b.reset();

  // Held during the init sweep
  b.hold_db = true;
  auto early = b.start_write(kRegSqDoorbell, 0x00050001);
  b.run(100);
  if (early->done) b.error("doorbell answered during the init sweep");
  b.run_until([&] { return early->done; }, 500, "held doorbell");

  std::vector<std::pair<uint32_t, uint32_t>> expect_sq = {{1, 5}}, expect_rq;
  for (int i = 1; i < kDbDepth; i++) {
    uint32_t qpn = b.word() & 0x3FF, pi = b.word() & 0xFFFF;
    b.write(kRegSqDoorbell, pi << 16 | 0xFC00 | qpn);
    expect_sq.push_back({qpn, pi});
  }
  // The FIFO is full: the next write waits for room
  auto held = b.start_write(kRegSqDoorbell, 0xBEEF0123);
  expect_sq.push_back({0x123, 0xBEEF});
  b.run(200);
  if (held->done) b.error("doorbell write answered with the FIFO full");
  // Other registers are still written in order after it
  auto after = b.start_write(kRegRqDoorbell, 0x00070004);
  expect_rq.push_back({4, 7});
  b.run(20);
  if (after->done) b.error("a later write overtook the held doorbell");
  b.hold_db = false;
  b.sq_db_rate = 0.3;
  b.run_until([&] { return after->done; }, 500, "writes after the held doorbell");
  for (int i = 0; i < 200; i++) {
    uint32_t qpn = b.word() & 0x3FF, pi = b.word() & 0xFFFF;
    bool rq = b.chance(0.5);
    b.write(rq ? kRegRqDoorbell : kRegSqDoorbell, pi << 16 | qpn);
    (rq ? expect_rq : expect_sq).push_back({qpn, pi});
  }
  b.run_until([&] { return b.sq_doorbells.size() == expect_sq.size() && b.rq_doorbells.size() == expect_rq.size(); },
              5000, "doorbell delivery");
  if (b.sq_doorbells != expect_sq) b.error("SQ doorbells differ from the writes");
  if (b.rq_doorbells != expect_rq) b.error("RQ doorbells differ from the writes");
  return b.errors == 0;
}

// CQEs: ordering, fences, phase, wrap and PI
void consume(Bench& b, int q, bool arm) {
  uint32_t pi = b.read(reg_cq_pi(q)) & 0xFFFF;
  if (pi > b.cqs[q].completed) b.error("CQ %d PI %u ahead of %u completed writes", q, pi, b.cqs[q].completed);
  b.write(reg_cq_ci(q), pi | (arm ? 1u << 31 : 0));
}

// Traffic has drained once sources and writes stay empty for a while, since a CQE can sit inside
// the unit between the two.
void settle(Bench& b) {
  int quiet = 0;
  b.run_until(
      [&] {
        quiet = b.sources[0].empty() && b.sources[1].empty() && b.dma_writes.empty() ? quiet + 1 : 0;
        return quiet > 40;
      },
      50000, "CQE traffic to drain");
}

bool drain(Bench& b, const std::vector<int>& cq_list) {
  settle(b);
  for (int q : cq_list) {
    uint32_t pi = b.read(reg_cq_pi(q));
    uint32_t expect = (b.cqs[q].pi & 0xFFFF) | (b.cqs[q].overflowed ? 1u << 31 : 0);
    if (pi != expect) b.error("CQ %d PI reads %08x, expected %08x", q, pi, expect);
    for (int s = 0; s < 2; s++)
      if (!b.cqs[q].expect[s].empty()) b.error("CQ %d source %d has %zu CQEs never written", q, s, b.cqs[q].expect[s].size());
  }
  return b.errors == 0;
}

// Rings for the QPs that CQEs name, from the smallest to the largest size
void configure_rings(Bench& b) {
  b.set_rings(0, 1, 12);
  b.set_rings(1023, 12, 1);
  for (int i = 0; i < 4; i++) b.set_rings(1 + b.below(1022), 1 + b.below(12), 1 + b.below(12));
}

Cqe random_cqe(Bench& b, int q, int source) {
  Cqe c;
  c.cq = q;
  c.source = source;
  c.qpn = b.ring_qps[b.below(b.ring_qps.size())];
  c.opcode = b.below(6);
  c.status = b.below(12);
  c.index = b.below(65536);
  c.length = b.word();
  c.imm = b.word();
  c.fence = int64_t(b.writes_done) - 1;
  return c;
}

bool test_cqe_traffic(Bench& b, double backpressure) {
  b.reset();
  b.run(30);
  configure_rings(b);
  b.cw_ready_rate = 1.0 - backpressure;
  b.cw_data_rate = 1.0 - backpressure / 2;
  std::vector<int> used = {0, 1, 17, 63};
  int logs[] = {1, 3, 5, 2};
  for (size_t i = 0; i < used.size(); i++) b.setup_cq(used[i], 0x1000000ull * (i + 1) + 0x40 * i, logs[i], 1, 0, false);

  for (int round = 0; round < 400; round++) {
    // Software side, keeping every ring below full
    int q = used[b.below(used.size())];
    int source = b.below(2);
    auto& m = b.cqs[q];
    if (m.handed - m.ci < (1u << m.log) && b.sources[source].size() < 6) {
      Cqe c = random_cqe(b, q, source);
      // Some completions depend on a placement write still in flight
      if (source == 1 && b.chance(0.4)) c.fence = b.placement(5 + b.below(60));
      b.post(c);
    }
    if (b.chance(0.3)) consume(b, used[b.below(used.size())], false);
    b.run(b.below(4));
  }
  settle(b);
  for (int q : used) consume(b, q, false);
  return drain(b, used);
}

// A blocked fence on one source does not hold up the other
bool test_fence_bypass(Bench& b) {
  b.reset();
  b.run(30);
  configure_rings(b);
  b.setup_cq(4, 0x40000, 4, 1, 0, false);
  b.setup_cq(5, 0x80000, 4, 1, 0, false);
  uint64_t slow = b.placement(400);
  Cqe blocked = random_cqe(b, 4, 1);
  blocked.fence = slow;
  b.post(blocked);
  b.run(20);
  for (int i = 0; i < 3; i++) b.post(random_cqe(b, 5, 0));
  b.run(60);
  // Their writes complete behind the slow placement, as writes complete in issue order
  if (b.taken[0].size() != 3 || b.cqs[5].pi != 3) b.error("send CQEs waited behind a blocked receive CQE");
  if (b.cqs[5].completed != 0) b.error("a CQE write completed ahead of an earlier placement write");
  if (b.cqs[4].pi != 0) b.error("receive CQE written before its fence");
  if (!b.taken[1].empty()) b.error("receive CQE taken before its fence");
  return drain(b, {4, 5});
}

// MODIFY_QP to RESET and the CQEs of the QP in the CQ path. A receive CQE of the old connection
// that waits at the port for its fence when the command completes is dropped, and the receive
// CQE behind it is written. A send CQE of the QP already taken in is written before the command
// completes, so the command stays busy while the write request is held.
bool test_reset_cqe(Bench& b) {
  b.reset();
  b.run(30);
  configure_rings(b);
  b.setup_cq(6, 0x60000, 4, 1, 0, false);
  uint32_t old_qp = b.ring_qps[2];
  uint32_t other_qp = b.ring_qps[3];
  const std::map<int, uint32_t> to_reset = {{0, old_qp}, {1, 1}, {2, 0}};

  uint64_t slow = b.placement(3000);
  Cqe stale = random_cqe(b, 6, 1);
  stale.qpn = old_qp;
  stale.fence = int64_t(slow);
  b.sources[1].push_back(stale);
  Cqe next = random_cqe(b, 6, 1);
  next.qpn = other_qp;
  next.fence = int64_t(slow);
  b.post(next);
  b.run(50);
  uint32_t status = b.command(kCmdModify, to_reset);
  if ((status & 15) != kCstOk) b.error("MODIFY_QP to RESET returned %u", status & 15);
  if (!b.taken[1].empty()) b.error("receive CQE taken before its fence");
  settle(b);
  if (b.taken[1].size() != 2) b.error("%zu of 2 receive CQEs taken", b.taken[1].size());
  if (b.cqs[6].pi != 1) b.error("%u CQEs written, expected only the other QP's", b.cqs[6].pi);

  b.cw_ready_rate = 0.0;
  Cqe send = random_cqe(b, 6, 0);
  send.qpn = old_qp;
  b.post(send);
  b.run(20);
  if (b.taken[0].size() != 1) b.error("send CQE not taken");
  for (auto& [index, value] : to_reset) b.write(kRegCmdArg0 + 4 * index, value);
  b.write(kRegCmd, kCmdModify);
  b.run(400);
  if (!(b.read(kRegCmdStatus) & kBusy)) b.error("RESET completed with a CQE of the QP not written");
  b.cw_ready_rate = 1.0;
  b.run_until([&] { return !(b.read(kRegCmdStatus) & kBusy); }, 200, "command completion");
  if (b.cqs[6].completed != 2) b.error("RESET completed with %u of 2 CQE writes done", b.cqs[6].completed);
  return drain(b, {6});
}

// Doorbells and a MODIFY_QP to RESET of their QP. Doorbells written before the command are
// taken before the QP table write that restarts the rings. A doorbell of the QP written while
// the command is busy gets its write response only after the command has completed and is
// taken after that table write, and a later write waits behind it. A doorbell of another QP
// written while the command is busy goes ahead.
bool test_reset_doorbell(Bench& b) {
  b.reset();
  b.run(30);
  const uint32_t qpn = 9, other = 4;
  b.hold_db = true;
  b.write(kRegSqDoorbell, 5u << 16 | qpn);
  b.write(kRegSqDoorbell, 3u << 16 | other);
  b.write(kRegRqDoorbell, 6u << 16 | qpn);
  b.ctx_answers.push_back(CtxResult());
  size_t writes_before = b.qp_writes.size();
  for (auto& [index, value] : std::map<int, uint32_t>{{0, qpn}, {1, 1}, {2, 0}}) b.write(kRegCmdArg0 + 4 * index, value);
  b.write(kRegCmd, kCmdModify);

  // Another QP's doorbell goes ahead, the QP's own waits with everything behind it
  b.write(kRegSqDoorbell, 7u << 16 | other);
  if (!(b.read(kRegCmdStatus) & kBusy)) b.error("RESET not busy while doorbells queued before it wait");
  auto held = b.start_write(kRegSqDoorbell, 1u << 16 | 0x400 | qpn);
  auto later = b.start_write(kRegRqDoorbell, 2u << 16 | other);
  uint64_t held_at = b.cycle;
  b.run(300);
  if (b.qp_writes.size() != writes_before) b.error("QP table write before the doorbells queued ahead were taken");
  if (held->done) b.error("doorbell of the QP answered while its RESET is busy");
  if (later->done) b.error("a later write overtook the held doorbell");
  if (!(b.read(kRegCmdStatus) & kBusy)) b.error("RESET completed before the doorbells queued ahead were taken");

  // Once the units take doorbells again, the table write follows the three queued ones
  b.hold_db = false;
  b.run_until([&] { return b.qp_writes.size() > writes_before; }, 2000, "the QP table write of the RESET");
  if (b.sq_doorbells.size() != 3 || b.rq_doorbells.size() != 1)
    b.error("QP table write with %zu SQ and %zu RQ doorbells taken, expected 3 and 1", b.sq_doorbells.size(),
            b.rq_doorbells.size());
  if (held->done) b.error("held doorbell answered before the QP table write");
  uint64_t table_at = b.cycle;
  b.run_until([&] { return held->done; }, 2000, "the held doorbell");
  std::printf("- doorbell held for %llu cycles, %llu of them after the units took doorbells again and "
              "%llu after the QP table write\n",
              static_cast<unsigned long long>(b.cycle - held_at), static_cast<unsigned long long>(b.cycle - held_at - 300),
              static_cast<unsigned long long>(b.cycle - table_at));
  b.run_until([&] { return later->done; }, 2000, "the writes behind the held doorbell");
  b.run(50);
  std::vector<std::pair<uint32_t, uint32_t>> expect_sq = {{qpn, 5}, {other, 3}, {other, 7}, {qpn, 1}};
  std::vector<std::pair<uint32_t, uint32_t>> expect_rq = {{qpn, 6}, {other, 2}};
  if (b.sq_doorbells != expect_sq) b.error("SQ doorbells differ from the writes");
  if (b.rq_doorbells != expect_rq) b.error("RQ doorbells differ from the writes");
  b.expect_read(kRegCmdStatus, kCstOk, "CMD_STATUS after the RESET");

  // Other commands hold no doorbell, whatever the QP of the last RESET
  b.mpt_answers.push_back(kCstOk);
  b.mpt_latency = 200;
  b.write(kRegCmd, kCmdRegion);
  auto during_region = b.start_write(kRegSqDoorbell, 4u << 16 | qpn);
  b.run(60);
  if (!during_region->done) b.error("doorbell held while WRITE_REGION is busy");
  if (!(b.read(kRegCmdStatus) & kBusy)) b.error("WRITE_REGION not busy");
  b.run_until([&] { return !(b.read(kRegCmdStatus) & kBusy); }, 500, "WRITE_REGION");
  b.mpt_latency = 10;
  expect_sq.push_back({qpn, 4});
  b.run(50);
  if (b.sq_doorbells != expect_sq) b.error("SQ doorbells differ from the writes");

  // A refused RESET ends the hold as well
  CtxResult refused;
  refused.status = kCstBadState;
  b.ctx_answers.push_back(refused);
  b.ctx_latency = 200;
  b.write(kRegCmd, kCmdModify);
  auto after_refused = b.start_write(kRegSqDoorbell, 2u << 16 | qpn);
  b.run(100);
  if (after_refused->done) b.error("doorbell of the QP answered while its RESET is busy");
  b.run_until([&] { return after_refused->done; }, 1000, "the doorbell after a refused RESET");
  b.expect_read(kRegCmdStatus, kCstBadState, "CMD_STATUS after the refused RESET");
  if (b.qp_writes.size() != writes_before + 1) b.error("refused RESET wrote the QP tables");
  b.ctx_latency = 6;
  return b.errors == 0;
}

// Full ring: drop, overflow bit, interrupt status and error request
bool test_overflow(Bench& b) {
  b.reset();
  b.run(30);
  configure_rings(b);
  b.write(kRegIrqEnable, 1);
  b.setup_cq(9, 0x900000, 2, 1, 0, false);
  std::vector<uint32_t> qpns;
  for (int i = 0; i < 7; i++) {
    Cqe c = random_cqe(b, 9, 0);
    qpns.push_back(c.qpn);
    b.sources[c.source].push_back(c);
    if (i < 4) b.cqs[9].expect[c.source].push_back(c);
  }
  settle(b);
  b.cqs[9].overflowed = true;
  b.expect_read(reg_cq_pi(9), 4u | 1u << 31, "CQ_PI after overflow");
  b.expect_read(kRegIrqStatus, 1, "IRQ_STATUS after overflow");
  if (!b.irq_err()) b.error("irq_err low after an enabled overflow");
  if (b.err_requests.size() != 3) b.error("%zu error requests for 3 dropped CQEs", b.err_requests.size());
  for (auto& [qpn, cause] : b.err_requests)
    if (cause != kStCqOverflow) b.error("error request cause %u", cause);
  if (b.cqs[9].pi != 4) b.error("%u CQEs written to a ring of 4", b.cqs[9].pi);

  // After a consumer update the ring takes CQEs again, the overflow bit stays
  b.write(reg_cq_ci(9), 4);
  for (int i = 0; i < 3; i++) b.post(random_cqe(b, 9, 0));
  drain(b, {});
  b.expect_read(reg_cq_pi(9), 7u | 1u << 31, "CQ_PI after refill");
  // Slots 4..6 wrap to the start with the phase flipped, checked with every CQE

  // A disabled CQ drops silently
  b.setup_cq(10, 0, 0, 1, 0, false);
  b.sources[0].push_back(random_cqe(b, 10, 0));
  b.run(50);
  if (b.err_requests.size() != 3) b.error("a CQE for a disabled CQ made an error request");
  b.expect_read(reg_cq_pi(10), 0, "disabled CQ_PI");

  // Error requests wait for the context
  b.err_ready_rate = 0.0;
  b.setup_cq(11, 0xB00000, 1, 1, 0, false);
  for (int i = 0; i < 8; i++) {
    Cqe c = random_cqe(b, 11, 0);
    b.sources[0].push_back(c);
    if (i < 2) b.cqs[11].expect[0].push_back(c);
  }
  b.run(200);
  b.cqs[11].overflowed = true;
  size_t waiting = b.sources[0].size();
  if (waiting == 0) b.error("CQEs kept flowing with error requests blocked");
  b.err_ready_rate = 1.0;
  b.run(100);
  if (!b.sources[0].empty() || b.err_requests.size() != 9) b.error("%zu error requests after release", b.err_requests.size());
  return drain(b, {9, 11});
}

// Overflow requests of a QP still queued for the context when the QP is reset belong to the old
// connection and are never shown, while those of another QP are. An overflow of the QP after the
// reset is reported again.
bool test_reset_overflow(Bench& b) {
  b.reset();
  b.run(30);
  configure_rings(b);
  b.setup_cq(12, 0xC00000, 1, 1, 0, false);
  uint32_t old_qp = b.ring_qps[2];
  uint32_t other_qp = b.ring_qps[3];
  b.err_ready_rate = 0.0;
  for (int i = 0; i < 6; i++) {
    Cqe c = random_cqe(b, 12, 0);
    c.qpn = i == 3 ? other_qp : old_qp;
    b.sources[0].push_back(c);
    if (i < 2) b.cqs[12].expect[0].push_back(c);
  }
  b.run(200);
  b.cqs[12].overflowed = true;
  if (!b.sources[0].empty()) b.error("CQEs left at the port with four error requests queued");
  if (!b.err_requests.empty()) b.error("error request taken while the context refused it");

  const std::map<int, uint32_t> to_reset = {{0, old_qp}, {1, 1}, {2, 0}};
  uint32_t status = b.command(kCmdModify, to_reset);
  if ((status & 15) != kCstOk) b.error("MODIFY_QP to RESET returned %u", status & 15);
  b.err_ready_rate = 1.0;
  b.run(100);
  size_t old_count = 0;
  size_t other_count = 0;
  for (auto& [qpn, cause] : b.err_requests) {
    if (cause != kStCqOverflow) b.error("error request cause %u", cause);
    if (qpn == old_qp) old_count++;
    if (qpn == other_qp) other_count++;
  }
  if (old_count != 0) b.error("%zu overflow requests of the reset QP's old connection shown", old_count);
  if (other_count != 1) b.error("%zu of 1 overflow requests of the other QP shown", other_count);

  // The QP's next connection overflows the same ring
  Cqe again = random_cqe(b, 12, 0);
  again.qpn = old_qp;
  b.sources[0].push_back(again);
  b.run(100);
  if (b.err_requests.size() != old_count + other_count + 1 || b.err_requests.back().first != old_qp)
    b.error("overflow of the QP after its reset not reported");
  return drain(b, {12});
}

// A consumer index write meeting a CQE for a full ring. A CQE taken before the write was
// accepted sees the old index and is dropped, one taken after the write response sees the new one.
bool test_ci_race(Bench& b) {
  for (int offset = -6; offset <= 6; offset++) {
    b.reset();
    b.run(30);
    configure_rings(b);
    b.setup_cq(2, 0x20000, 1, 1, 0, false);
    b.post(random_cqe(b, 2, 0));
    b.post(random_cqe(b, 2, 0));
    drain(b, {2});
    size_t errs = b.err_requests.size();
    size_t taken = b.taken[0].size();
    Cqe c = random_cqe(b, 2, 0);
    b.cqs[2].expect[0].push_back(c);
    std::shared_ptr<Bench::AxiWrite> w;
    if (offset < 0) {
      b.sources[0].push_back(c);
      b.run(-offset);
      w = b.start_write(reg_cq_ci(2), 2);
    } else {
      w = b.start_write(reg_cq_ci(2), 2);
      b.run(offset);
      b.sources[0].push_back(c);
    }
    uint64_t accept = 0, response = 0, take = 0;
    for (int i = 0; i < 80; i++) {
      if (!accept && w->addr_done) accept = b.cycle;
      if (!response && w->done) response = b.cycle;
      if (!take && b.taken[0].size() != taken) take = b.cycle;
      b.step();
    }
    bool dropped = b.err_requests.size() != errs;
    if (!take || !response) {
      b.error("offset %d: CQE or write did not complete", offset);
      continue;
    }
    if (take > response && dropped) b.error("offset %d: CQE taken after the CI write response was dropped", offset);
    if (take < accept && !dropped) b.error("offset %d: CQE taken before the CI write was not dropped", offset);
    if (dropped) b.cqs[2].expect[0].pop_back();
    b.cqs[2].overflowed = dropped;
    drain(b, {2});
  }
  return b.errors == 0;
}

// WQE indices of wrapped rings, masked by the size of the ring each CQE came from
bool test_wqe_index(Bench& b) {
  b.reset();
  b.run(30);
  b.set_rings(7, 2, 3);
  b.set_rings(8, 12, 1);
  b.setup_cq(3, 0x30000, 10, 1, 0, false);
  auto burst = [&](uint32_t qpn, int count) {
    for (int i = 0; i < count; i++) {
      for (int source = 0; source < 2; source++) {
        Cqe c = random_cqe(b, 3, source);
        c.qpn = qpn;
        c.index = i == count - 1 ? 0xFFFF : uint32_t(i);
        b.post(c);
      }
      b.run(b.below(3));
    }
    drain(b, {3});
    consume(b, 3, false);
  };
  burst(7, 20);
  burst(8, 20);

  // A MODIFY_QP of one group leaves the other ring's size alone
  b.set_rings(7, 5, 0);
  burst(7, 40);
  b.set_rings(7, 0, 12);
  burst(7, 40);
  return drain(b, {3});
}

// Interrupt moderation by count and by time
bool test_moderation(Bench& b) {
  b.reset();
  b.tick_period = 10;
  b.run(30);
  configure_rings(b);
  b.setup_cq(20, 0x200000, 6, 4, 1000, true);
  b.setup_cq(21, 0x300000, 6, 100, 5, true);
  b.setup_cq(22, 0x400000, 6, 1, 0, false);

  // Count
  for (int i = 0; i < 3; i++) b.post(random_cqe(b, 20, 0));
  drain(b, {20});
  b.run(50);
  if (b.irq_cq(20)) b.error("CQ 20 interrupt after 3 of 4 CQEs");
  b.post(random_cqe(b, 20, 0));
  b.run_until([&] { return b.cqs[20].completed == 4; }, 500, "fourth CQE");
  b.run(4);
  if (!b.irq_cq(20)) b.error("CQ 20 interrupt low after 4 CQEs");
  b.post(random_cqe(b, 20, 1));
  b.run(60);
  if (!b.irq_cq(20)) b.error("CQ 20 interrupt fell without a re-arm");
  consume(b, 20, true);
  b.run(2);
  if (b.irq_cq(20)) b.error("CQ 20 interrupt high after the re-arm");
  for (int i = 0; i < 4; i++) b.post(random_cqe(b, 20, i % 2));
  b.run_until([&] { return b.cqs[20].completed == 9; }, 500, "CQEs after the re-arm");
  b.run(4);
  if (!b.irq_cq(20)) b.error("CQ 20 interrupt low after 4 CQEs since the re-arm");

  // Time, 5 ticks of 10 cycles
  b.post(random_cqe(b, 21, 0));
  b.run_until([&] { return b.cqs[21].completed == 1; }, 500, "CQ 21 CQE");
  uint64_t landed = b.cycle;
  b.run_until([&] { return b.irq_cq(21); }, 200, "CQ 21 time interrupt");
  uint64_t waited = b.cycle - landed;
  if (waited < 40 || waited > 70) b.error("CQ 21 interrupt %llu cycles after the CQE, expected 5 ticks", static_cast<unsigned long long>(waited));
  consume(b, 21, true);
  b.run(100);
  if (b.irq_cq(21)) b.error("CQ 21 interrupt without a new CQE");

  // Interrupt disabled
  for (int i = 0; i < 3; i++) b.post(random_cqe(b, 22, 0));
  drain(b, {22});
  b.run(20);
  if (b.irq_cq(22)) b.error("CQ 22 interrupt with its enable clear");
  for (int q = 0; q < kNumCq; q++)
    if (q != 20 && q != 21 && b.irq_cq(q)) b.error("interrupt on idle CQ %d", q);
  return drain(b, {20, 21, 22});
}

// Core reset in mid-traffic, then an access in the first cycle after it
bool test_reset(Bench& b) {
  b.reset();
  b.run(30);
  configure_rings(b);
  b.setup_cq(1, 0x10000, 8, 1, 0, true);
  b.cw_ready_rate = 0.6;
  b.hold_db = true;
  for (int i = 0; i < 40; i++) b.post(random_cqe(b, 1, i % 2));
  for (int i = 0; i < 10; i++) b.start_write(kRegSqDoorbell, i);
  b.ctx_latency = 50;
  b.start_write(kRegCmdArg0, 3);
  b.start_write(kRegCmd, kCmdQuery);
  b.run(25);

  b.reset(3);
  b.hold_db = false;
  b.ctx_latency = 6;
  // First cycle after reset: the request is already on the bus
  auto r = b.start_read(kRegTick);
  auto w = b.start_write(kRegIrqEnable, 5);
  b.run_until([&] { return r->done && w->done; }, 100, "first accesses after reset");
  if (r->data != 384) b.error("TICK read %u after reset", r->data);
  b.expect_read(kRegIrqEnable, 5, "IRQ_ENABLE written in the first cycles");
  for (int q = 0; q < kNumCq; q++)
    if (b.irq_cq(q)) b.error("CQ %d interrupt after reset", q);
  b.expect_read(reg_cq_pi(1), 0, "CQ_PI after reset");
  b.expect_read(kRegCmdStatus, 0, "CMD_STATUS after reset");
  size_t db = b.sq_doorbells.size();
  b.run(50);
  if (b.sq_doorbells.size() != db) b.error("a doorbell from before the reset came out");
  // Traffic again
  b.run_until([&] { return b.read(kRegStatus) & 1; }, 200, "INIT_DONE");
  configure_rings(b);
  b.setup_cq(1, 0x10000, 8, 1, 0, false);
  for (int i = 0; i < 10; i++) b.post(random_cqe(b, 1, i % 2));
  return drain(b, {1});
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
      {"registers", 1, test_registers},
      {"irq_status", 2, test_irq_status},
      {"commands", 3, test_commands},
      {"doorbells", 4, test_doorbells},
      {"cqe_traffic", 5, [](Bench& b) { return test_cqe_traffic(b, 0.0); }},
      {"cqe_traffic_backpressure", 6, [](Bench& b) { return test_cqe_traffic(b, 0.6); }},
      {"fence_bypass", 7, test_fence_bypass},
      {"overflow", 8, test_overflow},
      {"ci_race", 9, test_ci_race},
      {"wqe_index", 12, test_wqe_index},
      {"moderation", 10, test_moderation},
      {"reset", 11, test_reset},
      {"reset_cqe", 13, test_reset_cqe},
      {"reset_doorbell", 14, test_reset_doorbell},
      {"reset_overflow", 15, test_reset_overflow},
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
