// Scope-operation driver
#include "scope_port.h"

#include "env.h"

namespace tb {

ScopePort::ScopePort(Env& env) : env_(env) {}

int ScopePort::free_tag() {
  for (int attempt = 0; attempt < 256; ++attempt) {
    const int tag = (next_tag_ + attempt) & 0xFF;
    bool used = open_.count(tag) != 0;
    for (const SopPtr& queued : queue_)
      if (queued->op.tag == tag) used = true;
    if (!used) {
      next_tag_ = tag + 1;
      return tag;
    }
  }
  env_.error("scope port: all 256 tags are in use");
  return 0;
}

SopPtr ScopePort::push(const ScopeOp& op) {
  auto txn = std::make_shared<SopTxn>();
  txn->serial = ++serial_;
  txn->op = op;
  txn->op.tag = free_tag();
  txn->queued = env_.now;
  queue_.push_back(txn);
  return txn;
}

Cycle ScopePort::oldest_accept() const {
  Cycle oldest = kNever;
  for (const auto& entry : open_) oldest = std::min(oldest, entry.second->accepted);
  return oldest;
}

void ScopePort::bridge_reset() {
  for (const SopPtr& txn : queue_) txn->abandoned = true;
  for (const auto& entry : open_) entry.second->abandoned = true;
  queue_.clear();
  open_.clear();
  shown_ = false;
  held_ = false;
}

void ScopePort::drive(Pins& pins) {
  if (env_.in_reset()) {
    pins.sop.valid = false;
    pins.sop.cmpl_ready = false;
    return;
  }
  if (!shown_ && !queue_.empty() && env_.rng.chance(config.request_pct)) shown_ = true;
  pins.sop.valid = shown_;
  if (shown_)
    pins.sop.op = queue_.front()->op;
  else
    pins.sop.op.tag = static_cast<int>(env_.rng.below(256));
  cmpl_ready_ = env_.rng.chance(config.cmpl_ready_pct);
  pins.sop.cmpl_ready = cmpl_ready_;
}

void ScopePort::monitor(const Pins& pins) {
  const Cycle now = env_.now;
  const bool initialising = env_.in_reset() || now < env_.reset_released + kInitCycles;
  if (!env_.reset_settled()) return;
  if (initialising && pins.sop.ready) env_.error("scope port: ready raised before initialisation ended");
  if (env_.in_reset()) {
    if (pins.sop.cmpl_valid) env_.error("scope port: completion valid in reset");
    return;
  }

  if (held_) {
    const Cmpl& cmpl = pins.sop.cmpl;
    if (!pins.sop.cmpl_valid || cmpl.tag != last_cmpl_.tag || cmpl.status != last_cmpl_.status ||
        cmpl.lines != last_cmpl_.lines)
      env_.error("scope port: completion changed or dropped before its handshake (tag %d)", last_cmpl_.tag);
  }
  held_ = pins.sop.cmpl_valid && !cmpl_ready_;
  last_cmpl_ = pins.sop.cmpl;

  if (shown_ && pins.sop.ready) {
    SopPtr txn = queue_.front();
    queue_.pop_front();
    shown_ = false;
    txn->accepted = now;
    open_[txn->op.tag] = txn;
    env_.model.sop_accepted(*txn);
  }

  if (pins.sop.cmpl_valid && cmpl_ready_) {
    const Cmpl cmpl = pins.sop.cmpl;
    auto found = open_.find(cmpl.tag);
    if (found == open_.end()) {
      env_.error("scope port: completion with tag %d, and no operation of that tag is open", cmpl.tag);
      return;
    }
    SopPtr txn = found->second;
    open_.erase(found);
    txn->cmpl = cmpl;
    txn->completed = now;
    txn->done = true;
    env_.model.sop_completed(*txn);
    if (txn->on_done) txn->on_done(*txn);
  }
}

}  // namespace tb
