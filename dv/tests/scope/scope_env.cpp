// Scope engine unit environment
#include "scope_env.h"

namespace scope_tb {

namespace {

int worst(int a, int b) { return a > b ? a : b; }

uint64_t range_limit(uint64_t base, uint32_t len) {
  const uint64_t top = (1ull << 42) - 1;
  uint64_t last = base + uint64_t(len) - 1;
  return last > top ? top : last;
}

}  // namespace

Env::Env(uint64_t seed, const Config& config) : cfg(config), rng(seed) {
  context_ = std::make_unique<VerilatedContext>();
  context_->randReset(2);
  context_->randSeed(int(seed % 1000003) + 1);
  top_ = std::make_unique<Vbth_scope_tb>(context_.get());
  slices.resize(kSlices);
  for (int s = 0; s < kSlices; s++) {
    slices[s].id = s;
    for (int i = 0; i < 2 * cfg.scrub_sets; i++) {
      slices[s].lines.push_back({i % cfg.scrub_sets, 0, false});
    }
  }
  links.resize(kLinks);
  for (int src = 0; src < 2; src++) tag_owner_[src].assign(256, -1);
  reset();
}

Env::~Env() { top_->final(); }

void Env::fail(const char* format, ...) {
  char text[512];
  va_list args;
  va_start(args, format);
  vsnprintf(text, sizeof(text), format, args);
  va_end(args);
  errors_++;
  if (errors_ <= 20) printf("ERROR @%ld: %s\n", now_, text);
}

// Reset with every input idle; the clock runs so that synchronous paths see it
void Env::reset() {
  Vbth_scope_tb* t = top_.get();
  t->rst_n = 0;
  t->clk = 0;
  t->sop_valid = 0;
  t->cmd_valid = 0;
  t->sop_cmpl_ready = 0;
  t->cmd_cmpl_ready = 0;
  t->inc_valid = 0;
  t->pass_done = 0;
  t->inv_ready = 0;
  t->ack_valid = 0;
  t->stat_init_done = 0;
  t->stat_scrub_wrap = 0;
  t->stat_mshr_live = 0;
  t->stat_inv_idle = 0;
  for (int i = 0; i < 4; i++) {
    t->clk = 0;
    t->eval();
    t->clk = 1;
    t->eval();
  }
  t->clk = 0;
  t->eval();
  t->rst_n = 1;
  t->eval();
  now_ = 0;
}

void Env::step() {
  drive();
  top_->clk = 0;
  top_->eval();
  sample();
  top_->clk = 1;
  top_->eval();
  if (context_->gotError()) fail("assertion failed in the design");
  update();
  now_++;
}

void Env::run(long cycles) {
  for (long i = 0; i < cycles; i++) step();
}

bool Env::run_until(const std::function<bool()>& done, long limit, const char* what) {
  for (long i = 0; i < limit; i++) {
    if (done()) return true;
    step();
  }
  if (done()) return true;
  fail("watchdog: %s not reached within %ld cycles", what, limit);
  return false;
}

// Stimulus
int Env::next_tag(int src) {
  for (int i = 0; i < 256; i++) {
    int tag = uniform(0, 255);
    if (tag_owner_[src][tag] < 0) return tag;
  }
  for (int tag = 0; tag < 256; tag++) {
    if (tag_owner_[src][tag] < 0) return tag;
  }
  return -1;
}

int Env::issue(int src, int op, int ctx, bool all, int scope, uint64_t base, uint32_t len) {
  Cmd cmd;
  cmd.src = src;
  cmd.op = op;
  cmd.ctx = ctx;
  cmd.all = all;
  cmd.scope = scope;
  cmd.base = base;
  cmd.len = len;
  cmd.tag = next_tag(src);
  if (cmd.tag < 0) {
    fail("no free tag on source %d", src);
    return -1;
  }
  int index = int(cmds.size());
  cmds.push_back(cmd);
  tag_owner_[src][cmd.tag] = index;
  issue_queue_[src].push_back(index);
  return index;
}

bool Env::wait_done(int cmd, long limit) {
  return run_until([&] { return cmds[cmd].done >= 0; }, limit, "command completion");
}

uint64_t Env::random_addr_for_slice(int slice) {
  for (;;) {
    uint64_t addr = cfg.addr_base + std::uniform_int_distribution<uint64_t>(0, cfg.addr_span - 1)(rng);
    if (line_slice(addr) == slice) return addr;
  }
}

int Env::add_dirty(uint64_t addr, int owner, bool shared) {
  Item item;
  item.slice = line_slice(addr);
  item.addr = addr;
  item.owner = owner;
  item.shared = shared;
  item.dirty = now_ + 1;
  int index = int(items.size());
  FakeSlice& slice = slices[item.slice];
  item.position = int(slice.dirty.size());
  items.push_back(item);
  slice.dirty.push_back(index);
  if (shared) {
    slice.dirty_shared++;
  } else {
    slice.dirty_owned[owner]++;
  }
  return index;
}

void Env::remove_dirty(FakeSlice& slice, int index) {
  Item& item = items[index];
  int last = slice.dirty.back();
  slice.dirty[item.position] = last;
  items[last].position = item.position;
  slice.dirty.pop_back();
  item.position = -1;
  if (item.shared) {
    slice.dirty_shared--;
  } else {
    slice.dirty_owned[item.owner]--;
  }
}

void Env::evict(int item) {
  slices[items[item].slice].manual.push_back({item, items[item].shared, items[item].owner});
}

void Env::write_through(int slice, int ctx, bool shared) {
  slices[slice].manual.push_back({-1, shared, ctx});
}

void Env::force_next_write(int status, int delay) { forced_.push_back({status, delay}); }

// Inputs for this cycle, all from registered agent state
void Env::drive() {
  Vbth_scope_tb* t = top_.get();

  for (int src = 0; src < 2; src++) {
    bool valid = !issue_queue_[src].empty();
    const Cmd* cmd = valid ? &cmds[issue_queue_[src].front()] : nullptr;
    bool ready = chance(cfg.p_cmpl_ready);
    cmpl_ready_[src] = ready;
    if (src == kSrcSop) {
      t->sop_valid = valid;
      if (cmd) {
        t->sop_op = cmd->op;
        t->sop_all = cmd->all;
        t->sop_ctx = cmd->ctx;
        t->sop_scope = cmd->scope;
        t->sop_tag = cmd->tag;
      }
      t->sop_cmpl_ready = ready;
    } else {
      t->cmd_valid = valid;
      if (cmd) {
        t->cmd_op = cmd->op;
        t->cmd_all = cmd->all;
        t->cmd_ctx = cmd->ctx;
        t->cmd_scope = cmd->scope;
        t->cmd_tag = cmd->tag;
        t->cmd_base = cmd->base;
        t->cmd_len = cmd->len;
      }
      t->cmd_cmpl_ready = ready;
    }
  }

  for (int s = 0; s < kSlices; s++) {
    FakeSlice& sl = slices[s];
    sl.inv_ready = chance(cfg.p_inv_ready);
    set_bits(t->inc_valid, s, 1, sl.inc_valid);
    set_bits(t->inc_shared, s, 1, sl.inc_shared);
    set_bits(t->inc_ctx, 4 * s, 4, sl.inc_ctx);
    set_bits(t->inc_epoch, s, 1, sl.inc_epoch);
    set_bits(t->inc_from_pass, s, 1, sl.inc_from_pass);
    set_bits(t->inc_from_inv, s, 1, sl.inc_from_inv);
    set_bits(t->pass_done, s, 1, sl.pass_done);
    set_bits(t->inv_ready, s, 1, sl.inv_ready);

    uint32_t clean = 0xffff;
    bool shared_clean = sl.dirty_shared == 0;
    for (int c = 0; c < 16; c++) {
      if (sl.dirty_owned[c] != 0) clean &= ~(1u << c);
    }
    set_bits(t->stat_init_done, s, 1, now_ >= init_start_ + cfg.init_cycles);
    set_bits(t->stat_ctx_clean, 16 * s, 16, clean);
    set_bits(t->stat_shared_clean, s, 1, shared_clean);
    set_bits(t->stat_gen, 4 * s, 4, sl.gen);
    set_bits(t->stat_scrub_wrap, s, 1, sl.wrap);
    set_bits(t->stat_scrub_gen, 4 * s, 4, sl.wrap_gen);
    set_bits(t->stat_mshr_live, s, 1, !sl.mshrs.empty());
    set_bits(t->stat_mshr_oldest_gen, 4 * s, 4, sl.mshrs.empty() ? 0 : sl.mshrs.front().gen);
    set_bits(t->stat_inv_idle, s, 1, sl.inv_queue.empty() && sl.inv_writebacks.empty());
  }

  for (int l = 0; l < kLinks; l++) {
    const FakeLink& link = links[l];
    set_bits(t->ack_valid, l, 1, link.ack_valid);
    if (link.ack_valid) {
      const Write& w = writes[link.ack_write];
      set_bits(t->ack_shared, l, 1, w.shared);
      set_bits(t->ack_ctx, 4 * l, 4, w.ctx);
      set_bits(t->ack_epoch, l, 1, w.epoch);
      set_bits(t->ack_status, 2 * l, 2, w.status);
    }
  }
}

// Handshakes and outputs before the clock edge
void Env::sample() {
  Vbth_scope_tb* t = top_.get();

  accepted_[kSrcSop] = (t->sop_valid && t->sop_ready) ? issue_queue_[kSrcSop].front() : -1;
  accepted_[kSrcCmd] = (t->cmd_valid && t->cmd_ready) ? issue_queue_[kSrcCmd].front() : -1;
  if (!t->sop_valid && t->sop_ready) fail("scope-operation ready without valid");

  for (int src = 0; src < 2; src++) {
    bool valid = src == kSrcSop ? t->sop_cmpl_valid : t->cmd_cmpl_valid;
    if (valid && cmpl_valid_since_[src] < 0) cmpl_valid_since_[src] = now_;
    completed_[src] = valid && cmpl_ready_[src];
    completed_tag_[src] = src == kSrcSop ? t->sop_cmpl_tag : t->cmd_cmpl_tag;
    completed_status_[src] = src == kSrcSop ? t->sop_cmpl_status : t->cmd_cmpl_status;
    completed_lines_[src] = src == kSrcSop ? t->sop_cmpl_lines : t->cmd_cmpl_lines;
  }

  ctl_.pass_start = t->ctl_pass_start;
  ctl_.pass_ctx = t->ctl_pass_ctx;
  ctl_.pass_all = t->ctl_pass_all;
  ctl_.epoch = t->ctl_epoch;
  ctl_.epoch_shared = t->ctl_epoch_shared;
  ctl_.gen_bump = t->ctl_gen_bump;
  ctl_.scrub_due = t->ctl_scrub_due;
  ctl_.scrub_urgent = t->ctl_scrub_urgent;
  ctl_.pass_id = -1;

  for (int s = 0; s < kSlices; s++) {
    bool valid = get_bits(t->inv_valid, s, 1);
    inv_fire_[s] = valid && slices[s].inv_ready;
    inv_op_[s].by_set = get_bits(t->inv_by_set, s, 1);
    inv_op_[s].line = get_bits(t->inv_line, 42 * s, 42);
    inv_op_[s].base = get_bits(t->inv_base, 42 * s, 42);
    inv_op_[s].limit = get_bits(t->inv_limit, 42 * s, 42);
    if (valid && outstanding_range() < 0) fail("range operation to slice %d with no range command", s);
  }

  // A pass ends with the last slice's done pulse
  if (pass_open_ >= 0) {
    for (int s = 0; s < kSlices; s++) {
      if (slices[s].pass_done) pass_done_seen_ |= 1 << s;
    }
    if (pass_done_seen_ == (1 << kSlices) - 1) {
      passes[pass_open_].end = now_;
      pass_open_ = -1;
    }
  }
}

int Env::outstanding_range() const {
  for (int i = int(cmds.size()) - 1; i >= 0; i--) {
    const Cmd& c = cmds[i];
    if (c.is_range() && c.accept >= 0 && c.done < 0) return i;
  }
  return -1;
}

void Env::update() {
  for (int src = 0; src < 2; src++) {
    if (accepted_[src] >= 0) {
      issue_queue_[src].pop_front();
      cmds[accepted_[src]].accept = now_;
      on_accept(accepted_[src]);
    }
  }

  for (int src = 0; src < 2; src++) {
    if (!completed_[src]) continue;
    int index = tag_owner_[src][completed_tag_[src]];
    if (index < 0 || cmds[index].accept < 0) {
      fail("completion with unknown tag 0x%02x on source %d", completed_tag_[src], src);
    } else {
      Cmd& c = cmds[index];
      c.first_valid = cmpl_valid_since_[src];
      c.done = now_;
      c.status = completed_status_[src];
      c.lines = completed_lines_[src];
      tag_owner_[src][c.tag] = -1;
      on_complete(index);
    }
    cmpl_valid_since_[src] = -1;
  }

  if (ctl_.gen_bump) bumps.push_back(now_);
  if (ctl_.pass_start) {
    if (pass_open_ >= 0) fail("pass started while pass %d runs", pass_open_);
    Pass pass;
    pass.start = now_;
    pass.all = ctl_.pass_all;
    pass.ctx = ctl_.pass_ctx;
    pass_open_ = int(passes.size());
    pass_done_seen_ = 0;
    ctl_.pass_id = pass_open_;
    passes.push_back(pass);
  }

  for (FakeSlice& slice : slices) slice_update(slice);
  for (int l = 0; l < kLinks; l++) link_update(links[l], l);

  if (on_cycle) on_cycle();

  for (size_t i = 0; i < cmds.size(); i++) {
    const Cmd& c = cmds[i];
    if (c.accept >= 0 && c.done < 0 && now_ - c.accept == cfg.cmd_age_limit) {
      fail("watchdog: command %zu (op %d ctx %d) outstanding for %ld cycles", i, c.op, c.ctx,
           cfg.cmd_age_limit);
    }
  }
}

// Fake slice
void Env::check_inv_op(FakeSlice& slice, const InvOp& op) {
  int index = outstanding_range();
  if (index < 0) return;
  const Cmd& c = cmds[index];
  bool by_set = uint64_t(c.len) >= uint64_t(kSets) * kSlices;
  if (op.by_set != by_set) fail("range walk mode %d, expected %d", op.by_set, by_set);
  if (op.base != c.base || op.limit != range_limit(c.base, c.len)) {
    fail("range operation carries base %llx limit %llx", (unsigned long long)op.base,
         (unsigned long long)op.limit);
  }
  if (op.by_set) {
    if (op.line >= uint64_t(kSets)) fail("set walk index %llu", (unsigned long long)op.line);
    range_sets[index][slice.id][op.line & (kSets - 1)]++;
  } else {
    if (line_slice(op.line) != slice.id) {
      fail("line %llx sent to slice %d", (unsigned long long)op.line, slice.id);
    }
    if (op.line < op.base || op.line > op.limit) fail("line outside the range");
    if (!range_lines[index][slice.id].insert(op.line).second) fail("line sent twice");
  }
}

int Env::emit(FakeSlice& slice, int item, bool shared, int ctx, bool from_pass, bool from_inv) {
  const Ctl& view = slice.history.front();
  Write w;
  w.slice = slice.id;
  w.shared = shared;
  // A shared-counter write carries a context the engine must ignore
  w.ctx = shared ? uniform(0, 15) : ctx;
  w.epoch = shared ? view.epoch_shared : ((view.epoch >> ctx) & 1);
  w.from_pass = from_pass;
  w.from_inv = from_inv;
  w.issue = now_ + 1;
  w.pass_id = from_pass ? slice.pass_id : -1;
  w.item = item;
  int delay;
  if (!forced_.empty()) {
    w.status = forced_.front().first;
    delay = forced_.front().second;
    forced_.pop_front();
  } else {
    w.status = ST_OK;
    if (chance(cfg.p_timeout)) w.status = ST_TIMEOUT;
    if (chance(cfg.p_poison)) w.status = ST_POISON;
    if (chance(cfg.p_link_err)) w.status = ST_LINK_ERR;
    delay = uniform(cfg.ack_min, cfg.ack_max);
  }
  w.due = w.issue + delay;
  w.link = uniform(0, kLinks - 1);
  int index = int(writes.size());
  writes.push_back(w);
  links[w.link].pending.push_back(index);

  slice.inc_valid = true;
  slice.inc_shared = shared;
  slice.inc_ctx = w.ctx;
  slice.inc_epoch = w.epoch;
  slice.inc_from_pass = from_pass;
  slice.inc_from_inv = from_inv;

  if (item >= 0) {
    items[item].cleaned = now_ + 1;
    items[item].write = index;
    remove_dirty(slice, item);
  }
  return index;
}

void Env::apply_bump(FakeSlice& slice) {
  int next = (slice.gen + 1) & kGenMask;
  for (const auto& line : slice.lines) {
    if (line.valid && line.gen == next) {
      fail("slice %d: generation %d made current again while a line of it survives", slice.id,
           next);
      break;
    }
  }
  for (const auto& mshr : slice.mshrs) {
    if (mshr.gen == next) {
      fail("slice %d: generation %d made current again while an MSHR of it lives", slice.id, next);
      break;
    }
  }
  slice.gen = next;
}

void Env::scrub_visit(FakeSlice& slice, int set) {
  for (auto& line : slice.lines) {
    if (line.set == set && line.valid && line.gen != slice.gen) line.valid = false;
  }
}

void Env::slice_update(FakeSlice& sl) {
  sl.history.push_back(ctl_);
  while (int(sl.history.size()) > cfg.epoch_lag + 1) sl.history.pop_front();
  const Ctl view = sl.history.front();

  sl.inc_valid = false;
  sl.pass_done = false;
  sl.wrap = false;

  if (view.gen_bump) apply_bump(sl);

  if (inv_fire_[sl.id]) {
    check_inv_op(sl, inv_op_[sl.id]);
    sl.inv_queue.push_back(inv_op_[sl.id]);
  }

  // Pass: snapshot of the dirty frames of the pass contexts and shared ones
  if (view.pass_start) {
    if (sl.pass_active) fail("slice %d: pass start during a pass", sl.id);
    sl.pass_active = true;
    sl.pass_id = view.pass_id;
    sl.pass_queue.clear();
    for (int index : sl.dirty) {
      const Item& item = items[index];
      if (view.pass_all || item.shared || ((view.pass_ctx >> item.owner) & 1)) {
        sl.pass_queue.push_back(index);
      }
    }
    std::shuffle(sl.pass_queue.begin(), sl.pass_queue.end(), rng);
    sl.done_wait = sl.pass_queue.empty() ? uniform(1, cfg.pass_done_delay_max) : -1;
  }

  if (sl.pass_active && sl.pass_queue.empty() && sl.done_wait >= 0) {
    if (sl.done_wait > 0) sl.done_wait--;
    if (sl.done_wait == 0) {
      sl.pass_done = true;
      sl.pass_active = false;
      sl.done_wait = -1;
    }
  }

  // One increment per cycle: pass flush, range writeback, directed write,
  // then background traffic
  bool used = false;
  if (sl.pass_active && !sl.pass_queue.empty() && !chance(cfg.p_flush_stall)) {
    int index = sl.pass_queue.front();
    sl.pass_queue.pop_front();
    if (items[index].cleaned < 0) {
      emit(sl, index, items[index].shared, items[index].owner, true, false);
      used = true;
    }
    if (sl.pass_queue.empty()) sl.done_wait = uniform(1, cfg.pass_done_delay_max);
  }

  if (!used && !sl.inv_writebacks.empty()) {
    int index = sl.inv_writebacks.front();
    sl.inv_writebacks.pop_front();
    if (items[index].cleaned < 0) {
      emit(sl, index, items[index].shared, items[index].owner, false, true);
      used = true;
    }
  } else if (sl.inv_writebacks.empty() && !sl.inv_queue.empty() && chance(cfg.p_inv_proceed)) {
    InvOp op = sl.inv_queue.front();
    sl.inv_queue.pop_front();
    for (int index : sl.dirty) {
      const Item& item = items[index];
      bool hit = op.by_set ? (line_set(item.addr) == int(op.line) && item.addr >= op.base &&
                              item.addr <= op.limit)
                           : item.addr == op.line;
      if (hit) sl.inv_writebacks.push_back(index);
    }
  }

  if (!used && !sl.manual.empty()) {
    FakeSlice::Manual manual = sl.manual.front();
    sl.manual.pop_front();
    if (manual.item < 0 || items[manual.item].cleaned < 0) {
      emit(sl, manual.item, manual.shared, manual.ctx, false, false);
      used = true;
    }
  }

  if (!used && !sl.dirty.empty() && chance(cfg.p_evict)) {
    int index = sl.dirty[uniform(0, int(sl.dirty.size()) - 1)];
    emit(sl, index, items[index].shared, items[index].owner, false, false);
    used = true;
  }
  if (!used && chance(cfg.p_write_through)) {
    emit(sl, -1, chance(cfg.p_write_through_shared), uniform(0, cfg.store_ctx_limit - 1), false,
         false);
    used = true;
  }

  // Background stores into this slice
  if (chance(cfg.p_store)) {
    add_dirty(random_addr_for_slice(sl.id), uniform(0, cfg.store_ctx_limit - 1),
              chance(cfg.p_store_shared));
  }

  // Fills and MSHRs carry the generation current in the slice
  if (chance(cfg.p_fill)) {
    auto& line = sl.lines[uniform(0, int(sl.lines.size()) - 1)];
    line.valid = true;
    line.gen = sl.gen;
  }
  sl.mshrs.erase(std::remove_if(sl.mshrs.begin(), sl.mshrs.end(),
                                [&](const FakeSlice::Mshr& m) { return m.free_at <= now_; }),
                 sl.mshrs.end());
  if (chance(cfg.p_mshr)) {
    sl.mshrs.push_back({sl.gen, now_ + uniform(cfg.mshr_life_min, cfg.mshr_life_max)});
  }

  // Scrub: one set per period, faster while an acquire waits on it
  bool wanted = view.scrub_due || view.scrub_urgent;
  int period = view.scrub_urgent ? cfg.scrub_urgent_period : cfg.scrub_due_period;
  if (!sl.scrub_running && wanted) {
    sl.scrub_running = true;
    sl.scrub_set = 0;
    sl.scrub_begin_gen = sl.gen;
    sl.scrub_timer = period;
  }
  if (sl.scrub_running) {
    if (sl.scrub_timer > period) sl.scrub_timer = period;
    if (--sl.scrub_timer <= 0) {
      scrub_visit(sl, sl.scrub_set);
      sl.scrub_set++;
      sl.scrub_timer = period;
      if (sl.scrub_set >= cfg.scrub_sets) {
        sl.scrub_running = false;
        sl.wrap = true;
        sl.wrap_gen = sl.scrub_begin_gen;
        sl.scrub_wraps++;
      }
    }
  }
}

// Fake link: acknowledges each write once its delay has passed, earliest due
// first, at most one per cycle
void Env::link_update(FakeLink& link, int index) {
  (void)index;
  link.ack_valid = false;
  int best = -1;
  for (size_t i = 0; i < link.pending.size(); i++) {
    const Write& w = writes[link.pending[i]];
    if (w.due > now_ + 1) continue;
    if (best < 0 || w.due < writes[link.pending[best]].due) best = int(i);
  }
  if (best >= 0) {
    int write = link.pending[best];
    link.pending.erase(link.pending.begin() + best);
    link.ack_valid = true;
    link.ack_write = write;
    writes[write].acked = now_ + 1;
    if (writes[write].status != ST_OK) failed_writes.push_back(write);
  }
}

// Scoreboard
void Env::on_accept(int index) {
  const Cmd& c = cmds[index];
  if (c.is_release()) {
    for (int k = 0; k < kCtx; k++) {
      if (c.covers(k)) releases_of[k].push_back(index);
    }
  }
  if (c.is_range()) {
    range_lines[index].assign(kSlices, {});
    range_sets[index].assign(kSlices, std::vector<int>(kSets, 0));
  }
  if (c.is_release()) {
    bool clean = true;
    for (const FakeSlice& slice : slices) {
      for (int item : slice.dirty) {
        if (items[item].shared || c.covers(items[item].owner)) clean = false;
      }
    }
    cmds[index].clean_at_accept = clean;
  }
}

void Env::on_complete(int index) {
  const Cmd& c = cmds[index];
  if (c.immediate()) {
    if (c.status != ST_OK || c.lines != 0) {
      fail("immediate command completed with status %d lines %d", c.status, c.lines);
    }
    return;
  }
  if (c.is_range()) {
    check_range(c);
    return;
  }
  if (c.is_release()) check_release(c);
  if (c.is_acquire()) {
    acquires_checked++;
    bool bumped = false;
    for (long bump : bumps) {
      if (bump > c.accept && bump < c.first_valid) bumped = true;
    }
    if (!bumped) fail("acquire tag 0x%02x completed without a generation bump", c.tag);
    if (!c.is_release() && (c.status != ST_OK || c.lines != 0)) {
      fail("acquire completed with status %d lines %d", c.status, c.lines);
    }
  }
}

bool Env::pass_matches(const Pass& pass, int ctx) const {
  if (ctx < 0) return pass.all;
  return !pass.all && ((pass.ctx >> ctx) & 1);
}

void Env::check_release(const Cmd& c) {
  const long done = c.first_valid;

  // Every write charged to its contexts or to the shared counter before
  // acceptance is acknowledged first
  for (size_t i = 0; i < writes.size(); i++) {
    const Write& w = writes[i];
    if (w.issue >= c.accept || !(w.shared || c.covers(w.ctx))) continue;
    if (w.acked < 0 || w.acked >= done) {
      fail("release tag 0x%02x ctx %d completed at %ld before write %zu (issued %ld) was acknowledged",
           c.tag, c.ctx, done, i, w.issue);
      break;
    }
  }

  // Every line dirty before acceptance is written and acknowledged first
  for (size_t i = 0; i < items.size(); i++) {
    const Item& item = items[i];
    if (item.dirty >= c.accept || !(item.shared || c.covers(item.owner))) continue;
    if (item.cleaned < 0 || item.cleaned >= done) {
      fail("release tag 0x%02x ctx %d completed while line %llx (dirty at %ld) was not written",
           c.tag, c.ctx, (unsigned long long)item.addr, item.dirty);
      break;
    }
    const Write& w = writes[item.write];
    if (w.acked < 0 || w.acked >= done) {
      fail("release tag 0x%02x completed before the write of line %llx was acknowledged", c.tag,
           (unsigned long long)item.addr);
      break;
    }
  }

  // Releases of one context complete in acceptance order on each source,
  // REL_ACQ included, so a REL_ACQ that waits for its acquire holds back the
  // later releases of its contexts
  for (const Cmd& d : cmds) {
    if (&d == &c || d.src != c.src || !d.is_release()) continue;
    if (d.accept < 0 || d.accept >= c.accept) continue;
    if (!(d.all_contexts() || c.all_contexts() || d.ctx == c.ctx)) continue;
    if (d.first_valid < 0 || d.first_valid >= done) {
      fail("release tag 0x%02x completed ahead of older release tag 0x%02x", c.tag, d.tag);
    }
  }

  std::vector<int> contexts;
  for (int k = 0; k < kCtx; k++) {
    if (c.covers(k)) contexts.push_back(k);
  }
  check_status(c, contexts);
  check_lines(c);
}

// The status must report every failure that the release owes (a failed write
// issued before its acceptance that no earlier release can have reported),
// and nothing worse than the failures that are still unreported
void Env::check_status(const Cmd& c, const std::vector<int>& contexts) {
  status_checks++;
  const long done = c.first_valid;
  const long never = 1L << 60;
  int owed = ST_OK;
  int available = ST_OK;
  for (int k : contexts) {
    // Latest acceptance among the releases of k posted before this one was
    // accepted: they owed, and so reported, every failure issued before it.
    // And per status, the latest time an earlier release can have reported it.
    long reported_issue = -1;
    long report_time[4] = {-1, -1, -1, -1};
    for (int index : releases_of[k]) {
      const Cmd& e = cmds[index];
      if (&e == &c || e.accept >= c.accept) continue;
      if (e.first_valid >= 0 && e.first_valid < c.accept) {
        reported_issue = std::max(reported_issue, e.accept);
      }
      long time = e.first_valid < 0 ? never : e.first_valid;
      for (int level = 1; level < 4; level++) {
        if (e.status < 0 || e.status >= level) report_time[level] = std::max(report_time[level], time);
      }
    }
    for (int index : failed_writes) {
      const Write& w = writes[index];
      if (w.acked >= done || (!w.shared && w.ctx != k)) continue;
      if (w.issue >= reported_issue) available = worst(available, w.status);
      if (w.issue < c.accept && report_time[w.status] <= w.acked) owed = worst(owed, w.status);
    }
  }
  if (c.status < owed) {
    fail("release tag 0x%02x ctx %d status %d, a failure %d is owed", c.tag, c.ctx, c.status, owed);
  }
  if (c.status > available) {
    fail("release tag 0x%02x ctx %d status %d, worst unreported failure is %d", c.tag, c.ctx,
         c.status, available);
  }
}

// Lines: the from-pass writes of the release's own pass, which is the last
// pass of its context that started after acceptance; zero if it skipped
void Env::check_lines(const Cmd& c) {
  line_checks++;
  const long done = c.first_valid;
  const int key = c.all_contexts() ? -1 : c.ctx;
  auto count = [&](int pass) {
    long lines = 0;
    for (const Write& w : writes) {
      if (w.pass_id == pass && (key < 0 || w.shared || w.ctx == key)) lines++;
    }
    return std::min<long>(lines, 0xffff);
  };

  // With every older release of its contexts posted before acceptance, the
  // group starts in the next cycle from the status seen at acceptance
  bool settled = true;
  for (const Cmd& d : cmds) {
    if (&d == &c || !d.is_release() || d.accept < 0 || d.accept >= c.accept) continue;
    if (key >= 0 && !d.covers(key)) continue;
    if (d.first_valid < 0 || d.first_valid >= c.accept) settled = false;
  }

  if (settled) {
    long expected = 0;
    if (!c.clean_at_accept) {
      int own = -1;
      for (size_t p = 0; p < passes.size() && own < 0; p++) {
        if (passes[p].start > c.accept && pass_matches(passes[p], key)) own = int(p);
      }
      if (own < 0 || passes[own].end < 0 || passes[own].end >= done) {
        fail("release tag 0x%02x ctx %d completed without its pass", c.tag, c.ctx);
        return;
      }
      expected = count(own);
    }
    if (c.lines != expected) {
      fail("release tag 0x%02x ctx %d lines %d, expected %ld", c.tag, c.ctx, c.lines, expected);
    }
    return;
  }

  // Otherwise its pass is one of those that ran between acceptance and
  // completion, or it had none
  if (c.lines == 0) return;
  for (size_t p = 0; p < passes.size(); p++) {
    const Pass& pass = passes[p];
    if (pass.start > c.accept && pass.end >= 0 && pass.end < done && pass_matches(pass, key) &&
        count(int(p)) == c.lines) {
      return;
    }
  }
  fail("release tag 0x%02x ctx %d lines %d match no pass of its own", c.tag, c.ctx, c.lines);
}

void Env::check_range(const Cmd& c) {
  const long done = c.first_valid;
  const uint64_t limit = range_limit(c.base, c.len);

  // Writes in flight at acceptance, whatever their counter. The latest answer
  // among the writes it must wait for closes the part of its status window
  // that must be counted.
  long last_waited = c.accept - 1;
  for (size_t i = 0; i < writes.size(); i++) {
    const Write& w = writes[i];
    if (w.issue >= c.accept) continue;
    if (w.acked < 0 || w.acked >= done) {
      fail("range tag 0x%02x completed at %ld before write %zu (issued %ld) was acknowledged",
           c.tag, done, i, w.issue);
      break;
    }
    last_waited = std::max(last_waited, w.acked);
  }

  // Dirty lines of the range written back and acknowledged
  for (const Item& item : items) {
    if (c.len == 0 || item.dirty >= c.accept || item.addr < c.base || item.addr > limit) continue;
    if (item.cleaned < 0 || item.cleaned >= done) {
      fail("range tag 0x%02x left line %llx dirty", c.tag, (unsigned long long)item.addr);
      break;
    }
    if (writes[item.write].acked < 0 || writes[item.write].acked >= done) {
      fail("range tag 0x%02x completed before line %llx was acknowledged", c.tag,
           (unsigned long long)item.addr);
      break;
    }
    last_waited = std::max(last_waited, writes[item.write].acked);
  }

  // Its own writebacks, counted and acknowledged. The next range command is
  // accepted only once this one has finished inside the engine.
  long window_end = done;
  for (const Cmd& d : cmds) {
    if (d.is_range() && d.accept > c.accept) window_end = std::min(window_end, d.accept);
  }
  long expected = 0;
  for (const Write& w : writes) {
    if (w.from_inv && w.issue >= c.accept && w.issue < window_end) {
      expected++;
      if (w.acked < 0 || w.acked >= done) fail("range writeback not acknowledged before completion");
      last_waited = std::max(last_waited, w.acked);
    }
  }
  expected = std::min<long>(expected, 0xffff);
  if (c.lines != expected) fail("range tag 0x%02x lines %d, expected %ld", c.tag, c.lines, expected);

  // Status: every answer of any counter from acceptance to the last answer it
  // waited for counts. Answers up to kRangeEarly cycles before acceptance, and
  // from that last answer to the completion, may count.
  status_checks++;
  int owed = ST_OK;
  int available = ST_OK;
  for (const Write& w : writes) {
    if (w.acked < 0 || w.acked >= done || w.acked < c.accept - kRangeEarly) continue;
    available = worst(available, w.status);
    if (w.acked >= c.accept && w.acked <= last_waited) owed = worst(owed, w.status);
  }
  if (c.status < owed) {
    fail("range tag 0x%02x status %d, an answer %d arrived while it waited", c.tag, c.status, owed);
  }
  if (c.status > available) {
    fail("range tag 0x%02x status %d, worst answer in its window is %d", c.tag, c.status, available);
  }

  // Every line or every set reached its slice
  const int index = int(&c - &cmds[0]);
  if (c.len > 0) {
    bool by_set = uint64_t(c.len) >= uint64_t(kSets) * kSlices;
    if (by_set) {
      for (int s = 0; s < kSlices; s++) {
        for (int set = 0; set < kSets; set++) {
          if (range_sets[index][s][set] != 1) {
            fail("set %d reached slice %d %d times", set, s, range_sets[index][s][set]);
            break;
          }
        }
      }
    } else {
      size_t seen = 0;
      for (int s = 0; s < kSlices; s++) seen += range_lines[index][s].size();
      if (seen != uint64_t(limit - c.base + 1)) {
        fail("range walk sent %zu lines of %llu", seen, (unsigned long long)(limit - c.base + 1));
      }
    }
  }
  range_lines.erase(index);
  range_sets.erase(index);
}

int Env::outstanding() const {
  int count = 0;
  for (const Cmd& c : cmds) {
    if (c.done < 0) count++;
  }
  return count;
}

bool Env::drained() const {
  for (const Cmd& c : cmds) {
    if (c.done < 0) return false;
  }
  for (const FakeLink& link : links) {
    if (!link.pending.empty() || link.ack_valid) return false;
  }
  for (const FakeSlice& slice : slices) {
    if (slice.pass_active || !slice.inv_queue.empty() || !slice.manual.empty()) return false;
  }
  return true;
}

bool Env::drain(long limit) {
  on_cycle = nullptr;
  cfg.p_store = 0.0;
  cfg.p_evict = 0.0;
  cfg.p_write_through = 0.0;
  return run_until([&] { return drained(); }, limit, "drain");
}

void Env::reset_midway(int cycles) {
  Vbth_scope_tb* t = top_.get();
  t->rst_n = 0;
  t->eval();
  for (int i = 0; i < cycles; i++) {
    t->clk = 0;
    t->eval();
    t->clk = 1;
    t->eval();
    now_++;
  }
  t->clk = 0;
  t->eval();
  if (context_->gotError()) fail("assertion failed in the design during reset");

  // The fake slices and links restart too, so nothing issued before reset
  // can be acknowledged or completed afterwards
  writes.clear();
  items.clear();
  passes.clear();
  cmds.clear();
  bumps.clear();
  failed_writes.clear();
  for (auto& list : releases_of) list.clear();
  range_lines.clear();
  range_sets.clear();
  forced_.clear();
  for (int src = 0; src < 2; src++) {
    issue_queue_[src].clear();
    std::fill(tag_owner_[src].begin(), tag_owner_[src].end(), -1);
    cmpl_valid_since_[src] = -1;
  }
  for (FakeSlice& slice : slices) {
    FakeSlice fresh;
    fresh.id = slice.id;
    fresh.lines = slice.lines;
    for (auto& line : fresh.lines) line.valid = false;
    slice = fresh;
  }
  for (FakeLink& link : links) link = FakeLink();
  pass_open_ = -1;
  pass_done_seen_ = 0;
  init_start_ = now_;
  t->rst_n = 1;
  t->eval();
}

void Env::write_coverage(const std::string& path) {
#if VM_COVERAGE
  context_->coveragep()->write(path.c_str());
#else
  (void)path;
#endif
}

void Env::final_checks() {
  for (size_t i = 0; i < cmds.size(); i++) {
    if (cmds[i].done < 0) fail("command %zu never completed", i);
  }
}

}  // namespace scope_tb
