// Directed atomics: every op and width, both scopes, in every state a line can be in
#include <map>
#include <set>

#include "helpers.h"

namespace tb {

namespace {

// Memory as the test expects it, kept apart from the reference model. A byte
// nobody wrote holds the home's initial value.
class Shadow {
 public:
  uint8_t get(uint64_t addr) const {
    auto found = bytes_.find(addr);
    return found == bytes_.end() ? initial_byte(addr) : found->second;
  }
  uint64_t value(uint64_t addr, int count) const {
    uint64_t value = 0;
    for (int index = count - 1; index >= 0; --index) value = (value << 8) | get(addr + static_cast<uint64_t>(index));
    return value;
  }
  void put(uint64_t addr, const std::vector<uint8_t>& data) {
    for (size_t index = 0; index < data.size(); ++index) bytes_[addr + index] = data[index];
  }
  void set_value(uint64_t addr, int count, uint64_t value) {
    for (int index = 0; index < count; ++index)
      bytes_[addr + static_cast<uint64_t>(index)] = static_cast<uint8_t>(value >> (8 * index));
  }
  void touch_line(uint64_t line) {
    for (int offset = 0; offset < kLineBytes; ++offset) {
      const uint64_t addr = line * kLineBytes + static_cast<uint64_t>(offset);
      bytes_.emplace(addr, initial_byte(addr));
    }
  }

  // Every expected byte against the socket images
  void check_home(Env& env, const char* what) const {
    int reported = 0;
    for (const auto& entry : bytes_) {
      const uint8_t held = env.home[static_cast<size_t>(home_link(entry.first >> 6))]->read_byte(entry.first);
      if (held != entry.second && reported++ < 8)
        env.error("%s: home byte %#" PRIx64 " holds %02x, expected %02x", what, entry.first, held, entry.second);
    }
  }
  void check_home_line(Env& env, uint64_t line, const char* what) const {
    for (int offset = 0; offset < kLineBytes; ++offset) {
      const uint64_t addr = line * kLineBytes + static_cast<uint64_t>(offset);
      const uint8_t held = env.home[static_cast<size_t>(home_link(line))]->read_byte(addr);
      if (held != get(addr)) {
        env.error("%s: home byte %#" PRIx64 " holds %02x, expected %02x", what, addr, held, get(addr));
        return;
      }
    }
  }

 private:
  std::map<uint64_t, uint8_t> bytes_;
};

struct AtomicCase {
  int op;
  int bytes;
};

std::vector<AtomicCase> every_atomic() {
  std::vector<AtomicCase> cases;
  for (int op = kAtomAdd; op <= kAtomCas; ++op)
    for (int bytes : {4, 8}) cases.push_back({op, bytes});
  return cases;
}

const char* op_name(int op) {
  static const char* const names[] = {"none", "ADD", "SMIN", "SMAX", "UMIN", "UMAX",
                                      "AND",  "OR",  "XOR",  "XCHG", "CAS"};
  return op >= 0 && op <= kAtomCas ? names[op] : "reserved";
}

// Place of the operand in its line: aligned to the transfer, clear of byte 0
uint64_t operand_offset(const AtomicCase& item) {
  if (item.op == kAtomCas) return 16;
  return item.bytes == 4 ? 20 : 40;
}

// Lines of one region, alternating sockets, in consecutive sets of each
// socket's 4 KiB pages so that they don't evict each other
uint64_t region_line(int region, int index) {
  const uint64_t base = 0xD40000 + static_cast<uint64_t>(region) * 0x4000;
  const uint64_t step = static_cast<uint64_t>(index / kLinks);
  return base + (step / 64) * 128 + static_cast<uint64_t>(index % kLinks) * 64 + step % 64;
}

// Operands that cross the sign bit on the first try and stay small on the
// second. A compare-swap compares wrong first and right second.
uint64_t operand_for(const AtomicCase& item, int attempt, uint64_t old_value) {
  if (item.op == kAtomCas) return attempt == 0 ? old_value ^ 0x10 : old_value;
  const uint64_t wide = attempt == 0 ? 0x8000000000000003ull : 0x10;
  const uint64_t narrow = attempt == 0 ? 0x80000003ull : 0x10;
  return (item.bytes == 8 ? wide : narrow) + static_cast<uint64_t>(item.op);
}

constexpr uint64_t kSwap = 0x1234567890ABCDEFull;

struct Issued {
  TxnPtr txn;
  AtomicCase item;
  uint64_t addr = 0;
  uint64_t operand = 0;
  uint64_t swap = 0;
  std::string what;
};

class Atomics {
 public:
  Atomics(Env& env, Shadow& shadow) : env_(env), shadow_(shadow) {}

  Issued issue(int port, uint64_t addr, const AtomicCase& item, uint64_t operand, int ctx, int scope,
               const std::string& what) {
    Issued issued;
    issued.item = item;
    issued.addr = addr;
    issued.operand = operand;
    issued.swap = item.op == kAtomCas ? kSwap : 0;
    issued.what = what;
    issued.txn = env_.atomic(port, addr, item.op, item.bytes, operand, issued.swap, ctx, scope, 64 + (next_id_++ % 64));
    return issued;
  }

  // The old value must be what the test expected, and the result goes into the shadow
  void finish(const Issued& issued) {
    const TxnPtr& txn = issued.txn;
    env_.wait(txn);
    expect_okay(env_, txn, issued.what.c_str());
    if (!txn->done || txn->bresp != kRespOkay) return;
    const uint64_t expected = shadow_.value(issued.addr, issued.item.bytes);
    if (!txn->atom_old_seen) {
      env_.error("%s: no old value returned", issued.what.c_str());
      return;
    }
    if (txn->atom_old != expected)
      env_.error("%s: old value %#" PRIx64 ", expected %#" PRIx64, issued.what.c_str(), txn->atom_old, expected);
    shadow_.set_value(issued.addr, issued.item.bytes,
                      atomic_result(issued.item.op, expected, issued.operand, issued.swap, issued.item.bytes));
    ++performed;
  }

  void run(int port, uint64_t addr, const AtomicCase& item, int attempt, int ctx, int scope, const char* where) {
    const uint64_t old_value = shadow_.value(addr, item.bytes);
    char what[160];
    std::snprintf(what, sizeof what, "%s %s %d-bit %s atomic at %#" PRIx64, where, op_name(item.op), item.bytes * 8,
                  scope == kScopeSystem ? "system" : "device", addr);
    finish(issue(port, addr, item, operand_for(item, attempt, old_value), ctx, scope, what));
  }

  // A refused atomic answers SLVERR on R and on B and changes nothing
  void refused(int port, uint64_t addr, const AtomicCase& item, int ctx, int scope, const char* what) {
    TxnPtr txn = env_.atomic(port, addr, item.op, item.bytes, 1, kSwap, ctx, scope, 64 + (next_id_++ % 64));
    env_.wait(txn);
    if (!txn->done) {
      env_.error("%s: the atomic did not complete", what);
      return;
    }
    const int rresp = txn->beats.empty() ? -1 : txn->beats[0].resp;
    if (rresp != kRespSlverr || txn->bresp != kRespSlverr)
      env_.error("%s: R response %d and B response %d, expected SLVERR on both", what, rresp, txn->bresp);
  }

  // A load returns what the shadow holds
  void check_load(int port, uint64_t line, int ctx, int scope, const char* what) {
    TxnPtr load = env_.load(port, line * kLineBytes, 64, ctx, scope);
    env_.wait(load);
    expect_okay(env_, load, what);
    if (!load->done || load->beats.size() < 2 || load->beats[0].resp != kRespOkay) return;
    for (int offset = 0; offset < kLineBytes; ++offset) {
      const uint8_t seen = load->beats[static_cast<size_t>(offset / kBeatBytes)].data[offset % kBeatBytes];
      const uint64_t addr = line * kLineBytes + static_cast<uint64_t>(offset);
      if (seen != shadow_.get(addr)) {
        env_.error("%s: load byte %#" PRIx64 " is %02x, expected %02x", what, addr, seen, shadow_.get(addr));
        return;
      }
    }
  }

  int performed = 0;

 private:
  Env& env_;
  Shadow& shadow_;
  int next_id_ = 0;
};

// Hand-worked results of the operation table, so that a slip in the shared
// arithmetic cannot hide behind itself
void check_arithmetic(Env& env) {
  struct Vector {
    int op, bytes;
    uint64_t old_value, operand, swap, result;
  };
  static const Vector vectors[] = {
      {kAtomAdd, 4, 0xFFFFFFFF, 2, 0, 0x1},
      {kAtomAdd, 8, 0xFFFFFFFFFFFFFFFFull, 1, 0, 0},
      {kAtomSmin, 4, 5, 0xFFFFFFFE, 0, 0xFFFFFFFE},
      {kAtomSmin, 8, 1, 0x8000000000000000ull, 0, 0x8000000000000000ull},
      {kAtomSmax, 4, 0xFFFFFFFE, 5, 0, 5},
      {kAtomSmax, 8, 0x8000000000000000ull, 0x7FFFFFFFFFFFFFFFull, 0, 0x7FFFFFFFFFFFFFFFull},
      {kAtomUmin, 4, 0xFFFFFFFE, 5, 0, 5},
      {kAtomUmax, 4, 5, 0xFFFFFFFE, 0, 0xFFFFFFFE},
      {kAtomUmax, 8, 0x8000000000000000ull, 0x7FFFFFFFFFFFFFFFull, 0, 0x8000000000000000ull},
      {kAtomAnd, 4, 0xF0F0, 0xFF00, 0, 0xF000},
      {kAtomOr, 8, 0xF0F0, 0x0F00, 0, 0xFFF0},
      {kAtomXor, 4, 0xFF, 0x0F, 0, 0xF0},
      {kAtomXchg, 8, 0x1111, 0x2222, 0, 0x2222},
      {kAtomCas, 4, 7, 7, 9, 9},
      {kAtomCas, 4, 7, 8, 9, 7},
      {kAtomCas, 8, 0x100000000ull, 0x100000000ull, 0xABCDEF0123ull, 0xABCDEF0123ull},
  };
  for (const Vector& vector : vectors) {
    const uint64_t result = atomic_result(vector.op, vector.old_value, vector.operand, vector.swap, vector.bytes);
    if (result != vector.result)
      env.error("testbench arithmetic: %s %d-bit of %#" PRIx64 " and %#" PRIx64 " gives %#" PRIx64 ", expected %#" PRIx64,
                op_name(vector.op), vector.bytes * 8, vector.old_value, vector.operand, result, vector.result);
  }
}

void hold_first_read(Env& env, uint64_t line, AnswerPlan::Kind kind, int extra_delay, bool& seen) {
  for (auto& agent : env.home)
    agent->plan_hook = [line, kind, extra_delay, &seen](const LinkMsg& msg, AnswerPlan& plan) {
      if (msg.op != kMsgRd || msg.line_addr != line || seen) return;
      plan.kind = kind;
      plan.extra_delay = extra_delay;
      seen = true;
    };
}

void clear_hooks(Env& env) {
  for (auto& agent : env.home) {
    agent->plan_hook = nullptr;
    agent->arrival_hook = nullptr;
  }
}

}  // namespace

// Every op and width at device and system scope, on a hit, a miss and a partly
// valid line, with old values and final home images from the test's own shadow
TOP_TEST(top_atomics_directed, 400000) {
  env.start();
  check_arithmetic(env);
  Shadow shadow;
  Atomics atomics(env, shadow);
  const std::vector<AtomicCase> cases = every_atomic();

  for (size_t index = 0; index < cases.size(); ++index) {
    const AtomicCase& item = cases[index];
    const int port = static_cast<int>(index) % kPorts;
    const int ctx = static_cast<int>(index) % kContexts;
    const int other = (ctx + 1) % kContexts;

    // Hit on a whole dirty line
    uint64_t line = region_line(0, static_cast<int>(index));
    std::vector<uint8_t> data = pattern(64, static_cast<int>(index));
    env.wait(env.store(port, line * kLineBytes, data, ctx));
    shadow.put(line * kLineBytes, data);
    for (int attempt = 0; attempt < 2; ++attempt)
      atomics.run((port + attempt) % kPorts, line * kLineBytes + operand_offset(item), item, attempt, ctx,
                  kScopeDevice, "hit");
    atomics.check_load((port + 1) % kPorts, line, other, kScopeDevice, "load after atomics on a hit");

    // Miss, then a hit on the clean line it fetched
    line = region_line(1, static_cast<int>(index));
    shadow.touch_line(line);
    for (int attempt = 0; attempt < 2; ++attempt)
      atomics.run(port, line * kLineBytes + operand_offset(item), item, attempt, ctx, kScopeDevice, "miss");

    // Partly valid line: the operand lies outside the dirty bytes
    line = region_line(2, static_cast<int>(index));
    shadow.touch_line(line);
    data = pattern(8, 40 + static_cast<int>(index));
    env.wait(env.store(port, line * kLineBytes, data, other));
    shadow.put(line * kLineBytes, data);
    atomics.run((port + 1) % kPorts, line * kLineBytes + operand_offset(item), item, 0, ctx, kScopeDevice,
                "partly valid");
    atomics.check_load(port, line, ctx, kScopeDevice, "load of a partly valid line after an atomic");

    // System scope on a line the cache does not hold, then on a line another
    // context dirtied, whose bytes go home first
    line = region_line(3, static_cast<int>(index));
    shadow.touch_line(line);
    for (int attempt = 0; attempt < 2; ++attempt)
      atomics.run(port, line * kLineBytes + operand_offset(item), item, attempt, ctx, kScopeSystem, "uncached");
    shadow.check_home_line(env, line, "home after far atomics");

    line = region_line(4, static_cast<int>(index));
    shadow.touch_line(line);
    data = pattern(64, 80 + static_cast<int>(index));
    env.wait(env.store((port + 1) % kPorts, line * kLineBytes, data, other));
    shadow.put(line * kLineBytes, data);
    atomics.run(port, line * kLineBytes + operand_offset(item), item, 0, ctx, kScopeSystem, "dirty line");
    shadow.check_home_line(env, line, "home after a far atomic to a dirty line");
    atomics.check_load((port + 1) % kPorts, line, other, kScopeDevice, "load after a far atomic to a dirty line");
  }
  env.note("%d atomics performed and checked", atomics.performed);
  full_flush(env);
  shadow.check_home(env, "after the final release");
}

// Atomics to a line whose fill is outstanding, and to lines whose fill or far
// atomic is refused
TOP_TEST(top_atomics_pending_and_poisoned, 200000) {
  env.start();
  Shadow shadow;
  Atomics atomics(env, shadow);

  // Device and system scope behind an outstanding fill
  for (int scope : {kScopeDevice, kScopeSystem}) {
    const uint64_t line = region_line(5, scope);
    shadow.touch_line(line);
    bool held = false;
    hold_first_read(env, line, AnswerPlan::kNormal, 600, held);
    TxnPtr load = env.load(0, line * kLineBytes, 64, 1);
    env.run_until([&] { return held; }, 2000, "the held fill request");
    const AtomicCase add{kAtomAdd, 8};
    atomics.run(kPorts - 1, line * kLineBytes + 8, add, 0, 2, scope, "behind a pending fill");
    const AtomicCase cas{kAtomCas, 4};
    atomics.run(1 % kPorts, line * kLineBytes + 32, cas, 1, 3, scope, "behind a pending fill");
    env.wait(load);
    expect_okay(env, load, "load that started the fill");
    atomics.check_load(0, line, 1, kScopeDevice, "load after atomics behind a pending fill");
    clear_hooks(env);
  }

  // A fill answered with poison refuses the atomic that missed, and a line
  // marked poisoned refuses later atomics
  const uint64_t poisoned = region_line(5, 2);
  bool seen = false;
  hold_first_read(env, poisoned, AnswerPlan::kPoison, 0, seen);
  atomics.refused(0, poisoned * kLineBytes + 8, {kAtomAdd, 8}, 1, kScopeDevice, "atomic whose fill was poisoned");
  if (!seen) env.error("the atomic on a poisoned line sent no read");
  atomics.refused(kPorts - 1, poisoned * kLineBytes + 16, {kAtomXor, 4}, 2, kScopeDevice,
                  "atomic to a line marked poisoned");
  clear_hooks(env);

  // A far atomic answered with ERR
  const uint64_t refused = region_line(5, 3);
  shadow.touch_line(refused);
  for (auto& agent : env.home)
    agent->plan_hook = [refused](const LinkMsg& msg, AnswerPlan& plan) {
      if (msg.op == kMsgAtom && msg.line_addr == refused) plan.kind = AnswerPlan::kErr;
    };
  atomics.refused(0, refused * kLineBytes + 24, {kAtomUmax, 4}, 4, kScopeSystem, "far atomic answered ERR");
  clear_hooks(env);
  shadow.check_home_line(env, refused, "home after a refused far atomic");
  full_flush(env);
  shadow.check_home(env, "after the final release");
}

// Atomics racing a release pass of their own context and of another, and
// racing acquires
TOP_TEST(top_atomics_races, 400000) {
  env.start();
  Shadow shadow;
  Atomics atomics(env, shadow);

  // Dirty lines of ctx 3, released while atomics hit them
  constexpr int kLines = 96;
  std::vector<TxnPtr> stores;
  for (int index = 0; index < kLines; ++index) {
    const uint64_t line = region_line(6, index);
    const std::vector<uint8_t> data = pattern(64, index);
    stores.push_back(env.store(index % kPorts, line * kLineBytes, data, 3));
    shadow.put(line * kLineBytes, data);
  }
  env.wait_all(stores);
  int writes = 0;
  for (auto& agent : env.home)
    agent->arrival_hook = [&writes](const LinkMsg& msg) {
      if (msg.op == kMsgWr) ++writes;
    };
  SopPtr first = env.release(3);
  env.run_until([&] { return writes >= kLines / 3; }, 20000, "a third of the pass");
  std::vector<Issued> racing;
  for (int index = 0; index < 24; ++index) {
    const uint64_t line = region_line(6, index * 4);
    const AtomicCase item{index % 2 ? kAtomAdd : kAtomCas, 8};
    const uint64_t addr = line * kLineBytes + 16;
    racing.push_back(atomics.issue(index % kPorts, addr, item, operand_for(item, 1, shadow.value(addr, 8)), 3,
                                   kScopeDevice, "device atomic racing a release of its context"));
  }
  for (int index = 0; index < 8; ++index) {
    const uint64_t addr = region_line(6, index * 4 + 1) * kLineBytes + 36;
    racing.push_back(atomics.issue(index % kPorts, addr, {kAtomXor, 4}, 0x5A5A0000u + static_cast<uint64_t>(index), 5,
                                   kScopeSystem, "far atomic racing a release of another context"));
  }
  for (const Issued& issued : racing) atomics.finish(issued);
  env.wait(first, 50000);
  expect_status(env, first, kStatusOk, "release raced by atomics");
  SopPtr second = env.release(3);
  env.wait(second, 50000);
  expect_status(env, second, kStatusOk, "release after the racing atomics");
  for (int index = 0; index < kLines; ++index)
    shadow.check_home_line(env, region_line(6, index), "home after the second release");
  clear_hooks(env);

  // An acquire completed before the atomic: the old value is the CPU's
  const uint64_t stale = region_line(7, 0);
  shadow.touch_line(stale);
  env.wait(env.load(0, stale * kLineBytes, 64, 4));
  const std::vector<uint8_t> cpu_bytes = pattern(16, 77);
  env.cpu.write(stale * kLineBytes + 16, cpu_bytes);
  shadow.put(stale * kLineBytes + 16, cpu_bytes);
  env.wait(env.acquire(4));
  atomics.run(1 % kPorts, stale * kLineBytes + 16, {kAtomAdd, 8}, 1, 4, kScopeDevice, "after an acquire");
  atomics.run(0, stale * kLineBytes + 24, {kAtomCas, 4}, 1, 4, kScopeDevice, "after an acquire");

  // An atomic's dirty bytes survive later acquires
  for (int round = 0; round < 3; ++round) env.wait(env.acquire(round));
  atomics.check_load(kPorts - 1, stale, 6, kScopeDevice, "load after acquires that followed atomics");

  // Atomic and acquire together: the old value is the home's before or after
  // the CPU write
  const uint64_t racy = region_line(7, 1);
  env.wait(env.load(0, racy * kLineBytes, 64, 4));
  const uint64_t addr = racy * kLineBytes + 8;
  const uint64_t before = shadow.value(addr, 8);
  env.cpu.write(addr, pattern(8, 91));
  shadow.put(addr, pattern(8, 91));
  const uint64_t after = shadow.value(addr, 8);
  SopPtr acquire = env.acquire(4);
  TxnPtr txn = env.atomic(1 % kPorts, addr, kAtomAdd, 8, 3, 0, 4, kScopeDevice, 99);
  env.wait(txn);
  env.wait(acquire);
  expect_okay(env, txn, "atomic beside an acquire");
  if (txn->atom_old_seen) {
    if (txn->atom_old != before && txn->atom_old != after)
      env.error("atomic beside an acquire: old value %#" PRIx64 ", expected %#" PRIx64 " or %#" PRIx64, txn->atom_old,
                before, after);
    shadow.set_value(addr, 8, txn->atom_old + 3);
  }
  full_flush(env);
  shadow.check_home(env, "after the final release");
}

// Concurrent ADDs to one location from every port: they run one at a time,
// so their old values chain from the value before them, each the previous
// one plus its operand, and no update is lost. Device scope, system scope,
// then both mixed.
TOP_TEST(top_atomics_one_location, 200000) {
  env.start();
  Shadow shadow;
  Atomics atomics(env, shadow);
  const int count = 6 * kPorts;
  for (int mix = 0; mix < 3; ++mix) {
    const uint64_t line = region_line(11, mix);
    const uint64_t addr = line * kLineBytes + 24;
    shadow.touch_line(line);
    if (mix != 1) {
      const std::vector<uint8_t> data = pattern(64, mix);
      env.wait(env.store(0, line * kLineBytes, data, 1));
      shadow.put(line * kLineBytes, data);
    }
    const uint64_t before = shadow.value(addr, 8);
    std::vector<TxnPtr> txns;
    std::vector<uint64_t> operands;
    for (int index = 0; index < count; ++index) {
      const int scope = mix == 0 ? kScopeDevice : mix == 1 ? kScopeSystem : index % 2 ? kScopeSystem : kScopeDevice;
      operands.push_back(0x100000001ull * static_cast<uint64_t>(index + 1) + (static_cast<uint64_t>(index) << 40));
      txns.push_back(env.atomic(index % kPorts, addr, kAtomAdd, 8, operands.back(), 0, index % kContexts, scope,
                                64 + index));
    }
    env.wait_all(txns);
    std::map<uint64_t, int> by_old;
    uint64_t total = before;
    bool complete = true;
    for (int index = 0; index < count; ++index) {
      const TxnPtr& txn = txns[static_cast<size_t>(index)];
      expect_okay(env, txn, "atomic to one location");
      if (!txn->atom_old_seen) {
        complete = false;
        continue;
      }
      if (by_old.count(txn->atom_old))
        env.error("mix %d: two atomics returned the same old value %#" PRIx64, mix, txn->atom_old);
      by_old[txn->atom_old] = index;
      total += operands[static_cast<size_t>(index)];
    }
    uint64_t value = before;
    int chained = 0;
    while (complete && chained < count) {
      auto found = by_old.find(value);
      if (found == by_old.end()) {
        env.error("mix %d: after %d atomics the location held %#" PRIx64 ", and no atomic returned it as its old value",
                  mix, chained, value);
        break;
      }
      value += operands[static_cast<size_t>(found->second)];
      by_old.erase(found);
      ++chained;
    }
    shadow.set_value(addr, 8, total);
    atomics.check_load(kPorts - 1, line, 2, kScopeDevice, "load after atomics to one location");
  }
  full_flush(env);
  shadow.check_home(env, "after the final release");
}

// A far atomic whose writeback fails is not sent and answers SLVERR, and the
// next release of the context reports the failure. The writeback is refused
// with ERR, answered past the timeout, and left to expire behind full trackers.
TOP_TEST(top_far_atomic_failed_writeback, 400000) {
  env.start();
  Shadow shadow;
  Atomics atomics(env, shadow);
  int atoms_sent = 0;
  uint64_t watched = 0;
  auto watch = [&] {
    for (auto& agent : env.home)
      agent->arrival_hook = [&atoms_sent, &watched](const LinkMsg& msg) {
        if (msg.op == kMsgAtom && msg.line_addr == watched) ++atoms_sent;
      };
  };

  struct Variant {
    const char* name;
    int status;
  };
  const Variant variants[] = {{"writeback answered ERR", kStatusLinkErr},
                              {"writeback answered past the timeout", kStatusTimeout},
                              {"writeback expired behind full trackers", kStatusTimeout}};
  for (int variant = 0; variant < 3; ++variant) {
    const int link = variant % kLinks;
    const uint64_t line = region_line(8, variant * kLinks + link);
    watched = line;
    atoms_sent = 0;
    watch();

    if (variant == 2) {
      // Every write tracker of the link held by writes answered late, for
      // longer than the writes queued behind them and then the writeback
      // take to expire
      std::vector<TxnPtr> stores;
      for (int index = 0; index < 160; ++index)
        stores.push_back(env.store(index % kPorts, region_line(9, index * kLinks + link) * kLineBytes,
                                   pattern(64, index), 6));
      env.wait_all(stores);
      for (auto& agent : env.home)
        agent->plan_hook = [](const LinkMsg& msg, AnswerPlan& plan) {
          if (msg.op == kMsgWr && msg.ctx == 6) plan.extra_delay = 14000;
        };
      // Every write tracker of the link carries one of these writes
      std::set<int> held;
      for (auto& agent : env.home)
        agent->arrival_hook = [&held, &atoms_sent, &watched, link](const LinkMsg& msg) {
          if (msg.op == kMsgWr && msg.ctx == 6 && home_link(msg.line_addr) == link) held.insert(msg.tag);
          if (msg.op == kMsgAtom && msg.line_addr == watched) ++atoms_sent;
        };
      SopPtr hold = env.release(6);
      env.run_until([&] { return held.size() >= 128; }, 20000, "every write tracker of the link held");
      env.wait(env.store(0, line * kLineBytes, pattern(32, 3), 1));
      atomics.refused(1 % kPorts, line * kLineBytes + 40, {kAtomAdd, 8}, 1, kScopeSystem, variants[variant].name);
      env.wait(hold, 50000);
      expect_status(env, hold, kStatusTimeout, "release whose writes were answered late");
    } else {
      for (auto& agent : env.home)
        agent->plan_hook = [line, variant](const LinkMsg& msg, AnswerPlan& plan) {
          if (msg.op != kMsgWr || msg.line_addr != line) return;
          if (variant == 0) {
            plan.kind = AnswerPlan::kErr;
            plan.apply = false;
          } else {
            plan.extra_delay = 7000;
          }
        };
      env.wait(env.store(0, line * kLineBytes, pattern(32, 3), 1));
      atomics.refused(1 % kPorts, line * kLineBytes + 40, {kAtomAdd, 8}, 1, kScopeSystem, variants[variant].name);
    }
    if (atoms_sent) env.error("%s: the far atomic was sent", variants[variant].name);
    SopPtr release = env.release(1);
    env.wait(release, 50000);
    expect_status(env, release, variants[variant].status, variants[variant].name);
    env.wait_idle(50000);
    env.run(8000);
    clear_hooks(env);
  }
  full_flush(env);
}

// Secondary reads of a held fill leave compare, so acquires that wait on the
// scrub still complete while the fill is outstanding
TOP_TEST(top_secondary_reads_scrub, 400000) {
  env.start();
  const uint64_t line = region_line(10, 0);
  bool held = false;
  // Held for as long as the reset TIMEOUT allows without the read expiring
  constexpr int kHold = 3700;
  hold_first_read(env, line, AnswerPlan::kNormal, kHold, held);
  Cycle requested = kNever;
  for (auto& agent : env.home)
    agent->arrival_hook = [&requested, &env, line](const LinkMsg& msg) {
      if (msg.op == kMsgRd && msg.line_addr == line && requested == kNever) requested = env.now;
    };
  TxnPtr first = env.load(0, line * kLineBytes, 64, 1);
  env.run_until([&] { return held; }, 2000, "the held fill request");
  std::vector<TxnPtr> loads = {first};
  for (int port = 1; port < std::max(3, kPorts); ++port)
    loads.push_back(env.load(port % kPorts, line * kLineBytes, 64, 1 + port, kScopeDevice, 20 + port));
  std::vector<SopPtr> acquires;
  for (int index = 0; index < 20; ++index) acquires.push_back(env.acquire(index % kContexts));
  env.wait_all(loads, 20000);
  for (const SopPtr& acquire : acquires) env.wait(acquire, 20000);
  const Cycle answered = requested + 144 + kHold;
  int during = 0;
  for (int index = 0; index < 15; ++index)
    if (acquires[static_cast<size_t>(index)]->done && acquires[static_cast<size_t>(index)]->completed < answered)
      ++during;
  env.note("%d of the first 15 acquires completed while the fill was held", during);
  if (during < 15) env.error("only %d of the first 15 acquires completed while the fill was held", during);
  for (const TxnPtr& load : loads) expect_okay(env, load, "load of the held line");
  full_flush(env);
}

}  // namespace tb
