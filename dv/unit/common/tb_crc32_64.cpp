// vdl_crc32_64 against zlib crc32 on random frames, back to back, with random start offsets
#include <zlib.h>

#include <deque>
#include <memory>
#include <vector>

#include "Vdut.h"
#include "tb_common.h"

static const int kLatency = 4;
static const int kBeatBytes = 64;

struct Frame {
  std::vector<uint8_t> bytes;
  int start;
};

struct Expected {
  uint64_t due;
  uint32_t crc;
};

class Bench {
 public:
  explicit Bench(int argc, char** argv) : context_(new VerilatedContext), rng_(2024) {
    context_->commandArgs(argc, argv);
    dut_.reset(new Vdut(context_.get()));
  }

  ~Bench() { dut_->final(); }

  void reset_start() {
    dut_->rst_n = 1;
    idle_inputs();
    settle(dut_.get());
    reset(2);
  }

  // Drop reset in mid-traffic. Frames not yet finished are lost and nothing is reported
  // for frames whose result was still in the pipeline.
  void reset(int edges) {
    dut_->rst_n = 0;
    dut_->eval();
    CHECK(!dut_->out_valid, "out_valid during reset");
    for (int edge = 0; edge < edges; edge++) {
      idle_inputs();
      settle(dut_.get());
      CHECK(!dut_->out_valid, "out_valid during reset");
      rise(dut_.get());
    }
    dut_->rst_n = 1;
    expected_.clear();
  }

  // Send a frame, or only its first beats; gap puts idle cycles before beats
  void send(const Frame& frame, double gap, int beat_limit = -1) {
    const int total = frame.start + int(frame.bytes.size());
    const int beats = (total + kBeatBytes - 1) / kBeatBytes;
    for (int beat = 0; beat < beats; beat++) {
      if (beat == beat_limit) break;
      while (chance(rng_, gap)) cycle_idle();
      const bool first = beat == 0;
      const bool last = beat == beats - 1;
      const int end = last ? total - beat * kBeatBytes : kBeatBytes;

      // Bytes outside the frame carry noise
      for (int word = 0; word < kBeatBytes / 4; word++) dut_->in_data[word] = uint32_t(rng_());
      for (int offset = 0; offset < end; offset++) {
        const int position = beat * kBeatBytes + offset - frame.start;
        if (position < 0) continue;
        uint32_t& word = dut_->in_data[offset / 4];
        const int shift = 8 * (offset % 4);
        word = (word & ~(0xffu << shift)) | (uint32_t(frame.bytes[position]) << shift);
      }
      dut_->in_valid = 1;
      dut_->in_first = first;
      dut_->in_last = last;
      dut_->in_bytes = end;
      dut_->in_start = first ? frame.start : rng_() % kBeatBytes;
      if (last) {
        const uint32_t crc = crc32(0, frame.bytes.data(), frame.bytes.size());
        expected_.push_back({cycle_ + kLatency, crc});
      }
      step();
    }
  }

  void cycle_idle() {
    idle_inputs();
    step();
  }

  void drain() {
    for (int i = 0; i < kLatency + 2; i++) cycle_idle();
    CHECK(expected_.empty(), "%zu results never came out", expected_.size());
  }

  Frame random_frame(int max_len) {
    Frame frame;
    const int len = 1 + rng_() % max_len;
    frame.bytes.resize(len);
    for (auto& byte : frame.bytes) byte = uint8_t(rng_());
    frame.start = rng_() % kBeatBytes;
    return frame;
  }

  long results() const { return results_; }
  std::mt19937_64& rng() { return rng_; }

 private:
  void idle_inputs() {
    dut_->in_valid = 0;
    dut_->in_first = rng_() % 2;
    dut_->in_last = rng_() % 2;
    dut_->in_bytes = rng_() % 128;
    dut_->in_start = rng_() % 64;
    for (int word = 0; word < kBeatBytes / 4; word++) dut_->in_data[word] = uint32_t(rng_());
  }

  // Outputs are registered, so they are checked before the edge of each cycle
  void step() {
    settle(dut_.get());
    const bool due = !expected_.empty() && expected_.front().due == cycle_;
    CHECK(dut_->out_valid == due, "cycle %llu out_valid %d, expected %d",
          (unsigned long long)cycle_, dut_->out_valid, due);
    if (due) {
      CHECK(dut_->out_crc == expected_.front().crc, "cycle %llu crc %08x, expected %08x",
            (unsigned long long)cycle_, dut_->out_crc, expected_.front().crc);
      expected_.pop_front();
      results_++;
    }
    rise(dut_.get());
    cycle_++;
  }

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vdut> dut_;
  std::mt19937_64 rng_;
  std::deque<Expected> expected_;
  uint64_t cycle_ = 0;
  long results_ = 0;
};

int main(int argc, char** argv) {
  Bench bench(argc, argv);
  bench.reset_start();

  // Every start offset with every length up to three beats, back to back
  for (int len = 1; len <= 3 * kBeatBytes; len++) {
    for (int start = 0; start < kBeatBytes; start++) {
      Frame frame;
      frame.bytes.resize(len);
      for (auto& byte : frame.bytes) byte = uint8_t(bench.rng()());
      frame.start = start;
      bench.send(frame, 0.0);
    }
  }
  bench.drain();

  // Random frames up to jumbo size, mostly back to back
  for (int frame = 0; frame < 1500; frame++) {
    const int max_len = frame % 4 == 0 ? 9000 : 300;
    bench.send(bench.random_frame(max_len), frame % 3 == 0 ? 0.2 : 0.0);
  }
  bench.drain();

  // Reset in mid-frame and with results in flight, then a frame in the first cycle after
  for (int round = 0; round < 50; round++) {
    bench.send(bench.random_frame(200), 0.0);
    if (round % 2) {
      Frame cut = bench.random_frame(400);
      cut.bytes.resize(cut.bytes.size() + 200);
      bench.send(cut, 0.0, 1 + round % 3);
    }
    bench.reset(1 + round % 3);
    bench.send(bench.random_frame(300), 0.0);
  }
  bench.drain();

  std::printf("  %ld frames checked\n", bench.results());
  CHECK(bench.results() > 13000, "only %ld frames checked", bench.results());
  return finish(VDL_STRING(TEST_NAME));
}
