// pcap writer, tshark decode and CRC-32 trailer check
#include "tb_pcap.h"

#include <cstring>
#include <sstream>
#include <vector>

#include "tb_cover.h"

namespace tb {

bool Capture::open(const std::string& path) {
  path_ = path;
  file_ = std::fopen(path.c_str(), "wb");
  if (!file_) {
    VDL_ERROR("cannot create %s", path.c_str());
    return false;
  }
  // Nanosecond pcap header, Ethernet link type
  uint8_t header[24];
  vdl::put_le(header + 0, 4, 0xA1B23C4Du);
  vdl::put_le(header + 4, 2, 2);
  vdl::put_le(header + 6, 2, 4);
  vdl::put_le(header + 8, 4, 0);
  vdl::put_le(header + 12, 4, 0);
  vdl::put_le(header + 16, 4, 65535);
  vdl::put_le(header + 20, 4, 1);
  std::fwrite(header, 1, sizeof header, file_);
  return true;
}

void Capture::write(const vdl::Bytes& frame, uint64_t cycle) {
  if (!file_) return;
  // One core cycle is 2.604 ns
  uint64_t ns = cycle * 2604 / 1000;
  uint8_t record[16];
  vdl::put_le(record + 0, 4, ns / 1000000000);
  vdl::put_le(record + 4, 4, ns % 1000000000);
  vdl::put_le(record + 8, 4, frame.size());
  vdl::put_le(record + 12, 4, frame.size());
  std::fwrite(record, 1, sizeof record, file_);
  std::fwrite(frame.data(), 1, frame.size(), file_);
  frames++;
  if (frame.size() >= size_t(vdl::kUdpOffset + 4)) {
    ports.insert(uint16_t(vdl::get_be(frame.data() + vdl::kUdpOffset, 2)));
    ports.insert(uint16_t(vdl::get_be(frame.data() + vdl::kUdpOffset + 2, 2)));
  }
}

void Capture::close() {
  if (file_) std::fclose(file_);
  file_ = nullptr;
}

void Capture::check_trailer(const vdl::Bytes& frame, int side) {
  if (frame.size() < size_t(vdl::kMinFrame)) {
    crc_bad++;
    VDL_ERROR("side %d sent a %zu-byte frame, shorter than any valid frame", side, frame.size());
    return;
  }
  uint32_t crc = vdl::trailer_crc(frame.data(), frame.size());
  uint32_t trailer = uint32_t(vdl::get_le(frame.data() + frame.size() - 4, 4));
  if (trailer == crc) {
    crc_good++;
  } else if (trailer == ~crc) {
    crc_inverted++;
    cover("crc_inverted");
  } else {
    crc_bad++;
    VDL_ERROR("side %d frame %llu: CRC-32 trailer %08x, expected %08x", side, (unsigned long long)frames, trailer,
              crc);
  }
}

bool Capture::run_tshark() {
  close();
  if (frames == 0) return true;

  // Our UDP ports are decoded as plain data so that no other dissector guesses at them
  std::ostringstream command;
  command << "tshark -n -r '" << path_ << "' -o ip.check_checksum:TRUE";
  for (uint16_t port : ports) command << " -d udp.port==" << port << ",data";
  command << " -T fields -E separator=/t -e frame.number -e frame.protocols -e ip.checksum.status"
             " -e ip.len -e udp.length -e frame.len -e _ws.malformed -e _ws.expert.severity 2>&1";
  FILE* pipe = popen(command.str().c_str(), "r");
  if (!pipe) {
    VDL_ERROR("cannot run tshark");
    return false;
  }
  uint64_t lines = 0, bad = 0;
  char buffer[4096];
  while (std::fgets(buffer, sizeof buffer, pipe)) {
    std::string line(buffer);
    while (!line.empty() && (line.back() == '\n' || line.back() == '\r')) line.pop_back();
    if (line.find("Running as user") != std::string::npos) continue;
    std::vector<std::string> fields;
    std::stringstream stream(line);
    std::string field;
    while (std::getline(stream, field, '\t')) fields.push_back(field);
    while (fields.size() < 8) fields.push_back("");
    bool numbered = !fields[0].empty() && std::isdigit(uint8_t(fields[0][0]));
    if (!numbered) {
      bad++;
      if (bad <= 5) VDL_ERROR("tshark: %s", line.c_str());
      continue;
    }
    lines++;
    long ip_len = fields[3].empty() ? -1 : std::stol(fields[3]);
    long udp_len = fields[4].empty() ? -1 : std::stol(fields[4]);
    long frame_len = std::stol(fields[5]);
    bool ok = fields[1] == "eth:ethertype:ip:udp:data" && fields[2] == "1" && ip_len == frame_len - 14 &&
         udp_len == frame_len - 34 && fields[6].empty() && fields[7].empty();
    if (!ok) {
      bad++;
      if (bad <= 5) VDL_ERROR("tshark frame %s: %s", fields[0].c_str(), line.c_str());
    }
  }
  int status = pclose(pipe);
  if (status != 0) {
    VDL_ERROR("tshark exited with status %d", status);
    return false;
  }
  if (lines != frames) {
    VDL_ERROR("tshark decoded %llu frames of %llu", (unsigned long long)lines, (unsigned long long)frames);
    return false;
  }
  return bad == 0;
}

}  // namespace tb
