// vdl_sq testbench with behavioural context, translation, DMA, header builder and scheduler
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vdut.h"
#include "verilated.h"

// Shared definitions the test needs, typed from the include files
namespace vdl {
const int QPS_INIT = 1, QPS_RTR = 2, QPS_RTS = 3, QPS_ERROR = 4;
const int MQ_SQ = 2, MQ_BASIC = 4;
const int ARG_SQ_BASE_LO = 8, ARG_SQ_BASE_HI = 9, ARG_SQ_LOG = 10, ARG_BASIC = 14, ARG_PD = 15;
const int OP_TX_NEW = 0, OP_TX_RETX = 1, OP_TX_VALIDATE = 2, OP_TX_RDRESP = 3;
const int GRANT_NEW = 0, GRANT_RETX = 1, GRANT_RDRESP = 2;
const int ACCESS_LOCAL_READ = 1, ACCESS_REMOTE_READ = 4;
const int WOP_SEND = 0, WOP_WRITE = 1, WOP_WRITE_IMM = 2, WOP_READ = 3;
const int COP_SEND = 0, COP_WRITE = 1, COP_WRITE_IMM = 2, COP_READ = 3;
const int ST_OK = 0, ST_FLUSH = 1, ST_LOCAL_PROTECTION = 6;
const int FLAG_ACK_REQ = 1, FLAG_RETX = 2;
const int OPC_SEND_FIRST = 0x00, OPC_SEND_MIDDLE = 0x01, OPC_SEND_LAST = 0x02,
          OPC_SEND_ONLY = 0x03, OPC_WRITE_FIRST = 0x06, OPC_WRITE_MIDDLE = 0x07,
          OPC_WRITE_LAST = 0x08, OPC_WRITE_LAST_IMM = 0x09, OPC_WRITE_ONLY = 0x0A,
          OPC_WRITE_ONLY_IMM = 0x0B, OPC_READ_REQ = 0x0C, OPC_READ_RESP_FIRST = 0x0D,
          OPC_READ_RESP_MIDDLE = 0x0E, OPC_READ_RESP_LAST = 0x0F, OPC_READ_RESP_ONLY = 0x10;
const int FRAME_EXTRA = 106 + 4 + 24;
const uint32_t PSN_MASK = 0xFFFFFF;
const uint32_t WINDOW = 128;
}  // namespace vdl

static long g_errors = 0;
static bool g_trace = false;
#define TRACE(...)                  \
  do {                              \
    if (g_trace) {                  \
      std::printf(__VA_ARGS__);     \
      std::printf("\n");            \
    }                               \
  } while (0)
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

// Wide signal access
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
// a is before b in the window sense
static bool psn_before(uint32_t a, uint32_t b) {
  uint32_t d = psn_diff(b, a);
  return d != 0 && d < 0x800000;
}

static const uint64_t kPhysOffset = 0x100000000000ull;
// Translations of odd region epochs land this far above those of even ones
static const uint64_t kEpochAlias = 0x010000000000ull;

struct Wqe {
  int op;
  uint32_t length;
  uint64_t laddr;
  uint32_t lkey;
  uint32_t imm;
  uint64_t raddr;
  uint32_t rkey;
};

// One packet as the specification says it must leave
struct Packet {
  uint32_t wqe;
  int opcode;
  int flags;
  uint32_t offset;
  uint32_t msg_len;
  uint32_t pay_len;
  uint32_t msn;
  uint64_t raddr;
  uint32_t rkey;
  uint32_t imm;
  uint64_t laddr;
  bool last;
  bool read;
  uint32_t count;       // PSNs the packet takes
  uint32_t psn_offset;  // from the QP's first PSN
  uint64_t sink;
  uint32_t sink_key;
};

// One READ response the responder owes
struct Response {
  uint32_t psn;
  int opcode;
  uint32_t offset;
  uint32_t msg_len;
  uint32_t pay_len;
  uint64_t source;
  uint64_t sink;
  uint32_t sink_key;
  uint32_t echo_ts;
};

// A READ request as the receive side hands it over
struct ReadJob {
  int qpn;
  uint32_t psn;
  uint32_t count;
  uint64_t addr;
  uint32_t key;
  uint32_t offset;
  uint32_t msg_len;
  uint64_t sink;
  uint32_t sink_key;
  uint32_t ts;
};

struct Sent {
  Packet packet;
  uint32_t psn;
};

struct Qp {
  int qpn = 0;
  int mtu_code = 2;
  int log = 4;
  uint64_t base = 0;
  int cq = 0;
  int cls = 0;
  uint32_t pd = 0;
  std::vector<Wqe> posted;
  std::vector<uint32_t> first_psn;  // PSN offset of each WQE's first packet
  std::vector<uint32_t> psn_count;
  std::vector<uint32_t> fence;      // write sequence number reported for a READ
  uint32_t psn_total = 0;
  uint32_t ops_ok = 0;
  std::vector<Packet> packets;  // every packet in order
  uint32_t messages = 0;
  uint32_t sr_messages = 0;
  uint32_t next_packet = 0;  // next new packet expected on the wire
  uint32_t completed = 0;
  uint32_t doorbell_pi = 0;
  bool doorbell_due = false;
  // context model
  int state = vdl::QPS_RTS;
  uint32_t psn_start = 0;
  uint32_t next_psn = 0;
  uint32_t una = 0;
  uint32_t msn_next = 0;
  uint32_t sr_next = 0;
  uint32_t cur_msn = 0;
  uint32_t cur_sr = 0;
  std::set<uint32_t> acked_ahead;
  std::set<uint32_t> retx_marks;
  std::map<uint32_t, Sent> sent;
  std::map<uint32_t, uint32_t> stamp;
  std::deque<long> response_ops;  // cycles of the passed READ-response ops not yet handed over
  std::set<uint32_t> lost;
  // responder
  uint32_t resp_psn = 0x800000;
  std::deque<Response> responses;
  long responses_sent = 0;
  // scheduler stand-in view
  bool prep_new = false;
  bool prep_retx = false;
  bool prep_rdresp = false;
  bool held = false;
  uint64_t charged = 0;
  uint64_t expected_charge = 0;
  bool errored = false;
  uint32_t error_una = 0;
  long retransmitted = 0;
  // error timed against one of the QP's own new-packet results
  uint32_t gap_ops = 0;   // passed new-packet ops before the error is armed, 0 for none
  int gap_error = 0;      // error update, cycles after that op's result
  int gap_doorbell = 0;   // repeated doorbell, cycles after that op's result
  long gap_error_at = -1;
  long gap_doorbell_at = -1;
  long drained_at = -1;   // cycle the send side reported the QP drained
};

struct Config {
  std::string name;
  int qps = 1;
  int wqes = 40;
  int mtu = -1;        // -1: random per QP
  int ops = 1;         // 1 WRITE only, 3 SEND/WRITE/WRITE_IMM, 4 also READ, 5 mostly READ
  int ring_log = 4;
  uint32_t max_len = 9000;
  double busy = 0.0;   // probability that a ready is held low
  double loss = 0.0;   // chance a first transmission is lost
  int error_at = -1;   // cycle at which QP 0 moves to error
  uint32_t seed = 1;
  long cycles = 400000;
  double ignore_window = 0.0;  // chance the scheduler stand-in grants a closed window
  int ack_delay = 200;         // longest ACK delay
  long reset_at = -1;          // core reset for three cycles from here
  int bad_qp = -1;             // QP index whose translations fail after the first WQEs
  double min_rate = 0.0;       // packets per cycle the busy phase must reach
  // Go-back cases: every QP fills its window, then all of it is marked at once
  int go_back = 0;             // PSNs marked per QP, 0 for the ordinary cases
  uint32_t min_len = 0;        // shortest WQE, so the window spans few messages
  int middle_ack = 0;          // PSNs an ACK covers in the middle of the marked range
  bool cumulative = false;     // that ACK moves UNA past them instead of SACKing them
  int frame_cycles = 0;        // cycles each frame takes on the wire, 0 for a fast stand-in
  int pl_latency = 0;          // longest payload read latency, 0 for 2 to 40 cycles
  double time_ratio = 1.25;    // go-back time over the time of as many new packets
  bool remark = false;         // mark each PSN again as soon as its first step takes it
  int read_jobs = 0;           // READ requests answered by the QPs
  double job_release = 0.0;    // chance a reservation is handed back unused
  long rewrite_every = 0;      // cycles between region rewrites, 0 for none
  bool gap = false;            // every QP goes to error next to a result of its own
  bool refresh = false;        // two resends of two messages go stale while their grants wait
  bool covered = false;        // a resend fails translation after an ACK has covered its PSN
  bool setup_again = false;    // QP 0's SQ is set up again on a new ring while its first WQE read
                               // is held
  int hold_read = 0;           // cycles the first payload read of QP 0 after cycle 3000 is held,
                               // with QP 0 sent to error 200 cycles after that read
};

static const double kMinBeatRate = 0.8;  // payload beats per cycle when they set the pace

class Bench {
 public:
  explicit Bench(const Config& cfg) : cfg_(cfg), rng_(cfg.seed) {
    ctx_ = std::make_unique<VerilatedContext>();
    dut_ = std::make_unique<Vdut>(ctx_.get());
  }

  int run();

 private:
  bool chance(double p) { return std::uniform_real_distribution<double>(0, 1)(rng_) < p; }
  int range(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng_); }
  bool ready_now() { return !chance(cfg_.busy); }

  void clear_inputs();
  void step();
  void setup_qps();
  void post_wqes();
  void build_packets(Qp& qp, uint32_t index);
  void drive();
  void sample();
  void go_back_drive();
  void go_back_sample();
  void go_back_report();
  void refresh_drive();
  void refresh_report();
  void update_ctx_queue(Qp& qp, bool to_error);
  void ack_advance(Qp& qp);
  bool done();

  Config cfg_;
  std::mt19937_64 rng_;
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vdut> dut_;
  long cycle_ = 0;
  std::vector<Qp> qps_;
  std::map<uint64_t, uint8_t> memory_;

  // host configuration pulses
  std::deque<int> cfg_queue_;
  // context
  struct CtxRsp {
    long due;
    int qpn;
    int op;
    bool ok;
    int tag;
    uint32_t psn;
    uint32_t ts;
    uint32_t msn;
    uint32_t sr_msn;
  };
  std::deque<CtxRsp> ctx_rsp_;
  struct Upd {
    int qpn;
    bool to_error;
    int state = -1;  // the model's state unless given
  };
  std::deque<Upd> upd_;
  struct Ack {
    long due;
    int qpn;
    uint32_t psn;
  };
  std::deque<Ack> acks_;
  struct Fence {
    long due;
    int qpn;
    uint32_t psn;
    uint32_t wqe;
  };
  std::deque<Fence> fences_;
  uint32_t fence_seq_ = 0;
  // translation
  struct MptRsp {
    long due;
    int tag;
    bool ok;
    uint64_t pa0;
    uint32_t len0;
    uint64_t pa1;
  };
  std::vector<MptRsp> mpt_rsp_;
  // WQE reads
  struct WqeRead {
    long due;
    uint64_t addr;
    int beats;
  };
  std::deque<WqeRead> wqe_reads_;
  int beat_ = 0;
  // payload reads
  struct PlRead {
    uint64_t addr;
    uint32_t len;
    int qpn;
  };
  std::deque<PlRead> pl_seen_;
  std::deque<PlRead> pl_expected_;
  // payload beats, returned in read order, and frames leaving the stand-in header builder
  struct PlReturn {
    PlRead read;
    long due;
    int beats;
    int taken;
    int passed;
    int tag;
    int epoch;
    bool held;
  };
  std::deque<PlReturn> pl_returns_;
  std::deque<long> frames_due_;
  std::deque<int> frames_due_qpns_;
  std::deque<int> frames_waiting_qpns_;
  long held_fetch_at_ = -1;  // cycle the held WQE read was issued
  long setup_at_ = -1;       // cycle QP 0 is set up again on a new ring
  bool setup_done_ = false;
  long hold_at_ = -1;       // cycle the held payload read was issued
  long held_back_at_ = -1;  // cycle its last beat was taken
  long pl_discarded_ = 0;
  long busy_beats_ = 0;
  long last_frame_due_ = 0;
  std::deque<int> frames_waiting_;  // payload segments each handed-over frame still waits for
  // region rewrites: drain the translations, flip, then wait for the old reads
  int region_epoch_ = 0;
  bool rewrite_draining_ = false;
  long rewrite_flip_ = -1;
  long rewrites_done_ = 0;
  long stale_reads_ = 0;
  long grants_total_ = 0;
  long grant_ops_ = 0;
  // scheduler stand-in
  int grants_out_ = 0;
  long last_grant_ = -10;
  bool db_taken_ = false;
  long epoch_ = 0;
  uint32_t bad_key_ = 0;
  long protection_errors_ = 0;
  long busy_start_ = -1;
  long busy_packets_ = 0;
  // results
  long descriptors_ = 0;
  long cqes_ = 0;
  long refused_ = 0;
  // go-back cases
  struct GoBack {
    long doorbell = -1;           // first doorbell taken
    long new_last = -1;           // the go_back-th new packet left
    long new_count = 0;
    long retx_last = -1;
    long retx_count = 0;
    std::set<uint32_t> marked;    // PSNs marked by the go-back
    std::set<uint32_t> covered;   // PSNs the middle ACK covered
    std::set<uint32_t> messages;  // WQEs the go-back touched
    long covered_late = 0;        // covered PSNs resent after the ACK was processed
    std::set<uint32_t> remarked;  // PSNs marked again while being prepared
    long takes = 0;               // PSNs taken by retransmit ops during the go-back
    std::set<uint32_t> taken;     // and those PSNs
  };
  std::map<int, GoBack> go_;
  int go_phase_ = 0;  // 0 new packets, 1 go-back, 2 ACKs released
  long go_mark_ = -1;
  long go_ack_at_ = -1;
  long go_quiet_ = 0;
  long go_rereads_ = 0;
  uint32_t go_una_target_ = 0;  // UNA after a cumulative middle ACK
  long go_una_at_ = -1;         // cycle its context update was driven
  long go_offer_start_ = -1;    // cycle the waiting descriptor was first offered
  std::map<uint32_t, long> go_validated_;  // PSN and cycle its validation result was driven
  std::deque<Ack> held_acks_;
  long clipped_ = 0;
  // refresh case: 0 new packets, 1 marked with grants held, 2 rewrite, 3 grants open, 4 ACKs
  int refresh_phase_ = 0;
  long refresh_at_ = 0;
  long refresh_quiet_ = 0;
  long refresh_xlates_ = 0;  // payload translations between the marks and the rewrite
  std::set<uint32_t> refresh_marked_;
  // covered case: 0 new packets, 1 marked, 2 ACKs released, and reports dropped as covered
  int covered_phase_ = 0;
  long covered_quiet_ = 0;
  long covered_drops_ = 0;
  long covered_reports_ = 0;
  void covered_drive();
  // READ-response jobs
  std::deque<ReadJob> jobs_waiting_;
  struct JobDelivery {
    long due;
    bool release;
    ReadJob job;
  };
  std::deque<JobDelivery> jobs_due_;
  long jobs_made_ = 0;
  long responses_ = 0;
  void make_read_job();
  long reads_of(int qpn) const {
    long reads = 0;
    for (const PlReturn& r : pl_returns_) reads += r.read.qpn == qpn;
    return reads;
  }
};

void Bench::clear_inputs() {
  Vdut* d = dut_.get();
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
  d->host_sq_cqe_ready = 0;
  d->ctx_sq_err_ready = 0;
  d->ctx_sq_req_ready = 0;
  d->ctx_sq_rsp_valid = 0;
  d->ctx_sq_rsp_qpn = 0;
  d->ctx_sq_rsp_op = 0;
  d->ctx_sq_rsp_ok = 0;
  clear_wide(d->ctx_sq_rsp_res);
  d->ctx_sq_rsp_tag = 0;
  d->ctx_upd_valid = 0;
  d->ctx_upd_qpn = 0;
  d->ctx_upd_state = 0;
  d->ctx_upd_class = 0;
  d->ctx_upd_window_open = 0;
  d->ctx_upd_retx_pending = 0;
  d->ctx_upd_una = 0;
  d->ctx_upd_next_psn = 0;
  d->ctx_upd_epsn = 0;
  d->ctx_upd_to_error = 0;
  d->ctx_upd_err_cause = 0;
  d->sched_sq_grant_valid = 0;
  d->sched_sq_grant_qpn = 0;
  d->sched_sq_grant_kind = 0;
  d->dma_sq_wqe_ready = 0;
  d->dma_sq_wqe_rd_valid = 0;
  clear_wide(d->dma_sq_wqe_rd_data);
  d->dma_sq_wqe_rd_first = 0;
  d->dma_sq_wqe_rd_last = 0;
  d->dma_sq_wqe_rd_err = 0;
  d->dma_sq_wqe_rd_tag = 0;
  d->dma_sq_pl_ready = 0;
  d->dma_wr_done_seq = 0;
  d->mpt_sq_req_ready = 0;
  d->mpt_sq_rsp_valid = 0;
  d->mpt_sq_rsp_tag = 0;
  d->mpt_sq_rsp_ok = 0;
  d->mpt_sq_rsp_status = 0;
  d->mpt_sq_rsp_pa0 = 0;
  d->mpt_sq_rsp_len0 = 0;
  d->mpt_sq_rsp_pa1 = 0;
  d->txb_sq_desc_ready = 0;
  d->dma_sq_pl_rd_valid = 0;
  clear_wide(d->dma_sq_pl_rd_data);
  d->dma_sq_pl_rd_first = 0;
  d->dma_sq_pl_rd_last = 0;
  d->dma_sq_pl_rd_err = 0;
  d->dma_sq_pl_rd_tag = 0;
  d->txb_sq_pl_rd_ready = 0;
  d->txb_obs_evt_valid = 0;
  d->txb_obs_evt_id = 0;
  d->rxo_sq_rdjob_reserve = 0;
  d->rxo_sq_rdjob_release = 0;
  d->rxo_sq_rdjob_valid = 0;
  d->rxo_sq_rdfence_valid = 0;
}

void Bench::setup_qps() {
  qps_.resize(cfg_.qps);
  for (int i = 0; i < cfg_.qps; i++) {
    Qp& qp = qps_[i];
    qp.qpn = (i * 37 + 5) % 1024;
    qp.mtu_code = cfg_.mtu >= 0 ? cfg_.mtu : range(0, 4);
    qp.log = cfg_.ring_log;
    qp.base = 0x200000000ull + (uint64_t)i * 0x100000ull;
    qp.cq = range(0, 63);
    qp.cls = range(0, 7);
    qp.pd = range(1, 0xFFFF);
    // Some QPs start just below the PSN wrap
    qp.psn_start = (i % 3 == 0) ? (0xFFFFFF - range(0, 40)) : range(0, 0xFFFFFF);
    qp.next_psn = qp.psn_start;
    qp.una = qp.psn_start;
    if (cfg_.gap) {
      // The context sends the update of a later pass after the result of the op, so the error
      // lands 1 to 3 cycles after the result, and the extra doorbell from 2 before to 3 after
      // it, so that some event of the QP meets the cycles between the result and its issued
      // event.
      qp.gap_ops = range(3, 40);
      qp.gap_error = range(1, 3);
      qp.gap_doorbell = range(-2, 3);
    }
    cfg_queue_.push_back(i);
  }
}

void Bench::build_packets(Qp& qp, uint32_t index) {
  const Wqe& w = qp.posted[index];
  uint32_t mtu = 256u << qp.mtu_code;
  uint32_t units = w.length == 0 ? 1 : (w.length + mtu - 1) / mtu;
  bool read = w.op == vdl::WOP_READ;
  bool sr = w.op == vdl::WOP_SEND || w.op == vdl::WOP_WRITE_IMM;
  uint32_t msn = sr ? qp.sr_messages++ : qp.messages;
  qp.messages++;
  qp.first_psn.push_back(qp.psn_total);
  qp.psn_count.push_back(units);
  qp.fence.push_back(0);
  // A READ goes out as requests of at most 16 responses, any other message one packet per MTU
  uint32_t step = read ? 16 : 1;
  for (uint32_t k = 0; k < units; k += step) {
    Packet p{};
    uint32_t count = read ? std::min(step, units - k) : 1;
    bool first = k == 0, last = k + count == units;
    p.wqe = index;
    p.read = read;
    p.count = count;
    p.psn_offset = qp.psn_total + k;
    p.offset = k * mtu;
    p.pay_len = read ? 0 : last ? w.length - p.offset : mtu;
    // A READ request names the address to read and its own length in bytes
    p.msg_len = read ? std::min<uint32_t>(count * mtu, w.length - p.offset) : w.length;
    p.last = last;
    p.flags = last ? vdl::FLAG_ACK_REQ : 0;
    p.msn = msn;
    p.raddr = read ? w.raddr + p.offset : w.raddr;
    p.rkey = w.rkey;
    p.laddr = w.laddr;
    p.sink = read ? w.laddr : 0;
    p.sink_key = read ? w.lkey : 0;
    p.imm = (w.op == vdl::WOP_WRITE_IMM && last) ? w.imm : 0;
    if (read)
      p.opcode = vdl::OPC_READ_REQ;
    else if (w.op == vdl::WOP_SEND)
      p.opcode = first ? (last ? vdl::OPC_SEND_ONLY : vdl::OPC_SEND_FIRST)
                       : (last ? vdl::OPC_SEND_LAST : vdl::OPC_SEND_MIDDLE);
    else if (w.op == vdl::WOP_WRITE)
      p.opcode = first ? (last ? vdl::OPC_WRITE_ONLY : vdl::OPC_WRITE_FIRST)
                       : (last ? vdl::OPC_WRITE_LAST : vdl::OPC_WRITE_MIDDLE);
    else
      p.opcode = first ? (last ? vdl::OPC_WRITE_ONLY_IMM : vdl::OPC_WRITE_FIRST)
                       : (last ? vdl::OPC_WRITE_LAST_IMM : vdl::OPC_WRITE_MIDDLE);
    qp.packets.push_back(p);
    qp.expected_charge += p.pay_len + vdl::FRAME_EXTRA;
  }
  qp.psn_total += units;
}

// Post WQEs into free ring slots and queue a doorbell
void Bench::post_wqes() {
  for (auto& qp : qps_) {
    uint32_t ring = 1u << qp.log;
    if ((int)qp.posted.size() >= cfg_.wqes) continue;
    if (qp.posted.size() - qp.completed >= ring) continue;
    bool directed = cfg_.refresh || cfg_.covered;
    if (cfg_.go_back == 0 && !directed && !chance(0.05)) continue;
    int burst = cfg_.go_back || directed ? cfg_.wqes : range(1, 6);
    for (int b = 0; b < burst; b++) {
      if ((int)qp.posted.size() >= cfg_.wqes || qp.posted.size() - qp.completed >= ring) break;
      Wqe w{};
      int pick = range(0, 9);
      w.op = cfg_.ops == 1 ? vdl::WOP_WRITE
             : (cfg_.ops == 4 && pick >= 8) || (cfg_.ops == 5 && pick >= 3)
                 ? vdl::WOP_READ
                 : (pick < 3 ? vdl::WOP_SEND : pick < 6 ? vdl::WOP_WRITE : vdl::WOP_WRITE_IMM);
      int shape = range(0, 9);
      uint32_t mtu = 256u << qp.mtu_code;
      if (shape == 0)
        w.length = 0;
      else if (shape == 1)
        w.length = mtu;
      else if (shape == 2)
        w.length = mtu * range(2, 4);
      else
        w.length = range(1, cfg_.max_len);
      if (cfg_.min_len) w.length = range(cfg_.min_len, cfg_.max_len);
      w.laddr = 0x7000000000ull + (uint64_t)range(0, 1 << 20) * 8 + (uint64_t)qp.qpn * 0x10000000ull;
      w.lkey = rng_();
      if (directed) {
        // Four-packet WRITEs in regions far apart, so a VA names its message
        w.op = vdl::WOP_WRITE;
        w.length = 4 * mtu;
        w.laddr = 0x7000000000ull + 0x100000ull * qp.posted.size();
      }
      if (cfg_.bad_qp >= 0 && &qp == &qps_[cfg_.bad_qp] && qp.posted.size() >= 5) {
        if (bad_key_ == 0) bad_key_ = w.lkey | 1;
        w.lkey = bad_key_;
      }
      w.imm = rng_();
      w.raddr = ((uint64_t)rng_() << 20) ^ rng_();
      w.rkey = rng_();
      uint32_t index = qp.posted.size();
      qp.posted.push_back(w);
      uint64_t addr = qp.base + (uint64_t)(index & (ring - 1)) * 64;
      uint8_t bytes[64];
      std::memset(bytes, 0, sizeof(bytes));
      bytes[0] = w.op;
      bytes[1] = 0x5A;  // flags are ignored
      std::memcpy(bytes + 4, &w.length, 4);
      std::memcpy(bytes + 8, &w.laddr, 8);
      std::memcpy(bytes + 16, &w.lkey, 4);
      std::memcpy(bytes + 20, &w.imm, 4);
      std::memcpy(bytes + 24, &w.raddr, 8);
      std::memcpy(bytes + 32, &w.rkey, 4);
      for (int i = 0; i < 64; i++) memory_[addr + i] = bytes[i];
      build_packets(qp, index);
    }
    if ((qp.posted.size() & 0xFFFF) != qp.doorbell_pi) {
      qp.doorbell_pi = qp.posted.size() & 0xFFFF;
      qp.doorbell_due = true;
    }
  }
}

// A READ request for a random QP, with the responses it must produce
void Bench::make_read_job() {
  Qp& qp = qps_[range(0, qps_.size() - 1)];
  if (qp.errored) return;
  uint32_t mtu = 256u << qp.mtu_code;
  ReadJob j{};
  j.qpn = qp.qpn;
  j.count = range(1, 16);
  j.psn = qp.resp_psn;
  j.msg_len = j.count == 1 ? range(0, mtu) : (j.count - 1) * mtu + range(1, mtu);
  j.offset = range(0, 40) * mtu;
  j.addr = (((uint64_t)rng_() << 16) ^ rng_()) & 0xFFFFFFFFFFull;
  j.key = 0x5000 + jobs_made_;
  j.sink = 0x700000000ull + 0x100000ull * jobs_made_;
  j.sink_key = 0x9000 + jobs_made_;
  j.ts = 0x80000001u + jobs_made_ * 0x9E3779B9u;
  qp.resp_psn = psn_add(qp.resp_psn, j.count);
  jobs_made_++;
  uint32_t left = j.msg_len;
  for (uint32_t k = 0; k < j.count; k++) {
    Response r{};
    bool first = k == 0, last = k + 1 == j.count;
    r.psn = psn_add(j.psn, k);
    r.opcode = first && last ? vdl::OPC_READ_RESP_ONLY
               : first       ? vdl::OPC_READ_RESP_FIRST
               : last        ? vdl::OPC_READ_RESP_LAST
                             : vdl::OPC_READ_RESP_MIDDLE;
    r.offset = j.offset + k * mtu;
    r.msg_len = j.msg_len;
    r.pay_len = std::min(left, mtu);
    r.source = j.addr + k * mtu;
    r.sink = j.sink;
    r.sink_key = j.sink_key;
    r.echo_ts = j.ts;
    left -= r.pay_len;
    qp.responses.push_back(r);
    qp.expected_charge += r.pay_len + vdl::FRAME_EXTRA;
  }
  jobs_waiting_.push_back(j);
}

void Bench::update_ctx_queue(Qp& qp, bool to_error) { upd_.push_back({qp.qpn, to_error}); }

void Bench::ack_advance(Qp& qp) {
  bool moved = false;
  while (qp.acked_ahead.count(qp.una)) {
    qp.acked_ahead.erase(qp.una);
    qp.una = psn_add(qp.una, 1);
    moved = true;
  }
  if (moved) update_ctx_queue(qp, false);
}

static Qp* find_qp(std::vector<Qp>& qps, int qpn) {
  for (auto& qp : qps)
    if (qp.qpn == qpn) return &qp;
  return nullptr;
}

// Inputs for this cycle
void Bench::drive() {
  Vdut* d = dut_.get();
  d->ctx_init_done = cycle_ > 50;
  d->tmr_now_ts = (uint32_t)cycle_;
  // Every write the fences name has completed by the time the fence is reported
  d->dma_wr_done_seq = fence_seq_ + 1;
  d->rxo_sq_rdfence_valid = 0;
  if (!fences_.empty() && fences_.front().due <= cycle_) {
    // Fences come in placement order, which need not be PSN order, and their write sequence
    // numbers grow in that order as the receive side's do.
    Fence f = fences_.front();
    fences_.pop_front();
    uint32_t seq = ++fence_seq_;
    Qp* fq = find_qp(qps_, f.qpn);
    if (fq) fq->fence[f.wqe] = seq;
    d->rxo_sq_rdfence_valid = 1;
    d->rxo_sq_rdfence_qpn = f.qpn;
    d->rxo_sq_rdfence_psn = f.psn;
    d->rxo_sq_rdfence_seq = seq;
    TRACE("%ld fence qp %d psn %u seq %u", cycle_, f.qpn, f.psn, seq);
  }

  // READ jobs: a reservation while a slot is free, the job a few cycles later
  d->rxo_sq_rdjob_reserve = 0;
  d->rxo_sq_rdjob_release = 0;
  d->rxo_sq_rdjob_exec_valid = 0;
  d->rxo_sq_rdjob_valid = 0;
  if (!jobs_due_.empty() && jobs_due_.front().due <= cycle_) {
    JobDelivery j = jobs_due_.front();
    jobs_due_.pop_front();
    if (j.release) {
      d->rxo_sq_rdjob_release = 1;
    } else {
      d->rxo_sq_rdjob_valid = 1;
      d->rxo_sq_rdjob_qpn = j.job.qpn;
      d->rxo_sq_rdjob_psn = j.job.psn;
      d->rxo_sq_rdjob_count = j.job.count == 16 ? 16 : j.job.count;
      d->rxo_sq_rdjob_addr = j.job.addr;
      d->rxo_sq_rdjob_key = j.job.key;
      d->rxo_sq_rdjob_offset = j.job.offset;
      d->rxo_sq_rdjob_msg_len = j.job.msg_len;
      d->rxo_sq_rdjob_sink_addr = j.job.sink;
      d->rxo_sq_rdjob_sink_key = j.job.sink_key;
      d->rxo_sq_rdjob_ts = j.job.ts;
    }
  }
  if (cycle_ > epoch_ + 1300 && cfg_queue_.empty() && jobs_made_ < cfg_.read_jobs &&
      jobs_waiting_.empty() && chance(0.3))
    make_read_job();
  if (!jobs_waiting_.empty() && d->sq_rxo_rdjob_avail && chance(0.5)) {
    d->rxo_sq_rdjob_reserve = 1;
    bool release = chance(cfg_.job_release);
    // The context op that executes the request is taken to run with the reservation.
    d->rxo_sq_rdjob_exec_valid = !release;
    d->rxo_sq_rdjob_exec_qpn = jobs_waiting_.front().qpn;
    long due = cycle_ + range(2, 12);
    if (!jobs_due_.empty() && jobs_due_.back().due >= due) due = jobs_due_.back().due + 1;
    jobs_due_.push_back({due, release, jobs_waiting_.front()});
    if (!release) jobs_waiting_.pop_front();
  }

  // Configuration after the sweep, then the QP goes through INIT and RTR to RTS
  d->host_qp_wr_valid = 0;
  if (cycle_ > epoch_ + 1100 && !cfg_queue_.empty() && cycle_ % 7 == 0) {
    Qp& qp = qps_[cfg_queue_.front()];
    cfg_queue_.pop_front();
    d->host_qp_wr_valid = 1;
    d->host_qp_wr_qpn = qp.qpn;
    d->host_qp_wr_mask = (1 << vdl::MQ_SQ) | (1 << vdl::MQ_BASIC);
    clear_wide(d->host_qp_wr_arg);
    put_bits(d->host_qp_wr_arg, 32 * vdl::ARG_SQ_BASE_LO, 32, qp.base & 0xFFFFFFFF);
    put_bits(d->host_qp_wr_arg, 32 * vdl::ARG_SQ_BASE_HI, 32, qp.base >> 32);
    put_bits(d->host_qp_wr_arg, 32 * vdl::ARG_SQ_LOG, 32, qp.log);
    put_bits(d->host_qp_wr_arg, 32 * vdl::ARG_BASIC, 32,
             qp.mtu_code | (qp.cls << 4) | (qp.cq << 8));
    put_bits(d->host_qp_wr_arg, 32 * vdl::ARG_PD, 32, qp.pd);
    upd_.push_back({qp.qpn, false, vdl::QPS_INIT});
    upd_.push_back({qp.qpn, false, vdl::QPS_RTR});
    update_ctx_queue(qp, false);
  }

  // Gap errors, ahead of the queued context updates, and the doorbell that goes with them
  for (auto& qp : qps_) {
    if (qp.gap_error_at >= 0 && cycle_ >= qp.gap_error_at && !qp.errored) {
      qp.state = vdl::QPS_ERROR;
      qp.errored = true;
      upd_.push_front({qp.qpn, true});
    }
    if (qp.gap_doorbell_at >= 0 && cycle_ >= qp.gap_doorbell_at) {
      qp.gap_doorbell_at = -1;
      qp.doorbell_due = true;
    }
  }

  // QP 0 set up again on a new ring while its held WQE read is out. Nothing of it has been
  // sent, so the model starts the QP over with its PSNs where they are.
  if (setup_at_ >= 0 && cycle_ >= setup_at_ && !setup_done_ &&
      !(d->host_sq_db_valid && (int)d->host_sq_db_qpn == qps_[0].qpn)) {
    Qp& qp = qps_[0];
    CHECK(qp.next_packet == 0 && qp.completed == 0, "QP 0 sent before its held WQE read returned");
    qp.base += 0x8000000ull;
    qp.posted.clear();
    qp.first_psn.clear();
    qp.psn_count.clear();
    qp.fence.clear();
    qp.packets.clear();
    qp.messages = 0;
    qp.sr_messages = 0;
    qp.psn_total = 0;
    qp.expected_charge = qp.charged;
    qp.doorbell_pi = 0;
    qp.doorbell_due = false;
    cfg_queue_.push_back(0);
    setup_done_ = true;
  }

  // Doorbells, one at a time, held until taken
  if (db_taken_) d->host_sq_db_valid = 0;
  if (!d->host_sq_db_valid) {
    if (cycle_ > epoch_ + 1200 && cfg_queue_.empty()) post_wqes();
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

  // Error injection
  if (cycle_ == cfg_.error_at) {
    Qp& qp = qps_[0];
    qp.state = vdl::QPS_ERROR;
    qp.errored = true;
    update_ctx_queue(qp, true);
  }

  // Acknowledgements
  while (!acks_.empty() && acks_.front().due <= cycle_) {
    Ack a = acks_.front();
    acks_.pop_front();
    Qp* qp = find_qp(qps_, a.qpn);
    if (qp->state != vdl::QPS_RTS) continue;
    if (psn_before(a.psn, qp->una)) continue;
    qp->acked_ahead.insert(a.psn);
    qp->retx_marks.erase(a.psn);
    ack_advance(*qp);
  }

  // Losses turn into retransmit marks after a while
  if (cfg_.loss > 0 && cycle_ % 64 == 0) {
    for (auto& qp : qps_) {
      if (qp.state != vdl::QPS_RTS) continue;
      bool marked = false;
      for (auto it = qp.lost.begin(); it != qp.lost.end();) {
        uint32_t psn = *it;
        if (cycle_ - (long)qp.stamp[psn] > 400) {
          qp.retx_marks.insert(psn);
          it = qp.lost.erase(it);
          marked = true;
        } else {
          ++it;
        }
      }
      if (marked) update_ctx_queue(qp, false);
    }
  }

  // Context updates, one per cycle
  d->ctx_upd_valid = 0;
  d->ctx_upd_to_error = 0;
  if (!upd_.empty()) {
    Upd u = upd_.front();
    upd_.pop_front();
    Qp* qp = find_qp(qps_, u.qpn);
    d->ctx_upd_valid = 1;
    d->ctx_upd_qpn = qp->qpn;
    d->ctx_upd_state = u.state >= 0 ? u.state : qp->state;
    d->ctx_upd_class = qp->cls;
    d->ctx_upd_window_open = psn_diff(qp->next_psn, qp->una) < vdl::WINDOW;
    d->ctx_upd_retx_pending = !qp->retx_marks.empty();
    d->ctx_upd_una = qp->una;
    d->ctx_upd_next_psn = qp->next_psn;
    d->ctx_upd_to_error = u.to_error;
    d->ctx_upd_err_cause = u.to_error ? vdl::ST_LOCAL_PROTECTION : 0;
    if (cfg_.cumulative && go_phase_ == 1 && go_una_at_ < 0 && go_ack_at_ >= 0 &&
        !psn_before(qp->una, go_una_target_))
      go_una_at_ = cycle_;
  }

  // Context responses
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
    put_bits(d->ctx_sq_rsp_res, 24, 32, r.ts);
    if (r.op == vdl::OP_TX_NEW) {
      put_bits(d->ctx_sq_rsp_res, 80, 24, r.msn);
      put_bits(d->ctx_sq_rsp_res, 104, 24, r.sr_msn);
    }
  }
  d->ctx_sq_req_ready = ready_now();
  d->ctx_sq_err_ready = ready_now();

  // Translation responses, in any order
  d->mpt_sq_rsp_valid = 0;
  for (size_t i = 0; i < mpt_rsp_.size(); i++) {
    if (mpt_rsp_[i].due <= cycle_) {
      MptRsp r = mpt_rsp_[i];
      mpt_rsp_.erase(mpt_rsp_.begin() + i);
      d->mpt_sq_rsp_valid = 1;
      d->mpt_sq_rsp_tag = r.tag;
      d->mpt_sq_rsp_ok = r.ok;
      d->mpt_sq_rsp_status = r.ok ? 0 : vdl::ST_LOCAL_PROTECTION;
      d->mpt_sq_rsp_pa0 = r.pa0;
      d->mpt_sq_rsp_len0 = r.len0;
      d->mpt_sq_rsp_pa1 = r.pa1;
      break;
    }
  }
  d->mpt_sq_req_ready = ready_now() && !rewrite_draining_;
  d->mpt_sq_epoch = region_epoch_;

  // WQE read data, in order
  d->dma_sq_wqe_ready = ready_now();
  d->dma_sq_wqe_rd_valid = 0;
  if (!wqe_reads_.empty() && wqe_reads_.front().due <= cycle_ && !chance(cfg_.busy)) {
    const WqeRead& r = wqe_reads_.front();
    d->dma_sq_wqe_rd_valid = 1;
    d->dma_sq_wqe_rd_first = beat_ == 0;
    d->dma_sq_wqe_rd_last = beat_ == r.beats - 1;
    d->dma_sq_wqe_rd_err = 0;
    clear_wide(d->dma_sq_wqe_rd_data);
    uint64_t addr = r.addr + 64ull * beat_;
    for (int i = 0; i < 64; i++) {
      auto it = memory_.find(addr + i);
      put_bits(d->dma_sq_wqe_rd_data, 8 * i, 8, it == memory_.end() ? 0xEE : it->second);
    }
  }
  d->dma_sq_pl_ready = ready_now();
  d->txb_sq_desc_ready = ready_now();

  // Payload beats in read order, and one frame event per descriptor a few cycles after it
  d->dma_sq_pl_rd_valid = 0;
  if (!pl_returns_.empty() && pl_returns_.front().due <= cycle_ && !chance(cfg_.busy)) {
    const PlReturn& r = pl_returns_.front();
    d->dma_sq_pl_rd_valid = 1;
    d->dma_sq_pl_rd_first = r.taken == 0;
    d->dma_sq_pl_rd_last = r.taken == r.beats - 1;
    d->dma_sq_pl_rd_err = 0;
    d->dma_sq_pl_rd_tag = r.tag;
    clear_wide(d->dma_sq_pl_rd_data);
    put_bits(d->dma_sq_pl_rd_data, 0, 64, r.read.addr + 64ull * r.taken);
  }
  d->txb_sq_pl_rd_ready = ready_now();
  d->txb_obs_evt_valid = 0;
  if (!frames_due_.empty() && frames_due_.front() <= cycle_) {
    frames_due_.pop_front();
    frames_due_qpns_.pop_front();
    d->txb_obs_evt_valid = 1;
    d->txb_obs_evt_id = 0;
  }
  d->host_sq_cqe_ready = ready_now();

  // Scheduler stand-in: one grant every second cycle, eight outstanding at most
  d->sched_sq_grant_valid = 0;
  bool grants_held = cfg_.refresh && (refresh_phase_ == 1 || refresh_phase_ == 2);
  if (cycle_ - last_grant_ >= 2 && grants_out_ < 8 && !grants_held) {
    std::vector<Qp*> ready;
    for (auto& qp : qps_) {
      if (qp.held || qp.state != vdl::QPS_RTS) continue;
      bool window = psn_diff(qp.next_psn, qp.una) < vdl::WINDOW || chance(cfg_.ignore_window);
      if (qp.prep_retx || qp.prep_rdresp || (qp.prep_new && window)) ready.push_back(&qp);
    }
    if (!ready.empty()) {
      Qp* qp = ready[range(0, ready.size() - 1)];
      bool window = psn_diff(qp->next_psn, qp->una) < vdl::WINDOW;
      d->sched_sq_grant_valid = 1;
      d->sched_sq_grant_qpn = qp->qpn;
      if (qp->prep_rdresp && (!(qp->prep_retx || (qp->prep_new && window)) || chance(0.5)))
        d->sched_sq_grant_kind = vdl::GRANT_RDRESP;
      else
        d->sched_sq_grant_kind = qp->prep_retx ? vdl::GRANT_RETX : vdl::GRANT_NEW;
      qp->held = true;
      grants_out_++;
      grants_total_++;
      last_grant_ = cycle_;
    }
  }
}

// Outputs of this cycle, checked against the models
void Bench::sample() {
  Vdut* d = dut_.get();

  // Doorbell taken
  db_taken_ = d->host_sq_db_valid && d->sq_host_db_ready;

  if (d->host_qp_wr_valid) TRACE("%ld cfg qp %d", cycle_, d->host_qp_wr_qpn);
  if (d->host_sq_db_valid && d->sq_host_db_ready)
    TRACE("%ld doorbell qp %d pi %d", cycle_, d->host_sq_db_qpn, d->host_sq_db_pi);
  if (d->sq_dma_wqe_valid && d->dma_sq_wqe_ready)
    TRACE("%ld wqe read %llx len %d", cycle_, (unsigned long long)d->sq_dma_wqe_addr, d->sq_dma_wqe_len);
  if (d->sq_mpt_req_valid && d->mpt_sq_req_ready)
    TRACE("%ld mpt req tag %d len %d", cycle_, d->sq_mpt_req_tag, d->sq_mpt_req_len);
  if (d->mpt_sq_rsp_valid) TRACE("%ld mpt rsp tag %d", cycle_, d->mpt_sq_rsp_tag);
  if (d->sq_sched_prep_valid)
    TRACE("%ld prep qp %d new %d retx %d", cycle_, d->sq_sched_prep_qpn, d->sq_sched_prep_new, d->sq_sched_prep_retx);
  if (d->sched_sq_grant_valid) TRACE("%ld grant qp %d", cycle_, d->sched_sq_grant_qpn);
  if (d->sq_ctx_req_valid && d->ctx_sq_req_ready)
    TRACE("%ld ctx op %d qp %d", cycle_, d->sq_ctx_req_op, d->sq_ctx_req_qpn);
  if (d->ctx_sq_rsp_valid) TRACE("%ld ctx rsp ok %d qp %d", cycle_, d->ctx_sq_rsp_ok, d->ctx_sq_rsp_qpn);
  if (d->sq_txb_desc_valid && d->txb_sq_desc_ready)
    TRACE("%ld desc qp %d psn %d", cycle_, d->sq_txb_desc_qpn, d->sq_txb_desc_psn);
  if (d->sq_host_cqe_valid && d->host_sq_cqe_ready)
    TRACE("%ld cqe qp %d index %d status %d", cycle_, d->sq_host_cqe_qpn, d->sq_host_cqe_wqe_index, d->sq_host_cqe_status);

  // Context requests
  if (d->sq_ctx_req_valid && d->ctx_sq_req_ready && d->sq_ctx_req_op != vdl::OP_TX_RETX)
    grant_ops_++;
  if (d->sq_ctx_req_valid && d->ctx_sq_req_ready) {
    Qp* qp = find_qp(qps_, d->sq_ctx_req_qpn);
    CHECK(qp != nullptr, "op for unknown QP %d", d->sq_ctx_req_qpn);
    if (qp) {
      CtxRsp r{};
      long due = cycle_ + range(3, 8);
      if (!ctx_rsp_.empty() && ctx_rsp_.back().due > due) due = ctx_rsp_.back().due;
      r.due = due;
      r.qpn = qp->qpn;
      r.op = d->sq_ctx_req_op;
      r.tag = d->sq_ctx_req_tag;
      r.ts = (uint32_t)cycle_;
      if (r.op == vdl::OP_TX_NEW) {
        uint32_t count = get_bits(d->sq_ctx_req_arg, 0, 5);
        bool read = get_bits(d->sq_ctx_req_arg, 5, 1);
        bool sr = get_bits(d->sq_ctx_req_arg, 6, 1);
        bool start = get_bits(d->sq_ctx_req_arg, 7, 1);
        bool fits = psn_diff(psn_add(qp->next_psn, count - 1), qp->una) < vdl::WINDOW;
        r.ok = qp->state == vdl::QPS_RTS && fits;
        if (r.ok) {
          bool known = qp->ops_ok < qp->packets.size();
          CHECK(known, "op beyond the expected packets");
          if (known) {
            Packet& p = qp->packets[qp->ops_ok];
            // A READ request clipped to the window room leaves the rest of the READ to new
            // requests of up to 16 responses from the next PSN
            uint32_t room = vdl::WINDOW - psn_diff(qp->next_psn, qp->una);
            if (read && p.read && count < p.count) {
              CHECK(count >= 8 && count <= room, "QP %d clipped count %u room %u", qp->qpn, count,
                    room);
              uint32_t mtu = 256u << qp->mtu_code;
              const Wqe& w = qp->posted[p.wqe];
              uint32_t units = w.length == 0 ? 1 : (w.length + mtu - 1) / mtu;
              uint32_t k0 = p.psn_offset - qp->first_psn[p.wqe];
              size_t at = qp->ops_ok + 1;
              while (at < qp->packets.size() && qp->packets[at].read &&
                     qp->packets[at].wqe == p.wqe) {
                qp->packets.erase(qp->packets.begin() + at);
                qp->expected_charge -= vdl::FRAME_EXTRA;
              }
              Packet model = p;
              p.count = count;
              p.msg_len = count * mtu;
              p.last = false;
              p.flags = 0;
              for (uint32_t k = k0 + count; k < units; k += 16) {
                Packet rest = model;
                rest.count = std::min(16u, units - k);
                rest.last = k + rest.count == units;
                rest.flags = rest.last ? vdl::FLAG_ACK_REQ : 0;
                rest.psn_offset = qp->first_psn[p.wqe] + k;
                rest.offset = k * mtu;
                rest.raddr = w.raddr + rest.offset;
                rest.msg_len = std::min(rest.count * mtu, w.length - rest.offset);
                qp->packets.insert(qp->packets.begin() + at++, rest);
                qp->expected_charge += vdl::FRAME_EXTRA;
              }
              clipped_++;
            }
            const Packet& q = qp->packets[qp->ops_ok];
            CHECK(count == q.count && read == q.read, "QP %d op count %u read %d want %u %d",
                  qp->qpn, count, read, q.count, q.read);
          }
          qp->ops_ok++;
          // The error goes with a packet past the first of its message, so that the message
          // has sent packets and the QP is stepped over it when flushed.
          if (qp->gap_ops && qp->ops_ok >= qp->gap_ops && qp->gap_error_at < 0 &&
              qp->packets[qp->ops_ok - 1].offset != 0) {
            qp->gap_error_at = due + qp->gap_error;
            qp->gap_doorbell_at = due + qp->gap_doorbell;
            TRACE("%ld gap qp %d result %ld error %ld doorbell %ld", cycle_, qp->qpn, due,
                  qp->gap_error_at, qp->gap_doorbell_at);
          }
          if (start) {
            qp->cur_msn = qp->msn_next++;
            if (sr) qp->cur_sr = qp->sr_next++;
          }
          r.psn = qp->next_psn;
          r.msn = qp->cur_msn;
          r.sr_msn = qp->cur_sr;
          qp->stamp[r.psn] = r.ts;
          qp->next_psn = psn_add(qp->next_psn, count);
          update_ctx_queue(*qp, false);
        }
      } else if (r.op == vdl::OP_TX_RETX) {
        r.ok = qp->state == vdl::QPS_RTS && !qp->retx_marks.empty();
        if (r.ok) {
          // lowest marked PSN in window order
          uint32_t best = *qp->retx_marks.begin();
          for (uint32_t p : qp->retx_marks)
            if (psn_diff(p, qp->una) < psn_diff(best, qp->una)) best = p;
          qp->retx_marks.erase(best);
          r.psn = best;
          if (go_phase_ == 1) {
            go_[qp->qpn].takes++;
            go_[qp->qpn].taken.insert(best);
          }
          // A new round marks the PSN again while its first step is still being prepared
          if (cfg_.remark && go_phase_ == 1 && go_[qp->qpn].remarked.insert(best).second)
            qp->retx_marks.insert(best);
          update_ctx_queue(*qp, false);
        }
      } else if (r.op == vdl::OP_TX_RDRESP) {
        r.ok = qp->state == vdl::QPS_RTS;
        if (r.ok) qp->response_ops.push_back(r.due);
      } else if (r.op == vdl::OP_TX_VALIDATE) {
        uint32_t psn = get_bits(d->sq_ctx_req_arg, 0, 24);
        r.ok = qp->state == vdl::QPS_RTS && !psn_before(psn, qp->una) &&
               !qp->acked_ahead.count(psn);
        if (r.ok && go_phase_ == 1) go_validated_[psn] = r.due;
        // A validated retransmission is charged even if an ACK drops it before it leaves
        auto sent = qp->sent.find(psn);
        if (r.ok && sent != qp->sent.end()) qp->expected_charge += sent->second.packet.pay_len + vdl::FRAME_EXTRA;
        // The validated packet serves a mark its PSN got while it was prepared
        if (r.ok && qp->retx_marks.erase(psn)) update_ctx_queue(*qp, false);
      } else {
        CHECK(false, "unexpected op %d", r.op);
      }
      if (!r.ok) refused_++;
      ctx_rsp_.push_back(r);
    }
  }

  // Translation requests
  if (d->sq_mpt_req_valid && d->mpt_sq_req_ready) {
    MptRsp r{};
    r.due = cycle_ + range(2, 30);
    r.tag = d->sq_mpt_req_tag;
    r.ok = true;
    if (cfg_.bad_qp >= 0 && d->sq_mpt_req_key == bad_key_) r.ok = false;
    if (cfg_.covered && covered_phase_ >= 1 && !qps_.empty() && !qps_[0].posted.empty() &&
        d->sq_mpt_req_key == qps_[0].posted[0].lkey)
      r.ok = false;
    uint64_t va = d->sq_mpt_req_va;
    uint32_t len = d->sq_mpt_req_len;
    bool job_tag = d->sq_mpt_req_tag & 0x80;
    CHECK(d->sq_mpt_req_access == (job_tag ? vdl::ACCESS_REMOTE_READ : vdl::ACCESS_LOCAL_READ),
          "access %d", d->sq_mpt_req_access);
    CHECK(len >= 1 && len <= 4096, "translation length %u", len);
    uint32_t room = 4096 - (va & 4095);
    uint64_t base = kPhysOffset + (region_epoch_ ? kEpochAlias : 0);
    r.pa0 = va + base;
    r.len0 = len < room ? len : room;
    r.pa1 = va + r.len0 + base;
    mpt_rsp_.push_back(r);
    Qp* qp = find_qp(qps_, d->sq_mpt_req_qpn);
    if (cfg_.refresh && !job_tag && qp) {
      if (refresh_phase_ == 1) refresh_xlates_++;
      const Wqe* owner = nullptr;
      for (const Wqe& w : qp->posted)
        if (va >= w.laddr && va < w.laddr + w.length) owner = &w;
      CHECK(owner && d->sq_mpt_req_key == owner->lkey, "translation of %llx with key %x",
            (unsigned long long)va, d->sq_mpt_req_key);
    }
  }

  // WQE reads
  if (d->sq_dma_wqe_valid && d->dma_sq_wqe_ready) {
    WqeRead r{};
    r.due = cycle_ + (cfg_.covered && covered_phase_ >= 1 ? 900 : range(5, 60));
    if (!wqe_reads_.empty() && wqe_reads_.back().due > r.due) r.due = wqe_reads_.back().due;
    r.addr = d->sq_dma_wqe_addr;
    r.beats = d->sq_dma_wqe_len / 64;
    if (cfg_.setup_again && held_fetch_at_ < 0 && (int)d->sq_dma_wqe_qpn == qps_[0].qpn) {
      r.due = cycle_ + 3000;
      held_fetch_at_ = cycle_;
      setup_at_ = cycle_ + 100;
      TRACE("%ld WQE read %llx of qp %d held", cycle_, (unsigned long long)r.addr, qps_[0].qpn);
    }
    CHECK(r.addr % 64 == 0 && d->sq_dma_wqe_len % 64 == 0 && r.beats >= 1 && r.beats <= 4,
          "WQE read %llx len %d", (unsigned long long)r.addr, d->sq_dma_wqe_len);
    Qp* qp = find_qp(qps_, d->sq_dma_wqe_qpn);
    if (qp) {
      uint64_t ring_end = qp->base + (64ull << qp->log);
      CHECK(r.addr >= qp->base && r.addr + 64ull * r.beats <= ring_end,
            "WQE read outside the ring of QP %d", qp->qpn);
    }
    wqe_reads_.push_back(r);
  }
  if (d->dma_sq_wqe_rd_valid && d->sq_dma_wqe_rd_ready) {
    beat_++;
    if (beat_ == wqe_reads_.front().beats) {
      beat_ = 0;
      wqe_reads_.pop_front();
    }
  }

  // Payload reads
  if (d->sq_dma_pl_valid && d->dma_sq_pl_ready) {
    uint64_t addr = d->sq_dma_pl_addr;
    int epoch = addr >= kPhysOffset + kEpochAlias ? 1 : 0;
    if (epoch) addr -= kEpochAlias;
    PlRead read = {addr, d->sq_dma_pl_len, d->sq_dma_pl_qpn};
    int beats = int(((read.addr & 63) + read.len + 63) / 64);
    long due = cycle_ + (cfg_.pl_latency ? range(cfg_.pl_latency / 2, cfg_.pl_latency) : range(2, 40));
    bool hold = cfg_.hold_read && hold_at_ < 0 && cycle_ >= 3000 && read.qpn == qps_[0].qpn;
    if (hold) {
      due = cycle_ + cfg_.hold_read;
      hold_at_ = cycle_;
      cfg_.error_at = cycle_ + 200;
      TRACE("%ld payload read %llx of qp %d held", cycle_, (unsigned long long)read.addr, read.qpn);
    }
    pl_returns_.push_back({read, due, beats, 0, 0, int(d->sq_dma_pl_tag), epoch, hold});
    CHECK((d->sq_dma_pl_tag & 63) == (d->sq_dma_pl_addr & 63), "payload tag offset");
    // After a rewrite has completed, no read may use the translation from before it
    if (rewrite_flip_ < 0 && rewrites_done_ > 0 && epoch != region_epoch_) {
      stale_reads_++;
      CHECK(false, "payload read %llx at cycle %ld uses the translation of the old epoch",
            (unsigned long long)d->sq_dma_pl_addr, cycle_);
    }
  }

  // Region rewrites
  // The translation port drains first, as vdl_mpt does, then the epoch flips, and the rewrite
  // completes once the old-epoch level has been low for a cycle, no sooner than the sixth cycle.
  if (cfg_.rewrite_every > 0 || cfg_.refresh) {
    if (cfg_.rewrite_every > 0 && !rewrite_draining_ && rewrite_flip_ < 0 &&
        cycle_ % cfg_.rewrite_every == 0)
      rewrite_draining_ = true;
    if (rewrite_draining_ && mpt_rsp_.empty()) {
      rewrite_draining_ = false;
      region_epoch_ ^= 1;
      rewrite_flip_ = cycle_;
    } else if (rewrite_flip_ >= 0 && cycle_ >= rewrite_flip_ + 6 && !d->sq_mpt_old_busy) {
      for (const PlReturn& r : pl_returns_)
        CHECK(r.epoch == region_epoch_, "rewrite done at cycle %ld with an old read outstanding",
              cycle_);
      rewrite_flip_ = -1;
      rewrites_done_++;
    }
  }

  // Payload beats either pass to the header builder unchanged or are all discarded
  bool beat_taken = d->dma_sq_pl_rd_valid && d->sq_dma_pl_rd_ready;
  bool beat_passed = d->sq_txb_pl_rd_valid && d->txb_sq_pl_rd_ready;
  CHECK(!beat_passed || beat_taken, "payload beat passed on without being taken");
  if (d->sq_txb_pl_rd_valid)
    CHECK(d->sq_txb_pl_rd_first == d->dma_sq_pl_rd_first && d->sq_txb_pl_rd_last == d->dma_sq_pl_rd_last &&
              d->sq_txb_pl_rd_tag == d->dma_sq_pl_rd_tag &&
              get_bits(d->sq_txb_pl_rd_data, 0, 64) == get_bits(d->dma_sq_pl_rd_data, 0, 64),
          "payload beat changed on its way");
  if (beat_passed && cycle_ >= 3000 && cycle_ < 13000) busy_beats_++;
  if (beat_passed && d->sq_txb_pl_rd_last) {
    CHECK(!frames_waiting_.empty() && frames_waiting_.front() > 0, "payload beat for no descriptor");
    if (!frames_waiting_.empty()) frames_waiting_.front()--;
  }
  if (beat_taken) {
    PlReturn& r = pl_returns_.front();
    r.taken++;
    if (beat_passed) r.passed++;
    if (r.taken == r.beats) {
      CHECK(r.passed == 0 || r.passed == r.beats, "payload read %llx partly discarded",
            (unsigned long long)r.read.addr);
      if (r.held) held_back_at_ = cycle_;
      if (r.passed) {
        pl_seen_.push_back(r.read);
      } else {
        pl_discarded_++;
        TRACE("%ld payload discarded qp %d addr %llx", cycle_, r.read.qpn, (unsigned long long)r.read.addr);
      }
      pl_returns_.pop_front();
    }
  }

  // Prepared bits
  if (d->sq_sched_prep_valid) {
    Qp* qp = find_qp(qps_, d->sq_sched_prep_qpn);
    CHECK(qp != nullptr, "prepared bits for unknown QP");
    if (qp) {
      qp->prep_new = d->sq_sched_prep_new;
      qp->prep_retx = d->sq_sched_prep_retx;
      qp->prep_rdresp = d->sq_sched_prep_rdresp;
    }
  }

  // Charges
  if (d->sq_sched_charge_valid) {
    Qp* qp = find_qp(qps_, d->sq_sched_charge_qpn);
    CHECK(qp && qp->held, "charge without a grant");
    if (qp) {
      qp->held = false;
      qp->charged += d->sq_sched_charge_bytes;
      CHECK(d->sq_sched_charge_class == qp->cls || d->sq_sched_charge_bytes == 0,
            "charge class");
    }
    grants_out_--;
  }

  // Descriptors
  if (d->sq_txb_desc_valid && d->txb_sq_desc_ready) {
    descriptors_++;
    frames_waiting_.push_back(d->sq_txb_desc_seg_count);
    frames_waiting_qpns_.push_back(d->sq_txb_desc_qpn);
    if (cycle_ >= 3000 && cycle_ < 13000) busy_packets_++;
    Qp* qp = find_qp(qps_, d->sq_txb_desc_qpn);
    CHECK(qp != nullptr, "descriptor for unknown QP");
    CHECK(!qp || qp->drained_at < 0, "QP %d descriptor PSN %u at cycle %ld, after it was reported drained",
          d->sq_txb_desc_qpn, d->sq_txb_desc_psn, cycle_);
    int opcode = d->sq_txb_desc_opcode;
    bool response = opcode >= vdl::OPC_READ_RESP_FIRST && opcode <= vdl::OPC_READ_RESP_ONLY;
    long response_op = -1;
    if (qp && response && !qp->response_ops.empty()) {
      response_op = qp->response_ops.front();
      qp->response_ops.pop_front();
    }
    if (qp && response && qp->errored) {
      // Only responses already on their way may leave after the error. Those waiting in the
      // descriptor queue leave at the pace of their payload, so the op time is what counts.
      CHECK(response_op < cfg_.error_at + 60, "QP %d READ response PSN %u, op %ld cycles after its error",
            qp->qpn, d->sq_txb_desc_psn, response_op - cfg_.error_at);
      if (!qp->responses.empty()) {
        const Response& r = qp->responses.front();
        if (r.pay_len) {
          uint32_t room = 4096 - (r.source & 4095);
          uint32_t len0 = r.pay_len < room ? r.pay_len : room;
          pl_expected_.push_back({r.source + kPhysOffset, len0, qp->qpn});
          if (len0 < r.pay_len)
            pl_expected_.push_back({r.source + len0 + kPhysOffset, r.pay_len - len0, qp->qpn});
        }
        qp->responses.pop_front();
      }
    } else if (qp && response) {
      // READ responses leave in PSN order per QP, with their source read in order too
      CHECK(!qp->responses.empty(), "QP %d READ response PSN %u never asked for", qp->qpn,
            d->sq_txb_desc_psn);
      if (!qp->responses.empty()) {
        Response r = qp->responses.front();
        qp->responses.pop_front();
        responses_++;
        CHECK(d->sq_txb_desc_psn == r.psn, "QP %d response PSN %u want %u", qp->qpn,
              d->sq_txb_desc_psn, r.psn);
        CHECK(opcode == r.opcode, "QP %d response opcode %x want %x", qp->qpn, opcode, r.opcode);
        CHECK(d->sq_txb_desc_offset == r.offset && d->sq_txb_desc_msg_len == r.msg_len,
              "QP %d response offset %u/%u want %u/%u", qp->qpn, d->sq_txb_desc_offset,
              d->sq_txb_desc_msg_len, r.offset, r.msg_len);
        CHECK(d->sq_txb_desc_raddr == r.sink && d->sq_txb_desc_rkey == r.sink_key,
              "response sink fields");
        CHECK(d->sq_txb_desc_pay_len == r.pay_len, "response payload %u want %u",
              d->sq_txb_desc_pay_len, r.pay_len);
        CHECK(d->sq_txb_desc_flags == 0 && d->sq_txb_desc_class == qp->cls, "response flags");
        CHECK(d->sq_txb_desc_imm == r.echo_ts, "QP %d response echo %x want %x", qp->qpn,
              d->sq_txb_desc_imm, r.echo_ts);
        uint32_t segs = 0, len0 = 0;
        if (r.pay_len) {
          uint32_t room = 4096 - (r.source & 4095);
          len0 = r.pay_len < room ? r.pay_len : room;
          segs = len0 < r.pay_len ? 2 : 1;
          pl_expected_.push_back({r.source + kPhysOffset, len0, qp->qpn});
          if (segs == 2)
            pl_expected_.push_back({r.source + len0 + kPhysOffset, r.pay_len - len0, qp->qpn});
        }
        CHECK(d->sq_txb_desc_seg_count == segs, "response segments %d want %u",
              d->sq_txb_desc_seg_count, segs);
      }
    } else if (qp) {
      bool retx = d->sq_txb_desc_flags & vdl::FLAG_RETX;
      uint32_t psn = d->sq_txb_desc_psn;
      const Packet* expect = nullptr;
      if (retx) {
        auto it = qp->sent.find(psn);
        CHECK(it != qp->sent.end(), "retransmission of PSN %u never sent", psn);
        if (it != qp->sent.end()) expect = &it->second.packet;
        qp->retransmitted++;
      } else {
        CHECK(qp->next_packet < qp->packets.size(), "extra packet on QP %d", qp->qpn);
        if (qp->next_packet < qp->packets.size()) {
          expect = &qp->packets[qp->next_packet];
          uint32_t want_psn = psn_add(qp->psn_start, expect->psn_offset);
          CHECK(psn == want_psn, "QP %d PSN %u want %u", qp->qpn, psn, want_psn);
          CHECK(d->sq_txb_desc_ts == qp->stamp[psn], "timestamp");
          qp->sent[psn] = {*expect, psn};
          qp->next_packet++;
        }
      }
      if (expect) {
        const Packet& p = *expect;
        int want_flags = p.flags | (retx ? vdl::FLAG_RETX : 0);
        CHECK(d->sq_txb_desc_opcode == p.opcode, "QP %d PSN %u opcode %x want %x", qp->qpn, psn,
              d->sq_txb_desc_opcode, p.opcode);
        CHECK(d->sq_txb_desc_flags == want_flags, "flags %x want %x", d->sq_txb_desc_flags,
              want_flags);
        CHECK(d->sq_txb_desc_msn == p.msn, "QP %d msn %u want %u", qp->qpn,
              d->sq_txb_desc_msn, p.msn);
        CHECK(d->sq_txb_desc_offset == p.offset, "offset %u want %u", d->sq_txb_desc_offset,
              p.offset);
        CHECK(d->sq_txb_desc_msg_len == p.msg_len, "message length");
        CHECK(d->sq_txb_desc_raddr == p.raddr && d->sq_txb_desc_rkey == p.rkey, "remote");
        CHECK(d->sq_txb_desc_imm == p.imm, "immediate");
        CHECK(d->sq_txb_desc_pay_len == p.pay_len, "payload %u want %u", d->sq_txb_desc_pay_len,
              p.pay_len);
        CHECK(d->sq_txb_desc_sink_addr == p.sink && d->sq_txb_desc_sink_key == p.sink_key,
              "sink fields");
        CHECK(d->sq_txb_desc_class == qp->cls, "class");
        // payload segments from the translation model
        uint32_t segs = 0, len0 = 0;
        if (p.pay_len) {
          uint64_t va = p.laddr + p.offset;
          uint32_t room = 4096 - (va & 4095);
          len0 = p.pay_len < room ? p.pay_len : room;
          segs = len0 < p.pay_len ? 2 : 1;
          pl_expected_.push_back({va + kPhysOffset, len0, qp->qpn});
          if (segs == 2) pl_expected_.push_back({va + len0 + kPhysOffset, p.pay_len - len0, qp->qpn});
        }
        CHECK(d->sq_txb_desc_seg_count == segs, "segments %d want %u", d->sq_txb_desc_seg_count,
              segs);
        CHECK(d->sq_txb_desc_seg0_len == len0 || segs == 0, "first segment");
        // the peer acknowledges unless the first transmission is lost
        // READ requests are never lost here: their responses acknowledge every PSN, and the
        // last one is followed by the placement fence.
        if (!retx && !p.read && chance(cfg_.loss)) {
          qp->lost.insert(psn);
        } else {
          long due = cycle_ + range(20, cfg_.ack_delay);
          // A frame stuck behind the held read reaches the peer only after it
          if (hold_at_ >= 0 && held_back_at_ < 0) due += cfg_.hold_read;
          for (uint32_t k = 0; k < p.count; k++) {
            if ((cfg_.go_back && go_phase_ < 2) || (cfg_.refresh && refresh_phase_ < 4) ||
                (cfg_.covered && covered_phase_ < 2))
              held_acks_.push_back({due, qp->qpn, psn_add(psn, k)});
            else
              acks_.push_back({due, qp->qpn, psn_add(psn, k)});
          }
          std::sort(acks_.begin(), acks_.end(),
                    [](const Ack& a, const Ack& b) { return a.due < b.due; });
          if (p.read && p.last) {
            // The receive side reports a response's placement before the response reaches the
            // ACK path, so the fence comes ahead of the acknowledgement.
            fences_.push_back({due - range(1, 15), qp->qpn, psn_add(psn, p.count - 1), p.wqe});
            std::sort(fences_.begin(), fences_.end(),
                      [](const Fence& a, const Fence& b) { return a.due < b.due; });
          }
        }
      }
    }
  }

  // Completions in post order
  if (d->sq_host_cqe_valid && d->host_sq_cqe_ready) {
    cqes_++;
    Qp* qp = find_qp(qps_, d->sq_host_cqe_qpn);
    CHECK(qp != nullptr, "CQE for unknown QP");
    if (qp) {
      uint32_t index = qp->completed;
      CHECK(index < qp->posted.size(), "CQE beyond the posted WQEs");
      CHECK(d->sq_host_cqe_wqe_index == (index & 0xFFFF), "QP %d CQE index %u want %u", qp->qpn,
            d->sq_host_cqe_wqe_index, index);
      if (index < qp->posted.size()) {
        const Wqe& w = qp->posted[index];
        uint32_t last_psn =
            psn_add(qp->psn_start, qp->first_psn[index] + qp->psn_count[index] - 1);
        bool acked = psn_before(last_psn, qp->una);
        CHECK(d->sq_host_cqe_cq == qp->cq, "CQ number");
        int cop = w.op == vdl::WOP_SEND    ? vdl::COP_SEND
                  : w.op == vdl::WOP_WRITE ? vdl::COP_WRITE
                  : w.op == vdl::WOP_READ  ? vdl::COP_READ
                                           : vdl::COP_WRITE_IMM;
        CHECK(d->sq_host_cqe_opcode == cop, "QP %d WQE %u CQE opcode %d want %d", qp->qpn, index,
              d->sq_host_cqe_opcode, cop);
        CHECK(d->sq_host_cqe_byte_len == w.length, "QP %d WQE %u CQE length %u want %u", qp->qpn,
              index, d->sq_host_cqe_byte_len, w.length);
        if (d->sq_host_cqe_status == vdl::ST_OK) {
          CHECK(acked, "QP %d WQE %u completed before its ACK", qp->qpn, index);
          if (w.op == vdl::WOP_READ) {
            // Only the newest fence of a QP is kept, and a later write completes after an
            // earlier one, so a newer fence of the same QP also covers this READ.
            uint16_t ahead = (uint16_t)(d->sq_host_cqe_fence - qp->fence[index]);
            CHECK(qp->fence[index] != 0 && ahead < 0x8000 && d->sq_host_cqe_fence <= fence_seq_,
                  "READ completed with fence %u, its placement fence is %u", d->sq_host_cqe_fence,
                  qp->fence[index]);
          }
        } else {
          CHECK(d->sq_host_cqe_status == vdl::ST_FLUSH, "CQE status %d", d->sq_host_cqe_status);
          CHECK(reads_of(qp->qpn) == 0, "QP %d WQE %u flushed at cycle %ld with %ld payload reads out",
                qp->qpn, index, cycle_, reads_of(qp->qpn));
          CHECK(qp->errored, "flush on a healthy QP %d", qp->qpn);
          CHECK(!acked, "acknowledged WQE flushed");
        }
      }
      qp->completed++;
    }
  }

  // Drained only once every payload read of the QP has returned and its frames have left
  if (d->sq_ctx_drained_valid) {
    Qp* qp = find_qp(qps_, d->sq_ctx_drained_qpn);
    CHECK(qp && qp->errored, "drained report for QP %d, which is not in error", d->sq_ctx_drained_qpn);
    if (qp) {
      long frames = 0;
      for (int q : frames_waiting_qpns_) frames += q == qp->qpn;
      for (int q : frames_due_qpns_) frames += q == qp->qpn;
      CHECK(reads_of(qp->qpn) == 0 && frames == 0,
            "QP %d reported drained at cycle %ld with %ld payload reads out and %ld frames open",
            qp->qpn, cycle_, reads_of(qp->qpn), frames);
      TRACE("%ld drained qp %d", cycle_, qp->qpn);
      qp->drained_at = cycle_;
    }
  }

  // Error requests move the QP to error, as the context would
  if (d->sq_ctx_err_valid && d->ctx_sq_err_ready) {
    Qp* qp = find_qp(qps_, d->sq_ctx_err_qpn);
    covered_reports_++;
    // The context drops the failure of a resend whose PSN UNA has passed
    if (qp && d->sq_ctx_err_resend && psn_before(d->sq_ctx_err_psn, qp->una)) {
      TRACE("%ld covered resend failure qp %d psn %u", cycle_, qp->qpn, d->sq_ctx_err_psn);
      covered_drops_++;
      qp = nullptr;
    }
    bool expected = qp == nullptr || (cfg_.bad_qp >= 0 && qp == &qps_[cfg_.bad_qp]);
    CHECK(expected, "unexpected error request for QP %d", d->sq_ctx_err_qpn);
    CHECK(d->sq_ctx_err_cause == vdl::ST_LOCAL_PROTECTION, "error cause %d", d->sq_ctx_err_cause);
    if (expected && qp && qp->state == vdl::QPS_RTS) {
      protection_errors_++;
      qp->state = vdl::QPS_ERROR;
      qp->errored = true;
      update_ctx_queue(*qp, true);
    }
  }

  // A frame leaves the stand-in header builder once its payload is in, one frame time after
  // the one before it
  while (!frames_waiting_.empty() && frames_waiting_.front() <= 0) {
    frames_waiting_.pop_front();
    frames_due_qpns_.push_back(frames_waiting_qpns_.front());
    frames_waiting_qpns_.pop_front();
    long due = cycle_ + range(1, 3);
    if (cfg_.frame_cycles) due = std::max(cycle_, last_frame_due_) + cfg_.frame_cycles;
    last_frame_due_ = due;
    frames_due_.push_back(due);
  }

  // Payload reads match the descriptors in order
  while (!pl_seen_.empty() && !pl_expected_.empty()) {
    PlRead a = pl_seen_.front(), b = pl_expected_.front();
    pl_seen_.pop_front();
    pl_expected_.pop_front();
    CHECK(a.addr == b.addr && a.len == b.len && a.qpn == b.qpn,
          "payload read %llx/%u want %llx/%u", (unsigned long long)a.addr, a.len,
          (unsigned long long)b.addr, b.len);
  }
}

bool Bench::done() {
  if (cfg_.covered && covered_reports_ == 0) return false;
  if (jobs_made_ < cfg_.read_jobs || !jobs_waiting_.empty() || !jobs_due_.empty()) return false;
  if (!pl_seen_.empty() || !pl_expected_.empty() || !pl_returns_.empty() || grants_out_ > 0)
    return false;
  for (auto& qp : qps_) {
    if (!qp.responses.empty() && !qp.errored) return false;
    if ((int)qp.posted.size() < cfg_.wqes && !qp.errored) return false;
    if (qp.completed < qp.posted.size()) return false;
  }
  return true;
}

void Bench::step() {
  dut_->clk = 0;
  dut_->eval();
  drive();
  if (cfg_.go_back) go_back_drive();
  if (cfg_.refresh) refresh_drive();
  if (cfg_.covered) covered_drive();
  dut_->eval();
  sample();
  if (cfg_.go_back) go_back_sample();
  dut_->clk = 1;
  dut_->eval();
  cycle_++;
}

int Bench::run() {
  clear_inputs();
  dut_->rst_n = 0;
  dut_->clk = 0;
  dut_->eval();
  dut_->clk = 1;
  dut_->eval();
  dut_->clk = 0;
  dut_->eval();
  dut_->rst_n = 1;
  setup_qps();

  // The error test keeps posting after the error so late WQEs are flushed too
  while (cycle_ < cfg_.cycles && !(cycle_ > epoch_ + 2000 && done())) {
    if (cfg_.error_at >= 0 && cycle_ > cfg_.error_at) qps_[0].errored = true;
    if (cycle_ == cfg_.reset_at) {
      // Reset in mid-traffic: every model forgets what was in flight and the QPs start over
      dut_->rst_n = 0;
      ctx_rsp_.clear();
      upd_.clear();
      acks_.clear();
      fences_.clear();
      mpt_rsp_.clear();
      wqe_reads_.clear();
      beat_ = 0;
      pl_seen_.clear();
      pl_expected_.clear();
      pl_returns_.clear();
      rewrite_draining_ = false;
      rewrite_flip_ = -1;
      frames_due_.clear();
      frames_waiting_.clear();
      frames_due_qpns_.clear();
      frames_waiting_qpns_.clear();
      last_frame_due_ = 0;
      cfg_queue_.clear();
      grants_out_ = 0;
      db_taken_ = false;
      dut_->host_sq_db_valid = 0;
      qps_.clear();
      setup_qps();
    }
    if (cycle_ == cfg_.reset_at + 3) {
      dut_->rst_n = 1;
      epoch_ = cycle_;
      // A doorbell in the first cycle after reset must wait for the sweep
      dut_->host_sq_db_valid = 1;
      dut_->host_sq_db_qpn = qps_[0].qpn;
      dut_->host_sq_db_pi = 1;
      dut_->clk = 0;
      dut_->eval();
      CHECK(!dut_->sq_host_db_ready, "doorbell taken during the sweep");
      dut_->host_sq_db_valid = 0;
    }
    if (!dut_->rst_n) {
      dut_->clk = 0;
      dut_->eval();
      CHECK(!dut_->sq_host_db_ready && !dut_->sq_txb_desc_valid && !dut_->sq_ctx_req_valid &&
                !dut_->sq_dma_wqe_valid && !dut_->sq_host_cqe_valid,
            "port active in reset");
      dut_->clk = 1;
      dut_->eval();
      cycle_++;
      continue;
    }
    step();
  }

  bool finished = done();
  CHECK(finished, "not finished after %ld cycles", cycle_);

  // Every READ job slot must have come back: take all 32 reservations, then hand them back
  if (cfg_.read_jobs > 0 && finished) {
    int taken = 0;
    for (int i = 0; i < 400 && taken < 32; i++) {
      dut_->clk = 0;
      dut_->eval();
      bool avail = dut_->sq_rxo_rdjob_avail;
      dut_->rxo_sq_rdjob_reserve = avail;
      dut_->rxo_sq_rdjob_release = 0;
      dut_->rxo_sq_rdjob_valid = 0;
      taken += avail;
      dut_->eval();
      dut_->clk = 1;
      dut_->eval();
      cycle_++;
    }
    CHECK(taken == 32, "READ job slots leaked: %d of 32 free", taken);
    for (int i = 0; i < taken; i++) {
      dut_->clk = 0;
      dut_->eval();
      dut_->rxo_sq_rdjob_reserve = 0;
      dut_->rxo_sq_rdjob_release = 1;
      dut_->eval();
      dut_->clk = 1;
      dut_->eval();
      cycle_++;
    }
    dut_->rxo_sq_rdjob_release = 0;
  }
  if (!finished) {
    for (auto& qp : qps_) {
      if (qp.completed >= qp.posted.size()) continue;
      uint32_t i = qp.completed;
      std::printf("  QP %d waits on WQE %u (op %d, length %u, PSNs %u+%u), UNA %u, next PSN %u\n",
                  qp.qpn, i, qp.posted[i].op, qp.posted[i].length,
                  psn_add(qp.psn_start, qp.first_psn[i]), qp.psn_count[i], qp.una, qp.next_psn);
    }
  }
  for (auto& qp : qps_) {
    if (!qp.errored) {
      CHECK(qp.next_packet == qp.packets.size(), "QP %d sent %u of %zu packets", qp.qpn,
            qp.next_packet, qp.packets.size());
      CHECK(qp.charged == qp.expected_charge, "QP %d charged %llu want %llu", qp.qpn,
            (unsigned long long)qp.charged, (unsigned long long)qp.expected_charge);
    }
  }
  CHECK(pl_seen_.empty() && pl_expected_.empty(), "payload reads left over");
  long retx = 0;
  for (auto& qp : qps_) retx += qp.retransmitted;
  if (cfg_.go_back) go_back_report();
  if (cfg_.refresh) refresh_report();
  if (cfg_.covered) {
    std::printf("- %ld resend failures dropped as covered, %ld resends\n", covered_drops_,
                qps_[0].retransmitted);
    CHECK(covered_phase_ == 2, "the covered case stopped in phase %d", covered_phase_);
    CHECK(covered_drops_ == 1 && qps_[0].retransmitted == 0 && !qps_[0].errored,
          "covered resend: %ld failures dropped, %ld resends", covered_drops_,
          qps_[0].retransmitted);
  }
  if (cfg_.min_rate > 0) {
    // Payload beats pass at one per cycle at most, so with short packets the beats, not the
    // descriptors, set the pace.
    double rate = busy_packets_ / 10000.0;
    double beat_rate = busy_beats_ / 10000.0;
    std::printf("- %.3f packets and %.3f payload beats per cycle between cycles 3,000 and 13,000\n", rate,
                beat_rate);
    CHECK(rate >= cfg_.min_rate || beat_rate >= kMinBeatRate, "packet rate %.3f below %.3f, beat rate %.3f below %.3f",
          rate, cfg_.min_rate, beat_rate, kMinBeatRate);
  }
  if (cfg_.bad_qp >= 0) CHECK(protection_errors_ == 1, "protection errors %ld", protection_errors_);
  if (cfg_.setup_again) {
    std::printf("- WQE read held from cycle %ld, SQ set up again at %ld\n", held_fetch_at_, setup_at_);
    CHECK(setup_done_, "QP 0 was never set up again");
  }
  if (cfg_.hold_read) {
    std::printf("- payload read held from cycle %ld to %ld, error at %d, drained at %ld\n", hold_at_,
                held_back_at_, cfg_.error_at, qps_[0].drained_at);
    CHECK(hold_at_ >= 0 && held_back_at_ >= 0, "no payload read of QP 0 was held");
    CHECK(qps_[0].drained_at > held_back_at_, "QP 0 drained at %ld, before its held read returned at %ld",
          qps_[0].drained_at, held_back_at_);
  }
  if (cfg_.ignore_window > 0) CHECK(refused_ > 0, "the window never refused an op");
  if (cfg_.rewrite_every > 0) {
    std::printf("- %ld region rewrites, %ld grants of stale rows prepared again\n", rewrites_done_,
                grants_total_ - grant_ops_);
    CHECK(rewrites_done_ >= 10, "only %ld region rewrites completed", rewrites_done_);
    CHECK(grants_total_ > grant_ops_, "no grant met a stale row");
  }
  std::printf("- %s: %ld cycles, %ld packets, %ld retransmitted, %ld CQEs, %ld refused ops, "
              "%ld clipped READ requests, %ld READ jobs, %ld READ responses\n",
              cfg_.name.c_str(), cycle_, descriptors_, retx, cqes_, refused_, clipped_, jobs_made_,
              responses_);
  for (auto& qp : qps_)
    CHECK(qp.responses.empty() || qp.errored, "QP %d owes %zu READ responses", qp.qpn,
          qp.responses.size());
  dut_->final();
  if (g_errors == 0) {
    std::printf("PASS %s\n", cfg_.name.c_str());
    return 0;
  }
  std::printf("FAIL %s (%ld mismatches)\n", cfg_.name.c_str(), g_errors);
  return 1;
}

// Go-back cases
// Every QP fills its window of 128 PSNs with the ACKs held back, then all of it is marked at
// once, as an RTO in timeout mode would. We time the go-back against the new packets, count the
// WQE re-reads, and optionally let an ACK cover the middle of the marked range while it is sent.
static const long kAckDepth = 32;  // cycles a validated retransmission may still take to leave
static const long kDropDepth = 1;  // cycles after a UNA update that a covered one may be offered

void Bench::go_back_drive() {
  if (go_phase_ == 0) {
    for (auto& qp : qps_)
      if (go_[qp.qpn].new_count < cfg_.go_back) return;
    if (++go_quiet_ < 200) return;
    go_phase_ = 1;
    go_mark_ = cycle_;
    go_quiet_ = 0;
    for (auto& qp : qps_) {
      GoBack& g = go_[qp.qpn];
      for (int k = 0; k < cfg_.go_back; k++) {
        uint32_t psn = psn_add(qp.una, k);
        qp.retx_marks.insert(psn);
        g.marked.insert(psn);
      }
      update_ctx_queue(qp, false);
    }
    return;
  }
  if (go_phase_ != 1) return;

  // ACK for the middle of the range once the go-back is under way, starting at the first PSN
  // not yet resent, so that steps already taken and prepared are covered too
  if (cfg_.middle_ack && go_ack_at_ < 0 && go_[qps_[0].qpn].retx_count >= 16) {
    go_ack_at_ = cycle_;
    for (auto& qp : qps_) {
      GoBack& g = go_[qp.qpn];
      int first = cfg_.cumulative ? 0 : int(g.retx_count);
      for (int k = first; k < int(g.retx_count) + cfg_.middle_ack; k++) {
        uint32_t psn = psn_add(qp.una, k);
        qp.acked_ahead.insert(psn);
        qp.retx_marks.erase(psn);
        g.covered.insert(psn);
      }
      if (cfg_.cumulative) {
        go_una_target_ = psn_add(qp.una, g.retx_count + cfg_.middle_ack);
        ack_advance(qp);
      } else {
        update_ctx_queue(qp, false);
      }
    }
  }

  // Release the held ACKs once every mark is gone and nothing has moved for a while
  for (auto& qp : qps_)
    if (!qp.retx_marks.empty()) return;
  if (++go_quiet_ < 300) return;
  go_phase_ = 2;
  for (Ack a : held_acks_) {
    a.due = cycle_ + range(20, 200);
    acks_.push_back(a);
  }
  held_acks_.clear();
  std::sort(acks_.begin(), acks_.end(), [](const Ack& a, const Ack& b) { return a.due < b.due; });
}

void Bench::go_back_sample() {
  Vdut* d = dut_.get();
  if (d->host_sq_db_valid && d->sq_host_db_ready && go_[d->host_sq_db_qpn].doorbell < 0)
    go_[d->host_sq_db_qpn].doorbell = cycle_;
  if (go_phase_ == 1 && d->sq_dma_wqe_valid && d->dma_sq_wqe_ready) go_rereads_++;
  // First cycle the descriptor now at the head was offered
  long offered_at = go_offer_start_ >= 0 ? go_offer_start_ : cycle_;
  go_offer_start_ = d->sq_txb_desc_valid && !d->txb_sq_desc_ready ? offered_at : -1;
  if (!(d->sq_txb_desc_valid && d->txb_sq_desc_ready)) return;
  Qp* qp = find_qp(qps_, d->sq_txb_desc_qpn);
  if (!qp) return;
  GoBack& g = go_[qp->qpn];
  uint32_t psn = d->sq_txb_desc_psn;
  if (!(d->sq_txb_desc_flags & vdl::FLAG_RETX)) {
    if (go_phase_ == 0 && ++g.new_count == cfg_.go_back) g.new_last = cycle_;
    return;
  }
  if (go_phase_ != 1) return;
  go_quiet_ = 0;
  g.retx_count++;
  g.retx_last = cycle_;
  CHECK(g.marked.count(psn), "QP %d resent PSN %u, which the go-back did not mark", qp->qpn, psn);
  g.marked.erase(psn);
  auto it = qp->sent.find(psn);
  if (it != qp->sent.end()) g.messages.insert(it->second.packet.wqe);
  if (!cfg_.cumulative) {
    if (g.covered.count(psn) && cycle_ > go_ack_at_ + kAckDepth) g.covered_late++;
    return;
  }
  // A retransmission whose validation result came before the UNA update must not be handed
  // over later than the cycle after that update.
  auto validated = go_validated_.find(psn);
  if (g.covered.count(psn) && go_una_at_ >= 0 && offered_at > go_una_at_ + kDropDepth &&
      validated != go_validated_.end() && validated->second < go_una_at_) {
    TRACE("%ld covered PSN %u handed over, UNA update at %ld", cycle_, psn, go_una_at_);
    g.covered_late++;
  }
}

void Bench::go_back_report() {
  CHECK(go_phase_ == 2, "the go-back never finished (phase %d)", go_phase_);
  long messages = 0;
  for (auto& qp : qps_) {
    GoBack& g = go_[qp.qpn];
    // Covered retransmissions dropped in the descriptor queue had their WQE re-read too
    if (cfg_.cumulative) {
      for (uint32_t psn : g.taken) {
        auto it = qp.sent.find(psn);
        if (it != qp.sent.end()) g.messages.insert(it->second.packet.wqe);
      }
    }
    long t_new = g.new_last - g.doorbell;
    long t_retx = g.retx_last - go_mark_;
    messages += g.messages.size();
    std::printf("- QP %d: %d new packets in %ld cycles, go-back of %ld in %ld cycles (%.2f), %zu messages\n",
                qp.qpn, cfg_.go_back, t_new, g.retx_count, t_retx,
                t_new > 0 ? double(t_retx) / t_new : 0.0, g.messages.size());
    // Marked PSNs that were not resent must be exactly those the ACK covered
    for (uint32_t psn : g.marked)
      CHECK(g.covered.count(psn), "QP %d never resent PSN %u", qp.qpn, psn);
    CHECK(g.covered_late == 0, "QP %d resent %ld covered PSNs more than %ld cycles after the ACK",
          qp.qpn, g.covered_late, cfg_.cumulative ? kDropDepth : kAckDepth);
    if (cfg_.middle_ack == 0 && !cfg_.remark)
      CHECK(t_retx <= cfg_.time_ratio * t_new, "QP %d go-back took %ld cycles, new packets %ld",
            qp.qpn, t_retx, t_new);
  }
  if (cfg_.middle_ack) CHECK(refused_ > 0, "no prepared retransmission was dropped at validation");
  if (cfg_.cumulative) {
    std::printf("- %ld payload reads discarded with their retransmissions\n", pl_discarded_);
    CHECK(go_una_at_ >= 0, "the UNA update of the middle ACK was never driven");
    CHECK(pl_discarded_ > 0, "no validated retransmission was dropped in the descriptor queue");
  }
  if (cfg_.remark) {
    size_t remarked = 0;
    long served = 0;
    for (auto& qp : qps_) {
      remarked += go_[qp.qpn].remarked.size();
      served += go_[qp.qpn].takes - go_[qp.qpn].retx_count;
    }
    std::printf("- %zu PSNs marked again while being prepared, %ld of them taken again and "
                "dropped as served, each resent once\n", remarked, served);
    CHECK(remarked >= 100 && served >= 50, "only %zu PSNs marked again, %ld dropped as served",
          remarked, served);
  }
  // The cursor enters each message once; aging may clear it once per QP during the go-back
  std::printf("- %ld WQE re-reads for %ld messages\n", go_rereads_, messages);
  // A step refused at validation after a cumulative ACK may have moved the cursor back once
  long slack = (long)qps_.size() + (cfg_.cumulative ? refused_ : 0);
  CHECK(go_rereads_ >= messages && go_rereads_ <= messages + slack,
        "%ld WQE re-reads for %ld messages", go_rereads_, messages);
}

// Refresh case
// With the ACKs held, PSN 1 of the first WRITE and PSNs 5 and 6 of the second are marked, so the
// first two steps fill both retransmission rows from two WQE re-reads and the third waits in a
// slot. A region rewrite then makes both rows stale before any grant, and every resend must
// still leave with the address, key and offset of its own message.
void Bench::refresh_drive() {
  Qp& qp = qps_[0];
  if (refresh_phase_ == 0) {
    if (qp.packets.empty() || qp.next_packet < qp.packets.size()) return;
    if (++refresh_quiet_ < 200) return;
    for (uint32_t k : {1u, 5u, 6u}) {
      uint32_t psn = psn_add(qp.psn_start, k);
      qp.retx_marks.insert(psn);
      refresh_marked_.insert(psn);
    }
    update_ctx_queue(qp, false);
    refresh_phase_ = 1;
    refresh_at_ = cycle_;
  } else if (refresh_phase_ == 1 && cycle_ >= refresh_at_ + 600) {
    rewrite_draining_ = true;
    refresh_phase_ = 2;
  } else if (refresh_phase_ == 2 && rewrites_done_ > 0) {
    refresh_phase_ = 3;
    refresh_quiet_ = 0;
  } else if (refresh_phase_ == 3) {
    if (!qp.retx_marks.empty() || qp.retransmitted < 3 || grants_out_ > 0) return;
    if (++refresh_quiet_ < 300) return;
    refresh_phase_ = 4;
    for (Ack a : held_acks_) {
      a.due = cycle_ + range(20, 200);
      acks_.push_back(a);
    }
    held_acks_.clear();
    std::sort(acks_.begin(), acks_.end(), [](const Ack& a, const Ack& b) { return a.due < b.due; });
  }
}

// Covered case
// PSN 1 of the first WRITE is marked with the ACKs held. Once its retransmit op has taken it,
// every ACK is released, so UNA passes the whole window and all four WRITEs complete while the
// step waits 900 cycles for its WQE re-read. The region of the first WRITE has meanwhile lost
// its local read right, so the step fails translation, and that failure must not move the
// healthy QP to ERROR.
void Bench::covered_drive() {
  Qp& qp = qps_[0];
  if (covered_phase_ == 0) {
    if (qp.packets.empty() || qp.next_packet < qp.packets.size()) return;
    if (++covered_quiet_ < 200) return;
    qp.retx_marks.insert(psn_add(qp.psn_start, 1));
    update_ctx_queue(qp, false);
    covered_phase_ = 1;
  } else if (covered_phase_ == 1 && qp.retx_marks.empty()) {
    covered_phase_ = 2;
    for (Ack a : held_acks_) {
      a.due = cycle_ + range(20, 60);
      acks_.push_back(a);
    }
    held_acks_.clear();
    std::sort(acks_.begin(), acks_.end(), [](const Ack& a, const Ack& b) { return a.due < b.due; });
  }
}

void Bench::refresh_report() {
  std::printf("- %ld translations before the rewrite, %ld stale grants, %ld resends\n",
              refresh_xlates_, grants_total_ - grant_ops_, qps_[0].retransmitted);
  CHECK(refresh_phase_ == 4, "the refresh case stopped in phase %d", refresh_phase_);
  CHECK(refresh_xlates_ == 2, "%ld resends prepared before the rewrite, want both rows",
        refresh_xlates_);
  CHECK(grants_total_ - grant_ops_ >= 2, "only %ld grants met a stale row",
        grants_total_ - grant_ops_);
  CHECK(qps_[0].retransmitted == 3, "%ld resends for 3 marks", qps_[0].retransmitted);
}

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  std::string test = "one_qp";
  const char* arg = Verilated::commandArgsPlusMatch("test=");
  if (arg && *arg) test = std::string(arg).substr(6);

  g_trace = Verilated::commandArgsPlusMatch("trace")[0] != 0;
  Config cfg;
  cfg.name = test;
  if (test == "one_qp") {
    cfg.mtu = 2;
    cfg.wqes = 60;
  } else if (test.rfind("mtu", 0) == 0) {
    cfg.mtu = test[3] - '0';
    cfg.ops = 3;
    cfg.wqes = 50;
    cfg.max_len = 3 * (256u << cfg.mtu) + 17;
    cfg.seed = 10 + cfg.mtu;
  } else if (test == "many_qps") {
    cfg.qps = 24;
    cfg.ops = 3;
    cfg.wqes = 30;
    cfg.max_len = 5000;
    cfg.seed = 3;
  } else if (test == "ring_wrap") {
    cfg.qps = 4;
    cfg.ring_log = 2;
    cfg.ops = 3;
    cfg.wqes = 80;
    cfg.max_len = 700;
    cfg.seed = 4;
  } else if (test == "backpressure") {
    cfg.qps = 8;
    cfg.ops = 3;
    cfg.wqes = 30;
    cfg.busy = 0.5;
    cfg.seed = 5;
  } else if (test == "retransmit") {
    cfg.qps = 6;
    cfg.ops = 3;
    cfg.wqes = 40;
    cfg.max_len = 6000;
    cfg.loss = 0.05;
    cfg.seed = 6;
  } else if (test == "go_back" || test == "go_back_ack" || test == "go_back_qps" ||
             test == "go_back_remark" || test == "go_back_una") {
    cfg.qps = test == "go_back_qps" ? 4 : 1;
    cfg.mtu = 2;
    cfg.ops = 1;
    cfg.wqes = 16;
    cfg.ring_log = 5;
    cfg.min_len = 9000;
    cfg.max_len = 14000;
    cfg.go_back = 128;
    cfg.middle_ack = test == "go_back_ack" || test == "go_back_una" ? 40 : 0;
    cfg.cumulative = test == "go_back_una";
    cfg.frame_cycles = test == "go_back_una" ? 35 : 0;
    cfg.pl_latency = test == "go_back_una" ? 1000 : 0;
    // Ready held low at times, so that an ACK can cover a descriptor that is already offered
    cfg.busy = test == "go_back_una" ? 0.2 : cfg.busy;
    cfg.remark = test == "go_back_remark";
    cfg.seed = test == "go_back" ? 20 : test == "go_back_ack" ? 21 : test == "go_back_qps" ? 22 :
               test == "go_back_remark" ? 23 : 24;
  } else if (test == "error_flush") {
    cfg.qps = 3;
    cfg.ops = 3;
    cfg.wqes = 60;
    cfg.error_at = 6000;
    cfg.seed = 7;
  } else if (test == "error_flush_deep") {
    // slow ACKs and an early error leave far more than 16 WQEs outstanding, most never fetched
    cfg.qps = 2;
    cfg.ops = 4;
    cfg.wqes = 90;
    cfg.ring_log = 6;
    cfg.ack_delay = 8000;
    cfg.busy = 0.2;
    cfg.error_at = 1500;
    cfg.seed = 31;
  } else if (test == "error_held_write" || test == "error_held_response") {
    // One payload read of QP 0 is held for 6,000 cycles and the QP goes to error meanwhile,
    // with WRITEs behind it, or with READ responses once its own few WQEs are done
    bool writes = test == "error_held_write";
    cfg.qps = 2;
    cfg.mtu = 2;
    cfg.ops = writes ? 1 : 3;
    cfg.wqes = writes ? 40 : 2;
    cfg.max_len = 3000;
    cfg.read_jobs = writes ? 0 : 60;
    cfg.hold_read = 6000;
    cfg.seed = writes ? 51 : 52;
  } else if (test == "setup_held_fetch") {
    // QP 0's first WQE read is held for 3,000 cycles and its SQ set up again on a new ring
    cfg.qps = 3;
    cfg.ops = 4;
    cfg.wqes = 30;
    cfg.setup_again = true;
    cfg.seed = 53;
  } else if (test == "window") {
    // slow ACKs close the window, and the stand-in sometimes grants anyway
    cfg.qps = 2;
    cfg.ops = 3;
    cfg.wqes = 60;
    cfg.mtu = 0;
    cfg.ack_delay = 12000;
    cfg.ignore_window = 0.3;
    cfg.seed = 8;
  } else if (test == "read") {
    // READs of up to 60 responses among the other operations
    cfg.qps = 6;
    cfg.ops = 4;
    cfg.wqes = 40;
    cfg.max_len = 15000;
    cfg.seed = 12;
  } else if (test == "read_window") {
    // READs longer than the window room left by slow ACKs, so requests are clipped
    cfg.qps = 2;
    cfg.ops = 5;
    cfg.wqes = 30;
    cfg.mtu = 0;
    cfg.max_len = 12000;
    cfg.ack_delay = 6000;
    cfg.seed = 13;
  } else if (test == "responses") {
    // READ requests answered by every QP while the QPs also send their own messages
    cfg.qps = 6;
    cfg.ops = 3;
    cfg.wqes = 20;
    cfg.read_jobs = 80;
    cfg.job_release = 0.1;
    cfg.seed = 14;
  } else if (test == "responses_error") {
    // QP 0 goes to error while it has READ jobs queued and responses prepared
    cfg.qps = 4;
    cfg.ops = 3;
    cfg.wqes = 20;
    cfg.read_jobs = 120;
    cfg.error_at = 3000;
    cfg.seed = 16;
  } else if (test.rfind("error_gap", 0) == 0) {
    // Every QP goes to error next to the result of one of its new packets, with WQEs in
    // flight behind it, and seeds 1 to 8 move the error and a doorbell around that result.
    cfg.qps = 16;
    cfg.mtu = 0;
    cfg.ops = 3;
    cfg.wqes = 24;
    cfg.max_len = 3000;
    cfg.ack_delay = 3000;
    cfg.gap = true;
    cfg.seed = test.size() > 9 ? std::atoi(test.c_str() + 10) : 1;
  } else if (test == "responses_busy") {
    cfg.qps = 3;
    cfg.ops = 4;
    cfg.wqes = 20;
    cfg.read_jobs = 60;
    cfg.busy = 0.5;
    cfg.seed = 15;
  } else if (test == "reset") {
    cfg.qps = 6;
    cfg.ops = 3;
    cfg.wqes = 30;
    cfg.reset_at = 4000;
    cfg.seed = 11;
  } else if (test == "protection") {
    cfg.qps = 3;
    cfg.ops = 3;
    cfg.wqes = 30;
    cfg.bad_qp = 1;
    cfg.seed = 9;
  } else if (test == "rate") {
    // many QPs with 256-byte packets and nothing holding them back
    cfg.qps = 32;
    cfg.mtu = 0;
    cfg.ops = 1;
    cfg.wqes = 12;
    cfg.max_len = 16000;
    cfg.ring_log = 4;
    cfg.min_rate = 0.4;
    cfg.seed = 10;
  } else if (test == "rewrite") {
    // region rewrites every 700 cycles while packets and retransmissions wait for their grants
    cfg.qps = 6;
    cfg.ops = 3;
    cfg.wqes = 40;
    cfg.max_len = 6000;
    cfg.loss = 0.05;
    cfg.busy = 0.3;
    cfg.rewrite_every = 700;
    cfg.seed = 40;
  } else if (test == "retx_refresh") {
    cfg.mtu = 2;
    cfg.wqes = 4;
    cfg.refresh = true;
    cfg.seed = 42;
  } else if (test == "retx_covered") {
    cfg.mtu = 2;
    cfg.wqes = 4;
    cfg.covered = true;
    cfg.cycles = 20000;
    cfg.seed = 43;
  } else if (test == "rewrite_responses") {
    // the same with READ responses prepared as well
    cfg.qps = 4;
    cfg.ops = 3;
    cfg.wqes = 20;
    cfg.read_jobs = 80;
    cfg.job_release = 0.1;
    cfg.loss = 0.03;
    cfg.rewrite_every = 500;
    cfg.seed = 41;
  } else {
    std::printf("FAIL unknown test %s\n", test.c_str());
    return 1;
  }
  Bench bench(cfg);
  return bench.run();
}
