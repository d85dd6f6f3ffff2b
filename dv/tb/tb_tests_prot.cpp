// Top-level tests of protection, QP errors, modify QP, counters, the TAP and resets
#include <algorithm>
#include <cstdio>
#include <map>

#include "tb_cover.h"
#include "tb_lanes.h"
#include "tb_model_endpoint.h"
#include "tb_tap.h"
#include "vdl_regs.h"

namespace tb {

namespace {

// Reopen a lane's QPs on both sides after RESET, with fresh PSNs
bool reopen_lane(Bench& b, Lane& lane, uint32_t psn_ab, uint32_t psn_ba) {
  lane.qp[0].send_psn = lane.qp[1].recv_psn = psn_ab;
  lane.qp[1].send_psn = lane.qp[0].recv_psn = psn_ba;
  for (int s = 0; s < 2; s++) {
    lane.qp[s].sq_base = lane.qp[s].rq_base = 0;
    if (b.host[s]->setup_qp(lane.qp[s]) != VDL_CST_OK) return false;
  }
  return true;
}

void expect_lane_state(Bench& b, const Lane& lane, int side, uint32_t state) {
  use_lane(b, lane);
  check_state(b, side, state);
}

// Regions the tests build themselves, next to those of the host driver
uint64_t g_scratch = 0x800000000ull;

uint64_t scratch_pages(uint64_t bytes, uint64_t align) {
  uint64_t base = (g_scratch + align - 1) / align * align;
  g_scratch = base + (bytes + 4095) / 4096 * 4096;
  return base;
}

struct RegionSpec {
  uint32_t index = 0;
  uint32_t key = 0;
  uint32_t pd = 7;
  uint32_t rights = VDL_RIGHT_REMOTE_WRITE | VDL_RIGHT_LOCAL_WRITE;
  uint64_t va = 0;
  uint64_t length = 65536;
  std::string kind = "4k";  // 4k, 2m or contiguous
  bool valid = true;
};

// Writes the region, with its page list for paged kinds, and returns the matching buffer
Buffer write_region(Bench& b, int side, const RegionSpec& r, bool allow_writes,
                    const std::vector<uint64_t>& pages_given = {}, uint64_t* list_address = nullptr) {
  Buffer buf;
  buf.index = r.index;
  buf.key = r.key;
  buf.pd = r.pd;
  buf.rights = r.rights;
  buf.va = r.va;
  buf.length = r.length;
  buf.page_2m = r.kind == "2m";
  buf.contiguous = r.kind == "contiguous";
  uint64_t address = 0;
  if (buf.contiguous) {
    buf.phys_base = scratch_pages(r.length + 8192, 4096) + (r.va & 4095);
    address = buf.phys_base;
  } else {
    uint64_t page = buf.page_size();
    uint64_t first = r.va / page, last = (r.va + std::max<uint64_t>(r.length, 1) - 1) / page;
    for (uint64_t i = first; i <= last; i++) {
      size_t n = size_t(i - first);
      buf.pages.push_back(n < pages_given.size() ? pages_given[n] : scratch_pages(page, page));
    }
    address = scratch_pages(8 * buf.pages.size(), 64);
    if (list_address) *list_address = address;
    for (size_t i = 0; i < buf.pages.size(); i++) b.endpoint[side]->memory().write64(address + 8 * i, buf.pages[i]);
  }
  // The new pages may take writes as soon as the command is issued, before it completes
  if (allow_writes)
    for (const vdl::Segment& s : buf.translate(buf.va, buf.length)) b.board.allow_writes(side, s.phys, s.phys + s.length);
  uint32_t mode = (r.valid ? VDL_REGION_VALID : 0) | (buf.page_2m ? VDL_REGION_PAGE_2M : 0) |
                  (buf.contiguous ? VDL_REGION_CONTIGUOUS : 0);
  vdl::CommandResult result = b.host[side]->command(VDL_CMD_WRITE_REGION,
                                                    {{VDL_WR_ARG_INDEX, r.index},
                                                     {VDL_WR_ARG_KEY, r.key},
                                                     {VDL_WR_ARG_PD, r.pd},
                                                     {VDL_WR_ARG_RIGHTS, r.rights},
                                                     {VDL_WR_ARG_VA_LO, uint32_t(r.va)},
                                                     {VDL_WR_ARG_VA_HI, uint32_t(r.va >> 32)},
                                                     {VDL_WR_ARG_LEN_LO, uint32_t(r.length)},
                                                     {VDL_WR_ARG_LEN_HI, uint32_t(r.length >> 32)},
                                                     {VDL_WR_ARG_PHYS_LO, uint32_t(address)},
                                                     {VDL_WR_ARG_PHYS_HI, uint32_t(address >> 32)},
                                                     {VDL_WR_ARG_MODE, mode}});
  if (result.status != VDL_CST_OK)
    VDL_ERROR("side %d WRITE_REGION %u returned status %u", side, r.index, result.status);
  cover("region_" + r.kind);
  return buf;
}

void revoke_region(Bench& b, int side, const Buffer& buf) {
  for (const vdl::Segment& s : buf.translate(buf.va, buf.length)) b.board.revoke_writes(side, s.phys, s.phys + s.length);
}

void expect_untouched(Bench& b, int side, const std::vector<vdl::Segment>& segments) {
  for (const vdl::Segment& s : segments) {
    vdl::Bytes before(s.length);
    for (size_t k = 0; k < s.length; k++) before[k] = b.endpoint[side]->memory().background(s.phys + k);
    b.board.expect_bytes(side, s.phys, before);
  }
}

// Every error CQE of one send queue, in the order seen
struct ErrorLog {
  std::vector<Cqe> cqes;
};

// Snapshot fields, at the positions of the context layout
struct SnapField {
  const char* name;
  int lsb;
  int width;
};
constexpr SnapField kState{"state", 0, 3}, kCause{"error cause", 3, 4}, kDrained{"drained", 7, 1},
    kClass{"class", 8, 3}, kPd{"PD", 11, 16}, kSendCq{"send CQ", 27, 6}, kRecvCq{"receive CQ", 33, 6},
    kMtu{"MTU", 39, 3}, kLossMode{"loss mode", 42, 2}, kDupackThreshold{"dupACK threshold", 44, 4},
    kRetryLimit{"retry limit", 48, 3}, kRnrLimit{"RNR limit", 51, 3}, kAckCount{"ACK count", 54, 5},
    kAckTime{"ACK time", 59, 16}, kPoolCap{"pool cap", 75, 2}, kRnrDelay{"RNR delay", 77, 16},
    kNextPsn{"next PSN", 93, 24}, kUna{"UNA", 117, 24}, kSendMsn{"send MSN", 141, 24}, kSrMsn{"SEND MSN", 165, 24},
    kRetryCount{"retry count", 189, 3}, kRnrCount{"RNR count", 192, 3}, kBackoff{"backoff", 195, 4},
    kDupackCount{"dupACK count", 199, 4}, kInRecovery{"in recovery", 203, 1}, kEpsn{"EPSN", 644, 24},
    kRxMsn{"receive MSN", 668, 24}, kSinceAck{"packets since ACK", 692, 5}, kEchoTs{"echo timestamp", 697, 32},
    kAckPending{"ACK pending", 729, 1}, kNakPending{"NAK pending", 730, 1}, kNakSyndrome{"NAK syndrome", 731, 3},
    kBlockValid{"block valid", 758, 2};
constexpr int kSackLsb = 260, kRetxLsb = 388, kReadMaskLsb = 516;

struct SnapExpect {
  std::vector<std::pair<SnapField, uint64_t>> fields;
  bool masks_clear = false;  // SACK, retransmit and awaited READ masks all zero
  void add(const SnapField& f, uint64_t value) { fields.push_back({f, value}); }
};

// Settings every snapshot of a QP shows, whatever the traffic
SnapExpect config_fields(const vdl::QpConfig& c, uint32_t state) {
  SnapExpect e;
  e.add(kState, state);
  e.add(kClass, uint64_t(c.cls));
  e.add(kPd, c.pd & 0xFFFF);
  e.add(kSendCq, uint64_t(c.send_cq));
  e.add(kRecvCq, uint64_t(c.recv_cq));
  e.add(kMtu, uint64_t(c.mtu_code));
  e.add(kLossMode, uint64_t(c.loss_mode));
  e.add(kDupackThreshold, uint64_t(c.dupack_threshold));
  e.add(kRetryLimit, uint64_t(c.retry_limit));
  e.add(kRnrLimit, uint64_t(c.rnr_limit));
  e.add(kAckCount, uint64_t(c.ack_count));
  e.add(kAckTime, uint64_t(c.ack_time));
  e.add(kPoolCap, uint64_t(c.pool_cap));
  e.add(kRnrDelay, uint64_t(c.rnr_delay));
  return e;
}

int check_snapshot(const Bits& bits, const SnapExpect& e, const std::string& what) {
  int wrong = 0;
  if (bits.size() != size_t(kSnapBits)) {
    VDL_ERROR("%s: snapshot of %zu bits, expected %d", what.c_str(), bits.size(), kSnapBits);
    return 1;
  }
  if (snapshot_not_ready(bits)) {
    VDL_ERROR("%s: the capture returned the not-ready pattern", what.c_str());
    return 1;
  }
  for (auto& [field, value] : e.fields) {
    uint64_t seen = bits_field(bits, field.lsb, field.width);
    if (seen != value) {
      VDL_ERROR("%s: %s is %#llx, expected %#llx", what.c_str(), field.name, (unsigned long long)seen,
                (unsigned long long)value);
      wrong++;
    }
  }
  if (e.masks_clear) {
    for (int lsb : {kSackLsb, kRetxLsb, kReadMaskLsb}) {
      uint64_t any = bits_field(bits, lsb, 64) | bits_field(bits, lsb + 64, 64);
      if (any) {
        VDL_ERROR("%s: 128-bit mask at bit %d is not clear", what.c_str(), lsb);
        wrong++;
      }
    }
  }
  return wrong;
}

// Protection failures of one QP pair while a second pair carries traffic in both directions
bool test_protection(Bench& b) {
  if (!b.bring_up()) return false;
  Lane victim, bystander;
  if (!open_lane(b, victim, 5, 9, true) || !open_lane(b, bystander, 6, 10, true)) return false;
  std::string fault = b.opt.str("case", "key");
  std::string kind = b.opt.str("region", "4k");
  uint32_t bad_size = uint32_t(b.opt.num("bad_size", 3000));
  size_t before = size_t(b.opt.num("before", 3)), after = size_t(b.opt.num("after", 3));
  size_t count = size_t(b.opt.num("count", 12));
  vdl::Rng rng = b.world->rng.fork(7);
  uint32_t qa = victim.qp[0].qpn, qb = victim.qp[1].qpn;
  bool tail = fault == "ltail";
  bool local = fault == "lkey" || fault == "lcross" || tail;
  uint32_t mtu = victim.qp[0].mtu();

  // Bystander traffic both ways, and the victim's own messages around the bad one
  use_lane(b, bystander);
  Flow ab = make_flow(b, 0, count, rng.fork(1));
  Flow ba = make_flow(b, 1, count, rng.fork(2));
  use_lane(b, victim);
  victim.flow = make_flow(b, 0, before + after, rng.fork(3));
  victim.has_flow = true;
  Lane bystander_ba = bystander;
  bystander.flow = ab;
  bystander.has_flow = true;
  bystander_ba.flow = ba;
  bystander_ba.has_flow = true;

  // Target region on b, named only by the bad message. Bytes may land in it only where key, PD
  // and rights match, as the first packets of a message that runs past the end do.
  RegionSpec target;
  target.index = 3000;
  target.key = (uint32_t(rng.below(1u << 20)) << 12) | target.index;
  target.va = 0x600000000000ull + rng.below(4096);
  target.length = 65536;
  target.kind = kind;
  if (fault == "pd") target.pd = 8;
  if (fault == "rights") target.rights = VDL_RIGHT_REMOTE_READ | VDL_RIGHT_LOCAL_WRITE;
  if (fault == "invalid") target.valid = false;
  bool bounds = fault == "below" || fault == "above" || fault == "cross";
  Buffer region = write_region(b, 1, target, bounds || tail);

  SendWqe w;
  w.opcode = VDL_WOP_WRITE;
  w.length = bad_size;
  w.laddr = victim.flow.src.va;
  w.lkey = victim.flow.src.key;
  w.raddr = region.va + 512;
  w.rkey = region.key;
  if (fault == "key") w.rkey = region.key ^ (1u << 12);
  if (fault == "below") w.raddr = region.va - 256;
  if (fault == "above") w.raddr = region.va + region.length;
  if (fault == "cross") w.raddr = region.va + region.length - bad_size / 2;
  if (fault == "lkey") w.lkey ^= 1u << 12;
  if (fault == "lcross") w.laddr = victim.flow.src.va + victim.flow.src.length - bad_size / 2;

  // The last packet alone runs past the end of the source region
  uint32_t good_bytes = (bad_size - 1) / mtu * mtu;
  if (tail) w.laddr = victim.flow.src.va + victim.flow.src.length - good_bytes;

  b.board.allow_error(0, qa);
  b.board.allow_error(1, qb);
  b.board.allow_pending_receives(1, qb);
  ErrorLog errors;
  b.board.cqe_hook = [&](int side, int, const Cqe& c) {
    if (side == 0 && c.qpn == qa && c.opcode < 4 && c.status) errors.cqes.push_back(c);
  };
  int naks = 0, bad_frames = 0;
  std::vector<uint32_t> bad_offsets;
  std::vector<uint64_t> bad_cycles;
  b.board.tx_hook = [&](int side, const vdl::Packet& k, uint64_t cycle) {
    if (side == 1 && k.opcode == vdl::kNak && k.qpn == qa) {
      naks++;
      if (k.syndrome != vdl::kSynRemoteAccess)
        VDL_ERROR("b NAKed with syndrome %u, expected remote access (%u)", k.syndrome, vdl::kSynRemoteAccess);
    }
    if (side == 0 && k.qpn == qb && vdl::is_write(k.opcode) && k.raddr == w.raddr) {
      bad_frames++;
      bad_offsets.push_back(k.offset);
      bad_cycles.push_back(cycle);
    }
  };

  // The good messages before the bad one complete first, so the bad WQE is the oldest outstanding
  post_lane(b, victim, before);
  bool ok = b.world->run_until([&] { return b.board.outstanding(0, qa, false) == 0; }, 1000000,
                               "the victim's first messages");
  // The pacer holds each packet of the bad WQE for its grant. The ACKs of the packets that left
  // reach a's QP in ERROR and are dropped there.
  if (tail) {
    set_pacer(b, 0, qa, uint32_t(b.opt.num("pace_rate", 0x8000)), uint32_t(b.opt.num("pace_burst", 1024)));
    b.drops_expected |= 1u << vdl::kDropQpState;
  }
  uint16_t bad_index = post_one(b, victim, 0, w);
  cover("protection_" + fault);
  ok = ok && drive_lanes(b, {&victim, &bystander, &bystander_ba}, 4000000);
  if (ok) b.quiesce(2000);

  // Only the victim pair fails. As in the reference model, the bad WQE and every later one flush with
  // their own opcode and length, and the cause shows in QUERY_QP.
  if (errors.cqes.empty()) {
    VDL_ERROR("the bad WQE %u completed without an error", bad_index);
  } else {
    const Cqe& first = errors.cqes.front();
    if (first.wqe_index != bad_index || first.status != VDL_ST_FLUSH || first.opcode != VDL_COP_WRITE ||
        first.byte_len != bad_size)
      VDL_ERROR("first error CQE of side a: WQE %u status %u opcode %u length %u, expected WQE %u flushed as a "
                "WRITE of %u bytes",
                first.wqe_index, first.status, first.opcode, first.byte_len, bad_index, bad_size);
  }
  if (ok) {
    expect_qp(b, 0, qa, VDL_QPS_ERROR, local ? VDL_ST_LOCAL_PROTECTION : VDL_ST_REMOTE_ACCESS);
    if (tail) {
      // Every packet ahead of the failing one leaves once, and the failing one never does
      expect_lane_state(b, victim, 1, VDL_QPS_RTS);
      std::string sent_at;
      for (size_t i = 0; i < bad_offsets.size(); i++)
        sent_at += " " + std::to_string(bad_offsets[i]) + "@" + std::to_string(bad_cycles[i]);
      std::printf("failing WQE's packets as offset@cycle:%s\n", sent_at.empty() ? " none" : sent_at.c_str());
      std::sort(bad_offsets.begin(), bad_offsets.end());
      bad_offsets.erase(std::unique(bad_offsets.begin(), bad_offsets.end()), bad_offsets.end());
      std::string seen;
      for (uint32_t o : bad_offsets) seen += " " + std::to_string(o);
      std::vector<uint32_t> wanted;
      for (uint32_t o = 0; o < good_bytes; o += mtu) wanted.push_back(o);
      if (bad_offsets != wanted)
        VDL_ERROR("a sent the failing WQE's packets at offsets%s, expected every offset below %u and none from %u",
                  seen.empty() ? " none" : seen.c_str(), good_bytes, good_bytes);
      vdl::Bytes data = victim.flow.src.read(b.endpoint[0]->memory(), w.laddr, good_bytes);
      uint64_t at = 0;
      for (const vdl::Segment& g : region.translate(w.raddr, good_bytes)) {
        b.board.expect_bytes(1, g.phys, vdl::Bytes(data.begin() + long(at), data.begin() + long(at + g.length)));
        at += g.length;
      }
      expect_untouched(b, 1, region.translate(w.raddr + good_bytes, bad_size - good_bytes));
      cover("protection_local_tail");
    } else if (local) {
      expect_lane_state(b, victim, 1, VDL_QPS_RTS);
      if (bad_frames) VDL_ERROR("a sent %d frames of a WQE whose local check fails", bad_frames);
    } else {
      expect_qp(b, 1, qb, VDL_QPS_ERROR, VDL_ST_REMOTE_ACCESS);
      if (naks < 1) VDL_ERROR("b sent no remote access NAK");
    }
    expect_lane_state(b, bystander, 0, VDL_QPS_RTS);
    expect_lane_state(b, bystander, 1, VDL_QPS_RTS);
    if (!wait_drained(b, 0, qa)) ok = false;
  }

  // Bystander exact; the victim's later messages never land
  expect_memory(b, ab, [](size_t) { return true; });
  expect_memory(b, ba, [](size_t) { return true; });
  expect_memory(b, victim.flow, [&](size_t i) { return i < before; });
  for (size_t i = before; i < victim.flow.messages.size(); i++) {
    const Message& m = victim.flow.messages[i];
    if (m.posted) expect_untouched(b, 1, victim.flow.dst.translate(m.dst, m.length));
  }
  return ok;
}

uint64_t read_counter(Bench& b, int side, uint32_t index);

// A duplicate WRITE whose region was invalidated after the original was placed only drops
bool test_duplicate_invalidated(Bench& b) {
  if (!b.bring_up()) return false;
  Lane lane;
  if (!open_lane(b, lane, 5, 9, true)) return false;
  vdl::Rng rng = b.world->rng.fork(7);
  use_lane(b, lane);
  lane.flow = make_flow(b, 0, size_t(b.opt.num("count", 4)), rng.fork(1));
  lane.has_flow = true;

  RegionSpec spec;
  spec.index = 3001;
  spec.key = (uint32_t(rng.below(1u << 20)) << 12) | spec.index;
  spec.va = 0x610000000000ull;
  spec.length = 8192;
  spec.kind = b.opt.str("region", "4k");
  Buffer region = write_region(b, 1, spec, true);

  vdl::Packet original;
  bool captured = false;
  int acks_after = 0;
  bool injected = false;
  b.board.tx_hook = [&](int side, const vdl::Packet& k, uint64_t) {
    if (side == 0 && vdl::is_write(k.opcode) && k.rkey == region.key && !captured) {
      original = k;
      captured = true;
    }
    if (side == 1 && injected && k.opcode == vdl::kAck && k.qpn == lane.qp[0].qpn) acks_after++;
  };

  SendWqe w;
  w.opcode = VDL_WOP_WRITE;
  w.length = 512;
  w.laddr = lane.flow.src.va;
  w.lkey = lane.flow.src.key;
  w.raddr = region.va + 64;
  w.rkey = region.key;
  post_one(b, lane, 0, w);
  b.world->run_until([&] { return b.board.outstanding(0, lane.qp[0].qpn, false) == 0; }, 200000,
                     "completion of the original WRITE");
  b.quiesce(1000);
  if (!captured) {
    VDL_ERROR("the original WRITE was not seen on the link");
    return false;
  }
  vdl::Bytes placed = region.read(b.endpoint[1]->memory(), w.raddr, w.length);

  // Invalidate, then replay the frame straight into b's receive MAC
  spec.valid = false;
  revoke_region(b, 1, region);
  write_region(b, 1, spec, false, region.pages);
  uint64_t duplicates = qp_counter(b, 1, lane.qp[1].qpn, 7);
  uint64_t drops_before[16], class_before = read_counter(b, 1, VDL_CNT_INDEX_CLASS(lane.qp[1].cls, 16 + vdl::kDropDuplicate));
  for (int r = 0; r < 16; r++) drops_before[r] = qp_counter(b, 1, lane.qp[1].qpn, uint32_t(16 + r));
  Frame frame;
  frame.bytes = vdl::build_frame(original);
  b.endpoint[1]->rx_queue.push_back(frame);
  injected = true;
  cover("duplicate_after_invalidate");
  b.world->run(3000);

  expect_lane_state(b, lane, 1, VDL_QPS_RTS);
  expect_lane_state(b, lane, 0, VDL_QPS_RTS);
  if (qp_counter(b, 1, lane.qp[1].qpn, 7) != duplicates + 1)
    VDL_ERROR("b counted %llu duplicates for the replayed WRITE, expected 1",
              (unsigned long long)(qp_counter(b, 1, lane.qp[1].qpn, 7) - duplicates));
  for (int r = 0; r < 16; r++) {
    uint64_t added = qp_counter(b, 1, lane.qp[1].qpn, uint32_t(16 + r)) - drops_before[r];
    uint64_t want = r == vdl::kDropDuplicate ? 1 : 0;
    if (added != want)
      VDL_ERROR("b's slot for QP %u counted %llu drops with reason %d for the replayed WRITE, expected %llu",
                lane.qp[1].qpn, (unsigned long long)added, r, (unsigned long long)want);
  }
  uint64_t class_added = read_counter(b, 1, VDL_CNT_INDEX_CLASS(lane.qp[1].cls, 16 + vdl::kDropDuplicate)) - class_before;
  if (class_added != 1)
    VDL_ERROR("b's class %d counted %llu DUPLICATE drops for the replayed WRITE, expected 1", lane.qp[1].cls,
              (unsigned long long)class_added);
  if (!acks_after) VDL_ERROR("b sent no ACK for the duplicate");
  uint64_t at = 0;
  for (const vdl::Segment& s : region.translate(w.raddr, w.length)) {
    b.board.expect_bytes(1, s.phys, vdl::Bytes(placed.begin() + long(at), placed.begin() + long(at + s.length)));
    at += s.length;
  }

  // The QP keeps working
  bool ok = drive_lanes(b, {&lane}, 2000000);
  if (ok) b.quiesce(2000);
  expect_memory(b, lane.flow, [](size_t) { return true; });
  return ok;
}

// A SEND whose receive WQE is slow to fetch holds back its own QP only
bool test_send_blocking(Bench& b) {
  if (!b.bring_up()) return false;
  Lane slow, other;
  if (!open_lane(b, slow, 5, 9, true) || !open_lane(b, other, 6, 10, true)) return false;
  RtlEndpointBase* responder = b.rtl(1);
  if (!responder) return false;
  vdl::Rng rng = b.world->rng.fork(7);
  size_t count = size_t(b.opt.num("count", 8));
  uint32_t size = uint32_t(b.opt.num("size", 2048));
  uint64_t extra = uint64_t(b.opt.num("fetch_delay", 20000));

  // Buffers: a's sources and b's receive regions
  use_lane(b, slow);
  Flow slow_flow = make_flow(b, 0, 1, rng.fork(1));
  use_lane(b, other);
  Flow other_flow = make_flow(b, 0, 1, rng.fork(2));
  RegionSpec spec;
  spec.index = 3005;
  spec.key = (uint32_t(rng.below(1u << 20)) << 12) | spec.index;
  spec.va = 0x650000000000ull;
  spec.length = uint64_t(size) * (count + 1) * 2;
  spec.rights = VDL_RIGHT_LOCAL_WRITE;
  Buffer sink = write_region(b, 1, spec, true);

  std::map<uint32_t, std::vector<uint64_t>> received;
  b.board.cqe_hook = [&](int side, int, const Cqe& c) {
    if (side == 1 && c.opcode == VDL_COP_RECV) received[c.qpn].push_back(b.world->cycle);
  };
  auto post_pair = [&](const Lane& lane, const Flow& source, size_t index, bool ring_rq) {
    RecvWqe r;
    r.addr = sink.va + (lane.qp[1].qpn == other.qp[1].qpn ? size * (count + 1) : 0) + uint64_t(index) * size;
    r.length = size;
    r.lkey = sink.key;
    uint16_t rq_index = b.host[1]->post_recv(lane.qp[1].qpn, r);
    ExpectedCqe e;
    e.opcode = VDL_COP_RECV;
    e.wqe_index = rq_index;
    e.cq = lane.qp[1].recv_cq;
    e.check_length = true;
    e.byte_len = size;
    b.board.expect(1, lane.qp[1].qpn, true, e);
    b.board.receive_ranges(1, lane.qp[1].qpn, rq_index, sink.translate(r.addr, size));
    if (ring_rq) b.host[1]->ring_rq(lane.qp[1].qpn);
    return r.addr;
  };
  auto send = [&](const Lane& lane, const Flow& source) {
    SendWqe w;
    w.opcode = VDL_WOP_SEND;
    w.length = size;
    w.laddr = source.src.va;
    w.lkey = source.src.key;
    post_one(b, lane, 0, w);
  };

  // The other QP's receive WQEs are posted well ahead; the slow QP's only just before its SEND
  std::vector<uint64_t> other_addresses;
  for (size_t i = 0; i < count; i++) other_addresses.push_back(post_pair(other, other_flow, i, i + 1 == count));
  b.world->run(5000);
  const vdl::QpConfig& c = slow.qp[1];
  responder->slow_reads(c.rq_base, c.rq_base + (32ull << c.rq_log), extra);
  uint64_t slow_address = post_pair(slow, slow_flow, 0, true);
  send(slow, slow_flow);
  b.world->run(uint64_t(b.opt.num("gap", 1000)));
  for (size_t i = 0; i < count; i++) send(other, other_flow);
  cover("send_waiting_for_receive_wqe");

  bool ok = b.world->run_until([&] { return b.board.outstanding_total() == 0; }, 4 * extra + 400000,
                               "every SEND and receive completion");
  if (ok) b.quiesce(2000);
  std::vector<uint64_t>& fast = received[other.qp[1].qpn];
  std::vector<uint64_t>& held = received[slow.qp[1].qpn];
  if (fast.size() != count || held.size() != 1) {
    VDL_ERROR("b completed %zu of %zu SENDs of QP %u and %zu of 1 of QP %u", fast.size(), count, other.qp[1].qpn,
              held.size(), slow.qp[1].qpn);
  } else {
    std::printf("QP %u's last RECV at cycle %llu, QP %u's RECV at cycle %llu\n", other.qp[1].qpn,
                (unsigned long long)fast.back(), slow.qp[1].qpn, (unsigned long long)held.front());
    if (fast.back() > held.front())
      VDL_ERROR("QP %u's SENDs completed only after QP %u's SEND, whose receive WQE took %llu more cycles to read",
                other.qp[1].qpn, slow.qp[1].qpn, (unsigned long long)extra);
  }

  // Every byte arrives
  auto expect_send = [&](const Flow& source, uint64_t address) {
    vdl::Bytes data = source.src.read(b.endpoint[0]->memory(), source.src.va, size);
    uint64_t at = 0;
    for (const vdl::Segment& s : sink.translate(address, size)) {
      b.board.expect_bytes(1, s.phys, vdl::Bytes(data.begin() + long(at), data.begin() + long(at + s.length)));
      at += s.length;
    }
  };
  expect_send(slow_flow, slow_address);
  for (uint64_t address : other_addresses) expect_send(other_flow, address);
  return ok;
}

// A read error on a page list is charged to the QP whose translation needed it
bool test_page_list_error(Bench& b) {
  if (!b.bring_up()) return false;
  Lane victim, bystander;
  if (!open_lane(b, victim, 5, 9, true) || !open_lane(b, bystander, 6, 10, true)) return false;
  RtlEndpointBase* responder = b.rtl(1);
  if (!responder) return false;
  vdl::Rng rng = b.world->rng.fork(7);
  size_t count = size_t(b.opt.num("count", 8));
  uint32_t qa = victim.qp[0].qpn, qb = victim.qp[1].qpn;
  use_lane(b, bystander);
  bystander.flow = make_flow(b, 0, count, rng.fork(1));
  bystander.has_flow = true;
  use_lane(b, victim);
  Flow source = make_flow(b, 0, 1, rng.fork(2));

  // The page list of the victim's target region answers SLVERR
  RegionSpec spec;
  spec.index = 3004;
  spec.key = (uint32_t(rng.below(1u << 20)) << 12) | spec.index;
  spec.va = 0x640000000000ull;
  spec.length = 65536;
  spec.kind = b.opt.str("region", "4k");
  uint64_t list = 0;
  Buffer region = write_region(b, 1, spec, true, {}, &list);
  responder->inject_error(list & ~63ull, (list + 8 * region.pages.size() + 63) & ~63ull, true);
  b.board.allow_error(0, qa);
  b.board.allow_error(1, qb);

  for (int k = 0; k < 3; k++) {
    SendWqe w;
    w.opcode = VDL_WOP_WRITE;
    w.length = 6000;
    w.laddr = source.src.va;
    w.lkey = source.src.key;
    w.raddr = region.va + uint64_t(k) * 8192;
    w.rkey = region.key;
    post_one(b, victim, 0, w);
  }
  cover("page_list_read_error");
  bool ok = drive_lanes(b, {&bystander}, 4000000);
  if (ok) b.quiesce(2000);

  expect_qp(b, 1, qb, VDL_QPS_ERROR, VDL_ST_AXI_ERROR);
  uint32_t err = b.endpoint[1]->reg_read(VDL_REG_ERR_QP);
  if ((err & 0x3FF) != qb) VDL_ERROR("side b ERR_QP %08x names QP %u, expected %u", err, err & 0x3FF, qb);
  uint32_t irq = b.endpoint[1]->reg_read(VDL_REG_IRQ_STATUS);
  if (!(irq & VDL_IRQ_AXI_ERROR)) VDL_ERROR("side b IRQ_STATUS %08x without AXI_ERROR", irq);
  uint32_t qp0 = query_word(b, 1, 0);
  if (qp0 & 0xFF) VDL_ERROR("side b QP 0 reads RES0 %08x after the page-list error of QP %u", qp0, qb);
  expect_lane_state(b, bystander, 0, VDL_QPS_RTS);
  expect_lane_state(b, bystander, 1, VDL_QPS_RTS);
  expect_memory(b, bystander.flow, [](size_t) { return true; });
  return ok;
}

// Region rewrite under traffic: the old page goes to another region, and nothing lands in it
// once the rewrite has completed
bool test_region_rewrite(Bench& b) {
  if (!b.bring_up()) return false;
  Lane lane, bystander;
  if (!open_lane(b, lane, 5, 9, true) || !open_lane(b, bystander, 6, 10, true)) return false;
  vdl::Rng rng = b.world->rng.fork(7);
  size_t count = size_t(b.opt.num("count", 16));
  use_lane(b, bystander);
  bystander.flow = make_flow(b, 0, count, rng.fork(2));
  bystander.has_flow = true;

  RegionSpec spec;
  spec.index = 3002;
  spec.key = (uint32_t(rng.below(1u << 20)) << 12) | spec.index;
  spec.va = 0x620000000000ull;
  spec.length = uint64_t(b.opt.num("region_bytes", 1 << 20));
  spec.kind = b.opt.str("region", "4k");
  Buffer region = write_region(b, 1, spec, true);

  // Source on a, and one WRITE per destination page so every page is written
  uint32_t size = uint32_t(b.opt.num("size", 16384));
  RegionSpec source_spec;
  source_spec.index = 3006;
  source_spec.key = (uint32_t(rng.below(1u << 20)) << 12) | source_spec.index;
  source_spec.va = 0x660000000000ull;
  source_spec.length = size;
  source_spec.rights = VDL_RIGHT_LOCAL_READ;
  Buffer source = write_region(b, 0, source_spec, false);
  for (const vdl::Segment& s : source.translate(source.va, source.length))
    b.endpoint[0]->memory().fill_random(s.phys, s.length, rng.next());
  size_t messages = size_t(spec.length / size);
  size_t sent = 0;

  // With a fresh key the WRITEs that follow fail and the QP errors; with the same key they go on
  // into the new pages and every WRITE completes
  bool same_key = b.opt.num("same_key", 0) != 0;
  if (!same_key) {
    b.board.allow_error(0, lane.qp[0].qpn);
    b.board.allow_error(1, lane.qp[1].qpn);
  }

  uint64_t rewritten_at = UINT64_MAX;
  std::vector<std::pair<uint64_t, uint64_t>> old_pages;
  for (const vdl::Segment& s : region.translate(region.va, region.length)) old_pages.push_back({s.phys, s.phys + s.length});
  int late = 0;
  b.board.write_hook = [&](int side, uint64_t address, uint64_t length) {
    if (side != 1 || b.world->cycle <= rewritten_at) return;
    for (auto& [low, high] : old_pages) {
      if (address < high && low < address + length && late++ < 4)
        VDL_ERROR("b wrote %llu bytes at %#llx in an old page of the rewritten region, %llu cycles after the "
                  "rewrite completed",
                  (unsigned long long)length, (unsigned long long)address,
                  (unsigned long long)(b.world->cycle - rewritten_at));
    }
  };

  uint32_t qa = lane.qp[0].qpn;
  auto post_writes = [&] {
    while (sent < messages && b.host[0]->sq_space(qa) > 0) {
      SendWqe w;
      w.opcode = VDL_WOP_WRITE;
      w.length = size;
      w.laddr = source.va;
      w.lkey = source.key;
      w.raddr = region.va + sent * size;
      w.rkey = region.key;
      post_one(b, lane, 0, w);
      sent++;
    }
  };

  // Rewrite once half of the WRITEs have completed, with new pages
  size_t rewrite_after = size_t(b.opt.num("rewrite_after", int64_t(messages / 2)));
  bool done = false;
  bool ok = drive_lanes(b, {&bystander}, 6000000, [&] {
    post_writes();
    if (done || sent < messages || b.board.outstanding(0, qa, false) > messages - rewrite_after) return;
    done = true;
    b.world->run(uint64_t(b.opt.num("rewrite_delay", 200)));
    RegionSpec fresh = spec;
    if (!same_key) fresh.key = spec.key ^ (1u << 12);
    write_region(b, 1, fresh, true);
    rewritten_at = b.world->cycle;
    revoke_region(b, 1, region);
    RegionSpec other;
    other.index = 3003;
    other.key = (uint32_t(rng.below(1u << 20)) << 12) | other.index;
    other.va = 0x630000000000ull;
    other.length = region.page_size();
    other.kind = spec.kind;
    write_region(b, 1, other, false, {region.pages.at(region.pages.size() / 2)});
    cover("region_rewrite_under_traffic");
  });
  if (ok) b.quiesce(4000);
  if (!done) VDL_ERROR("the region was never rewritten");
  std::printf("rewrite completed at cycle %llu; QP %u RES0 %08x, QP %u RES0 %08x\n", (unsigned long long)rewritten_at,
              lane.qp[0].qpn, query_word(b, 0, lane.qp[0].qpn), lane.qp[1].qpn, query_word(b, 1, lane.qp[1].qpn));
  expect_memory(b, bystander.flow, [](size_t) { return true; });
  return ok;
}

// A QP sent to ERROR in mid-traffic with DMA reads and pool blocks outstanding, then reset and reused
bool test_qp_error(Bench& b) {
  if (!b.bring_up()) return false;
  Lane victim, bystander;
  if (!open_lane(b, victim, 5, 9, true) || !open_lane(b, bystander, 6, 10, true)) return false;
  std::string via = b.opt.str("via", "command");
  int side = int(b.opt.num("side", 1));
  size_t count = size_t(b.opt.num("count", 16));
  vdl::Rng rng = b.world->rng.fork(7);
  uint32_t qpn[2] = {victim.qp[0].qpn, victim.qp[1].qpn};

  use_lane(b, victim);
  victim.flow = make_flow(b, 0, count, rng.fork(1));
  victim.has_flow = true;
  Lane victim_ba = victim;
  victim_ba.flow = make_flow(b, 1, count, rng.fork(2));
  use_lane(b, bystander);
  bystander.flow = make_flow(b, 0, count, rng.fork(3));
  bystander.has_flow = true;
  Lane bystander_ba = bystander;
  bystander_ba.flow = make_flow(b, 1, count, rng.fork(4));
  for (int s = 0; s < 2; s++) {
    b.board.allow_error(s, qpn[s]);
    b.board.allow_pending_receives(s, qpn[s]);
  }

  // Completions: each WQE once (the scoreboard), and flushed WQEs posted after the error with
  // their own opcode and length
  std::map<uint64_t, std::pair<uint8_t, uint32_t>> late_wqes;
  int late_seen = 0;
  b.board.cqe_hook = [&](int s, int, const Cqe& c) {
    auto it = late_wqes.find(uint64_t(s) << 32 | uint64_t(c.qpn) << 16 | c.wqe_index);
    if (it == late_wqes.end() || c.opcode >= 4) return;
    late_seen++;
    if (c.status != VDL_ST_FLUSH || c.opcode != it->second.first || c.byte_len != it->second.second)
      VDL_ERROR("side %d QP %u WQE %u flushed as opcode %u length %u status %u, expected opcode %u length %u "
                "status FLUSH",
                s, c.qpn, c.wqe_index, c.opcode, c.byte_len, c.status, it->second.first, it->second.second);
    late_wqes.erase(it);
  };

  // No placement write of the failed QP is requested once its error is visible. A burst whose AW
  // came before that may still land later, so each beat is judged by its burst's AW cycle.
  uint64_t visible_at[2] = {UINT64_MAX, UINT64_MAX};
  std::vector<std::pair<uint64_t, uint64_t>> targets[2];
  auto target = [&](int s, const Buffer& buf) {
    for (const vdl::Segment& g : buf.translate(buf.va, buf.length)) targets[s].push_back({g.phys, g.phys + g.length});
  };
  target(1, victim.flow.dst);
  target(0, victim.flow.sink);
  target(0, victim_ba.flow.dst);
  target(1, victim_ba.flow.sink);
  int late = 0, landed_late = 0;
  b.board.requested_write_hook = [&](int s, uint64_t address, uint64_t length, uint64_t requested_at) {
    if (b.world->cycle < visible_at[s]) return;
    for (auto& [low, high] : targets[s]) {
      if (address >= high || low >= address + length) continue;
      if (requested_at < visible_at[s]) {
        if (!landed_late++) cover("qp_error_write_requested_before_lands_after");
      } else if (late++ < 4) {
        VDL_ERROR("side %d placed %llu bytes at %#llx for QP %u with AW %llu cycles after its error was visible",
                  s, (unsigned long long)length, (unsigned long long)address, qpn[s],
                  (unsigned long long)(requested_at - visible_at[s]));
      }
    }
  };

  // Error once a quarter of the victim's WQEs have completed
  size_t trigger = count - count / 4;
  bool failed = false, bad_posted = false;
  uint64_t second_at = UINT64_MAX;
  auto step = [&] {
    if (!failed && victim.flow.done() && b.board.outstanding(0, qpn[0], false) <= trigger) {
      failed = true;
      if (via == "command") {
        b.host[side]->modify_state(qpn[side], VDL_QPS_ERROR);
        visible_at[side] = b.world->cycle;
        second_at = b.world->cycle + 500;
        cover("qp_error_by_command");
      } else if (!bad_posted) {
        // A WRITE with a wrong remote key: b NAKs it and a fails with reads still outstanding
        SendWqe w;
        w.opcode = VDL_WOP_WRITE;
        w.length = 2048;
        w.laddr = victim.flow.src.va;
        w.lkey = victim.flow.src.key;
        w.raddr = victim.flow.dst.va;
        w.rkey = victim.flow.dst.key ^ (1u << 12);
        post_one(b, victim, 0, w);
        bad_posted = true;
        cover("qp_error_by_nak");
      }
    }
    for (int s = 0; s < 2; s++) {
      if (via != "nak" || !bad_posted || visible_at[s] != UINT64_MAX || b.world->cycle % 512 >= 64) continue;
      if ((query_word(b, s, qpn[s]) & 7) == VDL_QPS_ERROR) visible_at[s] = b.world->cycle;
    }
    if (b.world->cycle >= second_at) {
      second_at = UINT64_MAX;
      b.host[1 - side]->modify_state(qpn[1 - side], VDL_QPS_ERROR);
      visible_at[1 - side] = b.world->cycle;
    }
    // WQEs posted into the failed QP never start
    if (failed && visible_at[0] != UINT64_MAX && late_wqes.empty() && !late_seen) {
      static const uint8_t completion[] = {VDL_COP_SEND, VDL_COP_WRITE, VDL_COP_WRITE_IMM, VDL_COP_READ};
      for (int k = 0; k < 3 && b.host[0]->sq_space(qpn[0]) > 0; k++) {
        SendWqe w;
        w.opcode = k == 2 ? VDL_WOP_READ : VDL_WOP_WRITE;
        w.length = uint32_t(1000 + 777 * k);
        w.laddr = victim.flow.src.va;
        w.lkey = victim.flow.src.key;
        w.raddr = victim.flow.dst.va;
        w.rkey = victim.flow.dst.key;
        uint16_t index = post_one(b, victim, 0, w);
        late_wqes[uint64_t(qpn[0]) << 16 | index] = {completion[w.opcode], w.length};
      }
    }
  };
  bool ok = drive_lanes(b, {&victim, &victim_ba, &bystander, &bystander_ba}, 6000000, step);
  if (!failed) VDL_ERROR("the victim QP was never sent to ERROR");
  if (!late_wqes.empty()) VDL_ERROR("%zu WQEs posted after the error never completed", late_wqes.size());

  // Both sides show the cause of their own move to ERROR
  if (ok) {
    int cause = via == "command" ? int(VDL_ST_HOST_REQUEST) : int(VDL_ST_REMOTE_ACCESS);
    for (int s = 0; s < 2; s++) expect_qp(b, s, qpn[s], VDL_QPS_ERROR, cause);
  }

  // Both sides drain, go back to RESET and carry a clean second round on the same QPNs
  for (int s = 0; s < 2 && ok; s++) {
    if ((query_word(b, s, qpn[s]) & 7) != VDL_QPS_ERROR) b.host[s]->modify_state(qpn[s], VDL_QPS_ERROR);
    if (!wait_drained(b, s, qpn[s])) ok = false;
  }

  // Every pool block is back: the snapshot of each drained QP holds none
  for (int s = 0; s < 2 && ok; s++) {
    TapDriver tap(b, s);
    tap.reset_by_tms();
    tap.request_snapshot(qpn[s]);
    tap.idle(100);
    SnapExpect drained;
    drained.add(kState, VDL_QPS_ERROR);
    drained.add(kDrained, 1);
    drained.add(kBlockValid, 0);
    check_snapshot(tap.read_snapshot(), drained, "side " + std::to_string(s) + " drained QP " + std::to_string(qpn[s]));
  }
  for (int s = 0; s < 2 && ok; s++) {
    if (b.host[s]->modify_state(qpn[s], VDL_QPS_RESET) != VDL_CST_OK) ok = false;
  }
  expect_memory(b, victim.flow, [](size_t) { return false; });
  expect_memory(b, victim_ba.flow, [](size_t) { return false; });
  if (landed_late)
    std::printf("%d beats of the failed QP landed after its error was visible, requested before\n", landed_late);
  if (!ok) return false;
  b.board.requested_write_hook = nullptr;
  for (int s = 0; s < 2; s++) b.board.reopen(s, qpn[s]);
  if (!reopen_lane(b, victim, 0x5000, 0x7000)) return false;
  cover("qp_reused_after_error");
  use_lane(b, victim);
  Lane again = victim;
  again.flow = make_flow(b, 0, count, rng.fork(5));
  again.has_flow = true;
  Lane again_ba = victim;
  again_ba.flow = make_flow(b, 1, count, rng.fork(6));
  again_ba.has_flow = true;
  ok = drive_lanes(b, {&again, &again_ba}, 4000000);
  if (ok) b.quiesce(2000);
  expect_memory(b, again.flow, [](size_t) { return true; });
  expect_memory(b, again_ba.flow, [](size_t) { return true; });
  expect_memory(b, bystander.flow, [](size_t) { return true; });
  expect_memory(b, bystander_ba.flow, [](size_t) { return true; });
  expect_lane_state(b, victim, 0, VDL_QPS_RTS);
  expect_lane_state(b, victim, 1, VDL_QPS_RTS);
  return ok;
}

// MODIFY_QP: every group in every state, each state transition and values out of range, with the
// reference model deciding the status and result words
struct ModifyCase {
  std::string name;
  std::map<int, uint32_t> args;
};

std::map<int, uint32_t> full_setup(uint32_t qpn, const vdl::QpConfig& c) {
  return {
      {VDL_MQ_ARG_QPN, qpn},
      {VDL_MQ_ARG_MASK, VDL_MQ_STATE | VDL_MQ_PATH | VDL_MQ_SQ | VDL_MQ_RQ | VDL_MQ_BASIC | VDL_MQ_LOSS | VDL_MQ_ACK |
                            VDL_MQ_PSN},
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
      {VDL_MQ_ARG_LOSS, VDL_MQ_LOSS_WORD(c.loss_mode, c.dupack_threshold, c.retry_limit, c.rnr_limit, c.rnr_delay)},
      {VDL_MQ_ARG_ACK, VDL_MQ_ACK_WORD(c.ack_count, c.ack_time)},
      {VDL_MQ_ARG_SEND_PSN, c.send_psn},
      {VDL_MQ_ARG_RECV_PSN, c.recv_psn},
  };
}

// The same command on the RTL and on a standalone model; every command clears the staging words first
vdl::CommandResult model_command(vdl::Model& model, uint32_t code, const std::map<int, uint32_t>& args) {
  for (int i = 0; i < VDL_CMD_NUM_ARG; i++) model.reg_write(VDL_REG_CMD_ARG(i), 0);
  for (auto& [index, value] : args) model.reg_write(VDL_REG_CMD_ARG(index), value);
  model.reg_write(VDL_REG_CMD, code);
  vdl::CommandResult r;
  r.status = model.reg_read(VDL_REG_CMD_STATUS) & 15;
  for (int i = 0; i < 5; i++) r.results[i] = model.reg_read(VDL_REG_CMD_RES(i));
  return r;
}

// The drained flag is specified for a QP in ERROR only, and right after a move to ERROR it depends
// on how soon the flush ends, so MODIFY_QP results leave it out
bool same_result(const vdl::CommandResult& want, const vdl::CommandResult& got, bool query) {
  bool same = want.status == got.status;
  uint32_t mask = query && (want.results[0] & 7) == VDL_QPS_ERROR ? ~0u : ~(1u << 8);
  same &= (want.results[0] & mask) == (got.results[0] & mask);
  for (int i = 1; i < 5; i++) same &= want.results[i] == got.results[i];
  return same;
}

vdl::CommandResult rtl_command(Bench& b, uint32_t code, const std::map<int, uint32_t>& args) {
  std::map<int, uint32_t> all;
  for (int i = 0; i < VDL_CMD_NUM_ARG; i++) all[i] = 0;
  for (auto& [index, value] : args) all[index] = value;
  return b.host[0]->command(code, all);
}

bool test_modify_qp(Bench& b) {
  if (!b.bring_up()) return false;
  Lane lane;
  if (!open_lane(b, lane, 5, 9, true)) return false;
  vdl::Memory scratch(b.seed);
  vdl::Model model(scratch, b.seed);
  vdl::QpConfig base = lane.qp[0];
  base.sq_base = 0x00800000;
  base.rq_base = 0x00900000;

  // Changed values per group, all in range
  std::vector<ModifyCase> groups = {
      {"path", {{VDL_MQ_ARG_MASK, VDL_MQ_PATH}, {VDL_MQ_ARG_DMAC_LO, 0x11223344}, {VDL_MQ_ARG_DMAC_HI, 0x5566},
                {VDL_MQ_ARG_DEST_IP, 0x0A0000FE}, {VDL_MQ_ARG_SRC_PORT, 0xC123}, {VDL_MQ_ARG_REMOTE_QPN, 77}}},
      {"sq", {{VDL_MQ_ARG_MASK, VDL_MQ_SQ}, {VDL_MQ_ARG_SQ_BASE_LO, 0x00A00000}, {VDL_MQ_ARG_SQ_LOG, 3}}},
      {"rq", {{VDL_MQ_ARG_MASK, VDL_MQ_RQ}, {VDL_MQ_ARG_RQ_BASE_LO, 0x00B00000}, {VDL_MQ_ARG_RQ_LOG, 5}}},
      {"basic", {{VDL_MQ_ARG_MASK, VDL_MQ_BASIC}, {VDL_MQ_ARG_BASIC, VDL_MQ_BASIC_WORD(2, 3, 1, 0, 1)},
                 {VDL_MQ_ARG_PD, 9}}},
      {"loss", {{VDL_MQ_ARG_MASK, VDL_MQ_LOSS}, {VDL_MQ_ARG_LOSS, VDL_MQ_LOSS_WORD(2, 5, 3, 4, 20)}}},
      {"ack", {{VDL_MQ_ARG_MASK, VDL_MQ_ACK}, {VDL_MQ_ARG_ACK, VDL_MQ_ACK_WORD(9, 7)}}},
      {"psn", {{VDL_MQ_ARG_MASK, VDL_MQ_PSN}, {VDL_MQ_ARG_SEND_PSN, 0xABCDE}, {VDL_MQ_ARG_RECV_PSN, 0x12345}}},
      {"mtu_5", {{VDL_MQ_ARG_MASK, VDL_MQ_BASIC}, {VDL_MQ_ARG_BASIC, VDL_MQ_BASIC_WORD(5, 0, 0, 1, 2)}}},
      {"pool_cap_3", {{VDL_MQ_ARG_MASK, VDL_MQ_BASIC}, {VDL_MQ_ARG_BASIC, VDL_MQ_BASIC_WORD(4, 0, 0, 1, 3)}}},
      {"sq_log_0", {{VDL_MQ_ARG_MASK, VDL_MQ_SQ}, {VDL_MQ_ARG_SQ_LOG, 0}}},
      {"rq_log_13", {{VDL_MQ_ARG_MASK, VDL_MQ_RQ}, {VDL_MQ_ARG_RQ_LOG, 13}}},
      {"dupack_0", {{VDL_MQ_ARG_MASK, VDL_MQ_LOSS}, {VDL_MQ_ARG_LOSS, VDL_MQ_LOSS_WORD(0, 0, 3, 3, 10)}}},
      {"loss_mode_3", {{VDL_MQ_ARG_MASK, VDL_MQ_LOSS}, {VDL_MQ_ARG_LOSS, VDL_MQ_LOSS_WORD(3, 3, 3, 3, 10)}}},
      {"ack_count_0", {{VDL_MQ_ARG_MASK, VDL_MQ_ACK}, {VDL_MQ_ARG_ACK, VDL_MQ_ACK_WORD(0, 7)}}},
      {"ack_count_17", {{VDL_MQ_ARG_MASK, VDL_MQ_ACK}, {VDL_MQ_ARG_ACK, VDL_MQ_ACK_WORD(17, 7)}}},
      {"state_and_basic", {{VDL_MQ_ARG_MASK, VDL_MQ_STATE | VDL_MQ_BASIC}, {VDL_MQ_ARG_STATE, VDL_QPS_ERROR},
                           {VDL_MQ_ARG_BASIC, VDL_MQ_BASIC_WORD(1, 0, 0, 1, 2)}}},
  };
  for (uint32_t target = 0; target < 8; target++)
    groups.push_back({"to_state_" + std::to_string(target),
                      {{VDL_MQ_ARG_MASK, VDL_MQ_STATE}, {VDL_MQ_ARG_STATE, target}}});

  // Each case on a fresh QP brought to the start state on both the RTL and the model
  static const char* states[] = {"RESET", "INIT", "RTR", "RTS", "ERROR"};
  uint32_t qpn = 100;
  int mismatches = 0;
  for (uint32_t start = 0; start < 5; start++) {
    for (const ModifyCase& c : groups) {
      qpn++;
      std::vector<std::map<int, uint32_t>> path;
      if (start >= 1) path.push_back(full_setup(qpn, base));
      for (uint32_t s = 2; s <= std::min<uint32_t>(start, 3); s++)
        path.push_back({{VDL_MQ_ARG_QPN, qpn}, {VDL_MQ_ARG_MASK, VDL_MQ_STATE}, {VDL_MQ_ARG_STATE, s}});
      if (start == 4)
        path.push_back({{VDL_MQ_ARG_QPN, qpn}, {VDL_MQ_ARG_MASK, VDL_MQ_STATE}, {VDL_MQ_ARG_STATE, VDL_QPS_ERROR}});
      for (auto& step : path) {
        vdl::CommandResult want = model_command(model, VDL_CMD_MODIFY_QP, step);
        vdl::CommandResult got = rtl_command(b, VDL_CMD_MODIFY_QP, step);
        if (want.status != VDL_CST_OK) VDL_ERROR("model refused the set-up of QP %u (status %u)", qpn, want.status);
        if (got.status != VDL_CST_OK) VDL_ERROR("RTL refused the set-up of QP %u (status %u)", qpn, got.status);
      }
      // A QP in ERROR with nothing posted drains at once
      if (start == 4) wait_drained(b, 0, qpn);
      std::map<int, uint32_t> args = c.args;
      args[VDL_MQ_ARG_QPN] = qpn;
      vdl::CommandResult want = model_command(model, VDL_CMD_MODIFY_QP, args);
      vdl::CommandResult got = rtl_command(b, VDL_CMD_MODIFY_QP, args);
      cover("modify_" + std::string(states[start]) + "_" + (want.status ? "refused" : "done"));
      if (!same_result(want, got, false) && mismatches++ < 20) {
        VDL_ERROR("MODIFY_QP %s in %s: status %u RES0-4 %08x %08x %08x %08x %08x, model %u %08x %08x %08x %08x %08x",
                  c.name.c_str(), states[start], got.status, got.results[0], got.results[1], got.results[2],
                  got.results[3], got.results[4], want.status, want.results[0], want.results[1], want.results[2],
                  want.results[3], want.results[4]);
      }
      // A refused command changes nothing: a query reads as before
      vdl::CommandResult q_want = model_command(model, VDL_CMD_QUERY_QP, {{0, qpn}});
      vdl::CommandResult q_got = rtl_command(b, VDL_CMD_QUERY_QP, {{0, qpn}});
      if (!same_result(q_want, q_got, true) && mismatches++ < 20)
        VDL_ERROR("QUERY_QP after MODIFY_QP %s in %s: RES0-4 %08x %08x %08x %08x %08x, model %08x %08x %08x %08x %08x",
                  c.name.c_str(), states[start], q_got.results[0], q_got.results[1], q_got.results[2],
                  q_got.results[3], q_got.results[4], q_want.results[0], q_want.results[1], q_want.results[2],
                  q_want.results[3], q_want.results[4]);
    }
  }
  if (mismatches > 20) VDL_ERROR("%d MODIFY_QP or QUERY_QP mismatches in all", mismatches);

  // Under lossy traffic: loss mode changes in RTS are taken, BASIC changes are refused, and no data is lost
  vdl::Rng rng = b.world->rng.fork(7);
  use_lane(b, lane);
  lane.flow = make_flow(b, 0, size_t(b.opt.num("count", 16)), rng.fork(1));
  lane.has_flow = true;
  Lane back = lane;
  back.flow = make_flow(b, 1, size_t(b.opt.num("count", 16)), rng.fork(2));
  uint64_t next_change = b.world->cycle + 3000;
  int mode = 0;
  bool ok = drive_lanes(b, {&lane, &back}, 6000000, [&] {
    if (b.world->cycle < next_change) return;
    next_change = b.world->cycle + uint64_t(b.opt.num("change_every", 6000));
    mode = (mode + 1) % 3;
    int side = mode & 1;
    const vdl::QpConfig& c = lane.qp[side];
    vdl::CommandResult loss = b.host[side]->command(
        VDL_CMD_MODIFY_QP, {{VDL_MQ_ARG_QPN, c.qpn},
                            {VDL_MQ_ARG_MASK, VDL_MQ_LOSS},
                            {VDL_MQ_ARG_LOSS, VDL_MQ_LOSS_WORD(mode, 1 + mode, c.retry_limit, c.rnr_limit, c.rnr_delay)}});
    if (loss.status != VDL_CST_OK) VDL_ERROR("LOSS change in RTS returned status %u", loss.status);
    vdl::CommandResult basic = b.host[side]->command(
        VDL_CMD_MODIFY_QP, {{VDL_MQ_ARG_QPN, c.qpn},
                            {VDL_MQ_ARG_MASK, VDL_MQ_BASIC},
                            {VDL_MQ_ARG_BASIC, VDL_MQ_BASIC_WORD(1, c.cls, c.send_cq, c.recv_cq, c.pool_cap)}});
    if (basic.status != VDL_CST_BAD_FIELD) VDL_ERROR("MTU change in RTS returned status %u, expected BAD_FIELD", basic.status);
    cover("modify_loss_under_traffic");
  });
  if (ok) b.quiesce(2000);
  expect_memory(b, lane.flow, [](size_t) { return true; });
  expect_memory(b, back.flow, [](size_t) { return true; });
  expect_lane_state(b, lane, 0, VDL_QPS_RTS);
  expect_lane_state(b, lane, 1, VDL_QPS_RTS);
  return ok;
}

// Counters read through CNT_INDEX against counts taken from the frames at the ports
struct Tally {
  std::map<uint32_t, uint64_t> acks, naks, retx;  // by local QPN of the sender
  std::map<int, uint64_t> class_acks, class_retx;
  std::map<int, uint64_t> class_sent, class_sent_bytes, class_received, class_received_bytes;
};

uint64_t read_counter(Bench& b, int side, uint32_t index) {
  Endpoint& e = *b.endpoint[side];
  e.reg_write(VDL_REG_CNT_INDEX, index);
  uint64_t low = e.reg_read(VDL_REG_CNT_LO);
  return low | uint64_t(e.reg_read(VDL_REG_CNT_HI)) << 32;
}

// A good frame for b, spoiled for one drop reason
vdl::Bytes spoiled_frame(Bench& b, const Lane& lane, int reason, uint32_t psn) {
  vdl::Packet k;
  k.dst_mac = b.host_config[1].mac;
  k.src_mac = b.host_config[0].mac;
  k.src_ip = b.host_config[0].ip;
  k.dst_ip = b.host_config[1].ip;
  k.src_port = lane.qp[0].src_port;
  k.dst_port = b.host_config[1].udp_port;
  k.tos = uint8_t(lane.qp[0].cls * 32 + 2);
  k.opcode = vdl::kWriteOnly;
  k.qpn = lane.qp[1].qpn;
  k.psn = psn;
  k.msg_len = 0;
  if (reason == vdl::kDropMac) k.dst_mac ^= 0x10;
  if (reason == vdl::kDropUdpPort) k.dst_port ^= 1;
  if (reason == vdl::kDropQpn) k.qpn = 1500;
  if (reason == vdl::kDropQpState) k.qpn = 7;  // never set up, so in RESET
  if (reason == vdl::kDropOpcode) k.opcode = 0x1F;
  if (reason == vdl::kDropOutside) k.psn = vdl::psn_add(psn, 1000);
  vdl::Bytes frame = vdl::build_frame(k, reason == vdl::kDropCrc);
  if (reason == vdl::kDropEtherType) frame[12] = 0x86;
  if (reason == vdl::kDropIpChecksum) frame[24] ^= 0x5A;
  if (reason == vdl::kDropIpHeader) {
    frame[30] ^= 1;  // destination IP, with the checksum fixed up
    frame[24] = frame[25] = 0;
    uint16_t sum = vdl::ipv4_checksum(frame.data() + vdl::kIpOffset);
    frame[24] = uint8_t(sum >> 8);
    frame[25] = uint8_t(sum);
  }
  return frame;
}

bool test_counters(Bench& b) {
  if (!b.bring_up()) return false;
  Lane lanes[2];
  if (!open_lane(b, lanes[0], 5, 9, true) || !open_lane(b, lanes[1], 40, 50, false, 1)) return false;
  vdl::Rng rng = b.world->rng.fork(7);
  size_t count = size_t(b.opt.num("count", 12));
  Lane backs[2];
  for (int l = 0; l < 2; l++) {
    use_lane(b, lanes[l]);
    lanes[l].flow = make_flow(b, 0, count, rng.fork(1 + uint64_t(l)));
    lanes[l].has_flow = true;
    backs[l] = lanes[l];
    backs[l].flow = make_flow(b, 1, count, rng.fork(3 + uint64_t(l)));
  }

  // Slot 40 counts QP 40 from reset; slot 5 is moved to QP 50 in mid-run
  std::map<uint32_t, int> cls;
  for (int l = 0; l < 2; l++)
    for (int s = 0; s < 2; s++) cls[uint32_t(s) << 16 | lanes[l].qp[s].qpn] = lanes[l].qp[s].cls;
  Tally tally[2];
  std::map<uint32_t, uint32_t> local_of[2];
  for (int l = 0; l < 2; l++)
    for (int s = 0; s < 2; s++) local_of[s][lanes[l].qp[1 - s].qpn] = lanes[l].qp[s].qpn;
  b.board.tx_hook = [&](int side, const vdl::Packet& k, uint64_t) {
    auto it = local_of[side].find(k.qpn);
    if (it == local_of[side].end()) return;
    uint32_t qpn = it->second;
    int c = cls[uint32_t(side) << 16 | qpn];
    if (k.opcode == vdl::kAck) {
      tally[side].acks[qpn]++;
      tally[side].class_acks[c]++;
    }
    if (k.opcode == vdl::kNak) tally[side].naks[qpn]++;
    if (vdl::is_request(k.opcode) && (k.flags & vdl::kFlagRetx)) {
      tally[side].retx[qpn]++;
      tally[side].class_retx[c]++;
    }
    if (!vdl::is_ack_or_nak(k.opcode)) {
      tally[side].class_sent[c]++;
      tally[side].class_sent_bytes[c] += uint64_t(vdl::kMinFrame) + k.payload.size();
    }
  };

  // Every frame that reaches a QP of the lanes counts as received, ACKs, NAKs and duplicates included
  bool receiving = true;
  b.board.rx_hook = [&](int side, const vdl::Packet& k, uint64_t) {
    auto it = cls.find(uint32_t(side) << 16 | k.qpn);
    if (!receiving || it == cls.end()) return;
    tally[side].class_received[it->second]++;
    tally[side].class_received_bytes[it->second] += uint64_t(vdl::kMinFrame) + k.payload.size();
  };

  // Baselines, then traffic with a reselection half way
  uint64_t class_acks_start[2][8], class_retx_start[2][8], class_drops_start[8][16];
  for (int s = 0; s < 2; s++)
    for (int c = 0; c < 8; c++) {
      class_acks_start[s][c] = read_counter(b, s, VDL_CNT_INDEX_CLASS(c, 10));
      class_retx_start[s][c] = 0;
      for (int e = 2; e <= 5; e++) class_retx_start[s][c] += read_counter(b, s, VDL_CNT_INDEX_CLASS(c, e));
    }
  for (int c = 0; c < 8; c++)
    for (int r = 0; r < 16; r++) class_drops_start[c][r] = read_counter(b, 1, VDL_CNT_INDEX_CLASS(c, 16 + r));
  static const uint32_t packet_events[4] = {0, 1, 32, 33};
  uint64_t packets_start[2][2][4];
  for (int s = 0; s < 2; s++)
    for (int c = 0; c < 2; c++)
      for (int e = 0; e < 4; e++) packets_start[s][c][e] = read_counter(b, s, VDL_CNT_INDEX_CLASS(c, packet_events[e]));
  uint64_t slot0_drops_start[16];
  for (int r = 0; r < 16; r++) slot0_drops_start[r] = read_counter(b, 1, VDL_CNT_INDEX_QP(0, 16 + r));
  uint64_t slot40_start[2] = {read_counter(b, 0, VDL_CNT_INDEX_QP(40, 10)), read_counter(b, 0, VDL_CNT_INDEX_QP(40, 11))};

  // QP 50 is idle while slot 5 moves to it, so no event of it is in flight at the switch
  bool reselected = false;
  uint64_t slot5_base = 0, tally50_base = 0;
  bool ok = drive_lanes(b, {&lanes[0], &backs[0]}, 6000000, [&] {
    if (reselected || b.board.outstanding(0, lanes[0].qp[0].qpn, false) > count / 2) return;
    reselected = true;
    b.endpoint[1]->reg_write(VDL_REG_CNT_QP_SEL(5), 50);
    if (b.endpoint[1]->reg_read(VDL_REG_CNT_QP_SEL(5)) != 50) VDL_ERROR("CNT_QP_SEL(5) does not read back 50");
    slot5_base = read_counter(b, 1, VDL_CNT_INDEX_QP(5, 10));
    tally50_base = tally[1].acks[50];
    cover("counter_reselect");
  });
  ok = ok && drive_lanes(b, {&lanes[1], &backs[1]}, 6000000);
  if (ok) b.quiesce(3000);

  // Packets and bytes per class: data frames, READ requests and responses sent, every frame received
  receiving = false;
  static const char* const packet_names[4] = {"packets sent", "packets received", "bytes sent", "bytes received"};
  for (int s = 0; s < 2; s++)
    for (int c = 0; c < 2; c++) {
      uint64_t want[4] = {tally[s].class_sent[c], tally[s].class_received[c], tally[s].class_sent_bytes[c],
                          tally[s].class_received_bytes[c]};
      for (int e = 0; e < 4; e++) {
        uint64_t seen = read_counter(b, s, VDL_CNT_INDEX_CLASS(c, packet_events[e])) - packets_start[s][c][e];
        if (seen != want[e])
          VDL_ERROR("side %d class %d counted %llu %s, %llu at the port", s, c, (unsigned long long)seen,
                    packet_names[e], (unsigned long long)want[e]);
      }
      std::printf("side %d class %d: %llu packets and %llu bytes sent, %llu packets and %llu bytes received, as at "
                  "the port\n",
                  s, c, (unsigned long long)want[0], (unsigned long long)want[2], (unsigned long long)want[1],
                  (unsigned long long)want[3]);
    }

  // Frames spoiled for each reason a test can cause, into b's receive MAC
  static const int reasons[] = {vdl::kDropMac,     vdl::kDropEtherType, vdl::kDropIpHeader,
                                vdl::kDropIpChecksum, vdl::kDropUdpPort, vdl::kDropCrc,
                                vdl::kDropOpcode,  vdl::kDropQpn,       vdl::kDropOutside,
                                vdl::kDropQpState};
  uint64_t ecn_start[8];
  for (int c = 0; c < 8; c++) ecn_start[c] = read_counter(b, 1, VDL_CNT_INDEX_CLASS(c, 8));
  int per_reason = int(b.opt.num("spoiled", 3));
  for (int reason : reasons)
    for (int k = 0; k < per_reason; k++) {
      Frame f;
      f.bytes = spoiled_frame(b, lanes[1], reason, lanes[1].qp[1].recv_psn);
      b.endpoint[1]->rx_queue.push_back(f);
    }
  Frame fcs;
  fcs.bytes = spoiled_frame(b, lanes[1], -1, lanes[1].qp[1].recv_psn);
  fcs.bad_fcs = true;
  for (int k = 0; k < per_reason; k++) b.endpoint[1]->rx_queue.push_back(fcs);

  // Good but old frames marked CE, the only CE marks of the run
  Frame marked;
  marked.bytes = spoiled_frame(b, lanes[1], -1, lanes[1].qp[1].recv_psn);
  marked.bytes[15] |= 3;
  marked.bytes[24] = marked.bytes[25] = 0;
  uint16_t sum = vdl::ipv4_checksum(marked.bytes.data() + vdl::kIpOffset);
  marked.bytes[24] = uint8_t(sum >> 8);
  marked.bytes[25] = uint8_t(sum);
  for (int k = 0; k < per_reason; k++) b.endpoint[1]->rx_queue.push_back(marked);
  b.world->run(4000);
  for (int c = 0; c < 8; c++) {
    uint64_t marks = read_counter(b, 1, VDL_CNT_INDEX_CLASS(c, 8)) - ecn_start[c];
    uint64_t want = c == lanes[1].qp[1].cls ? uint64_t(per_reason) : 0;
    if (marks != want)
      VDL_ERROR("side b class %d counted %llu ECN CE marks, expected %llu", c, (unsigned long long)marks,
                (unsigned long long)want);
  }

  // Per class: ACKs sent and retransmissions by any cause
  for (int s = 0; s < 2; s++)
    for (int c = 0; c < 2; c++) {
      uint64_t acks = read_counter(b, s, VDL_CNT_INDEX_CLASS(c, 10)) - class_acks_start[s][c];
      uint64_t retx = 0;
      for (int e = 2; e <= 5; e++) retx += read_counter(b, s, VDL_CNT_INDEX_CLASS(c, e));
      retx -= class_retx_start[s][c];
      std::printf("side %d class %d: %llu ACKs and %llu retransmissions counted (%llu timeouts), %llu and %llu left "
                  "the port\n",
                  s, c, (unsigned long long)acks, (unsigned long long)retx,
                  (unsigned long long)read_counter(b, s, VDL_CNT_INDEX_CLASS(c, 6)),
                  (unsigned long long)tally[s].class_acks[c], (unsigned long long)tally[s].class_retx[c]);
      if (acks != tally[s].class_acks[c])
        VDL_ERROR("side %d class %d counted %llu ACKs sent, %llu left the port", s, c, (unsigned long long)acks,
                  (unsigned long long)tally[s].class_acks[c]);
      if (retx != tally[s].class_retx[c])
        VDL_ERROR("side %d class %d counted %llu retransmissions, %llu left the port with RETX", s, c,
                  (unsigned long long)retx, (unsigned long long)tally[s].class_retx[c]);
    }

  // Per selected QP: slot 40 from reset, slot 5 since it was moved to QP 50
  uint64_t acks40 = read_counter(b, 0, VDL_CNT_INDEX_QP(40, 10)) - slot40_start[0];
  uint64_t naks40 = read_counter(b, 0, VDL_CNT_INDEX_QP(40, 11)) - slot40_start[1];
  std::printf("side a slot 40: %llu ACKs and %llu NAKs counted, %llu and %llu left the port\n",
              (unsigned long long)acks40, (unsigned long long)naks40, (unsigned long long)tally[0].acks[40],
              (unsigned long long)tally[0].naks[40]);
  if (acks40 != tally[0].acks[40] || naks40 != tally[0].naks[40])
    VDL_ERROR("side a slot 40: %llu ACKs and %llu NAKs sent, %llu and %llu left the port", (unsigned long long)acks40,
              (unsigned long long)naks40, (unsigned long long)tally[0].acks[40], (unsigned long long)tally[0].naks[40]);
  if (!reselected) VDL_ERROR("the counter slot was never reselected");
  uint64_t acks50 = read_counter(b, 1, VDL_CNT_INDEX_QP(5, 10)) - slot5_base;
  std::printf("side b slot 5 on QP 50: %llu ACKs counted, %llu left the port\n", (unsigned long long)acks50,
              (unsigned long long)(tally[1].acks[50] - tally50_base));
  if (acks50 != tally[1].acks[50] - tally50_base)
    VDL_ERROR("side b slot 5 after moving to QP 50: %llu ACKs sent, %llu left the port", (unsigned long long)acks50,
              (unsigned long long)(tally[1].acks[50] - tally50_base));

  // Drops by reason. A frame that fails before its QP is known counts under QP 0, which this test
  // never sets up, so in class 0 and in slot 0. Later drops count in the class of their QP.
  static const char* names[] = {"NOT_READY", "FCS", "MAC", "ETHERTYPE", "IP_HEADER", "IP_CHECKSUM", "UDP_PORT",
                                "LENGTH", "CRC", "OPCODE", "QPN", "BUFFER_FULL", "DUPLICATE", "OUTSIDE", "POOL",
                                "QP_STATE"};
  std::map<int, uint64_t> injected;
  for (int reason : reasons) injected[reason] = uint64_t(per_reason);
  injected[vdl::kDropFcs] = uint64_t(per_reason);
  for (auto& [reason, want] : injected) {
    uint64_t seen = 0;
    for (int c = 0; c < 8; c++) seen += read_counter(b, 1, VDL_CNT_INDEX_CLASS(c, 16 + reason)) - class_drops_start[c][reason];
    if (seen != want)
      VDL_ERROR("side b counted %llu %s drops over all classes, %llu such frames were sent to it", (unsigned long long)seen,
                names[reason], (unsigned long long)want);
    // The QP_STATE frames go to QP 7, which stays in RESET and so in class 0
    bool early = reason != vdl::kDropOutside && reason != vdl::kDropQpState;
    int owner = reason == vdl::kDropOutside ? lanes[1].qp[1].cls : 0;
    uint64_t in_owner = read_counter(b, 1, VDL_CNT_INDEX_CLASS(owner, 16 + reason)) - class_drops_start[owner][reason];
    if (in_owner != want)
      VDL_ERROR("side b counted %llu %s drops in class %d, expected all %llu there", (unsigned long long)in_owner,
                names[reason], owner, (unsigned long long)want);
    if (early) {
      uint64_t in_slot = read_counter(b, 1, VDL_CNT_INDEX_QP(0, 16 + reason)) - slot0_drops_start[reason];
      if (in_slot != want)
        VDL_ERROR("side b slot 0 (QP 0) counted %llu %s drops, expected %llu", (unsigned long long)in_slot,
                  names[reason], (unsigned long long)want);
    }
    cover("counter_drop_" + std::string(names[reason]));
  }

  for (int l = 0; l < 2; l++) {
    expect_memory(b, lanes[l].flow, [](size_t) { return true; });
    expect_memory(b, backs[l].flow, [](size_t) { return true; });
  }
  return ok;
}


// PSNs and message numbers a side's flow used up
struct FlowTotals {
  uint32_t psns = 0;
  uint32_t messages = 0;
  uint32_t sr_messages = 0;
};

FlowTotals flow_totals(const Flow& f, uint32_t mtu) {
  FlowTotals t;
  for (const Message& m : f.messages) {
    if (!m.posted) continue;
    t.psns += std::max<uint32_t>(1, (m.length + mtu - 1) / mtu);
    t.messages++;
    if (m.opcode == VDL_WOP_SEND || m.opcode == VDL_WOP_WRITE_IMM) t.sr_messages++;
  }
  return t;
}

// What a quiet QP shows once both its flows have completed
SnapExpect quiet_fields(const vdl::QpConfig& c, const Flow& sent, const Flow& received, uint32_t echo_ts) {
  SnapExpect e = config_fields(c, VDL_QPS_RTS);
  FlowTotals out = flow_totals(sent, c.mtu()), in = flow_totals(received, c.mtu());
  uint32_t next = vdl::psn_add(c.send_psn, int(out.psns));
  e.add(kCause, 0);
  e.add(kNextPsn, next);
  e.add(kUna, next);
  e.add(kSendMsn, out.messages);
  e.add(kSrMsn, out.sr_messages);
  e.add(kRetryCount, 0);
  e.add(kRnrCount, 0);
  e.add(kBackoff, 0);
  e.add(kDupackCount, 0);
  e.add(kInRecovery, 0);
  e.add(kEpsn, vdl::psn_add(c.recv_psn, int(in.psns)));
  e.add(kRxMsn, in.sr_messages);
  e.add(kSinceAck, 0);
  e.add(kEchoTs, echo_ts);
  e.add(kAckPending, 0);
  e.add(kNakPending, 0);
  e.add(kBlockValid, 0);
  e.masks_clear = true;
  return e;
}

// OpenOCD output: the IDCODE line and each SNAPSHOT line as bits
struct OpenocdResult {
  bool idcode_seen = false;
  uint32_t idcode = 0;
  std::map<uint32_t, Bits> snapshots;
};

OpenocdResult read_openocd_log(const std::string& path) {
  OpenocdResult r;
  FILE* file = std::fopen(path.c_str(), "r");
  if (!file) return r;
  char line[4096];
  while (std::fgets(line, sizeof(line), file)) {
    std::string text = line;
    if (text.rfind("IDCODE ", 0) == 0) {
      r.idcode_seen = true;
      r.idcode = uint32_t(std::strtoul(text.c_str() + 7, nullptr, 16));
    }
    if (text.rfind("SNAPSHOT ", 0) != 0) continue;
    char* cursor = nullptr;
    uint32_t qpn = uint32_t(std::strtoul(text.c_str() + 9, &cursor, 0));
    Bits bits;
    for (int field = 0; field < 33; field++) {
      char* next = nullptr;
      uint64_t word = std::strtoull(cursor, &next, 16);
      if (next == cursor) break;
      cursor = next;
      Bits piece = bits_of(word, field < 32 ? 32 : kSnapBits - 32 * 32);
      bits.insert(bits.end(), piece.begin(), piece.end());
    }
    r.snapshots[qpn] = bits;
  }
  std::fclose(file);
  return r;
}

// The newest request timestamp each side saw per local QP, for the echo timestamp
struct EchoTracker {
  std::map<uint64_t, uint32_t> newest;
  void attach(Bench& b) {
    b.board.rx_hook = [this](int side, const vdl::Packet& k, uint64_t) {
      if (!vdl::is_request(k.opcode)) return;
      newest[uint64_t(side) << 32 | k.qpn] = k.ts;
    };
  }
  uint32_t echo(int side, uint32_t qpn) const {
    auto it = newest.find(uint64_t(side) << 32 | qpn);
    return it == newest.end() ? 0 : it->second;
  }
};

// OpenOCD shifts out snapshots of a quiet QP pair and of a pair under traffic, on both instances
bool test_tap_snapshot(Bench& b) {
  if (!b.bring_up()) return false;
  Lane quiet, busy;
  if (!open_lane(b, quiet, 5, 9, true) || !open_lane(b, busy, 6, 10, true)) return false;
  vdl::Rng rng = b.world->rng.fork(7);
  size_t count = size_t(b.opt.num("count", 8));
  EchoTracker echo;
  echo.attach(b);

  use_lane(b, quiet);
  quiet.flow = make_flow(b, 0, count, rng.fork(1));
  quiet.has_flow = true;
  Lane quiet_ba = quiet;
  quiet_ba.flow = make_flow(b, 1, count, rng.fork(2));
  bool ok = drive_lanes(b, {&quiet, &quiet_ba}, 3000000);
  if (ok) b.quiesce(2000);

  use_lane(b, busy);
  busy.flow = make_flow(b, 0, size_t(b.opt.num("busy_count", 48)), rng.fork(3));
  busy.has_flow = true;
  Lane busy_ba = busy;
  busy_ba.flow = make_flow(b, 1, size_t(b.opt.num("busy_count", 48)), rng.fork(4));
  post_lane(b, busy, 64);
  post_lane(b, busy_ba, 64);
  b.world->run(3000);

  // PSN progress of the busy pair as seen at the ports: new requests sent, cumulative ACKs and
  // requests delivered, each side. The link neither drops nor reorders in this test.
  struct Series {
    std::vector<std::pair<uint64_t, uint32_t>> points;
    uint32_t at(uint64_t cycle, uint32_t start) const {
      uint32_t value = start;
      for (auto& [when, v] : points)
        if (when <= cycle) value = v;
      return value;
    }
  };
  Series sent_psn[2], acked_psn[2], delivered_psn[2];
  auto previous_tx = b.board.tx_hook;
  b.board.tx_hook = [&](int side, const vdl::Packet& k, uint64_t cycle) {
    if (previous_tx) previous_tx(side, k, cycle);
    if (k.qpn == busy.qp[1 - side].qpn && vdl::is_request(k.opcode))
      sent_psn[side].points.push_back({cycle, vdl::psn_add(k.psn, 1)});
  };
  auto previous_rx = b.board.rx_hook;
  b.board.rx_hook = [&](int side, const vdl::Packet& k, uint64_t cycle) {
    if (previous_rx) previous_rx(side, k, cycle);
    if (k.qpn != busy.qp[side].qpn) return;
    if (k.opcode == vdl::kAck) acked_psn[side].points.push_back({cycle, k.psn});
    if (vdl::is_request(k.opcode)) delivered_psn[side].points.push_back({cycle, vdl::psn_add(k.psn, 1)});
  };

  std::string config = b.opt.str("openocd_cfg", "dv/tests/cases/top_snapshot.cfg");
  for (int side = 0; side < 2 && ok; side++) {
    std::string log = b.out_dir + "/" + b.name + (side ? ".openocd_b.log" : ".openocd_a.log");
    uint32_t quiet_qpn = quiet.qp[side].qpn, busy_qpn = busy.qp[side].qpn;
    uint64_t start = b.world->cycle;
    TapEvents events;
    if (!run_openocd(b, side, config, std::to_string(busy_qpn) + " " + std::to_string(quiet_qpn), log, 20000000,
                     &events)) {
      ok = false;
      break;
    }
    std::printf("side %d OpenOCD session: %llu core cycles with traffic on QP %u\n", side,
                (unsigned long long)(b.world->cycle - start), busy_qpn);
    cover("openocd_top_session");
    OpenocdResult r = read_openocd_log(log);
    if (!r.idcode_seen) VDL_ERROR("side %d: OpenOCD printed no IDCODE (see %s)", side, log.c_str());
    else if (r.idcode != kTapIdcode) VDL_ERROR("side %d IDCODE %08x, expected %08x", side, r.idcode, kTapIdcode);

    const Flow& sent = side ? quiet_ba.flow : quiet.flow;
    const Flow& received = side ? quiet.flow : quiet_ba.flow;
    auto it = r.snapshots.find(quiet_qpn);
    if (it == r.snapshots.end()) {
      VDL_ERROR("side %d: no snapshot of QP %u in %s", side, quiet_qpn, log.c_str());
    } else {
      check_snapshot(it->second, quiet_fields(quiet.qp[side], sent, received, echo.echo(side, quiet_qpn)),
                     "side " + std::to_string(side) + " quiet QP " + std::to_string(quiet_qpn));
    }

    // Under traffic only the settings are fixed, and the window must be consistent
    it = r.snapshots.find(busy_qpn);
    if (it == r.snapshots.end()) {
      VDL_ERROR("side %d: no snapshot of QP %u in %s", side, busy_qpn, log.c_str());
    } else {
      std::string what = "side " + std::to_string(side) + " busy QP " + std::to_string(busy_qpn);
      check_snapshot(it->second, config_fields(busy.qp[side], VDL_QPS_RTS), what);
      uint32_t next = uint32_t(bits_field(it->second, kNextPsn.lsb, 24));
      uint32_t una = uint32_t(bits_field(it->second, kUna.lsb, 24));
      uint32_t epsn = uint32_t(bits_field(it->second, kEpsn.lsb, 24));
      uint32_t first = busy.qp[side].send_psn, expected_first = busy.qp[side].recv_psn;
      uint32_t total = flow_totals(side ? busy_ba.flow : busy.flow, busy.qp[side].mtu()).psns;
      if (vdl::psn_diff(next, una) > vdl::kWindow || vdl::psn_diff(una, first) > total ||
          vdl::psn_diff(next, first) > total)
        VDL_ERROR("%s: next PSN %u and UNA %u are not a window within PSNs %u to %u", what.c_str(), next, una, first,
                  vdl::psn_add(first, int(total)));

      // The snapshot point lies between the request and the capture. A PSN is taken before its
      // packet reaches the port, and an ACK or request is applied after it arrives, so each bound
      // allows for the block's own latency on the far side.
      if (events.requests.size() != 2 || events.captures.size() != 2) {
        VDL_ERROR("%s: the session made %zu snapshot requests and %zu captures, expected 2 each", what.c_str(),
                  events.requests.size(), events.captures.size());
      } else {
        uint64_t request = events.requests[0], capture = events.captures[0];
        uint64_t slack = uint64_t(b.opt.num("snap_slack", 2000));
        struct Bound {
          const char* name;
          uint32_t seen, start, low, high;
        } bounds[] = {
            {"next PSN", next, first, sent_psn[side].at(request, first), sent_psn[side].at(capture + slack, first)},
            {"UNA", una, first, acked_psn[side].at(request > slack ? request - slack : 0, first), acked_psn[side].at(capture, first)},
            {"EPSN", epsn, expected_first,
             delivered_psn[side].at(request > slack ? request - slack : 0, expected_first),
             delivered_psn[side].at(capture, expected_first)},
        };
        for (const Bound& k : bounds) {
          uint32_t seen = vdl::psn_diff(k.seen, k.start), low = vdl::psn_diff(k.low, k.start),
                   high = vdl::psn_diff(k.high, k.start);
          std::printf("%s: %s %u, ports showed %u to %u\n", what.c_str(), k.name, k.seen, k.low, k.high);
          if (seen < low || seen > high)
            VDL_ERROR("%s: %s %u is outside %u to %u, what the ports showed between request (cycle %llu) and "
                      "capture (cycle %llu)",
                      what.c_str(), k.name, k.seen, k.low, k.high, (unsigned long long)request,
                      (unsigned long long)capture);
        }
        cover("snapshot_under_traffic_in_bounds");
      }
    }
  }

  ok = drive_lanes(b, {&busy, &busy_ba}, 6000000) && ok;
  if (ok) b.quiesce(2000);
  for (const Flow* f : {&quiet.flow, &quiet_ba.flow, &busy.flow, &busy_ba.flow})
    expect_memory(b, *f, [](size_t) { return true; });
  return ok;
}

// TAP reset (trst_n or five TMS-high clocks) with a snapshot request in flight and traffic running
bool test_tap_reset(Bench& b) {
  if (!b.bring_up()) return false;
  Lane lane;
  if (!open_lane(b, lane, 5, 9, true)) return false;
  vdl::Rng rng = b.world->rng.fork(7);
  size_t count = size_t(b.opt.num("count", 16));
  std::string how = b.opt.str("how", "trst");
  int side = int(b.opt.num("side", 0));
  use_lane(b, lane);
  lane.flow = make_flow(b, 0, count, rng.fork(1));
  lane.has_flow = true;
  Lane back = lane;
  back.flow = make_flow(b, 1, count, rng.fork(2));
  TapDriver tap(b, side);
  RtlEndpointBase* e = b.rtl(side);
  if (!e) return false;

  int resets = 0;
  uint64_t next_reset = b.world->cycle + 2000;
  bool ok = drive_lanes(b, {&lane, &back}, 6000000, [&] {
    if (resets >= int(b.opt.num("resets", 3)) || b.world->cycle < next_reset) return;
    resets++;
    tap.reset_by_tms();
    tap.request_snapshot(lane.qp[side].qpn);
    if (how == "trst") {
      e->set_trst(true);
      b.world->run(2 * kCoreCyclesPerHalfTck);
      e->set_trst(false);
      cover("tap_trst_in_snapshot");
    } else {
      for (int i = 0; i < 5; i++) tap.clock(true, false);
      cover("tap_tms_reset_in_snapshot");
    }

    // First TCK after the reset: Shift-DR reads the IDCODE, the instruction a reset selects
    tap.clock(false, false);
    uint32_t id = uint32_t(bits_field(tap.shift_dr(Bits(32, 0)), 0, 32));
    if (id != kTapIdcode) VDL_ERROR("DR shift right after a TAP reset read %08x, expected IDCODE %08x", id, kTapIdcode);

    // A fresh snapshot completes; the QP is sending, so only its settings are fixed
    tap.request_snapshot(lane.qp[side].qpn);
    tap.idle(100);
    check_snapshot(tap.read_snapshot(), config_fields(lane.qp[side], VDL_QPS_RTS),
                   "snapshot after TAP reset " + std::to_string(resets));
    next_reset = b.world->cycle + 2000;
  });
  if (resets == 0) VDL_ERROR("traffic ended before the first TAP reset");
  if (ok) b.quiesce(2000);
  expect_memory(b, lane.flow, [](size_t) { return true; });
  expect_memory(b, back.flow, [](size_t) { return true; });
  expect_lane_state(b, lane, 0, VDL_QPS_RTS);
  expect_lane_state(b, lane, 1, VDL_QPS_RTS);
  return ok;
}

// Core reset of b with its TAP in the middle of a snapshot, and accesses in the first cycle after
bool test_core_reset_tap(Bench& b) {
  if (!b.bring_up()) return false;
  Lane lane;
  if (!open_lane(b, lane, 5, 9, true)) return false;
  RtlEndpointBase* victim = b.rtl(1);
  if (!victim) return false;
  vdl::Rng rng = b.world->rng.fork(7);
  size_t count = size_t(b.opt.num("count", 12));
  std::string first = b.opt.str("first", "write");
  use_lane(b, lane);
  lane.flow = make_flow(b, 0, count, rng.fork(1));
  lane.has_flow = true;
  b.board.allow_error(0, lane.qp[0].qpn);
  b.board.allow_pending_receives(0, lane.qp[0].qpn);
  post_lane(b, lane, count);
  b.world->run_until([&] { return b.board.outstanding(0, lane.qp[0].qpn, false) <= count - count / 3; }, 2000000,
                     "the first third of a's completions");

  // Snapshot requested, SNAP_DATA selected, then the core reset before the capture
  TapDriver tap(b, 1);
  tap.reset_by_tms();
  tap.request_snapshot(lane.qp[1].qpn);
  tap.shift_ir(kTapIrSnapData);
  victim->hold_frame_for_release = true;
  victim->set_reset(true);
  b.board.forget(1);
  b.host[1]->reset_software();
  b.world->run(uint64_t(b.opt.num("reset_cycles", 40)));
  victim->set_reset(false);
  cover("core_reset_with_tap_mid_snapshot");

  // The first-cycle access of this run. A capture follows at once, during the init sweep, except
  // after a doorbell, which waits for the sweep itself.
  const uint32_t tick = 1234;
  if (first == "tap") {
    cover("tap_shift_first_cycle_after_reset");
  } else if (first == "write") {
    victim->reg_write(VDL_REG_TICK, tick);
    cover("register_write_first_cycle_after_reset");
  } else if (first == "doorbell") {
    victim->reg_write(VDL_REG_SQ_DOORBELL, VDL_DOORBELL(1000, 0));
    cover("doorbell_first_cycle_after_reset");
    uint64_t waited = victim->last_write_response_at - victim->reset_released_at;
    uint32_t status = victim->reg_read(VDL_REG_STATUS);
    std::printf("doorbell response %llu cycles after the reset ended\n", (unsigned long long)waited);
    if (!(status & VDL_STATUS_INIT_DONE))
      VDL_ERROR("doorbell in the first cycle after reset answered after %llu cycles, before INIT_DONE; it must "
                "wait for the init sweep",
                (unsigned long long)waited);
  } else {
    VDL_ERROR("unknown first-cycle access %s", first.c_str());
  }
  if (first != "tap" && victim->first_cycle_register_at != victim->reset_released_at)
    VDL_ERROR("the register access was not presented in the first cycle after reset");
  if (first != "doorbell") {
    Bits early = tap.shift_dr(Bits(size_t(kSnapBits), 0));
    if (!snapshot_not_ready(early))
      VDL_ERROR("capture after a core reset during a snapshot: low word %08llx, expected the not-ready pattern",
                (unsigned long long)bits_field(early, 0, 32));
  }

  b.world->run_until([&] { return victim->reg_read(VDL_REG_STATUS) & VDL_STATUS_INIT_DONE; }, 20000,
                     "end of the init sweep after reset");

  // Counting starts 2,048 cycles after reset so that the sweep's last NOT_READY drops are counted,
  // which needs a sweep longer than that. Only the doorbell run polls STATUS before a TAP capture.
  uint64_t sweep = b.world->cycle - victim->reset_released_at;
  if (first == "doorbell") std::printf("init sweep ended within %llu cycles of the reset\n", (unsigned long long)sweep);
  if (first == "doorbell" && sweep < 2048)
    VDL_ERROR("the init sweep ended within %llu cycles, before counting starts at 2,048", (unsigned long long)sweep);
  if (first == "write" && victim->reg_read(VDL_REG_TICK) != tick)
    VDL_ERROR("TICK written in the first cycle after reset reads %u, expected %u", victim->reg_read(VDL_REG_TICK), tick);

  // After the sweep the QP is in RESET, and a fresh snapshot shows it
  tap.request_snapshot(lane.qp[1].qpn);
  tap.idle(100);
  SnapExpect cleared;
  cleared.add(kState, VDL_QPS_RESET);
  check_snapshot(tap.read_snapshot(), cleared, "snapshot after the core reset");

  // a flushes once told, and a new pair carries a clean round
  b.host[0]->modify_state(lane.qp[0].qpn, VDL_QPS_ERROR);
  bool ok = b.world->run_until([&] { return b.board.outstanding(0, lane.qp[0].qpn, false) == 0; }, 400000,
                               "flush of side a");
  ok = ok && wait_drained(b, 0, lane.qp[0].qpn);
  expect_memory(b, lane.flow, [](size_t) { return false; });
  if (!b.host[1]->init(b.host_config[1])) return false;
  b.host[1]->create_cq(0, 10);
  b.host[1]->create_cq(1, 10);
  Lane fresh;
  if (!ok || !open_lane(b, fresh, 6, 10, true)) return false;
  use_lane(b, fresh);
  fresh.flow = make_flow(b, 0, count, rng.fork(2));
  fresh.has_flow = true;
  Lane fresh_ba = fresh;
  fresh_ba.flow = make_flow(b, 1, count, rng.fork(3));
  ok = drive_lanes(b, {&fresh, &fresh_ba}, 3000000);
  if (ok) b.quiesce(2000);
  expect_memory(b, fresh.flow, [](size_t) { return true; });
  expect_memory(b, fresh_ba.flow, [](size_t) { return true; });
  return ok;
}

}  // namespace

bool run_protection_test(const std::string& test, Bench& b, bool* ok) {
  static const std::map<std::string, bool (*)(Bench&)> tests = {
      {"protection", test_protection},     {"duplicate_invalidated", test_duplicate_invalidated},
      {"region_rewrite", test_region_rewrite}, {"qp_error", test_qp_error},
      {"modify_qp", test_modify_qp},       {"counters", test_counters},
      {"tap_snapshot", test_tap_snapshot}, {"tap_reset", test_tap_reset},
      {"core_reset_tap", test_core_reset_tap}, {"page_list_error", test_page_list_error},
      {"send_blocking", test_send_blocking},
  };
  auto it = tests.find(test);
  if (it == tests.end()) return false;
  *ok = it->second(b);
  return true;
}

}  // namespace tb
