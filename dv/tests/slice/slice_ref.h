// Reference model of what one slice shows at its ports
#pragma once

#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

#include "tests/slice/slice_types.h"

namespace slice_tb {

// Error sink shared by the model and the agents
class Report {
 public:
  void error(uint64_t t, const std::string& text);
  void note(const std::string& text);
  int errors() const { return errors_; }
  bool too_many() const { return errors_ >= max_errors_; }

 private:
  int errors_ = 0;
  int max_errors_ = 25;
};

struct StoreRec {
  uint64_t t_acc = 0;   // its place in the line's order
  uint64_t t_req = 0;   // when the request was accepted, which for an atomic comes before its place
  uint64_t t_rspv = kNever;  // response first valid
  Scope scope = kDev;
  int ctx = 0;
  Mask mask = 0;
  Bytes data;
  bool wt_matched = false;
  uint64_t t_wt = kNever;  // its write-through showed on the link
  Acct wt_acct;  // expected accounting of its write-through, once applied
  bool far = false;     // the result of a far atomic, which has no write-through
  uint64_t t_home = 0;  // when the home performed that far atomic
  bool atomic = false;  // placed by its old value, so its order against other contexts' stores is a guess
  Mask clean = 0;    // bytes of an atomic's result already written home
  Mask maybe = 0;    // bytes of an atomic whose result equals its old value, written home or not
};

// An atomic from acceptance to response. It joins the line's stores once its
// old value shows where it ran.
struct AtomicSpan {
  uint64_t t_acc = 0;
  uint64_t t_done = kNever;
  Mask mask = 0;
  int requester = -1;
  int ctx = 0;
  Scope scope = kDev;
  uint64_t far_shown = kNever;  // a system atomic's far atomic reached the link
  // Bytes a write of the line carried while the atomic was outstanding
  Mask written = 0;
  Bytes written_data;
  // Each such write, by the cycle it showed, with the data it carried
  std::vector<std::pair<uint64_t, Bytes>> writes;
};

// A far atomic as the home performed it
struct FarAtomic {
  int offset = 0;
  int bytes = 0;
  int op = 0;
  uint64_t operand = 0;
  uint64_t swap = 0;
  uint64_t old_value = 0;
  uint64_t t = 0;
  int mshr = 0;
  bool failed = false;  // answered with an error, though the testbench's home performed it
  uint64_t accepted = 0;   // its system-scope atomic
  uint64_t shown = 0;      // on the link
  uint64_t writeback = 0;  // the write of dirty bytes ahead of it, 0 for a clean line
};

// Dirty state of a line as the slice must hold it
struct DirtyState {
  Mask dirty = 0;
  Mask optional = 0;  // an atomic's bytes that a write may or may not have taken home
  uint32_t optional_ctx = 0;  // contexts of those atomics
  Bytes image;  // GPU bytes as applied so far
  int owner = 0;
  bool shared = false;
  bool maybe_shared = false;  // those atomics may have made the line shared
};

struct HomeVersion {
  uint64_t t;
  Bytes data;
};

struct ErrorFill {
  uint64_t t;
  int status;
  bool answered;
};

struct LineState {
  // Stores since reset in acceptance order, which is the order they apply in
  std::vector<StoreRec> stores;
  size_t settled = 0;
  Bytes gpu;
  Mask gpu_mask = 0;
  DirtyState committed;
  std::deque<size_t> awaiting_wt;  // system stores applied before their write-through showed
  // Home memory image, one version per change
  std::vector<HomeVersion> home;
  // Range invalidation: loads accepted from floor_from on fetch after floor
  uint64_t floor = 0;
  uint64_t floor_from = kNever;
  // Fills answered with an error
  std::vector<ErrorFill> error_fills;
  uint64_t poison_t = kNever;
  uint64_t taint_t = kNever;
  std::vector<uint64_t> fill_times;
  std::vector<uint64_t> ok_fill_times;
  std::vector<uint64_t> fetch_times;  // device fetches answered OK, which clear the poison mark
  // Reads seen on the link
  int reads = 0;
  // Far atomics performed at home, and the last write of the line seen on the link
  std::deque<FarAtomic> far_atomics;
  uint64_t last_write_t = 0;
  uint64_t last_writeback_t = 0;  // the last write marked as ahead of a far atomic
  FarAtomic far_shown;            // shown and not yet taken
  // Dirty writebacks by the cycle they showed, with the acceptance of the
  // first store they did not carry
  std::map<uint64_t, uint64_t> write_cuts;
  // The same cut as a place in the stores, which moves up as stores are
  // inserted ahead of it. An atomic's place can share its cycle with the
  // store after it, so only the place tells which of the two a write carried.
  std::map<uint64_t, size_t> write_cut_places;
  std::vector<AtomicSpan> atomic_spans;
  Mask atomics_between(uint64_t from, uint64_t to) const;
};

struct Outstanding {
  Req req;
  uint64_t t_acc = 0;
  uint64_t t_rspv = kNever;
  size_t store_index = 0;  // stores: position in the line's log; loads: log size at acceptance
  uint64_t window = 0;  // earliest time home data may come from
};

// GPU bytes of a line after some prefix of its stores
struct GpuImage {
  Bytes data;
  Mask mask = 0;
  void add(const StoreRec& st);
};

struct WriteObs {
  uint64_t t;
  Lreq lreq;
};

// One cycle of slice outputs and engine inputs, processed once its writes are known
struct CycleRec {
  uint64_t t = 0;
  bool has_inc = false;
  Inc inc;
  int write = -1;
  bool lost = false;
  bool pass_start = false;
  uint32_t pass_ctx = 0;
  bool pass_all = false;
  bool pass_done = false;
  bool check_stat = false;
  Stat stat;
  bool inv_accept = false;
  InvOp inv;
  bool inv_finish = false;
};

struct PassRec {
  bool active = false;
  uint64_t t_start = 0;
  uint32_t ctx = 0;
  bool all = false;
  std::map<Line, Mask> need;
  std::map<Line, int> flushed;
  std::set<Line> dropped;
  std::set<Line> dirty_at_start;
  std::set<Line> required;         // lines of the pass dirty at its start
  std::set<Line> written_by_other;  // of those, written first by an eviction or another drop
  std::map<int, uint64_t> group_read_by;  // the first flush of each group, which its row read precedes
  int flushes = 0;
  uint64_t first_flush = kNever;
  uint64_t last_flush = 0;
  uint64_t t_done = 0;
};

struct InvRec {
  uint64_t t = 0;
  InvOp op;
  std::map<Line, Mask> need;
};

struct Figures {
  uint64_t loads_checked = 0;
  uint64_t loads_saw_later_store = 0;
  uint64_t hits_saw_later_store = 0;  // of those, served with no fill of the line in between
  uint64_t writes_matched = 0;
  uint64_t write_throughs = 0;
  uint64_t evictions = 0;
  uint64_t pass_flushes = 0;
  uint64_t inv_writes = 0;
  uint64_t passes = 0;
  uint64_t slverr_loads = 0;
  uint64_t reads = 0;
  uint64_t stat_checks = 0;
  int max_epoch_lag = 0;
  uint64_t acct_shared = 0;
};

class Model {
 public:
  explicit Model(Report& report, uint64_t seed);

  // Real-time notifications, in the cycle they happen
  void req_accepted(uint64_t t, const Req& req);
  void rsp_first_valid(uint64_t t, int requester);
  void rsp_accepted(uint64_t t, const Rsp& rsp);
  void lreq_shown(uint64_t t, const Lreq& lreq);
  Bytes lreq_accepted(uint64_t t, const Lreq& lreq);
  Line fill_accepted(uint64_t t, int mshr, int status);
  void gen_bump(uint64_t t) { bumps_.push_back(t); }
  void mshrs_idle(uint64_t t);
  void inv_accepted_now(uint64_t t, const InvOp& op);
  void inv_finished_now(uint64_t t);
  void cpu_write(uint64_t t, Line line, int max_bytes, std::mt19937_64& rng);
  void cycle(const CycleRec& rec);
  void reset(uint64_t t);

  // Lazy processing of cycles whose writes are all known
  void process(uint64_t now);
  bool caught_up() const { return cycles_.empty(); }

  // Checks at quiet points and at the end
  void check_quiet(uint64_t t, const Stat& stat);
  void final_checks(uint64_t t);

  // Queries for agents and tests
  LineState& line(Line l);
  bool has_line(Line l) const { return lines_.count(l) != 0; }
  bool outstanding(int requester) const { return out_.count(requester) != 0; }
  size_t outstanding_count() const { return out_.size(); }
  bool pending_load_on(Line l, uint64_t t) const;
  Mask dirty_of(Line l);
  bool pass_active() const { return pass_.active; }
  size_t reads_outstanding() const { return mshr_line_.size(); }
  size_t device_reads_outstanding() const { return device_reads_; }
  size_t unmatched_incs() const { return inc_queue_.size(); }
  const std::vector<Line>& known_lines() const { return line_order_; }
  const PassRec& last_pass() const { return last_pass_; }

  Figures fig;

 private:
  uint64_t window_start(uint64_t t_acc, Line l) const;
  bool home_legal(LineState& ls, int byte, uint8_t value, uint64_t from, uint64_t to) const;
  void check_load(uint64_t t, const Outstanding& o, const Rsp& rsp);
  void check_atomic(uint64_t t, const Outstanding& o, const Rsp& rsp);
  bool atomic_may_fail(const LineState& ls, uint64_t t_acc, uint64_t t, int requester) const;
  bool load_may_fail(const LineState& ls, uint64_t t_acc, uint64_t t) const;
  bool poison_marked(const LineState& ls, uint64_t t_acc, uint64_t t, int requester) const;
  bool marked_at_write(const LineState& ls, uint64_t t) const;
  bool clean_during(const LineState& ls, uint64_t t_acc, uint64_t t, int requester) const;
  bool mshrs_idle_between(uint64_t from, uint64_t to) const;
  void check_far_atomic(uint64_t t, const Outstanding& o, const Rsp& rsp);
  GpuImage image_before(const LineState& ls, size_t count) const;
  void rebuild_gpu(LineState& ls) const;
  void insert_store(Line l, size_t position, const StoreRec& st, uint64_t t);
  void settle_until(uint64_t t);
  void settle(Line l, size_t upto, uint64_t t);
  void apply(DirtyState& s, const StoreRec& st) const;
  void set_committed(Line l, LineState& ls, const DirtyState& s);
  Acct expected_acct(const DirtyState& s) const;
  bool acct_matches(const Acct& seen, const Acct& expected) const;
  void process_cycle(CycleRec& rec);
  void process_write(uint64_t t, const Inc& inc, const WriteObs& w);
  bool match_write_through(uint64_t t, const Inc& inc, const WriteObs& w, LineState& ls);
  void match_dirty_write(uint64_t t, const Inc& inc, const WriteObs& w, LineState& ls);
  void written(uint64_t t, Line l, Mask mask, bool from_pass, bool drops);
  void check_scan_saw(uint64_t t, Line l, const std::string& where);
  void check_stat(uint64_t t, const Stat& stat);
  void start_pass(const CycleRec& rec);
  void end_pass(uint64_t t);

  Report& report_;
  std::mt19937_64 rng_;
  std::unordered_map<Line, LineState> lines_;
  std::vector<Line> line_order_;
  std::unordered_map<int, Outstanding> out_;
  std::deque<std::pair<uint64_t, std::pair<Line, size_t>>> settle_queue_;
  std::set<Line> dirty_lines_;
  std::vector<uint64_t> bumps_;
  std::map<uint64_t, uint64_t> idle_runs_;  // cycles with no MSHR live, first to last
  uint64_t last_reset_ = 0;

  std::deque<CycleRec> cycles_;
  std::vector<WriteObs> writes_;
  std::deque<size_t> inc_queue_;    // cycle records whose write has not shown yet
  std::deque<int> write_queue_;     // writes shown before their increment
  uint64_t cycle_base_ = 0;  // sequence number of cycles_.front()

  PassRec pass_;
  PassRec last_pass_;
  std::vector<InvRec> invs_;
  std::vector<std::pair<uint64_t, InvOp>> inv_now_;
  std::unordered_map<int, Line> mshr_line_;
  std::unordered_map<int, bool> mshr_device_;  // a device load or atomic was waiting when the read showed
  std::set<int> mshr_atomic_;                  // MSHRs whose far atomic has no answer yet
  std::set<int> far_claimed_;                  // system atomics whose far atomic has shown
  size_t device_reads_ = 0;
};

}  // namespace slice_tb
