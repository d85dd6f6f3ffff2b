// The reference model as one endpoint of the world
#pragma once

#include "tb_mac.h"
#include "tb_world.h"
#include "vdl_model.h"

namespace tb {

class ModelEndpoint : public Endpoint {
 public:
  ModelEndpoint(World& world, int side, uint64_t seed)
      : Endpoint(world, side), memory_(seed * 7 + 1), model(memory_, seed) {}

  bool is_rtl() const override { return false; }
  vdl::Memory& memory() override { return memory_; }
  void reg_write(uint32_t address, uint32_t value) override {
    model.reg_write(address, value);
    world.tick();
  }
  uint32_t reg_read(uint32_t address) override {
    uint32_t value = model.reg_read(address);
    world.tick();
    return value;
  }

  void commit(uint64_t cycle) override {
    // Receive MAC
    rx_.tick();
    if (rx_.beat_ready(rx_queue)) {
      if (rx_.advance()) {
        model.receive(rx_.frame().bytes, rx_.frame().bad_fcs, cycle);
        rx_done.push_back(rx_.frame());
      }
    }
    model.tick(cycle);

    // Transmit MAC, paced at line rate
    tx_pacer_.tick();
    if (!tx_active_ && !tx_paused && model.next_frame(cycle, &tx_frame_.frame.bytes)) {
      tx_active_ = true;
      tx_offset_ = 0;
      tx_frame_.first_beat = cycle;
    }
    if (tx_active_ && tx_pacer_.open()) {
      size_t bytes = std::min<size_t>(64, tx_frame_.frame.bytes.size() - tx_offset_);
      tx_offset_ += bytes;
      bool last = tx_offset_ == tx_frame_.frame.bytes.size();
      tx_pacer_.spend(bytes + (last ? vdl::kWireExtra : 0));
      if (last) {
        tx_frame_.last_beat = cycle;
        tx_done.push_back(tx_frame_);
        tx_active_ = false;
      }
    }
  }

 private:
  vdl::Memory memory_;

 public:
  vdl::Model model;

 private:
  RxMac rx_;
  LinePacer tx_pacer_;
  SentFrame tx_frame_;
  bool tx_active_ = false;
  size_t tx_offset_ = 0;
};

}  // namespace tb
