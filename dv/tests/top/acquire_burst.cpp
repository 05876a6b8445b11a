// An empty release or device-scope operation accepted behind a burst of
// acquire completions
#include <algorithm>

#include "helpers.h"

namespace tb {

namespace {

constexpr int kDirtyLines = 24;
constexpr int kEarlierAcquires = 42;
constexpr int kQueuedAcquires = 14;
constexpr int kFastestScrub = 3;
constexpr int kRounds = 10;
// Acquires that go at once when the scrub has retired every generation
constexpr int kWindowRoom = 15;
// Scrub passes without acquires before a round
constexpr int kIdlePasses = 3;
// A round is on target when this many queued acquires complete within the
// 16 cycles from the first of them, which comes within a cycle of where it
// was aimed
constexpr int kBurstMinimum = 12;

// Device-scope hits of ctx 1 on every port while `hitting` is set
void hit_traffic(Env& env, const std::vector<uint64_t>& lines, const bool& hitting) {
  env.per_cycle.push_back([&env, &lines, &hitting] {
    if (!hitting) return;
    for (int port = 0; port < kPorts; ++port)
      if (env.gpu[static_cast<size_t>(port)]->queued() < 2)
        env.load(port, lines[env.rng.below(lines.size())] * kLineBytes, kLineBytes, 1, kScopeDevice,
                 static_cast<int>(env.rng.below(64)));
  });
}

// Completion cycles of the acquires that waited for the scrub window, which
// the scrub lets go in bursts, one burst per scrub pass
std::vector<Cycle> burst_starts(const std::vector<SopPtr>& acquires) {
  std::vector<Cycle> completions;
  for (const SopPtr& acquire : acquires)
    if (acquire->done && acquire->completed > acquire->accepted + 8) completions.push_back(acquire->completed);
  std::sort(completions.begin(), completions.end());
  std::vector<Cycle> starts;
  for (size_t index = 0; index < completions.size(); ++index)
    if (index == 0 || completions[index] > completions[index - 1] + 2) starts.push_back(completions[index]);
  return starts;
}

// Acquires that the window has room for, back to back, and one more. Each of
// the first must complete at once, or the scrub had not retired every
// generation, and the last must wait, so that the scrub takes its slots
// ahead of the ports from then on. The last one is returned, still open.
SopPtr fill_window(Env& env, Cycle& first_accepted) {
  std::vector<SopPtr> fillers;
  for (int index = 0; index <= kWindowRoom; ++index) fillers.push_back(env.acquire(index % kContexts));
  SopPtr waiting = fillers.back();
  fillers.pop_back();
  for (const SopPtr& acquire : fillers) env.wait(acquire, 50000);
  env.run_until([&] { return waiting->accepted != kNever; }, 2000, "acceptance of an acquire");
  env.run(8);
  first_accepted = fillers.front()->accepted;
  for (const SopPtr& acquire : fillers)
    if (!acquire->done || op_latency(acquire) > 8) {
      env.error("acquire tag %d of the %d that the window should have room for took %" PRIu64 " cycles",
                acquire->op.tag, kWindowRoom, op_latency(acquire));
      return nullptr;
    }
  if (waiting->done) {
    env.error("acquire tag %d completed at once, after %d others, so the window was not full", waiting->op.tag,
              kWindowRoom);
    return nullptr;
  }
  return waiting;
}

// Ctx 1 dirties its lines and SCRUB goes to its fastest share. The earlier
// acquires, queued back to back, show how long after the first of them the
// scrub lets the waiting ones go. Each round starts once the scrub has
// retired every generation. It fills the window and leaves one acquire
// waiting, then queues 13 more acquires and the operation under test back to
// back, with device-scope hits of ctx 1 from then until they complete. The
// push is timed so that the acquires' burst starts `lead` cycles after the
// operation's acceptance, and the timing is corrected for the next round. The
// operation must complete within the empty-release limit in every round, and
// at least one round must have its burst where it was aimed.
void operation_behind_burst(Env& env, int op, int scope, int64_t lead) {
  env.start();
  std::vector<uint64_t> lines;
  std::vector<TxnPtr> stores;
  for (int index = 0; index < kDirtyLines; ++index) {
    lines.push_back(0x900000 + static_cast<uint64_t>(index) * 37);
    stores.push_back(env.store(index % kPorts, lines.back() * kLineBytes, pattern(kLineBytes, index), 1));
  }
  env.wait_all(stores);
  env.ctrl.write(BTH_SCRUB, kFastestScrub);
  bool hitting = false;
  hit_traffic(env, lines, hitting);

  std::vector<SopPtr> earlier;
  for (int index = 0; index < kEarlierAcquires; ++index) earlier.push_back(env.acquire(index % kContexts));
  for (const SopPtr& acquire : earlier) env.wait(acquire, 50000);
  const std::vector<Cycle> bursts = burst_starts(earlier);
  if (bursts.size() < 2) {
    env.error("the earlier acquires gave %zu bursts, too few to time the scrub passes", bursts.size());
    return;
  }
  const Cycle period = bursts[1] - bursts[0];
  const int64_t delay = static_cast<int64_t>(bursts[0] - earlier.front()->accepted);
  int64_t push_after = delay - lead - kQueuedAcquires;
  env.note("the first burst of the earlier acquires came %" PRId64 " cycles after the first of them, the next %" PRIu64
           " cycles later",
           delay, period);

  int aimed = 0;
  Cycle worst = 0;
  for (int round = 0; round < kRounds && aimed < 2; ++round) {
    env.run(kIdlePasses * period);
    Cycle first = 0;
    SopPtr waiting = fill_window(env, first);
    if (!waiting) break;
    const int64_t wait = static_cast<int64_t>(first) + push_after - static_cast<int64_t>(env.now);
    if (wait < 0) {
      env.error("round %d: the window filled too late to aim the burst", round);
      break;
    }
    env.run(static_cast<Cycle>(wait));

    std::vector<SopPtr> queued = {waiting};
    for (int index = 1; index < kQueuedAcquires; ++index) queued.push_back(env.acquire(index % kContexts));
    hitting = true;
    SopPtr measured = env.scope_op(op, 2, false, scope);
    env.wait(measured, 50000);
    for (const SopPtr& acquire : queued) env.wait(acquire, 50000);
    hitting = false;
    if (!measured->done || !queued.back()->done) {
      env.error("round %d: the operation or the queued acquires did not complete", round);
      break;
    }
    if (measured->accepted != queued.back()->accepted + 1)
      env.error("round %d: the operation was accepted at %" PRIu64 ", not in the cycle after the last acquire (%" PRIu64
                ")",
                round, measured->accepted, queued.back()->accepted);

    // Where the burst fell
    Cycle start = kNever;
    for (const SopPtr& acquire : queued) start = std::min(start, acquire->completed);
    int burst = 0;
    for (const SopPtr& acquire : queued)
      if (acquire->completed < start + 16) ++burst;
    const int64_t offset = static_cast<int64_t>(start) - static_cast<int64_t>(measured->accepted);
    const bool on_target = burst >= kBurstMinimum && offset >= lead - 1 && offset <= lead + 1;
    if (on_target) ++aimed;
    worst = std::max(worst, op_latency(measured));
    env.note("round %d: operation accepted at %" PRIu64 ", completed after %" PRIu64 " cycles; %d of the %d queued "
             "acquires completed from %" PRIu64 " to %" PRIu64 ", %" PRId64 " cycles after the acceptance (aimed at %"
             PRId64 ")%s",
             round, measured->accepted, op_latency(measured), burst, kQueuedAcquires, start, start + 15, offset, lead,
             on_target ? ", on target" : "");
    if (op_latency(measured) > static_cast<Cycle>(kEmptyReleaseLimit))
      env.error("round %d: the operation took %" PRIu64 " cycles, the limit is %d", round, op_latency(measured),
                kEmptyReleaseLimit);

    // Timing for the next round. Near the aim the burst can move by two
    // cycles when the push moves by one, so the last steps are single cycles.
    if (on_target) continue;
    const int64_t error = offset - lead;
    push_after += error > 3 || error < -3 ? error : (error > 0 ? 1 : -1);
  }
  if (aimed == 0)
    env.error("no round had a burst of %d or more acquire completions starting within a cycle of %" PRId64
              " cycles after the operation's acceptance, so the case was not exercised",
              kBurstMinimum, lead);
  env.note("%d rounds on target, the slowest operation took %" PRIu64 " cycles", aimed, worst);
  full_flush(env);
}

}  // namespace

// A system-scope release of ctx 2, which has nothing dirty and nothing in
// flight, with the burst starting as it would otherwise complete
TOP_TEST(top_empty_release_behind_acquires, 200000) { operation_behind_burst(env, kSopRel, kScopeSystem, 12); }

// A device-scope release of ctx 2, which completes at once, with the burst
// starting in the cycle of its acceptance
TOP_TEST(top_device_op_behind_acquires, 200000) { operation_behind_burst(env, kSopRel, kScopeDevice, 0); }

}  // namespace tb
