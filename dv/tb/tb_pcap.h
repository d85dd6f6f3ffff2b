// Frame capture and the independent frame checks (tshark and zlib)
#pragma once

#include <cstdint>
#include <cstdio>
#include <set>
#include <string>

#include "tb_link.h"

namespace tb {

class Capture {
 public:
  bool open(const std::string& path);
  void write(const vdl::Bytes& frame, uint64_t cycle);
  void close();

  // CRC-32 trailer check of a transmitted frame; inverted trailers are counted apart
  void check_trailer(const vdl::Bytes& frame, int side);

  // Decode the whole file with tshark and check every header; false on any failure
  bool run_tshark();

  std::set<uint16_t> ports;
  uint64_t frames = 0;
  uint64_t crc_good = 0, crc_inverted = 0, crc_bad = 0;

 private:
  std::string path_;
  FILE* file_ = nullptr;
};

}  // namespace tb
