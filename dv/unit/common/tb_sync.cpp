// vdl_sync delay and reset, and vdl_rst_sync assert and release
#include <deque>
#include <memory>

#include "Vdut.h"
#include "tb_common.h"

#ifndef STAGES
#define STAGES 2
#endif
#ifndef WIDTH
#define WIDTH 4
#endif

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto dut = std::make_unique<Vdut>(context.get());
  std::mt19937_64 rng(5);

#ifdef RESET_SYNC
  // Release takes exactly two clocks; assertion is immediate, with or without a clock
  dut->rst_n_in = 1;
  settle(dut.get());
  for (int round = 0; round < 2000; round++) {
    dut->rst_n_in = 0;
    dut->eval();
    CHECK(!dut->rst_n_out, "round %d output still high after assertion", round);
    const int held = rng() % 4;
    for (int edge = 0; edge < held; edge++) {
      settle(dut.get());
      rise(dut.get());
      CHECK(!dut->rst_n_out, "round %d output high while input held", round);
    }
    dut->rst_n_in = 1;
    dut->eval();
    CHECK(!dut->rst_n_out, "round %d output high at release", round);
    settle(dut.get());
    rise(dut.get());
    CHECK(!dut->rst_n_out, "round %d output high one clock after release", round);
    settle(dut.get());
    rise(dut.get());
    CHECK(dut->rst_n_out, "round %d output low two clocks after release", round);
    const int run = rng() % 5;
    for (int edge = 0; edge < run; edge++) {
      settle(dut.get());
      rise(dut.get());
      CHECK(dut->rst_n_out, "round %d output dropped without reset", round);
    }
    // Assert between edges or just after one
    if (rng() % 2) settle(dut.get());
  }
#else
  const unsigned mask = (1u << WIDTH) - 1;
  std::deque<unsigned> pipe(STAGES, 0);

  dut->rst_n = 1;
  dut->d = 0;
  settle(dut.get());
  dut->rst_n = 0;
  dut->eval();
  dut->rst_n = 1;

  for (int cycle = 0; cycle < 20000; cycle++) {
    if (cycle % 997 == 500) {
      dut->rst_n = 0;
      dut->eval();
      CHECK(dut->q == 0, "q %x during reset", dut->q);
      pipe.assign(STAGES, 0);
      rise(dut.get());
      settle(dut.get());
      CHECK(dut->q == 0, "q %x during reset", dut->q);
      dut->rst_n = 1;
    }
    dut->d = rng() & mask;
    settle(dut.get());
    CHECK(dut->q == pipe.back(), "cycle %d q %x, expected %x", cycle, dut->q, pipe.back());
    pipe.push_front(dut->d);
    pipe.pop_back();
    rise(dut.get());
  }
#endif

  dut->final();
  return finish(VDL_STRING(TEST_NAME));
}
