// Directed and random unit test of the dirty bitmap and release scan against a
// C++ model of the frame states, summaries, counters, pass groups and flush sets
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_scan.h"
#include "verilated.h"

namespace {

constexpr int kGroups = 64;
constexpr int kFramesPerGroup = 64;
constexpr int kFrames = kGroups * kFramesPerGroup;
constexpr int kMaxCtx = 16;
constexpr int kInitLimit = kGroups + 2;
constexpr uint64_t kPassLimit = 60000;
constexpr int kErrorPrintLimit = 20;

// A frame index is set * 8 + way, so its group is the index over 64 and its
// place in the group is the index modulo 64.
int group_of(int frame) { return frame / kFramesPerGroup; }
int set_of(int frame) { return frame / 8; }
int way_of(int frame) { return frame % 8; }
uint64_t group_bit(int group) { return uint64_t{1} << group; }
int popcount(uint64_t bits) { return __builtin_popcountll(bits); }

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

class Random {
 public:
  explicit Random(uint64_t seed) : engine_(seed) {}
  uint32_t below(uint32_t limit) { return static_cast<uint32_t>(engine_() % limit); }
  bool chance(unsigned percent) { return below(100) < percent; }

 private:
  std::mt19937_64 engine_;
};

struct FrameState {
  bool dirty = false;
  int owner = 0;
  bool shared = false;
};

struct Update {
  bool valid = false;
  int frame = 0;
  FrameState old_state;
  FrameState new_state;
};

struct Mark {
  bool valid = false;
  int ctx = 0;
  int group = 0;
};

// Reference model of what the tag pipeline has told the scan
class Model {
 public:
  FrameState frame[kFrames];
  uint64_t summary[kMaxCtx];
  int ctx_count[kMaxCtx];
  int shared_count;
  // Groups the scan may still hold as possibly dirty, or possibly shared: every
  // group dirtied since the last pass_all started, and every group that took a
  // dirty shared frame since the last pass started
  uint64_t dirty_history;
  uint64_t shared_history;

  Model() { reset(); }

  void reset() {
    for (auto& state : frame) state = FrameState();
    for (int ctx = 0; ctx < kMaxCtx; ++ctx) {
      summary[ctx] = 0;
      ctx_count[ctx] = 0;
    }
    shared_count = 0;
    dirty_history = 0;
    shared_history = 0;
  }

  // Groups holding a dirty frame, or a dirty shared frame
  uint64_t dirty_groups(bool shared_only) const {
    uint64_t groups = 0;
    for (int index = 0; index < kFrames; ++index) {
      if (frame[index].dirty && (frame[index].shared || !shared_only)) groups |= group_bit(group_of(index));
    }
    return groups;
  }

  void apply(const Update& update) {
    const FrameState& old_state = frame[update.frame];
    if (old_state.dirty && !old_state.shared) --ctx_count[old_state.owner];
    if (old_state.dirty && old_state.shared) --shared_count;
    const FrameState& new_state = update.new_state;
    if (new_state.dirty && !new_state.shared) ++ctx_count[new_state.owner];
    if (new_state.dirty && new_state.shared) ++shared_count;
    if (new_state.dirty) dirty_history |= group_bit(group_of(update.frame));
    if (new_state.dirty && new_state.shared) shared_history |= group_bit(group_of(update.frame));
    frame[update.frame] = new_state;
  }
};

bool qualifies(const FrameState& state, uint32_t pass_ctx, bool pass_all) {
  return state.dirty && (pass_all || state.shared || ((pass_ctx >> state.owner) & 1u));
}

// Expected flush set of the running pass
struct Pass {
  bool active = false;
  uint64_t start_cycle = 0;
  uint32_t ctx = 0;
  bool all = false;
  uint64_t groups = 0;   // groups that must be read
  uint64_t allowed = 0;  // groups that may be read
  uint64_t reads = 0;
  std::vector<uint8_t> required = std::vector<uint8_t>(kFrames);
  std::vector<uint8_t> seen = std::vector<uint8_t>(kFrames);
  std::vector<uint64_t> seen_cycle = std::vector<uint64_t>(kFrames);
  std::vector<uint8_t> flushed = std::vector<uint8_t>(kFrames);
  int flushes = 0;
  uint64_t first_flush = 0;
  uint64_t last_flush = 0;
};

struct PassResult {
  int flushes = 0;
  uint64_t reads = 0;
  uint64_t first_latency = 0;
  uint64_t busy_cycles = 0;
  uint64_t done_latency = 0;
  uint64_t length = 0;
};

struct FlushEntry {
  int frame;
  uint32_t pass_ctx;
  bool pass_all;
  uint64_t due;
};

enum class OpKind { kStore, kEvict, kRefill };

struct Op {
  OpKind kind;
  int frame;
  int ctx;
};

class Harness {
 public:
  Harness(Vtb_scan& top, VerilatedContext& context, Random& random)
      : top_(top), context_(context), random_(random) {}

  int num_ctx = 0;
  // Interleave bit of the address map, which sets the order of the groups
  int ilv_bit = 0;

  // Traffic settings
  bool random_traffic = false;
  bool random_passes = false;
  unsigned ready_percent = 100;
  unsigned tp_latency_min = 4;
  unsigned tp_latency_max = 4;
  std::deque<Op> script;
  std::vector<int> hot_frames;

  // Pass request of a directed test
  bool want_pass = false;
  uint32_t want_ctx = 0;
  bool want_all = false;

  Model model;
  Pass pass;
  PassResult last_result;

  // Counts for the exercise check and the report
  uint64_t passes_done = 0;
  uint64_t flush_ops = 0;
  uint64_t stale_flushes = 0;
  uint64_t raced_flushes = 0;
  uint64_t shared_flushes = 0;
  uint64_t stores = 0;
  uint64_t delayed_marks = 0;
  uint64_t resets = 0;
  uint64_t max_dirty = 0;
  uint64_t row_reads = 0;
  uint64_t stale_reads = 0;

  void power_on() {
    top_.clk = 0;
    top_.rst_n = 1;
    idle_inputs();
    top_.eval();
    num_ctx = top_.build_ctx;
    reset(4);
  }

  // Asynchronous reset held over some edges, released between edges
  void reset(int edges) {
    ++resets;
    top_.clk = 0;
    top_.rst_n = 0;
    idle_inputs();
    top_.eval();
    for (int edge = 0; edge < edges; ++edge) {
      top_.clk = 1;
      top_.eval();
      context_.timeInc(1);
      top_.clk = 0;
      top_.eval();
      context_.timeInc(1);
      ++g_cycle;
    }
    top_.rst_n = 1;
    top_.eval();
    model.reset();
    pass = Pass();
    flush_queue_.clear();
    pending_mark_ = Mark();
    script.clear();
    want_pass = false;
    outstanding_ = 0;
    init_seen_ = false;

    // Init walk
    int waited = 0;
    while (!top_.init_done) {
      if (++waited > kInitLimit) {
        error("init walk not done after %d cycles", kInitLimit);
        return;
      }
      step();
    }
  }

  // One clock cycle
  void step() {
    // Outputs of the last edge; nothing is sent before the init walk is done
    top_.clk = 0;
    idle_inputs();
    top_.eval();
    const bool live = top_.init_done;
    if (live) {
      init_seen_ = true;
      observe();
    } else if (init_seen_) {
      error("init done dropped");
    }

    // Inputs of this cycle
    const bool ready = random_.chance(ready_percent);
    Update update;
    Mark mark;
    bool done = false;
    bool start = false;
    uint32_t start_ctx = 0;
    bool start_all = false;
    if (live) {
      tag_pipeline(update, done);
      if (pending_mark_.valid) {
        mark = pending_mark_;
        pending_mark_ = Mark();
      }
      if (!update.valid) issue_op(update, mark);
      choose_pass(start, start_ctx, start_all);
    }
    drive(ready, update, mark, done, start, start_ctx, start_all);
    top_.eval();

    // Transfers of this cycle
    if (top_.flush_valid && ready) on_flush();
    if (done) --outstanding_;
    if (update.valid) apply_update(update);
    if (mark.valid) model.summary[mark.ctx] |= uint64_t{1} << mark.group;
    if (start) start_pass(start_ctx, start_all, mark, update);

    top_.clk = 1;
    top_.eval();
    context_.timeInc(1);
    top_.clk = 0;
    top_.eval();
    context_.timeInc(1);
    ++g_cycle;
    if (pass.active && g_cycle - pass.start_cycle > kPassLimit) {
      error("watchdog: pass open for %lu cycles", static_cast<unsigned long>(kPassLimit));
      pass.active = false;
    }
  }

  bool stopped() const { return context_.gotFinish() || g_errors > 0; }

  // Run until the running pass is done
  bool finish_pass() {
    while (pass.active && !stopped()) step();
    return !stopped();
  }

  int dirty_frames() const {
    int count = 0;
    for (const auto& state : model.frame) count += state.dirty;
    return count;
  }

 private:
  Vtb_scan& top_;
  VerilatedContext& context_;
  Random& random_;
  std::deque<FlushEntry> flush_queue_;
  Mark pending_mark_;
  int64_t outstanding_ = 0;
  bool init_seen_ = false;

  void idle_inputs() {
    top_.upd_valid = 0;
    top_.mark_valid = 0;
    top_.flush_ready = 0;
    top_.flush_done = 0;
    top_.pass_start = 0;
    top_.ilv_bit = static_cast<uint8_t>(ilv_bit);
  }

  void drive(bool ready, const Update& update, const Mark& mark, bool done, bool start,
             uint32_t start_ctx, bool start_all) {
    top_.flush_ready = ready;
    top_.flush_done = done;
    top_.upd_valid = update.valid;
    top_.upd_set = set_of(update.frame);
    top_.upd_way = way_of(update.frame);
    top_.upd_old_dirty = update.old_state.dirty;
    top_.upd_old_owner = update.old_state.owner;
    top_.upd_old_shared = update.old_state.shared;
    top_.upd_new_dirty = update.new_state.dirty;
    top_.upd_new_owner = update.new_state.owner;
    top_.upd_new_shared = update.new_state.shared;
    top_.mark_valid = mark.valid;
    top_.mark_ctx = mark.ctx;
    top_.mark_group = mark.group;
    top_.pass_start = start;
    top_.pass_ctx = start_ctx;
    top_.pass_all = start_all;
  }

  uint64_t summary_of(int ctx) const {
    return static_cast<uint64_t>(top_.summary[2 * ctx])
           | (static_cast<uint64_t>(top_.summary[2 * ctx + 1]) << 32);
  }

  // Status outputs against the model, and the end of a pass
  void observe() {
    for (int ctx = 0; ctx < kMaxCtx; ++ctx) {
      const bool expected = ctx >= num_ctx || model.ctx_count[ctx] == 0;
      const bool clean = (top_.ctx_clean >> ctx) & 1u;
      if (clean != expected)
        error("ctx_clean[%d] = %d, model count %d", ctx, clean, model.ctx_count[ctx]);
    }
    if (top_.shared_clean != (model.shared_count == 0))
      error("shared_clean = %d, model count %d", top_.shared_clean, model.shared_count);
    for (int ctx = 0; ctx < num_ctx; ++ctx) {
      if (summary_of(ctx) != model.summary[ctx])
        error("summary[%d] = %016lx, model %016lx", ctx,
              static_cast<unsigned long>(summary_of(ctx)),
              static_cast<unsigned long>(model.summary[ctx]));
    }
    if (top_.row_read_valid) on_read(top_.row_read_group);
    if (top_.pass_done) end_pass();
  }

  void on_read(int group) {
    if (!pass.active) {
      error("row %d read outside a pass", group);
      return;
    }
    if ((pass.reads >> group) & 1u) error("row %d read twice in one pass", group);
    if (!((pass.allowed >> group) & 1u))
      error("row %d read, but it is in no summary of the pass and was not dirtied%s since", group,
            pass.all ? "" : " shared");
    if (!((pass.groups >> group) & 1u)) ++stale_reads;
    pass.reads |= group_bit(group);
    ++row_reads;
  }

  void end_pass() {
    if (!pass.active) {
      error("pass done without a pass");
      return;
    }
    if (outstanding_ != 0) error("pass done with %ld flush operations open", static_cast<long>(outstanding_));
    int missing = 0;
    for (int frame = 0; frame < kFrames; ++frame) {
      if (pass.required[frame] && !pass.flushed[frame]) {
        if (++missing <= 4) error("frame %d (group %d) dirty at pass start, never flushed", frame, group_of(frame));
      }
    }
    last_result = PassResult();
    last_result.flushes = pass.flushes;
    last_result.reads = pass.reads;
    last_result.length = g_cycle - pass.start_cycle;
    if (pass.flushes > 0) {
      last_result.first_latency = pass.first_flush - pass.start_cycle;
      last_result.busy_cycles = pass.last_flush - pass.first_flush + 1;
      last_result.done_latency = g_cycle - pass.last_flush;
    }
    pass.active = false;
    ++passes_done;
  }

  // Tag pipeline: re-checks each flush operation in order after its latency
  void tag_pipeline(Update& update, bool& done) {
    if (flush_queue_.empty() || flush_queue_.front().due > g_cycle) return;
    const FlushEntry entry = flush_queue_.front();
    flush_queue_.pop_front();
    done = true;
    const FrameState& state = model.frame[entry.frame];
    if (qualifies(state, entry.pass_ctx, entry.pass_all)) {
      update.valid = true;
      update.frame = entry.frame;
      update.old_state = state;
      update.new_state = state;
      update.new_state.dirty = false;
      update.new_state.shared = false;
    } else {
      ++stale_flushes;
    }
  }

  int pick_frame() {
    if (!hot_frames.empty() && random_.chance(60)) return hot_frames[random_.below(hot_frames.size())];
    return static_cast<int>(random_.below(kFrames));
  }

  void issue_op(Update& update, Mark& mark) {
    Op op;
    if (!script.empty()) {
      op = script.front();
      if (op.kind == OpKind::kStore && mark.valid) return;
      script.pop_front();
    } else if (random_traffic) {
      const unsigned roll = random_.below(100);
      if (roll < 45) {
        if (mark.valid) return;
        op = {OpKind::kStore, pick_frame(), static_cast<int>(random_.below(num_ctx))};
      } else if (roll < 50) {
        op = {OpKind::kEvict, pick_frame(), 0};
      } else if (roll < 53) {
        op = {OpKind::kRefill, pick_frame(), static_cast<int>(random_.below(num_ctx))};
      } else {
        return;
      }
    } else {
      return;
    }

    const FrameState state = model.frame[op.frame];
    FrameState next = state;
    switch (op.kind) {
      case OpKind::kStore:
        ++stores;
        if (!state.dirty) {
          next = {true, op.ctx, false};
        } else if (!state.shared && state.owner != op.ctx) {
          next.shared = true;
          if (random_.chance(50)) next.owner = op.ctx;
        } else if (state.shared && random_.chance(20)) {
          next.owner = op.ctx;
        }
        // The mark goes with the update, or in the next cycle
        if (random_traffic && random_.chance(10)) {
          pending_mark_ = {true, op.ctx, group_of(op.frame)};
          ++delayed_marks;
        } else {
          mark = {true, op.ctx, group_of(op.frame)};
        }
        break;
      case OpKind::kEvict:
        if (!state.dirty) return;
        next = {false, random_.chance(50) ? state.owner : static_cast<int>(random_.below(num_ctx)), false};
        break;
      case OpKind::kRefill:
        if (state.dirty) return;
        next = {false, op.ctx, random_.chance(10)};
        break;
    }
    if (next.dirty == state.dirty && next.owner == state.owner && next.shared == state.shared) return;
    update.valid = true;
    update.frame = op.frame;
    update.old_state = state;
    update.new_state = next;
  }

  void choose_pass(bool& start, uint32_t& ctx, bool& all) {
    if (pass.active) return;
    if (want_pass) {
      want_pass = false;
      start = true;
      ctx = want_ctx;
      all = want_all;
      return;
    }
    if (!random_passes || !random_.chance(1)) return;
    start = true;
    const uint32_t every = (1u << num_ctx) - 1u;
    const unsigned roll = random_.below(100);
    if (roll < 55) {
      ctx = 1u << random_.below(num_ctx);
    } else if (roll < 85) {
      ctx = (static_cast<uint32_t>(random_.below(1u << 16)) | (1u << random_.below(num_ctx))) & every;
    } else {
      ctx = every;
    }
    all = random_.chance(15);
  }

  // The group an update of the start cycle dirties stays in the histories
  static uint64_t start_update_groups(const Update& update, bool shared_only) {
    const FrameState& state = update.new_state;
    if (!update.valid || !state.dirty || (shared_only && !state.shared)) return 0;
    return group_bit(group_of(update.frame));
  }

  void start_pass(uint32_t ctx, bool all, const Mark& mark, const Update& update) {
    pass = Pass();
    pass.active = true;
    pass.start_cycle = g_cycle;
    pass.ctx = ctx;
    pass.all = all;

    // Groups of the pass, with this cycle's mark and update already in the
    // model. A pass_all pass must read every dirty group; a context pass the
    // summaries of its contexts and every group with a dirty shared frame.
    if (all) {
      pass.groups = model.dirty_groups(false);
      pass.allowed = model.dirty_history;
    } else {
      pass.groups = model.dirty_groups(true);
      for (int c = 0; c < num_ctx; ++c)
        if ((ctx >> c) & 1u) pass.groups |= model.summary[c];
      pass.allowed = pass.groups | model.shared_history;
    }
    for (int c = 0; c < num_ctx; ++c) {
      if ((ctx >> c) & 1u)
        model.summary[c] = (mark.valid && mark.ctx == c) ? uint64_t{1} << mark.group : 0;
    }
    model.shared_history = start_update_groups(update, true);
    if (all) model.dirty_history = start_update_groups(update, false);

    // The first row read sees every update up to this cycle
    for (int frame = 0; frame < kFrames; ++frame) {
      if (!qualifies(model.frame[frame], ctx, all)) continue;
      pass.seen[frame] = 1;
      pass.seen_cycle[frame] = g_cycle;
      if ((pass.groups >> group_of(frame)) & 1u) pass.required[frame] = 1;
    }
    const uint64_t dirty = static_cast<uint64_t>(dirty_frames());
    if (dirty > max_dirty) max_dirty = dirty;
  }

  void apply_update(const Update& update) {
    model.apply(update);
    if (!pass.active) return;
    const int frame = update.frame;
    const FrameState& state = model.frame[frame];
    if (!state.dirty) pass.required[frame] = 0;
    if (!pass.seen[frame] && qualifies(state, pass.ctx, pass.all)) {
      pass.seen[frame] = 1;
      pass.seen_cycle[frame] = g_cycle;
    }
  }

  void on_flush() {
    const int frame = top_.flush_set * 8 + top_.flush_way;
    if (!pass.active || pass.start_cycle >= g_cycle) {
      error("flush operation for frame %d outside a pass", frame);
      return;
    }
    if (top_.flush_pass_ctx != pass.ctx || top_.flush_pass_all != pass.all)
      error("flush operation carries pass %04x/%d, pass is %04x/%d", top_.flush_pass_ctx,
            top_.flush_pass_all, pass.ctx, pass.all);
    if (!((pass.reads >> group_of(frame)) & 1u))
      error("flush of frame %d in group %d, a row the pass did not read", frame, group_of(frame));
    if (pass.flushed[frame]) error("second flush of frame %d in one pass", frame);
    // This testbench replaces no frame, so no flush may be marked replaced
    if (top_.flush_replaced) error("flush of frame %d marked replaced, with no replacement sent", frame);
    // A row read at cycle r sees updates before r, and its first flush leaves
    // at r + 2, so the frame must have qualified three cycles ago at the latest
    if (!pass.seen[frame] || pass.seen_cycle[frame] + 3 > g_cycle)
      error("flush of frame %d that was not dirty and in the pass when its row was read", frame);
    if (pass.seen[frame] && pass.seen_cycle[frame] > pass.start_cycle) ++raced_flushes;
    if (model.frame[frame].shared) ++shared_flushes;
    pass.flushed[frame] = 1;
    if (pass.flushes == 0) pass.first_flush = g_cycle;
    pass.last_flush = g_cycle;
    ++pass.flushes;
    ++flush_ops;
    ++outstanding_;
    const unsigned latency = tp_latency_min + random_.below(tp_latency_max - tp_latency_min + 1);
    flush_queue_.push_back({frame, pass.ctx, pass.all, g_cycle + latency});
  }
};

// Directed passes with the tag pipeline always ready
struct DirectedCase {
  const char* name;
  int expected_flushes;
  bool require_no_gap;
  bool check_reads;
  uint64_t expected_reads;
};

void settle(Harness& harness, int cycles) {
  for (int cycle = 0; cycle < cycles && !harness.stopped(); ++cycle) harness.step();
}

void play_script(Harness& harness) {
  while (!harness.script.empty() && !harness.stopped()) harness.step();
  // Let the last updates settle into the counters before the pass
  settle(harness, 4);
}

void begin_pass(Harness& harness, uint32_t ctx, bool all) {
  harness.want_pass = true;
  harness.want_ctx = ctx;
  harness.want_all = all;
  harness.step();
}

bool judge(Harness& harness, const DirectedCase& test, bool finished, int& passed, int& failed) {
  const PassResult& result = harness.last_result;
  const uint64_t gaps = result.flushes > 0 ? result.busy_cycles - static_cast<uint64_t>(result.flushes) : 0;
  bool ok = finished && result.flushes == test.expected_flushes;
  if (test.require_no_gap && gaps != 0) ok = false;
  if (test.check_reads && result.reads != test.expected_reads) ok = false;
  std::printf("%s %s: %d flush ops (expected %d) in %lu cycles, %lu bubbles, %d rows read%s, first op %lu cycles "
              "after pass start, pass done %lu cycles after the last op, pass length %lu cycles\n",
              ok ? "PASS" : "FAIL", test.name, result.flushes, test.expected_flushes,
              static_cast<unsigned long>(result.busy_cycles), static_cast<unsigned long>(gaps),
              popcount(result.reads), test.check_reads ? (result.reads == test.expected_reads ? " (as expected)"
                                                                                                : " (NOT as expected)")
                                                      : "",
              static_cast<unsigned long>(result.first_latency), static_cast<unsigned long>(result.done_latency),
              static_cast<unsigned long>(result.length));
  if (test.check_reads && result.reads != test.expected_reads)
    std::printf("  rows read %016lx, expected %016lx\n", static_cast<unsigned long>(result.reads),
                static_cast<unsigned long>(test.expected_reads));
  ok ? ++passed : ++failed;
  return ok;
}

bool run_directed(Harness& harness, const DirectedCase& test, uint32_t ctx, bool all, int& passed,
                  int& failed) {
  play_script(harness);
  begin_pass(harness, ctx, all);
  const bool finished = harness.finish_pass();
  const bool ok = judge(harness, test, finished, passed, failed);
  // Let the tag pipeline drain
  settle(harness, 16);
  return ok;
}

// A pass_all pass over every context leaves every frame clean and every
// summary and row vector empty
void drain(Harness& harness) {
  play_script(harness);
  begin_pass(harness, (1u << harness.num_ctx) - 1u, true);
  harness.finish_pass();
  settle(harness, 16);
  if (harness.dirty_frames() != 0) error("%d frames dirty after a drain", harness.dirty_frames());
}

void store(Harness& harness, int frame, int ctx) { harness.script.push_back({OpKind::kStore, frame, ctx}); }

int frame_at(int group, int offset) { return group * kFramesPerGroup + offset; }

// Clean groups cost no cycle: a pass over two groups at the ends of the
// vector takes as long as one over two neighbours
void run_skip(Harness& harness, int& passed, int& failed) {
  drain(harness);
  store(harness, frame_at(2, 5), 6 % harness.num_ctx);
  store(harness, frame_at(61, 40), 6 % harness.num_ctx);
  const bool far_ok = run_directed(harness, {"skip_far_groups", 2, true, true, group_bit(2) | group_bit(61)},
                                   1u << (6 % harness.num_ctx), false, passed, failed);
  const uint64_t far_length = harness.last_result.length;
  const uint64_t far_first = harness.last_result.first_latency;
  drain(harness);
  store(harness, frame_at(2, 5), 6 % harness.num_ctx);
  store(harness, frame_at(3, 40), 6 % harness.num_ctx);
  const bool near_ok = run_directed(harness, {"skip_near_groups", 2, true, true, group_bit(2) | group_bit(3)},
                                    1u << (6 % harness.num_ctx), false, passed, failed);
  const uint64_t near_length = harness.last_result.length;
  const uint64_t near_first = harness.last_result.first_latency;
  const bool ok = far_ok && near_ok && far_length == near_length && far_first == near_first;
  std::printf("%s skip_cost: groups 2 and 61 take %lu cycles (first op after %lu), groups 2 and 3 take %lu "
              "(first op after %lu)\n",
              ok ? "PASS" : "FAIL", static_cast<unsigned long>(far_length), static_cast<unsigned long>(far_first),
              static_cast<unsigned long>(near_length), static_cast<unsigned long>(near_first));
  ok ? ++passed : ++failed;
}

// The snapshot is taken at pass start and the live summary restarts: a store
// behind the scan pointer waits for the next pass, one ahead of it in a
// snapshot group is flushed now, and one outside the snapshot waits
void run_snapshot(Harness& harness, int& passed, int& failed) {
  const int ctx = 2;
  drain(harness);
  int expected = 0;
  for (int group = 10; group < 50; ++group) {
    for (int offset = 0; offset < 4; ++offset) {
      store(harness, frame_at(group, offset * 9), ctx);
      ++expected;
    }
  }
  play_script(harness);
  // The tag pipeline takes half the flush operations, so that the stores find
  // cycles free of flush updates while the pass runs
  harness.ready_percent = 50;
  begin_pass(harness, 1u << ctx, false);
  // Wait for the scan pointer to pass group 30
  while (harness.pass.active && !harness.stopped() && !((harness.pass.reads >> 30) & 1u)) harness.step();
  store(harness, frame_at(12, 63), ctx);  // behind the pointer, in the snapshot
  store(harness, frame_at(45, 63), ctx);  // ahead of the pointer, in the snapshot
  store(harness, frame_at(55, 63), ctx);  // outside the snapshot
  while (!harness.script.empty() && !harness.stopped()) harness.step();
  const bool pointer_mid = harness.pass.active && !((harness.pass.reads >> 45) & 1u);
  const bool finished = harness.finish_pass();
  harness.ready_percent = 100;
  uint64_t snapshot = 0;
  for (int group = 10; group < 50; ++group) snapshot |= group_bit(group);
  judge(harness, {"snapshot_first_pass", expected + 1, false, true, snapshot}, finished, passed, failed);
  settle(harness, 16);
  const uint64_t live = group_bit(12) | group_bit(45) | group_bit(55);
  const bool live_ok = harness.model.summary[ctx] == live;
  std::printf("%s snapshot_live_summary: after the first pass the summary holds %016lx, expected %016lx, "
              "stores made with the pointer at group 30%s\n",
              live_ok && pointer_mid ? "PASS" : "FAIL", static_cast<unsigned long>(harness.model.summary[ctx]),
              static_cast<unsigned long>(live), pointer_mid ? "" : " (pass ended before group 45 was read)");
  live_ok && pointer_mid ? ++passed : ++failed;
  // Group 45 was flushed already, so its read finds nothing
  run_directed(harness, {"snapshot_next_pass", 2, false, true, live}, 1u << ctx, false, passed, failed);
}

// Every release flushes shared frames, and a read clears the shared-row bit
void run_shared(Harness& harness, int& passed, int& failed) {
  drain(harness);
  store(harness, frame_at(30, 7), 4);
  store(harness, frame_at(30, 7), 5);
  store(harness, frame_at(31, 8), 4);
  store(harness, frame_at(33, 9), 5);
  run_directed(harness, {"shared_other_context", 1, false, true, group_bit(30)}, 1u << 7, false, passed, failed);
  run_directed(harness, {"shared_cleared", 0, false, true, 0}, 1u << 7, false, passed, failed);
  // Context 4's summary still names group 30, now clean
  run_directed(harness, {"shared_writer_after", 1, false, true, group_bit(30) | group_bit(31)}, 1u << 4, false,
               passed, failed);
}

// pass_all walks the dirty rows; a row whose dirty frames a context pass
// flushed all of is dropped, one holding frames of other contexts is kept
void run_pass_all(Harness& harness, int& passed, int& failed) {
  drain(harness);
  for (int offset = 0; offset < 3; ++offset) store(harness, frame_at(17, offset * 20), 3);
  store(harness, frame_at(20, 1), 3);
  store(harness, frame_at(20, 2), 5);
  store(harness, frame_at(1, 63), 1);
  store(harness, frame_at(40, 0), 6);
  run_directed(harness, {"pass_all_context_first", 4, false, true, group_bit(17) | group_bit(20)}, 1u << 3,
               false, passed, failed);
  run_directed(harness, {"pass_all_rows", 3, true, true, group_bit(1) | group_bit(20) | group_bit(40)},
               (1u << harness.num_ctx) - 1u, true, passed, failed);
  run_directed(harness, {"pass_all_empty", 0, false, true, 0}, (1u << harness.num_ctx) - 1u, true, passed, failed);
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  uint64_t seed = 1;
  uint64_t cycles = 200000;
  if (const char* arg = context->commandArgsPlusMatch("seed=")) seed = std::strtoull(arg + 6, nullptr, 10);
  if (const char* arg = context->commandArgsPlusMatch("cycles=")) cycles = std::strtoull(arg + 8, nullptr, 10);
  Random random(seed);
  auto top = std::make_unique<Vtb_scan>(context.get());
  Harness harness(*top, *context, random);
  // The model is blind to the group order, and the snapshot case keeps groups
  // 12, 30 and 45 in that order under each of these
  static const int kIlvBits[] = {0, 6, 7, 8};
  harness.ilv_bit = kIlvBits[seed % 4];
  harness.power_on();
  const int num_ctx = harness.num_ctx;
  std::printf("scan test: seed %lu, %d contexts, interleave bit %d\n", static_cast<unsigned long>(seed), num_ctx,
              harness.ilv_bit);

  int passed = 0;
  int failed = 0;

  // Directed throughput cases
  harness.ready_percent = 100;
  harness.tp_latency_min = harness.tp_latency_max = 6;

  run_directed(harness, {"empty_pass", 0, false, true, 0}, 1u << 5, false, passed, failed);

  for (int group = 0; group < kGroups; ++group)
    store(harness, group * kFramesPerGroup + static_cast<int>(random.below(kFramesPerGroup)), 1);
  run_directed(harness, {"one_frame_per_group", kGroups, true, true, ~uint64_t{0}}, 1u << 1, false, passed, failed);

  // Context 3 owns at least one frame of every group; context 4 owns others,
  // and frames written by 4 and then 5 are shared and flushed too
  int mixed_expected = 0;
  for (int group = 0; group < kGroups; ++group) {
    const int forced = static_cast<int>(random.below(kFramesPerGroup));
    for (int offset = 0; offset < kFramesPerGroup; ++offset) {
      const int frame = group * kFramesPerGroup + offset;
      const unsigned roll = random.below(100);
      if (offset == forced || roll < 30) {
        store(harness, frame, 3);
        ++mixed_expected;
      } else if (roll < 45) {
        store(harness, frame, 4);
      } else if (roll < 52) {
        store(harness, frame, 4);
        store(harness, frame, 5);
        ++mixed_expected;
      }
    }
  }
  run_directed(harness, {"mixed_rows", mixed_expected, true, true, ~uint64_t{0}}, 1u << 3, false, passed, failed);

  // Every frame dirty, flushed by one pass_all pass
  for (int frame = 0; frame < kFrames; ++frame) {
    const int ctx = static_cast<int>(random.below(num_ctx));
    store(harness, frame, ctx);
    if (random.chance(10)) store(harness, frame, (ctx + 1) % num_ctx);
  }
  run_directed(harness, {"all_frames", kFrames, true, true, ~uint64_t{0}}, (1u << num_ctx) - 1u, true, passed,
               failed);

  // One context owns every frame, so its counter reaches the frame count
  for (int frame = 0; frame < kFrames; ++frame) store(harness, frame, 2);
  run_directed(harness, {"one_context_all_frames", kFrames, true, true, ~uint64_t{0}}, 1u << 2, false, passed,
               failed);

  // Every other group holds one frame, and the clean groups in between are
  // skipped without a bubble
  drain(harness);
  uint64_t alternate = 0;
  for (int group = 0; group < kGroups; group += 2) {
    store(harness, group * kFramesPerGroup + static_cast<int>(random.below(kFramesPerGroup)), 6 % num_ctx);
    alternate |= group_bit(group);
  }
  run_directed(harness, {"alternate_groups", kGroups / 2, true, true, alternate}, 1u << (6 % num_ctx), false, passed,
               failed);

  run_skip(harness, passed, failed);
  run_snapshot(harness, passed, failed);
  run_shared(harness, passed, failed);
  run_pass_all(harness, passed, failed);

  // Random traffic, passes and backpressure, with two resets in mid-traffic
  harness.random_traffic = true;
  harness.random_passes = true;
  for (int frame = 0; frame < 256; ++frame) harness.hot_frames.push_back(static_cast<int>(random.below(kFrames)));
  const uint64_t random_start = g_cycle;
  const uint64_t reset_at[2] = {random_start + cycles / 3 + random.below(1000),
                                random_start + 2 * cycles / 3 + random.below(1000)};
  const uint64_t watchdog = random_start + cycles + 2 * kPassLimit;
  const uint64_t resets_before = harness.resets;
  harness.max_dirty = 0;
  harness.row_reads = 0;
  harness.stale_reads = 0;
  for (uint64_t cycle = 0; cycle < cycles && !harness.stopped(); ++cycle) {
    if (cycle % 500 == 0) {
      const unsigned mode = random.below(4);
      harness.ready_percent = mode == 0 ? 100 : mode == 1 ? 60 : mode == 2 ? 90 : 10;
      harness.tp_latency_min = 1;
      harness.tp_latency_max = 1 + random.below(24);
    }
    if (g_cycle == reset_at[0] || g_cycle == reset_at[1]) {
      harness.reset(1 + static_cast<int>(random.below(3)));
      for (int frame = 0; frame < 256; ++frame) harness.hot_frames[frame] = static_cast<int>(random.below(kFrames));
    }
    harness.step();
  }

  // Drain: a pass over every context and group leaves nothing dirty
  harness.random_traffic = false;
  harness.random_passes = false;
  harness.ready_percent = 70;
  while (harness.pass.active && !harness.stopped() && g_cycle < watchdog) harness.step();
  for (int cycle = 0; cycle < 64 && !harness.stopped(); ++cycle) harness.step();
  harness.want_pass = true;
  harness.want_ctx = (1u << num_ctx) - 1u;
  harness.want_all = true;
  harness.step();
  while (harness.pass.active && !harness.stopped() && g_cycle < watchdog) harness.step();
  for (int cycle = 0; cycle < 64 && !harness.stopped(); ++cycle) harness.step();
  if (g_cycle >= watchdog) error("watchdog: run did not drain by cycle %lu", static_cast<unsigned long>(watchdog));
  if (harness.dirty_frames() != 0) error("%d frames dirty after the final pass", harness.dirty_frames());
  if (!top->shared_clean || top->ctx_clean != 0xffff) error("clean flags not all set after the final pass");
#if VM_COVERAGE
  context->coveragep()->write();
#endif
  top->final();

  // The random run must have reached the cases it is for
  const bool exercised = harness.passes_done >= 20 && harness.stale_flushes > 0 && harness.raced_flushes > 0
                         && harness.shared_flushes > 0 && harness.delayed_marks > 0
                         && harness.resets - resets_before == 2;
  const bool random_ok = g_errors == 0 && !context->gotFinish() && exercised;
  std::printf("%s random: %lu cycles, %lu passes, %lu flush ops, %lu found clean by the tag pipeline, "
              "%lu for frames dirtied after pass start, %lu shared, %lu stores, %lu delayed marks, "
              "%lu resets in traffic, up to %lu dirty frames at a random pass start, %lu rows read, %lu of them "
              "in no group the pass had to read\n",
              random_ok ? "PASS" : "FAIL", static_cast<unsigned long>(g_cycle - random_start),
              static_cast<unsigned long>(harness.passes_done), static_cast<unsigned long>(harness.flush_ops),
              static_cast<unsigned long>(harness.stale_flushes), static_cast<unsigned long>(harness.raced_flushes),
              static_cast<unsigned long>(harness.shared_flushes), static_cast<unsigned long>(harness.stores),
              static_cast<unsigned long>(harness.delayed_marks),
              static_cast<unsigned long>(harness.resets - resets_before), static_cast<unsigned long>(harness.max_dirty),
              static_cast<unsigned long>(harness.row_reads), static_cast<unsigned long>(harness.stale_reads));
  if (!exercised) std::printf("  random run did not reach every case it is meant to exercise\n");
  random_ok ? ++passed : ++failed;

  const bool assertions_ok = context->errorCount() == 0 && !context->gotFinish();
  std::printf("%s assertions: %d failed\n", assertions_ok ? "PASS" : "FAIL", static_cast<int>(context->errorCount()));
  assertions_ok ? ++passed : ++failed;

  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
