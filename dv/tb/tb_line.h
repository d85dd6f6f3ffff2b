// Frames that a sends and how busy they keep its port
#pragma once

#include <cstdint>
#include <map>
#include <vector>

#include "tb_bench.h"
#include "vdl_wire.h"

namespace tb {

constexpr double kLineBytesPerCycle = 12500.0 / 384.0;

// Data frames that a sent, and their wire bytes over a window and per QP. With qpn set, only the
// frames to that QPN of b are kept.
struct LineRecord {
  struct Sent {
    uint64_t first, last, wire;
  };
  std::vector<Sent> frames;
  uint64_t resent = 0;
  uint64_t from = 0, to = UINT64_MAX;
  uint64_t window_wire = 0;
  std::map<uint32_t, uint64_t> qp_wire;
  uint32_t qpn = UINT32_MAX;

  void attach(Bench& b) {
    b.board.tx_hook = [this, &b](int side, const vdl::Packet& p, uint64_t cycle) {
      if (side != 0 || vdl::is_ack_or_nak(p.opcode) || (qpn != UINT32_MAX && p.qpn != qpn)) return;
      uint64_t bytes = vdl::wire_bytes(p.payload.size() + size_t(vdl::kMinFrame));
      frames.push_back({b.board.tx_first_beat, cycle, bytes});
      if (p.flags & vdl::kFlagRetx) resent++;
      if (cycle < from || cycle >= to) return;
      window_wire += bytes;
      qp_wire[p.qpn] += bytes;
    };
  }

  // From the first beat of frame skip to the last beat of the last frame
  uint64_t span(size_t skip) const { return frames.size() > skip ? frames.back().last - frames[skip].first + 1 : 0; }
  double busy(size_t skip) const {
    uint64_t wire = 0;
    for (size_t i = skip; i < frames.size(); i++) wire += frames[i].wire;
    return frames.size() > skip ? 100.0 * double(wire) / (double(span(skip)) * kLineBytesPerCycle) : 0;
  }
  // Longest frame from first to last beat, and the longest idle time between two frames
  void slowest(size_t* frame, uint64_t* cycles, size_t* gap_frame, uint64_t* gap) const {
    *frame = *gap_frame = 0;
    *cycles = *gap = 0;
    for (size_t i = 0; i < frames.size(); i++) {
      uint64_t length = frames[i].last - frames[i].first + 1;
      if (length > *cycles) {
        *cycles = length;
        *frame = i;
      }
      if (i && frames[i].first > frames[i - 1].last + 1 && frames[i].first - frames[i - 1].last - 1 > *gap) {
        *gap = frames[i].first - frames[i - 1].last - 1;
        *gap_frame = i;
      }
    }
  }
};

}  // namespace tb
