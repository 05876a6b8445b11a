// Empty releases beside stores, atomics and shared-line writes of the same cycles
#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "helpers.h"

namespace tb {

namespace {

// Every WR and ATOM on the links, with the cycle it was sent and answered
class WriteLog {
 public:
  struct Sent {
    int link;
    int op;
    int ctx;
    uint64_t line;
    Cycle sent;
    Cycle answered;
  };

  explicit WriteLog(Env& env) : env_(env) {
    for (int link = 0; link < static_cast<int>(env.home.size()); ++link) {
      HomeAgent& home = *env.home[static_cast<size_t>(link)];
      home.arrival_hook = [this, link](const LinkMsg& msg) {
        if (msg.op != kMsgWr && msg.op != kMsgAtom) return;
        open_[{link, msg.tag}] = sent_.size();
        sent_.push_back({link, msg.op, msg.ctx, msg.line_addr, env_.now, kNever});
      };
      home.answer_hook = [this, link](const LinkMsg& msg) {
        auto found = open_.find({link, msg.tag});
        if (found == open_.end()) return;
        sent_[found->second].answered = env_.now;
        open_.erase(found);
      };
    }
  }
  ~WriteLog() {
    for (auto& home : env_.home) {
      home->arrival_hook = nullptr;
      home->answer_hook = nullptr;
    }
  }

  // A WR of the context, or of one of the shared lines, sent before `time`
  // and not answered by then
  const Sent* open_write(int ctx, const std::vector<uint64_t>& shared, Cycle time) const {
    for (const Sent& write : sent_) {
      if (write.op != kMsgWr || write.sent >= time || write.answered < time) continue;
      const bool of_shared = std::find(shared.begin(), shared.end(), write.line) != shared.end();
      if (write.ctx == ctx || of_shared) return &write;
    }
    return nullptr;
  }

  // Whether the first WR of the line at or after `from` was still
  // unanswered at `time`, or never sent
  bool answered_after(uint64_t line, Cycle from, Cycle time) const {
    for (const Sent& write : sent_)
      if (write.op == kMsgWr && write.line == line && write.sent >= from) return write.answered >= time;
    return true;
  }

  // Sending cycle of the first WR of the line at or after `from`
  Cycle first_write(uint64_t line, Cycle from) const {
    for (const Sent& write : sent_)
      if (write.op == kMsgWr && write.line == line && write.sent >= from) return write.sent;
    return kNever;
  }

 private:
  Env& env_;
  std::vector<Sent> sent_;
  std::map<std::pair<int, int>, size_t> open_;
};

// What a probe does to its context's line around the release
enum class Probe { kSystemStore, kSystemAtomic, kDeviceStoreThenAtomic, kDeviceStore, kDeviceStoreEvicted };

// Distance of a cycle from the release's acceptance, or "none"
std::string distance_text(Cycle time, Cycle accepted) {
  if (time == kNever) return "none";
  char text[24];
  std::snprintf(text, sizeof text, "%+" PRId64, static_cast<int64_t>(time - accepted));
  return text;
}

const char* probe_name(Probe kind) {
  switch (kind) {
    case Probe::kSystemStore:
      return "system store";
    case Probe::kSystemAtomic:
      return "system atomic";
    case Probe::kDeviceStoreThenAtomic:
      return "device store then system atomic";
    case Probe::kDeviceStore:
      return "device store";
    case Probe::kDeviceStoreEvicted:
      return "device store then evicted";
  }
  return "?";
}

struct ProbeItem {
  int ctx;
  Probe kind;
  int step;
  uint64_t line;
  std::vector<TxnPtr> txns;
  std::vector<TxnPtr> evicting;  // of another context
};

struct ReleaseItem {
  int ctx;
  int step;
  SopPtr op;
};

// The bound's verdict on one release, by the rule of Releases and acquires:
// a release is empty with no older release of its context open, no write of
// its context (or of the shared lines) unanswered, no byte dirtied by a store
// of its context, and no store or atomic of its context in flight.
enum class Verdict { kEmpty, kBusy };

struct Tally {
  int checked = 0;
  int late = 0;
  int model_busy = 0;  // judged empty by the rule but not by the reference model
  Cycle worst = 0;
};

Verdict rule_verdict(const WriteLog& log, const std::vector<ProbeItem>& probes, const std::vector<ReleaseItem>& releases,
                     const ReleaseItem& release, const std::vector<uint64_t>& shared, std::string& why) {
  const Cycle accepted = release.op->accepted;
  for (const ReleaseItem& other : releases)
    if (&other != &release && other.ctx == release.ctx && other.op->accepted < accepted && other.op->completed > accepted) {
      why = "older release open";
      return Verdict::kBusy;
    }
  if (const WriteLog::Sent* write = log.open_write(release.ctx, shared, accepted)) {
    char text[96];
    std::snprintf(text, sizeof text, "WR of ctx %d line %#" PRIx64 " sent at %" PRIu64, write->ctx, write->line,
                  write->sent);
    why = text;
    return Verdict::kBusy;
  }
  for (const ProbeItem& probe : probes) {
    if (probe.ctx != release.ctx) continue;
    for (const TxnPtr& txn : probe.txns) {
      const bool device = txn->scope() == kScopeDevice;
      // A system-scope store answered before the release is waited for
      // until its write-through is acknowledged
      if (!device && !txn->is_atomic() && txn->done_time < accepted &&
          log.answered_after(probe.line, txn->accepted, accepted)) {
        why = "system store answered before acceptance, write-through unanswered";
        return Verdict::kBusy;
      }
      if (device && txn->done_time < accepted) {
        why = "device store answered before acceptance";
        return Verdict::kBusy;
      }
      if (txn->accepted < accepted && txn->done_time >= accepted) {
        why = device ? "device store in flight at acceptance" : "system store or atomic in flight at acceptance";
        return Verdict::kBusy;
      }
    }
  }
  return Verdict::kEmpty;
}

void judge_release(Env& env, const WriteLog& log, const std::vector<ProbeItem>& probes,
                   const std::vector<ReleaseItem>& releases, const ReleaseItem& release,
                   const std::vector<uint64_t>& shared, bool model_decides, Tally& tally, std::string& text) {
  const SopPtr& op = release.op;
  std::string why;
  const Verdict rule = rule_verdict(log, probes, releases, release, shared, why);
  const bool model_empty = op->snap.empty;
  const bool bound = model_decides ? model_empty : (rule == Verdict::kEmpty || model_empty);
  char item[160];
  std::snprintf(item, sizeof item, " [ctx %d @%" PRIu64 " +%" PRIu64 " lines %d rule %s model %s%s%s]", op->op.ctx,
                op->accepted, op_latency(op), op->cmpl.lines,
                rule == Verdict::kEmpty ? "empty" : "busy",
                model_empty ? "empty" : "busy", why.empty() ? "" : ": ", why.c_str());
  text += item;
  if (rule == Verdict::kEmpty && !model_empty) ++tally.model_busy;
  std::string own;
  for (const ProbeItem& probe : probes) {
    if (probe.ctx != release.ctx || probe.txns.empty()) continue;
    const TxnPtr& first = probe.txns.front();
    std::snprintf(item, sizeof item, ", %s aw %+" PRId64 " b %+" PRId64 " wr %s", probe_name(probe.kind),
                  static_cast<int64_t>(first->accepted - op->accepted),
                  static_cast<int64_t>(probe.txns.back()->done_time - op->accepted),
                  distance_text(log.first_write(probe.line, first->accepted), op->accepted).c_str());
    own += item;
  }
  // The model's verdict decides here, but a release that the rule finds
  // empty and that misses the bound is still listed
  if (!bound && rule == Verdict::kEmpty && op_latency(op) > static_cast<Cycle>(kEmptyReleaseLimit))
    env.note("release of ctx %d, empty by the rule, completed in %" PRIu64 " cycles%s", op->op.ctx, op_latency(op),
             own.c_str());
  if (!bound) return;
  ++tally.checked;
  tally.worst = std::max(tally.worst, op_latency(op));
  if (op_latency(op) <= static_cast<Cycle>(kEmptyReleaseLimit)) return;
  ++tally.late;
  env.error("empty release of ctx %d accepted at %" PRIu64 " completed in %" PRIu64 " cycles (bound %d), lines %d%s%s%s",
            op->op.ctx, op->accepted, op_latency(op), kEmptyReleaseLimit, op->cmpl.lines, why.empty() ? "" : ", ",
            why.c_str(), own.c_str());
}

constexpr int kOpening = 12;
constexpr Cycle kSceneIdle = 200;
constexpr uint64_t kProbeLines = 0x6C00000;

// Queue the releases and probes step by step, then wait for all of them
bool run_scene(Env& env, std::vector<ProbeItem>& probes, std::vector<ReleaseItem>& releases) {
  int last = 0;
  for (const ProbeItem& probe : probes) last = std::max(last, probe.step + 1);
  for (const ReleaseItem& release : releases) last = std::max(last, release.step);
  std::vector<TxnPtr> txns;
  for (int step = 0; step <= last; ++step) {
    for (ReleaseItem& release : releases)
      if (release.step == step) release.op = env.release(release.ctx);
    for (size_t index = 0; index < probes.size(); ++index) {
      ProbeItem& probe = probes[index];
      const int port = static_cast<int>(index % kPorts);
      const int id = static_cast<int>(16 + index);
      const uint64_t addr = probe.line * kLineBytes;
      if (step == probe.step) {
        switch (probe.kind) {
          case Probe::kSystemStore:
            probe.txns.push_back(env.store(port, addr, pattern(kLineBytes, probe.ctx), probe.ctx, kScopeSystem, id));
            break;
          case Probe::kSystemAtomic:
            probe.txns.push_back(env.atomic(port, addr, kAtomAdd, 8, 3, 0, probe.ctx, kScopeSystem, id));
            break;
          case Probe::kDeviceStoreThenAtomic:
          case Probe::kDeviceStore:
          case Probe::kDeviceStoreEvicted:
            probe.txns.push_back(env.store(port, addr, pattern(kLineBytes, probe.ctx), probe.ctx, kScopeDevice, id));
            break;
        }
      }
      // The atomic takes the same port and ID, so it follows the store
      if (step == probe.step + 1 && probe.kind == Probe::kDeviceStoreThenAtomic)
        probe.txns.push_back(env.atomic(port, addr + 8, kAtomAdd, 8, 5, 0, probe.ctx, kScopeSystem, id));
      // Sixteen stores of another context to the same set and slice, so
      // the probe's line is replaced within the next few misses
      if (step == probe.step + 1 && probe.kind == Probe::kDeviceStoreEvicted) {
        const int other = (probe.ctx + kContexts / 2) % kContexts;
        for (int way = 1; way <= 16; ++way)
          probe.evicting.push_back(env.store(way % kPorts, (probe.line + (static_cast<uint64_t>(way) << 15)) * kLineBytes,
                                             pattern(kLineBytes, way), other, kScopeDevice, 64 + way));
      }
      for (const std::vector<TxnPtr>* list : {&probe.txns, &probe.evicting})
        for (const TxnPtr& txn : *list)
          if (std::find(txns.begin(), txns.end(), txn) == txns.end()) txns.push_back(txn);
    }
    env.run(1);
  }
  if (!env.wait_all(txns, 20000)) return false;
  for (const ReleaseItem& release : releases) {
    env.wait(release.op, 20000);
    if (!release.op->done) {
      env.error("release of ctx %d did not complete", release.ctx);
      return false;
    }
  }
  for (const TxnPtr& txn : txns) expect_okay(env, txn, "a probe store or atomic");
  for (const ReleaseItem& release : releases) expect_status(env, release.op, kStatusOk, "a release of the scene");
  return true;
}

// Release every context, so that the next scene starts clean
void drain(Env& env) {
  env.wait_idle(20000);
  env.wait(env.release(0, true), 20000);
  env.wait_idle(20000);
  env.run(kSceneIdle);
}

void report(Env& env, const Tally& tally, const char* name) {
  env.note("%d releases judged empty, %d over %d cycles, %d empty by the rule but busy for the reference model",
           tally.checked, tally.late, kEmptyReleaseLimit, tally.model_busy);
  env.figure(name, static_cast<double>(tally.worst), "cycles", "<= 24",
             tally.worst <= static_cast<Cycle>(kEmptyReleaseLimit));
}

}  // namespace

// One clean context is released while a store or atomic of its own reaches
// the port from 10 cycles before to 6 cycles after the release. Five probes
// are swept: a system-scope store, a system-scope atomic, a device-scope store
// whose dirty bytes a system-scope atomic of the context writes back at once,
// a device-scope store alone, and a device-scope store that another context's
// misses to its set evict. A release that the rule or the reference
// model judges empty must complete within the bound.
TOP_TEST(top_empty_release_store_offset, 400000) {
  env.start();
  env.model.judge_empty_releases = true;
  WriteLog log(env);
  env.run(kSceneIdle);
  Tally tally;
  uint64_t line = kProbeLines;
  int scene = 0;
  for (Probe kind : {Probe::kSystemStore, Probe::kSystemAtomic, Probe::kDeviceStoreThenAtomic, Probe::kDeviceStore,
                     Probe::kDeviceStoreEvicted}) {
    Cycle worst = 0;
    for (int offset = -10; offset <= 6; ++offset) {
      const int ctx = scene++ % kContexts;
      std::vector<ProbeItem> probes = {{ctx, kind, kOpening + offset, line, {}}};
      std::vector<ReleaseItem> releases = {{ctx, kOpening, nullptr}};
      line += 0x40;
      if (!run_scene(env, probes, releases)) return;
      std::string text;
      Tally before = tally;
      judge_release(env, log, probes, releases, releases[0], {}, false, tally, text);
      if (tally.checked > before.checked) worst = std::max(worst, op_latency(releases[0].op));
      const TxnPtr& first = probes[0].txns.front();
      const Cycle accepted = releases[0].op->accepted;
      env.note("%s, offset %d: aw %+" PRId64 " b %+" PRId64 " wr %s%s", probe_name(kind), offset,
               static_cast<int64_t>(first->accepted - accepted), static_cast<int64_t>(first->done_time - accepted),
               distance_text(log.first_write(probes[0].line, first->accepted), accepted).c_str(), text.c_str());
      drain(env);
    }
    env.note("%s: worst empty release %" PRIu64 " cycles", probe_name(kind), worst);
  }
  report(env, tally, "empty release beside a store of its context");
  full_flush(env);
}

namespace {

constexpr uint64_t kSharedLines = 0x6D00000;

// Context `owner` holds a line dirty, and context `writer` stores it at system
// scope from 12 cycles before to 6 cycles after an empty release of context
// `ctx`, so that the write-through is counted against the shared counter
// around that release's acceptance
void shared_store_scene(Env& env, const WriteLog& log, int ctx, int owner, int writer, int offset, uint64_t line,
                        Tally& tally) {
  TxnPtr dirty = env.store(0, line * kLineBytes, pattern(kLineBytes, owner), owner, kScopeDevice, 3);
  env.wait(dirty, 5000);
  expect_okay(env, dirty, "the owner's store");
  std::vector<ProbeItem> probes = {{writer, Probe::kSystemStore, kOpening + offset, line, {}}};
  std::vector<ReleaseItem> releases = {{ctx, kOpening, nullptr}};
  if (!run_scene(env, probes, releases)) return;
  std::string text;
  judge_release(env, log, probes, releases, releases[0], {line}, true, tally, text);
  const TxnPtr& store = probes[0].txns.front();
  const Cycle accepted = releases[0].op->accepted;
  env.note("shared store, offset %d: aw %+" PRId64 " b %+" PRId64 " wr %s%s", offset,
           static_cast<int64_t>(store->accepted - accepted), static_cast<int64_t>(store->done_time - accepted),
           distance_text(log.first_write(line, store->accepted), accepted).c_str(), text.c_str());
}

// Contexts `first` and `second` both store a line, so it is shared. The
// release of `second` writes it back. Then `first` stores it again, and its
// own release is queued from 3 cycles before to 6 cycles after an empty
// release of context `ctx`.
void shared_mark_scene(Env& env, const WriteLog& log, int ctx, int first, int second, int offset, uint64_t line,
                       Tally& tally) {
  TxnPtr one = env.store(0, line * kLineBytes, pattern(kLineBytes, first), first, kScopeDevice, 3);
  env.wait(one, 5000);
  TxnPtr two = env.store(1 % kPorts, line * kLineBytes + 32, pattern(32, second), second, kScopeDevice, 4);
  env.wait(two, 5000);
  SopPtr writeback = env.release(second);
  env.wait(writeback, 5000);
  TxnPtr again = env.store(0, line * kLineBytes, pattern(kLineBytes, first + 1), first, kScopeDevice, 3);
  env.wait(again, 5000);
  for (const TxnPtr& txn : {one, two, again}) expect_okay(env, txn, "a store of the shared line");
  expect_status(env, writeback, kStatusOk, "the release of the second context");
  env.run(40);
  std::vector<ProbeItem> probes;
  std::vector<ReleaseItem> releases = {{ctx, kOpening, nullptr}, {first, kOpening + offset, nullptr}};
  if (!run_scene(env, probes, releases)) return;
  std::string text;
  judge_release(env, log, probes, releases, releases[0], {line}, true, tally, text);
  env.note("shared mark, release of ctx %d at offset %d (+%" PRId64 ", %" PRIu64 " cycles, lines %d):%s", first, offset,
           static_cast<int64_t>(releases[1].op->accepted - releases[0].op->accepted), op_latency(releases[1].op),
           releases[1].op->cmpl.lines, text.c_str());
}

}  // namespace

// Writes of shared lines around an empty release of another context: a
// system-scope store over another context's dirty bytes (counted against the
// shared counter) swept across the release's acceptance, and the writeback by
// a release of a context whose line was shared before an earlier writeback.
// The bound is judged where the reference model finds the release empty.
TOP_TEST(top_empty_release_shared_writes, 400000) {
  env.start();
  env.model.judge_empty_releases = true;
  WriteLog log(env);
  env.run(kSceneIdle);
  Tally tally;
  uint64_t line = kSharedLines;
  for (int offset = -12; offset <= 6; ++offset) {
    const int ctx = (offset + 12) % kContexts;
    shared_store_scene(env, log, ctx, (ctx + 1) % kContexts, (ctx + 2) % kContexts, offset, line, tally);
    line += 0x40;
    drain(env);
  }
  for (int offset = -3; offset <= 6; ++offset) {
    const int ctx = (offset + 3) % kContexts;
    shared_mark_scene(env, log, ctx, (ctx + 3) % kContexts, (ctx + 5) % kContexts, offset, line, tally);
    line += 0x40;
    drain(env);
  }
  if (tally.checked < 10) env.error("only %d releases were judged empty, too few to exercise the bound", tally.checked);
  report(env, tally, "empty release beside shared-line writes");
  full_flush(env);
}

namespace {

constexpr uint64_t kBurstLines = 0x6E00000;

// Every context is released, one per cycle in a random order, and about half
// of them meet a probe of their own from 6 cycles before to 6 after
void burst_round(Env& env, const WriteLog& log, bool model_only, uint64_t& line, Tally& tally) {
  std::vector<int> order;
  for (int ctx = 0; ctx < kContexts; ++ctx) order.push_back(ctx);
  env.rng.shuffle(order);
  std::vector<ReleaseItem> releases;
  std::vector<ProbeItem> probes;
  for (size_t index = 0; index < order.size(); ++index) {
    const int step = kOpening + static_cast<int>(index);
    releases.push_back({order[index], step, nullptr});
    if (env.rng.below(2) == 0) continue;
    const Probe kinds[] = {Probe::kSystemStore, Probe::kSystemAtomic, Probe::kDeviceStoreThenAtomic};
    const Probe kind = kinds[env.rng.below(3)];
    probes.push_back({order[index], kind, step + env.rng.range(-6, 6), line, {}});
    line += 1;
  }
  if (!run_scene(env, probes, releases)) return;
  std::string text;
  for (const ReleaseItem& release : releases)
    judge_release(env, log, probes, releases, release, {}, model_only, tally, text);
  std::string probe_text;
  for (const ProbeItem& probe : probes) {
    char item[96];
    std::snprintf(item, sizeof item, " ctx %d %s aw@%" PRIu64 " b@%" PRIu64 ";", probe.ctx, probe_name(probe.kind),
                  probe.txns.front()->accepted, probe.txns.back()->done_time);
    probe_text += item;
  }
  env.note("burst:%s probes:%s", text.c_str(), probe_text.c_str());
}

}  // namespace

// Bursts of one release per context and cycle, with system-scope stores and
// atomics of about half of those contexts reaching the ports around their
// releases, in 24 rounds or +rounds=. With +model_only=1 the bound is judged
// only where the reference model finds the release empty.
TOP_TEST(top_empty_release_store_burst, 600000) {
  env.start();
  env.model.judge_empty_releases = true;
  WriteLog log(env);
  env.run(kSceneIdle);
  Tally tally;
  uint64_t line = kBurstLines;
  const int rounds = static_cast<int>(std::max<uint64_t>(env.plusarg("+rounds=", 24), 1));
  const bool model_only = env.plusarg("+model_only=", 0) != 0;
  for (int round = 0; round < rounds; ++round) {
    burst_round(env, log, model_only, line, tally);
    line = (line | 0xFF) + 1;
    drain(env);
  }
  if (tally.checked < rounds * kContexts / 3)
    env.error("only %d releases were judged empty, too few to exercise the bound", tally.checked);
  report(env, tally, "empty release in a burst beside stores of its context");
  full_flush(env);
}

}  // namespace tb

namespace tb {

namespace {

constexpr uint64_t kQueuedLines = 0x6F00000;
constexpr int kQueuedStores = 4;
constexpr int kQueuedCreditPercent = 3;

// Another context's system-scope stores take the write credits, which the
// homes return slowly, so the probe's write-through waits at the link. The
// probe's store reaches its port 10 cycles after those, and the release of
// its context `lead` cycles after the probe, together with a release of a
// clean third context, which must stay within the bound.
void queued_scene(Env& env, const WriteLog& log, int ctx, int lead, uint64_t line, Tally& tally) {
  const int other = (ctx + 1) % kContexts;
  const int clean = (ctx + 2) % kContexts;
  std::vector<TxnPtr> filler;
  for (int index = 0; index < kQueuedStores; ++index)
    filler.push_back(env.store(kPorts - 1, (line + 1 + static_cast<uint64_t>(index) * 2) * kLineBytes,
                               pattern(kLineBytes, index), other, kScopeSystem, 100 + index));
  env.run(10);
  std::vector<ProbeItem> probes = {{ctx, Probe::kSystemStore, 0, line, {}, {}}};
  std::vector<ReleaseItem> releases = {{ctx, lead, nullptr}, {clean, lead, nullptr}};
  if (!run_scene(env, probes, releases)) return;
  env.wait_all(filler, 20000);
  for (const TxnPtr& txn : filler) expect_okay(env, txn, "a store of the other context");
  env.wait_idle(20000);
  std::string text;
  for (const ReleaseItem& release : releases) judge_release(env, log, probes, releases, release, {}, false, tally, text);
  const TxnPtr& store = probes[0].txns.front();
  const Cycle accepted = releases[0].op->accepted;
  const uint64_t last_filler = line + 1 + (filler.size() - 1) * 2;
  env.note("queued, lead %d: other writes %s to %s, aw %+" PRId64 " b %+" PRId64 " wr %s%s", lead,
           distance_text(log.first_write(line + 1, filler.front()->accepted), accepted).c_str(),
           distance_text(log.first_write(last_filler, filler.front()->accepted), accepted).c_str(),
           static_cast<int64_t>(store->accepted - accepted), static_cast<int64_t>(store->done_time - accepted),
           distance_text(log.first_write(line, store->accepted), accepted).c_str(), text.c_str());
}

}  // namespace

// A system-scope store of the released context whose write-through waits for
// a write credit behind four system-scope stores of another context, with
// its release and that of a clean context 1 to 16 cycles after it. Each home grants one write credit and
// returns a freed one on 3% of cycles.
TOP_TEST(top_empty_release_store_queued, 400000) {
  for (auto& home : env.home) {
    home->config.wr_credits = 1;
    home->config.credit_pct = kQueuedCreditPercent;
  }
  env.start();
  env.model.judge_empty_releases = true;
  WriteLog log(env);
  env.run(kSceneIdle);
  Tally tally;
  uint64_t line = kQueuedLines;
  for (int lead = 1; lead <= 16; ++lead) {
    queued_scene(env, log, lead % kContexts, lead, line, tally);
    line += 0x100;
    drain(env);
  }
  if (tally.checked < 16) env.error("only %d releases were judged empty, one per scene expected", tally.checked);
  report(env, tally, "empty release beside a store of its context held at the link");
  full_flush(env);
}

}  // namespace tb
