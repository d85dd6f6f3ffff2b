// Two endpoints, the links between them and the per-cycle schedule
#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <memory>

#include "tb_link.h"
#include "tb_pcap.h"
#include "vdl_memory.h"

namespace tb {

class Scoreboard;
class World;

// 100 Gb/s at 384 MHz is 32.552 bytes per cycle: credit counts 1/384 byte, 12,500 per cycle
class LinePacer {
 public:
  void tick() { credit_ = std::min<int64_t>(credit_ + 12500, kCap); }
  bool open() const { return credit_ > 0; }
  void spend(uint64_t bytes) { credit_ -= int64_t(bytes) * 384; }
  void reset() { credit_ = kCap; }

 private:
  static constexpr int64_t kCap = 64 * 384;
  int64_t credit_ = kCap;
};

struct SentFrame {
  Frame frame;
  uint64_t first_beat = 0;
  uint64_t last_beat = 0;
};

class Endpoint {
 public:
  Endpoint(World& world, int side) : world(world), side(side) {}
  virtual ~Endpoint() = default;

  virtual bool is_rtl() const = 0;
  virtual vdl::Memory& memory() = 0;
  virtual void reg_write(uint32_t address, uint32_t value) = 0;
  virtual uint32_t reg_read(uint32_t address) = 0;

  // RTL endpoints set inputs before the clock falls and read outputs before it rises
  virtual void drive(uint64_t) {}
  virtual void sample(uint64_t) {}
  virtual void commit(uint64_t cycle) = 0;

  std::deque<Frame> rx_queue;      // from the link, waiting for the receive MAC
  std::deque<SentFrame> tx_done;   // left the transmit MAC this cycle
  std::deque<Frame> rx_done;       // handed to the block this cycle

  World& world;
  int side;
  bool tx_paused = false;  // the MAC takes nothing while set
};

// Clocks a verilated top holding both instances
class ClockDriver {
 public:
  virtual ~ClockDriver() = default;
  virtual void low() = 0;
  virtual void high() = 0;
  virtual long assertion_failures() = 0;
  virtual void enable_assertions() = 0;
};

class World {
 public:
  World(uint64_t seed, const LinkConfig& forward, const LinkConfig& backward);

  void tick();
  // Run until done() holds; a time-out is a failure
  bool run_until(const std::function<bool()>& done, uint64_t limit, const char* what);
  void run(uint64_t cycles);

  uint64_t cycle = 0;
  vdl::Rng rng;
  Endpoint* endpoint[2] = {nullptr, nullptr};
  std::unique_ptr<Link> link[2];  // link[s] carries frames sent by side s
  ClockDriver* clock = nullptr;
  Capture capture;
  Scoreboard* board = nullptr;
  std::function<void()> background;  // CQ polling between cycles
  bool stopped = false;

 private:
  bool in_background_ = false;
};

}  // namespace tb
