// Random traffic for tb_ram_macro, which compares each tiled wrapper with its own array
#include <memory>

#include "Vdut.h"
#include "tb_common.h"

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto dut = std::make_unique<Vdut>(context.get());
  std::mt19937_64 rng(31);

  for (int cycle = 0; cycle < 30000; cycle++) {
    const double write_rate = (cycle / 3000) % 2 ? 0.8 : 0.3;
    dut->wr_en = chance(rng, write_rate);
    dut->wr_addr = rng() & 0xfff;
    dut->wr_seed = rng();
    dut->rd_en = chance(rng, 0.6);
    dut->rd_addr = chance(rng, 0.2) ? dut->wr_addr : rng() & 0xfff;
    settle(dut.get());
    rise(dut.get());
  }
  settle(dut.get());

  CHECK(dut->errors == 0, "%u read words differ from the arrays", dut->errors);
  CHECK(dut->checks > 100000, "only %u read words checked", dut->checks);
  CHECK(dut->collisions > 1000, "only %u same-address read and write cycles", dut->collisions);
  std::printf("  %u words checked, %u same-address cycles\n", dut->checks, dut->collisions);
  dut->final();
  return finish(VDL_STRING(TEST_NAME));
}
