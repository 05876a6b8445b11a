// Base of every testbench agent
#pragma once

#include "types.h"

namespace tb {

class Env;

// Each cycle an agent drives its inputs, then samples the handshakes that the
// coming clock edge completes.
class Agent {
 public:
  virtual ~Agent() = default;
  virtual void drive(Pins& pins) = 0;
  virtual void monitor(const Pins& pins) = 0;
  virtual void bridge_reset() {}
};

}  // namespace tb
