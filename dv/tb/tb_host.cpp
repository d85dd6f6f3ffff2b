// Host driver
#include "tb_host.h"

#include "tb_cover.h"
#include "vdl_regs.h"

namespace tb {

std::vector<vdl::Segment> Buffer::translate(uint64_t address, uint64_t bytes) const {
  std::vector<vdl::Segment> out;
  if (contiguous) {
    if (bytes) out.push_back({phys_base + (address - va), bytes});
    return out;
  }
  uint64_t page = page_size();
  while (bytes) {
    uint64_t index = address / page - va / page;
    uint64_t within = address % page;
    uint64_t chunk = std::min(bytes, page - within);
    uint64_t phys = pages.at(index) + within;
    if (!out.empty() && out.back().phys + out.back().length == phys)
      out.back().length += chunk;
    else
      out.push_back({phys, chunk});
    address += chunk;
    bytes -= chunk;
  }
  return out;
}

vdl::Bytes Buffer::read(const vdl::Memory& memory, uint64_t address, uint64_t bytes) const {
  vdl::Bytes data(bytes);
  uint64_t at = 0;
  for (const vdl::Segment& s : translate(address, bytes)) {
    memory.read(s.phys, data.data() + at, s.length);
    at += s.length;
  }
  return data;
}

Host::Host(Endpoint& endpoint, Scoreboard& board, vdl::Rng rng)
    : endpoint(endpoint), board(board), side(endpoint.side), rng(rng) {}

// Setup

bool Host::init(const HostConfig& config) {
  World& world = endpoint.world;
  bool done = world.run_until([&] { return endpoint.reg_read(VDL_REG_STATUS) & VDL_STATUS_INIT_DONE; }, 20000,
                              "end of the init sweep");
  if (!done) return false;
  uint32_t id = endpoint.reg_read(VDL_REG_ID);
  if (id != VDL_ID_VALUE) VDL_ERROR("side %d ID register %08x, expected %08x", side, id, VDL_ID_VALUE);
  endpoint.reg_write(VDL_REG_MAC_LO, uint32_t(config.mac));
  endpoint.reg_write(VDL_REG_MAC_HI, uint32_t(config.mac >> 32));
  endpoint.reg_write(VDL_REG_IP_ADDR, config.ip);
  endpoint.reg_write(VDL_REG_UDP_PORT, config.udp_port);
  endpoint.reg_write(VDL_REG_TICK, config.tick);
  endpoint.reg_write(VDL_REG_RTO_MIN, config.rto_min);
  endpoint.reg_write(VDL_REG_RTO_MAX, config.rto_max);
  endpoint.reg_write(VDL_REG_RTO_INIT, config.rto_init);
  endpoint.reg_write(VDL_REG_CLASS_CFG(0), VDL_CLASS_CFG_WORD(VDL_CLASS_MINIMUM, 255));
  endpoint.reg_write(VDL_REG_CTRL, VDL_CTRL_TX_ENABLE | VDL_CTRL_RX_ENABLE);
  uint32_t readback = endpoint.reg_read(VDL_REG_MAC_LO);
  if (readback != uint32_t(config.mac)) VDL_ERROR("side %d MAC_LO reads %08x after a write", side, readback);
  return true;
}

vdl::CommandResult Host::command(uint32_t code, const std::map<int, uint32_t>& args) {
  stage(args);
  return issue(code);
}

void Host::stage(const std::map<int, uint32_t>& args) {
  for (auto& [index, value] : args) {
    endpoint.reg_write(VDL_REG_CMD_ARG(index), value);
    staged_[index] = value;
  }
}

vdl::CommandResult Host::issue(uint32_t code) {
  endpoint.reg_write(VDL_REG_CMD, code);
  vdl::CommandResult result;
  uint32_t status = 0;
  endpoint.world.run_until(
      [&] {
        status = endpoint.reg_read(VDL_REG_CMD_STATUS);
        return !(status & VDL_CMD_BUSY);
      },
      20000, "command completion");
  result.status = status & 15;
  for (int i = 0; i < 5; i++) result.results[i] = endpoint.reg_read(VDL_REG_CMD_RES(i));
  return result;
}

uint64_t Host::alloc_meta(uint64_t bytes, uint64_t align) {
  uint64_t base = (meta_next_ + align - 1) / align * align;
  meta_next_ = base + bytes;
  return base;
}

// Data pages are scattered so that a wrong translation shows in the data
uint64_t Host::alloc_page(bool page_2m) {
  while (true) {
    uint64_t page = page_2m ? 0x200000000ull + (rng.below(4096) << 21) : 0x100000000ull + (rng.below(1 << 20) << 12);
    uint64_t span = page_2m ? (2ull << 20) : 4096;
    bool clash = false;
    for (uint64_t p = page; p < page + span; p += 4096) clash |= used_pages_.count(p) > 0;
    if (clash) continue;
    for (uint64_t p = page; p < page + span; p += 4096) used_pages_.insert(p);
    return page;
  }
}

void Host::create_cq(int cq, int log, uint32_t mod_count, uint32_t mod_time, bool irq_enable) {
  CqState state;
  state.log = log;
  state.base = alloc_meta(32ull << log, 4096);
  // Stale phase bits would read as valid CQEs, so the ring starts zeroed
  endpoint.memory().write(state.base, vdl::Bytes(32ull << log, 0));
  vdl::CommandResult r = command(VDL_CMD_WRITE_CQ, {{VDL_WC_ARG_CQ, uint32_t(cq)},
                                                    {VDL_WC_ARG_BASE_LO, uint32_t(state.base)},
                                                    {VDL_WC_ARG_BASE_HI, uint32_t(state.base >> 32)},
                                                    {VDL_WC_ARG_LOG, uint32_t(log)},
                                                    {VDL_WC_ARG_MOD_COUNT, mod_count},
                                                    {VDL_WC_ARG_MOD_TIME, mod_time},
                                                    {VDL_WC_ARG_IRQ_ENABLE, irq_enable ? 1u : 0u}});
  if (r.status != VDL_CST_OK) VDL_ERROR("side %d WRITE_CQ %d returned status %u", side, cq, r.status);
  cqs_[cq] = state;
  board.add_cq_ring(side, state.base, state.base + (32ull << log));
}

Buffer Host::create_region(uint64_t length, uint32_t pd, uint32_t rights, bool page_2m, uint64_t va_offset,
                           bool allow_writes) {
  Buffer b;
  b.index = next_region_++;
  b.key = (uint32_t(rng.below(1u << 20)) << 12) | b.index;
  b.pd = pd;
  b.rights = rights;
  b.page_2m = page_2m;
  b.va = 0x700000000000ull + (uint64_t(b.index) << 32) + va_offset;
  b.length = length;
  uint64_t page = b.page_size();
  uint64_t first = b.va / page, last = (b.va + std::max<uint64_t>(length, 1) - 1) / page;
  for (uint64_t i = first; i <= last; i++) b.pages.push_back(alloc_page(page_2m));

  // Page list in host memory
  uint64_t list = alloc_meta(8 * b.pages.size(), 64);
  for (size_t i = 0; i < b.pages.size(); i++) endpoint.memory().write64(list + 8 * i, b.pages[i]);
  cover(page_2m ? "region_2m_pages" : "region_4k_pages");
  vdl::CommandResult r = command(VDL_CMD_WRITE_REGION,
                                 {{VDL_WR_ARG_INDEX, b.index},
                                  {VDL_WR_ARG_KEY, b.key},
                                  {VDL_WR_ARG_PD, pd},
                                  {VDL_WR_ARG_RIGHTS, rights},
                                  {VDL_WR_ARG_VA_LO, uint32_t(b.va)},
                                  {VDL_WR_ARG_VA_HI, uint32_t(b.va >> 32)},
                                  {VDL_WR_ARG_LEN_LO, uint32_t(length)},
                                  {VDL_WR_ARG_LEN_HI, uint32_t(length >> 32)},
                                  {VDL_WR_ARG_PHYS_LO, uint32_t(list)},
                                  {VDL_WR_ARG_PHYS_HI, uint32_t(list >> 32)},
                                  {VDL_WR_ARG_MODE, VDL_REGION_VALID | (page_2m ? VDL_REGION_PAGE_2M : 0)}});
  if (r.status != VDL_CST_OK) VDL_ERROR("side %d WRITE_REGION %u returned status %u", side, b.index, r.status);
  if (allow_writes) {
    for (const vdl::Segment& s : b.translate(b.va, length)) board.allow_writes(side, s.phys, s.phys + s.length);
  }
  return b;
}

uint32_t Host::setup_qp(vdl::QpConfig& c, uint32_t last_state) {
  if (!c.sq_base) c.sq_base = alloc_meta(64ull << c.sq_log, 4096);
  if (!c.rq_base) c.rq_base = alloc_meta(32ull << c.rq_log, 4096);
  std::map<int, uint32_t> args = {
      {VDL_MQ_ARG_QPN, c.qpn},
      {VDL_MQ_ARG_MASK, VDL_MQ_STATE | VDL_MQ_PATH | VDL_MQ_SQ | VDL_MQ_RQ | VDL_MQ_BASIC | VDL_MQ_LOSS |
                            VDL_MQ_ACK | VDL_MQ_PSN},
      {VDL_MQ_ARG_STATE, VDL_QPS_INIT},
      {VDL_MQ_ARG_DMAC_LO, uint32_t(c.dst_mac)},
      {VDL_MQ_ARG_DMAC_HI, uint32_t(c.dst_mac >> 32)},
      {VDL_MQ_ARG_DEST_IP, c.dst_ip},
      {VDL_MQ_ARG_SRC_PORT, c.src_port},
      {VDL_MQ_ARG_REMOTE_QPN, c.remote_qpn},
      {VDL_MQ_ARG_SQ_BASE_LO, uint32_t(c.sq_base)},
      {VDL_MQ_ARG_SQ_BASE_HI, uint32_t(c.sq_base >> 32)},
      {VDL_MQ_ARG_SQ_LOG, uint32_t(c.sq_log)},
      {VDL_MQ_ARG_RQ_BASE_LO, uint32_t(c.rq_base)},
      {VDL_MQ_ARG_RQ_BASE_HI, uint32_t(c.rq_base >> 32)},
      {VDL_MQ_ARG_RQ_LOG, uint32_t(c.rq_log)},
      {VDL_MQ_ARG_BASIC, VDL_MQ_BASIC_WORD(c.mtu_code, c.cls, c.send_cq, c.recv_cq, c.pool_cap)},
      {VDL_MQ_ARG_PD, c.pd},
      {VDL_MQ_ARG_LOSS,
       VDL_MQ_LOSS_WORD(c.loss_mode, c.dupack_threshold, c.retry_limit, c.rnr_limit, c.rnr_delay)},
      {VDL_MQ_ARG_ACK, VDL_MQ_ACK_WORD(c.ack_count, c.ack_time)},
      {VDL_MQ_ARG_SEND_PSN, c.send_psn},
      {VDL_MQ_ARG_RECV_PSN, c.recv_psn},
  };
  vdl::CommandResult r = command(VDL_CMD_MODIFY_QP, args);
  if (r.status != VDL_CST_OK) {
    VDL_ERROR("side %d MODIFY_QP %u RESET to INIT returned status %u", side, c.qpn, r.status);
    return r.status;
  }
  if ((r.results[0] & 7) != VDL_QPS_INIT) VDL_ERROR("side %d QP %u reads state %u after INIT", side, c.qpn, r.results[0] & 7);
  uint32_t status = modify_state(c.qpn, VDL_QPS_RTR);
  if (status == VDL_CST_OK && last_state == vdl::kRts) status = modify_state(c.qpn, VDL_QPS_RTS);
  qps[c.qpn] = c;
  sq_[c.qpn] = Ring();
  rq_[c.qpn] = Ring();
  board.track_qp(side, c.qpn, c.remote_qpn, c.send_psn, c.mtu());
  cover("mtu_" + std::to_string(c.mtu()));
  return status;
}

uint32_t Host::modify_state(uint32_t qpn, uint32_t state) {
  vdl::CommandResult r = command(VDL_CMD_MODIFY_QP, {{VDL_MQ_ARG_QPN, qpn}, {VDL_MQ_ARG_MASK, VDL_MQ_STATE},
                                                     {VDL_MQ_ARG_STATE, state}});
  if (r.status != VDL_CST_OK) {
    VDL_ERROR("side %d MODIFY_QP %u to state %u returned status %u", side, qpn, state, r.status);
  } else if ((r.results[0] & 7) != state) {
    VDL_ERROR("side %d QP %u reads state %u after a move to %u", side, qpn, r.results[0] & 7, state);
  }

  if (r.status == VDL_CST_OK && state == VDL_QPS_RESET) forget_rings(qpn);
  return r.status;
}

// RESET zeroes both rings' indices, as writing their groups does
void Host::forget_rings(uint32_t qpn) {
  sq_[qpn] = Ring();
  rq_[qpn] = Ring();
}

// The staging words keep their value between commands, so only changed words are written
uint32_t Host::staged_command(uint32_t code, const std::map<int, uint32_t>& args, uint32_t* res0) {
  for (auto& [index, value] : args) {
    auto it = staged_.find(index);
    if (it != staged_.end() && it->second == value) continue;
    endpoint.reg_write(VDL_REG_CMD_ARG(index), value);
    staged_[index] = value;
  }
  endpoint.reg_write(VDL_REG_CMD, code);
  uint32_t status = 0;
  endpoint.world.run_until(
      [&] {
        status = endpoint.reg_read(VDL_REG_CMD_STATUS);
        return !(status & VDL_CMD_BUSY);
      },
      20000, "command completion");
  *res0 = endpoint.reg_read(VDL_REG_CMD_RES(0));
  return status & 15;
}

bool Host::setup_qps(std::vector<vdl::QpConfig>& configs) {
  for (vdl::QpConfig& c : configs) {
    if (!c.sq_base) c.sq_base = alloc_meta(64ull << c.sq_log, 4096);
    if (!c.rq_base) c.rq_base = alloc_meta(32ull << c.rq_log, 4096);
    std::map<int, uint32_t> args = {
        {VDL_MQ_ARG_QPN, c.qpn},
        {VDL_MQ_ARG_MASK, VDL_MQ_STATE | VDL_MQ_PATH | VDL_MQ_SQ | VDL_MQ_RQ | VDL_MQ_BASIC | VDL_MQ_LOSS |
                              VDL_MQ_ACK | VDL_MQ_PSN},
        {VDL_MQ_ARG_STATE, VDL_QPS_INIT},
        {VDL_MQ_ARG_DMAC_LO, uint32_t(c.dst_mac)},
        {VDL_MQ_ARG_DMAC_HI, uint32_t(c.dst_mac >> 32)},
        {VDL_MQ_ARG_DEST_IP, c.dst_ip},
        {VDL_MQ_ARG_SRC_PORT, c.src_port},
        {VDL_MQ_ARG_REMOTE_QPN, c.remote_qpn},
        {VDL_MQ_ARG_SQ_BASE_LO, uint32_t(c.sq_base)},
        {VDL_MQ_ARG_SQ_BASE_HI, uint32_t(c.sq_base >> 32)},
        {VDL_MQ_ARG_SQ_LOG, uint32_t(c.sq_log)},
        {VDL_MQ_ARG_RQ_BASE_LO, uint32_t(c.rq_base)},
        {VDL_MQ_ARG_RQ_BASE_HI, uint32_t(c.rq_base >> 32)},
        {VDL_MQ_ARG_RQ_LOG, uint32_t(c.rq_log)},
        {VDL_MQ_ARG_BASIC, VDL_MQ_BASIC_WORD(c.mtu_code, c.cls, c.send_cq, c.recv_cq, c.pool_cap)},
        {VDL_MQ_ARG_PD, c.pd},
        {VDL_MQ_ARG_LOSS,
         VDL_MQ_LOSS_WORD(c.loss_mode, c.dupack_threshold, c.retry_limit, c.rnr_limit, c.rnr_delay)},
        {VDL_MQ_ARG_ACK, VDL_MQ_ACK_WORD(c.ack_count, c.ack_time)},
        {VDL_MQ_ARG_SEND_PSN, c.send_psn},
        {VDL_MQ_ARG_RECV_PSN, c.recv_psn},
    };
    uint32_t res0 = 0;
    uint32_t status = staged_command(VDL_CMD_MODIFY_QP, args, &res0);
    for (uint32_t state : {VDL_QPS_RTR, VDL_QPS_RTS}) {
      if (status != VDL_CST_OK) break;
      status = staged_command(VDL_CMD_MODIFY_QP, {{VDL_MQ_ARG_QPN, c.qpn}, {VDL_MQ_ARG_MASK, VDL_MQ_STATE},
                                                  {VDL_MQ_ARG_STATE, state}}, &res0);
    }
    if (status != VDL_CST_OK || (res0 & 7) != VDL_QPS_RTS) {
      VDL_ERROR("side %d QP %u setup ended with status %u in state %u", side, c.qpn, status, res0 & 7);
      return false;
    }
    qps[c.qpn] = c;
    sq_[c.qpn] = Ring();
    rq_[c.qpn] = Ring();
    board.track_qp(side, c.qpn, c.remote_qpn, c.send_psn, c.mtu());
    cover("mtu_" + std::to_string(c.mtu()));
  }
  return true;
}

vdl::CommandResult Host::query(uint32_t qpn) { return command(VDL_CMD_QUERY_QP, {{0, qpn}}); }

uint32_t Host::query_state(uint32_t qpn) {
  uint32_t res0 = 0;
  uint32_t status = staged_command(VDL_CMD_QUERY_QP, {{0, qpn}}, &res0);
  if (status != VDL_CST_OK) VDL_ERROR("side %d QUERY_QP %u returned status %u", side, qpn, status);
  return res0;
}

// Rings

uint16_t Host::post_send(uint32_t qpn, const SendWqe& w) {
  const vdl::QpConfig& c = qps.at(qpn);
  Ring& ring = sq_[qpn];
  uint16_t index = uint16_t(ring.pi & ((1u << c.sq_log) - 1));
  uint8_t bytes[64] = {};
  bytes[0] = w.opcode;
  vdl::put_le(bytes + 4, 4, w.length);
  vdl::put_le(bytes + 8, 8, w.laddr);
  vdl::put_le(bytes + 16, 4, w.lkey);
  vdl::put_le(bytes + 20, 4, w.imm);
  vdl::put_le(bytes + 24, 8, w.raddr);
  vdl::put_le(bytes + 32, 4, w.rkey);
  for (int i = 36; i < 64; i++) bytes[i] = uint8_t(rng.next());
  endpoint.memory().write(c.sq_base + 64ull * index, bytes, 64);
  ring.pi++;
  return index;
}

void Host::ring_sq(uint32_t qpn) { endpoint.reg_write(VDL_REG_SQ_DOORBELL, VDL_DOORBELL(qpn, sq_[qpn].pi)); }

uint16_t Host::post_recv(uint32_t qpn, const RecvWqe& w) {
  const vdl::QpConfig& c = qps.at(qpn);
  Ring& ring = rq_[qpn];
  uint16_t index = uint16_t(ring.pi & ((1u << c.rq_log) - 1));
  uint8_t bytes[32] = {};
  vdl::put_le(bytes + 0, 8, w.addr);
  vdl::put_le(bytes + 8, 4, w.length);
  vdl::put_le(bytes + 12, 4, w.lkey);
  for (int i = 16; i < 32; i++) bytes[i] = uint8_t(rng.next());
  endpoint.memory().write(c.rq_base + 32ull * index, bytes, 32);
  ring.pi++;
  return index;
}

void Host::ring_rq(uint32_t qpn) { endpoint.reg_write(VDL_REG_RQ_DOORBELL, VDL_DOORBELL(qpn, rq_[qpn].pi)); }

uint32_t Host::sq_space(uint32_t qpn) const {
  const Ring& ring = sq_.at(qpn);
  return (1u << qps.at(qpn).sq_log) - uint16_t(ring.pi - ring.completed);
}

// Completions: a CQE is new when its phase bit matches the pass through the ring
void Host::poll() {
  for (auto& [cq, state] : cqs_) {
    if (unpolled.count(cq)) continue;
    uint32_t size = 1u << state.log;
    while (true) {
      uint64_t address = state.base + 32ull * (state.ci & (size - 1));
      uint8_t e[32];
      endpoint.memory().read(address, e, 32);
      uint8_t phase = ((state.ci >> state.log) & 1) ? 0 : 1;
      if ((e[31] & 1) != phase) break;
      Cqe cqe;
      cqe.opcode = e[0];
      cqe.status = e[1];
      cqe.wqe_index = uint16_t(vdl::get_le(e + 2, 2));
      cqe.qpn = uint32_t(vdl::get_le(e + 4, 4));
      cqe.byte_len = uint32_t(vdl::get_le(e + 8, 4));
      cqe.imm = uint32_t(vdl::get_le(e + 12, 4));
      for (int i = 16; i < 31; i++) {
        if (e[i]) {
          VDL_ERROR("side %d CQ %d CQE %u: reserved byte %d is %02x", side, cq, state.ci, i, e[i]);
          break;
        }
      }
      if (e[31] & 0xFE) VDL_ERROR("side %d CQ %d CQE %u: byte 31 is %02x", side, cq, state.ci, e[31]);
      board.on_cqe(side, cq, cqe);
      board.last_progress = endpoint.world.cycle;
      if (cqe.opcode < 4 && sq_.count(cqe.qpn)) sq_[cqe.qpn].completed++;
      state.ci = (state.ci + 1) & 0xFFFF;
      if ((state.ci & (size - 1)) == 0) cover("cq_wrap");
    }
    if (uint16_t(state.ci - state.reported) >= size / 4 + 1) {
      state.reported = state.ci;
      endpoint.reg_write(VDL_REG_CQ_CI(cq), state.ci);
    }
  }
}

void Host::reset_software() {
  cqs_.clear();
  sq_.clear();
  rq_.clear();
  qps.clear();
  staged_.clear();
  board.clear_windows(side);
}

}  // namespace tb
