// Random traffic and QP marks against a queue model for vdl_fifo_mark
#include <deque>
#include <memory>

#include "Vdut.h"
#include "tb_common.h"

#ifndef DEPTH
#define DEPTH 4
#endif

struct Entry {
  uint32_t data;
  uint32_t qpn;
  bool stale;
};

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto dut = std::make_unique<Vdut>(context.get());
  std::mt19937_64 rng(4321 + DEPTH);
  std::deque<Entry> model;
  long marked_pops = 0;
  long pushed_marked = 0;

  dut->rst_n = 0;
  dut->in_valid = 0;
  dut->out_ready = 0;
  dut->mark_valid = 0;
  settle(dut.get());
  rise(dut.get());
  settle(dut.get());
  CHECK(!dut->in_ready && !dut->out_valid && dut->count == 0, "not empty in reset");
  dut->rst_n = 1;
  // in_ready stays low for the first cycle after reset, as in vdl_fifo.
  bool first = true;

  // Few QPNs, so marks often meet queued entries and pushes of the same cycle
  static const double kRates[] = {0.2, 0.6, 1.0};
  for (int phase = 0; phase < 27; phase++) {
    const double in_rate = kRates[phase % 3];
    const double out_rate = kRates[(phase / 3) % 3];
    const double mark_rate = kRates[(phase / 9) % 3] / 4;
    for (int cycle = 0; cycle < 800; cycle++) {
      Entry in{static_cast<uint32_t>(rng() & 0xffff), static_cast<uint32_t>(rng() % 6),
               chance(rng, 0.05)};
      dut->in_valid = chance(rng, in_rate);
      dut->in_data = in.data;
      dut->in_qpn = in.qpn;
      dut->in_stale = in.stale;
      dut->out_ready = chance(rng, out_rate);
      dut->mark_valid = chance(rng, mark_rate);
      dut->mark_qpn = static_cast<uint32_t>(rng() % 6);
      settle(dut.get());

      CHECK(dut->count == model.size(), "count %u, model %zu", dut->count, model.size());
      CHECK(dut->out_valid == !model.empty(), "out_valid %d with %zu entries", dut->out_valid,
            model.size());
      CHECK(dut->in_ready == (!first && model.size() < DEPTH), "in_ready %d with %zu entries",
            dut->in_ready, model.size());
      first = false;
      bool push = dut->in_valid && dut->in_ready;
      bool pop = dut->out_valid && dut->out_ready;
      if (!model.empty()) {
        const Entry& head = model.front();
        CHECK(dut->out_data == head.data && dut->out_qpn == head.qpn, "head word or QPN wrong");
        CHECK(dut->out_stale == head.stale, "head stale %d, expected %d", dut->out_stale,
              head.stale);
        if (pop && head.stale) marked_pops++;
      }

      // A mark reaches the entries held after this edge, and the word pushed in its cycle
      if (pop) model.pop_front();
      if (dut->mark_valid)
        for (Entry& e : model)
          if (e.qpn == dut->mark_qpn) e.stale = true;
      if (push) {
        Entry e = in;
        if (dut->mark_valid && in.qpn == dut->mark_qpn) {
          e.stale = true;
          pushed_marked++;
        }
        model.push_back(e);
      }
      rise(dut.get());
    }
  }
  std::printf("  %ld stale entries popped, %ld marked as they were pushed\n", marked_pops,
              pushed_marked);
  CHECK(marked_pops > 500, "too few stale entries");
  CHECK(pushed_marked > 50, "too few marks in the cycle of a push");
  dut->final();
  return finish(VDL_STRING(TEST_NAME));
}
