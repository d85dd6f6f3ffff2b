// Frame building and parsing for the wire format
#include "vdl_wire.h"

#include <zlib.h>

#include <cstdio>

namespace vdl {

bool opcode_valid(uint8_t op) { return op <= kSendOnly || (op >= kWriteFirst && op <= kNak); }

const char* parse_status_name(ParseStatus status) {
  switch (status) {
    case ParseStatus::kGood: return "good";
    case ParseStatus::kShort: return "short";
    case ParseStatus::kEtherType: return "ethertype";
    case ParseStatus::kIpHeader: return "ip-header";
    case ParseStatus::kIpChecksum: return "ip-checksum";
    case ParseStatus::kUdpLength: return "udp-length";
    case ParseStatus::kCrc: return "crc";
    case ParseStatus::kCrcInverted: return "crc-inverted";
    case ParseStatus::kOpcode: return "opcode";
    case ParseStatus::kLength: return "length";
  }
  return "?";
}

uint16_t ipv4_checksum(const uint8_t* header) {
  uint32_t sum = 0;
  for (int i = 0; i < 20; i += 2) {
    if (i == 10) continue;
    sum += uint32_t(header[i]) << 8 | header[i + 1];
  }
  while (sum >> 16) sum = (sum & 0xFFFF) + (sum >> 16);
  return uint16_t(~sum);
}

uint32_t trailer_crc(const uint8_t* frame, size_t length) {
  return uint32_t(crc32(0L, frame + kHeaderOffset, uInt(length - kHeaderOffset - kCrcBytes)));
}

Bytes build_frame(const Packet& p, bool invert_crc) {
  Bytes f(kMinFrame + p.payload.size(), 0);
  uint8_t* h = f.data();

  // Ethernet
  put_be(h + kEthDst, 6, p.dst_mac);
  put_be(h + kEthSrc, 6, p.src_mac);
  put_be(h + kEthType, 2, 0x0800);

  // IPv4
  uint8_t* ip = h + kIpOffset;
  ip[0] = 0x45;
  ip[1] = p.tos;
  put_be(ip + 2, 2, 96 + p.payload.size());
  put_be(ip + 4, 2, 0);
  put_be(ip + 6, 2, 0x4000);
  ip[8] = 64;
  ip[9] = 17;
  put_be(ip + 12, 4, p.src_ip);
  put_be(ip + 16, 4, p.dst_ip);
  put_be(ip + 10, 2, ipv4_checksum(ip));

  // UDP
  uint8_t* udp = h + kUdpOffset;
  put_be(udp + 0, 2, p.src_port);
  put_be(udp + 2, 2, p.dst_port);
  put_be(udp + 4, 2, 76 + p.payload.size());
  put_be(udp + 6, 2, 0);

  // Transport header
  uint8_t* t = h + kHeaderOffset;
  t[0] = p.opcode;
  t[1] = p.flags;
  t[2] = p.version;
  t[3] = p.syndrome;
  put_be(t + 4, 4, p.qpn & 0xFFFFFF);
  put_be(t + 8, 4, p.psn & kPsnMask);
  put_be(t + 12, 4, p.msn & 0xFFFFFF);
  put_be(t + 16, 4, p.offset);
  put_be(t + 20, 4, p.msg_len);
  if (is_ack_or_nak(p.opcode)) {
    for (int i = 0; i < 16; i++) t[44 + i] = p.sack[i];
    put_be(t + 60, 4, p.echo_ts);
  } else {
    put_be(t + 24, 8, p.raddr);
    put_be(t + 32, 4, p.rkey);
    put_be(t + 36, 4, p.imm);
    put_be(t + 40, 4, p.ts);
    if (p.opcode == kReadRequest) {
      put_be(t + 44, 8, p.sink_addr);
      put_be(t + 52, 4, p.sink_key);
    }
    if (is_read_response(p.opcode)) put_be(t + 60, 4, p.echo_ts);
  }

  // Payload and trailer
  std::copy(p.payload.begin(), p.payload.end(), f.begin() + kPayloadOffset);
  uint32_t crc = trailer_crc(f.data(), f.size());
  if (invert_crc) crc = ~crc;
  put_le(f.data() + f.size() - kCrcBytes, 4, crc);
  return f;
}

ParseStatus parse_frame(const Bytes& f, Packet* p) {
  if (f.size() < size_t(kMinFrame)) return ParseStatus::kShort;
  const uint8_t* h = f.data();
  p->dst_mac = get_be(h + kEthDst, 6);
  p->src_mac = get_be(h + kEthSrc, 6);
  if (get_be(h + kEthType, 2) != 0x0800) return ParseStatus::kEtherType;

  const uint8_t* ip = h + kIpOffset;
  p->tos = ip[1];
  p->src_ip = uint32_t(get_be(ip + 12, 4));
  p->dst_ip = uint32_t(get_be(ip + 16, 4));
  if (ip[0] != 0x45 || ip[9] != 17 || get_be(ip + 2, 2) != f.size() - kIpOffset)
    return ParseStatus::kIpHeader;
  if (get_be(ip + 10, 2) != ipv4_checksum(ip)) return ParseStatus::kIpChecksum;

  const uint8_t* udp = h + kUdpOffset;
  p->src_port = uint16_t(get_be(udp, 2));
  p->dst_port = uint16_t(get_be(udp + 2, 2));
  if (get_be(udp + 4, 2) != f.size() - kUdpOffset) return ParseStatus::kUdpLength;

  const uint8_t* t = h + kHeaderOffset;
  p->opcode = t[0];
  p->flags = t[1];
  p->version = t[2];
  p->syndrome = t[3];
  p->qpn = uint32_t(get_be(t + 4, 4));
  p->psn = uint32_t(get_be(t + 8, 4)) & kPsnMask;
  p->msn = uint32_t(get_be(t + 12, 4)) & 0xFFFFFF;
  p->offset = uint32_t(get_be(t + 16, 4));
  p->msg_len = uint32_t(get_be(t + 20, 4));
  if (is_ack_or_nak(p->opcode)) {
    for (int i = 0; i < 16; i++) p->sack[i] = t[44 + i];
    p->echo_ts = uint32_t(get_be(t + 60, 4));
  } else {
    p->raddr = get_be(t + 24, 8);
    p->rkey = uint32_t(get_be(t + 32, 4));
    p->imm = uint32_t(get_be(t + 36, 4));
    p->ts = uint32_t(get_be(t + 40, 4));
    if (p->opcode == kReadRequest) {
      p->sink_addr = get_be(t + 44, 8);
      p->sink_key = uint32_t(get_be(t + 52, 4));
    }
    if (is_read_response(p->opcode)) p->echo_ts = uint32_t(get_be(t + 60, 4));
  }
  p->payload.assign(f.begin() + kPayloadOffset, f.end() - kCrcBytes);

  // Header fields are filled in even when the trailer is wrong
  uint32_t crc = trailer_crc(f.data(), f.size());
  uint32_t trailer = uint32_t(get_le(f.data() + f.size() - kCrcBytes, 4));
  if (trailer == ~crc) return ParseStatus::kCrcInverted;
  if (trailer != crc) return ParseStatus::kCrc;
  if (!opcode_valid(p->opcode) || p->version != 1) return ParseStatus::kOpcode;
  if (!carries_payload(p->opcode) && !p->payload.empty()) return ParseStatus::kLength;
  return ParseStatus::kGood;
}

std::string Packet::describe() const {
  static const char* names[] = {"SEND_F", "SEND_M", "SEND_L", "SEND_O", "?", "?", "WR_F", "WR_M", "WR_L",
                                "WR_L_IMM", "WR_O", "WR_O_IMM", "RD_REQ", "RD_F", "RD_M", "RD_L", "RD_O",
                                "ACK", "NAK"};
  char text[200];
  const char* name = opcode <= kNak ? names[opcode] : "?";
  if (is_ack_or_nak(opcode)) {
    std::snprintf(text, sizeof text, "%s qpn %u psn %u msn %u syn %u echo %u", name, qpn, psn, msn, syndrome,
                  echo_ts);
  } else {
    std::snprintf(text, sizeof text, "%s qpn %u psn %u msn %u off %u len %u bytes %zu", name, qpn, psn, msn,
                  offset, msg_len, payload.size());
  }
  return text;
}

}  // namespace vdl
