// Invariant checkers and the completion and memory scoreboard
#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "tb_world.h"
#include "vdl_model.h"
#include "vdl_wire.h"

namespace tb {

struct Cqe {
  uint8_t opcode = 0;
  uint8_t status = 0;
  uint16_t wqe_index = 0;
  uint32_t qpn = 0;
  uint32_t byte_len = 0;
  uint32_t imm = 0;
};

struct ExpectedCqe {
  uint8_t opcode = 0;
  uint16_t wqe_index = 0;
  int cq = 0;
  bool check_length = false;
  uint32_t byte_len = 0;
  bool check_imm = false;
  uint32_t imm = 0;
};

class Scoreboard {
 public:
  // Window invariant: PSN of every request stays below the delivered cumulative ACK + 128
  void track_qp(int side, uint32_t qpn, uint32_t remote_qpn, uint32_t send_psn, uint32_t mtu);
  void on_tx(int side, const SentFrame& sent, uint64_t cycle);
  void on_rx(int side, const Frame& frame, uint64_t cycle);

  // Completions, exactly once and in post order per QP and queue
  void expect(int side, uint32_t qpn, bool receive, const ExpectedCqe& cqe);
  void allow_error(int side, uint32_t qpn) { errors_allowed_.insert(key(side, qpn)); }
  void allow_pending_receives(int side, uint32_t qpn) { pending_ok_.insert(key(side, qpn)); }
  // A QP taken back to RESET and set up again starts with clean queues
  void reopen(int side, uint32_t qpn) {
    errors_allowed_.erase(key(side, qpn));
    pending_ok_.erase(key(side, qpn));
    for (auto& queues : queues_) queues.erase(key(side, qpn));
  }
  void on_cqe(int side, int cq, const Cqe& cqe);
  size_t outstanding(int side, uint32_t qpn, bool receive) const;
  size_t outstanding_total() const;
  void forget(int side);

  // Destination memory
  void expect_bytes(int side, uint64_t phys, const vdl::Bytes& bytes);
  void expect_either(int side, uint64_t phys, const vdl::Bytes& before, const vdl::Bytes& after);
  void check_memory(vdl::Memory* memory[2]);

  // Host writes must land in a permitted window (a checked region or a CQ ring)
  void allow_writes(int side, uint64_t low, uint64_t high) { windows_[side].push_back({low, high}); }
  void add_cq_ring(int side, uint64_t low, uint64_t high) {
    windows_[side].push_back({low, high});
    cq_rings_[side].push_back({low, high});
  }
  bool in_cq_ring(int side, uint64_t address) const {
    for (auto& [low, high] : cq_rings_[side])
      if (address >= low && address < high) return true;
    return false;
  }
  void clear_windows(int side) {
    windows_[side].clear();
    cq_rings_[side].clear();
  }
  // requested_at is the cycle of the burst's AW handshake
  void on_write(int side, uint64_t address, uint64_t length, uint64_t requested_at = 0);
  // A window closes when its region is invalidated or rewritten
  void revoke_writes(int side, uint64_t low, uint64_t high) {
    auto& list = windows_[side];
    for (size_t i = 0; i < list.size();)
      if (list[i].first == low && list[i].second == high)
        list.erase(list.begin() + long(i));
      else
        i++;
  }

  // Destination pages of each receive WQE's message, for the CQE fence check
  void receive_ranges(int side, uint32_t qpn, uint16_t rq_index, const std::vector<vdl::Segment>& ranges) {
    receive_ranges_[key(side, qpn) << 16 | rq_index] = ranges;
  }
  const std::vector<vdl::Segment>* find_receive_ranges(int side, uint32_t qpn, uint16_t rq_index) const {
    auto it = receive_ranges_.find(key(side, qpn) << 16 | rq_index);
    return it == receive_ranges_.end() ? nullptr : &it->second;
  }

  // Goodput of data frames sent by one side
  struct Traffic {
    uint64_t payload = 0;
    uint64_t data_frames = 0;
    uint64_t retransmissions = 0;
    uint64_t first_beat = UINT64_MAX;
    uint64_t last_beat = 0;
    uint64_t acks = 0;
    uint64_t naks = 0;
  };
  Traffic traffic[2];
  // Test hooks: every parsed frame a side sends, and every good frame delivered to a side
  std::function<void(int, const vdl::Packet&, uint64_t)> tx_hook, rx_hook;
  uint64_t tx_first_beat = 0;  // cycle of the first beat of the frame tx_hook is given
  std::function<void(int, uint64_t, uint64_t)> write_hook;  // side, address, length of every host write
  // The same with the cycle its burst was requested on AW
  std::function<void(int, uint64_t, uint64_t, uint64_t)> requested_write_hook;
  // side, address, length of each write burst and the cycles of its AW handshake and its B response
  std::function<void(int, uint64_t, uint64_t, uint64_t, uint64_t)> write_response_hook;
  std::function<void(int, int, const Cqe&)> cqe_hook;       // side, CQ and each CQE as polled
  uint64_t cqes_seen = 0;
  uint64_t last_progress = 0;

 private:
  struct Requester {
    uint32_t qpn = 0;
    uint32_t mtu = 0;
    uint32_t cumulative = 0;
    uint32_t next = 0;
    std::set<uint32_t> awaited_read;
  };
  struct Queue {
    std::deque<ExpectedCqe> expected;
    bool errored = false;
  };
  struct Expected {
    uint64_t phys;
    vdl::Bytes after;
    vdl::Bytes before;
    bool either;
  };
  static uint64_t key(int side, uint32_t qpn) { return uint64_t(side) << 32 | qpn; }
  Requester* requester_for_remote(int side, uint32_t remote_qpn);

  std::map<uint64_t, Requester> requesters_;
  std::map<uint64_t, uint32_t> remote_to_local_;
  std::map<uint64_t, Queue> queues_[2];  // send and receive queues by side and QPN
  std::set<uint64_t> errors_allowed_, pending_ok_;
  std::vector<Expected> expected_memory_[2];
  std::vector<std::pair<uint64_t, uint64_t>> windows_[2];
  std::vector<std::pair<uint64_t, uint64_t>> cq_rings_[2];
  std::map<uint64_t, std::vector<vdl::Segment>> receive_ranges_;
};

}  // namespace tb
