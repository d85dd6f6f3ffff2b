// vdl_obs TAP cases for the controller states the snapshot tests never enter
#include <cstdint>
#include <cstdio>
#include <memory>
#include <string>
#include <vector>

#include "Vvdl_obs.h"
#include "verilated.h"

namespace {

constexpr uint32_t kIdcode = 0x0564C001;
constexpr uint32_t kIrBypass = 0xF;
constexpr int kCorePerTck = 15;

class Tap {
 public:
  Tap() {
    context_ = std::make_unique<VerilatedContext>();
    context_->randReset(2);
    dut_ = std::make_unique<Vvdl_obs>(context_.get());
    Vvdl_obs& d = *dut_;

    // Core held in reset with every request input low
    d.rst_n = 0;
    d.clk = 0;
    d.ctx_init_done = 0;
    d.host_qp_wr_valid = 0;
    d.ctx_obs_snap_ready = 0;
    d.ctx_obs_snap_done = 0;
    d.ctx_upd_valid = 0;
    d.txb_obs_evt_valid = 0;
    d.rxp_obs_evt_valid = 0;
    d.rxo_obs_evt_valid = 0;
    d.sq_obs_evt_valid = 0;
    d.tmr_obs_evt_valid = 0;
    d.ctx_obs_evt_valid = 0;
    d.host_obs_rd_valid = 0;
    d.tck = 0;
    d.tms = 1;
    d.tdi = 0;
    d.trst_n = 1;
    d.eval();

    // The simulator applies an asynchronous reset only on an edge of the reset net
    d.trst_n = 0;
    d.eval();
    core_cycles(4);
    d.trst_n = 1;
    d.eval();
    cycle(0, 0);
  }

  ~Tap() { dut_->final(); }

  // One tck period: pins set with tck low, TDO read as the rising edge takes TMS and TDI
  int cycle(int tms, int tdi) {
    Vvdl_obs& d = *dut_;
    d.tms = tms;
    d.tdi = tdi;
    core_cycles(kCorePerTck / 2);
    int tdo = d.tdo;
    tdo_enabled = d.tdo_en;
    d.tck = 1;
    d.eval();
    core_cycles(kCorePerTck - kCorePerTck / 2);
    d.tck = 0;
    d.eval();
    return tdo;
  }

  // Shift-xR for count bits, leaving in Exit1 with the last one
  uint64_t shift(int count, uint64_t in) {
    uint64_t out = 0;
    for (int i = 0; i < count; i++) out |= uint64_t(cycle(i == count - 1, (in >> i) & 1)) << i;
    return out;
  }

  bool tdo_enabled = false;

 private:
  void core_cycles(int count) {
    for (int i = 0; i < count; i++) {
      dut_->clk = 1;
      dut_->eval();
      dut_->clk = 0;
      dut_->eval();
    }
  }

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vvdl_obs> dut_;
};

int errors = 0;

void expect(bool good, const char* what, uint64_t seen, uint64_t wanted) {
  if (good) return;
  errors++;
  std::printf("  %s: read 0x%llx, expected 0x%llx\n", what, static_cast<unsigned long long>(seen),
              static_cast<unsigned long long>(wanted));
}

// From Run-Test/Idle to Shift-IR, loads four bits through Update-IR and back to Idle
void load_ir(Tap& tap, uint32_t value) {
  tap.cycle(1, 0);
  tap.cycle(1, 0);
  tap.cycle(0, 0);
  tap.cycle(0, 0);
  tap.shift(4, value);
  tap.cycle(1, 0);
  tap.cycle(0, 0);
}

uint32_t read_idcode(Tap& tap) {
  tap.cycle(1, 0);
  tap.cycle(0, 0);
  tap.cycle(0, 0);
  uint32_t value = uint32_t(tap.shift(32, 0));
  tap.cycle(1, 0);
  tap.cycle(0, 0);
  return value;
}

// IDCODE shifted in two parts with a pause between them
void pause_dr(Tap& tap) {
  tap.cycle(1, 0);
  tap.cycle(0, 0);
  tap.cycle(0, 0);
  uint64_t low = tap.shift(13, 0);
  tap.cycle(0, 0);
  for (int i = 0; i < 3; i++) {
    tap.cycle(0, 0);
    expect(!tap.tdo_enabled, "tdo_en in Pause-DR", 1, 0);
  }
  tap.cycle(1, 0);
  tap.cycle(0, 0);
  uint64_t high = tap.shift(19, 0);
  tap.cycle(1, 0);
  tap.cycle(0, 0);
  uint64_t value = low | high << 13;
  expect(value == kIdcode, "IDCODE across Pause-DR", value, kIdcode);
}

// BYPASS loaded in two parts with two pauses, then a scan through the bypass bit
void pause_ir(Tap& tap) {
  tap.cycle(1, 0);
  tap.cycle(1, 0);
  tap.cycle(0, 0);
  tap.cycle(0, 0);
  uint64_t captured = tap.shift(2, kIrBypass & 3);
  tap.cycle(0, 0);
  tap.cycle(0, 0);
  tap.cycle(1, 0);
  tap.cycle(0, 0);
  captured |= tap.shift(2, kIrBypass >> 2) << 2;
  tap.cycle(0, 0);
  tap.cycle(1, 0);
  tap.cycle(1, 0);
  tap.cycle(0, 0);
  expect(captured == 1, "Capture-IR pattern", captured, 1);

  const uint64_t pattern = 0xB5;
  tap.cycle(1, 0);
  tap.cycle(0, 0);
  tap.cycle(0, 0);
  uint64_t out = tap.shift(8, pattern);
  tap.cycle(1, 0);
  tap.cycle(0, 0);
  expect(out == ((pattern << 1) & 0xFF), "bypass scan", out, (pattern << 1) & 0xFF);
}

// Capture-DR and Capture-IR left at once for Exit1, so Update-IR takes the captured 0001
void capture_exit(Tap& tap) {
  load_ir(tap, kIrBypass);
  tap.cycle(1, 0);
  tap.cycle(0, 0);
  tap.cycle(1, 0);
  tap.cycle(1, 0);
  tap.cycle(0, 0);

  tap.cycle(1, 0);
  tap.cycle(1, 0);
  tap.cycle(0, 0);
  tap.cycle(1, 0);
  tap.cycle(1, 0);
  tap.cycle(0, 0);
  uint32_t value = read_idcode(tap);
  expect(value == kIdcode, "IDCODE after Capture-IR to Exit1-IR", value, kIdcode);
}

// Select-IR with TMS high goes to Test-Logic-Reset, which selects IDCODE again
void select_ir_reset(Tap& tap) {
  load_ir(tap, kIrBypass);
  tap.cycle(1, 0);
  tap.cycle(1, 0);
  tap.cycle(1, 0);
  tap.cycle(0, 0);
  uint32_t value = read_idcode(tap);
  expect(value == kIdcode, "IDCODE after Test-Logic-Reset", value, kIdcode);
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  struct Case {
    const char* name;
    void (*run)(Tap&);
  };
  const std::vector<Case> cases = {
      {"tap_pause_dr", pause_dr},
      {"tap_pause_ir", pause_ir},
      {"tap_capture_exit", capture_exit},
      {"tap_select_ir_reset", select_ir_reset},
  };

  int passed = 0;
  int failed = 0;
  for (const Case& c : cases) {
    errors = 0;
    {
      Tap tap;
      c.run(tap);
    }
    std::printf("%s %s\n", errors ? "FAIL" : "PASS", c.name);
    errors ? failed++ : passed++;
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
