// Top-level tests of a class whose only QP has left its connection or has nothing more to send
#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

#include "tb_lanes.h"
#include "tb_line.h"
#include "vdl_regs.h"

namespace tb {

namespace {

constexpr int kClasses = 8;

uint32_t class_type(Bench& b) {
  std::string type = b.opt.str("type", "min");
  if (type == "be") return VDL_CLASS_BEST_EFFORT;
  if (type != "min") VDL_ERROR("unknown class type %s, expected min or be", type.c_str());
  return VDL_CLASS_MINIMUM;
}

// Every class off at both ends but the two of the test
void set_classes(Bench& b, uint32_t type, int class_x, uint32_t share_x, int class_y, uint32_t share_y) {
  for (int side = 0; side < 2; side++) {
    Endpoint& e = *b.endpoint[side];
    for (int c = 0; c < kClasses; c++) e.reg_write(VDL_REG_CLASS_CFG(c), VDL_CLASS_CFG_WORD(VDL_CLASS_OFF, 0));
    e.reg_write(VDL_REG_CLASS_CFG(class_x), VDL_CLASS_CFG_WORD(type, share_x));
    e.reg_write(VDL_REG_CLASS_CFG(class_y), VDL_CLASS_CFG_WORD(type, share_y));
  }
}

bool open_pair(Bench& b, Lane& lane, uint32_t qpn_a, uint32_t qpn_b, int cls) {
  uint32_t qpns[2] = {qpn_a, qpn_b};
  uint32_t psn = uint32_t(b.opt.num("psn_ab", 0x100)) + 0x800 * qpn_a;
  std::string loss = b.opt.str("loss", "bitmap");
  for (int s = 0; s < 2; s++) {
    vdl::QpConfig& c = lane.qp[s];
    c = vdl::QpConfig();
    c.qpn = qpns[s];
    c.remote_qpn = qpns[1 - s];
    c.dst_mac = b.host_config[1 - s].mac;
    c.dst_ip = b.host_config[1 - s].ip;
    c.src_port = uint16_t(0xC000 + qpns[s]);
    c.sq_log = int(b.opt.num("sq_log", 6));
    c.rq_log = int(b.opt.num("rq_log", 8));
    int mtu = int(b.opt.num("mtu", 4096));
    c.mtu_code = 0;
    while ((256 << c.mtu_code) < mtu) c.mtu_code++;
    c.cls = cls;
    c.send_cq = 0;
    c.recv_cq = 1;
    c.pd = uint32_t(b.opt.num("pd", 7));
    c.loss_mode = loss == "dupack" ? VDL_LOSS_DUPACK : loss == "timeout" ? VDL_LOSS_TIMEOUT : VDL_LOSS_BITMAP;
    c.retry_limit = int(b.opt.num("retry", 7));
    c.ack_count = int(b.opt.num("ack_count", 2));
    c.ack_time = int(b.opt.num("ack_time", 2));
  }
  lane.qp[0].send_psn = lane.qp[1].recv_psn = psn & vdl::kPsnMask;
  lane.qp[1].send_psn = lane.qp[0].recv_psn = (psn + 0x400) & vdl::kPsnMask;
  for (int s = 0; s < 2; s++)
    if (b.host[s]->setup_qp(lane.qp[s]) != VDL_CST_OK) return false;
  return true;
}

// One frame of X on a's port
struct XFrame {
  uint8_t opcode;
  uint8_t flags;
  uint32_t offset;
  uint64_t cycle;
};

std::string describe(const std::vector<XFrame>& frames) {
  std::string text;
  for (const XFrame& f : frames) {
    text += " " + std::string(vdl::is_read_response(f.opcode) ? "response " : "") + std::to_string(f.offset);
    if (f.flags & vdl::kFlagRetx) text += " resent";
    text += "@" + std::to_string(f.cycle);
  }
  return text.empty() ? " none" : text;
}

// How X is left after its last frame on a's port
//   none      one WRITE inside its source region, completing OK
//   local     one WRITE whose last packet lies past the end of its source region
//   modify    MODIFY_QP to ERROR
//   reset     MODIFY_QP to ERROR, then to RESET once X shows drained
//   nak       a WRITE whose destination at b ends inside it, so that b NAKs it for remote access
//   retry     one WRITE of which the link drops every frame, until X passes its retry limit
//   resend    one WRITE whose second packet the link drops once, so that X's last packet is a resend
//   response  no WRITE of X but a READ of b from X, so that X's last packets are READ responses
// With hold_line at an RTL a, that page-list line of X's source region is held at a's host port
// from X's post until X has sent x_frames frames and left RTS, and then answered as line_response
// says. In the rows it is the line of X's third packet. With slverr that packet fails its check,
// so X leaves with a packet sent and never offers another, and with okay it is translated after
// X has left. The model holds no transfer.
struct Leave {
  std::string how;
  bool error() const { return how == "local" || how == "modify" || how == "reset" || how == "nak" || how == "retry"; }
  bool commanded() const { return how == "modify" || how == "reset"; }
  uint32_t cause() const {
    if (how == "local") return VDL_ST_LOCAL_PROTECTION;
    if (how == "nak") return VDL_ST_REMOTE_ACCESS;
    if (how == "retry") return VDL_ST_RETRY_EXCEEDED;
    return VDL_ST_HOST_REQUEST;
  }
};

// Class A holds QP X alone at a large share and class B holds QP Y alone at a small one. X sends
// (or answers) and is then left in one of the ways above. Once X has settled and pause cycles
// more have passed, Y posts its WRITEs and is the only QP with anything to send. A QP that cannot
// use its turn never costs the others a slot, and a class of share 1 alone keeps the line as busy
// as a class of any other share, so Y must keep a's port at least busy_min percent busy from its
// frame skip to the end of its last.
bool test_away(Bench& b) {
  if (!b.bring_up()) return false;
  Leave leave{b.opt.str("leave", "none")};
  static const char* ways[] = {"none", "local", "modify", "reset", "nak", "retry", "resend", "response"};
  bool known = false;
  for (const char* w : ways) known |= leave.how == w;
  if (!known) {
    VDL_ERROR("unknown --leave=%s", leave.how.c_str());
    return false;
  }
  uint32_t type = class_type(b);
  int class_x = int(b.opt.num("class_x", 1)), class_y = int(b.opt.num("class_y", 2));
  uint32_t share_x = uint32_t(b.opt.num("share_x", 255)), share_y = uint32_t(b.opt.num("share_y", 1));
  uint32_t x_size = uint32_t(b.opt.num("x_size", 12288));
  uint32_t x_offset = uint32_t(b.opt.num("x_offset", 0));
  uint32_t x_region = uint32_t(b.opt.num("x_region", leave.how == "local" ? 8192 : x_offset + x_size));
  uint32_t dst_region = uint32_t(b.opt.num("dst_region", x_size + 4096));
  size_t x_frames = size_t(b.opt.num("x_frames", 2));
  int held_line = int(b.opt.num("hold_line", -1));
  std::string line_response = b.opt.str("line_response", "okay");
  uint64_t pause = uint64_t(b.opt.num("pause", 500));
  double busy_min = b.opt.real("busy_min", 99.0);
  size_t skip = size_t(b.opt.num("skip", 4));
  uint64_t limit = uint64_t(b.opt.num("drain_limit", 400000));
  uint32_t pd = uint32_t(b.opt.num("pd", 7));
  vdl::Rng rng = b.world->rng.fork(7);
  if (line_response != "okay" && line_response != "slverr") {
    VDL_ERROR("unknown --line_response=%s, expected okay or slverr", line_response.c_str());
    return false;
  }

  set_classes(b, type, class_x, share_x, class_y, share_y);
  Lane x, y;
  if (!open_pair(b, x, uint32_t(b.opt.num("qpn_x", 5)), uint32_t(b.opt.num("qpn_x_peer", 9)), class_x) ||
      !open_pair(b, y, uint32_t(b.opt.num("qpn_y", 6)), uint32_t(b.opt.num("qpn_y_peer", 10)), class_y))
    return false;
  uint32_t qa = x.qp[0].qpn, qb = x.qp[1].qpn;
  uint32_t mtu = x.qp[0].mtu();
  y.flow = make_flow(b, 0, size_t(b.opt.num("count", 2)), rng.fork(1));
  y.has_flow = true;
  RtlEndpointBase* port = b.rtl(0);
  if (held_line >= 0 && !port && line_response == "slverr") {
    VDL_ERROR("the reference model answers no host transfer of kind page_list with an AXI error, so X's held line "
              "cannot fail on it");
    return false;
  }


  // Frames of Y and of X on a's port, and NAKs of b to X
  LineRecord line;
  line.qpn = y.qp[1].qpn;
  line.attach(b);
  auto y_hook = b.board.tx_hook;
  std::vector<XFrame> sent;
  int naks = 0;
  b.board.tx_hook = [&, y_hook](int side, const vdl::Packet& p, uint64_t cycle) {
    if (side == 0 && p.qpn == qb && !vdl::is_ack_or_nak(p.opcode))
      sent.push_back({p.opcode, p.flags, p.offset, cycle});
    if (side == 1 && p.qpn == qa && p.opcode == vdl::kNak) naks++;
    y_hook(side, p, cycle);
  };

  // Losses of X's WRITE
  bool dropped_once = false;
  if (leave.how == "retry" || leave.how == "resend") {
    b.world->link[0]->rule = [&](const vdl::Packet& k) {
      if (k.qpn != qb || !vdl::is_write(k.opcode)) return Link::Verdict::kPass;
      if (leave.how == "retry") return Link::Verdict::kDrop;
      if (k.offset != mtu || dropped_once) return Link::Verdict::kPass;
      dropped_once = true;
      return Link::Verdict::kDrop;
    };
  }

  // X's regions and its one message. The data comes from a for a WRITE and a READ alike.
  bool read = leave.how == "response";
  Flow xf;
  xf.from = read ? 1 : 0;
  Buffer& from = read ? xf.rsrc : xf.src;
  Buffer& to = read ? xf.sink : xf.dst;
  from = b.host[0]->create_region(x_region, pd, read ? VDL_RIGHT_REMOTE_READ : VDL_RIGHT_LOCAL_READ, false, 0, false);
  to = b.host[1]->create_region(dst_region, pd, VDL_RIGHT_LOCAL_WRITE | (read ? 0 : VDL_RIGHT_REMOTE_WRITE), false,
                                0, true);
  for (const vdl::Segment& s : from.translate(from.va, from.length))
    b.endpoint[0]->memory().fill_random(s.phys, s.length, rng.next());
  Message m;
  m.opcode = read ? VDL_WOP_READ : VDL_WOP_WRITE;
  m.length = x_size;
  m.src = from.va + x_offset;
  m.dst = to.va;
  m.posted = true;
  xf.messages.push_back(m);
  xf.posted = 1;
  SendWqe w;
  w.opcode = m.opcode;
  w.length = m.length;
  w.laddr = read ? to.va : m.src;
  w.lkey = read ? to.key : from.key;
  w.raddr = read ? m.src : to.va;
  w.rkey = read ? from.key : to.key;
  if (leave.error()) {
    b.board.allow_error(0, qa);
    // The ACKs of X's packets that left can reach X out of RTS, where they are dropped
    b.drops_expected |= 1u << vdl::kDropQpState;
  }
  if (leave.how == "nak") {
    b.board.allow_error(1, qb);
    b.board.allow_pending_receives(1, qb);
  }

  // The held line. X's source region is written again with its page list at an address of our own.
  int hold = -1;
  if (held_line >= 0 && port) {
    uint64_t list = 0x900000000ull;
    for (size_t i = 0; i < from.pages.size(); i++) b.endpoint[0]->memory().write64(list + 8 * i, from.pages[i]);
    vdl::CommandResult r = b.host[0]->command(VDL_CMD_WRITE_REGION,
                                              {{VDL_WR_ARG_INDEX, from.index},
                                               {VDL_WR_ARG_KEY, from.key},
                                               {VDL_WR_ARG_PD, from.pd},
                                               {VDL_WR_ARG_RIGHTS, from.rights},
                                               {VDL_WR_ARG_VA_LO, uint32_t(from.va)},
                                               {VDL_WR_ARG_VA_HI, uint32_t(from.va >> 32)},
                                               {VDL_WR_ARG_LEN_LO, uint32_t(from.length)},
                                               {VDL_WR_ARG_LEN_HI, uint32_t(from.length >> 32)},
                                               {VDL_WR_ARG_PHYS_LO, uint32_t(list)},
                                               {VDL_WR_ARG_PHYS_HI, uint32_t(list >> 32)},
                                               {VDL_WR_ARG_MODE, VDL_REGION_VALID}});
    if (r.status != VDL_CST_OK) VDL_ERROR("WRITE_REGION %u returned status %u", from.index, r.status);
    uint64_t line_address = list + 64 * uint64_t(held_line);
    hold = port->hold_next(line_address, line_address + 64, true);
  }

  // X sends and is left
  uint64_t start = b.world->cycle;
  post_one(b, x, xf.from, w);
  bool ok = true;
  if (hold >= 0)
    ok = b.world->run_until([&] { return port->caught(hold) && sent.size() >= x_frames; }, limit,
                            "X's first frames and the held page-list read");
  else if (leave.commanded())
    ok = b.world->run_until([&] { return sent.size() >= x_frames; }, limit, "X's first frames");
  if (ok && leave.commanded()) b.host[0]->modify_state(qa, VDL_QPS_ERROR);
  while (ok && hold >= 0 && (query_word(b, 0, qa) & 7) == VDL_QPS_RTS) {
    b.world->run(256);
    if (b.world->cycle - start > limit) {
      VDL_ERROR("watchdog: X stayed in RTS for %llu cycles with its page-list read held", (unsigned long long)limit);
      ok = false;
    }
  }
  if (hold >= 0) port->answer(hold, line_response == "slverr" ? 2 : 0);
  ok = ok && b.world->run_until([&] { return b.board.outstanding(xf.from, x.qp[xf.from].qpn, false) == 0; }, limit,
                                "X's completion");
  if (ok && leave.error()) ok = wait_drained(b, 0, qa);
  if (ok && leave.error()) expect_qp(b, 0, qa, VDL_QPS_ERROR, int(leave.cause()));
  if (ok && leave.how == "reset") {
    if (b.host[0]->modify_state(qa, VDL_QPS_RESET) != VDL_CST_OK) ok = false;
    if (ok) expect_qp(b, 0, qa, VDL_QPS_RESET, -1);
  }
  uint64_t settled = b.world->cycle;
  b.world->run(pause);

  // What X sent must have the shape its way of leaving names
  std::string seen = describe(sent);
  std::printf("X's frames as offset@cycle:%s; X settled %llu cycles after its post\n", seen.c_str(),
              (unsigned long long)(settled - start));
  bool last_resent = !sent.empty() && (sent.back().flags & vdl::kFlagRetx);
  if (leave.how == "local") {
    bool shape = sent.size() == size_t(x_region / mtu);
    for (size_t i = 0; shape && i < sent.size(); i++)
      shape = sent[i].offset == i * mtu && !(sent[i].flags & vdl::kFlagRetx);
    if (!shape) VDL_ERROR("X sent offsets%s, expected each offset below %u once", seen.c_str(), x_region);
  } else if (hold >= 0 && (leave.commanded() || leave.how == "nak")) {
    if (sent.size() != x_frames)
      VDL_ERROR("X sent %zu frames, expected %zu before the packet waiting for the held line", sent.size(), x_frames);
  } else if (leave.how == "retry") {
    if (!last_resent) VDL_ERROR("X's last frame was not a resend before it passed its retry limit");
  } else if (leave.how == "resend") {
    if (!dropped_once || !last_resent) VDL_ERROR("X's last frame on a's port was not a resend");
  } else if (leave.how == "response") {
    if (sent.empty() || !vdl::is_read_response(sent.back().opcode))
      VDL_ERROR("X's last frame on a's port was not a READ response");
  }
  if (leave.how == "nak") {
    if (naks < 1) VDL_ERROR("b sent X no NAK");
    if (ok) expect_qp(b, 1, qb, VDL_QPS_ERROR, VDL_ST_REMOTE_ACCESS);
  }
  if (!leave.error() && ok) {
    expect_memory(b, xf, [](size_t) { return true; });
    expect_qp(b, 0, qa, VDL_QPS_RTS, -1);
  }

  // Y alone with work
  if (ok) {
    post_lane(b, y, y.flow.messages.size());
    if (!y.flow.done())
      VDL_ERROR("only %zu of %zu WRITEs of Y fit its send queue", y.flow.posted, y.flow.messages.size());
    ok = b.world->run_until([&] { return b.board.outstanding_total() == 0; }, limit, "Y's completions");
    if (ok) b.quiesce(2000);
  }
  b.board.tx_hook = nullptr;
  b.world->link[0]->rule = nullptr;

  size_t frames = line.frames.size();
  double busy = line.busy(skip);
  double cycles_a_frame = frames > skip ? double(line.span(skip)) / double(frames - skip) : 0;
  size_t slow_frame, gap_frame;
  uint64_t slow_cycles, gap;
  line.slowest(&slow_frame, &slow_cycles, &gap_frame, &gap);
  bool model = !b.endpoint[0]->is_rtl();
  std::printf("TARGET %s: X of %s class %d (share %u) left by %s, then Y of class %d (share %u) alone with work%s: "
              "%zu frames of Y, a's port %.1f %% busy from Y's frame %zu to the end of its last (bound >= %.0f %%), "
              "%.1f cycles a frame; from Y's first frame %.1f %% busy, slowest frame %zu of %llu cycles, longest "
              "idle %llu cycles before frame %zu, make test (%s)\n",
              b.name.c_str(), type == VDL_CLASS_MINIMUM ? "minimum" : "best-effort", class_x, share_x,
              leave.how.c_str(), class_y, share_y, model ? " (the model ignores classes)" : "", frames, busy, skip,
              busy_min, cycles_a_frame, line.busy(0), slow_frame, (unsigned long long)slow_cycles,
              (unsigned long long)gap, gap_frame, b.name.c_str());
  if (ok && frames <= skip)
    VDL_ERROR("only %zu frames of Y left a, too few to measure after the first %zu", frames, skip);
  if (frames > skip && busy < busy_min)
    VDL_ERROR("a's port was %.1f %% busy with Y alone after X was left by %s, below %.0f %%", busy,
              leave.how.c_str(), busy_min);
  if (line.resent)
    VDL_ERROR("Y resent %llu frames on a link that drops none of its frames", (unsigned long long)line.resent);

  expect_memory(b, y.flow, [&](size_t) { return ok; });
  if (ok) {
    expect_qp(b, 0, y.qp[0].qpn, VDL_QPS_RTS, -1);
    expect_qp(b, 1, y.qp[1].qpn, VDL_QPS_RTS, -1);
  }
  return ok;
}

}  // namespace

bool run_away_test(const std::string& test, Bench& b, bool* ok) {
  if (test != "away") return false;
  *ok = test_away(b);
  return true;
}

}  // namespace tb
