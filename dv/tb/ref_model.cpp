// Reference model: what every load may return and what every release must leave at home
#include "ref_model.h"

#include <algorithm>
#include <cinttypes>
#include <cstdio>

#include "env.h"

namespace tb {

namespace {

int severity_of(FaultKind kind) {
  switch (kind) {
    case FaultKind::kErr:
      return kStatusLinkErr;
    case FaultKind::kPoison:
      return kStatusPoison;
    default:
      return kStatusTimeout;
  }
}

// Operand bytes of an atomic: a compare-swap carries twice the operand
int atomic_operand_bytes(const AxPins& ax, int op) {
  const int transfer = 1 << ax.size;
  return op == kAtomCas ? transfer / 2 : transfer;
}

uint64_t lanes_value(const uint8_t* bytes, int count) {
  uint64_t value = 0;
  for (int i = count - 1; i >= 0; --i) value = (value << 8) | bytes[i];
  return value;
}

}  // namespace

uint64_t atomic_result(int op, uint64_t old_value, uint64_t operand, uint64_t swap, int bytes) {
  const int bits = bytes * 8;
  const uint64_t mask = bits >= 64 ? ~uint64_t{0} : ((uint64_t{1} << bits) - 1);
  auto as_signed = [&](uint64_t value) {
    if (bits >= 64) return static_cast<int64_t>(value);
    const uint64_t sign = uint64_t{1} << (bits - 1);
    return static_cast<int64_t>((value ^ sign) - sign);
  };
  old_value &= mask;
  operand &= mask;
  switch (op) {
    case kAtomAdd:
      return (old_value + operand) & mask;
    case kAtomSmin:
      return as_signed(operand) < as_signed(old_value) ? operand : old_value;
    case kAtomSmax:
      return as_signed(operand) > as_signed(old_value) ? operand : old_value;
    case kAtomUmin:
      return operand < old_value ? operand : old_value;
    case kAtomUmax:
      return operand > old_value ? operand : old_value;
    case kAtomAnd:
      return old_value & operand;
    case kAtomOr:
      return old_value | operand;
    case kAtomXor:
      return old_value ^ operand;
    case kAtomXchg:
      return operand;
    case kAtomCas:
      return old_value == operand ? (swap & mask) : old_value;
    default:
      return old_value;
  }
}

Model::Model(Env& env) : env_(env) {}

LineRec& Model::line_rec(uint64_t line) { return lines_[line]; }

const LineRec* Model::find_line(uint64_t line) const {
  auto found = lines_.find(line);
  return found == lines_.end() ? nullptr : &found->second;
}

// TIMEOUT
void Model::set_timeout_cycles(uint64_t cycles) {
  timeout_cycles_ = cycles;
  timeout_changes_.push_back({env_.now, cycles});
}

uint64_t Model::timeout_floor(Cycle from, Cycle to) const {
  uint64_t floor = kTimeoutReset;
  for (const auto& change : timeout_changes_) {
    if (change.first > to) break;
    if (change.first <= from)
      floor = change.second;
    else
      floor = std::min(floor, change.second);
  }
  return floor;
}

// Reset
void Model::bridge_reset(Cycle time) {
  reset_time_ = time;
  for (auto& entry : lines_) {
    entry.second.stores.clear();
    std::fill(std::begin(entry.second.degraded), std::end(entry.second.degraded), 0);
  }
  for (int ctx = 0; ctx < 16; ++ctx) {
    watermark_[ctx] = time;
    last_release_[ctx] = {time, time, 0, false, false};
    ctx_stores_[ctx].clear();
  }
  must_report_.clear();
  open_releases_.clear();
  release_results_.clear();
  reports_.clear();
  acquires_.clear();
  done_releases_.clear();
  open_writes_.clear();
  atoms_.clear();
  fence_faults_.clear();
}

// Expected response
int Model::static_response(const AxiTxn& txn) const {
  const AxPins& ax = txn.ax;
  const int atom = txn.atom_op();
  // A legal burst stays in one 4 KiB page
  const uint64_t page = ax.addr >> 12;
  if (page < host_first_page || page > host_last_page) return kRespDecerr;
  if (txn.ctx() >= kContexts) return kRespSlverr;
  if (txn.scope() >= 2) return kRespSlverr;
  if (!txn.write && atom != 0) return kRespSlverr;
  if (ax.burst == 3) return kRespSlverr;
  if (txn.write && atom != 0) {
    if (atom > kAtomCas) return kRespSlverr;
    if (ax.len != 0 || ax.burst != kBurstIncr) return kRespSlverr;
    const bool size_ok = atom == kAtomCas ? (ax.size == 3 || ax.size == 4) : (ax.size == 2 || ax.size == 3);
    if (!size_ok) return kRespSlverr;
    const uint64_t transfer = uint64_t{1} << ax.size;
    if (ax.addr % transfer) return kRespSlverr;
    const int low = static_cast<int>(ax.addr % kBeatBytes);
    const uint32_t expected = static_cast<uint32_t>(((uint64_t{1} << transfer) - 1) << low);
    if (txn.wstrb.empty() || txn.wstrb[0] != expected) return kRespSlverr;
  }
  return kRespOkay;
}

// Home history
uint8_t Model::home_value_at(const LineRec& rec, uint64_t line, int offset, Cycle time) const {
  uint8_t value = initial_byte(line * kLineBytes + offset);
  for (const HomeChange& change : rec.home) {
    if (change.time > time) break;
    if ((change.mask >> offset) & 1) value = change.data[offset];
  }
  return value;
}

void Model::home_values(const LineRec& rec, uint64_t line, int offset, Cycle from, Cycle to,
                        std::set<int>& values) const {
  values.insert(home_value_at(rec, line, offset, from));
  for (const HomeChange& change : rec.home) {
    if (change.time <= from) continue;
    if (change.time > to) break;
    if ((change.mask >> offset) & 1) values.insert(change.data[offset]);
  }
}

// Values GPU stores allow for one byte: the newest stores completed before
// cutoff, none of which is older than another, and every store that may land
// between inflight_from and window_end.
bool Model::store_values(const LineRec& rec, int offset, Cycle cutoff, Cycle window_end, Cycle inflight_from,
                         std::set<int>& values, bool& any_completed, const AxiTxn* exclude) const {
  Cycle newest_accept = 0;
  any_completed = false;
  for (const StorePtr& store : rec.stores) {
    if (store->failed || !((store->mask >> offset) & 1)) continue;
    if (store->done < cutoff) {
      any_completed = true;
      newest_accept = std::max(newest_accept, store->accepted);
    }
  }
  bool wildcard = false;
  for (const StorePtr& store : rec.stores) {
    if (store->failed || !((store->mask >> offset) & 1)) continue;
    if (exclude && std::find(exclude->stores.begin(), exclude->stores.end(), store) != exclude->stores.end()) continue;
    bool counts = false;
    if (store->done < cutoff)
      counts = store->done >= newest_accept;
    else
      counts = store->accepted <= window_end && (store->done == kNever || store->done >= inflight_from);
    if (!counts) continue;
    if (!store->value_known)
      wildcard = true;
    else
      values.insert(store->data[offset]);
    if (store->done == kNever || store->done >= inflight_from)
      for (const auto& earlier : store->earlier)
        if (earlier.first == offset) values.insert(earlier.second);
  }
  return wildcard;
}

Cycle Model::acquire_window_start(Cycle ar_time) const {
  Cycle start = reset_time_;
  for (const auto& acquire : acquires_)
    if (acquire.second < ar_time) start = std::max(start, acquire.first);
  return start;
}

bool Model::read_error_allowed(uint64_t line, Cycle accepted, Cycle answered) const {
  // A read that waits in its link for a credit, a tracker or the same-line
  // rule may expire unsent. Its age starts when it reaches the link, which is
  // no earlier than its acceptance, so only a read outstanding for T or more,
  // or one that joined the fill of such a read
  if (answered >= accepted + timeout_floor(accepted, answered)) return true;
  auto reads = line_reads_.find(line);
  if (reads != line_reads_.end())
    for (const LineRead& read : reads->second)
      if (read.accepted <= accepted && (read.done == kNever || read.done + 2 >= accepted) &&
          answered >= read.accepted + timeout_floor(read.accepted, answered))
        return true;
  auto found = read_faults_.find(line);
  if (found != read_faults_.end()) {
    for (size_t index : found->second) {
      const Fault& fault = faults_[index];
      switch (fault.kind) {
        case FaultKind::kErr:
          if (fault.answered + 2 >= accepted && fault.answered <= answered) return true;
          break;
        case FaultKind::kPoison:
          // A poisoned fill leaves the line marked poisoned until it is
          // fetched again
          if (fault.answered <= answered && !poison_cleared(line, fault.answered, accepted, answered)) return true;
          break;
        case FaultKind::kLost:
          if (fault.arrived <= answered && accepted <= fault.arrived + timeout_max() + 64) return true;
          break;
        case FaultKind::kLate:
          if (fault.arrived <= answered && accepted <= fault.answered) return true;
          break;
      }
    }
  }
  // A read waits behind an unanswered write of a line with the same hash
  const uint32_t hash = line_hash(line);
  for (const Fault& fault : faults_) {
    if (fault.op == kMsgRd || line_hash(fault.line) != hash) continue;
    if (fault.op == kMsgAtom && fault.line == line && fault.answered + 2 >= accepted && fault.answered <= answered)
      return true;
    if (fault.kind == FaultKind::kLost && fault.arrived <= answered && fault.arrived > reset_time_) return true;
    if (fault.kind == FaultKind::kLate && fault.arrived <= answered && accepted <= fault.answered) return true;
  }
  return false;
}

// A device-scope atomic is refused only on a line marked poisoned. After a
// link error or timeout it fetches again.
bool Model::line_poisoned(uint64_t line, Cycle accepted, Cycle answered) const {
  auto found = read_faults_.find(line);
  if (found == read_faults_.end()) return false;
  for (size_t index : found->second) {
    const Fault& fault = faults_[index];
    if (fault.kind == FaultKind::kPoison && fault.arrived > reset_time_ && fault.answered <= answered &&
        !poison_cleared(line, fault.answered, accepted, answered))
      return true;
  }
  return false;
}

// A line marked poisoned stays marked until it leaves the cache or is fetched
// again. A load or atomic fetches it again once an acquire accepted after the
// poisoned fill has completed, provided no GPU byte of the line was dirty then
// or has been stored since. Dirty bytes stay valid through the acquire, so a
// dirty line keeps its mark.
bool Model::poison_cleared(uint64_t line, Cycle poisoned, Cycle accepted, Cycle answered) const {
  const LineRec* rec = find_line(line);
  for (const auto& acquire : acquires_) {
    if (acquire.first <= poisoned || acquire.second >= accepted) continue;
    if (!rec || line_clean_at(*rec, acquire.first, answered)) return true;
  }
  return false;
}

// Every device-scope store or atomic of the line accepted up to `until` was
// written back by a release of its context that completed before `time`
bool Model::line_clean_at(const LineRec& rec, Cycle time, Cycle until) const {
  for (const StorePtr& store : rec.stores) {
    if (store->failed || store->scope != kScopeDevice || store->accepted > until) continue;
    if (store->done == kNever || store->done >= time) return false;
    bool written = false;
    for (const DoneRelease& release : done_releases_)
      if (((release.contexts >> store->ctx) & 1) && release.accepted > store->done && release.completed < time)
        written = true;
    if (!written) return false;
  }
  return true;
}

// A far atomic is refused when the writeback of its line fails, expires or
// times out, and then no ATOM is sent
bool Model::far_atomic_error_allowed(uint64_t line, Cycle accepted, Cycle answered) const {
  if (read_error_allowed(line, accepted, answered)) return true;
  for (const Fault& fault : faults_) {
    if (fault.op == kMsgRd || fault.arrived <= reset_time_ || fault.arrived > answered) continue;
    // The writeback itself was refused
    if (fault.op == kMsgWr && fault.line == line && fault.arrived >= accepted &&
        (fault.kind == FaultKind::kErr || fault.kind == FaultKind::kPoison))
      return true;
    // Write trackers of the link held by late or lost answers, so that the
    // writeback expired before it was sent
    if (fault.link == home_link(line) && (fault.kind == FaultKind::kLost || fault.kind == FaultKind::kLate) &&
        fault.answered >= accepted)
      return true;
  }
  return false;
}

// A write of the byte failed without landing, and no store that completed
// before the request was accepted rewrote the byte after it
bool Model::failed_write_stands(const LineRec& rec, int offset, Cycle accepted) const {
  if (!rec.degraded[offset]) return false;
  for (const StorePtr& store : rec.stores)
    if (!store->failed && store->done < accepted && store->accepted > rec.degraded[offset] &&
        ((store->mask >> offset) & 1))
      return false;
  return true;
}

// A far atomic may have expired in its link, or its writeback there, which
// is aged from no earlier than the atomic's acceptance
bool Model::far_atomic_may_expire(uint64_t line, Cycle accepted, Cycle answered) const {
  return answered >= accepted + timeout_floor(accepted, answered) || line_poisoned(line, accepted, answered);
}

// Each failed writeback or ATOM refuses one atomic of its line. The refusal
// takes its own ATOM's error if there is one (the ATOM names its operand),
// and else the oldest failed write of the line that arrived while it was
// outstanding and that no other refusal took.
bool Model::far_atomic_refusal_allowed(const AxiTxn& txn, Cycle answered) {
  StoreRec* store = txn.stores.empty() ? nullptr : txn.stores.front().get();
  if (store && store->refusal) return store->refusal == 1;
  const uint64_t line = txn.ax.addr >> 6;
  // Oldest unclaimed failure of the given kind that arrived while the atomic
  // was outstanding
  auto first_unclaimed = [&](int op) -> FenceFault* {
    for (FenceFault& item : fence_faults_) {
      const Fault& fault = item.fault;
      if (item.claimed || fault.op != op || fault.line != line || fault.arrived < txn.accepted ||
          fault.arrived > answered)
        continue;
      if (op == kMsgAtom && store && (fault.ctx != store->ctx || fault.operand != store->atom_operand)) continue;
      return &item;
    }
    return nullptr;
  };
  FenceFault* claim = first_unclaimed(kMsgAtom);
  if (!claim) claim = first_unclaimed(kMsgWr);
  bool allowed = true;
  ++fence_figures.refused;
  if (claim) {
    claim->claimed = true;
    ++(claim->fault.op == kMsgAtom ? fence_figures.by_atom : fence_figures.by_writeback);
  } else if (far_atomic_may_expire(line, txn.accepted, answered)) {
    ++fence_figures.by_expiry;
  } else if (marked_lines_.count(line)) {
    allowed = false;
  } else {
    allowed = far_atomic_error_allowed(line, txn.accepted, answered);
  }
  if (line == debug_line)
    env_.note("debug: port %d atomic id %d refused, %s", txn.port, txn.ax.id,
              claim ? (claim->fault.op == kMsgAtom ? "its ATOM failed" : "a writeback of the line failed")
                    : allowed ? "it may have expired" : "with no failure to explain it");
  if (store) store->refusal = allowed ? 1 : 2;
  return allowed;
}

void Model::check_fences() {
  int reported = 0;
  for (const FenceFault& item : fence_faults_) {
    const Fault& fault = item.fault;
    if (fault.op != kMsgWr || !marked_lines_.count(fault.line) || fault.arrived <= reset_time_) continue;
    ++fence_figures.failed_writebacks;
    // An answer past T may still reach the link before the write expires,
    // and then ends it with its own status, so its atomic may go either way
    if (item.claimed || fault.kind == FaultKind::kLate) continue;
    if (reported++ < 4)
      env_.error("link %d: the writeback of line %#" PRIx64 " that arrived at %" PRIu64 " failed (%s), and no "
                 "system-scope atomic of the line was refused for it, so its far atomic was sent",
                 fault.link, fault.line, fault.arrived,
                 fault.kind == FaultKind::kErr ? "ERR" : fault.kind == FaultKind::kPoison ? "POISON" : "no answer");
  }
  std::printf("fences: %" PRIu64 " refusals, %" PRIu64 " by a failed writeback, %" PRIu64 " by a failed ATOM, %" PRIu64
              " by a possible expiry, %" PRIu64 " failed writebacks of the watched lines\n",
              fence_figures.refused, fence_figures.by_writeback, fence_figures.by_atom, fence_figures.by_expiry,
              fence_figures.failed_writebacks);
}

// GPU port events
void Model::txn_accepted(AxiTxn& txn) {
  if (!txn.write) {
    uint64_t previous = ~uint64_t{0};
    for (int beat = 0; beat <= txn.ax.len; ++beat) {
      const uint64_t line = beat_lanes(txn.ax, beat).addr >> 6;
      if (line == previous) continue;
      previous = line;
      std::vector<LineRead>& reads = line_reads_[line];
      if (reads.size() > 64)
        reads.erase(std::remove_if(reads.begin(), reads.end(),
                                   [&](const LineRead& read) {
                                     return read.done != kNever && read.done + 2 * timeout_max() < env_.now;
                                   }),
                    reads.end());
      reads.push_back({txn.serial, env_.now, kNever});
    }
    return;
  }
  if (static_response(txn) != kRespOkay) return;
  if (txn.is_atomic()) {
    const int bytes = atomic_operand_bytes(txn.ax, txn.atom_op());
    auto store = std::make_shared<StoreRec>();
    store->serial = ++store_serial_;
    store->ctx = txn.ctx();
    store->scope = txn.scope();
    store->atomic = true;
    store->value_known = false;
    store->line = txn.ax.addr >> 6;
    store->mask = ((bytes >= 64) ? ~uint64_t{0} : ((uint64_t{1} << bytes) - 1)) << (txn.ax.addr & 63);
    store->accepted = env_.now;
    const int lane = static_cast<int>(txn.ax.addr % kBeatBytes);
    store->atom_operand = lanes_value(txn.wdata.data() + lane, bytes);
    store->atom_swap = txn.atom_op() == kAtomCas ? lanes_value(txn.wdata.data() + lane + bytes, bytes) : 0;
    LineRec& rec = line_rec(store->line);
    rec.cpu_mask &= ~store->mask;
    rec.stores.push_back(store);
    txn.stores.push_back(store);
    if (store->line == debug_line)
      env_.note("debug: port %d atomic id %d op %d ctx %d scope %d accepted, mask %016" PRIx64, txn.port, txn.ax.id,
                txn.atom_op(), txn.ctx(), txn.scope(), store->mask);
    return;
  }
  for (const auto& entry : txn.lines) {
    if (entry.first == debug_line) {
      std::string bytes;
      for (int offset = 0; offset < kLineBytes; ++offset) {
        char item[4];
        std::snprintf(item, sizeof item, (entry.second.mask >> offset) & 1 ? "%02x" : "..", entry.second.data[offset]);
        bytes += item;
      }
      env_.note("debug: store data %s", bytes.c_str());
    }
    if (entry.first == debug_line)
      env_.note("debug: port %d store id %d ctx %d scope %d accepted, mask %016" PRIx64
                " (addr %#" PRIx64 " len %d size %d burst %d)",
                txn.port, txn.ax.id, txn.ctx(), txn.scope(), entry.second.mask, txn.ax.addr, txn.ax.len, txn.ax.size,
                txn.ax.burst);
    if (!entry.second.mask) continue;
    auto store = std::make_shared<StoreRec>();
    store->serial = ++store_serial_;
    store->ctx = txn.ctx();
    store->scope = txn.scope();
    store->line = entry.first;
    store->mask = entry.second.mask;
    std::copy(std::begin(entry.second.data), std::end(entry.second.data), store->data);
    store->earlier = entry.second.earlier;
    store->accepted = env_.now;
    LineRec& rec = line_rec(entry.first);
    rec.cpu_mask &= ~store->mask;
    for (int offset = 0; offset < kLineBytes; ++offset)
      if ((store->mask >> offset) & 1) rec.ever[offset].set(store->data[offset]);
    for (const auto& earlier : store->earlier) rec.ever[earlier.first].set(earlier.second);
    rec.stores.push_back(store);
    txn.stores.push_back(store);
  }
}

void Model::read_beat(AxiTxn& txn, int beat) {
  const ReadBeat& rbeat = txn.beats[beat];
  if (beat == txn.ax.len)
    for (int each = 0; each <= txn.ax.len; ++each) {
      auto reads = line_reads_.find(beat_lanes(txn.ax, each).addr >> 6);
      if (reads == line_reads_.end()) continue;
      for (LineRead& read : reads->second)
        if (read.serial == txn.serial) read.done = env_.now;
    }
  const BeatLanes lanes = beat_lanes(txn.ax, beat);
  const uint64_t base = lanes.addr & ~uint64_t{kBeatBytes - 1};
  if ((base >> 6) == debug_line)
    env_.note("debug: port %d load id %d beat %d (AR at %" PRIu64 ") resp %d", txn.port, txn.ax.id, beat, txn.accepted,
              rbeat.resp);
  const int expected = static_response(txn);
  const bool system = txn.scope() == kScopeSystem;
  const Cycle window_start = system ? txn.accepted : acquire_window_start(txn.accepted);
  ++figures.loads_checked;

  uint64_t checked_line = ~uint64_t{0};
  bool line_ok = false;
  int reported = 0;
  for (int lane = lanes.low; lane <= lanes.high; ++lane) {
    const uint64_t addr = base + lane;
    const uint64_t line = addr >> 6;
    const int offset = static_cast<int>(addr & 63);
    if (line != checked_line) {
      checked_line = line;
      line_ok = false;
      if (expected != kRespOkay) {
        if (rbeat.resp != expected)
          env_.error("port %d read id %d addr %#" PRIx64 " beat %d: response %d, expected %d", txn.port, txn.ax.id,
                     txn.ax.addr, beat, rbeat.resp, expected);
      } else if (rbeat.resp == kRespOkay) {
        line_ok = true;
      } else if (rbeat.resp == kRespSlverr && read_error_allowed(line, txn.accepted, rbeat.time)) {
        ++figures.error_responses_allowed;
      } else {
        env_.error("port %d read id %d addr %#" PRIx64 " beat %d line %#" PRIx64 ": response %d, expected OKAY",
                   txn.port, txn.ax.id, txn.ax.addr, beat, line, rbeat.resp);
      }
    }
    if (!line_ok) continue;

    std::set<int> allowed;
    bool any_completed = false;
    bool wildcard = false;
    const LineRec* rec = find_line(line);
    static const LineRec empty;
    if (!rec) rec = &empty;
    wildcard = store_values(*rec, offset, txn.accepted, rbeat.time, txn.accepted, allowed, any_completed);
    bool use_home = !any_completed || failed_write_stands(*rec, offset, txn.accepted);
    // A write of the byte may have expired unsent in a link held up by lost or
    // late answers, before the cache gave the byte up, and the release that
    // reports it may still be to come. Such a write aged T in its queue after
    // the store whose value it carried was accepted.
    if (!use_home && unsent_writes_possible(home_link(line), rbeat.time)) {
      Cycle newest = 0;
      Cycle earliest = kNever;
      for (const StorePtr& store : rec->stores)
        if (!store->failed && ((store->mask >> offset) & 1) && store->done < txn.accepted)
          newest = std::max(newest, store->accepted);
      for (const StorePtr& store : rec->stores)
        if (!store->failed && ((store->mask >> offset) & 1) && store->done < txn.accepted && store->done >= newest)
          earliest = std::min(earliest, store->accepted);
      if (earliest == kNever || rbeat.time >= earliest + timeout_floor(earliest, rbeat.time)) use_home = true;
    }
    if (use_home) home_values(*rec, line, offset, window_start, rbeat.time, allowed);
    ++figures.bytes_checked;
    const uint8_t seen = rbeat.data[lane];
    if (wildcard || allowed.count(seen)) continue;
    if (reported++ < 4) {
      std::string text;
      for (int value : allowed) {
        char item[8];
        std::snprintf(item, sizeof item, " %02x", value);
        text += item;
      }
      env_.error("port %d %s load id %d addr %#" PRIx64 " (AR at %" PRIu64 ") byte %#" PRIx64 ": got %02x, allowed%s",
                 txn.port, system ? "system" : "device", txn.ax.id, txn.ax.addr, txn.accepted, addr, seen,
                 text.c_str());
    }
  }
}

void Model::atomic_old_value(AxiTxn& txn) {
  const ReadBeat& rbeat = txn.beats[0];
  const int expected = static_response(txn);
  const uint64_t line = txn.ax.addr >> 6;
  const int offset = static_cast<int>(txn.ax.addr & 63);
  const int bytes = atomic_operand_bytes(txn.ax, txn.atom_op());
  const int lane = static_cast<int>(txn.ax.addr % kBeatBytes);
  if (expected != kRespOkay) {
    if (rbeat.resp != expected)
      env_.error("port %d atomic id %d addr %#" PRIx64 ": R response %d, expected %d", txn.port, txn.ax.id,
                 txn.ax.addr, rbeat.resp, expected);
    return;
  }
  if (rbeat.resp != kRespOkay) {
    const bool allowed = txn.scope() == kScopeSystem ? far_atomic_refusal_allowed(txn, rbeat.time)
                                                      : line_poisoned(line, txn.accepted, rbeat.time);
    if (!allowed)
      env_.error("port %d atomic id %d addr %#" PRIx64 ": R response %d, expected OKAY", txn.port, txn.ax.id,
                 txn.ax.addr, rbeat.resp);
    for (const StorePtr& store : txn.stores) store->failed = true;
    return;
  }
  const uint64_t old_value = lanes_value(rbeat.data + lane, bytes);
  txn.atom_old = old_value;
  txn.atom_old_seen = true;
  if (line == debug_line)
    env_.note("debug: port %d atomic id %d old value %#" PRIx64 " (R %d)", txn.port, txn.ax.id, old_value, rbeat.resp);

  // The old value must be a value the location could hold
  LineRec& rec = line_rec(line);
  for (int index = 0; index < bytes; ++index) {
    std::set<int> allowed;
    bool any_completed = false;
    const bool wildcard =
        store_values(rec, offset + index, txn.accepted, rbeat.time, txn.accepted, allowed, any_completed, &txn);
    // A write of the byte that failed without landing may have taken the
    // only copy, as for a load
    const bool use_home = !any_completed || failed_write_stands(rec, offset + index, txn.accepted);
    if (use_home) home_values(rec, line, offset + index, acquire_window_start(txn.accepted), rbeat.time, allowed);
    const uint8_t seen = rbeat.data[lane + index];
    if (!wildcard && !allowed.count(seen))
      env_.error("port %d atomic id %d addr %#" PRIx64 ": old byte %d is %02x, not a value the location held",
                 txn.port, txn.ax.id, txn.ax.addr, index, seen);
  }
  if (txn.scope() == kScopeSystem) {
    // Far atomics to one location may return in another order than they
    // reached home (different IDs, or one held behind an earlier response of
    // its ID), so we pair the R with an unclaimed ATOM of the same operation
    // that arrived while it was outstanding. ATOMs that agree in every field
    // cannot be told apart, so any of them with the returned old value will do.
    const uint8_t* wbeat = txn.wdata.data();
    const uint64_t operand = lanes_value(wbeat + lane, bytes);
    const uint64_t swap = txn.atom_op() == kAtomCas ? lanes_value(wbeat + lane + bytes, bytes) : 0;
    AtomSeen* candidate = nullptr;
    AtomSeen* matched = nullptr;
    for (AtomSeen& seen : atoms_) {
      if (seen.used || seen.line != line || seen.offset != offset || seen.ctx != txn.ctx() ||
          seen.op != txn.atom_op() || seen.bytes != bytes || seen.operand != operand || seen.swap != swap ||
          seen.arrived < txn.accepted || seen.arrived > rbeat.time)
        continue;
      if (!candidate) candidate = &seen;
      if (seen.old_value == old_value) {
        matched = &seen;
        break;
      }
    }
    if (matched) {
      matched->used = true;
    } else if (candidate) {
      candidate->used = true;
      env_.error("port %d far atomic addr %#" PRIx64 ": old value %#" PRIx64 ", the home held %#" PRIx64, txn.port,
                 txn.ax.addr, old_value, candidate->old_value);
    } else {
      env_.error("port %d system-scope atomic addr %#" PRIx64 " returned without an ATOM at its home", txn.port,
                 txn.ax.addr);
    }

    // Its ATOM may have been credited on arrival to another outstanding
    // atomic with the same fields. That one takes the credit back here, or it
    // would find no atomic waiting when its own ATOM arrives.
    for (const StorePtr& store : txn.stores) {
      if (store->atom_seen) continue;
      for (const StorePtr& other : rec.stores)
        if (other != store && other->atomic && other->scope == kScopeSystem && other->atom_seen &&
            !other->value_known && other->ctx == store->ctx && other->mask == store->mask &&
            other->atom_operand == store->atom_operand && other->atom_swap == store->atom_swap) {
          other->atom_seen = false;
          store->atom_seen = true;
          break;
        }
    }
  }

  // Result of the operation, now that the old value is known
  const uint8_t* wbeat = txn.wdata.data();
  const uint64_t operand = lanes_value(wbeat + lane, bytes);
  const uint64_t swap = txn.atom_op() == kAtomCas ? lanes_value(wbeat + lane + bytes, bytes) : 0;
  const uint64_t result = atomic_result(txn.atom_op(), old_value, operand, swap, bytes);
  for (const StorePtr& store : txn.stores) {
    for (int index = 0; index < bytes; ++index) {
      store->data[offset + index] = static_cast<uint8_t>(result >> (8 * index));
      rec.ever[offset + index].set(store->data[offset + index]);
    }
    store->value_known = true;
  }
}

void Model::write_done(AxiTxn& txn) {
  for (const StorePtr& store : txn.stores)
    if (store->line == debug_line)
      env_.note("debug: port %d store id %d ctx %d B %d", txn.port, txn.ax.id, txn.ctx(), txn.bresp);
  const int expected = static_response(txn);
  bool allowed = txn.bresp == expected;
  if (!allowed && expected == kRespOkay && txn.is_atomic() && txn.bresp == kRespSlverr)
    allowed = txn.scope() == kScopeSystem ? far_atomic_refusal_allowed(txn, env_.now)
                                          : line_poisoned(txn.ax.addr >> 6, txn.accepted, env_.now);
  if (!allowed)
    env_.error("port %d write id %d addr %#" PRIx64 " len %d user %#x: B response %d, expected %d", txn.port,
               txn.ax.id, txn.ax.addr, txn.ax.len, txn.ax.user, txn.bresp, expected);
  if (txn.is_atomic() && expected == kRespOkay && txn.bresp == kRespOkay && !txn.atom_old_seen)
    env_.error("port %d atomic id %d: B without its R", txn.port, txn.ax.id);
  for (const StorePtr& store : txn.stores) {
    store->done = env_.now;
    if (txn.bresp != kRespOkay) store->failed = true;
    if (!store->failed) ctx_stores_[store->ctx & 15].push_back(store);
  }
  for (const StorePtr& store : txn.stores) prune(line_rec(store->line));
}

// Scope operations
void Model::sop_accepted(SopTxn& op) {
  if (debug_line != ~uint64_t{0})
    env_.note("debug: scope op %d ctx %d all %d scope %d tag %d accepted", op.op.op, op.op.ctx, op.op.all, op.op.scope,
              op.op.tag);
  if (!op.is_release()) return;
  // A context at or above the build's count is taken as all contexts
  if (op.op.ctx >= kContexts) op.op.all = true;
  ReleaseSnap& snap = op.snap;
  // A release that may have joined a queued release of the same kind reports
  // that group's status, so its window opens where the group's does
  snap.previous_accept = kNever;
  for (int ctx = 0; ctx < kContexts; ++ctx) {
    if (!op.op.all && ctx != op.op.ctx) continue;
    const LastRelease& last = last_release_[ctx];
    Cycle from = last.accepted;
    const bool may_join = last.open && last.all == op.op.all && last.from < last.accepted;
    if (may_join) from = last.from;
    snap.joins.push_back({may_join ? last.serial : 0, last.accepted, from});
    snap.previous_accept = std::min(snap.previous_accept, from);
  }
  if (snap.previous_accept == kNever) snap.previous_accept = reset_time_;
  for (int ctx = 0; ctx < kContexts; ++ctx) {
    if (!op.op.all && ctx != op.op.ctx) continue;
    snap.contexts.push_back(ctx);
    last_release_[ctx] = {env_.now, snap.previous_accept, op.serial, op.op.all, true};
    for (const StorePtr& store : ctx_stores_[ctx])
      if (!store->failed && store->done >= watermark_[ctx] && store->done < env_.now)
        snap.obligations.push_back(store);
  }
  uint32_t contexts = 0;
  for (int ctx : snap.contexts) contexts |= uint32_t{1} << ctx;
  if (judge_empty_releases && op.op.op == kSopRel) snap.empty = contexts_empty(contexts);
  open_releases_[op.serial] = {env_.now, contexts, op.op.op, op.op.tag, op.command};
}

// Nothing dirty and nothing in flight for the contexts, by the interface
// specification's definition. A store counts as dirty from its acceptance
// until a release of its context accepted after its response has completed,
// and a line that two contexts hold undischarged stores of is shared, so it is
// dirty for every context. Open releases of the contexts, REL_ACQ and release
// of all contexts included, and unanswered writes of them are in flight.
bool Model::contexts_empty(uint32_t contexts) const {
  auto covered = [contexts](int ctx) { return ((contexts >> (ctx & 15)) & 1) != 0; };
  for (const auto& entry : open_releases_)
    if (entry.second.contexts & contexts) return false;
  for (const auto& entry : open_writes_)
    if (covered(entry.second.ctx) && entry.second.arrived > reset_time_) return false;
  for (const auto& entry : lines_) {
    uint32_t holders = 0;
    for (const StorePtr& store : entry.second.stores) {
      if (store->failed) continue;
      if (store->done != kNever && store->done < watermark_[store->ctx & 15]) continue;
      holders |= uint32_t{1} << (store->ctx & 15);
    }
    if (holders & contexts) return false;
    if (holders & (holders - 1)) return false;
  }
  return true;
}

void Model::sop_completed(SopTxn& op) {
  const Cmpl& cmpl = op.cmpl;
  if (debug_line != ~uint64_t{0})
    env_.note("debug: scope op %d ctx %d tag %d completed, status %d lines %d", op.op.op, op.op.ctx, cmpl.tag,
              cmpl.status, cmpl.lines);
  const bool device_or_range = op.op.scope != kScopeSystem || op.op.op == kSopInvRange;
  if (device_or_range) {
    if (cmpl.status != kStatusOk || cmpl.lines != 0)
      env_.error("scope op %d scope %d tag %d: status %d lines %d, expected ok and 0", op.op.op, op.op.scope,
                 cmpl.tag, cmpl.status, cmpl.lines);
    return;
  }
  if (op.is_acquire()) acquires_.push_back({op.accepted, op.completed});
  if (!op.is_release()) {
    if (cmpl.status != kStatusOk || cmpl.lines != 0)
      env_.error("acquire tag %d: status %d lines %d, expected ok and 0", cmpl.tag, cmpl.status, cmpl.lines);
    return;
  }
  ++figures.releases_checked;
  const ReleaseSnap& snap = op.snap;
  uint32_t released = 0;
  for (int ctx : snap.contexts) released |= uint32_t{1} << ctx;
  done_releases_.push_back({op.accepted, env_.now, released});
  for (LastRelease& last : last_release_)
    if (last.serial == op.serial) last.open = false;
  const char* name = op.op.op == kSopRelAcq ? "REL_ACQ" : "release";

  // Order within a context: a release never completes ahead of an earlier
  // release of any of its contexts, REL_ACQ and context ALL included. We judge
  // each source alone. A command's acceptance and posting are seen only as
  // its doorbell and its record's pop, which order commands among themselves
  // (both queues are FIFOs) but not against the scope-operation port.
  const auto self = open_releases_.find(op.serial);
  if (self != open_releases_.end()) {
    for (const auto& entry : open_releases_) {
      if (entry.first >= op.serial) break;
      const OpenRelease& earlier = entry.second;
      if (earlier.command != op.command || !(earlier.contexts & self->second.contexts)) continue;
      env_.error("%s of ctx %d%s tag %d completed ahead of %s tag %d (accepted %" PRIu64 "), an earlier release of "
                 "its contexts",
                 name, op.op.ctx, op.op.all ? " (all)" : "", cmpl.tag, earlier.op == kSopRelAcq ? "REL_ACQ" : "release",
                 earlier.tag, earlier.accepted);
    }
    open_releases_.erase(self);
  }

  // Status. Releases that joined one pass complete with its lines, and two
  // plain releases of one pass also with the same status (a REL_ACQ completes
  // later, after its acquire, and may add a shared failure that came in
  // between). A release whose candidate completed with other figures did not
  // join it, and its window opens at that release's acceptance.
  release_results_[op.serial] = {op.op.op, cmpl.status, cmpl.lines};
  Cycle status_from = kNever;
  for (const ReleaseSnap::JoinCandidate& join : snap.joins) {
    const auto result = release_results_.find(join.serial);
    bool joined = join.serial != 0;
    if (joined && result != release_results_.end()) {
      const ReleaseResult& other = result->second;
      const bool plain = other.op == kSopRel && op.op.op == kSopRel;
      joined = other.lines == cmpl.lines && (!plain || other.status == cmpl.status);
    }
    status_from = std::min(status_from, joined ? join.from : join.accepted);
  }
  if (status_from == kNever) status_from = snap.previous_accept;
  if (cmpl.status != kStatusOk && !status_allowed(cmpl.status, status_from, env_.now))
    env_.error("%s of ctx %d%s tag %d: status %d, and no write failed that way since the previous release", name,
               op.op.ctx, op.op.all ? " (all)" : "", cmpl.tag, cmpl.status);

  // Every byte the contexts dirtied before acceptance is at home
  for (const StorePtr& store : snap.obligations) {
    LineRec& rec = line_rec(store->line);
    const int link = home_link(store->line);
    for (int offset = 0; offset < kLineBytes; ++offset) {
      if (!((store->mask >> offset) & 1)) continue;
      ++figures.obligation_bytes;
      // The store itself or any store to the byte that is not older than it.
      // A newer store of another context may already have gone home by a
      // release of a shared line.
      std::set<int> allowed;
      bool wildcard = false;
      Cycle earliest = store->accepted;
      for (const StorePtr& other : rec.stores) {
        if (other->failed || !((other->mask >> offset) & 1)) continue;
        if (other->done < store->accepted || other->accepted > env_.now) continue;
        earliest = std::min(earliest, other->accepted);
        if (!other->value_known)
          wildcard = true;
        else
          allowed.insert(other->data[offset]);
        for (const auto& earlier : other->earlier)
          if (earlier.first == offset && other != store) allowed.insert(earlier.second);
      }
      const uint64_t addr = store->line * kLineBytes + offset;
      const uint8_t held = env_.home[link]->read_byte(addr);
      if (wildcard || allowed.count(held)) continue;
      // A write of the byte that failed at home, reported by this release or
      // an earlier one
      const bool failed_write = rec.degraded[offset] >= store->accepted;
      if (failed_write && (cmpl.status != kStatusOk || failure_reported_after(rec.degraded[offset]))) {
        ++figures.excused_bytes;
        continue;
      }
      // Writes of a line held behind a lost or late answer expire unsent
      const Cycle blocked = blocked_since(store->line, store->accepted);
      if (blocked != kNever && (cmpl.status != kStatusOk || failure_reported_after(blocked))) {
        ++figures.excused_bytes;
        rec.degraded[offset] = std::max(rec.degraded[offset], blocked);
        continue;
      }
      // So do writes queued behind other requests of a link held up that way,
      // and the release that drains them reports a timeout, this one or an
      // earlier one. Such a write aged T in its queue after the store whose
      // value it carried was accepted.
      if (unsent_writes_possible(link, env_.now) &&
          env_.now >= earliest + timeout_floor(earliest, env_.now) &&
          (cmpl.status == kStatusTimeout || failure_reported_after(store->accepted))) {
        ++figures.excused_bytes;
        rec.degraded[offset] = std::max(rec.degraded[offset], store->accepted);
        continue;
      }
      std::string text;
      for (int value : allowed) {
        char item[8];
        std::snprintf(item, sizeof item, " %02x", value);
        text += item;
      }
      env_.error("%s of ctx %d tag %d (accepted %" PRIu64 "): home byte %#" PRIx64
                 " holds %02x, expected one of%s (store of ctx %d, B at %" PRIu64 ")",
                 name, op.op.ctx, cmpl.tag, op.accepted, addr, held, text.c_str(), store->ctx, store->done);
      break;
    }
  }

  // Every write of the contexts sent before acceptance was answered first
  for (const auto& entry : open_writes_) {
    const WriteSeen& write = entry.second;
    if (!write.timely || write.arrived >= op.accepted || write.arrived <= reset_time_) continue;
    const bool covered = op.op.all || write.ctx == op.op.ctx;
    if (covered && cmpl.status == kStatusOk)
      env_.error("%s of ctx %d tag %d completed while write tag %d of ctx %d line %#" PRIx64
                 " (sent at %" PRIu64 ") was unanswered",
                 name, op.op.ctx, cmpl.tag, write.tag, write.ctx, write.line, write.arrived);
  }

  // Lines is at most the writes sent while the release ran
  const auto first = std::lower_bound(write_times_.begin(), write_times_.end(), op.accepted);
  const uint64_t sent = static_cast<uint64_t>(write_times_.end() - first);
  if (static_cast<uint64_t>(cmpl.lines) > sent && !unsent_writes_possible())
    env_.error("%s of ctx %d tag %d: lines %d, but only %" PRIu64 " writes were sent while it ran", name, op.op.ctx,
               cmpl.tag, cmpl.lines, sent);

  // Bytes of the CPU are untouched
  for (const auto& entry : lines_) {
    const LineRec& rec = entry.second;
    if (!rec.cpu_mask) continue;
    const int link = home_link(entry.first);
    for (int offset = 0; offset < kLineBytes; ++offset) {
      if (!((rec.cpu_mask >> offset) & 1)) continue;
      const uint8_t held = env_.home[link]->read_byte(entry.first * kLineBytes + offset);
      if (held != rec.cpu_value[offset]) {
        env_.error("at %s completion, CPU byte %#" PRIx64 " holds %02x, the CPU wrote %02x", name,
                   entry.first * kLineBytes + offset, held, rec.cpu_value[offset]);
        break;
      }
    }
  }

  // Discharge
  for (int ctx : snap.contexts) {
    watermark_[ctx] = std::max(watermark_[ctx], op.accepted);
    auto& list = ctx_stores_[ctx];
    list.erase(std::remove_if(list.begin(), list.end(),
                              [&](const StorePtr& store) { return store->done < op.accepted || store->failed; }),
               list.end());
  }
  reports_.push_back({env_.now, cmpl.status});
  check_fault_reports(op);
}

// Start of a wait behind an unanswered write of the same hash that lasted past
// the given time, or kNever
Cycle Model::blocked_since(uint64_t line, Cycle after) const {
  const uint32_t hash = line_hash(line);
  int held = 0;
  Cycle first_held = kNever;
  for (const Fault& fault : faults_) {
    if (fault.op == kMsgRd || fault.arrived <= reset_time_) continue;
    const bool unanswered = fault.kind == FaultKind::kLost || (fault.kind == FaultKind::kLate && fault.answered > after);
    if (!unanswered) continue;
    if (line_hash(fault.line) == hash) return fault.arrived;
    if (fault.link == home_link(line)) {
      ++held;
      first_held = std::min(first_held, fault.arrived);
    }
  }
  // Every write tracker of the link held by an answer that came late or never
  if (held >= 128) return first_held;
  return kNever;
}

// A write that expired in the link was counted by its pass but never sent.
// Trackers held by lost or late answers can hold up a link's queue for T.
bool Model::unsent_writes_possible(int link, Cycle before) const {
  for (const Fault& fault : faults_)
    if (fault.op == kMsgWr && (fault.kind == FaultKind::kLost || fault.kind == FaultKind::kLate) &&
        fault.arrived > reset_time_ && fault.arrived < before && (link < 0 || fault.link == link))
      return true;
  return false;
}

bool Model::failure_reported_after(Cycle time) const {
  for (const Reported& report : reports_)
    if (report.completed > time && report.status != kStatusOk) return true;
  return false;
}

bool Model::status_allowed(int status, Cycle after, Cycle before) const {
  const Cycle from = after > 8 ? after - 8 : 0;
  for (const Fault& fault : faults_) {
    if (fault.op != kMsgWr || severity_of(fault.kind) != status || fault.arrived <= reset_time_) continue;
    switch (fault.kind) {
      case FaultKind::kErr:
      case FaultKind::kPoison:
        if (fault.answered > from && fault.answered < before) return true;
        break;
      case FaultKind::kLost:
        // A lost answer also blocks later writes of its line, which time out
        if (fault.arrived < before) return true;
        break;
      case FaultKind::kLate:
        if (fault.answered > from && fault.arrived < before) return true;
        break;
    }
  }
  return false;
}

void Model::check_fault_reports(const SopTxn& op) {
  auto covered = [&](int ctx) { return op.op.all || op.op.ctx == ctx; };
  for (auto item = must_report_.begin(); item != must_report_.end();) {
    bool reported = false;
    for (const Reported& report : reports_)
      if (report.completed > item->fault_time && report.status >= item->severity) reported = true;
    if (reported) {
      item = must_report_.erase(item);
      continue;
    }
    // An earlier release of the context from the other source may have
    // drained the write and posted its report unseen. One of the same source
    // has completed by now, or the order check above has failed.
    bool earlier_open = false;
    for (const auto& entry : open_releases_)
      if (entry.second.command != op.command && entry.second.accepted < op.accepted &&
          ((entry.second.contexts >> item->ctx) & 1))
        earlier_open = true;
    if (covered(item->ctx) && item->due_after < op.accepted && !earlier_open) {
      env_.error("a write of ctx %d line %#" PRIx64 " failed with status %d at %" PRIu64
                 ", and release tag %d of the context completed without reporting it",
                 item->ctx, item->line, item->severity, item->fault_time, op.cmpl.tag);
      item = must_report_.erase(item);
      continue;
    }
    ++item;
  }
}

// INV_RANGE drains every write outstanding at its acceptance, of any
// context, and reports the worst status among them and the writes it sends
void Model::range_completed(const SopTxn& op, bool prompt) {
  const Cmpl& cmpl = op.cmpl;
  if (cmpl.status != kStatusOk && !status_allowed(cmpl.status, op.accepted, env_.now))
    env_.error("INV_RANGE tag %#x: status %d, and no write failed that way while it ran", cmpl.tag, cmpl.status);
  if (!prompt) return;

  // A failure that reached the bridge within a few cycles of the doorbell may
  // have ended before the command left its queue
  constexpr Cycle kAcceptSlack = 16;
  for (const Fault& fault : faults_) {
    if (fault.op != kMsgWr || fault.arrived <= reset_time_ || fault.arrived >= op.accepted) continue;
    int owed = severity_of(fault.kind);
    Cycle ended = fault.answered;
    switch (fault.kind) {
      case FaultKind::kErr:
      case FaultKind::kPoison:
        // An answer after T may find the write expired, with timeout status
        if (fault.answered - fault.arrived >= timeout_floor(fault.arrived, fault.answered)) {
          owed = kStatusTimeout;
          ended = fault.arrived + timeout_floor(fault.arrived, fault.answered);
        }
        break;
      // We age a write from its arrival at home, which is late by its wait in
      // the link, so a test that expects a timeout keeps the link idle
      case FaultKind::kLost:
        ended = fault.arrived + timeout_floor(fault.arrived, env_.now);
        break;
      case FaultKind::kLate:
        if (fault.answered - fault.arrived <= timeout_max() + 16) continue;
        ended = fault.arrived + timeout_floor(fault.arrived, fault.answered);
        break;
    }
    if (ended <= op.accepted + kAcceptSlack || ended >= op.completed) continue;
    ++figures.range_failures_owed;
    if (cmpl.status < owed)
      env_.error("INV_RANGE tag %#x (rung at %" PRIu64 "): status %d, but write of ctx %d line %#" PRIx64
                 " sent at %" PRIu64 " was outstanding and failed with status %d at %" PRIu64,
                 cmpl.tag, op.accepted, cmpl.status, fault.ctx, fault.line, fault.arrived, owed, ended);
  }
}

// Home events
void Model::home_changed(int, uint64_t line, uint64_t mask, const uint8_t* data, HomeSource source) {
  LineRec& rec = line_rec(line);
  HomeChange change;
  change.time = env_.now;
  change.mask = mask;
  std::copy(data, data + kLineBytes, change.data);
  change.source = source;
  rec.home.push_back(change);
  if (source == HomeSource::kCpu) {
    rec.cpu_mask |= mask;
    for (int offset = 0; offset < kLineBytes; ++offset)
      if ((mask >> offset) & 1) rec.cpu_value[offset] = data[offset];
  }
}

void Model::write_arrived(int link, const LinkMsg& msg, bool applied, bool timely) {
  if (msg.line_addr == debug_line) {
    std::string bytes;
    for (int offset = 0; offset < kLineBytes; ++offset) {
      char item[4];
      std::snprintf(item, sizeof item, (msg.mask >> offset) & 1 ? "%02x" : "..", msg.data[offset]);
      bytes += item;
    }
    env_.note("debug: WR tag %#x ctx %d mask %016" PRIx64 " poison %d applied %d data %s", msg.tag, msg.ctx, msg.mask,
              msg.poison, applied, bytes.c_str());
  }
  LineRec& rec = line_rec(msg.line_addr);
  int reported = 0;
  for (int offset = 0; offset < kLineBytes; ++offset) {
    if (!((msg.mask >> offset) & 1)) continue;
    const uint64_t addr = msg.line_addr * kLineBytes + offset;
    const char* fault = nullptr;
    // An atomic whose old value has not returned yet may already have
    // written its result
    bool open_atomic = false;
    for (const StorePtr& store : rec.stores)
      if (!store->value_known && !store->failed && ((store->mask >> offset) & 1)) open_atomic = true;
    if ((rec.cpu_mask >> offset) & 1)
      fault = "a byte the CPU owns";
    else if (!rec.ever[offset].test(msg.data[offset]) && !open_atomic)
      fault = "a value the GPU never stored there";
    if (fault && reported++ < 2)
      env_.error("link %d WR tag %d ctx %d byte %#" PRIx64 " = %02x: %s", link, msg.tag, msg.ctx, addr,
                 msg.data[offset], fault);
    if (!applied) rec.degraded[offset] = env_.now;
  }
  WriteSeen write;
  write.link = link;
  write.tag = msg.tag;
  write.ctx = msg.ctx;
  write.line = msg.line_addr;
  write.arrived = env_.now;
  write.timely = timely;
  open_writes_[{link, msg.tag}] = write;
  write_times_.push_back(env_.now);
}

void Model::write_answered(int link, int tag) { open_writes_.erase({link, tag}); }

void Model::fault(const Fault& fault) {
  faults_.push_back(fault);
  if (fault.op == kMsgWr || fault.op == kMsgAtom) fence_faults_.push_back({fault, false});
  if (fault.op == kMsgRd) read_faults_[fault.line].push_back(faults_.size() - 1);
  if (fault.op != kMsgWr) return;
  PendingReport item;
  item.ctx = fault.ctx & 15;
  item.severity = severity_of(fault.kind);
  item.line = fault.line;
  switch (fault.kind) {
    case FaultKind::kErr:
    case FaultKind::kPoison:
      // An answer that comes T or more after the write reached home may find
      // it expired, and is then dropped (its timeout is reported instead)
      if (fault.answered - fault.arrived >= timeout_floor(fault.arrived, fault.answered)) return;
      item.fault_time = fault.answered;
      break;
    case FaultKind::kLost:
      item.fault_time = fault.arrived;
      break;
    case FaultKind::kLate:
      if (fault.answered - fault.arrived <= timeout_max() + 16) return;
      item.fault_time = fault.arrived;
      break;
  }
  // An expired write is answered inside the bridge by 1.25 T + 16 cycles
  item.due_after = fault.kind == FaultKind::kErr || fault.kind == FaultKind::kPoison
                       ? item.fault_time + 16
                       : fault.arrived + timeout_max() + 16;
  must_report_.push_back(item);
}

void Model::atom_applied(int link, const LinkMsg& msg, uint64_t old_value) {
  AtomSeen seen;
  seen.line = msg.line_addr;
  seen.offset = msg.atom_offset;
  seen.ctx = msg.ctx;
  seen.op = msg.atom_op;
  seen.bytes = msg.atom_wide ? 8 : 4;
  seen.operand = lanes_value(msg.data + msg.atom_offset, seen.bytes);
  seen.swap = msg.atom_op == kAtomCas ? lanes_value(msg.data + msg.atom_offset + seen.bytes, seen.bytes) : 0;
  seen.arrived = env_.now;
  seen.old_value = old_value;
  seen.used = false;
  atoms_.push_back(seen);

  // The atomic this ATOM performs: one of its place and width whose ATOM has
  // not arrived yet, with the ATOM's operands, or else the oldest such one.
  // Atomics of one place from different IDs may be performed in any order.
  LineRec& rec = line_rec(msg.line_addr);
  const uint64_t operand_mask = (msg.atom_wide ? 0xFFull : 0xFull) << msg.atom_offset;
  StoreRec* atomic = nullptr;
  StoreRec* oldest = nullptr;
  for (const StorePtr& store : rec.stores)
    if (store->atomic && store->scope == kScopeSystem && !store->value_known && !store->atom_seen &&
        store->ctx == msg.ctx && store->mask == operand_mask) {
      if (!oldest) oldest = store.get();
      if (store->atom_operand == seen.operand && store->atom_swap == seen.swap) {
        atomic = store.get();
        break;
      }
    }
  if (!atomic) atomic = oldest;
  if (!atomic) {
    env_.error("link %d: ATOM for line %#" PRIx64 " offset %d ctx %d with no system-scope atomic waiting for it", link,
               msg.line_addr, msg.atom_offset, msg.ctx);
    return;
  }
  atomic->atom_seen = true;

  // Every device-scope byte whose B returned before the atomic was accepted is
  // at home by now, or a newer value of it
  for (int offset = 0; offset < kLineBytes; ++offset) {
    if ((rec.cpu_mask >> offset) & 1 || rec.degraded[offset]) continue;
    Cycle newest_accept = 0;
    bool newest_device = false;
    for (const StorePtr& store : rec.stores) {
      if (store->failed || !((store->mask >> offset) & 1) || store->done >= atomic->accepted) continue;
      if (store->accepted >= newest_accept) {
        newest_accept = store->accepted;
        newest_device = store->scope == kScopeDevice && store->value_known;
      }
    }
    if (!newest_device) continue;
    std::set<int> allowed;
    bool unsure = false;
    for (const StorePtr& store : rec.stores) {
      if (store->failed || !((store->mask >> offset) & 1) || store.get() == atomic) continue;
      if (store->done < atomic->accepted && store->done < newest_accept) continue;
      if (!store->value_known || store->scope != kScopeDevice) unsure = true;
      allowed.insert(store->data[offset]);
      for (const auto& earlier : store->earlier)
        if (earlier.first == offset) allowed.insert(earlier.second);
    }
    const uint8_t held = env_.home[link]->read_byte(msg.line_addr * kLineBytes + offset);
    if (unsure || allowed.count(held)) continue;
    env_.error("link %d: ATOM for line %#" PRIx64 " arrived while home byte %d holds %02x, before the line's dirty "
               "bytes were written back",
               link, msg.line_addr, offset, held);
    break;
  }
}

// Stores that every byte has outlived
void Model::prune(LineRec& rec) {
  if (rec.stores.size() < 24) return;
  // Every store a release may still ask for, and every newer one, stays
  Cycle bound = env_.oldest_live();
  for (const auto& list : ctx_stores_)
    for (const StorePtr& store : list) bound = std::min(bound, store->accepted);
  std::vector<StorePtr> kept;
  kept.reserve(rec.stores.size());
  for (const StorePtr& store : rec.stores) {
    if (store->done == kNever || !store->value_known) {
      kept.push_back(store);
      continue;
    }
    if (store->failed) {
      if (store->done >= bound) kept.push_back(store);
      continue;
    }
    uint64_t covered = 0;
    for (const StorePtr& newer : rec.stores)
      if (!newer->failed && newer->done < bound && newer->accepted > store->done) covered |= newer->mask;
    if ((store->mask & ~covered) != 0) kept.push_back(store);
  }
  rec.stores.swap(kept);
}

}  // namespace tb
