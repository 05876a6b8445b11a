// Scope engine unit environment: command drivers, fake slices and links, and
// the scoreboard that checks every completion
#pragma once

#include <algorithm>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vbth_scope_tb.h"
#include "verilated.h"

#ifndef TB_SLICES
#define TB_SLICES 2
#endif
#ifndef TB_LINKS
#define TB_LINKS 2
#endif
#ifndef TB_CTX
#define TB_CTX 16
#endif

namespace scope_tb {

constexpr int kSlices = TB_SLICES;
constexpr int kLinks = TB_LINKS;
constexpr int kCtx = TB_CTX;
constexpr int kSets = 512;
constexpr int kGenMask = 15;
constexpr int kSrcSop = 0;
constexpr int kSrcCmd = 1;
// Answers this many cycles before an INV_RANGE's acceptance may count in its
// status (interface specification, Range invalidation)
constexpr long kRangeEarly = 16;

enum Op { OP_REL = 0, OP_ACQ = 1, OP_REL_ACQ = 2, OP_INV = 3 };
enum Scope { SCOPE_DEV = 0, SCOPE_SYS = 1 };
enum Status { ST_OK = 0, ST_TIMEOUT = 1, ST_POISON = 2, ST_LINK_ERR = 3 };

// Address hash of the interface specification
inline int line_slice(uint64_t line) {
  if (kSlices == 1) return 0;
  return int(((line >> 0) ^ (line >> 13) ^ (line >> 23) ^ (line >> 33)) & 1);
}

inline int line_set(uint64_t line) { return int((kSlices > 1 ? line >> 1 : line) & (kSets - 1)); }

inline uint64_t mask_bits(int width) { return width >= 64 ? ~0ull : ((1ull << width) - 1); }

// Bit access on Verilator signals of any width
template <typename T>
inline uint64_t get_bits(const T& value, int lo, int width) {
  return (uint64_t(value) >> lo) & mask_bits(width);
}

template <std::size_t N>
inline uint64_t get_bits(const VlWide<N>& value, int lo, int width) {
  uint64_t result = 0;
  for (int b = 0; b < width; b++) {
    int bit = lo + b;
    if ((value[bit / 32] >> (bit % 32)) & 1u) result |= 1ull << b;
  }
  return result;
}

template <typename T>
inline void set_bits(T& signal, int lo, int width, uint64_t value) {
  uint64_t word = uint64_t(signal);
  word &= ~(mask_bits(width) << lo);
  word |= (value & mask_bits(width)) << lo;
  signal = T(word);
}

struct Config {
  // Background traffic, per slice and cycle
  double p_store = 0.0;
  double p_store_shared = 0.1;
  double p_evict = 0.0;
  double p_write_through = 0.0;
  double p_write_through_shared = 0.2;
  double p_fill = 0.0;
  double p_mshr = 0.0;
  int mshr_life_min = 20;
  int mshr_life_max = 300;
  int store_ctx_limit = kCtx;  // stores pick contexts below this
  // Slice behaviour
  double p_flush_stall = 0.0;
  double p_inv_ready = 1.0;
  double p_inv_proceed = 1.0;
  int pass_done_delay_max = 1;
  int epoch_lag = 1;
  int init_cycles = 20;
  int scrub_sets = 64;
  int scrub_due_period = 16;
  int scrub_urgent_period = 2;
  // Links
  int ack_min = 1;
  int ack_max = 8;
  double p_timeout = 0.0;
  double p_poison = 0.0;
  double p_link_err = 0.0;
  // Completion backpressure
  double p_cmpl_ready = 1.0;
  // Address pool for stores: lines in [base, base + span)
  uint64_t addr_base = 0x100000;
  uint64_t addr_span = 4096;
  // Limits
  long cmd_age_limit = 40000;
};

struct Write {
  int slice = 0;
  bool shared = false;
  int ctx = 0;
  int epoch = 0;
  bool from_pass = false;
  bool from_inv = false;
  long issue = 0;  // cycle the increment is seen by the engine's input
  long due = 0;
  long acked = -1;  // cycle the acknowledgement is seen by the engine's input
  int status = ST_OK;
  int pass_id = -1;
  int link = 0;
  int item = -1;
};

struct Item {
  int slice = 0;
  uint64_t addr = 0;
  bool shared = false;
  int owner = 0;
  long dirty = 0;  // first cycle the slice status shows it
  long cleaned = -1;
  int write = -1;
  int position = -1;  // index in its slice's dirty list while dirty
};

struct Pass {
  long start = 0;
  long end = -1;
  bool all = false;
  uint32_t ctx = 0;
};

struct Cmd {
  int src = kSrcSop;
  int tag = 0;
  int op = OP_REL;
  bool all = false;
  int ctx = 0;
  int scope = SCOPE_SYS;
  uint64_t base = 0;
  uint32_t len = 0;
  long accept = -1;
  long first_valid = -1;
  long done = -1;
  int status = -1;
  int lines = -1;
  bool clean_at_accept = false;  // release: its lines clean in the status it starts from

  bool immediate() const {
    if (op == OP_INV) return src == kSrcSop;
    return scope == SCOPE_DEV;
  }
  bool is_release() const { return !immediate() && (op == OP_REL || op == OP_REL_ACQ); }
  bool is_acquire() const { return !immediate() && (op == OP_ACQ || op == OP_REL_ACQ); }
  bool is_range() const { return !immediate() && op == OP_INV; }
  bool all_contexts() const { return all || ctx >= kCtx; }
  bool covers(int c) const { return all_contexts() || ctx == c; }
};

struct Ctl {
  bool pass_start = false;
  uint32_t pass_ctx = 0;
  bool pass_all = false;
  uint32_t epoch = 0;
  bool epoch_shared = false;
  bool gen_bump = false;
  bool scrub_due = false;
  bool scrub_urgent = false;
  int pass_id = -1;
};

struct InvOp {
  bool by_set = false;
  uint64_t line = 0;
  uint64_t base = 0;
  uint64_t limit = 0;
};

class Env;

struct FakeSlice {
  int id = 0;
  std::vector<int> dirty;  // item indices
  int dirty_owned[16] = {};
  int dirty_shared = 0;
  std::deque<Ctl> history;
  // Pass
  bool pass_active = false;
  int pass_id = -1;
  std::deque<int> pass_queue;
  int done_wait = -1;
  // Range walk
  std::deque<InvOp> inv_queue;
  std::deque<int> inv_writebacks;
  // Outputs, registered
  bool inc_valid = false;
  bool inc_shared = false;
  int inc_ctx = 0;
  bool inc_epoch = false;
  bool inc_from_pass = false;
  bool inc_from_inv = false;
  bool pass_done = false;
  bool inv_ready = false;
  bool wrap = false;
  int wrap_gen = 0;
  // Generation, lines and MSHRs
  int gen = 0;
  struct Line {
    int set;
    int gen;
    bool valid;
  };
  std::vector<Line> lines;
  struct Mshr {
    int gen;
    long free_at;
  };
  std::deque<Mshr> mshrs;
  // Directed writes, taken before background traffic
  struct Manual {
    int item;
    bool shared;
    int ctx;
  };
  std::deque<Manual> manual;
  bool scrub_running = false;
  int scrub_set = 0;
  int scrub_begin_gen = 0;
  int scrub_timer = 0;
  long scrub_wraps = 0;
};

struct FakeLink {
  std::vector<int> pending;  // write indices
  bool ack_valid = false;
  int ack_write = -1;
};

class Env {
 public:
  explicit Env(uint64_t seed, const Config& config);
  ~Env();

  // Time
  void step();
  void run(long cycles);
  bool run_until(const std::function<bool()>& done, long limit, const char* what);
  long now() const { return now_; }

  // Stimulus
  int issue(int src, int op, int ctx, bool all = false, int scope = SCOPE_SYS, uint64_t base = 0,
            uint32_t len = 0);
  bool wait_done(int cmd, long limit = 20000);
  int add_dirty(uint64_t addr, int owner, bool shared);
  void evict(int item);
  void write_through(int slice, int ctx, bool shared);
  void force_next_write(int status, int delay);
  uint64_t random_addr_for_slice(int slice);
  size_t queued(int src) const { return issue_queue_[src].size(); }
  int outstanding() const;

  // Results
  void fail(const char* format, ...);
  int errors() const { return errors_; }
  bool drained() const;
  bool drain(long limit);
  void final_checks();
  void write_coverage(const std::string& path);
  // Reset in mid-traffic: everything in flight is dropped, on both sides
  void reset_midway(int cycles);

  Config cfg;
  std::mt19937_64 rng;
  std::vector<Write> writes;
  std::vector<Item> items;
  std::vector<Pass> passes;
  std::vector<Cmd> cmds;
  std::vector<long> bumps;
  std::vector<int> failed_writes;
  std::vector<int> releases_of[kCtx];
  // Range operations received, per range command and slice
  std::map<int, std::vector<std::set<uint64_t>>> range_lines;
  std::map<int, std::vector<std::vector<int>>> range_sets;
  std::vector<FakeSlice> slices;
  std::vector<FakeLink> links;
  std::function<void()> on_cycle;  // per-test stimulus, called once per cycle
  long max_latency_empty = 0;
  long acquires_checked = 0;
  long status_checks = 0;
  long line_checks = 0;

  // Random helpers
  bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng) < p; }
  int uniform(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); }

 private:
  void reset();
  void drive();
  void sample();
  void update();
  void slice_update(FakeSlice& slice);
  void link_update(FakeLink& link, int index);
  int emit(FakeSlice& slice, int item, bool shared, int ctx, bool from_pass, bool from_inv);
  void check_inv_op(FakeSlice& slice, const InvOp& op);
  int outstanding_range() const;
  void apply_bump(FakeSlice& slice);
  void remove_dirty(FakeSlice& slice, int item);
  void scrub_visit(FakeSlice& slice, int set);
  void on_accept(int cmd);
  void on_complete(int cmd);
  void check_release(const Cmd& cmd);
  void check_range(const Cmd& cmd);
  void check_status(const Cmd& cmd, const std::vector<int>& contexts);
  void check_lines(const Cmd& cmd);
  int next_tag(int src);
  bool pass_matches(const Pass& pass, int ctx) const;

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vbth_scope_tb> top_;
  long now_ = 0;
  long init_start_ = 0;
  int errors_ = 0;
  std::deque<int> issue_queue_[2];
  std::vector<int> tag_owner_[2];
  long cmpl_valid_since_[2] = {-1, -1};
  bool cmpl_ready_[2] = {false, false};
  std::deque<std::pair<int, int>> forced_;  // status, delay
  int accepted_[2] = {-1, -1};
  bool completed_[2] = {false, false};
  int completed_tag_[2] = {0, 0};
  int completed_status_[2] = {0, 0};
  int completed_lines_[2] = {0, 0};
  bool inv_fire_[kSlices] = {};
  InvOp inv_op_[kSlices];
  Ctl ctl_;
  long pass_open_ = -1;
  int pass_done_seen_ = 0;
};

}  // namespace scope_tb
