// Empty releases queued beside releases and REL_ACQs of other contexts
#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <string>
#include <vector>

#include "helpers.h"

namespace tb {

namespace {

// After reset, the init walk and 900 idle cycles
constexpr Cycle kFirstBurst = 1474;
constexpr int kOrderRounds = 8;

// Every release that the reference model judged empty at its acceptance must
// complete within the limit. Late ones are listed, and the worst is returned.
struct EmptyTally {
  int checked = 0;
  int late = 0;
  Cycle worst = 0;
};

void judge(Env& env, const std::vector<SopPtr>& ops, EmptyTally& tally) {
  for (const SopPtr& op : ops) {
    if (!op->done || !op->snap.empty) continue;
    ++tally.checked;
    tally.worst = std::max(tally.worst, op_latency(op));
    if (op_latency(op) <= static_cast<Cycle>(kEmptyReleaseLimit)) continue;
    ++tally.late;
    env.note("empty release of ctx %d accepted at %" PRIu64 ", completed at %" PRIu64 ", %" PRIu64 " cycles", op->op.ctx,
             op->accepted, op->completed, op_latency(op));
  }
}

void report(Env& env, const EmptyTally& tally, const char* name) {
  env.note("%d empty releases checked, %d over %d cycles", tally.checked, tally.late, kEmptyReleaseLimit);
  env.figure(name, static_cast<double>(tally.worst), "cycles", "<= 24",
             tally.worst <= static_cast<Cycle>(kEmptyReleaseLimit));
}

bool wait_ops(Env& env, const std::vector<SopPtr>& ops, Cycle limit) {
  return env.run_until(
      [&] {
        for (const SopPtr& op : ops)
          if (!op->done) return false;
        return true;
      },
      limit, "completion of every queued scope operation");
}

}  // namespace

// One system-scope release of every context, back to back, with nothing dirty
// anywhere. The small build's first order is 5, 4, 7, 2, 1, 3, 0, 6 from cycle
// 1474, and every other round takes a random order after a random idle gap.
TOP_TEST(top_empty_release_burst, 100000) {
  env.start();
  env.model.judge_empty_releases = true;
  if (env.now >= kFirstBurst) {
    env.error("the links came up at cycle %" PRIu64 ", after the first burst was due", env.now);
    return;
  }
  env.run(kFirstBurst - env.now);

  EmptyTally tally;
  for (int round = 0; round < kOrderRounds; ++round) {
    std::vector<int> order;
    if (round == 0 && kContexts == 8) {
      order = {5, 4, 7, 2, 1, 3, 0, 6};
    } else {
      for (int ctx = 0; ctx < kContexts; ++ctx) order.push_back(ctx);
      env.rng.shuffle(order);
    }
    std::vector<SopPtr> ops;
    for (int ctx : order) ops.push_back(env.release(ctx));
    if (!wait_ops(env, ops, 2000)) return;

    std::string text;
    for (const SopPtr& op : ops) {
      char item[48];
      std::snprintf(item, sizeof item, " %d@%" PRIu64 "+%" PRIu64, op->op.ctx, op->accepted, op_latency(op));
      text += item;
      expect_status(env, op, kStatusOk, "an empty release");
      if (op->cmpl.lines != 0) env.error("empty release of ctx %d reported %d lines", op->op.ctx, op->cmpl.lines);
      if (!op->snap.empty)
        env.error("release of ctx %d: the reference model found something dirty or in flight", op->op.ctx);
    }
    env.note("round %d, ctx@accepted+cycles:%s", round, text.c_str());
    judge(env, ops, tally);
    env.run(static_cast<Cycle>(env.rng.range(100, 1000)));
  }
  report(env, tally, "empty release among other contexts' releases");
  full_flush(env);
}

namespace {

constexpr int kDirtyPerRound = 2;
constexpr uint64_t kDirtyBase = 0x780000;

// Two contexts store lines of their own, and then a burst of RELs, REL_ACQs and
// the odd release of all contexts is queued on the scope-operation port in two
// or three parts, each of them a random order of three quarters or more of the
// contexts. The reference model judges which releases had nothing dirty and
// nothing in flight at their acceptance.
void mixed_round(Env& env, int round, EmptyTally& tally) {
  std::vector<TxnPtr> stores;
  for (int dirty = 0; dirty < kDirtyPerRound; ++dirty) {
    const int ctx = static_cast<int>(env.rng.below(kContexts));
    const int count = env.rng.range(8, 24);
    for (int index = 0; index < count; ++index) {
      const uint64_t line =
          kDirtyBase + static_cast<uint64_t>(round) * 0x1000 + static_cast<uint64_t>(dirty) * 0x400 + env.rng.below(0x400);
      stores.push_back(env.store(static_cast<int>(env.rng.below(kPorts)), line * kLineBytes, pattern(kLineBytes, index),
                                 ctx, kScopeDevice, static_cast<int>(env.rng.below(64))));
    }
  }
  env.wait_all(stores, 20000);

  std::vector<SopPtr> ops;
  const int parts = env.rng.range(2, 3);
  for (int part = 0; part < parts; ++part) {
    std::vector<int> contexts;
    for (int ctx = 0; ctx < kContexts; ++ctx) contexts.push_back(ctx);
    env.rng.shuffle(contexts);
    contexts.resize(static_cast<size_t>(env.rng.range(kContexts * 3 / 4, kContexts)));
    for (int ctx : contexts) {
      const int kind = env.rng.range(0, 99);
      if (kind < 80)
        ops.push_back(env.release(ctx));
      else if (kind < 97)
        ops.push_back(env.scope_op(kSopRelAcq, ctx));
      else
        ops.push_back(env.release(0, true));
    }
    env.run(static_cast<Cycle>(env.rng.range(0, 12)));
  }
  if (!wait_ops(env, ops, 60000)) return;
  for (const SopPtr& op : ops) expect_status(env, op, kStatusOk, "a queued release");
  judge(env, ops, tally);
  env.run(static_cast<Cycle>(env.rng.range(50, 400)));
}

}  // namespace

// Bursts of releases and REL_ACQs of many contexts, with passes of two dirty
// contexts among them, in 32 rounds or +rounds=
TOP_TEST(top_empty_release_mixed_queue, 400000) {
  env.start();
  env.model.judge_empty_releases = true;
  const int rounds = static_cast<int>(std::max<uint64_t>(env.plusarg("+rounds=", 32), 1));
  EmptyTally tally;
  for (int round = 0; round < rounds; ++round) mixed_round(env, round, tally);
  if (tally.checked < 3 * rounds)
    env.error("only %d releases were empty at acceptance, too few to exercise the bound", tally.checked);
  report(env, tally, "empty release among queued releases and REL_ACQs");
  full_flush(env);
}

namespace {

// Contexts of the store scene: the context of the opening release, the
// contexts that store one line each and then release it, and the contexts
// released empty while those writes are still unanswered
struct StoreScene {
  int opening;
  std::vector<int> storing;
  std::vector<int> empty;
};

StoreScene store_scene() {
  if (kContexts == 8) return {3, {7, 1, 5, 2, 6}, {0, 4}};
  return {9, {7, 10, 4, 0, 14, 12}, {1, 5, 8, 11, 6, 2, 13, 15, 3}};
}

constexpr uint64_t kSceneLines = 0x5A00000;
constexpr Cycle kSceneIdle = 200;
// Distances of the sweep, around the answers to the stores' writes
constexpr Cycle kSweepFirst = 120;
constexpr Cycle kSweepLast = 156;

// One scene from the current cycle (step 0). The opening release is queued
// in step 0, and storing context i queues its one-line system-scope store in
// step i and its release in step i + gap. The empty releases are queued one
// per step from step `distance`, about when the stores' writes are answered.
// Returns the worst latency of a release that the reference model judged
// empty.
Cycle store_scene_run(Env& env, int gap, Cycle distance, uint64_t first_line, EmptyTally& tally) {
  const StoreScene scene = store_scene();
  const Cycle start = env.now;
  std::vector<SopPtr> ops;
  std::vector<SopPtr> storing_ops;
  std::vector<SopPtr> empty_ops;
  std::vector<TxnPtr> stores;
  const Cycle last = distance + static_cast<Cycle>(scene.empty.size());
  for (Cycle step = 0; step < last; ++step) {
    if (step == 0) ops.push_back(env.release(scene.opening));
    for (size_t index = 0; index < scene.storing.size(); ++index) {
      const int ctx = scene.storing[index];
      if (step == index)
        stores.push_back(env.store(static_cast<int>(index % kPorts), (first_line + index) * kLineBytes,
                                   pattern(kLineBytes, ctx), ctx, kScopeSystem, static_cast<int>(index)));
      if (step == index + static_cast<Cycle>(gap)) {
        storing_ops.push_back(env.release(ctx));
        ops.push_back(storing_ops.back());
      }
    }
    if (step >= distance) {
      empty_ops.push_back(env.release(scene.empty[static_cast<size_t>(step - distance)]));
      ops.push_back(empty_ops.back());
    }
    env.run(1);
  }
  if (!wait_ops(env, ops, 5000)) return 0;
  env.wait_all(stores, 5000);

  // The scene as accepted, relative to the opening release
  const Cycle base = ops.front()->accepted;
  std::string text;
  char item[64];
  for (size_t index = 0; index < stores.size(); ++index) {
    expect_okay(env, stores[index], "a system-scope store of the scene");
    const SopPtr& op = storing_ops[index];
    std::snprintf(item, sizeof item, " %d:aw+%" PRIu64 ",b+%" PRIu64 ",rel+%" PRIu64 "+%" PRIu64, op->op.ctx,
                  stores[index]->accepted - base, stores[index]->done_time - base, op->accepted - base,
                  op_latency(op));
    text += item;
    if (op->accepted < stores[index]->accepted + 2)
      env.error("release of ctx %d accepted at %" PRIu64 ", not after its store's AW at %" PRIu64, op->op.ctx,
                op->accepted, stores[index]->accepted);
    if (op->snap.empty) env.error("release of ctx %d was judged empty with its store in flight", op->op.ctx);
  }
  Cycle worst = 0;
  text += " empty:";
  for (const SopPtr& op : empty_ops) {
    std::snprintf(item, sizeof item, " %d@+%" PRIu64 "+%" PRIu64, op->op.ctx, op->accepted - base, op_latency(op));
    text += item;
    if (!op->snap.empty) env.error("release of ctx %d: the reference model found something dirty or in flight", op->op.ctx);
    worst = std::max(worst, op_latency(op));
  }
  if (!ops.front()->snap.empty) env.error("the opening release of ctx %d was not judged empty", scene.opening);
  for (const SopPtr& op : ops) {
    expect_status(env, op, kStatusOk, "a release of the scene");
    if (op->snap.empty && op->cmpl.lines != 0)
      env.error("empty release of ctx %d reported %d lines", op->op.ctx, op->cmpl.lines);
  }
  env.note("gap %d, distance %" PRIu64 ", from %" PRIu64 ", opening +%" PRIu64 ",%s", gap, distance, start,
           op_latency(ops.front()), text.c_str());
  judge(env, ops, tally);
  return worst;
}

}  // namespace

// After a release of one clean context, a few contexts each store one line at
// system scope and release it a few cycles later, while their writes are in
// flight. Empty releases of the other contexts are accepted shortly before
// the home answers those writes. The opening release is accepted 200 cycles
// after the links come up, the gap from each store to its release is 5 cycles
// and the first empty release comes 138 cycles (131 on the large build) after
// the opening one, about 14 cycles before the first answer. +gap= and
// +distance= pick another setting.
TOP_TEST(top_empty_release_after_stores, 100000) {
  env.start();
  env.model.judge_empty_releases = true;
  env.run(kSceneIdle);
  EmptyTally tally;
  const int gap = static_cast<int>(env.plusarg("+gap=", 5));
  const Cycle distance = env.plusarg("+distance=", kContexts == 8 ? 138 : 131);
  store_scene_run(env, gap, distance, kSceneLines, tally);
  report(env, tally, "empty release beside releases of stores in flight");
  full_flush(env);
}

// The same scene over store-to-release gaps of 4 to 8 cycles and a range of
// distances to the empty releases, each scene after the last one drained
TOP_TEST(top_empty_release_after_stores_sweep, 400000) {
  env.start();
  env.model.judge_empty_releases = true;
  EmptyTally tally;
  uint64_t first_line = kSceneLines;
  for (int gap = 4; gap <= 8; ++gap) {
    Cycle worst = 0;
    for (Cycle distance = kSweepFirst; distance <= kSweepLast; ++distance) {
      env.wait_idle(20000);
      env.run(kSceneIdle);
      worst = std::max(worst, store_scene_run(env, gap, distance, first_line, tally));
      first_line += 0x100;
    }
    env.note("gap %d: worst empty release %" PRIu64 " cycles", gap, worst);
  }
  report(env, tally, "empty release beside releases of stores in flight, swept");
  full_flush(env);
}

}  // namespace tb
