// One test run: world, endpoints, hosts, scoreboard and the shared steps of the tests
#pragma once

#include <memory>
#include <string>

#include "tb_check.h"
#include "tb_host.h"
#include "tb_options.h"
#include "tb_world.h"

namespace tb {

// Settings of an RTL endpoint's host memory and MAC models
struct PortConfig {
  uint64_t read_latency_min = 20;
  uint64_t read_latency_max = 200;
  uint64_t write_latency_max = 100;
  double stall = 0;      // chance per cycle that a ready or valid of the slave is held low
  double mac_stall = 0;  // extra chance per cycle that transmit tready is low
  bool interleave = false;
  bool rx_paced = true;  // false: the receive MAC offers a beat every cycle, twice the line rate
};

class RtlEndpointBase : public Endpoint {
 public:
  using Endpoint::Endpoint;
  virtual void set_reset(bool asserted) = 0;
  virtual bool in_reset() const = 0;
  // RRESP or BRESP errors for accesses that touch [low, high)
  virtual void inject_error(uint64_t low, uint64_t high, bool read) = 0;
  // Extra latency for reads that touch [low, high)
  virtual void slow_reads(uint64_t low, uint64_t high, uint64_t extra) = 0;
  // Extra write response latency for bursts that touch [low, high); later responses wait behind it
  virtual void slow_writes(uint64_t low, uint64_t high, uint64_t extra) = 0;
  // The next read burst (or write burst) that touches [low, high) after this call is held at the
  // host until answer() gives its response: 0 OKAY, 2 SLVERR or 3 DECERR on every beat of a read.
  // A held write response also holds every later one, as AWID 0 keeps them in order.
  virtual int hold_next(uint64_t low, uint64_t high, bool read) = 0;
  virtual bool caught(int hold) const = 0;
  virtual uint64_t caught_address(int hold) const = 0;
  virtual void answer(int hold, uint8_t response) = 0;
  virtual uint32_t reg_read_first_cycle(uint32_t address) = 0;
  // TAP pins, applied at the next evaluation of the core clock
  virtual void set_tap(bool tck, bool tms, bool tdi) = 0;
  virtual void set_trst(bool asserted) = 0;
  virtual bool tdo() const = 0;
  virtual bool tdo_enabled() const = 0;
  // Interrupt outputs as sampled before the next rising edge
  virtual uint64_t irq_cq() const = 0;
  virtual bool irq_err() const = 0;
  // Cycle of the last AXI-Lite write response, for accesses held by the init sweep
  uint64_t last_write_response_at = 0;
  // Keep the newest frame that arrives during reset and present it in the first cycle after
  bool hold_frame_for_release = false;
  uint64_t first_cycle_frame_at = 0;
  uint64_t first_cycle_register_at = 0;
  uint64_t reset_released_at = 0;
  // Most read bursts and ARIDs open at once on the host port
  size_t reads_open_peak = 0, read_ids_open_peak = 0;
  uint64_t read_ids_peak_at = 0;
};

// Provided by the RTL build; the model-only build returns null
RtlEndpointBase* make_rtl_endpoint(World& world, int side, const PortConfig& config, Scoreboard& board,
                                   uint64_t seed);
ClockDriver* make_clock(uint64_t seed, const std::string& coverage_path);

class Bench {
 public:
  Bench(const Options& options, const std::string& name, uint64_t seed, const std::string& out_dir);
  ~Bench();

  bool build();
  bool bring_up();
  // Setup of one QP at each side, connected to each other
  bool connect(uint32_t qpn_a, uint32_t qpn_b);
  void quiesce(uint64_t cycles);
  bool finish();

  const Options& opt;
  std::string name;
  uint64_t seed;
  std::string out_dir;
  std::unique_ptr<World> world;
  Scoreboard board;
  std::unique_ptr<Endpoint> endpoint[2];
  std::unique_ptr<Host> host[2];
  std::unique_ptr<ClockDriver> clock;
  HostConfig host_config[2];
  vdl::QpConfig qp[2];
  uint64_t expected_inverted = 0;
  uint32_t drops_expected = 0;  // drop reasons, one bit each, that a test causes on purpose
  bool inverted_at_least = false;
  bool rtl_used = false;

  RtlEndpointBase* rtl(int side) {
    return endpoint[side]->is_rtl() ? static_cast<RtlEndpointBase*>(endpoint[side].get()) : nullptr;
  }
};

int run_test(const Options& options);
// Tests with many QPs per instance (tb_tests_qps.cpp), named qps_*
bool run_qps_test(Bench& bench, const std::string& test);

}  // namespace tb
