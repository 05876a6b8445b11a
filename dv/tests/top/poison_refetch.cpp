// A line marked poisoned is fetched again once an acquire has made it stale
#include <memory>

#include "helpers.h"

namespace tb {

namespace {

// Reads of one line that reach a home, and poison on the first of them
struct LineReads {
  int count = 0;
  bool poison_pending = true;
};

std::shared_ptr<LineReads> poison_first_read(Env& env, uint64_t line) {
  auto reads = std::make_shared<LineReads>();
  for (auto& agent : env.home) {
    agent->arrival_hook = [reads, line](const LinkMsg& msg) {
      if (msg.op == kMsgRd && msg.line_addr == line) ++reads->count;
    };
    agent->plan_hook = [reads, line](const LinkMsg& msg, AnswerPlan& plan) {
      if (msg.op == kMsgRd && msg.line_addr == line && reads->poison_pending) {
        plan.kind = AnswerPlan::kPoison;
        reads->poison_pending = false;
      }
    };
  }
  return reads;
}

void clear_hooks(Env& env) {
  for (auto& agent : env.home) {
    agent->arrival_hook = nullptr;
    agent->plan_hook = nullptr;
  }
}

// A whole-line device-scope load of ctx 0 on port 0 (INCR, ARLEN 1, ARSIZE 5),
// with the response of every beat and the reads it sent checked
TxnPtr load_line(Env& env, uint64_t line, const LineReads& reads, int response, int reads_after, const char* what) {
  TxnPtr load = env.load(0, line * kLineBytes, kLineBytes, 0);
  env.wait(load, 5000);
  if (!load->done) {
    env.error("%s: the load did not complete", what);
    return load;
  }
  for (const ReadBeat& beat : load->beats)
    if (beat.resp != response) {
      env.error("%s: response %d, expected %s", what, beat.resp, response == kRespOkay ? "OKAY" : "SLVERR");
      break;
    }
  if (reads.count != reads_after)
    env.error("%s: %d reads of the line reached its home in all, expected %d", what, reads.count, reads_after);
  return load;
}

void expect_bytes(Env& env, const TxnPtr& load, const std::vector<uint8_t>& expected, const char* what) {
  if (!load->done || load->beats.size() != 2) return;
  for (const ReadBeat& beat : load->beats)
    if (beat.resp != kRespOkay) return;
  for (int offset = 0; offset < kLineBytes; ++offset) {
    const uint8_t seen = load->beats[static_cast<size_t>(offset / kBeatBytes)].data[offset % kBeatBytes];
    if (seen != expected[static_cast<size_t>(offset)]) {
      env.error("%s: byte %d is %02x, expected %02x", what, offset, seen, expected[static_cast<size_t>(offset)]);
      return;
    }
  }
}

// After the host's repair, an acquire lets the next load fetch the line
// again with the repaired bytes, and the load after it hit
void refetch_after_acquire(Env& env, uint64_t line, const LineReads& reads, const std::vector<uint8_t>& repaired) {
  expect_status(env, env.acquire(0), kStatusOk, "acquire after the host's repair");
  TxnPtr refetch = load_line(env, line, reads, kRespOkay, 2, "load after the acquire");
  expect_bytes(env, refetch, repaired, "load after the acquire");
  TxnPtr hit = load_line(env, line, reads, kRespOkay, 2, "load after the line was fetched again");
  expect_bytes(env, hit, repaired, "load after the line was fetched again");

  clear_hooks(env);
  full_flush(env);
}

}  // namespace

// A clean line filled with poison is refused until an acquire makes it stale.
// The host rewrites the whole line, and after the acquire the load fetches
// it again and returns the new bytes, and the next load hits.
TOP_TEST(top_poison_clean_refetch, 100000) {
  env.start();
  const uint64_t line = 0x1400000;
  std::shared_ptr<LineReads> reads = poison_first_read(env, line);
  expect_status(env, env.acquire(0), kStatusOk, "first acquire");

  load_line(env, line, *reads, kRespSlverr, 1, "load whose fill is poisoned");
  const std::vector<uint8_t> repaired = pattern(kLineBytes, 21);
  env.cpu.write(line * kLineBytes, repaired);
  load_line(env, line, *reads, kRespSlverr, 1, "load of the line marked poisoned, before an acquire");

  refetch_after_acquire(env, line, *reads, repaired);
}

// The same for a line whose first half ctx 0 dirtied before the poisoned
// fill. The release writes the half back, the host rewrites the line with
// the GPU's half kept, and after the acquire the load fetches the line.
TOP_TEST(top_poison_partly_dirty_refetch, 100000) {
  env.start();
  const uint64_t line = 0x1400041;
  constexpr int kHalf = kLineBytes / 2;
  std::shared_ptr<LineReads> reads = poison_first_read(env, line);
  expect_status(env, env.acquire(0), kStatusOk, "first acquire");

  const std::vector<uint8_t> stored = pattern(kHalf, 5);
  TxnPtr store = env.store(0, line * kLineBytes, stored, 0);
  env.wait(store);
  expect_okay(env, store, "store of the first half");
  load_line(env, line, *reads, kRespSlverr, 1, "load whose fill is poisoned");

  expect_status(env, env.release(0), kStatusOk, "release of the dirty half");
  for (int offset = 0; offset < kHalf; ++offset)
    if (env.cpu.read(line * kLineBytes + static_cast<uint64_t>(offset)) != stored[static_cast<size_t>(offset)]) {
      env.error("after the release, home byte %d does not hold the stored value", offset);
      break;
    }
  std::vector<uint8_t> repaired = pattern(kLineBytes, 22);
  std::copy(stored.begin(), stored.end(), repaired.begin());
  env.cpu.write(line * kLineBytes, repaired);
  load_line(env, line, *reads, kRespSlverr, 1, "load of the clean line marked poisoned, before an acquire");

  refetch_after_acquire(env, line, *reads, repaired);
}

}  // namespace tb
