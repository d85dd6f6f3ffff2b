// TAP driver and remote_bitbang server
#include "tb_tap.h"

#include <arpa/inet.h>
#include <fcntl.h>
#include <netinet/in.h>
#include <poll.h>
#include <signal.h>
#include <sys/socket.h>
#include <sys/wait.h>
#include <unistd.h>

#include <cstdio>
#include <cstdlib>

namespace tb {

uint64_t bits_field(const Bits& bits, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; i++)
    if (size_t(lsb + i) < bits.size() && bits[size_t(lsb + i)]) value |= 1ull << i;
  return value;
}

Bits bits_of(uint64_t value, int width) {
  Bits out(static_cast<size_t>(width), 0);
  for (int i = 0; i < width; i++) out[size_t(i)] = (value >> i) & 1;
  return out;
}

bool snapshot_not_ready(const Bits& bits) {
  if (bits.size() != size_t(kSnapBits)) return false;
  for (size_t i = 0; i < bits.size(); i++)
    if (bits[i] != (i < 32)) return false;
  return true;
}

TapDriver::TapDriver(Bench& bench, int side) : bench_(bench), endpoint_(bench.rtl(side)) {
  if (!endpoint_) VDL_ERROR("the TAP driver needs side %d to be RTL", side);
}

// Core cycles of TCK low and of TCK high, from --tck_low and --tck_high
static uint64_t tck_phase(Bench& bench, bool high) {
  return uint64_t(bench.opt.num(high ? "tck_high" : "tck_low", kCoreCyclesPerHalfTck));
}

bool TapDriver::clock(bool tms, bool tdi) {
  if (!endpoint_) return false;
  endpoint_->set_tap(false, tms, tdi);
  bench_.world->run(tck_phase(bench_, false));
  bool out = endpoint_->tdo();
  endpoint_->set_tap(true, tms, tdi);
  bench_.world->run(tck_phase(bench_, true));
  return out;
}

void TapDriver::reset_by_tms() {
  for (int i = 0; i < 5; i++) clock(true, false);
  clock(false, false);
}

void TapDriver::idle(int cycles) {
  for (int i = 0; i < cycles; i++) clock(false, false);
}

// From Run-Test/Idle through Shift, and back to Run-Test/Idle through Update
static Bits shift(TapDriver& tap, const Bits& in, bool ir) {
  tap.clock(true, false);
  if (ir) tap.clock(true, false);
  tap.clock(false, false);
  tap.clock(false, false);
  Bits out;
  for (size_t i = 0; i < in.size(); i++) out.push_back(tap.clock(i + 1 == in.size(), in[i]));
  tap.clock(true, false);
  tap.clock(false, false);
  return out;
}

Bits TapDriver::shift_ir(int instruction) { return shift(*this, bits_of(uint64_t(instruction), 4), true); }
Bits TapDriver::shift_dr(const Bits& in) { return shift(*this, in, false); }

uint32_t TapDriver::read_idcode() {
  shift_ir(kTapIrIdcode);
  return uint32_t(bits_field(shift_dr(Bits(32, 0)), 0, 32));
}

void TapDriver::request_snapshot(uint32_t qpn) {
  shift_ir(kTapIrSnapQpn);
  shift_dr(bits_of(qpn, 10));
}

Bits TapDriver::read_snapshot() {
  shift_ir(kTapIrSnapData);
  return shift_dr(Bits(size_t(kSnapBits), 0));
}

namespace {

// IEEE 1149.1 states, and the next state for TMS low and high
enum TapState {
  kReset, kIdle, kSelectDr, kCaptureDr, kShiftDr, kExit1Dr, kPauseDr, kExit2Dr, kUpdateDr,
  kSelectIr, kCaptureIr, kShiftIr, kExit1Ir, kPauseIr, kExit2Ir, kUpdateIr
};
constexpr TapState kNext[16][2] = {
    {kIdle, kReset},         {kIdle, kSelectDr},     {kCaptureDr, kSelectIr}, {kShiftDr, kExit1Dr},
    {kShiftDr, kExit1Dr},    {kPauseDr, kUpdateDr},  {kPauseDr, kExit2Dr},    {kShiftDr, kUpdateDr},
    {kIdle, kSelectDr},      {kCaptureIr, kReset},   {kShiftIr, kExit1Ir},    {kShiftIr, kExit1Ir},
    {kPauseIr, kUpdateIr},   {kPauseIr, kExit2Ir},   {kShiftIr, kUpdateIr},   {kIdle, kSelectDr},
};

class BitbangSession {
 public:
  BitbangSession(Bench& bench, RtlEndpointBase& endpoint, TapEvents* events)
      : bench_(bench), endpoint_(endpoint), events_(events) {}

  // One remote_bitbang command; false ends the session
  bool command(char c, int fd) {
    if (c >= '0' && c <= '7') {
      int value = c - '0';
      bool tck = (value >> 2) & 1;
      // Each TCK edge waits out the phase before it in core cycles, so traffic runs alongside
      if (tck != tck_) bench_.world->run(tck_phase(bench_, tck_));
      bool tms = (value >> 1) & 1, tdi = value & 1;
      if (tck && !tck_) follow(tms, tdi);
      tck_ = tck;
      endpoint_.set_tap(tck, tms, tdi);
      return true;
    }
    switch (c) {
      case 'R': {
        bench_.world->run(1);
        char bit = endpoint_.tdo() ? '1' : '0';
        return write(fd, &bit, 1) == 1;
      }
      case 'r':
      case 's':
        endpoint_.set_trst(false);
        return true;
      case 't':
      case 'u':
        endpoint_.set_trst(true);
        state_ = kReset;
        ir_ = kTapIrIdcode;
        return true;
      case 'Q':
        return false;
      default:
        return true;
    }
  }

 private:
  // The rising edge of TCK in the present state
  void follow(bool tms, bool tdi) {
    uint64_t cycle = bench_.world->cycle;
    if (state_ == kShiftIr) shift_ = (shift_ >> 1) | (tdi ? 8 : 0);
    if (state_ == kCaptureDr && ir_ == kTapIrSnapData && events_) events_->captures.push_back(cycle);
    TapState next = kNext[state_][tms ? 1 : 0];
    if (next == kUpdateIr) ir_ = shift_;
    if (next == kUpdateDr && ir_ == kTapIrSnapQpn && events_) events_->requests.push_back(cycle);
    if (next == kReset) ir_ = kTapIrIdcode;
    state_ = next;
  }

  Bench& bench_;
  RtlEndpointBase& endpoint_;
  TapEvents* events_;
  bool tck_ = false;
  TapState state_ = kReset;
  int ir_ = kTapIrIdcode;
  int shift_ = 0;
};

}  // namespace

bool run_openocd(Bench& bench, int side, const std::string& config, const std::string& qpns,
                 const std::string& log_path, uint64_t cycle_limit, TapEvents* events) {
  RtlEndpointBase* endpoint = bench.rtl(side);
  if (!endpoint) {
    VDL_ERROR("OpenOCD needs side %d to be RTL", side);
    return false;
  }
  int listener = socket(AF_INET, SOCK_STREAM, 0);
  sockaddr_in address{};
  address.sin_family = AF_INET;
  address.sin_addr.s_addr = htonl(INADDR_LOOPBACK);
  socklen_t length = sizeof(address);
  if (listener < 0 || bind(listener, reinterpret_cast<sockaddr*>(&address), sizeof(address)) != 0 ||
      listen(listener, 1) != 0 || getsockname(listener, reinterpret_cast<sockaddr*>(&address), &length) != 0) {
    VDL_ERROR("no socket for the remote_bitbang server");
    if (listener >= 0) close(listener);
    return false;
  }
  std::string port = std::to_string(ntohs(address.sin_port));

  pid_t child = fork();
  if (child == 0) {
    int out = open(log_path.c_str(), O_WRONLY | O_CREAT | O_TRUNC, 0644);
    if (out >= 0) {
      dup2(out, 1);
      dup2(out, 2);
    }
    setenv("VDL_BITBANG_PORT", port.c_str(), 1);
    setenv("VDL_SNAP_QPNS", qpns.c_str(), 1);
    char idcode[16];
    std::snprintf(idcode, sizeof(idcode), "0x%08x", kTapIdcode);
    setenv("VDL_IDCODE", idcode, 1);
    execlp("openocd", "openocd", "-f", config.c_str(), static_cast<char*>(nullptr));
    _exit(127);
  }
  if (child < 0) {
    VDL_ERROR("could not start OpenOCD");
    close(listener);
    return false;
  }

  // OpenOCD connects within seconds of starting, or has failed
  pollfd waiting{listener, POLLIN, 0};
  int fd = -1;
  if (poll(&waiting, 1, 30000) == 1) fd = accept(listener, nullptr, nullptr);
  close(listener);
  bool ok = fd >= 0;
  if (!ok) VDL_ERROR("OpenOCD did not connect to the remote_bitbang server (see %s)", log_path.c_str());

  BitbangSession session(bench, *endpoint, events);
  uint64_t end = bench.world->cycle + cycle_limit;
  char buffer[4096];
  bool open_session = ok;
  while (open_session) {
    pollfd ready{fd, POLLIN, 0};
    if (poll(&ready, 1, 0) == 0) {
      // Nothing from OpenOCD yet: the core clock keeps running
      bench.world->run(4);
      if (bench.world->cycle > end) {
        VDL_ERROR("OpenOCD session still open after %llu cycles", (unsigned long long)cycle_limit);
        ok = false;
        break;
      }
      continue;
    }
    ssize_t got = read(fd, buffer, sizeof(buffer));
    if (got <= 0) break;
    for (ssize_t i = 0; i < got && open_session; i++) open_session = session.command(buffer[i], fd);
  }
  if (fd >= 0) close(fd);

  int status = 0;
  if (!ok) kill(child, SIGTERM);
  if (waitpid(child, &status, 0) != child || !WIFEXITED(status) || WEXITSTATUS(status) != 0) {
    VDL_ERROR("OpenOCD ended with status %d (see %s)", WIFEXITED(status) ? WEXITSTATUS(status) : -1,
              log_path.c_str());
    ok = false;
  }
  return ok;
}

}  // namespace tb
