// Shared helpers for the common-library testbenches
#pragma once

#include <cstdint>
#include <cstdio>
#include <random>

#include "verilated.h"

#define VDL_STRING2(x) #x
#define VDL_STRING(x) VDL_STRING2(x)

static long g_errors = 0;

#define CHECK(cond, ...)                                            \
  do {                                                              \
    if (!(cond)) {                                                  \
      if (g_errors < 10) {                                          \
        std::printf("  mismatch at %s:%d: ", __FILE__, __LINE__);   \
        std::printf(__VA_ARGS__);                                   \
        std::printf("\n");                                          \
      }                                                             \
      g_errors++;                                                   \
    }                                                               \
  } while (0)

// Print the result line that run.sh collects and return the exit code
static int finish(const char* name) {
  if (g_errors == 0) {
    std::printf("PASS %s\n", name);
    return 0;
  }
  std::printf("FAIL %s (%ld mismatches)\n", name, g_errors);
  return 1;
}

// Inputs are applied with the clock low, outputs sampled, then the rising edge is taken
template <class Dut>
void settle(Dut* dut) {
  dut->clk = 0;
  dut->eval();
}

template <class Dut>
void rise(Dut* dut) {
  dut->clk = 1;
  dut->eval();
}

static bool chance(std::mt19937_64& rng, double p) {
  return std::uniform_real_distribution<double>(0.0, 1.0)(rng) < p;
}
