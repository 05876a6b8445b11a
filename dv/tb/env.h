// Testbench environment: clock, reset, agents, reference model and test registry
#pragma once

#include <cstdint>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "apb_master.h"
#include "cpu_agent.h"
#include "ctrl_model.h"
#include "dut.h"
#include "gmem_model.h"
#include "gpu_port.h"
#include "home_agent.h"
#include "host_agent.h"
#include "host_model.h"
#include "ref_model.h"
#include "scope_port.h"

namespace tb {

class Random {
 public:
  explicit Random(uint64_t seed) : engine_(seed) {}
  uint64_t next() { return engine_(); }
  uint64_t below(uint64_t limit) { return limit ? engine_() % limit : 0; }
  int range(int low, int high) { return low + static_cast<int>(below(static_cast<uint64_t>(high - low + 1))); }
  bool chance(int percent) { return static_cast<int>(below(100)) < percent; }
  bool permille(int count) { return static_cast<int>(below(1000)) < count; }
  uint8_t byte() { return static_cast<uint8_t>(engine_()); }

  // Fisher-Yates from the back, one below() per step
  template <typename T>
  void shuffle(std::vector<T>& items) {
    for (size_t index = items.size(); index > 1; --index)
      std::swap(items[index - 1], items[static_cast<size_t>(below(index))]);
  }

 private:
  std::mt19937_64 engine_;
};

// Thrown to end a run early, on too many errors or at the watchdog
struct StopRun {};

class Env {
 public:
  Env(int argc, char** argv, uint64_t seed, Cycle cycle_limit);
  ~Env();

  Cycle now = 0;
  Random rng;
  Pins pins;
  Model model;
  std::vector<std::unique_ptr<GpuPort>> gpu;
  std::vector<std::unique_ptr<HomeAgent>> home;
  ScopePort sop;
  CpuAgent cpu;
  ApbMaster apb;
  CtrlModel ctrl;
  GmemModel gmem;
  HostModel host_model;
  std::vector<std::unique_ptr<HostAgent>> host;  // CPU host access, per link
  std::vector<std::function<void()>> per_cycle;  // test hooks, run before the agents drive

  // Clock and reset
  void step();
  void run(Cycle cycles);
  bool run_until(const std::function<bool()>& done, Cycle limit, const char* what);
  void assert_reset();
  void release_reset();
  void start(int reset_cycles = 4);
  bool links_up() const;
  bool in_reset() const { return !pins.rst_n; }
  // The logic leaves reset on the second clock edge after rst_n rises (the
  // reset synchronizer), so it sees no input in those two cycles.
  bool logic_in_reset() const { return in_reset() || now < reset_released + kResetSyncEdges; }
  // At power-up a flop that holds an internal reset may start low, and the
  // simulator then sees no falling edge before the first clock. Outputs are
  // judged in reset only from that clock on.
  bool reset_settled() const { return !in_reset() || !powering_up_ || now > reset_asserted; }
  Cycle reset_asserted = 0;
  Cycle reset_released = 0;

  // Reporting
  void error(const char* format, ...) __attribute__((format(printf, 2, 3)));
  void note(const char* format, ...) __attribute__((format(printf, 2, 3)));
  void figure(const char* name, double value, const char* unit, const char* target, bool met);
  // A figure with no target of its own, kept for comparison between runs
  void measured(const char* name, double value, const char* unit);
  int errors = 0;
  bool missed_target = false;

  // Transactions
  TxnPtr read(int port, const AxPins& ax);
  TxnPtr write(int port, const AxPins& ax, const std::vector<uint8_t>& data, const std::vector<uint32_t>& strb);
  TxnPtr load(int port, uint64_t addr, int bytes, int ctx, int scope = kScopeDevice, int id = -1);
  TxnPtr store(int port, uint64_t addr, const std::vector<uint8_t>& bytes, int ctx, int scope = kScopeDevice,
               int id = -1);
  TxnPtr atomic(int port, uint64_t addr, int op, int bytes, uint64_t operand, uint64_t swap, int ctx, int scope,
                int id = -1);
  SopPtr scope_op(int op, int ctx, bool all = false, int scope = kScopeSystem);
  SopPtr release(int ctx, bool all = false) { return scope_op(kSopRel, ctx, all); }
  SopPtr acquire(int ctx = 0) { return scope_op(kSopAcq, ctx); }

  bool wait(const TxnPtr& txn, Cycle limit = 20000);
  bool wait(const SopPtr& op, Cycle limit = 20000);
  bool wait_all(const std::vector<TxnPtr>& txns, Cycle limit = 100000);
  bool wait_idle(Cycle limit = 100000);
  bool gpu_idle() const;
  Cycle oldest_live() const;
  uint64_t new_serial() { return ++serial_; }

  // Value of a numeric plusarg such as +sets=, or `fallback` without it
  uint64_t plusarg(const char* prefix, uint64_t fallback) const;

  // Cycle limit of the whole run, the watchdog
  Cycle cycle_limit;
  int finish(const std::string& test_name);

 private:
  std::unique_ptr<Dut> dut_;
  std::vector<std::string> args_;
  std::vector<Agent*> agents_;
  uint64_t serial_ = 0;
  bool stop_ = false;
  bool continue_after_assertion_ = false;
  bool powering_up_ = true;
};

// Test registry
using TestBody = void (*)(Env&);
struct TestEntry {
  const char* name;
  TestBody body;
  Cycle cycle_limit;
};
std::vector<TestEntry>& test_registry();
struct TestRegistrar {
  TestRegistrar(const char* name, TestBody body, Cycle cycle_limit) {
    test_registry().push_back({name, body, cycle_limit});
  }
};

#define TOP_TEST(name, limit)                                                 \
  static void test_##name(::tb::Env& env);                                    \
  static ::tb::TestRegistrar registrar_##name(#name, test_##name, (limit)); \
  static void test_##name(::tb::Env& env)

}  // namespace tb
