// Link model
#include "tb_link.h"

#include <algorithm>

#include "tb_cover.h"

namespace tb {

void Link::send(const Frame& input, uint64_t cycle) {
  Frame frame = input;
  bool twice = false;
  if (rule) {
    vdl::Packet packet;
    if (vdl::parse_frame(frame.bytes, &packet) == vdl::ParseStatus::kGood) {
      Verdict verdict = rule(packet);
      twice = verdict == Verdict::kTwice;
      if (verdict == Verdict::kDrop) {
        dropped++;
        return;
      }
      if (verdict == Verdict::kPark) {
        parked.push_back(frame);
        return;
      }
    }
  }
  if (rng_.chance(config_.drop)) {
    cover("link_drop");
    dropped++;
    return;
  }

  // Corruption, reported by the MAC or hidden behind a good FCS
  if (rng_.chance(config_.corrupt)) {
    size_t bit = rng_.below(frame.bytes.size() * 8);
    frame.bytes[bit / 8] ^= uint8_t(1u << (bit % 8));
    frame.bad_fcs = true;
    corrupted++;
  } else if (rng_.chance(config_.corrupt_silent)) {
    size_t bit = rng_.below(frame.bytes.size() * 8);
    frame.bytes[bit / 8] ^= uint8_t(1u << (bit % 8));
    corrupted++;
  }

  if (rng_.chance(config_.pause)) {
    paused_until_ = std::max(paused_until_, cycle + rng_.range(1, config_.pause_max));
    paused++;
    cover("link_pause");
  }

  if (rng_.chance(config_.reorder)) {
    int depth = int(rng_.range(1, uint64_t(std::max(1, config_.reorder_depth))));
    held_.push_back({frame, depth, cycle + 40000});
    reordered++;
    cover("link_reorder");
  } else {
    enqueue(frame, cycle);
    release_due(cycle, true);
  }
  if (twice || rng_.chance(config_.duplicate)) {
    duplicated++;
    cover("link_duplicate");
    enqueue(frame, cycle);
    release_due(cycle, true);
  }
}

void Link::enqueue(const Frame& frame, uint64_t cycle) {
  uint64_t due = std::max(cycle + config_.latency, paused_until_ + config_.latency);
  if (!line_.empty()) due = std::max(due, line_.back().first);
  line_.push_back({due, frame});
}

// A held frame goes out after the given number of later frames has passed it
void Link::release_due(uint64_t cycle, bool passed) {
  for (size_t i = 0; i < held_.size();) {
    if (passed) held_[i].remaining--;
    if (held_[i].remaining <= 0 || cycle >= held_[i].deadline) {
      Frame frame = held_[i].frame;
      held_.erase(held_.begin() + long(i));
      enqueue(frame, cycle);
    } else {
      i++;
    }
  }
}

void Link::unpark(uint64_t cycle) {
  while (!parked.empty()) {
    enqueue(parked.front(), cycle);
    parked.pop_front();
  }
}

bool Link::receive(uint64_t cycle, Frame* frame) {
  // Held frames are let go once nothing else is in flight to pass them
  if (!held_.empty() && line_.empty()) {
    for (auto& h : held_) h.deadline = std::min(h.deadline, cycle + 2 * config_.latency + 200);
    release_due(cycle, false);
  }
  if (line_.empty() || line_.front().first > cycle) return false;
  *frame = line_.front().second;
  line_.pop_front();
  return true;
}

}  // namespace tb
