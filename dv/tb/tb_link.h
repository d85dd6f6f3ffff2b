// Link model between two MACs: latency, drop, duplicate, reorder, corrupt, pause
#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <vector>

#include "vdl_util.h"
#include "vdl_wire.h"

namespace tb {

struct Frame {
  vdl::Bytes bytes;
  bool bad_fcs = false;
  uint64_t serial = 0;
};

struct LinkConfig {
  uint64_t latency = 200;  // cycles from the end of transmission to delivery
  double drop = 0;
  double duplicate = 0;
  double reorder = 0;
  int reorder_depth = 32;
  double corrupt = 0;      // a bit flip that the MAC reports with tuser
  double corrupt_silent = 0;  // a bit flip behind a good FCS, caught by the block's own checks
  double pause = 0;        // chance per frame that the link pauses
  uint64_t pause_max = 2000;
};

class Link {
 public:
  Link(const LinkConfig& config, vdl::Rng rng) : config_(config), rng_(rng) {}

  void send(const Frame& frame, uint64_t cycle);
  // Frames whose delivery time has come, in delivery order
  bool receive(uint64_t cycle, Frame* frame);
  bool idle() const { return line_.empty() && held_.empty(); }

  // A test rule sees every good frame and passes, drops or parks it
  // kTwice passes the frame with a second copy right behind it
  enum class Verdict { kPass, kDrop, kPark, kTwice };
  std::function<Verdict(const vdl::Packet&)> rule;
  // Parked frames go on in their order when the test lets them
  void unpark(uint64_t cycle);
  std::deque<Frame> parked;
  LinkConfig config_;
  uint64_t dropped = 0, duplicated = 0, reordered = 0, corrupted = 0, paused = 0;

 private:
  struct Held {
    Frame frame;
    int remaining;
    uint64_t deadline;
  };
  void enqueue(const Frame& frame, uint64_t cycle);
  void release_due(uint64_t cycle, bool passed);

  vdl::Rng rng_;
  std::deque<std::pair<uint64_t, Frame>> line_;
  std::vector<Held> held_;
  uint64_t paused_until_ = 0;
};

}  // namespace tb
