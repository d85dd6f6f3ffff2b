// Coverage dump for the unit testbenches
//
// The unit testbenches create and delete their models freely and never write coverage
// themselves. We link this file with --wrap on the constructor and destructor of
// VerilatedSyms, so every model writes its counts into VDL_COVERAGE_DIR when it is
// deleted, and a model still alive at exit writes them then.
#include <verilated.h>
#include <verilated_cov.h>

#include <atomic>
#include <cerrno>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <mutex>
#include <set>
#include <string>
#include <unistd.h>

extern "C" void __real__ZN13VerilatedSymsC2EP16VerilatedContext(VerilatedSyms* syms,
                                                                  VerilatedContext* context);
extern "C" void __real__ZN13VerilatedSymsD2Ev(VerilatedSyms* syms);

namespace {

std::mutex lock;
std::set<VerilatedSyms*> live;
int written = 0;
std::atomic<bool> writing{false};

// The counters sit in the derived symbol table, which is still in place while its base
// destructor runs, so the write must come before the real destructor.
void write_model(VerilatedSyms* syms) {
  const char* folder = std::getenv("VDL_COVERAGE_DIR");
  std::string file = std::string(folder ? folder : "build/coverage/unit") + "/" +
                     program_invocation_short_name + "_" + std::to_string(getpid()) + "_" +
                     std::to_string(written++) + ".dat";

  // Verilator ends the process through exit() when a write fails, and its exit handler would
  // wait for the lock held here. A file that cannot be opened therefore ends the process at once.
  std::FILE* probe = std::fopen(file.c_str(), "w");
  if (!probe) {
    std::fprintf(stderr, "%%Error: cannot write coverage data to %s: %s\n", file.c_str(), std::strerror(errno));
    std::fflush(nullptr);
    std::_Exit(1);
  }
  std::fclose(probe);
  writing = true;
  VerilatedCovContext* coverage = syms->_vm_contextp__->coveragep();
  coverage->write(file);
  writing = false;

  // Items of a deleted model point into freed memory, so they leave the context
  coverage->clear();
}

void write_live() {
  if (writing) return;
  std::lock_guard<std::mutex> guard(lock);
  for (VerilatedSyms* syms : live) write_model(syms);
  live.clear();
}

}  // namespace

extern "C" void __wrap__ZN13VerilatedSymsC2EP16VerilatedContext(VerilatedSyms* syms,
                                                                  VerilatedContext* context) {
  __real__ZN13VerilatedSymsC2EP16VerilatedContext(syms, context);
  std::lock_guard<std::mutex> guard(lock);
  static bool registered = false;
  if (!registered) {
    std::atexit(write_live);
    registered = true;
  }
  live.insert(syms);
}

extern "C" void __wrap__ZN13VerilatedSymsD2Ev(VerilatedSyms* syms) {
  {
    std::lock_guard<std::mutex> guard(lock);
    if (live.erase(syms)) write_model(syms);
  }
  __real__ZN13VerilatedSymsD2Ev(syms);
}
