// Scope-operation driver and completion monitor
#pragma once

#include <deque>
#include <functional>
#include <map>
#include <memory>

#include "agent.h"
#include "ref_model.h"

namespace tb {

struct SopTxn {
  uint64_t serial = 0;
  ScopeOp op;
  Cycle queued = kNever;
  Cycle accepted = kNever;
  Cycle completed = kNever;
  Cmpl cmpl;
  bool done = false;
  bool abandoned = false;
  ReleaseSnap snap;
  bool command = false;  // from the command queue, whose records are seen only when popped
  std::function<void(SopTxn&)> on_done;

  bool is_release() const { return op.scope == kScopeSystem && (op.op == kSopRel || op.op == kSopRelAcq); }
  bool is_acquire() const { return op.scope == kScopeSystem && (op.op == kSopAcq || op.op == kSopRelAcq); }
};
using SopPtr = std::shared_ptr<SopTxn>;

struct ScopePortConfig {
  int request_pct = 100;
  int cmpl_ready_pct = 100;
};

class ScopePort : public Agent {
 public:
  explicit ScopePort(Env& env);

  void drive(Pins& pins) override;
  void monitor(const Pins& pins) override;
  void bridge_reset() override;

  SopPtr push(const ScopeOp& op);
  bool idle() const { return queue_.empty() && open_.empty(); }
  int open() const { return static_cast<int>(open_.size() + queue_.size()); }
  Cycle oldest_accept() const;

  ScopePortConfig config;

 private:
  int free_tag();

  Env& env_;
  std::deque<SopPtr> queue_;
  std::map<int, SopPtr> open_;  // by tag
  bool shown_ = false;
  bool cmpl_ready_ = false;
  bool held_ = false;
  Cmpl last_cmpl_;
  int next_tag_ = 0;
  uint64_t serial_ = 0;
};

}  // namespace tb
