// Invariant checkers and scoreboard
#include "tb_check.h"

#include <algorithm>

#include "tb_cover.h"

namespace tb {

using vdl::psn_add;
using vdl::psn_diff;

// Window

void Scoreboard::track_qp(int side, uint32_t qpn, uint32_t remote_qpn, uint32_t send_psn, uint32_t mtu) {
  Requester r;
  r.qpn = qpn;
  r.mtu = mtu;
  r.cumulative = send_psn & vdl::kPsnMask;
  r.next = r.cumulative;
  requesters_[key(side, qpn)] = r;
  remote_to_local_[key(side, remote_qpn)] = qpn;
}

Scoreboard::Requester* Scoreboard::requester_for_remote(int side, uint32_t remote_qpn) {
  auto it = remote_to_local_.find(key(side, remote_qpn));
  if (it == remote_to_local_.end()) return nullptr;
  return &requesters_[key(side, it->second)];
}

void Scoreboard::on_tx(int side, const SentFrame& sent, uint64_t cycle) {
  vdl::Packet p;
  vdl::ParseStatus status = vdl::parse_frame(sent.frame.bytes, &p);
  bool inverted = status == vdl::ParseStatus::kCrcInverted;
  if (status != vdl::ParseStatus::kGood && !inverted) {
    VDL_ERROR("side %d sent a frame that does not parse (%s)", side, vdl::parse_status_name(status));
    return;
  }
  Traffic& t = traffic[side];
  tx_first_beat = sent.first_beat;
  if (tx_hook) tx_hook(side, p, cycle);
  static const char* names[] = {"send_first", "send_middle", "send_last", "send_only", "", "", "write_first",
                                "write_middle", "write_last", "write_last_imm", "write_only", "write_only_imm",
                                "read_request", "read_response_first", "read_response_middle",
                                "read_response_last", "read_response_only", "ack", "nak"};
  if (p.opcode <= vdl::kNak) cover(std::string("opcode_") + names[p.opcode]);
  if (sent.frame.bytes.size() == size_t(vdl::kMinFrame)) cover("frame_minimum");
  if (sent.frame.bytes.size() == size_t(vdl::kMinFrame + 4096)) cover("frame_maximum");
  if (p.opcode == vdl::kAck) t.acks++;
  if (p.opcode == vdl::kNak) t.naks++;
  if (!vdl::is_request(p.opcode)) return;

  Requester* r = requester_for_remote(side, p.qpn);
  if (!r) {
    VDL_ERROR("side %d sent %s to a QPN no test set up", side, p.describe().c_str());
    return;
  }
  // A retransmission of a PSN whose ACK is still in the sender's receive path
  if (vdl::psn_before(p.psn, r->cumulative)) {
    t.retransmissions++;
    return;
  }

  uint32_t count = 1;
  if (p.opcode == vdl::kReadRequest) count = std::max<uint32_t>(1, (p.msg_len + r->mtu - 1) / r->mtu);
  uint32_t last = psn_add(p.psn, count - 1);

  // The oldest unacknowledged PSN is at most the delivered cumulative ACK, and never past an awaited READ PSN
  uint32_t base = r->cumulative;
  for (uint32_t psn : r->awaited_read) {
    if (psn_diff(psn, r->cumulative) > psn_diff(r->next, r->cumulative)) continue;
    if (psn_diff(psn, r->cumulative) < psn_diff(base, r->cumulative)) base = psn;
  }
  if (psn_diff(last, base) == vdl::kWindow - 1) cover("window_full");
  if (psn_diff(last, base) >= vdl::kWindow) {
    VDL_ERROR("side %d window: %s leaves with last PSN %u, oldest unacknowledged at most %u", side,
              p.describe().c_str(), last, base);
  }

  uint32_t sent_span = psn_diff(r->next, r->cumulative);
  uint32_t offset = psn_diff(p.psn, r->cumulative);
  bool retransmission = offset < sent_span;
  if (!retransmission && p.psn != r->next) {
    VDL_ERROR("side %d skipped PSNs: sent %u while the next new PSN is %u", side, p.psn, r->next);
  }
  if (!retransmission || psn_diff(last, r->cumulative) >= sent_span) r->next = psn_add(last, 1);
  if (p.opcode == vdl::kReadRequest) {
    for (uint32_t i = 0; i < count; i++) r->awaited_read.insert(psn_add(p.psn, i));
  }
  if (!retransmission && p.psn == 0) cover("psn_wrap");
  if (retransmission) {
    cover("retransmission");
    t.retransmissions++;
  } else if (!inverted) {
    t.payload += p.payload.size();
    t.data_frames++;
    last_progress = cycle;
    t.first_beat = std::min(t.first_beat, sent.first_beat);
    t.last_beat = std::max(t.last_beat, sent.last_beat);
  }
}

void Scoreboard::on_rx(int side, const Frame& frame, uint64_t cycle) {
  if (frame.bad_fcs) {
    cover("rx_bad_fcs");
    return;
  }
  vdl::Packet p;
  if (vdl::parse_frame(frame.bytes, &p) != vdl::ParseStatus::kGood) {
    cover("rx_bad_frame");
    return;
  }
  if (rx_hook) rx_hook(side, p, cycle);
  if (p.opcode == vdl::kNak) cover("nak_delivered");
  if (p.opcode == vdl::kAck) {
    for (int i = 0; i < 16; i++)
      if (p.sack[i]) {
        cover("ack_with_sack");
        break;
      }
  }
  if (p.opcode != vdl::kAck && !vdl::is_read_response(p.opcode)) return;
  auto it = requesters_.find(key(side, p.qpn));
  if (it == requesters_.end()) return;
  Requester& r = it->second;
  uint32_t cumulative = p.psn;
  if (vdl::is_read_response(p.opcode)) {
    r.awaited_read.erase(p.psn);
    cumulative = psn_add(p.psn, 1);
  }
  uint32_t span = psn_diff(r.next, r.cumulative);
  uint32_t advance = psn_diff(cumulative, r.cumulative);
  if (advance == 0 || advance >= 0x800000) return;
  if (advance > span) {
    VDL_ERROR("side %d received %s acknowledging PSNs never sent (next %u)", side, p.describe().c_str(), r.next);
    return;
  }
  r.cumulative = cumulative;
  last_progress = cycle;
}

// Completions

void Scoreboard::expect(int side, uint32_t qpn, bool receive, const ExpectedCqe& cqe) {
  queues_[receive ? 1 : 0][key(side, qpn)].expected.push_back(cqe);
}

size_t Scoreboard::outstanding(int side, uint32_t qpn, bool receive) const {
  auto it = queues_[receive ? 1 : 0].find(key(side, qpn));
  return it == queues_[receive ? 1 : 0].end() ? 0 : it->second.expected.size();
}

size_t Scoreboard::outstanding_total() const {
  size_t total = 0;
  for (int k = 0; k < 2; k++)
    for (auto& [id, queue] : queues_[k])
      if (k == 0 || !pending_ok_.count(id)) total += queue.expected.size();
  return total;
}

void Scoreboard::forget(int side) {
  for (int k = 0; k < 2; k++) {
    for (auto it = queues_[k].begin(); it != queues_[k].end();) {
      if (int(it->first >> 32) == side)
        it = queues_[k].erase(it);
      else
        ++it;
    }
  }
}

void Scoreboard::on_cqe(int side, int cq, const Cqe& cqe) {
  cqes_seen++;
  if (cqe_hook) cqe_hook(side, cq, cqe);
  bool receive = cqe.opcode >= 4;
  uint64_t id = key(side, cqe.qpn);
  auto& queues = queues_[receive ? 1 : 0];
  auto it = queues.find(id);
  if (it == queues.end() || it->second.expected.empty()) {
    VDL_ERROR("side %d CQ %d: unexpected CQE opcode %u status %u index %u QPN %u", side, cq, cqe.opcode,
              cqe.status, cqe.wqe_index, cqe.qpn);
    return;
  }
  Queue& queue = it->second;
  ExpectedCqe want = queue.expected.front();
  queue.expected.pop_front();

  if (cq != want.cq) VDL_ERROR("side %d QPN %u: CQE on CQ %d, expected CQ %d", side, cqe.qpn, cq, want.cq);
  if (cqe.wqe_index != want.wqe_index) {
    VDL_ERROR("side %d QPN %u: CQE for WQE %u, expected WQE %u next (post order)", side, cqe.qpn, cqe.wqe_index,
              want.wqe_index);
  }

  // After the first bad status, every later WQE of the QP is flushed
  bool flushed = cqe.status == 1;
  cover("cqe_status_" + std::to_string(cqe.status));
  if (cqe.status != 0) {
    if (!errors_allowed_.count(id)) {
      VDL_ERROR("side %d QPN %u: WQE %u completed with status %u", side, cqe.qpn, cqe.wqe_index, cqe.status);
    } else if (queue.errored && !flushed) {
      VDL_ERROR("side %d QPN %u: WQE %u status %u after the QP failed, expected FLUSH", side, cqe.qpn,
                cqe.wqe_index, cqe.status);
    }
    queue.errored = true;
    return;
  }
  if (queue.errored) {
    VDL_ERROR("side %d QPN %u: WQE %u completed OK after an earlier WQE failed", side, cqe.qpn, cqe.wqe_index);
    return;
  }
  if (cqe.opcode != want.opcode) {
    VDL_ERROR("side %d QPN %u: WQE %u CQE opcode %u, expected %u", side, cqe.qpn, cqe.wqe_index, cqe.opcode,
              want.opcode);
  }
  if (want.check_length && cqe.byte_len != want.byte_len) {
    VDL_ERROR("side %d QPN %u: WQE %u byte length %u, expected %u", side, cqe.qpn, cqe.wqe_index, cqe.byte_len,
              want.byte_len);
  }
  if (want.check_imm && cqe.imm != want.imm) {
    VDL_ERROR("side %d QPN %u: WQE %u immediate %08x, expected %08x", side, cqe.qpn, cqe.wqe_index, cqe.imm,
              want.imm);
  }
}

// Memory

void Scoreboard::expect_bytes(int side, uint64_t phys, const vdl::Bytes& bytes) {
  expected_memory_[side].push_back({phys, bytes, {}, false});
}

void Scoreboard::expect_either(int side, uint64_t phys, const vdl::Bytes& before, const vdl::Bytes& after) {
  expected_memory_[side].push_back({phys, after, before, true});
}

void Scoreboard::check_memory(vdl::Memory* memory[2]) {
  for (int side = 0; side < 2; side++) {
    int reported = 0;
    for (const Expected& e : expected_memory_[side]) {
      vdl::Bytes seen = memory[side]->read(e.phys, e.after.size());
      for (size_t i = 0; i < seen.size(); i++) {
        bool ok = seen[i] == e.after[i] || (e.either && seen[i] == e.before[i]);
        if (!ok) {
          if (reported++ < 5) {
            VDL_ERROR("side %d memory at %#llx: %02x, expected %02x", side, (unsigned long long)(e.phys + i),
                      seen[i], e.after[i]);
          }
        }
      }
    }
    if (reported > 5) VDL_ERROR("side %d: %d bytes of destination memory differ in all", side, reported);
  }
}

// Host writes

void Scoreboard::on_write(int side, uint64_t address, uint64_t length, uint64_t requested_at) {
  if (write_hook) write_hook(side, address, length);
  if (requested_write_hook) requested_write_hook(side, address, length, requested_at);
  for (auto& [low, high] : windows_[side]) {
    if (address >= low && address + length <= high) return;
  }
  VDL_ERROR("side %d wrote %llu bytes at %#llx outside every region and CQ ring", side,
            (unsigned long long)length, (unsigned long long)address);
}

}  // namespace tb
