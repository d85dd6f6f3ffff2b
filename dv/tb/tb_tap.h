// TAP access at the top level: a bit-level driver, and a remote_bitbang server for OpenOCD
#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "tb_bench.h"

namespace tb {

constexpr uint32_t kTapIdcode = 0x0564C001;  // default of the IDCODE parameter
constexpr int kTapIrIdcode = 0x1;
constexpr int kTapIrBypass = 0xF;
constexpr int kTapIrSnapQpn = 0x8;
constexpr int kTapIrSnapData = 0x9;
constexpr int kSnapBits = 1040;
constexpr int kCoreCyclesPerHalfTck = 8;  // 384 MHz against 25 MHz, rounded

using Bits = std::vector<uint8_t>;  // one bit per entry, bit 0 first

uint64_t bits_field(const Bits& bits, int lsb, int width);
Bits bits_of(uint64_t value, int width);
// A capture before the snapshot finished: all ones in the low 32 bits, zeros elsewhere
bool snapshot_not_ready(const Bits& bits);

class TapDriver {
 public:
  TapDriver(Bench& bench, int side);

  // One TCK period; returns TDO sampled before the rising edge
  bool clock(bool tms, bool tdi);
  void reset_by_tms();
  void idle(int cycles);
  Bits shift_ir(int instruction);
  Bits shift_dr(const Bits& in);

  uint32_t read_idcode();
  void request_snapshot(uint32_t qpn);
  Bits read_snapshot();

 private:
  Bench& bench_;
  RtlEndpointBase* endpoint_;
};

// Core cycles at which the session passed Update-DR with SNAP_QPN and Capture-DR with SNAP_DATA,
// in order, as followed on the pins by a copy of the TAP state machine
struct TapEvents {
  std::vector<uint64_t> requests;
  std::vector<uint64_t> captures;
};

// Serves one OpenOCD session on the TAP of one instance while the world keeps running.
// Returns false if OpenOCD could not be started or did not end cleanly.
bool run_openocd(Bench& bench, int side, const std::string& config, const std::string& qpns,
                 const std::string& log_path, uint64_t cycle_limit, TapEvents* events = nullptr);

}  // namespace tb
