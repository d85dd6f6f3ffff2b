// Host driver: registers, commands, regions, CQs, QP setup, rings and CQ polling
#pragma once

#include <cstdint>
#include <map>
#include <set>
#include <vector>

#include "tb_check.h"
#include "tb_world.h"
#include "vdl_model.h"

namespace tb {

struct HostConfig {
  uint64_t mac = 0;
  uint32_t ip = 0;
  uint16_t udp_port = 0x5644;
  uint32_t tick = 384;
  uint32_t rto_min = 50;
  uint32_t rto_max = 50000;
  uint32_t rto_init = 1000;
};

// A registered region and where its pages are
struct Buffer {
  uint32_t index = 0;
  uint32_t key = 0;
  uint32_t pd = 0;
  uint32_t rights = 0;
  uint64_t va = 0;
  uint64_t length = 0;
  bool page_2m = false;
  bool contiguous = false;
  uint64_t phys_base = 0;
  std::vector<uint64_t> pages;
  uint64_t page_size() const { return page_2m ? (2ull << 20) : 4096; }
  std::vector<vdl::Segment> translate(uint64_t address, uint64_t length) const;
  vdl::Bytes read(const vdl::Memory& memory, uint64_t address, uint64_t length) const;
};

struct SendWqe {
  uint8_t opcode = 1;
  uint32_t length = 0;
  uint64_t laddr = 0;
  uint32_t lkey = 0;
  uint32_t imm = 0;
  uint64_t raddr = 0;
  uint32_t rkey = 0;
};

struct RecvWqe {
  uint64_t addr = 0;
  uint32_t length = 0;
  uint32_t lkey = 0;
};

class Host {
 public:
  Host(Endpoint& endpoint, Scoreboard& board, vdl::Rng rng);

  bool init(const HostConfig& config);
  vdl::CommandResult command(uint32_t code, const std::map<int, uint32_t>& args);
  // The two halves of command, for a test that needs the command write at a chosen cycle
  void stage(const std::map<int, uint32_t>& args);
  vdl::CommandResult issue(uint32_t code);

  void create_cq(int cq, int log, uint32_t mod_count = 1, uint32_t mod_time = 0, bool irq_enable = false);
  Buffer create_region(uint64_t length, uint32_t pd, uint32_t rights, bool page_2m, uint64_t va_offset,
                       bool allow_writes);
  // Setup from RESET up to RTS, or up to RTR when last_state says so
  uint32_t setup_qp(vdl::QpConfig& config, uint32_t last_state = vdl::kRts);
  // Setup of many QPs, writing only the staging words whose value changes
  bool setup_qps(std::vector<vdl::QpConfig>& configs);
  uint32_t modify_state(uint32_t qpn, uint32_t state);
  // Both rings back to index 0, as after an accepted move to RESET
  void forget_rings(uint32_t qpn);
  vdl::CommandResult query(uint32_t qpn);
  // QUERY_QP result word 0 alone (state, cause, drained), for sweeps over many QPs
  uint32_t query_state(uint32_t qpn);

  uint16_t post_send(uint32_t qpn, const SendWqe& wqe);
  void ring_sq(uint32_t qpn);
  uint16_t post_recv(uint32_t qpn, const RecvWqe& wqe);
  void ring_rq(uint32_t qpn);
  uint32_t sq_space(uint32_t qpn) const;
  void poll();

  // Forget rings and CQs after a core reset of this endpoint
  void reset_software();

  Endpoint& endpoint;
  Scoreboard& board;
  int side;
  vdl::Rng rng;
  std::map<uint32_t, vdl::QpConfig> qps;
  std::set<int> unpolled;  // CQs that poll() leaves alone, so that a test can let them fill
  uint64_t cq_base(int cq) const { return cqs_.at(cq).base; }
  uint32_t cq_ci(int cq) const { return cqs_.at(cq).ci; }

 private:
  struct CqState {
    uint64_t base = 0;
    int log = 0;
    uint32_t ci = 0;
    uint32_t reported = 0;
  };
  struct Ring {
    uint16_t pi = 0;
    uint16_t completed = 0;
  };
  uint64_t alloc_meta(uint64_t bytes, uint64_t align);
  uint32_t staged_command(uint32_t code, const std::map<int, uint32_t>& args, uint32_t* res0);
  uint64_t alloc_page(bool page_2m);

  std::map<int, CqState> cqs_;
  std::map<uint32_t, Ring> sq_, rq_;
  uint64_t meta_next_ = 0x00100000;
  std::set<uint64_t> used_pages_;
  uint32_t next_region_ = 1;
  std::map<int, uint32_t> staged_;
};

}  // namespace tb
