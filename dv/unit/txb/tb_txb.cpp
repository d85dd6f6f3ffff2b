// vdl_txb testbench: frames are checked byte for byte against the reference builder
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vdut.h"
#include "verilated.h"
#include "wire_ref.h"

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

constexpr int kNumQp = 1024;
constexpr int kEvtTxPacket = 0;
constexpr int kEvtAckSent = 10;
constexpr int kEvtNakSent = 11;
constexpr int kPathMaskBit = 1;

template <size_t N>
void put_bytes(VlWide<N>& wide, const uint8_t* bytes, int count) {
  for (size_t i = 0; i < N; i++) wide[i] = 0;
  for (int k = 0; k < count; k++) wide[k / 4] |= uint32_t(bytes[k]) << (8 * (k % 4));
}

template <size_t N>
uint8_t get_byte(const VlWide<N>& wide, int k) {
  return uint8_t(wide[k / 4] >> (8 * (k % 4)));
}

struct Beat {
  uint8_t data[64];
  bool first = false;
  bool last = false;
  bool err = false;
  uint8_t tag = 0;
};

struct Desc {
  wire::Packet pkt;
  uint32_t qpn = 0;
  int seg_count = 0;
  int seg0_len = 0;
};

struct Expected {
  std::vector<uint8_t> frame;
  int evt = 0;
  uint32_t qpn = 0;
};

struct Event {
  int id;
  uint32_t qpn;
  uint32_t bytes;
};

class Bench {
 public:
  explicit Bench(uint64_t seed) : rng_(seed) {
    context_ = std::make_unique<VerilatedContext>();
    dut_ = std::make_unique<Vdut>(context_.get());
    cfg_.mac = 0x02a0b1c2d3e4ull;
    cfg_.ip = 0x0a000001;
    cfg_.udp_port = 0x12b7;
    for (auto& path : paths_) {
      path.dmac = rng_() & 0xffffffffffffull;
      path.dest_ip = uint32_t(rng_());
      path.src_port = uint16_t(rng_());
      path.remote_qpn = uint32_t(rng_()) & 0xffffff;
    }
  }

  std::mt19937_64& rng() { return rng_; }
  const wire::Config& cfg() const { return cfg_; }

  bool chance(double p) { return std::uniform_real_distribution<double>(0, 1)(rng_) < p; }
  uint32_t pick(uint32_t lo, uint32_t hi) {
    return std::uniform_int_distribution<uint32_t>(lo, hi)(rng_);
  }

  // Rates of presenting inputs and taking output, 1.0 for no gaps
  double desc_rate = 1.0;
  double ack_rate = 1.0;
  double dma_rate = 1.0;
  double ready_rate = 1.0;
  bool tx_enable = true;

  void reset(int cycles = 3) {
    dut_->rst_n = 0;
    clear_inputs();
    for (int i = 0; i < cycles; i++) {
      settle();
      CHECK(!dut_->tx_axis_tvalid && !dut_->txb_sq_desc_ready && !dut_->txb_loss_ack_ready &&
                !dut_->txb_dma_pl_rd_ready && !dut_->txb_obs_evt_valid,
            "outputs active in reset");
      rise();
    }
    dut_->rst_n = 1;
    close_epoch();
    descs_.clear();
    acks_.clear();
    beats_.clear();
    expect_data_.clear();
    expect_ack_.clear();
    partial_.clear();
    desc_on_ = ack_on_ = dma_on_ = false;
  }

  void program_paths() {
    for (int qpn = 0; qpn < kNumQp; qpn++) {
      dut_->host_qp_wr_valid = 1;
      dut_->host_qp_wr_qpn = qpn;
      dut_->host_qp_wr_mask = (1 << kPathMaskBit) | (qpn & 1 ? 0x01 : 0x80);
      for (int i = 0; i < 32; i++) dut_->host_qp_wr_arg[i] = uint32_t(rng_());
      dut_->host_qp_wr_arg[3] = uint32_t(paths_[qpn].dmac);
      dut_->host_qp_wr_arg[4] = uint32_t(paths_[qpn].dmac >> 32) | (uint32_t(rng_()) << 16);
      dut_->host_qp_wr_arg[5] = paths_[qpn].dest_ip;
      dut_->host_qp_wr_arg[6] = paths_[qpn].src_port | (uint32_t(rng_()) << 16);
      dut_->host_qp_wr_arg[7] = paths_[qpn].remote_qpn | (uint32_t(rng_()) << 24);
      step();
    }
    dut_->host_qp_wr_valid = 0;
  }

  // A write without the path bit must leave the table alone.
  void write_other_fields(uint32_t qpn) {
    dut_->host_qp_wr_valid = 1;
    dut_->host_qp_wr_qpn = qpn;
    dut_->host_qp_wr_mask = 0xfd;
    for (int i = 0; i < 32; i++) dut_->host_qp_wr_arg[i] = uint32_t(rng_());
    step();
    dut_->host_qp_wr_valid = 0;
  }

  void set_path(uint32_t qpn, const wire::Path& path) {
    paths_[qpn] = path;
    dut_->host_qp_wr_valid = 1;
    dut_->host_qp_wr_qpn = qpn;
    dut_->host_qp_wr_mask = 1 << kPathMaskBit;
    dut_->host_qp_wr_arg[3] = uint32_t(path.dmac);
    dut_->host_qp_wr_arg[4] = uint32_t(path.dmac >> 32);
    dut_->host_qp_wr_arg[5] = path.dest_ip;
    dut_->host_qp_wr_arg[6] = path.src_port;
    dut_->host_qp_wr_arg[7] = path.remote_qpn;
    step();
    dut_->host_qp_wr_valid = 0;
  }

  // Queue a data packet with its segments and read beats; offsets are physical address mod 64
  void send_data(Desc desc, int off0, int off1, int err_segment = -1) {
    const int len = int(desc.pkt.payload.size());
    if (len == 0) desc.seg_count = 0;
    std::vector<std::pair<int, int>> segs;
    if (desc.seg_count == 1) segs = {{off0, len}};
    if (desc.seg_count == 2) segs = {{off0, desc.seg0_len}, {off1, len - desc.seg0_len}};
    if (desc.seg_count == 1) desc.seg0_len = len;
    int done = 0;
    for (size_t s = 0; s < segs.size(); s++) {
      const int off = segs[s].first;
      const int seg_len = segs[s].second;
      const int count = (off + seg_len + 63) / 64;
      for (int b = 0; b < count; b++) {
        Beat beat;
        for (int l = 0; l < 64; l++) {
          const int at = 64 * b + l - off;
          beat.data[l] = (at >= 0 && at < seg_len) ? desc.pkt.payload[done + at] : uint8_t(rng_());
        }
        beat.first = b == 0;
        beat.last = b == count - 1;
        beat.err = int(s) == err_segment;
        beat.tag = uint8_t(off | (pick(0, 3) << 6));
        beats_.push_back(beat);
      }
      done += seg_len;
    }
    desc.pkt.bad_crc = err_segment >= 0 && err_segment < int(segs.size());
    Expected expected;
    expected.frame = wire::build(cfg_, paths_[desc.qpn], desc.pkt);
    expected.evt = kEvtTxPacket;
    expected.qpn = desc.qpn;
    expect_data_.push_back(expected);
    descs_.push_back(desc);
  }

  void send_ack(const wire::Packet& pkt, uint32_t qpn) {
    Desc desc;
    desc.pkt = pkt;
    desc.qpn = qpn;
    Expected expected;
    expected.frame = wire::build(cfg_, paths_[qpn], pkt);
    expected.evt = pkt.opcode == wire::kNak ? kEvtNakSent : kEvtAckSent;
    expected.qpn = qpn;
    expect_ack_.push_back(expected);
    acks_.push_back(desc);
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
    pkt.payload.resize(pay_len);
    for (auto& byte : pkt.payload) byte = uint8_t(rng_());
    return pkt;
  }

  // Run until everything queued has left, or give up after a bound
  bool drain(long limit = 2000000) {
    long idle = 0;
    while (!descs_.empty() || !acks_.empty() || !beats_.empty() || !expect_data_.empty() ||
           !expect_ack_.empty()) {
      step();
      if (++idle > limit) {
        CHECK(false, "traffic did not drain: %zu descriptors, %zu beats, %zu/%zu frames left",
              descs_.size(), beats_.size(), expect_data_.size(), expect_ack_.size());
        return false;
      }
    }
    for (int i = 0; i < 8; i++) step();
    return true;
  }

  void step() {
    drive();
    settle();
    sample();
    rise();
  }

  void close_epoch() {
    // The output slice can hold a frame whose event was already counted when reset hits.
    const size_t common = std::min(events_.size(), frames_.size());
    CHECK(events_.size() >= frames_.size() && events_.size() <= frames_.size() + 2,
          "%zu events for %zu frames", events_.size(), frames_.size());
    for (size_t i = 0; i < common; i++) {
      CHECK(events_[i].id == frames_[i].evt && events_[i].qpn == frames_[i].qpn &&
                events_[i].bytes == frames_[i].frame.size(),
            "event %zu: id %d qpn %u bytes %u, frame id %d qpn %u bytes %zu", i, events_[i].id,
            events_[i].qpn, events_[i].bytes, frames_[i].evt, frames_[i].qpn,
            frames_[i].frame.size());
    }
    frames_checked_ += frames_.size();
    events_.clear();
    frames_.clear();
  }

  long cycle() const { return cycle_; }
  long out_beats() const { return out_beats_; }
  long first_out() const { return first_out_; }
  long last_out() const { return last_out_; }
  long frames_checked() const { return frames_checked_ + long(frames_.size()); }
  void mark() {
    out_beats_ = 0;
    first_out_ = -1;
  }

 private:
  void clear_inputs() {
    dut_->sq_txb_desc_valid = 0;
    dut_->loss_txb_ack_valid = 0;
    dut_->dma_txb_pl_rd_valid = 0;
    dut_->tx_axis_tready = 0;
    dut_->host_qp_wr_valid = 0;
    dut_->host_cfg_tx_enable = 1;
    dut_->host_cfg_mac = cfg_.mac;
    dut_->host_cfg_ip = cfg_.ip;
    dut_->host_cfg_udp_port = cfg_.udp_port;
  }

  void drive() {
    dut_->host_cfg_tx_enable = tx_enable;
    dut_->host_cfg_mac = cfg_.mac;
    dut_->host_cfg_ip = cfg_.ip;
    dut_->host_cfg_udp_port = cfg_.udp_port;

    if (!desc_on_ && !descs_.empty() && chance(desc_rate)) {
      const Desc& d = descs_.front();
      desc_on_ = true;
      dut_->sq_txb_desc_qpn = d.qpn;
      dut_->sq_txb_desc_opcode = d.pkt.opcode;
      dut_->sq_txb_desc_flags = d.pkt.flags;
      dut_->sq_txb_desc_psn = d.pkt.psn;
      dut_->sq_txb_desc_msn = d.pkt.msn;
      dut_->sq_txb_desc_offset = d.pkt.offset;
      dut_->sq_txb_desc_msg_len = d.pkt.msg_len;
      dut_->sq_txb_desc_raddr = d.pkt.raddr;
      dut_->sq_txb_desc_rkey = d.pkt.rkey;
      // A READ response's descriptor carries its echo timestamp in the immediate
      const bool response = d.pkt.opcode >= wire::kReadRespFirst && d.pkt.opcode <= wire::kReadRespOnly;
      dut_->sq_txb_desc_imm = response ? d.pkt.echo_ts : d.pkt.imm;
      dut_->sq_txb_desc_ts = d.pkt.ts;
      dut_->sq_txb_desc_sink_addr = d.pkt.sink_addr;
      dut_->sq_txb_desc_sink_key = d.pkt.sink_key;
      dut_->sq_txb_desc_pay_len = uint32_t(d.pkt.payload.size());
      dut_->sq_txb_desc_seg_count = d.seg_count;
      dut_->sq_txb_desc_seg0_len = d.seg_count == 2 ? d.seg0_len : pick(0, 8191);
      dut_->sq_txb_desc_class = d.pkt.tclass;
    }
    dut_->sq_txb_desc_valid = desc_on_;

    if (!ack_on_ && !acks_.empty() && chance(ack_rate)) {
      const Desc& d = acks_.front();
      ack_on_ = true;
      dut_->loss_txb_ack_qpn = d.qpn;
      dut_->loss_txb_ack_opcode = d.pkt.opcode;
      dut_->loss_txb_ack_syndrome = d.pkt.syndrome;
      dut_->loss_txb_ack_psn = d.pkt.psn;
      dut_->loss_txb_ack_msn = d.pkt.msn;
      dut_->loss_txb_ack_echo_ts = d.pkt.echo_ts;
      put_bytes(dut_->loss_txb_ack_sack, d.pkt.sack, 16);
      dut_->loss_txb_ack_class = d.pkt.tclass;
    }
    dut_->loss_txb_ack_valid = ack_on_;

    if (!dma_on_ && !beats_.empty() && chance(dma_rate)) {
      const Beat& b = beats_.front();
      dma_on_ = true;
      put_bytes(dut_->dma_txb_pl_rd_data, b.data, 64);
      dut_->dma_txb_pl_rd_first = b.first;
      dut_->dma_txb_pl_rd_last = b.last;
      dut_->dma_txb_pl_rd_err = b.err;
      dut_->dma_txb_pl_rd_tag = b.tag;
    }
    dut_->dma_txb_pl_rd_valid = dma_on_;

    dut_->tx_axis_tready = chance(ready_rate);
  }

  void sample() {
    if (dut_->txb_obs_evt_valid) {
      events_.push_back(
          {int(dut_->txb_obs_evt_id), dut_->txb_obs_evt_qpn, dut_->txb_obs_evt_bytes});
    }
    if (desc_on_ && dut_->txb_sq_desc_ready) {
      descs_.pop_front();
      desc_on_ = false;
    }
    if (ack_on_ && dut_->txb_loss_ack_ready) {
      acks_.pop_front();
      ack_on_ = false;
    }
    if (dma_on_ && dut_->txb_dma_pl_rd_ready) {
      beats_.pop_front();
      dma_on_ = false;
    }
    if (dut_->tx_axis_tvalid && dut_->tx_axis_tready) take_beat();
  }

  void take_beat() {
    const uint64_t keep = dut_->tx_axis_tkeep;
    int bytes = 0;
    while (bytes < 64 && (keep >> bytes & 1)) bytes++;
    CHECK(bytes == 64 || (keep >> bytes) == 0, "tkeep %016lx not contiguous", (unsigned long)keep);
    CHECK(dut_->tx_axis_tlast || bytes == 64, "partial beat without tlast");
    for (int k = 0; k < bytes; k++) partial_.push_back(get_byte(dut_->tx_axis_tdata, k));
    out_beats_++;
    if (first_out_ < 0) first_out_ = cycle_;
    last_out_ = cycle_;
    if (!dut_->tx_axis_tlast) return;

    const bool ack = partial_.size() > 42 && wire::is_ack_or_nak(partial_[42]);
    auto& queue = ack ? expect_ack_ : expect_data_;
    if (queue.empty()) {
      CHECK(false, "unexpected frame of %zu bytes, opcode %02x", partial_.size(),
            partial_.size() > 42 ? partial_[42] : 0);
    } else {
      const Expected& expected = queue.front();
      bool same = expected.frame == partial_;
      if (!same) {
        size_t at = 0;
        while (at < partial_.size() && at < expected.frame.size() &&
               partial_[at] == expected.frame[at])
          at++;
        CHECK(false, "frame %ld (opcode %02x, %zu bytes, expected %zu) differs from byte %zu",
              frames_checked(), expected.frame[42], partial_.size(), expected.frame.size(), at);
      }
      frames_.push_back(expected);
      queue.pop_front();
    }
    partial_.clear();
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
  wire::Config cfg_;
  wire::Path paths_[kNumQp];

  std::deque<Desc> descs_;
  std::deque<Desc> acks_;
  std::deque<Beat> beats_;
  bool desc_on_ = false;
  bool ack_on_ = false;
  bool dma_on_ = false;

  std::deque<Expected> expect_data_;
  std::deque<Expected> expect_ack_;
  std::vector<uint8_t> partial_;
  std::vector<Expected> frames_;
  std::vector<Event> events_;
  long frames_checked_ = 0;

  long cycle_ = 0;
  long out_beats_ = 0;
  long first_out_ = -1;
  long last_out_ = -1;
};

const uint8_t kDataOpcodes[] = {
    wire::kSendFirst,     wire::kSendMiddle,     wire::kSendLast,        wire::kSendOnly,
    wire::kWriteFirst,    wire::kWriteMiddle,    wire::kWriteLast,       wire::kWriteLastImm,
    wire::kWriteOnly,     wire::kWriteOnlyImm,   wire::kReadReq,         wire::kReadRespFirst,
    wire::kReadRespMiddle, wire::kReadRespLast, wire::kReadRespOnly};

// Random data packet: length, segments and offsets drawn at random
void random_data(Bench& bench, uint8_t opcode, int max_len, int err_segment = -1) {
  int len = opcode == wire::kReadReq ? 0 : int(bench.pick(0, max_len));
  if (wire::needs_payload(opcode) && len == 0) len = 1;
  Desc desc;
  desc.pkt = bench.random_packet(opcode, len);
  desc.qpn = bench.pick(0, kNumQp - 1);
  desc.seg_count = len == 0 ? 0 : (len >= 2 && bench.chance(0.4) ? 2 : 1);
  desc.seg0_len = desc.seg_count == 2 ? int(bench.pick(1, len - 1)) : len;
  bench.send_data(desc, int(bench.pick(0, 63)), int(bench.pick(0, 63)), err_segment);
}

void random_ack(Bench& bench) {
  const uint8_t opcode = bench.chance(0.8) ? wire::kAck : wire::kNak;
  bench.send_ack(bench.random_packet(opcode, 0), bench.pick(0, kNumQp - 1));
}

// WRITE data and ACK frames mixed, no gaps
bool test_write_ack(Bench& bench) {
  for (int i = 0; i < 300; i++) {
    const uint8_t opcodes[] = {wire::kWriteFirst, wire::kWriteMiddle, wire::kWriteLast,
                               wire::kWriteOnly};
    random_data(bench, opcodes[i % 4], 4096);
    if (i % 3 == 0) random_ack(bench);
  }
  return bench.drain();
}

// Every opcode, with input gaps and output backpressure
bool test_opcodes(Bench& bench) {
  bench.desc_rate = 0.6;
  bench.ack_rate = 0.3;
  bench.dma_rate = 0.7;
  bench.ready_rate = 0.6;
  for (int round = 0; round < 20; round++) {
    for (uint8_t opcode : kDataOpcodes) random_data(bench, opcode, round < 10 ? 300 : 4096);
    random_ack(bench);
  }
  return bench.drain();
}

// Every payload length at every start offset of one segment, split across runs by offset
bool test_sweep(Bench& bench, int part, int parts) {
  for (int off = part; off < 64; off += parts) {
    for (int len = 0; len <= 4096; len++) {
      Desc desc;
      desc.pkt = bench.random_packet(wire::kWriteOnly, len);
      desc.qpn = uint32_t(len) % kNumQp;
      desc.seg_count = len ? 1 : 0;
      desc.seg0_len = len;
      bench.send_data(desc, off, 0);
      if (len % 512 == 0 && !bench.drain()) return false;
    }
    if (!bench.drain()) return false;
  }
  return true;
}

// Two segments: every split point of short payloads, then random ones of long payloads
bool test_segments(Bench& bench) {
  for (int len = 2; len <= 130; len++) {
    for (int split = 1; split < len; split++) {
      Desc desc;
      desc.pkt = bench.random_packet(wire::kWriteMiddle, len);
      desc.qpn = bench.pick(0, kNumQp - 1);
      desc.seg_count = 2;
      desc.seg0_len = split;
      bench.send_data(desc, int(bench.pick(0, 63)), int(bench.pick(0, 63)));
    }
    if (!bench.drain()) return false;
  }
  for (int i = 0; i < 3000; i++) {
    const int len = int(bench.pick(2, 4096));
    Desc desc;
    desc.pkt = bench.random_packet(wire::kReadRespMiddle, len);
    desc.qpn = bench.pick(0, kNumQp - 1);
    desc.seg_count = 2;
    desc.seg0_len = int(bench.pick(1, len - 1));
    bench.send_data(desc, int(bench.pick(0, 63)), int(bench.pick(0, 63)));
  }
  return bench.drain();
}

// Heavy backpressure and gaps on every input
bool test_backpressure(Bench& bench) {
  const double rates[] = {0.1, 0.3, 0.5, 0.9};
  for (int phase = 0; phase < 8; phase++) {
    bench.desc_rate = rates[phase % 4];
    bench.dma_rate = rates[(phase + 1) % 4];
    bench.ack_rate = rates[(phase + 2) % 4];
    bench.ready_rate = rates[(phase + 3) % 4];
    for (int i = 0; i < 60; i++) {
      random_data(bench, kDataOpcodes[bench.pick(0, 14)], i % 2 ? 200 : 4096);
      if (bench.chance(0.5)) random_ack(bench);
    }
    if (!bench.drain()) return false;
  }
  return true;
}

// A read error on either segment inverts the trailer
bool test_read_error(Bench& bench) {
  bench.ready_rate = 0.8;
  for (int i = 0; i < 400; i++) {
    const int err = bench.chance(0.5) ? int(bench.pick(0, 1)) : -1;
    random_data(bench, i % 2 ? wire::kSendLast : wire::kWriteOnly, 4096, err);
    if (bench.chance(0.3)) random_ack(bench);
  }
  return bench.drain();
}

// Transmit enable low holds new frames back
bool test_tx_enable(Bench& bench) {
  bench.mark();
  bench.tx_enable = false;
  for (int i = 0; i < 8; i++) random_data(bench, wire::kWriteOnly, 1000);
  for (int i = 0; i < 500; i++) bench.step();
  CHECK(bench.out_beats() == 0, "%ld beats left with transmit disabled", bench.out_beats());
  bench.tx_enable = true;
  return bench.drain();
}

// Path writes between packets, and writes of other fields that must not touch the path
bool test_path_update(Bench& bench) {
  for (int i = 0; i < 200; i++) {
    const uint32_t qpn = bench.pick(0, 7);
    if (bench.chance(0.5)) {
      wire::Path path;
      path.dmac = bench.rng()() & 0xffffffffffffull;
      path.dest_ip = uint32_t(bench.rng()());
      path.src_port = uint16_t(bench.rng()());
      path.remote_qpn = uint32_t(bench.rng()()) & 0xffffff;
      bench.set_path(qpn, path);
    } else {
      bench.write_other_fields(qpn);
    }
    Desc desc;
    desc.pkt = bench.random_packet(wire::kWriteOnly, int(bench.pick(0, 200)));
    desc.qpn = qpn;
    desc.seg_count = desc.pkt.payload.empty() ? 0 : 1;
    bench.send_data(desc, int(bench.pick(0, 63)), 0);
    if (!bench.drain()) return false;
  }
  return true;
}

// Reset in mid-traffic, then traffic from the first cycle after it
bool test_reset(Bench& bench) {
  bench.ready_rate = 0.7;
  for (int round = 0; round < 12; round++) {
    for (int i = 0; i < 40; i++) {
      random_data(bench, kDataOpcodes[bench.pick(0, 14)], 4096);
      if (bench.chance(0.5)) random_ack(bench);
    }
    const int run = int(bench.pick(10, 3000));
    for (int i = 0; i < run; i++) bench.step();
    bench.reset(int(bench.pick(1, 4)));
    for (int i = 0; i < 20; i++) {
      random_data(bench, wire::kWriteOnly, 500);
      random_ack(bench);
    }
    if (!bench.drain()) return false;
  }
  return true;
}

// Back-to-back 4 KB packets with no backpressure; prints beats per cycle
bool test_throughput(Bench& bench) {
  const int packets = 200;
  struct Case {
    const char* name;
    int seg_count;
    bool aligned;
  };
  const Case cases[] = {{"aligned", 1, true}, {"unaligned", 1, false}, {"two segments", 2, false}};
  bool ok = true;
  for (const Case& c : cases) {
    bench.mark();
    for (int i = 0; i < packets; i++) {
      Desc desc;
      desc.pkt = bench.random_packet(wire::kWriteMiddle, 4096);
      desc.qpn = bench.pick(0, kNumQp - 1);
      desc.seg_count = c.seg_count;
      desc.seg0_len = c.seg_count == 2 ? int(bench.pick(1, 4095)) : 4096;
      bench.send_data(desc, c.aligned ? 0 : int(bench.pick(1, 63)), int(bench.pick(0, 63)));
    }
    ok = bench.drain() && ok;
    const long cycles = bench.last_out() - bench.first_out() + 1;
    const double rate = double(bench.out_beats()) / double(cycles);
    std::printf("  4 KB WRITE, %s: %ld beats in %ld cycles, %.3f beats/cycle, %.1f Gb/s of beats\n",
                c.name, bench.out_beats(), cycles, rate, rate * 512 * 0.384);
    CHECK(bench.out_beats() == packets * 66, "beat count %ld", bench.out_beats());
    // One MAC-paced 4 KB packet takes 130.2 cycles for its 66 beats.
    CHECK(rate >= 0.9, "below 0.9 beats per cycle");
  }

  bench.mark();
  for (int i = 0; i < 400; i++) random_ack(bench);
  ok = bench.drain() && ok;
  const long cycles = bench.last_out() - bench.first_out() + 1;
  std::printf("  ACK frames back to back: %ld beats in %ld cycles, %.3f beats/cycle\n",
              bench.out_beats(), cycles, double(bench.out_beats()) / double(cycles));
  CHECK(cycles <= 400 * 2 + 8, "ACK frames not back to back");
  return ok;
}

}  // namespace

int main(int argc, char** argv) {
  std::string test = "write_ack";
  int part = 0;
  int parts = 1;
  for (int i = 1; i < argc; i++) {
    const std::string arg = argv[i];
    if (arg.rfind("+test=", 0) == 0) test = arg.substr(6);
    if (arg.rfind("+part=", 0) == 0) std::sscanf(arg.c_str() + 6, "%d/%d", &part, &parts);
  }

  Bench bench(0x7a11ull + std::hash<std::string>()(test) % 1000 + 97 * part);
  bench.reset();
  bench.program_paths();

  bool ok = false;
  if (test == "write_ack") ok = test_write_ack(bench);
  else if (test == "opcodes") ok = test_opcodes(bench);
  else if (test == "sweep") ok = test_sweep(bench, part, parts);
  else if (test == "segments") ok = test_segments(bench);
  else if (test == "backpressure") ok = test_backpressure(bench);
  else if (test == "read_error") ok = test_read_error(bench);
  else if (test == "tx_enable") ok = test_tx_enable(bench);
  else if (test == "path_update") ok = test_path_update(bench);
  else if (test == "reset") ok = test_reset(bench);
  else if (test == "throughput") ok = test_throughput(bench);
  else std::printf("unknown test %s\n", test.c_str());

  bench.close_epoch();
  const std::string name = test + (parts > 1 ? "." + std::to_string(part) : "");
  if (ok && g_errors == 0) {
    std::printf("PASS txb %s (%ld frames, %ld cycles)\n", name.c_str(), bench.frames_checked(),
                bench.cycle());
    return 0;
  }
  std::printf("FAIL txb %s (%ld mismatches)\n", name.c_str(), g_errors);
  return 1;
}
