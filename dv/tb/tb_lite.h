// AXI-Lite writes queued without waiting for the write responses ahead of them
#pragma once

#include <cstddef>
#include <cstdint>

namespace tb {

// Cycles are those of the handshakes, zero until they happen
struct PostedWrite {
  uint32_t address = 0;
  uint32_t data = 0;
  uint64_t queued_at = 0;
  uint64_t presented_at = 0;  // first cycle with AWVALID high
  uint64_t address_at = 0;
  uint64_t data_at = 0;
  uint64_t answered_at = 0;
  bool answered = false;
  uint8_t response = 0;
};

// The register master of an RTL endpoint presents a posted write's AW and W while the responses of
// earlier writes are pending. Reads and ordinary writes still wait until nothing is open.
class PostedWrites {
 public:
  virtual ~PostedWrites() = default;
  // Queue a write and return at once, with its index for posted()
  virtual size_t post_write(uint32_t address, uint32_t value) = 0;
  virtual const PostedWrite& posted(size_t index) const = 0;
  // Writes queued or presented that have no response yet
  virtual size_t writes_open() const = 0;
};

}  // namespace tb
