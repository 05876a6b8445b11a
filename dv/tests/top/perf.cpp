// Measurements of the targets
#include "perf.h"

#include <algorithm>
#include <set>
#include <string>

namespace tb {

// Hit latency, AR handshake to first R beat
TOP_TEST(top_perf_hit_latency, 200000) {
  env.start();
  std::vector<uint64_t> clean;
  std::vector<uint64_t> dirty;
  for (int port = 0; port < kPorts; ++port) {
    clean.push_back(0xD00000 + static_cast<uint64_t>(port) * 67);
    dirty.push_back(0xD10000 + static_cast<uint64_t>(port) * 67);
    env.wait(env.load(port, clean.back() * kLineBytes, 64, 1));
    env.wait(env.store(port, dirty.back() * kLineBytes, pattern(64, port), 1));
  }
  for (auto& port : env.gpu) port->record_latency = true;
  // One hit at a time, whole lines, narrow and unaligned
  for (int round = 0; round < 12; ++round)
    for (int port = 0; port < kPorts; ++port) {
      const uint64_t line = (round % 2 ? dirty : clean)[static_cast<size_t>(port)];
      const int offset = (round % 3) * 13;
      env.wait(env.load(port, line * kLineBytes + static_cast<uint64_t>(offset), round % 3 ? 7 : 64, 1));
      env.run(4);
    }
  Cycle worst = 0;
  uint64_t count = 0;
  for (auto& port : env.gpu) {
    for (const auto& record : port->read_latencies) worst = std::max(worst, record.first_beat - record.ar_accept);
    count += port->read_latencies.size();
    port->read_latencies.clear();
  }
  env.figure("hit to first read beat", static_cast<double>(worst), "cycles", "<= 8", worst <= kHitLatencyLimit);
  env.note("%llu hits measured one at a time", static_cast<unsigned long long>(count));

  // Every port at once, for information
  std::vector<TxnPtr> loads;
  for (int round = 0; round < 8; ++round)
    for (int port = 0; port < kPorts; ++port)
      loads.push_back(env.load(port, clean[static_cast<size_t>(port)] * kLineBytes, 64, 1, kScopeDevice, round));
  env.wait_all(loads);
  Cycle busy = 0;
  for (auto& port : env.gpu)
    for (const auto& record : port->read_latencies) busy = std::max(busy, record.first_beat - record.ar_accept);
  env.note("hit latency with every port loading at once: worst %llu cycles", static_cast<unsigned long long>(busy));
  full_flush(env);
}

// A release with nothing dirty and nothing in flight
TOP_TEST(top_perf_empty_release, 200000) {
  env.start();
  Cycle worst = 0;
  auto measure = [&](const SopPtr& op) {
    env.wait(op);
    worst = std::max(worst, op_latency(op));
  };
  for (int ctx = 0; ctx < kContexts; ++ctx) measure(env.release(ctx));
  measure(env.release(0, true));

  // After lines were dirtied and written back
  std::vector<TxnPtr> stores;
  for (int index = 0; index < 64; ++index)
    stores.push_back(env.store(index % kPorts, (0xD20000 + static_cast<uint64_t>(index) * 17) * kLineBytes, pattern(64, index), 1));
  env.wait_all(stores);
  env.wait(env.release(1));
  env.run(50);
  measure(env.release(1));
  measure(env.release(2));
  env.wait(env.acquire(1));
  measure(env.release(1));
  env.figure("empty release", static_cast<double>(worst), "cycles", "<= 24", worst <= kEmptyReleaseLimit);
  full_flush(env);
}

// A context owning a quarter of the cache's frames, two lines per set, split
// between the links by the 4 KiB interleave. Other contexts may fill more ways
// of the same sets.
int own_quarter(Env& env, int ctx, int other_contexts) {
  const int lines = kSlices * kFramesPerSlice / 4;
  for (auto& port : env.gpu) port->config.max_outstanding = 64;
  std::vector<TxnPtr> stores;
  for (int owner = ctx; owner <= ctx + other_contexts; ++owner) {
    const uint64_t base = 0x1000000 + static_cast<uint64_t>(owner) * 0x100000;
    for (int index = 0; index < lines; ++index)
      stores.push_back(env.store(index % kPorts, (base + static_cast<uint64_t>(index)) * kLineBytes, pattern(64, index),
                                 owner, kScopeDevice, index % 64));
  }
  env.wait_all(stores, 200000);
  env.wait_idle();
  env.run(200);
  return lines;
}

double release_write_busy(Env& env) {
  double worst = 100.0;
  for (int link = 0; link < kLinks; ++link) {
    const auto& activity = env.home[static_cast<size_t>(link)]->activity;
    if (activity.masked_writes == 0) {
      env.error("no write reached link %d", link);
      continue;
    }
    const double span = static_cast<double>(activity.last_masked_write - activity.first_masked_write + 1);
    const double busy = 100.0 * static_cast<double>(activity.masked_writes) / span;
    env.note("link %d: %llu writes in %.0f cycles", link, static_cast<unsigned long long>(activity.masked_writes), span);
    worst = std::min(worst, busy);
  }
  return worst;
}

namespace {

void release_busy(Env& env, int other_contexts) {
  env.start();
  const int lines = own_quarter(env, 1, other_contexts);
  for (auto& agent : env.home) agent->clear_activity();
  SopPtr release = env.release(1);
  env.wait(release, 100000);
  expect_status(env, release, kStatusOk, "the measured release");
  if (release->done && release->cmpl.lines != lines)
    env.error("the release reported %d lines, and the context owned %d", release->cmpl.lines, lines);
  const double worst = release_write_busy(env);
  const std::string name =
      other_contexts ? "release write channel busy, other contexts' lines mixed in" : "release write channel busy";
  env.figure(name.c_str(), worst, "% of cycles", ">= 85%", worst >= 85.0);
  full_flush(env);
}

}  // namespace

TOP_TEST(top_perf_release_busy, 400000) { release_busy(env, 0); }

TOP_TEST(top_perf_release_busy_mixed, 600000) { release_busy(env, 2); }

namespace {

constexpr int kPlacementWays = 6;
constexpr Cycle kPlacementCycles = 150000;

// A quarter of the cache's frames at random lines of 0x4000000 to 0x4FFFFFF,
// half on each socket of the default interleave and at most six per set
std::vector<uint64_t> random_quarter(uint64_t seed) {
  const int count = kSlices * kFramesPerSlice / 4;
  const int interleave_bit = AddressMap().interleave_bit;
  // The set index is the nine line bits above the slice bit, or the lowest
  // nine when there is one slice
  const int set_shift = kSlices > 1 ? 1 : 0;
  Random rng(seed);
  std::set<uint64_t> used;
  std::vector<int> per_set(static_cast<size_t>(kSlices * kSets), 0);
  int per_socket[2] = {};
  std::vector<uint64_t> lines;
  while (static_cast<int>(lines.size()) < count) {
    const uint64_t line = 0x4000000 + rng.below(uint64_t{1} << 24);
    const int socket = static_cast<int>((line >> interleave_bit) & 1);
    const size_t set = static_cast<size_t>(line_slice(line) * kSets + static_cast<int>((line >> set_shift) % kSets));
    if (per_socket[socket] == count / 2 || per_set[set] == kPlacementWays || !used.insert(line).second) continue;
    ++per_socket[socket];
    ++per_set[set];
    lines.push_back(line);
  }
  return lines;
}

// One placement from reset: the stores of ctx 6, then its release alone
double release_placement(Env& env, uint64_t seed) {
  constexpr int kCtx = 6;
  env.start();
  const Cycle begin = env.now;
  const std::vector<uint64_t> lines = random_quarter(seed);
  for (auto& port : env.gpu) port->config.max_outstanding = 64;
  std::vector<TxnPtr> stores;
  for (size_t index = 0; index < lines.size(); ++index) {
    const int serial = static_cast<int>(index);
    stores.push_back(env.store(serial % kPorts, lines[index] * kLineBytes, pattern(64, serial), kCtx, kScopeDevice,
                               serial % 64));
  }
  env.wait_all(stores, 100000);
  env.wait_idle();
  env.run(200);

  for (auto& agent : env.home) agent->clear_activity();
  SopPtr release = env.release(kCtx);
  env.wait(release, 50000);
  expect_status(env, release, kStatusOk, "the measured release");
  if (release->done && release->cmpl.lines != static_cast<int>(lines.size()))
    env.error("placement %llu: the release reported %d lines, and the context owned %zu",
              static_cast<unsigned long long>(seed), release->cmpl.lines, lines.size());
  const double busy = release_write_busy(env);
  env.note("placement %llu: weaker link busy %.2f%%, %llu cycles from link-up", static_cast<unsigned long long>(seed),
           busy, static_cast<unsigned long long>(env.now - begin));
  return busy;
}

}  // namespace

WorstRun worst_over_seeds(uint64_t first, uint64_t count, const std::function<double(uint64_t)>& run) {
  WorstRun worst{100.0, first};
  for (uint64_t seed = first; seed < first + count; ++seed) {
    const double figure = run(seed);
    if (figure < worst.figure) worst = {figure, seed};
  }
  return worst;
}

// Random placements of the quarter, placement s from seed s. +seed= gives the
// first and +placements= the count.
TOP_TEST(top_perf_release_busy_random, kPlacementCycles) {
  const uint64_t first = env.plusarg("+seed=", 1);
  const uint64_t count = std::max<uint64_t>(env.plusarg("+placements=", 4), 1);
  env.cycle_limit = std::max(env.cycle_limit, count * kPlacementCycles);
  env.note("pattern: %d random lines of 0x4000000 to 0x4FFFFFF, at most %d per set, half per socket, stored by ctx 6",
           kSlices * kFramesPerSlice / 4, kPlacementWays);
  const WorstRun worst = worst_over_seeds(first, count, [&env](uint64_t seed) { return release_placement(env, seed); });
  env.note("worst of %llu placements: placement %llu", static_cast<unsigned long long>(count),
           static_cast<unsigned long long>(worst.seed));
  std::string figure = "release write channel busy, random lines";
  if (count > 1) figure += ", worst of " + std::to_string(count) + " placements";
  env.figure(figure.c_str(), worst.figure, "% of cycles", ">= 85%", worst.figure >= 85.0);
  full_flush(env);
}

std::vector<TxnPtr> issue_read_misses(Env& env, ReadIds pattern, int count, int id_count,
                                      const std::vector<uint64_t>& lines) {
  std::set<uint64_t> used;
  std::vector<TxnPtr> loads;
  for (int index = 0; index < count; ++index) {
    uint64_t line;
    if (lines.empty()) {
      do {
        line = 0x4000000 + env.rng.below(uint64_t{1} << 24);
      } while (!used.insert(line).second);
    } else {
      line = lines[static_cast<size_t>(index)];
    }
    const int serial = index / kPorts;
    int id = 0;
    switch (pattern) {
      case ReadIds::kNew: id = serial % id_count; break;
      case ReadIds::kRandom: id = static_cast<int>(env.rng.below(static_cast<uint64_t>(id_count))); break;
      case ReadIds::kFour: id = serial % 4; break;
      case ReadIds::kOne: id = 0; break;
    }
    loads.push_back(env.load(index % kPorts, line * kLineBytes, 64, 1, kScopeDevice, id));
  }
  return loads;
}

double read_miss_throughput(Env& env, const std::vector<Cycle>& from, const std::vector<Cycle>& to) {
  double worst = 1000.0;
  for (int link = 0; link < kLinks; ++link) {
    const auto& times = env.home[static_cast<size_t>(link)]->activity.rd_times;
    if (times.size() < 100) {
      env.error("only %zu reads reached link %d", times.size(), link);
      continue;
    }
    // Steady state, from the 10th to the 90th percentile of the reads
    size_t low = times.size() / 10;
    size_t high = times.size() * 9 / 10;
    if (!from.empty()) {
      const size_t index = static_cast<size_t>(link);
      low = static_cast<size_t>(std::lower_bound(times.begin(), times.end(), from[index]) - times.begin());
      high = static_cast<size_t>(std::upper_bound(times.begin(), times.end(), to[index]) - times.begin());
      if (high <= low + 1 || high >= times.size()) {
        env.error("link %d: the read misses did not cover cycles %" PRIu64 " to %" PRIu64, link, from[index], to[index]);
        continue;
      }
    }
    const double rate = 100.0 * static_cast<double>(high - low) / static_cast<double>(times[high] - times[low]);
    env.note("link %d: %zu reads, %zu of them measured, %.1f%% of a line per cycle", link, times.size(), high - low,
             rate);
    worst = std::min(worst, rate);
  }
  return worst;
}

// Random read misses, each to a line never read before, at the home agents'
// 144-cycle answer latency. The ID pattern of the GPU is the variable: a new
// ID per load, random IDs, four IDs per port or one ID per port. Address set
// s is drawn from seed s, from reset. +seed= gives the first set and +sets=
// the count, and the figure is the worst set's.
namespace {

constexpr Cycle kReadMissSetCycles = 100000;

double read_miss_set(Env& env, ReadIds pattern, uint64_t seed) {
  env.start();
  const Cycle begin = env.now;
  for (auto& port : env.gpu) port->config.max_outstanding = 128;
  for (auto& agent : env.home) {
    agent->record_times = true;
    agent->clear_activity();
  }
  env.rng = Random(seed);
  const std::vector<TxnPtr> loads = issue_read_misses(env, pattern, 3000 * kLinks);
  env.wait_all(loads, 50000);
  const double worst = read_miss_throughput(env);
  env.note("address set %llu: weaker link %.2f%%, %llu cycles from link-up", static_cast<unsigned long long>(seed),
           worst, static_cast<unsigned long long>(env.now - begin));
  return worst;
}

void read_miss_rate(Env& env, ReadIds pattern, const char* name, uint64_t default_sets) {
  const uint64_t first = env.plusarg("+seed=", 1);
  const uint64_t count = std::max<uint64_t>(env.plusarg("+sets=", default_sets), 1);
  env.cycle_limit = std::max(env.cycle_limit, count * kReadMissSetCycles);
  double worst = 1000.0;
  uint64_t worst_seed = first;
  for (uint64_t seed = first; seed < first + count; ++seed) {
    const double rate = read_miss_set(env, pattern, seed);
    if (rate < worst) {
      worst = rate;
      worst_seed = seed;
    }
  }
  env.note("worst of %llu address sets: set %llu", static_cast<unsigned long long>(count),
           static_cast<unsigned long long>(worst_seed));
  std::string figure = std::string("random read-miss throughput per link, ") + name;
  if (count > 1) figure += ", worst of " + std::to_string(count) + " address sets";
  env.figure(figure.c_str(), worst, "% of 64 B per cycle", ">= 80%", worst >= 80.0);
  full_flush(env);
}

}  // namespace

TOP_TEST(top_perf_read_miss, 4 * kReadMissSetCycles) { read_miss_rate(env, ReadIds::kNew, "a new ID per load", 4); }

TOP_TEST(top_perf_read_miss_random_ids, kReadMissSetCycles) {
  read_miss_rate(env, ReadIds::kRandom, "random IDs", 1);
}

TOP_TEST(top_perf_read_miss_four_ids, kReadMissSetCycles) { read_miss_rate(env, ReadIds::kFour, "4 IDs per port", 1); }

TOP_TEST(top_perf_read_miss_one_id, kReadMissSetCycles) { read_miss_rate(env, ReadIds::kOne, "1 ID per port", 1); }

}  // namespace tb
