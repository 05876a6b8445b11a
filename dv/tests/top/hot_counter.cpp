// A system-scope counter that every port increments, beside a release and read misses
#include <algorithm>
#include <cinttypes>
#include <set>
#include <string>

#include "perf.h"

namespace tb {

namespace {

constexpr uint64_t kCounterLine = 0x2000041;
constexpr int kCounterOffset = 8;
constexpr int kCounterCtx = 2;
constexpr int kAtomicsPerPort = 3;  // outstanding at once
constexpr int kAtomicIdBase = 0xF8;  // eight IDs per port, drawn at random
constexpr int kReadIdCount = 0xF8;  // the loads keep below the atomics' IDs
constexpr int kReadsPerLink = 3000;

uint64_t home_counter(Env& env, uint64_t line = kCounterLine) {
  const uint64_t addr = line * kLineBytes + kCounterOffset;
  uint64_t value = 0;
  for (int index = 0; index < 8; ++index)
    value |= static_cast<uint64_t>(env.home[static_cast<size_t>(home_link(line))]->read_byte(addr + index))
             << (8 * index);
  return value;
}

// Fresh lines in one block of consecutive lines, in random order. Beside the
// owner's two lines per set, a set then receives at most six of them, so
// the fills never evict a dirty line and the release's line count stays
// exact.
std::vector<uint64_t> fresh_block(Env& env, int count) {
  std::vector<uint64_t> lines;
  for (int index = 0; index < count; ++index) lines.push_back(0x4000000 + static_cast<uint64_t>(index));
  env.rng.shuffle(lines);
  return lines;
}

// Every port keeps kAtomicsPerPort system-scope ADDs of 1 to one location
// outstanding while `running` is set
class Counter {
 public:
  explicit Counter(Env& env, uint64_t line = kCounterLine)
      : env_(env), line_(line), per_port_(static_cast<size_t>(kPorts)) {}

  bool running = false;

  void tick() {
    if (!running) return;
    for (int port = 0; port < kPorts; ++port) {
      auto& open = per_port_[static_cast<size_t>(port)];
      open.erase(std::remove_if(open.begin(), open.end(), [](const TxnPtr& txn) { return txn->done || txn->abandoned; }),
                 open.end());
      while (static_cast<int>(open.size()) < kAtomicsPerPort) {
        const int id = kAtomicIdBase + static_cast<int>(env_.rng.below(8));
        TxnPtr txn = env_.atomic(port, line_ * kLineBytes + kCounterOffset, kAtomAdd, 8, 1, 0, kCounterCtx,
                                 kScopeSystem, id);
        open.push_back(txn);
        all.push_back(txn);
      }
    }
  }

  std::vector<TxnPtr> all;

 private:
  Env& env_;
  uint64_t line_;
  std::vector<std::vector<TxnPtr>> per_port_;
};

// Every old value once, and the home's final value is the count
void check_counter(Env& env, Counter& counter, uint64_t initial, uint64_t line) {
  env.wait_all(counter.all, 10000);
  std::vector<uint64_t> old_values;
  for (const TxnPtr& txn : counter.all) {
    expect_okay(env, txn, "an increment of the counter");
    if (txn->atom_old_seen) old_values.push_back(txn->atom_old - initial);
  }
  std::sort(old_values.begin(), old_values.end());
  for (size_t index = 0; index < old_values.size(); ++index)
    if (old_values[index] != index) {
      env.error("the %zu-th smallest old value of the counter is the start plus %" PRIu64 ", expected plus %zu", index,
                old_values[index], index);
      break;
    }
  const uint64_t final_value = home_counter(env, line);
  if (final_value - initial != counter.all.size())
    env.error("the home holds the counter at the start plus %" PRIu64 " after %zu increments", final_value - initial,
              counter.all.size());
}

void hot_counter(Env& env, bool with_counter) {
  env.start();
  const int lines = own_quarter(env, 1, 0);
  for (auto& port : env.gpu) port->config.max_outstanding = 128;
  for (auto& agent : env.home) {
    agent->record_times = true;
    agent->clear_activity();
  }
  const uint64_t initial = home_counter(env);
  Counter counter(env);
  env.per_cycle.push_back([&counter] { counter.tick(); });
  counter.running = with_counter;

  // Read misses first, and the release once they run at full rate
  const int reads = kReadsPerLink * kLinks;
  const std::vector<TxnPtr> loads =
      issue_read_misses(env, ReadIds::kNew, reads, kReadIdCount, fresh_block(env, reads));
  env.run_until(
      [&] {
        uint64_t arrived = 0;
        for (auto& agent : env.home) arrived += agent->activity.rd;
        return arrived >= static_cast<uint64_t>(reads / 5);
      },
      20000, "a fifth of the read misses at the homes");
  SopPtr release = env.release(1);
  env.wait(release, 20000);
  expect_status(env, release, kStatusOk, "the release beside the read misses");
  if (release->done && release->cmpl.lines != lines)
    env.error("the release reported %d lines, and the context owned %d", release->cmpl.lines, lines);
  const double busy = release_write_busy(env);
  std::vector<Cycle> from;
  std::vector<Cycle> to;
  for (auto& agent : env.home) {
    from.push_back(agent->activity.first_masked_write);
    to.push_back(agent->activity.last_masked_write);
  }
  // The run's patience, several times what the run without the counter needs
  env.wait_all(loads, 20000);
  int unfinished = 0;
  for (const TxnPtr& load : loads) unfinished += !load->done;
  if (unfinished)
    env.error("%d of %d read misses did not complete within 20,000 cycles of the release's completion", unfinished,
              reads);
  const double read_rate = read_miss_throughput(env, from, to);

  counter.running = false;
  check_counter(env, counter, initial, kCounterLine);
  if (with_counter && counter.all.empty()) env.error("no increment of the counter was issued");
  env.note("%zu increments of the counter, %zu read misses, release of %d lines", counter.all.size(), loads.size(), lines);

  // For comparison between the runs with and without the counter
  const char* run = with_counter ? "with the hot counter" : "without the hot counter";
  const std::string busy_name = std::string("release write channel busy beside read misses, ") + run;
  const std::string read_name = std::string("read-miss throughput per link while the release runs, ") + run;
  env.measured(busy_name.c_str(), busy, "% of cycles");
  env.measured(read_name.c_str(), read_rate, "% of 64 B per cycle");
  full_flush(env);
}

}  // namespace

TOP_TEST(top_hot_counter, 120000) { hot_counter(env, true); }

TOP_TEST(top_hot_counter_baseline, 120000) { hot_counter(env, false); }

namespace {

constexpr uint64_t kReleasedBase = 0xE00000;
constexpr int kReleasedLines = 2048;
constexpr int kReleasedCtx = 5;
constexpr uint64_t kHotLine = 0x3400000;
constexpr uint64_t kMissBase = 0x3600000;
constexpr uint64_t kMissSpan = 0x100000;
constexpr int kMissCtx = 1;
constexpr int kMissPermille = 300;
constexpr int kPortLimit = 12;  // requests outstanding per port, counter included
constexpr Cycle kStreamCycles = 20000;

// Device-scope one-line loads of new random lines, each port with
// probability 0.3 per cycle while it has fewer than 12 requests open
class MissStream {
 public:
  explicit MissStream(Env& env) : env_(env), next_id_(kPorts, 0) {}

  bool running = false;

  void tick() {
    if (!running) return;
    for (int port = 0; port < kPorts; ++port) {
      const GpuPort& gpu = *env_.gpu[static_cast<size_t>(port)];
      if (gpu.outstanding() + gpu.queued() >= kPortLimit || !env_.rng.permille(kMissPermille)) continue;
      uint64_t line;
      do {
        line = kMissBase + env_.rng.below(kMissSpan);
      } while (!used_.insert(line).second);
      int& id = next_id_[static_cast<size_t>(port)];
      all.push_back(env_.load(port, line * kLineBytes, kLineBytes, kMissCtx, kScopeDevice, id));
      id = (id + 1) % kReadIdCount;
    }
  }

  std::vector<TxnPtr> all;

 private:
  Env& env_;
  std::set<uint64_t> used_;
  std::vector<int> next_id_;
};

// One stream from reset: ctx 5 stores its 2,048 lines, and its release runs
// beside the counter and the read misses, which start in the cycle after the
// release's acceptance and stop at its completion
double release_beside_stream(Env& env, uint64_t seed) {
  env.start();
  env.rng = Random(seed);
  for (auto& port : env.gpu) port->config.max_outstanding = 64;
  std::vector<TxnPtr> stores;
  for (int index = 0; index < kReleasedLines; ++index)
    stores.push_back(env.store(index % kPorts, (kReleasedBase + static_cast<uint64_t>(index)) * kLineBytes,
                               pattern(kLineBytes, index), kReleasedCtx, kScopeDevice, index % 64));
  env.wait_all(stores, 100000);
  env.wait_idle();
  env.run(200);
  for (auto& port : env.gpu) port->config.max_outstanding = 128;
  for (auto& agent : env.home) agent->clear_activity();

  const uint64_t initial = home_counter(env, kHotLine);
  Counter counter(env, kHotLine);
  MissStream misses(env);
  SopPtr release = env.release(kReleasedCtx);
  const size_t hooks = env.per_cycle.size();
  env.per_cycle.push_back([&] {
    const bool open = release->accepted != kNever && !release->done && !release->abandoned;
    counter.running = open;
    misses.running = open;
  });
  env.per_cycle.push_back([&counter] { counter.tick(); });
  env.per_cycle.push_back([&misses] { misses.tick(); });
  env.wait(release, kStreamCycles);
  expect_status(env, release, kStatusOk, "the release beside the counter and the read misses");
  if (release->done && release->cmpl.lines != kReleasedLines)
    env.error("stream %" PRIu64 ": the release reported %d lines, and the context owned %d", seed, release->cmpl.lines,
              kReleasedLines);
  const double busy = release_write_busy(env);
  counter.running = false;
  misses.running = false;
  env.wait_all(misses.all, kStreamCycles);
  for (const TxnPtr& load : misses.all) expect_okay(env, load, "a read miss beside the release");
  check_counter(env, counter, initial, kHotLine);
  if (counter.all.empty() || misses.all.empty())
    env.error("stream %" PRIu64 ": %zu increments and %zu read misses, the release ran alone", seed, counter.all.size(),
              misses.all.size());
  env.per_cycle.resize(hooks);
  env.note("stream %" PRIu64 ": weaker link busy %.2f%%, release completed %" PRIu64 " cycles after acceptance, %zu "
           "increments, %zu read misses",
           seed, busy, release->done ? op_latency(release) : 0, counter.all.size(), misses.all.size());
  return busy;
}

}  // namespace

// A release of 2,048 consecutive lines beside a counter that every port
// increments at system scope and random read misses. Stream s is drawn from
// seed s, from reset. +seed= gives the first stream and +streams= the count
// (4 by default), and the figure is the worst stream's.
TOP_TEST(top_release_beside_counter, kStreamCycles) {
  const uint64_t first = env.plusarg("+seed=", 1);
  const uint64_t count = std::max<uint64_t>(env.plusarg("+streams=", 4), 1);
  env.cycle_limit = std::max(env.cycle_limit, count * kStreamCycles);
  const WorstRun worst =
      worst_over_seeds(first, count, [&env](uint64_t seed) { return release_beside_stream(env, seed); });
  env.note("worst of %" PRIu64 " streams: stream %" PRIu64, count, worst.seed);
  std::string figure = "release write channel busy beside a hot counter and read misses";
  if (count > 1) figure += ", worst of " + std::to_string(count) + " streams";
  env.figure(figure.c_str(), worst.figure, "% of cycles", ">= 83%", worst.figure >= 83.0);
  full_flush(env);
}

}  // namespace tb
