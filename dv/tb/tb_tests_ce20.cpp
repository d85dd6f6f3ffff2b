// Top-level replays of the model counterexamples CE-16 to CE-20, errors of transfers and send WQEs
// around a move to RESET
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "tb_lanes.h"
#include "vdl_regs.h"

namespace tb {

namespace {

constexpr uint32_t kFar = 0x800000;

// Pages, page lists and regions of these tests, clear of the host driver's and of the other
// CE tests'
uint64_t g_pages = 0xF40000000ull;
uint32_t g_region = 3800;

uint64_t take_pages(uint64_t bytes) {
  uint64_t base = g_pages;
  g_pages += (bytes + 4095) / 4096 * 4096;
  return base;
}

// One page list of 4 KB pages in a single 64-byte line, which every region below shares
struct SharedList {
  uint64_t list = 0;
  std::vector<uint64_t> pages;
};

SharedList make_list(Bench& b, int side, int pages) {
  SharedList l;
  for (int i = 0; i < pages; i++) l.pages.push_back(take_pages(4096));
  l.list = take_pages(4096);
  for (size_t i = 0; i < l.pages.size(); i++) b.endpoint[side]->memory().write64(l.list + 8 * i, l.pages[i]);
  for (uint64_t page : l.pages) b.board.allow_writes(side, page, page + 4096);
  return l;
}

Buffer list_region(Bench& b, int side, const SharedList& l, uint32_t pd) {
  Buffer r;
  r.index = g_region++;
  r.key = (uint32_t(b.world->rng.below(1u << 20)) << 12) | r.index;
  r.pd = pd;
  r.rights = VDL_RIGHT_LOCAL_WRITE;
  r.va = 0x700000000000ull + (uint64_t(r.index) << 32);
  r.length = 4096 * l.pages.size();
  r.pages = l.pages;
  vdl::CommandResult result = b.host[side]->command(VDL_CMD_WRITE_REGION,
                                                    {{VDL_WR_ARG_INDEX, r.index},
                                                     {VDL_WR_ARG_KEY, r.key},
                                                     {VDL_WR_ARG_PD, r.pd},
                                                     {VDL_WR_ARG_RIGHTS, r.rights},
                                                     {VDL_WR_ARG_VA_LO, uint32_t(r.va)},
                                                     {VDL_WR_ARG_VA_HI, uint32_t(r.va >> 32)},
                                                     {VDL_WR_ARG_LEN_LO, uint32_t(r.length)},
                                                     {VDL_WR_ARG_LEN_HI, uint32_t(r.length >> 32)},
                                                     {VDL_WR_ARG_PHYS_LO, uint32_t(l.list)},
                                                     {VDL_WR_ARG_PHYS_HI, uint32_t(l.list >> 32)},
                                                     {VDL_WR_ARG_MODE, VDL_REGION_VALID}});
  if (result.status != VDL_CST_OK)
    VDL_ERROR("side %d WRITE_REGION %u returned status %u", side, r.index, result.status);
  return r;
}

// A receive buffer inside one page of a region, so that it needs only line 0 of the list
Buffer in_page(const Buffer& region, int page, uint64_t offset, uint64_t length) {
  Buffer r = region;
  r.va = region.va + 4096ull * uint64_t(page) + offset;
  r.length = length;
  r.pages = {region.pages.at(size_t(page))};
  return r;
}

Buffer source_buffer(Bench& b, int side, uint64_t length) {
  Buffer r = b.host[side]->create_region(length, b.qp[side].pd, VDL_RIGHT_LOCAL_READ, false,
                                         b.world->rng.below(4096), false);
  for (const vdl::Segment& s : r.translate(r.va, r.length))
    b.endpoint[side]->memory().fill_random(s.phys, s.length, b.world->rng.next());
  return r;
}

vdl::Bytes snapshot(Bench& b, int side, const Buffer& r) { return r.read(b.endpoint[side]->memory(), r.va, r.length); }

size_t changed(Bench& b, int side, const Buffer& r, const vdl::Bytes& before) {
  vdl::Bytes now = snapshot(b, side, r);
  size_t count = 0;
  for (size_t k = 0; k < now.size() && k < before.size(); k++) count += now[k] != before[k];
  return count;
}

bool touches(const Buffer& r, uint64_t address, uint64_t bytes) {
  for (const vdl::Segment& s : r.translate(r.va, r.length))
    if (address < s.phys + s.length && s.phys < address + bytes) return true;
  return false;
}

// The buffer must end holding data at its start and the rest as it was
void expect_final(Bench& b, int side, const Buffer& r, const vdl::Bytes& background, const vdl::Bytes& data) {
  vdl::Bytes want = background;
  std::copy(data.begin(), data.end(), want.begin());
  uint64_t at = 0;
  for (const vdl::Segment& s : r.translate(r.va, r.length)) {
    b.board.expect_bytes(side, s.phys, vdl::Bytes(want.begin() + long(at), want.begin() + long(at + s.length)));
    at += s.length;
  }
}

SendWqe send_of(uint32_t length, const Buffer& local, uint64_t laddr) {
  SendWqe w;
  w.opcode = VDL_WOP_SEND;
  w.length = length;
  w.laddr = laddr;
  w.lkey = local.key;
  return w;
}

void post_receive(Bench& b, const Lane& lane, int side, const Buffer& buffer, uint32_t length) {
  uint32_t qpn = lane.qp[side].qpn;
  RecvWqe r;
  r.addr = buffer.va;
  r.length = uint32_t(buffer.length);
  r.lkey = buffer.key;
  uint16_t index = b.host[side]->post_recv(qpn, r);
  b.board.receive_ranges(side, qpn, index, buffer.translate(buffer.va, length));
  ExpectedCqe e;
  e.opcode = VDL_COP_RECV;
  e.wqe_index = index;
  e.cq = lane.qp[side].recv_cq;
  e.check_length = true;
  e.byte_len = length;
  b.board.expect(side, qpn, true, e);
  b.host[side]->ring_rq(qpn);
}

// QP pair on new QPNs with the bench pair's settings, a's QP to state and b's to RTS
bool open_pair(Bench& b, Lane& lane, uint32_t qpn_a, uint32_t qpn_b, uint32_t state) {
  uint32_t qpns[2] = {qpn_a, qpn_b};
  for (int s = 0; s < 2; s++) {
    vdl::QpConfig c = b.qp[s];
    c.qpn = qpns[s];
    c.remote_qpn = qpns[1 - s];
    c.src_port = uint16_t(0xC000 + qpns[s]);
    c.sq_base = c.rq_base = 0;
    lane.qp[s] = c;
  }
  return b.host[1]->setup_qp(lane.qp[1]) == VDL_CST_OK && b.host[0]->setup_qp(lane.qp[0], state) == VDL_CST_OK;
}

// b's QP through ERROR to RESET once its flush is polled
bool retire_peer(Bench& b, Lane& lane) {
  uint32_t peer = lane.qp[1].qpn;
  b.board.allow_error(1, peer);
  if ((query_word(b, 1, peer) & 7) != VDL_QPS_ERROR && b.host[1]->modify_state(peer, VDL_QPS_ERROR) != VDL_CST_OK)
    return false;
  if (!wait_drained(b, 1, peer)) return false;
  bool polled = b.world->run_until(
      [&] { return !b.board.outstanding(1, peer, false) && !b.board.outstanding(1, peer, true); }, 20000,
      "the peer's flush completions");
  if (!polled || b.host[1]->modify_state(peer, VDL_QPS_RESET) != VDL_CST_OK) return false;
  b.board.reopen(1, peer);
  return true;
}

// b's QP again to RTS, matching the PSNs a's QP now has
bool set_up_peer(Bench& b, Lane& lane) {
  if (!retire_peer(b, lane)) return false;
  lane.qp[1].send_psn = lane.qp[0].recv_psn;
  lane.qp[1].recv_psn = lane.qp[0].send_psn;
  lane.qp[1].sq_base = lane.qp[1].rq_base = 0;
  return b.host[1]->setup_qp(lane.qp[1]) == VDL_CST_OK;
}

// Both ends again with new rings and far PSNs, a's QP only up to RTR. a's QP must already be in
// RESET.
bool set_up_again(Bench& b, Lane& lane) {
  if (!retire_peer(b, lane)) return false;
  b.board.reopen(0, lane.qp[0].qpn);
  for (int s = 0; s < 2; s++) {
    lane.qp[s].send_psn = (lane.qp[s].send_psn ^ kFar) & vdl::kPsnMask;
    lane.qp[s].sq_base = lane.qp[s].rq_base = 0;
  }
  lane.qp[0].recv_psn = lane.qp[1].send_psn;
  lane.qp[1].recv_psn = lane.qp[0].send_psn;
  if (b.host[1]->setup_qp(lane.qp[1]) != VDL_CST_OK) return false;
  return b.host[0]->setup_qp(lane.qp[0], VDL_QPS_RTR) == VDL_CST_OK;
}

// Until every expected completion is in, with a stall limit for a hang
bool settle(Bench& b, const char* what) {
  uint64_t stall = uint64_t(b.opt.num("stall_limit", 40000));
  b.board.last_progress = b.world->cycle;
  while (b.board.outstanding_total()) {
    if (b.world->stopped) return false;
    b.world->run(64);
    if (b.world->cycle - b.board.last_progress > stall) {
      VDL_ERROR("hang: %s, no new data, ACK or completion for %llu cycles (%zu WQEs outstanding)", what,
                (unsigned long long)stall, b.board.outstanding_total());
      return false;
    }
  }
  return true;
}

// What each receive buffer saw, and when
struct Watched {
  Buffer buffer;
  vdl::Bytes background;
  uint64_t first_write = 0;
  const char* name = "";
};

// CE-20: stale page-list line read that fails

// a's QP X in RTR has one receive WQE in buffer A, on page 0 of a page-list region, and b sends
// a 500-byte SEND into it. The host holds the line read it causes. With run=stale X moves to
// RESET and is set up again to RTR with a new RQ ring whose WQE (buffer B) lies on page 1 of the
// same region, and b sends a new 500-byte SEND. With other=1 a second QP Y of a, in RTS, has a
// receive WQE (buffer C) on page 2 of a region of its own that shares the page list, and b sends
// it a 500-byte SEND while the read is held. The held read is then answered with SLVERR. A read
// started for a connection X has left fails no SEND, so X stays in RTR and Y in RTS with cause OK,
// the line is read again, and B and C hold their SENDs. With run=control there is no reset, the
// read is not stale, and every SEND waiting for the line fails with AXI_ERROR.
bool test_stale_line_error(Bench& b) {
  std::string run = b.opt.str("run", "stale");
  bool other = b.opt.num("other", 0) != 0;
  bool same_region = b.opt.num("same_region", 0) != 0;
  bool require_wait = b.opt.num("require_wait", 0) != 0;
  uint64_t hold = uint64_t(b.opt.num("hold", 8000));
  uint64_t reset_after = uint64_t(b.opt.num("reset_after", 500));
  uint64_t wait_after = uint64_t(b.opt.num("wait_after", 300));
  uint64_t catch_limit = uint64_t(b.opt.num("catch_limit", 20000));
  uint32_t length = uint32_t(b.opt.num("length", 500));
  uint8_t response = uint8_t(b.opt.num("resp", 2));
  if (run != "stale" && run != "control") {
    VDL_ERROR("--run is stale or control, not %s", run.c_str());
    return false;
  }
  if (response != 2 && response != 3) {
    VDL_ERROR("--resp is 2 (SLVERR) or 3 (DECERR), not %u", response);
    return false;
  }
  bool control = run == "control";
  if (!b.bring_up() || !b.connect(20, 120)) return false;
  RtlEndpointBase* port = b.rtl(0);
  if (control && !port) {
    VDL_ERROR("the reference model answers no host transfer of kind page_list with an AXI error, so the control "
              "cannot run on it");
    return false;
  }

  Lane x, y;
  if (!open_pair(b, x, 5, 9, VDL_QPS_RTR)) return false;
  if (other && !open_pair(b, y, 6, 10, VDL_QPS_RTS)) return false;
  uint32_t qpn_x = x.qp[0].qpn, qpn_y = y.qp[0].qpn;
  b.drops_expected |= 1u << vdl::kDropQpState;
  b.board.allow_error(1, x.qp[1].qpn);
  if (other && control) b.board.allow_error(1, y.qp[1].qpn);
  if (control) {
    b.board.allow_error(0, qpn_x);
    if (other) b.board.allow_error(0, qpn_y);
  }
  b.endpoint[0]->reg_write(VDL_REG_IRQ_STATUS, 0xFFFFFFFFu);
  uint32_t err_qp_before = b.endpoint[0]->reg_read(VDL_REG_ERR_QP);

  // Regions on one page list, and the buffers in them
  SharedList list = make_list(b, 0, 4);
  Buffer region_x = list_region(b, 0, list, x.qp[0].pd);
  Buffer region_y = other && !same_region ? list_region(b, 0, list, y.qp[0].pd) : region_x;
  Watched old_a{in_page(region_x, 0, 256, length + 256), {}, 0, "A"};
  Watched new_b{in_page(region_x, 1, 512, length + 256), {}, 0, "B"};
  Watched other_c{other ? in_page(region_y, 2, 768, length + 256) : Buffer(), {}, 0, "C"};
  std::vector<Watched*> watched = {&old_a, &new_b};
  if (other) watched.push_back(&other_c);
  for (Watched* w : watched) w->background = snapshot(b, 0, w->buffer);
  Buffer peer_src = source_buffer(b, 1, 4 * uint64_t(length) + 4096);
  b.board.write_hook = [&](int side, uint64_t address, uint64_t bytes) {
    if (side != 0) return;
    for (Watched* w : watched)
      if (!w->first_write && touches(w->buffer, address, bytes)) w->first_write = b.world->cycle;
  };

  // SENDs that reach a
  uint64_t x_sends = 0, y_sends = 0;
  b.board.rx_hook = [&](int side, const vdl::Packet& k, uint64_t) {
    if (side != 0 || !vdl::is_send(k.opcode)) return;
    if (k.qpn == qpn_x) x_sends++;
    if (other && k.qpn == qpn_y) y_sends++;
  };

  // Receive CQEs of X after the reset, and of Y
  bool reset_done = false;
  std::vector<Cqe> x_before, x_after, y_cqes;
  b.board.cqe_hook = [&](int side, int, const Cqe& e) {
    if (side != 0 || e.opcode != VDL_COP_RECV) return;
    if (e.qpn == qpn_x) (reset_done ? x_after : x_before).push_back(e);
    if (other && e.qpn == qpn_y) y_cqes.push_back(e);
  };

  // X's old SEND into A, waiting for the held line read
  int held = port ? port->hold_next(list.list, list.list + 64, true) : -1;
  uint64_t posted_at = b.world->cycle;
  post_receive(b, x, 0, old_a.buffer, length);
  post_one(b, x, 1, send_of(length, peer_src, peer_src.va));
  bool caught = b.world->run_until([&] { return port ? port->caught(held) : x_sends > 0; }, catch_limit,
                                   "the page-list line read of X's SEND");
  if (!caught) return false;
  uint64_t caught_at = b.world->cycle;

  // Y's SEND into C, on the same line
  if (other) {
    post_receive(b, y, 0, other_c.buffer, length);
    post_one(b, y, 1, send_of(length, peer_src, peer_src.va + length));
    if (!b.world->run_until([&] { return y_sends > 0; }, catch_limit, "Y's SEND at a")) return false;
    b.world->run(wait_after);
  }

  // X from RTR to RESET and up again, and the new SEND into B
  uint64_t new_sent_at = 0;
  if (!control) {
    b.world->run(reset_after);
    if (b.host[0]->modify_state(qpn_x, VDL_QPS_RESET) != VDL_CST_OK) return false;
    b.host[0]->poll();
    reset_done = true;
    if (port && !x_before.empty())
      VDL_ERROR("X gave %zu receive CQEs before the reset, while its line read was held", x_before.size());
    b.board.reopen(0, qpn_x);
    if (!set_up_again(b, x)) return false;
    post_receive(b, x, 0, new_b.buffer, length);
    uint64_t seen = x_sends;
    post_one(b, x, 1, send_of(length, peer_src, peer_src.va + 2 * length));
    if (!b.world->run_until([&] { return x_sends > seen; }, catch_limit, "X's new SEND at a")) return false;
    new_sent_at = b.world->cycle;
    b.world->run(wait_after);
  }

  // The held read is answered with the error, no earlier than hold cycles after it was caught,
  // and a second read of the line is watched for
  int again = -1;
  uint64_t answered_at = 0, again_at = 0;
  if (port) {
    if (b.world->cycle < caught_at + hold) b.world->run(caught_at + hold - b.world->cycle);
    // A waiter may also be placed from a read of its own, which the rule allows, but then this
    // run does not show the rule, so the summary says so
    if (old_a.first_write)
      VDL_ERROR("buffer A was written %llu cycles before the held line read was answered",
                (unsigned long long)(b.world->cycle - old_a.first_write));
    again = port->hold_next(list.list, list.list + 64, true);
    port->answer(held, response);
    answered_at = b.world->cycle;
  }

  // Y is a waiter only if its SEND was not placed from a read of its own before the answer
  bool y_waited = other && !other_c.first_write;
  if (port && other && !y_waited && require_wait)
    VDL_ERROR("Y's SEND was placed %llu cycles before the held line read was answered, from a read of its own, so "
              "it never waited for the line and this run cannot show the rule",
              (unsigned long long)(answered_at - other_c.first_write));

  // Control: every waiter fails with AXI_ERROR, and a SEND that did not wait is placed
  if (control) {
    uint64_t end = b.world->cycle + 20000;
    auto failed = [&] {
      return (query_word(b, 0, qpn_x) & 7) == VDL_QPS_ERROR &&
             (!y_waited || (query_word(b, 0, qpn_y) & 7) == VDL_QPS_ERROR);
    };
    while (!failed() && b.world->cycle < end && !b.world->stopped) b.world->run(64);
    expect_qp(b, 0, qpn_x, VDL_QPS_ERROR, VDL_ST_AXI_ERROR);
    if (other) expect_qp(b, 0, qpn_y, y_waited ? VDL_QPS_ERROR : VDL_QPS_RTS, y_waited ? VDL_ST_AXI_ERROR : VDL_ST_OK);
    uint32_t irq = b.endpoint[0]->reg_read(VDL_REG_IRQ_STATUS);
    if (!(irq & VDL_IRQ_QP_ERROR) || !(irq & VDL_IRQ_AXI_ERROR))
      VDL_ERROR("IRQ_STATUS %#x after the line read failed, expected QP_ERROR and AXI_ERROR", irq);
    for (Lane* lane : {&x, &y}) {
      if (lane == &y && !y_waited) continue;
      if ((query_word(b, 1, lane->qp[1].qpn) & 7) != VDL_QPS_ERROR)
        b.host[1]->modify_state(lane->qp[1].qpn, VDL_QPS_ERROR);
    }
    bool ok = settle(b, "the flush of the waiting QPs");
    b.quiesce(2000);
    size_t count = changed(b, 0, old_a.buffer, old_a.background);
    if (count) VDL_ERROR("%zu bytes of buffer A were written, whose SEND failed", count);
    if (y_waited) {
      count = changed(b, 0, other_c.buffer, other_c.background);
      if (count) VDL_ERROR("%zu bytes of buffer C were written, whose SEND failed", count);
    } else if (other) {
      vdl::Bytes other_data = peer_src.read(b.endpoint[1]->memory(), peer_src.va + length, length);
      expect_final(b, 0, other_c.buffer, other_c.background, other_data);
      for (const Cqe& e : y_cqes)
        if (e.status != VDL_ST_OK || e.byte_len != length)
          VDL_ERROR("Y's receive CQE status %u length %u, expected OK and length %u, as its SEND did not wait",
                    e.status, e.byte_len, length);
    }
    if (port && port->caught(again)) port->answer(again, 0);
    uint32_t word_x = query_word(b, 0, qpn_x), word_y = other ? query_word(b, 0, qpn_y) : 0;
    std::printf("%s: line read held %llu cycles and answered %s, X state %u cause %u%s%s\n", b.name.c_str(),
                (unsigned long long)(answered_at - caught_at), response == 2 ? "SLVERR" : "DECERR", word_x & 7,
                (word_x >> 4) & 15,
                other ? (", Y state " + std::to_string(word_y & 7) + " cause " + std::to_string((word_y >> 4) & 15))
                            .c_str()
                      : "",
                other ? (y_waited ? ", Y's SEND waited for the line" : ", Y's SEND was placed from a read of its own")
                      : "");
    b.board.write_hook = nullptr;
    b.board.rx_hook = nullptr;
    b.board.cqe_hook = nullptr;
    return ok;
  }

  // Stale run: the line read again, answered at once, and every waiter placed
  bool waiting = !new_b.first_write || y_waited;
  if (port && waiting) {
    // Not run_until, whose time-out stops the run, so that the states below are still read
    uint64_t end = b.world->cycle + catch_limit;
    while (!port->caught(again) && b.world->cycle < end && !b.world->stopped) b.world->run(16);
    if (port->caught(again))
      again_at = b.world->cycle;
    else
      VDL_ERROR("the page-list line was not read again within %llu cycles after the stale read failed",
                (unsigned long long)catch_limit);
    port->answer(again, 0);
  } else if (port) {
    port->answer(again, 0);
  }
  bool ok = settle(b, "the SENDs that waited for the line");
  b.quiesce(2000);

  vdl::Bytes new_data = peer_src.read(b.endpoint[1]->memory(), peer_src.va + 2 * length, length);
  expect_final(b, 0, new_b.buffer, new_b.background, new_data);
  if (port) {
    expect_final(b, 0, old_a.buffer, old_a.background, {});
    size_t count = changed(b, 0, old_a.buffer, old_a.background);
    if (count) VDL_ERROR("%zu bytes of buffer A were written, whose SEND belongs to X's old connection", count);
  }
  if (x_after.size() != 1)
    VDL_ERROR("X gave %zu receive CQEs after the reset, expected 1", x_after.size());
  for (const Cqe& e : x_after)
    if (e.status != VDL_ST_OK || e.wqe_index != 0 || e.byte_len != length)
      VDL_ERROR("X's receive CQE status %u index %u length %u, expected OK, index 0 and length %u", e.status,
                e.wqe_index, e.byte_len, length);
  expect_qp(b, 0, qpn_x, VDL_QPS_RTR, VDL_ST_OK);
  if (other) {
    vdl::Bytes other_data = peer_src.read(b.endpoint[1]->memory(), peer_src.va + length, length);
    expect_final(b, 0, other_c.buffer, other_c.background, other_data);
    if (y_cqes.size() != 1) VDL_ERROR("Y gave %zu receive CQEs, expected 1", y_cqes.size());
    for (const Cqe& e : y_cqes)
      if (e.status != VDL_ST_OK || e.byte_len != length)
        VDL_ERROR("Y's receive CQE status %u length %u, expected OK and length %u", e.status, e.byte_len, length);
    expect_qp(b, 0, qpn_y, VDL_QPS_RTS, VDL_ST_OK);
  }
  uint32_t irq = b.endpoint[0]->reg_read(VDL_REG_IRQ_STATUS);
  uint32_t err_qp = b.endpoint[0]->reg_read(VDL_REG_ERR_QP);
  if (irq & (VDL_IRQ_QP_ERROR | VDL_IRQ_AXI_ERROR))
    VDL_ERROR("IRQ_STATUS %#x after the stale line read failed, expected neither QP_ERROR nor AXI_ERROR", irq);
  if (err_qp != err_qp_before) VDL_ERROR("ERR_QP %#x, was %#x, while no QP entered ERROR", err_qp, err_qp_before);

  std::string early;
  for (Watched* w : {&new_b, &other_c})
    if (port && w->first_write && w->first_write < answered_at) early += std::string(", ") + w->name;
  if (port)
    std::printf("%s: line read held %llu cycles from %llu cycles after posting and answered %s, read again %lld "
                "cycles later, new SEND at a %llu cycles before the answer%s, placed before the answer: %s, "
                "IRQ_STATUS %#x\n",
                b.name.c_str(), (unsigned long long)(answered_at - caught_at),
                (unsigned long long)(caught_at - posted_at), response == 2 ? "SLVERR" : "DECERR",
                again_at ? (long long)(again_at - answered_at) : -1LL,
                (unsigned long long)(answered_at - new_sent_at), other ? ", with Y's SEND" : "",
                early.empty() ? "none" : early.c_str() + 2, irq);
  else
    std::printf("%s: model, nothing held%s, IRQ_STATUS %#x\n", b.name.c_str(), other ? ", with Y's SEND" : "", irq);
  b.board.write_hook = nullptr;
  b.board.rx_hook = nullptr;
  b.board.cqe_hook = nullptr;
  return ok;
}


// CE-16: error of a read returning after RESET

// MODIFY_QP words that take a QP from RESET to INIT with every group
std::map<int, uint32_t> init_words(const vdl::QpConfig& c) {
  return {{VDL_MQ_ARG_QPN, c.qpn},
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
          {VDL_MQ_ARG_LOSS, VDL_MQ_LOSS_WORD(c.loss_mode, c.dupack_threshold, c.retry_limit, c.rnr_limit, c.rnr_delay)},
          {VDL_MQ_ARG_ACK, VDL_MQ_ACK_WORD(c.ack_count, c.ack_time)},
          {VDL_MQ_ARG_SEND_PSN, c.send_psn},
          {VDL_MQ_ARG_RECV_PSN, c.recv_psn}};
}

// MODIFY_QP of a's QP into state, with fresh rings from RESET. A command still BUSY after limit
// cycles is an error, and the held transfer is then answered so that the run can go on.
bool watched_modify(Bench& b, const std::map<int, uint32_t>& args, uint32_t state, RtlEndpointBase* port, int held,
                    uint8_t response, const char* what) {
  uint64_t limit = uint64_t(b.opt.num("command_limit", 20000));
  Endpoint& endpoint = *b.endpoint[0];
  b.host[0]->stage(args);
  uint64_t start = b.world->cycle;
  endpoint.reg_write(VDL_REG_CMD, VDL_CMD_MODIFY_QP);
  uint32_t status = 0;
  bool released = false;
  while (true) {
    status = endpoint.reg_read(VDL_REG_CMD_STATUS);
    if (!(status & VDL_CMD_BUSY)) break;
    if (b.world->stopped) return false;
    uint64_t waited = b.world->cycle - start;
    if (waited > limit && !released) {
      VDL_ERROR("MODIFY_QP %s still BUSY %llu cycles after it was written, while a's host holds a transfer", what,
                (unsigned long long)waited);
      if (port && held >= 0) port->answer(held, response);
      released = true;
    }
    if (waited > 2 * limit) {
      VDL_ERROR("watchdog: MODIFY_QP %s did not complete within %llu cycles", what, (unsigned long long)(2 * limit));
      b.world->stopped = true;
      return false;
    }
  }
  uint32_t word = endpoint.reg_read(VDL_REG_CMD_RES(0));
  if ((status & 15) != VDL_CST_OK || (word & 7) != state) {
    VDL_ERROR("MODIFY_QP %s returned status %u and state %u", what, status & 15, word & 7);
    return false;
  }
  return true;
}

// a's QP 5 starts in INIT (kind sq) or RTR (the others) with one transfer held at a's host: the SQ
// ring read of a 1,000-byte WRITE, or for a 1,000-byte SEND of b the RQ ring read (rwqe), the
// page-list line read of its buffer (pgl_recv) or its placement write's response (place). The QP
// moves to RESET and back to INIT with new rings and new PSNs, and the transfer is then answered
// with SLVERR, no earlier than hold cycles after it was caught. QUERY_QP is read every query_every
// cycles for quiet cycles and must show INIT with cause OK. The QP then goes to RTR and RTS and
// posts a 1,000-byte WRITE, which must complete OK, and IRQ_STATUS.QP_ERROR must stay clear.
bool test_error_in_init(Bench& b) {
  std::string kind = b.opt.str("kind", "sq");
  uint64_t hold = uint64_t(b.opt.num("hold", 8000));
  uint64_t reset_after = uint64_t(b.opt.num("reset_after", 500));
  uint64_t quiet = uint64_t(b.opt.num("quiet", 2000));
  uint64_t every = uint64_t(b.opt.num("query_every", 20));
  uint64_t catch_limit = uint64_t(b.opt.num("catch_limit", 20000));
  uint32_t length = uint32_t(b.opt.num("length", 1000));
  uint8_t response = uint8_t(b.opt.num("resp", 2));
  if (kind != "sq" && kind != "rwqe" && kind != "pgl_recv" && kind != "place") {
    VDL_ERROR("--kind is sq, rwqe, pgl_recv or place, not %s", kind.c_str());
    return false;
  }
  if (!b.bring_up() || !b.connect(20, 120)) return false;
  RtlEndpointBase* port = b.rtl(0);
  bool send_side = kind == "sq";

  // a's QP 5 in INIT by a command of our own, as the driver's set-up goes on to RTR, or in RTR
  Lane lane;
  uint32_t first_state = send_side ? VDL_QPS_INIT : VDL_QPS_RTR;
  if (!open_pair(b, lane, 5, 9, VDL_QPS_RTR)) return false;
  uint32_t qpn = lane.qp[0].qpn, peer = lane.qp[1].qpn;
  b.board.allow_error(1, peer);
  b.drops_expected |= 1u << vdl::kDropQpState;
  if (send_side) {
    if (!watched_modify(b, {{VDL_MQ_ARG_QPN, qpn}, {VDL_MQ_ARG_MASK, VDL_MQ_STATE}, {VDL_MQ_ARG_STATE, VDL_QPS_RESET}},
                        VDL_QPS_RESET, port, -1, response, "of a's QP from RTR to RESET"))
      return false;
    b.host[0]->forget_rings(qpn);
    vdl::QpConfig& c = lane.qp[0];
    c.sq_base = take_pages(64ull << c.sq_log);
    c.rq_base = take_pages(32ull << c.rq_log);
    if (!watched_modify(b, init_words(c), VDL_QPS_INIT, port, -1, response, "of a's QP from RESET to INIT"))
      return false;
    b.host[0]->qps[qpn] = c;
    b.board.track_qp(0, qpn, c.remote_qpn, c.send_psn, c.mtu());
  }
  b.endpoint[0]->reg_write(VDL_REG_IRQ_STATUS, 0xFFFFFFFFu);
  uint32_t err_qp_before = b.endpoint[0]->reg_read(VDL_REG_ERR_QP);

  // The old work and its held transfer
  int held = -1;
  Buffer peer_src = source_buffer(b, 1, 2 * uint64_t(length) + 4096);
  Buffer old_buffer;
  if (send_side) {
    Buffer src = source_buffer(b, 0, length + 256);
    Buffer dst = b.host[1]->create_region(length + 256, b.qp[1].pd, VDL_RIGHT_REMOTE_WRITE | VDL_RIGHT_LOCAL_WRITE,
                                          false, b.world->rng.below(4096), true);
    old_buffer = dst;
    uint64_t ring = lane.qp[0].sq_base;
    if (port) held = port->hold_next(ring, ring + (64ull << lane.qp[0].sq_log), true);
    SendWqe w;
    w.opcode = VDL_WOP_WRITE;
    w.length = length;
    w.laddr = src.va;
    w.lkey = src.key;
    w.raddr = dst.va;
    w.rkey = dst.key;
    post_one(b, lane, 0, w);
  } else {
    if (kind == "pgl_recv") {
      SharedList list = make_list(b, 0, 1);
      old_buffer = in_page(list_region(b, 0, list, lane.qp[0].pd), 0, 256, length + 256);
      if (port) held = port->hold_next(list.list, list.list + 64, true);
    } else {
      old_buffer = b.host[0]->create_region(length + 256, lane.qp[0].pd, VDL_RIGHT_LOCAL_WRITE, false,
                                            b.world->rng.below(4096), true);
      uint64_t ring = lane.qp[0].rq_base;
      if (port && kind == "rwqe") held = port->hold_next(ring, ring + (32ull << lane.qp[0].rq_log), true);
      if (port && kind == "place") {
        uint64_t low = UINT64_MAX, high = 0;
        for (const vdl::Segment& s : old_buffer.translate(old_buffer.va, old_buffer.length)) {
          low = std::min(low, s.phys);
          high = std::max(high, s.phys + s.length);
        }
        held = port->hold_next(low, high, false);
      }
    }
    post_receive(b, lane, 0, old_buffer, length);
    post_one(b, lane, 1, send_of(length, peer_src, peer_src.va));
  }
  uint64_t posted_at = b.world->cycle;
  if (port && !b.world->run_until([&] { return port->caught(held); }, catch_limit, "the transfer to hold"))
    return false;
  uint64_t caught_at = b.world->cycle;
  b.world->run(reset_after);

  // After the reset, no CQE of the old connection, and no frame of the QP but the new WRITE
  bool moved = false, renewed = false;
  int stray = 0;
  b.board.cqe_hook = [&](int side, int, const Cqe& e) {
    if (side != 0 || e.qpn != qpn || !moved || (renewed && e.status == VDL_ST_OK)) return;
    if (stray++ < 3)
      VDL_ERROR("a's QP %u wrote CQE opcode %u status %u index %u after MODIFY_QP to RESET returned%s", qpn,
                e.opcode, e.status, e.wqe_index, renewed ? ", on the new connection" : "");
  };
  uint32_t new_psn = (lane.qp[0].send_psn ^ kFar) & vdl::kPsnMask;
  b.board.tx_hook = [&](int side, const vdl::Packet& k, uint64_t) {
    if (side != 0 || k.qpn != peer || vdl::is_ack_or_nak(k.opcode) || !moved) return;
    if (renewed && vdl::psn_diff(k.psn, new_psn) < 64) return;
    if (stray++ < 3)
      VDL_ERROR("a sent %s of the old connection after MODIFY_QP to RESET returned", k.describe().c_str());
  };

  // RESET and INIT again, before the held transfer is answered
  const char* from_what = send_side ? "of a's QP from INIT to RESET" : "of a's QP from RTR to RESET";
  if (!watched_modify(b, {{VDL_MQ_ARG_QPN, qpn}, {VDL_MQ_ARG_MASK, VDL_MQ_STATE}, {VDL_MQ_ARG_STATE, VDL_QPS_RESET}},
                      VDL_QPS_RESET, port, held, response, from_what))
    return false;
  b.host[0]->poll();
  moved = true;
  b.host[0]->forget_rings(qpn);
  b.board.reopen(0, qpn);
  vdl::QpConfig& c = lane.qp[0];
  c.sq_base = take_pages(64ull << c.sq_log);
  c.rq_base = take_pages(32ull << c.rq_log);
  c.send_psn = new_psn;
  c.recv_psn = (lane.qp[1].send_psn ^ kFar) & vdl::kPsnMask;
  if (!watched_modify(b, init_words(c), VDL_QPS_INIT, port, held, response, "of a's QP from RESET to INIT"))
    return false;
  b.host[0]->qps[qpn] = c;
  b.board.track_qp(0, qpn, c.remote_qpn, c.send_psn, c.mtu());
  uint64_t init_at = b.world->cycle;

  // The error, with the QP in INIT, and QUERY_QP through the quiet time
  if (port) {
    if (b.world->cycle < caught_at + hold) b.world->run(caught_at + hold - b.world->cycle);
    port->answer(held, response);
  }
  uint64_t answered_at = b.world->cycle;
  uint64_t quiet_end = b.world->cycle + quiet;
  int bad_queries = 0, queries = 0;
  while (b.world->cycle < quiet_end && !b.world->stopped) {
    uint32_t word = b.host[0]->query_state(qpn);
    queries++;
    if (((word & 7) != VDL_QPS_INIT || ((word >> 4) & 15) != VDL_ST_OK) && bad_queries++ < 3)
      VDL_ERROR("QUERY_QP of a's QP %u returned RES0 %#x %llu cycles after the held transfer was answered %s, "
                "expected INIT with cause OK",
                qpn, word, (unsigned long long)(b.world->cycle - answered_at), response == 2 ? "SLVERR" : "DECERR");
    b.world->run(every);
  }
  uint32_t irq = b.endpoint[0]->reg_read(VDL_REG_IRQ_STATUS);
  if (irq & (VDL_IRQ_QP_ERROR | VDL_IRQ_AXI_ERROR))
    VDL_ERROR("IRQ_STATUS %#x after the stale transfer failed in INIT, expected neither QP_ERROR nor AXI_ERROR", irq);

  // The peer again with the new PSNs, a's QP on to RTS, and the new WRITE
  if (!set_up_peer(b, lane)) return false;
  for (uint32_t state : {VDL_QPS_RTR, VDL_QPS_RTS}) {
    const char* what = state == VDL_QPS_RTR ? "of a's QP from INIT to RTR" : "of a's QP from RTR to RTS";
    if (!watched_modify(b, {{VDL_MQ_ARG_QPN, qpn}, {VDL_MQ_ARG_MASK, VDL_MQ_STATE}, {VDL_MQ_ARG_STATE, state}}, state,
                        port, -1, response, what))
      return false;
  }
  renewed = true;
  Buffer src = source_buffer(b, 0, length + 256);
  Buffer dst = b.host[1]->create_region(length + 256, b.qp[1].pd, VDL_RIGHT_REMOTE_WRITE | VDL_RIGHT_LOCAL_WRITE,
                                        false, b.world->rng.below(4096), true);
  SendWqe w;
  w.opcode = VDL_WOP_WRITE;
  w.length = length;
  w.laddr = src.va;
  w.lkey = src.key;
  w.raddr = dst.va;
  w.rkey = dst.key;
  post_one(b, lane, 0, w);
  vdl::Bytes data = src.read(b.endpoint[0]->memory(), src.va, length);
  uint64_t at = 0;
  for (const vdl::Segment& s : dst.translate(dst.va, length)) {
    b.board.expect_bytes(1, s.phys, vdl::Bytes(data.begin() + long(at), data.begin() + long(at + s.length)));
    at += s.length;
  }
  bool ok = settle(b, "the new connection's WRITE");
  b.quiesce(2000);
  expect_qp(b, 0, qpn, VDL_QPS_RTS, VDL_ST_OK);
  irq = b.endpoint[0]->reg_read(VDL_REG_IRQ_STATUS);
  uint32_t err_qp = b.endpoint[0]->reg_read(VDL_REG_ERR_QP);
  if (irq & (VDL_IRQ_QP_ERROR | VDL_IRQ_AXI_ERROR))
    VDL_ERROR("IRQ_STATUS %#x at the end, expected neither QP_ERROR nor AXI_ERROR", irq);
  if (err_qp != err_qp_before) VDL_ERROR("ERR_QP %#x, was %#x, while no QP entered ERROR", err_qp, err_qp_before);
  if (port)
    std::printf("%s: %s transfer from %s held %llu cycles after posting, answered %s %llu cycles after it was "
                "caught and %llu cycles after INIT returned, %d QUERY_QP reads in INIT\n",
                b.name.c_str(), kind.c_str(), first_state == VDL_QPS_INIT ? "INIT" : "RTR",
                (unsigned long long)(caught_at - posted_at), response == 2 ? "SLVERR" : "DECERR",
                (unsigned long long)(answered_at - caught_at), (unsigned long long)(answered_at - init_at), queries);
  else
    std::printf("%s: %s from %s on the model, nothing held, %d QUERY_QP reads in INIT\n", b.name.c_str(),
                kind.c_str(), first_state == VDL_QPS_INIT ? "INIT" : "RTR", queries);
  b.board.cqe_hook = nullptr;
  b.board.tx_hook = nullptr;
  return ok;
}


// CE-17 to CE-19: error reports of a send WQE at a move to RESET, swept over its delay

// One fresh QP of a per delay, in INIT or RTR, posts one 1,000-byte WRITE, whose local key names no
// region (fault key), or a good WRITE whose SQ ring read gets SLVERR (fault slverr). The host read
// latency is fixed, and MODIFY_QP to RESET is written delay cycles after that latency has passed
// from the doorbell's write response, for every delay from delay_from to delay_to. The QP may fail
// first, and then the move is refused until it has drained. After the move, with after=none
// QUERY_QP must show RESET with cause OK every query_every cycles for watch cycles and INIT must
// then return OK (CE-18), with after=quick INIT is written in the first cycle after the move has
// returned and QUERY_QP must show INIT for watch cycles (CE-19), and with after=later the QP waits
// later cycles in RESET and is set up to RTS with new PSNs for a good WRITE (CE-17). At the end
// every swept QP must still show the state last set with cause OK final_quiet cycles after the last
// command, and IRQ_STATUS.QP_ERROR must never be set by a QP that the move took.
bool test_reset_report_sweep(Bench& b) {
  std::string from = b.opt.str("from", "init");
  std::string fault = b.opt.str("fault", "key");
  std::string after = b.opt.str("after", "quick");
  int64_t delay_from = b.opt.num("delay_from", -4), delay_to = b.opt.num("delay_to", 40);
  int64_t delay_step = std::max<int64_t>(1, b.opt.num("delay_step", 1));
  uint64_t latency = uint64_t(b.opt.num("lat_min", 20));
  uint64_t watch = uint64_t(b.opt.num("watch", 2000));
  uint64_t later = uint64_t(b.opt.num("later", 1000));
  uint64_t every = uint64_t(b.opt.num("query_every", 20));
  uint64_t final_quiet = uint64_t(b.opt.num("final_quiet", 60000));
  uint32_t length = uint32_t(b.opt.num("length", 1000));
  if (uint64_t(b.opt.num("lat_max", 200)) != latency) {
    VDL_ERROR("--lat_min and --lat_max must be equal, as the sweep is counted from a fixed host latency");
    return false;
  }
  if ((from != "init" && from != "rtr") || (fault != "key" && fault != "slverr") ||
      (after != "none" && after != "quick" && after != "later")) {
    VDL_ERROR("--from is init or rtr, --fault key or slverr and --after none, quick or later");
    return false;
  }
  if (!b.bring_up() || !b.connect(20, 120)) return false;
  RtlEndpointBase* port = b.rtl(0);
  Host& host = *b.host[0];
  uint32_t first_state = from == "init" ? VDL_QPS_INIT : VDL_QPS_RTR;
  uint32_t last_state = after == "later" ? VDL_QPS_RTS : VDL_QPS_INIT;
  uint32_t fail_cause = fault == "key" ? VDL_ST_LOCAL_PROTECTION : VDL_ST_AXI_ERROR;
  b.drops_expected |= 1u << vdl::kDropQpState;
  b.endpoint[0]->reg_write(VDL_REG_IRQ_STATUS, 0xFFFFFFFFu);

  uint64_t span = 2048ull * uint64_t((delay_to - delay_from) / delay_step + 1) + length + 4096;
  Buffer src = source_buffer(b, 0, span);
  Buffer dst = b.host[1]->create_region(span, b.qp[1].pd,
                                        VDL_RIGHT_REMOTE_WRITE | VDL_RIGHT_LOCAL_WRITE, false, 0, true);

  // CQEs of a's swept QPs: none once the move has returned, until the new WRITE completes OK
  std::map<uint32_t, bool> moved;
  int stray = 0;
  std::map<uint32_t, int> old_cqes;
  b.board.cqe_hook = [&](int side, int, const Cqe& e) {
    auto it = moved.find(e.qpn);
    if (side != 0 || it == moved.end()) return;
    if (!it->second) {
      old_cqes[e.qpn]++;
      return;
    }
    if (last_state == VDL_QPS_RTS && e.status == VDL_ST_OK && e.opcode == VDL_COP_WRITE) return;
    if (stray++ < 5)
      VDL_ERROR("QP %u of a wrote CQE opcode %u status %u index %u after MODIFY_QP to RESET returned", e.qpn,
                e.opcode, e.status, e.wqe_index);
  };

  int points = 0, failed_first = 0, bad = 0, irq_seen = 0;
  std::vector<uint32_t> swept;
  auto irq_clear = [&](int64_t delay, const char* when) {
    uint32_t status = b.endpoint[0]->reg_read(VDL_REG_IRQ_STATUS);
    if (!(status & VDL_IRQ_QP_ERROR)) return;
    uint32_t err = b.endpoint[0]->reg_read(VDL_REG_ERR_QP);
    if (irq_seen++ < 5)
      VDL_ERROR("delay %+lld: IRQ_STATUS.QP_ERROR is set %s, ERR_QP names QP %u with cause %u", (long long)delay, when,
                err & 0x3FF, (err >> 16) & 15);
    b.endpoint[0]->reg_write(VDL_REG_IRQ_STATUS, 0xFFFFFFFFu);
  };
  auto watch_state = [&](uint32_t qpn, uint32_t state, uint64_t cycles, int64_t delay) {
    uint64_t end = b.world->cycle + cycles, start = b.world->cycle;
    while (b.world->cycle < end && !b.world->stopped) {
      uint32_t word = host.query_state(qpn);
      if ((word & 7) != state || ((word >> 4) & 15) != VDL_ST_OK) {
        if (bad++ < 5)
          VDL_ERROR("delay %+lld: QUERY_QP of QP %u returned RES0 %#x at +%llu, expected state %u with cause OK",
                    (long long)delay, qpn, word, (unsigned long long)(b.world->cycle - start), state);
        return false;
      }
      b.world->run(every);
    }
    return true;
  };

  for (int64_t delay = delay_from; delay <= delay_to && !b.world->stopped; delay += delay_step, points++) {
    uint32_t qpn = 200 + uint32_t(points), peer_qpn = 700 + uint32_t(points);
    vdl::QpConfig old_config = b.qp[0];
    old_config.qpn = qpn;
    old_config.remote_qpn = peer_qpn;
    old_config.src_port = uint16_t(0xC000 + qpn);
    old_config.sq_base = take_pages(64ull << old_config.sq_log);
    old_config.rq_base = take_pages(32ull << old_config.rq_log);
    vdl::QpConfig new_config = old_config;
    new_config.sq_base = take_pages(64ull << new_config.sq_log);
    new_config.rq_base = take_pages(32ull << new_config.rq_log);
    new_config.send_psn = (old_config.send_psn ^ kFar) & vdl::kPsnMask;
    new_config.recv_psn = (old_config.recv_psn ^ kFar) & vdl::kPsnMask;
    if (after == "later") {
      vdl::QpConfig peer = b.qp[1];
      peer.qpn = peer_qpn;
      peer.remote_qpn = qpn;
      peer.src_port = uint16_t(0xC000 + peer_qpn);
      peer.sq_base = peer.rq_base = 0;
      peer.send_psn = new_config.recv_psn;
      peer.recv_psn = new_config.send_psn;
      if (b.host[1]->setup_qp(peer) != VDL_CST_OK) return false;
    }

    // a's QP to INIT, or on to RTR
    vdl::CommandResult c = host.command(VDL_CMD_MODIFY_QP, init_words(old_config));
    if (c.status != VDL_CST_OK) {
      VDL_ERROR("delay %+lld: MODIFY_QP %u RESET to INIT returned status %u", (long long)delay, qpn, c.status);
      return false;
    }
    host.qps[qpn] = old_config;
    host.forget_rings(qpn);
    b.board.track_qp(0, qpn, peer_qpn, old_config.send_psn, old_config.mtu());
    if (first_state == VDL_QPS_RTR && host.modify_state(qpn, VDL_QPS_RTR) != VDL_CST_OK) return false;

    // The move's words ahead of the doorbell, with the new set-up's words beside them, as the move
    // reads only QPN, mask and state. INIT then needs only mask and state.
    std::map<int, uint32_t> words = init_words(new_config);
    words[VDL_MQ_ARG_MASK] = VDL_MQ_STATE;
    words[VDL_MQ_ARG_STATE] = VDL_QPS_RESET;
    host.stage(words);

    // The WRITE, whose ring read returns at the fixed host latency, with SLVERR for fault slverr
    uint64_t ring = old_config.sq_base;
    if (port && fault == "slverr") port->inject_error(ring, ring + (64ull << old_config.sq_log), true);
    SendWqe w;
    w.opcode = VDL_WOP_WRITE;
    w.length = length;
    w.laddr = fault == "key" ? 0x7F0000000000ull + uint64_t(points) * 0x10000 : src.va;
    w.lkey = fault == "key" ? ((uint32_t(0x5A5A0 + points) << 12) | 4095u) : src.key;
    w.raddr = dst.va;
    w.rkey = dst.key;
    b.board.allow_error(0, qpn);
    moved[qpn] = false;
    old_cqes[qpn] = 0;
    Lane lane;
    lane.qp[0] = old_config;
    post_one(b, lane, 0, w);
    uint64_t base = port ? port->last_write_response_at : b.world->cycle;
    uint64_t at = base + uint64_t(int64_t(latency) + delay);
    if (b.world->cycle < at) b.world->run(at - b.world->cycle);

    // The move
    b.endpoint[0]->reg_write(VDL_REG_CMD, VDL_CMD_MODIFY_QP);
    uint32_t status = 0;
    uint64_t limit = b.world->cycle + 20000;
    while (((status = b.endpoint[0]->reg_read(VDL_REG_CMD_STATUS)) & VDL_CMD_BUSY) && b.world->cycle < limit) {
    }
    if (status & VDL_CMD_BUSY) {
      VDL_ERROR("delay %+lld: MODIFY_QP %u to RESET still BUSY after 20000 cycles", (long long)delay, qpn);
      return false;
    }
    uint32_t result = b.endpoint[0]->reg_read(VDL_REG_CMD_RES(0));
    bool took = (status & 15) == VDL_CST_OK && (result & 7) == VDL_QPS_RESET;
    bool refused = (status & 15) == VDL_CST_NOT_DRAINED && (result & 7) == VDL_QPS_ERROR &&
                   ((result >> 4) & 15) == fail_cause;
    if (!took && !refused) {
      VDL_ERROR("delay %+lld: MODIFY_QP %u to RESET returned status %u and RES0 %#x, expected OK in RESET, or "
                "NOT_DRAINED in ERROR with cause %u",
                (long long)delay, qpn, status & 15, result, fail_cause);
      return false;
    }

    // A QP that failed first drains, flushes its WRITE and takes the move
    if (refused) {
      failed_first++;
      old_cqes[qpn] = 0;
      if (!wait_drained(b, 0, qpn)) return false;
      settle(b, "the flush of the old WRITE");
      host.poll();
      b.endpoint[0]->reg_write(VDL_REG_IRQ_STATUS, 0xFFFFFFFFu);
      c = host.command(VDL_CMD_MODIFY_QP, {{VDL_MQ_ARG_QPN, qpn}, {VDL_MQ_ARG_MASK, VDL_MQ_STATE},
                                           {VDL_MQ_ARG_STATE, VDL_QPS_RESET}});
      if (c.status != VDL_CST_OK || (c.results[0] & 7) != VDL_QPS_RESET) {
        VDL_ERROR("delay %+lld: MODIFY_QP %u to RESET once drained returned status %u", (long long)delay, qpn,
                  c.status);
        return false;
      }
      host.stage(init_words(new_config));
    }
    // CQEs in the CQ when BUSY is seen clear were written before the move completed, so a flushed
    // WRITE shows that the QP failed and drained first, and its report is then expected
    host.poll();
    bool drained_first = !refused && old_cqes[qpn] > 0;
    if (drained_first) {
      failed_first++;
      uint32_t irq = b.endpoint[0]->reg_read(VDL_REG_IRQ_STATUS);
      uint32_t err = b.endpoint[0]->reg_read(VDL_REG_ERR_QP);
      if (!(irq & VDL_IRQ_QP_ERROR) || (err & 0x3FF) != qpn || ((err >> 16) & 15) != fail_cause)
        VDL_ERROR("delay %+lld: QP %u flushed its WRITE before the move, but IRQ_STATUS reads %#x and ERR_QP %#x",
                  (long long)delay, qpn, irq, err);
      b.endpoint[0]->reg_write(VDL_REG_IRQ_STATUS, 0xFFFFFFFFu);
    }
    std::printf("delay %+lld: QP %u %s\n", (long long)delay, qpn,
                refused        ? "failed first, took the move once drained"
                : drained_first ? "failed and drained first, took the move"
                                : "took the move");
    moved[qpn] = true;
    host.forget_rings(qpn);
    b.board.reopen(0, qpn);
    swept.push_back(qpn);

    // After the move
    if (after == "quick") {
      host.stage({{VDL_MQ_ARG_MASK, init_words(new_config)[VDL_MQ_ARG_MASK]}, {VDL_MQ_ARG_STATE, VDL_QPS_INIT}});
      c = host.issue(VDL_CMD_MODIFY_QP);
      if (c.status != VDL_CST_OK || (c.results[0] & 7) != VDL_QPS_INIT) {
        VDL_ERROR("delay %+lld: MODIFY_QP %u RESET to INIT at once returned status %u and RES0 %#x",
                  (long long)delay, qpn, c.status, c.results[0]);
        return false;
      }
      host.qps[qpn] = new_config;
      watch_state(qpn, VDL_QPS_INIT, watch, delay);
    } else {
      watch_state(qpn, VDL_QPS_RESET, after == "none" ? watch : later, delay);
      c = host.command(VDL_CMD_MODIFY_QP, init_words(new_config));
      if (c.status != VDL_CST_OK || (c.results[0] & 7) != VDL_QPS_INIT) {
        VDL_ERROR("delay %+lld: MODIFY_QP %u RESET to INIT after the wait returned status %u and RES0 %#x",
                  (long long)delay, qpn, c.status, c.results[0]);
        return false;
      }
      host.qps[qpn] = new_config;
    }
    irq_clear(delay, "after the move to RESET");

    // CE-17: on to RTS and a good WRITE on the new ring
    if (after == "later") {
      b.board.track_qp(0, qpn, peer_qpn, new_config.send_psn, new_config.mtu());
      if (host.modify_state(qpn, VDL_QPS_RTR) != VDL_CST_OK || host.modify_state(qpn, VDL_QPS_RTS) != VDL_CST_OK)
        return false;
      host.forget_rings(qpn);
      lane.qp[0] = new_config;
      uint64_t offset = 2048ull * uint64_t(points);
      SendWqe good;
      good.opcode = VDL_WOP_WRITE;
      good.length = length;
      good.laddr = src.va + offset;
      good.lkey = src.key;
      good.raddr = dst.va + offset;
      good.rkey = dst.key;
      post_one(b, lane, 0, good);
      vdl::Bytes data = src.read(b.endpoint[0]->memory(), src.va + offset, length);
      uint64_t done = 0;
      for (const vdl::Segment& seg : dst.translate(dst.va + offset, length)) {
        b.board.expect_bytes(1, seg.phys, vdl::Bytes(data.begin() + long(done), data.begin() + long(done + seg.length)));
        done += seg.length;
      }
      settle(b, "the new WRITE");
      irq_clear(delay, "after the new WRITE");
    }
  }

  // Every swept QP keeps the state last set, long after the last command
  b.world->run(final_quiet);
  int late = 0;
  for (uint32_t qpn : swept) {
    uint32_t word = host.query_state(qpn);
    if (((word & 7) != last_state || ((word >> 4) & 15) != VDL_ST_OK) && late++ < 5)
      VDL_ERROR("QP %u returned RES0 %#x %llu cycles after the last command, expected state %u with cause OK", qpn,
                word, (unsigned long long)final_quiet, last_state);
  }
  irq_clear(delay_to, "at the end of the run");
  std::printf("%s: %s fault from %s, after %s, %d delays from %+lld to %+lld at a host read latency of %llu, %d "
              "failed before the move, %d bad QUERY_QP reads, %d QPs left their state by the end\n",
              b.name.c_str(), fault.c_str(), from.c_str(), after.c_str(), points, (long long)delay_from,
              (long long)delay_to, (unsigned long long)latency, failed_first, bad, late);
  b.board.cqe_hook = nullptr;
  return !b.world->stopped;
}

}  // namespace

bool run_ce20_test(const std::string& test, Bench& b, bool* ok) {
  if (test == "stale_line_error")
    *ok = test_stale_line_error(b);
  else if (test == "error_in_init")
    *ok = test_error_in_init(b);
  else if (test == "reset_report_sweep")
    *ok = test_reset_report_sweep(b);
  else
    return false;
  return true;
}

}  // namespace tb
