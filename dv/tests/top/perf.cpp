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
// ID per load, random IDs, four IDs per port or one ID per port.
namespace {

double read_miss_rate(Env& env, ReadIds pattern, const char* name) {
  env.start();
  for (auto& port : env.gpu) port->config.max_outstanding = 128;
  for (auto& agent : env.home) {
    agent->record_times = true;
    agent->clear_activity();
  }
  const std::vector<TxnPtr> loads = issue_read_misses(env, pattern, 3000 * kLinks);
  env.wait_all(loads, 200000);
  const double worst = read_miss_throughput(env);
  const std::string figure = std::string("random read-miss throughput per link, ") + name;
  env.figure(figure.c_str(), worst, "% of 64 B per cycle", ">= 80%", worst >= 80.0);
  full_flush(env);
  return worst;
}

}  // namespace

TOP_TEST(top_perf_read_miss, 600000) { read_miss_rate(env, ReadIds::kNew, "a new ID per load"); }

TOP_TEST(top_perf_read_miss_random_ids, 600000) { read_miss_rate(env, ReadIds::kRandom, "random IDs"); }

TOP_TEST(top_perf_read_miss_four_ids, 600000) { read_miss_rate(env, ReadIds::kFour, "4 IDs per port"); }

TOP_TEST(top_perf_read_miss_one_id, 600000) { read_miss_rate(env, ReadIds::kOne, "1 ID per port"); }

}  // namespace tb
