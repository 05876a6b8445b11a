// Transaction-level reference model of the bridge
#pragma once

#include <bitset>
#include <cstdint>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

#include "axi_txn.h"
#include "types.h"

namespace tb {

class Env;

// One GPU store, atomic or write-through as it applies to one line
struct StoreRec {
  uint64_t serial = 0;
  int ctx = 0;
  int scope = 0;
  bool atomic = false;
  bool value_known = true;  // an atomic's result is known once its old value returns
  uint64_t line = 0;
  uint64_t mask = 0;
  uint8_t data[kLineBytes] = {};
  std::vector<std::pair<int, uint8_t>> earlier;  // values of earlier beats, seen only in flight
  Cycle accepted = 0;
  Cycle done = kNever;
  bool failed = false;
  bool atom_seen = false;  // a system-scope atomic whose ATOM reached its home
  uint64_t atom_operand = 0;  // a system-scope atomic's operand and swap value, to pair it with its ATOM
  uint64_t atom_swap = 0;
  int refusal = 0;  // a system-scope atomic's SLVERR, once judged: 1 allowed, 2 not
};
using StorePtr = std::shared_ptr<StoreRec>;

// A change of the home image: a write of the bridge, a far atomic or the CPU
enum class HomeSource { kBridge, kAtomic, kCpu };

struct HomeChange {
  Cycle time = 0;
  uint64_t mask = 0;
  uint8_t data[kLineBytes] = {};
  HomeSource source = HomeSource::kBridge;
};

struct LineRec {
  std::vector<StorePtr> stores;
  std::vector<HomeChange> home;
  uint64_t cpu_mask = 0;
  uint8_t cpu_value[kLineBytes] = {};
  Cycle degraded[kLineBytes] = {};  // a write of the byte failed without landing
  std::bitset<256> ever[kLineBytes];  // every value the GPU stored to the byte
};

// A request that the home answered badly or not at all
enum class FaultKind { kErr, kPoison, kLost, kLate };

struct Fault {
  int link = 0;
  int op = 0;
  uint64_t line = 0;
  int ctx = 0;
  FaultKind kind = FaultKind::kErr;
  Cycle arrived = 0;
  Cycle answered = kNever;
  uint64_t operand = 0;  // of an ATOM, to tell it from other far atomics of its line
};

// A writeback or far atomic that failed, which can excuse the refusal of
// exactly one system-scope atomic
struct FenceFault {
  Fault fault;
  bool claimed = false;
};

// A write seen at a home, for the release drain rule
struct WriteSeen {
  int link = 0;
  int tag = 0;
  int ctx = 0;
  uint64_t line = 0;
  Cycle arrived = 0;
  bool timely = true;  // answered by the home before any timeout
};

struct SopTxn;

// Release state captured at acceptance
struct ReleaseSnap {
  std::vector<int> contexts;
  std::vector<StorePtr> obligations;
  Cycle previous_accept = 0;
  // Per context, the open release this one may have joined (serial 0 for
  // none), the acceptance of that release and the start of its window
  struct JoinCandidate {
    uint64_t serial;
    Cycle accepted;
    Cycle from;
  };
  std::vector<JoinCandidate> joins;
  // A REL whose contexts had nothing dirty and nothing in flight, judged only
  // while the model's judge_empty_releases is set
  bool empty = false;
};

struct Figures {
  uint64_t loads_checked = 0;
  uint64_t bytes_checked = 0;
  uint64_t releases_checked = 0;
  uint64_t obligation_bytes = 0;
  uint64_t excused_bytes = 0;
  uint64_t error_responses_allowed = 0;
  uint64_t range_failures_owed = 0;  // failed writes an INV_RANGE had to report
};

class Model {
 public:
  explicit Model(Env& env);

  // Reset of the bridge
  void bridge_reset(Cycle time);

  // GPU port events
  void txn_accepted(AxiTxn& txn);
  void read_beat(AxiTxn& txn, int beat);
  void write_done(AxiTxn& txn);
  void atomic_old_value(AxiTxn& txn);

  // Scope operations
  void sop_accepted(SopTxn& op);
  void sop_completed(SopTxn& op);
  // An INV_RANGE command's record. `prompt` when it left the command queue
  // within a few cycles of its doorbell.
  void range_completed(const SopTxn& op, bool prompt);

  // Home events
  void home_changed(int link, uint64_t line, uint64_t mask, const uint8_t* data, HomeSource source);
  void write_arrived(int link, const LinkMsg& msg, bool applied, bool timely);
  void write_answered(int link, int tag);
  void fault(const Fault& fault);
  void atom_applied(int link, const LinkMsg& msg, uint64_t old_value);

  uint64_t timeout_cycles() const { return timeout_cycles_; }
  void set_timeout_cycles(uint64_t cycles);
  // Smallest T in effect at any time from `from` to `to`
  uint64_t timeout_floor(Cycle from, Cycle to) const;
  // Host window of the HOST_* registers, in 4 KiB pages
  uint64_t host_first_page = 0;
  uint64_t host_last_page = (uint64_t{1} << 36) - 1;
  uint64_t timeout_max() const { return timeout_cycles_ + timeout_cycles_ / 4 + 16; }
  Figures figures;
  uint64_t debug_line = ~uint64_t{0};  // +debug_line=HEX prints every event of one line
  // Judge at each release's acceptance whether the 24-cycle bound of an empty
  // release applies to it (ReleaseSnap::empty)
  bool judge_empty_releases = false;

  // Expected response of a request from its fields alone
  int static_response(const AxiTxn& txn) const;

  // The test keeps releases, evictions, write-throughs and range
  // invalidations off this line, so every write of it is the writeback of a
  // system-scope atomic, and each failed one must refuse exactly one atomic
  void expect_marked_writebacks(uint64_t line) { marked_lines_.insert(line); }
  // Once every atomic of the marked lines has returned
  void check_fences();
  struct FenceFigures {
    uint64_t refused = 0;
    uint64_t by_writeback = 0;
    uint64_t by_atom = 0;
    uint64_t by_expiry = 0;
    uint64_t failed_writebacks = 0;
  } fence_figures;

 private:
  LineRec& line_rec(uint64_t line);
  const LineRec* find_line(uint64_t line) const;
  uint8_t home_value_at(const LineRec& rec, uint64_t line, int offset, Cycle time) const;
  void home_values(const LineRec& rec, uint64_t line, int offset, Cycle from, Cycle to,
                   std::set<int>& values) const;
  bool store_values(const LineRec& rec, int offset, Cycle cutoff, Cycle window_end, Cycle inflight_from,
                    std::set<int>& values, bool& any_completed, const AxiTxn* exclude = nullptr) const;
  Cycle acquire_window_start(Cycle ar_time) const;
  bool read_error_allowed(uint64_t line, Cycle accepted, Cycle answered) const;
  bool far_atomic_error_allowed(uint64_t line, Cycle accepted, Cycle answered) const;
  bool far_atomic_refusal_allowed(const AxiTxn& txn, Cycle answered);
  bool far_atomic_may_expire(uint64_t line, Cycle accepted, Cycle answered) const;
  bool failed_write_stands(const LineRec& rec, int offset, Cycle accepted) const;
  bool line_poisoned(uint64_t line, Cycle accepted, Cycle answered) const;
  bool poison_cleared(uint64_t line, Cycle poisoned, Cycle accepted, Cycle answered) const;
  bool line_clean_at(const LineRec& rec, Cycle time, Cycle until) const;
  bool contexts_empty(uint32_t contexts) const;
  bool status_allowed(int status, Cycle after, Cycle before) const;
  bool failure_reported_after(Cycle time) const;
  bool unsent_writes_possible(int link = -1, Cycle before = kNever) const;
  Cycle blocked_since(uint64_t line, Cycle after) const;
  void check_fault_reports(const SopTxn& op);
  void prune(LineRec& rec);

  Env& env_;
  uint64_t timeout_cycles_ = kTimeoutReset;
  std::vector<std::pair<Cycle, uint64_t>> timeout_changes_;  // cycle of each TIMEOUT write and its T
  std::unordered_map<uint64_t, LineRec> lines_;
  uint64_t store_serial_ = 0;

  // Per-context release history
  Cycle watermark_[16] = {};
  std::vector<StorePtr> ctx_stores_[16];  // completed stores of each context, not yet discharged
  // Last release of each context: acceptance, start of its status window,
  // and whether it is still open to releases that join it
  struct LastRelease {
    Cycle accepted;
    Cycle from;
    uint64_t serial;
    bool all;
    bool open;
  };
  LastRelease last_release_[16] = {};
  struct Reported {
    Cycle completed;
    int status;
  };
  std::vector<Reported> reports_;
  struct PendingReport {
    int ctx;
    int severity;
    uint64_t line;
    Cycle fault_time;
    Cycle due_after;  // a release of ctx accepted after this must find it reported
  };
  std::vector<PendingReport> must_report_;
  // System releases accepted and not yet completed, by serial. Serials of
  // each source rise in acceptance order.
  struct OpenRelease {
    Cycle accepted;
    uint32_t contexts;
    int op;
    int tag;
    bool command;
  };
  std::map<uint64_t, OpenRelease> open_releases_;
  // Op, status and lines of every completed release, by serial
  struct ReleaseResult {
    int op;
    int status;
    int lines;
  };
  std::map<uint64_t, ReleaseResult> release_results_;

  // Acquires, as acceptance and completion times
  std::vector<std::pair<Cycle, Cycle>> acquires_;
  // Completed system-scope releases, for the lines they left clean
  struct DoneRelease {
    Cycle accepted;
    Cycle completed;
    uint32_t contexts;
  };
  std::vector<DoneRelease> done_releases_;
  Cycle reset_time_ = 0;

  std::vector<Fault> faults_;
  std::vector<FenceFault> fence_faults_;  // failed writes and ATOMs, by arrival
  std::set<uint64_t> marked_lines_;
  std::unordered_map<uint64_t, std::vector<size_t>> read_faults_;  // by line
  std::map<std::pair<int, int>, WriteSeen> open_writes_;  // by link and tag
  std::vector<Cycle> write_times_;

  struct AtomSeen {
    uint64_t line;
    int offset;
    int ctx;
    int op;
    int bytes;
    uint64_t operand;
    uint64_t swap;
    Cycle arrived;
    uint64_t old_value;
    bool used;
  };
  std::vector<AtomSeen> atoms_;

  // Loads of each line, for the timeout of a fill that later loads of the line joined
  struct LineRead {
    uint64_t serial;
    Cycle accepted;
    Cycle done;
  };
  std::unordered_map<uint64_t, std::vector<LineRead>> line_reads_;
};

}  // namespace tb
