// Testbench entry point
#include "tb_bench.h"
#include "tb_options.h"

int main(int argc, char** argv) {
  tb::Options options;
  options.parse(argc, argv);
  return tb::run_test(options);
}
