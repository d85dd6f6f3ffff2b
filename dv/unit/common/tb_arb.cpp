// vdl_rr_arb against a pointer model, vdl_find_next and vdl_pri_enc against plain loops
#include <memory>
#include <vector>

#include "Vdut.h"
#include "tb_common.h"

#ifndef VEC_N
#define VEC_N 8
#endif
#ifndef VEC_IDX_W
#define VEC_IDX_W 3
#endif

static const int N = VEC_N;
static const int IDX_W = VEC_IDX_W;

using Bits = std::vector<bool>;

// Port access for vectors of any width
template <class Port>
static void put(Port& port, const Bits& bits) {
  if constexpr (N > 64) {
    for (int word = 0; word < (N + 31) / 32; word++) port[word] = 0;
    for (int i = 0; i < N; i++)
      if (bits[i]) port[i / 32] |= 1u << (i % 32);
  } else {
    uint64_t value = 0;
    for (int i = 0; i < N; i++)
      if (bits[i]) value |= 1ull << i;
    port = value;
  }
}

template <class Port>
static bool get_bit(const Port& port, int i) {
  if constexpr (N > 64) {
    return (port[i / 32] >> (i % 32)) & 1;
  } else {
    return (uint64_t(port) >> i) & 1;
  }
}

// First set bit at or after start, wrapping; a start past the top searches from bit 0
static int reference_next(const Bits& bits, int start) {
  for (int i = start; i < N; i++)
    if (bits[i]) return i;
  for (int i = 0; i < N; i++)
    if (bits[i]) return i;
  return -1;
}

static Bits random_bits(std::mt19937_64& rng, int kind) {
  Bits bits(N, false);
  static const double kDensity[] = {0.0, 0.001, 0.02, 0.3, 0.9, 1.0};
  if (kind == 6) {
    bits[rng() % N] = true;
    return bits;
  }
  const uint64_t threshold = uint64_t(kDensity[kind % 6] * 65536.0);
  for (int i = 0; i < N; i++) bits[i] = (rng() & 0xffff) < threshold;
  return bits;
}

static Bits bits_of(uint64_t value) {
  Bits bits(N, false);
  for (int i = 0; i < N && i < 64; i++) bits[i] = (value >> i) & 1;
  return bits;
}

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto dut = std::make_unique<Vdut>(context.get());
  std::mt19937_64 rng(31 + N);

#if defined(ARBITER)
  int pointer = 0;
  dut->rst_n = 1;
  put(dut->req, Bits(N, false));
  dut->advance = 0;
  settle(dut.get());
  dut->rst_n = 0;
  dut->eval();
  dut->rst_n = 1;

  int previous_rotate = -1;
  const int cycles = N > 64 ? 12000 : 60000;
  for (int cycle = 0; cycle < cycles; cycle++) {
    if (cycle % 2999 == 1500) {
      dut->rst_n = 0;
      dut->eval();
      settle(dut.get());
      rise(dut.get());
      dut->rst_n = 1;
      pointer = 0;
      previous_rotate = -1;
    }

    // All requesting and always advancing must rotate through every requester
    const bool rotate = (cycle / 1500) % 4 == 3;
    const Bits req = rotate ? Bits(N, true) : random_bits(rng, rng() % 7);
    put(dut->req, req);
    dut->advance = rotate || chance(rng, 0.5);
    settle(dut.get());

    const int expect = reference_next(req, pointer);
    for (int i = 0; i < N; i++) {
      CHECK(get_bit(dut->grant, i) == (i == expect), "cycle %d grant bit %d, expected grant %d",
            cycle, i, expect);
    }
    if (expect >= 0) {
      CHECK(dut->grant_index == expect, "cycle %d grant_index %d, expected %d", cycle,
            dut->grant_index, expect);
      if (rotate && previous_rotate >= 0) {
        CHECK(expect == (previous_rotate + 1) % N, "cycle %d granted %d after %d under full load",
              cycle, expect, previous_rotate);
      }
      previous_rotate = rotate ? expect : -1;
      if (dut->advance) pointer = (expect + 1) % N;
    }
    rise(dut.get());
  }
#else
  const bool exhaustive = VEC_N <= 13;
  const uint64_t vectors = exhaustive ? (1ull << N) : 20000;
#if defined(FIND_NEXT)
  const int starts = exhaustive ? 1 << IDX_W : 8;
#else
  const int starts = 1;
#endif
  for (uint64_t vector = 0; vector < vectors; vector++) {
    const Bits bits = exhaustive ? bits_of(vector) : random_bits(rng, vector % 7);
    put(dut->vec, bits);
    for (int sample = 0; sample < starts; sample++) {
#if defined(FIND_NEXT)
      const int start = exhaustive ? sample : int(rng() % (1 << IDX_W));
      dut->start = start;
#else
      const int start = 0;
#endif
      dut->eval();
      const int expect = reference_next(bits, start);
      CHECK(dut->found == (expect >= 0), "found %d, expected %d (start %d)", dut->found,
            expect >= 0, start);
      if (expect >= 0) {
        CHECK(dut->index == expect, "index %d, expected %d (start %d)", dut->index, expect,
              start);
      }
    }
  }
#endif

  dut->final();
  return finish(VDL_STRING(TEST_NAME));
}
