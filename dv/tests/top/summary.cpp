// Releases driven by the per-context group summaries
#include <set>

#include "helpers.h"

namespace tb {

namespace {

// Eight consecutive lines from a 16-line boundary fall in one group of each
// slice, whichever line bits above the slice bit index the set
uint64_t group_line(uint64_t block, int index) { return 0xE00000 + block * 16 + static_cast<uint64_t>(index); }

// Blocks far enough apart to land in different groups, alternating sockets
uint64_t spread_block(int index) {
  uint64_t block = static_cast<uint64_t>(index) * 68;
  if (home_link(group_line(block, 0)) != index % kLinks) block += 4;
  return block;
}

struct WriteLog {
  std::vector<std::pair<uint64_t, int>> writes;  // line and context
  void attach(Env& env) {
    for (auto& agent : env.home)
      agent->arrival_hook = [this](const LinkMsg& msg) {
        if (msg.op == kMsgWr) writes.push_back({msg.line_addr, msg.ctx});
      };
  }
  std::set<uint64_t> lines() const {
    std::set<uint64_t> seen;
    for (const auto& write : writes) seen.insert(write.first);
    return seen;
  }
};

void expect_lines(Env& env, const std::set<uint64_t>& seen, const std::set<uint64_t>& expected, const char* what) {
  for (uint64_t line : expected)
    if (!seen.count(line)) env.error("%s: line %#" PRIx64 " did not reach its home", what, line);
  for (uint64_t line : seen)
    if (!expected.count(line)) env.error("%s: line %#" PRIx64 " was written, and the release did not cover it", what, line);
}

}  // namespace

// A context dirty in two groups while another is dirty in every group: its
// release skips the clean groups
TOP_TEST(top_release_skips_clean_groups, 400000) {
  env.start();
  std::vector<TxnPtr> stores;

  // Context 2 in every group of every slice, four lines per 16-line block
  static const uint64_t kInBlock[4] = {2, 3, 10, 11};
  for (int block = 0; block < 64 * 4; ++block) {
    const uint64_t line = 0xF00000 + static_cast<uint64_t>(block / 4) * 16 + kInBlock[block % 4];
    stores.push_back(env.store(block % kPorts, line * kLineBytes, pattern(16, block), 2));
  }
  // Context 1 in two groups, one on each socket
  std::set<uint64_t> own;
  for (int group = 0; group < 2; ++group)
    for (int index = 0; index < 8; ++index) {
      const uint64_t line = group_line(spread_block(group + 1), index);
      own.insert(line);
      stores.push_back(env.store(index % kPorts, line * kLineBytes, pattern(64, group * 8 + index), 1));
    }
  env.wait_all(stores);
  env.wait_idle();
  env.run(100);

  WriteLog log;
  log.attach(env);
  SopPtr release = env.release(1);
  env.wait(release);
  expect_status(env, release, kStatusOk, "release of two groups");
  const Cycle bound = 64 + 144;
  env.note("release of a context dirty in two groups: %" PRIu64 " cycles, %d lines", op_latency(release),
           release->cmpl.lines);
  if (op_latency(release) >= bound)
    env.error("release of a context dirty in two groups took %" PRIu64
              " cycles, no faster than a pass over 64 groups and the acknowledgement (%" PRIu64 ")",
              op_latency(release), bound);
  expect_lines(env, log.lines(), own, "release of two groups");
  if (release->done && release->cmpl.lines != static_cast<int>(own.size()))
    env.error("release of two groups reported %d lines, and it wrote %zu", release->cmpl.lines, own.size());
  full_flush(env);
}

// Contexts 1 and 2 share groups. A release of either writes its own lines and
// the lines both wrote, never the other's own lines.
TOP_TEST(top_release_shared_groups, 400000) {
  env.start();
  std::set<uint64_t> only_first;
  std::set<uint64_t> only_second;
  std::set<uint64_t> shared;
  std::vector<TxnPtr> stores;
  for (int block = 0; block < 8; ++block) {
    const uint64_t base = spread_block(block + 4);
    for (int index = 0; index < 8; ++index) {
      const uint64_t line = group_line(base, index);
      const int port = (block + index) % kPorts;
      switch (index % 4) {
        case 0:
          only_first.insert(line);
          stores.push_back(env.store(port, line * kLineBytes, pattern(64, index), 1));
          break;
        case 1:
          only_second.insert(line);
          stores.push_back(env.store(port, line * kLineBytes, pattern(64, index), 2));
          break;
        case 2:
          shared.insert(line);
          stores.push_back(env.store(port, line * kLineBytes, pattern(32, index), 1));
          break;
        default:
          // Another pair of contexts in the same groups
          stores.push_back(env.store(port, line * kLineBytes, pattern(64, index), 3 % kContexts));
          break;
      }
    }
  }
  env.wait_all(stores);
  stores.clear();
  for (uint64_t line : shared) stores.push_back(env.store(1 % kPorts, line * kLineBytes + 32, pattern(32, 5), 2));
  env.wait_all(stores);
  env.wait_idle();
  env.run(100);

  WriteLog log;
  log.attach(env);
  SopPtr first = env.release(1);
  env.wait(first);
  expect_status(env, first, kStatusOk, "release of ctx 1");
  std::set<uint64_t> expected = only_first;
  expected.insert(shared.begin(), shared.end());
  expect_lines(env, log.lines(), expected, "release of ctx 1 beside ctx 2");
  if (first->done && first->cmpl.lines != static_cast<int>(expected.size()))
    env.error("release of ctx 1 reported %d lines, and %zu were its own or shared", first->cmpl.lines,
              expected.size());

  log.writes.clear();
  SopPtr second = env.release(2);
  env.wait(second);
  expect_status(env, second, kStatusOk, "release of ctx 2");
  expect_lines(env, log.lines(), only_second, "release of ctx 2 after the shared lines went home");
  if (second->done && second->cmpl.lines != static_cast<int>(only_second.size()))
    env.error("release of ctx 2 reported %d lines, and %zu were its own", second->cmpl.lines, only_second.size());
  for (auto& agent : env.home) agent->arrival_hook = nullptr;
  full_flush(env);
}

}  // namespace tb
