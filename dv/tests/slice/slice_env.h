// Slice testbench: the slice, its agents and the cycle loop
#pragma once

#include <array>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <unordered_map>
#include <vector>

#include "Vbth_slice.h"
#include "tests/slice/slice_ref.h"
#include "tests/slice/slice_types.h"

#ifndef SLICE_TB_SLICE_ID
#define SLICE_TB_SLICE_ID 0
#endif

namespace slice_tb {

constexpr int kSliceId = SLICE_TB_SLICE_ID;

// Rates are per mille per cycle (or per read for errors)
struct Knobs {
  int rsp_ready = 1000;
  int lreq_ready = 1000;
  int lreq_stall = 0;         // chance to start a stall of up to lreq_stall_len cycles
  int lreq_stall_len = 64;
  int rsp_stall = 0;          // the same for responses
  int rsp_stall_len = 64;
  int fill_latency_min = 20;
  int fill_latency_max = 160;
  int fill_link_err = 0;
  int fill_poison = 0;
  int fill_timeout = 0;
  int cpu_write = 0;
  int req_idle = 0;
  int epoch_flip = 0;
  bool scrub_due = true;
  int stat_every = 1;  // cycles between dirty-status checks
  bool check_reset_outputs = false;  // an error, or only counted
  bool scrub_bound = true;           // a scrub pass within 16 slots a set, when no backpressure stalls the slice
};

struct Done {
  Req req;
  uint64_t t_acc = 0;
  uint64_t t_rspv = 0;
  uint64_t t_rsp = 0;
  int status = 0;
  Bytes data;
  bool done = false;
};

struct PendingFill {
  uint64_t due;
  Fill fill;
};

class Env {
 public:
  Env(VerilatedContext* context, uint64_t seed);
  ~Env();

  // Cycle loop
  void step();
  void run(uint64_t cycles);
  bool wait_for(const std::function<bool()>& done, uint64_t max_cycles, const std::string& what);
  void reset_dut(int low_cycles);
  bool wait_init();
  bool drain(uint64_t max_cycles);  // everything answered, written and idle, then the rest check

  // Requests
  int send(Req req);
  int load(Line line, Mask mask, int ctx, Scope scope = kDev);
  int store(Line line, Mask mask, int ctx, Scope scope = kDev);
  int atomic(Line line, int atom_op, int ctx, Scope scope);
  const Done& result(int tag) const { return done_.at(tag); }
  bool finished(int tag) const { return done_.count(tag) && done_.at(tag).done; }
  bool wait_tag(int tag, uint64_t max_cycles = 4000);
  size_t queued() const { return queue_.size() + (presenting_ ? 1 : 0); }

  // Scope engine
  void start_pass(uint32_t ctx_mask, bool all);
  bool pass_running() const { return pass_running_ || pass_request_; }
  void request_bumps(int count) { bumps_wanted_ += count; }
  int bumps_left() const { return bumps_wanted_; }
  uint64_t last_wrap_t() const { return last_wrap_t_; }
  void flip_epoch(int counter);  // 0..15 a context, 16 the shared counter
  void send_inv(const InvOp& op) { inv_queue_.push_back(op); }
  bool inv_busy() const { return !inv_queue_.empty() || inv_presenting_ || inv_wait_idle_; }

  // Checks that directed tests add
  void expect(bool ok, const std::string& text) {
    if (!ok) report.error(t, text);
  }
  bool idle() const;

  VerilatedContext* context;
  Vbth_slice* top;
  Report report;
  Model model;
  std::mt19937_64 rng;
  Knobs knobs;
  uint64_t t = 0;
  bool in_reset = false;
  Stat stat;                         // sampled this cycle
  std::vector<Line> cpu_lines;       // lines the home's CPU may write
  std::vector<uint64_t> accept_times;
  uint64_t init_cycles = 0;
  uint64_t inc_count[17][2] = {};
  uint64_t scrub_wraps = 0;
  uint64_t scrub_early_starts = 0;  // passes that began before the previous pass's report
  uint64_t scrub_lead_seen = 0;     // the most cycles such a pass began ahead of that report
  uint64_t longest_scrub = 0;
  uint64_t fills_stalled = 0;
  uint64_t lreq_withheld = 0;
  uint64_t rsp_stalled = 0;
  int resets = 0;
  uint64_t reset_output_faults = 0;  // cycles in reset with a valid or ready high
  size_t peak_reads = 0;              // reads taken and not yet filled
  uint64_t mshr_live_low_system = 0;  // cycles with only system-load reads outstanding and mshr_live low
  std::function<void()> on_cycle;    // test hook, called in the drive phase
  // Test hook on every read or far atomic the home takes, which may change
  // its answer's status and due cycle (kNever holds it until release_fill)
  std::function<void(const Lreq&, PendingFill&)> on_read;
  void release_fill(int mshr, uint64_t delay = 0);
  bool present_early = false;        // offer requests before init_done
  std::vector<std::pair<uint64_t, Lreq>> write_log;  // link writes as taken
  std::vector<std::pair<uint64_t, Lreq>> lreq_log;   // every link request as taken
  std::vector<std::pair<uint64_t, Inc>> inc_log;
  // Every event of this line is printed (+trace_line=, or all for every line)
  static constexpr Line kAllLines = kNever - 1;
  Line trace_line = kNever;
  bool traced(Line l) const { return trace_line == kAllLines || (trace_line != kNever && l == trace_line); }

 private:
  void drive();
  void sample();
  void sample_reset();
  void check_scrub_gen();
  void present_next();
  void cpu_burst();
  void trace(const std::string& what) const;
  void trace_req(const char* event, const Req& req) const;
  uint64_t draw(uint64_t range) { return range ? rng() % range : 0; }
  bool chance(int per_mille) { return int(rng() % 1000) < per_mille; }

  // Driver
  std::deque<Req> queue_;
  bool presenting_ = false;
  Req current_;
  std::array<std::array<bool, kSlots>, kPorts> slot_busy_{};
  std::unordered_map<int, int> tag_of_;  // requester to tag
  std::unordered_map<int, Done> done_;
  int next_tag_ = 0;

  // Response and link sinks
  bool rsp_ready_ = true;
  bool rsp_held_ = false;
  Packed rsp_last_;
  bool lreq_ready_ = true;
  int lreq_stall_left_ = 0;
  int rsp_stall_left_ = 0;

  // Home
  std::vector<PendingFill> fills_;
  bool fill_presenting_ = false;
  PendingFill fill_current_;

  // Engine
  Ctl ctl_;
  std::array<uint64_t, 17> last_flip_{};
  std::deque<std::array<uint32_t, 2>> epoch_history_;
  bool pass_request_ = false;
  uint32_t pass_request_ctx_ = 0;
  bool pass_request_all_ = false;
  bool pass_running_ = false;
  uint32_t pass_ctx_ = 0;
  bool pass_all_ = false;
  int bumps_wanted_ = 0;
  bool bump_armed_ = false;
  int gen_expected_ = -1;
  uint64_t bump_t_ = 0;
  int last_scrub_gen_ = 0;
  struct GenSpan {
    uint64_t from;
    int gen;
  };
  std::deque<GenSpan> gen_history_;
  uint64_t last_wrap_t_ = 0;
  uint64_t scrub_since_ = 0;
  bool scrub_wanted_ = false;
  std::deque<InvOp> inv_queue_;
  bool inv_presenting_ = false;
  bool inv_wait_idle_ = false;
  uint64_t inv_last_t_ = 0;

  // Reset and init
  int reset_left_ = 0;
  uint64_t reset_faults_reported_ = 0;
  bool init_seen_ = false;
  uint64_t reset_release_t_ = 0;
  Stat stat_prev_;
};

}  // namespace slice_tb
