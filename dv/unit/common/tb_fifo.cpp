// Random traffic against a queue model for vdl_fifo, vdl_fifo_ram and vdl_skid
#include <deque>
#include <memory>

#include "Vdut.h"
#include "tb_common.h"

#ifndef DEPTH
#define DEPTH 2
#endif
#ifndef WIDTH
#define WIDTH 16
#endif

// vdl_fifo and vdl_skid show a word at the output the cycle after it is pushed. vdl_fifo_ram
// may take longer through its RAM, so only a bound is checked there.
#ifdef RAM_FIFO
static const bool kExactValid = false;
#else
static const bool kExactValid = true;
#endif
static const int kMaxFillLatency = 3;

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto dut = std::make_unique<Vdut>(context.get());
  std::mt19937_64 rng(1234 + DEPTH);
  const uint32_t mask = (WIDTH >= 32) ? 0xffffffffu : ((1u << WIDTH) - 1);

  std::deque<uint32_t> model;
  bool after_reset = false;
  int starved = 0;

  // Reset from random state
  dut->rst_n = 0;
  dut->in_valid = 0;
  dut->out_ready = 0;
  dut->in_data = 0;
  settle(dut.get());
  rise(dut.get());
  settle(dut.get());
  dut->rst_n = 1;
  after_reset = true;

  static const double kRates[] = {0.1, 0.5, 0.9, 1.0};
  const int phases = 48;
  const int phase_cycles = 600;

  for (int phase = 0; phase < phases; phase++) {
    const double in_rate = kRates[phase % 4];
    const double out_rate = kRates[(phase / 4) % 4];
    const bool full_rate = in_rate == 1.0 && out_rate == 1.0;
    int pops = 0;

    for (int cycle = 0; cycle < phase_cycles; cycle++) {
      // Reset in mid-traffic now and then
      if (phase % 5 == 4 && cycle == phase_cycles / 2) {
        dut->rst_n = 0;
        dut->in_valid = 1;
        dut->out_ready = 1;
        settle(dut.get());
        CHECK(!dut->in_ready && !dut->out_valid, "ready or valid during reset");
#ifndef SKID
        CHECK(dut->count == 0, "count %d during reset", (int)dut->count);
#endif
        rise(dut.get());
        settle(dut.get());
        CHECK(!dut->in_ready && !dut->out_valid, "ready or valid during reset");
        dut->rst_n = 1;
        model.clear();
        after_reset = true;
        starved = 0;
      }

      dut->in_valid = chance(rng, in_rate);
      dut->in_data = rng() & mask;
      dut->out_ready = chance(rng, out_rate);
      settle(dut.get());

      // Registered flags against the model
      const bool expect_ready = !after_reset && model.size() < DEPTH;
      CHECK(dut->in_ready == expect_ready, "in_ready %d, model holds %zu", dut->in_ready,
            model.size());
#ifndef SKID
      CHECK(dut->count == model.size(), "count %d, model holds %zu", (int)dut->count,
            model.size());
#endif
      if (kExactValid) {
        CHECK(dut->out_valid == !model.empty(), "out_valid %d, model holds %zu", dut->out_valid,
              model.size());
      } else {
        CHECK(!dut->out_valid || !model.empty(), "out_valid with the model empty");
        starved = (!model.empty() && !dut->out_valid) ? starved + 1 : 0;
        CHECK(starved <= kMaxFillLatency, "words held back for %d cycles", starved);
      }
      if (dut->out_valid && !model.empty()) {
        CHECK(dut->out_data == model.front(), "out_data %x, expected %x", dut->out_data,
              model.front());
      }

      const bool push = dut->in_valid && dut->in_ready;
      const bool pop = dut->out_valid && dut->out_ready;
      if (pop && !model.empty()) {
        model.pop_front();
        pops++;
      }
      if (push) model.push_back(dut->in_data);
      after_reset = false;
      rise(dut.get());
    }

    // Both sides always willing must move one word per cycle once the pipe is full
    if (full_rate) {
      CHECK(pops >= phase_cycles - 8, "only %d pops in %d cycles at full rate", pops,
            phase_cycles);
    }
  }

  dut->final();
  return finish(VDL_STRING(TEST_NAME));
}
