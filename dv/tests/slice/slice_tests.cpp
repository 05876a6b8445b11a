// Slice testbench: directed and random tests, selected with +test=NAME
#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <string>

#include "tests/slice/slice_env.h"

using namespace slice_tb;

namespace {

struct Args {
  std::string test = "random";
  uint64_t seed = 1;
  uint64_t cycles = 60000;
  int resets = 0;
  int sets = 24;  // random test pool: sets and lines per set
  int tags = 11;
  Line trace_line = kNever;
  int fill_min = 900;  // retry pressure: home latency and share of new-line loads
  int fill_max = 1400;
  int fresh = 60;
};

std::string text(const char* format, ...) __attribute__((format(printf, 1, 2)));
std::string text(const char* format, ...) {
  char buffer[512];
  va_list args;
  va_start(args, format);
  std::vsnprintf(buffer, sizeof buffer, format, args);
  va_end(args);
  return buffer;
}

// Figures a test measured, printed and written to TEST_DIR/figures.txt
std::map<std::string, std::string> figures;
void figure(const std::string& name, const std::string& value) { figures[name] = value; }

constexpr Mask kFull = ~Mask(0);
Mask range_mask(int first, int count) {
  Mask m = count >= 64 ? kFull : ((Mask(1) << count) - 1);
  return m << first;
}

// A line of this slice in a given set, tag index k
Line pool_line(int set, int k) { return make_line(kSliceId, set, 0x1234 + uint64_t(k) * 0x10101); }

std::vector<Line> make_pool(int first_set, int sets, int set_stride, int tags) {
  std::vector<Line> pool;
  for (int s = 0; s < sets; ++s)
    for (int k = 0; k < tags; ++k) pool.push_back(pool_line((first_set + s * set_stride) % kSets, k));
  return pool;
}

bool wait_all(Env& env, const std::vector<int>& tags, uint64_t max_cycles = 20000) {
  return env.wait_for(
      [&] {
        for (int tag : tags)
          if (!env.finished(tag)) return false;
        return true;
      },
      max_cycles, text("%zu requests", tags.size()));
}

int reads_of(Env& env, Line l) { return env.model.line(l).reads; }

void expect_status(Env& env, int tag, int status, const std::string& what) {
  const Done& d = env.result(tag);
  env.expect(d.done && d.status == status,
             text("%s: response status %d, expected %d", what.c_str(), d.done ? d.status : -9, status));
}

// Random masks of the shapes the ports produce
Mask random_mask(Env& env) {
  switch (env.rng() % 7) {
    case 0:
      return kFull;
    case 1:
      return range_mask(32 * int(env.rng() % 2), 32);
    case 2:
      return range_mask(16 * int(env.rng() % 4), 16);
    case 3:
      return range_mask(4 * int(env.rng() % 16), 4);
    case 4: {
      int first = int(env.rng() % 64);
      return range_mask(first, 1 + int(env.rng() % (64 - first)));
    }
    case 5:
      return Mask(1) << (env.rng() % 64);
    default: {
      Mask m = env.rng() & env.rng();
      return m ? m : 1;
    }
  }
}

// ---------------------------------------------------------------------------
// Init walk and the first request
// ---------------------------------------------------------------------------
void test_init(Env& env, const Args&) {
  Line a = pool_line(5, 0), b = pool_line(300, 1), c = pool_line(77, 2);

  // Nothing is accepted or offered while rst_n is low
  env.knobs.check_reset_outputs = true;

  // A store held valid through reset and init is taken once init is done
  env.present_early = true;
  env.reset_dut(5);
  int first = env.store(a, kFull, 1);
  if (!env.wait_init()) return;
  figure("init walk cycles", text("%llu", (unsigned long long)env.init_cycles));
  uint64_t init_t = env.t - 1;
  if (!env.wait_tag(first)) return;
  figure("request held through init, taken cycles after init_done", text("%lld", (long long)(env.result(first).t_acc - init_t)));
  int check = env.load(a, kFull, 2);
  if (!env.wait_tag(check)) return;
  env.expect(reads_of(env, a) == 0, "load after a full-line store fetched the line");

  // Dirty data before a reset is gone after it, and never written
  int dirty = env.store(b, range_mask(0, 16), 3);
  env.wait_tag(dirty);
  env.run(3);
  size_t writes_before = env.write_log.size();
  env.present_early = false;
  env.reset_dut(3);

  // A request raised exactly in the cycle init_done rises
  bool raised = false;
  int exact = -1;
  uint64_t raised_t = 0;
  env.on_cycle = [&] {
    if (!raised && (uint64_t(env.top->slice_scope_stat) >> stat_f::kInitDone) & 1) {
      raised = true;
      raised_t = env.t;
      exact = env.load(b, kFull, 3);
      env.present_early = true;
    }
  };
  if (!env.wait_init()) return;
  env.wait_for([&] { return raised; }, 16, "first request");
  if (!env.wait_tag(exact)) return;
  env.on_cycle = nullptr;
  env.present_early = false;
  const Done& d = env.result(exact);
  figure("request raised with init_done, taken cycles later", text("%lld", (long long)(d.t_acc - raised_t)));
  expect_status(env, exact, kRspOk, "load in the first cycle after init");
  env.expect(reads_of(env, b) == 1, "load of a line dirtied before reset did not fetch after reset");

  // Mid-traffic reset with fills outstanding, then the same lines again
  env.knobs.fill_latency_min = 200;
  env.knobs.fill_latency_max = 300;
  for (int i = 0; i < 20; ++i) env.load(pool_line(100 + i, 3), kFull, i % kNumCtx);
  for (int i = 0; i < 20; ++i) env.store(pool_line(200 + i, 3), random_mask(env), i % kNumCtx);
  env.run(60);
  env.reset_dut(4);
  env.knobs.fill_latency_min = 20;
  env.knobs.fill_latency_max = 80;
  if (!env.wait_init()) return;
  for (int i = 0; i < 20; ++i) env.load(pool_line(100 + i, 3), kFull, 1);
  env.load(c, kFull, 0);
  env.drain(20000);
  for (size_t i = writes_before; i < env.write_log.size(); ++i)
    env.expect(env.write_log[i].second.line != b, "line dirtied before reset was written after it");
}

// ---------------------------------------------------------------------------
// Device-scope loads and stores
// ---------------------------------------------------------------------------
void test_load_store(Env& env, const Args&) {
  if (!env.wait_init()) return;
  Line a = pool_line(1, 0), b = pool_line(2, 0), c = pool_line(3, 0), d = pool_line(4, 0), e = pool_line(5, 0);
  env.cpu_lines = {a, b, c, d, e};

  // Write allocate without fetch, then a hit
  int t1 = env.store(a, kFull, 1);
  wait_all(env, {t1});
  int t2 = env.load(a, kFull, 1);
  wait_all(env, {t2});
  env.expect(reads_of(env, a) == 0, "full-line store or its load fetched the line");

  // Miss, then hit
  int t3 = env.load(b, kFull, 0);
  wait_all(env, {t3});
  int t4 = env.load(b, range_mask(8, 8), 0);
  wait_all(env, {t4});
  env.expect(reads_of(env, b) == 1, text("line loaded twice fetched %d times", reads_of(env, b)));

  // Partial store: a load of only its bytes hits, a full load fetches and merges
  int t5 = env.store(c, range_mask(0, 16), 2);
  wait_all(env, {t5});
  int t6 = env.load(c, range_mask(4, 8), 2);
  wait_all(env, {t6});
  env.expect(reads_of(env, c) == 0, "load of dirty bytes only fetched the line");
  env.model.cpu_write(env.t, c, 16, env.rng);
  int t7 = env.load(c, kFull, 2);
  wait_all(env, {t7});
  env.expect(reads_of(env, c) == 1, text("load of a partly valid line fetched %d times", reads_of(env, c)));

  // Store while the fetch is outstanding: the fill keeps the stored bytes
  env.knobs.fill_latency_min = 300;
  env.knobs.fill_latency_max = 300;
  int t8 = env.load(d, kFull, 3);
  env.run(20);
  int t9 = env.store(d, range_mask(32, 16), 3);
  wait_all(env, {t9});
  int t10 = env.load(d, kFull, 3);
  wait_all(env, {t8, t10}, 2000);
  env.expect(reads_of(env, d) == 1, text("line with a fetch outstanding fetched %d times", reads_of(env, d)));
  env.expect(env.result(t9).t_rspv < env.result(t8).t_rspv, "store to a line with a fetch outstanding waited for the fill");

  // Secondary misses join one MSHR
  std::vector<int> tags;
  for (int i = 0; i < 4; ++i) tags.push_back(env.load(e, range_mask(16 * i, 16), i));
  wait_all(env, tags, 2000);
  env.expect(reads_of(env, e) == 1, text("four loads of one missing line fetched %d times", reads_of(env, e)));
  env.knobs.fill_latency_min = 20;
  env.knobs.fill_latency_max = 160;

  // Random device traffic over few sets, with backpressure
  env.knobs.rsp_ready = 600;
  env.knobs.lreq_ready = 700;
  env.knobs.cpu_write = 20;
  std::vector<Line> pool = make_pool(8, 6, 1, 6);
  env.cpu_lines = pool;
  for (int i = 0; i < 1500; ++i) {
    Line l = pool[env.rng() % pool.size()];
    int ctx = int(env.rng() % 3);
    if (env.rng() % 2)
      env.store(l, random_mask(env), ctx);
    else
      env.load(l, random_mask(env), ctx);
  }
  env.drain(60000);
  env.start_pass(0, true);
  env.drain(20000);
}

// ---------------------------------------------------------------------------
// Dirty victims
// ---------------------------------------------------------------------------
void test_evict(Env& env, const Args&) {
  if (!env.wait_init()) return;
  int set = 40;
  std::vector<Line> lines;
  for (int k = 0; k < 14; ++k) lines.push_back(pool_line(set, k));
  env.cpu_lines = lines;

  // Eight ways dirty, one of them shared
  std::vector<int> tags;
  for (int k = 0; k < 8; ++k) tags.push_back(env.store(lines[k], random_mask(env), k % 4));
  tags.push_back(env.store(lines[2], range_mask(60, 4), 3));
  wait_all(env, tags);
  env.expect(env.write_log.empty(), "writes before the set was full");

  // Every further line evicts one dirty victim, with the link stalled at times
  env.knobs.lreq_stall = 20;
  tags.clear();
  for (int k = 8; k < 14; ++k) tags.push_back(env.store(lines[k], random_mask(env), 5));
  wait_all(env, tags);
  env.drain(20000);
  env.expect(env.model.fig.evictions >= 6, text("%llu eviction writebacks for 6 extra lines",
                                                 (unsigned long long)env.model.fig.evictions));

  // Evicted lines read back what was written
  env.knobs.lreq_stall = 0;
  tags.clear();
  for (Line l : lines) tags.push_back(env.load(l, kFull, 6));
  wait_all(env, tags);
  // Loads allocate too: dirty victims keep leaving as writes
  for (int round = 0; round < 4; ++round)
    for (Line l : lines) {
      if (env.rng() % 2)
        env.store(l, random_mask(env), int(env.rng() % kNumCtx));
      else
        env.load(l, random_mask(env), int(env.rng() % kNumCtx));
    }
  env.drain(40000);
  env.start_pass(0, true);
  env.drain(20000);
  figure("eviction writebacks", text("%llu", (unsigned long long)env.model.fig.evictions));
}

// ---------------------------------------------------------------------------
// System-scope loads and stores
// ---------------------------------------------------------------------------
void test_system(Env& env, const Args&) {
  if (!env.wait_init()) return;
  std::vector<Line> l;
  for (int i = 0; i < 8; ++i) l.push_back(pool_line(60 + 9 * i, 0));
  env.cpu_lines = l;

  // Non-allocating: a device load afterwards fetches again
  int a = env.load(l[0], kFull, 0, kSys);
  wait_all(env, {a});
  int b = env.load(l[0], kFull, 0);
  wait_all(env, {b});
  env.expect(reads_of(env, l[0]) == 2, text("system load then device load fetched %d times (system loads do not allocate)",
                                            reads_of(env, l[0])));

  // Dirty bytes merged over home data
  int c = env.store(l[1], range_mask(0, 8), 1);
  wait_all(env, {c});
  env.model.cpu_write(env.t, l[1], 32, env.rng);
  int d = env.load(l[1], kFull, 2, kSys);
  wait_all(env, {d});
  env.expect(reads_of(env, l[1]) == 1, "system load of a dirty line did not read home");

  // Write-through accounting, one case each
  size_t incs = env.inc_log.size();
  int s1 = env.store(l[2], range_mask(0, 4), 1, kSys);  // clean line: own context
  wait_all(env, {s1});
  int p1 = env.store(l[3], range_mask(0, 32), 1);
  wait_all(env, {p1});
  int s2 = env.store(l[3], range_mask(0, 4), 1, kSys);  // own dirty line
  wait_all(env, {s2});
  int p2 = env.store(l[4], range_mask(0, 32), 2);
  wait_all(env, {p2});
  int s3 = env.store(l[4], range_mask(40, 4), 1, kSys);  // another context's dirty line
  wait_all(env, {s3});
  int p3 = env.store(l[5], range_mask(0, 8), 2);
  int p4 = env.store(l[5], range_mask(8, 8), 3);
  wait_all(env, {p3, p4});
  int s4 = env.store(l[5], range_mask(0, 4), 2, kSys);  // shared line
  wait_all(env, {s4});
  env.run(10);
  std::vector<std::pair<bool, int>> want = {{false, 1}, {false, 1}, {true, 0}, {true, 0}};
  std::vector<Inc> seen;
  for (size_t i = incs; i < env.inc_log.size(); ++i) seen.push_back(env.inc_log[i].second);
  env.expect(seen.size() == want.size(), text("%zu increments for 4 write-throughs", seen.size()));
  for (size_t i = 0; i < std::min(seen.size(), want.size()); ++i) {
    bool ok = seen[i].acct.shared == want[i].first && (want[i].first || seen[i].acct.ctx == want[i].second);
    env.expect(ok && !seen[i].from_pass && !seen[i].from_inv,
               text("write-through %zu charged %s, expected %s", i, seen[i].acct.str().c_str(),
                    want[i].first ? "the shared counter" : text("ctx %d", want[i].second).c_str()));
  }

  // A system store over every dirty byte leaves the line clean
  int p5 = env.store(l[6], range_mask(0, 16), 4);
  wait_all(env, {p5});
  int s5 = env.store(l[6], range_mask(0, 16), 4, kSys);
  wait_all(env, {s5});
  env.drain(4000);
  env.expect((env.stat.ctx_clean >> 4) & 1, "ctx_clean[4] low after a system store cleaned its only dirty line");

  // Mixed random traffic
  env.knobs.cpu_write = 30;
  env.knobs.rsp_ready = 700;
  env.knobs.lreq_ready = 600;
  std::vector<Line> pool = make_pool(100, 4, 3, 10);
  env.cpu_lines = pool;
  for (int i = 0; i < 1200; ++i) {
    Line line = pool[env.rng() % pool.size()];
    int ctx = int(env.rng() % 4);
    switch (env.rng() % 4) {
      case 0:
        env.store(line, random_mask(env), ctx, kSys);
        break;
      case 1:
        env.load(line, random_mask(env), ctx, kSys);
        break;
      case 2:
        env.store(line, random_mask(env), ctx);
        break;
      default:
        env.load(line, random_mask(env), ctx);
    }
  }
  env.drain(60000);
  env.start_pass(0, true);
  env.drain(20000);
}

// ---------------------------------------------------------------------------
// Release passes
// ---------------------------------------------------------------------------
void dirty_spread(Env& env, const std::vector<Line>& lines, int contexts, bool some_shared) {
  std::vector<int> tags;
  for (size_t i = 0; i < lines.size(); ++i) {
    tags.push_back(env.store(lines[i], random_mask(env), int(i % size_t(contexts))));
    if (some_shared && i % 7 == 0) tags.push_back(env.store(lines[i], random_mask(env), int((i + 1) % size_t(contexts))));
  }
  wait_all(env, tags, 40000);
}

void test_release(Env& env, const Args&) {
  if (!env.wait_init()) return;
  // Lines in many groups, at most 8 per set
  std::vector<Line> lines = make_pool(3, 40, 8, 4);
  env.cpu_lines = lines;
  dirty_spread(env, lines, 4, true);

  // One context: its lines and the shared ones, once each
  env.start_pass(1u << 1, false);
  env.drain(40000);
  figure("pass ctx 1 flushes", text("%d", env.model.last_pass().flushes));
  env.expect(env.model.last_pass().flushes > 0, "pass of ctx 1 flushed nothing");

  // Two contexts with the link stalled at times
  env.knobs.lreq_stall = 30;
  env.start_pass((1u << 0) | (1u << 3), false);
  env.drain(40000);
  env.knobs.lreq_stall = 0;

  // Lines rewritten behind the scan pointer stay dirty for the next pass. The
  // link is slowed so that the pass is still running when the stores land.
  dirty_spread(env, lines, 4, true);
  env.knobs.lreq_ready = 150;
  size_t writes_at_start = env.write_log.size();
  env.start_pass(0, true);
  env.wait_for([&] { return env.write_log.size() >= writes_at_start + 40; }, 20000, "first flushes");
  std::vector<Line> behind;
  for (size_t i = writes_at_start; i < env.write_log.size() && behind.size() < 24; ++i)
    if (std::find(behind.begin(), behind.end(), env.write_log[i].second.line) == behind.end())
      behind.push_back(env.write_log[i].second.line);
  std::vector<int> tags;
  for (Line l : behind) tags.push_back(env.store(l, range_mask(0, 8), 2));
  wait_all(env, tags);
  bool during = env.pass_running();
  env.knobs.lreq_ready = 1000;
  env.wait_for([&] { return !env.pass_running(); }, 40000, "pass");
  env.drain(20000);
  size_t rewritten = 0;
  for (Line l : behind) rewritten += env.model.dirty_of(l) ? 1 : 0;
  figure("lines rewritten behind the scan and dirty after the pass",
         text("%zu of %zu (stores answered %s pass_done)", rewritten, behind.size(), during ? "before" : "after"));
  env.expect(during && !behind.empty(), "rewrites did not land while the pass ran");
  env.expect(rewritten == behind.size(), text("%zu of %zu lines rewritten behind the scan were cleaned by the pass",
                                              behind.size() - rewritten, behind.size()));
  env.start_pass(1u << 2, false);
  env.drain(40000);
  for (Line l : behind)
    env.expect(env.model.dirty_of(l) == 0, text("line %s still dirty after the next pass", hex_line(l).c_str()));

  // Nothing dirty: the pass still finishes
  env.start_pass(1u << 5, false);
  env.drain(10000);
  env.start_pass(0, true);
  env.drain(10000);

  // Flush rate: 512 lines in eight whole groups that hold nothing else, no
  // backpressure and no scrub due, so that every slot is the scan's
  env.knobs.scrub_due = false;
  std::vector<Line> block;
  for (int s = 384; s < 448; ++s)
    for (int k = 0; k < kWays; ++k) block.push_back(pool_line(s, 20 + k));
  uint64_t evicted = env.model.fig.evictions;
  tags.clear();
  for (Line l : block) tags.push_back(env.store(l, kFull, 7));
  wait_all(env, tags, 40000);
  env.drain(20000);
  env.expect(evicted == env.model.fig.evictions, "evictions while filling eight empty groups");
  env.start_pass(1u << 7, false);
  env.drain(40000);
  const PassRec& p = env.model.last_pass();
  double rate = p.flushes ? double(p.flushes) / double(p.last_flush - p.first_flush + 1) : 0;
  figure("flush ops per cycle during a pass (target 1)", text("%.3f (%d flushes in %llu cycles)", rate, p.flushes,
                                                               (unsigned long long)(p.last_flush - p.first_flush + 1)));
  figure("pass start to pass_done, 512 dirty lines", text("%llu cycles", (unsigned long long)(p.t_done - p.t_start)));
  env.expect(p.flushes == 512, text("pass over 512 dirty lines flushed %d", p.flushes));
  env.expect(rate >= 0.99, text("flush rate %.3f per cycle, target 1", rate));

  // The same with the scrub due, for comparison
  env.knobs.scrub_due = true;
  tags.clear();
  for (Line l : block) tags.push_back(env.store(l, kFull, 6));
  wait_all(env, tags, 40000);
  env.drain(20000);
  env.start_pass(1u << 6, false);
  env.drain(40000);
  const PassRec& q = env.model.last_pass();
  figure("flush ops per cycle with the scrub due", text("%.3f", q.flushes ? double(q.flushes) / double(q.last_flush - q.first_flush + 1) : 0));
}

// A store miss whose victim is a dirty frame that the running pass has read
// but not yet flushed. The scan reads a group's row once, and its flushes of
// the group leave one per cycle in frame order, so a group with seven full
// sets ahead of the last one gives the store 56 flushes' time to land. The
// store is sent once the group's first flush has shown, so the scan has read
// the group before it. The victim is written back as an eviction, and the
// new line is left dirty for a later release, whichever context stores it.
// With by_load a load miss takes the victim, and the store then hits the
// new line while its fetch is still outstanding.
void replaced_frame_case(Env& env, int group, int store_ctx, int pass_ctx, bool pass_all, bool by_load) {
  std::string where = pass_all ? text("group %d, new line of ctx %d, pass of all", group, store_ctx)
                               : text("group %d, new line of ctx %d, pass of ctx %d", group, store_ctx, pass_ctx);
  if (by_load) where += ", taken by a load";
  std::vector<Line> lines;
  for (int s = group * 8; s < group * 8 + 8; ++s)
    for (int k = 0; k < kWays; ++k) lines.push_back(pool_line(s, 40 + k));
  std::vector<int> tags;
  for (Line l : lines) tags.push_back(env.store(l, kFull, pass_ctx));
  wait_all(env, tags, 40000);
  env.drain(20000);

  const uint64_t evictions = env.model.fig.evictions;
  const size_t writes_at_start = env.write_log.size();
  env.start_pass(pass_all ? 0 : 1u << pass_ctx, pass_all);
  env.wait_for([&] { return env.write_log.size() > writes_at_start; }, 2000, "first flush of the group");
  const Line fresh = pool_line(group * 8 + 7, 90 + store_ctx);
  int load_tag = by_load ? env.load(fresh, kFull, store_ctx) : -1;
  int tag = env.store(fresh, range_mask(8, 16), store_ctx);
  env.wait_tag(tag);
  const bool before_done = env.pass_running();
  if (by_load) env.wait_tag(load_tag);
  env.wait_for([&] { return !env.pass_running(); }, 20000, "pass");
  env.drain(20000);

  // The pass's own record: every line dirty at its start, less those an
  // eviction wrote first
  const PassRec& p = env.model.last_pass();
  const size_t expected = p.required.size() - p.written_by_other.size();
  figure(where + ": flushes", text("%d, expected %zu (%zu dirty at the start, %zu evicted first)", p.flushes,
                                   expected, p.required.size(), p.written_by_other.size()));
  env.expect(before_done, where + ": the store answered after the pass was done");
  env.expect(env.model.fig.evictions == evictions + 1,
             where + text(": %llu evictions during the pass, expected one",
                          (unsigned long long)(env.model.fig.evictions - evictions)));
  env.expect(p.flushes >= 0 && size_t(p.flushes) == expected,
             where + text(": the pass flushed %d lines, its record gives %zu", p.flushes, expected));
  env.expect(env.model.dirty_of(fresh) == range_mask(8, 16),
             where + text(": new line %s has dirty bytes %s after the pass, expected those of its store",
                          hex_line(fresh).c_str(), hex_mask(env.model.dirty_of(fresh)).c_str()));

  // The next release of the storing context writes it
  env.start_pass(1u << store_ctx, false);
  env.drain(20000);
  env.expect(env.model.dirty_of(fresh) == 0,
             where + text(": new line %s still dirty after the next pass of ctx %d", hex_line(fresh).c_str(), store_ctx));
}

void test_flush_replaced(Env& env, const Args&) {
  if (!env.wait_init()) return;
  env.knobs.scrub_due = false;
  replaced_frame_case(env, 5, 1, 1, false, false);
  replaced_frame_case(env, 9, 2, 1, false, false);
  replaced_frame_case(env, 13, 2, 1, true, false);
  replaced_frame_case(env, 17, 1, 1, false, true);
}

// ---------------------------------------------------------------------------
// Acquire and generation
// ---------------------------------------------------------------------------
void test_acquire(Env& env, const Args&) {
  if (!env.wait_init()) return;
  Line a = pool_line(11, 0), m = pool_line(12, 0), n = pool_line(13, 0);
  env.cpu_lines = {a, m, n};

  // Clean line: stale after the bump
  int t1 = env.load(a, kFull, 0);
  wait_all(env, {t1});
  env.model.cpu_write(env.t, a, 32, env.rng);
  int t2 = env.load(a, kFull, 0);
  wait_all(env, {t2});
  env.expect(reads_of(env, a) == 1, "hit before the acquire fetched");
  env.request_bumps(1);
  env.wait_for([&] { return env.bumps_left() == 0; }, 20000, "gen_bump");
  env.run(4);
  int t3 = env.load(a, kFull, 0);
  wait_all(env, {t3});
  env.expect(reads_of(env, a) == 2, text("load after the acquire fetched %d times in all, expected 2", reads_of(env, a)));

  // Partly dirty line keeps only its dirty bytes
  int t4 = env.store(m, range_mask(0, 16), 1);
  wait_all(env, {t4});
  int t5 = env.load(m, kFull, 1);
  wait_all(env, {t5});
  env.request_bumps(1);
  env.wait_for([&] { return env.bumps_left() == 0; }, 20000, "gen_bump");
  env.run(4);
  int t6 = env.load(m, range_mask(0, 16), 1);
  wait_all(env, {t6});
  env.expect(reads_of(env, m) == 1, "load of dirty bytes after an acquire fetched");
  int t7 = env.load(m, kFull, 1);
  wait_all(env, {t7});
  env.expect(reads_of(env, m) == 2, "load of clean bytes after an acquire did not fetch");

  // A fill in flight at the bump is stale on arrival
  env.knobs.fill_latency_min = 400;
  env.knobs.fill_latency_max = 400;
  int t8 = env.load(n, kFull, 2);
  env.run(30);
  env.request_bumps(1);
  env.wait_for([&] { return env.bumps_left() == 0; }, 20000, "gen_bump");
  env.run(4);
  int t9 = env.load(n, kFull, 2);
  wait_all(env, {t8, t9}, 4000);
  env.expect(reads_of(env, n) == 2, text("load after an acquire with a fill in flight fetched %d times in all, expected 2",
                                         reads_of(env, n)));
  env.knobs.fill_latency_min = 20;
  env.knobs.fill_latency_max = 200;

  // Random traffic with acquires and home writes
  std::vector<Line> pool = make_pool(200, 8, 5, 9);
  env.cpu_lines = pool;
  env.knobs.cpu_write = 50;
  for (int round = 0; round < 6; ++round) {
    for (int i = 0; i < 250; ++i) {
      Line l = pool[env.rng() % pool.size()];
      if (env.rng() % 3 == 0)
        env.store(l, random_mask(env), int(env.rng() % 3));
      else
        env.load(l, random_mask(env), int(env.rng() % 3));
    }
    env.run(200);
    env.request_bumps(1);
  }
  env.drain(80000);
  env.start_pass(0, true);
  env.drain(20000);
}

void test_gen_wrap(Env& env, const Args&) {
  if (!env.wait_init()) return;
  std::vector<Line> clean, partial;
  for (int i = 0; i < 24; ++i) clean.push_back(pool_line(i * 20 + 1, 1));
  for (int i = 0; i < 24; ++i) partial.push_back(pool_line(i * 20 + 2, 1));
  env.cpu_lines = clean;
  env.cpu_lines.insert(env.cpu_lines.end(), partial.begin(), partial.end());
  std::vector<int> tags;
  for (Line l : partial) tags.push_back(env.store(l, range_mask(int(env.rng() % 8) * 8, 8), 1));
  for (Line l : clean) tags.push_back(env.load(l, kFull, 0));
  for (Line l : partial) tags.push_back(env.load(l, kFull, 1));
  wait_all(env, tags);

  // More than one wrap of the generation, with fills in flight at the bumps
  env.knobs.cpu_write = 40;
  env.knobs.fill_latency_min = 100;
  env.knobs.fill_latency_max = 500;
  uint64_t start = env.t;
  for (int bump = 0; bump < 36; ++bump) {
    env.request_bumps(1);
    for (int i = 0; i < 6; ++i) env.load(env.cpu_lines[env.rng() % env.cpu_lines.size()], random_mask(env), 2);
    if (!env.wait_for([&] { return env.bumps_left() == 0; }, 40000, "gen_bump under the scrub rule")) return;
  }
  env.drain(40000);
  figure("36 acquires, cycles", text("%llu", (unsigned long long)(env.t - start)));
  figure("longest scrub pass while due, cycles", text("%llu", (unsigned long long)env.longest_scrub));

  // Every line answers from home data newer than the last bump
  tags.clear();
  for (Line l : clean) tags.push_back(env.load(l, kFull, 0));
  for (Line l : partial) tags.push_back(env.load(l, kFull, 1));
  wait_all(env, tags);
  env.expect(env.scrub_wraps >= 2, text("%llu scrub passes over 36 acquires", (unsigned long long)env.scrub_wraps));

  // Back-to-back acquires under a full port load, the scrub driven by the
  // waiting acquires alone. Each must pass within one scrub pass at one slot in 16.
  env.knobs.scrub_due = false;
  env.knobs.fill_latency_min = 20;
  env.knobs.fill_latency_max = 100;
  uint64_t worst = 0;
  for (int bump = 0; bump < 20 && !env.report.too_many(); ++bump) {
    env.request_bumps(1);
    uint64_t asked = env.t;
    while (env.bumps_left() && env.t - asked < 16 * kSets + 256) {
      while (env.queued() < 8) {
        Line l = env.cpu_lines[env.rng() % env.cpu_lines.size()];
        if (env.rng() % 4)
          env.load(l, random_mask(env), int(env.rng() % 3));
        else
          env.store(l, random_mask(env), int(env.rng() % 3));
      }
      env.step();
    }
    env.expect(env.bumps_left() == 0, text("acquire %d waited %llu cycles under port load", bump,
                                           (unsigned long long)(env.t - asked)));
    worst = std::max(worst, env.t - asked);
    env.wait_for([&] { return env.bumps_left() == 0; }, 100000, "gen_bump");
  }
  figure("longest acquire wait under full port load, cycles", text("%llu", (unsigned long long)worst));
  tags.clear();
  for (Line l : clean) tags.push_back(env.load(l, kFull, 0));
  wait_all(env, tags);
  env.drain(40000);
  env.start_pass(0, true);
  env.drain(20000);
}

// Acquires timed to land in the last cycles of a scrub pass, ports idle, so
// that the next pass may take its first set before the bump and the report
void test_scrub_lead(Env& env, const Args&) {
  if (!env.wait_init()) return;
  auto next_wrap = [&env]() {
    uint64_t wraps = env.scrub_wraps;
    return env.wait_for([&] { return env.scrub_wraps > wraps; }, 20 * kSets * 16, "scrub pass");
  };
  if (!next_wrap() || !next_wrap()) return;

  // One bump per pass, at 12 down to 0 cycles before the report we predict
  // from the last pass. The bump shows on the status two cycles after the
  // request (an arming cycle, then the pulse).
  int near_report = 0;
  for (int ahead = 12; ahead >= 0; --ahead) {
    uint64_t previous = env.last_wrap_t();
    if (!next_wrap()) return;
    uint64_t period = env.last_wrap_t() - previous;
    uint64_t at = env.last_wrap_t() + period - uint64_t(ahead) - 2;
    while (env.t < at) env.step();
    env.request_bumps(1);
    uint64_t bumped = env.t + 2;
    if (!next_wrap()) return;
    if (env.last_wrap_t() >= bumped && env.last_wrap_t() - bumped <= 12) ++near_report;
    if (!env.wait_for([&] { return env.bumps_left() == 0; }, 20 * kSets * 16, "gen_bump")) return;
  }
  figure("bumps within 12 cycles before a scrub report", text("%d of 13", near_report));
  env.expect(near_report >= 6, text("only %d of 13 bumps landed within 12 cycles before a scrub report", near_report));
  env.drain(20000);
}

// ---------------------------------------------------------------------------
// Range walk
// ---------------------------------------------------------------------------
void test_range_walk(Env& env, const Args&) {
  if (!env.wait_init()) return;
  std::vector<Line> lines = make_pool(30, 12, 1, 3);
  env.cpu_lines = lines;
  std::sort(lines.begin(), lines.end());
  std::vector<int> tags;
  for (size_t i = 0; i < lines.size(); ++i) {
    if (i % 3 == 0) tags.push_back(env.store(lines[i], random_mask(env), int(i % 4)));
    tags.push_back(env.load(lines[i], kFull, 0));
  }
  wait_all(env, tags);
  for (Line l : lines) env.model.cpu_write(env.t, l, 16, env.rng);

  // By line: the middle half of the lines
  InvOp op;
  op.base = lines[lines.size() / 4];
  op.limit = lines[3 * lines.size() / 4];
  for (Line l : lines)
    if (l >= op.base && l <= op.limit) {
      op.by_set = false;
      op.line = l;
      env.send_inv(op);
    }
  env.wait_for([&] { return !env.inv_busy(); }, 20000, "range walk by line");
  env.drain(20000);
  figure("range-walk writebacks by line", text("%llu", (unsigned long long)env.model.fig.inv_writes));
  std::map<Line, int> reads_before;
  for (Line l : lines) reads_before[l] = reads_of(env, l);
  tags.clear();
  for (Line l : lines) tags.push_back(env.load(l, kFull, 0));
  wait_all(env, tags);
  for (Line l : lines)
    if (l >= op.base && l <= op.limit)
      env.expect(reads_of(env, l) == reads_before[l] + 1,
                 text("line %s in the walked range was not fetched again", hex_line(l).c_str()));

  // By set over every set, with fills in flight and dirty lines in range
  for (size_t i = 0; i < lines.size(); i += 2) env.store(lines[i], random_mask(env), 3);
  env.knobs.fill_latency_min = 300;
  env.knobs.fill_latency_max = 400;
  env.request_bumps(1);
  env.wait_for([&] { return env.bumps_left() == 0; }, 20000, "gen_bump");
  for (Line l : lines) env.load(l, kFull, 1);
  env.run(40);
  for (Line l : lines) env.model.cpu_write(env.t, l, 16, env.rng);
  env.run(2);
  op.base = lines.front();
  op.limit = lines.back();
  for (int s = 0; s < kSets; ++s) {
    op.by_set = true;
    op.line = Line(s);
    env.send_inv(op);
  }
  env.wait_for([&] { return !env.inv_busy(); }, 40000, "range walk by set");
  env.drain(20000);
  env.knobs.fill_latency_min = 20;
  env.knobs.fill_latency_max = 100;
  tags.clear();
  for (Line l : lines) tags.push_back(env.load(l, kFull, 0));
  wait_all(env, tags);
  env.drain(20000);
  env.expect(env.model.fig.inv_writes > 0, "no range-walk writeback");
  figure("range-walk writebacks in all", text("%llu", (unsigned long long)env.model.fig.inv_writes));
}

// ---------------------------------------------------------------------------
// Fill errors
// ---------------------------------------------------------------------------
void test_fill_errors(Env& env, const Args&) {
  if (!env.wait_init()) return;
  Line a = pool_line(20, 0), b = pool_line(21, 0), c = pool_line(22, 0), d = pool_line(23, 0), e = pool_line(24, 0);

  env.knobs.fill_link_err = 1000;
  int t1 = env.load(a, kFull, 0);
  wait_all(env, {t1});
  expect_status(env, t1, kRspSlverr, "load answered by a link error");
  env.knobs.fill_link_err = 0;

  // The failed fill leaves nothing valid, so the next load fetches again
  size_t requests = env.lreq_log.size();
  int t1_again = env.load(a, kFull, 0);
  wait_all(env, {t1_again});
  expect_status(env, t1_again, kRspOk, "load after a failed fill");
  bool fetched = false;
  for (size_t i = requests; i < env.lreq_log.size(); ++i)
    if (env.lreq_log[i].second.line == a && env.lreq_log[i].second.kind == kLreqRead) fetched = true;
  env.expect(fetched, "load after a failed fill hit the line instead of fetching it");

  env.knobs.fill_poison = 1000;
  int t2 = env.load(b, kFull, 0);
  wait_all(env, {t2});
  env.knobs.fill_poison = 0;
  expect_status(env, t2, kRspSlverr, "load answered with poison");
  int t3 = env.load(b, kFull, 0);
  wait_all(env, {t3});
  expect_status(env, t3, kRspSlverr, "second load of a poisoned line");

  env.knobs.fill_timeout = 1000;
  int t4 = env.load(c, kFull, 0);
  wait_all(env, {t4});
  int t5 = env.load(e, kFull, 0, kSys);
  wait_all(env, {t5});
  env.knobs.fill_timeout = 0;
  expect_status(env, t4, kRspSlverr, "load answered by a timeout");
  expect_status(env, t5, kRspSlverr, "system load answered by a timeout");

  // A dirty line that turns poisoned carries poison on its writeback
  int t6 = env.store(d, range_mask(0, 8), 2);
  wait_all(env, {t6});
  env.knobs.fill_poison = 1000;
  int t7 = env.load(d, kFull, 2);
  wait_all(env, {t7});
  env.knobs.fill_poison = 0;
  expect_status(env, t7, kRspSlverr, "load of a dirty line answered with poison");
  size_t writes = env.write_log.size();
  env.start_pass(1u << 2, false);
  env.drain(10000);
  bool seen = false;
  for (size_t i = writes; i < env.write_log.size(); ++i)
    if (env.write_log[i].second.line == d) {
      seen = true;
      env.expect(env.write_log[i].second.poison, "writeback of a poisoned dirty line without poison");
    }
  env.expect(seen, "pass did not write back the poisoned dirty line");

  // Random errors under traffic
  std::vector<Line> pool = make_pool(300, 6, 7, 8);
  env.cpu_lines = pool;
  env.knobs.fill_link_err = 20;
  env.knobs.fill_poison = 20;
  env.knobs.fill_timeout = 20;
  env.knobs.rsp_ready = 700;
  for (int i = 0; i < 1500; ++i) {
    Line l = pool[env.rng() % pool.size()];
    int r = int(env.rng() % 10);
    if (r < 5)
      env.load(l, random_mask(env), int(env.rng() % 4));
    else if (r < 6)
      env.load(l, random_mask(env), int(env.rng() % 4), kSys);
    else
      env.store(l, random_mask(env), int(env.rng() % 4), r == 9 ? kSys : kDev);
  }
  env.drain(60000);
  env.start_pass(0, true);
  env.drain(20000);
  figure("loads answered SLVERR after an error fill", text("%llu", (unsigned long long)env.model.fig.slverr_loads));
}

// ---------------------------------------------------------------------------
// Atomics
// ---------------------------------------------------------------------------
// Independent ALU for the expected values
uint64_t atomic_alu(int op, uint64_t old_value, uint64_t operand, uint64_t swap, int bytes) {
  const uint64_t keep = bytes == 8 ? ~uint64_t(0) : 0xFFFFFFFFull;
  const int shift = 64 - 8 * bytes;
  old_value &= keep;
  operand &= keep;
  swap &= keep;
  const int64_t old_signed = int64_t(old_value << shift) >> shift;
  const int64_t operand_signed = int64_t(operand << shift) >> shift;
  switch (op) {
    case 1: return (old_value + operand) & keep;
    case 2: return operand_signed < old_signed ? operand : old_value;
    case 3: return operand_signed > old_signed ? operand : old_value;
    case 4: return operand < old_value ? operand : old_value;
    case 5: return operand > old_value ? operand : old_value;
    case 6: return old_value & operand;
    case 7: return old_value | operand;
    case 8: return old_value ^ operand;
    case 9: return operand;
    case 10: return old_value == operand ? swap : old_value;
    default: return old_value;
  }
}

uint64_t bytes_value(const Bytes& data, int offset, int bytes) {
  uint64_t value = 0;
  for (int i = 0; i < bytes; ++i) value |= uint64_t(data.b[offset + i]) << (8 * i);
  return value;
}

void put_value(Bytes& data, int offset, int bytes, uint64_t value) {
  for (int i = 0; i < bytes; ++i) data.b[offset + i] = uint8_t(value >> (8 * i));
}

int send_atomic(Env& env, Line line, int op, int bytes, int offset, uint64_t operand, uint64_t swap, int ctx,
                Scope scope = kDev) {
  Req req;
  req.op = kAtomic;
  req.scope = scope;
  req.ctx = ctx;
  req.line = line;
  req.atom_op = op;
  req.atom_wide = bytes == 8;
  req.atom_offset = offset;
  const int lanes = op == 10 ? 2 * bytes : bytes;
  req.mask = range_mask(offset, lanes);
  for (auto& byte : req.data.b) byte = uint8_t(env.rng());
  put_value(req.data, offset, bytes, operand);
  if (op == 10) put_value(req.data, offset + bytes, bytes, swap);
  return env.send(req);
}

int send_store(Env& env, Line line, Mask mask, const Bytes& data, int ctx) {
  Req req;
  req.op = kStore;
  req.ctx = ctx;
  req.line = line;
  req.mask = mask;
  req.data = data;
  return env.send(req);
}

void expect_old(Env& env, int tag, int offset, int bytes, uint64_t expected, const std::string& what) {
  const Done& d = env.result(tag);
  uint64_t seen = bytes_value(d.data, offset, bytes);
  env.expect(d.done && d.status == kRspOk && seen == expected,
             text("%s: status %d, old value %#llx, expected %#llx", what.c_str(), d.done ? d.status : -9,
                  (unsigned long long)seen, (unsigned long long)expected));
}

// Position of the first link request of a kind for a line, or -1
int lreq_index(Env& env, Line line, int kind, size_t from = 0) {
  for (size_t i = from; i < env.lreq_log.size(); ++i)
    if (env.lreq_log[i].second.line == line && env.lreq_log[i].second.kind == kind) return int(i);
  return -1;
}

void test_atomics(Env& env, const Args&) {
  if (!env.wait_init()) return;
  Line a = pool_line(33, 0), b = pool_line(34, 0), c = pool_line(35, 0), d = pool_line(36, 0);
  Line e = pool_line(37, 0), f = pool_line(33, 1);

  // Every op and width on a full-valid dirty line, one at a time
  Bytes image;
  for (auto& byte : image.b) byte = uint8_t(env.rng());
  wait_all(env, {send_store(env, a, kFull, image, 1)});
  for (int op = 1; op <= 10; ++op)
    for (int bytes : {4, 8}) {
      const int offset = op == 10 ? 2 * bytes * int(env.rng() % uint64_t(32 / bytes))
                                  : bytes * int(env.rng() % uint64_t(64 / bytes));
      uint64_t operand = env.rng(), swap = env.rng();
      const uint64_t old_value = bytes_value(image, offset, bytes);
      if (op == 10 && (env.rng() & 1)) operand = old_value;  // a compare-swap that succeeds
      int tag = send_atomic(env, a, op, bytes, offset, operand, swap, 1 + op % 3);
      wait_all(env, {tag});
      expect_old(env, tag, offset, bytes, old_value, text("atomic op %d on %d bytes at %d", op, bytes, offset));
      put_value(image, offset, bytes, atomic_alu(op, old_value, operand, swap, bytes));
    }
  int check = env.load(a, kFull, 1);
  wait_all(env, {check});
  env.expect(env.result(check).data == image, "line after one atomic of every op differs from the expected image");
  env.expect(reads_of(env, a) == 0, "atomics on a full-valid line fetched it");

  // Back to back on one word, a store to the next word among them, and a
  // load right behind: each sees the one before
  std::vector<int> chain;
  std::vector<uint64_t> addends;
  for (int i = 0; i < 8; ++i) {
    addends.push_back(env.rng() & 0xFFFFFF);
    chain.push_back(send_atomic(env, a, 1, 8, 16, addends.back(), 0, i % 4));
    if (i == 3) {
      Bytes word;
      put_value(word, 24, 8, 0x0123456789ABCDEFull);
      chain.push_back(send_store(env, a, range_mask(24, 8), word, 2));
    }
  }
  int behind = env.load(a, range_mask(16, 16), 3);
  wait_all(env, chain);
  wait_all(env, {behind});
  uint64_t running = bytes_value(image, 16, 8);
  for (size_t i = 0, k = 0; i < chain.size(); ++i) {
    if (i == 4) continue;  // the store
    expect_old(env, chain[i], 16, 8, running, text("atomic %zu of a back-to-back chain", k));
    running += addends[k++];
  }
  put_value(image, 16, 8, running);
  put_value(image, 24, 8, 0x0123456789ABCDEFull);
  env.expect(bytes_value(env.result(behind).data, 16, 8) == running,
             "load right behind a chain of atomics missed their results");
  env.expect(bytes_value(env.result(behind).data, 24, 8) == 0x0123456789ABCDEFull,
             "load behind a store among atomics missed the store");

  // Atomics to different lines in one burst, one of them on a set with a
  // pending atomic result
  std::vector<int> burst;
  std::vector<Line> burst_lines = {b, c, f, pool_line(38, 0), pool_line(39, 0), pool_line(40, 0)};
  for (Line l : burst_lines) wait_all(env, {send_store(env, l, kFull, image, 2)});
  for (Line l : burst_lines) burst.push_back(send_atomic(env, l, 8, 4, 4, 0xFFFFFFFF, 0, 2));
  wait_all(env, burst);
  for (size_t i = 0; i < burst.size(); ++i)
    expect_old(env, burst[i], 4, 4, bytes_value(image, 4, 4), text("atomic %zu of a burst to different lines", i));

  // Miss: fetched like a load, performed on the fill
  int first = env.load(d, kFull, 0);
  wait_all(env, {first});
  Bytes home_d = env.result(first).data;
  env.request_bumps(1);
  env.run(100);
  int miss = send_atomic(env, d, 5, 8, 40, 0, 0, 4);
  wait_all(env, {miss});
  expect_old(env, miss, 40, 8, bytes_value(home_d, 40, 8), "atomic on a stale line");
  env.expect(reads_of(env, d) == 2, text("atomic on a stale line fetched %d times, expected once", reads_of(env, d) - 1));

  // Partly valid line: the fill is merged under the dirty bytes first
  Bytes part;
  for (auto& byte : part.b) byte = uint8_t(env.rng());
  wait_all(env, {send_store(env, e, range_mask(0, 6), part, 5)});
  int merged_view = env.load(e, kFull, 5, kSys);
  wait_all(env, {merged_view});
  int partial = send_atomic(env, e, 1, 8, 0, 1, 0, 5);
  wait_all(env, {partial});
  expect_old(env, partial, 0, 8, bytes_value(env.result(merged_view).data, 0, 8), "atomic on a partly valid line");

  // System scope: the dirty bytes go first, the line is dropped, the far
  // atomic returns the home's old value
  Bytes sys_data;
  for (auto& byte : sys_data.b) byte = uint8_t(env.rng());
  Line g = pool_line(41, 0);
  wait_all(env, {send_store(env, g, range_mask(0, 16), sys_data, 6)});
  size_t before = env.lreq_log.size();
  int far = send_atomic(env, g, 1, 8, 8, 5, 0, 7, kSys);
  wait_all(env, {far});
  int write_at = lreq_index(env, g, kLreqWrite, before);
  int atom_at = lreq_index(env, g, kLreqAtomic, before);
  env.expect(write_at >= 0 && atom_at > write_at, "far atomic did not follow the writeback of its dirty line");
  expect_old(env, far, 8, 8, bytes_value(sys_data, 8, 8), "far atomic over written-back bytes");
  int after = env.load(g, range_mask(0, 8), 6);
  wait_all(env, {after});
  env.expect(lreq_index(env, g, kLreqRead, before) > atom_at, "line stayed in the cache after its far atomic");

  // Fetch answered with a link error: refused
  env.knobs.fill_link_err = 1000;
  Line q = pool_line(43, 0);
  int failed = send_atomic(env, q, 1, 8, 0, 1, 0, 0);
  wait_all(env, {failed});
  env.knobs.fill_link_err = 0;
  expect_status(env, failed, kRspSlverr, "atomic whose fetch was answered with a link error");

  // Poisoned line: refused, nothing written
  env.knobs.fill_poison = 1000;
  Line p = pool_line(42, 0);
  int poisoned = env.load(p, kFull, 0);
  wait_all(env, {poisoned});
  env.knobs.fill_poison = 0;
  size_t writes = env.write_log.size();
  int refused = send_atomic(env, p, 1, 4, 0, 1, 0, 0);
  wait_all(env, {refused});
  expect_status(env, refused, kRspSlverr, "atomic on a poisoned line");
  env.drain(20000);
  env.start_pass(0, true);
  env.drain(20000);
  for (size_t i = writes; i < env.write_log.size(); ++i)
    env.expect(env.write_log[i].second.line != p, "refused atomic on a poisoned line was written back");
}

// ---------------------------------------------------------------------------
// A poisoned line is refused while it is current or dirty, and fetched again
// once an acquire has made it stale and it is clean
// ---------------------------------------------------------------------------
void poison_bump(Env& env) {
  env.request_bumps(1);
  env.wait_for([&] { return env.bumps_left() == 0; }, 20000, "gen_bump");
  env.run(4);
}

int poisoned_load(Env& env, Line line, Mask mask, int ctx) {
  env.knobs.fill_poison = 1000;
  int tag = env.load(line, mask, ctx);
  wait_all(env, {tag});
  env.knobs.fill_poison = 0;
  return tag;
}

void test_poison_refetch(Env& env, const Args&) {
  if (!env.wait_init()) return;
  Line a = pool_line(30, 0), d = pool_line(31, 0), g = pool_line(32, 0);
  env.cpu_lines = {a, d, g};

  // Clean line: refused until an acquire, then fetched with the home's new bytes
  int first = poisoned_load(env, a, kFull, 0);
  expect_status(env, first, kRspSlverr, "load answered with poison");
  int current = env.load(a, kFull, 0);
  wait_all(env, {current});
  expect_status(env, current, kRspSlverr, "load of a current poisoned line");
  env.expect(reads_of(env, a) == 1, "load of a current poisoned line fetched it");
  env.model.cpu_write(env.t, a, 64, env.rng);
  poison_bump(env);
  int stale = env.load(a, kFull, 0);
  wait_all(env, {stale});
  expect_status(env, stale, kRspOk, "load of a stale clean poisoned line");
  env.expect(reads_of(env, a) == 2, text("load of a stale clean poisoned line fetched %d times in all, expected 2",
                                         reads_of(env, a)));
  int hit = env.load(a, kFull, 0);
  wait_all(env, {hit});
  expect_status(env, hit, kRspOk, "load after the line was fetched again");
  env.expect(reads_of(env, a) == 2, "fetch of a poisoned line left it marked poisoned");

  // The fetch again answered with poison marks the line again
  poison_bump(env);
  int again = poisoned_load(env, a, kFull, 0);
  expect_status(env, again, kRspSlverr, "fetch again answered with poison");
  int marked = env.load(a, kFull, 0);
  wait_all(env, {marked});
  expect_status(env, marked, kRspSlverr, "load after a poisoned fetch again");
  env.expect(reads_of(env, a) == 3, "load of a line poisoned again fetched it");

  // Partly dirty line: refused while dirty and while current, fetched once a
  // release has written it back and an acquire has made it stale
  int store = env.store(d, range_mask(0, 8), 2);
  wait_all(env, {store});
  int dirty_first = poisoned_load(env, d, kFull, 2);
  expect_status(env, dirty_first, kRspSlverr, "load of a partly dirty line answered with poison");
  poison_bump(env);
  int dirty_stale = env.load(d, kFull, 2);
  wait_all(env, {dirty_stale});
  expect_status(env, dirty_stale, kRspSlverr, "load of a stale dirty poisoned line");
  size_t writes = env.write_log.size();
  env.start_pass(1u << 2, false);
  env.drain(10000);
  bool written = false;
  for (size_t i = writes; i < env.write_log.size(); ++i)
    if (env.write_log[i].second.line == d) written = true;
  env.expect(written, "release did not write back the poisoned dirty line");
  int reads_before = reads_of(env, d);
  poison_bump(env);
  int dirty_after = env.load(d, kFull, 2);
  wait_all(env, {dirty_after});
  expect_status(env, dirty_after, kRspOk, "load of a written-back poisoned line after an acquire");
  env.expect(reads_of(env, d) == reads_before + 1, "load of a written-back poisoned line after an acquire did not fetch");

  // Device atomic: refused on the current line, performed after an acquire
  int atom_first = poisoned_load(env, g, kFull, 3);
  expect_status(env, atom_first, kRspSlverr, "load answered with poison");
  int refused = send_atomic(env, g, 1, 4, 0, 1, 0, 3);
  wait_all(env, {refused});
  expect_status(env, refused, kRspSlverr, "atomic on a current poisoned line");
  poison_bump(env);
  int performed = send_atomic(env, g, 1, 4, 0, 1, 0, 3);
  wait_all(env, {performed});
  expect_status(env, performed, kRspOk, "atomic on a stale clean poisoned line");
  env.expect(reads_of(env, g) == 2, text("atomic on a stale clean poisoned line fetched %d times in all, expected 2",
                                         reads_of(env, g)));
  env.drain(20000);
  env.start_pass(0, true);
  env.drain(20000);
}

// ---------------------------------------------------------------------------
// Retry queue: a load waiting on a held fill does not hold up retries whose
// MSHR is already free
// ---------------------------------------------------------------------------
void test_retry_order(Env& env, const Args&) {
  if (!env.wait_init()) return;
  Line held = pool_line(60, 0), quick = pool_line(61, 0);

  // The first fetch is held for 3000 cycles
  env.knobs.fill_latency_min = 3000;
  env.knobs.fill_latency_max = 3000;
  std::vector<int> held_loads;
  held_loads.push_back(env.load(held, kFull, 1));
  env.wait_for([&] { return reads_of(env, held) == 1; }, 1000, "fetch of the held line");
  env.knobs.fill_latency_min = 100;
  env.knobs.fill_latency_max = 100;

  // More loads than the waiting list takes: the rest retry on its MSHR
  for (int i = 0; i < 8; ++i) held_loads.push_back(env.load(held, kFull, 1));
  env.run(50);
  std::vector<int> quick_loads;
  for (int i = 0; i < 10; ++i) quick_loads.push_back(env.load(quick, kFull, 2));
  wait_all(env, quick_loads, 2500);
  uint64_t last_quick = 0;
  for (int tag : quick_loads) last_quick = std::max(last_quick, env.finished(tag) ? env.result(tag).t_rspv : kNever);
  wait_all(env, held_loads, 6000);
  uint64_t first_held = kNever;
  for (int tag : held_loads) first_held = std::min(first_held, env.result(tag).t_rspv);
  env.expect(last_quick < first_held,
             text("loads of a line with a quick fill finished at cycle %llu, after the held fill at %llu",
                  (unsigned long long)last_quick, (unsigned long long)first_held));
  env.expect(reads_of(env, quick) == 1, text("line with retried loads fetched %d times", reads_of(env, quick)));
  if (last_quick < first_held)
    figure("last retried load of the quick line, cycles before the held fill",
           text("%llu", (unsigned long long)(first_held - last_quick)));
  env.drain(20000);
}

// ---------------------------------------------------------------------------
// A device atomic waiting for a fetch while its MSHR is taken again by other
// misses, the last of them failing, or while its own fetch fails
// ---------------------------------------------------------------------------
bool in_list(const std::vector<Line>& lines, Line l) { return std::find(lines.begin(), lines.end(), l) != lines.end(); }

void test_atomic_refetch(Env& env, const Args&) {
  if (!env.wait_init()) return;
  env.knobs.fill_latency_min = 30;
  env.knobs.fill_latency_max = 30;
  struct Round {
    int fail_at;      // allocation of the atomic's MSHR after its own that fails, 0 for none
    bool own_fails;   // the fetch the atomic waits for fails
    bool behind_load; // the atomic finds a load's fetch pending and waits for that one
  };
  const Round rounds[] = {{4, false, false}, {8, false, false}, {12, false, false}, {16, false, false},
                          {4, false, true},  {0, true, false},  {0, true, true}};
  int index = 0;
  for (const Round& round : rounds) {
    const Line x = pool_line(100 + index, 0);
    std::vector<Line> held;
    for (int i = 0; i < 8; ++i) held.push_back(pool_line(140 + i, 1 + index));
    std::vector<int> held_mshrs;
    int mshr = -1;
    int later = 0;
    bool fail_sent = false;
    env.on_read = [&](const Lreq& lreq, PendingFill& fill) {
      if (in_list(held, lreq.line)) {
        fill.due = kNever;
        held_mshrs.push_back(lreq.mshr);
      } else if (lreq.line == x && mshr < 0) {
        mshr = lreq.mshr;
        fill.due = env.t + 80;
        if (round.own_fails) fill.fill.status = kCmplLinkErr;
      } else if (lreq.mshr == mshr && later < 16) {
        ++later;
        if (later == round.fail_at) {
          fill.fill.status = kCmplLinkErr;
          fail_sent = true;
        }
      }
    };

    // Atomics with held fetches keep the retry queue rotating around the one under test
    std::vector<int> blockers;
    for (Line l : held) blockers.push_back(send_atomic(env, l, 1, 8, 8, 3, 0, 1));
    env.wait_for([&] { return held_mshrs.size() == held.size(); }, 2000, "fetches of the held lines");

    int first_load = -1;
    if (round.behind_load) first_load = env.load(x, kFull, 2);
    const int atomic = send_atomic(env, x, 1, 8, 0, 0x1111, 0, 3);

    // Misses to other sets take the atomic's MSHR again each time it frees
    std::vector<int> stream;
    for (int i = 0; i < 700; ++i)
      stream.push_back(env.load(pool_line(200 + i % 64, 20 + 12 * index + i / 64), kFull, i % 4));
    wait_all(env, {atomic}, 20000);
    if (round.own_fails) {
      expect_status(env, atomic, kRspSlverr, text("round %d: atomic whose own fetch failed", index));
    } else {
      expect_status(env, atomic, kRspOk,
                    text("round %d: atomic whose fetch was good, with allocation %d of its MSHR after it failing",
                         index, round.fail_at));
    }
    if (first_load >= 0) wait_all(env, {first_load});
    wait_all(env, stream, 40000);
    env.expect(mshr >= 0 && later >= std::max(round.fail_at, 4),
               text("round %d: the atomic's MSHR was taken %d more times, expected at least %d", index, later,
                    std::max(round.fail_at, 4)));
    env.expect(round.fail_at == 0 || fail_sent, text("round %d: no later fetch of the MSHR was failed", index));

    for (int m : held_mshrs) env.release_fill(m);
    wait_all(env, blockers, 4000);
    env.on_read = nullptr;
    env.drain(20000);
    ++index;
  }
}

// ---------------------------------------------------------------------------
// A full retry queue of waiting entries: atomics and system-scope operations
// to lines with pending fetches. Fetches are released from the back of the
// queue, and each waiting entry must then finish within a bound.
// ---------------------------------------------------------------------------
void test_retry_full(Env& env, const Args&) {
  if (!env.wait_init()) return;
  constexpr uint64_t kBound = 300;
  std::vector<Line> held;                 // lines whose fetches are held now
  std::vector<std::pair<int, Line>> reads;  // held fetches in the order the home took them
  env.on_read = [&](const Lreq& lreq, PendingFill& fill) {
    if (!in_list(held, lreq.line)) return;
    fill.due = kNever;
    reads.push_back({lreq.mshr, lreq.line});
  };

  // Device loads whose fetches the system-scope operations find pending
  struct Waiter {
    int tag;
    Line line;
  };
  std::vector<Waiter> waiters;
  std::vector<Line> pending;
  for (int i = 0; i < 4; ++i) {
    pending.push_back(pool_line(160 + i, 0));
    held.push_back(pending.back());
    waiters.push_back({env.load(pending.back(), kFull, 1), pending.back()});
  }
  env.wait_for([&] { return reads.size() == pending.size(); }, 2000, "fetches of the pending lines");

  // Twenty waiting operations: sixteen fill the queue, the rest wait at the port
  for (int i = 0; i < 16; ++i) {
    Line l = pool_line(170 + i, 0);
    held.push_back(l);
    waiters.push_back({send_atomic(env, l, 1, 8, 8 * (i % 8), uint64_t(i + 1), 0, i % 4), l});
    if (i % 4 == 3) {
      Line p = pending[size_t(i / 4)];
      if (i / 4 % 2 == 0)
        waiters.push_back({env.load(p, kFull, 2, kSys), p});
      else
        waiters.push_back({send_atomic(env, p, 7, 4, 4, 0xF0F0, 0, 2, kSys), p});
    }
  }
  env.run(2000);
  int done_early = 0;
  for (const Waiter& w : waiters) done_early += env.finished(w.tag);
  env.expect(done_early == 0, text("%d operations finished with their fetches still held", done_early));

  // Release the newest held fetch, and every operation of its line must
  // finish within the bound, wherever it sits in the queue
  size_t released = 0;
  while (released < reads.size() && !env.report.too_many()) {
    size_t pick = reads.size();
    for (size_t i = 0; i < reads.size(); ++i)
      if (in_list(held, reads[i].second)) pick = i;
    if (pick == reads.size()) break;
    const Line l = reads[pick].second;
    held.erase(std::find(held.begin(), held.end(), l));
    env.release_fill(reads[pick].first);
    ++released;
    std::vector<int> due;
    for (const Waiter& w : waiters)
      if (w.line == l) due.push_back(w.tag);
    wait_all(env, due, kBound);
    env.run(20);
  }
  figure("held fetches released one at a time", text("%zu", released));
  std::vector<int> all;
  for (const Waiter& w : waiters) all.push_back(w.tag);
  wait_all(env, all, 4000);
  env.on_read = nullptr;
  env.drain(20000);
}

// ---------------------------------------------------------------------------
// Review case T2: a system-scope atomic meets a pending fetch of its line.
// The home serves the read before the far atomic, and a later device load
// must return the atomic's result, not the word the fetch brought.
// ---------------------------------------------------------------------------
void test_sys_atomic_pending(Env& env, const Args&) {
  if (!env.wait_init()) return;
  for (int round = 0; round < 2; ++round) {
    const Line y = pool_line(120 + round, 0);
    const int offset = 16;
    int mshr = -1;
    env.on_read = [&](const Lreq& lreq, PendingFill& fill) {
      if (lreq.line == y && mshr < 0) {
        mshr = lreq.mshr;
        fill.due = kNever;
      }
    };
    size_t before = env.lreq_log.size();
    int fetch = env.load(y, kFull, 1);
    env.wait_for([&] { return mshr >= 0; }, 2000, "fetch of the line");
    // In the second round a store joins the pending fetch, so the line is dirty
    Bytes stored;
    for (auto& byte : stored.b) byte = uint8_t(env.rng());
    int store = -1;
    if (round == 1) store = send_store(env, y, range_mask(40, 8), stored, 3);
    const uint64_t operand = 0x0102030405060708ull + uint64_t(round);
    int far = send_atomic(env, y, 1, 8, offset, operand, 0, 2, kSys);
    env.run(300);
    env.expect(!env.finished(far), text("round %d: system atomic finished while the fetch of its line was held", round));
    env.expect(lreq_index(env, y, kLreqAtomic, before) < 0,
               text("round %d: far atomic sent while the fetch of its line was held", round));

    env.release_fill(mshr);
    wait_all(env, {fetch, far});
    if (store >= 0) wait_all(env, {store});
    env.on_read = nullptr;
    const int read_at = lreq_index(env, y, kLreqRead, before);
    const int atom_at = lreq_index(env, y, kLreqAtomic, before);
    env.expect(read_at >= 0 && atom_at > read_at, text("round %d: far atomic not after the read of its line", round));
    expect_status(env, far, kRspOk, text("round %d: system atomic behind a pending fetch", round));

    // The later load misses and sees the result the home holds
    const int reads = reads_of(env, y);
    int later = env.load(y, kFull, 1);
    wait_all(env, {later});
    const uint64_t old_value = bytes_value(env.result(far).data, offset, 8);
    const uint64_t seen = bytes_value(env.result(later).data, offset, 8);
    const uint64_t home = bytes_value(env.model.line(y).home.back().data, offset, 8);
    env.expect(seen == home && home == old_value + operand,
               text("round %d: load after the far atomic saw %#llx, the home holds %#llx, old value %#llx plus %#llx",
                    round, (unsigned long long)seen, (unsigned long long)home, (unsigned long long)old_value,
                    (unsigned long long)operand));
    env.expect(reads_of(env, y) == reads + 1, text("round %d: load after the far atomic did not fetch the line", round));
    if (round == 1)
      env.expect(bytes_value(env.result(later).data, 40, 8) == bytes_value(stored, 40, 8),
                 "load after the far atomic lost the store that joined the pending fetch");
    env.drain(20000);
  }
}

// ---------------------------------------------------------------------------
// Every MSHR busy
// ---------------------------------------------------------------------------
void test_mshr_full(Env& env, const Args&) {
  if (!env.wait_init()) return;
  env.knobs.fill_latency_min = 1500;
  env.knobs.fill_latency_max = 1700;
  std::vector<Line> lines;
  for (int i = 0; i < 200; ++i) lines.push_back(pool_line((i * 5) % kSets, 2 + i / 100));
  env.cpu_lines = lines;
  env.knobs.cpu_write = 50;
  std::vector<int> tags;
  for (Line l : lines) tags.push_back(env.load(l, kFull, int(env.rng() % 4)));
  wait_all(env, tags, 20000);
  figure("reads outstanding at most, 200 misses", text("%zu", env.peak_reads));
  env.expect(env.peak_reads == kMshrs, text("at most %zu reads outstanding with 200 misses waiting, expected %d",
                                            env.peak_reads, kMshrs));

  // Secondary misses and stores join busy MSHRs, with stalled responses
  env.knobs.fill_latency_min = 200;
  env.knobs.fill_latency_max = 900;
  env.knobs.rsp_stall = 20;
  env.request_bumps(1);
  tags.clear();
  for (int round = 0; round < 4; ++round)
    for (int i = 0; i < 60; ++i) {
      Line l = lines[size_t(i)];
      if (round == 2)
        tags.push_back(env.store(l, random_mask(env), 1));
      else
        tags.push_back(env.load(l, random_mask(env), 2));
    }
  wait_all(env, tags, 40000);
  env.knobs.rsp_stall = 0;
  env.drain(40000);
  env.start_pass(0, true);
  env.drain(20000);
  env.expect(env.peak_reads <= size_t(kMshrs), "more reads outstanding than MSHRs");
}

// ---------------------------------------------------------------------------
// Retry pressure: every MSHR busy with a long home latency, secondary misses
// past the waiting lists and a port that offers a load of a new line in
// nearly every cycle, so that each freed MSHR is contested
// ---------------------------------------------------------------------------
void test_retry_pressure(Env& env, const Args& args) {
  if (!env.wait_init()) return;
  env.knobs.fill_latency_min = args.fill_min;
  env.knobs.fill_latency_max = args.fill_max;
  env.knobs.rsp_stall = 2;
  env.knobs.rsp_stall_len = 40;

  // New lines walk the sets, so that no set runs out of ways to pin
  int fresh_count = 0;
  auto fresh_line = [&] {
    const int set = (fresh_count * 37) % kSets;
    const int tag = 40 + fresh_count / kSets;
    ++fresh_count;
    return pool_line(set, tag);
  };
  std::deque<Line> recent;
  auto recent_line = [&] { return recent[size_t(env.rng() % recent.size())]; };

  struct Sent {
    int tag;
    bool fresh_load;
  };
  std::vector<Sent> sent;
  const uint64_t end = env.t + args.cycles;
  while (env.t < end && !env.report.too_many()) {
    while (env.queued() < 6) {
      const int ctx = int(env.rng() % 4);
      const int r = int(env.rng() % 100);
      if (r < args.fresh || recent.size() < 32) {
        const Line l = fresh_line();
        recent.push_back(l);
        if (recent.size() > 96) recent.pop_front();
        sent.push_back({r % 2 ? env.load(l, kFull, ctx) : env.load(l, random_mask(env), ctx), true});
        continue;
      }
      // The rest: secondary misses, system loads of new lines, atomics and stores
      const int rest = (r - args.fresh) * 100 / (100 - args.fresh);
      if (rest < 50)
        sent.push_back({env.load(recent_line(), random_mask(env), ctx), false});
      else if (rest < 68)
        sent.push_back({env.load(fresh_line(), random_mask(env), ctx, kSys), true});
      else if (rest < 83)
        sent.push_back({env.atomic(r % 2 ? fresh_line() : recent_line(), 1 + int(env.rng() % 10), ctx, kDev), false});
      else
        sent.push_back({env.store(recent_line(), random_mask(env), ctx), false});
    }
    env.step();
  }

  std::vector<int> tags;
  for (const Sent& s : sent) tags.push_back(s.tag);
  wait_all(env, tags, 40000);

  uint64_t longest = 0;
  int fresh_loads = 0;
  for (const Sent& s : sent) {
    const Done& d = env.result(s.tag);
    if (d.done && d.t_rspv >= d.t_acc) longest = std::max(longest, d.t_rspv - d.t_acc);
    fresh_loads += s.fresh_load;
  }
  figure("requests, loads of new lines", text("%zu, %d", sent.size(), fresh_loads));
  figure("longest request, acceptance to response, cycles", text("%llu", (unsigned long long)longest));
  figure("peak reads outstanding", text("%zu", env.peak_reads));
  env.expect(env.peak_reads == size_t(kMshrs),
             text("at most %zu reads outstanding under retry pressure, expected %d", env.peak_reads, kMshrs));
  env.drain(20000);
}

// ---------------------------------------------------------------------------
// MSHR status to the engine
// ---------------------------------------------------------------------------
void test_mshr_status(Env& env, const Args&) {
  if (!env.wait_init()) return;
  Line a = pool_line(90, 0), b = pool_line(91, 0), c = pool_line(92, 0);
  env.knobs.fill_latency_min = 300;
  env.knobs.fill_latency_max = 300;

  // Device misses: the oldest one's generation
  int gen0 = env.stat.gen;
  int t1 = env.load(a, kFull, 0);
  env.run(30);
  env.expect(env.stat.mshr_live, "mshr_live low with a device miss outstanding");
  env.expect(env.stat.mshr_oldest_gen == gen0, text("mshr_oldest_gen %d, expected %d", env.stat.mshr_oldest_gen, gen0));
  env.request_bumps(1);
  env.wait_for([&] { return env.bumps_left() == 0; }, 2000, "gen_bump");
  env.run(4);
  int t2 = env.load(b, kFull, 0);
  env.run(30);
  env.expect(env.stat.mshr_oldest_gen == gen0, text("mshr_oldest_gen %d with an older miss outstanding, expected %d",
                                                    env.stat.mshr_oldest_gen, gen0));
  env.wait_tag(t1, 1000);
  env.run(4);
  env.expect(env.stat.mshr_oldest_gen == ((gen0 + 1) & kGenMask),
             text("mshr_oldest_gen %d after the older fill, expected %d", env.stat.mshr_oldest_gen, (gen0 + 1) & kGenMask));
  env.wait_tag(t2, 1000);
  env.drain(2000);

  // A system load holds an MSHR too, and mshr_live covers any live MSHR
  int t3 = env.load(c, kFull, 0, kSys);
  env.run(30);
  env.expect(env.stat.mshr_live, "mshr_live low with a system-load miss outstanding");
  env.wait_tag(t3, 1000);
  env.drain(2000);
}

// ---------------------------------------------------------------------------
// Hit latency and lookup rate
// ---------------------------------------------------------------------------
void test_hit_perf(Env& env, const Args&) {
  if (!env.wait_init()) return;
  std::vector<Line> lines;
  for (int s = 0; s < 64; ++s) lines.push_back(pool_line(s * 8, 0));
  std::vector<int> tags;
  for (Line l : lines) tags.push_back(env.store(l, kFull, 0));
  wait_all(env, tags);
  env.drain(4000);

  // Single hits for latency
  std::vector<int> single;
  for (int i = 0; i < 32; ++i) {
    int tag = env.load(lines[size_t(i)], kFull, 0);
    env.wait_tag(tag);
    single.push_back(tag);
  }
  int worst = 0, best = 1 << 30;
  for (int tag : single) {
    int lat = int(env.result(tag).t_rspv - env.result(tag).t_acc);
    worst = std::max(worst, lat);
    best = std::min(best, lat);
  }
  figure("hit latency, request handshake to response valid (budget 4)", text("%d to %d cycles", best, worst));
  env.expect(worst <= 4, text("hit latency %d cycles, budget 4", worst));

  // Back-to-back hits for the lookup rate, with no scrub due so that every
  // slot is the ports'
  auto stream = [&](double& rate, int& worst_latency) {
    size_t first = env.accept_times.size();
    std::vector<int> hits;
    for (int i = 0; i < 2048; ++i) hits.push_back(env.load(lines[size_t(i) % lines.size()], range_mask(0, 32), 0));
    wait_all(env, hits, 20000);
    uint64_t span = env.accept_times.back() - env.accept_times[first] + 1;
    rate = double(env.accept_times.size() - first) / double(span);
    worst_latency = 0;
    for (int tag : hits) worst_latency = std::max(worst_latency, int(env.result(tag).t_rspv - env.result(tag).t_acc));
  };
  double rate = 0;
  int stream_worst = 0;
  env.knobs.scrub_due = false;
  stream(rate, stream_worst);
  figure("lookups per cycle under a hit stream (target 1)", text("%.3f", rate));
  figure("hit latency under the stream", text("at most %d cycles", stream_worst));
  env.expect(rate >= 0.99, text("hit stream took %.3f lookups per cycle, target 1", rate));
  env.expect(stream_worst <= 4, text("hit latency under the stream %d cycles, budget 4", stream_worst));
  env.knobs.scrub_due = true;
  stream(rate, stream_worst);
  figure("lookups per cycle under a hit stream with the scrub due", text("%.3f", rate));
  env.expect(env.model.fig.reads == 0, "hit stream fetched");
  env.drain(4000);
}

// ---------------------------------------------------------------------------
// Dirty status against hand-written expectations
// ---------------------------------------------------------------------------
void test_clean_status(Env& env, const Args&) {
  if (!env.wait_init()) return;
  Line a = pool_line(70, 0), b = pool_line(71, 0);
  uint32_t all = (1u << kNumCtx) - 1;
  auto expect_at_rest = [&](uint32_t ctx_clean, bool shared_clean, const char* step) {
    env.drain(4000);
    env.expect((env.stat.ctx_clean & all) == ctx_clean && env.stat.shared_clean == shared_clean,
               text("%s: ctx_clean 0x%04x shared_clean %d, expected 0x%04x and %d", step, env.stat.ctx_clean & all,
                    env.stat.shared_clean, ctx_clean, shared_clean));
  };
  expect_at_rest(all, true, "after init");
  env.store(a, range_mask(0, 8), 2);
  expect_at_rest(all & ~(1u << 2), true, "ctx 2 dirty");
  env.store(a, range_mask(8, 8), 2);
  expect_at_rest(all & ~(1u << 2), true, "ctx 2 stores again");
  env.store(a, range_mask(16, 8), 3);
  expect_at_rest(all, false, "second context makes the line shared");
  env.store(b, kFull, 3);
  expect_at_rest(all & ~(1u << 3), false, "ctx 3 dirties another line");
  env.start_pass(1u << 5, false);
  expect_at_rest(all & ~(1u << 3), true, "pass of ctx 5 flushed the shared line");
  env.store(b, range_mask(0, 4), 3, kSys);
  expect_at_rest(all & ~(1u << 3), true, "system store over part of the line");
  env.store(b, kFull, 3, kSys);
  expect_at_rest(all, true, "system store over the whole line");

  // Status must follow every answered store under random traffic
  std::vector<Line> pool = make_pool(400, 6, 1, 9);
  env.knobs.rsp_ready = 800;
  env.knobs.lreq_ready = 500;
  for (int round = 0; round < 6; ++round) {
    for (int i = 0; i < 200; ++i)
      env.store(pool[env.rng() % pool.size()], random_mask(env), int(env.rng() % kNumCtx),
                env.rng() % 5 ? kDev : kSys);
    env.run(300);
    env.start_pass(1u << (env.rng() % kNumCtx), round % 3 == 2);
    env.drain(40000);
  }
}

// ---------------------------------------------------------------------------
// Random traffic with every agent busy, and resets in it
// ---------------------------------------------------------------------------
void test_random(Env& env, const Args& args) {
  if (!env.wait_init()) return;
  std::vector<Line> pool = make_pool(int(env.rng() % kSets), args.sets, 17, args.tags);
  env.cpu_lines = pool;
  std::sort(pool.begin(), pool.end());
  Knobs& k = env.knobs;
  k.rsp_ready = 750;
  k.lreq_ready = 750;
  k.lreq_stall = 4;
  k.lreq_stall_len = 80;
  k.rsp_stall = 2;
  k.rsp_stall_len = 120;
  k.fill_latency_min = 10;
  k.fill_latency_max = 300;
  k.fill_link_err = 4;
  k.fill_poison = 4;
  k.fill_timeout = 4;
  k.cpu_write = 40;
  k.req_idle = 150;
  k.epoch_flip = 10;
  k.stat_every = 2;
  k.scrub_bound = false;  // backpressure stalls the slots, so only the figure is kept

  uint64_t end = env.t + args.cycles;
  int resets_left = args.resets;
  uint64_t next_reset = resets_left ? env.t + args.cycles / uint64_t(resets_left + 1) : ~uint64_t(0);
  int contexts = 2 + int(env.rng() % 4);
  int resets_in_flush = 0;
  while (env.t < end && !env.report.too_many()) {
    if (env.queued() < 16) {
      for (int i = 0; i < 8; ++i) {
        // Every third line is never stored by the GPU, so that home writes
        // keep showing stale copies however long the run
        size_t index = size_t(env.rng() % pool.size());
        int ctx = int(env.rng() % uint64_t(contexts));
        int r = int(env.rng() % 100);
        if (index % 3 == 0 && ((r >= 38 && r < 76) || r >= 86) && pool.size() > 1) index = (index + 1) % pool.size();
        Line l = pool[index];
        if (r < 38)
          env.load(l, random_mask(env), ctx);
        else if (r < 76)
          env.store(l, random_mask(env), ctx);
        else if (r < 86)
          env.load(l, random_mask(env), ctx, kSys);
        else if (r < 97)
          env.store(l, random_mask(env), ctx, kSys);
        else
          env.atomic(l, 1 + int(env.rng() % 10), ctx, env.rng() % 2 ? kSys : kDev);
      }
    }
    if (!env.pass_running() && env.rng() % 1500 == 0) env.start_pass(uint32_t(env.rng()) & ((1u << contexts) - 1), env.rng() % 4 == 0);
    if (env.bumps_left() == 0 && env.rng() % 2500 == 0) env.request_bumps(1);
    if (!env.inv_busy() && env.rng() % 6000 == 0) {
      InvOp op;
      size_t first = env.rng() % pool.size();
      size_t last = std::min(pool.size() - 1, first + env.rng() % 24);
      op.base = pool[first];
      op.limit = pool[last];
      if (env.rng() % 2) {
        for (int s = 0; s < kSets; ++s) {
          op.by_set = true;
          op.line = Line(s);
          env.send_inv(op);
        }
      } else {
        for (size_t i = first; i <= last; ++i) {
          op.by_set = false;
          op.line = pool[i];
          env.send_inv(op);
        }
      }
    }
    if (env.t >= next_reset) {
      // Reset lands while a pass is flushing
      if (!env.pass_running()) env.start_pass(0, true);
      uint64_t writes = env.write_log.size();
      env.wait_for([&] { return env.write_log.size() > writes + 2 || !env.pass_running(); }, 4000, "pass before reset");
      if (env.pass_running() && env.write_log.size() > writes) ++resets_in_flush;
      env.reset_dut(1 + int(env.rng() % 6));
      --resets_left;
      next_reset = resets_left ? env.t + args.cycles / uint64_t(args.resets + 1) : ~uint64_t(0);
      env.wait_init();
    }
    env.step();
  }
  k.fill_link_err = k.fill_poison = k.fill_timeout = 0;
  env.drain(100000);
  env.start_pass(0, true);
  env.drain(40000);
  figure("resets in traffic", text("%d, %d of them during a pass that had written", env.resets - 1, resets_in_flush));
  figure("peak reads outstanding", text("%zu", env.peak_reads));
  figure("longest scrub pass while due, cycles", text("%llu", (unsigned long long)env.longest_scrub));
}

struct TestEntry {
  const char* name;
  void (*run)(Env&, const Args&);
};

const TestEntry kTests[] = {
    {"init", test_init},           {"load_store", test_load_store}, {"evict", test_evict},
    {"system", test_system},       {"release", test_release},       {"acquire", test_acquire},
    {"gen_wrap", test_gen_wrap},   {"scrub_lead", test_scrub_lead}, {"range_walk", test_range_walk}, {"fill_errors", test_fill_errors},
    {"atomics", test_atomics},     {"hit_perf", test_hit_perf},     {"clean_status", test_clean_status},
    {"mshr_full", test_mshr_full}, {"mshr_status", test_mshr_status}, {"random", test_random},
    {"retry_order", test_retry_order},     {"atomic_refetch", test_atomic_refetch},
    {"retry_full", test_retry_full},       {"sys_atomic_pending", test_sys_atomic_pending},
    {"flush_replaced", test_flush_replaced}, {"retry_pressure", test_retry_pressure},
    {"poison_refetch", test_poison_refetch},
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);

  Args args;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    if (arg.rfind("+test=", 0) == 0) args.test = arg.substr(6);
    if (arg.rfind("+seed=", 0) == 0) args.seed = std::strtoull(arg.c_str() + 6, nullptr, 0);
    if (arg.rfind("+cycles=", 0) == 0) args.cycles = std::strtoull(arg.c_str() + 8, nullptr, 0);
    if (arg.rfind("+resets=", 0) == 0) args.resets = std::atoi(arg.c_str() + 8);
    if (arg.rfind("+sets=", 0) == 0) args.sets = std::atoi(arg.c_str() + 6);
    if (arg.rfind("+tags=", 0) == 0) args.tags = std::atoi(arg.c_str() + 6);
    if (arg.rfind("+fill_min=", 0) == 0) args.fill_min = std::atoi(arg.c_str() + 10);
    if (arg.rfind("+fill_max=", 0) == 0) args.fill_max = std::atoi(arg.c_str() + 10);
    if (arg.rfind("+fresh=", 0) == 0) args.fresh = std::atoi(arg.c_str() + 7);
    if (arg == "+trace_line=all") args.trace_line = Env::kAllLines;
    else if (arg.rfind("+trace_line=", 0) == 0) args.trace_line = std::strtoull(arg.c_str() + 12, nullptr, 0);
  }
  const TestEntry* entry = nullptr;
  for (const auto& candidate : kTests)
    if (args.test == candidate.name) entry = &candidate;
  if (!entry) {
    std::printf("ERROR unknown test %s\n", args.test.c_str());
    return 2;
  }
  std::printf("slice test %s, seed %llu, slice %d of %d, %d contexts\n", entry->name, (unsigned long long)args.seed,
              kSliceId, kNumSlices, kNumCtx);

  Env env(context.get(), args.seed);
  env.trace_line = args.trace_line;
  env.reset_dut(6);
  entry->run(env, args);
  if (!env.report.too_many()) {
    env.drain(100000);
    env.model.final_checks(env.t);
  }

  const Figures& f = env.model.fig;
  figure("cycles", text("%llu", (unsigned long long)env.t));
  figure("loads checked", text("%llu (%llu saw a store accepted after them, %llu of those with no fill in between)",
                               (unsigned long long)f.loads_checked, (unsigned long long)f.loads_saw_later_store,
                               (unsigned long long)f.hits_saw_later_store));
  figure("link writes checked", text("%llu: %llu pass flushes, %llu evictions, %llu write-throughs, %llu range-walk",
                                     (unsigned long long)f.writes_matched, (unsigned long long)f.pass_flushes,
                                     (unsigned long long)f.evictions, (unsigned long long)f.write_throughs,
                                     (unsigned long long)f.inv_writes));
  figure("link reads", text("%llu", (unsigned long long)f.reads));
  figure("writes charged to the shared counter", text("%llu", (unsigned long long)f.acct_shared));
  figure("dirty-status checks", text("%llu", (unsigned long long)f.stat_checks));
  figure("passes", text("%llu", (unsigned long long)f.passes));
  figure("cycles in reset with a ready or valid high", text("%llu", (unsigned long long)env.reset_output_faults));
  figure("cycles with only system-load reads outstanding and mshr_live low",
         text("%llu", (unsigned long long)env.mshr_live_low_system));
  figure("largest epoch lag of an increment", text("%d cycles", f.max_epoch_lag));
  figure("scrub passes completed", text("%llu", (unsigned long long)env.scrub_wraps));
  figure("scrub passes begun before the previous report, most cycles ahead",
         text("%llu, %llu", (unsigned long long)env.scrub_early_starts, (unsigned long long)env.scrub_lead_seen));
  figure("stalls: response, link request room withheld, fill",
         text("%llu, %llu, %llu", (unsigned long long)env.rsp_stalled, (unsigned long long)env.lreq_withheld,
              (unsigned long long)env.fills_stalled));
  const char* dir = std::getenv("TEST_DIR");
  FILE* out = dir ? std::fopen((std::string(dir) + "/figures.txt").c_str(), "w") : nullptr;
  for (const auto& [name, value] : figures) {
    std::printf("figure: %s: %s\n", name.c_str(), value.c_str());
    if (out) std::fprintf(out, "%s: %s\n", name.c_str(), value.c_str());
  }
  if (out) std::fclose(out);

#if VM_COVERAGE
  context->coveragep()->write();
#endif
  int errors = env.report.errors();
  std::printf("%s: %s (%d errors)\n", entry->name, errors ? "FAIL" : "PASS", errors);
  return errors ? 1 : 0;
}
