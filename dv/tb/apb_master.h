// APB4 register master
#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <memory>

#include "agent.h"

namespace tb {

struct ApbTxn {
  bool write = false;
  uint32_t addr = 0;
  uint32_t wdata = 0;
  uint32_t strb = 0xF;
  uint32_t prot = 0;
  uint32_t rdata = 0;
  bool slverr = false;
  bool done = false;
  int wait_states = 0;
  Cycle done_time = kNever;
};
using ApbPtr = std::shared_ptr<ApbTxn>;

class ApbMaster : public Agent {
 public:
  explicit ApbMaster(Env& env) : env_(env) {}

  void drive(Pins& pins) override;
  void monitor(const Pins& pins) override;
  void bridge_reset() override;

  ApbPtr read(uint32_t addr);
  ApbPtr write(uint32_t addr, uint32_t data, uint32_t strb = 0xF);
  bool idle() const { return queue_.empty() && !current_; }

  // Accesses start in reset too, and one in progress when rst_n falls is held
  // until the bridge takes it, as by a master that is not reset with the bridge
  bool hold_through_reset = false;

 private:
  Env& env_;
  std::deque<ApbPtr> queue_;
  ApbPtr current_;
  bool access_ = false;
};

}  // namespace tb
