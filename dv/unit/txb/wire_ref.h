// Reference frame layout for the transmit and receive testbenches
#pragma once

#include <zlib.h>

#include <cstdint>
#include <cstring>
#include <vector>

namespace wire {

constexpr int kBeat = 64;
constexpr int kHeader = 106;
constexpr int kTransport = 42;
constexpr int kMinFrame = 110;

enum Opcode : uint8_t {
  kSendFirst = 0x00,
  kSendMiddle = 0x01,
  kSendLast = 0x02,
  kSendOnly = 0x03,
  kWriteFirst = 0x06,
  kWriteMiddle = 0x07,
  kWriteLast = 0x08,
  kWriteLastImm = 0x09,
  kWriteOnly = 0x0A,
  kWriteOnlyImm = 0x0B,
  kReadReq = 0x0C,
  kReadRespFirst = 0x0D,
  kReadRespMiddle = 0x0E,
  kReadRespLast = 0x0F,
  kReadRespOnly = 0x10,
  kAck = 0x11,
  kNak = 0x12,
};

static const uint8_t kAllOpcodes[] = {
    kSendFirst,   kSendMiddle,    kSendLast,      kSendOnly,       kWriteFirst,
    kWriteMiddle, kWriteLast,     kWriteLastImm,  kWriteOnly,      kWriteOnlyImm,
    kReadReq,     kReadRespFirst, kReadRespMiddle, kReadRespLast, kReadRespOnly,
    kAck,         kNak};

inline bool is_ack_or_nak(uint8_t op) { return op == kAck || op == kNak; }
inline bool carries_payload(uint8_t op) { return !is_ack_or_nak(op) && op != kReadReq; }
inline bool has_imm(uint8_t op) { return op == kWriteLastImm || op == kWriteOnlyImm; }
inline bool needs_payload(uint8_t op) {
  return op == kSendFirst || op == kSendMiddle || op == kWriteFirst || op == kWriteMiddle ||
         op == kReadRespFirst || op == kReadRespMiddle;
}
inline bool known_opcode(uint8_t op) {
  for (uint8_t known : kAllOpcodes)
    if (known == op) return true;
  return false;
}

struct Config {
  uint64_t mac = 0;
  uint32_t ip = 0;
  uint16_t udp_port = 0;
};

struct Path {
  uint64_t dmac = 0;
  uint32_t dest_ip = 0;
  uint16_t src_port = 0;
  uint32_t remote_qpn = 0;
};

// Everything that goes into one frame; unused fields are ignored by the builder
struct Packet {
  uint8_t opcode = 0;
  uint8_t flags = 0;
  uint8_t syndrome = 0;
  uint32_t qpn = 0;  // local QPN on transmit, wire QPN on receive
  uint32_t psn = 0;
  uint32_t msn = 0;
  uint32_t offset = 0;
  uint32_t msg_len = 0;
  uint64_t raddr = 0;
  uint32_t rkey = 0;
  uint32_t imm = 0;
  uint32_t ts = 0;
  uint64_t sink_addr = 0;
  uint32_t sink_key = 0;
  uint32_t echo_ts = 0;
  uint8_t sack[16] = {};  // bit i of the bitmap is bit i%8 of sack[i/8]
  uint8_t tclass = 0;
  uint8_t ecn = 2;
  std::vector<uint8_t> payload;
  bool bad_crc = false;
};

inline void put_be(std::vector<uint8_t>& frame, size_t at, uint64_t value, int bytes) {
  for (int i = 0; i < bytes; i++) frame[at + i] = uint8_t(value >> (8 * (bytes - 1 - i)));
}

inline uint64_t get_be(const std::vector<uint8_t>& frame, size_t at, int bytes) {
  uint64_t value = 0;
  for (int i = 0; i < bytes; i++) value = (value << 8) | frame[at + i];
  return value;
}

inline uint16_t ip_checksum(const uint8_t* header) {
  uint32_t sum = 0;
  for (int i = 0; i < 20; i += 2) sum += uint32_t(header[i]) << 8 | header[i + 1];
  while (sum >> 16) sum = (sum & 0xffff) + (sum >> 16);
  return uint16_t(~sum);
}

inline uint32_t trailer_crc(const std::vector<uint8_t>& frame) {
  return uint32_t(crc32(0L, frame.data() + kTransport, uInt(frame.size() - 4 - kTransport)));
}

// Build the frame as the format defines it, given the remote QPN on the wire
inline std::vector<uint8_t> build(const Config& cfg, const Path& path, const Packet& pkt) {
  const bool ack = pkt.opcode == kAck;
  const bool nak = pkt.opcode == kNak;
  const size_t pay = (ack || nak) ? 0 : pkt.payload.size();
  std::vector<uint8_t> frame(kMinFrame + pay, 0);

  put_be(frame, 0, path.dmac, 6);
  put_be(frame, 6, cfg.mac, 6);
  put_be(frame, 12, 0x0800, 2);

  frame[14] = 0x45;
  frame[15] = uint8_t(pkt.tclass << 5 | (pkt.ecn & 3));
  put_be(frame, 16, 96 + pay, 2);
  put_be(frame, 20, 0x4000, 2);
  frame[22] = 64;
  frame[23] = 17;
  put_be(frame, 26, cfg.ip, 4);
  put_be(frame, 30, path.dest_ip, 4);
  put_be(frame, 24, ip_checksum(&frame[14]), 2);

  put_be(frame, 34, path.src_port, 2);
  put_be(frame, 36, cfg.udp_port, 2);
  put_be(frame, 38, 76 + pay, 2);

  const size_t th = kTransport;
  frame[th + 0] = pkt.opcode;
  frame[th + 2] = 0x01;
  put_be(frame, th + 4, path.remote_qpn & 0xffffff, 4);
  put_be(frame, th + 8, pkt.psn & 0xffffff, 4);
  if (ack || nak) {
    if (nak) frame[th + 3] = pkt.syndrome;
    if (ack) {
      put_be(frame, th + 12, pkt.msn & 0xffffff, 4);
      std::memcpy(&frame[th + 44], pkt.sack, 16);
    }
    put_be(frame, th + 60, pkt.echo_ts, 4);
  } else {
    frame[th + 1] = pkt.flags;
    put_be(frame, th + 12, pkt.msn & 0xffffff, 4);
    put_be(frame, th + 16, pkt.offset, 4);
    put_be(frame, th + 20, pkt.msg_len, 4);
    put_be(frame, th + 24, pkt.raddr, 8);
    put_be(frame, th + 32, pkt.rkey, 4);
    if (has_imm(pkt.opcode)) put_be(frame, th + 36, pkt.imm, 4);
    put_be(frame, th + 40, pkt.ts, 4);
    if (pkt.opcode == kReadReq) {
      put_be(frame, th + 44, pkt.sink_addr, 8);
      put_be(frame, th + 52, pkt.sink_key, 4);
    }
    if (pkt.opcode >= kReadRespFirst && pkt.opcode <= kReadRespOnly) put_be(frame, th + 60, pkt.echo_ts, 4);
    if (pay) std::memcpy(&frame[kHeader], pkt.payload.data(), pay);
  }

  uint32_t crc = trailer_crc(frame);
  if (pkt.bad_crc) crc = ~crc;
  for (int i = 0; i < 4; i++) frame[frame.size() - 4 + i] = uint8_t(crc >> (8 * i));
  return frame;
}

}  // namespace wire
