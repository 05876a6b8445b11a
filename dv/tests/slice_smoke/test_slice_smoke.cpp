// Bring-up test of one slice against a byte-array model and a fake home agent
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <vector>

#include "Vtb_slice_smoke.h"
#include "verilated.h"

namespace {

constexpr int kLineBytes = 64;
constexpr int kSlots = 128;
constexpr int kOpLoad = 0;
constexpr int kOpStore = 1;
constexpr int kOpAtomic = 2;
constexpr int kScopeDev = 0;
constexpr int kScopeSys = 1;
constexpr int kLreqRead = 0;
constexpr int kLreqWrite = 1;
constexpr int kRspOk = 0;
constexpr int kRspSlverr = 1;
constexpr int kSets = 512;
constexpr uint64_t kAllBytes = ~0ULL;
constexpr int kErrorPrintLimit = 30;

uint64_t g_cycle = 0;
int g_errors = 0;

void error(const char* format, ...) {
  ++g_errors;
  if (g_errors > kErrorPrintLimit) return;
  char text[512];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof text, format, args);
  va_end(args);
  std::printf("ERROR cycle %lu: %s\n", static_cast<unsigned long>(g_cycle), text);
}

struct Line {
  uint8_t bytes[kLineBytes];
};

// Home contents before any write: a fixed pattern of the address
Line initial_line(uint64_t line) {
  Line value;
  for (int index = 0; index < kLineBytes; ++index) {
    uint64_t mix = (line * 0x9E3779B97F4A7C15ULL) ^ (static_cast<uint64_t>(index) * 0x85EBCA6BULL);
    value.bytes[index] = static_cast<uint8_t>((mix >> 29) ^ (mix >> 7));
  }
  return value;
}

struct Request {
  int op = kOpLoad;
  int scope = kScopeDev;
  int ctx = 0;
  uint64_t line = 0;
  uint64_t mask = kAllBytes;
  Line data{};
};

struct Outstanding {
  Request request;
  uint64_t accepted = 0;
  Line expected{};
  int expected_status = kRspOk;
};

struct Fill {
  uint64_t due = 0;
  int mshr = 0;
  int status = 0;
  Line data{};
};

class Bench {
 public:
  explicit Bench(uint64_t seed) : random_(seed) {
    context_ = std::make_unique<VerilatedContext>();
    top_ = std::make_unique<Vtb_slice_smoke>(context_.get());
  }

  // Model access
  Line view(uint64_t line) const {
    auto found = view_.find(line);
    return found == view_.end() ? initial_line(line) : found->second;
  }
  Line home(uint64_t line) const {
    auto found = home_.find(line);
    return found == home_.end() ? initial_line(line) : found->second;
  }

  bool mshr_live() const { return top_->stat_mshr_live; }
  int slice_bits() const { return top_->build_slices > 1 ? 1 : 0; }

  void reset() {
    top_->rst_n = 0;
    top_->clk = 0;
    clear_inputs();
    top_->eval();
    for (int cycle = 0; cycle < 4; ++cycle) tick();
    top_->rst_n = 1;
    int limit = 2000;
    while (!top_->stat_init_done && --limit > 0) tick();
    if (limit == 0) error("init walk did not finish");
    std::printf("init done at cycle %lu\n", static_cast<unsigned long>(g_cycle));
  }

  // Queue a request; the model takes its effect when it is sent
  void issue(const Request& request) { send_queue_.push_back(request); }

  // Run until every request is answered
  void drain(uint64_t limit = 20000) {
    uint64_t end = g_cycle + limit;
    while ((!send_queue_.empty() || !outstanding_.empty()) && g_cycle < end) tick();
    if (!send_queue_.empty() || !outstanding_.empty()) {
      error("drain: %zu queued and %zu outstanding after %lu cycles", send_queue_.size(),
            outstanding_.size(), static_cast<unsigned long>(limit));
      send_queue_.clear();
      outstanding_.clear();
      free_slots_.clear();
    }
  }

  void run(int cycles) {
    for (int cycle = 0; cycle < cycles; ++cycle) tick();
  }

  // Release pass of the contexts in pass_ctx; returns the pass writes seen
  void release_pass(uint32_t pass_ctx) {
    uint64_t pass_writes_before = pass_writes_;
    uint64_t pass_increments_before = pass_increments_;
    uint64_t end = g_cycle + 20000;
    while (pass_running_ && g_cycle < end) tick();
    pass_start_pending_ = true;
    pass_running_ = true;
    pass_ctx_ = pass_ctx;
    pass_done_seen_ = false;
    counting_pass_ = true;
    while (!pass_done_seen_ && g_cycle < end) tick();
    if (!pass_done_seen_) error("pass_done never came");
    run(8);
    counting_pass_ = false;
    uint64_t writes = pass_writes_ - pass_writes_before;
    uint64_t increments = pass_increments_ - pass_increments_before;
    if (writes != increments) {
      error("pass wrote %lu lines but sent %lu increments", static_cast<unsigned long>(writes),
            static_cast<unsigned long>(increments));
    }
    std::printf("release pass ctx 0x%x: %lu writes\n", pass_ctx, static_cast<unsigned long>(writes));
  }

  // Every byte the model holds must be home after a full release
  void check_home_matches_view(const char* where) {
    int mismatches = 0;
    for (const auto& entry : view_) {
      Line at_home = home(entry.first);
      if (std::memcmp(at_home.bytes, entry.second.bytes, kLineBytes) != 0) {
        if (++mismatches <= 4) error("%s: home line 0x%lx differs from the model", where,
                                     static_cast<unsigned long>(entry.first));
      }
    }
  }

  void gen_bump() { gen_bump_pending_ = true; }
  void set_scrub_due(bool due) { scrub_due_ = due; }
  void start_pass(uint32_t pass_ctx) {
    if (pass_running_) return;
    pass_start_pending_ = true;
    pass_running_ = true;
    pass_ctx_ = pass_ctx;
  }
  // The next read of this line is answered with this completion status
  void fail_next_read(uint64_t line, int status) { fail_status_[line] = status; }
  void expect_error(uint64_t line) { error_lines_.insert(line); }
  void clear_error(uint64_t line) { error_lines_.erase(line); }

  // Range walk: one operation, by line or by set
  void range_walk(bool by_set, uint64_t line, uint64_t base, uint64_t limit) {
    inv_pending_ = true;
    inv_by_set_ = by_set;
    inv_line_ = line;
    inv_base_ = base;
    inv_limit_ = limit;
    uint64_t end = g_cycle + 5000;
    while (inv_pending_ && g_cycle < end) tick();
    if (inv_pending_) error("range-walk operation not accepted");
  }
  void wait_inv_idle() {
    uint64_t end = g_cycle + 5000;
    run(2);
    while (!top_->stat_inv_idle && g_cycle < end) tick();
    if (!top_->stat_inv_idle) error("range walk never went idle");
  }
  // A walked line is gone from the model's cache, so the home must match
  void forget(uint64_t line) {
    Line at_home = home(line);
    auto found = view_.find(line);
    if (found != view_.end() && std::memcmp(at_home.bytes, found->second.bytes, kLineBytes) != 0) {
      error("walked line 0x%lx did not reach the home", static_cast<unsigned long>(line));
    }
  }

  uint64_t home_writes() const { return home_writes_; }
  uint64_t home_reads() const { return home_reads_; }
  uint64_t increments() const { return increments_; }
  uint64_t responses() const { return responses_; }
  // Shortest handshake-to-response time since the last call, and the cycle
  // of the last response
  uint64_t take_min_latency() {
    uint64_t value = min_latency_;
    min_latency_ = ~0ULL;
    return value;
  }
  uint64_t last_response_cycle() const { return last_response_cycle_; }
  void set_backpressure(unsigned percent) { backpressure_ = percent; }
  void set_fill_latency(unsigned low, unsigned high) {
    fill_latency_low_ = low;
    fill_latency_high_ = high;
  }
  bool busy() const { return !send_queue_.empty() || !outstanding_.empty(); }
  std::mt19937_64& random() { return random_; }

  // Only one request per line may be in flight if either is a store, so the
  // expected value is fixed when the request is sent
  bool line_free(const Request& request) const {
    for (const auto& entry : outstanding_) {
      if (entry.second.request.line != request.line) continue;
      if (request.op != kOpLoad || entry.second.request.op != kOpLoad) return false;
    }
    return true;
  }

 private:
  void clear_inputs() {
    top_->req_valid = 0;
    top_->rsp_ready = 1;
    top_->lreq_room = 1;
    top_->fill_valid = 0;
    top_->ctl_pass_start = 0;
    top_->ctl_pass_ctx = 0;
    top_->ctl_pass_all = 0;
    top_->ctl_epoch = 0;
    top_->ctl_epoch_shared = 0;
    top_->ctl_gen_bump = 0;
    top_->ctl_scrub_due = 0;
    top_->ctl_scrub_urgent = 0;
    top_->inv_valid = 0;
  }

  bool chance(unsigned percent) { return (random_() % 100) < percent; }

  static void put_line(VlWide<16>& wide, const Line& value) {
    for (int word = 0; word < 16; ++word) {
      uint32_t packed = 0;
      for (int byte = 0; byte < 4; ++byte) {
        packed |= static_cast<uint32_t>(value.bytes[word * 4 + byte]) << (8 * byte);
      }
      wide[word] = packed;
    }
  }

  static Line get_line(const VlWide<16>& wide) {
    Line value;
    for (int word = 0; word < 16; ++word) {
      for (int byte = 0; byte < 4; ++byte) {
        value.bytes[word * 4 + byte] = static_cast<uint8_t>(wide[word] >> (8 * byte));
      }
    }
    return value;
  }

  // Inputs for the coming edge
  void drive() {
    // Port request
    if (!presenting_ && !send_queue_.empty() && !free_slots_full() &&
        line_free(send_queue_.front())) {
      presented_ = send_queue_.front();
      send_queue_.erase(send_queue_.begin());
      presenting_ = true;
      presented_slot_ = take_slot();
    }
    top_->req_valid = presenting_;
    if (presenting_) {
      top_->req_op = presented_.op;
      top_->req_scope = presented_.scope;
      top_->req_ctx = presented_.ctx;
      top_->req_line = presented_.line;
      top_->req_mask = presented_.mask;
      put_line(top_->req_data, presented_.data);
      top_->req_port = 0;
      top_->req_slot = presented_slot_;
    }

    top_->rsp_ready = !chance(backpressure_);
    top_->lreq_room = !chance(backpressure_);

    // Fill: the due one with the lowest MSHR number, so fills come back out of order
    if (!fill_presenting_) {
      int pick = -1;
      for (size_t index = 0; index < fills_.size(); ++index) {
        if (fills_[index].due <= g_cycle &&
            (pick < 0 || fills_[index].mshr < fills_[static_cast<size_t>(pick)].mshr)) {
          pick = static_cast<int>(index);
        }
      }
      if (pick >= 0) {
        fill_presented_ = fills_[static_cast<size_t>(pick)];
        fills_.erase(fills_.begin() + pick);
        fill_presenting_ = true;
      }
    }
    top_->fill_valid = fill_presenting_;
    if (fill_presenting_) {
      top_->fill_mshr = fill_presented_.mshr;
      top_->fill_status = fill_presented_.status;
      put_line(top_->fill_data, fill_presented_.data);
    }

    top_->ctl_scrub_due = scrub_due_;
    top_->inv_valid = inv_pending_;
    top_->inv_by_set = inv_by_set_;
    top_->inv_line = inv_line_;
    top_->inv_base = inv_base_;
    top_->inv_limit = inv_limit_;

    top_->ctl_pass_start = pass_start_pending_;
    top_->ctl_pass_ctx = pass_start_pending_ ? pass_ctx_ : 0;
    top_->ctl_gen_bump = gen_bump_pending_;
    pass_start_pending_ = false;
    gen_bump_pending_ = false;
  }

  bool free_slots_full() const { return outstanding_.size() >= kSlots; }

  int take_slot() {
    for (int slot = 0; slot < kSlots; ++slot) {
      if (!outstanding_.count(slot) && !free_slots_.count(slot)) {
        free_slots_.insert(slot);
        return slot;
      }
    }
    return 0;
  }

  // Effects of the handshakes of this edge
  void observe() {
    if (top_->req_valid && top_->req_ready) {
      accept_request();
    }
    if (top_->rsp_valid && top_->rsp_ready) {
      check_response();
    }
    if (top_->lreq_valid && !top_->lreq_room) error("link request sent without room");
    if (top_->lreq_valid) {
      take_link_request();
    }
    if (top_->fill_valid && top_->fill_ready) {
      fill_presenting_ = false;
    }
    if (top_->inc_valid) {
      ++increments_;
      if (top_->inc_from_pass && counting_pass_) ++pass_increments_;
    }
    if (top_->pass_done) {
      if (!pass_running_) error("pass_done without a pass");
      pass_done_seen_ = true;
      pass_running_ = false;
    }
    if (top_->inv_valid && top_->inv_ready) inv_pending_ = false;
  }

  void accept_request() {
    Outstanding entry;
    entry.request = presented_;
    Line current = view(presented_.line);
    if (error_lines_.count(presented_.line) && presented_.op == kOpLoad) {
      entry.expected_status = kRspSlverr;
    }
    if (presented_.op == kOpStore) {
      for (int index = 0; index < kLineBytes; ++index) {
        if ((presented_.mask >> index) & 1) current.bytes[index] = presented_.data.bytes[index];
      }
      view_[presented_.line] = current;
    }
    entry.expected = current;
    entry.accepted = g_cycle;
    free_slots_.erase(presented_slot_);
    outstanding_[presented_slot_] = entry;
    presenting_ = false;
  }

  void check_response() {
    int slot = top_->rsp_slot;
    auto found = outstanding_.find(slot);
    ++responses_;
    if (found == outstanding_.end() || top_->rsp_port != 0) {
      error("response for port %d slot %d with nothing outstanding", top_->rsp_port, slot);
      return;
    }
    const Outstanding& entry = found->second;
    uint64_t latency = g_cycle - entry.accepted;
    if (latency < min_latency_) min_latency_ = latency;
    last_response_cycle_ = g_cycle;
    if (top_->rsp_status != entry.expected_status) {
      error("slot %d line 0x%lx op %d: status %d, expected %d", slot,
            static_cast<unsigned long>(entry.request.line), entry.request.op, top_->rsp_status,
            entry.expected_status);
    } else if (entry.request.op == kOpLoad && entry.expected_status == kRspOk) {
      Line got = get_line(top_->rsp_data);
      for (int index = 0; index < kLineBytes; ++index) {
        if (((entry.request.mask >> index) & 1) && got.bytes[index] != entry.expected.bytes[index]) {
          error("slot %d line 0x%lx scope %d byte %d: got 0x%02x, expected 0x%02x", slot,
                static_cast<unsigned long>(entry.request.line), entry.request.scope, index,
                got.bytes[index], entry.expected.bytes[index]);
          break;
        }
      }
    }
    outstanding_.erase(found);
  }

  void take_link_request() {
    uint64_t line = top_->lreq_line;
    if (top_->lreq_kind == kLreqRead) {
      ++home_reads_;
      Fill fill;
      fill.mshr = top_->lreq_mshr;
      fill.status = 0;
      fill.data = home(line);
      auto failing = fail_status_.find(line);
      if (failing != fail_status_.end()) {
        fill.status = failing->second;
        fail_status_.erase(failing);
      }
      unsigned span = fill_latency_high_ - fill_latency_low_ + 1;
      fill.due = g_cycle + fill_latency_low_ + random_() % span;
      fills_.push_back(fill);
    } else if (top_->lreq_kind == kLreqWrite) {
      ++home_writes_;
      Line written = get_line(top_->lreq_data);
      Line at_home = home(line);
      uint64_t mask = top_->lreq_mask;
      for (int index = 0; index < kLineBytes; ++index) {
        if ((mask >> index) & 1) at_home.bytes[index] = written.bytes[index];
      }
      home_[line] = at_home;
      if (top_->lreq_poison) error("writeback of line 0x%lx carries poison", static_cast<unsigned long>(line));
      // A pass is running while the harness waits for pass_done
      if (counting_pass_) ++pass_writes_;
    } else {
      error("link request of kind %d", top_->lreq_kind);
    }
  }


 public:
  void tick() {
    top_->clk = 0;
    drive();
    top_->eval();
    observe();
    top_->clk = 1;
    top_->eval();
    ++g_cycle;
  }

  void end_pass() { pass_ctx_ = 0; }

 private:
  std::mt19937_64 random_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtb_slice_smoke> top_;
  std::map<uint64_t, Line> view_;
  std::map<uint64_t, Line> home_;
  std::vector<Request> send_queue_;
  std::map<int, Outstanding> outstanding_;
  std::set<int> free_slots_;
  std::vector<Fill> fills_;
  Request presented_{};
  int presented_slot_ = 0;
  bool presenting_ = false;
  Fill fill_presented_{};
  bool fill_presenting_ = false;
  bool pass_start_pending_ = false;
  bool gen_bump_pending_ = false;
  bool pass_done_seen_ = false;
  bool pass_running_ = false;
  bool counting_pass_ = false;
  uint32_t pass_ctx_ = 0;
  bool scrub_due_ = false;
  bool inv_pending_ = false;
  bool inv_by_set_ = false;
  uint64_t inv_line_ = 0;
  uint64_t inv_base_ = 0;
  uint64_t inv_limit_ = 0;
  std::map<uint64_t, int> fail_status_;
  std::set<uint64_t> error_lines_;
  unsigned backpressure_ = 0;
  unsigned fill_latency_low_ = 20;
  unsigned fill_latency_high_ = 60;
  uint64_t home_reads_ = 0;
  uint64_t home_writes_ = 0;
  uint64_t increments_ = 0;
  uint64_t pass_increments_ = 0;
  uint64_t pass_writes_ = 0;
  uint64_t responses_ = 0;
  uint64_t min_latency_ = ~0ULL;
  uint64_t last_response_cycle_ = 0;
};

Request make_store(uint64_t line, uint64_t mask, int ctx, uint8_t seed, int scope = kScopeDev) {
  Request request;
  request.op = kOpStore;
  request.scope = scope;
  request.ctx = ctx;
  request.line = line;
  request.mask = mask;
  for (int index = 0; index < kLineBytes; ++index) {
    request.data.bytes[index] = static_cast<uint8_t>(seed * 31 + index * 7 + 1);
  }
  return request;
}

Request make_load(uint64_t line, uint64_t mask, int scope = kScopeDev) {
  Request request;
  request.op = kOpLoad;
  request.scope = scope;
  request.line = line;
  request.mask = mask;
  return request;
}

// Line address in a set: the set sits above the slice bit when there are two
// slices, and line bit 0 goes into the tag
int g_slice_bits = 0;
uint64_t line_in_set(uint64_t set, uint64_t tag) {
  return g_slice_bits ? ((tag << 10) | (set << 1)) : ((tag << 9) | set);
}

void test_store_then_load(Bench& bench) {
  std::printf("-- store then load hit\n");
  uint64_t line = line_in_set(5, 0x100);
  bench.issue(make_store(line, 0x00000000FFFF0000ULL, 1, 1));
  bench.drain();
  bench.issue(make_load(line, 0x00000000FFFF0000ULL));
  bench.issue(make_load(line, 0x0000000000FF0000ULL));
  bench.drain();
  uint64_t full = line_in_set(6, 0x100);
  bench.issue(make_store(full, kAllBytes, 1, 2));
  bench.drain();
  bench.issue(make_load(full, kAllBytes));
  bench.drain();
  if (bench.home_reads() != 0) error("store and covered loads read the home %lu times",
                                     static_cast<unsigned long>(bench.home_reads()));
}

// A hit answers 4 cycles after its handshake, and hits to different sets
// follow each other every cycle
void test_hit_timing(Bench& bench) {
  std::printf("-- hit latency and throughput\n");
  constexpr int kLines = 32;
  for (int index = 0; index < kLines; ++index) bench.issue(make_load(line_in_set(300 + index, 0x900), kAllBytes));
  bench.drain();
  bench.take_min_latency();
  uint64_t start = g_cycle;
  for (int index = 0; index < kLines; ++index) bench.issue(make_load(line_in_set(300 + index, 0x900), kAllBytes));
  bench.drain();
  uint64_t latency = bench.take_min_latency();
  uint64_t span = bench.last_response_cycle() - start;
  std::printf("hit latency %lu cycles, %d hits answered within %lu cycles\n",
              static_cast<unsigned long>(latency), kLines, static_cast<unsigned long>(span));
  if (latency != 4) error("hit latency %lu cycles, expected 4", static_cast<unsigned long>(latency));
  if (span > static_cast<uint64_t>(kLines) + 8) error("hits did not issue one per cycle");
}

void test_load_miss(Bench& bench) {
  std::printf("-- load miss from the home\n");
  uint64_t reads_before = bench.home_reads();
  uint64_t line = line_in_set(7, 0x200);
  bench.issue(make_load(line, kAllBytes));
  bench.drain();
  bench.issue(make_load(line, 0xFFULL));
  bench.issue(make_load(line, kAllBytes));
  bench.drain();
  if (bench.home_reads() != reads_before + 1) {
    error("a miss and two hits read the home %lu times",
          static_cast<unsigned long>(bench.home_reads() - reads_before));
  }
  // Secondary misses join one fetch; past the waiting-list size they retry
  uint64_t other = line_in_set(8, 0x200);
  reads_before = bench.home_reads();
  for (int index = 0; index < 10; ++index) bench.issue(make_load(other, kAllBytes));
  bench.drain();
  if (bench.home_reads() != reads_before + 1) {
    error("ten loads of one line read the home %lu times",
          static_cast<unsigned long>(bench.home_reads() - reads_before));
  }
}

void test_eviction(Bench& bench) {
  std::printf("-- eviction writeback\n");
  uint64_t writes_before = bench.home_writes();
  for (uint64_t tag = 0; tag < 9; ++tag) {
    bench.issue(make_store(line_in_set(20, 0x300 + tag), 0x0F0F0F0F0F0F0F0FULL, 2,
                           static_cast<uint8_t>(10 + tag)));
  }
  bench.drain();
  if (bench.home_writes() != writes_before + 1) {
    error("nine stores to one set wrote back %lu lines, expected 1",
          static_cast<unsigned long>(bench.home_writes() - writes_before));
  }
  // Every line reads back, the evicted one from the home
  for (uint64_t tag = 0; tag < 9; ++tag) {
    bench.issue(make_load(line_in_set(20, 0x300 + tag), kAllBytes));
  }
  bench.drain();
}

void test_release(Bench& bench) {
  std::printf("-- release pass\n");
  bench.release_pass(0xFF);
  bench.end_pass();
  bench.check_home_matches_view("after the release");
  // Nothing left to flush
  uint64_t writes_before = bench.home_writes();
  bench.release_pass(0xFF);
  bench.end_pass();
  if (bench.home_writes() != writes_before) error("second release wrote again");
}

void test_partial_after_bump(Bench& bench) {
  std::printf("-- partly valid line after a generation bump\n");
  uint64_t line = line_in_set(30, 0x400);
  bench.issue(make_load(line, kAllBytes));
  bench.drain();
  bench.issue(make_store(line, 0x000000000000FF00ULL, 3, 40));
  bench.drain();
  bench.gen_bump();
  bench.run(2);
  uint64_t reads_before = bench.home_reads();
  bench.issue(make_load(line, 0x000000000000FF00ULL));
  bench.drain();
  if (bench.home_reads() != reads_before) error("load of dirty bytes only fetched");
  bench.issue(make_load(line, kAllBytes));
  bench.drain();
  if (bench.home_reads() != reads_before + 1) error("stale line was not fetched once");
  bench.issue(make_load(line, kAllBytes));
  bench.drain();
}

void test_system_scope(Bench& bench) {
  std::printf("-- system scope\n");
  uint64_t line = line_in_set(40, 0x500);
  bench.issue(make_store(line, 0x00000000000000FFULL, 4, 50));
  bench.drain();
  uint64_t reads_before = bench.home_reads();
  bench.issue(make_load(line, kAllBytes, kScopeSys));
  bench.drain();
  if (bench.home_reads() != reads_before + 1) error("system-scope load did not read the home");
  uint64_t writes_before = bench.home_writes();
  bench.issue(make_store(line, 0x000000000000FF0FULL, 4, 51, kScopeSys));
  bench.drain();
  if (bench.home_writes() != writes_before + 1) error("system-scope store was not written through");
  bench.issue(make_load(line, kAllBytes, kScopeSys));
  bench.issue(make_store(line_in_set(41, 0x500), 0xF0ULL, 4, 52, kScopeSys));
  bench.drain();
  // This bench drives no atomic opcode, so the atomic writes its old value
  // back and answers OKAY; the operations are tested in the slice testbench
  Request atomic = make_store(line, 0xFULL, 4, 53);
  atomic.op = kOpAtomic;
  bench.issue(atomic);
  bench.drain();
}

void test_range_walk(Bench& bench) {
  std::printf("-- range walk\n");
  for (uint64_t set = 200; set < 204; ++set) {
    bench.issue(make_store(line_in_set(set, 0x700), 0x00FF00FF00FF00FFULL, 5,
                           static_cast<uint8_t>(set)));
  }
  uint64_t clean = line_in_set(204, 0x700);
  bench.issue(make_load(clean, kAllBytes));
  bench.drain();
  uint64_t base = line_in_set(0, 0x700);
  uint64_t limit = line_in_set(kSets - 1, 0x700);
  uint64_t writes_before = bench.home_writes();
  bench.range_walk(false, line_in_set(200, 0x700), base, limit);
  bench.range_walk(false, line_in_set(201, 0x700), base, limit);
  bench.range_walk(false, line_in_set(201, 0x701), base, limit);
  bench.range_walk(true, 202, base, limit);
  bench.range_walk(true, 203, base, limit);
  bench.range_walk(true, 204, base, limit);
  bench.wait_inv_idle();
  if (bench.home_writes() != writes_before + 4) {
    error("range walk wrote %lu lines, expected 4",
          static_cast<unsigned long>(bench.home_writes() - writes_before));
  }
  for (uint64_t set = 200; set < 205; ++set) bench.forget(line_in_set(set, 0x700));
  uint64_t reads_before = bench.home_reads();
  for (uint64_t set = 200; set < 205; ++set) bench.issue(make_load(line_in_set(set, 0x700), kAllBytes));
  bench.drain();
  if (bench.home_reads() != reads_before + 5) error("walked lines were not fetched again");
}

void test_fill_errors(Bench& bench) {
  std::printf("-- poisoned and failed fills\n");
  uint64_t poisoned = line_in_set(210, 0x800);
  bench.fail_next_read(poisoned, 2);
  bench.expect_error(poisoned);
  bench.issue(make_load(poisoned, kAllBytes));
  bench.issue(make_load(poisoned, 0xFULL));
  bench.drain();
  bench.issue(make_load(poisoned, kAllBytes));
  bench.drain();
  bench.clear_error(poisoned);
  uint64_t failed = line_in_set(211, 0x800);
  bench.fail_next_read(failed, 3);
  bench.expect_error(failed);
  bench.issue(make_load(failed, kAllBytes));
  bench.drain();
  bench.clear_error(failed);
  uint64_t reads_before = bench.home_reads();
  bench.issue(make_load(failed, kAllBytes));
  bench.drain();
  if (bench.home_reads() != reads_before + 1) error("line of a failed fill was not fetched again");
  // The poisoned line leaves the cache through the range walk
  bench.range_walk(false, poisoned, poisoned, poisoned);
  bench.wait_inv_idle();
  bench.issue(make_load(poisoned, kAllBytes));
  bench.drain();
}

// Read misses to distinct lines with a fixed home latency: reported, not
// checked, because the target belongs to the top-level measurement
void test_miss_stream(Bench& bench) {
  std::printf("-- read-miss stream\n");
  constexpr int kMisses = 2048;
  bench.set_fill_latency(144, 144);
  uint64_t reads_before = bench.home_reads();
  uint64_t start = g_cycle;
  for (int index = 0; index < kMisses; ++index) {
    bench.issue(make_load(line_in_set(static_cast<uint64_t>(index) % kSets,
                                      0x1000 + static_cast<uint64_t>(index) / kSets), kAllBytes));
  }
  bench.drain(100000);
  uint64_t span = bench.last_response_cycle() - start;
  std::printf("%lu misses in %lu cycles: %.2f lines per cycle\n",
              static_cast<unsigned long>(bench.home_reads() - reads_before),
              static_cast<unsigned long>(span), static_cast<double>(kMisses) / static_cast<double>(span));
  bench.set_fill_latency(20, 60);
}

void test_random(Bench& bench, int requests) {
  std::printf("-- random traffic, %d requests\n", requests);
  auto& random = bench.random();
  bench.set_backpressure(20);
  bench.set_fill_latency(10, 150);
  bench.set_scrub_due(true);
  for (int count = 0; count < requests; ++count) {
    uint64_t set = 100 + random() % 4;
    uint64_t tag = 0x600 + random() % 14;
    uint64_t line = line_in_set(set, tag);
    uint64_t mask = random() % 3 == 0 ? kAllBytes : (random() | 1ULL);
    int kind = static_cast<int>(random() % 10);
    if (kind < 5) {
      bench.issue(make_load(line, mask));
    } else if (kind < 8) {
      bench.issue(make_store(line, mask, static_cast<int>(random() % 3), static_cast<uint8_t>(count)));
    } else if (kind < 9) {
      bench.issue(make_load(line, mask, kScopeSys));
    } else {
      bench.issue(make_store(line, mask, 1, static_cast<uint8_t>(count), kScopeSys));
    }
    if (random() % 50 == 0) bench.gen_bump();
    if (random() % 400 == 0) bench.start_pass(0x7);
    int gap = static_cast<int>(random() % 4);
    for (int wait = 0; wait < gap; ++wait) bench.tick();
  }
  bench.drain(200000);
  bench.set_scrub_due(false);
  bench.set_backpressure(0);
  // Writes of answered requests may still wait for the link, and must not
  // count as the pass's writes
  bench.run(100);
  bench.release_pass(0xFF);
  bench.end_pass();
  bench.check_home_matches_view("after the random phase");
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  int requests = 3000;
  for (int index = 1; index < argc; ++index) {
    if (std::sscanf(argv[index], "+seed=%lu", &seed) == 1) continue;
    std::sscanf(argv[index], "+requests=%d", &requests);
  }
  Bench bench(seed);
  bench.reset();
  g_slice_bits = bench.slice_bits();
  auto report = [&bench]() {
    std::printf("   cycle %lu: %lu home reads, %lu home writes so far\n",
                static_cast<unsigned long>(g_cycle),
                static_cast<unsigned long>(bench.home_reads()),
                static_cast<unsigned long>(bench.home_writes()));
  };
  test_store_then_load(bench);
  report();
  test_hit_timing(bench);
  report();
  test_load_miss(bench);
  report();
  test_eviction(bench);
  report();
  test_release(bench);
  report();
  test_partial_after_bump(bench);
  report();
  test_system_scope(bench);
  report();
  test_range_walk(bench);
  report();
  test_fill_errors(bench);
  report();
  test_miss_stream(bench);
  report();
  test_random(bench, requests);
  bench.run(20);
  if (bench.mshr_live()) error("an MSHR is still live at the end");
  std::printf("%lu responses, %lu home reads, %lu home writes, %lu increments\n",
              static_cast<unsigned long>(bench.responses()),
              static_cast<unsigned long>(bench.home_reads()),
              static_cast<unsigned long>(bench.home_writes()),
              static_cast<unsigned long>(bench.increments()));
  if (g_errors != 0) {
    std::printf("FAILED with %d errors\n", g_errors);
    return 1;
  }
  std::printf("PASSED\n");
  return 0;
}
