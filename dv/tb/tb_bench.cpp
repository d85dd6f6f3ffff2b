// Bench construction, bring-up and the final checks every test shares
#include <algorithm>
#include "tb_bench.h"

#include <sys/stat.h>

#include "tb_model_endpoint.h"
#include "vdl_regs.h"

namespace tb {

static LinkConfig link_config(const Options& opt, const std::string& prefix) {
  LinkConfig c;
  auto pick = [&](const char* key, double fallback) {
    return opt.has(prefix + key) ? opt.real(prefix + key, fallback) : opt.real(key, fallback);
  };
  c.latency = uint64_t(pick("latency", 200));
  c.drop = pick("drop", 0);
  c.duplicate = pick("duplicate", 0);
  c.reorder = pick("reorder", 0);
  c.reorder_depth = int(pick("reorder_depth", 32));
  c.corrupt = pick("corrupt", 0);
  c.corrupt_silent = pick("corrupt_silent", 0);
  c.pause = pick("pause", 0);
  c.pause_max = uint64_t(pick("pause_max", 2000));
  return c;
}

Bench::Bench(const Options& options, const std::string& test_name, uint64_t test_seed, const std::string& dir)
    : opt(options), name(test_name), seed(test_seed), out_dir(dir) {}

Bench::~Bench() {
  host[0].reset();
  host[1].reset();
  world.reset();
  endpoint[0].reset();
  endpoint[1].reset();
  clock.reset();
}

bool Bench::build() {
  world.reset(new World(seed, link_config(opt, "ab_"), link_config(opt, "ba_")));
  world->board = &board;
  std::string kinds[2] = {opt.str("a", "rtl"), opt.str("b", "rtl")};
  rtl_used = kinds[0] == "rtl" || kinds[1] == "rtl";
  if (rtl_used) {
    clock.reset(make_clock(seed, opt.str("coverage", "")));
    if (!clock) {
      VDL_ERROR("this test needs the RTL, and the testbench was built without it");
      return false;
    }
    world->clock = clock.get();
  }

  for (int s = 0; s < 2; s++) {
    const std::string prefix = s ? "b_" : "a_";
    if (kinds[s] == "rtl") {
      PortConfig p;
      p.read_latency_min = uint64_t(opt.num(prefix + "lat_min", opt.num("lat_min", 20)));
      p.read_latency_max = uint64_t(opt.num(prefix + "lat_max", opt.num("lat_max", 200)));
      p.write_latency_max = uint64_t(opt.num(prefix + "wlat_max", opt.num("wlat_max", 100)));
      p.stall = opt.real(prefix + "stall", opt.real("stall", 0));
      p.mac_stall = opt.real(prefix + "mac_stall", opt.real("mac_stall", 0));
      p.rx_paced = opt.num(prefix + "rx_unpaced", 0) == 0;
      endpoint[s].reset(make_rtl_endpoint(*world, s, p, board, seed * 31 + uint64_t(s)));
    } else if (kinds[s] == "model") {
      endpoint[s].reset(new ModelEndpoint(*world, s, seed * 31 + uint64_t(s)));
    } else {
      VDL_ERROR("unknown endpoint kind %s", kinds[s].c_str());
      return false;
    }
    world->endpoint[s] = endpoint[s].get();
    host[s].reset(new Host(*endpoint[s], board, world->rng.fork(100 + uint64_t(s))));

    HostConfig& h = host_config[s];
    h.mac = 0x020000A0B000ull + uint64_t(s);
    h.ip = 0x0A000001u + uint32_t(s);
    h.udp_port = uint16_t(opt.num("udp_port", 0x5644));
    h.tick = uint32_t(opt.num("tick", 384));
    h.rto_min = uint32_t(opt.num("rto_min", 50));
    h.rto_max = uint32_t(opt.num("rto_max", 50000));
    h.rto_init = uint32_t(opt.num("rto_init", 1000));
  }

  mkdir(out_dir.c_str(), 0755);
  if (!world->capture.open(out_dir + "/" + name + ".pcap")) return false;

  uint64_t poll_every = uint64_t(opt.num("poll", 16));
  world->background = [this, poll_every] {
    if (world->cycle % poll_every) return;
    for (int s = 0; s < 2; s++) {
      RtlEndpointBase* r = rtl(s);
      if (r && r->in_reset()) continue;
      host[s]->poll();
    }
  };
  return true;
}

bool Bench::bring_up() {
  for (int s = 0; s < 2; s++) {
    if (RtlEndpointBase* r = rtl(s)) r->set_reset(true);
  }
  world->run(16);
  if (clock) clock->enable_assertions();
  for (int s = 0; s < 2; s++) {
    if (RtlEndpointBase* r = rtl(s)) r->set_reset(false);
  }
  for (int s = 0; s < 2; s++) {
    if (!host[s]->init(host_config[s])) return false;
    host[s]->create_cq(0, int(opt.num("cq_log", 10)));
    host[s]->create_cq(1, int(opt.num("cq_log", 10)));
  }
  return true;
}

bool Bench::connect(uint32_t qpn_a, uint32_t qpn_b) {
  uint32_t qpns[2] = {qpn_a, qpn_b};
  uint32_t psn[2] = {uint32_t(opt.num("psn_ab", 0x100)) & vdl::kPsnMask,
                     uint32_t(opt.num("psn_ba", 0x200)) & vdl::kPsnMask};
  std::string loss = opt.str("loss", "bitmap");
  int mode = loss == "dupack" ? 0 : loss == "timeout" ? 2 : 1;
  for (int s = 0; s < 2; s++) {
    vdl::QpConfig& c = qp[s];
    c = vdl::QpConfig();
    c.qpn = qpns[s];
    c.remote_qpn = qpns[1 - s];
    c.dst_mac = host_config[1 - s].mac;
    c.dst_ip = host_config[1 - s].ip;
    c.src_port = uint16_t(0xC000 + qpns[s]);
    c.sq_log = int(opt.num("sq_log", 6));
    c.rq_log = int(opt.num("rq_log", 8));
    int mtu = int(opt.num("mtu", 4096));
    c.mtu_code = 0;
    while ((256 << c.mtu_code) < mtu) c.mtu_code++;
    c.cls = 0;
    c.send_cq = 0;
    c.recv_cq = 1;
    c.pool_cap = int(opt.num("pool_cap", 2));
    c.pd = uint32_t(opt.num("pd", 7));
    c.loss_mode = mode;
    c.dupack_threshold = int(opt.num("dupack", 3));
    c.retry_limit = int(opt.num("retry", 7));
    c.rnr_limit = int(opt.num("rnr_limit", 7));
    c.rnr_delay = int(opt.num("rnr_delay", 10));
    c.ack_count = int(opt.num("ack_count", 4));
    c.ack_time = int(opt.num("ack_time", 2));
    c.send_psn = psn[s];
    c.recv_psn = psn[1 - s];
  }
  for (int s = 0; s < 2; s++) {
    if (host[s]->setup_qp(qp[s]) != VDL_CST_OK) return false;
  }
  return true;
}

// Let trailing ACKs and retransmissions settle
void Bench::quiesce(uint64_t cycles) {
  world->run(cycles);
  uint64_t limit = world->cycle + 200000;
  while ((!world->link[0]->idle() || !world->link[1]->idle()) && world->cycle < limit) world->run(64);
  world->run(cycles);
}

bool Bench::finish() {
  for (int s = 0; s < 2; s++) {
    RtlEndpointBase* r = rtl(s);
    if (!r || !r->in_reset()) host[s]->poll();
  }
  if (size_t left = board.outstanding_total()) VDL_ERROR("%zu posted WQEs never completed", left);

  vdl::Memory* memory[2] = {&endpoint[0]->memory(), &endpoint[1]->memory()};
  board.check_memory(memory);

  // A model peer drops only what loss, reordering or a test's own faults explain
  static const char* reasons[] = {"NOT_READY", "FCS", "MAC", "ETHERTYPE", "IP_HEADER", "IP_CHECKSUM",
                                  "UDP_PORT", "LENGTH", "CRC", "OPCODE", "QPN", "BUFFER_FULL",
                                  "DUPLICATE", "OUTSIDE", "POOL", "QP_STATE"};
  for (int s = 0; s < 2; s++) {
    auto* model = dynamic_cast<ModelEndpoint*>(endpoint[s].get());
    if (!model) continue;
    bool silent = world->link[1 - s]->config_.corrupt_silent > 0;
    for (int r = 0; r < vdl::kNumDropReasons; r++) {
      uint64_t n = model->model.drops[size_t(r)];
      if (r == vdl::kDropNotReady) n -= model->model.read_jobs_refused;
      bool explained = r == vdl::kDropFcs || r == vdl::kDropDuplicate || r == vdl::kDropOutside ||
                       r == vdl::kDropPool || (r == vdl::kDropCrc && expected_inverted) || silent ||
                       (drops_expected >> r & 1);
      if (n && !explained) VDL_ERROR("model at side %d dropped %llu frames for %s", s, (unsigned long long)n, reasons[r]);
    }
  }

  Capture& c = world->capture;
  if (inverted_at_least ? c.crc_inverted < expected_inverted : c.crc_inverted != expected_inverted) {
    VDL_ERROR("%llu frames left with an inverted CRC-32, expected %s%llu", (unsigned long long)c.crc_inverted,
              inverted_at_least ? "at least " : "", (unsigned long long)expected_inverted);
  }
  if (!c.run_tshark()) VDL_ERROR("tshark found bad or undecodable frames");
  if (clock && clock->assertion_failures()) {
    VDL_ERROR("%ld assertion failures in the RTL", clock->assertion_failures());
  }
  // Reads open at once on the host port, against the port's 64
  if (opt.has("reads_min")) {
    size_t want = size_t(opt.num("reads_min", 64)), most = 0;
    for (int s = 0; s < 2; s++) {
      RtlEndpointBase* r = rtl(s);
      if (!r) continue;
      std::printf("TARGET side %d host port: at most %zu read bursts and %zu ARIDs open at once, first at cycle %llu "
                  "(target %zu on either side), make test (%s)\n",
                  s, r->reads_open_peak, r->read_ids_open_peak, (unsigned long long)r->read_ids_peak_at, want,
                  name.c_str());
      most = std::max(most, r->read_ids_open_peak);
    }
    if (most < want) VDL_ERROR("at most %zu reads were open on either host port, expected %zu", most, want);
  }
  for (const std::string& key : opt.unused()) VDL_ERROR("option --%s is not used by this test", key.c_str());

  std::printf("frames %llu (CRC good %llu, inverted %llu), link a->b dropped %llu reordered %llu, "
              "b->a dropped %llu reordered %llu, cycles %llu\n",
              (unsigned long long)c.frames, (unsigned long long)c.crc_good, (unsigned long long)c.crc_inverted,
              (unsigned long long)world->link[0]->dropped, (unsigned long long)world->link[0]->reordered,
              (unsigned long long)world->link[1]->dropped, (unsigned long long)world->link[1]->reordered,
              (unsigned long long)world->cycle);
  return vdl::Log::get().errors() == 0;
}

}  // namespace tb
