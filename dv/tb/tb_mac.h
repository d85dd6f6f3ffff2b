// Beat-level MAC models shared by the RTL and model endpoints
#pragma once

#include <cstdint>
#include <deque>

#include "tb_world.h"

namespace tb {

// Receive side: hands queued frames to the block one beat per cycle at line rate
class RxMac {
 public:
  void tick() { pacer_.tick(); }
  // The beat to present this cycle, if any
  bool beat_ready(std::deque<Frame>& queue) {
    if (!active_ && !queue.empty()) {
      current_ = queue.front();
      queue.pop_front();
      offset_ = 0;
      active_ = true;
    }
    return active_ && (pacer_.open() || !paced);
  }
  const Frame& frame() const { return current_; }
  size_t offset() const { return offset_; }
  size_t beat_bytes() const { return std::min<size_t>(64, current_.bytes.size() - offset_); }
  bool last() const { return offset_ + 64 >= current_.bytes.size(); }
  // Returns true when the frame is complete
  bool advance() {
    size_t bytes = beat_bytes();
    bool done = last();
    pacer_.spend(bytes + (done ? vdl::kWireExtra : 0));
    offset_ += bytes;
    if (done) active_ = false;
    return done;
  }
  void reset() {
    active_ = false;
    pacer_.reset();
  }
  bool active() const { return active_; }
  bool paced = true;

 private:
  LinePacer pacer_;
  Frame current_;
  size_t offset_ = 0;
  bool active_ = false;
};

}  // namespace tb
