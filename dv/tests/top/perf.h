// Measurement steps shared by the performance tests
#pragma once

#include <cstdint>
#include <functional>
#include <vector>

#include "helpers.h"

namespace tb {

// Stores a quarter of the cache's frames for context `ctx` and the same
// number for each of `other_contexts` more, and returns the lines of one
// context once every store has its B
int own_quarter(Env& env, int ctx, int other_contexts);

// The WR channels since the last clear_activity: the busy share of the
// weaker link from its first WR to its last, with far atomics left out
double release_write_busy(Env& env);

// The lowest figure of `run` over seeds first to first + count - 1, and the
// first seed that gave it
struct WorstRun {
  double figure;
  uint64_t seed;
};
WorstRun worst_over_seeds(uint64_t first, uint64_t count, const std::function<double(uint64_t)>& run);

enum class ReadIds { kNew, kRandom, kFour, kOne };

// Device-scope loads of ctx 1, one per line, spread over the ports. Without
// `lines` each goes to a random line never read before, and IDs are drawn
// below `id_count`.
std::vector<TxnPtr> issue_read_misses(Env& env, ReadIds pattern, int count, int id_count = 256,
                                      const std::vector<uint64_t>& lines = {});

// Reads that reached each home per cycle, in percent of a line, for the
// weaker link: from the 10th to the 90th percentile of its reads, or within
// the cycles [from, to] of each link when they are given
double read_miss_throughput(Env& env, const std::vector<Cycle>& from = {}, const std::vector<Cycle>& to = {});

}  // namespace tb
