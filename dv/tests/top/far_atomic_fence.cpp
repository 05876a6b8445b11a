// Far atomics of hot lines behind writebacks that fail, expire or race
#include <algorithm>
#include <cinttypes>

#include "helpers.h"

namespace tb {

namespace {

struct FarOp {
  int op;
  int bytes;
  int offset;
};

// Counters of a hot line, clear of the bytes 32 to 63 that most stores take
constexpr FarOp kFarOps[] = {{kAtomAdd, 8, 0}, {kAtomXchg, 8, 8}, {kAtomAdd, 4, 16}, {kAtomCas, 4, 24}};

// A line that collides with `line` in the same-line hash, in the same slice
// and on the same link (L xor (k << 20) xor k, with k on slice bit 13)
uint64_t colliding_line(uint64_t line) {
  constexpr uint64_t kFlip = 0x2000;
  return line ^ (kFlip << 20) ^ kFlip;
}

// The next line after `line` of the same slice and link, with another hash
uint64_t neighbour_line(uint64_t line) {
  uint64_t other = line + 2;
  while (line_slice(other) != line_slice(line) || home_link(other) != home_link(line)) ++other;
  return other;
}

bool homes_idle(const Env& env) {
  return std::all_of(env.home.begin(), env.home.end(), [](const auto& agent) { return agent->idle(); });
}

bool same_queue(uint64_t first, uint64_t second) {
  return line_slice(first) == line_slice(second) && home_link(first) == home_link(second);
}

// Several ports hammer a few lines with system-scope atomics while
// device-scope stores of other contexts dirty them again, so that most far
// atomics wait behind a writeback of their line. The homes answer some of
// those writebacks and some ATOMs with ERR. Nothing else writes the lines, so
// every failed writeback must refuse exactly one atomic (the model's fence
// check), and every atomic that goes through returns the home's old value.
void hot_lines(Env& env, int write_err_pct, int atom_err_pct, int store_pct) {
  env.start();
  for (auto& agent : env.home) agent->config.jitter = 40;

  // Four hot lines in separate sets: two that collide in the hash, and one
  // more on each link
  std::vector<uint64_t> hot;
  const uint64_t base = 0x610000 + env.rng.below(64) * 128;
  hot.push_back(base);
  hot.push_back(colliding_line(base));
  hot.push_back(base + 5);
  hot.push_back(base + 64 + 9);
  if (line_hash(hot[0]) != line_hash(hot[1]) || !same_queue(hot[0], hot[1]))
    env.error("testbench: lines %#" PRIx64 " and %#" PRIx64 " do not share a hash, slice and link", hot[0], hot[1]);
  for (uint64_t line : hot) env.model.expect_marked_writebacks(line);

  // ERR for chosen writebacks and ATOMs of the hot lines
  int writes_failed = 0;
  int atoms_failed = 0;
  for (auto& agent : env.home)
    agent->plan_hook = [&](const LinkMsg& msg, AnswerPlan& plan) {
      if (std::find(hot.begin(), hot.end(), msg.line_addr) == hot.end()) return;
      if (msg.op == kMsgWr && env.rng.chance(write_err_pct)) {
        plan.kind = AnswerPlan::kErr;
        plan.apply = env.rng.chance(50);
        ++writes_failed;
      } else if (msg.op == kMsgAtom && env.rng.chance(atom_err_pct)) {
        plan.kind = AnswerPlan::kErr;
        ++atoms_failed;
      }
    };

  // The stream of each hot line at its home: a far atomic right behind a
  // writeback of its line shows the fence at work
  std::map<uint64_t, int> last_op;
  int atoms_behind_writeback = 0;
  int atoms_seen = 0;
  for (auto& agent : env.home)
    agent->arrival_hook = [&](const LinkMsg& msg) {
      if (std::find(hot.begin(), hot.end(), msg.line_addr) == hot.end()) return;
      if (msg.op == kMsgAtom) {
        ++atoms_seen;
        if (last_op[msg.line_addr] == kMsgWr) ++atoms_behind_writeback;
      }
      if (msg.op == kMsgWr || msg.op == kMsgAtom) last_op[msg.line_addr] = msg.op;
    };

  // Every port keeps a few requests outstanding, each either a system-scope
  // atomic with an operand no other atomic uses, or a device-scope store
  constexpr int kPerPort = 320 / kPorts;
  constexpr int kOutstanding = 4;
  uint64_t operand_serial = 0x5A000;
  std::vector<TxnPtr> all;
  std::vector<std::vector<TxnPtr>> open(static_cast<size_t>(kPorts));
  std::vector<int> issued(static_cast<size_t>(kPorts), 0);
  auto tick = [&] {
    for (int port = 0; port < kPorts; ++port) {
      auto& list = open[static_cast<size_t>(port)];
      const auto finished = [](const TxnPtr& txn) { return txn->done || txn->abandoned; };
      list.erase(std::remove_if(list.begin(), list.end(), finished), list.end());
      while (static_cast<int>(list.size()) < kOutstanding && issued[static_cast<size_t>(port)] < kPerPort) {
        ++issued[static_cast<size_t>(port)];
        const uint64_t line = hot[env.rng.below(hot.size())];
        TxnPtr txn;
        if (env.rng.chance(store_pct)) {
          // Mostly the upper half, sometimes over the counters
          const int first = env.rng.chance(25) ? env.rng.range(0, 56) : env.rng.range(32, 60);
          const int count = env.rng.range(1, kLineBytes - first);
          txn = env.store(port, line * kLineBytes + static_cast<uint64_t>(first),
                          pattern(count, static_cast<int>(env.rng.below(200))), port, kScopeDevice);
        } else {
          const FarOp& far = kFarOps[env.rng.below(4)];
          const uint64_t operand = ++operand_serial;
          txn = env.atomic(port, line * kLineBytes + static_cast<uint64_t>(far.offset), far.op, far.bytes, operand,
                           operand ^ 0xFFFF, kPorts + port, kScopeSystem);
        }
        list.push_back(txn);
        all.push_back(txn);
      }
    }
  };
  env.per_cycle.push_back(tick);
  env.run_until(
      [&] {
        for (int port = 0; port < kPorts; ++port)
          if (issued[static_cast<size_t>(port)] < kPerPort) return false;
        return true;
      },
      200000, "every request of the hammer issued");
  env.wait_all(all, 100000);
  env.per_cycle.clear();
  env.run_until([&] { return homes_idle(env); }, 20000, "every answer of the homes sent");
  env.model.check_fences();

  int atomics = 0;
  int refused = 0;
  for (const TxnPtr& txn : all) {
    if (!txn->is_atomic()) continue;
    ++atomics;
    if (txn->bresp == kRespSlverr) ++refused;
  }
  env.note("%d atomics, %d refused, %d ATOMs at the homes (%d right behind a writeback of their line), %d "
           "writebacks and %d ATOMs answered ERR",
           atomics, refused, atoms_seen, atoms_behind_writeback, writes_failed, atoms_failed);
  if (write_err_pct && (writes_failed == 0 || env.model.fence_figures.by_writeback == 0))
    env.error("no atomic was refused for a failed writeback, so the run did not reach its case");
  if (atoms_behind_writeback == 0) env.error("no far atomic followed a writeback of its line");

  // The release of every context drains the failed writebacks
  env.per_cycle.clear();
  for (auto& agent : env.home) agent->plan_hook = nullptr;
  SopPtr release = env.release(0, true);
  expect_status(env, release, writes_failed ? kStatusLinkErr : kStatusOk, "release of all contexts after the hammer");

  // The model judges what the homes and the cache hold now
  std::vector<TxnPtr> loads;
  for (uint64_t line : hot) loads.push_back(env.load(0, line * kLineBytes, kLineBytes, 1, kScopeSystem));
  for (uint64_t line : hot) loads.push_back(env.load(kPorts - 1, line * kLineBytes, kLineBytes, 1, kScopeDevice));
  env.wait_all(loads, 20000);
}

// Outcome of one writeback and the far atomic behind it, as the homes see it
struct Fenced {
  uint64_t line = 0;
  TxnPtr atomic;
  bool write_seen = false;
  Cycle write_arrived = 0;
  int write_answer = 0;
  bool atom_seen = false;
};

// The far atomic behind a marked writeback is refused exactly when that
// writeback fails or never reaches its home. Behind an acknowledged
// writeback it goes out, unless it has itself waited T (counted as
// undecided, not as a pass).
void judge(Env& env, const Fenced& fenced, const char* what, int round, int& acknowledged_pairs, int& undecided) {
  const TxnPtr& txn = fenced.atomic;
  if (!txn->done) {
    env.error("%s, round %d: the atomic of line %#" PRIx64 " did not complete", what, round, fenced.line);
    return;
  }
  const bool refused = txn->bresp == kRespSlverr;
  const bool acknowledged = fenced.write_seen && fenced.write_answer == kMsgAck;
  if (!acknowledged) {
    if (!refused || fenced.atom_seen)
      env.error("%s, round %d: writeback of line %#" PRIx64 " %s, yet the atomic answered %d and its ATOM %s", what,
                round, fenced.line, fenced.write_seen ? "failed" : "never reached the home", txn->bresp,
                fenced.atom_seen ? "was sent" : "was not sent");
    return;
  }
  ++acknowledged_pairs;
  if (!refused) return;
  if (txn->done_time - txn->accepted >= env.model.timeout_floor(txn->accepted, txn->done_time)) {
    ++undecided;
    return;
  }
  env.error("%s, round %d: writeback of line %#" PRIx64 " was acknowledged, yet the atomic was refused %" PRIu64
            " cycles after its AW, inside T",
            what, round, fenced.line, txn->done_time - txn->accepted);
}

// Two marked writebacks of different lines leave one slice and link pair
// close together, one from the aside head and one from the slice head, one
// sent and the other discarded unsent. The rounds sweep their distance one
// cycle at a time across the window in which the discard can fall.
//
// Discard at the aside head: line X's writeback waits aside behind a
// system-scope write-through of other bytes of X that is answered after T,
// and expires there. The writeback of line L2 leaves the slice head and is
// acknowledged.
//
// Discard at the slice head: line L2's writeback waits at the slice head
// behind a late write-through of L2 (it cannot stand aside while X's
// writeback and atomic stand aside) and expires there, while X's writeback
// leaves the aside head when the answer to X's write-through arrives, swept
// in time. The first WR of each line in a round is its write-through.
void fence_pair(Env& env, bool discard_aside) {
  env.start();
  constexpr int kTimeout = 64;
  constexpr int kLatency = 16;
  constexpr int kLate = 200;
  env.ctrl.set_timeout(kTimeout);
  env.run_until([&] { return env.apb.idle(); }, 1000, "the TIMEOUT write");
  for (auto& agent : env.home) agent->config.latency = kLatency;

  const char* what = discard_aside ? "discard at the aside head" : "discard at the slice head";
  const uint64_t x = 0x640000 + env.rng.below(32) * 128;
  const uint64_t l2 = neighbour_line(x);
  if (line_hash(x) == line_hash(l2) || !same_queue(x, l2))
    env.error("testbench: lines %#" PRIx64 " %#" PRIx64 " are not placed as intended", x, l2);
  env.model.expect_marked_writebacks(x);
  env.model.expect_marked_writebacks(l2);

  int undecided = 0;
  int acknowledged_pairs = 0;
  int rounds = 0;
  int64_t nearest = INT64_MAX;
  int64_t farthest = INT64_MIN;
  int aside_sent = 0;
  int head_sent = 0;
  const int first = discard_aside ? 50 : 20;
  const int last = discard_aside ? 110 : 80;
  for (int sweep = first; sweep <= last; ++sweep, ++rounds) {
    Fenced fenced_x;
    Fenced fenced_l2;
    fenced_x.line = x;
    fenced_l2.line = l2;
    bool x_through_seen = false;
    bool l2_through_seen = false;
    bool x_through_planned = false;
    bool l2_through_planned = false;

    for (auto& agent : env.home) {
      agent->plan_hook = [&](const LinkMsg& msg, AnswerPlan& plan) {
        if (msg.op != kMsgWr) return;
        if (msg.line_addr == x && !x_through_planned) {
          x_through_planned = true;
          plan.extra_delay = discard_aside ? kLate : sweep;
        }
        if (msg.line_addr == l2 && !l2_through_planned && !discard_aside) {
          l2_through_planned = true;
          plan.extra_delay = kLate;
        }
      };
      agent->arrival_hook = [&](const LinkMsg& msg) {
        if (msg.op == kMsgWr && msg.line_addr == x && !x_through_seen) {
          x_through_seen = true;
          return;
        }
        if (msg.op == kMsgWr && msg.line_addr == l2 && !l2_through_seen && !discard_aside) {
          l2_through_seen = true;
          return;
        }
        for (Fenced* fenced : {&fenced_x, &fenced_l2}) {
          if (msg.line_addr != fenced->line) continue;
          if (msg.op == kMsgWr) {
            fenced->write_seen = true;
            fenced->write_arrived = env.now;
          }
          if (msg.op == kMsgAtom) fenced->atom_seen = true;
        }
      };
      agent->answer_hook = [&](const LinkMsg& msg) {
        for (Fenced* fenced : {&fenced_x, &fenced_l2})
          if (msg.line_addr == fenced->line && fenced->write_seen && !fenced->atom_seen) fenced->write_answer = msg.op;
      };
    }

    // Both lines dirty, then the write-throughs of other bytes that hold them
    const uint8_t seed = static_cast<uint8_t>(rounds);
    std::vector<TxnPtr> stores = {env.store(0, x * kLineBytes + 40, filled(8, seed), 1),
                                  env.store(1 % kPorts, l2 * kLineBytes + 40, filled(8, seed ^ 0x55), 1)};
    env.wait_all(stores, 5000);
    stores = {env.store(0, x * kLineBytes + 48, filled(8, seed ^ 0xA5), 3, kScopeSystem)};
    if (!discard_aside)
      stores.push_back(env.store(1 % kPorts, l2 * kLineBytes + 48, filled(8, seed ^ 0x5A), 3, kScopeSystem));
    env.run_until([&] { return x_through_seen && (discard_aside || l2_through_seen); }, 2000,
                  "the write-throughs at home");

    // The atomics
    const uint64_t operand = 0x7100 + static_cast<uint64_t>(rounds);
    fenced_x.atomic = env.atomic(0, x * kLineBytes, kAtomAdd, 8, operand, 0, 2, kScopeSystem);
    env.run(static_cast<Cycle>(discard_aside ? sweep : 2));
    fenced_l2.atomic = env.atomic(1 % kPorts, l2 * kLineBytes, kAtomAdd, 8, operand + 0x100, 0, 2, kScopeSystem);
    env.wait_all({fenced_x.atomic, fenced_l2.atomic}, 5000);
    env.wait_all(stores, 5000);
    env.run_until([&] { return homes_idle(env); }, 5000, "the late answers of the round");
    env.run(40);

    judge(env, fenced_x, what, rounds, acknowledged_pairs, undecided);
    judge(env, fenced_l2, what, rounds, acknowledged_pairs, undecided);
    if (fenced_x.write_seen) ++aside_sent;
    if (fenced_l2.write_seen) ++head_sent;

    // Where the sent writeback reached its home, from the other atomic's AW
    const Fenced& sent = discard_aside ? fenced_l2 : fenced_x;
    const Fenced& other = discard_aside ? fenced_x : fenced_l2;
    if (sent.write_seen && other.atomic->accepted != kNever) {
      const int64_t distance = static_cast<int64_t>(sent.write_arrived) - static_cast<int64_t>(other.atomic->accepted);
      nearest = std::min(nearest, distance);
      farthest = std::max(farthest, distance);
    }
  }
  for (auto& agent : env.home) {
    agent->plan_hook = nullptr;
    agent->arrival_hook = nullptr;
    agent->answer_hook = nullptr;
  }
  env.model.check_fences();
  env.note("%s: %d rounds, X's writeback sent in %d, L2's in %d, %d atomics behind an acknowledged writeback "
           "refused after waiting T",
           what, rounds, aside_sent, head_sent, undecided);
  if (nearest <= farthest)
    env.note("%s: the sent writeback reached its home from %" PRId64 " to %" PRId64
             " cycles after the AW of the atomic whose writeback was discarded (T = %d)",
             what, nearest, farthest, kTimeout);
  if (discard_aside && (aside_sent != 0 || head_sent != rounds))
    env.error("%s: X's writeback should expire aside in every round and L2's be sent in every round", what);
  if (!discard_aside && (head_sent != 0 || aside_sent == 0))
    env.error("%s: L2's writeback should expire at the slice head in every round, and X's be sent in some", what);
  // Behind an aside discard, L2's atomic needs only its own writeback's
  // answer, well inside T
  if (discard_aside && undecided * 2 > acknowledged_pairs)
    env.error("%s: too many atomics behind acknowledged writebacks waited T, so the run decides little", what);

  // The release of the writers' context reports the lost write-throughs
  SopPtr release = env.release(0, true);
  env.wait(release, 20000);
  if (!release->done) env.error("%s: the release of all contexts did not complete", what);
}

}  // namespace

TOP_TEST(top_far_atomic_fence_hot, 400000) { hot_lines(env, 30, 10, 45); }

// Fewer stores, so that many atomics find their line clean behind a refused one
TOP_TEST(top_far_atomic_fence_hot_sparse, 400000) { hot_lines(env, 40, 5, 20); }

TOP_TEST(top_far_atomic_fence_pair_aside, 200000) { fence_pair(env, true); }

TOP_TEST(top_far_atomic_fence_pair_head, 200000) { fence_pair(env, false); }

}  // namespace tb
