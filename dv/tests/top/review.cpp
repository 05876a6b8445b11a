// One directed test per failing case of the design review (R1 to R9, S1 to S5)
#include <functional>
#include <memory>

#include "helpers.h"
#include "traffic.h"

namespace tb {

namespace {

// Lines that alternate sockets with their index
uint64_t review_line(int index) {
  const int link = index % kLinks;
  const int rank = index / kLinks;
  return 0x600000 + static_cast<uint64_t>(rank / 64) * 128 + static_cast<uint64_t>(link) * 64 +
         static_cast<uint64_t>(rank % 64);
}

void on_homes(Env& env, const std::function<void(const LinkMsg&, AnswerPlan&)>& hook) {
  for (auto& agent : env.home) agent->plan_hook = hook;
}

// Only the first request of the op to the line, on any home, takes the change
void on_first(Env& env, int op, uint64_t line, const std::function<void(AnswerPlan&)>& change) {
  auto taken = std::make_shared<bool>(false);
  on_homes(env, [op, line, change, taken](const LinkMsg& msg, AnswerPlan& plan) {
    if (msg.op == op && msg.line_addr == line && !*taken) {
      change(plan);
      *taken = true;
    }
  });
}

// Answered ERR and not applied
void refuse(AnswerPlan& plan) {
  plan.kind = AnswerPlan::kErr;
  plan.apply = false;
}

SopPtr expect_release(Env& env, int ctx, int status, const char* what) {
  SopPtr op = env.release(ctx);
  env.wait(op, 20000);
  expect_status(env, op, status, what);
  return op;
}

uint64_t writes_seen(Env& env) {
  uint64_t total = 0;
  for (auto& agent : env.home) total += agent->activity.wr;
  return total;
}

void delay_writes(Env& env, int extra) {
  for (auto& agent : env.home)
    agent->plan_hook = [extra](const LinkMsg& msg, AnswerPlan& plan) {
      if (msg.op == kMsgWr) plan.extra_delay = extra;
    };
}

// Arrival time of every request of one line, in order
struct LineWatch {
  std::vector<std::pair<int, Cycle>> arrivals;
  Cycle first(int op) const {
    for (const auto& entry : arrivals)
      if (entry.first == op) return entry.second;
    return kNever;
  }
  int count(int op) const {
    int total = 0;
    for (const auto& entry : arrivals) total += entry.first == op;
    return total;
  }
};

void watch_line(Env& env, uint64_t line, LineWatch& watch) {
  for (auto& agent : env.home)
    agent->arrival_hook = [&env, line, &watch](const LinkMsg& msg) {
      if (msg.line_addr == line) watch.arrivals.push_back({msg.op, env.now});
    };
}

// A load whose fill the home answers 2500 cycles late, once its read has left
TxnPtr delayed_load(Env& env, uint64_t line, LineWatch& watch) {
  on_first(env, kMsgRd, line, [](AnswerPlan& plan) { plan.extra_delay = 2500; });
  watch_line(env, line, watch);
  TxnPtr load = env.load(0, line * kLineBytes, 64, 1);
  env.run_until([&] { return watch.count(kMsgRd) > 0; }, 2000, "the delayed fill request");
  return load;
}

// A release of ctx with nothing dirty completes within the empty-release limit
void expect_empty_release(Env& env, int ctx, const char* what) {
  SopPtr op = env.release(ctx);
  env.wait(op);
  env.note("%s: %" PRIu64 " cycles", what, op_latency(op));
  if (op_latency(op) > kEmptyReleaseLimit)
    env.error("release with nothing dirty took %" PRIu64 " cycles, the limit is %d", op_latency(op),
              kEmptyReleaseLimit);
}

}  // namespace

// R1: a flushed line's write waits for a write tracker, and a load of the line
// must not send a read that passes it. Victims are tried the same way.
TOP_TEST(top_r1_flush_read_order, 600000) {
  env.start();
  delay_writes(env, 1200);
  std::vector<TxnPtr> stores;
  constexpr int kLines = 300;
  for (int index = 0; index < kLines; ++index)
    stores.push_back(env.store(index % kPorts, review_line(index) * kLineBytes, pattern(32, index), 1));
  env.wait_all(stores);
  SopPtr release = env.release(1);
  env.run_until(
      [&] {
        for (auto& agent : env.home)
          if (agent->activity.wr < 128) return false;
        return true;
      },
      20000, "128 flush writes on every link");
  std::vector<TxnPtr> loads;
  for (int index = kLines - 120; index < kLines; ++index)
    loads.push_back(env.load(index % kPorts, review_line(index) * kLineBytes, 64, 2));
  env.wait_all(loads, 100000);
  env.wait(release, 100000);
  expect_status(env, release, kStatusOk, "release of the flushed lines");

  // Dirty victims of one overflowing set, read again while their writes wait
  std::vector<TxnPtr> victims;
  std::vector<uint64_t> lines;
  for (int way = 0; way < 14; ++way) lines.push_back(0x700000 + (static_cast<uint64_t>(way) << 15));
  for (size_t index = 0; index < lines.size(); ++index)
    victims.push_back(env.store(0, lines[index] * kLineBytes, pattern(32, 100 + static_cast<int>(index)), 3));
  env.wait_all(victims);
  std::vector<TxnPtr> rereads;
  for (uint64_t line : lines) rereads.push_back(env.load(kPorts - 1, line * kLineBytes, 64, 3));
  env.wait_all(rereads, 100000);
  full_flush(env);
}

// R2: a store of another context that lands while a system-scope atomic waits
// for the writeback of its line is kept
TOP_TEST(top_r2_sys_atomic_store, 200000) {
  env.start();
  delay_writes(env, 500);
  const uint64_t line = review_line(5);
  env.wait(env.store(0, line * kLineBytes, pattern(32, 1), 1));
  TxnPtr atomic = env.atomic(0, line * kLineBytes + 40, kAtomAdd, 4, 5, 0, 2, kScopeSystem, 200);
  env.run(20);
  TxnPtr late_store = env.store(kPorts - 1, line * kLineBytes + 48, pattern(8, 2), 3);
  env.wait(atomic, 20000);
  env.wait(late_store, 20000);
  expect_okay(env, atomic, "system-scope atomic");
  expect_status(env, env.release(0, true), kStatusOk, "release of every context");
  env.wait(env.acquire(1));
  env.wait(env.load(0, line * kLineBytes, 64, 4));
  full_flush(env);
}

// R3: a fill that lands after the generation has moved on and wrapped must not
// bring its line back to life
TOP_TEST(top_r3_fill_generation_wrap, 400000) {
  env.start();
  const uint64_t line = review_line(8);
  LineWatch watch;
  TxnPtr load = delayed_load(env, line, watch);
  Cycle slowest = 0;
  for (int round = 0; round < 18; ++round) {
    SopPtr acquire = env.acquire(1);
    env.wait(acquire, 50000);
    slowest = std::max(slowest, op_latency(acquire));
  }
  env.note("18 acquires during the fill, the slowest took %" PRIu64 " cycles", slowest);
  env.wait(load, 20000);
  env.cpu.write(line * kLineBytes, pattern(64, 9));
  env.wait(env.acquire(1));
  TxnPtr reload = env.load(kPorts - 1, line * kLineBytes, 64, 1);
  env.wait(reload);
  full_flush(env);
}

// R4: a release that arrives while a pass of its context runs completes only
// after that pass's writes, also through the shared-line counter
TOP_TEST(top_r4_release_during_pass, 400000) {
  env.start();
  delay_writes(env, 600);
  std::vector<TxnPtr> stores;
  for (int index = 0; index < 256; ++index)
    stores.push_back(env.store(index % kPorts, review_line(index * 3) * kLineBytes, pattern(64, index), 3));
  env.wait_all(stores);
  SopPtr first = env.release(3);
  env.run_until([&] { return writes_seen(env) >= 20; }, 20000, "the first pass writes");
  SopPtr second = env.release(3);
  env.wait(first, 100000);
  env.wait(second, 100000);
  if (second->completed < first->completed) env.error("the second release of ctx 3 completed before the first");
  expect_status(env, first, kStatusOk, "first release");
  expect_status(env, second, kStatusOk, "second release");

  // Shared line, released by the other writer while the first pass runs
  stores.clear();
  const uint64_t shared = review_line(900);
  for (int index = 0; index < 200; ++index)
    stores.push_back(env.store(index % kPorts, review_line(1000 + index) * kLineBytes, pattern(64, index), 4));
  stores.push_back(env.store(0, shared * kLineBytes, pattern(16, 1), 3));
  env.wait_all(stores);
  stores.clear();
  stores.push_back(env.store(1 % kPorts, shared * kLineBytes + 16, pattern(16, 2), 4));
  env.wait_all(stores);
  SopPtr other = env.release(4);
  env.run_until([&] { return writes_seen(env) >= 300; }, 20000, "the pass of ctx 4");
  SopPtr mine = env.release(3);
  env.wait(other, 100000);
  env.wait(mine, 100000);
  expect_status(env, mine, kStatusOk, "release of ctx 3 beside the shared pass");
  full_flush(env);
}

// R5: a write that timed out keeps its line blocked until its late answer, so
// the home never applies a newer write before the older one
TOP_TEST(top_r5_late_write_answer, 400000) {
  env.start();
  const uint64_t line = review_line(11);
  on_first(env, kMsgWr, line, [](AnswerPlan& plan) { plan.extra_delay = 6000; });
  LineWatch watch;
  watch_line(env, line, watch);
  env.wait(env.store(0, line * kLineBytes, pattern(64, 1), 1));
  expect_release(env, 1, kStatusTimeout, "release whose write timed out");
  env.wait(env.store(0, line * kLineBytes, pattern(64, 2), 1));
  SopPtr second = env.release(1);
  env.wait(second, 20000);
  if (watch.count(kMsgWr) >= 2) {
    Cycle second_write = kNever;
    int seen = 0;
    for (const auto& entry : watch.arrivals)
      if (entry.first == kMsgWr && ++seen == 2) second_write = entry.second;
    const Cycle late_answer = watch.first(kMsgWr) + 144 + 6000;
    if (second_write < late_answer)
      env.error("the second write of the line left at %" PRIu64 ", before the late answer of the first at %" PRIu64,
                second_write, late_answer);
  } else {
    env.error("the second write of the line never reached its home");
  }
  env.wait(env.acquire(1));
  env.wait(env.load(kPorts - 1, line * kLineBytes, 64, 1));
  full_flush(env);
}

// R6: a reset with answers still on their way; the bridge drops what arrives
// before LRST_ACK and the link then runs in step
TOP_TEST(top_r6_reset_with_answers_pending, 400000) {
  env.start();
  for (auto& agent : env.home) agent->config.latency = 600;
  TrafficConfig config;
  config.sys_load_pct = 5;
  config.sys_store_pct = 5;
  Traffic traffic(env, config);
  env.per_cycle.push_back([&traffic] { traffic.tick(); });
  env.run(3000);
  env.assert_reset();
  env.run(4);
  env.release_reset();
  env.run_until([&] { return env.links_up(); }, kInitCycles + 2000, "link reset handshake");
  uint64_t dropped = 0;
  for (auto& agent : env.home) dropped += agent->drops_sent;
  env.note("%llu answers reached the bridge between its reset and LRST", static_cast<unsigned long long>(dropped));
  if (dropped == 0) env.error("no stale answer was sent, so the case was not exercised");
  for (auto& agent : env.home) agent->config.latency = 144;
  env.run(6000);
  traffic.stop();
  full_flush(env);
}

// R7: ports that fill every lookup slot with hits cannot starve the scrub, so
// acquires that wait on it complete
TOP_TEST(top_r7_acquires_under_hits, 600000) {
  env.start();
  std::vector<uint64_t> lines;
  for (int index = 0; index < 16; ++index) lines.push_back(review_line(index * 5));
  std::vector<TxnPtr> stores;
  for (size_t index = 0; index < lines.size(); ++index)
    stores.push_back(env.store(0, lines[index] * kLineBytes, pattern(64, static_cast<int>(index)), 1));
  env.wait_all(stores);
  for (auto& port : env.gpu) port->config.max_outstanding = 64;
  bool hitting = true;
  env.per_cycle.push_back([&] {
    if (!hitting) return;
    for (int port = 0; port < kPorts; ++port)
      if (env.gpu[static_cast<size_t>(port)]->queued() < 2)
        env.load(port, lines[env.rng.below(lines.size())] * kLineBytes, 64, 1, kScopeDevice,
                 static_cast<int>(env.rng.below(64)));
  });
  Cycle slowest = 0;
  for (int round = 0; round < 40; ++round) {
    SopPtr acquire = env.acquire(1);
    env.wait(acquire, 60000);
    slowest = std::max(slowest, op_latency(acquire));
  }
  env.note("40 acquires under hit traffic, the slowest took %" PRIu64 " cycles", slowest);
  hitting = false;
  full_flush(env);
}

// R8: a pending frame survives acquires and the scrub, and a later miss of its
// line never gets a second frame
TOP_TEST(top_r8_pending_frame, 400000) {
  env.start();
  const uint64_t line = 0x780040;
  LineWatch watch;
  TxnPtr first = delayed_load(env, line, watch);
  for (int round = 0; round < 3; ++round) env.wait(env.acquire(1), 20000);
  env.wait(env.store(1 % kPorts, line * kLineBytes, pattern(8, 1), 2));
  TxnPtr second = env.load(1 % kPorts, line * kLineBytes, 64, 1);
  // Other lines of the same set press on the replacement
  std::vector<TxnPtr> neighbours;
  for (int way = 1; way < 12; ++way)
    neighbours.push_back(env.load(0, (line + (static_cast<uint64_t>(way) << 15)) * kLineBytes, 64, 1));
  env.wait_all(neighbours, 40000);
  env.wait(first, 20000);
  env.wait(second, 20000);
  env.wait(env.load(0, line * kLineBytes, 64, 1));
  env.wait(env.store(0, line * kLineBytes + 8, pattern(8, 2), 2));
  expect_status(env, env.release(2), kStatusOk, "release of ctx 2");
  env.wait(env.acquire(1));
  env.cpu.write(line * kLineBytes + 32, pattern(32, 3));
  env.wait(env.acquire(1));
  env.wait(env.load(kPorts - 1, line * kLineBytes, 64, 1));
  full_flush(env);
}

// R9: a failed write-through and a failed victim writeback are reported by the
// next release of their context
TOP_TEST(top_r9_sticky_status, 400000) {
  env.start();
  const uint64_t line = review_line(14);
  on_first(env, kMsgWr, line, refuse);
  env.wait(env.store(0, line * kLineBytes, pattern(16, 1), 2, kScopeSystem));
  env.run(400);
  expect_release(env, 2, kStatusLinkErr, "release after a failed write-through");

  // Victims of an overflowing set, the first of them refused
  bool victim_failed = false;
  bool released = false;
  on_homes(env, [&](const LinkMsg& msg, AnswerPlan& plan) {
    if (msg.op == kMsgWr && msg.ctx == 3 && !released && !victim_failed) {
      refuse(plan);
      victim_failed = true;
    }
  });
  std::vector<TxnPtr> stores;
  for (int way = 0; way < 12; ++way)
    stores.push_back(env.store(0, (0x7A0000 + (static_cast<uint64_t>(way) << 15)) * kLineBytes, pattern(64, way), 3));
  env.wait_all(stores);
  env.run(600);
  if (!victim_failed) env.error("no victim writeback left before the release, so the case was not exercised");
  released = true;
  expect_release(env, 3, kStatusLinkErr, "release after a failed victim writeback");
  full_flush(env);
}

// S2: a system-scope store over another context's dirty bytes holds every
// later release until its write-through is acknowledged
TOP_TEST(top_s2_sys_store_over_dirty, 200000) {
  env.start();
  const uint64_t line = review_line(17);
  Cycle write_through = kNever;
  on_homes(env, [&](const LinkMsg& msg, AnswerPlan& plan) {
    if (msg.op == kMsgWr && msg.line_addr == line && msg.ctx == 2 && write_through == kNever) {
      plan.extra_delay = 1500;
      write_through = env.now;
    }
  });
  env.wait(env.store(0, line * kLineBytes, pattern(16, 1), 1));
  env.wait(env.store(1 % kPorts, line * kLineBytes, pattern(16, 2), 2, kScopeSystem));
  SopPtr unrelated = env.release(5);
  SopPtr owner = env.release(1);
  env.wait(unrelated, 20000);
  env.wait(owner, 20000);
  if (write_through == kNever) {
    env.error("the write-through never reached its home");
  } else {
    const Cycle acknowledged = write_through + 144 + 1500;
    for (const SopPtr& op : {unrelated, owner})
      if (op->completed <= acknowledged)
        env.error("release of ctx %d completed at %" PRIu64 ", before the write-through's acknowledgement at %" PRIu64,
                  op->op.ctx, op->completed, acknowledged);
  }
  full_flush(env);
}

// S3: a lost acknowledgement blocks its line, and a later write of the line
// still times out instead of waiting forever
TOP_TEST(top_s3_lost_ack_same_line, 600000) {
  env.start();
  const uint64_t line = review_line(20);
  on_first(env, kMsgWr, line, [](AnswerPlan& plan) { plan.kind = AnswerPlan::kLost; });
  env.wait(env.store(0, line * kLineBytes, pattern(64, 1), 1));
  expect_release(env, 1, kStatusTimeout, "release whose acknowledgement was lost");
  env.wait(env.store(0, line * kLineBytes, pattern(64, 2), 1));
  expect_release(env, 1, kStatusTimeout, "release of a write held behind the lost one");
  env.wait(env.store(0, review_line(21) * kLineBytes, pattern(64, 3), 2));
  expect_release(env, 2, kStatusOk, "release of another context");
  env.wait_idle();
}

// S4: a failed write of a shared line is reported by the next release of each
// of its writers
TOP_TEST(top_s4_shared_failure, 200000) {
  env.start();
  const uint64_t line = review_line(23);
  on_first(env, kMsgWr, line, refuse);
  env.wait(env.store(0, line * kLineBytes, pattern(8, 1), 1));
  env.wait(env.store(1 % kPorts, line * kLineBytes + 8, pattern(8, 2), 2));
  expect_release(env, 1, kStatusLinkErr, "release of the first writer");
  expect_release(env, 2, kStatusLinkErr, "release of the second writer");
  expect_release(env, 2, kStatusOk, "next release of the second writer");
  full_flush(env);
}

// S5: a release whose lines were all written back by others, or evicted,
// skips the scan and completes within the empty-release limit
TOP_TEST(top_s5_empty_after_flush, 400000) {
  env.start();
  std::vector<TxnPtr> stores;
  for (int group = 0; group < 64; ++group) {
    const uint64_t line = 0x7C0000 + static_cast<uint64_t>(group) * 8 * kSlices;
    stores.push_back(env.store(0, line * kLineBytes, pattern(16, group), 1));
    stores.push_back(env.store(1 % kPorts, line * kLineBytes + 16, pattern(16, group + 1), 2));
  }
  env.wait_all(stores);
  expect_status(env, env.release(2), kStatusOk, "release of the other writer");
  env.wait(env.release(2));
  env.wait_idle();
  env.run(300);
  expect_empty_release(env, 1, "release of ctx 1 after its shared lines went home");

  // Lines evicted by another context's stores to the same sets. The ways
  // differ above line bit 14 and below bit 23, so they keep their slice.
  int evicted_writes = 0;
  for (auto& agent : env.home)
    agent->arrival_hook = [&evicted_writes](const LinkMsg& msg) {
      if (msg.op == kMsgWr && msg.ctx == 3) ++evicted_writes;
    };
  stores.clear();
  for (int set = 0; set < 8; ++set)
    stores.push_back(env.store(0, (0x5E0000 + static_cast<uint64_t>(set) * 64 * kSlices) * kLineBytes, pattern(64, set), 3));
  env.wait_all(stores);
  stores.clear();
  for (int set = 0; set < 8; ++set)
    for (int way = 1; way <= 16; ++way)
      stores.push_back(env.store(way % kPorts,
                                 (0x5E0000 + static_cast<uint64_t>(set) * 64 * kSlices + (static_cast<uint64_t>(way) << 15)) *
                                     kLineBytes,
                                 pattern(64, way), 4));
  env.wait_all(stores);
  env.wait_idle();
  env.run(400);
  if (evicted_writes < 8) env.error("only %d of the 8 lines of ctx 3 were evicted, so the case was not exercised", evicted_writes);
  expect_empty_release(env, 3, "release of ctx 3 after its lines were evicted");
  full_flush(env);
}

}  // namespace tb
