// Top-level tests for the paths under repair and for cases not tested before
#include <algorithm>
#include <cstdio>
#include <map>
#include <set>

#include "tb_cover.h"
#include "tb_lanes.h"
#include "vdl_regs.h"

namespace tb {

namespace {

using Verdict = Link::Verdict;
using vdl::psn_add;
using vdl::psn_before;
using vdl::psn_diff;

const char* const kModeNames[] = {"duplicate-ACK", "bitmap", "timeout"};

// Pages the tests place themselves, away from the host driver's and the other tests' pages
uint64_t g_pages = 0xC00000000ull;

uint64_t fresh_page() {
  uint64_t page = g_pages;
  g_pages += 4096;
  return page;
}

// WRITE_REGION of an existing region onto the given 4 KB pages, under the given key
void move_region(Bench& b, int side, Buffer& buf, const std::vector<uint64_t>& pages, uint32_t key) {
  uint64_t list = fresh_page();
  for (size_t i = 0; i < pages.size(); i++) b.endpoint[side]->memory().write64(list + 8 * i, pages[i]);
  vdl::CommandResult r = b.host[side]->command(VDL_CMD_WRITE_REGION,
                                               {{VDL_WR_ARG_INDEX, buf.index},
                                                {VDL_WR_ARG_KEY, key},
                                                {VDL_WR_ARG_PD, buf.pd},
                                                {VDL_WR_ARG_RIGHTS, buf.rights},
                                                {VDL_WR_ARG_VA_LO, uint32_t(buf.va)},
                                                {VDL_WR_ARG_VA_HI, uint32_t(buf.va >> 32)},
                                                {VDL_WR_ARG_LEN_LO, uint32_t(buf.length)},
                                                {VDL_WR_ARG_LEN_HI, uint32_t(buf.length >> 32)},
                                                {VDL_WR_ARG_PHYS_LO, uint32_t(list)},
                                                {VDL_WR_ARG_PHYS_HI, uint32_t(list >> 32)},
                                                {VDL_WR_ARG_MODE, VDL_REGION_VALID}});
  if (r.status != VDL_CST_OK) VDL_ERROR("side %d WRITE_REGION %u returned status %u", side, buf.index, r.status);
  buf.pages = pages;
  buf.key = key;
}

// A copy of the region's data on new pages, as software moving a region would make
std::vector<uint64_t> copy_pages(Bench& b, int side, const Buffer& buf) {
  std::vector<uint64_t> pages;
  for (uint64_t old : buf.pages) {
    uint64_t page = fresh_page();
    b.endpoint[side]->memory().write(page, b.endpoint[side]->memory().read(old, 4096));
    pages.push_back(page);
  }
  return pages;
}

// READ source check at the responder

// Lane 5-9 posts a WRITE, a READ that fails its source check, then a WRITE and a READ that are
// flushed. Lane 6-10 carries traffic both ways and must not notice.
bool test_read_source(Bench& b) {
  if (!b.bring_up()) return false;
  Lane victim, bystander, back;
  if (!open_lane(b, victim, 5, 9, true) || !open_lane(b, bystander, 6, 10, false)) return false;
  std::string fault = b.opt.str("case", "past_end");
  vdl::Rng rng = b.world->rng.fork(7);
  uint32_t mtu = victim.qp[0].mtu();
  uint32_t pd = victim.qp[0].pd;

  use_lane(b, bystander);
  bystander.flow = make_flow(b, 0, size_t(b.opt.num("count", 8)), rng.fork(1));
  bystander.has_flow = true;
  back = bystander;
  back.flow = make_flow(b, 1, size_t(b.opt.num("count", 8)), rng.fork(2));

  // Victim regions: the READ source on b is the region under test
  uint32_t read_length = uint32_t(b.opt.num("read_length", 12288));
  uint32_t past = uint32_t(b.opt.num("past", 3072));
  uint64_t source_length = fault == "past_end" ? read_length + 4096 : read_length;
  Flow& f = victim.flow;
  f.from = 0;
  f.src = b.host[0]->create_region(8192, pd, VDL_RIGHT_LOCAL_READ, false, rng.below(4096), false);
  f.dst = b.host[1]->create_region(16384, pd, VDL_RIGHT_REMOTE_WRITE | VDL_RIGHT_LOCAL_WRITE, false, 0, true);
  f.rsrc = b.host[1]->create_region(source_length, pd, VDL_RIGHT_REMOTE_READ, false, 0, false);
  f.sink = b.host[0]->create_region(read_length + 8192, pd, VDL_RIGHT_LOCAL_WRITE, false, 0, true);
  for (const vdl::Segment& s : f.src.translate(f.src.va, f.src.length))
    b.endpoint[0]->memory().fill_random(s.phys, s.length, rng.next());
  for (const vdl::Segment& s : f.rsrc.translate(f.rsrc.va, f.rsrc.length))
    b.endpoint[1]->memory().fill_random(s.phys, s.length, rng.next());

  auto message = [&](uint8_t opcode, uint32_t length, uint64_t src, uint64_t dst) {
    Message m;
    m.opcode = opcode;
    m.length = length;
    m.src = src;
    m.dst = dst;
    f.messages.push_back(m);
  };
  message(VDL_WOP_WRITE, 3000, f.src.va, f.dst.va);
  uint64_t read_source = fault == "past_end" ? f.rsrc.va + source_length + past - read_length : f.rsrc.va;
  message(VDL_WOP_READ, read_length, read_source, f.sink.va);
  message(VDL_WOP_WRITE, 3000, f.src.va + 100, f.dst.va + 8192);
  message(VDL_WOP_READ, 2000, f.rsrc.va, f.sink.va + read_length + 64);
  victim.has_flow = true;
  b.board.allow_error(0, victim.qp[0].qpn);
  b.board.allow_error(1, victim.qp[1].qpn);

  // Responses leave b slowly, so the rewrite meets a stream
  if (fault == "rewrite") set_pacer(b, 1, victim.qp[1].qpn, uint32_t(b.opt.num("pace_rate", 0x1000)), 2048);

  uint32_t first_read_psn = psn_add(victim.qp[0].send_psn, responses_of(f.messages[0].length, mtu));
  uint32_t responses = responses_of(read_length, mtu);
  int responses_seen = 0, naks = 0, other_naks = 0;
  std::set<uint32_t> responses_sent;
  std::vector<uint32_t> nak_psns;
  bool rewritten = false;
  uint64_t rewrite_at = 0;
  std::map<uint16_t, uint8_t> status;
  b.board.cqe_hook = [&](int side, int, const Cqe& cqe) {
    if (side == 0 && cqe.qpn == victim.qp[0].qpn && cqe.opcode < 4) status[cqe.wqe_index] = cqe.status;
  };
  b.board.tx_hook = [&](int side, const vdl::Packet& k, uint64_t) {
    if (side != 1 || k.qpn != victim.qp[0].qpn) return;
    if (vdl::is_read_response(k.opcode) && psn_diff(k.psn, first_read_psn) < responses) responses_sent.insert(k.psn);
    if (k.opcode != vdl::kNak) return;
    if (k.syndrome != vdl::kSynRemoteAccess) {
      other_naks++;
      return;
    }
    naks++;
    nak_psns.push_back(k.psn);
    cover("read_source_nak");
  };
  b.board.rx_hook = [&](int side, const vdl::Packet& k, uint64_t) {
    if (side == 0 && k.qpn == victim.qp[0].qpn && vdl::is_read_response(k.opcode) &&
        psn_diff(k.psn, first_read_psn) < responses)
      responses_seen++;
  };

  bool ok = drive_lanes(b, {&victim, &bystander, &back}, 4000000, [&] {
    if (fault != "rewrite" || rewritten || responses_seen < int(b.opt.num("rewrite_after", 2))) return;
    rewritten = true;
    uint32_t key = f.rsrc.key ^ (1u << 12);
    move_region(b, 1, f.rsrc, copy_pages(b, 1, f.rsrc), key);
    rewrite_at = b.world->cycle;
    cover("read_source_rewritten_mid_stream");
  });
  if (ok) b.quiesce(3000);

  // The victim: every WQE outstanding at the NAK is flushed, the first WRITE only if no ACK covered
  // it yet, and the cause is REMOTE_ACCESS on a and the QP on b is in ERROR
  for (size_t i = 0; i < f.messages.size(); i++) {
    auto it = status.find(f.messages[i].sq_index);
    if (it == status.end())
      VDL_ERROR("victim WQE %u (message %zu) has no CQE", f.messages[i].sq_index, i);
    else if (it->second != VDL_ST_FLUSH && !(i == 0 && it->second == VDL_ST_OK))
      VDL_ERROR("victim message %zu completed with status %u, expected FLUSH%s", i, it->second,
                i == 0 ? " or OK" : "");
  }
  bool first_ok = status.count(f.messages[0].sq_index) && status[f.messages[0].sq_index] == VDL_ST_OK;
  b.drops_expected |= 1u << vdl::kDropQpState;
  expect_qp(b, 0, victim.qp[0].qpn, VDL_QPS_ERROR, VDL_ST_REMOTE_ACCESS);
  uint32_t responder = query_word(b, 1, victim.qp[1].qpn);
  if ((responder & 7) != VDL_QPS_ERROR)
    VDL_ERROR("side 1 QP %u: state %u, expected ERROR after the failed source check", victim.qp[1].qpn,
              responder & 7);
  if (!naks) VDL_ERROR("b sent no remote access NAK for the READ whose source check failed");

  // A request whose source runs past the region is NAKed at its own PSN and never answered. A
  // source that fails mid-stream is NAKed at the first response not sent.
  uint32_t named = first_read_psn;
  if (fault == "past_end") {
    if (!responses_sent.empty())
      VDL_ERROR("b sent %zu responses of the READ whose source runs past the region, expected none",
                responses_sent.size());
  } else {
    while (responses_sent.count(named)) named = psn_add(named, 1);
  }
  for (uint32_t psn : nak_psns)
    if (psn != named) VDL_ERROR("remote access NAK names PSN %u, expected %u", psn, named);
  if (fault == "rewrite" && !rewritten) VDL_ERROR("the READ source region was never rewritten");
  std::printf("%s: %zu of %u responses sent and %d delivered, %d remote access NAKs (PSN %u expected) and %d "
              "others, responder QP cause %u, rewrite at cycle %llu\n",
              fault.c_str(), responses_sent.size(), responses, responses_seen, naks, named, other_naks,
              (responder >> 4) & 15, (unsigned long long)rewrite_at);

  // Memory: the first WRITE exact, everything the failed READ or the flush may have left either way
  Flow checked = f;
  checked.messages[1].posted = false;
  expect_memory(b, checked, [&](size_t i) { return i == 0 && first_ok; });
  for (Lane* lane : {&bystander, &back}) expect_memory(b, lane->flow, [](size_t) { return true; });
  expect_qp(b, 0, bystander.qp[0].qpn, VDL_QPS_RTS, -1);
  expect_qp(b, 1, bystander.qp[1].qpn, VDL_QPS_RTS, -1);
  return ok;
}

// Several consecutive READ responses lost

// A retransmitted READ request asks for the one response of its PSN, so every lost response is
// asked for again by exactly one request of one MTU at its own offset.
bool test_read_response_run(Bench& b) {
  if (!b.bring_up() || !b.connect(5, 9)) return false;
  uint32_t mtu = b.qp[0].mtu();
  Flow f = make_flow(b, 0, size_t(b.opt.num("count", 2)), b.world->rng.fork(7));
  const Message& read = f.messages[0];
  if (!read.read()) {
    VDL_ERROR("this test needs a READ as the first message (--ops)");
    return false;
  }
  uint32_t responses = responses_of(read.length, mtu);
  uint32_t first = b.qp[0].send_psn;
  uint32_t lose_from = uint32_t(b.opt.num("lose_from", 3)), lose_count = uint32_t(b.opt.num("lose_count", 4));
  if (lose_from + lose_count > responses) {
    VDL_ERROR("responses %u to %u do not exist in a READ of %u", lose_from, lose_from + lose_count - 1, responses);
    return false;
  }

  std::set<uint32_t> lost;
  std::map<uint32_t, int> asked_again;
  std::set<uint32_t> asked;
  int bad = 0;
  b.world->link[1]->rule = [&](const vdl::Packet& k) {
    uint32_t index = psn_diff(k.psn, first);
    if (vdl::is_read_response(k.opcode) && index >= lose_from && index < lose_from + lose_count &&
        !lost.count(index)) {
      lost.insert(index);
      return Verdict::kDrop;
    }
    return Verdict::kPass;
  };
  b.board.tx_hook = [&](int side, const vdl::Packet& k, uint64_t) {
    if (side != 0 || k.opcode != vdl::kReadRequest) return;
    uint32_t index = psn_diff(k.psn, first);
    if (index >= responses) return;
    uint32_t count = responses_of(k.msg_len, mtu);
    bool again = false;
    for (uint32_t i = index; i < index + count; i++) again |= asked.count(i) > 0;
    if (!again) {
      for (uint32_t i = index; i < index + count; i++) asked.insert(i);
      return;
    }
    asked_again[index]++;
    cover("read_request_resent_for_run");
    uint32_t offset = index * mtu;
    uint32_t length = std::min(mtu, read.length - offset);
    if (k.offset != offset || k.msg_len != length || k.raddr != read.src + offset || k.sink_addr != read.dst ||
        !(k.flags & vdl::kFlagRetx)) {
      if (bad++ < 4)
        VDL_ERROR("resent READ request %s: expected PSN %u, offset %u, length %u, address %#llx and the RETX flag",
                  k.describe().c_str(), psn_add(first, index), offset, length,
                  (unsigned long long)(read.src + offset));
    }
  };

  bool ok = drive_flows(b, {&f}, uint64_t(b.opt.num("cycles", 2000000)));
  if (ok) b.quiesce(2000);
  expect_memory(b, f, [](size_t) { return true; });
  check_state(b, 0, VDL_QPS_RTS);
  check_state(b, 1, VDL_QPS_RTS);

  int resent = 0;
  for (auto& [index, n] : asked_again) {
    resent += n;
    if (!lost.count(index)) VDL_ERROR("READ response %u arrived and was still asked for again", index);
    if (n > 1) VDL_ERROR("READ response %u was asked for again by %d requests", index, n);
  }
  for (uint32_t index : lost)
    if (!asked_again.count(index)) VDL_ERROR("READ response %u was lost and never asked for again", index);
  if (lost.size() != lose_count) VDL_ERROR("%zu of %u responses were dropped", lost.size(), lose_count);
  if (resent != int(lose_count))
    VDL_ERROR("%d READ requests were resent for %u lost responses, expected %u", resent, lose_count, lose_count);
  std::printf("READ of %u responses, responses %u to %u lost, %d READ requests resent (%s mode)\n", responses,
              lose_from, lose_from + lose_count - 1, resent, kModeNames[b.qp[0].loss_mode]);
  return ok;
}

// A placement write of a RECV answered with SLVERR. The RECVs before it may still complete with
// FLUSH, because the QP may enter ERROR before their CQEs are written.

bool test_receive_write_error(Bench& b) {
  if (!b.bring_up() || !b.connect(5, 9)) return false;
  RtlEndpointBase* target = b.rtl(1);
  if (!target) {
    VDL_ERROR("this test needs side b to be RTL");
    return false;
  }
  Flow f = make_flow(b, 0, size_t(b.opt.num("count", 8)), b.world->rng.fork(7));
  size_t victim = size_t(b.opt.num("victim", 3));
  if (victim >= f.messages.size() || f.messages[victim].opcode != VDL_WOP_SEND) {
    VDL_ERROR("message %zu must be a SEND (--ops, --count)", victim);
    return false;
  }

  // One 64-byte line in the middle of the victim's destination
  const Message& m = f.messages[victim];
  std::vector<vdl::Segment> pieces = f.dst.translate(m.dst + m.length / 2, 64);
  uint64_t line = pieces.front().phys & ~63ull;
  target->inject_error(line, line + 64, false);
  b.board.allow_error(0, b.qp[0].qpn);
  b.board.allow_error(1, b.qp[1].qpn);

  std::map<uint16_t, uint8_t> received;
  std::map<uint16_t, size_t> message_of_index;
  b.board.cqe_hook = [&](int side, int, const Cqe& cqe) {
    if (side == 1 && cqe.qpn == b.qp[1].qpn && cqe.opcode >= 4) received[cqe.wqe_index] = cqe.status;
  };
  bool ok = drive_flows(b, {&f}, uint64_t(b.opt.num("cycles", 2000000)));
  if (ok) b.quiesce(3000);

  // The receive WQEs were posted in message order from index 0
  for (size_t i = 0; i < f.messages.size(); i++) {
    auto it = received.find(uint16_t(i));
    if (it == received.end()) {
      VDL_ERROR("b's RECV %zu has no CQE", i);
      continue;
    }
    if (i < victim && it->second != VDL_ST_OK && it->second != VDL_ST_FLUSH)
      VDL_ERROR("b's RECV %zu, before the failed write, completed with status %u", i, it->second);
    if (i >= victim && it->second == VDL_ST_OK)
      VDL_ERROR("b's RECV %zu completed OK %s the message whose placement write failed", i,
                i == victim ? "as" : "after");
  }
  if (received.count(uint16_t(victim)))
    std::printf("RECV %zu, whose write failed, completed with status %u\n", victim, received[uint16_t(victim)]);
  cover("receive_write_error");
  expect_qp(b, 1, b.qp[1].qpn, VDL_QPS_ERROR, VDL_ST_AXI_ERROR);
  expect_memory(b, f, [&](size_t i) { return i < victim && received[uint16_t(i)] == VDL_ST_OK; });
  return ok;
}

// Send-side region rewrite (second-review case R-1)

// a's QP sends WRITEs of its whole source region at a low pacer rate. The source region moves to
// new pages with the same data, and its old pages go to another region and are filled with a
// marker at once. No packet that leaves after the command may carry anything but the source data.
// With rewrite_packets the region moves after that many data packets, and again after as many
// more up to rewrites times, each time rewrite_delay cycles after the last packet, so that the
// command meets packets already translated and waiting for their pacer.
bool test_send_region_rewrite(Bench& b) {
  if (!b.bring_up() || !b.connect(5, 9)) return false;
  vdl::Rng rng = b.world->rng.fork(7);
  uint32_t pd = b.qp[0].pd, qpn = b.qp[0].qpn;
  uint32_t size = uint32_t(b.opt.num("size", 8192));
  size_t count = size_t(b.opt.num("count", 8));
  Buffer source = b.host[0]->create_region(size, pd, VDL_RIGHT_LOCAL_READ, false, 0, false);
  Buffer dst = b.host[1]->create_region(uint64_t(size) * count, pd, VDL_RIGHT_REMOTE_WRITE | VDL_RIGHT_LOCAL_WRITE,
                                        false, 0, true);
  for (const vdl::Segment& s : source.translate(source.va, source.length))
    b.endpoint[0]->memory().fill_random(s.phys, s.length, rng.next());
  vdl::Bytes data = source.read(b.endpoint[0]->memory(), source.va, size);
  set_pacer(b, 0, qpn, uint32_t(b.opt.num("pace_rate", 0x2000)), uint32_t(b.opt.num("pace_burst", 1024)));

  uint64_t done_at = 0, last_packet_at = 0;
  int stale = 0, resent_after = 0;
  size_t packets = 0, packets_after = 0;
  b.board.tx_hook = [&](int side, const vdl::Packet& k, uint64_t) {
    if (side != 0 || !vdl::is_write(k.opcode)) return;
    packets++;
    last_packet_at = b.world->cycle;
    if (!done_at) return;
    packets_after++;
    bool same = k.offset + k.payload.size() <= data.size() &&
                std::equal(k.payload.begin(), k.payload.end(), data.begin() + long(k.offset));
    if (!same && stale++ < 4)
      VDL_ERROR("PSN %u (offset %u) left %llu cycles after the rewrite completed with bytes that are not the "
                "source data",
                k.psn, k.offset, (unsigned long long)(b.world->cycle - done_at));
    if (same) cover("send_rewrite_packet_after_command");
    if (k.flags & vdl::kFlagRetx) {
      resent_after++;
      cover("send_rewrite_resend_after_command");
    }
  };

  size_t sent = 0;
  size_t rewrite_after = size_t(b.opt.num("rewrite_after", 2));
  size_t rewrite_packets = size_t(b.opt.num("rewrite_packets", 0));
  int rewrites = int(b.opt.num("rewrites", 1)), rewritten = 0;
  uint64_t rewrite_delay = uint64_t(b.opt.num("rewrite_delay", 0));
  auto post = [&] {
    while (sent < count && b.host[0]->sq_space(qpn) > 0) {
      SendWqe w;
      w.opcode = VDL_WOP_WRITE;
      w.length = size;
      w.laddr = source.va;
      w.lkey = source.key;
      w.raddr = dst.va + sent * size;
      w.rkey = dst.key;
      uint16_t index = b.host[0]->post_send(qpn, w);
      ExpectedCqe e;
      e.opcode = VDL_COP_WRITE;
      e.wqe_index = index;
      e.cq = b.qp[0].send_cq;
      b.board.expect(0, qpn, false, e);
      sent++;
    }
    b.host[0]->ring_sq(qpn);
  };
  post();

  uint64_t stall_limit = uint64_t(b.opt.num("stall_limit", 300000));
  uint64_t end = b.world->cycle + uint64_t(b.opt.num("cycles", 3000000));
  b.board.last_progress = b.world->cycle;
  bool ok = true;
  while (ok && b.board.outstanding_total()) {
    b.world->run(64);
    bool due = rewrite_packets
                   ? rewritten < rewrites && packets >= rewrite_packets * size_t(rewritten + 1) &&
                         b.world->cycle >= last_packet_at + rewrite_delay
                   : !done_at && b.board.outstanding(0, qpn, false) <= count - rewrite_after;
    if (due) {
      std::vector<uint64_t> old = source.pages;
      move_region(b, 0, source, copy_pages(b, 0, source), source.key);
      if (!done_at) done_at = b.world->cycle;
      Buffer other = source;
      other.index = 3600 + uint32_t(rewritten++);
      other.key = (uint32_t(rng.below(1u << 20)) << 12) | other.index;
      move_region(b, 0, other, old, other.key);
      for (uint64_t page : old)
        for (uint64_t at = 0; at < 4096; at += 8) b.endpoint[0]->memory().write64(page + at, 0x5A17C0DE5A17C0DEull);
      cover("send_region_rewrite");
    }
    if (b.world->cycle - b.board.last_progress > stall_limit || b.world->cycle > end) {
      VDL_ERROR("hang: %zu WQEs outstanding", b.board.outstanding_total());
      ok = false;
    }
  }
  if (ok) b.quiesce(2000);
  if (!done_at) VDL_ERROR("the source region was never rewritten");
  if (rewritten < rewrites) VDL_ERROR("the source region was rewritten %d times, not %d", rewritten, rewrites);
  if (done_at && !packets_after) VDL_ERROR("no data packet left a after the first rewrite");
  for (size_t i = 0; i < count; i++) {
    uint64_t at = 0;
    for (const vdl::Segment& s : dst.translate(dst.va + i * size, size)) {
      b.board.expect_bytes(1, s.phys, vdl::Bytes(data.begin() + long(at), data.begin() + long(at + s.length)));
      at += s.length;
    }
  }
  std::printf("first rewrite completed at cycle %llu, %d rewrites, %zu of %zu data packets after it, %d of them "
              "with other bytes, %d resends after it\n",
              (unsigned long long)done_at, rewritten, packets_after, packets, stale, resent_after);
  return ok;
}

// Retransmissions by cause

// b keeps no bitmap block (pool cap 0), and the link drops the first copy of the second packet of
// each 3-packet WRITE. The third packet then finds no block, so b records a sequence NAK that
// marks the second, and the third waits for the RTO. Messages go one at a time.
//
// A resend counts under the cause of its QP's last mark. We read the marks from the wire: a
// sequence NAK, and in duplicate-ACK mode the threshold's duplicate ACK and the ACKs of its
// recovery, each mark one PSN with the loss mode's cause. Any other resend belongs to an RTO
// expiry, which resends from UNA upwards, so a resend at or below the last one starts the next
// expiry's run. b may send the NAK in place of the ACK for the first packet, and then the RTO can
// fire before the NAK's resend is acknowledged, so a round can resend every PSN under RTO.
bool test_retx_causes(Bench& b) {
  if (!b.bring_up() || !b.connect(5, 9)) return false;
  uint32_t qa = b.qp[0].qpn, qb = b.qp[1].qpn;
  uint32_t mtu = b.qp[0].mtu();
  int mode = b.qp[0].loss_mode;
  int threshold = b.qp[0].dupack_threshold;
  Flow f = make_flow(b, 0, size_t(b.opt.num("count", 6)), b.world->rng.fork(7));
  for (const Message& m : f.messages)
    if (responses_of(m.length, mtu) != 3 || m.read()) {
      VDL_ERROR("every message must be a WRITE of 3 packets (--sizes, --mtu, --ops)");
      return false;
    }

  std::set<uint32_t> dropped;
  b.world->link[0]->rule = [&](const vdl::Packet& k) {
    if (vdl::is_request(k.opcode) && k.offset == mtu && !(k.flags & vdl::kFlagRetx) && !dropped.count(k.psn)) {
      dropped.insert(k.psn);
      std::printf("cycle %llu: PSN %u dropped on the link\n", (unsigned long long)b.world->cycle, k.psn);
      return Verdict::kDrop;
    }
    return Verdict::kPass;
  };

  // a's view of its QP, kept from the frames at its ports
  uint32_t una = b.qp[0].send_psn, next = una, recovery_psn = 0;
  int duplicates = 0;
  bool recovering = false, rto_cause = false;
  std::set<uint32_t> marked;
  uint32_t last_rto_psn = 0;
  uint64_t by_mode = 0, by_rto = 0, runs = 0, naks = 0;
  auto mark = [&](uint32_t psn) {
    marked.insert(psn);
    rto_cause = false;
  };
  b.board.tx_hook = [&](int side, const vdl::Packet& k, uint64_t cycle) {
    if (side == 1 && vdl::is_ack_or_nak(k.opcode))
      std::printf("cycle %llu: b sent %s for PSN %u\n", (unsigned long long)cycle,
                  k.opcode == vdl::kNak ? "a NAK" : "an ACK", k.psn);
    if (side == 1 && k.opcode == vdl::kNak && k.syndrome == vdl::kSynSequence) naks++;
    if (side != 0 || !vdl::is_request(k.opcode)) return;
    if (!(k.flags & vdl::kFlagRetx)) {
      if (!psn_before(k.psn, next)) next = psn_add(k.psn, 1);
      std::printf("cycle %llu: PSN %u sent\n", (unsigned long long)cycle, k.psn);
      return;
    }
    bool by_mark = !rto_cause && marked.count(k.psn);
    if (by_mark) {
      by_mode++;
      marked.erase(k.psn);
    } else {
      if (!rto_cause || !psn_before(last_rto_psn, k.psn)) runs++;
      rto_cause = true;
      marked.clear();
      last_rto_psn = k.psn;
      by_rto++;
    }
    std::printf("cycle %llu: PSN %u resent (%s, %s)\n", (unsigned long long)cycle, k.psn,
                dropped.count(k.psn) ? "dropped first copy" : "not dropped", by_mark ? "marked" : "RTO");
  };
  b.board.rx_hook = [&](int side, const vdl::Packet& k, uint64_t cycle) {
    if (side != 0 || !vdl::is_ack_or_nak(k.opcode)) return;
    std::printf("cycle %llu: a received %s for PSN %u\n", (unsigned long long)cycle,
                k.opcode == vdl::kNak ? "a NAK" : "an ACK", k.psn);
    if (k.opcode == vdl::kNak) {
      if (k.syndrome == vdl::kSynSequence) mark(k.psn);
      return;
    }
    if (psn_before(una, k.psn) && !psn_before(next, k.psn)) {
      una = k.psn;
      duplicates = 0;
      if (recovering && psn_before(recovery_psn, una))
        recovering = false;
      else if (recovering && una != next)
        mark(una);
    } else if (k.psn == una && una != next && mode == 0 && ++duplicates == threshold) {
      mark(una);
      recovering = true;
      recovery_psn = psn_add(next, -1);
    }
  };

  uint64_t before[7];
  for (uint32_t event = 2; event <= 6; event++) before[event] = qp_counter(b, 0, qa, event);
  uint64_t naks_before = b.rtl(1) ? qp_counter(b, 1, qb, 11) : 0;

  bool ok = true;
  uint64_t limit = uint64_t(b.opt.num("step_limit", 200000));
  while (ok && !f.done()) {
    post_some(b, f, 1);
    ok = b.world->run_until([&] { return b.board.outstanding_total() == 0; }, limit, "the message's completion");
  }
  if (ok) b.quiesce(2000);
  expect_memory(b, f, [](size_t) { return true; });
  check_state(b, 0, VDL_QPS_RTS);
  check_state(b, 1, VDL_QPS_RTS);

  // Expected from the wire: marked resends under the loss mode's cause, the rest under RTO
  uint64_t rounds = f.messages.size();
  uint64_t want[7] = {};
  want[mode == 1 ? 3 : 2] = by_mode;
  want[4] = by_rto;
  want[6] = runs;
  static const char* const names[] = {"", "", "duplicate-ACK", "bitmap round", "RTO", "RNR", "timeouts"};
  for (uint32_t event = 2; event <= 6; event++) {
    uint64_t seen = qp_counter(b, 0, qa, event) - before[event];
    std::printf("QP %u %s: %llu counted, %llu expected\n", qa, names[event], (unsigned long long)seen,
                (unsigned long long)want[event]);
    if (seen != want[event])
      VDL_ERROR("QP %u counted %llu for %s, expected %llu", qa, (unsigned long long)seen, names[event],
                (unsigned long long)want[event]);
  }
  if (!by_mode || runs < rounds)
    VDL_ERROR("%llu marked resends and %llu RTO runs in %llu rounds, expected at least one marked resend and one "
              "RTO run per round",
              (unsigned long long)by_mode, (unsigned long long)runs, (unsigned long long)rounds);
  if (naks != rounds)
    VDL_ERROR("b sent %llu sequence NAKs in %llu rounds, expected one per round", (unsigned long long)naks,
              (unsigned long long)rounds);
  if (b.rtl(1)) {
    uint64_t counted = qp_counter(b, 1, qb, 11) - naks_before;
    if (counted != naks)
      VDL_ERROR("b counted %llu NAKs sent, %llu left its port", (unsigned long long)counted, (unsigned long long)naks);
  }
  b.drops_expected |= 1u << vdl::kDropPool;
  cover("retransmission_causes_mixed");
  return ok;
}

// READ requests beyond the responder's 32 READ-response jobs

// Every READ request of a is held on the link until all have been sent, then they reach b
// together, so the last ones find every job of b taken.
bool test_read_jobs_full(Bench& b) {
  if (!b.bring_up()) return false;
  int qps = int(b.opt.num("qps", 33));
  std::vector<Lane> lanes(static_cast<size_t>(qps));
  vdl::Rng rng = b.world->rng.fork(7);
  for (int i = 0; i < qps; i++) {
    if (!open_lane(b, lanes[size_t(i)], uint32_t(10 + i), uint32_t(100 + i), i == 0)) return false;
    use_lane(b, lanes[size_t(i)]);
    lanes[size_t(i)].flow = make_flow(b, 0, size_t(b.opt.num("count", 1)), rng.fork(uint64_t(i)));
    lanes[size_t(i)].has_flow = true;
  }

  // Requests of at most 16 responses each, all inside the window
  size_t requests = 0;
  for (Lane& lane : lanes)
    for (const Message& m : lane.flow.messages) requests += (responses_of(m.length, lane.qp[0].mtu()) + 15) / 16;

  Link& forward = *b.world->link[0];
  bool released = false;
  forward.rule = [&](const vdl::Packet& k) {
    return !released && k.opcode == vdl::kReadRequest ? Verdict::kPark : Verdict::kPass;
  };
  std::map<uint32_t, uint64_t> first_response;
  std::map<uint32_t, std::set<uint32_t>> named;  // PSNs named by the NAKs that reached a, by QP of b
  std::map<uint32_t, uint32_t> peer;
  for (Lane& lane : lanes) peer[lane.qp[0].qpn] = lane.qp[1].qpn;
  uint64_t released_at = 0, naks = 0, resent = 0, unasked = 0;
  uint32_t last_qpn = 0;
  b.board.tx_hook = [&](int side, const vdl::Packet& k, uint64_t cycle) {
    if (side == 1 && vdl::is_read_response(k.opcode) && !first_response.count(k.qpn)) first_response[k.qpn] = cycle;
    if (side == 1 && k.opcode == vdl::kNak) {
      naks++;
      if (k.syndrome != vdl::kSynSequence) VDL_ERROR("b sent NAK %s, expected a sequence NAK", k.describe().c_str());
    }
    if (side == 0 && vdl::is_request(k.opcode) && (k.flags & vdl::kFlagRetx)) {
      resent++;
      if (!named[k.qpn].count(k.psn) && unasked++ < 5) {
        std::string psns;
        for (uint32_t psn : named[k.qpn]) psns += " " + std::to_string(psn);
        VDL_ERROR("a resent %s with no NAK naming its PSN (NAKs for%s)", k.describe().c_str(), psns.c_str());
      }
    }
  };
  b.board.rx_hook = [&](int side, const vdl::Packet& k, uint64_t) {
    if (side == 0 && k.opcode == vdl::kNak) named[peer[k.qpn]].insert(k.psn);
  };
  uint64_t timeouts_before = 0;
  for (int i = 0; i < qps; i++) timeouts_before += qp_counter(b, 0, uint32_t(10 + i), 6);

  std::vector<Lane*> all;
  for (Lane& lane : lanes) all.push_back(&lane);
  bool ok = drive_lanes(b, all, uint64_t(b.opt.num("cycles", 2000000)), [&] {
    if (released || forward.parked.size() < requests) return;
    vdl::Packet k;
    if (vdl::parse_frame(forward.parked.back().bytes, &k) == vdl::ParseStatus::kGood)
      for (Lane& lane : lanes)
        if (lane.qp[1].qpn == k.qpn) last_qpn = lane.qp[0].qpn;
    released = true;
    released_at = b.world->cycle;
    forward.unpark(b.world->cycle);
    cover("read_jobs_oversubscribed");
  });
  if (ok) b.quiesce(2000);
  if (!released) VDL_ERROR("only %zu of %zu READ requests were ever held together", forward.parked.size(), requests);

  uint64_t timeouts = 0;
  for (int i = 0; i < qps; i++) timeouts += qp_counter(b, 0, uint32_t(10 + i), 6);
  timeouts -= timeouts_before;
  if (timeouts) VDL_ERROR("a counted %llu RTO expiries, expected none", (unsigned long long)timeouts);
  if (released && !naks) VDL_ERROR("b sent no NAK for the READ requests beyond its %zu jobs", vdl::kReadJobs);
  if (naks) cover("read_jobs_nak");
  for (Lane& lane : lanes) {
    expect_memory(b, lane.flow, [](size_t) { return true; });
    expect_qp(b, 0, lane.qp[0].qpn, VDL_QPS_RTS, -1);
    expect_qp(b, 1, lane.qp[1].qpn, VDL_QPS_RTS, -1);
  }
  auto last = first_response.find(last_qpn);
  std::printf("%zu READ requests of %d QPs released at cycle %llu; the last (to QP %u) was first answered %lld "
              "cycles later; %llu NAKs, %llu resent requests, %llu RTO expiries\n",
              requests, qps, (unsigned long long)released_at, last_qpn,
              last == first_response.end() ? -1LL : (long long)(last->second - released_at), (unsigned long long)naks,
              (unsigned long long)resent, (unsigned long long)timeouts);
  return ok;
}

// CQ overflow

// The small CQ's interrupt and irq_err while the CQ overflows. CQEs written are counted from their write
// responses. A dropped CQE is not written, so with a count above the ring size only the time can fire.
// After the overflow the CQ is re-armed with CI left at 0: the ring stays full, so irq_cq must stay low.
class OverflowIrq {
 public:
  OverflowIrq(Bench& bench, int cq, int log) : b_(bench), cq_(cq), log_(log) {
    count = uint32_t(b_.opt.num("irq_count", 0));
    time = uint32_t(b_.opt.num("irq_time", 1000));
    on = count > 0;
    if (!on) return;
    rtl_ = b_.rtl(0);
    if (!rtl_) {
      VDL_ERROR("the interrupt checks read a's outputs, so a must be RTL");
      on = false;
      return;
    }
    tick_ = b_.host_config[0].tick;
    b_.endpoint[0]->reg_write(VDL_REG_IRQ_ENABLE, VDL_IRQ_CQ_OVERFLOW);
    b_.board.write_response_hook = [this](int side, uint64_t address, uint64_t, uint64_t, uint64_t cycle) {
      uint64_t base = b_.host[0]->cq_base(cq_);
      if (side != 0 || address < base || address >= base + (32ull << log_)) return;
      if (!written_++) first_ = cycle;
      if (written_ == count) count_met_ = cycle;
    };
    // The ring is full once its size of CQE writes has been requested, before their responses
    b_.board.requested_write_hook = [this](int side, uint64_t address, uint64_t, uint64_t cycle) {
      uint64_t base = b_.host[0]->cq_base(cq_);
      if (side != 0 || address < base || address >= base + (32ull << log_)) return;
      if (++requested_ == (1u << log_)) full_at_ = cycle;
    };
    poll_ = b_.world->background;
    b_.world->background = [this] {
      poll_();
      step();
    };
  }

  // Called once CQ_OVERFLOW was read in IRQ_STATUS and the traffic settled
  void finish() {
    if (!level_) fault("irq_cq was low after the overflow, with no re-arm", b_.world->cycle);
    if (!err_level_) fault("irq_err was low with CQ_OVERFLOW set and enabled", b_.world->cycle);
    rearming_ = true;
    b_.endpoint[0]->reg_write(VDL_REG_CQ_CI(cq_), VDL_CQ_ARM);
    b_.world->run(16);
    if (level_) fault("irq_cq stayed high after the re-arm", b_.world->cycle);
    rearming_ = false;
    armed_ = true;
    rearmed_ = true;
    written_after_ = written_;
    b_.world->run(uint64_t(b_.opt.num("irq_quiet", 3000)));
    std::printf("irq_cq[%d] (count %u, time %u ticks of %llu cycles): %u CQEs written, the ring full by requests at %llu, "
                "rose at %llu, %llu cycles after the first CQE's write response; irq_err rose at %llu; %d faults\n",
                cq_, count, time, (unsigned long long)tick_, written_, (unsigned long long)full_at_,
                (unsigned long long)rose_at_, (unsigned long long)(rose_at_ - first_), (unsigned long long)err_rose_at_,
                faults_);
    if (rises_ != 1) VDL_ERROR("irq_cq[%d] rose %d times before the clear, expected once", cq_, rises_);
  }

  // Called before and after IRQ_STATUS is cleared by its write of ones
  void before_clear() { clearing_ = true; }
  void after_clear() {
    b_.world->run(16);
    if (err_level_) fault("irq_err stayed high after IRQ_STATUS was cleared", b_.world->cycle);
    b_.world->background = poll_;
    b_.board.write_response_hook = nullptr;
    b_.board.requested_write_hook = nullptr;
  }

  bool on = false;
  uint32_t count = 0, time = 0;

 private:
  void fault(const char* what, uint64_t cycle) {
    if (faults_++ < 8)
      VDL_ERROR("CQ %d: %s at cycle %llu (%u CQEs written, the first at %llu, count %u, time %u ticks)", cq_, what,
                (unsigned long long)cycle, written_, (unsigned long long)first_, count, time);
  }
  void step() {
    uint64_t cycle = b_.world->cycle, bits = rtl_->irq_cq();
    if ((bits & ~(1ull << cq_)) && faults_++ < 8)
      VDL_ERROR("irq_cq %#llx has a CQ other than %d high at cycle %llu", (unsigned long long)bits, cq_,
                (unsigned long long)cycle);
    bool high = (bits >> cq_) & 1;
    uint32_t since = written_ - written_after_;
    bool by_count = since && since >= count;
    bool by_time = since && cycle > first_ + uint64_t(time - 1) * tick_;
    if (high && !level_) {
      if (!armed_)
        fault("irq_cq rose while not armed", cycle);
      else if (!by_count && !by_time)
        fault("irq_cq rose before its count or time was reached", cycle);
      rises_ += !rearmed_;
      rose_at_ = cycle;
      armed_ = false;
    } else if (!high && level_ && !rearming_) {
      fault("irq_cq fell without a re-arm", cycle);
    } else if (!high && armed_ && since && !rearmed_) {
      uint64_t due = first_ + uint64_t(time) * tick_ + 4;
      if (by_count) due = std::min(due, count_met_ + 64);
      if (cycle > due) {
        fault("irq_cq was still low past its due cycle", cycle);
        armed_ = false;
      }
    }
    level_ = high;

    // irq_err may rise only once the ring is full, and falls only when IRQ_STATUS is cleared
    bool err = rtl_->irq_err();
    if (err && !err_level_) {
      err_rose_at_ = cycle;
      if (!full_at_) fault("irq_err rose before the ring was full", cycle);
    } else if (!err && err_level_ && !clearing_) {
      fault("irq_err fell before IRQ_STATUS was cleared", cycle);
    }
    err_level_ = err;
  }

  Bench& b_;
  RtlEndpointBase* rtl_ = nullptr;
  std::function<void()> poll_;
  int cq_, log_;
  uint64_t tick_ = 0, first_ = 0, count_met_ = 0, full_at_ = 0, rose_at_ = 0, err_rose_at_ = 0;
  uint32_t written_ = 0, written_after_ = 0, requested_ = 0;
  int rises_ = 0, faults_ = 0;
  bool armed_ = true, rearmed_ = false, rearming_ = false, clearing_ = false, level_ = false, err_level_ = false;
};

// QP 5 of a completes on a small CQ that software never reads, so its ring fills. The next CQE must be
// dropped, the CQ marked overflowed, CQ_OVERFLOW raised and QP 5 alone moved to ERROR with that cause,
// while QP 6 carries traffic on CQ 0. WRITE_CQ then clears the CQ, and QP 5, set up again, completes a
// clean round on it.
bool test_cq_overflow(Bench& b) {
  if (!b.bring_up()) return false;
  int cq = int(b.opt.num("small_cq", 2)), log = int(b.opt.num("small_cq_log", 3));
  uint32_t size = 1u << log;
  size_t count = size_t(b.opt.num("count", 12));
  if (count <= size) {
    VDL_ERROR("the test needs more WQEs than the %u entries of the small CQ", size);
    return false;
  }

  Lane clean, full;
  if (!open_lane(b, clean, 6, 10, true)) return false;
  clean.flow = make_flow(b, 0, count, b.world->rng.fork(5));
  clean.has_flow = true;
  Host& a = *b.host[0];
  a.create_cq(cq, log);
  a.unpolled.insert(cq);
  b.qp[0].send_cq = cq;
  if (!open_lane(b, full, 5, 9, false)) return false;

  // With --irq_count the small CQ also interrupts, and irq_err follows CQ_OVERFLOW alone
  OverflowIrq watch(b, cq, log);
  if (watch.on) a.create_cq(cq, log, watch.count, watch.time, true);

  // QP 5's WRITEs are posted by hand, since their CQEs are read here and not by the poller
  use_lane(b, full);
  Flow f = make_flow(b, 0, count, b.world->rng.fork(6));
  for (Message& m : f.messages) {
    SendWqe w;
    w.opcode = m.opcode;
    w.length = m.length;
    w.laddr = m.src;
    w.lkey = f.src.key;
    w.raddr = m.dst;
    w.rkey = f.dst.key;
    w.imm = m.imm;
    a.post_send(5, w);
    m.posted = true;
  }
  a.ring_sq(5);
  b.board.allow_error(0, 5);
  // ACKs of QP 5 still on the link when it enters ERROR are dropped there
  b.drops_expected |= 1u << vdl::kDropQpState;

  uint32_t irq = 0;
  b.world->run_until(
      [&] {
        if (b.world->cycle % 64) return false;
        irq = b.endpoint[0]->reg_read(VDL_REG_IRQ_STATUS);
        return (irq & VDL_IRQ_CQ_OVERFLOW) != 0;
      },
      uint64_t(b.opt.num("cycles", 200000)), "CQ_OVERFLOW in IRQ_STATUS");
  bool ok = drive_lanes(b, {&clean}, uint64_t(b.opt.num("cycles", 200000)));
  if (ok) b.quiesce(2000);

  // The ring holds exactly its size of CQEs, the first WQEs in order, and the CQ is marked
  uint32_t pi = b.endpoint[0]->reg_read(VDL_REG_CQ_PI(cq));
  if (pi != (size | VDL_CQ_OVERFLOW))
    VDL_ERROR("CQ_PI(%d) reads %#x, expected %#x (PI %u and the overflow bit)", cq, pi, size | VDL_CQ_OVERFLOW, size);
  for (uint32_t i = 0; i < size; i++) {
    uint8_t e[32];
    b.endpoint[0]->memory().read(a.cq_base(cq) + 32ull * i, e, 32);
    uint32_t qpn = uint32_t(vdl::get_le(e + 4, 4)), length = uint32_t(vdl::get_le(e + 8, 4));
    uint16_t index = uint16_t(vdl::get_le(e + 2, 2));
    if (e[0] != VDL_COP_WRITE || e[1] != VDL_ST_OK || index != i || qpn != 5 || length != f.messages[i].length ||
        e[31] != 1)
      VDL_ERROR("CQE %u of CQ %d: opcode %u status %u index %u QPN %u length %u phase byte %u, expected a WRITE of "
                "%u bytes completing OK at index %u of QP 5 with phase 1",
                i, cq, e[0], e[1], index, qpn, length, e[31], f.messages[i].length, i);
  }
  if (!(irq & VDL_IRQ_QP_ERROR)) VDL_ERROR("IRQ_STATUS %#x without QP_ERROR", irq);
  if (watch.on) watch.finish();
  uint32_t err_qp = b.endpoint[0]->reg_read(VDL_REG_ERR_QP);
  if ((err_qp & 1023) != 5 || ((err_qp >> 16) & 15) != VDL_ST_CQ_OVERFLOW)
    VDL_ERROR("ERR_QP reads %#x, expected QP 5 with cause CQ_OVERFLOW", err_qp);
  expect_qp(b, 0, 5, VDL_QPS_ERROR, VDL_ST_CQ_OVERFLOW);
  expect_qp(b, 1, 9, VDL_QPS_RTS, -1);
  expect_qp(b, 0, 6, VDL_QPS_RTS, -1);
  expect_qp(b, 1, 10, VDL_QPS_RTS, -1);
  expect_memory(b, clean.flow, [](size_t) { return true; });
  // Every WRITE up to the one whose CQE found the ring full was acknowledged, so it is in place
  expect_memory(b, f, [size](size_t i) { return i <= size; });

  // IRQ_STATUS clears by writing ones, and WRITE_CQ clears PI, CI and the overflow bit
  if (watch.on) watch.before_clear();
  b.endpoint[0]->reg_write(VDL_REG_IRQ_STATUS, VDL_IRQ_CQ_OVERFLOW | VDL_IRQ_QP_ERROR);
  irq = b.endpoint[0]->reg_read(VDL_REG_IRQ_STATUS);
  if (irq & (VDL_IRQ_CQ_OVERFLOW | VDL_IRQ_QP_ERROR)) VDL_ERROR("IRQ_STATUS reads %#x after its write of ones", irq);
  if (watch.on) watch.after_clear();
  a.create_cq(cq, log);
  a.unpolled.erase(cq);
  pi = b.endpoint[0]->reg_read(VDL_REG_CQ_PI(cq));
  if (pi) VDL_ERROR("CQ_PI(%d) reads %#x after WRITE_CQ, expected 0", cq, pi);

  // A new connection of QP 5 completes a clean round on the cleared CQ
  b.host[1]->modify_state(9, VDL_QPS_ERROR);
  for (int side = 0; side < 2; side++) {
    if (!wait_drained(b, side, full.qp[side].qpn)) return false;
    b.host[side]->modify_state(full.qp[side].qpn, VDL_QPS_RESET);
  }
  b.board.reopen(0, 5);
  b.board.reopen(1, 9);
  Lane again;
  b.qp[0].send_psn = psn_add(b.qp[0].send_psn, 0x1000);
  b.qp[1].recv_psn = b.qp[0].send_psn;
  if (!open_lane(b, again, 5, 9, false)) return false;
  use_lane(b, again);
  again.flow = make_flow(b, 0, count, b.world->rng.fork(8));
  again.has_flow = true;
  if (ok) ok = drive_lanes(b, {&again}, uint64_t(b.opt.num("cycles", 200000)));
  if (ok) b.quiesce(2000);
  expect_memory(b, again.flow, [](size_t) { return true; });
  expect_qp(b, 0, 5, VDL_QPS_RTS, -1);
  expect_qp(b, 1, 9, VDL_QPS_RTS, -1);
  return ok;
}

// CQ interrupts and their moderation

// What irq_cq[q] may do, from the CQE write responses and the arms the test makes. A CQ fires once per
// arm, when its CQEs written since the arm reach the count or the first of them is the time old.
struct IrqRule {
  int cq = 0;
  uint32_t count = 1, time = 0;
  bool armed = true, level = false, rearming = false;
  uint32_t written = 0;
  uint64_t first = 0, count_met = 0, rises = 0, last_delay = 0;
};

bool test_cq_interrupts(Bench& b) {
  if (!b.bring_up()) return false;
  RtlEndpointBase* rtl = b.rtl(0);
  if (!rtl) {
    VDL_ERROR("the test reads a's interrupt outputs, so a must be RTL");
    return false;
  }
  uint64_t tick = b.host_config[0].tick;
  uint64_t allowance = uint64_t(b.opt.num("allowance", 64));
  uint64_t settle = uint64_t(b.opt.num("settle", 3000));
  uint64_t limit = uint64_t(b.opt.num("cycles", 200000));
  int log = int(b.opt.num("small_cq_log", 6));
  Host& a = *b.host[0];

  // CQ 2 moderated by count, CQ 3 by time, CQ 4 on every CQE; CQs 0 and 1 keep their interrupt off
  std::vector<IrqRule> rules(3);
  rules[0] = {2, uint32_t(b.opt.num("mod_count", 4)), 1000};
  rules[1] = {3, 64, uint32_t(b.opt.num("mod_time", 20))};
  rules[2] = {4, 0, 1000};
  for (IrqRule& r : rules) a.create_cq(r.cq, log, r.count, r.time, true);

  // An idle pair gives the settings that the three measured pairs copy, each with its own send CQ
  Lane idle, lanes[3];
  const uint32_t qpns[3][2] = {{5, 9}, {6, 10}, {7, 11}};
  if (!open_lane(b, idle, 20, 30, true)) return false;
  for (int i = 0; i < 3; i++) {
    b.qp[0].send_cq = rules[size_t(i)].cq;
    if (!open_lane(b, lanes[i], qpns[i][0], qpns[i][1], false)) return false;
  }

  // Every CQE write response of a, and the irq level after every edge
  // The moderation time runs down at each tick after the first CQE's write response
  b.board.write_response_hook = [&](int side, uint64_t address, uint64_t, uint64_t, uint64_t cycle) {
    if (side != 0) return;
    for (IrqRule& r : rules) {
      uint64_t base = a.cq_base(r.cq);
      if (address < base || address >= base + (32ull << log) || !r.armed) continue;
      if (!r.written++) r.first = cycle;
      if (r.written >= r.count && !r.count_met) r.count_met = cycle;
    }
  };
  int faults = 0;
  auto fault = [&](const char* what, const IrqRule& r, uint64_t cycle) {
    if (faults++ < 8)
      VDL_ERROR("irq_cq[%d] %s at cycle %llu (%u CQEs since the arm, the first at %llu, count %u, time %u ticks)",
                r.cq, what, (unsigned long long)cycle, r.written, (unsigned long long)r.first, r.count, r.time);
  };
  auto step = [&] {
    uint64_t cycle = b.world->cycle, bits = rtl->irq_cq();
    if (bits & 3) {
      if (faults++ < 8) VDL_ERROR("irq_cq of CQs 0 or 1, whose interrupt is off, is high at cycle %llu", (unsigned long long)cycle);
    }
    if (rtl->irq_err() && faults++ < 8) VDL_ERROR("irq_err is high at cycle %llu", (unsigned long long)cycle);
    for (IrqRule& r : rules) {
      bool high = (bits >> r.cq) & 1;
      bool by_time = r.written && (r.time == 0 || cycle > r.first + uint64_t(r.time - 1) * tick);
      bool by_count = r.written && (r.count == 0 || r.written >= r.count);
      if (high && !r.level) {
        if (!r.armed)
          fault("rose while not armed", r, cycle);
        else if (!by_time && !by_count)
          fault("rose before its count or time was reached", r, cycle);
        r.rises++;
        r.armed = false;
        r.last_delay = cycle - r.first;
      } else if (!high && r.level && !r.rearming) {
        fault("fell without a re-arm", r, cycle);
      } else if (!high && r.armed && r.written) {
        uint64_t due = r.count_met && (r.count == 0 || r.written >= r.count) ? r.count_met + allowance : UINT64_MAX;
        if (r.time == 0) due = std::min(due, r.first + allowance);
        else due = std::min(due, r.first + uint64_t(r.time) * tick + 4);
        if (cycle > due) {
          fault("was still low past its due cycle", r, cycle);
          r.armed = false;
        }
      }
      r.level = high;
    }
  };
  std::function<void()> poll = b.world->background;
  b.world->background = [&, poll] {
    poll();
    step();
  };

  // Posts n WRITEs on a lane, runs until they complete, then lets the line settle
  auto round = [&](int lane, size_t n) {
    use_lane(b, lanes[lane]);
    lanes[lane].flow = make_flow(b, 0, n, b.world->rng.fork(200 + uint64_t(rules[size_t(lane)].rises) * 7 + n));
    lanes[lane].has_flow = true;
    post_lane(b, lanes[lane], n);
    uint32_t qpn = lanes[lane].qp[0].qpn;
    bool done = b.world->run_until([&] { return b.board.outstanding(0, qpn, false) == 0; }, limit, "the completions");
    b.world->run(settle);
    expect_memory(b, lanes[lane].flow, [](size_t) { return true; });
    return done;
  };
  auto rearm = [&](IrqRule& r) {
    r.rearming = true;
    b.endpoint[0]->reg_write(VDL_REG_CQ_CI(r.cq), a.cq_ci(r.cq) | VDL_CQ_ARM);
    b.world->run(16);
    if (r.level) fault("stayed high after the re-arm", r, b.world->cycle);
    r.rearming = false;
    r.armed = true;
    r.written = 0;
    r.count_met = 0;
  };

  IrqRule& by_count = rules[0];
  bool ok = round(0, by_count.count - 1);
  if (by_count.rises) fault("rose with one CQE short of the count", by_count, b.world->cycle);
  ok = ok && round(0, 1);
  ok = ok && round(0, 2);
  rearm(by_count);
  ok = ok && round(0, by_count.count);
  ok = ok && round(1, 1);
  ok = ok && round(2, 1);
  b.world->background = poll;
  b.board.write_response_hook = nullptr;

  const uint64_t want[3] = {2, 1, 1};
  for (size_t i = 0; i < rules.size(); i++) {
    if (rules[i].rises != want[i])
      VDL_ERROR("irq_cq[%d] rose %llu times, expected %llu", rules[i].cq, (unsigned long long)rules[i].rises,
                (unsigned long long)want[i]);
  }
  std::printf("interrupts: CQ 2 (count %u) rose %llu times, CQ 3 (time %u ticks of %llu cycles) %llu times, %llu "
              "cycles after its CQE's write response, CQ 4 (count 0) %llu times, %llu cycles after, %d faults\n",
              by_count.count, (unsigned long long)rules[0].rises, rules[1].time, (unsigned long long)tick,
              (unsigned long long)rules[1].rises, (unsigned long long)rules[1].last_delay,
              (unsigned long long)rules[2].rises, (unsigned long long)rules[2].last_delay, faults);
  for (int i = 0; i < 3; i++) {
    expect_qp(b, 0, qpns[i][0], VDL_QPS_RTS, -1);
    expect_qp(b, 1, qpns[i][1], VDL_QPS_RTS, -1);
  }
  return ok;
}

// Back-to-back minimum frames into b

// a's request frames for single-packet WRITEs on several QPs are parked on the link until all are
// sent, then let go at once, so b's receive MAC offers them back to back. b must take every one: no
// drop at any class, no resend from a, and memory and completions exact. One WRITE per QP goes first,
// unparked, so that b has every translation cached and no request of the burst waits for a host read.
// With --drops_allowed (a receive MAC above the line rate) drops are reported and only placement and
// the MAC's tready are checked.
bool test_rx_min_frames(Bench& b) {
  if (!b.bring_up()) return false;
  size_t qps = size_t(b.opt.num("qps", 4)), per_qp = size_t(b.opt.num("count", 120));
  std::vector<Lane> lanes(qps);
  for (size_t i = 0; i < qps; i++)
    if (!open_lane(b, lanes[i], uint32_t(5 + i), uint32_t(40 + i), i == 0)) return false;

  bool parking = false, released = false, drops_allowed = b.opt.num("drops_allowed", 0) != 0;
  size_t parked = 0, delivered = 0, resent = 0;
  uint64_t first = 0, last = 0, bytes = 0;
  b.world->link[0]->rule = [&](const vdl::Packet& k) {
    if (!parking || !vdl::is_request(k.opcode)) return Verdict::kPass;
    parked++;
    return Verdict::kPark;
  };
  b.board.rx_hook = [&](int side, const vdl::Packet& k, uint64_t cycle) {
    if (side != 1 || !vdl::is_request(k.opcode) || !released) return;
    if (!delivered++) first = cycle;
    last = cycle;
    bytes += vdl::wire_bytes(k.payload.size() + size_t(vdl::kMinFrame));
  };
  b.board.tx_hook = [&](int side, const vdl::Packet& k, uint64_t) {
    if (side == 0 && released && vdl::is_request(k.opcode) && (k.flags & vdl::kFlagRetx)) resent++;
  };

  // One WRITE per QP to warm b's translations, then every other WRITE posted at once and parked
  std::vector<Lane*> all;
  for (size_t i = 0; i < qps; i++) {
    use_lane(b, lanes[i]);
    lanes[i].flow = make_flow(b, 0, per_qp + 1, b.world->rng.fork(300 + i));
    lanes[i].has_flow = true;
    post_lane(b, lanes[i], 1);
    all.push_back(&lanes[i]);
  }
  if (!b.world->run_until([&] { return b.board.outstanding_total() == 0; }, 100000, "the warm-up WRITEs")) return false;
  b.quiesce(500);
  parking = true;
  for (size_t i = 0; i < qps; i++) post_lane(b, lanes[i], per_qp);
  size_t total = qps * per_qp;
  if (!b.world->run_until([&] { return parked == total; }, uint64_t(b.opt.num("park_limit", 50000)),
                          "every request frame parked"))
    return false;
  parking = false;
  released = true;
  b.world->link[0]->unpark(b.world->cycle);
  bool ok = drive_lanes(b, all, uint64_t(b.opt.num("cycles", 200000)));
  if (ok) b.quiesce(2000);
  for (Lane& lane : lanes) expect_memory(b, lane.flow, [](size_t) { return true; });

  // Drops of every reason and class at b
  uint64_t drops = 0;
  Endpoint& e = *b.endpoint[1];
  for (uint32_t cls = 0; cls < 8; cls++) {
    for (uint32_t reason = 0; reason < 16; reason++) {
      e.reg_write(VDL_REG_CNT_INDEX, VDL_CNT_INDEX_CLASS(cls, 16 + reason));
      uint64_t n = e.reg_read(VDL_REG_CNT_LO) | uint64_t(e.reg_read(VDL_REG_CNT_HI)) << 32;
      if (n && !drops_allowed) VDL_ERROR("b counted %llu drops of reason %u in class %u", (unsigned long long)n, reason, cls);
      drops += n;
    }
  }
  double span = double(last - first + 1);
  double offered = 100.0 * double(bytes) / (span * 12500.0 / 384.0);
  std::printf("TARGET %zu request frames of %llu to %llu wire bytes delivered to b back to back in %.0f cycles "
              "(%.1f %% of 100 Gb/s), %llu drops at b, %zu resends from a (target none), make test (%s)\n",
              delivered, (unsigned long long)vdl::wire_bytes(size_t(vdl::kMinFrame)),
              (unsigned long long)(bytes / std::max<size_t>(delivered, 1)), span, offered, (unsigned long long)drops,
              resent, b.name.c_str());
  if (delivered < total) VDL_ERROR("%zu request frames reached b, expected %zu", delivered, total);
  if (!drops_allowed && delivered != total) VDL_ERROR("%zu request frames reached b, expected %zu", delivered, total);
  if (resent && !drops_allowed) VDL_ERROR("a resent %zu requests, so b lost some of the burst", resent);
  for (size_t i = 0; i < qps; i++) {
    expect_qp(b, 0, lanes[i].qp[0].qpn, VDL_QPS_RTS, -1);
    expect_qp(b, 1, lanes[i].qp[1].qpn, VDL_QPS_RTS, -1);
  }
  return ok;
}

}  // namespace

bool run_more_test(const std::string& test, Bench& b, bool* ok) {
  if (test == "read_source")
    *ok = test_read_source(b);
  else if (test == "read_response_run")
    *ok = test_read_response_run(b);
  else if (test == "receive_write_error")
    *ok = test_receive_write_error(b);
  else if (test == "send_region_rewrite")
    *ok = test_send_region_rewrite(b);
  else if (test == "retx_causes")
    *ok = test_retx_causes(b);
  else if (test == "read_jobs_full")
    *ok = test_read_jobs_full(b);
  else if (test == "cq_overflow")
    *ok = test_cq_overflow(b);
  else if (test == "cq_interrupts")
    *ok = test_cq_interrupts(b);
  else if (test == "rx_min_frames")
    *ok = test_rx_min_frames(b);
  else
    return false;
  return true;
}

}  // namespace tb
