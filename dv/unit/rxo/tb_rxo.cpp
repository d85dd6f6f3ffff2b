// vdl_rxo unit testbench with behavioural receive buffer, translation, context, DMA and host
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vdut.h"
#include "verilated.h"

// Field codes from the shared include files
enum {
  OPC_SEND_FIRST = 0x00, OPC_SEND_MIDDLE = 0x01, OPC_SEND_LAST = 0x02, OPC_SEND_ONLY = 0x03,
  OPC_WRITE_FIRST = 0x06, OPC_WRITE_MIDDLE = 0x07, OPC_WRITE_LAST = 0x08,
  OPC_WRITE_LAST_IMM = 0x09, OPC_WRITE_ONLY = 0x0A, OPC_WRITE_ONLY_IMM = 0x0B,
  OPC_READ_REQ = 0x0C, OPC_READ_RESP_FIRST = 0x0D, OPC_READ_RESP_MIDDLE = 0x0E,
  OPC_READ_RESP_LAST = 0x0F, OPC_READ_RESP_ONLY = 0x10
};
enum { RXC_EXPECTED = 0, RXC_AHEAD = 1, RXC_DUPLICATE = 2, RXC_OUTSIDE = 3 };
enum { DROP_NOT_READY = 0, DROP_DUPLICATE = 12, DROP_OUTSIDE = 13, DROP_QP_STATE = 15 };
enum { ST_OK = 0, ST_FLUSH = 1, ST_REMOTE_ACCESS = 4, ST_LOCAL_PROTECTION = 6 };
enum { COP_RECV = 4, COP_RECV_IMM = 5 };
enum { RIGHT_LOCAL_WRITE = 2, RIGHT_REMOTE_READ = 4, RIGHT_REMOTE_WRITE = 8 };
enum { EVT_DUPLICATE = 7, EVT_DROP_BASE = 16 };
enum { OP_RX_REQ = 4, OP_ACK_RDRESP = 7 };
// Send queue entries at or below SEND_IDLE hold the next packet back by SEND_IDLE - entry cycles
static const int SEND_IDLE = -1000000;

// RX_REQ operand and result positions
enum {
  A_PSN = 0, A_TS = 24, A_COUNT = 56, A_READ = 61, A_ACK_REQ = 62, A_MSG_END = 63,
  A_SR_END = 64, A_CHECK_OK = 65, A_SYN = 66, A_CAUSE = 69, A_RNR = 73,
  A_NO_JOB = 74, A_NEXT_NAK = 75
};
enum {
  R_CLASS = 0, R_ACCEPT = 2, R_EXECUTE = 3, R_ACK_QUEUE = 4, R_ACK_TIMER = 5, R_NAK = 6,
  R_TO_ERROR = 7, R_DROP = 8, R_EPSN_OLD = 12, R_EPSN_NEW = 36, R_MSN = 60, R_ACK_TIME = 84
};
enum { MQ_ARG_STATE = 2, MQ_ARG_RQ_BASE_LO = 11, MQ_ARG_RQ_BASE_HI = 12, MQ_ARG_RQ_LOG = 13,
       MQ_ARG_BASIC = 14, MQ_ARG_PD = 15 };
enum { MQ_STATE = 0, MQ_RQ = 3, MQ_BASIC = 4 };

static const uint32_t PSN_MASK = 0xFFFFFF;
static long g_errors = 0;
static std::mt19937_64 rng;

#define CHECK(cond, ...)                                          \
  do {                                                            \
    if (!(cond)) {                                                \
      if (g_errors < 20) {                                        \
        std::printf("  mismatch at line %d: ", __LINE__);         \
        std::printf(__VA_ARGS__);                                 \
        std::printf("\n");                                        \
      }                                                           \
      g_errors++;                                                 \
    }                                                             \
  } while (0)

static bool chance(double p) { return std::uniform_real_distribution<double>(0, 1)(rng) < p; }
static uint64_t pick(uint64_t lo, uint64_t hi) {
  return std::uniform_int_distribution<uint64_t>(lo, hi)(rng);
}

// Wide signal access
template <class W>
static void put(W& w, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1) w[bit / 32] |= mask;
    else w[bit / 32] &= ~mask;
  }
}
template <class W>
static uint64_t get(const W& w, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    value |= (uint64_t)((w[bit / 32] >> (bit % 32)) & 1) << i;
  }
  return value;
}

// Translation: 4 KB pages scattered by an odd multiplier, so a page crossing splits a write
static uint64_t translate(uint64_t va) {
  uint64_t page = (va >> 12) * 0x9E3779B1ull & 0xFFFFFFFFFull;
  return (page << 12) | (va & 0xFFF);
}

struct Region {
  uint32_t key;
  uint32_t pd;
  uint64_t base;
  uint64_t len;
  uint32_t rights;
};

struct Packet {
  int qpn;
  uint8_t opcode;
  bool ack_req;
  uint32_t psn, msn, offset, msg_len;
  uint64_t raddr;
  uint32_t rkey, imm, ts;
  uint64_t sink_addr;
  uint32_t sink_key;
  std::vector<uint8_t> payload;
  int count;  // PSNs taken
  int message;
};

struct Message {
  int qpn;
  int kind;  // 0 write, 1 write imm, 2 send, 3 read
  uint32_t msn;
  uint32_t len;
  uint32_t imm;
  uint32_t first_psn, last_psn;
  int packets;
};

struct Wqe {
  uint64_t addr;
  uint32_t len;
  uint32_t lkey;
};

struct QpModel {
  uint32_t pd = 0;
  int cq = 0;
  int mtu_code = 2;
  uint64_t rq_base = 0;
  int rq_log = 6;
  uint32_t pi = 0;
  // Context stand-in
  uint32_t epsn = 0;
  int64_t nak_named = -1;  // EPSN after the last op that recorded a sequence NAK
  std::set<uint32_t> ahead;
  bool error = false;
  // Requester window, as the context announces it: UNA and the next PSN
  uint32_t una = 0;
  uint32_t sent = 0;
  std::set<uint32_t> answered;  // READ responses reported ahead of UNA
  // Requester side
  uint32_t next_psn = 0;
  uint32_t sr_msn = 0;
  std::map<uint32_t, int> packet_at;  // first PSN to packet index
  std::vector<Wqe> wqes;
  // Completions
  uint32_t next_cqe = 0;
  bool flushed = false;
  std::vector<int> sr_messages;  // SEND and WRITE_IMM messages by message number
};

struct Segment {
  int packet;  // index into all_packets, or -1 - READ response index
  uint32_t data_offset;
  uint32_t len;
  long order;
  bool optional;  // its QP went to error before the write was raised
};

struct Write {
  long order;
  uint64_t addr;
  uint32_t len;
  uint32_t seq;
  int packet;
  uint32_t data_offset;
  uint32_t beats_left;
  uint32_t bytes_done;
  bool data_done;
  bool fail;
};

struct Bench {
  std::unique_ptr<Vdut> dut;
  uint64_t cycle = 0;
  std::string test;

  // Configuration
  int num_qp = 1;
  std::vector<QpModel> qp;
  std::vector<Region> regions;
  double p_ready = 0.7;
  bool ready_after_valid = false;

  // Traffic
  std::vector<Packet> all_packets;
  std::vector<Message> messages;
  std::deque<int> to_send;  // packet indices, -1 - n for READ response n
  std::vector<Packet> read_responses;

  // Receive buffer
  struct Buffer { bool busy = false; int packet = -1; bool read = false; uint32_t beats_sent = 0; };
  Buffer buffers[256];
  std::deque<int> free_handles;
  std::deque<int> read_queue;
  bool pkt_pending = false;
  int pkt_index = 0;
  int pkt_handle = 0;

  // Translation stand-in
  struct MptRsp { uint64_t due; int tag; bool ok; int status; uint64_t pa0; uint32_t len0; uint64_t pa1; };
  std::vector<MptRsp> mpt_pending;

  // Context stand-in
  struct CtxRsp { uint64_t due; int qpn; int tag; bool accept; uint64_t res[4]; bool to_error; };
  std::deque<CtxRsp> ctx_pending;
  // Context updates of the window or state with no op of ours behind them
  struct Update { int qpn; bool to_error; };
  std::deque<Update> upd_queue;
  // Results of READ response reports, in report order. With report_moves_una the results also
  // move UNA over every PSN answered from it on, as the context does.
  struct Report { uint64_t due; int qpn; uint32_t psn; };
  std::deque<Report> reports;
  int report_delay_min = 2, report_delay_max = 12;
  bool report_moves_una = false;
  uint64_t send_idle_until = 0;
  std::map<int, uint64_t> error_at;  // cycle each QP's error was announced
  bool pw_pending = false;
  uint64_t pw_raised_at = 0;
  bool pw_hold = false;
  bool mpt_hold = false;  // the translation unit takes no request
  long accept_order = 0;
  std::vector<long> packet_order;  // acceptance order per placed packet, -1 when not placed
  long last_order_written = -1;

  // DMA stand-in
  std::deque<Write> writes;  // in request order, kept until complete
  std::deque<size_t> data_queue;
  uint32_t next_seq = 0;
  uint32_t done_seq = 0;
  std::map<uint64_t, Segment> expect_seg;  // by physical address
  std::map<uint64_t, uint8_t> expect_mem;
  std::map<uint64_t, uint8_t> dut_mem;
  std::map<uint64_t, uint8_t> host_mem;  // WQEs
  std::map<std::pair<int, uint32_t>, uint32_t> msg_last_seq;
  std::map<std::pair<int, uint32_t>, int> msg_writes_left;
  struct RwqeRsp { uint64_t due; uint64_t addr; uint8_t tag; };
  std::deque<RwqeRsp> rwqe_pending;
  // Receive WQE reads held back by an extra delay, which then return in any order
  uint64_t rwqe_slow_delay = 0;
  bool rwqe_any_order = false;
  bool cqe_hold = false;  // the host takes no receive CQE

  // Write error: the first write of one message gets SLVERR. The count of completed writes
  // stops below it until the context takes the error, and the context announces the QP's
  // move to ERROR some cycles after that.
  bool host_fence = false;
  std::pair<int, uint32_t> fail_msg{-1, 0};
  bool fail_raised = false;
  bool err_waiting = false;
  int err_qpn = 0;
  long err_taken = 0;
  int err_update_delay = 40;
  std::deque<std::pair<uint64_t, int>> err_updates;

  // Host and neighbours
  int jobs_total = 4;
  int jobs_free = 4;
  std::map<std::pair<int, uint32_t>, std::deque<long>> job_expect;
  long ackq_count = 0, ackq_expect = 0, tmr_count = 0, tmr_expect = 0;
  long dup_events = 0, drop_events = 0, late_writes = 0, late_dropped = 0;
  std::map<int, long> drop_by_id;
  long rdresp_count = 0, rdfence_count = 0, jobs_done = 0, jobs_released = 0;
  bool job_hold = false;
  int jobs_held = 0;
  std::deque<int> held_qpns, free_queue;  // jobs held back, and frees to report with their QPN
  long park_count = 0;
  long no_job_naks = 0, next_naks = 0;
  std::set<int> resent;  // packets sent again, which carry the retransmission flag
  std::set<std::pair<int, uint32_t>> rdresp_expect;
  std::map<int, int> rderr_expect;
  long rderr_total = 0;
  std::deque<std::pair<int, uint32_t>> db_queue;
  long cqe_count = 0, flush_count = 0;

  // Order of ops against arrival: each request's arrival number, those without an op yet, and
  // ops that passed an earlier request (of another QP) or overtook one of their own QP
  long arrivals = 0, passes = 0, overtakes = 0;
  std::map<int, std::deque<long>> arrival_of;
  std::map<long, int> open_arrivals;  // arrival number to QP
  // Translation requests of one QP held back by an extra delay, as many as mpt_slow_count
  int mpt_slow_qpn = -1;
  int mpt_slow_count = 0;
  uint64_t mpt_slow_delay = 0;
  std::map<int, int> mpt_slow_more;  // further QPs held the same way, with their counts
  std::function<void(int q, uint32_t psn, int cls, uint64_t arg_syn, uint64_t arg_cause,
                     bool check_ok)> op_hook;
  std::function<void(int q, int tag, uint64_t va, uint32_t len, uint32_t access)> mpt_hook;
  std::function<void()> round_hook;  // once traffic has settled, before the resends
  std::function<void(int id, int q)> event_hook;  // counter events with their QPN
  std::function<void(int index)> intake_hook;      // packets taken from the receive queue

  explicit Bench(const std::string& name) : dut(new Vdut), test(name) {
    for (int i = 0; i < 256; i++) free_handles.push_back(i);
  }

  // Region and QP setup
  int add_region(uint32_t pd, uint64_t base, uint64_t len, uint32_t rights) {
    Region r;
    r.key = 0x1000u * (uint32_t)(regions.size() + 1) + 0x55;
    r.pd = pd;
    r.base = base;
    r.len = len;
    r.rights = rights;
    regions.push_back(r);
    return (int)regions.size() - 1;
  }

  void mpt_check(uint32_t key, uint32_t pd, uint64_t va, uint32_t len, uint32_t access,
                 MptRsp& rsp) {
    rsp.ok = false;
    rsp.status = (access & (RIGHT_REMOTE_READ | RIGHT_REMOTE_WRITE)) ? ST_REMOTE_ACCESS
                                                                    : ST_LOCAL_PROTECTION;
    rsp.pa0 = rsp.pa1 = 0;
    rsp.len0 = 0;
    for (auto& r : regions) {
      if (r.key != key) continue;
      if (r.pd != pd || (access & ~r.rights)) return;
      if (va < r.base || va - r.base + len > r.len) return;
      rsp.ok = true;
      rsp.status = ST_OK;
      rsp.pa0 = translate(va);
      uint32_t room = 4096 - (uint32_t)(va & 0xFFF);
      rsp.len0 = len < room ? len : room;
      if (rsp.len0 < len) rsp.pa1 = translate(va + rsp.len0);
      return;
    }
  }

  // Clock
  void tick() {
    dut->clk = 1;
    dut->eval();
    cycle++;
    dut->clk = 0;
    dut->eval();
  }

  void reset_models() {
    for (int i = 0; i < 256; i++) buffers[i] = Buffer();
    free_handles.clear();
    for (int i = 0; i < 256; i++) free_handles.push_back(i);
    read_queue.clear();
    pkt_pending = false;
    mpt_pending.clear();
    ctx_pending.clear();
    writes.clear();
    data_queue.clear();
    rwqe_pending.clear();
    next_seq = done_seq = 0;
    jobs_free = jobs_total;
    err_waiting = false;
    err_updates.clear();
  }

  void set_idle_inputs() {
    dut->ctx_init_done = 0;
    dut->tmr_now_ts = (uint32_t)cycle;
    dut->tmr_tick = 0;
    dut->host_qp_wr_valid = 0;
    dut->host_rxo_db_valid = 0;
    dut->host_rxo_cqe_ready = 0;
    dut->ctx_rxo_req_ready = 0;
    dut->ctx_rxo_rsp_valid = 0;
    dut->ctx_upd_valid = 0;
    dut->ctx_upd_to_error = 0;
    dut->ctx_loss_rsp_valid = 0;
    dut->ctx_loss_rsp_op = 0;
    dut->dma_rxo_rwqe_ready = 0;
    dut->dma_rxo_rwqe_rd_valid = 0;
    dut->dma_rxo_pw_ready = 0;
    dut->dma_rxo_pw_data_ready = 0;
    dut->dma_wr_done_seq = 0;
    dut->dma_ctx_err_valid = 0;
    dut->dma_ctx_err_qpn = 0;
    dut->ctx_dma_err_ready = 0;
    dut->dma_rxo_pw_seq = 0;
    dut->mpt_rxo_req_ready = 0;
    dut->mpt_rxo_rsp_valid = 0;
    dut->rxp_rxo_pkt_valid = 0;
    dut->rxp_rxo_rd_ready = 0;
    dut->rxp_rxo_data_valid = 0;
    dut->loss_rxo_rdresp_ready = 0;
    dut->sq_rxo_rdjob_avail = 0;
    dut->sq_rxo_rdjob_free_valid = 0;
    dut->sq_rxo_rdjob_free_qpn = 0;
  }

  // Reset with every valid output checked low
  void reset(int cycles) {
    set_idle_inputs();
    dut->clk = 0;
    dut->rst_n = 1;
    dut->eval();
    dut->rst_n = 0;
    dut->eval();
    for (int i = 0; i < cycles; i++) {
      tick();
      CHECK(!dut->rxo_rxp_pkt_ready && !dut->rxo_ctx_req_valid && !dut->rxo_dma_pw_valid &&
                !dut->rxo_host_cqe_valid && !dut->rxo_mpt_req_valid && !dut->rxo_host_db_ready,
            "port active in reset");
    }
    reset_models();
    dut->rst_n = 1;
    dut->eval();
  }

  // Init sweep: the first cycles after reset must take no packet
  void wait_sweep() {
    for (int i = 0; i < 1100; i++) {
      dut->rxp_rxo_pkt_valid = i < 8;
      dut->rxp_rxo_pkt_pay_len = 0;
      dut->eval();
      CHECK(!dut->rxo_rxp_pkt_ready, "packet taken during the init sweep");
      tick();
    }
    dut->rxp_rxo_pkt_valid = 0;
    dut->ctx_init_done = 1;
    dut->eval();
  }

  void configure_qp(int q) {
    QpModel& m = qp[q];
    dut->host_qp_wr_valid = 1;
    dut->host_qp_wr_qpn = q;
    dut->host_qp_wr_mask = (1 << MQ_BASIC) | (1 << MQ_RQ) | (1 << MQ_STATE);
    for (int w = 0; w < 32; w++) dut->host_qp_wr_arg[w] = 0;
    dut->host_qp_wr_arg[MQ_ARG_STATE] = 3;
    dut->host_qp_wr_arg[MQ_ARG_BASIC] = (uint32_t)m.mtu_code | ((uint32_t)m.cq << 16);
    dut->host_qp_wr_arg[MQ_ARG_PD] = m.pd;
    dut->host_qp_wr_arg[MQ_ARG_RQ_BASE_LO] = (uint32_t)m.rq_base;
    dut->host_qp_wr_arg[MQ_ARG_RQ_BASE_HI] = (uint32_t)(m.rq_base >> 32);
    dut->host_qp_wr_arg[MQ_ARG_RQ_LOG] = m.rq_log;
    tick();
    dut->host_qp_wr_valid = 0;
  }

  // Traffic generation
  int mtu(int q) const { return 256 << qp[q].mtu_code; }

  void post_wqe(int q, uint64_t va, uint32_t len, uint32_t lkey) {
    QpModel& m = qp[q];
    uint32_t index = (uint32_t)m.wqes.size();
    m.wqes.push_back({va, len, lkey});
    uint64_t addr = m.rq_base + (uint64_t)(index & ((1u << m.rq_log) - 1)) * 32;
    for (int i = 0; i < 8; i++) host_mem[addr + i] = (uint8_t)(va >> (8 * i));
    for (int i = 0; i < 4; i++) host_mem[addr + 8 + i] = (uint8_t)(len >> (8 * i));
    for (int i = 0; i < 4; i++) host_mem[addr + 12 + i] = (uint8_t)(lkey >> (8 * i));
    for (int i = 16; i < 32; i++) host_mem[addr + i] = 0;
  }

  void ring(int q) { db_queue.push_back({q, (uint32_t)qp[q].wqes.size() & 0xFFFF}); }

  // kind: 0 write, 1 write imm, 2 send, 3 read
  int add_message(int q, int kind, uint64_t raddr, uint32_t rkey, uint32_t len) {
    QpModel& m = qp[q];
    Message msg{};
    msg.qpn = q;
    msg.kind = kind;
    msg.len = len;
    msg.imm = (uint32_t)rng();
    msg.msn = (kind == 1 || kind == 2) ? m.sr_msn++ : m.sr_msn;
    msg.first_psn = m.next_psn;
    int id = (int)messages.size();
    int size = mtu(q);
    if (kind == 3) {
      Packet p{};
      p.qpn = q;
      p.opcode = OPC_READ_REQ;
      p.psn = m.next_psn;
      p.msn = msg.msn;
      p.msg_len = len;
      p.raddr = raddr;
      p.rkey = rkey;
      p.sink_addr = 0xABC00000ull + (uint64_t)id * 0x10000;
      p.sink_key = 0x7700 + id;
      p.ts = (uint32_t)rng();
      p.count = len == 0 ? 1 : (int)((len + size - 1) / size);
      if (p.count > 16) p.count = 16;
      p.message = id;
      m.packet_at[p.psn] = (int)all_packets.size();
      all_packets.push_back(p);
      m.next_psn = (m.next_psn + p.count) & PSN_MASK;
      msg.packets = 1;
    } else {
      uint32_t offset = 0;
      int n = 0;
      do {
        uint32_t chunk = len - offset < (uint32_t)size ? len - offset : (uint32_t)size;
        bool first = offset == 0;
        bool last = offset + chunk == len;
        Packet p{};
        p.qpn = q;
        if (kind == 2)
          p.opcode = first && last ? OPC_SEND_ONLY : first ? OPC_SEND_FIRST
                     : last        ? OPC_SEND_LAST
                                   : OPC_SEND_MIDDLE;
        else if (first && last)
          p.opcode = kind == 1 ? OPC_WRITE_ONLY_IMM : OPC_WRITE_ONLY;
        else
          p.opcode = first ? OPC_WRITE_FIRST : !last ? OPC_WRITE_MIDDLE
                     : kind == 1             ? OPC_WRITE_LAST_IMM
                                             : OPC_WRITE_LAST;
        p.ack_req = last && chance(0.5);
        p.psn = m.next_psn;
        p.msn = msg.msn;
        p.offset = offset;
        p.msg_len = len;
        p.raddr = raddr;
        p.rkey = rkey;
        p.imm = msg.imm;
        p.ts = (uint32_t)rng();
        p.count = 1;
        p.message = id;
        p.payload.resize(chunk);
        for (auto& b : p.payload) b = (uint8_t)rng();
        m.packet_at[p.psn] = (int)all_packets.size();
        all_packets.push_back(p);
        m.next_psn = (m.next_psn + 1) & PSN_MASK;
        offset += chunk;
        n++;
      } while (offset < len);
      msg.packets = n;
    }
    msg.last_psn = (m.next_psn - 1) & PSN_MASK;
    messages.push_back(msg);
    if (kind == 1 || kind == 2) {
      m.sr_messages.push_back(id);
      msg_writes_left[{q, msg.msn}] = 0;
    }
    return id;
  }

  int add_read_response(int q, uint64_t sink, uint32_t key, uint32_t offset, uint32_t len,
                        int64_t psn = -1) {
    Packet p{};
    p.qpn = q;
    p.opcode = OPC_READ_RESP_ONLY;
    p.psn = psn < 0 ? (uint32_t)pick(0, PSN_MASK) : (uint32_t)psn & PSN_MASK;
    // A response carries the requester's sink in its remote address and key
    p.raddr = sink;
    p.rkey = key;
    p.offset = offset;
    p.payload.resize(len);
    for (auto& b : p.payload) b = (uint8_t)rng();
    p.count = 1;
    p.message = -1;
    read_responses.push_back(p);
    return (int)read_responses.size() - 1;
  }

  // Delivery order: a shuffle within a window, with duplicates and losses
  void schedule(int window, double p_dup, double p_drop) {
    std::vector<int> order;
    for (size_t i = 0; i < all_packets.size(); i++) order.push_back((int)i);
    for (size_t i = 0; i < read_responses.size(); i++) {
      size_t at = (size_t)pick(0, order.size());
      order.insert(order.begin() + at, -1 - (int)i);
    }
    for (size_t i = 0; i + 1 < order.size(); i++) {
      size_t j = i + (size_t)pick(0, (uint64_t)window);
      if (j >= order.size()) j = order.size() - 1;
      std::swap(order[i], order[j]);
    }
    for (int index : order) {
      if (index >= 0 && chance(p_drop)) continue;
      to_send.push_back(index);
      if (index >= 0 && chance(p_dup)) to_send.push_back(index);
    }
  }

  const Packet& packet_of(int index) const {
    return index >= 0 ? all_packets[index] : read_responses[-1 - index];
  }

  // Expected placement of a packet accepted by the context stand-in
  void expect_placement(int index, uint64_t va) {
    const Packet& p = packet_of(index);
    uint32_t len = (uint32_t)p.payload.size();
    if (len == 0) return;
    long order = index >= 0 ? accept_order++ : -1;
    uint32_t room = 4096 - (uint32_t)(va & 0xFFF);
    uint32_t len0 = len < room ? len : room;
    expect_seg[translate(va)] = {index, 0, len0, order, false};
    if (len0 < len) expect_seg[translate(va + len0)] = {index, len0, len - len0, order, false};
    for (uint32_t i = 0; i < len; i++) expect_mem[translate(va + i)] = p.payload[i];
    if (index >= 0) {
      const Message& msg = messages[p.message];
      if (msg.kind == 1 || msg.kind == 2) msg_writes_left[{p.qpn, msg.msn}] += len0 < len ? 2 : 1;
    }
  }

  // One cycle of every stand-in
  void step() {
    // Inputs first, from state at the start of the cycle
    dut->tmr_now_ts = (uint32_t)cycle;
    dut->tmr_tick = (cycle % 16) == 0;

    // Received packets, and idle gaps asked for by a marker in the send queue
    while (!to_send.empty() && to_send.front() <= SEND_IDLE) {
      send_idle_until = cycle + (uint64_t)(SEND_IDLE - to_send.front());
      to_send.pop_front();
    }
    if (!pkt_pending && !to_send.empty() && !free_handles.empty() && cycle >= send_idle_until &&
        chance(0.6)) {
      pkt_index = to_send.front();
      to_send.pop_front();
      pkt_handle = free_handles.front();
      free_handles.pop_front();
      pkt_pending = true;
    }
    dut->rxp_rxo_pkt_valid = pkt_pending;
    if (pkt_pending) {
      const Packet& p = packet_of(pkt_index);
      dut->rxp_rxo_pkt_qpn = p.qpn;
      dut->rxp_rxo_pkt_opcode = p.opcode;
      dut->rxp_rxo_pkt_flags = (p.ack_req ? 1 : 0) | (resent.count(pkt_index) ? 2 : 0);
      dut->rxp_rxo_pkt_psn = p.psn;
      dut->rxp_rxo_pkt_msn = p.msn;
      dut->rxp_rxo_pkt_offset = p.offset;
      dut->rxp_rxo_pkt_msg_len = p.msg_len;
      dut->rxp_rxo_pkt_raddr = p.raddr;
      dut->rxp_rxo_pkt_rkey = p.rkey;
      dut->rxp_rxo_pkt_imm = p.imm;
      dut->rxp_rxo_pkt_ts = p.ts;
      dut->rxp_rxo_pkt_sink_addr = p.sink_addr;
      dut->rxp_rxo_pkt_sink_key = p.sink_key;
      dut->rxp_rxo_pkt_pay_len = (uint32_t)p.payload.size();
      dut->rxp_rxo_pkt_handle = pkt_handle;
    }

    // Receive buffer data
    dut->rxp_rxo_rd_ready = chance(p_ready);
    bool data_valid = !read_queue.empty() && chance(p_ready);
    dut->rxp_rxo_data_valid = data_valid;
    if (data_valid) {
      Buffer& b = buffers[read_queue.front()];
      const Packet& p = packet_of(b.packet);
      uint32_t beats = ((uint32_t)p.payload.size() + 63) / 64;
      for (int w = 0; w < 16; w++) {
        uint32_t word = 0;
        for (int k = 0; k < 4; k++) {
          uint32_t at = b.beats_sent * 64 + w * 4 + k;
          word |= (uint32_t)(at < p.payload.size() ? p.payload[at] : 0xEE) << (8 * k);
        }
        dut->rxp_rxo_data[w] = word;
      }
      dut->rxp_rxo_data_last = b.beats_sent + 1 == beats;
    }

    // Translation stand-in
    dut->mpt_rxo_req_ready = !mpt_hold && chance(p_ready);
    dut->mpt_rxo_rsp_valid = 0;
    for (size_t i = 0; i < mpt_pending.size(); i++) {
      if (mpt_pending[i].due <= cycle) {
        MptRsp r = mpt_pending[i];
        mpt_pending.erase(mpt_pending.begin() + i);
        dut->mpt_rxo_rsp_valid = 1;
        dut->mpt_rxo_rsp_tag = r.tag;
        dut->mpt_rxo_rsp_ok = r.ok;
        dut->mpt_rxo_rsp_status = r.status;
        dut->mpt_rxo_rsp_pa0 = r.pa0;
        dut->mpt_rxo_rsp_len0 = r.len0;
        dut->mpt_rxo_rsp_pa1 = r.pa1;
        break;
      }
    }

    // Context stand-in
    dut->ctx_rxo_req_ready = chance(p_ready);
    dut->ctx_rxo_rsp_valid = 0;
    dut->ctx_upd_valid = 0;
    dut->ctx_upd_to_error = 0;
    if (!ctx_pending.empty() && ctx_pending.front().due <= cycle) {
      CtxRsp r = ctx_pending.front();
      ctx_pending.pop_front();
      dut->ctx_rxo_rsp_valid = 1;
      dut->ctx_rxo_rsp_qpn = r.qpn;
      dut->ctx_rxo_rsp_op = OP_RX_REQ;
      dut->ctx_rxo_rsp_ok = r.accept;
      dut->ctx_rxo_rsp_tag = r.tag;
      for (int w = 0; w < 8; w++) dut->ctx_rxo_rsp_res[w] = 0;
      for (int w = 0; w < 4; w++) put(dut->ctx_rxo_rsp_res, 64 * w, 64, r.res[w]);
      if (r.to_error) drive_update(r.qpn, true);
    }
    dut->ctx_loss_rsp_valid = 0;
    if (!dut->ctx_upd_valid && !reports.empty() && reports.front().due <= cycle) {
      Report r = reports.front();
      reports.pop_front();
      dut->ctx_loss_rsp_valid = 1;
      dut->ctx_loss_rsp_op = OP_ACK_RDRESP;
      if (report_moves_una) {
        QpModel& m = qp[r.qpn];
        uint32_t una = m.una;
        m.answered.insert(r.psn);
        while (m.answered.erase(m.una)) m.una = (m.una + 1) & PSN_MASK;
        if (m.una != una) drive_update(r.qpn, false);
      }
    }
    if (!err_updates.empty() && err_updates.front().first <= cycle) {
      upd_queue.push_back({err_updates.front().second, true});
      err_updates.pop_front();
    }
    if (!dut->ctx_upd_valid && !upd_queue.empty()) {
      drive_update(upd_queue.front().qpn, upd_queue.front().to_error);
      upd_queue.pop_front();
    }

    // DMA stand-in
    dut->dma_rxo_pw_ready = !pw_hold && chance(p_ready);
    dut->dma_rxo_pw_seq = next_seq & 0xFFFF;
    dut->dma_rxo_pw_data_ready = chance(p_ready);
    dut->dma_wr_done_seq = done_seq & 0xFFFF;
    dut->dma_ctx_err_valid = err_waiting;
    dut->dma_ctx_err_qpn = err_qpn;
    dut->ctx_dma_err_ready = chance(0.3);
    dut->dma_rxo_rwqe_ready = chance(p_ready);
    dut->dma_rxo_rwqe_rd_valid = 0;
    size_t rwqe_due = 0;
    if (rwqe_any_order)
      while (rwqe_due < rwqe_pending.size() && rwqe_pending[rwqe_due].due > cycle) rwqe_due++;
    if (rwqe_due < rwqe_pending.size() && rwqe_pending[rwqe_due].due <= cycle) {
      uint64_t line = rwqe_pending[rwqe_due].addr & ~63ull;
      uint8_t tag = rwqe_pending[rwqe_due].tag;
      rwqe_pending.erase(rwqe_pending.begin() + (long)rwqe_due);
      dut->dma_rxo_rwqe_rd_valid = 1;
      dut->dma_rxo_rwqe_rd_first = 1;
      dut->dma_rxo_rwqe_rd_last = 1;
      dut->dma_rxo_rwqe_rd_err = 0;
      dut->dma_rxo_rwqe_rd_tag = tag;
      for (int w = 0; w < 16; w++) {
        uint32_t word = 0;
        for (int k = 0; k < 4; k++) {
          auto it = host_mem.find(line + w * 4 + k);
          word |= (uint32_t)(it == host_mem.end() ? 0 : it->second) << (8 * k);
        }
        dut->dma_rxo_rwqe_rd_data[w] = word;
      }
    }

    // Host, loss, sq
    dut->host_rxo_cqe_ready = !cqe_hold && chance(p_ready);
    dut->loss_rxo_rdresp_ready = chance(p_ready);
    dut->sq_rxo_rdjob_avail = jobs_free > 0;
    dut->sq_rxo_rdjob_free_valid = !free_queue.empty();
    dut->sq_rxo_rdjob_free_qpn = free_queue.empty() ? 0 : free_queue.front();
    dut->host_rxo_db_valid = !db_queue.empty();
    if (!db_queue.empty()) {
      dut->host_rxo_db_qpn = db_queue.front().first;
      dut->host_rxo_db_pi = db_queue.front().second;
    }

    dut->eval();

    // Stand-ins that raise ready only once they see valid, which the handshake rules allow
    if (ready_after_valid) {
      dut->rxp_rxo_rd_ready = dut->rxp_rxo_rd_ready && dut->rxo_rxp_rd_valid;
      dut->mpt_rxo_req_ready = dut->mpt_rxo_req_ready && dut->rxo_mpt_req_valid;
      dut->ctx_rxo_req_ready = dut->ctx_rxo_req_ready && dut->rxo_ctx_req_valid;
      dut->dma_rxo_pw_ready = dut->dma_rxo_pw_ready && dut->rxo_dma_pw_valid;
      dut->dma_rxo_pw_data_ready = dut->dma_rxo_pw_data_ready && dut->rxo_dma_pw_data_valid;
      dut->dma_rxo_rwqe_ready = dut->dma_rxo_rwqe_ready && dut->rxo_dma_rwqe_valid;
      dut->host_rxo_cqe_ready = dut->host_rxo_cqe_ready && dut->rxo_host_cqe_valid;
      dut->loss_rxo_rdresp_ready = dut->loss_rxo_rdresp_ready && dut->rxo_loss_rdresp_valid;
      dut->eval();
    }
    // A host that writes a CQE only once its fence write has completed
    if (host_fence && dut->host_rxo_cqe_ready) {
      uint16_t gap = (uint16_t)(dut->dma_wr_done_seq - dut->rxo_host_cqe_fence - 1);
      dut->host_rxo_cqe_ready = dut->rxo_host_cqe_valid && gap < 0x8000;
      dut->eval();
    }
    sample();
    tick();
  }

  // Held jobs come back, each reported free with its QPN
  void release_held() {
    jobs_free += jobs_held;
    jobs_held = 0;
    for (int q : held_qpns) free_queue.push_back(q);
    held_qpns.clear();
  }

  // A context update carries the QP's window with it. Every expected write of a QP in error
  // that has not been raised yet may now be left out.
  void drive_update(int q, bool to_error) {
    dut->ctx_upd_valid = 1;
    dut->ctx_upd_qpn = q;
    dut->ctx_upd_to_error = to_error;
    dut->ctx_upd_una = qp[q].una;
    dut->ctx_upd_next_psn = qp[q].sent;
    if (!to_error) return;
    error_at[q] = cycle;
    for (auto& s : expect_seg) {
      int owner = s.second.packet >= 0 ? all_packets[s.second.packet].qpn
                                        : read_responses[-1 - s.second.packet].qpn;
      if (owner == q) s.second.optional = true;
    }
  }

  // Handshakes and pulses seen in this cycle
  void sample() {
    // Packet intake
    if (dut->rxp_rxo_pkt_valid && dut->rxo_rxp_pkt_ready) {
      if (pkt_index >= 0) {
        arrival_of[pkt_index].push_back(arrivals);
        open_arrivals[arrivals] = all_packets[pkt_index].qpn;
        arrivals++;
      }
      if (intake_hook) intake_hook(pkt_index);
      buffers[pkt_handle].busy = true;
      buffers[pkt_handle].packet = pkt_index;
      buffers[pkt_handle].read = false;
      buffers[pkt_handle].beats_sent = 0;
      pkt_pending = false;
    }
    if (dut->rxo_rxp_rd_valid && dut->rxp_rxo_rd_ready) {
      int h = dut->rxo_rxp_rd_handle;
      CHECK(buffers[h].busy && !buffers[h].read, "read of handle %d not held", h);
      buffers[h].read = true;
      read_queue.push_back(h);
    }
    if (dut->rxp_rxo_data_valid && dut->rxo_rxp_data_ready) {
      Buffer& b = buffers[read_queue.front()];
      uint32_t beats = ((uint32_t)packet_of(b.packet).payload.size() + 63) / 64;
      if (++b.beats_sent == beats) read_queue.pop_front();
    }
    if (dut->rxo_rxp_free_valid) {
      int h = dut->rxo_rxp_free_handle;
      Buffer& b = buffers[h];
      CHECK(b.busy, "free of handle %d not held", h);
      if (b.read) {
        uint32_t beats = ((uint32_t)packet_of(b.packet).payload.size() + 63) / 64;
        CHECK(b.beats_sent == beats, "handle %d freed before its data was read", h);
      }
      b.busy = false;
      free_handles.push_back(h);
    }

    // Translation requests
    if (dut->rxo_mpt_req_valid && dut->mpt_rxo_req_ready) {
      MptRsp r{};
      r.due = cycle + pick(2, 30);
      if ((int)dut->rxo_mpt_req_qpn == mpt_slow_qpn && mpt_slow_count > 0) {
        r.due += mpt_slow_delay;
        mpt_slow_count--;
      }
      auto more = mpt_slow_more.find((int)dut->rxo_mpt_req_qpn);
      if (more != mpt_slow_more.end() && more->second > 0) {
        r.due += mpt_slow_delay;
        more->second--;
      }
      r.tag = dut->rxo_mpt_req_tag;
      if (mpt_hook)
        mpt_hook(dut->rxo_mpt_req_qpn, dut->rxo_mpt_req_tag, dut->rxo_mpt_req_va,
                 dut->rxo_mpt_req_len, dut->rxo_mpt_req_access);
      mpt_check(dut->rxo_mpt_req_key, dut->rxo_mpt_req_pd, dut->rxo_mpt_req_va,
                dut->rxo_mpt_req_len, dut->rxo_mpt_req_access, r);
      mpt_pending.push_back(r);
    }

    // Context ops
    if (dut->rxo_ctx_req_valid && dut->ctx_rxo_req_ready) {
      CHECK(dut->rxo_ctx_req_op == OP_RX_REQ, "unexpected op %d", dut->rxo_ctx_req_op);
      ctx_op(dut->rxo_ctx_req_qpn, dut->rxo_ctx_req_tag);
    }

    // READ job reservations and jobs
    if (dut->rxo_sq_rdjob_reserve) {
      CHECK(jobs_free > 0, "READ job reserved with none free");
      jobs_free--;
    }
    if (dut->rxo_sq_rdjob_release) {
      jobs_free++;
      jobs_released++;
    }
    if (dut->sq_rxo_rdjob_free_valid) free_queue.pop_front();
    if (dut->rxo_sq_rdjob_valid) {
      if (job_hold) {
        jobs_held++;
        held_qpns.push_back((int)dut->rxo_sq_rdjob_qpn);
      } else {
        jobs_free++;
        free_queue.push_back((int)dut->rxo_sq_rdjob_qpn);
      }
      jobs_done++;
      auto key = std::make_pair((int)dut->rxo_sq_rdjob_qpn, (uint32_t)dut->rxo_sq_rdjob_psn);
      auto it = job_expect.find(key);
      CHECK(it != job_expect.end(), "READ job for qp %d psn %u not expected", key.first,
            key.second);
      if (it != job_expect.end()) {
        long before = it->second.front();
        it->second.pop_front();
        const Packet& p = all_packets[qp[key.first].packet_at[key.second]];
        CHECK(dut->rxo_sq_rdjob_count == (uint32_t)p.count && dut->rxo_sq_rdjob_addr == p.raddr &&
                  dut->rxo_sq_rdjob_key == p.rkey && dut->rxo_sq_rdjob_msg_len == p.msg_len &&
                  dut->rxo_sq_rdjob_offset == p.offset &&
                  dut->rxo_sq_rdjob_sink_addr == p.sink_addr &&
                  dut->rxo_sq_rdjob_sink_key == p.sink_key,
              "READ job fields for psn %u", key.second);
        // Every write of a packet accepted ahead of the READ must be complete by now
        bool open = false;
        for (auto& s : expect_seg)
          if (s.second.order >= 0 && s.second.order < before) open = true;
        for (auto& w : writes)
          if (w.order >= 0 && w.order < before) open = true;
        CHECK(!open, "READ job at psn %u before earlier writes completed", key.second);
        if (it->second.empty()) job_expect.erase(it);
      }
    }

    // Placement writes
    if (dut->rxo_dma_pw_valid && !pw_pending) pw_raised_at = cycle;
    pw_pending = dut->rxo_dma_pw_valid && !dut->dma_rxo_pw_ready;
    if (dut->rxo_dma_pw_valid && dut->dma_rxo_pw_ready) {
      auto err = error_at.find((int)dut->rxo_dma_pw_qpn);
      if (err != error_at.end() && pw_raised_at >= err->second) {
        CHECK(false, "write of qp %d raised at cycle %llu, after its error at %llu",
              (int)dut->rxo_dma_pw_qpn, (unsigned long long)pw_raised_at,
              (unsigned long long)err->second);
        late_writes++;
      }
      uint64_t addr = dut->rxo_dma_pw_addr;
      uint32_t len = dut->rxo_dma_pw_len;
      auto it = expect_seg.find(addr);
      CHECK(it != expect_seg.end(), "write to %llx not expected", (unsigned long long)addr);
      Write w{};
      w.addr = addr;
      w.len = len;
      w.seq = next_seq;
      w.packet = -1000000;
      w.order = -1;
      w.beats_left = (len + 63) / 64;
      if (it != expect_seg.end()) {
        CHECK(it->second.len == len, "write length %u, expected %u", len, it->second.len);
        w.packet = it->second.packet;
        w.data_offset = it->second.data_offset;
        w.order = it->second.order;
        if (it->second.order >= 0) {
          CHECK(it->second.order >= last_order_written, "placement out of op order");
          last_order_written = it->second.order;
        }
        if (w.packet >= 0) {
          const Packet& p = all_packets[w.packet];
          const Message& msg = messages[p.message];
          if (msg.kind == 1 || msg.kind == 2) {
            msg_last_seq[{p.qpn, msg.msn}] = next_seq;
            msg_writes_left[{p.qpn, msg.msn}]--;
            if (!fail_raised && fail_msg == std::make_pair(p.qpn, msg.msn)) {
              w.fail = true;
              fail_raised = true;
            }
          }
        }
        expect_seg.erase(it);
      }
      CHECK(len >= 1 && len <= 4096, "write length %u", len);
      writes.push_back(w);
      data_queue.push_back(next_seq);
      next_seq++;
    }
    if (dut->rxo_dma_pw_data_valid && dut->dma_rxo_pw_data_ready) {
      CHECK(!data_queue.empty(), "write data without a request");
      if (!data_queue.empty()) {
        Write& w = writes[data_queue.front() - (size_t)done_seq];
        for (int i = 0; i < 64 && w.bytes_done < w.len; i++, w.bytes_done++) {
          uint8_t byte = (uint8_t)get(dut->rxo_dma_pw_data, 8 * i, 8);
          dut_mem[w.addr + w.bytes_done] = byte;
        }
        w.beats_left--;
        CHECK((bool)dut->rxo_dma_pw_data_last == (w.beats_left == 0),
              "write data last mark (write %llx len %u seq %u, %u beats left)",
              (unsigned long long)w.addr, w.len, w.seq, w.beats_left);
        if (w.beats_left == 0) {
          w.data_done = true;
          data_queue.pop_front();
        }
      }
    }
    // Writes complete in order some time after their data
    if (err_waiting && dut->ctx_dma_err_ready) {
      err_waiting = false;
      err_taken++;
      qp[err_qpn].error = true;
      err_updates.push_back({cycle + err_update_delay, err_qpn});
      writes.pop_front();
      done_seq++;
    } else if (!err_waiting && !writes.empty() && writes.front().data_done && chance(0.3)) {
      if (writes.front().fail) {
        err_waiting = true;
        err_qpn = all_packets[writes.front().packet].qpn;
      } else {
        writes.pop_front();
        done_seq++;
      }
    }

    // Receive WQE reads
    if (dut->rxo_dma_rwqe_valid && dut->dma_rxo_rwqe_ready) {
      CHECK(dut->rxo_dma_rwqe_len == 32, "receive WQE read of %u bytes", dut->rxo_dma_rwqe_len);
      rwqe_pending.push_back({cycle + pick(5, 40) + rwqe_slow_delay, dut->rxo_dma_rwqe_addr,
                              uint8_t(dut->rxo_dma_rwqe_tag)});
    }

    // ACK work
    CHECK(!(dut->rxo_loss_ackq_valid && dut->rxo_loss_park_valid), "ACK pushed and parked at once");
    if (dut->rxo_loss_ackq_valid) ackq_count++;
    if (dut->rxo_loss_park_valid) {
      ackq_count++;
      park_count++;
    }
    if (dut->rxo_tmr_arm_valid) tmr_count++;
    if (dut->rxo_obs_evt_valid) {
      if (dut->rxo_obs_evt_id == EVT_DUPLICATE) dup_events++;
      else drop_events++;
      drop_by_id[dut->rxo_obs_evt_id]++;
      if (event_hook) event_hook(dut->rxo_obs_evt_id, dut->rxo_obs_evt_qpn);
    }

    // READ responses
    if (dut->rxo_sq_rderr_valid) {
      int q = dut->rxo_sq_rderr_qpn;
      CHECK(rderr_expect[q] > 0, "sink check failure reported for QP %d", q);
      rderr_expect[q]--;
    }
    if (dut->rxo_loss_rdresp_valid && dut->loss_rxo_rdresp_ready) {
      auto key = std::make_pair((int)dut->rxo_loss_rdresp_qpn, (uint32_t)dut->rxo_loss_rdresp_psn);
      CHECK(rdresp_expect.count(key), "READ response report for psn %u not expected", key.second);
      rdresp_expect.erase(key);
      rdresp_count++;
      uint64_t due = cycle + pick(report_delay_min, report_delay_max);
      if (!reports.empty() && reports.back().due >= due) due = reports.back().due + 1;
      reports.push_back({due, key.first, key.second});
    }
    if (dut->rxo_sq_rdfence_valid) {
      rdfence_count++;
      // The fence covers every write issued so far
      uint16_t gap = (uint16_t)(next_seq - 1 - dut->rxo_sq_rdfence_seq);
      CHECK(gap < 0x8000, "READ fence %u ahead of the writes", dut->rxo_sq_rdfence_seq);
      for (auto& s : expect_seg)
        CHECK(!(s.second.packet < 0 && read_responses[-1 - s.second.packet].psn ==
                                           dut->rxo_sq_rdfence_psn &&
                read_responses[-1 - s.second.packet].qpn == (int)dut->rxo_sq_rdfence_qpn),
              "READ fence for psn %u before its write", dut->rxo_sq_rdfence_psn);
    }

    // Doorbells
    if (dut->host_rxo_db_valid && dut->rxo_host_db_ready) {
      qp[db_queue.front().first].pi = db_queue.front().second;
      db_queue.pop_front();
    }

    // Completions
    if (dut->rxo_host_cqe_valid && dut->host_rxo_cqe_ready) check_cqe();
  }

  // RX_REQ rules
  void ctx_op(int q, int tag) {
    QpModel& m = qp[q];
    auto& a = dut->rxo_ctx_req_arg;
    uint32_t psn = (uint32_t)get(a, A_PSN, 24);
    int count = (int)get(a, A_COUNT, 5);
    bool read = get(a, A_READ, 1);
    bool ack_req = get(a, A_ACK_REQ, 1);
    bool check_ok = get(a, A_CHECK_OK, 1);
    bool rnr = get(a, A_RNR, 1);
    bool no_job = get(a, A_NO_JOB, 1);
    bool next_nak = get(a, A_NEXT_NAK, 1);
    CHECK(!next_nak || read, "next-NAK mark on a request that is not a READ");
    CHECK(!no_job || read, "no-job mark on a request that is not a READ");
    uint32_t epsn_old = m.epsn;
    uint32_t d = (psn - m.epsn) & PSN_MASK;
    int cls = d == 0 ? RXC_EXPECTED : d < 128 ? RXC_AHEAD : d >= 0x800000 ? RXC_DUPLICATE
                                                                          : RXC_OUTSIDE;
    bool accept = false, execute = false, ackq = false, timer = false, to_error = false;
    bool nak = false;
    int drop = DROP_NOT_READY;
    auto found = m.packet_at.find(psn);
    CHECK(found != m.packet_at.end(), "op for unknown psn %u", psn);
    int index = found == m.packet_at.end() ? -1 : found->second;
    if (index >= 0 && !rnr && messages[all_packets[index].message].kind == 2) {
      uint32_t msn = messages[all_packets[index].message].msn;
      uint32_t posted = (m.pi - msn) & 0xFFFF;
      CHECK(posted != 0 && posted < 0x8000, "qp %d SEND for message %u taken without RNR, RQ producer index %u",
            q, msn, m.pi);
    }
    auto arrival = arrival_of.find(index);
    if (arrival != arrival_of.end() && !arrival->second.empty()) {
      long number = arrival->second.front();
      arrival->second.pop_front();
      open_arrivals.erase(number);
      for (auto& earlier : open_arrivals) {
        if (earlier.first > number) break;
        if (earlier.second == q) overtakes++;
        else passes++;
      }
    }
    if (op_hook)
      op_hook(q, psn, cls, get(a, A_SYN, 3), get(a, A_CAUSE, 4), check_ok);
    if (m.error) {
      drop = DROP_QP_STATE;
    } else if ((cls == RXC_EXPECTED || cls == RXC_AHEAD) && !check_ok) {
      to_error = true;
      ackq = true;
      nak = true;
      m.error = true;
    } else if (cls == RXC_EXPECTED) {
      if (rnr) {
        ackq = true;
      } else if (read && no_job) {
        ackq = true;
        nak = true;
        no_job_naks++;
      } else {
        accept = true;
        execute = read;
        m.epsn = (m.epsn + count) & PSN_MASK;
        while (m.ahead.count(m.epsn)) {
          m.ahead.erase(m.epsn);
          m.epsn = (m.epsn + 1) & PSN_MASK;
        }
        if (ack_req) ackq = true;
        else timer = true;
        if (read && next_nak) {
          ackq = true;
          nak = true;
          next_naks++;
        }
      }
    } else if (cls == RXC_AHEAD) {
      ackq = true;
      if (read) {
        drop = DROP_OUTSIDE;
        nak = true;
      } else if (rnr) drop = DROP_NOT_READY;
      else if (m.ahead.count(psn)) drop = DROP_DUPLICATE;
      else {
        accept = true;
        m.ahead.insert(psn);
      }
    } else if (cls == RXC_DUPLICATE) {
      ackq = true;
      drop = DROP_DUPLICATE;
      execute = read && check_ok && !no_job;
    } else {
      drop = DROP_OUTSIDE;
    }
    CtxRsp r{};
    r.due = cycle + 5;
    r.qpn = q;
    r.tag = tag;
    r.accept = accept;
    r.to_error = to_error;
    uint64_t res[4] = {0, 0, 0, 0};
    auto set = [&](int lsb, int width, uint64_t v) {
      for (int i = 0; i < width; i++)
        if ((v >> i) & 1) res[(lsb + i) / 64] |= 1ull << ((lsb + i) % 64);
    };
    set(R_CLASS, 2, cls);
    set(R_ACCEPT, 1, accept);
    set(R_EXECUTE, 1, execute);
    set(R_ACK_QUEUE, 1, ackq);
    set(R_ACK_TIMER, 1, timer);
    set(R_TO_ERROR, 1, to_error);
    set(R_NAK, 1, nak);
    set(R_DROP, 4, drop);
    set(R_EPSN_OLD, 24, epsn_old);
    set(R_EPSN_NEW, 24, m.epsn);
    set(R_ACK_TIME, 16, 40);
    for (int w = 0; w < 4; w++) r.res[w] = res[w];
    ctx_pending.push_back(r);
    if (ackq) ackq_expect++;
    if (nak && !to_error) m.nak_named = m.epsn;
    if (timer) tmr_expect++;

    if (index < 0) return;
    const Packet& p = all_packets[index];
    if (accept && p.opcode != OPC_READ_REQ) {
      const Message& msg = messages[p.message];
      uint64_t va = p.raddr + p.offset;
      if (msg.kind == 2 && msg.msn >= m.wqes.size()) return;
      if (msg.kind == 2) va = m.wqes[msg.msn].addr + p.offset;
      expect_placement(index, va);
    }
    if (execute) job_expect[{q, psn}].push_back(accept_order);
  }

  // Completions come in RQ order per QP, each fenced behind its message's writes
  void check_cqe() {
    int q = dut->rxo_host_cqe_qpn;
    QpModel& m = qp[q];
    cqe_count++;
    uint32_t index = dut->rxo_host_cqe_wqe_index;
    uint32_t ring_index = m.next_cqe & ((1u << m.rq_log) - 1);
    CHECK(index == ring_index, "qp %d CQE index %u, expected %u", q, index, ring_index);
    CHECK(dut->rxo_host_cqe_cq == (uint32_t)m.cq, "CQE for qp %d on CQ %d", q,
          dut->rxo_host_cqe_cq);
    if (dut->rxo_host_cqe_status == ST_FLUSH) {
      flush_count++;
      m.flushed = true;
      CHECK(m.error, "flush CQE for qp %d not in error", q);
      CHECK(m.next_cqe < m.wqes.size(), "flush CQE past the posted WQEs");
    } else {
      CHECK(dut->rxo_host_cqe_status == ST_OK, "CQE status %d", dut->rxo_host_cqe_status);
      CHECK(!m.flushed, "qp %d CQE with OK after a FLUSH", q);
      CHECK(m.next_cqe < m.sr_messages.size(), "CQE for qp %d with no message", q);
      if (m.next_cqe < m.sr_messages.size()) {
        const Message& msg = messages[m.sr_messages[m.next_cqe]];
        CHECK(dut->rxo_host_cqe_opcode == (uint32_t)(msg.kind == 2 ? COP_RECV : COP_RECV_IMM),
              "CQE opcode");
        CHECK(dut->rxo_host_cqe_byte_len == msg.len, "CQE length %u, expected %u",
              dut->rxo_host_cqe_byte_len, msg.len);
        if (msg.kind == 1) CHECK(dut->rxo_host_cqe_imm == msg.imm, "CQE immediate");
        uint32_t d = (m.epsn - msg.last_psn - 1) & PSN_MASK;
        CHECK(d < 0x800000, "CQE before EPSN passed the message");
        auto key = std::make_pair(q, msg.msn);
        CHECK(key != fail_msg, "qp %d CQE with OK for msn %u, whose write failed", q, msg.msn);
        CHECK(msg_writes_left[key] == 0, "CQE for msn %u before all its writes", msg.msn);
        if (msg_last_seq.count(key)) {
          uint16_t gap = (uint16_t)(dut->rxo_host_cqe_fence - msg_last_seq[key]);
          CHECK(gap < 0x8000, "CQE fence %u before write %u", dut->rxo_host_cqe_fence,
                msg_last_seq[key]);
        }
      }
    }
    m.next_cqe++;
  }

  bool quiet() const {
    return to_send.empty() && !pkt_pending && mpt_pending.empty() && ctx_pending.empty() &&
           reports.empty() &&
           read_queue.empty() && data_queue.empty() && writes.empty();
  }

  // Resend every packet past EPSN until all are taken
  bool run_to_completion(int max_rounds) {
    for (int round = 0; round < max_rounds; round++) {
      for (int i = 0; i < 20000 && !quiet(); i++) step();
      for (int i = 0; i < 300; i++) step();
      if (round_hook) round_hook();
      bool done = true;
      for (int q = 0; q < num_qp; q++) {
        QpModel& m = qp[q];
        if (m.error) continue;
        if (m.epsn != m.next_psn) {
          done = false;
          uint32_t psn = m.epsn;
          while (psn != m.next_psn) {
            int index = m.packet_at[psn];
            to_send.push_back(index);
            resent.insert(index);
            psn = (psn + all_packets[index].count) & PSN_MASK;
          }
        }
      }
      if (done) return true;
    }
    return false;
  }

  void final_checks(bool all_done) {
    CHECK(all_done, "traffic did not complete");
    for (int i = 0; i < 3000 && (!quiet() || dut->rxo_host_cqe_valid); i++) step();
    for (int i = 0; i < 2000; i++) step();
    for (auto it = expect_seg.begin(); it != expect_seg.end();) {
      if (!it->second.optional) {
        ++it;
        continue;
      }
      for (uint32_t i = 0; i < it->second.len; i++) expect_mem.erase(it->first + i);
      it = expect_seg.erase(it);
    }
    CHECK(expect_seg.empty(), "%zu expected writes never issued", expect_seg.size());
    CHECK(dut_mem == expect_mem, "memory differs (%zu bytes written, %zu expected)",
          dut_mem.size(), expect_mem.size());
    for (auto& e : expect_mem) {
      auto it = dut_mem.find(e.first);
      if (it == dut_mem.end() || it->second != e.second) {
        CHECK(false, "byte at %llx", (unsigned long long)e.first);
        break;
      }
    }
    for (int h = 0; h < 256; h++) CHECK(!buffers[h].busy, "handle %d never freed", h);
    CHECK(ackq_count == ackq_expect, "ACK queue pushes %ld, expected %ld", ackq_count,
          ackq_expect);
    CHECK(tmr_count == tmr_expect, "ACK timer arms %ld, expected %ld", tmr_count, tmr_expect);
    CHECK(park_count == no_job_naks, "%ld NAKs parked, expected %ld", park_count, no_job_naks);
    CHECK(job_expect.empty(), "%zu READ jobs missing", job_expect.size());
    CHECK(rdresp_expect.empty(), "%zu READ response reports missing", rdresp_expect.size());
    for (auto& e : rderr_expect)
      CHECK(e.second == 0, "QP %d: %d sink check failures not reported", e.first, e.second);
    CHECK(drop_by_id[EVT_DROP_BASE + DROP_DUPLICATE] >= late_dropped,
          "%ld late READ responses, %ld DUPLICATE drops", late_dropped,
          drop_by_id[EVT_DROP_BASE + DROP_DUPLICATE]);
    CHECK(rdfence_count == (long)read_responses.size() - rderr_total,
          "%ld READ fences for %zu responses, %ld of them late or failing their sink check",
          rdfence_count, read_responses.size(), rderr_total);
    CHECK(jobs_free == jobs_total, "READ job slots leaked (%d free)", jobs_free);
    for (int q = 0; q < num_qp; q++) {
      QpModel& m = qp[q];
      uint32_t expected = m.error ? (uint32_t)m.wqes.size() : (uint32_t)m.sr_messages.size();
      CHECK(m.next_cqe == expected, "qp %d: %u CQEs, expected %u", q, m.next_cqe, expected);
    }
    if (g_errors)
      for (auto& d : drop_by_id) std::printf("  event %d: %ld\n", d.first, d.second);
    std::printf("  %s: %zu packets, %ld CQEs (%ld flush), %ld dup and %ld drop events, "
                "%ld READ jobs, %ld READ responses, %llu cycles\n",
                test.c_str(), all_packets.size() + read_responses.size(), cqe_count, flush_count,
                dup_events, drop_events, jobs_done, rdresp_count, (unsigned long long)cycle);
  }
};

// Scenarios
static void setup_qps(Bench& b, int n, int mtu_code) {
  b.num_qp = n;
  b.qp.assign(n, QpModel());
  for (int q = 0; q < n; q++) {
    b.qp[q].pd = 0x40 + q;
    b.qp[q].cq = q % 64;
    b.qp[q].mtu_code = mtu_code;
    b.qp[q].rq_base = 0x70000000ull + (uint64_t)q * 0x10000;
    b.qp[q].rq_log = 7;
  }
}

static void start(Bench& b) {
  b.reset(5);
  b.wait_sweep();
  for (int q = 0; q < b.num_qp; q++) b.configure_qp(q);
}

// Destination ranges, one region per QP
static uint64_t dest_base(int q) { return 0x100000000ull + (uint64_t)q * 0x1000000; }

static void traffic(Bench& b, int messages_per_qp, bool with_send, bool with_imm,
                    bool with_read, uint32_t max_len) {
  std::vector<uint64_t> cursor(b.num_qp);
  std::vector<int> region(b.num_qp), lregion(b.num_qp);
  for (int q = 0; q < b.num_qp; q++) {
    region[q] = b.add_region(b.qp[q].pd, dest_base(q), 0x800000,
                             RIGHT_REMOTE_WRITE | RIGHT_REMOTE_READ);
    lregion[q] = b.add_region(b.qp[q].pd, dest_base(q) + 0x800000, 0x800000, RIGHT_LOCAL_WRITE);
    cursor[q] = dest_base(q) + pick(0, 4000);
  }
  std::vector<uint64_t> lcursor(b.num_qp);
  for (int q = 0; q < b.num_qp; q++) lcursor[q] = dest_base(q) + 0x800000 + pick(0, 4000);
  for (int i = 0; i < messages_per_qp; i++) {
    for (int q = 0; q < b.num_qp; q++) {
      int kind = 0;
      uint64_t r = pick(0, 99);
      if (with_imm && r < 25) kind = 1;
      else if (with_send && r < 55) kind = 2;
      else if (with_read && r < 70) kind = 3;
      uint32_t len = (uint32_t)pick(0, max_len);
      if (chance(0.1)) len = 0;
      if (kind == 2) {
        b.post_wqe(q, lcursor[q], len + (uint32_t)pick(0, 64), b.regions[lregion[q]].key);
        b.add_message(q, 2, 0, 0, len);
        lcursor[q] += len + pick(1, 300);
      } else {
        b.add_message(q, kind, cursor[q], b.regions[region[q]].key, len);
        if (kind == 1) b.post_wqe(q, 0, 0, 0);
        if (kind != 3) cursor[q] += len + pick(1, 300);
      }
    }
  }
  for (int q = 0; q < b.num_qp; q++)
    if (!b.qp[q].wqes.empty()) b.ring(q);
}

// READ responses at distinct PSNs inside their QP's window, so each is awaited
static void read_responses(Bench& b, int count) {
  for (int q = 0; q < b.num_qp; q++) {
    b.qp[q].una = (uint32_t)pick(0, PSN_MASK);
    b.qp[q].sent = (b.qp[q].una + 8 * (uint32_t)count + 8) & PSN_MASK;
    b.upd_queue.push_back({q, false});
  }
  for (int i = 0; i < 40; i++) b.step();
  for (int q = 0; q < b.num_qp; q++) {
    uint64_t sink = dest_base(q) + 0xC00000;
    int r = b.add_region(b.qp[q].pd, sink, 0x200000, RIGHT_LOCAL_WRITE);
    uint32_t offset = (uint32_t)pick(0, 5000);
    for (int i = 0; i < count; i++) {
      uint32_t len = (uint32_t)pick(1, 1024);
      b.add_read_response(q, sink, b.regions[r].key, offset, len,
                          b.qp[q].una + 8 * i + (int64_t)pick(0, 7));
      offset += len + (uint32_t)pick(1, 100);
    }
  }
  // Responses are placed without an op, so they are expected as soon as they are queued
  for (size_t i = 0; i < b.read_responses.size(); i++) {
    const Packet& p = b.read_responses[i];
    b.expect_placement(-1 - (int)i, p.raddr + p.offset);
    b.rdresp_expect.insert({p.qpn, p.psn});
  }
}

// READ responses of which every third carries a wrong sink key: those are never placed and
// never reported to the ACK path. One inside the requester's window (UNA up to the next PSN)
// is reported as a sink check failure. A late one, below UNA or past the PSNs sent, is never
// placed or reported, whether its sink check passes or not, and is dropped as a duplicate.
static void read_bad_sink(Bench& b, int count, bool late) {
  for (int q = 0; q < b.num_qp; q++) {
    b.qp[q].una = (uint32_t)pick(0, PSN_MASK);
    b.qp[q].sent = (b.qp[q].una + 100) & PSN_MASK;
    b.upd_queue.push_back({q, false});
  }
  for (int i = 0; i < 40; i++) b.step();
  for (int q = 0; q < b.num_qp; q++) {
    uint64_t sink = dest_base(q) + 0xC00000;
    int r = b.add_region(b.qp[q].pd, sink, 0x200000, RIGHT_LOCAL_WRITE);
    uint32_t offset = (uint32_t)pick(0, 5000);
    for (int i = 0; i < count; i++) {
      uint32_t len = (uint32_t)pick(1, 1024);
      bool bad = i % 3 == 2;
      bool below = late && i % 2 == 0;
      // PSNs stay distinct, so each report and fence names one response
      int64_t step = (int64_t)i * 11;
      int64_t psn = !late ? b.qp[q].una + step
                    : below ? (int64_t)b.qp[q].una + PSN_MASK - step * 40 - (int64_t)pick(0, 400)
                            : b.qp[q].sent + step * 40 + pick(0, 400);
      int id = b.add_read_response(q, sink, b.regions[r].key ^ (bad ? 0x10000 : 0), offset, len,
                                   psn);
      const Packet& p = b.read_responses[id];
      if (late) {
        b.late_dropped++;
        b.rderr_total++;
      } else if (bad) {
        b.rderr_expect[q]++;
        b.rderr_total++;
      } else {
        b.expect_placement(-1 - id, p.raddr + p.offset);
        b.rdresp_expect.insert({p.qpn, p.psn});
      }
      offset += len + (uint32_t)pick(1, 100);
    }
  }
}

#include "tb_rxo_order.h"
#include "tb_rxo_read.h"
#include "tb_rxo_werr.h"
#include "tb_rxo_admit.h"
#include "tb_rxo_hold.h"
#include "tb_rxo_reset.h"

static int run(const std::string& name) {
  Bench b(name);
  if (name == "write_one_qp") {
    setup_qps(b, 1, 2);
    start(b);
    traffic(b, 60, false, false, false, 6000);
    b.schedule(0, 0, 0);
    b.final_checks(b.run_to_completion(4));
  } else if (name == "write_imm") {
    setup_qps(b, 2, 4);
    start(b);
    traffic(b, 40, false, true, false, 9000);
    b.schedule(2, 0, 0);
    b.final_checks(b.run_to_completion(4));
  } else if (name == "reorder") {
    setup_qps(b, 6, 1);
    start(b);
    traffic(b, 30, true, true, false, 3000);
    b.schedule(12, 0.05, 0.05);
    b.final_checks(b.run_to_completion(30));
  } else if (name == "send_rnr") {
    setup_qps(b, 2, 2);
    start(b);
    traffic(b, 30, true, true, false, 2500);
    // Doorbells go late, so early SENDs meet an empty RQ
    std::deque<std::pair<int, uint32_t>> late;
    late.swap(b.db_queue);
    b.schedule(3, 0, 0);
    for (int i = 0; i < 3000; i++) b.step();
    b.db_queue.swap(late);
    b.final_checks(b.run_to_completion(30));
  } else if (name == "send_owner") {
    // QP 0's SEND resolves its receive WQE while QP 1's later SEND packets, whose WQE is
    // cached, queue behind it. Holding translation back lets them pile up in the receive WQE
    // lookup. Every buffer translation must carry the QPN of the SEND it is for, which is the
    // QP whose region holds the buffer.
    setup_qps(b, 2, 0);
    start(b);
    uint32_t key[2];
    for (int q = 0; q < 2; q++)
      key[q] = b.regions[b.add_region(b.qp[q].pd, dest_base(q), 0x100000, RIGHT_LOCAL_WRITE)].key;
    b.post_wqe(1, dest_base(1) + 0x100, 4000, key[1]);
    b.post_wqe(0, dest_base(0) + 0x200, 300, key[0]);
    int long_send = b.add_message(1, 2, 0, 0, 3000);
    b.add_message(0, 2, 0, 0, 200);
    b.ring(0);
    b.ring(1);

    std::vector<int> of_qp[2];
    for (size_t i = 0; i < b.all_packets.size(); i++)
      of_qp[b.all_packets[i].qpn].push_back((int)i);
    long taken[2] = {0, 0}, translated[2] = {0, 0}, waiting_at_qp0 = -1;
    b.intake_hook = [&](int index) {
      if (index >= 0) taken[b.all_packets[index].qpn]++;
    };
    b.mpt_hook = [&](int q, int, uint64_t va, uint32_t, uint32_t access) {
      if (access != RIGHT_LOCAL_WRITE) return;
      int owner = (int)((va - dest_base(0)) >> 24);
      CHECK(q == owner, "translation of a buffer of qp %d carries qpn %d", owner, q);
      if (owner == 0 && waiting_at_qp0 < 0) waiting_at_qp0 = taken[1] - translated[1];
      if (owner >= 0 && owner < 2) translated[owner]++;
    };

    // The first packet of QP 1 fills the cache with its WQE
    b.to_send.push_back(of_qp[1][0]);
    for (int i = 0; i < 400; i++) b.step();
    CHECK(translated[1] == 1, "the first SEND packet of qp 1 was not translated");

    b.mpt_hold = true;
    b.to_send.push_back(of_qp[0][0]);
    for (size_t i = 1; i < of_qp[1].size(); i++) b.to_send.push_back(of_qp[1][i]);
    for (int i = 0; i < 300; i++) b.step();
    b.mpt_hold = false;
    b.final_checks(b.run_to_completion(6));
    CHECK(translated[0] == 1, "qp 0's SEND was translated %ld times", translated[0]);
    CHECK(waiting_at_qp0 > 0, "no SEND packet of qp 1 waited when qp 0's SEND was translated");
    std::printf("  %ld SEND packets of qp 1 (message %d) waited behind qp 0's translation\n",
                waiting_at_qp0, long_send);
  } else if (name == "read") {
    setup_qps(b, 3, 2);
    start(b);
    traffic(b, 30, false, true, true, 20000);
    read_responses(b, 12);
    b.schedule(4, 0.05, 0.03);
    b.final_checks(b.run_to_completion(30));
  } else if (name == "read_bad_sink") {
    setup_qps(b, 3, 2);
    start(b);
    traffic(b, 10, false, true, true, 4000);
    read_bad_sink(b, 9, false);
    b.schedule(4, 0, 0);
    b.final_checks(b.run_to_completion(30));
  } else if (name == "read_late_sink") {
    // Late READ responses are dropped, never placed and never an error
    setup_qps(b, 3, 2);
    start(b);
    traffic(b, 10, false, true, true, 4000);
    read_bad_sink(b, 9, true);
    b.schedule(4, 0, 0);
    b.final_checks(b.run_to_completion(30));
  } else if (read_case(b, name)) {
  } else if (admit_case(b, name)) {
  } else if (hold_case(b, name)) {
  } else if (order_case(b, name)) {
  } else if (reset_case(b, name)) {
  } else if (write_error_case(b, name)) {
  } else if (name == "error_late") {
    // QP 1 goes to error while its packets wait for placement behind held write requests
    setup_qps(b, 3, 2);
    start(b);
    traffic(b, 24, true, true, false, 6000);
    b.schedule(2, 0, 0);
    for (int i = 0; i < 1500; i++) b.step();
    b.pw_hold = true;
    for (int i = 0; i < 300; i++) b.step();
    b.qp[1].error = true;
    b.upd_queue.push_back({1, true});
    b.step();
    size_t cut = 0;
    for (auto& s : b.expect_seg) cut += s.second.optional;
    CHECK(cut > 0, "no write of qp 1 waiting when its error was announced");
    for (int i = 0; i < 200; i++) b.step();
    b.pw_hold = false;
    b.run_to_completion(6);
    b.qp[1].next_psn = b.qp[1].epsn;
    b.final_checks(true);
    std::printf("  %zu writes of qp 1 waiting at its error\n", cut);
  } else if (name == "ring_wrap") {
    // Receive CQEs of 4-entry RQs carry the index in the ring, also after the ring wraps and
    // in the flush that ends the run
    setup_qps(b, 2, 1);
    for (int q = 0; q < 2; q++) b.qp[q].rq_log = 2;
    start(b);
    int region[2];
    for (int q = 0; q < 2; q++)
      region[q] = b.add_region(b.qp[q].pd, dest_base(q), 0x800000,
                               RIGHT_REMOTE_WRITE | RIGHT_LOCAL_WRITE);
    uint64_t cursor[2] = {dest_base(0), dest_base(1)};
    for (int round = 0; round < 7; round++) {
      size_t first = b.all_packets.size();
      for (int q = 0; q < 2; q++) {
        for (int i = 0; i < 3; i++) {
          uint32_t len = (uint32_t)pick(1, 1500);
          if (chance(0.5)) {
            b.post_wqe(q, cursor[q], len, b.regions[region[q]].key);
            b.add_message(q, 2, 0, 0, len);
          } else {
            b.post_wqe(q, 0, 0, 0);
            b.add_message(q, 1, cursor[q], b.regions[region[q]].key, len);
          }
          cursor[q] += len + pick(1, 200);
        }
        b.ring(q);
      }
      for (size_t i = first; i < b.all_packets.size(); i++) b.to_send.push_back((int)i);
      CHECK(b.run_to_completion(10), "round %d did not complete", round);
      for (int i = 0; i < 500; i++) b.step();
    }
    // Three WQEs left posted on QP 0 complete with FLUSH
    for (int i = 0; i < 3; i++) b.post_wqe(0, cursor[0], 64, b.regions[region[0]].key);
    b.ring(0);
    for (int i = 0; i < 50; i++) b.step();
    b.qp[0].error = true;
    b.upd_queue.push_back({0, true});
    b.final_checks(true);
  } else if (name == "backpressure") {
    b.p_ready = 0.25;
    setup_qps(b, 4, 3);
    start(b);
    traffic(b, 20, true, true, true, 5000);
    read_responses(b, 5);
    b.schedule(6, 0.03, 0.03);
    b.final_checks(b.run_to_completion(30));
  } else if (name == "ready_after_valid") {
    b.ready_after_valid = true;
    b.p_ready = 0.8;
    setup_qps(b, 3, 3);
    start(b);
    traffic(b, 20, true, true, true, 9000);
    read_responses(b, 5);
    b.schedule(4, 0.02, 0.02);
    b.final_checks(b.run_to_completion(30));
  } else if (name == "records") {
    // Many short completing messages arriving far out of order fill the record table
    setup_qps(b, 8, 0);
    start(b);
    traffic(b, 40, true, true, false, 300);
    b.schedule(60, 0.02, 0.02);
    b.final_checks(b.run_to_completion(40));
  } else if (name == "records_share") {
    // QP 0 loses its first packet and its later one-packet SENDs and WRITEs arrive behind the
    // hole, about 33 SENDs, while QPs 1 to 3 receive the same mix in order. QP 0 may hold 8
    // records for messages behind its oldest open one, so at most 8 of its SENDs reach their op
    // before the hole is filled, and its further SENDs are dropped as BUFFER_FULL and resent.
    const int drop_buffer_full = EVT_DROP_BASE + 11;
    setup_qps(b, 4, 0);
    start(b);
    traffic(b, 60, true, false, false, 200);
    long drops_hole = 0, drops_other = 0, ahead_sends = 0;
    bool hole_open = true;
    b.event_hook = [&](int id, int q) {
      if (id != drop_buffer_full) return;
      if (q == 0) drops_hole++;
      else drops_other++;
    };
    b.op_hook = [&](int q, uint32_t psn, int, uint64_t, uint64_t, bool) {
      if (q != 0 || !hole_open) return;
      auto found = b.qp[0].packet_at.find(psn);
      if (found != b.qp[0].packet_at.end() &&
          b.messages[b.all_packets[found->second].message].kind == 2)
        ahead_sends++;
    };
    int hole = -1;
    for (size_t i = 0; i < b.all_packets.size(); i++) {
      if (b.all_packets[i].qpn == 0 && hole < 0) hole = (int)i;
      else b.to_send.push_back((int)i);
    }
    for (int i = 0; i < 6000 && !b.quiet(); i++) b.step();
    hole_open = false;
    long hole_drops = drops_hole, other_drops = drops_other;
    CHECK(ahead_sends <= 8, "%ld SENDs of QP 0 reached their op behind its hole", ahead_sends);
    CHECK(hole_drops > 0, "QP 0 never ran out of records behind its hole");
    b.final_checks(b.run_to_completion(20));
    std::printf("  behind QP 0's hole %ld SENDs reached their op and %ld were dropped for want "
                "of a record, %ld packets of the other QPs dropped meanwhile\n",
                ahead_sends, hole_drops, other_drops);
  } else if (name == "error_flush") {
    setup_qps(b, 3, 2);
    start(b);
    traffic(b, 20, true, true, false, 3000);
    // A WRITE with a wrong key in the middle of QP 1 sends it to error
    size_t bad = b.messages.size() / 2;
    while (b.messages[bad].kind > 1 || b.messages[bad].len == 0) bad++;
    for (auto& p : b.all_packets)
      if (p.message == (int)bad) p.rkey ^= 0x10000;
    int bad_qp = b.messages[bad].qpn;
    b.schedule(0, 0, 0);
    bool done = b.run_to_completion(6);
    // The failing QP never completes, the others must
    (void)done;
    CHECK(b.qp[bad_qp].error, "qp %d did not go to error", bad_qp);
    b.qp[bad_qp].next_psn = b.qp[bad_qp].epsn;
    b.final_checks(true);
  } else if (name == "reset") {
    setup_qps(b, 2, 2);
    start(b);
    traffic(b, 20, true, true, false, 3000);
    b.schedule(4, 0, 0);
    for (int i = 0; i < 1500; i++) b.step();
    // Reset in mid-traffic, then a fresh run on the same design
    Bench fresh("reset");
    setup_qps(fresh, 2, 2);
    fresh.dut.swap(b.dut);
    start(fresh);
    traffic(fresh, 20, true, true, false, 3000);
    fresh.schedule(4, 0.02, 0.02);
    fresh.final_checks(fresh.run_to_completion(20));
    fresh.dut.swap(b.dut);
  } else {
    std::printf("unknown test %s\n", name.c_str());
    return 1;
  }
  b.dut->final();
  if (g_errors) {
    std::printf("FAIL %s (%ld mismatches)\n", name.c_str(), g_errors);
    return 1;
  }
  std::printf("PASS %s\n", name.c_str());
  return 0;
}

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  std::string name = argc > 1 ? argv[1] : "write_one_qp";
  uint64_t seed = argc > 2 ? std::strtoull(argv[2], nullptr, 0) : 1;
  rng.seed(seed);
  return run(name);
}
