// Answer bound of system-scope loads and atomics around the aside queue
#include <algorithm>
#include <map>

#include "helpers.h"

namespace tb {

namespace {

// Long enough that no request of a chain of 33 writes expires
constexpr uint32_t kLongTimeout = 0x10000;

constexpr int kHotPort = 0;
constexpr int kMeasuredPort = 1 % kPorts;
constexpr int kCtx = 1;

// Lines of one slice homed on one link, in different sets and with
// different line hashes, so that they share one slice-to-link queue and one
// aside
std::vector<uint64_t> queue_lines(int slice, int link, int count, uint64_t first = 0xE40000) {
  std::vector<uint64_t> lines;
  for (uint64_t line = first; static_cast<int>(lines.size()) < count; ++line)
    if (line_slice(line) == slice && home_link(line) == link) lines.push_back(line);
  return lines;
}

// Another line of the same slice and link whose line hash is that of `line`,
// as the interface specification (Tags) builds it: L xor (k << 20) xor k
uint64_t same_hash_line(uint64_t line) {
  for (uint64_t k = 1; k < (uint64_t{1} << 20); ++k) {
    const uint64_t other = line ^ (k << 20) ^ k;
    if (line_slice(other) == line_slice(line) && home_link(other) == home_link(line)) return other;
  }
  return line;
}

// Every rd and wr message of one link with the departure of its answer, as
// the home agent sees them
class LinkLog {
 public:
  struct Sent {
    Cycle time;
    int op;
    uint64_t line;
    Cycle answered;
  };

  LinkLog(Env& env, int link) : env_(env), home_(*env.home[static_cast<size_t>(link)]) {
    home_.arrival_hook = [this](const LinkMsg& msg) {
      open_[msg.tag] = sent_.size();
      sent_.push_back({env_.now, msg.op, msg.line_addr, kNever});
    };
    home_.answer_hook = [this](const LinkMsg& msg) {
      auto found = open_.find(msg.tag);
      if (found == open_.end()) return;
      sent_[found->second].answered = env_.now;
      open_.erase(found);
    };
  }
  ~LinkLog() {
    home_.arrival_hook = nullptr;
    home_.answer_hook = nullptr;
  }

  const std::vector<Sent>& sent() const { return sent_; }

  // H of the specification: the home's setting, or the longest answer it
  // has taken so far on this link if answers queued behind each other on
  // the cmp channel. Answers after a request's R cannot delay it.
  Cycle home_latency() const {
    Cycle longest = static_cast<Cycle>(home_.config.latency);
    for (const Sent& message : sent_)
      if (message.answered != kNever) longest = std::max(longest, message.answered - message.time);
    return longest;
  }

  int writes_of(uint64_t line) const {
    int count = 0;
    for (const Sent& message : sent_)
      if (message.op == kMsgWr && message.line == line) ++count;
    return count;
  }

  // Messages of one line hash still to leave at `when`
  int waiting(uint32_t hash, Cycle when, int issued) const {
    int left = issued;
    for (const Sent& message : sent_)
      if (message.time <= when && line_hash(message.line) == hash) --left;
    return left;
  }

 private:
  Env& env_;
  HomeAgent& home_;
  std::vector<Sent> sent_;
  std::map<int, size_t> open_;
};

struct Measured {
  TxnPtr txn;
  int own_op;       // RD for a load, ATOM for an atomic
  uint64_t line;
  int requests;     // j as the stimulus builds it
  const char* what;
  // Lines of other hashes whose last request stands aside ahead of it
  std::vector<uint64_t> aside_ahead = {};
};

class Bench {
 public:
  Bench(Env& env, int slice, int link) : env_(env), slice_(slice), link_(link), log_(env, link) {
    env_.ctrl.set_timeout(kLongTimeout);
  }

  // System-scope stores of one line, each written through to the home
  std::vector<TxnPtr> write_throughs(uint64_t line, int count) {
    std::vector<TxnPtr> stores;
    for (int index = 0; index < count; ++index) {
      const uint64_t addr = line * kLineBytes + 16 + static_cast<uint64_t>(index % 4) * 8;
      stores.push_back(env_.store(kHotPort, addr, pattern(8, index + static_cast<int>(line & 0xFF)), kCtx,
                                  kScopeSystem, next_id()));
    }
    written_[line] += count;
    return stores;
  }

  // Dirty bytes of one line, so that a system-scope atomic writes them back
  void make_dirty(uint64_t line) {
    env_.wait(env_.store(kHotPort, line * kLineBytes, pattern(8, 7), kCtx, kScopeDevice, next_id()), 2000);
  }

  // Waits until the stores' B have returned and their writes have had time
  // to reach the slice-to-link queue and stand aside
  void settle(const std::vector<TxnPtr>& stores) {
    env_.wait_all(stores, 5000);
    for (const TxnPtr& store : stores) expect_okay(env_, store, "system-scope store ahead");
    env_.run(16 + static_cast<Cycle>(stores.size()));
  }

  Measured atomic(uint64_t line, int requests, const char* what) {
    TxnPtr txn = env_.atomic(kMeasuredPort, line * kLineBytes + 8, kAtomAdd, 8, 0x100 + (line & 0xFF), 0, kCtx,
                             kScopeSystem, next_id());
    return {txn, kMsgAtom, line, requests, what};
  }

  Measured load(uint64_t line, int requests, const char* what) {
    TxnPtr txn = env_.load(kMeasuredPort, line * kLineBytes, 64, kCtx, kScopeSystem, next_id());
    return {txn, kMsgRd, line, requests, what};
  }

  // Holds one request to 32 + j (H + 16) + n cycles from its AW or AR
  // handshake to its first R beat. j comes from the stimulus and is compared
  // with the writes of its line hash that the link shows ahead of it.
  Cycle check(const Measured& request) {
    env_.wait(request.txn, 20000);
    expect_okay(env_, request.txn, request.what);
    if (request.txn->beats.empty()) return 0;
    const Cycle handshake = request.txn->accepted;
    const Cycle answer = request.txn->beats[0].time;
    const uint32_t hash = line_hash(request.line);
    const std::vector<LinkLog::Sent>& sent = log_.sent();

    size_t own = sent.size();
    for (size_t index = 0; index < sent.size(); ++index)
      if (sent[index].time >= handshake && sent[index].op == request.own_op && sent[index].line == request.line) {
        own = index;
        break;
      }
    if (own == sent.size()) {
      env_.error("%s: no %s of line %#" PRIx64 " left on link %d", request.what, link_op_name(request.own_op),
                 request.line, link_);
      return 0;
    }

    // Requests of other line hashes aside ahead of it move its start to the
    // cycle the last of them leaves
    Cycle start = handshake;
    for (uint64_t line : request.aside_ahead) {
      Cycle left = kNever;
      for (size_t index = 0; index < own; ++index)
        if (sent[index].line == line) left = sent[index].time;
      if (left == kNever)
        env_.error("%s: line %#" PRIx64 " aside ahead of it had not left before it", request.what, line);
      else
        start = std::max(start, left);
    }

    // j: the request, and writes and far atomics of its line hash
    // outstanding at the start or sent between the start and its own
    int requests_seen = 1;
    int messages = 0;
    for (size_t index = 0; index < own; ++index) {
      const LinkLog::Sent& message = sent[index];
      if (message.time >= start) ++messages;
      const bool write_class = message.op == kMsgWr || message.op == kMsgAtom;
      if (write_class && line_hash(message.line) == hash && message.answered >= start) ++requests_seen;
    }
    for (size_t index = own + 1; index < sent.size() && sent[index].time == sent[own].time; ++index) ++messages;
    if (requests_seen != request.requests)
      env_.error("slice %d, link %d, %s (line %#" PRIx64 "): the link shows j = %d, the stimulus was built for j = %d",
                 slice_, link_, request.what, request.line, requests_seen, request.requests);

    const Cycle home = log_.home_latency();
    const Cycle limit = 32 + static_cast<Cycle>(request.requests) * (home + 16) + static_cast<Cycle>(messages);
    const Cycle latency = answer - start;
    if (latency > limit)
      env_.error("slice %d, link %d, %s (line %#" PRIx64 ", j = %d, n = %d, H = %" PRIu64 "): %" PRIu64
                 " cycles from its start to R, bound %" PRIu64,
                 slice_, link_, request.what, request.line, request.requests, messages, home, latency, limit);
    env_.note("slice %d, link %d, %s: j = %d, n = %d, %" PRIu64 " cycles against a bound of %" PRIu64
              ", start %" PRIu64 " cycles after its handshake",
              slice_, link_, request.what, request.requests, messages, latency, limit, start - handshake);
    return latency;
  }

  // Device-scope read misses from a port of their own
  std::vector<TxnPtr> loads(int port, const std::vector<uint64_t>& lines) {
    std::vector<TxnPtr> txns;
    for (uint64_t line : lines) txns.push_back(env_.load(port, line * kLineBytes, 64, kCtx, kScopeDevice, next_id()));
    return txns;
  }

  // Writes of a line hash not yet sent at a request's start
  int waiting(uint64_t line, const Measured& request, int issued) const {
    return log_.waiting(line_hash(line), request.txn->accepted, issued);
  }

  // The B of a system-scope store returns before its write leaves, so the
  // GPU side goes idle while a chain still waits aside. Each phase waits
  // for every write to have left and been answered.
  void drain() {
    env_.wait_idle(200000);
    env_.run_until(
        [&] {
          for (const auto& entry : written_)
            if (log_.writes_of(entry.first) < entry.second) return false;
          return env_.home[static_cast<size_t>(link_)]->idle();
        },
        20000, "writes of the phase answered");
  }

 private:
  int next_id() {
    const int id = id_;
    id_ = (id_ + 1) & 0xFF;
    return id;
  }

  Env& env_;
  int slice_;
  int link_;
  LinkLog log_;
  std::map<uint64_t, int> written_;  // write-throughs issued per line
  int id_ = 0;
};

// A system-scope load or atomic behind 1 to 32 writes of its own line, so j
// runs from 2 to 33. A dirty line adds its own writeback. 32 writes ahead
// fill the aside with 31 of them and the request itself, with the first
// outstanding, which is the largest j that still has room aside. The
// first pair takes every count, and the others the ends of the range, to
// keep the large build's run short.
void writes_ahead(Env& env, int slice, int link) {
  Bench bench(env, slice, link);
  std::vector<uint64_t> lines = queue_lines(slice, link, 13);
  size_t next_line = 0;
  const bool every_count = slice == 0 && link == 0;

  static const int kAtomicWrites[] = {1, 2, 3, 7, 15, 32};
  for (int writes : kAtomicWrites) {
    if (!every_count && writes != 1 && writes != 32) continue;
    const uint64_t line = lines[next_line++];
    bench.settle(bench.write_throughs(line, writes));
    bench.check(bench.atomic(line, writes + 1, "atomic behind writes of its line"));
    bench.drain();
  }

  static const int kLoadWrites[] = {1, 2, 3, 32};
  for (int writes : kLoadWrites) {
    if (!every_count && writes != 2) continue;
    const uint64_t line = lines[next_line++];
    bench.settle(bench.write_throughs(line, writes));
    bench.check(bench.load(line, writes + 1, "load behind writes of its line"));
    bench.drain();
  }

  static const int kDirtyWrites[] = {1, 2, 31};
  for (int writes : kDirtyWrites) {
    if (!every_count && writes != 2) continue;
    const uint64_t line = lines[next_line++];
    bench.make_dirty(line);
    bench.settle(bench.write_throughs(line, writes));
    bench.check(bench.atomic(line, writes + 2, "atomic of a dirty line behind writes of its line"));
    bench.drain();
  }
}

// Loads and atomics of free lines, one at a time, behind a hot line whose
// writes fill the aside to 31 and to all 32 requests
void full_aside(Env& env, int slice, int link) {
  Bench bench(env, slice, link);
  std::vector<uint64_t> lines = queue_lines(slice, link, 12);
  size_t next_line = 2;

  for (int aside = 31; aside <= 32; ++aside) {
    const uint64_t hot = lines[static_cast<size_t>(aside - 31)];
    const int writes = aside + 1;
    bench.settle(bench.write_throughs(hot, writes));
    for (int index = 0; index < 4; ++index) {
      const uint64_t free_line = lines[next_line++];
      Measured request = index % 2 ? bench.load(free_line, 1, "load of a free line behind a full aside")
                                   : bench.atomic(free_line, 1, "atomic of a free line behind a full aside");
      bench.check(request);
      const int behind = bench.waiting(hot, request, writes);
      env.note("free line %#" PRIx64 " started behind %d writes of the hot line still to leave", free_line, behind);
      if (index == 0 && behind != aside)
        env.error("slice %d, link %d: the first free line started behind %d writes of the hot line, %d were meant to "
                  "stand aside",
                  slice, link, behind, aside);
    }
    bench.drain();
  }

  // A free line's atomic right behind 33 writes of the hot line, from the
  // handshake of the last of them, so that it may meet them while they
  // still move aside
  const uint64_t hot = lines[next_line++];
  const std::vector<TxnPtr> stores = bench.write_throughs(hot, 33);
  env.run_until([&] { return stores.back()->accepted != kNever; }, 2000, "hot writes accepted");
  const uint64_t free_line = lines[next_line++];
  const Measured request = bench.atomic(free_line, 1, "atomic of a free line issued behind the hot writes");
  bench.check(request);
  env.note("free line %#" PRIx64 " started behind %d writes of the hot line still to leave", free_line,
           bench.waiting(hot, request, 33));
  bench.drain();
}

// A line whose hash is that of a line with writes waiting, but another line:
// it waits with them, and its j counts them (the interface specification,
// Tags and Waiting requests and other lines)
void same_hash(Env& env, int slice, int link) {
  Bench bench(env, slice, link);
  std::vector<uint64_t> lines = queue_lines(slice, link, 7);
  size_t next_line = 0;

  struct Case {
    int writes;
    bool load;
    bool dirty;
  };
  static const Case kCases[] = {{1, false, false}, {2, false, false}, {32, false, false},
                                {2, true, false},  {32, true, false}, {2, false, true},
                                {31, false, true}};
  for (const Case& item : kCases) {
    const uint64_t hot = lines[next_line++];
    const uint64_t other = same_hash_line(hot);
    if (other == hot || line_hash(other) != line_hash(hot)) {
      env.error("no line of slice %d and link %d shares the hash of line %#" PRIx64, slice, link, hot);
      return;
    }
    if (item.dirty) bench.make_dirty(other);
    bench.settle(bench.write_throughs(hot, item.writes));
    const int requests = item.writes + (item.dirty ? 2 : 1);
    bench.check(item.load ? bench.load(other, requests, "load of a line sharing the hash of writes ahead")
                          : bench.atomic(other, requests,
                                         item.dirty ? "atomic of a dirty line sharing the hash of writes ahead"
                                                    : "atomic of a line sharing the hash of writes ahead"));
    bench.drain();
  }
}

// Four line hashes aside with one request each, the most the aside takes.
// An atomic of a fourth hash stands aside behind the other three, so its
// start is the cycle the last of them leaves, although its own line frees
// earlier. A free line then passes four hashes aside.
void four_hashes(Env& env, int slice, int link) {
  Bench bench(env, slice, link);
  std::vector<uint64_t> lines = queue_lines(slice, link, 16);
  size_t next_line = 0;

  const uint64_t own = lines[next_line++];
  bench.settle(bench.write_throughs(own, 1));
  std::vector<uint64_t> ahead;
  std::vector<TxnPtr> stores;
  for (int index = 0; index < 3; ++index) {
    ahead.push_back(lines[next_line++]);
    for (const TxnPtr& store : bench.write_throughs(ahead.back(), 2)) stores.push_back(store);
  }
  bench.settle(stores);
  Measured request = bench.atomic(own, 1, "atomic of a fourth hash aside behind three others");
  request.aside_ahead = ahead;
  bench.check(request);
  bench.drain();

  // Its own line's second write and another hash's aside ahead of it
  const uint64_t chained = lines[next_line++];
  const uint64_t between = lines[next_line++];
  stores = bench.write_throughs(chained, 2);
  for (const TxnPtr& store : bench.write_throughs(between, 2)) stores.push_back(store);
  bench.settle(stores);
  Measured behind = bench.atomic(chained, 2, "atomic behind its line's write and another hash aside");
  behind.aside_ahead = {between};
  bench.check(behind);
  bench.drain();

  for (int round = 0; round < 2; ++round) {
    std::vector<uint64_t> hot;
    stores.clear();
    for (int index = 0; index < 4; ++index) {
      hot.push_back(lines[next_line++]);
      for (const TxnPtr& store : bench.write_throughs(hot.back(), 2)) stores.push_back(store);
    }
    bench.settle(stores);
    const uint64_t free_line = lines[next_line++];
    const Measured passing = round ? bench.load(free_line, 1, "load of a free line behind four hashes aside")
                                   : bench.atomic(free_line, 1, "atomic of a free line behind four hashes aside");
    bench.check(passing);
    int behind = 0;
    for (uint64_t line : hot) behind += bench.waiting(line, passing, 2);
    if (behind != 4)
      env.error("slice %d, link %d: the free line started behind %d unsent writes of four hashes, 4 were meant to "
                "stand aside",
                slice, link, behind);
    bench.drain();
  }
}

// Free lines behind a burst of writes of other lines in their own queue,
// and on the large build behind the other slice's read misses on the same
// link, so that n counts the messages that take the channel first
void busy_link(Env& env, int slice, int link) {
  Bench bench(env, slice, link);
  std::vector<uint64_t> lines = queue_lines(slice, link, 2 * (16 + 31 + 60 + 3), 0xE80000);
  size_t next_line = 0;

  static const int kBursts[] = {16, 31, 60};
  for (int round = 0; round < 6; ++round) {
    const int burst = kBursts[round % 3];
    std::vector<TxnPtr> stores;
    for (int index = 0; index < burst; ++index)
      for (const TxnPtr& store : bench.write_throughs(lines[next_line++], 1)) stores.push_back(store);
    std::vector<TxnPtr> others;
    if (kSlices > 1 && round % 2)
      others = bench.loads(2 % kPorts, queue_lines(1 - slice, link, 32, 0xEC0000 + static_cast<uint64_t>(round) * 0x1000));
    env.run_until([&] { return stores.back()->accepted != kNever; }, 5000, "burst accepted");
    const uint64_t free_line = lines[next_line++];
    bench.check(round < 3 ? bench.atomic(free_line, 1, "atomic of a free line behind a burst of other lines")
                          : bench.load(free_line, 1, "load of a free line behind a burst of other lines"));
    env.wait_all(others, 5000);
    bench.drain();
  }
}

// The bound scales with H: a few of the cases above with a home that takes
// 400 cycles, on one slice and link pair
void long_home(Env& env) {
  env.start();
  {
    Bench bench(env, 0, 0);
    for (auto& home : env.home) home->config.latency = 400;
    std::vector<uint64_t> lines = queue_lines(0, 0, 12, 0xF00000);
    size_t next_line = 0;

    for (int writes = 1; writes <= 3; ++writes) {
      const uint64_t line = lines[next_line++];
      bench.settle(bench.write_throughs(line, writes));
      bench.check(bench.atomic(line, writes + 1, "atomic behind writes of its line, slow home"));
      bench.drain();
    }
    uint64_t line = lines[next_line++];
    bench.settle(bench.write_throughs(line, 2));
    bench.check(bench.load(line, 3, "load behind writes of its line, slow home"));
    bench.drain();
    line = lines[next_line++];
    bench.make_dirty(line);
    bench.settle(bench.write_throughs(line, 1));
    bench.check(bench.atomic(line, 3, "atomic of a dirty line behind a write of its line, slow home"));
    bench.drain();

    const uint64_t hot = lines[next_line++];
    bench.settle(bench.write_throughs(hot, 32));
    for (int index = 0; index < 2; ++index) {
      const uint64_t free_line = lines[next_line++];
      const Measured request = index ? bench.load(free_line, 1, "load of a free line behind 31 aside, slow home")
                                     : bench.atomic(free_line, 1, "atomic of a free line behind 31 aside, slow home");
      bench.check(request);
      if (index == 0 && bench.waiting(hot, request, 32) != 31)
        env.error("the first free line started behind %d writes of the hot line, 31 were meant to stand aside",
                  bench.waiting(hot, request, 32));
    }
    bench.drain();
  }
  four_hashes(env, 0, 0);
  full_flush(env);
}

// Each slice and link pair in turn
void every_pair(Env& env, void (*phase)(Env&, int, int)) {
  env.start();
  for (int slice = 0; slice < kSlices; ++slice)
    for (int link = 0; link < kLinks; ++link) phase(env, slice, link);
  full_flush(env);
}

}  // namespace

TOP_TEST(top_atomic_latency_writes_ahead, 400000) { every_pair(env, writes_ahead); }

TOP_TEST(top_atomic_latency_full_aside, 400000) { every_pair(env, full_aside); }

TOP_TEST(top_atomic_latency_same_hash, 400000) { every_pair(env, same_hash); }

TOP_TEST(top_atomic_latency_four_hashes, 200000) { every_pair(env, four_hashes); }

TOP_TEST(top_atomic_latency_busy_link, 200000) { every_pair(env, busy_link); }

TOP_TEST(top_atomic_latency_long_home, 200000) { long_home(env); }

}  // namespace tb
