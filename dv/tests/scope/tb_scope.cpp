// Scope engine unit tests: directed cases and random runs on fixed seeds
#include <algorithm>
#include <cstdlib>
#include <cstring>
#include <map>

#include "scope_env.h"

using namespace scope_tb;

namespace {

constexpr long kEmptyReleaseLimit = 24;

struct Result {
  std::string figures;
};

void expect(Env& env, bool condition, const char* format, ...) {
  if (condition) return;
  char text[512];
  va_list args;
  va_start(args, format);
  vsnprintf(text, sizeof(text), format, args);
  va_end(args);
  env.fail("%s", text);
}

void wait_init(Env& env) { env.run(env.cfg.init_cycles + 4); }

long latency(const Env& env, int cmd) { return env.cmds[cmd].first_valid - env.cmds[cmd].accept; }

// Issue a command and wait for its completion
int complete(Env& env, int src, int op, int ctx, bool all = false, int scope = SCOPE_SYS) {
  int cmd = env.issue(src, op, ctx, all, scope);
  env.wait_done(cmd);
  return cmd;
}

// Address in the store pool owned by a given slice, distinct per call
uint64_t next_addr(Env& env, int slice) {
  static std::set<uint64_t> used;
  for (;;) {
    uint64_t addr = env.random_addr_for_slice(slice);
    if (used.insert(addr).second) return addr;
  }
}

// A release with nothing dirty and nothing in flight, on both sources and
// for a context and for context ALL
void test_empty_latency(Env& env, Result& result) {
  wait_init(env);
  long worst = 0;
  const std::pair<int, bool> releases[] = {{0, false}, {3, false}, {kCtx - 1, false}, {0, true}};
  for (int src = 0; src < 2; src++) {
    for (auto [ctx, all] : releases) {
      worst = std::max(worst, latency(env, complete(env, src, OP_REL, ctx, all)));
      env.run(3);
    }
  }
  expect(env, worst <= kEmptyReleaseLimit, "empty release took %ld cycles, limit %ld", worst,
         kEmptyReleaseLimit);
  result.figures = "empty release latency " + std::to_string(worst) + " cycles (limit 24)";
}

// A second release of a context accepted while the first one's pass runs
// joins the next pass and completes after the first
void test_second_during_pass(Env& env, Result&) {
  env.cfg.p_flush_stall = 0.6;
  env.cfg.ack_min = 20;
  env.cfg.ack_max = 80;
  wait_init(env);
  const int ctx = 3;
  for (int i = 0; i < 30; i++) env.add_dirty(next_addr(env, i % kSlices), ctx, false);
  env.run(2);
  int first = env.issue(kSrcSop, OP_REL, ctx);
  env.run_until([&] { return !env.passes.empty(); }, 200, "first pass");
  env.run(6);
  for (int i = 0; i < 10; i++) env.add_dirty(next_addr(env, i % kSlices), ctx, false);
  env.run(2);
  int second = env.issue(kSrcSop, OP_REL, ctx);
  env.run_until([&] { return env.cmds[second].accept >= 0; }, 50, "second acceptance");
  expect(env, env.passes[0].end < 0, "second release was not accepted during the first pass");
  env.wait_done(first);
  env.wait_done(second);
  const Cmd& a = env.cmds[first];
  const Cmd& b = env.cmds[second];
  expect(env, a.lines == 30, "first release lines %d, expected 30", a.lines);
  expect(env, b.lines == 10, "second release lines %d, expected 10", b.lines);
  expect(env, b.first_valid > a.first_valid, "second release completed first");
  expect(env, env.passes.size() == 2, "%zu passes, expected 2", env.passes.size());
}

// A release of context 5 after a pass of context 3 flushed a line that both
// wrote: context 5 is clean and skips the pass, but waits for that write
void test_shared_after_pass(Env& env, Result& result) {
  env.cfg.ack_min = 300;
  env.cfg.ack_max = 300;
  wait_init(env);
  for (int i = 0; i < 4; i++) env.add_dirty(next_addr(env, i % kSlices), 3, false);
  int shared = env.add_dirty(next_addr(env, 0), 5, true);
  env.run(2);
  int first = env.issue(kSrcSop, OP_REL, 3);
  env.run_until([&] { return !env.passes.empty() && env.passes[0].end >= 0; }, 400, "pass end");
  env.run(2);
  int second = env.issue(kSrcCmd, OP_REL, 5);
  env.wait_done(first, 2000);
  env.wait_done(second, 2000);
  const Write& w = env.writes[env.items[shared].write];
  const Cmd& b = env.cmds[second];
  expect(env, w.shared && w.from_pass, "shared line not flushed by the first pass");
  expect(env, b.first_valid > w.acked, "context 5 completed at %ld before the shared write's ack at %ld",
         b.first_valid, w.acked);
  expect(env, b.lines == 0, "context 5 lines %d, expected 0", b.lines);
  expect(env, env.passes.size() == 1, "context 5 started a pass");
  result.figures = "context 5 waited " + std::to_string(b.first_valid - b.accept) + " cycles";
}

// A failed eviction writeback is reported by the next release of its context
void test_eviction_failure(Env& env, Result&) {
  wait_init(env);
  const int ctx = 4;
  int line = env.add_dirty(next_addr(env, 0), ctx, false);
  env.force_next_write(ST_LINK_ERR, 20);
  env.evict(line);
  env.run(40);
  int first = complete(env, kSrcSop, OP_REL, ctx);
  expect(env, env.cmds[first].status == ST_LINK_ERR, "release status %d, expected link error",
         env.cmds[first].status);
  int other = complete(env, kSrcSop, OP_REL, 2);
  expect(env, env.cmds[other].status == ST_OK, "other context reported %d", env.cmds[other].status);
  int again = complete(env, kSrcSop, OP_REL, ctx);
  expect(env, env.cmds[again].status == ST_OK, "failure reported twice");

  // The same with the failed write still in flight at acceptance
  line = env.add_dirty(next_addr(env, kSlices - 1), ctx, false);
  env.force_next_write(ST_POISON, 150);
  env.evict(line);
  env.run(5);
  int late = complete(env, kSrcCmd, OP_REL, ctx);
  expect(env, env.cmds[late].status == ST_POISON, "in-flight failure reported as %d",
         env.cmds[late].status);
  expect(env, env.cmds[late].first_valid > env.writes[env.items[line].write].acked,
         "release completed before the failed write's ack");
}

// A failed write of a shared line reaches the next release of every context
void test_shared_failure(Env& env, Result&) {
  wait_init(env);
  int line = env.add_dirty(next_addr(env, 0), 1, true);
  env.force_next_write(ST_POISON, 30);
  env.evict(line);
  env.run(50);
  std::map<int, int> expected = {{1, ST_POISON}, {2, ST_POISON}, {kCtx - 1, ST_POISON}};
  for (auto [ctx, status] : expected) {
    int cmd = complete(env, kSrcSop, OP_REL, ctx);
    expect(env, env.cmds[cmd].status == status, "context %d status %d, expected %d", ctx,
           env.cmds[cmd].status, status);
  }
  for (int ctx : {1, 2}) {
    int cmd = complete(env, kSrcCmd, OP_REL, ctx);
    expect(env, env.cmds[cmd].status == ST_OK, "context %d reported the failure again", ctx);
  }
}

// A shared-line write that fails while a release of context 3 waits for its
// own writeback is reported by that release, and never again to context 3.
// The write is counted in the shared epoch that the release has just opened,
// so the next release of context 3 drains that epoch.
void test_shared_failure_once(Env& env, Result&) {
  wait_init(env);
  const int ctx = 3;
  const int writer = 5;
  int own = env.add_dirty(next_addr(env, 0), ctx, false);
  env.run(2);
  env.force_next_write(ST_OK, 300);
  int first = env.issue(kSrcSop, OP_REL, ctx);
  env.run_until([&] { return env.items[own].cleaned >= 0; }, 400, "the pass writeback");
  env.run(20);
  int shared = env.add_dirty(next_addr(env, kSlices - 1), writer, true);
  env.force_next_write(ST_LINK_ERR, 20);
  env.evict(shared);
  env.wait_done(first);
  const Write& w = env.writes[env.items[shared].write];
  expect(env, w.acked >= 0 && w.acked < env.cmds[first].first_valid,
         "the shared write was answered at %ld, after the release completed at %ld", w.acked,
         env.cmds[first].first_valid);
  expect(env, env.cmds[first].status == ST_LINK_ERR, "first release status %d, expected link error",
         env.cmds[first].status);
  int second = complete(env, kSrcCmd, OP_REL, ctx);
  expect(env, env.cmds[second].status == ST_OK, "shared failure reported twice to context %d (status %d)",
         ctx, env.cmds[second].status);
  int other = complete(env, kSrcSop, OP_REL, writer);
  expect(env, env.cmds[other].status == ST_LINK_ERR, "writer release status %d, expected link error",
         env.cmds[other].status);
  int again = complete(env, kSrcSop, OP_REL, writer);
  expect(env, env.cmds[again].status == ST_OK, "shared failure reported twice to context %d", writer);
  int all = complete(env, kSrcCmd, OP_REL, 0, true);
  expect(env, env.cmds[all].status == ST_LINK_ERR, "release of all contexts status %d, expected link error",
         env.cmds[all].status);
  int all_again = complete(env, kSrcCmd, OP_REL, 0, true);
  expect(env, env.cmds[all_again].status == ST_OK, "shared failure reported twice to the release of all");
}

// A range invalidation waits for an unrelated context's write in flight, and
// its own failed writeback reaches the owner's next release as well
void test_range_waits(Env& env, Result& result) {
  wait_init(env);
  env.force_next_write(ST_OK, 400);
  env.write_through(0, 7, false);
  env.run(3);
  const uint64_t base = env.cfg.addr_base + 64;
  for (uint64_t line : {base + 1, base + 5, base + 9}) env.add_dirty(line, 2, false);
  env.run(2);
  int cmd = env.issue(kSrcCmd, OP_INV, 0, false, SCOPE_DEV, base, 16);
  env.wait_done(cmd, 2000);
  const Cmd& c = env.cmds[cmd];
  const Write& pending = env.writes[0];
  expect(env, c.first_valid > pending.acked, "range completed at %ld before the write's ack at %ld",
         c.first_valid, pending.acked);
  expect(env, c.lines == 3, "range lines %d, expected 3", c.lines);
  expect(env, c.status == ST_OK, "range status %d", c.status);
  result.figures = "range completed " + std::to_string(c.first_valid - pending.acked) +
                   " cycles after the unrelated ack";

  int line = env.add_dirty(base + 3, 6, false);
  env.run(2);
  env.force_next_write(ST_TIMEOUT, 10);
  int second = env.issue(kSrcCmd, OP_INV, 0, false, SCOPE_SYS, base + 3, 1);
  env.wait_done(second);
  expect(env, env.items[line].cleaned >= 0, "range left its line dirty");
  expect(env, env.cmds[second].status == ST_TIMEOUT, "range status %d, expected timeout",
         env.cmds[second].status);
  int release = complete(env, kSrcSop, OP_REL, 6);
  expect(env, env.cmds[release].status == ST_TIMEOUT, "owner release status %d, expected timeout",
         env.cmds[release].status);
  int again = complete(env, kSrcSop, OP_REL, 6);
  expect(env, env.cmds[again].status == ST_OK, "timeout reported twice");
}

// Twenty acquires back to back, with fills and MSHRs in every slice; each
// must finish within two urgent scrub passes plus one MSHR life
void test_acquire_window(Env& env, Result& result) {
  env.cfg.p_fill = 0.3;
  env.cfg.p_mshr = 0.02;
  wait_init(env);
  const long bound = 2L * env.cfg.scrub_sets * env.cfg.scrub_urgent_period +
                     env.cfg.mshr_life_max + 64;
  long worst = 0;
  for (int i = 0; i < 20; i++) {
    int cmd = env.issue(i % 2, OP_ACQ, i % kCtx);
    env.wait_done(cmd, 4 * bound);
    long cycles = latency(env, cmd);
    worst = std::max(worst, cycles);
    expect(env, cycles <= bound, "acquire %d took %ld cycles, bound %ld", i, cycles, bound);
  }
  long wraps = 0;
  for (const FakeSlice& slice : env.slices) wraps += slice.scrub_wraps;
  expect(env, env.bumps.size() == 20, "%zu generation bumps for 20 acquires", env.bumps.size());
  expect(env, wraps > 0, "the window never needed a scrub pass");

  // Acquires waiting together share one bump
  size_t before = env.bumps.size();
  std::vector<int> batch;
  for (int i = 0; i < 4; i++) batch.push_back(env.issue(i % 2, i == 3 ? OP_REL_ACQ : OP_ACQ, i));
  for (int cmd : batch) env.wait_done(cmd, 4 * bound);
  expect(env, env.bumps.size() - before <= 4, "more bumps than acquires");
  result.figures = "worst acquire " + std::to_string(worst) + " cycles (bound " +
                   std::to_string(bound) + "), " + std::to_string(wraps) + " scrub passes";
}

// A write-through that fails is outstanding when an INV_RANGE is accepted,
// 20 cycles after a release of its context, whose group flips the context's
// counter first. The range still waits for the write, and owes its status.
void test_range_after_release_flip(Env& env, Result& result) {
  wait_init(env);
  env.force_next_write(ST_LINK_ERR, 400);
  env.write_through(0, 6, false);
  env.run(3);
  int release = env.issue(kSrcSop, OP_REL, 6);
  env.run(20);
  const uint64_t base = env.cfg.addr_base + 64;
  int range = env.issue(kSrcCmd, OP_INV, 0, false, SCOPE_SYS, base, 4);
  env.wait_done(range, 2000);
  env.wait_done(release, 2000);
  const Cmd& c = env.cmds[range];
  const Write& pending = env.writes[0];
  expect(env, pending.issue < c.accept, "the write-through was issued at %ld, after the range",
         pending.issue);
  expect(env, c.first_valid > pending.acked, "range completed at %ld before the write's ack at %ld",
         c.first_valid, pending.acked);
  expect(env, c.status == ST_LINK_ERR, "range status %d, expected link error", c.status);
  expect(env, env.cmds[release].status == ST_LINK_ERR, "release status %d, expected link error",
         env.cmds[release].status);
  result.figures = "range status " + std::to_string(c.status) + ", release status " +
                   std::to_string(env.cmds[release].status);
}

// A failure answered well before the range is left to the next release of
// its context, although the range drains the epoch that holds it
void test_range_skips_earlier_failure(Env& env, Result& result) {
  wait_init(env);
  env.force_next_write(ST_LINK_ERR, 5);
  env.write_through(0, 3, false);
  env.run(60);
  expect(env, env.writes.size() == 1 && env.writes[0].acked >= 0, "the write-through was not answered");
  const uint64_t base = env.cfg.addr_base + 64;
  int range = env.issue(kSrcCmd, OP_INV, 0, false, SCOPE_SYS, base, 4);
  env.wait_done(range, 2000);
  expect(env, env.cmds[range].status == ST_OK, "range status %d, expected ok", env.cmds[range].status);
  int release = complete(env, kSrcSop, OP_REL, 3);
  expect(env, env.cmds[release].status == ST_LINK_ERR, "release status %d, expected link error",
         env.cmds[release].status);
  result.figures = "range status " + std::to_string(env.cmds[range].status) + ", release status " +
                   std::to_string(env.cmds[release].status);
}

// A write sent after the range's own flip of its counter, and answered with
// ERR while the range still waits for an older write, counts in its status
void test_range_counts_later_failure(Env& env, Result& result) {
  wait_init(env);
  env.force_next_write(ST_OK, 400);
  env.write_through(0, 7, false);
  env.run(3);
  const uint64_t base = env.cfg.addr_base + 64;
  int range = env.issue(kSrcCmd, OP_INV, 0, false, SCOPE_SYS, base, 4);
  env.run_until([&] { return env.cmds[range].accept >= 0; }, 200, "range acceptance");
  env.run(60);
  env.force_next_write(ST_LINK_ERR, 50);
  env.write_through(kSlices - 1, 5, false);
  env.wait_done(range, 2000);
  const Cmd& c = env.cmds[range];
  const Write& late = env.writes.back();
  expect(env, late.issue > c.accept + 40 && late.acked < c.first_valid,
         "the late write was issued at %ld and answered at %ld, range accepted %ld and completed %ld",
         late.issue, late.acked, c.accept, c.first_valid);
  expect(env, c.status == ST_LINK_ERR, "range status %d, expected link error", c.status);
  int release = complete(env, kSrcSop, OP_REL, 5);
  expect(env, env.cmds[release].status == ST_LINK_ERR, "release status %d, expected link error",
         env.cmds[release].status);
  result.figures = "range status " + std::to_string(c.status) + ", release status " +
                   std::to_string(env.cmds[release].status);
}

// Walk modes, routing and coverage; the checks sit in the scoreboard
void test_range_walks(Env& env, Result&) {
  env.cfg.p_inv_ready = 0.5;
  wait_init(env);
  const uint64_t base = env.cfg.addr_base + 100;
  for (int i = 0; i < 12; i++) env.add_dirty(base + 7 * i, i % kCtx, i % 5 == 0);
  env.run(2);
  int by_line = env.issue(kSrcCmd, OP_INV, 0, false, SCOPE_SYS, base, 100);
  env.wait_done(by_line, 5000);
  expect(env, env.cmds[by_line].lines == 12, "line walk lines %d, expected 12",
         env.cmds[by_line].lines);

  for (int i = 0; i < 12; i++) env.add_dirty(base + 3000 + 11 * i, i % kCtx, false);
  env.run(2);
  int by_set = env.issue(kSrcCmd, OP_INV, 0, false, SCOPE_SYS, base + 2900, kSets * kSlices);
  env.wait_done(by_set, 20000);
  expect(env, env.cmds[by_set].lines == 12, "set walk lines %d, expected 12", env.cmds[by_set].lines);

  int empty = env.issue(kSrcCmd, OP_INV, 0, false, SCOPE_SYS, base, 0);
  env.wait_done(empty);
  const uint64_t top = (1ull << 42) - 10;
  int wrap = env.issue(kSrcCmd, OP_INV, 0, false, SCOPE_SYS, top, 1000);
  env.wait_done(wrap, 5000);
  int on_port = complete(env, kSrcSop, OP_INV, 0);
  expect(env, latency(env, on_port) <= 4, "range on the scope-operation port took %ld cycles",
         latency(env, on_port));
}

// Device scope completes at once
void test_dev_scope(Env& env, Result&) {
  wait_init(env);
  env.add_dirty(next_addr(env, 0), 2, false);
  for (int src = 0; src < 2; src++) {
    for (int op : {OP_REL, OP_ACQ, OP_REL_ACQ}) {
      int cmd = complete(env, src, op, 2, false, SCOPE_DEV);
      expect(env, latency(env, cmd) <= 4, "device-scope op took %ld cycles", latency(env, cmd));
    }
  }
  expect(env, env.passes.empty(), "device scope started a pass");
}

// Acquires that wait together for the scrub window complete in one cycle.
// An empty release of another context, and a device-scope operation, must
// still complete within 24 cycles when they finish beside that burst. Each
// round fills the generation window again, and the release is accepted from
// 1 to 12 scrub sets before the wrap, so one round lines its completion up
// with the burst's.
void test_acquire_burst(Env& env, Result& result) {
  wait_init(env);
  const int burst = 13;
  const int rounds = 12;
  long worst_release = 0;
  long worst_device = 0;
  int beside = 0;
  for (int round = 0; round < rounds; round++) {
    // Single acquires until one waits for the scrub
    int waiting = -1;
    for (int i = 0; i < 40 && waiting < 0; i++) {
      int cmd = env.issue(kSrcSop, OP_ACQ, 0);
      for (int cycle = 0; cycle < 40 && env.cmds[cmd].done < 0; cycle++) env.step();
      if (env.cmds[cmd].done < 0) waiting = cmd;
    }
    if (waiting < 0) {
      env.fail("round %d: the generation window never filled", round);
      return;
    }
    std::vector<int> acquires = {waiting};
    for (int i = 1; i < burst; i++) acquires.push_back(env.issue(kSrcSop, OP_ACQ, i % kCtx));

    // The release and then the device-scope operation, sets_left scrub sets
    // before the slowest slice wraps
    const int sets_left = 1 + round;
    auto left = [&] {
      int most = 0;
      for (const FakeSlice& slice : env.slices) {
        most = std::max(most, slice.scrub_running ? env.cfg.scrub_sets - slice.scrub_set : 0);
      }
      return most;
    };
    env.run_until([&] { return left() <= sets_left; }, 4 * env.cfg.scrub_sets, "scrub progress");
    const int ctx = 1 + round % (kCtx - 1);
    int release = env.issue(kSrcSop, OP_REL, ctx);
    int device = env.issue(kSrcSop, OP_REL, ctx, false, SCOPE_DEV);
    for (int cmd : acquires) env.wait_done(cmd, 2000);
    env.wait_done(release, 2000);
    env.wait_done(device, 2000);

    const Cmd& r = env.cmds[release];
    long first_acquire = env.cmds[acquires.back()].first_valid;
    for (int cmd : acquires) first_acquire = std::min(first_acquire, env.cmds[cmd].first_valid);
    if (r.first_valid >= first_acquire && r.first_valid <= env.cmds[acquires.back()].first_valid + 1) {
      beside++;
    }
    worst_release = std::max(worst_release, latency(env, release));
    worst_device = std::max(worst_device, latency(env, device));
    expect(env, latency(env, release) <= kEmptyReleaseLimit,
           "round %d: empty release of context %d took %ld cycles, limit %ld", round, ctx,
           latency(env, release), kEmptyReleaseLimit);
    expect(env, latency(env, device) <= kEmptyReleaseLimit,
           "round %d: device-scope operation took %ld cycles, limit %ld", round,
           latency(env, device), kEmptyReleaseLimit);
    env.run(4);
  }
  expect(env, beside > 0, "no release completed beside the acquires' burst");
  result.figures = "worst empty release " + std::to_string(worst_release) +
                   " cycles, worst device-scope " + std::to_string(worst_device) + " cycles, " +
                   std::to_string(beside) + " of " + std::to_string(rounds) +
                   " releases completed beside the burst (limit 24)";
}

// Empty releases of every context, accepted on consecutive cycles, so that
// their groups wait for the same flips of the shared counter and meet in the
// completion arbiter. Rounds start at different contexts and spacings.
void test_empty_batch(Env& env, Result& result) {
  wait_init(env);
  long worst = 0;
  for (int round = 0; round < 40; round++) {
    std::vector<int> batch;
    for (int i = 0; i < kCtx; i++) batch.push_back(env.issue(kSrcSop, OP_REL, (round + i) % kCtx));
    for (int cmd : batch) env.wait_done(cmd, 2000);
    for (int cmd : batch) {
      worst = std::max(worst, latency(env, cmd));
      expect(env, latency(env, cmd) <= kEmptyReleaseLimit,
             "round %d: empty release of context %d took %ld cycles, limit %ld", round,
             env.cmds[cmd].ctx, latency(env, cmd), kEmptyReleaseLimit);
    }
    env.run(round % 9);
  }
  result.figures = "worst empty release " + std::to_string(worst) + " cycles (limit 24)";
}

// Empty releases of every context in shuffled orders, one per cycle. Their
// groups meet at the same flips of the shared counter, and each must still
// complete within the bound however the contexts are ordered. The first
// round starts with contexts 5, 4, 7, 2, 1, 3, 0 and 6, all on the port.
void test_empty_shuffled(Env& env, Result& result) {
  wait_init(env);
  env.run(900);
  long worst = 0;
  int worst_ctx = -1;
  const int first_order[] = {5, 4, 7, 2, 1, 3, 0, 6};
  for (int round = 0; round < 32; round++) {
    std::vector<int> order;
    if (round == 0) order.assign(std::begin(first_order), std::end(first_order));
    std::vector<int> rest;
    for (int ctx = 0; ctx < kCtx; ctx++) {
      if (std::find(order.begin(), order.end(), ctx) == order.end()) rest.push_back(ctx);
    }
    std::shuffle(rest.begin(), rest.end(), env.rng);
    order.insert(order.end(), rest.begin(), rest.end());

    // Odd rounds send every other release through the command queue
    std::vector<int> batch;
    for (size_t i = 0; i < order.size(); i++) {
      int src = (round % 2 == 1 && i % 2 == 1) ? kSrcCmd : kSrcSop;
      batch.push_back(env.issue(src, OP_REL, order[i]));
    }
    for (int cmd : batch) env.wait_done(cmd, 2000);
    for (int cmd : batch) {
      if (latency(env, cmd) > worst) {
        worst = latency(env, cmd);
        worst_ctx = env.cmds[cmd].ctx;
      }
      expect(env, latency(env, cmd) <= kEmptyReleaseLimit,
             "round %d: empty release of context %d took %ld cycles, limit %ld", round,
             env.cmds[cmd].ctx, latency(env, cmd), kEmptyReleaseLimit);
    }
    env.run(env.uniform(0, 12));
  }
  result.figures = "worst empty release " + std::to_string(worst) + " cycles, context " +
                   std::to_string(worst_ctx) + " (limit 24)";
}

// As above, with a third of the contexts sent as REL_ACQ. Only the plain
// releases owe the bound, and they must not wait for the other contexts'
// REL_ACQs in the completion order of the groups or of the port.
void test_empty_among_rel_acq(Env& env, Result& result) {
  wait_init(env);
  long worst = 0;
  int plain = 0;
  for (int round = 0; round < 24; round++) {
    std::vector<int> order(kCtx);
    for (int ctx = 0; ctx < kCtx; ctx++) order[ctx] = ctx;
    std::shuffle(order.begin(), order.end(), env.rng);
    std::vector<int> batch;
    std::vector<int> releases;
    for (int ctx : order) {
      bool rel_acq = env.chance(0.35);
      int cmd = env.issue(kSrcSop, rel_acq ? OP_REL_ACQ : OP_REL, ctx);
      batch.push_back(cmd);
      if (!rel_acq) releases.push_back(cmd);
    }
    for (int cmd : batch) env.wait_done(cmd, 20000);
    for (int cmd : releases) {
      plain++;
      worst = std::max(worst, latency(env, cmd));
      expect(env, latency(env, cmd) <= kEmptyReleaseLimit,
             "round %d: empty release of context %d took %ld cycles among REL_ACQs, limit %ld",
             round, env.cmds[cmd].ctx, latency(env, cmd), kEmptyReleaseLimit);
    }
    env.run(env.uniform(0, 12));
  }
  result.figures = "worst empty release " + std::to_string(worst) + " cycles over " +
                   std::to_string(plain) + " releases (limit 24)";
}

// Releases of every other context wait behind a release of context ALL and
// start together when it completes. An empty release of the last context,
// accepted just after the ALL completion, owes the bound and must not queue
// behind their completions.
void test_empty_after_all(Env& env, Result& result) {
  env.cfg.ack_min = 60;
  env.cfg.ack_max = 80;
  wait_init(env);
  long worst = 0;
  for (int round = 0; round < 8; round++) {
    env.add_dirty(next_addr(env, round % kSlices), 0, false);
    env.run(2);
    int all = env.issue(kSrcSop, OP_REL, 0, true);
    std::vector<int> behind;
    for (int ctx = 0; ctx < kCtx - 1; ctx++) behind.push_back(env.issue(kSrcSop, OP_REL, ctx));
    env.run_until([&] { return env.cmds[all].first_valid >= 0; }, 2000, "the ALL completion");
    env.run(round % 4);
    int last = env.issue(kSrcSop, OP_REL, kCtx - 1);
    env.wait_done(last, 2000);
    for (int cmd : behind) env.wait_done(cmd, 2000);
    worst = std::max(worst, latency(env, last));
    expect(env, latency(env, last) <= kEmptyReleaseLimit,
           "round %d: empty release after ALL took %ld cycles, limit %ld", round,
           latency(env, last), kEmptyReleaseLimit);
    env.run(20);
  }
  result.figures = "worst empty release " + std::to_string(worst) + " cycles (limit 24)";
}

// A release that the test sees as empty: nothing of its context or shared
// dirty at acceptance, no write of either counter outstanding then or issued
// before its completion, and no older release of its context open
bool judged_empty(const Env& env, int cmd) {
  const Cmd& c = env.cmds[cmd];
  if (!c.clean_at_accept || c.all_contexts() || c.op != OP_REL) return false;
  for (const Write& w : env.writes) {
    if (!w.shared && w.ctx != c.ctx) continue;
    bool open_at_accept = w.issue <= c.accept && (w.acked < 0 || w.acked > c.accept);
    bool during = w.issue > c.accept && w.issue <= c.first_valid;
    if (open_at_accept || during) return false;
  }
  for (int other : env.releases_of[c.ctx]) {
    if (other == cmd) break;
    if (env.cmds[other].done < 0 || env.cmds[other].first_valid >= c.accept) return false;
  }
  return true;
}

// Groups that start clean and then take a write of their own context, which
// reaches the counter in the start cycle, before the flip or after it with
// the old epoch. They wait for its acknowledgement, and we accept empty
// releases of the other contexts so that their groups become ready in the
// same cycles. Every empty release owes the bound.
void test_empty_beside_late_writes(Env& env, Result& result) {
  const long ack_delay = 144;
  env.cfg.ack_min = ack_delay;
  env.cfg.ack_max = ack_delay;
  wait_init(env);
  const int empties = 2;
  const int writers = kCtx - empties;
  long worst = 0;
  int checked = 0;
  int beside = 0;
  int drained_late = 0;
  for (int round = 0; round < 48; round++) {
    env.cfg.epoch_lag = 1 + round % 4;
    std::vector<int> order(kCtx);
    for (int ctx = 0; ctx < kCtx; ctx++) order[ctx] = ctx;
    std::shuffle(order.begin(), order.end(), env.rng);

    // Writers: one write each, queued a few cycles after the acceptance, so
    // that their acknowledgements come on consecutive cycles
    const long delay = round % 7;
    std::vector<int> late;
    std::map<int, long> write_at;
    std::set<int> queued;
    for (int i = 0; i < writers; i++) late.push_back(env.issue(kSrcSop, OP_REL, order[i]));
    env.on_cycle = [&] {
      for (int i = 0; i < writers; i++) {
        const Cmd& c = env.cmds[late[i]];
        if (c.accept < 0 || queued.count(late[i])) continue;
        if (!write_at.count(late[i])) write_at[late[i]] = c.accept + delay;
        if (env.now() == write_at[late[i]]) {
          queued.insert(late[i]);
          env.write_through(i % kSlices, c.ctx, false);
        }
      }
    };
    env.run_until([&] { return queued.size() == size_t(writers); }, 200, "the writers' writes");
    env.run(4);
    env.on_cycle = nullptr;

    // Writes of the writers, found by context and issue after acceptance
    long first_ack = -1;
    for (int cmd : late) {
      const Cmd& c = env.cmds[cmd];
      for (const Write& w : env.writes) {
        if (!w.shared && w.ctx == c.ctx && w.issue > c.accept && !w.from_pass) {
          if (first_ack < 0 || w.due < first_ack) first_ack = w.due;
        }
      }
    }
    expect(env, first_ack > 0, "round %d: no write of a writer found", round);

    // Empty releases, so that their groups meet the writers' completions
    long lead = 4 + round % 24;
    env.run_until([&] { return env.now() >= first_ack - lead; }, 400, "the empty releases' turn");
    std::vector<int> batch;
    for (int i = writers; i < kCtx; i++) batch.push_back(env.issue(kSrcSop, OP_REL, order[i]));
    for (int cmd : late) env.wait_done(cmd, 2000);
    for (int cmd : batch) env.wait_done(cmd, 2000);

    for (int cmd : late) {
      const Cmd& c = env.cmds[cmd];
      for (const Write& w : env.writes) {
        if (!w.shared && w.ctx == c.ctx && w.issue > c.accept && w.acked >= 0 &&
            w.acked < c.first_valid) {
          drained_late++;
          break;
        }
      }
    }
    for (int cmd : batch) {
      const Cmd& c = env.cmds[cmd];
      if (!judged_empty(env, cmd)) continue;
      checked++;
      worst = std::max(worst, latency(env, cmd));
      expect(env, latency(env, cmd) <= kEmptyReleaseLimit,
             "round %d: empty release of context %d took %ld cycles beside late writes, limit %ld",
             round, c.ctx, latency(env, cmd), kEmptyReleaseLimit);
      for (int other : late) {
        long done = env.cmds[other].first_valid;
        if (done >= c.accept && done <= c.first_valid) {
          beside++;
          break;
        }
      }
    }
    env.run(env.uniform(0, 8));
  }
  expect(env, checked >= 48, "only %d releases were judged empty", checked);
  expect(env, beside > 0, "no empty release completed beside a writer's release");
  expect(env, drained_late > 0, "no writer's release waited for its late write");
  result.figures = "worst empty release " + std::to_string(worst) + " cycles over " +
                   std::to_string(checked) + " (limit 24), " + std::to_string(beside) +
                   " beside a writer, " + std::to_string(drained_late) + " writers drained late";
}

// Context-ALL releases order against context releases and coalesce
void test_all_release(Env& env, Result&) {
  env.cfg.p_flush_stall = 0.3;
  env.cfg.ack_min = 10;
  env.cfg.ack_max = 60;
  wait_init(env);
  for (int i = 0; i < 8; i++) env.add_dirty(next_addr(env, i % kSlices), 1 + i % 3, i % 4 == 0);
  env.run(2);
  int first = env.issue(kSrcSop, OP_REL, 1);
  env.run(1);
  int all_a = env.issue(kSrcSop, OP_REL, 0, true);
  env.run(1);
  int all_b = env.issue(kSrcSop, OP_REL_ACQ, 0, true);
  env.run(1);
  int after = env.issue(kSrcSop, OP_REL, 2);
  for (int cmd : {first, all_a, all_b, after}) env.wait_done(cmd, 5000);
  const Cmd& a = env.cmds[all_a];
  const Cmd& b = env.cmds[all_b];
  expect(env, env.cmds[first].first_valid < a.first_valid, "ALL completed before an older release");
  expect(env, a.first_valid < env.cmds[after].first_valid, "younger release passed ALL");
  expect(env, a.lines == b.lines, "coalesced ALL releases report %d and %d lines", a.lines, b.lines);
}

// REL_ACQ order
// The acquire of a REL_ACQ waits for the scrub window when the generation in
// use since the last scrub began is the next one. We slow the scrub down and
// bump the generation until the window is full, so the next acquire waits for
// the scrub pass that the first bump started, over 2,000 cycles.
void slow_scrub(Env& env) {
  env.cfg.scrub_due_period = 40;
  env.cfg.scrub_urgent_period = 40;
}

void fill_window(Env& env) {
  for (int i = 0; i < kGenMask; i++) complete(env, kSrcSop, OP_ACQ, i % kCtx);
}

// The scrub slowed and the generation window full, then a dirty line of the
// owner context in the given slice
int rel_acq_setup(Env& env, int slice, int owner) {
  slow_scrub(env);
  wait_init(env);
  fill_window(env);
  int line = env.add_dirty(next_addr(env, slice), owner, false);
  env.run(2);
  return line;
}

// Wait until the REL_ACQ's release has drained the failed write and its
// acquire is left waiting
void wait_acquire_stage(Env& env, int rel_acq, int line) {
  env.run_until([&] { return env.items[line].cleaned >= 0; }, 400, "the failed writeback");
  const Write& w = env.writes[env.items[line].write];
  env.run_until([&] { return w.acked >= 0; }, 400, "the failed write's answer");
  env.run(40);
  expect(env, env.cmds[rel_acq].done < 0, "REL_ACQ completed before its acquire could wait");
}

// A REL_ACQ whose release takes the line's write, which fails with status,
// left waiting in its acquire
int waiting_rel_acq(Env& env, int src, int ctx, bool all, int line, int status) {
  env.force_next_write(status, 20);
  int rel_acq = env.issue(src, OP_REL_ACQ, ctx, all);
  wait_acquire_stage(env, rel_acq, line);
  return rel_acq;
}

// A release accepted behind the waiting REL_ACQ had its own work done long
// before the acquire's bump, and completes ok
void expect_waited(Env& env, Result& result, int rel_acq, int later) {
  const Cmd& r = env.cmds[rel_acq];
  const Cmd& c = env.cmds[later];
  expect(env, c.status == ST_OK, "REL status %d, expected ok", c.status);
  expect(env, r.first_valid - c.accept > 4 * kEmptyReleaseLimit,
         "the acquire did not hold the REL_ACQ (completed %ld cycles after the release's acceptance)",
         r.first_valid - c.accept);
  result.figures = "REL waited " + std::to_string(c.first_valid - c.accept) + " cycles";
}

// A REL_ACQ of context 2 whose release takes a failed writeback of context 2,
// then a REL of context 2 while the acquire waits: the REL completes after
// the REL_ACQ, which reports the failure, and reports ok itself
void test_rel_acq_order(Env& env, Result& result) {
  const int ctx = 2;
  int line = rel_acq_setup(env, 0, ctx);
  int rel_acq = waiting_rel_acq(env, kSrcSop, ctx, false, line, ST_LINK_ERR);
  int later = env.issue(kSrcSop, OP_REL, ctx);
  env.wait_done(rel_acq, 5000);
  env.wait_done(later, 5000);
  const Cmd& r = env.cmds[rel_acq];
  const Cmd& c = env.cmds[later];
  expect(env, c.first_valid > r.first_valid, "REL completed at %ld, REL_ACQ at %ld", c.first_valid,
         r.first_valid);
  expect(env, r.status == ST_LINK_ERR, "REL_ACQ status %d, expected link error", r.status);
  expect_waited(env, result, rel_acq, later);
}

// The same with a REL_ACQ of all contexts, and a REL of another context
void test_rel_acq_all_order(Env& env, Result& result) {
  const int writer = 2;
  const int other = kCtx - 1;
  int line = rel_acq_setup(env, kSlices - 1, writer);
  int rel_acq = waiting_rel_acq(env, kSrcSop, 0, true, line, ST_POISON);
  int later = env.issue(kSrcSop, OP_REL, other);
  env.wait_done(rel_acq, 5000);
  env.wait_done(later, 5000);
  const Cmd& r = env.cmds[rel_acq];
  const Cmd& c = env.cmds[later];
  expect(env, c.first_valid > r.first_valid, "REL completed at %ld, REL_ACQ of all at %ld",
         c.first_valid, r.first_valid);
  expect(env, r.status == ST_POISON, "REL_ACQ of all status %d, expected poisoned", r.status);
  expect_waited(env, result, rel_acq, later);
}

// A REL of another context, with no REL_ACQ of its own outstanding, passes
// the waiting REL_ACQ and completes as an empty release
void test_rel_acq_other_ctx(Env& env, Result& result) {
  const int ctx = 2;
  const int other = 5;
  int line = rel_acq_setup(env, 0, ctx);
  int rel_acq = waiting_rel_acq(env, kSrcSop, ctx, false, line, ST_LINK_ERR);
  int later = env.issue(kSrcSop, OP_REL, other);
  env.wait_done(later, 5000);
  env.wait_done(rel_acq, 5000);
  const Cmd& r = env.cmds[rel_acq];
  const Cmd& c = env.cmds[later];
  expect(env, c.first_valid < r.first_valid, "REL of another context waited for the REL_ACQ");
  expect(env, latency(env, later) <= kEmptyReleaseLimit, "REL of another context took %ld cycles",
         latency(env, later));
  expect(env, r.status == ST_LINK_ERR, "REL_ACQ status %d, expected link error", r.status);
  expect(env, c.status == ST_OK, "REL status %d, expected ok", c.status);
  result.figures = "REL of another context took " + std::to_string(latency(env, later)) + " cycles";
}

// Order through a release of all contexts: a REL_ACQ of context 2, then a REL
// of all contexts that takes a failed writeback of the last context, then a
// REL of that context. The REL of all waits for the REL_ACQ, and the last
// REL waits for the REL of all, which reports the failure.
void test_rel_acq_all_chain(Env& env, Result& result) {
  const int ctx = 2;
  const int other = kCtx - 1;
  int line = rel_acq_setup(env, 0, other);
  int rel_acq = env.issue(kSrcSop, OP_REL_ACQ, ctx);
  env.run(40);
  env.force_next_write(ST_TIMEOUT, 20);
  int all = env.issue(kSrcSop, OP_REL, 0, true);
  wait_acquire_stage(env, rel_acq, line);
  int later = env.issue(kSrcSop, OP_REL, other);
  for (int cmd : {rel_acq, all, later}) env.wait_done(cmd, 5000);
  const Cmd& r = env.cmds[rel_acq];
  const Cmd& a = env.cmds[all];
  const Cmd& c = env.cmds[later];
  expect(env, a.first_valid > r.first_valid, "REL of all completed at %ld, REL_ACQ at %ld",
         a.first_valid, r.first_valid);
  expect(env, c.first_valid > a.first_valid, "REL completed at %ld, REL of all at %ld", c.first_valid,
         a.first_valid);
  expect(env, r.status == ST_OK, "REL_ACQ status %d, expected ok", r.status);
  expect(env, a.status == ST_TIMEOUT, "REL of all status %d, expected timeout", a.status);
  expect_waited(env, result, rel_acq, later);
}

// A REL_ACQ from the command queue and a REL of its context from the port:
// the REL waits until the REL_ACQ's completion is ready, and the two leave on
// ports of their own, so the REL's completion may leave in the same cycle
void test_rel_acq_cross_source(Env& env, Result& result) {
  const int ctx = 2;
  int line = rel_acq_setup(env, 0, ctx);
  int rel_acq = waiting_rel_acq(env, kSrcCmd, ctx, false, line, ST_LINK_ERR);
  int later = env.issue(kSrcSop, OP_REL, ctx);
  env.wait_done(rel_acq, 5000);
  env.wait_done(later, 5000);
  const Cmd& r = env.cmds[rel_acq];
  const Cmd& c = env.cmds[later];
  expect(env, c.first_valid >= r.first_valid, "REL completed at %ld, REL_ACQ at %ld", c.first_valid,
         r.first_valid);
  expect(env, r.status == ST_LINK_ERR, "REL_ACQ status %d, expected link error", r.status);
  expect_waited(env, result, rel_acq, later);
}

// A pass of more lines than the count holds reports the saturated count
void test_lines_saturate(Env& env, Result& result) {
  const long lines = 0x10000 + 500;
  env.cfg.cmd_age_limit = 2 * lines;
  wait_init(env);
  for (long i = 0; i < lines; i++) {
    uint64_t addr = env.cfg.addr_base + 0x100000 + uint64_t(i);
    env.add_dirty(addr, 1, i % 1000 == 0);
  }
  env.run(2);
  int cmd = env.issue(kSrcCmd, OP_REL, 1);
  env.wait_done(cmd, 2 * lines);
  expect(env, env.cmds[cmd].lines == 0xffff, "lines %d, expected 65535", env.cmds[cmd].lines);
  result.figures = std::to_string(lines) + " lines flushed";
}

// Reset in mid-traffic, then commands from the first cycle after it
void random_traffic(Env& env, double rate = 0.04);

void test_reset_midway(Env& env, Result& result, uint64_t seed) {
  Config& cfg = env.cfg;
  cfg.p_store = 0.05;
  cfg.p_evict = 0.01;
  cfg.p_write_through = 0.01;
  cfg.p_flush_stall = 0.2;
  cfg.p_inv_ready = 0.7;
  cfg.p_inv_proceed = 0.5;
  cfg.ack_min = 1;
  cfg.ack_max = 200;
  cfg.p_poison = 0.02;
  cfg.p_cmpl_ready = 0.7;
  wait_init(env);
  long dropped = 0;
  for (int round = 0; round < 3; round++) {
    random_traffic(env);
    env.run(2000 + 1000 * long(seed % 3) + 137 * round);
    dropped += env.outstanding() + long(env.queued(kSrcSop) + env.queued(kSrcCmd));
    env.on_cycle = nullptr;
    env.reset_midway(3 + round);
    Config saved = cfg;
    cfg.p_store = cfg.p_evict = cfg.p_write_through = 0.0;
    int first = env.issue(kSrcSop, OP_REL, 1);
    int second = env.issue(kSrcCmd, OP_ACQ, 2);
    env.add_dirty(next_addr(env, 0), 1, false);
    env.wait_done(first);
    env.wait_done(second);
    expect(env, env.cmds[first].lines == 1, "first release after reset lines %d",
           env.cmds[first].lines);
    cfg = saved;
  }
  random_traffic(env);
  env.run(3000);
  env.drain(200000);
  result.figures = std::to_string(dropped) + " commands dropped by 3 resets";
}

void random_traffic(Env& env, double rate) {
  env.on_cycle = [&env, rate]() {
    for (int src = 0; src < 2; src++) {
      if (env.queued(src) > 0 || env.outstanding() > 40 || !env.chance(rate)) continue;
      double r = std::uniform_real_distribution<double>(0.0, 1.0)(env.rng);
      int ctx = env.uniform(0, kCtx - 1);
      if (env.chance(0.02)) ctx = env.uniform(0, 15);
      int scope = env.chance(0.05) ? SCOPE_DEV : SCOPE_SYS;
      if (r < 0.55) {
        env.issue(src, OP_REL, ctx, false, scope);
      } else if (r < 0.65) {
        env.issue(src, OP_ACQ, ctx, false, scope);
      } else if (r < 0.72) {
        env.issue(src, OP_REL_ACQ, ctx, false, scope);
      } else if (r < 0.77) {
        env.issue(src, env.chance(0.5) ? OP_REL : OP_REL_ACQ, 0, true, scope);
      } else if (r < 0.85 && (src == kSrcCmd || env.chance(0.1))) {
        uint64_t base = env.cfg.addr_base + env.uniform(0, int(env.cfg.addr_span) - 1);
        double pick = std::uniform_real_distribution<double>(0.0, 1.0)(env.rng);
        uint32_t len = pick < 0.7 ? env.uniform(1, 200) : pick < 0.9 ? env.uniform(1024, 3000) : 0;
        env.issue(src, OP_INV, ctx, false, scope, base, len);
      } else {
        env.issue(src, OP_REL, ctx, false, SCOPE_SYS);
      }
    }
  };
}

// Random traffic on both sources with errors, backpressure and background
// writes; every completion goes through the scoreboard
void test_random(Env& env, Result& result, long cycles, uint64_t seed, bool busy) {
  Config& cfg = env.cfg;
  cfg.p_store = 0.05;
  cfg.p_store_shared = 0.1;
  cfg.p_evict = 0.01;
  cfg.p_write_through = 0.01;
  cfg.p_fill = 0.05;
  cfg.p_mshr = 0.01;
  cfg.p_flush_stall = 0.2;
  cfg.p_inv_ready = 0.7;
  cfg.p_inv_proceed = 0.5;
  cfg.pass_done_delay_max = 4;
  cfg.epoch_lag = int(seed % 3);
  cfg.ack_min = 1;
  cfg.ack_max = 200;
  cfg.p_timeout = 0.01;
  cfg.p_poison = 0.01;
  cfg.p_link_err = 0.01;
  cfg.p_cmpl_ready = 0.7;
  double rate = 0.04;
  // Busy: every slot taken, completions held back, long acknowledgements
  if (busy) {
    cfg.p_cmpl_ready = 0.15;
    cfg.ack_max = 700;
    cfg.p_store = 0.1;
    rate = 0.5;
  }
  wait_init(env);

  random_traffic(env, rate);
  env.run(cycles);
  env.drain(200000);
  long releases = 0;
  for (const Cmd& c : env.cmds) releases += c.is_release();
  result.figures = std::to_string(env.cmds.size()) + " commands, " + std::to_string(releases) +
                   " releases, " + std::to_string(env.passes.size()) + " passes, " +
                   std::to_string(env.writes.size()) + " writes, " +
                   std::to_string(env.failed_writes.size()) + " failed, " +
                   std::to_string(env.bumps.size()) + " bumps";
}

}  // namespace

int main(int argc, char** argv) {
  std::string test = "random";
  uint64_t seed = 1;
  long cycles = 30000;
  std::string coverage;
  for (int i = 1; i < argc; i++) {
    if (!strcmp(argv[i], "--test") && i + 1 < argc) test = argv[++i];
    else if (!strcmp(argv[i], "--seed") && i + 1 < argc) seed = strtoull(argv[++i], nullptr, 0);
    else if (!strcmp(argv[i], "--cycles") && i + 1 < argc) cycles = strtol(argv[++i], nullptr, 0);
    else if (!strcmp(argv[i], "--coverage") && i + 1 < argc) coverage = argv[++i];
    else if (!strncmp(argv[i], "+verilator+coverage+file+", 25)) coverage = argv[i] + 25;
  }

  Config cfg;
  Env env(seed, cfg);
  Result result;
  if (test == "empty_latency") test_empty_latency(env, result);
  else if (test == "second_during_pass") test_second_during_pass(env, result);
  else if (test == "shared_after_pass") test_shared_after_pass(env, result);
  else if (test == "eviction_failure") test_eviction_failure(env, result);
  else if (test == "shared_failure") test_shared_failure(env, result);
  else if (test == "shared_failure_once") test_shared_failure_once(env, result);
  else if (test == "range_waits") test_range_waits(env, result);
  else if (test == "acquire_window") test_acquire_window(env, result);
  else if (test == "range_walks") test_range_walks(env, result);
  else if (test == "range_after_release_flip") test_range_after_release_flip(env, result);
  else if (test == "range_skips_earlier_failure") test_range_skips_earlier_failure(env, result);
  else if (test == "range_counts_later_failure") test_range_counts_later_failure(env, result);
  else if (test == "dev_scope") test_dev_scope(env, result);
  else if (test == "acquire_burst") test_acquire_burst(env, result);
  else if (test == "empty_batch") test_empty_batch(env, result);
  else if (test == "empty_shuffled") test_empty_shuffled(env, result);
  else if (test == "empty_among_rel_acq") test_empty_among_rel_acq(env, result);
  else if (test == "empty_after_all") test_empty_after_all(env, result);
  else if (test == "empty_beside_late_writes") test_empty_beside_late_writes(env, result);
  else if (test == "all_release") test_all_release(env, result);
  else if (test == "lines_saturate") test_lines_saturate(env, result);
  else if (test == "rel_acq_order") test_rel_acq_order(env, result);
  else if (test == "rel_acq_all_order") test_rel_acq_all_order(env, result);
  else if (test == "rel_acq_other_ctx") test_rel_acq_other_ctx(env, result);
  else if (test == "rel_acq_all_chain") test_rel_acq_all_chain(env, result);
  else if (test == "rel_acq_cross_source") test_rel_acq_cross_source(env, result);
  else if (test == "reset_midway") test_reset_midway(env, result, seed);
  else if (test == "random") test_random(env, result, cycles, seed, false);
  else if (test == "random_busy") test_random(env, result, cycles, seed, true);
  else {
    printf("unknown test %s\n", test.c_str());
    return 2;
  }
  if (test != "random") env.drain(50000);
  env.final_checks();
  if (!coverage.empty()) env.write_coverage(coverage);

  const char* verdict = env.errors() ? "FAIL" : "PASS";
  printf("%s scope %s seed %llu slices %d links %d contexts %d: %ld cycles, %zu commands, "
         "%ld status and %ld line checks%s%s\n",
         verdict, test.c_str(), (unsigned long long)seed, kSlices, kLinks, kCtx, env.now(),
         env.cmds.size(), (long)env.status_checks, (long)env.line_checks,
         result.figures.empty() ? "" : "; ", result.figures.c_str());
  return env.errors() ? 1 : 0;
}
