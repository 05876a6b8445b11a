// Latency of system-scope atomics against what the same-line rule explains
#include "helpers.h"

namespace tb {

namespace {

// The bound we hold each atomic and read miss to, from its AW or AR
// handshake to its first R beat.
//
// A system-scope atomic to a clean line is one far atomic. The link sends
// nothing for a line while a write or far atomic to it is outstanding, so
// the far atomics of one line leave one round trip apart, and a dirty line
// adds its writeback ahead of them. Nothing else in the interface makes a
// far atomic wait: each one takes its own write tracker (128 per link), and
// the testbench's home returns the credit of every message as it takes it.
// So the j-th request of a line (j = 1 for the first) is answered within j
// round trips.
//
// A round trip is the home's 144 cycles from arrival to answer plus the
// bridge's own turnaround before the line's next request leaves. For a read
// miss the architecture counts 11 cycles of our own from the crossbar to
// the MSHR release; we allow 16 per round trip. Entry (port, crossbar,
// slice lookup, slice-to-link queue, send) and exit (link fill path, fill
// engine, response crossbar, R register) get 32 cycles together.
constexpr Cycle kHomeLatency = 144;
constexpr Cycle kTurnaround = 16;
constexpr Cycle kRoundTrip = kHomeLatency + kTurnaround;
constexpr Cycle kEntryExit = 32;

Cycle allowed(int requests_of_line) { return kEntryExit + static_cast<Cycle>(requests_of_line) * kRoundTrip; }

// Lines of one slice homed on one link, in different sets, so that they
// share one slice-to-link queue and never evict each other
std::vector<uint64_t> queue_lines(int count) {
  std::vector<uint64_t> lines;
  for (uint64_t line = 0xE00000; static_cast<int>(lines.size()) < count; ++line)
    if (line_slice(line) == 0 && home_link(line) == 0) lines.push_back(line);
  return lines;
}

struct Timed {
  TxnPtr txn;
  int position;  // requests of its line up to and including its own far atomic
  const char* what;
};

class Stream {
 public:
  explicit Stream(Env& env) : env_(env) {}

  // Every atomic gets its own AWID, so that AXI order never holds its R
  TxnPtr atomic(int port, uint64_t line, int position, const char* what) {
    TxnPtr txn = env_.atomic(port, line * kLineBytes + 8, kAtomAdd, 8, 0x100 + static_cast<uint64_t>(next_id_), 0, 1,
                             kScopeSystem, next_id_);
    next_id_ = (next_id_ + 1) & 0xFF;
    timed_.push_back({txn, position, what});
    return txn;
  }

  // A read miss of a line with nothing outstanding, one round trip
  TxnPtr load(int port, uint64_t line, const char* what) {
    TxnPtr txn = env_.load(port, line * kLineBytes, 64, 3, kScopeDevice, next_id_);
    next_id_ = (next_id_ + 1) & 0xFF;
    timed_.push_back({txn, 1, what});
    return txn;
  }

  void wait_accepted(const std::vector<TxnPtr>& txns) {
    env_.run_until(
        [&] {
          for (const TxnPtr& txn : txns)
            if (txn->accepted == kNever) return false;
          return true;
        },
        2000, "atomics accepted");
  }

  // Checks every atomic so far against its bound
  void check(const char* phase) {
    std::vector<TxnPtr> txns;
    for (const Timed& item : timed_) txns.push_back(item.txn);
    env_.wait_all(txns, 50000);
    Cycle worst = 0;
    Cycle worst_allowed = 0;
    for (const Timed& item : timed_) {
      const TxnPtr& txn = item.txn;
      expect_okay(env_, txn, item.what);
      if (txn->beats.empty()) continue;
      const Cycle latency = txn->beats[0].time - txn->accepted;
      const Cycle limit = allowed(item.position);
      if (latency > limit)
        env_.error("%s: %s (line %#" PRIx64 ", request %d of its line) took %" PRIu64 " cycles from AW or AR to R, bound %" PRIu64,
                   phase, item.what, txn->ax.addr / kLineBytes, item.position, latency, limit);
      if (latency * worst_allowed >= worst * limit) {
        worst = latency;
        worst_allowed = limit;
      }
    }
    env_.note("%s: worst request %" PRIu64 " cycles from AW or AR to R against a bound of %" PRIu64, phase, worst,
              worst_allowed);
    timed_.clear();
  }

 private:
  Env& env_;
  std::vector<Timed> timed_;
  int next_id_ = 0;
};

}  // namespace

// Each line's own requests only: chains of far atomics, and a writeback
// ahead of a far atomic, one dirty line at a time
TOP_TEST(top_atomic_latency_chains, 200000) {
  env.start();
  Stream stream(env);
  const std::vector<uint64_t> lines = queue_lines(8);

  // Chains of 1 to 4 atomics on four lines, issued round by round, each
  // line from its own port so that its atomics reach the link in AW order
  for (int round = 0; round < 4; ++round)
    for (int index = round; index < 4; ++index)
      stream.atomic(index % kPorts, lines[static_cast<size_t>(index)], round + 1, "atomic of a chain");
  stream.check("chains of 1 to 4");

  for (int index = 0; index < 4; ++index) {
    const uint64_t line = lines[static_cast<size_t>(4 + index)];
    env.wait(env.store(index % kPorts, line * kLineBytes, pattern(64, index), 2));
    stream.atomic(index % kPorts, line, 2, "atomic behind its line's writeback");
    stream.check("a dirty line");
  }
  full_flush(env);
}

// Far atomics and read misses of lines with nothing outstanding, queued in
// the same slice and link behind requests of other lines that must wait
TOP_TEST(top_atomic_latency_other_lines, 200000) {
  env.start();
  Stream stream(env);
  const std::vector<uint64_t> lines = queue_lines(18);

  // A chain of 8 atomics on one line, then one atomic on each of four other
  // lines and two loads. Those owe nothing to the chain.
  std::vector<TxnPtr> chain;
  for (int index = 0; index < 8; ++index)
    chain.push_back(stream.atomic(0, lines[0], index + 1, "atomic of the chain of 8"));
  stream.wait_accepted(chain);
  env.run(16);
  for (int index = 0; index < 4; ++index)
    stream.atomic((index + 1) % kPorts, lines[static_cast<size_t>(1 + index)], 1,
                  "atomic of a free line behind the chain");
  stream.load(1 % kPorts, lines[14], "read miss behind the chain");
  stream.load(0, lines[15], "read miss behind the chain");
  stream.check("free lines behind a chain of 8");

  // Dirty lines back to back: each writeback owes nothing to the far atomic
  // of the line before, which waits for that line's own writeback
  for (int index = 0; index < 4; ++index) {
    const uint64_t line = lines[static_cast<size_t>(5 + index)];
    env.wait(env.store(index % kPorts, line * kLineBytes, pattern(64, index), 2));
    stream.atomic(index % kPorts, line, 2, "atomic behind its line's writeback");
  }
  stream.check("dirty lines back to back");

  // A line written through 8 times: each write waits for the one before,
  // and the B of each returns before its write leaves
  std::vector<TxnPtr> throughs;
  for (int index = 0; index < 8; ++index)
    throughs.push_back(env.store(0, lines[9] * kLineBytes, pattern(64, 20 + index), 2, kScopeSystem, 0x80 + index));
  env.wait_all(throughs, 2000);
  env.run(16);
  for (int index = 0; index < 4; ++index)
    stream.atomic((index + 1) % kPorts, lines[static_cast<size_t>(10 + index)], 1,
                  "atomic of a free line behind 8 writes of one line");
  stream.load(1 % kPorts, lines[16], "read miss behind 8 writes of one line");
  stream.load(0, lines[17], "read miss behind 8 writes of one line");
  stream.check("free lines behind 8 writes of one line");
  full_flush(env);
}

}  // namespace tb
