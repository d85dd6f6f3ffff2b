// vdl_mpt unit testbench: region rules checked against a C++ reference
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <algorithm>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vdut.h"
#include "verilated.h"

enum { ST_OK = 0, ST_REMOTE_ACCESS = 4, ST_LOCAL_PROTECTION = 6, ST_AXI_ERROR = 7 };
enum { CST_OK = 0, CST_BAD_ARG = 3 };
enum { LOCAL_READ = 1, LOCAL_WRITE = 2, REMOTE_READ = 4, REMOTE_WRITE = 8 };
enum { MODE_VALID = 1, MODE_2M = 2, MODE_CONTIG = 4 };
enum { ARG_INDEX, ARG_KEY, ARG_PD, ARG_RIGHTS, ARG_VA_LO, ARG_VA_HI, ARG_LEN_LO, ARG_LEN_HI,
       ARG_PHYS_LO, ARG_PHYS_HI, ARG_MODE };

static long g_errors = 0;
static std::mt19937_64 rng;

#define CHECK(cond, ...)                                          \
  do {                                                            \
    if (!(cond)) {                                                \
      if (g_errors < 20) {                                        \
        std::printf("  mismatch at line %d: ", __LINE__);         \
        std::printf(__VA_ARGS__);                                 \
        std::printf("\n");                                        \
        std::fflush(stdout);                                      \
      }                                                           \
      g_errors++;                                                 \
    }                                                             \
  } while (0)

static bool chance(double p) { return std::uniform_real_distribution<double>(0, 1)(rng) < p; }
static uint64_t pick(uint64_t lo, uint64_t hi) {
  return std::uniform_int_distribution<uint64_t>(lo, hi)(rng);
}

struct Region {
  bool valid = false;
  uint32_t key = 0;
  uint32_t pd = 0;
  uint32_t rights = 0;
  uint64_t base = 0;
  uint64_t len = 0;
  uint64_t phys = 0;
  bool page_2m = false;
  bool contig = true;
};

struct Request {
  uint32_t key, pd, access, len;
  uint64_t va;
  int tag;
  int qpn;
};

struct Expect {
  uint64_t taken;
  bool ok;
  int status;
  uint64_t pa0, pa1;
  uint32_t len0;
  int qpn = -1;
  bool dropped = false;  // of a connection its QP has left, so its requester drops the answer
};

struct Stream {
  int region;
  uint64_t va;
  int qpn;
  int port;  // -1 for either port
  uint64_t stride = 0;  // step of the address, the request length when 0
};

struct Bench {
  std::unique_ptr<Vdut> dut;
  uint64_t cycle = 0;
  std::string test;

  // Reference state
  Region regions[4096];
  std::map<uint64_t, uint64_t> page_list;  // 8-byte entries of host memory
  std::set<uint64_t> error_lines;
  std::vector<int> used;  // region indices in use

  // Request ports
  struct Port {
    bool pending = false;
    Request req{};
    std::map<int, Expect> outstanding;
    int next_tag = 0;
    size_t limit = 256;  // requests outstanding at once
    long accepted = 0;
    long answered = 0;
  } port[2];
  std::vector<Stream> streams;
  std::map<int, int> region_owner;  // region index to the one QPN that uses it
  long owner_checked = 0;
  double p_request = 0.8;
  double p_stream = 0.0;
  uint32_t stream_len = 0;
  bool zero_only = false;  // zero-length requests at and around both ends of a region

  // Page-list reads
  struct Read { uint64_t due; int tag; uint64_t addr; int qpn; uint64_t issued; bool stale; };
  std::vector<Read> reads;
  std::map<int, int> qp_reads;       // page-list reads outstanding per QPN
  std::map<int, int> qp_reads_most;  // and the most at once
  std::map<int, uint64_t> qp_slowest;  // longest answer per QPN
  int lat_lo = 10, lat_hi = 60;
  double p_dma_ready = 0.8;
  long line_reads = 0;
  // Drain query: the QPN asked about, and how often a read of it was out when asked. It draws
  // from its own generator, so the other cases see the same traffic as without it.
  std::mt19937_64 drain_rng{17};
  double p_drain_busy_qpn = 0.5;
  long drain_busy_checked = 0;
  // QP table writes on the QPNs of region_owner: chance per cycle of a move to RESET or on to
  // INIT, and of another table write. A page-list read charged to a QP that was reset after its
  // last request was taken belongs to the old connection and must be marked stale, and one of a
  // QP never reset must not be. They draw from their own generator too.
  std::mt19937_64 qp_rng{29};
  double p_qp_mark = 0.0;
  double p_qp_other = 0.0;
  int mark_qpn_max = 1023;  // only QPNs up to this one are reset
  // A reset QP sends no request for this long, as a QP in RESET and then set up again
  uint64_t quiet_after_mark = 0;
  std::map<int, uint64_t> last_mark;
  std::map<int, uint64_t> last_accept;
  // A directed table write for the next cycle: QPN and new state, or -1 for none
  int next_wr_qpn = -1;
  uint32_t next_wr_state = 0;
  std::vector<uint64_t> read_addr;  // address and stale mark of each page-list read, in order
  std::vector<bool> read_stale;
  // Chance that a read of a left connection fails, and the count of those that did
  double p_stale_error = 0.0;
  long stale_errors = 0;
  long stale_checked = 0;
  long fresh_checked = 0;
  int max_outstanding = 0;
  long fast = 0;
  std::map<int, long> by_status;  // 0 one segment, 100 two segments, else the failure status

  // vdl_rxo slots: tags below 16, held from the answer until the slot is freed after its
  // placement write was accepted
  struct Slot { bool held = false; bool old = false; uint64_t free_at = 0; };
  Slot slots[16];
  std::set<int> rxo_old_requests;  // tags accepted before the newest rewrite, not yet answered
  int hold_lo = 5, hold_hi = 200;
  double p_straggler = 0.0;
  int straggler_hold = 4000;
  double p_write_done = 0.3;
  uint32_t last_seq = 0xFFFF, done_seq = 0, old_write = 0;
  bool old_write_valid = false;
  bool requests_in_command = false;
  // vdl_sq stand-in: after each epoch flip it reports old-epoch reads for a while
  int sq_hold_max = 0;
  int sq_epoch_seen = 0;
  uint64_t sq_flip = 0;
  uint64_t sq_rise = 0;
  uint64_t sq_until = 0;
  long sq_flips = 0;
  long rewrites_checked = 0;
  uint64_t longest_rewrite = 0;

  // Commands
  bool cmd_busy = false;
  uint64_t cmd_start = 0;
  int cmd_expect = 0;
  int cmd_index = 0;
  Region cmd_region;

  explicit Bench(const std::string& name) : dut(new Vdut), test(name) {}

  void tick() {
    dut->clk = 1;
    dut->eval();
    cycle++;
    dut->clk = 0;
    dut->eval();
  }

  void idle_inputs() {
    dut->host_mpt_wr_valid = 0;
    dut->dma_mpt_pgl_ready = 0;
    dut->dma_mpt_pgl_rd_valid = 0;
    dut->sq_mpt_req_valid = 0;
    dut->rxo_mpt_req_valid = 0;
    dut->rxo_mpt_free_valid = 0;
    dut->rxo_mpt_free_tag = 0;
    dut->rxo_mpt_fence = 0xFFFF;
    dut->dma_wr_done_seq = 0;
    dut->sq_mpt_old_busy = 0;
    dut->ctx_mpt_drain_qpn = 0;
    dut->host_qp_wr_valid = 0;
    dut->host_qp_wr_qpn = 0;
    dut->host_qp_wr_mask = 0;
    for (int w = 0; w < 32; w++) dut->host_qp_wr_arg[w] = 0;
  }

  // Reset, with a request offered from the first cycle after it to check the sweep holds it
  void reset(bool command_first = false) {
    idle_inputs();
    dut->clk = 0;
    dut->rst_n = 1;
    dut->eval();
    dut->rst_n = 0;
    dut->eval();
    for (int i = 0; i < 4; i++) {
      tick();
      CHECK(!dut->mpt_sq_req_ready && !dut->mpt_rxo_req_ready && !dut->mpt_dma_pgl_valid &&
                !dut->mpt_sq_rsp_valid && !dut->mpt_rxo_rsp_valid && !dut->mpt_host_wr_done,
            "port active in reset");
    }
    dut->rst_n = 1;
    dut->eval();
    reads.clear();
    for (auto& p : port) p = Port();
    for (auto& sl : slots) sl = Slot();
    rxo_old_requests.clear();
    last_seq = 0xFFFF;
    done_seq = 0;
    old_write_valid = false;
    cmd_busy = false;
    for (int i = 0; i < 4096; i++) regions[i] = Region();
    // A region command in the first cycle after reset waits for the sweep and then completes
    int command_index = (int)pick(0, 4095);
    Region first = make_region(command_index, true, false, 1 << 20);
    if (command_first) command(command_index, first, (uint32_t)command_index, CST_OK);
    bool done_seen = false;
    for (int i = 0; i < 4100; i++) {
      dut->sq_mpt_req_valid = 1;
      dut->sq_mpt_req_len = 0;
      dut->eval();
      if (i < 4090) CHECK(!dut->mpt_sq_req_ready, "request taken during the init sweep");
      if (dut->mpt_host_wr_done) {
        CHECK(command_first && dut->mpt_host_wr_status == CST_OK, "unexpected command done");
        done_seen = true;
      }
      if (dut->mpt_sq_req_ready) break;
      tick();
      dut->host_mpt_wr_valid = 0;
    }
    dut->sq_mpt_req_valid = 0;
    dut->eval();
    // The probe may have been taken at the very end, so let its answer drain
    for (int i = 0; i < 20; i++) {
      done_seen |= dut->mpt_host_wr_done;
      tick();
    }
    cmd_busy = false;
    if (command_first) {
      CHECK(done_seen, "command from the first cycle after reset never finished");
      regions[command_index] = first;
      used.push_back(command_index);
    }
  }

  // Reference check and translation
  Expect reference(const Request& q) {
    Expect e{cycle, false, 0, 0, 0, 0};
    bool remote = q.access & (REMOTE_READ | REMOTE_WRITE);
    e.status = remote ? ST_REMOTE_ACCESS : ST_LOCAL_PROTECTION;
    const Region& r = regions[q.key & 0xFFF];
    if (!r.valid || r.key != q.key || r.pd != q.pd || (q.access & ~r.rights) || q.len > 4096)
      return e;
    if (q.va < r.base) return e;
    unsigned __int128 end = (unsigned __int128)(q.va - r.base) + q.len;
    if (end > r.len) return e;
    e.ok = true;
    e.status = ST_OK;
    if (q.len == 0) return e;
    if (r.contig) {
      e.pa0 = r.phys + (q.va - r.base);
      e.len0 = q.len;
      return e;
    }
    uint64_t size = r.page_2m ? 1ull << 21 : 1ull << 12;
    uint64_t index = q.va / size - r.base / size;
    uint64_t in = q.va % size;
    bool cross = in + q.len > size;
    uint64_t entry0 = r.phys + 8 * index;
    uint64_t entry1 = entry0 + 8;
    if (error_lines.count(entry0 & ~63ull) || (cross && error_lines.count(entry1 & ~63ull))) {
      e.ok = false;
      e.status = ST_AXI_ERROR;
      return e;
    }
    e.pa0 = (page_list[entry0] & ~(size - 1)) | in;
    e.len0 = cross ? (uint32_t)(size - in) : q.len;
    if (cross) e.pa1 = page_list[entry1] & ~(size - 1);
    return e;
  }

  // Region setup through the command port
  void command(int index, const Region& r, uint32_t index_word, int expect) {
    uint32_t mode = (r.valid ? MODE_VALID : 0) | (r.page_2m ? MODE_2M : 0) |
                    (r.contig ? MODE_CONTIG : 0);
    uint32_t words[11] = {index_word,
                          r.key,
                          r.pd,
                          r.rights,
                          (uint32_t)r.base,
                          (uint32_t)(r.base >> 32),
                          (uint32_t)r.len,
                          (uint32_t)(r.len >> 32),
                          (uint32_t)r.phys,
                          (uint32_t)(r.phys >> 32),
                          mode};
    for (int w = 0; w < 11; w++) dut->host_mpt_wr_arg[w] = words[w];
    dut->host_mpt_wr_valid = 1;
    cmd_busy = true;
    cmd_start = cycle;
    cmd_expect = expect;
    cmd_index = index;
    cmd_region = r;
  }

  // A page-list region with its own page list in host memory
  Region make_region(int index, bool contig, bool page_2m, uint64_t len) {
    Region r;
    r.valid = true;
    r.key = ((uint32_t)pick(1, 0xFFFFF) << 12) | (uint32_t)index;
    r.pd = (uint32_t)pick(1, 8);
    r.rights = (uint32_t)pick(1, 15);
    r.base = (pick(1, 1ull << 40) << 3) + pick(0, 7);
    r.len = len;
    r.contig = contig;
    r.page_2m = page_2m;
    if (contig) {
      r.phys = pick(0, 1ull << 48);
    } else {
      uint64_t size = page_2m ? 1ull << 21 : 1ull << 12;
      uint64_t pages = (r.base % size + len + size - 1) / size + 1;
      r.phys = (pick(1, 1ull << 30) << 12) + 64 * pick(0, 63);
      for (uint64_t i = 0; i < pages + 16; i++)
        page_list[r.phys + 8 * i] = pick(0, 1ull << 50) * size + pick(0, size - 1);
    }
    return r;
  }

  void install(int index, const Region& r) {
    command(index, r, (uint32_t)index, CST_OK);
    wait_command();
    if (std::find(used.begin(), used.end(), index) == used.end()) used.push_back(index);
  }

  void wait_command() {
    for (int i = 0; i < 6000 + straggler_hold && cmd_busy; i++) step();
    cmd_busy = false;
  }

  // A request of the configured mix
  Request make_request(int p) {
    Request q{};
    q.qpn = (int)pick(0, 7);
    std::vector<size_t> mine;
    if (!streams.empty() && chance(p_stream))
      for (size_t i = 0; i < streams.size(); i++)
        if (streams[i].port < 0 || streams[i].port == p) mine.push_back(i);
    if (!mine.empty()) {
      Stream& s = streams[mine[(size_t)pick(0, mine.size() - 1)]];
      const Region& r = regions[s.region];
      q.qpn = s.qpn;
      q.key = r.key;
      q.pd = r.pd;
      q.access = r.rights & (uint32_t)pick(1, 15);
      q.len = stream_len ? stream_len : (uint32_t)pick(1, 4096);
      if (s.va + q.len > r.base + r.len) s.va = r.base;
      q.va = s.va;
      s.va += s.stride ? s.stride : q.len;
      return q;
    }
    int index = used.empty() ? 1 : used[(size_t)pick(0, used.size() - 1)];
    const Region& r = regions[index];
    if (region_owner.count(index)) q.qpn = region_owner[index];
    q.key = r.key;
    q.pd = r.pd;
    q.access = r.rights & (uint32_t)pick(0, 15);
    q.len = (uint32_t)pick(0, 4096);
    if (chance(0.05)) q.len = (uint32_t)pick(4097, 8191);
    uint64_t span = r.len > q.len ? r.len - q.len : 0;
    q.va = r.base + pick(0, span);
    if (zero_only) {
      q.len = 0;
      switch (pick(0, 4)) {
        case 0: q.va = r.base; break;
        case 1: q.va = r.base + r.len; break;
        case 2: q.va = r.base + r.len + pick(1, 64); break;
        case 3: q.va = r.base - pick(1, 64); break;
        default: q.va = r.base + pick(0, r.len); break;
      }
      if (chance(0.1)) q.key ^= 1u << pick(12, 31);
      return q;
    }
    switch (pick(0, 19)) {
      case 0: q.key ^= 1u << pick(12, 31); break;
      case 1: q.key = (uint32_t)pick(0, 0xFFFFFFFF); break;
      case 2: q.pd ^= 1; break;
      case 3: q.access = (uint32_t)pick(1, 15); break;
      case 4: q.va = r.base - pick(1, 64); break;
      case 5: q.va = r.base + r.len - q.len + pick(1, 64); break;
      case 6: q.va = r.base + r.len - q.len; break;
      case 7: q.va = r.base; break;
      default: break;
    }
    return q;
  }

  void step() {
    // The level may rise a few cycles after the flip, as vdl_sq sees the flip through registers
    if ((int)dut->mpt_sq_epoch != sq_epoch_seen) {
      sq_epoch_seen = dut->mpt_sq_epoch;
      sq_flip = cycle;
      sq_flips++;
      sq_rise = cycle + pick(0, 4);
      sq_until = sq_hold_max > 0 ? cycle + pick(0, sq_hold_max) : 0;
    }
    dut->sq_mpt_old_busy = cycle >= sq_rise && cycle < sq_until;
    // Request ports
    for (int p = 0; p < 2; p++) {
      Port& pt = port[p];
      if (!pt.pending && pt.outstanding.size() < pt.limit && chance(p_request) &&
          (!cmd_busy || requests_in_command)) {
        pt.req = make_request(p);
        auto mark = last_mark.find(pt.req.qpn);
        if (mark != last_mark.end() && cycle <= mark->second + quiet_after_mark) continue;
        int mask = p == 1 ? 15 : 0xFF;
        auto busy = [&](int t) { return pt.outstanding.count(t) || (p == 1 && slots[t].held); };
        for (int n = 0; n < 256 && busy(pt.next_tag); n++) pt.next_tag = (pt.next_tag + 1) & mask;
        if (!busy(pt.next_tag)) {
          pt.req.tag = pt.next_tag;
          pt.next_tag = (pt.next_tag + 1) & mask;
          pt.pending = true;
        }
      }
    }
    dut->sq_mpt_req_valid = port[0].pending;
    dut->sq_mpt_req_key = port[0].req.key;
    dut->sq_mpt_req_pd = port[0].req.pd;
    dut->sq_mpt_req_va = port[0].req.va;
    dut->sq_mpt_req_len = port[0].req.len;
    dut->sq_mpt_req_access = port[0].req.access;
    dut->sq_mpt_req_tag = port[0].req.tag;
    dut->sq_mpt_req_qpn = port[0].req.qpn;
    dut->rxo_mpt_req_valid = port[1].pending;
    dut->rxo_mpt_req_key = port[1].req.key;
    dut->rxo_mpt_req_pd = port[1].req.pd;
    dut->rxo_mpt_req_va = port[1].req.va;
    dut->rxo_mpt_req_len = port[1].req.len;
    dut->rxo_mpt_req_access = port[1].req.access;
    dut->rxo_mpt_req_tag = port[1].req.tag;
    dut->rxo_mpt_req_qpn = port[1].req.qpn;

    // Slot frees, each after its placement write, and write completions
    dut->rxo_mpt_free_valid = 0;
    for (int t = 0; t < 16; t++) {
      Slot& sl = slots[t];
      if (!sl.held || sl.free_at > cycle) continue;
      last_seq = (last_seq + 1) & 0xFFFF;
      if (sl.old) {
        old_write = last_seq;
        old_write_valid = true;
      }
      sl = Slot();
      dut->rxo_mpt_free_valid = 1;
      dut->rxo_mpt_free_tag = t;
      break;
    }
    if (done_seq != ((last_seq + 1) & 0xFFFF) && chance(p_write_done))
      done_seq = (done_seq + 1) & 0xFFFF;
    dut->rxo_mpt_fence = last_seq;
    dut->dma_wr_done_seq = done_seq;

    // Page-list data, any due read in any order
    dut->dma_mpt_pgl_ready = chance(p_dma_ready);
    dut->dma_mpt_pgl_rd_valid = 0;
    std::vector<size_t> due;
    for (size_t i = 0; i < reads.size(); i++)
      if (reads[i].due <= cycle) due.push_back(i);
    if (!due.empty()) {
      size_t at = due[(size_t)pick(0, due.size() - 1)];
      Read rd = reads[at];
      reads.erase(reads.begin() + at);
      qp_reads[rd.qpn]--;
      dut->dma_mpt_pgl_rd_valid = 1;
      dut->dma_mpt_pgl_rd_first = 1;
      dut->dma_mpt_pgl_rd_last = 1;
      dut->dma_mpt_pgl_rd_tag = rd.tag;
      bool left = rd.stale || (last_mark.count(rd.qpn) && last_mark[rd.qpn] >= rd.issued);
      bool stale_error = left && p_stale_error > 0 && chance(p_stale_error);
      stale_errors += stale_error;
      dut->dma_mpt_pgl_rd_err = error_lines.count(rd.addr) || stale_error ? 1 : 0;
      for (int e = 0; e < 8; e++) {
        auto it = page_list.find(rd.addr + 8 * e);
        uint64_t v = it == page_list.end() ? 0xDEAD0000DEAD0000ull : it->second;
        dut->dma_mpt_pgl_rd_data[2 * e] = (uint32_t)v;
        dut->dma_mpt_pgl_rd_data[2 * e + 1] = (uint32_t)(v >> 32);
      }
    }

    // Drain query, mostly about a QP with a read out
    uint64_t draw = drain_rng();
    if (!reads.empty() && (draw % 1000) < p_drain_busy_qpn * 1000)
      dut->ctx_mpt_drain_qpn = reads[(draw >> 10) % reads.size()].qpn;
    else
      dut->ctx_mpt_drain_qpn = (uint32_t)((draw >> 10) % 1024);

    // QP table writes, on the QPNs that own page-list regions
    bool qp_mark_now = false;
    int qp_wr_qpn = 0;
    dut->host_qp_wr_valid = 0;
    if ((p_qp_mark > 0 || p_qp_other > 0) && !region_owner.empty()) {
      std::uniform_real_distribution<double> unit(0.0, 1.0);
      double draw_kind = unit(qp_rng);
      auto owner = region_owner.begin();
      std::advance(owner, (long)(qp_rng() % region_owner.size()));
      qp_wr_qpn = owner->second;
      // Mask bit 0 is the STATE group, ARG2 bits 2:0 the new state (0 RESET, 1 INIT, 2 RTR)
      uint32_t state = (uint32_t)(qp_rng() % 2);
      uint32_t mask = (uint32_t)(qp_rng() & 0xFE);
      if (draw_kind < p_qp_mark && qp_wr_qpn <= mark_qpn_max) {
        qp_mark_now = true;
        mask |= 1;
      } else if (draw_kind < p_qp_mark + p_qp_other) {
        if (qp_rng() & 1) mask |= 1;
        state = mask & 1 ? 2 + (uint32_t)(qp_rng() % 3) : state;
      } else {
        mask = 0;
      }
      if (mask) {
        dut->host_qp_wr_valid = 1;
        dut->host_qp_wr_qpn = qp_wr_qpn;
        dut->host_qp_wr_mask = mask;
        for (int w = 0; w < 32; w++) dut->host_qp_wr_arg[w] = (uint32_t)qp_rng();
        dut->host_qp_wr_arg[2] = (dut->host_qp_wr_arg[2] & ~7u) | state;
      }
    }

    if (next_wr_qpn >= 0) {
      dut->host_qp_wr_valid = 1;
      dut->host_qp_wr_qpn = next_wr_qpn;
      dut->host_qp_wr_mask = 1;
      for (int w = 0; w < 32; w++) dut->host_qp_wr_arg[w] = 0;
      dut->host_qp_wr_arg[2] = next_wr_state;
      qp_mark_now = next_wr_state < 2;
      qp_wr_qpn = next_wr_qpn;
      next_wr_qpn = -1;
    }

    dut->eval();

    // A QP with a page-list read out, of either side, shows busy
    bool drain_out = false;
    for (auto& r : reads) drain_out = drain_out || r.qpn == (int)dut->ctx_mpt_drain_qpn;
    CHECK(!drain_out || dut->mpt_ctx_drain_busy, "QPN %d has a page-list read out but is not busy",
          (int)dut->ctx_mpt_drain_qpn);
    drain_busy_checked += drain_out;

    // Handshakes
    bool sq_fire = dut->sq_mpt_req_valid && dut->mpt_sq_req_ready;
    bool rxo_fire = dut->rxo_mpt_req_valid && dut->mpt_rxo_req_ready;
    CHECK(!(sq_fire && rxo_fire), "two requests taken in one cycle");
    for (int p = 0; p < 2; p++) {
      bool fire = p == 0 ? sq_fire : rxo_fire;
      if (!fire) continue;
      Port& pt = port[p];
      last_accept[pt.req.qpn] = cycle;
      pt.outstanding[pt.req.tag] = reference(pt.req);
      pt.outstanding[pt.req.tag].qpn = pt.req.qpn;
      pt.pending = false;
      pt.accepted++;
    }
    if (dut->mpt_dma_pgl_valid && dut->dma_mpt_pgl_ready) {
      uint64_t addr = dut->mpt_dma_pgl_addr;
      CHECK(dut->mpt_dma_pgl_len == 64 && (addr & 63) == 0, "page-list read %llx len %u",
            (unsigned long long)addr, dut->mpt_dma_pgl_len);
      for (auto& r : reads) CHECK(r.tag != dut->mpt_dma_pgl_tag, "page-list tag reused");
      // With one QPN per region, a line read is charged to the QPN that owns its page list
      for (auto& own : region_owner) {
        const Region& r = regions[own.first];
        uint64_t size = r.page_2m ? 1ull << 21 : 1ull << 12;
        uint64_t entries = (r.base % size + r.len + size - 1) / size + 16;
        if (!r.contig && addr >= r.phys && addr < r.phys + 8 * entries) {
          CHECK((int)dut->mpt_dma_pgl_qpn == own.second,
                "page-list read %llx charged to QPN %d, expected %d", (unsigned long long)addr,
                (int)dut->mpt_dma_pgl_qpn, own.second);
          owner_checked++;
        }
      }
      int owner = (int)dut->mpt_dma_pgl_qpn;
      bool stale = dut->mpt_dma_pgl_stale;
      if (!last_mark.count(owner)) {
        CHECK(!stale, "page-list read of QPN %d marked stale, but the QP was never reset", owner);
        fresh_checked++;
      } else if (cycle > last_mark[owner] &&
                 (!last_accept.count(owner) || last_accept[owner] <= last_mark[owner])) {
        CHECK(stale, "page-list read of QPN %d after its reset, of an older request, not marked",
              owner);
        stale_checked++;
      }
      reads.push_back({cycle + pick(lat_lo, lat_hi), dut->mpt_dma_pgl_tag, addr, owner, cycle,
                       stale});
      read_addr.push_back(addr);
      read_stale.push_back(stale);
      qp_reads_most[owner] = std::max(qp_reads_most[owner], ++qp_reads[owner]);
      line_reads++;
      if ((int)reads.size() > max_outstanding) max_outstanding = (int)reads.size();
    }
    CHECK(dut->mpt_dma_pgl_rd_ready, "page-list data not taken");
    response(0, dut->mpt_sq_rsp_valid, dut->mpt_sq_rsp_tag, dut->mpt_sq_rsp_ok,
             dut->mpt_sq_rsp_status, dut->mpt_sq_rsp_pa0, dut->mpt_sq_rsp_len0,
             dut->mpt_sq_rsp_pa1);
    response(1, dut->mpt_rxo_rsp_valid, dut->mpt_rxo_rsp_tag, dut->mpt_rxo_rsp_ok,
             dut->mpt_rxo_rsp_status, dut->mpt_rxo_rsp_pa0, dut->mpt_rxo_rsp_len0,
             dut->mpt_rxo_rsp_pa1);

    // Where left connections' reads fail, their requests' answers are not checked, because
    // vdl_rxo and vdl_sq drop them
    if (qp_mark_now) {
      last_mark[qp_wr_qpn] = cycle;
      for (auto& pt : port)
        if (p_stale_error > 0)
          for (auto& o : pt.outstanding)
            if (o.second.qpn == qp_wr_qpn) o.second.dropped = true;
    }

    // Commands: requests taken up to and in the command cycle use the old region
    bool command_now = dut->host_mpt_wr_valid;
    if (command_now && cmd_expect == CST_OK) {
      regions[cmd_index] = cmd_region;
      for (auto& sl : slots) sl.old = sl.held;
      rxo_old_requests.clear();
      for (auto& o : port[1].outstanding) rxo_old_requests.insert(o.first);
      old_write_valid = false;
    }
    if (dut->mpt_host_wr_done && cmd_expect == CST_OK) {
      // Every slot answered from the old entry is free and its write is complete
      for (int t = 0; t < 16; t++)
        CHECK(!slots[t].old && !rxo_old_requests.count(t),
              "rewrite done while slot %d holds an old translation", t);
      CHECK(!old_write_valid || ((done_seq - old_write - 1) & 0xFFFF) < 0x8000,
            "rewrite done before write %u completed (done %u)", old_write, done_seq);
      CHECK(cycle > sq_flip + 5 && cycle >= sq_until, "rewrite done at cycle %llu while sq reads "
            "through the old entry (flip %llu, level low from %llu)", (unsigned long long)cycle,
            (unsigned long long)sq_flip, (unsigned long long)sq_until);
      rewrites_checked++;
      longest_rewrite = std::max(longest_rewrite, cycle - cmd_start);
    }
    if (dut->mpt_host_wr_done) {
      CHECK(cmd_busy, "region command done without a command");
      CHECK(dut->mpt_host_wr_status == (uint32_t)cmd_expect, "command status %d, expected %d",
            dut->mpt_host_wr_status, cmd_expect);
      cmd_busy = false;
    }
    CHECK(!cmd_busy || cycle - cmd_start < 5000 + (uint64_t)straggler_hold,
          "region command never finished");
    tick();
    if (command_now) dut->host_mpt_wr_valid = 0;
  }

  void response(int p, bool valid, int tag, bool ok, int status, uint64_t pa0, uint32_t len0,
                uint64_t pa1) {
    if (!valid) return;
    Port& pt = port[p];
    auto it = pt.outstanding.find(tag);
    CHECK(it != pt.outstanding.end(), "port %d answer for tag %d not outstanding", p, tag);
    if (it == pt.outstanding.end()) return;
    const Expect& e = it->second;
    if (!e.dropped)
      CHECK(ok == e.ok && status == e.status, "port %d tag %d: ok %d status %d, expected %d %d",
            p, tag, ok, status, e.ok, e.status);
    if (e.ok && ok)
      CHECK(pa0 == e.pa0 && len0 == e.len0 && pa1 == e.pa1,
            "port %d tag %d: %llx/%u/%llx, expected %llx/%u/%llx", p, tag,
            (unsigned long long)pa0, len0, (unsigned long long)pa1, (unsigned long long)e.pa0,
            e.len0, (unsigned long long)e.pa1);
    if (cycle - e.taken <= 8) fast++;
    qp_slowest[e.qpn] = std::max(qp_slowest[e.qpn], cycle - e.taken);
    if (p == 1) {
      Slot& sl = slots[tag & 15];
      sl.held = true;
      sl.old = rxo_old_requests.count(tag) > 0;
      rxo_old_requests.erase(tag);
      sl.free_at = cycle + (chance(p_straggler) ? straggler_hold : pick(hold_lo, hold_hi));
    }
    pt.outstanding.erase(it);
    pt.answered++;
    by_status[e.ok ? ((e.pa1 ? 100 : 0)) : e.status]++;
  }

  void drain() {
    double keep = p_request;
    p_request = 0;
    for (int i = 0; i < 20000 + straggler_hold; i++) {
      bool held = false;
      for (auto& sl : slots) held |= sl.held;
      bool idle = !port[0].pending && !port[1].pending && port[0].outstanding.empty() &&
                  port[1].outstanding.empty() && reads.empty() && !cmd_busy && !held;
      if (idle) break;
      step();
    }
    p_request = keep;
    for (int p = 0; p < 2; p++)
      CHECK(port[p].outstanding.empty() && !port[p].pending, "port %d: %zu requests unanswered",
            p, port[p].outstanding.size());
  }

  // Page-list requests counted by the block: hits in the cache or a QP's lines, and misses
  long hits() const { return (long)dut->mpt_host_hit_count; }
  long misses() const { return (long)dut->mpt_host_miss_count; }

  void report() {
    std::printf("  %s: %ld requests, %ld line reads, %d reads outstanding at most, %llu cycles\n",
                test.c_str(), port[0].accepted + port[1].accepted, line_reads, max_outstanding,
                (unsigned long long)cycle);
    std::printf("    page-list translations: %ld hits, %ld misses\n", hits(), misses());
    std::printf("   ");
    for (auto& st : by_status) std::printf(" %s %ld", st.first == 0 ? "one-segment" :
        st.first == 100 ? "two-segment" : st.first == ST_AXI_ERROR ? "axi-error" :
        st.first == ST_REMOTE_ACCESS ? "remote-fail" : "local-fail", st.second);
    std::printf("\n");
  }
};

// Scenarios
static void install_mix(Bench& b, int count, bool contig, bool page_2m, double mixed) {
  for (int i = 0; i < count; i++) {
    int index = (int)pick(0, 4095);
    bool c = chance(mixed) ? !contig : contig;
    uint64_t size = page_2m ? 1ull << 21 : 1ull << 12;
    uint64_t len = chance(0.3) ? pick(1, 3 * size) : pick(size, 40 * size);
    b.install(index, b.make_region(index, c, page_2m, len));
  }
}

static int run(const std::string& name) {
  Bench b(name);
  b.reset();
  if (name == "contig") {
    install_mix(b, 20, true, false, 0.0);
    for (int i = 0; i < 20000; i++) b.step();
  } else if (name == "pagelist_4k") {
    install_mix(b, 20, false, false, 0.2);
    for (int i = 0; i < 20000; i++) b.step();
  } else if (name == "pagelist_2m") {
    install_mix(b, 12, false, true, 0.2);
    for (int i = 0; i < 20000; i++) b.step();
  } else if (name == "thrash") {
    // 130 sequential streams over their own page lists
    for (int i = 0; i < 130; i++) {
      int index = 100 + i;
      Region r = b.make_region(index, false, i % 4 == 0, pick(1ull << 16, 1ull << 20));
      r.rights = 15;
      b.install(index, r);
      b.streams.push_back({index, r.base + pick(0, 4095), i, -1});
    }
    b.p_stream = 0.95;
    b.lat_lo = 50;
    b.lat_hi = 400;
    for (int i = 0; i < 40000; i++) b.step();
  } else if (name == "stream") {
    // One sequential 4 KB stream at line rate (one packet per 130 cycles, split over both
    // ports) over 4 KB pages: next-line prefetch must hide a 300 to 600 cycle page-list read,
    // so nearly every request is a hit
    Region r = b.make_region(7, false, false, 1ull << 24);
    r.rights = 15;
    b.install(7, r);
    b.streams.push_back({7, r.base + 1000, 3, -1});
    b.p_stream = 1.0;
    b.stream_len = 4096;
    b.p_request = 1.0 / 260;
    b.lat_lo = 300;
    b.lat_hi = 600;
    for (int i = 0; i < 260000; i++) b.step();
    long answered = b.port[0].answered + b.port[1].answered;
    std::printf("  %ld of %ld answered within 8 cycles\n", b.fast, answered);
    CHECK(b.fast * 100 >= answered * 95, "prefetch hides too few page-list reads");
  } else if (name == "lines_256" || name == "lines_shared") {
    // 256 streams on each port, each over its own 4 KB page list and interleaved at random.
    // In lines_shared every stream carries QPN 0, so only the cache can hold their lines.
    bool shared = name == "lines_shared";
    for (int p = 0; p < 2; p++) {
      for (int i = 0; i < 256; i++) {
        int index = 1 + p * 256 + i;
        Region r = b.make_region(index, false, false, 1ull << 20);
        r.rights = 15;
        b.install(index, r);
        b.streams.push_back({index, r.base + pick(0, 4095), shared ? 0 : i, p});
      }
    }
    b.p_stream = 1.0;
    b.stream_len = 2048;
    b.p_request = 1.0 / 16;
    b.lat_lo = 300;
    b.lat_hi = 600;
    for (int i = 0; i < 100000; i++) b.step();
    long hits0 = b.hits(), misses0 = b.misses();
    for (int i = 0; i < 200000; i++) b.step();
    long hits = b.hits() - hits0, misses = b.misses() - misses0;
    double rate = 100.0 * (double)misses / (double)std::max(1L, hits + misses);
    std::printf("  %s: warm miss rate %.2f%% (%ld misses, %ld hits)\n", name.c_str(), rate,
                misses, hits);
    if (!shared) CHECK(misses * 100 <= (hits + misses), "warm miss rate above 1 percent");
  } else if (name == "prefetch_lines") {
    // Streams that cross page-list lines, four on 4 KB pages from the region base and four
    // on 2 MB pages from 256 KB before their first line boundary, each on its own QPN. After
    // the first miss of a stream, prefetch must keep every later request a hit.
    for (int i = 0; i < 8; i++) {
      int index = 40 + i;
      bool big = i >= 4;
      uint64_t size = big ? 1ull << 21 : 1ull << 12;
      Region r = b.make_region(index, false, big, big ? 40ull << 20 : 8ull << 20);
      r.rights = 15;
      b.install(index, r);
      uint64_t start = big ? (r.base / size + 8) * size - (256ull << 10) : r.base;
      b.streams.push_back({index, start, 100 + i, i & 1});
      b.region_owner[index] = 100 + i;
    }
    // Each port carries 4 KB packets at line rate, about one per 130 cycles
    b.p_stream = 1.0;
    b.stream_len = 4096;
    b.p_request = 1.0 / 130;
    b.lat_lo = 300;
    b.lat_hi = 600;
    for (int i = 0; i < 400000; i++) b.step();
    long answered = b.port[0].answered + b.port[1].answered;
    std::printf("  %ld of %ld answered within 8 cycles, %ld misses for %zu streams\n", b.fast,
                answered, b.misses(), b.streams.size());
    CHECK(b.misses() <= 2 * (long)b.streams.size(), "misses after the first line of a stream");
    CHECK(b.fast * 100 >= answered * 95, "prefetch hides too few page-list reads");
  } else if (name == "fetch_share") {
    // QP 5 misses on a new page-list line with every request, with 8 requests outstanding, and
    // QP 9 streams through its own page list on the other port. Line reads take 2,000 cycles.
    // QP 5 may hold at most 6 line reads, so QP 9's misses never wait for one of QP 5's reads.
    Region busy = b.make_region(20, false, false, 64ull << 20);
    busy.rights = 15;
    b.install(20, busy);
    b.region_owner[20] = 5;
    Region calm = b.make_region(21, false, false, 16ull << 20);
    calm.rights = 15;
    b.install(21, calm);
    b.region_owner[21] = 9;
    b.streams.push_back({20, busy.base, 5, 1, 65536});
    b.streams.push_back({21, calm.base + 512, 9, 0, 0});
    b.port[1].limit = 8;
    b.p_stream = 1.0;
    b.stream_len = 1024;
    b.p_request = 1.0 / 16;
    b.lat_lo = 2000;
    b.lat_hi = 2000;
    for (int i = 0; i < 60000; i++) b.step();
    std::printf("  QP 5 held up to %d line reads, QP 9 up to %d, QP 9's slowest answer %llu "
                "cycles\n",
                b.qp_reads_most[5], b.qp_reads_most[9], (unsigned long long)b.qp_slowest[9]);
    CHECK(b.qp_reads_most[5] == 6, "QP 5 held %d line reads at most, expected 6",
          b.qp_reads_most[5]);
    CHECK(b.qp_reads_most[9] >= 1, "QP 9 needed no line read");
    CHECK(b.qp_slowest[9] <= 2300, "a request of QP 9 waited %llu cycles",
          (unsigned long long)b.qp_slowest[9]);
  } else if (name == "zero_length") {
    // vdl_rxo checks a READ source with a zero-length request at each end of it. Such requests
    // must be checked against both bounds, read no page list, be answered from the pipeline
    // and not be counted as hits or misses.
    install_mix(b, 16, false, false, 0.2);
    b.zero_only = true;
    b.lat_lo = 300;
    b.lat_hi = 600;
    for (int i = 0; i < 20000; i++) b.step();
    b.drain();
    long answered = b.port[0].answered + b.port[1].answered;
    long passed = b.by_status[0], failed = answered - passed;
    std::printf("  %ld zero-length checks, %ld passed, %ld failed, %ld answered within 8 cycles\n",
                answered, passed, failed, b.fast);
    CHECK(b.line_reads == 0, "%ld page-list reads for zero-length requests", b.line_reads);
    CHECK(b.hits() == 0 && b.misses() == 0, "zero-length requests counted (%ld hits, %ld misses)",
          b.hits(), b.misses());
    CHECK(b.fast == answered, "%ld of %ld zero-length requests answered late", answered - b.fast,
          answered);
    CHECK(passed > 100 && failed > 100, "too few passing or failing checks");
  } else if (name == "drain_query") {
    // Page-list reads held up to 2,000 cycles while the drain query asks about their QPs. A QP
    // with a read out must show busy for as long as the read is out.
    install_mix(b, 24, false, false, 0.1);
    b.lat_lo = 200;
    b.lat_hi = 2000;
    b.p_dma_ready = 0.6;
    b.p_drain_busy_qpn = 0.8;
    for (int i = 0; i < 20000; i++) b.step();
    std::printf("  %ld drain queries about a QP with a page-list read out\n",
                b.drain_busy_checked);
    CHECK(b.drain_busy_checked > 1000, "too few drain queries with a read out");
  } else if (name == "errors_qpn") {
    // Each page-list region is used by one QPN, and its page list has read errors. Every line
    // read must be charged to that QPN and every failing request answered with AXI_ERROR.
    install_mix(b, 24, false, false, 0.0);
    for (int i : b.used) {
      b.region_owner[i] = (int)pick(0, 1023);
      const Region& r = b.regions[i];
      if (chance(0.6)) b.error_lines.insert((r.phys + 64 * pick(0, 4)) & ~63ull);
    }
    b.lat_lo = 5;
    b.lat_hi = 400;
    b.p_dma_ready = 0.5;
    b.p_stream = 0.0;
    for (int i = 0; i < 30000; i++) b.step();
    std::printf("  %ld line reads checked for their QPN\n", b.owner_checked);
    CHECK(b.owner_checked > 50, "too few page-list reads to check");
  } else if (name == "ooo_errors") {
    install_mix(b, 16, false, false, 0.1);
    // Some page-list lines answer with a read error
    for (int i : b.used) {
      const Region& r = b.regions[i];
      if (!r.contig && chance(0.5)) b.error_lines.insert((r.phys + 64 * pick(0, 4)) & ~63ull);
    }
    b.lat_lo = 5;
    b.lat_hi = 600;
    b.p_dma_ready = 0.4;
    for (int i = 0; i < 30000; i++) b.step();
  } else if (name == "rewrite") {
    install_mix(b, 10, false, false, 0.3);
    b.lat_lo = 100;
    b.lat_hi = 500;
    for (int round = 0; round < 40; round++) {
      for (int i = 0; i < 300; i++) b.step();
      // Rewrite a region in use while its misses are still out, with a new page list
      int index = b.used[(size_t)pick(0, b.used.size() - 1)];
      Region r = b.make_region(index, chance(0.3), chance(0.3), pick(4096, 1ull << 18));
      if (chance(0.2)) r.valid = false;
      b.command(index, r, (uint32_t)index, CST_OK);
      b.wait_command();
      // Commands that must be refused
      Region bad = b.make_region(index, false, false, 65536);
      int kind = (int)pick(0, 3);
      uint32_t word = (uint32_t)index;
      if (kind == 0) word = (uint32_t)index | 0x10000;
      if (kind == 1) bad.key ^= 1;
      if (kind == 2) bad.phys |= 8;
      if (kind == 3) {
        bad.base = ~0ull - 100;
        bad.len = 200;
      }
      b.command(index, bad, word, CST_BAD_ARG);
      b.wait_command();
    }
  } else if (name == "rewrite_in_use") {
    // Region rewrites while translations are in use: the rxo port keeps its slots for a while
    // after each answer, one in 50 for 4,000 cycles as a QP in error whose packets are flushed
    // late, and requests keep coming while the command waits.
    install_mix(b, 10, false, false, 0.3);
    b.rewrites_checked = 0;
    b.lat_lo = 20;
    b.lat_hi = 300;
    b.p_straggler = 0.02;
    b.p_write_done = 0.2;
    b.requests_in_command = true;
    for (int round = 0; round < 30; round++) {
      for (int i = 0; i < (int)pick(50, 800); i++) b.step();
      int index = b.used[(size_t)pick(0, b.used.size() - 1)];
      Region r = b.make_region(index, chance(0.3), chance(0.3), pick(4096, 1ull << 18));
      if (chance(0.3)) r.valid = false;
      b.command(index, r, (uint32_t)index, CST_OK);
      b.wait_command();
    }
    std::printf("  %ld rewrites checked, longest %llu cycles\n", b.rewrites_checked,
                (unsigned long long)b.longest_rewrite);
    CHECK(b.rewrites_checked == 30, "rewrites not all checked");
  } else if (name == "rewrite_sq_busy") {
    // Region rewrites while vdl_sq still has payload reads of the old epoch, held for up to
    // 3,000 cycles, and the level rising only after the flip
    install_mix(b, 10, false, false, 0.3);
    b.rewrites_checked = 0;
    b.lat_lo = 20;
    b.lat_hi = 300;
    b.sq_hold_max = 3000;
    b.requests_in_command = true;
    b.sq_flips = 0;
    long bad = 0;
    for (int round = 0; round < 30; round++) {
      for (int i = 0; i < (int)pick(50, 800); i++) b.step();
      int index = b.used[(size_t)pick(0, b.used.size() - 1)];
      Region r = b.make_region(index, chance(0.3), chance(0.3), pick(4096, 1ull << 18));
      bool refused = chance(0.2);
      uint32_t word = refused ? (uint32_t)index | 0x10000 : (uint32_t)index;
      bad += refused;
      b.command(index, r, word, refused ? CST_BAD_ARG : CST_OK);
      b.wait_command();
    }
    std::printf("  %ld rewrites checked, %ld epoch flips, longest %llu cycles\n",
                b.rewrites_checked, b.sq_flips, (unsigned long long)b.longest_rewrite);
    CHECK(b.rewrites_checked == 30 - bad, "rewrites not all checked");
    CHECK(b.sq_flips == 30 - bad, "the epoch flipped %ld times for %ld rewrites", b.sq_flips,
          30 - bad);
  } else if (name == "qp_reset_pgl") {
    // QPs reset and set up again while their translations miss and wait for line reads of 300
    // to 2,000 cycles, with few fetches free so that misses go round the pipeline. Half of the
    // QPs are never reset and only see other table writes.
    for (int i = 0; i < 24; i++) {
      int index = 300 + i;
      Region r = b.make_region(index, false, false, 8ull << 20);
      r.rights = 15;
      b.install(index, r);
      b.region_owner[index] = 200 + 8 * i;
      b.streams.push_back({index, r.base + pick(0, 4095), 200 + 8 * i, i & 1, 32768});
    }
    b.p_stream = 1.0;
    b.p_request = 0.2;
    b.lat_lo = 300;
    b.lat_hi = 2000;
    b.p_dma_ready = 0.5;
    b.p_qp_other = 0.004;
    b.quiet_after_mark = 400;
    for (int i = 0; i < 8000; i++) b.step();
    // From here on QPNs 200 to 280 are reset too.
    b.mark_qpn_max = 280;
    b.p_qp_mark = 0.02;
    for (int i = 0; i < 40000; i++) b.step();
    b.p_qp_mark = 0.0;
    b.p_qp_other = 0.0;
    std::printf("  %ld page-list reads checked as stale, %ld as fresh\n", b.stale_checked,
                b.fresh_checked);
    CHECK(b.stale_checked >= 20, "too few page-list reads met a QP reset");
    CHECK(b.fresh_checked >= 100, "too few page-list reads of QPs never reset");
  } else if (name == "stale_reads_fail") {
    // As qp_reset_pgl, with streams that step one page at a time so that the new connection's
    // requests join the line reads of the old one, and most line reads of a connection its QP
    // has left fail. Those errors must fail no request of a connection still open, whose
    // answers are all checked.
    for (int i = 0; i < 24; i++) {
      int index = 300 + i;
      Region r = b.make_region(index, false, false, 8ull << 20);
      r.rights = 15;
      b.install(index, r);
      b.region_owner[index] = 200 + 8 * i;
      b.streams.push_back({index, r.base + pick(0, 4095), 200 + 8 * i, i & 1, 4096});
    }
    b.stream_len = 1024;
    b.p_stream = 1.0;
    b.p_request = 0.2;
    b.lat_lo = 300;
    b.lat_hi = 2000;
    b.p_dma_ready = 0.5;
    b.p_qp_other = 0.004;
    b.quiet_after_mark = 400;
    b.mark_qpn_max = 280;
    b.p_qp_mark = 0.02;
    b.p_stale_error = 0.7;
    for (int i = 0; i < 40000; i++) b.step();
    b.p_qp_mark = 0.0;
    b.p_qp_other = 0.0;
    long dropped = 0;
    for (auto& pt : b.port)
      for (auto& o : pt.outstanding) dropped += o.second.dropped;
    std::printf("  %ld stale reads failed, %ld requests of a left connection outstanding\n",
                b.stale_errors, dropped);
    CHECK(b.stale_errors >= 20, "too few stale reads failed");
  } else if (name == "stale_line_error") {
    // Request A of QP 7 misses on line 0 of a page list, and QP 7 is reset and set up again
    // while the line read is out. Request B of QP 7's new connection and request C of QP 12,
    // on the other port, wait for the same read, which fails. The error belongs to the left
    // connection, so B and C start another read and are answered from it. A may be answered
    // either way, because vdl_rxo drops it. A also prefetches line 1, which is not checked.
    Region r = b.make_region(60, false, false, 1ull << 20);
    r.rights = 15;
    b.install(60, r);
    b.p_request = 0;
    b.lat_lo = 1500;
    b.lat_hi = 1500;
    b.p_dma_ready = 1.0;
    uint64_t first_page = r.base / 4096;
    auto offer = [&](int p, int qpn, int tag, uint64_t page) {
      Bench::Port& pt = b.port[p];
      pt.req = Request{r.key, r.pd, LOCAL_WRITE, 500, (first_page + page) * 4096 + 256, tag, qpn};
      pt.pending = true;
      for (int i = 0; i < 50 && pt.pending; i++) b.step();
      CHECK(!pt.pending, "request of QP %d not taken", qpn);
    };
    offer(1, 7, 1, 3);
    for (int i = 0; i < 50 && b.reads.empty(); i++) b.step();
    CHECK(b.reads.size() == 1, "%zu line reads for request A", b.reads.size());
    uint64_t line = b.reads.empty() ? 0 : b.reads[0].addr;
    b.port[1].outstanding[1].dropped = true;
    b.next_wr_qpn = 7;
    b.next_wr_state = 0;
    b.step();
    b.next_wr_qpn = 7;
    b.next_wr_state = 1;
    b.step();
    for (int i = 0; i < 20; i++) b.step();
    offer(1, 7, 2, 5);
    offer(0, 12, 3, 6);
    auto line_reads = [&]() {
      std::vector<bool> marks;
      for (size_t i = 0; i < b.read_addr.size(); i++)
        if (b.read_addr[i] == line) marks.push_back(b.read_stale[i]);
      return marks;
    };
    for (int i = 0; i < 20; i++) b.step();
    CHECK(line_reads().size() == 1, "B and C started %zu reads of their own",
          line_reads().size() - 1);
    CHECK(!b.read_stale.empty() && !b.read_stale[0], "the read of A was marked at issue");
    // The held read fails
    b.error_lines.insert(line);
    auto first_out = [&]() {
      for (auto& rd : b.reads)
        if (rd.addr == line) return true;
      return false;
    };
    for (int i = 0; i < 3000 && first_out(); i++) b.step();
    b.error_lines.erase(line);
    CHECK(!first_out(), "the first read never came back");
    b.drain();
    std::vector<bool> marks = line_reads();
    std::printf("  %zu reads of line 0, the second %s\n", marks.size(),
                marks.size() > 1 && marks[1] ? "stale" : "not stale");
    CHECK(marks.size() == 2, "%zu reads of line 0, expected 2", marks.size());
    CHECK(marks.size() < 2 || !marks[1], "the second read of line 0 is marked stale");
    CHECK(b.port[0].answered == 1 && b.port[1].answered == 2, "answers: %ld on sq, %ld on rxo",
          b.port[0].answered, b.port[1].answered);
  } else if (name == "reset") {
    install_mix(b, 10, false, false, 0.3);
    b.lat_lo = 100;
    b.lat_hi = 300;
    for (int i = 0; i < 3000; i++) b.step();
    // Reset with misses out, then start over with a command in the first cycle
    b.used.clear();
    b.reset(true);
    install_mix(b, 10, false, true, 0.3);
    for (int i = 0; i < 10000; i++) b.step();
  } else {
    std::printf("unknown test %s\n", name.c_str());
    return 1;
  }
  b.drain();
  b.report();
  b.dut->final();
  if (g_errors) {
    std::printf("FAIL %s (%ld mismatches)\n", name.c_str(), g_errors);
    return 1;
  }
  std::printf("PASS %s\n", name.c_str());
  return 0;
}

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  std::string name = argc > 1 ? argv[1] : "contig";
  rng.seed(argc > 2 ? std::strtoull(argv[2], nullptr, 0) : 1);
  return run(name);
}
