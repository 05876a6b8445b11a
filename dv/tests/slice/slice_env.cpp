// Slice testbench: the agents around one bth_slice and the cycle loop
#include "tests/slice/slice_env.h"

#include <algorithm>
#include <cstdio>

namespace slice_tb {

namespace {
// Cycles a scrub pass may take while it is due: 512 sets at one slot in 16
constexpr uint64_t kScrubBound = 16 * kSets + 256;
constexpr uint64_t kGenFollow = 8;
// Cycles a scrub pass may take its first set ahead of the previous pass's
// report, while the last set's slot is still on its way through arbitration,
// tag read and compare and the report through the status register
constexpr uint64_t kScrubLead = 4;

std::string text(const char* format, ...) __attribute__((format(printf, 1, 2)));
std::string text(const char* format, ...) {
  char buffer[512];
  va_list args;
  va_start(args, format);
  std::vsnprintf(buffer, sizeof buffer, format, args);
  va_end(args);
  return buffer;
}

bool same_packed(const Packed& a, const Packed& b) { return a.w == b.w; }

const char* kOpNames[] = {"load", "store", "atomic"};
const char* kLreqNames[] = {"read", "write", "far atomic"};
}  // namespace

// Line trace
void Env::trace(const std::string& what) const {
  std::printf("trace [cycle %llu] %s\n", (unsigned long long)t, what.c_str());
}

void Env::trace_req(const char* event, const Req& req) const {
  if (!traced(req.line)) return;
  std::string what = text("line %s %s %s %s ctx %d port %d slot %d mask %s", hex_line(req.line).c_str(), event, req.scope == kSys ? "system" : "device",
                          kOpNames[req.op], req.ctx, req.port, req.slot, hex_mask(req.mask).c_str());
  if (req.op == kAtomic) what += text(" op %d offset %d wide %d", req.atom_op, req.atom_offset, req.atom_wide);
  trace(what);
}

Env::Env(VerilatedContext* context_in, uint64_t seed)
    : context(context_in), top(new Vbth_slice(context_in)), model(report, seed), rng(seed) {
  // Reset starts high so that its first assertion is an edge, as on silicon
  top->clk = 0;
  top->rst_n = 1;
  top->xbar_slice_req_valid = 0;
  top->xbar_slice_rsp_ready = 0;
  top->xbar_slice_lreq_room = 0;
  top->xbar_slice_fill_valid = 0;
  top->scope_slice_inv_valid = 0;
  top->scope_slice_ctl = 0;
  top->eval();
}

Env::~Env() {
  top->final();
  delete top;
}

// ---------------------------------------------------------------------------
// Cycle loop
// ---------------------------------------------------------------------------
void Env::step() {
  drive();
  top->clk = 0;
  top->eval();
  context->timeInc(5);
  sample();
  top->clk = 1;
  top->eval();
  context->timeInc(5);
  if (context->gotError()) {
    report.error(t, "an assertion or $error fired in the design (message above)");
    context->gotError(false);
    context->gotFinish(false);
  }
  model.process(t);
  ++t;
}

void Env::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles && !report.too_many(); ++i) step();
}

bool Env::wait_for(const std::function<bool()>& done, uint64_t max_cycles, const std::string& what) {
  for (uint64_t i = 0; i < max_cycles; ++i) {
    if (done()) return true;
    if (report.too_many()) return false;
    step();
  }
  if (done()) return true;
  report.error(t, text("watchdog: %s not done after %llu cycles", what.c_str(), (unsigned long long)max_cycles));
  return false;
}

void Env::reset_dut(int low_cycles) {
  if (trace_line != kNever) trace("reset");
  in_reset = true;
  reset_left_ = low_cycles;
  reset_faults_reported_ = reset_output_faults;
  ++resets;

  // The presented request was never taken: offer it again after init
  if (presenting_) {
    slot_busy_[current_.port][current_.slot] = false;
    queue_.push_front(current_);
    presenting_ = false;
  }
  for (auto& [requester, tag] : tag_of_) {
    Done& d = done_[tag];
    d.done = true;
    d.status = -1;
  }
  tag_of_.clear();
  for (auto& port : slot_busy_) port.fill(false);

  fills_.clear();
  fill_presenting_ = false;
  rsp_held_ = false;
  lreq_stall_left_ = 0;
  rsp_stall_left_ = 0;

  ctl_ = Ctl();
  pass_request_ = false;
  pass_running_ = false;
  bump_armed_ = false;
  gen_expected_ = -1;
  scrub_wanted_ = false;
  inv_queue_.clear();
  inv_presenting_ = false;
  inv_wait_idle_ = false;
  init_seen_ = false;
  epoch_history_.clear();
  last_flip_.fill(0);
  model.reset(t);
}

bool Env::wait_init() {
  return wait_for([this] { return !in_reset && init_seen_; }, kInitCycles * 4, "init walk");
}

bool Env::idle() const {
  return queue_.empty() && !presenting_ && model.outstanding_count() == 0 && fills_.empty() && !fill_presenting_ &&
         !top->slice_xbar_lreq_valid && model.caught_up() && model.unmatched_incs() == 0 &&
         !pass_running() && !inv_busy() && bumps_wanted_ == 0 && gen_expected_ < 0 &&
         model.reads_outstanding() == 0;
}

bool Env::drain(uint64_t max_cycles) {
  if (!wait_for([this] { return idle(); }, max_cycles, "drain")) return false;
  run(16);
  if (!idle()) return drain(max_cycles);
  model.check_quiet(t, stat);
  return true;
}

// ---------------------------------------------------------------------------
// Requests
// ---------------------------------------------------------------------------
int Env::send(Req req) {
  req.tag = next_tag_++;
  Done d;
  d.req = req;
  done_[req.tag] = d;
  queue_.push_back(req);
  return req.tag;
}

int Env::load(Line line, Mask mask, int ctx, Scope scope) {
  Req req;
  req.op = kLoad;
  req.scope = scope;
  req.ctx = ctx;
  req.line = line;
  req.mask = mask;
  for (auto& byte : req.data.b) byte = uint8_t(rng());
  return send(req);
}

int Env::store(Line line, Mask mask, int ctx, Scope scope) {
  Req req;
  req.op = kStore;
  req.scope = scope;
  req.ctx = ctx;
  req.line = line;
  req.mask = mask;
  req.fresh_data = true;
  return send(req);
}

int Env::atomic(Line line, int atom_op, int ctx, Scope scope) {
  Req req;
  req.op = kAtomic;
  req.scope = scope;
  req.ctx = ctx;
  req.line = line;
  req.atom_op = atom_op;
  req.atom_wide = int(rng() & 1);
  int size = req.atom_wide ? 8 : 4;
  int lanes = atom_op == 10 ? 2 * size : size;
  req.atom_offset = int(draw(kLineBytes / lanes)) * lanes;
  req.mask = (lanes == 64 ? ~Mask(0) : ((Mask(1) << lanes) - 1)) << req.atom_offset;
  for (auto& byte : req.data.b) byte = uint8_t(rng());
  return send(req);
}

void Env::release_fill(int mshr, uint64_t delay) {
  for (PendingFill& f : fills_)
    if (f.fill.mshr == mshr && f.due == kNever) f.due = t + delay;
}

bool Env::wait_tag(int tag, uint64_t max_cycles) {
  return wait_for([this, tag] { return finished(tag); }, max_cycles, text("request %d", tag));
}

void Env::present_next() {
  if (queue_.empty() || chance(knobs.req_idle)) return;
  // A free response slot on a random port
  int port = int(draw(kPorts));
  int slot = -1;
  for (int p = 0; p < kPorts && slot < 0; ++p) {
    int candidate = (port + p) % kPorts;
    for (int s = 0; s < kSlots; ++s)
      if (!slot_busy_[candidate][s]) {
        port = candidate;
        slot = s;
        break;
      }
  }
  if (slot < 0) return;
  current_ = queue_.front();
  queue_.pop_front();
  current_.port = port;
  current_.slot = slot;
  slot_busy_[port][slot] = true;
  tag_of_[current_.requester()] = current_.tag;

  // Every stored byte changes, so that each store leaves its own trace
  if (current_.fresh_data) {
    LineState& ls = model.line(current_.line);
    for (int i = 0; i < kLineBytes; ++i) {
      uint8_t value = uint8_t(rng());
      if (bit(ls.gpu_mask, i) && value == ls.gpu.b[i]) ++value;
      current_.data.b[i] = value;
    }
    done_[current_.tag].req = current_;
  }
  presenting_ = true;
}

// ---------------------------------------------------------------------------
// Scope engine
// ---------------------------------------------------------------------------
void Env::start_pass(uint32_t ctx_mask, bool all) {
  pass_request_ = true;
  pass_request_ctx_ = ctx_mask;
  pass_request_all_ = all;
}

void Env::flip_epoch(int counter) {
  if (counter == 16)
    ctl_.epoch_shared = !ctl_.epoch_shared;
  else
    ctl_.epoch ^= 1u << counter;
  last_flip_[counter] = t;
}

void Env::cpu_burst() {
  for (Line l : model.known_lines())
    if (model.pending_load_on(l, t + 1)) model.cpu_write(t, l, 16, rng);
  for (int i = 0; i < 4 && !cpu_lines.empty(); ++i) model.cpu_write(t, cpu_lines[draw(cpu_lines.size())], 16, rng);
}

// ---------------------------------------------------------------------------
// Drive phase
// ---------------------------------------------------------------------------
void Env::drive() {
  if (in_reset) {
    top->rst_n = 0;
    top->xbar_slice_req_valid = 0;
    top->xbar_slice_fill_valid = 0;
    top->scope_slice_inv_valid = 0;
    top->xbar_slice_rsp_ready = 0;
    top->xbar_slice_lreq_room = 0;
    top->scope_slice_ctl = 0;
    if (--reset_left_ <= 0) {
      in_reset = false;
      reset_release_t_ = t + 1;
    }
    return;
  }
  top->rst_n = 1;
  if (on_cycle) on_cycle();

  // Requests
  if (!presenting_ && (init_seen_ || present_early)) present_next();
  top->xbar_slice_req_valid = presenting_;
  if (presenting_) to_port(top->xbar_slice_req, current_.pack());

  // Backpressure from both crossbars
  if (rsp_stall_left_ > 0) {
    --rsp_stall_left_;
    rsp_ready_ = false;
  } else if (chance(knobs.rsp_stall)) {
    rsp_stall_left_ = 1 + int(draw(uint64_t(knobs.rsp_stall_len)));
    rsp_ready_ = false;
  } else {
    rsp_ready_ = chance(knobs.rsp_ready);
  }
  if (lreq_stall_left_ > 0) {
    --lreq_stall_left_;
    lreq_ready_ = false;
  } else if (chance(knobs.lreq_stall)) {
    lreq_stall_left_ = 1 + int(draw(uint64_t(knobs.lreq_stall_len)));
    lreq_ready_ = false;
  } else {
    lreq_ready_ = chance(knobs.lreq_ready);
  }
  top->xbar_slice_rsp_ready = rsp_ready_;
  top->xbar_slice_lreq_room = lreq_ready_ ? kLreqRoomAll : 0;

  // Home answers in any order once due
  if (!fill_presenting_) {
    std::vector<size_t> due;
    for (size_t i = 0; i < fills_.size(); ++i)
      if (fills_[i].due <= t) due.push_back(i);
    if (!due.empty()) {
      size_t pick = due[draw(due.size())];
      fill_current_ = fills_[pick];
      fills_.erase(fills_.begin() + long(pick));
      fill_presenting_ = true;
    }
  }
  top->xbar_slice_fill_valid = fill_presenting_;
  if (fill_presenting_) to_port(top->xbar_slice_fill, fill_current_.fill.pack());

  // CPU writes to bytes the GPU has not written
  if (!cpu_lines.empty() && chance(knobs.cpu_write)) {
    Line l = cpu_lines[draw(cpu_lines.size())];
    model.cpu_write(t, l, 8, rng);
    if (traced(l)) trace("CPU write of the home line " + hex_line(l));
  }

  // Engine broadcast
  ctl_.pass_start = false;
  ctl_.gen_bump = false;
  ctl_.pass_ctx = 0;
  ctl_.pass_all = false;
  if (init_seen_ && pass_request_ && !pass_running_) {
    ctl_.pass_start = true;
    ctl_.pass_ctx = pass_request_ctx_;
    ctl_.pass_all = pass_request_all_;
    pass_request_ = false;
    pass_running_ = true;
    pass_ctx_ = pass_request_ctx_;
    pass_all_ = pass_request_all_;
    if (trace_line != kNever) trace(text("pass start ctx 0x%04x all %d", pass_ctx_, pass_all_));
  }
  if (init_seen_ && knobs.epoch_flip && chance(knobs.epoch_flip)) {
    int counter = int(draw(kNumCtx + 1));
    if (counter == kNumCtx) counter = 16;
    if (t - last_flip_[counter] > 2 * kFlipSettle) flip_epoch(counter);
  }
  if (gen_expected_ >= 0 && t - bump_t_ > kGenFollow) {
    report.error(t, text("generation still %d %llu cycles after gen_bump", stat.gen, (unsigned long long)kGenFollow));
    gen_expected_ = -1;
  }
  if (init_seen_ && bumps_wanted_ > 0 && gen_expected_ < 0) {
    int next = (stat.gen + 1) & kGenMask;
    bool blocked = next == last_scrub_gen_ || (stat.mshr_live && next == stat.mshr_oldest_gen);
    scrub_wanted_ = blocked;
    if (blocked) {
      bump_armed_ = false;
    } else if (!bump_armed_) {
      // The home changes the cycle before, so that a copy older than the bump is detectable
      cpu_burst();
      bump_armed_ = true;
    } else {
      ctl_.gen_bump = true;
      bump_armed_ = false;
      --bumps_wanted_;
      gen_expected_ = next;
      bump_t_ = t;
      model.gen_bump(t);
    }
  } else if (bumps_wanted_ == 0) {
    scrub_wanted_ = false;
  }
  ctl_.scrub_due = knobs.scrub_due;
  ctl_.scrub_urgent = scrub_wanted_;
  to_port(top->scope_slice_ctl, ctl_.pack());
  epoch_history_.push_back({ctl_.epoch, ctl_.epoch_shared ? 1u : 0u});
  if (epoch_history_.size() > kFlipSettle) epoch_history_.pop_front();

  // Range walk
  if (!inv_presenting_ && !inv_queue_.empty() && init_seen_) inv_presenting_ = true;
  top->scope_slice_inv_valid = inv_presenting_;
  if (inv_presenting_) to_port(top->scope_slice_inv, inv_queue_.front().pack());
}

// ---------------------------------------------------------------------------
// Sample phase
// ---------------------------------------------------------------------------
void Env::sample_reset() {
  const char* busy = nullptr;
  if (top->slice_xbar_req_ready) busy = "slice_xbar_req_ready";
  if (top->slice_xbar_rsp_valid) busy = "slice_xbar_rsp_valid";
  if (top->slice_xbar_lreq_valid) busy = "slice_xbar_lreq_valid";
  if (top->slice_xbar_fill_ready) busy = "slice_xbar_fill_ready";
  if (top->slice_scope_inv_ready) busy = "slice_scope_inv_ready";
  if (top->slice_scope_inc_valid) busy = "slice_scope_inc_valid";
  if (top->slice_scope_pass_done) busy = "slice_scope_pass_done";
  if (!busy) return;
  // Once per reset, because the cause is the same every cycle
  if (reset_output_faults++ == reset_faults_reported_ && knobs.check_reset_outputs)
    report.error(t, text("%s high while rst_n is low", busy));
}

// A scrub pass reports the generation current when it took its first set.
// Frames that the pass visited keep full-valid only in that generation or a
// later one, so the engine may reuse every older value, and a newer one would
// let stale lines come back when the value returns. We do not see the first
// set, but it follows the previous pass's last set, which is at most
// kScrubLead cycles before that pass's report, and a pass takes one slot per
// set, so it began at least kSets - 1 cycles before its own report. The
// reported generation must have been current somewhere in that window.
void Env::check_scrub_gen() {
  uint64_t from = last_wrap_t_ > kScrubLead ? last_wrap_t_ - kScrubLead : 0;
  uint64_t to = t >= uint64_t(kSets - 1) ? t - uint64_t(kSets - 1) : 0;
  bool found = false;
  uint64_t latest = 0;
  for (size_t i = 0; i < gen_history_.size(); ++i) {
    uint64_t start = gen_history_[i].from;
    uint64_t end = i + 1 < gen_history_.size() ? gen_history_[i + 1].from - 1 : t;
    if (gen_history_[i].gen != stat.scrub_gen || start > to || end < from) continue;
    found = true;
    latest = std::max(latest, std::min(end, to));
  }
  if (!found) {
    report.error(t, text("scrub pass completed with scrub_gen %d, not a generation current between cycle %llu "
                         "(the previous report less %llu) and cycle %llu (%d sets before this report)",
                         stat.scrub_gen, (unsigned long long)from, (unsigned long long)kScrubLead,
                         (unsigned long long)to, kSets - 1));
  } else if (latest < last_wrap_t_) {
    ++scrub_early_starts;
    scrub_lead_seen = std::max(scrub_lead_seen, last_wrap_t_ - latest);
  }

  // Keep the span current at this report and every later one
  while (gen_history_.size() > 1 && gen_history_[1].from <= t - std::min(t, kScrubLead)) gen_history_.pop_front();
}

void Env::sample() {
  if (in_reset) {
    sample_reset();
    return;
  }
  stat_prev_ = stat;
  stat = Stat::unpack(top->slice_scope_stat);
  bool init = stat.init_done;
  if (!init_seen_ && init) {
    init_seen_ = true;
    init_cycles = t - reset_release_t_;
    if (init_cycles > kInitCycles + 16)
      report.error(t, text("init walk took %llu cycles", (unsigned long long)init_cycles));
    last_scrub_gen_ = stat.gen;
    gen_history_.assign(1, GenSpan{t, stat.gen});
    last_wrap_t_ = t;
    scrub_since_ = 0;
  } else if (init_seen_ && !init) {
    report.error(t, "init_done fell without a reset");
  }

  CycleRec rec;
  rec.t = t;

  // A read taken and not filled holds an MSHR
  peak_reads = std::max(peak_reads, model.reads_outstanding());
  if (init && model.reads_outstanding() && !stat.mshr_live) {
    if (model.device_reads_outstanding())
      report.error(t, text("mshr_live low with %zu device-load reads outstanding", model.device_reads_outstanding()));
    else
      ++mshr_live_low_system;
  }
  if (init && !stat.mshr_live) model.mshrs_idle(t);

  // Generation follows gen_bump only
  if (init_seen_ && init && stat_prev_.init_done && stat.gen != stat_prev_.gen) {
    if (stat.gen == gen_expected_)
      gen_expected_ = -1;
    else
      report.error(t, text("generation moved from %d to %d without gen_bump", stat_prev_.gen, stat.gen));
    gen_history_.push_back({t, stat.gen});
  }

  // Scrub passes
  if (init_seen_) {
    if (ctl_.scrub_due || ctl_.scrub_urgent) ++scrub_since_;
    if (stat.scrub_wrap) {
      ++scrub_wraps;
      check_scrub_gen();
      last_scrub_gen_ = stat.scrub_gen;
      last_wrap_t_ = t;
      longest_scrub = std::max(longest_scrub, scrub_since_);
      scrub_since_ = 0;
    } else if (scrub_since_ > kScrubBound && knobs.scrub_bound) {
      report.error(t, text("no scrub pass completed in %llu cycles with the scrub due", (unsigned long long)kScrubBound));
      scrub_since_ = 0;
    }
  }

  // Request port
  bool req_ready = top->slice_xbar_req_ready;
  if (req_ready && !init) report.error(t, "slice_xbar_req_ready high before init_done");
  if (presenting_ && req_ready) {
    trace_req("accepted", current_);
    model.req_accepted(t, current_);
    done_[current_.tag].t_acc = t;
    accept_times.push_back(t);
    presenting_ = false;
  }

  // Responses
  bool rsp_valid = top->slice_xbar_rsp_valid;
  if (rsp_valid && !init) report.error(t, "slice_xbar_rsp_valid high before init_done");
  if (rsp_held_ && !rsp_valid) report.error(t, "slice_xbar_rsp_valid fell before the response was taken");
  if (rsp_valid) {
    Packed p = from_port(top->slice_xbar_rsp);
    if (rsp_held_ && !same_packed(p, rsp_last_)) report.error(t, "slice_xbar_rsp changed while stalled");
    Rsp rsp = Rsp::unpack(p);
    auto tag = tag_of_.find(rsp.requester());
    if (tag != tag_of_.end() && traced(done_[tag->second].req.line) && (!rsp_held_ || rsp_ready_))
      trace(text("line %s response %s port %d slot %d status %d", hex_line(done_[tag->second].req.line).c_str(), rsp_ready_ ? "taken" : "valid", rsp.port,
                 rsp.slot, rsp.status));
    if (!rsp_held_) {
      model.rsp_first_valid(t, rsp.requester());
      if (tag != tag_of_.end()) done_[tag->second].t_rspv = t;
    }
    if (rsp_ready_) {
      model.rsp_accepted(t, rsp);
      if (tag != tag_of_.end()) {
        Done& d = done_[tag->second];
        d.t_rsp = t;
        d.status = rsp.status;
        d.data = rsp.data;
        d.done = true;
        slot_busy_[rsp.port][rsp.slot] = false;
        tag_of_.erase(tag);
      }
      rsp_held_ = false;
    } else {
      rsp_held_ = true;
      rsp_last_ = p;
      ++rsp_stalled;
    }
  } else {
    rsp_held_ = false;
  }

  // Link requests. A request is sent only with room and taken as sent.
  bool lreq_valid = top->slice_xbar_lreq_valid;
  if (lreq_valid && !init) report.error(t, "slice_xbar_lreq_valid high before init_done");
  if (lreq_valid && !lreq_ready_) report.error(t, "slice_xbar_lreq_valid without room in the crossbar");
  if (!lreq_ready_) ++lreq_withheld;
  if (lreq_valid) {
    Packed p = from_port(top->slice_xbar_lreq);
    Lreq lreq = Lreq::unpack(p);
    if (traced(lreq.line))
      trace(text("line %s link %s taken mask %s mshr %d acct %s atom_op %d", hex_line(lreq.line).c_str(), kLreqNames[lreq.kind % 3],
                 hex_mask(lreq.mask).c_str(), lreq.mshr, lreq.acct.str().c_str(), lreq.atom_op));
    model.lreq_shown(t, lreq);
    if (lreq.kind == kLreqRead && lreq.slice != kSliceId)
      report.error(t, text("read names slice %d, expected %d", lreq.slice, kSliceId));
    {
      Bytes data = model.lreq_accepted(t, lreq);
      if (lreq.kind == kLreqWrite) write_log.push_back({t, lreq});
      lreq_log.push_back({t, lreq});
      // A far atomic is answered like a read, with the home line as the
      // model holds it (the old value at the operand bytes)
      if (lreq.kind == kLreqRead || lreq.kind == kLreqAtomic) {
        PendingFill f;
        uint64_t span = uint64_t(std::max(0, knobs.fill_latency_max - knobs.fill_latency_min + 1));
        f.due = t + uint64_t(knobs.fill_latency_min) + draw(span);
        f.fill.slice = lreq.slice;
        f.fill.mshr = lreq.mshr;
        f.fill.status = kCmplOk;
        f.fill.data = data;
        int roll = int(draw(1000));
        if (roll < knobs.fill_link_err)
          f.fill.status = kCmplLinkErr;
        else if (roll < knobs.fill_link_err + knobs.fill_poison)
          f.fill.status = kCmplPoison;
        else if (roll < knobs.fill_link_err + knobs.fill_poison + knobs.fill_timeout)
          f.fill.status = kCmplTimeout;
        if (on_read) on_read(lreq, f);
        if (f.fill.status != kCmplOk && f.fill.status != kCmplPoison)
          for (auto& byte : f.fill.data.b) byte = uint8_t(rng());
        fills_.push_back(f);
      }
    }
  }

  // Fills
  if (fill_presenting_) {
    if (top->slice_xbar_fill_ready) {
      Line filled = model.fill_accepted(t, fill_current_.fill.mshr, fill_current_.fill.status);
      if (traced(filled))
        trace(text("line %s fill mshr %d status %d", hex_line(filled).c_str(), fill_current_.fill.mshr, fill_current_.fill.status));
      fill_presenting_ = false;
    } else {
      ++fills_stalled;
    }
  }

  // Range walk
  if (inv_presenting_ && top->slice_scope_inv_ready) {
    rec.inv_accept = true;
    rec.inv = inv_queue_.front();
    model.inv_accepted_now(t, rec.inv);
    inv_queue_.pop_front();
    inv_presenting_ = false;
    inv_last_t_ = t;
    inv_wait_idle_ = true;
  }
  if (inv_wait_idle_ && inv_queue_.empty() && !inv_presenting_ && t > inv_last_t_ && stat.inv_idle) {
    rec.inv_finish = true;
    model.inv_finished_now(t);
    inv_wait_idle_ = false;
  }

  // Counter increments, stamped with an epoch the engine drove lately
  if (top->slice_scope_inc_valid) {
    if (!init) report.error(t, "slice_scope_inc_valid high before init_done");
    Inc inc = Inc::unpack(top->slice_scope_inc);
    rec.has_inc = true;
    rec.inc = inc;
    if (trace_line != kNever)
      trace(text("increment %s%s%s", inc.acct.str().c_str(), inc.from_pass ? " from pass" : "",
                 inc.from_inv ? " from range walk" : ""));
    inc_log.push_back({t, inc});
    int counter = inc.acct.shared ? 16 : inc.acct.ctx;
    if (!inc.acct.shared && inc.acct.ctx >= kNumCtx) report.error(t, text("increment names ctx %d", inc.acct.ctx));
    ++inc_count[counter][inc.acct.epoch];
    int lag = -1;
    for (size_t d = 0; d < epoch_history_.size(); ++d) {
      const auto& e = epoch_history_[epoch_history_.size() - 1 - d];
      int epoch = counter == 16 ? int(e[1]) : int((e[0] >> counter) & 1);
      if (epoch == inc.acct.epoch) {
        lag = int(d);
        break;
      }
    }
    if (lag < 0)
      report.error(t, "increment " + inc.acct.str() +
                          text(" carries an epoch the engine has not driven in the last %d cycles", kFlipSettle));
    else
      model.fig.max_epoch_lag = std::max(model.fig.max_epoch_lag, lag);
  }

  // Pass
  rec.pass_start = ctl_.pass_start;
  rec.pass_ctx = ctl_.pass_ctx;
  rec.pass_all = ctl_.pass_all;
  if (top->slice_scope_pass_done) {
    rec.pass_done = true;
    if (trace_line != kNever) trace("pass done");
    if (!pass_running_ || ctl_.pass_start) {
      report.error(t, "slice_scope_pass_done with no pass running");
    } else {
      pass_running_ = false;
      for (int c = 0; c < kNumCtx; ++c)
        if (pass_all_ || ((pass_ctx_ >> c) & 1)) flip_epoch(c);
      flip_epoch(16);
    }
  }

  // Dirty status
  if (init && knobs.stat_every > 0 && t % uint64_t(knobs.stat_every) == 0) {
    rec.check_stat = true;
    rec.stat = stat;
  }
  if (init_seen_) model.cycle(rec);
}

}  // namespace slice_tb
