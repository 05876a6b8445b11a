// Release order with REL_ACQ, while its acquire waits for the scrub window
#include <algorithm>

#include "helpers.h"

namespace tb {

namespace {

// Acquires that fill the generation window ahead of the REL_ACQ under test
constexpr int kWindowAcquires = 15;

void clear_hooks(Env& env) {
  for (auto& agent : env.home) {
    agent->plan_hook = nullptr;
    agent->answer_hook = nullptr;
  }
}

// Every write of the line is answered ERR and not applied. The first answer's
// cycle lands in failed.
void fail_writes(Env& env, uint64_t line, Cycle& failed) {
  for (auto& agent : env.home) {
    agent->plan_hook = [line](const LinkMsg& msg, AnswerPlan& plan) {
      if (msg.op == kMsgWr && msg.line_addr == line) {
        plan.kind = AnswerPlan::kErr;
        plan.apply = false;
      }
    };
    agent->answer_hook = [&env, line, &failed](const LinkMsg& msg) {
      if (msg.op == kMsgErr && msg.line_addr == line && failed == kNever) failed = env.now;
    };
  }
}

// The first ACK of the line lands in answered
void watch_ack(Env& env, uint64_t line, Cycle& answered) {
  for (auto& agent : env.home)
    agent->answer_hook = [&env, line, &answered](const LinkMsg& msg) {
      if (msg.op == kMsgAck && msg.line_addr == line && answered == kNever) answered = env.now;
    };
}

// The slowest scrub share, then back-to-back acquires, so that the next
// acquire would reuse a generation the scrub has not retired and waits
void fill_generation_window(Env& env) {
  env.ctrl.write(BTH_SCRUB, 0);
  std::vector<SopPtr> acquires;
  for (int index = 0; index < kWindowAcquires; ++index) acquires.push_back(env.acquire(index % kContexts));
  Cycle slowest = 0;
  for (const SopPtr& acquire : acquires) {
    env.wait(acquire, 20000);
    if (acquire->done) slowest = std::max(slowest, op_latency(acquire));
  }
  env.note("%d acquires ahead of the REL_ACQ, the slowest took %" PRIu64 " cycles", kWindowAcquires, slowest);
}

// A store of ctx to the line, then the window filled
void store_and_fill(Env& env, uint64_t line, int seed, int ctx) {
  env.wait(env.store(0, line * kLineBytes, pattern(16, seed), ctx));
  fill_generation_window(env);
}

// A REL_ACQ that is still open 32 cycles after its writeback's answer (an ERR
// when failing), which lands in answered
SopPtr open_rel_acq(Env& env, int ctx, bool all, const Cycle& answered, bool failing) {
  SopPtr rel_acq = env.scope_op(kSopRelAcq, ctx, all);
  env.run_until([&] { return answered != kNever; }, 5000,
                failing ? "ERR of the REL_ACQ's writeback" : "answer of the REL_ACQ's writeback");
  env.run(32);
  if (rel_acq->done)
    env.error("the REL_ACQ completed within 32 cycles of %s, so the case was not exercised",
              failing ? "the ERR" : "its write's answer");
  return rel_acq;
}

void wait_each(Env& env, const std::vector<SopPtr>& ops) {
  for (const SopPtr& op : ops) env.wait(op, 50000);
}

// The REL_ACQ is still open when the later releases are accepted, and stays
// open past the empty-release limit, or the order is not tested
bool held_open(Env& env, const SopPtr& rel_acq, const std::vector<SopPtr>& later, const char* what) {
  if (!rel_acq->done) return false;
  for (const SopPtr& op : later) {
    if (!op->done) return false;
    if (op->accepted >= rel_acq->completed ||
        rel_acq->completed <= op->accepted + static_cast<Cycle>(kEmptyReleaseLimit)) {
      env.error("%s: the REL_ACQ completed at %" PRIu64 ", too soon after release tag %d was accepted at %" PRIu64
                ", so the case was not exercised",
                what, rel_acq->completed, op->op.tag, op->accepted);
      return false;
    }
  }
  return true;
}

// Every later release completes after the earlier one
void expect_after(Env& env, const SopPtr& earlier, const std::vector<SopPtr>& later, const char* what) {
  for (const SopPtr& op : later)
    if (op->done && earlier->done && op->completed <= earlier->completed)
      env.error("%s: release of ctx %d tag %d completed at %" PRIu64 ", not after tag %d at %" PRIu64, what,
                op->op.ctx, op->op.tag, op->completed, earlier->op.tag, earlier->completed);
}

// The first release of the failed context to complete after the ERR reports it
void expect_reported_first(Env& env, const std::vector<SopPtr>& releases, int ctx, Cycle failed, const char* what) {
  SopPtr first;
  for (const SopPtr& op : releases) {
    if (!op->done || op->completed <= failed || !(op->op.all || op->op.ctx == ctx)) continue;
    if (!first || op->completed < first->completed) first = op;
  }
  if (!first) {
    env.error("%s: no release of ctx %d completed after the ERR", what, ctx);
    return;
  }
  if (first->cmpl.status != kStatusLinkErr)
    env.error("%s: tag %d was the first release of ctx %d to complete after the ERR, with status %d", what,
              first->op.tag, ctx, first->cmpl.status);
}

}  // namespace

// A REL_ACQ of ctx 2 writes back the context's store, and the home answers
// ERR. A REL of ctx 2, accepted while the acquire waits for the scrub window,
// completes after the REL_ACQ, which reports the link error.
TOP_TEST(top_rel_acq_holds_later_release, 200000) {
  env.start();
  constexpr int kContext = 2;
  const uint64_t line = line_on_link(0, 0x310);
  Cycle failed = kNever;
  fail_writes(env, line, failed);
  store_and_fill(env, line, 1, kContext);

  SopPtr rel_acq = open_rel_acq(env, kContext, false, failed, true);
  SopPtr later = env.release(kContext);
  wait_each(env, {rel_acq, later});

  expect_status(env, rel_acq, kStatusLinkErr, "REL_ACQ whose writeback was answered ERR");
  expect_status(env, later, kStatusOk, "later release, which drained no failed write");
  if (held_open(env, rel_acq, {later}, "REL_ACQ of ctx 2"))
    env.note("ERR at %" PRIu64 ", release accepted at %" PRIu64 ", REL_ACQ done at %" PRIu64
             ", release done at %" PRIu64,
             failed, later->accepted, rel_acq->completed, later->completed);
  expect_after(env, rel_acq, {later}, "REL_ACQ of ctx 2");
  expect_reported_first(env, {rel_acq, later}, kContext, failed, "REL_ACQ of ctx 2");
  clear_hooks(env);
  full_flush(env);
}

// The same with a REL_ACQ of all contexts. A REL of ctx 5, which stored
// nothing, and one of ctx 2 wait behind it.
TOP_TEST(top_rel_acq_all_holds_other_contexts, 200000) {
  env.start();
  constexpr int kFailed = 2;
  constexpr int kOther = 5;
  const uint64_t line = line_on_link(0, 0x320);
  Cycle failed = kNever;
  fail_writes(env, line, failed);
  store_and_fill(env, line, 2, kFailed);

  SopPtr rel_acq = open_rel_acq(env, 0, true, failed, true);
  SopPtr other = env.release(kOther);
  SopPtr own = env.release(kFailed);
  wait_each(env, {rel_acq, other, own});

  expect_status(env, rel_acq, kStatusLinkErr, "REL_ACQ of all contexts whose writeback was answered ERR");
  expect_status(env, other, kStatusOk, "release of ctx 5");
  expect_status(env, own, kStatusOk, "release of ctx 2 after the REL_ACQ reported its failure");
  if (held_open(env, rel_acq, {other, own}, "REL_ACQ of all contexts"))
    env.note("ERR at %" PRIu64 ", releases accepted at %" PRIu64 " and %" PRIu64 ", REL_ACQ done at %" PRIu64
             ", releases done at %" PRIu64 " and %" PRIu64,
             failed, other->accepted, own->accepted, rel_acq->completed, other->completed, own->completed);
  expect_after(env, rel_acq, {other, own}, "REL_ACQ of all contexts");
  expect_reported_first(env, {rel_acq, other, own}, kFailed, failed, "REL_ACQ of all contexts");
  clear_hooks(env);
  full_flush(env);
}

// A REL_ACQ of ctx 3 holds no release of ctx 4. The release of ctx 4, with
// nothing dirty and nothing in flight, is accepted while the acquire waits for
// the scrub window and completes within the empty-release limit.
TOP_TEST(top_rel_acq_spares_other_context, 200000) {
  env.start();
  constexpr int kHolder = 3;
  constexpr int kFree = 4;
  const uint64_t line = line_on_link(0, 0x330);
  Cycle answered = kNever;
  watch_ack(env, line, answered);
  store_and_fill(env, line, 3, kHolder);

  SopPtr rel_acq = open_rel_acq(env, kHolder, false, answered, false);
  SopPtr spared = env.release(kFree);
  wait_each(env, {spared, rel_acq});

  expect_status(env, rel_acq, kStatusOk, "REL_ACQ of ctx 3");
  expect_status(env, spared, kStatusOk, "release of ctx 4");
  if (spared->done && rel_acq->done) {
    env.note("release of ctx 4 accepted at %" PRIu64 " took %" PRIu64 " cycles, REL_ACQ of ctx 3 done at %" PRIu64,
             spared->accepted, op_latency(spared), rel_acq->completed);
    if (rel_acq->completed <= spared->accepted + static_cast<Cycle>(kEmptyReleaseLimit))
      env.error("the REL_ACQ completed at %" PRIu64 ", within the empty-release limit of the release's acceptance, "
                "so the case was not exercised",
                rel_acq->completed);
    if (op_latency(spared) > static_cast<Cycle>(kEmptyReleaseLimit))
      env.error("release of ctx 4 took %" PRIu64 " cycles, the limit is %d", op_latency(spared), kEmptyReleaseLimit);
  }
  clear_hooks(env);
  full_flush(env);
}

// A release of all contexts waits behind a REL_ACQ of ctx 3 whose acquire
// waits for the scrub window, and a release of ctx 4 accepted after it waits
// behind the release of all contexts in turn
TOP_TEST(top_rel_acq_all_release_chain, 200000) {
  env.start();
  constexpr int kHolder = 3;
  constexpr int kLater = 4;
  const uint64_t line = line_on_link(0, 0x340);
  Cycle answered = kNever;
  watch_ack(env, line, answered);
  store_and_fill(env, line, 4, kHolder);

  SopPtr rel_acq = open_rel_acq(env, kHolder, false, answered, false);
  SopPtr all = env.release(0, true);
  SopPtr later = env.release(kLater);
  wait_each(env, {rel_acq, all, later});

  expect_status(env, rel_acq, kStatusOk, "REL_ACQ of ctx 3");
  expect_status(env, all, kStatusOk, "release of all contexts");
  expect_status(env, later, kStatusOk, "release of ctx 4");
  if (held_open(env, rel_acq, {all, later}, "REL_ACQ of ctx 3"))
    env.note("releases accepted at %" PRIu64 " (all) and %" PRIu64 " (ctx 4), REL_ACQ done at %" PRIu64
             ", releases done at %" PRIu64 " and %" PRIu64,
             all->accepted, later->accepted, rel_acq->completed, all->completed, later->completed);
  expect_after(env, rel_acq, {all}, "REL_ACQ of ctx 3");
  expect_after(env, all, {later}, "release of all contexts");
  clear_hooks(env);
  full_flush(env);
}

}  // namespace tb
