// Shared helpers for the reference model and the testbench
#pragma once

#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

namespace vdl {

using Bytes = std::vector<uint8_t>;

// Deterministic generator (splitmix64), so a seed gives the same run everywhere
class Rng {
 public:
  explicit Rng(uint64_t seed = 1) : state_(seed) {}
  uint64_t next() {
    uint64_t z = (state_ += 0x9E3779B97F4A7C15ull);
    z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
    z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
    return z ^ (z >> 31);
  }
  uint64_t below(uint64_t n) { return n ? next() % n : 0; }
  uint64_t range(uint64_t lo, uint64_t hi) { return lo + below(hi - lo + 1); }
  bool chance(double p) {
    if (p <= 0) return false;
    return double(next() >> 11) * (1.0 / 9007199254740992.0) < p;
  }
  Rng fork(uint64_t salt) { return Rng(next() ^ (salt * 0xD1B54A32D192ED03ull)); }

 private:
  uint64_t state_;
};

// Failure log shared by every checker of one run
class Log {
 public:
  static Log& get() {
    static Log log;
    return log;
  }
  void error(const char* format, ...) __attribute__((format(printf, 2, 3))) {
    errors_++;
    if (errors_ > 1000) return;
    va_list args;
    va_start(args, format);
    std::printf("ERROR [%llu] ", (unsigned long long)cycle);
    std::vprintf(format, args);
    std::printf("\n");
    va_end(args);
  }
  void info(const char* format, ...) __attribute__((format(printf, 2, 3))) {
    if (quiet) return;
    va_list args;
    va_start(args, format);
    std::printf("[%llu] ", (unsigned long long)cycle);
    std::vprintf(format, args);
    std::printf("\n");
    va_end(args);
  }
  long errors() const { return errors_; }

  uint64_t cycle = 0;
  bool quiet = false;

 private:
  long errors_ = 0;
};

#define VDL_ERROR(...) ::vdl::Log::get().error(__VA_ARGS__)
#define VDL_INFO(...) ::vdl::Log::get().info(__VA_ARGS__)

// Big-endian field access
inline uint64_t get_be(const uint8_t* p, int bytes) {
  uint64_t value = 0;
  for (int i = 0; i < bytes; i++) value = (value << 8) | p[i];
  return value;
}
inline void put_be(uint8_t* p, int bytes, uint64_t value) {
  for (int i = bytes - 1; i >= 0; i--) {
    p[i] = uint8_t(value);
    value >>= 8;
  }
}
inline uint64_t get_le(const uint8_t* p, int bytes) {
  uint64_t value = 0;
  for (int i = bytes - 1; i >= 0; i--) value = (value << 8) | p[i];
  return value;
}
inline void put_le(uint8_t* p, int bytes, uint64_t value) {
  for (int i = 0; i < bytes; i++) {
    p[i] = uint8_t(value);
    value >>= 8;
  }
}

// PSN arithmetic modulo 2^24
constexpr uint32_t kPsnMask = 0xFFFFFF;
inline uint32_t psn_add(uint32_t psn, int64_t delta) { return uint32_t(int64_t(psn) + delta) & kPsnMask; }
inline uint32_t psn_diff(uint32_t a, uint32_t b) { return (a - b) & kPsnMask; }
// True when a lies before b within half the PSN space
inline bool psn_before(uint32_t a, uint32_t b) {
  uint32_t d = psn_diff(b, a);
  return d != 0 && d < 0x800000;
}

}  // namespace vdl
