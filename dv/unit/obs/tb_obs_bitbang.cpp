// remote_bitbang server around vdl_obs, so OpenOCD can drive the TAP while the core clock runs
#include <arpa/inet.h>
#include <netinet/in.h>
#include <sys/socket.h>
#include <unistd.h>

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <vector>

#include "Vvdl_obs.h"
#include "verilated.h"

namespace {

// Core cycles per half tck period, close to 384 MHz against 25 MHz
constexpr int kCoreCyclesPerHalfTck = 8;
constexpr int kSnapWords = 33;
constexpr int kSnapLatency = 50;
constexpr int kInitCycles = 4200;

// Same snapshot contents as the unit testbench, so both derive the expected words alike
std::vector<uint32_t> snapshot_words(uint32_t qpn, uint32_t serial) {
  std::vector<uint32_t> w(kSnapWords);
  uint64_t x = (uint64_t(qpn) << 32) ^ serial ^ 0xA5A5A5A5DEADull;
  for (auto& v : w) {
    x = x * 6364136223846793005ull + 1442695040888963407ull;
    v = uint32_t(x >> 29);
  }
  w[0] = qpn | serial << 16;
  w[32] &= 0xFFFF;
  return w;
}

class Server {
 public:
  Server() {
    context_ = std::make_unique<VerilatedContext>();
    dut_ = std::make_unique<Vvdl_obs>(context_.get());
    Vvdl_obs& d = *dut_;
    d.clk = 0;
    d.rst_n = 0;
    d.tck = 0;
    d.trst_n = 0;
    d.tms = 1;
    d.tdi = 0;
    for (int s = 0; s < 64; s++)
      for (int b = 0; b < 10; b++)
        if ((s >> b) & 1) d.host_cfg_cnt_qp_sel[(s * 10 + b) / 32] |= 1u << ((s * 10 + b) % 32);
    d.eval();
    // TAP and core resets at power-up, then the context sweep
    d.tck = 1;
    d.eval();
    d.tck = 0;
    d.eval();
    d.trst_n = 1;
    core(4);
    d.rst_n = 1;
    core(kInitCycles);
  }

  ~Server() { dut_->final(); }

  void core(int cycles) {
    Vvdl_obs& d = *dut_;
    for (int i = 0; i < cycles; i++) {
      d.ctx_init_done = d.rst_n && cycle_ > 4100;
      d.ctx_obs_snap_ready = d.ctx_init_done;
      d.ctx_obs_snap_done = 0;
      if (!pending_.empty() && pending_.front().first <= cycle_) {
        d.ctx_obs_snap_done = 1;
        std::vector<uint32_t> w = snapshot_words(pending_.front().second, serial_);
        for (int k = 0; k < kSnapWords; k++) d.ctx_obs_snap_data[k] = w[k];
      }
      d.clk = 0;
      d.eval();
      if (d.ctx_obs_snap_done) {
        issued.push_back({pending_.front().second, serial_++});
        pending_.pop_front();
      }
      if (d.obs_ctx_snap_valid && d.ctx_obs_snap_ready) pending_.push_back({cycle_ + kSnapLatency, d.obs_ctx_snap_qpn});
      d.clk = 1;
      d.eval();
      cycle_++;
    }
  }

  // One remote_bitbang command; false ends the session
  bool command(char c, int fd) {
    Vvdl_obs& d = *dut_;
    if (c >= '0' && c <= '7') {
      core(kCoreCyclesPerHalfTck);
      int value = c - '0';
      d.tdi = value & 1;
      d.tms = (value >> 1) & 1;
      d.eval();
      d.tck = (value >> 2) & 1;
      d.eval();
      return true;
    }
    switch (c) {
      case 'R': {
        char bit = d.tdo ? '1' : '0';
        return write(fd, &bit, 1) == 1;
      }
      case 'r':
      case 's':
        d.trst_n = 1;
        d.eval();
        return true;
      case 't':
      case 'u':
        d.trst_n = 0;
        d.eval();
        return true;
      case 'Q':
        return false;
      default:
        return true;  // blink and unknown commands
    }
  }

  std::vector<std::pair<uint32_t, uint32_t>> issued;

 private:
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vvdl_obs> dut_;
  uint64_t cycle_ = 0;
  uint32_t serial_ = 1;
  std::deque<std::pair<uint64_t, uint32_t>> pending_;
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  if (argc < 2) {
    std::fprintf(stderr, "usage: %s PORT_FILE\n", argv[0]);
    return 2;
  }
  Server server;

  int listener = socket(AF_INET, SOCK_STREAM, 0);
  sockaddr_in addr{};
  addr.sin_family = AF_INET;
  addr.sin_addr.s_addr = htonl(INADDR_LOOPBACK);
  addr.sin_port = 0;
  socklen_t length = sizeof(addr);
  if (listener < 0 || bind(listener, reinterpret_cast<sockaddr*>(&addr), sizeof(addr)) != 0 ||
      listen(listener, 1) != 0 || getsockname(listener, reinterpret_cast<sockaddr*>(&addr), &length) != 0) {
    std::perror("socket");
    return 2;
  }
  FILE* port_file = std::fopen(argv[1], "w");
  if (!port_file) return 2;
  std::fprintf(port_file, "%d\n", ntohs(addr.sin_port));
  std::fclose(port_file);

  int fd = accept(listener, nullptr, nullptr);
  if (fd < 0) return 2;
  char buffer[4096];
  bool open = true;
  while (open) {
    ssize_t got = read(fd, buffer, sizeof(buffer));
    if (got <= 0) break;
    for (ssize_t i = 0; i < got && open; i++) open = server.command(buffer[i], fd);
  }
  close(fd);
  close(listener);

  // Expected snapshot words, lowest first and as wide as the scan fields, as OpenOCD prints them
  for (auto& [qpn, serial] : server.issued) {
    std::printf("SNAPSHOT %03x", qpn);
    std::vector<uint32_t> words = snapshot_words(qpn, serial);
    for (int k = 0; k + 1 < kSnapWords; k++) std::printf(" %08x", words[k]);
    std::printf(" %02x", words[kSnapWords - 1]);
    std::printf("\n");
  }
  return 0;
}
