// Transaction-level model of one vidalia-rdma endpoint
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <set>
#include <vector>

#include "vdl_memory.h"
#include "vdl_util.h"
#include "vdl_wire.h"

namespace vdl {

constexpr int kNumQp = 1024;
constexpr int kNumCq = 64;
constexpr int kNumRegion = 4096;
constexpr uint32_t kWindow = 128;
constexpr size_t kReadJobs = 32;  // READ-response jobs shared by every QP
constexpr size_t kReadJobsKept = 8;  // taken only by a QP that holds no job
constexpr int kReadResponsesPerRequest = 16;

enum QpState { kReset = 0, kInit = 1, kRtr = 2, kRts = 3, kError = 4 };
enum MarkCause { kMarkDupack = 0, kMarkBitmap = 1, kMarkRto = 2, kMarkRnr = 3 };

enum Status {
  kStOk = 0,
  kStFlush = 1,
  kStRetryExceeded = 2,
  kStRnrExceeded = 3,
  kStRemoteAccess = 4,
  kStRemoteInvalid = 5,
  kStLocalProtection = 6,
  kStAxiError = 7,
  kStCqOverflow = 8,
  kStLocalLength = 9,
  kStHostRequest = 10,
  kStRemoteSequence = 11,
};

enum DropReason {
  kDropNotReady = 0,
  kDropFcs,
  kDropMac,
  kDropEtherType,
  kDropIpHeader,
  kDropIpChecksum,
  kDropUdpPort,
  kDropLength,
  kDropCrc,
  kDropOpcode,
  kDropQpn,
  kDropBufferFull,
  kDropDuplicate,
  kDropOutside,
  kDropPool,
  kDropQpState,
  kNumDropReasons
};

struct Region {
  uint32_t key = 0;
  uint32_t pd = 0;
  uint32_t rights = 0;
  uint64_t va = 0;
  uint64_t length = 0;
  uint64_t phys = 0;
  uint32_t mode = 0;
  bool valid() const { return mode & 1; }
};

struct Segment {
  uint64_t phys;
  uint64_t length;
};

// Region table with the protection check and translation of the specification
class RegionTable {
 public:
  enum Right { kLocalRead = 1, kLocalWrite = 2, kRemoteRead = 4, kRemoteWrite = 8 };
  std::array<Region, kNumRegion> entries{};

  bool check(uint32_t key, uint32_t pd, uint32_t right, uint64_t va, uint64_t length) const;
  // Physical pieces of a checked range; page lists are read from memory
  std::vector<Segment> translate(uint32_t key, uint64_t va, uint64_t length, const Memory& memory) const;
};

struct QpConfig {
  uint32_t qpn = 0;
  uint32_t remote_qpn = 0;
  uint64_t dst_mac = 0;
  uint32_t dst_ip = 0;
  uint16_t src_port = 0;
  uint64_t sq_base = 0;
  int sq_log = 0;
  uint64_t rq_base = 0;
  int rq_log = 0;
  int mtu_code = 4;
  int cls = 0;
  int send_cq = 0;
  int recv_cq = 0;
  int pool_cap = 2;
  uint32_t pd = 0;
  int loss_mode = 1;
  int dupack_threshold = 3;
  int retry_limit = 7;
  int rnr_limit = 7;
  int rnr_delay = 10;
  int ack_count = 4;
  int ack_time = 2;
  uint32_t send_psn = 0;
  uint32_t recv_psn = 0;
  uint32_t mtu() const { return 256u << mtu_code; }
};

// Host command words, shared by the model and the RTL host driver
struct Command {
  uint32_t code = 0;
  std::array<uint32_t, 32> args{};
};
struct CommandResult {
  uint32_t status = 0;
  std::array<uint32_t, 16> results{};
};

class Model {
 public:
  Model(Memory& memory, uint64_t seed);

  // Register view (the subset a host driver uses)
  void reg_write(uint32_t address, uint32_t value);
  uint32_t reg_read(uint32_t address);

  // Line side: a frame arrives, or the MAC asks for the next frame
  void receive(const Bytes& frame, bool bad_fcs, uint64_t cycle);
  bool next_frame(uint64_t cycle, Bytes* frame);
  void tick(uint64_t cycle);

  // Counters and observation
  std::array<uint64_t, kNumDropReasons> drops{};
  uint64_t read_jobs_refused = 0;  // NOT_READY drops of READ requests that found no job
  uint64_t read_jobs_freed = 0;
  uint64_t job_full_naks = 0;  // sequence NAKs sent for a refused READ request
  uint64_t job_full_riders = 0;  // of those, refusals whose NAK rode on a queued ACK
  uint64_t frames_sent = 0;
  uint64_t retransmissions = 0;
  uint64_t acks_sent = 0;
  uint32_t qp_state(uint32_t qpn) const { return qps_[qpn].state; }
  // Host address ranges whose writes get an error response, as a test's host port would give
  std::vector<std::pair<uint64_t, uint64_t>> write_errors;

 private:
  struct SendMessage {
    uint32_t wqe_index = 0;
    uint8_t wop = 0;
    uint32_t length = 0;
    uint64_t laddr = 0;
    uint32_t lkey = 0;
    uint32_t imm = 0;
    uint64_t raddr = 0;
    uint32_t rkey = 0;
    uint32_t first_psn = 0;
    uint32_t packets = 0;
    uint32_t sent = 0;  // packets (or READ PSNs) sent at least once
    bool started = false;
    uint32_t msn = 0;
    uint32_t sr_msn = 0;
    bool placed_error = false;
  };
  struct PendingReceive {
    uint32_t sr_msn = 0;
    uint32_t last_psn = 0;
    bool last_seen = false;
    uint32_t length = 0;
    uint32_t imm = 0;
    bool is_send = false;
    uint32_t status = kStOk;
  };
  struct ReadJob {
    uint32_t psn = 0;  // PSN of the next response
    uint32_t left = 0;
    uint32_t msn = 0;
    uint64_t raddr = 0;  // address to read
    uint32_t rkey = 0;
    uint32_t offset = 0;
    uint32_t msg_len = 0;
    uint32_t first_offset = 0;
    uint64_t sink_addr = 0;
    uint32_t sink_key = 0;
    uint32_t echo_ts = 0;  // timestamp of the request, echoed by each response
  };
  struct Qp {
    QpConfig config;
    int state = kReset;
    int cause = 0;
    bool drained = true;

    // requester
    uint32_t next_psn = 0;
    uint32_t una = 0;
    uint32_t cumulative = 0;  // highest cumulative PSN received, which UNA follows up to an awaited READ PSN
    uint32_t send_msn = 0;
    uint32_t sr_msn = 0;
    uint16_t sq_pi = 0;
    uint16_t sq_fetched = 0;
    std::deque<SendMessage> messages;  // posted and not yet completed, in post order
    std::set<uint32_t> sacked;          // PSNs SACKed above UNA
    std::set<uint32_t> awaited_read;    // READ PSNs whose response has not arrived
    std::set<uint32_t> retransmit;      // marked PSNs, as offsets from UNA at marking
    int retry_count = 0;
    int rnr_count = 0;
    int backoff = 0;
    int dupack_count = 0;
    bool recovering = false;
    uint32_t recovery_psn = 0;
    uint32_t round_ts = 0;
    bool round_open = false;  // a bitmap round waits for an echo of its last resend
    uint64_t rto_deadline = 0;
    uint64_t rnr_until = 0;
    double srtt = 0, rttvar = 0;
    bool have_rtt = false;

    // responder
    uint32_t epsn = 0;
    uint32_t rx_msn = 0;  // completed SEND and WRITE-with-immediate messages
    uint32_t rx_all_msn = 0;
    std::set<uint32_t> received;  // ahead PSNs already placed
    std::map<uint32_t, PendingReceive> receives;
    uint16_t rq_pi = 0;
    uint32_t echo_ts = 0;
    int since_ack = 0;
    bool ack_pending = false;
    uint64_t ack_deadline = 0;
    bool nak_pending = false;
    uint8_t nak_syndrome = 0;
    uint32_t nak_psn = 0;
    bool nak_at_epsn = false;  // a sequence NAK names EPSN as it is when the NAK is built
    std::deque<ReadJob> read_jobs;
    bool read_nak_run = false;  // a READ request was dropped with a sequence NAK
    bool job_nak_waiting = false;  // a job-full NAK waits for a freed job
    bool job_nak_queued = false;   // the next ACK sent is a job-full NAK
    int mark_cause = 0;  // of the last mark, as counter event 2 + cause
  };
  struct Cq {
    uint64_t base = 0;
    int log = 0;
    uint32_t pi = 0;
    uint32_t ci = 0;
    bool overflowed = false;
  };

  void command(uint32_t code);
  uint32_t modify_qp(Qp& qp, const std::array<uint32_t, 32>& a);
  void fill_query(const Qp& qp);
  void fetch_wqes(Qp& qp);
  void to_error(Qp& qp, int cause);
  size_t read_jobs_taken() const;
  bool read_job_allowed(const Qp& qp) const;
  void read_jobs_released(size_t count);
  void refuse_read(Qp& qp);
  void queue_ack(Qp& qp);
  bool read_source_failed(Qp& qp);
  void record_sequence_nak(Qp& qp);
  void flush(Qp& qp);
  void write_cqe(int cq, uint8_t opcode, uint8_t status, uint16_t index, uint32_t qpn, uint32_t length, uint32_t imm,
                 Qp* owner);
  void complete_sends(Qp& qp);
  void complete_receives(Qp& qp);

  // Requester
  bool build_request(Qp& qp, uint32_t psn, bool retransmission, uint64_t cycle, Packet* packet);
  SendMessage* message_of(Qp& qp, uint32_t psn);
  void handle_ack(Qp& qp, const Packet& packet, uint64_t cycle);
  void handle_read_response(Qp& qp, const Packet& packet, uint64_t cycle);
  void advance_una(Qp& qp, uint32_t cumulative, const Packet& packet, uint64_t cycle);
  void mark_retransmit(Qp& qp, uint32_t psn);
  uint64_t rto_cycles(const Qp& qp) const;
  void arm_rto(Qp& qp, uint64_t cycle);

  // Responder
  void handle_request(Qp& qp, const Packet& packet, uint64_t cycle);
  bool place(Qp& qp, const Packet& packet, uint8_t* syndrome);
  void request_ack(Qp& qp, bool now, uint64_t cycle);
  Packet ack_packet(Qp& qp, uint64_t cycle);
  Packet base_packet(const Qp& qp) const;

  Memory& memory_;
  Rng rng_;
  RegionTable regions_;
  std::vector<Qp> qps_;
  std::array<Cq, kNumCq> cqs_{};
  std::array<uint32_t, 32> cmd_args_{};
  std::array<uint32_t, 16> cmd_results_{};
  uint32_t cmd_status_ = 0;
  uint32_t ctrl_ = 0;
  uint64_t mac_ = 0;
  uint32_t ip_ = 0;
  uint16_t udp_port_ = 0x5644;
  uint32_t tick_ = 384;
  uint32_t rto_min_ = 50, rto_max_ = 50000, rto_init_ = 1000;
  uint32_t irq_status_ = 0;
  uint32_t err_qp_ = 0;
  uint64_t now_ = 0;
  std::deque<uint32_t> ack_queue_;  // QPNs with an ACK or NAK to send
  std::deque<uint32_t> job_nak_queue_;  // QPNs whose job-full NAK waits, in refusal order
  size_t jobs_freed_unclaimed_ = 0;
  uint32_t read_turn_ = 0;  // QPN of the last READ response sent
  void count_event(uint32_t qpn, int event) { qp_counters_[qpn][size_t(event)]++; }
  std::map<uint32_t, std::array<uint64_t, 64>> qp_counters_;
  std::array<uint32_t, 64> counter_select_{};
  uint32_t counter_index_ = 0;
  uint32_t counter_high_ = 0;
  std::set<uint32_t> active_;       // QPNs with requester work
};

}  // namespace vdl
