// vdl_rxp testbench: each frame's outcome comes from a checker model written from the format
#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "../txb/wire_ref.h"
#include "Vdut.h"
#include "verilated.h"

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

namespace {

constexpr int kGood = -1;
constexpr int kDropNotReady = 0;
constexpr int kDropFcs = 1;
constexpr int kDropMac = 2;
constexpr int kDropEthertype = 3;
constexpr int kDropIpHeader = 4;
constexpr int kDropIpChecksum = 5;
constexpr int kDropUdpPort = 6;
constexpr int kDropLength = 7;
constexpr int kDropCrc = 8;
constexpr int kDropOpcode = 9;
constexpr int kDropQpn = 10;
constexpr int kDropBufferFull = 11;
constexpr int kEvtRxPacket = 1;
constexpr int kEvtEcn = 8;
constexpr int kEvtDropBase = 16;
constexpr int kChunks = 256;
constexpr int kRxoQueue = 256;

template <size_t N>
void put_bytes(VlWide<N>& wide, const uint8_t* bytes) {
  for (size_t i = 0; i < N; i++)
    wide[i] = uint32_t(bytes[4 * i]) | uint32_t(bytes[4 * i + 1]) << 8 |
              uint32_t(bytes[4 * i + 2]) << 16 | uint32_t(bytes[4 * i + 3]) << 24;
}

template <size_t N>
uint8_t get_byte(const VlWide<N>& wide, int k) {
  return uint8_t(wide[k / 4] >> (8 * (k % 4)));
}

uint64_t be(const std::vector<uint8_t>& bytes, size_t at, int count) {
  return wire::get_be(bytes, at, count);
}

// Outcome of one frame from the format's checks, in the order the specification gives them.
// The frame is seen as the MAC delivers it: whole beats, with whatever fills the last one.
int check_frame(const std::vector<uint8_t>& padded, size_t len, bool tuser, bool ready,
                const wire::Config& local) {
  if (!ready) return kDropNotReady;
  if (tuser) return kDropFcs;
  if (be(padded, 0, 6) != local.mac) return kDropMac;
  if (be(padded, 12, 2) != 0x0800) return kDropEthertype;
  if (padded[14] != 0x45 || padded[23] != 17 || be(padded, 30, 4) != local.ip) return kDropIpHeader;
  uint32_t sum = 0;
  for (int i = 14; i < 34; i += 2) sum += uint32_t(be(padded, i, 2));
  while (sum >> 16) sum = (sum & 0xffff) + (sum >> 16);
  if (sum != 0xffff) return kDropIpChecksum;
  if (be(padded, 36, 2) != local.udp_port) return kDropUdpPort;
  if (len < size_t(wire::kMinFrame) || be(padded, 16, 2) + 14 != len ||
      be(padded, 38, 2) + 34 != len)
    return kDropLength;
  std::vector<uint8_t> frame(padded.begin(), padded.begin() + long(len));
  uint32_t trailer = 0;
  for (int i = 0; i < 4; i++) trailer |= uint32_t(frame[len - 4 + i]) << (8 * i);
  if (wire::trailer_crc(frame) != trailer) return kDropCrc;
  const uint8_t opcode = frame[42];
  if (!wire::known_opcode(opcode) || frame[44] != 0x01) return kDropOpcode;
  const size_t pay = len - wire::kMinFrame;
  if (!wire::carries_payload(opcode) && pay != 0) return kDropLength;
  if (pay > 4096) return kDropLength;
  if (wire::needs_payload(opcode) && pay == 0) return kDropLength;
  if (be(frame, 46, 4) >= 1024) return kDropQpn;
  return kGood;
}

int chunks_for(size_t payload) { return payload <= 256 ? 1 : int((payload + 255) / 256); }

struct Frame {
  std::vector<uint8_t> padded;
  size_t len = 0;
  bool tuser = false;
  int reason = kGood;
  int gap = 0;  // idle cycles before the frame
};

struct Expected {
  int reason;
  uint32_t qpn;
  size_t len;
  bool ce;
  bool to_loss;
  std::vector<uint8_t> frame;
};

class Bench {
 public:
  explicit Bench(uint64_t seed) : rng_(seed) {
    context_ = std::make_unique<VerilatedContext>();
    dut_ = std::make_unique<Vdut>(context_.get());
    local_.mac = 0x02a0b1c2d3e4ull;
    local_.ip = 0x0a000002;
    local_.udp_port = 0x12b7;
    peer_.mac = 0x0266778899aaull;
    peer_.ip = 0x0a000001;
    peer_.udp_port = local_.udp_port;
  }

  std::mt19937_64& rng() { return rng_; }
  bool chance(double p) { return std::uniform_real_distribution<double>(0, 1)(rng_) < p; }
  uint32_t pick(uint32_t lo, uint32_t hi) {
    return std::uniform_int_distribution<uint32_t>(lo, hi)(rng_);
  }

  // Environment
  double pkt_ready_rate = 1.0;
  double loss_ready_rate = 1.0;
  double data_ready_rate = 1.0;
  double free_rate = 1.0;
  size_t hold_handles = 0;  // handles kept before frees start, freed in random order
  bool init_done = true;
  bool rx_enable = true;
  bool reads_on = true;
  int max_gap = 0;

  // A MAC that is not reset with the core may go on with the frame it was sending.
  bool resume_after_reset = false;

  void reset(int cycles = 3) {
    Frame rest;
    const bool resume = resume_after_reset && !frames_.empty() && beat_index_ > 0;
    if (resume) {
      const Frame& cut = frames_.front();
      rest.padded.assign(cut.padded.begin() + 64 * beat_index_, cut.padded.end());
      rest.len = cut.len - 64 * size_t(beat_index_);
      rest.tuser = cut.tuser;
    }
    dut_->rst_n = 0;
    dut_->rx_axis_tvalid = 0;
    dut_->rxo_rxp_pkt_ready = 0;
    dut_->loss_rxp_pkt_ready = 0;
    dut_->rxo_rxp_rd_valid = 0;
    dut_->rxo_rxp_free_valid = 0;
    dut_->rxo_rxp_data_ready = 0;
    for (int i = 0; i < cycles; i++) {
      settle();
      CHECK(!dut_->rx_axis_tready && !dut_->rxp_rxo_pkt_valid && !dut_->rxp_loss_pkt_valid &&
                !dut_->rxp_rxo_rd_ready && !dut_->rxp_rxo_data_valid && !dut_->rxp_obs_evt_valid,
            "outputs active in reset");
      rise();
    }
    dut_->rst_n = 1;
    frames_.clear();
    expected_.clear();
    expect_rxo_.clear();
    expect_loss_.clear();
    expect_ecn_.clear();
    to_read_.clear();
    held_.clear();
    free_now_.clear();
    returning_.clear();
    live_.assign(kChunks, false);
    reads_.clear();
    read_on_ = false;
    read_beat_ = 0;
    beat_on_ = false;
    beat_index_ = 0;
    chunks_in_use_ = 0;
    rxo_queued_ = 0;
    if (resume) frames_.push_back(rest);
  }

  // Build a good frame from the peer to this end
  Frame good_frame(const wire::Packet& pkt, uint32_t wire_qpn) {
    wire::Path path;
    path.dmac = local_.mac;
    path.dest_ip = local_.ip;
    path.src_port = uint16_t(rng_());
    path.remote_qpn = wire_qpn;
    Frame frame;
    frame.padded = wire::build(peer_, path, pkt);
    frame.len = frame.padded.size();
    return frame;
  }

  wire::Packet random_packet(uint8_t opcode, int pay_len) {
    wire::Packet pkt;
    pkt.opcode = opcode;
    pkt.flags = uint8_t(rng_());
    pkt.syndrome = uint8_t(pick(1, 4));
    pkt.psn = uint32_t(rng_()) & 0xffffff;
    pkt.msn = uint32_t(rng_()) & 0xffffff;
    pkt.offset = uint32_t(rng_());
    pkt.msg_len = uint32_t(rng_());
    pkt.raddr = rng_();
    pkt.rkey = uint32_t(rng_());
    pkt.imm = uint32_t(rng_());
    pkt.ts = uint32_t(rng_());
    pkt.sink_addr = rng_();
    pkt.sink_key = uint32_t(rng_());
    pkt.echo_ts = uint32_t(rng_());
    for (auto& byte : pkt.sack) byte = uint8_t(rng_());
    pkt.tclass = uint8_t(pick(0, 7));
    pkt.ecn = chance(0.2) ? 3 : 2;
    pkt.payload.resize(pay_len);
    for (auto& byte : pkt.payload) byte = uint8_t(rng_());
    return pkt;
  }

  // Queue a frame; its outcome is worked out when its first beat is sent
  void send(Frame frame) {
    if (max_gap) frame.gap = int(pick(0, max_gap));
    frames_.push_back(std::move(frame));
  }

  void step() {
    drive();
    settle();
    sample();
    rise();
  }

  bool drain(long limit = 400000) {
    long spent = 0;
    while (!frames_.empty() || beat_on_ || !expected_.empty() || !expect_rxo_.empty() ||
           !expect_loss_.empty() || !to_read_.empty() || !reads_.empty()) {
      step();
      if (++spent > limit) {
        CHECK(false, "did not drain: %zu frames, %zu outcomes, %zu rxo, %zu loss, %zu reads",
              frames_.size(), expected_.size(), expect_rxo_.size(), expect_loss_.size(),
              to_read_.size());
        return false;
      }
    }
    for (int i = 0; i < 12; i++) step();
    return true;
  }

  void free_all() {
    while (!held_.empty()) {
      const size_t at = pick(0, uint32_t(held_.size() - 1));
      free_now_.push_back(held_[at]);
      held_.erase(held_.begin() + long(at));
    }
    while (!free_now_.empty()) step();
    for (int i = 0; i < 4; i++) step();
  }

  long cycle() const { return cycle_; }
  long frames_done() const { return frames_done_; }
  long drops(int reason) const { return drop_counts_[reason]; }
  const wire::Config& local() const { return local_; }
  int chunks_in_use() const { return chunks_in_use_; }
  int& rxo_queued() { return rxo_queued_; }
  long first_beat() const { return first_beat_; }
  long last_beat() const { return last_beat_; }
  long beats_in() const { return beats_in_; }

  // Buffer and request-queue models; the queue model holds only while vdl_rxo takes nothing
  bool model_buffer = false;
  bool model_queue = false;

 private:
  // A freed handle's chunks count as free for a frame whose first beat is sent two cycles later.
  void free_handle(uint32_t handle) {
    dut_->rxo_rxp_free_valid = 1;
    dut_->rxo_rxp_free_handle = handle;
    live_[handle] = false;
    returning_.push_back({cycle_ + 2, handle_chunks_[handle]});
  }

  void settle_frees() {
    while (!returning_.empty() && returning_.front().first <= cycle_) {
      chunks_in_use_ -= returning_.front().second;
      returning_.pop_front();
    }
  }

  void start_frame(Frame& frame) {
    settle_frees();
    const bool ready = init_done && rx_enable;
    frame.reason = check_frame(frame.padded, frame.len, frame.tuser, ready, local_);
    const std::vector<uint8_t>& bytes = frame.padded;
    const bool to_loss = bytes.size() > 42 && wire::is_ack_or_nak(bytes[42]);
    if (frame.reason == kGood && !to_loss && model_buffer) {
      const int need = chunks_for(frame.len - wire::kMinFrame);
      if (kChunks - chunks_in_use_ < need || (model_queue && rxo_queued_ >= kRxoQueue)) {
        frame.reason = kDropBufferFull;
      } else {
        chunks_in_use_ += need;
        rxo_queued_++;
      }
    }
    Expected expected;
    expected.reason = frame.reason;
    expected.qpn = uint32_t(be(bytes, 46, 4)) & 1023;
    expected.len = frame.len;
    expected.ce = (bytes[15] & 3) == 3;
    expected.to_loss = to_loss;
    expected.frame.assign(bytes.begin(), bytes.begin() + long(frame.len));
    expected_.push_back(expected);
    if (frame.reason == kGood) {
      if (to_loss) expect_loss_.push_back(expected);
      else expect_rxo_.push_back(expected);
      if (expected.ce) expect_ecn_.push_back(expected.qpn);
    }
    // Send whole beats only up to the frame end, filling the last one with noise
    const size_t beats = std::max<size_t>(1, (frame.len + 63) / 64);
    const size_t have = frame.padded.size();
    frame.padded.resize(64 * beats);
    for (size_t at = have; at < frame.padded.size(); at++) frame.padded[at] = uint8_t(rng_());
  }

  void drive() {
    dut_->ctx_init_done = init_done;
    dut_->host_cfg_rx_enable = rx_enable;
    dut_->host_cfg_mac = local_.mac;
    dut_->host_cfg_ip = local_.ip;
    dut_->host_cfg_udp_port = local_.udp_port;
    dut_->rxo_rxp_free_valid = 0;

    // Line input, one beat at a time, held while tready is low
    if (!beat_on_ && !frames_.empty()) {
      Frame& frame = frames_.front();
      if (beat_index_ == 0 && frame.gap > 0) {
        frame.gap--;
      } else {
        if (beat_index_ == 0) start_frame(frame);
        const int beats = int(frame.padded.size() / 64);
        put_bytes(dut_->rx_axis_tdata, &frame.padded[64 * beat_index_]);
        const bool last = beat_index_ == beats - 1;
        const size_t in_beat = last ? frame.len - 64 * size_t(beat_index_) : 64;
        dut_->rx_axis_tkeep = in_beat >= 64 ? ~0ull : ((1ull << in_beat) - 1);
        dut_->rx_axis_tlast = last;
        dut_->rx_axis_tuser = last && frame.tuser;
        beat_on_ = true;
      }
    }
    dut_->rx_axis_tvalid = beat_on_;

    dut_->rxo_rxp_pkt_ready = chance(pkt_ready_rate);
    dut_->loss_rxp_pkt_ready = chance(loss_ready_rate);
    dut_->rxo_rxp_data_ready = chance(data_ready_rate);

    // Payload reads, issued back to back and answered in order
    if (!read_on_ && !to_read_.empty() && reads_on) {
      read_on_ = true;
      dut_->rxo_rxp_rd_handle = to_read_.front().first;
    }
    dut_->rxo_rxp_rd_valid = read_on_;

    // Frees, in random order once enough handles are held
    if (!free_now_.empty()) {
      free_handle(free_now_.front());
      free_now_.pop_front();
    } else if (held_.size() > hold_handles && chance(free_rate)) {
      const size_t at = pick(0, uint32_t(held_.size() - 1));
      free_handle(held_[at]);
      held_.erase(held_.begin() + long(at));
    }
  }

  void sample() {
    if (beat_on_ && dut_->rx_axis_tready) {
      beats_in_++;
      if (first_beat_ < 0) first_beat_ = cycle_;
      last_beat_ = cycle_;
      beat_on_ = false;
      Frame& frame = frames_.front();
      if (++beat_index_ == int(frame.padded.size() / 64)) {
        beat_index_ = 0;
        frames_.pop_front();
      }
    }

    if (dut_->rxp_obs_evt_valid) take_event();

    if (dut_->rxp_loss_pkt_valid && dut_->loss_rxp_pkt_ready) {
      if (expect_loss_.empty()) {
        CHECK(false, "unexpected ACK/NAK descriptor");
      } else {
        const Expected& e = expect_loss_.front();
        const auto& f = e.frame;
        bool same = dut_->rxp_loss_pkt_qpn == e.qpn && dut_->rxp_loss_pkt_opcode == f[42] &&
                    dut_->rxp_loss_pkt_syndrome == (f[45] & 7) &&
                    dut_->rxp_loss_pkt_psn == (be(f, 50, 4) & 0xffffff) &&
                    dut_->rxp_loss_pkt_msn == (be(f, 54, 4) & 0xffffff) &&
                    dut_->rxp_loss_pkt_echo_ts == be(f, 102, 4);
        for (int k = 0; k < 16; k++) same = same && get_byte(dut_->rxp_loss_pkt_sack, k) == f[86 + k];
        CHECK(same, "ACK/NAK descriptor fields differ (qpn %u opcode %02x)", e.qpn, f[42]);
        expect_loss_.pop_front();
      }
    }

    if (dut_->rxp_rxo_pkt_valid && dut_->rxo_rxp_pkt_ready) {
      if (expect_rxo_.empty()) {
        CHECK(false, "unexpected request descriptor");
      } else {
        const Expected& e = expect_rxo_.front();
        const auto& f = e.frame;
        // A READ response hands on its echo timestamp (bytes 60-63) in place of its own
        const bool response = f[42] >= 0x0D && f[42] <= 0x10;
        const uint32_t ts = response ? be(f, 102, 4) : be(f, 82, 4);
        const bool same =
            dut_->rxp_rxo_pkt_qpn == e.qpn && dut_->rxp_rxo_pkt_opcode == f[42] &&
            dut_->rxp_rxo_pkt_flags == f[43] &&
            dut_->rxp_rxo_pkt_psn == (be(f, 50, 4) & 0xffffff) &&
            dut_->rxp_rxo_pkt_msn == (be(f, 54, 4) & 0xffffff) &&
            dut_->rxp_rxo_pkt_offset == be(f, 58, 4) && dut_->rxp_rxo_pkt_msg_len == be(f, 62, 4) &&
            dut_->rxp_rxo_pkt_raddr == be(f, 66, 8) && dut_->rxp_rxo_pkt_rkey == be(f, 74, 4) &&
            dut_->rxp_rxo_pkt_imm == be(f, 78, 4) && dut_->rxp_rxo_pkt_ts == ts &&
            dut_->rxp_rxo_pkt_sink_addr == be(f, 86, 8) &&
            dut_->rxp_rxo_pkt_sink_key == be(f, 94, 4) &&
            dut_->rxp_rxo_pkt_pay_len == e.len - wire::kMinFrame;
        CHECK(same, "request descriptor fields differ (qpn %u opcode %02x)", e.qpn, f[42]);
        const uint32_t handle = dut_->rxp_rxo_pkt_handle;
        CHECK(!live_[handle], "handle %u handed out twice", handle);
        live_[handle] = true;
        handle_chunks_[handle] = chunks_for(e.len - wire::kMinFrame);
        std::vector<uint8_t> payload(f.begin() + wire::kHeader, f.end() - 4);
        to_read_.push_back({handle, payload});
        expect_rxo_.pop_front();
        if (rxo_queued_ > 0) rxo_queued_--;
      }
    }

    if (dut_->rxp_rxo_data_valid && dut_->rxo_rxp_data_ready) {
      if (reads_.empty()) {
        CHECK(false, "read data without a read");
      } else {
        const auto& payload = reads_.front().second;
        const int beats = payload.empty() ? 1 : int((payload.size() + 63) / 64);
        for (int k = 0; k < 64; k++) {
          const size_t at = size_t(64 * read_beat_ + k);
          if (at < payload.size()) {
            CHECK(get_byte(dut_->rxp_rxo_data, k) == payload[at],
                  "payload byte %zu of %zu differs", at, payload.size());
          }
        }
        const bool last = read_beat_ == beats - 1;
        CHECK(bool(dut_->rxp_rxo_data_last) == last, "last flag on beat %d of %d", read_beat_,
              beats);
        read_beat_++;
        if (last) {
          held_.push_back(reads_.front().first);
          reads_.pop_front();
          read_beat_ = 0;
        }
      }
    }

    if (read_on_ && dut_->rxp_rxo_rd_ready) {
      reads_.push_back(to_read_.front());
      to_read_.pop_front();
      read_on_ = false;
    }
  }

  void take_event() {
    const int id = dut_->rxp_obs_evt_id;
    if (id == kEvtEcn) {
      if (expect_ecn_.empty()) {
        CHECK(false, "unexpected ECN event");
      } else {
        CHECK(dut_->rxp_obs_evt_qpn == expect_ecn_.front(), "ECN event QPN");
        expect_ecn_.pop_front();
      }
      return;
    }
    if (expected_.empty()) {
      CHECK(false, "unexpected event %d", id);
      return;
    }
    const Expected& e = expected_.front();
    const int want = e.reason == kGood ? kEvtRxPacket : kEvtDropBase + e.reason;
    const uint32_t want_qpn = e.reason == kGood || e.reason == kDropBufferFull ? e.qpn : 0;
    CHECK(id == want && dut_->rxp_obs_evt_qpn == want_qpn && dut_->rxp_obs_evt_bytes == e.len,
          "frame %ld of %zu bytes: event %d qpn %u bytes %u, expected %d qpn %u", frames_done_,
          e.len, id, dut_->rxp_obs_evt_qpn, dut_->rxp_obs_evt_bytes, want, want_qpn);
    if (id == want && e.reason != kGood) drop_counts_[e.reason]++;
    if (e.reason == kGood && !e.to_loss && id != want) {
      CHECK(false, "frame dropped that the model passed");
    }
    frames_done_++;
    expected_.pop_front();
  }

  void settle() {
    dut_->clk = 0;
    dut_->eval();
  }
  void rise() {
    dut_->clk = 1;
    dut_->eval();
    cycle_++;
  }

  std::mt19937_64 rng_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vdut> dut_;
  wire::Config local_;
  wire::Config peer_;

  std::deque<Frame> frames_;
  int beat_index_ = 0;
  bool beat_on_ = false;

  std::deque<Expected> expected_;
  std::deque<Expected> expect_rxo_;
  std::deque<Expected> expect_loss_;
  std::deque<uint32_t> expect_ecn_;
  std::deque<std::pair<uint32_t, std::vector<uint8_t>>> to_read_;
  std::deque<std::pair<uint32_t, std::vector<uint8_t>>> reads_;
  std::vector<uint32_t> held_;
  std::deque<uint32_t> free_now_;
  std::deque<std::pair<long, int>> returning_;
  std::vector<bool> live_ = std::vector<bool>(kChunks, false);
  int handle_chunks_[kChunks] = {};
  bool read_on_ = false;
  int read_beat_ = 0;
  int chunks_in_use_ = 0;
  int rxo_queued_ = 0;

  long frames_done_ = 0;
  long drop_counts_[16] = {};
  long cycle_ = 0;
  long beats_in_ = 0;
  long first_beat_ = -1;
  long last_beat_ = -1;
};

uint8_t random_opcode(Bench& bench) {
  return wire::kAllOpcodes[bench.pick(0, sizeof(wire::kAllOpcodes) - 1)];
}

int legal_length(Bench& bench, uint8_t opcode, int max_len) {
  if (!wire::carries_payload(opcode)) return 0;
  int len = int(bench.pick(0, max_len));
  if (wire::needs_payload(opcode) && len == 0) len = 1;
  return len;
}

Frame random_good(Bench& bench, int max_len) {
  const uint8_t opcode = random_opcode(bench);
  return bench.good_frame(bench.random_packet(opcode, legal_length(bench, opcode, max_len)),
                          bench.pick(0, 1023));
}

// Good frames of every opcode, with gaps and backpressure on every output
bool test_good(Bench& bench) {
  // Request-queue backpressure only with gaps between frames, so the queue never fills and
  // every drop is a buffer-full drop the model predicts.
  const double rates[] = {1.0, 0.5, 0.2};
  bench.model_buffer = true;
  bench.hold_handles = 8;
  bench.free_rate = 0.5;
  for (int phase = 0; phase < 6; phase++) {
    bench.pkt_ready_rate = phase % 3 == 1 ? 0.5 : 1.0;
    bench.loss_ready_rate = rates[(phase + 1) % 3];
    bench.data_ready_rate = rates[(phase + 2) % 3];
    bench.max_gap = phase % 3 == 1 ? 8 : (phase % 2 ? 4 : 0);
    for (int i = 0; i < 150; i++) bench.send(random_good(bench, i % 3 ? 300 : 4096));
    if (!bench.drain()) return false;
  }
  return true;
}

// Every payload length from 0 to 4096
bool test_sizes(Bench& bench) {
  for (int len = 0; len <= 4096; len++) {
    bench.send(bench.good_frame(bench.random_packet(wire::kWriteOnly, len), bench.pick(0, 1023)));
    if (len % 256 == 255 && !bench.drain()) return false;
  }
  return bench.drain();
}

void refresh_ip(std::vector<uint8_t>& f) {
  f[24] = f[25] = 0;
  wire::put_be(f, 24, wire::ip_checksum(&f[14]), 2);
}

void refresh_crc(std::vector<uint8_t>& f) {
  const uint32_t crc = wire::trailer_crc(f);
  for (int i = 0; i < 4; i++) f[f.size() - 4 + i] = uint8_t(crc >> (8 * i));
}

// Resize the payload and fix both length fields, checksum and CRC
void set_payload(std::vector<uint8_t>& f, size_t pay, std::mt19937_64& rng) {
  f.resize(wire::kHeader);
  for (size_t i = 0; i < pay; i++) f.push_back(uint8_t(rng()));
  f.resize(f.size() + 4);
  wire::put_be(f, 16, 96 + pay, 2);
  wire::put_be(f, 38, 76 + pay, 2);
  refresh_ip(f);
  refresh_crc(f);
}

// One kind of damage per frame, good frames in between
bool test_corrupt(Bench& bench) {
  const int kinds = 22;
  bench.max_gap = 2;
  for (int round = 0; round < 25; round++) {
    for (int kind = 0; kind < kinds; kind++) {
      Frame frame = random_good(bench, 600);
      auto& f = frame.padded;
      auto& rng = bench.rng();
      switch (kind) {
        case 0: frame.tuser = true; break;
        case 1: f[bench.pick(0, 5)] ^= uint8_t(1 << bench.pick(0, 7)); break;
        case 2: f[12] = 0x86; f[13] = 0xdd; break;
        case 3: f[14] = 0x46; refresh_ip(f); break;
        case 4: f[23] = 6; refresh_ip(f); break;
        case 5: f[30 + bench.pick(0, 3)] ^= 0x10; refresh_ip(f); break;
        case 6: f[bench.pick(14, 33)] ^= uint8_t(1 << bench.pick(0, 7)); break;
        case 7: f[37] ^= 0x01; break;
        case 8: wire::put_be(f, 16, be(f, 16, 2) + 1, 2); refresh_ip(f); break;
        case 9: wire::put_be(f, 38, be(f, 38, 2) - 1, 2); break;
        case 10: f[bench.pick(42, uint32_t(f.size() - 1))] ^= uint8_t(1 << bench.pick(0, 7)); break;
        case 11: f[42] = uint8_t(bench.chance(0.5) ? 0x04 : bench.pick(0x13, 0xff)); refresh_crc(f); break;
        case 12: f[44] = 0x02; refresh_crc(f); break;
        case 13: wire::put_be(f, 46, bench.pick(1024, 0xffffff), 4); refresh_crc(f); break;
        case 14: f[42] = bench.chance(0.5) ? wire::kAck : wire::kReadReq; set_payload(f, bench.pick(1, 200), rng); break;
        case 15: f[42] = wire::kWriteFirst; set_payload(f, 0, rng); break;
        case 16: f[42] = wire::kWriteLast; set_payload(f, bench.pick(4097, 4300), rng); break;
        case 17: frame.len = bench.pick(60, 109); break;
        case 18: frame.len = bench.pick(10, 64); break;
        case 19: frame.len = f.size() - bench.pick(1, 3); break;
        case 20: f.resize(f.size() + bench.pick(1, 70)); frame.len = f.size(); break;
        default: break;
      }
      if (frame.len > f.size()) frame.len = f.size();
      f.resize(std::max(frame.len, f.size()));
      bench.send(frame);
      bench.send(random_good(bench, 300));
    }
    if (!bench.drain()) return false;
  }
  for (int reason = kDropFcs; reason <= kDropQpn; reason++) {
    CHECK(bench.drops(reason) > 0, "no drop seen with reason %d", reason);
  }
  return true;
}

// Back-to-back minimum frames with no gap, then 2-beat data frames at wire pace
bool test_line_rate(Bench& bench) {
  for (int i = 0; i < 2000; i++) {
    const uint8_t opcode = bench.chance(0.5) ? wire::kAck : wire::kNak;
    bench.send(bench.good_frame(bench.random_packet(opcode, 0), bench.pick(0, 1023)));
  }
  const long before = bench.frames_done();
  if (!bench.drain()) return false;
  const long cycles = bench.last_beat() - bench.first_beat() + 1;
  std::printf("  %ld ACK/NAK frames of 110 bytes in %ld cycles, %.2f cycles per frame\n",
              bench.frames_done() - before, cycles, double(cycles) / 2000);
  CHECK(cycles <= 2 * 2000 + 2, "minimum frames stalled");

  // 111-byte WRITE frames every 4 cycles, about 110 B at 100 Gb/s with preamble and gap
  bench.max_gap = 0;
  for (int i = 0; i < 2000; i++) {
    Frame frame = bench.good_frame(bench.random_packet(wire::kWriteOnly, int(bench.pick(1, 17))),
                                   bench.pick(0, 1023));
    frame.gap = 2;
    bench.send(frame);
    if (i % 5 == 0) bench.send(bench.good_frame(bench.random_packet(wire::kAck, 0), 7));
  }
  if (!bench.drain()) return false;
  CHECK(bench.drops(kDropBufferFull) == 0, "%ld buffer-full drops at line rate",
        bench.drops(kDropBufferFull));
  return true;
}

// Fill the buffer with held handles, see exact buffer-full drops, then free out of order
bool test_buffer_full(Bench& bench) {
  bench.model_buffer = true;
  bench.hold_handles = 1000;
  for (int round = 0; round < 3; round++) {
    for (int i = 0; i < 120; i++) {
      const int len = round == 1 ? 4096 : int(bench.pick(0, 2000));
      bench.send(bench.good_frame(bench.random_packet(wire::kWriteMiddle, std::max(len, 1)),
                                  bench.pick(0, 1023)));
      if (i % 4 == 0) bench.send(bench.good_frame(bench.random_packet(wire::kAck, 0), 3));
      if (i % 8 == 0) {
        // Let descriptors be taken so the queue does not fill first
        for (int k = 0; k < 40; k++) bench.step();
      }
    }
    if (!bench.drain()) return false;
    CHECK(bench.drops(kDropBufferFull) > 0, "buffer never filled");
    bench.free_all();
  }
  // After everything is freed, the whole buffer is usable again
  bench.hold_handles = 1000;
  for (int i = 0; i < 16; i++)
    bench.send(bench.good_frame(bench.random_packet(wire::kWriteOnly, 4096), 1));
  const long drops = bench.drops(kDropBufferFull);
  if (!bench.drain()) return false;
  CHECK(bench.drops(kDropBufferFull) == drops, "chunks lost: 16 full frames no longer fit");
  bench.free_all();
  return true;
}

// vdl_rxo takes nothing: short requests wait, one chunk each, until the chunks run out, and
// only the frames behind that are dropped as buffer full
bool test_queue_full(Bench& bench) {
  bench.model_buffer = true;
  bench.model_queue = true;
  bench.pkt_ready_rate = 0.0;
  const int frames = kChunks + 40;
  for (int i = 0; i < frames; i++) {
    const bool read = i % 2 == 1;
    const int len = read ? 0 : int(bench.pick(1, 200));
    bench.send(bench.good_frame(bench.random_packet(read ? wire::kReadReq : wire::kSendMiddle, len),
                                bench.pick(0, 1023)));
    if (i % 3 == 0) bench.send(bench.good_frame(bench.random_packet(wire::kAck, 0), 5));
  }
  for (int i = 0; i < 4000; i++) bench.step();
  CHECK(bench.drops(kDropBufferFull) == frames - kChunks, "%ld buffer-full drops, expected %d",
        bench.drops(kDropBufferFull), frames - kChunks);
  bench.pkt_ready_rate = 1.0;
  return bench.drain();
}

// Handles freed in random order, long after their reads
bool test_frees(Bench& bench) {
  bench.model_buffer = true;
  bench.hold_handles = 24;
  bench.free_rate = 0.3;
  bench.data_ready_rate = 0.7;
  for (int i = 0; i < 1500; i++) bench.send(random_good(bench, i % 5 ? 700 : 4096));
  if (!bench.drain()) return false;
  bench.free_all();
  std::printf("  %ld frames dropped as buffer full, as the model predicted\n",
              bench.drops(kDropBufferFull));
  return true;
}

// Before init and with receive disabled, every frame is dropped as not ready
bool test_not_ready(Bench& bench) {
  for (int phase = 0; phase < 6; phase++) {
    bench.init_done = phase % 3 != 0;
    bench.rx_enable = phase % 3 != 1;
    for (int i = 0; i < 60; i++) bench.send(random_good(bench, 500));
    if (!bench.drain()) return false;
  }
  CHECK(bench.drops(kDropNotReady) == 240, "%ld not-ready drops", bench.drops(kDropNotReady));
  return true;
}

// Reset in mid-frame, init held low for a while after, and a frame on the first cycle out
bool test_reset(Bench& bench) {
  bench.data_ready_rate = 0.8;
  for (int round = 0; round < 15; round++) {
    for (int i = 0; i < 30; i++) bench.send(random_good(bench, 4096));
    const int run = int(bench.pick(5, 1500));
    for (int i = 0; i < run; i++) bench.step();
    bench.resume_after_reset = round % 2 == 1;
    bench.reset(int(bench.pick(1, 3)));
    // Some rounds leave init done across the reset, so the parser sees the cut frame's rest.
    bench.init_done = round % 3 == 2;
    for (int i = 0; i < 10; i++) bench.send(random_good(bench, 200));
    if (!bench.drain()) return false;
    bench.init_done = true;
    for (int i = 0; i < 40; i++) bench.send(random_good(bench, 1500));
    if (!bench.drain()) return false;
    bench.free_all();
  }
  return true;
}

}  // namespace

int main(int argc, char** argv) {
  std::string test = "good";
  for (int i = 1; i < argc; i++) {
    const std::string arg = argv[i];
    if (arg.rfind("+test=", 0) == 0) test = arg.substr(6);
  }

  Bench bench(0x5eedull + std::hash<std::string>()(test) % 1000);
  bench.reset();

  bool ok = false;
  if (test == "good") ok = test_good(bench);
  else if (test == "sizes") ok = test_sizes(bench);
  else if (test == "corrupt") ok = test_corrupt(bench);
  else if (test == "line_rate") ok = test_line_rate(bench);
  else if (test == "buffer_full") ok = test_buffer_full(bench);
  else if (test == "queue_full") ok = test_queue_full(bench);
  else if (test == "frees") ok = test_frees(bench);
  else if (test == "not_ready") ok = test_not_ready(bench);
  else if (test == "reset") ok = test_reset(bench);
  else std::printf("unknown test %s\n", test.c_str());

  if (ok && g_errors == 0) {
    std::printf("PASS rxp %s (%ld frames, %ld cycles)\n", test.c_str(), bench.frames_done(),
                bench.cycle());
    return 0;
  }
  std::printf("FAIL rxp %s (%ld mismatches)\n", test.c_str(), g_errors);
  return 1;
}
