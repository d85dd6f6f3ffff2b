// Cycle schedule of the two-endpoint world
#include "tb_world.h"

#include "tb_check.h"

namespace tb {

World::World(uint64_t seed, const LinkConfig& forward, const LinkConfig& backward) : rng(seed) {
  link[0].reset(new Link(forward, rng.fork(11)));
  link[1].reset(new Link(backward, rng.fork(12)));
}

void World::tick() {
  vdl::Log::get().cycle = cycle;
  if (clock) {
    for (Endpoint* e : endpoint) e->drive(cycle);
    clock->low();
    for (Endpoint* e : endpoint) e->sample(cycle);
    clock->high();
  }
  for (Endpoint* e : endpoint) e->commit(cycle);

  // Frames that left a MAC go to the capture, the checks and the link
  for (int s = 0; s < 2; s++) {
    Endpoint* e = endpoint[s];
    while (!e->tx_done.empty()) {
      SentFrame sent = e->tx_done.front();
      e->tx_done.pop_front();
      capture.write(sent.frame.bytes, cycle);
      capture.check_trailer(sent.frame.bytes, s);
      if (board) board->on_tx(s, sent, cycle);
      link[s]->send(sent.frame, cycle);
    }
  }
  for (int s = 0; s < 2; s++) {
    Frame frame;
    while (link[s]->receive(cycle, &frame)) endpoint[1 - s]->rx_queue.push_back(frame);
  }
  for (int s = 0; s < 2; s++) {
    Endpoint* e = endpoint[s];
    while (!e->rx_done.empty()) {
      if (board) board->on_rx(s, e->rx_done.front(), cycle);
      e->rx_done.pop_front();
    }
  }
  cycle++;

  if (background && !in_background_) {
    in_background_ = true;
    background();
    in_background_ = false;
  }
}

void World::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles && !stopped; i++) tick();
}

bool World::run_until(const std::function<bool()>& done, uint64_t limit, const char* what) {
  uint64_t end = cycle + limit;
  while (!done()) {
    if (stopped) return false;
    if (cycle >= end) {
      VDL_ERROR("watchdog: %s did not happen within %llu cycles", what, (unsigned long long)limit);
      stopped = true;
      return false;
    }
    tick();
  }
  return true;
}

}  // namespace tb
