// Testbench environment
#include "env.h"

#include <cinttypes>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <cstring>

namespace tb {

namespace {
constexpr int kErrorLimit = 12;
}

std::vector<TestEntry>& test_registry() {
  static std::vector<TestEntry> registry;
  return registry;
}

Env::Env(int argc, char** argv, uint64_t seed, Cycle limit)
    : rng(seed),
      model(*this),
      sop(*this),
      cpu(*this),
      apb(*this),
      ctrl(*this),
      gmem(*this),
      host_model(*this),
      cycle_limit(limit),
      dut_(new Dut(argc, argv)) {
  for (int port = 0; port < kPorts; ++port) {
    gpu.emplace_back(new GpuPort(*this, port));
    agents_.push_back(gpu.back().get());
  }
  for (int link = 0; link < kLinks; ++link) {
    home.emplace_back(new HomeAgent(*this, link));
    agents_.push_back(home.back().get());
  }
  agents_.push_back(&sop);
  agents_.push_back(&cpu);
  agents_.push_back(&apb);
  agents_.push_back(&ctrl);

  // GPU memory answers first and the host agents drive hreq last
  agents_.insert(agents_.begin(), &gmem);
  for (int link = 0; link < kLinks; ++link) {
    host.emplace_back(new HostAgent(*this, link));
    agents_.push_back(host.back().get());
    home[link]->hcmp_hook = [this, link](const LinkMsg& msg) { host[link]->answer(msg); };
  }
  pins.rst_n = false;
  args_.assign(argv + 1, argv + argc);
  for (int index = 1; index < argc; ++index)
  {
    if (std::strncmp(argv[index], "+debug_line=", 12) == 0) model.debug_line = std::strtoull(argv[index] + 12, nullptr, 16);
    // Triage only: the run still fails, but goes on to show what else breaks
    if (std::strcmp(argv[index], "+continue_after_assertion") == 0) continue_after_assertion_ = true;
  }
}

Env::~Env() = default;

uint64_t Env::plusarg(const char* prefix, uint64_t fallback) const {
  const size_t length = std::strlen(prefix);
  for (const std::string& arg : args_)
    if (arg.compare(0, length, prefix) == 0) return std::strtoull(arg.c_str() + length, nullptr, 10);
  return fallback;
}

void Env::error(const char* format, ...) {
  ++errors;
  if (errors <= kErrorLimit) {
    char text[1024];
    va_list args;
    va_start(args, format);
    std::vsnprintf(text, sizeof text, format, args);
    va_end(args);
    std::printf("ERROR cycle %" PRIu64 ": %s\n", now, text);
    std::fflush(stdout);
  }
  if (errors >= kErrorLimit && !stop_) {
    stop_ = true;
    std::printf("stopping after %d errors\n", errors);
    throw StopRun();
  }
}

void Env::note(const char* format, ...) {
  char text[1024];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof text, format, args);
  va_end(args);
  std::printf("cycle %" PRIu64 ": %s\n", now, text);
}

void Env::figure(const char* name, double value, const char* unit, const char* target, bool met) {
  std::printf("figure: %s: %.1f %s (target %s) %s\n", name, value, unit, target, met ? "met" : "missed");
  if (!met) missed_target = true;
}

void Env::measured(const char* name, double value, const char* unit) {
  std::printf("figure: %s: %.1f %s (no target)\n", name, value, unit);
}

// Clock and reset
void Env::step() {
  if (stop_) throw StopRun();
  for (auto& hook : per_cycle) hook();
  for (Agent* agent : agents_) agent->drive(pins);
  dut_->write_inputs(pins);
  dut_->eval_low();
  dut_->read_outputs(pins);
  for (Agent* agent : agents_) agent->monitor(pins);
  if (dut_->assertion_failed()) {
    ++errors;
    std::printf("ERROR cycle %" PRIu64 ": an assertion of the design failed (message above)\n", now);
    if (!continue_after_assertion_) {
      stop_ = true;
      throw StopRun();
    }
    dut_->clear_assertion();
  }
  dut_->eval_high();
  ++now;
  if (now >= cycle_limit) {
    ++errors;
    std::printf("ERROR cycle %" PRIu64 ": watchdog, the test did not finish within %" PRIu64 " cycles\n", now,
                cycle_limit);
    stop_ = true;
    throw StopRun();
  }
}

void Env::run(Cycle cycles) {
  for (Cycle count = 0; count < cycles; ++count) step();
}

bool Env::run_until(const std::function<bool()>& done, Cycle limit, const char* what) {
  const Cycle start = now;
  while (!done()) {
    if (now - start >= limit) {
      error("%s did not happen within %" PRIu64 " cycles", what, limit);
      return false;
    }
    step();
  }
  return true;
}

void Env::assert_reset() {
  pins.rst_n = false;
  reset_asserted = now;
  for (Agent* agent : agents_) agent->bridge_reset();
  model.bridge_reset(now);
  host_model.bridge_reset();
}

void Env::release_reset() {
  if (now > reset_asserted) powering_up_ = false;
  pins.rst_n = true;
  reset_released = now;
}

bool Env::links_up() const {
  for (const auto& agent : home)
    if (!agent->up()) return false;
  return true;
}

void Env::start(int reset_cycles) {
  assert_reset();
  run(static_cast<Cycle>(reset_cycles));
  release_reset();
  run_until([&] { return links_up(); }, kInitCycles + 2000, "link reset handshake after reset");
}

// Transactions
TxnPtr Env::read(int port, const AxPins& ax) {
  auto txn = std::make_shared<AxiTxn>();
  txn->serial = new_serial();
  txn->port = port;
  txn->ax = ax;
  txn->ax.valid = true;
  gpu[port]->push(txn);
  return txn;
}

TxnPtr Env::write(int port, const AxPins& ax, const std::vector<uint8_t>& data, const std::vector<uint32_t>& strb) {
  auto txn = std::make_shared<AxiTxn>();
  txn->serial = new_serial();
  txn->write = true;
  txn->port = port;
  txn->ax = ax;
  txn->ax.valid = true;
  txn->wdata = data;
  txn->wstrb = strb;
  txn->wdata.resize(static_cast<size_t>(ax.len + 1) * kBeatBytes);
  txn->wstrb.resize(static_cast<size_t>(ax.len + 1));
  gather_lines(*txn);
  gpu[port]->push(txn);
  return txn;
}

TxnPtr Env::load(int port, uint64_t addr, int bytes, int ctx, int scope, int id) {
  AxPins ax;
  ax.id = id < 0 ? static_cast<int>(rng.below(256)) : id;
  ax.addr = addr;
  ax.size = 5;
  ax.burst = kBurstIncr;
  const int span = static_cast<int>(addr % kBeatBytes) + bytes;
  ax.len = (span + kBeatBytes - 1) / kBeatBytes - 1;
  ax.user = make_user(ctx, scope);
  return read(port, ax);
}

TxnPtr Env::store(int port, uint64_t addr, const std::vector<uint8_t>& bytes, int ctx, int scope, int id) {
  AxPins ax;
  ax.id = id < 0 ? static_cast<int>(rng.below(256)) : id;
  ax.addr = addr;
  ax.size = 5;
  ax.burst = kBurstIncr;
  const int first = static_cast<int>(addr % kBeatBytes);
  const int span = first + static_cast<int>(bytes.size());
  ax.len = (span + kBeatBytes - 1) / kBeatBytes - 1;
  ax.user = make_user(ctx, scope);
  std::vector<uint8_t> data(static_cast<size_t>(ax.len + 1) * kBeatBytes);
  std::vector<uint32_t> strb(static_cast<size_t>(ax.len + 1));
  for (size_t index = 0; index < bytes.size(); ++index) {
    const size_t position = static_cast<size_t>(first) + index;
    data[position] = bytes[index];
    strb[position / kBeatBytes] |= 1u << (position % kBeatBytes);
  }
  return write(port, ax, data, strb);
}

TxnPtr Env::atomic(int port, uint64_t addr, int op, int bytes, uint64_t operand, uint64_t swap, int ctx, int scope,
                   int id) {
  AxPins ax;
  ax.id = id < 0 ? static_cast<int>(rng.below(256)) : id;
  ax.addr = addr;
  const int transfer = op == kAtomCas ? 2 * bytes : bytes;
  ax.size = transfer == 4 ? 2 : transfer == 8 ? 3 : 4;
  ax.burst = kBurstIncr;
  ax.len = 0;
  ax.user = make_user(ctx, scope, op);
  std::vector<uint8_t> data(kBeatBytes);
  const int lane = static_cast<int>(addr % kBeatBytes);
  for (int index = 0; index < bytes; ++index) {
    data[static_cast<size_t>(lane + index)] = static_cast<uint8_t>(operand >> (8 * index));
    if (op == kAtomCas) data[static_cast<size_t>(lane + bytes + index)] = static_cast<uint8_t>(swap >> (8 * index));
  }
  const uint32_t strb = static_cast<uint32_t>(((uint64_t{1} << transfer) - 1) << lane);
  return write(port, ax, data, {strb});
}

SopPtr Env::scope_op(int op, int ctx, bool all, int scope) {
  ScopeOp sop_op;
  sop_op.op = op;
  sop_op.ctx = ctx;
  sop_op.all = all;
  sop_op.scope = scope;
  return sop.push(sop_op);
}

bool Env::wait(const TxnPtr& txn, Cycle limit) {
  return run_until([&] { return txn->done || txn->abandoned; }, limit, "a GPU transaction");
}

bool Env::wait(const SopPtr& op, Cycle limit) {
  return run_until([&] { return op->done || op->abandoned; }, limit, "a scope-operation completion");
}

bool Env::wait_all(const std::vector<TxnPtr>& txns, Cycle limit) {
  return run_until(
      [&] {
        for (const TxnPtr& txn : txns)
          if (!txn->done && !txn->abandoned) return false;
        return true;
      },
      limit, "every GPU transaction");
}

bool Env::gpu_idle() const {
  for (const auto& port : gpu)
    if (!port->idle()) return false;
  return true;
}

bool Env::wait_idle(Cycle limit) {
  return run_until([&] { return gpu_idle() && sop.idle() && apb.idle(); }, limit, "quiescence of the GPU ports");
}

Cycle Env::oldest_live() const {
  Cycle oldest = now;
  for (const auto& port : gpu) oldest = std::min(oldest, port->oldest_accept());
  oldest = std::min(oldest, sop.oldest_accept());
  return oldest;
}

int Env::finish(const std::string& test_name) {
  dut_->finish();
  const Figures& stats = model.figures;
  std::printf("checked: %" PRIu64 " read beats, %" PRIu64 " bytes, %" PRIu64 " releases, %" PRIu64
              " obligation bytes (%" PRIu64 " excused by a failed status), %" PRIu64 " error responses allowed\n",
              stats.loads_checked, stats.bytes_checked, stats.releases_checked, stats.obligation_bytes,
              stats.excused_bytes, stats.error_responses_allowed);
  std::printf("cycles: %" PRIu64 "\n", now);
  for (const auto& agent : home)
    if (agent->reads_beside_writes > 1)
      std::printf("a write met an unanswered read of its line %llu times in all\n",
                  static_cast<unsigned long long>(agent->reads_beside_writes));
  if (errors) {
    std::printf("FAIL %s: %d errors\n", test_name.c_str(), errors);
    return 1;
  }
  if (missed_target) {
    std::printf("FAIL %s: a target was missed\n", test_name.c_str());
    return 1;
  }
  std::printf("PASS %s\n", test_name.c_str());
  return 0;
}

}  // namespace tb
