// Completion status of INV_RANGE and of releases around a slow failed write
#include "helpers.h"

namespace tb {

namespace {

enum class Failure { kErr, kPoison, kTimeout };

struct SlowWrite {
  uint64_t line = 0;
  Failure failure = Failure::kErr;
  int delay = 0;
  Cycle arrived = kNever;
  Cycle answered = kNever;
};

// The first WR of the line is answered late (and badly), and its arrival and
// answer land in the record
void hold_write(Env& env, SlowWrite& write) {
  for (auto& agent : env.home) {
    agent->plan_hook = [&env, &write](const LinkMsg& msg, AnswerPlan& plan) {
      if (msg.op != kMsgWr || msg.line_addr != write.line || write.arrived != kNever) return;
      write.arrived = env.now;
      plan.extra_delay = write.delay;
      if (write.failure == Failure::kErr) {
        plan.kind = AnswerPlan::kErr;
        plan.apply = false;
      } else if (write.failure == Failure::kPoison) {
        plan.kind = AnswerPlan::kPoison;
      }
    };
    agent->answer_hook = [&env, &write](const LinkMsg& msg) {
      if (msg.line_addr == write.line && write.arrived != kNever && write.answered == kNever &&
          (msg.op == kMsgAck || msg.op == kMsgErr || msg.op == kMsgPoison))
        write.answered = env.now;
    };
  }
}

void clear_hooks(Env& env) {
  for (auto& agent : env.home) {
    agent->plan_hook = nullptr;
    agent->answer_hook = nullptr;
    agent->arrival_hook = nullptr;
  }
}

void expect_exact(Env& env, const SopPtr& op, int status, const char* what) {
  env.wait(op, 50000);
  if (!op->done) {
    env.error("%s: release tag %d did not complete", what, op->op.tag);
    return;
  }
  if (op->cmpl.status != status)
    env.error("%s: release of ctx %d tag %d completed at %" PRIu64 " with status %d, expected %d", what, op->op.ctx,
              op->op.tag, op->completed, op->cmpl.status, status);
}

// A write-through of ctx 1 that fails long after it reaches home. A release
// of ctx 1 is accepted while it is outstanding and flips the context's
// counter, and an INV_RANGE over the line is rung a little later. The release
// reports the failure, and so must the INV_RANGE, which drained the write
// too. The reference model judges the INV_RANGE's status.
void range_after_release(Env& env, Failure failure, bool shared) {
  env.start();
  CtrlModel& ctrl = env.ctrl;
  constexpr int kContext = 1;
  constexpr int kOther = 2;
  if (failure == Failure::kTimeout) ctrl.set_timeout(256);
  const uint64_t line = line_on_link(0, 0x3A0 + static_cast<uint64_t>(failure) * 4 + (shared ? 2 : 0), 9);
  SlowWrite write;
  write.line = line;
  write.failure = failure;
  write.delay = failure == Failure::kTimeout ? 1500 : 1200;

  // A device store of another context first makes the write-through's bytes
  // shared, so it is counted against the shared counter
  if (shared) {
    TxnPtr other = ctrl.store(1 % kPorts, line * kLineBytes, pattern(16, 7), kOther);
    env.wait(other);
    expect_okay(env, other, "device store of the other context");
  }
  hold_write(env, write);
  TxnPtr through = ctrl.store(0, line * kLineBytes, pattern(16, 3), kContext, kScopeSystem);
  env.wait(through);
  expect_okay(env, through, "write-through");
  env.run_until([&] { return write.arrived != kNever; }, 2000, "the write-through at its home");

  SopPtr release = env.release(kContext);
  env.run_until([&] { return release->accepted != kNever; }, 200, "acceptance of the release");
  env.run(24);
  const uint64_t owed_before = env.model.figures.range_failures_owed;
  CmdPtr range = ctrl.command(kSopInvRange, 0, false, kScopeSystem, 0x51, (line & ~uint64_t{63}) * kLineBytes, 64);
  ctrl.complete(range, 20000);

  const int status = failure == Failure::kErr      ? kStatusLinkErr
                     : failure == Failure::kPoison ? kStatusPoison
                                                   : kStatusTimeout;
  expect_exact(env, release, status, "release accepted while the write was outstanding");

  // The case needs the write outstanding at the doorbell and failing after it
  if (!range->done) return;
  const Cycle failed = failure == Failure::kTimeout ? write.arrived + 256 : write.answered;
  if (write.arrived == kNever || range->rung <= release->accepted || write.arrived >= range->rung ||
      failed == kNever || failed <= range->rung + 16)
    env.error("the write (sent at %" PRIu64 ", failed from %" PRIu64 ") was not outstanding while the release "
              "(accepted at %" PRIu64 ") and the INV_RANGE (rung at %" PRIu64 ") started, so the case was not exercised",
              write.arrived, failed, release->accepted, range->rung);
  if (release->done && release->completed <= failed)
    env.error("the release completed at %" PRIu64 ", before the write failed", release->completed);
  if (range->sop.completed <= failed)
    env.error("INV_RANGE record popped at %" PRIu64 ", before the write failed at %" PRIu64, range->sop.completed,
              failed);
  if (env.model.figures.range_failures_owed == owed_before)
    env.error("the reference model owed the INV_RANGE no failure, so its status was not judged");
  env.note("write sent at %" PRIu64 ", failed from %" PRIu64 ", release accepted at %" PRIu64 " and completed at %"
           PRIu64 " with status %d, INV_RANGE rung at %" PRIu64 " with record %#010x",
           write.arrived, failed, release->accepted, release->completed, release->cmpl.status, range->rung,
           range->record);

  // The INV_RANGE clears no sticky status, and the release already took it
  clear_hooks(env);
  env.run(failure == Failure::kTimeout ? 2000 : 400);
  expect_exact(env, env.release(kContext), kStatusOk, "next release of the context");
  if (shared) expect_exact(env, env.release(kOther), status, "first release of the other context");
  full_flush(env);
}

}  // namespace

TOP_TEST(top_range_status_after_release, 200000) { range_after_release(env, Failure::kErr, false); }
TOP_TEST(top_range_status_after_release_shared, 200000) { range_after_release(env, Failure::kErr, true); }
TOP_TEST(top_range_status_after_release_poison, 200000) { range_after_release(env, Failure::kPoison, false); }
TOP_TEST(top_range_status_after_release_timeout, 200000) { range_after_release(env, Failure::kTimeout, false); }

namespace {

// Cycles after a write's answer within which a release that did not wait for
// it may leave its failure to the next release
constexpr Cycle kReportMargin = 16;

// A failed writeback of a shared line, answered while a release X of ctx 1
// that did not wait for it is still open, behind a slow write of its own. A
// later release Y of ctx 1 drains the writeback's shared epoch and completes
// after X. Exactly one of them reports the failure. X must be the one when it
// completes more than 16 cycles after the ERR, and Y when X completes first. Release Z of ctx 2
// sent the writeback and reports it, and ctx 3, which never stored, hears of
// it once too. The own write's extra delay sets how long after the ERR X
// completes. Returns whether the releases met as the case needs.
bool shared_failure_round(Env& env, int round, int own_delay, bool must_meet) {
  const uint64_t own = line_on_link(0, 0x3C0 + 8 * static_cast<uint64_t>(round), 4);
  const uint64_t shared = line_on_link(kLinks - 1, 0x3C4 + 8 * static_cast<uint64_t>(round), 12);
  SlowWrite slow;
  slow.line = own;
  slow.delay = own_delay;
  Cycle shared_arrived = kNever;
  Cycle shared_answered = kNever;
  for (auto& agent : env.home) {
    agent->plan_hook = [&](const LinkMsg& msg, AnswerPlan& plan) {
      if (msg.op != kMsgWr) return;
      if (msg.line_addr == own && slow.arrived == kNever) {
        slow.arrived = env.now;
        plan.extra_delay = slow.delay;
      }
      if (msg.line_addr == shared && shared_arrived == kNever) {
        shared_arrived = env.now;
        plan.kind = AnswerPlan::kErr;
        plan.apply = false;
        plan.extra_delay = 300;
      }
    };
    agent->answer_hook = [&](const LinkMsg& msg) {
      if (msg.op == kMsgAck && msg.line_addr == own && slow.answered == kNever) slow.answered = env.now;
      if (msg.op == kMsgErr && msg.line_addr == shared && shared_answered == kNever) shared_answered = env.now;
    };
  }

  // Release X writes the own line and waits for the slow ACK
  TxnPtr store = env.store(0, own * kLineBytes, pattern(32, round + 1), 1);
  env.wait(store);
  expect_okay(env, store, "store of ctx 1");
  SopPtr first = env.release(1);
  env.run_until([&] { return slow.arrived != kNever; }, 2000, "the writeback of ctx 1's line");
  env.run(100);

  // The shared line, dirtied by both contexts after X's pass, goes home with
  // release Z
  std::vector<TxnPtr> stores{env.store(0, shared * kLineBytes, pattern(8, round + 2), 1),
                             env.store(1 % kPorts, shared * kLineBytes + 32, pattern(8, round + 3), 2)};
  env.wait_all(stores);
  for (const TxnPtr& txn : stores) expect_okay(env, txn, "store to the shared line");
  SopPtr sender = env.release(2);
  env.run_until([&] { return shared_arrived != kNever; }, 2000, "the writeback of the shared line");

  // Release Y is accepted while that writeback is outstanding
  env.run(20);
  SopPtr drainer = env.release(1);
  env.run_until([&] { return drainer->accepted != kNever; }, 200, "acceptance of the second release of ctx 1");
  env.wait(first, 20000);
  env.wait(drainer, 20000);
  env.wait(sender, 20000);
  clear_hooks(env);

  const bool met = first->done && drainer->done && shared_answered != kNever && slow.answered != kNever &&
                   first->accepted < shared_arrived && sender->accepted < shared_arrived &&
                   drainer->accepted > shared_arrived && drainer->accepted < shared_answered &&
                   drainer->completed > first->completed;
  env.note("round %d: X accepted %" PRIu64 " completed %" PRIu64 " status %d, shared WR %" PRIu64 " ERR %" PRIu64
           ", Y accepted %" PRIu64 " completed %" PRIu64 " status %d, slow ACK %" PRIu64,
           round, first->accepted, first->completed, first->cmpl.status, shared_arrived, shared_answered,
           drainer->accepted, drainer->completed, drainer->cmpl.status, slow.answered);
  if (!met && must_meet)
    env.error("round %d: the releases and the failed writeback did not meet as the case needs", round);

  if (met && first->completed <= shared_answered) {
    // X completed before the failure, so Y reports it
    expect_exact(env, first, kStatusOk, "release X of ctx 1, completed ahead of the ERR");
    expect_exact(env, drainer, kStatusLinkErr, "release Y of ctx 1, which drained the failed writeback");
  } else if (met && first->completed > shared_answered + kReportMargin) {
    expect_exact(env, first, kStatusLinkErr, "release X of ctx 1, open across the ERR");
    expect_exact(env, drainer, kStatusOk, "release Y of ctx 1, which drained the failed writeback");
  } else if (met) {
    const int reports = (first->cmpl.status == kStatusLinkErr) + (drainer->cmpl.status == kStatusLinkErr);
    const int clean = (first->cmpl.status == kStatusOk) + (drainer->cmpl.status == kStatusOk);
    if (reports != 1 || clean != 1)
      env.error("round %d: X (status %d) completed within %" PRIu64 " cycles of the ERR and Y (status %d) after it, "
                "and exactly one of them must report it",
                round, first->cmpl.status, kReportMargin, drainer->cmpl.status);
  }
  expect_exact(env, sender, kStatusLinkErr, "release of ctx 2 that sent the writeback");
  expect_exact(env, env.release(3), kStatusLinkErr, "first release of ctx 3");
  expect_exact(env, env.release(3), kStatusOk, "second release of ctx 3");
  expect_exact(env, env.release(1), kStatusOk, "third release of ctx 1");
  expect_exact(env, env.release(2), kStatusOk, "second release of ctx 2");
  full_flush(env);
  return met;
}

}  // namespace

// X completes about 1,400 cycles after the ERR
TOP_TEST(top_shared_failure_reported_once, 200000) {
  env.start();
  shared_failure_round(env, 0, 1800, true);
}

// X completes from just before the ERR to about 40 cycles after it, across
// the margin
TOP_TEST(top_shared_failure_reported_once_sweep, 400000) {
  env.start();
  int met = 0;
  int rounds = 0;
  for (int delay = 416; delay <= 462; delay += 2, ++rounds) met += shared_failure_round(env, rounds, delay, false);
  if (met < rounds / 2) env.error("only %d of %d rounds met as the case needs", met, rounds);
  env.note("%d of %d rounds met as the case needs", met, rounds);
}

}  // namespace tb
