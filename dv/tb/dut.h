// The Verilated top and the copy between its ports and the pin bundles
#pragma once

#include <memory>
#include <string>

#include "types.h"

class Vbth_top;
class VerilatedContext;
class VerilatedFstC;

namespace tb {

class Dut {
 public:
  Dut(int argc, char** argv);
  ~Dut();

  void write_inputs(const Pins& pins);
  void read_outputs(Pins& pins);
  void eval_low();
  void eval_high();
  void finish();

  VerilatedContext* context() { return context_.get(); }
  bool assertion_failed() const;
  void clear_assertion();

 private:
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vbth_top> top_;
  VerilatedFstC* trace_ = nullptr;
  uint64_t time_ = 0;
};

}  // namespace tb
