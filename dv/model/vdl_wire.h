// Frame layout of the wire format: Ethernet II, IPv4, UDP, transport header, CRC-32
#pragma once

#include <cstdint>
#include <string>

#include "vdl_util.h"

namespace vdl {

constexpr int kEthDst = 0;
constexpr int kEthSrc = 6;
constexpr int kEthType = 12;
constexpr int kIpOffset = 14;
constexpr int kUdpOffset = 34;
constexpr int kHeaderOffset = 42;
constexpr int kHeaderBytes = 64;
constexpr int kPayloadOffset = 106;
constexpr int kCrcBytes = 4;
constexpr int kMinFrame = 110;
constexpr int kWireExtra = 24;  // preamble, FCS and gap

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
  kReadRequest = 0x0C,
  kReadRespFirst = 0x0D,
  kReadRespMiddle = 0x0E,
  kReadRespLast = 0x0F,
  kReadRespOnly = 0x10,
  kAck = 0x11,
  kNak = 0x12,
};

enum Syndrome : uint8_t {
  kSynNone = 0,
  kSynSequence = 1,
  kSynRnr = 2,
  kSynRemoteAccess = 3,
  kSynInvalidRequest = 4,
};

constexpr uint8_t kFlagAckReq = 1;
constexpr uint8_t kFlagRetx = 2;

inline bool is_send(uint8_t op) { return op <= kSendOnly; }
inline bool is_write(uint8_t op) { return op >= kWriteFirst && op <= kWriteOnlyImm; }
inline bool is_read_response(uint8_t op) { return op >= kReadRespFirst && op <= kReadRespOnly; }
inline bool is_request(uint8_t op) { return is_send(op) || is_write(op) || op == kReadRequest; }
inline bool is_ack_or_nak(uint8_t op) { return op == kAck || op == kNak; }
inline bool carries_payload(uint8_t op) { return is_send(op) || is_write(op) || is_read_response(op); }
inline bool is_first(uint8_t op) {
  return op == kSendFirst || op == kSendOnly || op == kWriteFirst || op == kWriteOnly || op == kWriteOnlyImm ||
         op == kReadRespFirst || op == kReadRespOnly;
}
inline bool is_last(uint8_t op) {
  return op == kSendLast || op == kSendOnly || op == kWriteLast || op == kWriteLastImm || op == kWriteOnly ||
         op == kWriteOnlyImm || op == kReadRespLast || op == kReadRespOnly;
}
inline bool has_immediate(uint8_t op) { return op == kWriteLastImm || op == kWriteOnlyImm; }
bool opcode_valid(uint8_t op);

struct Path {
  uint64_t mac = 0;  // 48 bits, byte 0 of the address in bits 47:40
  uint32_t ip = 0;
  uint16_t port = 0;  // UDP source port of the QP, or the local destination port
};

// One parsed or generated frame. Fields not used by the opcode stay zero.
struct Packet {
  uint64_t dst_mac = 0;
  uint64_t src_mac = 0;
  uint8_t tos = 2;
  uint32_t src_ip = 0;
  uint32_t dst_ip = 0;
  uint16_t src_port = 0;
  uint16_t dst_port = 0;

  uint8_t opcode = 0;
  uint8_t flags = 0;
  uint8_t version = 1;
  uint8_t syndrome = 0;
  uint32_t qpn = 0;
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
  uint8_t sack[16] = {};
  uint32_t echo_ts = 0;
  Bytes payload;

  bool sack_bit(int i) const { return (sack[i / 8] >> (i % 8)) & 1; }
  void set_sack_bit(int i) { sack[i / 8] |= uint8_t(1u << (i % 8)); }
  std::string describe() const;
};

// Result of parsing a frame as the receive checks see it
enum class ParseStatus {
  kGood,
  kShort,
  kEtherType,
  kIpHeader,
  kIpChecksum,
  kUdpLength,
  kCrc,
  kCrcInverted,
  kOpcode,
  kLength,
};
const char* parse_status_name(ParseStatus status);

uint16_t ipv4_checksum(const uint8_t* header);
uint32_t trailer_crc(const uint8_t* frame, size_t length);

Bytes build_frame(const Packet& packet, bool invert_crc = false);
ParseStatus parse_frame(const Bytes& frame, Packet* packet);

// Frame time on a 100 Gb/s line, in bytes including preamble, FCS and gap
inline uint64_t wire_bytes(size_t frame_bytes) { return frame_bytes + kWireExtra; }

}  // namespace vdl
