// Random reads and writes against an array model for vdl_ram_1r1w and vdl_ram_1p
#include <memory>
#include <vector>

#include "Vdut.h"
#include "tb_common.h"

#ifndef DEPTH
#define DEPTH 64
#endif
#ifndef WIDTH
#define WIDTH 40
#endif

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto dut = std::make_unique<Vdut>(context.get());
  std::mt19937_64 rng(99);
  const uint64_t mask = (WIDTH >= 64) ? ~0ull : ((1ull << WIDTH) - 1);

  // Contents are not reset, so only written words are checked
  std::vector<uint64_t> model(DEPTH, 0);
  std::vector<bool> written(DEPTH, false);
  bool expect_known = false;
  uint64_t expect_data = 0;
  int same_address = 0;

  for (int cycle = 0; cycle < 40000; cycle++) {
    const double write_rate = (cycle / 5000) % 2 ? 0.8 : 0.3;
#ifdef ONE_PORT
    dut->en = chance(rng, 0.7);
    dut->wr_en = chance(rng, write_rate);
    dut->addr = rng() % DEPTH;
    dut->wr_data = rng() & mask;
    settle(dut.get());
    const bool reading = dut->en && !dut->wr_en;
    const bool writing = dut->en && dut->wr_en;
    const unsigned read_addr = dut->addr;
    const unsigned write_addr = dut->addr;
#else
    dut->wr_en = chance(rng, write_rate);
    dut->wr_addr = rng() % DEPTH;
    dut->wr_data = rng() & mask;
    dut->rd_en = chance(rng, 0.6);
    dut->rd_addr = chance(rng, 0.2) ? dut->wr_addr : rng() % DEPTH;
    settle(dut.get());
    const bool reading = dut->rd_en;
    const bool writing = dut->wr_en;
    const unsigned read_addr = dut->rd_addr;
    const unsigned write_addr = dut->wr_addr;
#endif

    // Reads see the contents before this cycle's write
    if (reading) {
      expect_known = written[read_addr];
      expect_data = model[read_addr];
      if (writing && read_addr == write_addr && expect_known) same_address++;
    }
#ifdef ONE_PORT
    if (writing) expect_known = false;
#endif
    if (writing) {
      model[write_addr] = dut->wr_data;
      written[write_addr] = true;
    }
    rise(dut.get());

    // rd_data holds until the next read
    if (expect_known) {
      CHECK(dut->rd_data == expect_data, "cycle %d rd_data %llx, expected %llx", cycle,
            (unsigned long long)dut->rd_data, (unsigned long long)expect_data);
    }
  }

#ifndef ONE_PORT
  CHECK(same_address > 100, "only %d same-address read and write cycles", same_address);
#endif
  dut->final();
  return finish(VDL_STRING(TEST_NAME));
}
