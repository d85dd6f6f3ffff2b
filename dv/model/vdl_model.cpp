// Reference model of one endpoint, written from the interface specification
#include "vdl_model.h"

#include <algorithm>
#include <cmath>

#include "../../sw/include/vdl_regs.h"

namespace vdl {

// Regions

bool RegionTable::check(uint32_t key, uint32_t pd, uint32_t right, uint64_t va, uint64_t length) const {
  const Region& r = entries[key & 0xFFF];
  if (!r.valid() || r.key != key || r.pd != pd || !(r.rights & right)) return false;
  if (va < r.va || va + length > r.va + r.length || va + length < va) return false;
  return true;
}

std::vector<Segment> RegionTable::translate(uint32_t key, uint64_t va, uint64_t length,
                                            const Memory& memory) const {
  const Region& r = entries[key & 0xFFF];
  std::vector<Segment> out;
  if (r.mode & VDL_REGION_CONTIGUOUS) {
    if (length) out.push_back({r.phys + (va - r.va), length});
    return out;
  }
  uint64_t page = (r.mode & VDL_REGION_PAGE_2M) ? (2ull << 20) : 4096;
  uint64_t first_page = r.va / page;
  while (length) {
    uint64_t index = va / page - first_page;
    uint64_t within = va % page;
    uint64_t chunk = std::min(length, page - within);
    uint64_t phys = memory.read64(r.phys + 8 * index) + within;
    if (!out.empty() && out.back().phys + out.back().length == phys)
      out.back().length += chunk;
    else
      out.push_back({phys, chunk});
    va += chunk;
    length -= chunk;
  }
  return out;
}

// Construction and registers

Model::Model(Memory& memory, uint64_t seed) : memory_(memory), rng_(seed), qps_(kNumQp) {
  for (uint32_t i = 0; i < kNumQp; i++) qps_[i].config.qpn = i;
  for (uint32_t i = 0; i < 64; i++) counter_select_[i] = i;
}

void Model::reg_write(uint32_t address, uint32_t value) {
  if (address >= VDL_REG_CMD_ARG(0) && address < VDL_REG_CMD_ARG(32)) {
    cmd_args_[(address - VDL_REG_CMD_ARG(0)) / 4] = value;
    return;
  }
  if (address >= VDL_REG_CQ_CI(0) && address < VDL_REG_CQ_CI(64)) {
    if ((address - VDL_REG_CQ_CI(0)) % 8 == 0) cqs_[(address - VDL_REG_CQ_CI(0)) / 8].ci = value & 0xFFFF;
    return;
  }
  if (address >= VDL_REG_CNT_QP_SEL(0) && address < VDL_REG_CNT_QP_SEL(64)) {
    counter_select_[(address - VDL_REG_CNT_QP_SEL(0)) / 4] = value & 0x3FF;
    return;
  }
  switch (address) {
    case VDL_REG_CNT_INDEX: counter_index_ = value & 0xFFFF; break;
    case VDL_REG_CTRL: ctrl_ = value & 3; break;
    case VDL_REG_MAC_LO: mac_ = (mac_ & ~0xFFFFFFFFull) | value; break;
    case VDL_REG_MAC_HI: mac_ = (mac_ & 0xFFFFFFFFull) | (uint64_t(value & 0xFFFF) << 32); break;
    case VDL_REG_IP_ADDR: ip_ = value; break;
    case VDL_REG_UDP_PORT: udp_port_ = uint16_t(value); break;
    case VDL_REG_TICK: tick_ = value ? value : 1; break;
    case VDL_REG_RTO_MIN: rto_min_ = value; break;
    case VDL_REG_RTO_MAX: rto_max_ = value; break;
    case VDL_REG_RTO_INIT: rto_init_ = value; break;
    case VDL_REG_IRQ_STATUS: irq_status_ &= ~value; break;
    case VDL_REG_CMD: command(value & 15); break;
    case VDL_REG_SQ_DOORBELL: {
      Qp& qp = qps_[value & 0x3FF];
      qp.sq_pi = uint16_t(value >> 16);
      fetch_wqes(qp);
      break;
    }
    case VDL_REG_RQ_DOORBELL: qps_[value & 0x3FF].rq_pi = uint16_t(value >> 16); break;
    default: break;
  }
}

uint32_t Model::reg_read(uint32_t address) {
  if (address >= VDL_REG_CMD_ARG(0) && address < VDL_REG_CMD_ARG(32)) return cmd_args_[(address - VDL_REG_CMD_ARG(0)) / 4];
  if (address >= VDL_REG_CMD_RES(0) && address < VDL_REG_CMD_RES(16)) return cmd_results_[(address - VDL_REG_CMD_RES(0)) / 4];
  if (address >= VDL_REG_CQ_CI(0) && address < VDL_REG_CQ_CI(64)) {
    const Cq& cq = cqs_[(address - VDL_REG_CQ_CI(0)) / 8];
    if ((address - VDL_REG_CQ_CI(0)) % 8 == 0) return cq.ci;
    return (cq.pi & 0xFFFF) | (cq.overflowed ? VDL_CQ_OVERFLOW : 0);
  }
  if (address >= VDL_REG_CNT_QP_SEL(0) && address < VDL_REG_CNT_QP_SEL(64))
    return counter_select_[(address - VDL_REG_CNT_QP_SEL(0)) / 4];
  switch (address) {
    case VDL_REG_CNT_INDEX: return counter_index_;
    case VDL_REG_CNT_LO: {
      // Per-QP counters only; the per-class ones are not modelled
      uint64_t value = 0;
      if (((counter_index_ >> 14) & 3) == 1) {
        auto it = qp_counters_.find(counter_select_[(counter_index_ >> 8) & 63]);
        if (it != qp_counters_.end()) value = it->second[counter_index_ & 63];
      }
      counter_high_ = uint32_t(value >> 32) & 0xFFFF;
      return uint32_t(value);
    }
    case VDL_REG_CNT_HI: return counter_high_;
    case VDL_REG_ID: return VDL_ID_VALUE;
    case VDL_REG_CTRL: return ctrl_;
    case VDL_REG_STATUS: return VDL_STATUS_INIT_DONE;
    case VDL_REG_MAC_LO: return uint32_t(mac_);
    case VDL_REG_MAC_HI: return uint32_t(mac_ >> 32);
    case VDL_REG_IP_ADDR: return ip_;
    case VDL_REG_UDP_PORT: return udp_port_;
    case VDL_REG_TICK: return tick_;
    case VDL_REG_IRQ_STATUS: return irq_status_;
    case VDL_REG_ERR_QP: return err_qp_;
    case VDL_REG_CMD_STATUS: return cmd_status_;
    default: return 0;
  }
}

// Commands

void Model::command(uint32_t code) {
  const auto& a = cmd_args_;
  cmd_results_.fill(0);
  switch (code) {
    case VDL_CMD_MODIFY_QP: {
      Qp& qp = qps_[a[0] & 0x3FF];
      cmd_status_ = modify_qp(qp, a);
      fill_query(qp);
      break;
    }
    case VDL_CMD_QUERY_QP:
      fill_query(qps_[a[0] & 0x3FF]);
      cmd_status_ = VDL_CST_OK;
      break;
    case VDL_CMD_WRITE_REGION: {
      Region& r = regions_.entries[a[VDL_WR_ARG_INDEX] & 0xFFF];
      r.key = a[VDL_WR_ARG_KEY];
      r.pd = a[VDL_WR_ARG_PD] & 0xFFFF;
      r.rights = a[VDL_WR_ARG_RIGHTS] & 15;
      r.va = uint64_t(a[VDL_WR_ARG_VA_HI]) << 32 | a[VDL_WR_ARG_VA_LO];
      r.length = uint64_t(a[VDL_WR_ARG_LEN_HI]) << 32 | a[VDL_WR_ARG_LEN_LO];
      r.phys = uint64_t(a[VDL_WR_ARG_PHYS_HI]) << 32 | a[VDL_WR_ARG_PHYS_LO];
      r.mode = a[VDL_WR_ARG_MODE] & 7;
      cmd_status_ = VDL_CST_OK;

      // A response held for a QP in RTR is prepared again through the new entry
      for (Qp& qp : qps_)
        if (qp.state == kRtr && !qp.read_jobs.empty()) read_source_failed(qp);
      break;
    }
    case VDL_CMD_WRITE_CQ: {
      if (a[VDL_WC_ARG_LOG] > 15) {
        cmd_status_ = VDL_CST_BAD_ARG;
        break;
      }
      Cq& cq = cqs_[a[VDL_WC_ARG_CQ] & 63];
      cq.base = uint64_t(a[VDL_WC_ARG_BASE_HI]) << 32 | a[VDL_WC_ARG_BASE_LO];
      cq.log = int(a[VDL_WC_ARG_LOG]);
      cq.pi = cq.ci = 0;
      cq.overflowed = false;
      cmd_status_ = VDL_CST_OK;
      break;
    }
    case VDL_CMD_SET_PACER: cmd_status_ = VDL_CST_OK; break;
    default: cmd_status_ = VDL_CST_BAD_COMMAND; break;
  }
}

void Model::fill_query(const Qp& qp) {
  cmd_results_[0] = uint32_t(qp.state) | uint32_t(qp.cause) << 4 | (qp.drained ? 1u << 8 : 0);
  cmd_results_[1] = qp.next_psn;
  cmd_results_[2] = qp.una;
  cmd_results_[3] = qp.epsn;
  cmd_results_[4] = uint32_t(qp.retry_count) | uint32_t(qp.config.cls) << 4;
}

uint32_t Model::modify_qp(Qp& qp, const std::array<uint32_t, 32>& a) {
  uint32_t mask = a[VDL_MQ_ARG_MASK];
  int from = qp.state;
  int to = from;
  bool early = from == kReset || from == kInit;

  // Transition and field rules, checked before anything changes
  if (mask & VDL_MQ_STATE) {
    to = int(a[VDL_MQ_ARG_STATE] & 7);
    if (to > kError) return VDL_CST_BAD_STATE;
    bool allowed = to == kError || (from == kReset && (to == kInit || to == kReset)) ||
                   (from == kInit && (to == kRtr || to == kReset)) || (from == kRtr && (to == kRts || to == kReset)) ||
                   (from == kError && to == kReset);
    if (!allowed) return VDL_CST_BAD_STATE;
    if (from == kError && to == kReset && !qp.drained) return VDL_CST_NOT_DRAINED;
  }
  if ((mask & VDL_MQ_PATH) && !(early || from == kRtr)) return VDL_CST_BAD_FIELD;
  if ((mask & (VDL_MQ_SQ | VDL_MQ_RQ | VDL_MQ_BASIC | VDL_MQ_PSN)) && !early) return VDL_CST_BAD_FIELD;
  if ((mask & (VDL_MQ_LOSS | VDL_MQ_ACK)) && from == kError) return VDL_CST_BAD_FIELD;
  uint32_t basic = a[VDL_MQ_ARG_BASIC];
  uint32_t loss = a[VDL_MQ_ARG_LOSS];
  uint32_t ack = a[VDL_MQ_ARG_ACK];
  if ((mask & VDL_MQ_SQ) && (a[VDL_MQ_ARG_SQ_LOG] < 1 || a[VDL_MQ_ARG_SQ_LOG] > 12)) return VDL_CST_BAD_ARG;
  if ((mask & VDL_MQ_RQ) && (a[VDL_MQ_ARG_RQ_LOG] < 1 || a[VDL_MQ_ARG_RQ_LOG] > 12)) return VDL_CST_BAD_ARG;
  if ((mask & VDL_MQ_BASIC) && ((basic & 7) > 4 || ((basic >> 24) & 3) > 2)) return VDL_CST_BAD_ARG;
  if ((mask & VDL_MQ_LOSS) && ((loss & 3) > 2 || ((loss >> 4) & 15) == 0)) return VDL_CST_BAD_ARG;
  if ((mask & VDL_MQ_ACK) && ((ack & 31) < 1 || (ack & 31) > 16)) return VDL_CST_BAD_ARG;

  // Apply
  QpConfig& c = qp.config;
  if (mask & VDL_MQ_PATH) {
    c.dst_mac = uint64_t(a[VDL_MQ_ARG_DMAC_HI] & 0xFFFF) << 32 | a[VDL_MQ_ARG_DMAC_LO];
    c.dst_ip = a[VDL_MQ_ARG_DEST_IP];
    c.src_port = uint16_t(a[VDL_MQ_ARG_SRC_PORT]);
    c.remote_qpn = a[VDL_MQ_ARG_REMOTE_QPN] & 0xFFFFFF;
  }
  if (mask & VDL_MQ_SQ) {
    c.sq_base = uint64_t(a[VDL_MQ_ARG_SQ_BASE_HI]) << 32 | a[VDL_MQ_ARG_SQ_BASE_LO];
    c.sq_log = int(a[VDL_MQ_ARG_SQ_LOG]);
    qp.sq_pi = qp.sq_fetched = 0;
  }
  if (mask & VDL_MQ_RQ) {
    c.rq_base = uint64_t(a[VDL_MQ_ARG_RQ_BASE_HI]) << 32 | a[VDL_MQ_ARG_RQ_BASE_LO];
    c.rq_log = int(a[VDL_MQ_ARG_RQ_LOG]);
    qp.rq_pi = 0;
  }
  if (mask & VDL_MQ_BASIC) {
    c.mtu_code = int(basic & 7);
    c.cls = int((basic >> 4) & 7);
    c.send_cq = int((basic >> 8) & 63);
    c.recv_cq = int((basic >> 16) & 63);
    c.pool_cap = int((basic >> 24) & 3);
    c.pd = a[VDL_MQ_ARG_PD] & 0xFFFF;
  }
  if (mask & VDL_MQ_LOSS) {
    c.loss_mode = int(loss & 3);
    c.dupack_threshold = int((loss >> 4) & 15);
    c.retry_limit = int((loss >> 8) & 7);
    c.rnr_limit = int((loss >> 12) & 7);
    c.rnr_delay = int(loss >> 16);
    qp.dupack_count = 0;
    qp.recovering = false;
    qp.round_open = false;
  }
  if (mask & VDL_MQ_ACK) {
    c.ack_count = int(ack & 31);
    c.ack_time = int((ack >> 8) & 0xFFFF);
  }
  if (mask & VDL_MQ_PSN) {
    c.send_psn = a[VDL_MQ_ARG_SEND_PSN] & kPsnMask;
    c.recv_psn = a[VDL_MQ_ARG_RECV_PSN] & kPsnMask;
    qp.next_psn = qp.una = qp.cumulative = c.send_psn;
    qp.epsn = c.recv_psn;
  }

  if (to != from || (mask & VDL_MQ_STATE)) {
    if (to == kReset) {
      // Protocol state is cleared, PSNs and both rings' indices included, and the old WQEs are forgotten.
      // The PSN group sets the PSNs again on the way up, and the rings start again at index 0.
      QpConfig keep = qp.config;
      keep.send_psn = keep.recv_psn = 0;
      size_t held = qp.read_jobs.size();
      job_nak_queue_.erase(std::remove(job_nak_queue_.begin(), job_nak_queue_.end(), c.qpn), job_nak_queue_.end());
      qp = Qp();
      qp.config = keep;
      read_jobs_released(held);
    }
    if (to == kError && from != kError) {
      qp.state = kError;
      to_error(qp, kStHostRequest);
      return VDL_CST_OK;
    }
    qp.state = to;
    if (to == kRts) {
      active_.insert(c.qpn);
      fetch_wqes(qp);
    }
  }
  return VDL_CST_OK;
}

// Work requests and completions

void Model::fetch_wqes(Qp& qp) {
  if (qp.state == kReset) return;
  uint32_t mask = (1u << qp.config.sq_log) - 1;
  while (qp.sq_fetched != qp.sq_pi) {
    uint8_t w[64];
    memory_.read(qp.config.sq_base + 64ull * (qp.sq_fetched & mask), w, 64);
    SendMessage m;
    m.wqe_index = qp.sq_fetched & mask;
    m.wop = w[0] & 3;
    m.length = uint32_t(get_le(w + 4, 4));
    m.laddr = get_le(w + 8, 8);
    m.lkey = uint32_t(get_le(w + 16, 4));
    m.imm = uint32_t(get_le(w + 20, 4));
    m.raddr = get_le(w + 24, 8);
    m.rkey = uint32_t(get_le(w + 32, 4));
    uint32_t mtu = qp.config.mtu();
    m.packets = std::max<uint32_t>(1, uint32_t((uint64_t(m.length) + mtu - 1) / mtu));
    m.msn = qp.send_msn++ & 0xFFFFFF;
    if (m.wop == VDL_WOP_SEND || m.wop == VDL_WOP_WRITE_IMM) m.sr_msn = qp.sr_msn++ & 0xFFFFFF;
    qp.sq_fetched++;
    if (qp.state == kError) {
      write_cqe(qp.config.send_cq, m.wop, kStFlush, uint16_t(m.wqe_index), qp.config.qpn, m.length, 0, &qp);
      continue;
    }
    qp.messages.push_back(m);
  }
  active_.insert(qp.config.qpn);
}

void Model::write_cqe(int cq_index, uint8_t opcode, uint8_t status, uint16_t index, uint32_t qpn, uint32_t length,
                      uint32_t imm, Qp* owner) {
  Cq& cq = cqs_[cq_index];
  if (cq.log == 0) return;
  uint32_t size = 1u << cq.log;
  if (((cq.pi - cq.ci) & 0xFFFF) >= size) {
    cq.overflowed = true;
    irq_status_ |= VDL_IRQ_CQ_OVERFLOW;
    if (owner && owner->state != kError) to_error(*owner, kStCqOverflow);
    return;
  }
  uint8_t e[32] = {};
  e[0] = opcode;
  e[1] = status;
  put_le(e + 2, 2, index);
  put_le(e + 4, 4, qpn);
  put_le(e + 8, 4, length);
  put_le(e + 12, 4, imm);
  e[31] = ((cq.pi >> cq.log) & 1) ? 0 : 1;
  memory_.write(cq.base + 32ull * (cq.pi & (size - 1)), e, 32);
  cq.pi = (cq.pi + 1) & 0xFFFF;
}

void Model::to_error(Qp& qp, int cause) {
  if (qp.cause == 0 || qp.state != kError) qp.cause = cause;
  qp.state = kError;
  irq_status_ |= VDL_IRQ_QP_ERROR;
  err_qp_ = qp.config.qpn | uint32_t(cause) << 16;
  flush(qp);
}

void Model::flush(Qp& qp) {
  const QpConfig& c = qp.config;
  while (!qp.messages.empty()) {
    SendMessage m = qp.messages.front();
    qp.messages.pop_front();
    write_cqe(c.send_cq, m.wop, kStFlush, uint16_t(m.wqe_index), c.qpn, m.length, 0, nullptr);
  }
  uint32_t rq_mask = (1u << c.rq_log) - 1;
  if (c.rq_log) {
    for (uint32_t msn = qp.rx_msn; (msn & 0xFFFF) != qp.rq_pi; msn++) {
      auto it = qp.receives.find(msn & 0xFFFFFF);
      uint8_t opcode = (it != qp.receives.end() && !it->second.is_send) ? VDL_COP_RECV_IMM : VDL_COP_RECV;
      uint8_t status = kStFlush;
      if (it != qp.receives.end() && it->second.status != kStOk) status = uint8_t(it->second.status);
      write_cqe(c.recv_cq, opcode, status, uint16_t(msn & rq_mask), c.qpn, 0, 0, nullptr);
      qp.rx_msn = msn + 1;
    }
  }
  qp.receives.clear();
  size_t held = qp.read_jobs.size();
  qp.read_jobs.clear();
  qp.read_nak_run = false;

  // A waiting job-full NAK is dropped; a protection NAK still leaves
  if (qp.job_nak_waiting) {
    qp.job_nak_waiting = false;
    job_nak_queue_.erase(std::remove(job_nak_queue_.begin(), job_nak_queue_.end(), c.qpn), job_nak_queue_.end());
    bool protection = qp.nak_pending && (qp.nak_syndrome == kSynRemoteAccess || qp.nak_syndrome == kSynInvalidRequest);
    if (protection) {
      ack_queue_.push_back(c.qpn);
      qp.ack_pending = true;
    } else {
      qp.ack_pending = qp.nak_pending = false;
    }
  }
  read_jobs_released(held);
  qp.retransmit.clear();
  qp.received.clear();
  qp.drained = true;
}

void Model::complete_sends(Qp& qp) {
  while (!qp.messages.empty()) {
    SendMessage& m = qp.messages.front();
    if (m.sent < m.packets) break;
    uint32_t last = psn_add(m.first_psn, m.packets - 1);
    if (!psn_before(last, qp.una)) break;
    write_cqe(qp.config.send_cq, m.wop, kStOk, uint16_t(m.wqe_index), qp.config.qpn, m.length, 0, &qp);
    if (qp.state == kError) return;
    qp.messages.pop_front();
  }
}

void Model::complete_receives(Qp& qp) {
  uint32_t rq_mask = (1u << qp.config.rq_log) - 1;
  while (true) {
    auto it = qp.receives.find(qp.rx_msn & 0xFFFFFF);
    if (it == qp.receives.end() || !it->second.last_seen || !psn_before(it->second.last_psn, qp.epsn)) return;
    PendingReceive r = it->second;
    qp.receives.erase(it);
    uint8_t opcode = r.is_send ? VDL_COP_RECV : VDL_COP_RECV_IMM;
    write_cqe(qp.config.recv_cq, opcode, uint8_t(r.status), uint16_t(qp.rx_msn & rq_mask), qp.config.qpn, r.length,
              r.imm, &qp);
    qp.rx_msn++;
    if (r.status != kStOk && qp.state != kError) to_error(qp, int(r.status));
    if (qp.state == kError) return;
  }
}

// Transmit

Packet Model::base_packet(const Qp& qp) const {
  Packet p;
  p.dst_mac = qp.config.dst_mac;
  p.src_mac = mac_;
  p.tos = uint8_t(qp.config.cls * 32 + 2);
  p.src_ip = ip_;
  p.dst_ip = qp.config.dst_ip;
  p.src_port = qp.config.src_port;
  p.dst_port = udp_port_;
  p.qpn = qp.config.remote_qpn;
  return p;
}

Model::SendMessage* Model::message_of(Qp& qp, uint32_t psn) {
  for (auto& m : qp.messages) {
    if (!m.started) break;
    if (psn_diff(psn, m.first_psn) < m.packets) return &m;
  }
  return nullptr;
}

bool Model::build_request(Qp& qp, uint32_t psn, bool retransmission, uint64_t cycle, Packet* p) {
  SendMessage* m = message_of(qp, psn);
  if (!m) return false;
  uint32_t mtu = qp.config.mtu();
  uint32_t k = psn_diff(psn, m->first_psn);
  *p = base_packet(qp);
  p->psn = psn;
  p->ts = uint32_t(cycle) ? uint32_t(cycle) : 1;
  p->flags = retransmission ? kFlagRetx : 0;
  p->raddr = m->raddr;
  p->rkey = m->rkey;
  p->offset = k * mtu;

  if (m->wop == VDL_WOP_READ) {
    // A new request covers up to 16 PSNs inside the window; a retransmission asks for one response
    uint32_t count = 1;
    while (!retransmission && count < kReadResponsesPerRequest && k + count < m->packets &&
           psn_diff(psn_add(psn, count), qp.una) < kWindow)
      count++;
    p->opcode = kReadRequest;
    p->msn = m->msn;
    p->raddr = m->raddr + p->offset;
    p->msg_len = std::min<uint64_t>(uint64_t(count) * mtu, m->length - std::min<uint64_t>(m->length, p->offset));
    p->sink_addr = m->laddr;
    p->sink_key = m->lkey;
    if (!retransmission) {
      for (uint32_t i = 0; i < count; i++) qp.awaited_read.insert(psn_add(psn, i));
      m->sent += count;
      qp.next_psn = psn_add(psn, count);
    }
    return true;
  }

  bool first = k == 0, last = k + 1 == m->packets;
  uint32_t bytes = std::min<uint64_t>(mtu, m->length - std::min<uint64_t>(m->length, p->offset));
  p->msg_len = m->length;
  if (m->wop == VDL_WOP_SEND) {
    p->opcode = first && last ? kSendOnly : first ? kSendFirst : last ? kSendLast : kSendMiddle;
    p->msn = m->sr_msn;
  } else {
    bool imm = m->wop == VDL_WOP_WRITE_IMM;
    p->opcode = first && last ? (imm ? kWriteOnlyImm : kWriteOnly)
                : first       ? kWriteFirst
                : last        ? (imm ? kWriteLastImm : kWriteLast)
                              : kWriteMiddle;
    p->msn = imm ? m->sr_msn : m->msn;
    if (imm && last) p->imm = m->imm;
  }
  if (last) p->flags |= kFlagAckReq;

  // Payload from the local buffer, checked like any local access
  if (bytes) {
    if (!regions_.check(m->lkey, qp.config.pd, RegionTable::kLocalRead, m->laddr + p->offset, bytes)) {
      to_error(qp, kStLocalProtection);
      return false;
    }
    p->payload.resize(bytes);
    uint64_t at = 0;
    for (const Segment& s : regions_.translate(m->lkey, m->laddr + p->offset, bytes, memory_)) {
      memory_.read(s.phys, p->payload.data() + at, s.length);
      at += s.length;
    }
  }
  if (!retransmission) {
    m->sent++;
    qp.next_psn = psn_add(psn, 1);
  }
  return true;
}

uint64_t Model::rto_cycles(const Qp& qp) const {
  uint64_t ticks = rto_init_;
  if (qp.have_rtt) {
    double rto = qp.srtt + 4 * qp.rttvar;
    ticks = uint64_t(std::ceil(rto / tick_));
    ticks = std::max<uint64_t>(rto_min_, std::min<uint64_t>(rto_max_, ticks));
  }
  ticks = std::min<uint64_t>(rto_max_, ticks << qp.backoff);
  return ticks * tick_;
}

void Model::arm_rto(Qp& qp, uint64_t cycle) { qp.rto_deadline = cycle + rto_cycles(qp); }

// The source may have changed since the request was checked: NAK as for a failed request
bool Model::read_source_failed(Qp& qp) {
  ReadJob& job = qp.read_jobs.front();
  uint32_t mtu = qp.config.mtu();
  uint32_t bytes = std::min<uint32_t>(mtu, job.msg_len - std::min(job.msg_len, job.offset - job.first_offset));
  uint64_t source = job.raddr + (job.offset - job.first_offset);
  if (regions_.check(job.rkey, qp.config.pd, RegionTable::kRemoteRead, source, bytes)) return false;
  bool protection_recorded =
      qp.nak_pending && (qp.nak_syndrome == kSynRemoteAccess || qp.nak_syndrome == kSynInvalidRequest);
  if (!protection_recorded) {
    qp.nak_pending = true;
    qp.nak_syndrome = kSynRemoteAccess;
    qp.nak_psn = job.psn;
    qp.nak_at_epsn = false;
  }
  to_error(qp, kStRemoteAccess);
  queue_ack(qp);
  return true;
}

bool Model::next_frame(uint64_t cycle, Bytes* frame) {
  now_ = cycle;

  // ACK and NAK work first
  while (!ack_queue_.empty()) {
    Qp& qp = qps_[ack_queue_.front()];
    ack_queue_.pop_front();
    if (!qp.ack_pending && !qp.nak_pending) continue;
    if (qp.job_nak_waiting) continue;
    if (qp.job_nak_queued && qp.nak_pending) job_full_naks++;
    qp.job_nak_queued = false;
    Packet p = ack_packet(qp, cycle);
    *frame = build_frame(p);
    acks_sent++;
    frames_sent++;
    return true;
  }

  // READ responses, QPs in turn from the one after the last served, then data
  for (int pass = 0; pass < 3; pass++) {
    for (auto it = active_.begin(); it != active_.end();) {
      Qp& qp = qps_[*it];
      if (pass < 2) {
        if (qp.read_jobs.empty() || qp.state != kRts || (pass == 0 && *it <= read_turn_)) {
          ++it;
          continue;
        }
        ReadJob& job = qp.read_jobs.front();
        uint32_t mtu = qp.config.mtu();
        uint32_t bytes = std::min<uint32_t>(mtu, job.msg_len - std::min(job.msg_len, job.offset - job.first_offset));

        if (read_source_failed(qp)) {
          ++it;
          continue;
        }
        Packet p = base_packet(qp);
        bool first = job.offset == job.first_offset, last = job.left == 1;
        p.opcode = first && last ? kReadRespOnly : first ? kReadRespFirst : last ? kReadRespLast : kReadRespMiddle;
        p.psn = job.psn;
        p.msn = job.msn;
        p.offset = job.offset;
        p.msg_len = job.msg_len;
        p.raddr = job.sink_addr;
        p.rkey = job.sink_key;
        p.ts = uint32_t(cycle);
        p.echo_ts = job.echo_ts;
        p.payload.resize(bytes);
        uint64_t at = 0;
        for (const Segment& s : regions_.translate(job.rkey, job.raddr + (job.offset - job.first_offset), bytes,
                                                  memory_)) {
          memory_.read(s.phys, p.payload.data() + at, s.length);
          at += s.length;
        }
        job.psn = psn_add(job.psn, 1);
        job.offset += bytes;
        read_turn_ = qp.config.qpn;
        if (--job.left == 0) {
          qp.read_jobs.pop_front();
          read_jobs_released(1);
        }
        *frame = build_frame(p);
        frames_sent++;
        return true;
      }

      if (qp.state != kRts || cycle < qp.rnr_until) {
        ++it;
        continue;
      }
      Packet p;
      bool have = false;
      while (!qp.retransmit.empty() && !have) {
        // Lowest marked PSN counted from UNA
        uint32_t psn = *std::min_element(qp.retransmit.begin(), qp.retransmit.end(), [&](uint32_t x, uint32_t y) {
          return psn_diff(x, qp.una) < psn_diff(y, qp.una);
        });
        qp.retransmit.erase(psn);
        // The PSN at UNA goes even when SACKed, as an RTO marks it that way. Timeout mode leaves out only
        // what a cumulative ACK covered beyond an awaited READ PSN, since it resends every other PSN.
        bool covered = qp.sacked.count(psn) && (qp.config.loss_mode != 2 || psn_before(psn, qp.cumulative));
        bool unacked = psn_diff(psn, qp.una) < psn_diff(qp.next_psn, qp.una) &&
                       (qp.awaited_read.count(psn) || !covered || psn == qp.una);
        if (unacked && build_request(qp, psn, true, cycle, &p)) {
          have = true;
          retransmissions++;
          count_event(qp.config.qpn, 2 + qp.mark_cause);
          qp.round_ts = p.ts;
          qp.round_open = true;
        }
      }
      if (!have) {
        for (auto& m : qp.messages) {
          if (m.sent >= m.packets) continue;
          if (psn_diff(qp.next_psn, qp.una) >= kWindow) break;
          if (!m.started) {
            m.first_psn = qp.next_psn;
            m.started = true;
          }
          uint32_t psn = qp.next_psn;
          if (!build_request(qp, psn, false, cycle, &p)) break;
          have = true;
          break;
        }
      }
      if (!have) {
        ++it;
        continue;
      }
      if (qp.rto_deadline == 0) arm_rto(qp, cycle);
      *frame = build_frame(p);
      frames_sent++;
      return true;
    }
  }
  return false;
}

void Model::tick(uint64_t cycle) {
  now_ = cycle;
  for (uint32_t qpn : active_) {
    Qp& qp = qps_[qpn];
    if (qp.state != kRts && qp.state != kRtr) continue;

    // ACK coalescing timer
    if (qp.since_ack > 0 && qp.ack_deadline && cycle >= qp.ack_deadline) request_ack(qp, true, cycle);

    // Retransmission timeout
    if (qp.state == kRts && qp.rto_deadline && cycle >= qp.rto_deadline) {
      if (qp.una == qp.next_psn) {
        qp.rto_deadline = 0;
        continue;
      }
      qp.retry_count++;
      count_event(qpn, 6);
      if (qp.retry_count > qp.config.retry_limit) {
        to_error(qp, kStRetryExceeded);
        continue;
      }
      qp.mark_cause = kMarkRto;
      // A READ PSN whose response has arrived is acknowledged; UNA goes even when SACKed
      for (uint32_t psn = qp.una; psn != qp.next_psn; psn = psn_add(psn, 1)) {
        SendMessage* m = message_of(qp, psn);
        if (m && m->wop == VDL_WOP_READ && !qp.awaited_read.count(psn)) continue;
        bool covered = qp.config.loss_mode != 2 && qp.sacked.count(psn) && !qp.awaited_read.count(psn);
        if (!covered || psn == qp.una) qp.retransmit.insert(psn);
      }
      qp.backoff = std::min(qp.backoff + 1, 16);
      qp.recovering = false;
      qp.round_open = false;
      qp.dupack_count = 0;
      arm_rto(qp, cycle);
    }
  }
}

// Receive

void Model::receive(const Bytes& frame, bool bad_fcs, uint64_t cycle) {
  now_ = cycle;
  if (!(ctrl_ & VDL_CTRL_RX_ENABLE)) {
    drops[kDropNotReady]++;
    return;
  }
  if (bad_fcs) {
    drops[kDropFcs]++;
    return;
  }
  Packet p;
  ParseStatus status = parse_frame(frame, &p);
  if (status == ParseStatus::kShort) {
    drops[kDropLength]++;
    return;
  }
  if (p.dst_mac != mac_) {
    drops[kDropMac]++;
    return;
  }
  if (status == ParseStatus::kEtherType) {
    drops[kDropEtherType]++;
    return;
  }
  if (status == ParseStatus::kIpHeader || p.dst_ip != ip_) {
    drops[kDropIpHeader]++;
    return;
  }
  if (status == ParseStatus::kIpChecksum) {
    drops[kDropIpChecksum]++;
    return;
  }
  if (p.dst_port != udp_port_) {
    drops[kDropUdpPort]++;
    return;
  }
  if (status == ParseStatus::kUdpLength) {
    drops[kDropLength]++;
    return;
  }
  if (status == ParseStatus::kCrc || status == ParseStatus::kCrcInverted) {
    drops[kDropCrc]++;
    return;
  }
  if (status == ParseStatus::kOpcode) {
    drops[kDropOpcode]++;
    return;
  }
  if (status != ParseStatus::kGood) {
    drops[kDropLength]++;
    return;
  }
  if (p.payload.size() > 4096) {
    drops[kDropLength]++;
    return;
  }
  if (p.qpn >= kNumQp) {
    drops[kDropQpn]++;
    return;
  }
  Qp& qp = qps_[p.qpn];
  uint32_t mtu = qp.config.mtu();
  if (p.payload.size() > mtu || (carries_payload(p.opcode) && !is_last(p.opcode) && p.payload.size() != mtu)) {
    drops[kDropLength]++;
    return;
  }

  if (is_ack_or_nak(p.opcode) || is_read_response(p.opcode)) {
    if (qp.state != kRts) {
      drops[kDropQpState]++;
      return;
    }
    if (is_read_response(p.opcode))
      handle_read_response(qp, p, cycle);
    else
      handle_ack(qp, p, cycle);
    return;
  }
  if (qp.state != kRts && qp.state != kRtr) {
    drops[kDropQpState]++;
    return;
  }
  handle_request(qp, p, cycle);
}

bool Model::place(Qp& qp, const Packet& p, uint8_t* syndrome) {
  const QpConfig& c = qp.config;
  uint64_t bytes = p.payload.size();
  uint32_t key = p.rkey;
  uint64_t va = p.raddr + p.offset;
  uint32_t right = RegionTable::kRemoteWrite;

  if (is_send(p.opcode) || has_immediate(p.opcode)) {
    // The receive WQE named by the MSN must be posted
    uint16_t posted = uint16_t(qp.rq_pi - uint16_t(p.msn));
    if (c.rq_log == 0 || posted == 0 || posted > (1u << c.rq_log)) {
      *syndrome = kSynRnr;
      return false;
    }
  }
  if (is_send(p.opcode)) {
    uint8_t w[32];
    memory_.read(c.rq_base + 32ull * (p.msn & ((1u << c.rq_log) - 1)), w, 32);
    uint64_t buffer = get_le(w, 8);
    uint32_t length = uint32_t(get_le(w + 8, 4));
    key = uint32_t(get_le(w + 12, 4));
    if (uint64_t(p.offset) + bytes > length) {
      // Nothing lands past the buffer: an invalid request NAK, and the flush gives this WQE LOCAL_LENGTH
      auto& r = qp.receives[p.msn];
      r.is_send = true;
      r.status = kStLocalLength;
      *syndrome = kSynInvalidRequest;
      return false;
    }
    va = buffer + p.offset;
    right = RegionTable::kLocalWrite;
  }
  if (bytes == 0) return true;
  if (!regions_.check(key, c.pd, right, va, bytes)) {
    *syndrome = kSynRemoteAccess;
    return false;
  }
  uint64_t at = 0;
  for (const Segment& s : regions_.translate(key, va, bytes, memory_)) {
    memory_.write(s.phys, p.payload.data() + at, s.length);
    at += s.length;
  }
  return true;
}

void Model::handle_request(Qp& qp, const Packet& p, uint64_t cycle) {
  uint32_t d = psn_diff(p.psn, qp.epsn);
  bool read = p.opcode == kReadRequest;
  uint32_t mtu = qp.config.mtu();
  uint32_t count = read ? std::max<uint32_t>(1, (p.msg_len + mtu - 1) / mtu) : 1;
  uint32_t last_psn = psn_add(p.psn, count - 1);
  bool straddle = read && psn_before(p.psn, qp.epsn) && !psn_before(last_psn, qp.epsn);
  bool expected = d == 0 || straddle;
  bool ahead = !expected && d > 0 && d < kWindow;
  bool duplicate = !expected && psn_before(p.psn, qp.epsn);

  if (duplicate) {
    qp.echo_ts = p.ts;
    drops[kDropDuplicate]++;
    count_event(qp.config.qpn, 7);
    if (read && read_job_allowed(qp) &&
        regions_.check(p.rkey, qp.config.pd, RegionTable::kRemoteRead, p.raddr, p.msg_len)) {
      ReadJob job{p.psn, count, p.msn, p.raddr, p.rkey, p.offset, p.msg_len, p.offset, p.sink_addr, p.sink_key, p.ts};
      qp.read_jobs.push_back(job);
    }
    request_ack(qp, true, cycle);
    return;
  }
  if (!expected && !ahead) {
    drops[kDropOutside]++;
    return;
  }
  if (read && ahead) {
    // An ahead READ request is dropped and recovered as a loss, with a sequence NAK
    drops[kDropOutside]++;
    qp.echo_ts = p.ts;
    qp.read_nak_run = true;
    record_sequence_nak(qp);
    return;
  }
  if (ahead && qp.received.count(p.psn)) {
    qp.echo_ts = p.ts;
    drops[kDropDuplicate]++;
    request_ack(qp, true, cycle);
    return;
  }

  // Pool blocks: one per 128 PSNs, up to the QP's cap
  if (ahead) {
    std::set<uint32_t> blocks;
    for (uint32_t psn : qp.received) blocks.insert(psn >> 7);
    blocks.insert(p.psn >> 7);
    if (int(blocks.size()) > qp.config.pool_cap) {
      drops[kDropPool]++;
      qp.echo_ts = p.ts;
      bool protection_recorded = qp.nak_pending && (qp.nak_syndrome == kSynRemoteAccess ||
                                                    qp.nak_syndrome == kSynInvalidRequest);
      if (!protection_recorded) {
        qp.nak_pending = true;
        qp.nak_syndrome = kSynSequence;
        qp.nak_at_epsn = true;
      }
      queue_ack(qp);
      return;
    }
  }

  // Protection and placement
  uint8_t syndrome = kSynNone;
  bool ok;
  if (read) {
    ok = regions_.check(p.rkey, qp.config.pd, RegionTable::kRemoteRead, p.raddr, p.msg_len);
    if (!ok) syndrome = kSynRemoteAccess;
  } else {
    ok = place(qp, p, &syndrome);
  }
  if (!ok && syndrome == kSynRnr && ahead) {
    // No receive WQE for an ahead packet: dropped, and the ACK shows the hole
    qp.echo_ts = p.ts;
    drops[kDropNotReady]++;
    request_ack(qp, true, cycle);
    return;
  }
  if (ok && read && !read_job_allowed(qp)) {
    // No READ job it may take: EPSN stays and the requester resends at once on the NAK
    qp.echo_ts = p.ts;
    drops[kDropNotReady]++;
    read_jobs_refused++;
    qp.read_nak_run = true;
    refuse_read(qp);
    return;
  }
  if (!ok) {
    // A protection NAK is never replaced; any NAK replaces an unsent RNR or sequence NAK
    bool protection_recorded = qp.nak_pending && (qp.nak_syndrome == kSynRemoteAccess ||
                                                  qp.nak_syndrome == kSynInvalidRequest);
    if (!protection_recorded) {
      qp.nak_pending = true;
      qp.nak_syndrome = syndrome;
      qp.nak_psn = p.psn;
      qp.nak_at_epsn = false;
    }
    qp.echo_ts = p.ts;
    if (syndrome != kSynRnr) to_error(qp, syndrome == kSynInvalidRequest ? kStLocalLength : kStRemoteAccess);
    queue_ack(qp);
    return;
  }
  qp.echo_ts = p.ts;

  // Receive completions wait for EPSN to pass the last packet
  if (is_send(p.opcode) || has_immediate(p.opcode)) {
    auto& r = qp.receives[p.msn];
    r.sr_msn = p.msn;
    r.is_send = is_send(p.opcode);
    r.length = p.msg_len;
    if (is_last(p.opcode)) {
      r.last_seen = true;
      r.last_psn = p.psn;
      r.imm = p.imm;
    }
  }
  if (read) {
    ReadJob job{p.psn, count, p.msn, p.raddr, p.rkey, p.offset, p.msg_len, p.offset, p.sink_addr, p.sink_key, p.ts};
    qp.read_jobs.push_back(job);
  }

  if (ahead) {
    qp.received.insert(p.psn);
    request_ack(qp, true, cycle);
    return;
  }
  bool filled = !qp.received.empty();
  qp.epsn = psn_add(last_psn, 1);
  while (qp.received.erase(qp.epsn)) qp.epsn = psn_add(qp.epsn, 1);
  for (auto it = qp.received.begin(); it != qp.received.end();) {
    if (psn_before(*it, qp.epsn))
      it = qp.received.erase(it);
    else
      ++it;
  }
  complete_receives(qp);
  if (qp.state == kError) return;

  // One NAK brings back one dropped READ request, so each resent one accepted in order asks for the next
  if (!(p.flags & kFlagRetx))
    qp.read_nak_run = false;
  else if (read && qp.read_nak_run)
    record_sequence_nak(qp);
  qp.since_ack++;
  bool now = filled || (p.flags & kFlagAckReq) || qp.since_ack >= qp.config.ack_count;
  request_ack(qp, now, cycle);
}

size_t Model::read_jobs_taken() const {
  size_t taken = 0;
  for (const Qp& qp : qps_) taken += qp.read_jobs.size();
  return taken;
}

// A QP that holds a job keeps the last few for QPs that hold none
bool Model::read_job_allowed(const Qp& qp) const {
  size_t free = kReadJobs - std::min(kReadJobs, read_jobs_taken());
  return qp.read_jobs.empty() ? free > 0 : free > kReadJobsKept;
}

// Each freed job lets the oldest waiting job-full NAK go, or is kept for a later refusal
void Model::read_jobs_released(size_t count) {
  read_jobs_freed += count;
  for (; count; count--) {
    if (job_nak_queue_.empty()) {
      jobs_freed_unclaimed_ = std::min(kReadJobs, jobs_freed_unclaimed_ + 1);
      continue;
    }
    Qp& qp = qps_[job_nak_queue_.front()];
    job_nak_queue_.pop_front();
    qp.job_nak_waiting = false;
    qp.job_nak_queued = true;
    ack_queue_.push_back(qp.config.qpn);
    qp.ack_pending = true;
  }
}

// The NAK of a refusal rides on an ACK already queued, or waits for a freed job
void Model::refuse_read(Qp& qp) {
  if (qp.job_nak_waiting) {
    record_sequence_nak(qp);
    return;
  }
  if (!qp.ack_pending && jobs_freed_unclaimed_ == 0) {
    qp.job_nak_waiting = true;
    job_nak_queue_.push_back(qp.config.qpn);
  } else if (!qp.ack_pending) {
    jobs_freed_unclaimed_--;
  } else {
    job_full_riders++;
  }
  qp.job_nak_queued = !qp.job_nak_waiting;
  record_sequence_nak(qp);
}

void Model::queue_ack(Qp& qp) {
  if (!qp.ack_pending && !qp.job_nak_waiting) ack_queue_.push_back(qp.config.qpn);
  qp.ack_pending = true;
}

// A sequence NAK names EPSN when it is built, and never replaces a protection NAK
void Model::record_sequence_nak(Qp& qp) {
  bool protection_recorded =
      qp.nak_pending && (qp.nak_syndrome == kSynRemoteAccess || qp.nak_syndrome == kSynInvalidRequest);
  if (!protection_recorded) {
    qp.nak_pending = true;
    qp.nak_syndrome = kSynSequence;
    qp.nak_at_epsn = true;
  }
  queue_ack(qp);
}

void Model::request_ack(Qp& qp, bool now, uint64_t cycle) {
  if (!now) {
    if (!qp.ack_deadline) qp.ack_deadline = cycle + uint64_t(std::max(1, qp.config.ack_time)) * tick_;
    return;
  }
  qp.ack_deadline = 0;
  queue_ack(qp);
}

Packet Model::ack_packet(Qp& qp, uint64_t cycle) {
  Packet p = base_packet(qp);
  p.echo_ts = qp.echo_ts;
  p.msn = qp.rx_msn & 0xFFFFFF;
  if (qp.nak_pending) {
    p.opcode = kNak;
    p.syndrome = qp.nak_syndrome;
    p.psn = qp.nak_at_epsn ? qp.epsn : qp.nak_psn;
    qp.nak_pending = false;
  } else {
    p.opcode = kAck;
    p.psn = qp.epsn;
    for (uint32_t psn : qp.received) {
      uint32_t bit = psn_diff(psn, qp.epsn) - 1;
      if (bit < 128) p.set_sack_bit(int(bit));
    }
  }
  qp.ack_pending = false;
  qp.since_ack = 0;
  qp.ack_deadline = 0;
  (void)cycle;
  return p;
}

// Requester side of acknowledgements

void Model::mark_retransmit(Qp& qp, uint32_t psn) {
  if (psn_diff(psn, qp.una) < psn_diff(qp.next_psn, qp.una)) qp.retransmit.insert(psn);
  qp.mark_cause = qp.config.loss_mode == 1 ? kMarkBitmap : kMarkDupack;
}

void Model::advance_una(Qp& qp, uint32_t cumulative, const Packet& p, uint64_t cycle) {
  // UNA follows the highest cumulative PSN, stopping at the first READ PSN still awaited
  uint32_t outstanding = psn_diff(qp.next_psn, qp.una);
  uint32_t offered = psn_diff(cumulative, qp.una);
  if (offered <= outstanding && offered > psn_diff(qp.cumulative, qp.una)) qp.cumulative = cumulative;
  uint32_t reach = psn_diff(qp.cumulative, qp.una);
  for (uint32_t psn : qp.awaited_read) {
    uint32_t off = psn_diff(psn, qp.una);
    if (off < reach) reach = off;
  }
  if (reach == 0) return;
  qp.una = psn_add(qp.una, reach);
  for (auto it = qp.sacked.begin(); it != qp.sacked.end();) {
    if (psn_diff(*it, qp.una) >= psn_diff(qp.next_psn, qp.una))
      it = qp.sacked.erase(it);
    else
      ++it;
  }
  for (auto it = qp.retransmit.begin(); it != qp.retransmit.end();) {
    if (psn_diff(*it, qp.una) >= psn_diff(qp.next_psn, qp.una))
      it = qp.retransmit.erase(it);
    else
      ++it;
  }
  qp.retry_count = 0;
  qp.rnr_count = 0;
  qp.backoff = 0;
  if (p.echo_ts) {
    double sample = double(uint32_t(cycle) - p.echo_ts);
    if (!qp.have_rtt) {
      qp.srtt = sample;
      qp.rttvar = sample / 2;
      qp.have_rtt = true;
    } else {
      qp.rttvar = 0.75 * qp.rttvar + 0.25 * std::fabs(qp.srtt - sample);
      qp.srtt = 0.875 * qp.srtt + 0.125 * sample;
    }
  }
  qp.rto_deadline = qp.una == qp.next_psn ? 0 : cycle + rto_cycles(qp);
  if (qp.una == qp.next_psn) qp.round_open = false;
  complete_sends(qp);
}

void Model::handle_ack(Qp& qp, const Packet& p, uint64_t cycle) {
  uint32_t una_before = qp.una;
  bool outstanding = qp.una != qp.next_psn;
  bool repeats_una = p.psn == qp.una;

  if (p.opcode == kNak) {
    // A NAK does not acknowledge earlier PSNs, since it may name an ahead packet
    if (p.syndrome == kSynRemoteAccess || p.syndrome == kSynInvalidRequest) {
      to_error(qp, p.syndrome == kSynRemoteAccess ? kStRemoteAccess : kStRemoteInvalid);
      return;
    }
    if (p.syndrome == kSynRnr) {
      if (++qp.rnr_count > qp.config.rnr_limit) {
        to_error(qp, kStRnrExceeded);
        return;
      }
      qp.rnr_until = cycle + uint64_t(qp.config.rnr_delay) * tick_;
      for (uint32_t psn = p.psn; psn != qp.next_psn; psn = psn_add(psn, 1)) mark_retransmit(qp, psn);
      qp.mark_cause = kMarkRnr;
    } else {
      mark_retransmit(qp, p.psn);
    }
    return;
  }

  advance_una(qp, p.psn, p, cycle);
  uint32_t highest = qp.una;
  bool any_sack = false;
  for (int i = 0; i < 128; i++) {
    if (!p.sack_bit(i)) continue;
    uint32_t psn = psn_add(p.psn, 1 + i);
    if (psn_diff(psn, qp.una) >= psn_diff(qp.next_psn, qp.una)) continue;
    if (qp.awaited_read.count(psn)) continue;
    qp.sacked.insert(psn);
    qp.retransmit.erase(psn);
    highest = psn;
    any_sack = true;
  }

  switch (qp.config.loss_mode) {
    case 0:
      if (qp.una != una_before) {
        qp.dupack_count = 0;
        if (qp.recovering) {
          if (psn_before(qp.recovery_psn, qp.una))
            qp.recovering = false;
          else
            mark_retransmit(qp, qp.una);
        }
      } else if (outstanding && repeats_una) {
        qp.dupack_count++;
        if (qp.dupack_count == qp.config.dupack_threshold) {
          mark_retransmit(qp, qp.una);
          qp.recovering = true;
          qp.recovery_psn = psn_add(qp.next_psn, -1);
        }
      }
      break;
    case 1: {
      // The round time is compared only inside a round, since timestamps wrap. A round closes
      // with an ACK that echoes a packet sent at or after its last resend.
      bool echo_current = uint32_t(p.echo_ts - qp.round_ts) < 0x80000000u;
      if (any_sack && (!qp.round_open || echo_current)) {
        for (uint32_t psn = qp.una; psn != highest; psn = psn_add(psn, 1)) {
          if (!qp.sacked.count(psn)) mark_retransmit(qp, psn);
        }
      }
      if (echo_current && psn_diff(p.psn, una_before) <= psn_diff(qp.next_psn, una_before)) qp.round_open = false;
      break;
    }
    default: break;
  }
}

void Model::handle_read_response(Qp& qp, const Packet& p, uint64_t cycle) {
  if (!qp.awaited_read.count(p.psn)) {
    drops[kDropDuplicate]++;
    Packet ack = p;
    ack.echo_ts = 0;
    advance_una(qp, psn_add(p.psn, 1), ack, cycle);
    return;
  }
  SendMessage* m = message_of(qp, p.psn);
  if (!m || m->wop != VDL_WOP_READ) {
    drops[kDropOpcode]++;
    return;
  }
  uint64_t va = p.raddr + p.offset;
  if (!p.payload.empty()) {
    if (!regions_.check(p.rkey, qp.config.pd, RegionTable::kLocalWrite, va, p.payload.size())) {
      to_error(qp, kStLocalProtection);
      return;
    }
    uint64_t at = 0;
    bool failed = false;
    for (const Segment& s : regions_.translate(p.rkey, va, p.payload.size(), memory_)) {
      memory_.write(s.phys, p.payload.data() + at, s.length);
      at += s.length;
      for (auto& [low, high] : write_errors) failed |= s.phys < high && low < s.phys + s.length;
    }
    // A placement write with an error response fails the READ and the QP
    if (failed) {
      to_error(qp, kStAxiError);
      return;
    }
  }
  qp.awaited_read.erase(p.psn);
  qp.retransmit.erase(p.psn);

  // A response acknowledges every earlier PSN as well, and its echo gives an RTT sample
  advance_una(qp, psn_add(p.psn, 1), p, cycle);
}

}  // namespace vdl
