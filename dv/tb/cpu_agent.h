// CPU agent: writes bytes into a home image, beside bytes the GPU caches
#pragma once

#include <cstdint>
#include <vector>

#include "agent.h"

namespace tb {

class HomeAgent;

struct CpuConfig {
  int write_pct = 0;            // chance per cycle of a random write
  uint64_t lane_mask = 0;       // bytes of a line the CPU may write
  std::vector<uint64_t> lines;  // lines it writes
};

class CpuAgent : public Agent {
 public:
  explicit CpuAgent(Env& env);

  void drive(Pins& pins) override;
  void monitor(const Pins&) override {}

  void write(uint64_t byte_addr, const std::vector<uint8_t>& bytes);
  uint8_t read(uint64_t byte_addr) const;

  CpuConfig config;
  uint64_t writes = 0;

 private:
  Env& env_;
};

}  // namespace tb
