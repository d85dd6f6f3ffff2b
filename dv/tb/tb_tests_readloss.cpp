// Top-level tests of READ and of loss recovery
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <optional>
#include <set>

#include "tb_cover.h"
#include "tb_flow.h"
#include "tb_lanes.h"
#include "tb_model_endpoint.h"

namespace tb {

using Verdict = Link::Verdict;
using vdl::psn_add;
using vdl::psn_before;
using vdl::psn_diff;

static const char* const kModes[] = {"duplicate-ACK", "bitmap", "timeout"};

// Both sides of one connected QP pair, so that a test can keep several
struct Pair {
  vdl::QpConfig qp[2];
};

static bool connect_pair(Bench& b, uint32_t qpn_a, uint32_t qpn_b, Pair* pair) {
  if (!b.connect(qpn_a, qpn_b)) return false;
  pair->qp[0] = b.qp[0];
  pair->qp[1] = b.qp[1];
  return true;
}

static void select_pair(Bench& b, const Pair& pair) {
  b.qp[0] = pair.qp[0];
  b.qp[1] = pair.qp[1];
}

static void check_qp(Bench& b, int side, uint32_t qpn, uint32_t state, int cause) {
  vdl::CommandResult r = b.host[side]->query(qpn);
  uint32_t seen_state = r.results[0] & 7, seen_cause = (r.results[0] >> 4) & 15;
  if (r.status != VDL_CST_OK || seen_state != state || (cause >= 0 && seen_cause != uint32_t(cause))) {
    VDL_ERROR("side %d QP %u: state %u cause %u, expected state %u%s%d", side, qpn, seen_state, seen_cause, state,
              cause >= 0 ? " cause " : "", cause);
  }
}

static int loss_mode(Bench& b) { return b.qp[0].loss_mode; }

// Lost READ responses

// The READ is the first message, so its PSNs start at the initial send PSN. The link drops the first copy
// of each chosen response; every READ request the requester sends is checked against the message.
static bool test_read_loss(Bench& b) {
  if (!b.bring_up() || !b.connect(5, 9)) return false;
  uint32_t mtu = b.qp[0].mtu();
  Flow f = make_flow(b, 0, size_t(b.opt.num("count", 2)), b.world->rng.fork(7));
  const Message& read = f.messages[0];
  if (!read.read()) {
    VDL_ERROR("read_loss needs a READ as the first message (--ops)");
    return false;
  }
  uint32_t responses = std::max<uint32_t>(1, (read.length + mtu - 1) / mtu);
  uint32_t first = b.qp[0].send_psn;
  std::set<uint32_t> lose;
  for (int64_t index : b.opt.list("lose")) lose.insert(uint32_t(index));
  uint64_t grace = uint64_t(b.opt.num("grace", 256));

  std::set<uint32_t> dropped, asked, asked_again, resent_responses;
  std::map<uint32_t, uint64_t> delivered;
  b.world->link[1]->rule = [&](const vdl::Packet& k) {
    uint32_t index = psn_diff(k.psn, first);
    if (vdl::is_read_response(k.opcode) && index < responses && lose.count(index) && !dropped.count(index)) {
      dropped.insert(index);
      cover("read_response_lost");
      return Verdict::kDrop;
    }
    return Verdict::kPass;
  };
  b.board.rx_hook = [&](int side, const vdl::Packet& k, uint64_t cycle) {
    uint32_t index = psn_diff(k.psn, first);
    if (side == 0 && vdl::is_read_response(k.opcode) && index < responses && !delivered.count(index))
      delivered[index] = cycle;
  };
  b.board.tx_hook = [&](int side, const vdl::Packet& k, uint64_t cycle) {
    uint32_t index = psn_diff(k.psn, first);
    if (side == 1 && vdl::is_read_response(k.opcode) && index < responses && dropped.count(index)) {
      resent_responses.insert(index);
      uint32_t bytes = std::min(mtu, read.length - index * mtu);
      if (k.offset != index * mtu || k.raddr != read.dst || k.payload.size() != bytes)
        VDL_ERROR("response %u resent with offset %u sink %#llx and %zu bytes, expected offset %u sink %#llx and %u",
                  index, k.offset, (unsigned long long)k.raddr, k.payload.size(), index * mtu,
                  (unsigned long long)read.dst, bytes);
    }
    if (side != 0 || k.opcode != vdl::kReadRequest || index >= responses) return;

    // Resume point, length and sink of this request
    uint32_t count = std::max<uint32_t>(1, (k.msg_len + mtu - 1) / mtu);
    uint32_t offset = index * mtu;
    bool whole = k.msg_len % mtu == 0 || offset + k.msg_len == read.length;
    if (k.offset != offset || k.raddr != read.src + offset || !whole || offset + k.msg_len > read.length ||
        k.sink_addr != read.dst || k.sink_key != f.sink.key || k.rkey != f.rsrc.key) {
      VDL_ERROR("READ request %s does not resume the message at response %u (offset %u, address %#llx, sink %#llx)",
                k.describe().c_str(), index, offset, (unsigned long long)(read.src + offset),
                (unsigned long long)read.dst);
    }
    bool again = false;
    for (uint32_t i = index; i < index + count; i++) again |= asked.count(i) > 0;
    if (!again) {
      for (uint32_t i = index; i < index + count; i++) asked.insert(i);
      return;
    }

    // A resent request asks only for responses that have not arrived
    cover("read_request_resent");
    for (uint32_t i = index; i < index + count; i++) {
      auto it = delivered.find(i);
      if (it != delivered.end() && it->second + grace < cycle)
        VDL_ERROR("resent READ request %s asks again for response %u, delivered at cycle %llu", k.describe().c_str(),
                  i, (unsigned long long)it->second);
      asked_again.insert(i);
    }
  };

  bool ok = drive_flows(b, {&f}, uint64_t(b.opt.num("cycles", 2000000)));
  if (ok) b.quiesce(2000);
  expect_memory(b, f, [](size_t) { return true; });
  check_state(b, 0, VDL_QPS_RTS);
  check_state(b, 1, VDL_QPS_RTS);
  if (dropped.size() != lose.size()) VDL_ERROR("%zu of %zu chosen responses were dropped", dropped.size(), lose.size());
  for (uint32_t index : dropped) {
    if (!asked_again.count(index)) VDL_ERROR("response %u was lost and never asked for again", index);
    if (!resent_responses.count(index)) VDL_ERROR("response %u was lost and never sent again", index);
  }
  std::printf("READ of %u bytes in %u responses, lost %zu, asked again for %zu (%s mode)\n", read.length, responses,
              dropped.size(), asked_again.size(), kModes[loss_mode(b)]);
  return ok;
}

// Late second copies of READ responses

// DUPLICATE drops of one QP. The model keeps drops by reason for the whole endpoint only.
static uint64_t duplicate_drops(Bench& b, int side, uint32_t qpn) {
  if (auto* model = dynamic_cast<ModelEndpoint*>(b.endpoint[side].get()))
    return model->model.drops[size_t(vdl::kDropDuplicate)];
  return qp_counter(b, side, qpn, 16 + vdl::kDropDuplicate);
}

// a READs from b. The link keeps a copy of chosen responses (case after), holds b's first answer
// until a's RTO has asked again and b's second answer has completed the READ (case resend),
// loses one response and lets copies of others in while the READ waits for it (case open), or
// delivers a copy of chosen responses right behind the first (case behind). In the
// first two cases software writes a new pattern into the sink after the CQE, and only then are the
// copies let in. Every beat written into the sink after that point is counted.
static bool test_read_late_copy(Bench& b) {
  if (!b.bring_up() || !b.connect(5, 9)) return false;
  std::string which = b.opt.str("case", "after");
  uint32_t mtu = b.qp[0].mtu(), qa = b.qp[0].qpn, qb = b.qp[1].qpn;
  Flow f = make_flow(b, 0, size_t(b.opt.num("count", 4)), b.world->rng.fork(7));
  if (!f.messages[0].read() ||
      (which != "after" && which != "resend" && which != "open" && which != "behind")) {
    VDL_ERROR("read_late_copy needs a READ as the first message and a case of after, resend, open or behind");
    return false;
  }
  const Message read = f.messages[0];
  uint32_t responses = std::max<uint32_t>(1, (read.length + mtu - 1) / mtu);
  uint32_t first = b.qp[0].send_psn;
  uint32_t lose = uint32_t(b.opt.num("lose", 2));
  std::set<uint32_t> copies;
  for (int64_t index : b.opt.list("copies")) copies.insert(uint32_t(index));
  if (copies.empty())
    for (uint32_t i = 0; i < responses; i++) copies.insert(i);
  if (which == "open" && (lose >= responses || copies.count(lose))) {
    VDL_ERROR("the lost response must be one of the READ's and not one of the copies");
    return false;
  }

  // Link from b to a
  Link& back = *b.world->link[1];
  std::map<uint32_t, int> sent;
  std::vector<vdl::Packet> kept;
  back.rule = [&](const vdl::Packet& k) {
    uint32_t index = psn_diff(k.psn, first);
    if (!vdl::is_read_response(k.opcode) || k.qpn != qa || index >= responses) return Verdict::kPass;
    bool again = sent[index]++ > 0;
    if (which == "resend") return again ? Verdict::kPass : Verdict::kPark;
    if (which == "open" && index == lose && !again) return Verdict::kDrop;
    if (which == "behind") return !again && copies.count(index) ? Verdict::kTwice : Verdict::kPass;
    if (!again && copies.count(index)) kept.push_back(k);
    return Verdict::kPass;
  };
  std::set<uint32_t> delivered;
  bool released = false, completed = false;
  std::set<uint32_t> copy_before_end;
  b.board.rx_hook = [&](int side, const vdl::Packet& k, uint64_t) {
    uint32_t index = psn_diff(k.psn, first);
    if (side != 0 || !vdl::is_read_response(k.opcode) || k.qpn != qa || index >= responses) return;
    if (released && !completed && copies.count(index)) copy_before_end.insert(index);
    delivered.insert(index);
  };

  // Beats written into the sink, by response, once the copies are on their way
  std::vector<vdl::Segment> sink = f.sink.translate(read.dst, read.length);
  std::vector<uint64_t> writes(responses, 0);
  b.board.write_hook = [&](int side, uint64_t address, uint64_t length) {
    if (side != 0 || !released) return;
    uint64_t offset = 0;
    for (const vdl::Segment& s : sink) {
      uint64_t low = std::max(address, s.phys), high = std::min(address + length, s.phys + s.length);
      if (low < high)
        for (uint64_t i = (low - s.phys + offset) / mtu; i <= (high - 1 - s.phys + offset) / mtu; i++) writes[i]++;
      offset += s.length;
    }
  };

  post_some(b, f, 1);
  auto release = [&] {
    for (const vdl::Packet& k : kept) {
      Frame frame;
      frame.bytes = vdl::build_frame(k);
      back.parked.push_back(frame);
    }
    size_t count = back.parked.size();
    back.unpark(b.world->cycle);
    released = true;
    return count;
  };
  uint64_t drops_before = duplicate_drops(b, 0, qa);
  size_t let_in = 0;

  if (which == "open") {
    // Copies arrive while the READ waits for its lost response
    b.world->run_until([&] { return delivered.size() + 1 >= responses; }, 200000, "every response but the lost one");
    let_in = release();
    b.world->run_until([&] { return b.board.outstanding(0, qa, false) == 0; }, 400000, "completion of the READ");
    completed = true;
    b.world->run(2000);
    uint64_t dropped = duplicate_drops(b, 0, qa) - drops_before;
    if (copy_before_end.size() != let_in)
      VDL_ERROR("copies of %zu of %zu responses arrived before the READ completed", copy_before_end.size(), let_in);
    size_t behind = 0;
    for (uint32_t index : copies) {
      if (index < lose) {
        behind++;
        if (writes[index]) VDL_ERROR("copy of response %u, behind UNA, was placed (%llu beats written)", index,
                                     (unsigned long long)writes[index]);
      }
      std::printf("copy of response %u (%s UNA): %llu beats written\n", index, index < lose ? "behind" : "at or past",
                  (unsigned long long)writes[index]);
    }
    if (dropped < behind) VDL_ERROR("%llu DUPLICATE drops, expected at least %zu", (unsigned long long)dropped, behind);
    std::printf("open READ: %zu copies, %llu counted as DUPLICATE drops\n", let_in, (unsigned long long)dropped);
    cover("read_copy_while_open");
  } else if (which == "behind") {
    // Each response is placed once, and UNA has passed it by the time its copy is checked
    b.world->run_until([&] { return b.board.outstanding(0, qa, false) == 0; }, 400000, "completion of the READ");
    completed = true;
    b.world->run(2000);
    vdl::Bytes want = f.rsrc.read(b.endpoint[1]->memory(), read.src, read.length);
    vdl::Bytes seen = f.sink.read(b.endpoint[0]->memory(), read.dst, read.length);
    if (seen != want) VDL_ERROR("the READ's sink does not hold the source");
    uint64_t dropped = duplicate_drops(b, 0, qa) - drops_before;
    if (dropped != copies.size())
      VDL_ERROR("%llu DUPLICATE drops for %zu copies right behind their first", (unsigned long long)dropped,
                copies.size());
    std::printf("behind: %zu copies right behind their first, %llu DUPLICATE drops\n", copies.size(),
                (unsigned long long)dropped);
    cover("read_copy_behind");
  } else {
    b.world->run_until([&] { return b.board.outstanding(0, qa, false) == 0; }, 400000, "completion of the READ");
    completed = true;
    vdl::Bytes want = f.rsrc.read(b.endpoint[1]->memory(), read.src, read.length);
    vdl::Bytes seen = f.sink.read(b.endpoint[0]->memory(), read.dst, read.length);
    if (seen != want) VDL_ERROR("the READ's sink does not hold the source at its CQE");
    if (which == "resend") {
      for (uint32_t i = 0; i < responses; i++)
        if (sent[i] < 2) VDL_ERROR("b sent response %u %d times, expected an answer to the resent request", i, sent[i]);
      if (back.parked.size() != responses)
        VDL_ERROR("%zu responses of b's first answer held, expected %u", back.parked.size(), responses);
    }

    // Software reuses the sink, then the copies come in
    vdl::Rng fill = b.world->rng.fork(11);
    for (const vdl::Segment& s : sink) {
      vdl::Bytes pattern(s.length);
      for (auto& byte : pattern) byte = uint8_t(fill.next());
      b.endpoint[0]->memory().write(s.phys, pattern);
      b.board.expect_bytes(0, s.phys, pattern);
    }
    let_in = release();
    b.world->run(uint64_t(b.opt.num("settle", 4000)));
    uint64_t placed = 0;
    for (uint64_t n : writes) placed += n;
    if (placed) VDL_ERROR("%llu beats written into the rewritten sink after the copies came in", (unsigned long long)placed);
    uint64_t dropped = duplicate_drops(b, 0, qa) - drops_before;
    if (dropped != let_in)
      VDL_ERROR("%llu DUPLICATE drops for %zu late copies", (unsigned long long)dropped, let_in);
    std::printf("%s: %zu late copies, %llu beats written into the sink, %llu DUPLICATE drops\n", which.c_str(), let_in,
                (unsigned long long)placed, (unsigned long long)dropped);
    cover(which == "resend" ? "read_second_answer_late" : "read_copy_after_cqe");
  }
  check_qp(b, 0, qa, VDL_QPS_RTS, -1);
  check_qp(b, 1, qb, VDL_QPS_RTS, -1);

  // Later traffic is exact
  b.board.write_hook = nullptr;
  bool ok = drive_flows(b, {&f}, uint64_t(b.opt.num("cycles", 2000000)));
  if (ok) b.quiesce(2000);
  Flow checked = f;
  if (which == "after" || which == "resend") checked.messages[0].posted = false;
  expect_memory(b, checked, [](size_t) { return true; });
  check_state(b, 0, VDL_QPS_RTS);
  check_state(b, 1, VDL_QPS_RTS);
  return ok;
}

// Target 4 and the same figures in the other modes

// The drops are the test's own, so that data packets and ACKs lost are counted apart
static bool test_loss_ratio(Bench& b) {
  if (!b.bring_up() || !b.connect(5, 9)) return false;
  double rate = b.opt.real("loss_rate", 0.01);
  bool trace = b.opt.num("trace", 0) != 0;

  // A loss is drawn for each PSN and copy rather than for each frame, so that a change in the
  // design's timing cannot move a loss onto a resend, which costs an RTO in duplicate-ACK mode.
  vdl::Rng data_rng = b.world->rng.fork(21), ack_rng = b.world->rng.fork(22);
  uint64_t data_key = data_rng.next(), ack_key = ack_rng.next();
  std::map<uint32_t, uint32_t> data_copies, ack_copies;
  auto lose = [rate](uint64_t key, uint32_t psn, uint32_t copy) {
    return vdl::Rng(key ^ (uint64_t(psn) << 20) ^ copy).chance(rate);
  };
  uint64_t lost_data = 0, lost_resends = 0, lost_acks = 0;
  b.world->link[0]->rule = [&](const vdl::Packet& k) {
    if (!vdl::is_request(k.opcode)) return Verdict::kPass;
    uint32_t copy = data_copies[k.psn]++;
    if (!lose(data_key, k.psn, copy)) return Verdict::kPass;
    lost_data++;
    if (copy) lost_resends++;
    if (trace) std::printf("trace %llu drop 0 %s\n", (unsigned long long)b.world->cycle, k.describe().c_str());
    return Verdict::kDrop;
  };

  // ACKs are drawn by their cumulative PSN and the count of ACKs that carried it
  b.world->link[1]->rule = [&](const vdl::Packet& k) {
    if (!vdl::is_ack_or_nak(k.opcode)) return Verdict::kPass;
    uint32_t copy = ack_copies[k.psn]++;
    if (!lose(ack_key, k.psn, copy)) return Verdict::kPass;
    lost_acks++;
    if (trace) std::printf("trace %llu drop 1 %s\n", (unsigned long long)b.world->cycle, k.describe().c_str());
    return Verdict::kDrop;
  };

  // Wire trace of a's requests, b's ACKs and NAKs and what reached a
  if (trace) {
    b.board.tx_hook = [&](int side, const vdl::Packet& k, uint64_t cycle) {
      if ((side == 0 && vdl::is_request(k.opcode)) || (side == 1 && vdl::is_ack_or_nak(k.opcode)))
        std::printf("trace %llu tx %d %s flags %u\n", (unsigned long long)cycle, side, k.describe().c_str(), k.flags);
    };
    b.board.rx_hook = [&](int side, const vdl::Packet& k, uint64_t cycle) {
      if (side == 0 && vdl::is_ack_or_nak(k.opcode))
        std::printf("trace %llu rx %d %s\n", (unsigned long long)cycle, side, k.describe().c_str());
    };
  }

  Flow f = make_flow(b, 0, size_t(b.opt.num("count", 320)), b.world->rng.fork(7));
  bool ok = drive_flows(b, {&f}, uint64_t(b.opt.num("cycles", 4000000)));
  uint64_t end = b.world->cycle;
  if (ok) b.quiesce(2000);
  expect_memory(b, f, [](size_t) { return true; });
  check_state(b, 0, VDL_QPS_RTS);
  check_state(b, 1, VDL_QPS_RTS);

  const Scoreboard::Traffic& t = b.board.traffic[0];
  uint64_t packets_min = uint64_t(b.opt.num("packets_min", 20000));
  if (t.data_frames < packets_min)
    VDL_ERROR("only %llu data packets were sent, the figure needs %llu", (unsigned long long)t.data_frames,
              (unsigned long long)packets_min);
  if (!lost_data) {
    VDL_ERROR("no data packet was dropped, so there is no ratio");
    return false;
  }
  double ratio = double(t.retransmissions) / double(lost_data);
  double seconds = double(end - std::min(end, t.first_beat)) / 384e6;
  double gbps = seconds > 0 ? double(t.payload) * 8 / seconds / 1e9 : 0;
  int mode = loss_mode(b);
  std::printf("%s %.3f retransmitted per dropped data packet, goodput %.2f Gb/s, make test (%s: %s mode, %.1f %% "
              "random drop both ways, %llu data packets, %llu dropped of which %llu resends, %llu ACKs dropped, %llu "
              "retransmitted, %lld B MTU)%s\n",
              mode == 1 ? "TARGET 4:" : "recovery:", ratio, gbps, b.name.c_str(), kModes[mode], rate * 100,
              (unsigned long long)t.data_frames, (unsigned long long)lost_data, (unsigned long long)lost_resends,
              (unsigned long long)lost_acks,
              (unsigned long long)t.retransmissions, (long long)b.opt.num("mtu", 4096),
              mode == 1 ? "; target at most 1.05" : "; no stated target");
  double ratio_max = b.opt.real("ratio_max", 0);
  if (ratio_max > 0 && ratio > ratio_max)
    VDL_ERROR("%.3f retransmissions per dropped packet, above the target of %.2f", ratio, ratio_max);
  return ok;
}

// READ goodput, measured like the WRITE figure but on the responder's READ responses
static bool test_read_goodput(Bench& b) {
  if (!b.bring_up() || !b.connect(5, 9)) return false;
  uint64_t payload = 0, frames = 0, first = 0, last = 0;
  b.board.tx_hook = [&](int side, const vdl::Packet& k, uint64_t cycle) {
    if (side != 1 || !vdl::is_read_response(k.opcode)) return;
    // The first response only starts the clock, since its frame time comes before it
    if (frames++ == 0)
      first = cycle;
    else
      payload += k.payload.size();
    last = cycle;
  };
  Flow f = make_flow(b, 0, size_t(b.opt.num("count", 2)), b.world->rng.fork(7));
  bool ok = drive_flows(b, {&f}, uint64_t(b.opt.num("cycles", 2000000)));
  if (ok) b.quiesce(2000);
  expect_memory(b, f, [](size_t) { return true; });
  if (frames < 2) {
    VDL_ERROR("only %llu READ responses were sent, so there is no goodput", (unsigned long long)frames);
    return false;
  }
  double gbps = double(payload) * 8 / (double(last - first) / 384e6) / 1e9;
  std::printf("goodput: %.2f Gb/s READ, make test (%s: one QP, %lld B MTU, %llu responses, host read latency up to "
              "%lld cycles; no stated target, shown beside the WRITE figure)\n",
              gbps, b.name.c_str(), (long long)b.opt.num("mtu", 4096), (unsigned long long)frames,
              (long long)b.opt.num("lat_max", 200));
  return ok;
}

// A bad key on one QP while a second QP on the same instances carries traffic

static bool test_read_protection(Bench& b) {
  Pair bad, clean;
  if (!b.bring_up() || !connect_pair(b, 5, 9, &bad) || !connect_pair(b, 6, 10, &clean)) return false;
  std::string which = b.opt.str("case", "rkey");
  uint32_t pd = uint32_t(b.opt.num("pd", 7));
  uint32_t length = uint32_t(b.opt.num("read_length", 6000));

  // Clean traffic first, posted whole so that it is in flight while the bad READ fails
  Flow f = make_flow(b, 0, size_t(b.opt.num("count", 12)), b.world->rng.fork(7));
  post_some(b, f, f.messages.size());

  // The bad READ, then a WRITE behind it that must be flushed
  select_pair(b, bad);
  Buffer source =
      b.host[1]->create_region(length + 4096, pd, VDL_RIGHT_REMOTE_READ | VDL_RIGHT_REMOTE_WRITE, false, 0, true);
  Buffer sink = b.host[0]->create_region(length + 4096, pd, VDL_RIGHT_LOCAL_WRITE | VDL_RIGHT_LOCAL_READ, false, 0, true);
  for (const vdl::Segment& s : source.translate(source.va, source.length))
    b.endpoint[1]->memory().fill_random(s.phys, s.length, 99);
  SendWqe w;
  w.opcode = VDL_WOP_READ;
  w.length = length;
  w.laddr = sink.va;
  w.lkey = which == "lkey" ? sink.key ^ 0x100000 : sink.key;
  w.raddr = source.va;
  w.rkey = which == "rkey" ? source.key ^ 0x100000 : source.key;
  uint16_t read_index = b.host[0]->post_send(5, w);
  SendWqe behind;
  behind.opcode = VDL_WOP_WRITE;
  behind.length = 64;
  behind.laddr = sink.va;
  behind.lkey = sink.key;
  behind.raddr = source.va + length;
  behind.rkey = source.key;
  uint16_t write_index = b.host[0]->post_send(5, behind);
  b.host[0]->ring_sq(5);
  ExpectedCqe e;
  e.opcode = VDL_COP_READ;
  e.wqe_index = read_index;
  b.board.expect(0, 5, false, e);
  e.opcode = VDL_COP_WRITE;
  e.wqe_index = write_index;
  b.board.expect(0, 5, false, e);
  b.board.allow_error(0, 5);

  // Frames for a QP in ERROR are dropped by its peer
  b.drops_expected = 1u << vdl::kDropQpState;

  // The WRITE may land before its QP fails, and the sink must keep its old bytes
  uint64_t write_at = source.translate(source.va + length, 64)[0].phys;
  uint64_t write_from = sink.translate(sink.va, 64)[0].phys;
  b.board.expect_either(1, write_at, b.endpoint[1]->memory().read(write_at, 64),
                        b.endpoint[0]->memory().read(write_from, 64));
  for (const vdl::Segment& s : sink.translate(sink.va, sink.length)) {
    vdl::Bytes before(s.length);
    for (size_t k = 0; k < s.length; k++) before[k] = b.endpoint[0]->memory().background(s.phys + k);
    b.board.expect_bytes(0, s.phys, before);
  }

  int naks = 0;
  b.board.tx_hook = [&](int side, const vdl::Packet& k, uint64_t) {
    if (side == 1 && k.opcode == vdl::kNak && k.qpn == 5) {
      naks++;
      if (k.syndrome != vdl::kSynRemoteAccess || k.psn != bad.qp[0].send_psn)
        VDL_ERROR("NAK %s, expected remote access for PSN %u", k.describe().c_str(), bad.qp[0].send_psn);
    }
  };

  select_pair(b, clean);
  bool ok = drive_flows(b, {&f}, uint64_t(b.opt.num("cycles", 2000000)));
  if (ok) b.quiesce(3000);
  expect_memory(b, f, [](size_t) { return true; });
  if (which == "rkey") {
    if (naks != 1) VDL_ERROR("b sent %d remote access NAKs for the bad READ, expected one", naks);
    check_qp(b, 0, 5, VDL_QPS_ERROR, VDL_ST_REMOTE_ACCESS);
    check_qp(b, 1, 9, VDL_QPS_ERROR, -1);
  } else {
    if (naks) VDL_ERROR("b sent %d NAKs, expected none for a bad local key", naks);
    check_qp(b, 0, 5, VDL_QPS_ERROR, VDL_ST_LOCAL_PROTECTION);
    check_qp(b, 1, 9, VDL_QPS_RTS, -1);
  }
  check_qp(b, 0, 6, VDL_QPS_RTS, -1);
  check_qp(b, 1, 10, VDL_QPS_RTS, -1);
  return ok;
}

// A peer that never answers one QP: RTO backoff up to the retry limit

static bool test_retry_exceeded(Bench& b) {
  Pair silent, clean;
  if (!b.bring_up() || !connect_pair(b, 5, 9, &silent) || !connect_pair(b, 6, 10, &clean)) return false;
  int retry = silent.qp[0].retry_limit;
  uint32_t tick = b.host_config[0].tick, rto = b.host_config[0].rto_init, rto_max = b.host_config[0].rto_max;
  uint64_t slack = uint64_t(b.opt.num("slack", 300));
  size_t release = size_t(b.opt.num("clean_after_resends", 2));
  uint64_t queue_cycles = uint64_t(b.opt.num("queue_cycles", 1000));

  // A resend waits in the transmit queue behind the frames of other QPs, so the other QP is held back until
  // the given resend, and every resend that a gap is measured from or to must find a quiet line.
  b.world->link[1]->rule = [&](const vdl::Packet& k) { return k.qpn == 5 ? Verdict::kDrop : Verdict::kPass; };
  std::vector<uint64_t> sends;
  std::vector<bool> quiet;
  uint64_t last_other = 0;
  uint32_t una = silent.qp[0].send_psn;
  b.board.tx_hook = [&](int side, const vdl::Packet& k, uint64_t cycle) {
    if (side != 0) return;
    if (k.qpn != 9) last_other = cycle;
    if (k.qpn != 9 || k.psn != una) return;
    sends.push_back(cycle);
    quiet.push_back(!last_other || cycle > last_other + queue_cycles);
  };

  select_pair(b, silent);
  Flow lost = make_flow(b, 0, size_t(b.opt.num("silent_count", 6)), b.world->rng.fork(8));
  post_some(b, lost, lost.messages.size());
  b.board.allow_error(0, 5);
  b.world->run_until([&] { return sends.size() > release; }, uint64_t(b.opt.num("cycles", 2000000)),
                     "the resend of the silent QP that lets the other QP go");

  select_pair(b, clean);
  Flow f = make_flow(b, 0, size_t(b.opt.num("count", 12)), b.world->rng.fork(7));
  bool ok = drive_flows(b, {&f}, uint64_t(b.opt.num("cycles", 2000000)));
  if (ok) b.quiesce(3000);
  expect_memory(b, f, [](size_t) { return true; });
  expect_memory(b, lost, [](size_t) { return true; });
  check_qp(b, 0, 5, VDL_QPS_ERROR, VDL_ST_RETRY_EXCEEDED);
  check_qp(b, 1, 9, VDL_QPS_RTS, -1);
  check_qp(b, 0, 6, VDL_QPS_RTS, -1);
  check_qp(b, 1, 10, VDL_QPS_RTS, -1);

  // One send and one resend per retry, each wait twice the last until RTO_MAX
  if (int(sends.size()) != retry + 1)
    VDL_ERROR("PSN %u left %zu times, expected once and %d resends", una, sends.size(), retry);
  for (size_t i = 2; i < sends.size(); i++) {
    uint64_t want = uint64_t(std::min<uint64_t>(rto_max, uint64_t(rto) << (i - 1))) * tick;
    uint64_t gap = sends[i] - sends[i - 1];
    for (size_t end : {i - 1, i})
      if (!quiet[end])
        VDL_ERROR("send %zu of PSN %u came within %llu cycles of another QP's frame, so its transmit queue wait "
                  "is not known and the other QP's flow is too long for this test",
                  end, una, (unsigned long long)queue_cycles);
    if (gap + slack < want || gap > want + tick + slack)
      VDL_ERROR("resend %zu of PSN %u came %llu cycles after the one before, expected %llu (backoff %zu)", i, una,
                (unsigned long long)gap, (unsigned long long)want, i - 1);
  }
  std::string gaps;
  for (size_t i = 1; i < sends.size(); i++) gaps += " " + std::to_string(sends[i] - sends[i - 1]);
  std::printf("PSN %u resent %zu times, gaps in cycles:%s\n", una, sends.size() - 1, gaps.c_str());
  if (sends.size() > 1) cover("retry_exceeded");
  return ok;
}

// RTT estimate and the RTO it arms

// Bounds of SRTT and RTTVAR in ticks over every sample sequence the ports allow. Each sample is an
// interval, as the block's tick count of a round trip can fall either side of the cycles seen at the
// ports. The integer forms cover a block that keeps both in whole ticks and truncates each gain.
struct RttBounds {
  bool have = false;
  double srtt_lo = 0, srtt_hi = 0, var_lo = 0, var_hi = 0;
  std::map<uint64_t, std::pair<uint64_t, uint64_t>> whole;  // constant sample R: integer SRTT, RTTVAR

  void add(uint64_t lo, uint64_t hi) {
    if (!have) {
      srtt_lo = double(lo);
      srtt_hi = double(hi);
      var_lo = double(lo) / 2;
      var_hi = double(hi) / 2;
      for (uint64_t r = lo; r <= hi; r++) whole[r] = {r, r / 2};
      have = true;
      return;
    }
    double diff_lo = std::max({0.0, srtt_lo - double(hi), double(lo) - srtt_hi});
    double diff_hi = std::max(srtt_hi - double(lo), double(hi) - srtt_lo);
    var_lo = 0.75 * var_lo + 0.25 * diff_lo;
    var_hi = 0.75 * var_hi + 0.25 * diff_hi;
    srtt_lo = 0.875 * srtt_lo + 0.125 * double(lo);
    srtt_hi = 0.875 * srtt_hi + 0.125 * double(hi);
    std::map<uint64_t, std::pair<uint64_t, uint64_t>> next;
    for (uint64_t r = lo; r <= hi; r++) {
      auto it = whole.find(r);
      if (it == whole.end()) continue;
      uint64_t srtt = it->second.first, var = it->second.second;
      uint64_t diff = srtt > r ? srtt - r : r - srtt;
      next[r] = {srtt - (srtt >> 3) + (r >> 3), var - (var >> 2) + (diff >> 2)};
    }
    whole = next;
  }
  // RTO in ticks before the clamp, widened by one tick each way for rounding
  std::pair<double, double> rto() const {
    double lo = srtt_lo + 4 * var_lo, hi = srtt_hi + 4 * var_hi;
    for (auto& [r, state] : whole) {
      double v = double(state.first + 4 * state.second);
      lo = std::min(lo, v);
      hi = std::max(hi, v);
    }
    return {std::max(0.0, std::floor(lo) - 1), std::ceil(hi) + 1};
  }
};

// One single-packet WRITE at a time over a link of fixed delay, each ACKed at once. The first copy of
// the WRITEs named by --loss_at is dropped, and the gap from its send to the RTO resend must match
// the RTO that the samples so far give.
static bool test_rto_estimate(Bench& b) {
  Pair pair;
  if (!b.bring_up() || !connect_pair(b, 5, 9, &pair)) return false;
  uint64_t tick = b.host_config[0].tick;
  uint64_t rto_min = b.host_config[0].rto_min, rto_max = b.host_config[0].rto_max;
  uint64_t lead = uint64_t(b.opt.num("lead", 200)), slack = uint64_t(b.opt.num("slack", 300));
  uint64_t turnaround = uint64_t(b.opt.num("turnaround", 64));
  std::vector<int64_t> loss_list = b.opt.list("loss_at");
  std::set<size_t> loss_at(loss_list.begin(), loss_list.end());
  size_t count = size_t(b.opt.num("count", 16));

  // A sample is taken when an ACK moves UNA; its round trip at the ports runs from the echoed stamp
  RttBounds bounds;
  uint32_t una = pair.qp[0].send_psn;
  std::vector<uint64_t> samples;
  b.board.rx_hook = [&](int side, const vdl::Packet& k, uint64_t cycle) {
    if (side != 0 || k.opcode != vdl::kAck || k.qpn != 5) return;
    if (!psn_before(una, k.psn) || !k.echo_ts) return;
    una = k.psn;
    uint64_t cycles = uint64_t(uint32_t(uint32_t(cycle) - k.echo_ts));
    samples.push_back(cycles);
    bounds.add(cycles / tick, (cycles + turnaround) / tick + 1);
  };

  // First send and first resend of each lost PSN
  std::map<uint32_t, uint64_t> sent, resent;
  std::set<uint32_t> to_drop;
  b.board.tx_hook = [&](int side, const vdl::Packet& k, uint64_t cycle) {
    if (side != 0 || k.qpn != 9 || !vdl::is_request(k.opcode)) return;
    if (!(k.flags & vdl::kFlagRetx)) {
      sent.emplace(k.psn, cycle);
    } else {
      resent.emplace(k.psn, cycle);
    }
  };
  b.world->link[0]->rule = [&](const vdl::Packet& k) {
    if (k.qpn == 9 && vdl::is_request(k.opcode) && to_drop.erase(k.psn)) return Verdict::kDrop;
    return Verdict::kPass;
  };

  select_pair(b, pair);
  Flow f = make_flow(b, 0, count, b.world->rng.fork(7));
  uint64_t limit = uint64_t(b.opt.num("cycles", 400000));
  int checked = 0;
  bool ok = true;
  for (size_t i = 0; i < count && ok; i++) {
    uint32_t psn = psn_add(pair.qp[0].send_psn, uint32_t(i));
    bool lost = loss_at.count(i) > 0;
    std::pair<double, double> rto = bounds.rto();
    bool sampled = bounds.have;
    size_t taken = samples.size();
    if (lost) to_drop.insert(psn);
    post_some(b, f, 1);
    ok = b.world->run_until([&] { return b.board.outstanding(0, 5, false) == 0; }, limit, "the WRITE's completion");
    if (!ok || !lost) continue;

    // Clamped like the block's, in cycles; with no sample yet the RTO is RTO_INIT
    double lo = sampled ? rto.first : double(b.host_config[0].rto_init);
    double hi = sampled ? rto.second : double(b.host_config[0].rto_init);
    lo = std::min(std::max(lo, double(rto_min)), double(rto_max));
    hi = std::min(std::max(hi, double(rto_min)), double(rto_max));
    if (!sent.count(psn) || !resent.count(psn)) {
      VDL_ERROR("PSN %u of WRITE %zu was %s", psn, i, sent.count(psn) ? "never resent" : "never sent");
      ok = false;
      break;
    }
    uint64_t gap = resent[psn] - sent[psn];
    double want_lo = lo * double(tick) - double(lead), want_hi = (hi + 1) * double(tick) + double(slack);
    std::printf("WRITE %zu (PSN %u) lost after %zu RTT samples: resent %llu cycles after its send, expected %.0f to "
                "%.0f (RTO %.0f to %.0f ticks of %llu cycles)\n",
                i, psn, taken, (unsigned long long)gap, want_lo, want_hi, lo, hi, (unsigned long long)tick);
    if (double(gap) < want_lo || double(gap) > want_hi)
      VDL_ERROR("PSN %u was resent %llu cycles after its send, outside %.0f to %.0f for an RTO of %.0f to %.0f ticks",
                psn, (unsigned long long)gap, want_lo, want_hi, lo, hi);
    checked++;
  }
  if (ok) b.quiesce(2000);
  expect_memory(b, f, [](size_t) { return true; });
  check_qp(b, 0, 5, VDL_QPS_RTS, -1);
  check_qp(b, 1, 9, VDL_QPS_RTS, -1);
  std::string list;
  for (uint64_t s : samples) list += " " + std::to_string(s);
  std::printf("round trips at the ports in cycles:%s\n", list.c_str());
  if (checked != int(loss_at.size())) VDL_ERROR("%d of %zu losses were measured", checked, loss_at.size());
  return ok;
}

// ACKs that never move UNA: the retry limit in each loss mode

// Every copy of the first PSN of QP 5 is lost on the way to b, so UNA never moves. Meanwhile a copy of
// the packet after it is replayed into b every replay_every cycles, and each one draws an ACK at once that
// repeats UNA with the later PSNs SACKed. Such ACKs must neither clear the retry count and backoff nor
// restart the RTO timer, so the QP still reaches ERROR with RETRY_EXCEEDED on the backed-off schedule.
static bool test_retry_live_acks(Bench& b) {
  if (!b.bring_up() || !b.connect(5, 9)) return false;
  int mode = loss_mode(b);
  int retry = b.qp[0].retry_limit;
  uint32_t tick = b.host_config[0].tick, rto = b.host_config[0].rto_init;
  uint64_t replay_every = uint64_t(b.opt.num("replay_every", 1000));
  uint64_t slack = uint64_t(b.opt.num("slack", 1000));
  uint32_t first = b.qp[0].send_psn;
  if (rto < b.host_config[0].rto_min || replay_every >= uint64_t(rto) * tick) {
    VDL_ERROR("the test needs RTO_INIT at or above RTO_MIN and a replay more often than once per RTO");
    return false;
  }

  Flow f = make_flow(b, 0, size_t(b.opt.num("count", 2)), b.world->rng.fork(7));
  uint32_t psns = 0;
  for (const Message& m : f.messages) psns += std::max<uint32_t>(1, (m.length + b.qp[0].mtu() - 1) / b.qp[0].mtu());

  std::vector<uint64_t> sends;
  std::optional<vdl::Packet> second;
  std::set<uint32_t> left;
  uint64_t acks = 0, acks_after_first_rto = 0, naks = 0, resent_others = 0;
  b.world->link[0]->rule = [&](const vdl::Packet& k) {
    return k.qpn == 9 && vdl::is_request(k.opcode) && k.psn == first ? Verdict::kDrop : Verdict::kPass;
  };
  b.board.tx_hook = [&](int side, const vdl::Packet& k, uint64_t cycle) {
    if (side != 0 || k.qpn != 9 || !vdl::is_request(k.opcode)) return;
    if (k.psn == first) sends.push_back(cycle);
    if (k.psn != first && !left.insert(k.psn).second) resent_others++;
    if (k.psn == psn_add(first, 1) && !second) second = k;
  };
  b.board.rx_hook = [&](int side, const vdl::Packet& k, uint64_t cycle) {
    if (side != 0 || k.qpn != 5) return;
    if (k.opcode == vdl::kNak) naks++;
    if (k.opcode != vdl::kAck) return;
    acks++;
    if (!sends.empty() && cycle > sends[0] + uint64_t(rto) * tick) acks_after_first_rto++;
    if (k.psn != first)
      VDL_ERROR("ACK %s names PSN %u, but b never received PSN %u", k.describe().c_str(), k.psn, first);
  };

  // Backed-off schedule: expiries RTO, 2 RTO, 4 RTO and so on apart, and the one past the limit ends it
  uint64_t total_ticks = 0;
  for (int k = 0; k <= retry; k++) total_ticks += uint64_t(rto) << k;
  uint64_t earliest = total_ticks * tick, latest = (total_ticks + uint64_t(retry) + 1) * tick;

  // An ACK of the last replay can reach a after its QP has left RTS
  b.drops_expected |= 1u << vdl::kDropQpState;
  post_some(b, f, f.messages.size());
  b.board.allow_error(0, 5);
  uint64_t limit = b.world->cycle + 2 * latest + 100000, next_replay = 0, error_at = 0, replays = 0;
  while (!error_at && b.world->cycle < limit && !b.world->stopped) {
    b.world->run(64);
    if (second && b.world->cycle >= next_replay) {
      Frame frame;
      frame.bytes = vdl::build_frame(*second);
      b.endpoint[1]->rx_queue.push_back(frame);
      replays++;
      next_replay = b.world->cycle + replay_every;
    }
    if (b.endpoint[0]->reg_read(VDL_REG_IRQ_STATUS) & VDL_IRQ_QP_ERROR) error_at = b.world->cycle;
  }
  if (!error_at) {
    VDL_ERROR("QP 5 did not enter ERROR within %llu cycles of its first send (retry limit %d, %zu sends of PSN %u)",
              (unsigned long long)(2 * latest + 100000), retry, sends.size(), first);
    return false;
  }
  bool ok = drive_flows(b, {&f}, 200000);
  if (ok) b.quiesce(3000);

  uint32_t err_qp = b.endpoint[0]->reg_read(VDL_REG_ERR_QP);
  if ((err_qp & 1023) != 5 || ((err_qp >> 16) & 15) != VDL_ST_RETRY_EXCEEDED)
    VDL_ERROR("ERR_QP reads %#x, expected QP 5 with cause RETRY_EXCEEDED", err_qp);
  check_qp(b, 0, 5, VDL_QPS_ERROR, VDL_ST_RETRY_EXCEEDED);
  check_qp(b, 1, 9, VDL_QPS_RTS, -1);
  expect_memory(b, f, [](size_t) { return false; });

  uint64_t elapsed = sends.empty() ? 0 : error_at - sends[0];
  if (sends.empty()) {
    VDL_ERROR("PSN %u never left a", first);
  } else if (elapsed + slack < earliest || elapsed > latest + slack) {
    VDL_ERROR("QP 5 entered ERROR %llu cycles after its first send of PSN %u, expected %llu to %llu (%d expiries "
              "from RTO_INIT %u ticks of %u cycles, doubling, plus %llu cycles of slack)",
              (unsigned long long)elapsed, first, (unsigned long long)earliest, (unsigned long long)latest, retry + 1,
              rto, tick, (unsigned long long)slack);
  }

  // RTO resends: PSN p alone where the SACK bitmap covers the rest, every PSN sent in timeout mode
  uint64_t by_cause[4];
  for (uint32_t c = 0; c < 4; c++) by_cause[c] = qp_counter(b, 0, 5, 2 + c);
  uint64_t timeouts = qp_counter(b, 0, 5, 6);
  uint64_t per_expiry = mode == 2 ? psns : 1;
  if (by_cause[2] != uint64_t(retry) * per_expiry)
    VDL_ERROR("a counted %llu retransmissions by RTO, expected %llu (%d expiries that resend, %llu PSNs each)",
              (unsigned long long)by_cause[2], (unsigned long long)(uint64_t(retry) * per_expiry), retry,
              (unsigned long long)per_expiry);
  if (mode == 2 && resent_others != uint64_t(retry) * (psns - 1))
    VDL_ERROR("a resent the other %u PSNs %llu times in all, expected %llu (every PSN sent, at each of %d expiries)",
              psns - 1, (unsigned long long)resent_others, (unsigned long long)(uint64_t(retry) * (psns - 1)), retry);
  if (mode != 2 && by_cause[0] + by_cause[1] == 0)
    VDL_ERROR("no retransmission by duplicate ACK or bitmap round, so the ACKs were never acted on");
  if (by_cause[3]) VDL_ERROR("a counted %llu retransmissions by RNR", (unsigned long long)by_cause[3]);
  if (acks_after_first_rto < uint64_t(retry))
    VDL_ERROR("only %llu ACKs reached a after its first RTO, fewer than the %d backed-off waits they should span",
              (unsigned long long)acks_after_first_rto, retry);
  if (naks) VDL_ERROR("b sent %llu NAKs to QP 5, expected none", (unsigned long long)naks);
  if (timeouts != uint64_t(retry) + 1)
    VDL_ERROR("a counted %llu timeouts, expected %d (every expiry, the one past the retry limit included)",
              (unsigned long long)timeouts, retry + 1);
  std::printf("%s mode, retry limit %d: ERROR %llu cycles after the first send (expected %llu to %llu), PSN %u sent "
              "%zu times and the other PSNs %llu times, %llu replays, %llu ACKs (%llu after the first RTO), retransmissions by cause "
              "dupack %llu bitmap %llu RTO %llu, timeouts counted %llu\n",
              kModes[mode], retry, (unsigned long long)elapsed, (unsigned long long)earliest,
              (unsigned long long)latest, first, sends.size(), (unsigned long long)resent_others,
              (unsigned long long)replays, (unsigned long long)acks,
              (unsigned long long)acks_after_first_rto, (unsigned long long)by_cause[0],
              (unsigned long long)by_cause[1], (unsigned long long)by_cause[2], (unsigned long long)timeouts);
  if (sends.size() > 1) cover("retry_exceeded");
  return ok;
}

// The window edge

// With every ACK and NAK held on the way back, a must send exactly the 128 new PSNs from UNA and then
// stop. One held ACK that moves UNA by d is then let through, and exactly d more new PSNs may leave.
static bool test_window_edge(Bench& b) {
  if (!b.bring_up() || !b.connect(5, 9)) return false;
  uint64_t settle = uint64_t(b.opt.num("settle", 4000));
  uint32_t release_at = uint32_t(b.opt.num("release_at", 40));
  uint32_t first = b.qp[0].send_psn;
  Flow f = make_flow(b, 0, size_t(b.opt.num("count", 2)), b.world->rng.fork(7));
  uint32_t psns = 0;
  for (const Message& m : f.messages) psns += std::max<uint32_t>(1, (m.length + b.qp[0].mtu() - 1) / b.qp[0].mtu());
  if (psns < 256) {
    VDL_ERROR("the test needs at least 256 PSNs of WRITEs, so that both windows can fill");
    return false;
  }

  bool hold = true;
  b.world->link[1]->rule = [&](const vdl::Packet& k) {
    return hold && vdl::is_ack_or_nak(k.opcode) ? Verdict::kPark : Verdict::kPass;
  };
  std::set<uint32_t> sent;
  uint64_t last_new = 0;
  b.board.tx_hook = [&](int side, const vdl::Packet& k, uint64_t cycle) {
    if (side != 0 || k.qpn != 9 || !vdl::is_request(k.opcode)) return;
    if (sent.insert(psn_diff(k.psn, first)).second) last_new = cycle;
  };

  // Runs until no new PSN has left for the settle time, then checks that they are exactly 0 to last
  auto expect_sent = [&](uint32_t last, const char* when) {
    b.world->run_until([&] { return last_new && b.world->cycle > last_new + settle; }, 200000, "a quiet line");
    uint32_t highest = sent.empty() ? 0 : *sent.rbegin();
    if (sent.size() != last + 1 || highest != last) {
      VDL_ERROR("%s, a sent %zu new PSNs up to %u (PSN %u), expected exactly %u up to %u (PSN %u)", when,
                sent.size(), highest, psn_add(first, highest), last + 1, last, psn_add(first, last));
      return false;
    }
    return true;
  };

  post_some(b, f, f.messages.size());
  bool ok = expect_sent(127, "with every ACK held");

  // Let through the held ACK whose cumulative PSN is nearest to release_at above the first PSN
  std::deque<Frame> held;
  held.swap(b.world->link[1]->parked);
  size_t chosen = held.size();
  uint32_t moved = 0;
  for (size_t i = 0; i < held.size(); i++) {
    vdl::Packet k;
    if (vdl::parse_frame(held[i].bytes, &k) != vdl::ParseStatus::kGood || k.opcode != vdl::kAck) continue;
    uint32_t d = psn_diff(k.psn, first);
    if (d < 1 || d > 127) continue;
    if (chosen == held.size() || std::abs(int(d) - int(release_at)) < std::abs(int(moved) - int(release_at))) {
      chosen = i;
      moved = d;
    }
  }
  if (chosen == held.size()) {
    VDL_ERROR("no held ACK from b moves UNA by 1 to 127 PSNs (%zu frames held)", held.size());
    ok = false;
  } else {
    b.world->link[1]->parked.push_back(held[chosen]);
    b.world->link[1]->unpark(b.world->cycle);
    held.erase(held.begin() + long(chosen));
    last_new = b.world->cycle;
    if (ok) ok = expect_sent(moved + 127, "after one ACK moved UNA");
  }
  std::printf("window edge from PSN %u: 128 new PSNs with every ACK held, then an ACK for PSN %u let %zu more leave "
              "(expected %u)\n",
              first, psn_add(first, moved), sent.size() > 128 ? sent.size() - 128 : 0, moved);

  // Everything else goes through, and the run must end exactly
  hold = false;
  for (Frame& frame : held) b.world->link[1]->parked.push_back(frame);
  b.world->link[1]->unpark(b.world->cycle);
  ok = drive_flows(b, {&f}, uint64_t(b.opt.num("cycles", 400000))) && ok;
  if (ok) b.quiesce(2000);
  expect_memory(b, f, [](size_t) { return true; });
  check_qp(b, 0, 5, VDL_QPS_RTS, -1);
  check_qp(b, 1, 9, VDL_QPS_RTS, -1);
  return ok;
}

// Long transmit pauses

// a's MAC takes nothing for pause_for cycles, several times, while WRITEs run both ways. a's receive path
// must go on meanwhile, since ACKs have a slot of their own and never hold it up: every in-order packet of
// b that reached a 2,000 cycles before a pause ends must be past a's EPSN when it ends, and a drops nothing
// for a full buffer. Once the MAC takes frames again, everything completes exactly.
static bool test_mac_pause(Bench& b) {
  if (!b.bring_up()) return false;
  Lane forward, backward;
  if (!open_lane(b, forward, 5, 9, true)) return false;
  backward.qp[0] = forward.qp[0];
  backward.qp[1] = forward.qp[1];
  size_t count = size_t(b.opt.num("count", 16));
  forward.flow = make_flow(b, 0, count, b.world->rng.fork(1));
  backward.flow = make_flow(b, 1, count, b.world->rng.fork(2));
  forward.has_flow = backward.has_flow = true;
  uint64_t pause_for = uint64_t(b.opt.num("pause_for", 20000));
  uint64_t pause_every = uint64_t(b.opt.num("pause_every", 10000));
  int pauses = int(b.opt.num("pauses", 3));
  uint64_t margin = 2000;

  // In-order data of b as it reaches a, and the EPSN that covers it
  uint32_t expected = forward.qp[1].send_psn;
  std::set<uint32_t> ahead;
  std::vector<std::pair<uint64_t, uint32_t>> in_order;  // cycle and the PSN after the in-order run
  b.board.rx_hook = [&](int side, const vdl::Packet& k, uint64_t cycle) {
    if (side != 0 || k.qpn != 5 || !vdl::is_request(k.opcode)) return;
    if (!psn_before(k.psn, expected)) ahead.insert(psn_diff(k.psn, expected));
    uint32_t moved = 0;
    while (ahead.count(moved)) moved++;
    if (!moved) return;
    std::set<uint32_t> rest;
    for (uint32_t d : ahead)
      if (d > moved) rest.insert(d - moved);
    ahead.swap(rest);
    expected = psn_add(expected, moved);
    in_order.push_back({cycle, expected});
  };

  int done = 0, checked = 0;
  uint64_t next = 0, started = 0;
  bool paused = false;
  auto step = [&] {
    uint64_t cycle = b.world->cycle;
    if (!next) next = cycle + pause_every;
    if (done >= pauses || cycle < next) return;
    if (!paused) {
      b.endpoint[0]->tx_paused = paused = true;
      started = cycle;
      next = cycle + pause_for;
      return;
    }
    uint32_t due = 0;
    bool any = false;
    for (auto& [at, psn] : in_order) {
      if (at >= started && at + margin <= cycle) {
        due = psn;
        any = true;
      }
    }
    if (any) {
      uint32_t epsn = b.host[0]->query(5).results[3];
      checked++;
      if (psn_before(epsn, due))
        VDL_ERROR("pause %d: a's EPSN is %u at its end, but b's in-order packets up to PSN %u reached a %llu cycles "
                  "or more before",
                  done + 1, epsn, psn_add(due, 0xFFFFFF), (unsigned long long)margin);
    }
    b.endpoint[0]->tx_paused = paused = false;
    done++;
    next = b.world->cycle + pause_every;
  };
  bool ok = drive_lanes(b, {&forward, &backward}, uint64_t(b.opt.num("cycles", 1000000)), step);
  b.endpoint[0]->tx_paused = false;
  if (ok) b.quiesce(2000);
  expect_memory(b, forward.flow, [](size_t) { return true; });
  expect_memory(b, backward.flow, [](size_t) { return true; });
  check_qp(b, 0, 5, VDL_QPS_RTS, -1);
  check_qp(b, 1, 9, VDL_QPS_RTS, -1);
  uint64_t full = qp_counter(b, 0, 5, 16 + vdl::kDropBufferFull);
  uint64_t timeouts = qp_counter(b, 1, 9, 6);
  if (full) VDL_ERROR("a dropped %llu frames of QP 5 for a full receive buffer", (unsigned long long)full);
  if (done < pauses) VDL_ERROR("the traffic ended after %d of %d pauses", done, pauses);
  if (!checked) VDL_ERROR("no in-order packet of b reached a during a pause, so nothing was checked");
  if (!timeouts) VDL_ERROR("b counted no RTO expiry, so the pauses were too short to matter");
  std::printf("%d pauses of %llu cycles, %d with in-order data of b checked against a's EPSN, b counted %llu RTO "
              "expiries\n",
              done, (unsigned long long)pause_for, checked, (unsigned long long)timeouts);
  return ok;
}

// Receiver not ready

// A single-packet SEND with no receive WQE is NAKed until one is posted, or until the RNR limit
static bool test_rnr(Bench& b) {
  if (!b.bring_up() || !b.connect(5, 9)) return false;
  bool exhaust = b.opt.num("exhaust", 0) != 0;
  uint32_t pd = uint32_t(b.opt.num("pd", 7)), length = uint32_t(b.opt.num("send_length", 512));
  uint64_t delay = uint64_t(b.qp[0].rnr_delay) * b.host_config[0].tick;
  int limit = b.qp[0].rnr_limit;

  Buffer source = b.host[0]->create_region(length + 4096, pd, VDL_RIGHT_LOCAL_READ, false, 0, false);
  Buffer target = b.host[1]->create_region(length + 4096, pd, VDL_RIGHT_LOCAL_WRITE, false, 0, true);
  for (const vdl::Segment& s : source.translate(source.va, source.length))
    b.endpoint[0]->memory().fill_random(s.phys, s.length, 77);

  int naks = 0, delivered = 0;
  uint64_t nak_at_a = 0;
  bool posted = false;
  uint32_t psn = b.qp[0].send_psn;
  b.board.tx_hook = [&](int side, const vdl::Packet& k, uint64_t cycle) {
    if (side == 1 && k.opcode == vdl::kNak) {
      naks++;
      cover("rnr_nak");
      if (k.syndrome != vdl::kSynRnr || k.psn != psn)
        VDL_ERROR("NAK %s, expected receiver not ready for PSN %u", k.describe().c_str(), psn);
    }
    if (side == 0 && vdl::is_send(k.opcode) && nak_at_a && cycle < nak_at_a + delay)
      VDL_ERROR("SEND resent at cycle %llu, before the RNR delay from the NAK at %llu ended",
                (unsigned long long)cycle, (unsigned long long)nak_at_a);
  };
  b.board.rx_hook = [&](int side, const vdl::Packet& k, uint64_t cycle) {
    if (side == 0 && k.opcode == vdl::kNak) nak_at_a = cycle;
    if (side == 1 && vdl::is_send(k.opcode) && !posted) delivered++;
  };

  SendWqe w;
  w.opcode = VDL_WOP_SEND;
  w.length = length;
  w.laddr = source.va;
  w.lkey = source.key;
  ExpectedCqe e;
  e.opcode = VDL_COP_SEND;
  e.wqe_index = b.host[0]->post_send(5, w);
  b.board.expect(0, 5, false, e);
  b.host[0]->ring_sq(5);

  uint64_t limit_cycles = uint64_t(b.opt.num("cycles", 1000000));
  if (exhaust) {
    b.board.allow_error(0, 5);
    b.world->run_until([&] { return b.board.outstanding_total() == 0; }, limit_cycles, "the RNR_EXCEEDED completion");
    b.quiesce(2000);
    check_qp(b, 0, 5, VDL_QPS_ERROR, VDL_ST_RNR_EXCEEDED);
    check_qp(b, 1, 9, VDL_QPS_RTS, -1);
    if (naks != limit + 1) VDL_ERROR("b sent %d RNR NAKs, expected %d (the limit and one more)", naks, limit + 1);
  } else {
    // The receive WQE goes in right after a NAK reached a, while nothing is in flight
    int wanted = int(b.opt.num("naks_before_post", 2));
    b.world->run_until([&] { return naks >= wanted && nak_at_a && b.world->cycle > nak_at_a; }, limit_cycles,
                       "the RNR NAKs before the receive WQE is posted");
    posted = true;
    RecvWqe r;
    r.addr = target.va;
    r.length = length + 64;
    r.lkey = target.key;
    ExpectedCqe receive;
    receive.opcode = VDL_COP_RECV;
    receive.wqe_index = b.host[1]->post_recv(9, r);
    receive.cq = b.qp[1].recv_cq;
    receive.check_length = true;
    receive.byte_len = length;
    b.board.expect(1, 9, true, receive);
    b.host[1]->ring_rq(9);
    b.world->run_until([&] { return b.board.outstanding_total() == 0; }, limit_cycles, "the SEND completions");
    b.quiesce(2000);
    vdl::Bytes data = source.read(b.endpoint[0]->memory(), source.va, length);
    uint64_t at = 0;
    for (const vdl::Segment& s : target.translate(target.va, length)) {
      b.board.expect_bytes(1, s.phys, vdl::Bytes(data.begin() + long(at), data.begin() + long(at + s.length)));
      at += s.length;
    }
    check_qp(b, 0, 5, VDL_QPS_RTS, -1);
    check_qp(b, 1, 9, VDL_QPS_RTS, -1);
  }
  if (naks != delivered) VDL_ERROR("%d SEND copies reached b with no receive WQE, and b sent %d NAKs", delivered, naks);
  return true;
}

// ACK coalescing, watched at b's ports

// a's transmit is gated to one short opening per period, so in-order packets can arrive sparsely
static bool test_ack_coalescing(Bench& b) {
  if (!b.bring_up() || !b.connect(5, 9)) return false;
  uint32_t count = uint32_t(b.qp[1].ack_count);
  uint64_t tick = b.host_config[1].tick;
  uint64_t time_limit = uint64_t(b.qp[1].ack_time) * tick;
  uint64_t slack = uint64_t(b.opt.num("slack", 128));
  uint64_t period = uint64_t(b.opt.num("gate_period", 0)), open = uint64_t(b.opt.num("gate_open", 12));

  struct Arrival {
    uint32_t psn;
    uint64_t cycle;
  };
  std::deque<Arrival> waiting;  // in order and not yet covered by an ACK
  uint32_t expected = b.qp[1].recv_psn;
  bool out_of_order = false;
  std::optional<uint32_t> asking;  // last packet with ACK_REQ that no ACK has passed yet
  int by_count = 0, by_time = 0, by_request = 0;
  b.board.rx_hook = [&](int side, const vdl::Packet& k, uint64_t cycle) {
    if (side != 1 || !vdl::is_request(k.opcode)) return;
    if (k.psn != expected) {
      out_of_order = true;
      return;
    }
    expected = psn_add(expected, 1);
    waiting.push_back({k.psn, cycle});
    if (k.flags & vdl::kFlagAckReq) asking = k.psn;
  };

  // An ACK built just before a packet with ACK_REQ can leave after it arrived without answering it
  b.board.tx_hook = [&](int side, const vdl::Packet& k, uint64_t cycle) {
    if (side != 1 || !vdl::is_ack_or_nak(k.opcode)) return;
    uint32_t covered = 0;
    uint64_t oldest = waiting.empty() ? cycle : waiting.front().cycle;
    while (!waiting.empty() && psn_before(waiting.front().psn, k.psn)) {
      waiting.pop_front();
      covered++;
    }
    bool answered = asking && psn_before(*asking, k.psn);
    if (answered) asking.reset();
    bool triggered = answered || out_of_order;
    out_of_order = false;
    bool timed = cycle >= oldest + time_limit;
    if (k.opcode == vdl::kAck && !triggered && covered < count && !timed) {
      VDL_ERROR("ACK %s after %u in-order packets and %llu cycles, with no request for it (count %u, time %llu)",
                k.describe().c_str(), covered, (unsigned long long)(cycle - oldest), count,
                (unsigned long long)time_limit);
    }
    if (triggered)
      by_request++;
    else if (covered >= count)
      by_count++;
    else
      by_time++;
  };

  std::function<void()> poll = b.world->background;
  b.world->background = [&, poll] {
    if (period) b.endpoint[0]->tx_paused = b.world->cycle % period >= open;
    if (!waiting.empty() && b.world->cycle > waiting.front().cycle + time_limit + tick + slack) {
      VDL_ERROR("PSN %u arrived in order at cycle %llu and no ACK covered it within %llu cycles", waiting.front().psn,
                (unsigned long long)waiting.front().cycle, (unsigned long long)(time_limit + tick + slack));
      waiting.pop_front();
    }
    poll();
  };

  Flow f = make_flow(b, 0, size_t(b.opt.num("count", 12)), b.world->rng.fork(7));
  bool ok = drive_flows(b, {&f}, uint64_t(b.opt.num("cycles", 2000000)));
  b.endpoint[0]->tx_paused = false;
  b.world->background = poll;
  if (ok) b.quiesce(2000);
  expect_memory(b, f, [](size_t) { return true; });
  check_state(b, 0, VDL_QPS_RTS);
  check_state(b, 1, VDL_QPS_RTS);
  std::printf("ACKs from b: %d by count, %d by time, %d asked for (count %u, time %llu cycles)\n", by_count, by_time,
              by_request, count, (unsigned long long)time_limit);
  if (by_count) cover("ack_by_count");
  if (by_time) cover("ack_by_time");
  if (b.opt.num("need_time", 0) && !by_time) VDL_ERROR("no ACK was sent on the coalescing time");
  if (b.opt.num("need_count", 0) && !by_count) VDL_ERROR("no ACK was sent on the coalescing count");
  return ok;
}

// Tail drop: the first copy of the last packet of the last message is lost
static bool test_tail_drop(Bench& b) {
  if (!b.bring_up() || !b.connect(5, 9)) return false;
  Flow f = make_flow(b, 0, size_t(b.opt.num("count", 4)), b.world->rng.fork(7));
  uint32_t last_msn = uint32_t(f.messages.size() - 1);
  bool dropped = false;
  b.world->link[0]->rule = [&](const vdl::Packet& k) {
    if (!dropped && vdl::is_write(k.opcode) && vdl::is_last(k.opcode) && k.msn == last_msn) {
      dropped = true;
      cover("tail_drop");
      return Verdict::kDrop;
    }
    return Verdict::kPass;
  };
  bool ok = drive_flows(b, {&f}, uint64_t(b.opt.num("cycles", 1000000)));
  if (ok) b.quiesce(2000);
  expect_memory(b, f, [](size_t) { return true; });
  check_state(b, 0, VDL_QPS_RTS);
  check_state(b, 1, VDL_QPS_RTS);
  if (!dropped) VDL_ERROR("the last packet of the last message never left");
  uint32_t retry = b.host[0]->query(5).results[4] & 7;
  if (retry) VDL_ERROR("retry count %u at the end, expected 0", retry);
  return ok;
}

// An ACK for the middle of a full-window go-back, delivered while the go-back is being sent

// An ACK with no ACK or NAK queued ahead of it stops covered resends at the frame builder within
// 23 cycles of its last beat, and at most three covered resends start after that
constexpr uint64_t kAckSettle = 23;
constexpr int kCoveredAfterAck = 3;

static bool test_ack_mid_retransmission(Bench& b) {
  if (!b.bring_up() || !b.connect(5, 9)) return false;
  uint32_t una = b.qp[0].send_psn;
  uint32_t middle = psn_add(una, b.opt.num("covered", 64));  // moved to the nearest ACK that b sent
  int after = int(b.opt.num("after_resends", 16));
  uint64_t settle = uint64_t(b.opt.num("ack_settle", kAckSettle));
  int allowance = int(b.opt.num("covered_after", kCoveredAfterAck));
  Link& backward = *b.world->link[1];

  // Every ACK is held until the go-back is under way
  bool hold = true;
  int resends = 0, late = 0, ending_after = 0;
  uint64_t ack_at = 0;
  backward.rule = [&](const vdl::Packet& k) { return hold ? Verdict::kPark : Verdict::kPass; };
  b.board.tx_hook = [&](int side, const vdl::Packet& k, uint64_t cycle) {
    if (side != 0 || !vdl::is_request(k.opcode) || !(k.flags & vdl::kFlagRetx)) return;
    resends++;
    if (!ack_at || !psn_before(k.psn, middle)) return;
    uint64_t first = b.board.tx_first_beat;
    if (cycle > ack_at) ending_after++;
    if (first > ack_at + settle && ++late > allowance)
      VDL_ERROR("PSN %u started at cycle %llu, %llu cycles after the last beat of the ACK for %u at %llu (%d such "
                "resends, at most %d may start later than %llu cycles after it)",
                k.psn, (unsigned long long)first, (unsigned long long)(first - ack_at), middle,
                (unsigned long long)ack_at, late, allowance, (unsigned long long)settle);
  };
  b.board.rx_hook = [&](int side, const vdl::Packet& k, uint64_t cycle) {
    if (side == 0 && k.opcode == vdl::kAck && k.psn == middle && !ack_at) ack_at = cycle;
  };

  Flow f = make_flow(b, 0, size_t(b.opt.num("count", 1)), b.world->rng.fork(7));
  post_some(b, f, f.messages.size());
  uint64_t limit = uint64_t(b.opt.num("step_limit", 400000));
  b.world->run_until([&] { return resends >= after; }, limit, "the go-back under way");

  // Pass on the held ACK that covers the middle of the window, and keep holding the rest
  Frame chosen;
  uint32_t target = psn_diff(middle, una), best = UINT32_MAX;
  for (const Frame& frame : backward.parked) {
    vdl::Packet k;
    if (vdl::parse_frame(frame.bytes, &k) != vdl::ParseStatus::kGood || k.opcode != vdl::kAck) continue;
    uint32_t distance = uint32_t(std::abs(int64_t(psn_diff(k.psn, una)) - int64_t(target)));
    if (distance < best) {
      best = distance;
      chosen = frame;
      middle = k.psn;
    }
  }
  if (best > 8) {
    VDL_ERROR("b sent no ACK within 8 PSNs of cumulative PSN %u", psn_add(una, target));
    return false;
  }
  std::deque<Frame> rest;
  rest.swap(backward.parked);
  backward.parked.push_back(chosen);
  backward.unpark(b.world->cycle);
  b.world->run_until([&] { return ack_at != 0; }, limit, "the ACK for the middle of the window at a");
  b.world->run(uint64_t(b.opt.num("watch", 20000)));

  hold = false;
  backward.parked.swap(rest);
  backward.unpark(b.world->cycle);
  bool ok = drive_flows(b, {&f}, uint64_t(b.opt.num("cycles", 2000000)));
  if (ok) b.quiesce(2000);
  expect_memory(b, f, [](size_t) { return true; });
  check_state(b, 0, VDL_QPS_RTS);
  check_state(b, 1, VDL_QPS_RTS);
  std::printf("go-back: %d resends, %d covered PSNs ended after the ACK's last beat and %d started more than %llu "
              "cycles after it (at most %d may)\n",
              resends, ending_after, late, (unsigned long long)settle, allowance);
  return ok;
}

// Long lossy run: rounds of traffic both ways until the cycle count is reached. The retry
// limit is set low, so over the run each side's RTO must fire more often than the limit
// allows in a row. Each round must then end with UNA moved past the round and the retry
// count back at 0, and both QPs stay in RTS, which only holds while progress clears the
// count (DR-17).
static bool test_long_loss(Bench& b) {
  if (!b.bring_up() || !b.connect(5, 9)) return false;
  uint64_t cycles = uint64_t(b.opt.num("min_cycles", 2000000));
  size_t count = size_t(b.opt.num("count", 16));
  vdl::Rng rng = b.world->rng.fork(7);
  int limit = b.qp[0].retry_limit;
  uint32_t qpn[2] = {b.qp[0].qpn, b.qp[1].qpn};
  uint64_t timeouts[2] = {0, 0};
  int timeout_rounds[2] = {0, 0};
  int rounds = 0;
  bool ok = true;
  while (ok && b.world->cycle < cycles) {
    uint32_t una[2];
    for (int side = 0; side < 2; side++) una[side] = b.host[side]->query(qpn[side]).results[2];

    Flow ab = make_flow(b, 0, count, rng.fork(uint64_t(2 * rounds + 1)));
    Flow ba = make_flow(b, 1, count, rng.fork(uint64_t(2 * rounds + 2)));
    ok = drive_flows(b, {&ab, &ba}, uint64_t(b.opt.num("cycles", 3000000)));
    expect_memory(b, ab, [](size_t) { return true; });
    expect_memory(b, ba, [](size_t) { return true; });
    rounds++;
    if (!ok) break;

    // Progress and a cleared retry count after every round
    for (int side = 0; side < 2; side++) {
      vdl::CommandResult r = b.host[side]->query(qpn[side]);
      uint32_t retry = r.results[4] & 7;
      if (r.results[2] == una[side])
        VDL_ERROR("side %d: UNA stayed at %u over round %d", side, una[side], rounds);
      if (retry)
        VDL_ERROR("side %d: retry count %u after round %d, with every PSN acknowledged", side, retry, rounds);
      uint64_t total = qp_counter(b, side, qpn[side], 6);
      if (total > timeouts[side]) timeout_rounds[side]++;
      timeouts[side] = total;
    }
  }
  if (ok) b.quiesce(2000);
  check_state(b, 0, VDL_QPS_RTS);
  check_state(b, 1, VDL_QPS_RTS);
  std::printf("%d rounds in %llu cycles, %llu and %llu retransmissions, %llu timeouts at a in %d rounds, "
              "%llu at b in %d rounds, retry limit %d\n",
              rounds, (unsigned long long)b.world->cycle, (unsigned long long)b.board.traffic[0].retransmissions,
              (unsigned long long)b.board.traffic[1].retransmissions, (unsigned long long)timeouts[0],
              timeout_rounds[0], (unsigned long long)timeouts[1], timeout_rounds[1], limit);

  // Fewer timeouts than the limit would pass even with a count that never clears
  for (int side = 0; side < 2; side++) {
    if (ok && timeouts[side] <= uint64_t(limit))
      VDL_ERROR("side %d: %llu timeouts, not above the retry limit of %d", side,
                (unsigned long long)timeouts[side], limit);
  }
  return ok;
}

// Loss mode changed in RTS at both ends while traffic runs
static bool test_mode_change(Bench& b) {
  if (!b.bring_up() || !b.connect(5, 9)) return false;
  uint64_t every = uint64_t(b.opt.num("switch_every", 20000));
  size_t count = size_t(b.opt.num("count", 24));
  vdl::Rng rng = b.world->rng.fork(7);
  Flow ab = make_flow(b, 0, count, rng.fork(1));
  Flow ba = make_flow(b, 1, count, rng.fork(2));

  int mode = b.qp[0].loss_mode, changes = 0;
  uint64_t next = b.world->cycle + every, end = b.world->cycle + uint64_t(b.opt.num("cycles", 3000000));
  b.board.last_progress = b.world->cycle;
  bool ok = false;
  while (!b.world->stopped && b.world->cycle < end) {
    post_some(b, ab, 64);
    post_some(b, ba, 64);
    if (ab.done() && ba.done() && b.board.outstanding_total() == 0) {
      ok = true;
      break;
    }
    if (b.world->cycle >= next) {
      mode = (mode + 1) % 3;
      for (int s = 0; s < 2; s++) {
        const vdl::QpConfig& c = b.qp[s];
        uint32_t word = VDL_MQ_LOSS_WORD(mode, c.dupack_threshold, c.retry_limit, c.rnr_limit, c.rnr_delay);
        vdl::CommandResult r = b.host[s]->command(
            VDL_CMD_MODIFY_QP, {{VDL_MQ_ARG_QPN, c.qpn}, {VDL_MQ_ARG_MASK, VDL_MQ_LOSS}, {VDL_MQ_ARG_LOSS, word}});
        if (r.status != VDL_CST_OK) VDL_ERROR("side %d: MODIFY_QP LOSS in RTS gave status %u", s, r.status);
      }
      changes++;
      next = b.world->cycle + every;
    }
    b.world->run(64);
    if (b.world->cycle - b.board.last_progress > 300000) {
      VDL_ERROR("hang: no progress for 300000 cycles after %d mode changes", changes);
      break;
    }
  }
  if (!ok && !b.world->stopped) VDL_ERROR("traffic did not finish (%d mode changes)", changes);
  if (ok) b.quiesce(2000);
  expect_memory(b, ab, [](size_t) { return true; });
  expect_memory(b, ba, [](size_t) { return true; });
  check_state(b, 0, VDL_QPS_RTS);
  check_state(b, 1, VDL_QPS_RTS);
  std::printf("%d loss mode changes\n", changes);
  if (changes < 3) VDL_ERROR("only %d mode changes, too few to visit every mode", changes);
  return ok;
}

// The bitmap round rule under reordering: a PSN is not resent twice within one measured round trip.
// The round trip is the shortest seen on the wire, from a data packet leaving a to its ACK arriving there.
static bool test_bitmap_round(Bench& b) {
  if (!b.bring_up() || !b.connect(5, 9)) return false;
  uint64_t rto_floor = uint64_t(b.host_config[0].rto_min) * b.host_config[0].tick;
  uint64_t slack = uint64_t(b.opt.num("slack", 32));
  std::map<uint32_t, uint64_t> first_sent, last_resent;
  std::set<uint32_t> resent;
  uint64_t rtt_min = UINT64_MAX, last_ack = 0;
  int violations = 0, checked = 0;
  b.board.tx_hook = [&](int side, const vdl::Packet& k, uint64_t cycle) {
    if (side != 0 || !vdl::is_request(k.opcode)) return;
    if (!(k.flags & vdl::kFlagRetx)) {
      first_sent[k.psn] = cycle;
      return;
    }
    resent.insert(k.psn);
    auto it = last_resent.find(k.psn);
    // A resend that the RTO can explain (no ACK for RTO_MIN) is left out
    if (it != last_resent.end() && rtt_min != UINT64_MAX && cycle - last_ack < rto_floor) {
      checked++;
      if (cycle - it->second + slack < rtt_min && violations++ < 5)
        VDL_ERROR("PSN %u resent at cycles %llu and %llu, within the shortest round trip of %llu", k.psn,
                  (unsigned long long)it->second, (unsigned long long)cycle, (unsigned long long)rtt_min);
    }
    last_resent[k.psn] = cycle;
  };
  b.board.rx_hook = [&](int side, const vdl::Packet& k, uint64_t cycle) {
    if (side != 0 || k.opcode != vdl::kAck) return;
    last_ack = cycle;
    // Karn's rule: only PSNs sent once give a sample
    for (auto it = first_sent.begin(); it != first_sent.end();) {
      if (!psn_before(it->first, k.psn)) {
        ++it;
        continue;
      }
      if (!resent.count(it->first)) rtt_min = std::min(rtt_min, cycle - it->second);
      it = first_sent.erase(it);
    }
  };
  Flow f = make_flow(b, 0, size_t(b.opt.num("count", 24)), b.world->rng.fork(7));
  bool ok = drive_flows(b, {&f}, uint64_t(b.opt.num("cycles", 3000000)));
  if (ok) b.quiesce(2000);
  expect_memory(b, f, [](size_t) { return true; });
  check_state(b, 0, VDL_QPS_RTS);
  check_state(b, 1, VDL_QPS_RTS);
  std::printf("shortest round trip %llu cycles, %zu PSNs resent, %d second resends checked\n",
              (unsigned long long)rtt_min, resent.size(), checked);
  if (checked) cover("bitmap_second_resend");
  return ok;
}

bool run_readloss_test(const std::string& test, Bench& b, bool* ok) {
  static const std::map<std::string, bool (*)(Bench&)> tests = {
      {"read_loss", test_read_loss},
      {"loss_ratio", test_loss_ratio},
      {"read_goodput", test_read_goodput},
      {"read_protection", test_read_protection},
      {"retry_exceeded", test_retry_exceeded},
      {"rto_estimate", test_rto_estimate},
      {"retry_live_acks", test_retry_live_acks},
      {"window_edge", test_window_edge},
      {"mac_pause", test_mac_pause},
      {"rnr", test_rnr},
      {"ack_coalescing", test_ack_coalescing},
      {"tail_drop", test_tail_drop},
      {"ack_mid_retransmission", test_ack_mid_retransmission},
      {"long_loss", test_long_loss},
      {"mode_change", test_mode_change},
      {"bitmap_round", test_bitmap_round},
      {"read_late_copy", test_read_late_copy},
  };
  auto it = tests.find(test);
  if (it == tests.end()) return false;
  *ok = it->second(b);
  return true;
}

}  // namespace tb
