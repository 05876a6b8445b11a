// Reference model of what one slice shows at its ports
#include "tests/slice/slice_ref.h"

#include <algorithm>
#include <cstdarg>
#include <cstdio>

namespace slice_tb {

void Report::error(uint64_t t, const std::string& text) {
  ++errors_;
  if (errors_ <= max_errors_) std::printf("ERROR [cycle %llu] %s\n", (unsigned long long)t, text.c_str());
  if (errors_ == max_errors_) std::printf("ERROR too many errors, stopping\n");
  std::fflush(stdout);
}

void Report::note(const std::string& text) {
  std::printf("%s\n", text.c_str());
  std::fflush(stdout);
}

namespace {
std::string fmt(const char* format, ...) __attribute__((format(printf, 1, 2)));
std::string fmt(const char* format, ...) {
  char text[512];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof text, format, args);
  va_end(args);
  return text;
}

bool same_on(const Bytes& a, const Bytes& b, Mask mask) {
  for (int i = 0; i < kLineBytes; ++i)
    if (bit(mask, i) && a.b[i] != b.b[i]) return false;
  return true;
}

void put_on(Bytes& dst, const Bytes& src, Mask mask) {
  for (int i = 0; i < kLineBytes; ++i)
    if (bit(mask, i)) dst.b[i] = src.b[i];
}

Mask byte_range(int offset, int count) { return (count >= 64 ? ~Mask(0) : ((Mask(1) << count) - 1)) << offset; }

uint64_t value_at(const Bytes& data, int offset, int count) {
  uint64_t value = 0;
  for (int i = count - 1; i >= 0; --i) value = (value << 8) | data.b[offset + i];
  return value;
}

void put_value(Bytes& data, int offset, int count, uint64_t value) {
  for (int i = 0; i < count; ++i) data.b[offset + i] = uint8_t(value >> (8 * i));
}

// The operation table of the interface specification, on a little-endian operand
uint64_t atomic_result(int op, uint64_t old_value, uint64_t operand, uint64_t swap, int count) {
  const uint64_t keep = count == 8 ? ~uint64_t(0) : 0xFFFFFFFFull;
  const uint64_t sign = uint64_t(1) << (8 * count - 1);
  old_value &= keep;
  operand &= keep;
  const bool old_negative = old_value & sign;
  const bool operand_negative = operand & sign;
  const bool signed_less = old_negative != operand_negative ? operand_negative : operand < old_value;
  const bool signed_greater = old_negative != operand_negative ? old_negative : operand > old_value;
  switch (op) {
    case 1: return (old_value + operand) & keep;
    case 2: return signed_less ? operand : old_value;
    case 3: return signed_greater ? operand : old_value;
    case 4: return operand < old_value ? operand : old_value;
    case 5: return operand > old_value ? operand : old_value;
    case 6: return old_value & operand;
    case 7: return old_value | operand;
    case 8: return old_value ^ operand;
    case 9: return operand;
    case 10: return old_value == operand ? swap & keep : old_value;
    default: return old_value;
  }
}
}  // namespace

void GpuImage::add(const StoreRec& st) {
  mask |= st.mask;
  put_on(data, st.data, st.mask);
}

// Bytes of device atomics that may have run between two times
Mask LineState::atomics_between(uint64_t from, uint64_t to) const {
  Mask mask = 0;
  for (const AtomicSpan& span : atomic_spans)
    if (span.t_acc < to && span.t_done > from) mask |= span.mask;
  return mask;
}

GpuImage Model::image_before(const LineState& ls, size_t count) const {
  GpuImage image;
  for (size_t i = 0; i < count && i < ls.stores.size(); ++i) image.add(ls.stores[i]);
  return image;
}

void Model::rebuild_gpu(LineState& ls) const {
  const GpuImage image = image_before(ls, ls.stores.size());
  put_on(ls.gpu, image.data, image.mask);
}

// Put a store into the line's order at a position, after the fact. Positions
// held by requests, the settle queue and write-throughs move up behind it.
// When stores behind it are already settled, it is applied to the committed
// state at once under their bytes.
void Model::insert_store(Line l, size_t position, const StoreRec& st, uint64_t t) {
  LineState& ls = line(l);
  ls.stores.insert(ls.stores.begin() + long(position), st);
  for (auto& [id, o] : out_) {
    if (o.req.line != l) continue;
    if (o.req.op == kStore ? o.store_index >= position : o.store_index > position) ++o.store_index;
  }
  for (auto& entry : settle_queue_)
    if (entry.second.first == l && entry.second.second >= position) ++entry.second.second;
  for (size_t& index : ls.awaiting_wt)
    if (index >= position) ++index;
  for (auto& [when, place] : ls.write_cut_places)
    if (place > position) ++place;
  if (ls.settled > position) {
    Mask later = 0;
    for (size_t i = position + 1; i <= ls.settled && i < ls.stores.size(); ++i) later |= ls.stores[i].mask;
    StoreRec visible = st;
    visible.mask &= ~later;
    DirtyState c = ls.committed;
    apply(c, visible);
    ++ls.settled;
    set_committed(l, ls, c);
    return;
  }
  settle_queue_.push_back({t, {l, position}});
}

Model::Model(Report& report, uint64_t seed) : report_(report), rng_(seed ^ 0x5a5a1234ull) {}

LineState& Model::line(Line l) {
  auto it = lines_.find(l);
  if (it != lines_.end()) return it->second;
  LineState& ls = lines_[l];
  HomeVersion v{0, {}};
  for (auto& byte : v.data.b) byte = uint8_t(rng_());
  ls.home.push_back(v);
  line_order_.push_back(l);
  return ls;
}

Mask Model::dirty_of(Line l) { return line(l).committed.dirty; }

bool Model::pending_load_on(Line l, uint64_t t) const {
  for (const auto& [id, o] : out_)
    if (o.req.line == l && o.req.op != kStore && o.t_acc < t && o.t_rspv > t) return true;
  return false;
}

uint64_t Model::window_start(uint64_t t_acc, Line l) const {
  uint64_t start = last_reset_;
  auto it = std::lower_bound(bumps_.begin(), bumps_.end(), t_acc);
  if (it != bumps_.begin()) start = std::max(start, *(it - 1));
  const LineState& ls = lines_.at(l);
  if (ls.floor_from <= t_acc) start = std::max(start, ls.floor);
  return start;
}

bool Model::home_legal(LineState& ls, int byte, uint8_t value, uint64_t from, uint64_t to) const {
  // The version current at 'from', then every later one up to 'to'
  size_t first = 0;
  for (size_t i = 0; i < ls.home.size(); ++i)
    if (ls.home[i].t <= from) first = i;
  for (size_t i = first; i < ls.home.size() && ls.home[i].t <= to; ++i)
    if (ls.home[i].data.b[byte] == value) return true;
  return false;
}

// ---------------------------------------------------------------------------
// Requests and responses
// ---------------------------------------------------------------------------
void Model::req_accepted(uint64_t t, const Req& req) {
  LineState& ls = line(req.line);
  Outstanding o;
  o.req = req;
  o.t_acc = t;
  if (req.op == kStore) {
    StoreRec st;
    st.t_acc = t;
    st.t_req = t;
    st.scope = req.scope;
    st.ctx = req.ctx;
    st.mask = req.mask;
    st.data = req.data;
    o.store_index = ls.stores.size();
    ls.stores.push_back(st);
    put_on(ls.gpu, req.data, req.mask);
    ls.gpu_mask |= req.mask;
  } else if (req.op == kLoad) {
    o.store_index = ls.stores.size();
    o.window = req.scope == kSys ? t : window_start(t, req.line);
  } else if (req.op == kAtomic) {
    o.store_index = ls.stores.size();
    o.window = req.scope == kSys ? t : window_start(t, req.line);
    AtomicSpan span;
    span.t_acc = t;
    span.mask = byte_range(req.atom_offset, req.atom_wide ? 8 : 4);
    span.requester = req.requester();
    span.ctx = req.ctx;
    span.scope = req.scope;
    ls.atomic_spans.push_back(span);
    ls.gpu_mask |= span.mask;
  }
  out_[req.requester()] = o;
}

void Model::rsp_first_valid(uint64_t t, int requester) {
  auto it = out_.find(requester);
  if (it == out_.end()) {
    report_.error(t, fmt("response for port %d slot %d, which has no request outstanding",
                         requester / kSlots, requester % kSlots));
    return;
  }
  Outstanding& o = it->second;
  o.t_rspv = t;
  if (o.req.op == kStore) {
    LineState& ls = line(o.req.line);
    ls.stores[o.store_index].t_rspv = t;
    settle_queue_.push_back({t, {o.req.line, o.store_index}});
  }
}

void Model::rsp_accepted(uint64_t t, const Rsp& rsp) {
  auto it = out_.find(rsp.requester());
  if (it == out_.end()) return;  // reported at first valid
  Outstanding o = it->second;
  out_.erase(it);
  const Req& req = o.req;
  if (req.op == kAtomic) {
    if (req.scope == kDev)
      check_atomic(t, o, rsp);
    else
      check_far_atomic(t, o, rsp);
    return;
  }
  if (req.op == kStore) {
    if (rsp.status != kRspOk)
      report_.error(t, fmt("%s store to line %s answered status %d, expected OK",
                           req.scope == kSys ? "system" : "device", hex_line(req.line).c_str(), rsp.status));
    return;
  }
  check_load(t, o, rsp);
}

// GPU-written bytes must hold the latest store accepted before the load, or a
// store accepted while it was outstanding, at one store point for the whole
// line. Any other byte must be a value the home held between the window start
// and the response.
void Model::check_load(uint64_t t, const Outstanding& o, const Rsp& rsp) {
  const Req& req = o.req;
  LineState& ls = line(req.line);
  const char* scope = req.scope == kSys ? "system" : "device";
  if (rsp.status == kRspSlverr) {
    if (req.scope == kSys ? ls.taint_t < t : load_may_fail(ls, o.t_acc, t)) {
      ++fig.slverr_loads;
      for (auto& e : ls.error_fills)
        if (e.t > o.t_acc && e.t <= t) e.answered = true;
      return;
    }
    report_.error(t, fmt("%s load of line %s (accepted cycle %llu) answered SLVERR, but no fill it may have waited for was answered with an error, and the line was not marked poisoned",
                         scope, hex_line(req.line).c_str(), (unsigned long long)o.t_acc));
    return;
  }
  if (rsp.status != kRspOk) {
    report_.error(t, fmt("%s load of line %s answered status %d", scope, hex_line(req.line).c_str(), rsp.status));
    return;
  }
  ++fig.loads_checked;

  // Try every store point from acceptance to the first valid cycle
  uint64_t end = o.t_rspv == kNever ? t : o.t_rspv;
  const GpuImage at_acceptance = image_before(ls, o.store_index);
  GpuImage image = at_acceptance;
  const Mask racing = ls.atomics_between(o.t_acc, end);
  size_t k = o.store_index;
  int bad_byte = -1;
  for (;;) {
    bool ok = true;
    for (int i = 0; i < kLineBytes && ok; ++i) {
      if (!bit(req.mask, i) || bit(racing, i)) continue;
      if (bit(image.mask, i))
        ok = rsp.data.b[i] == image.data.b[i];
      else
        ok = home_legal(ls, i, rsp.data.b[i], o.window, end);
      if (!ok && k == o.store_index) bad_byte = i;
    }
    if (ok) {
      if (k != o.store_index) {
        ++fig.loads_saw_later_store;
        bool filled = false;
        for (uint64_t f : ls.fill_times) filled |= f > o.t_acc && f <= end;
        if (!filled) ++fig.hits_saw_later_store;
      }
      return;
    }
    if (k >= ls.stores.size() || ls.stores[k].t_acc >= end) break;
    image.add(ls.stores[k]);
    ++k;
  }

  // Describe the first wrong byte against the value at acceptance
  std::string why;
  if (bad_byte >= 0 && bit(at_acceptance.mask, bad_byte)) {
    why = fmt("byte %d: expected GPU-written %02x, seen %02x", bad_byte, at_acceptance.data.b[bad_byte],
              rsp.data.b[bad_byte]);
  } else if (bad_byte >= 0) {
    size_t first = 0;
    for (size_t i = 0; i < ls.home.size(); ++i)
      if (ls.home[i].t <= o.window) first = i;
    why = fmt("byte %d: seen %02x, home held %02x at the window start (cycle %llu) and %02x at the response",
              bad_byte, rsp.data.b[bad_byte], ls.home[first].data.b[bad_byte], (unsigned long long)o.window,
              ls.home.back().data.b[bad_byte]);
    // Say when the seen value was last current, which tells a stale copy
    for (size_t i = ls.home.size(); i-- > 0;)
      if (ls.home[i].data.b[bad_byte] == rsp.data.b[bad_byte]) {
        why += fmt(" (seen value was home data at cycle %llu)", (unsigned long long)ls.home[i].t);
        break;
      }
  }
  report_.error(t, fmt("%s load ctx %d of line %s mask %s (accepted cycle %llu): %s", scope, req.ctx,
                       hex_line(req.line).c_str(), hex_mask(req.mask).c_str(), (unsigned long long)o.t_acc,
                       why.c_str()));
}

// A device-scope atomic runs once its line's bytes are valid, so stores
// accepted after it may run first. Its old value shows where it ran: a
// point, from its acceptance on, whose bytes match. Its result joins
// the line's stores there.
void Model::check_atomic(uint64_t t, const Outstanding& o, const Rsp& rsp) {
  const Req& req = o.req;
  LineState& ls = line(req.line);
  const int count = req.atom_wide ? 8 : 4;
  const int offset = req.atom_offset;
  const Mask mask = byte_range(offset, count);
  AtomicSpan own;
  for (AtomicSpan& span : ls.atomic_spans)
    if (span.requester == req.requester() && span.t_done == kNever) {
      span.t_done = t;
      own = span;
      break;
    }
  std::string what = fmt("device atomic op %d ctx %d on line %s byte %d (accepted cycle %llu)", req.atom_op, req.ctx,
                         hex_line(req.line).c_str(), offset, (unsigned long long)o.t_acc);
  if (rsp.status != kRspOk) {
    if (rsp.status == kRspSlverr && atomic_may_fail(ls, o.t_acc, t, req.requester())) {
      for (auto& e : ls.error_fills)
        if (e.t > o.t_acc && e.t <= t) e.answered = true;
      return;
    }
    report_.error(t, what + fmt(": status %d, but no fill it may have waited for was answered with an error, and the line was not marked poisoned",
                                rsp.status));
    return;
  }

  // Atomics of the line still waiting for their old value leave their bytes
  // open. A system atomic's result is made at home and reaches the cache only
  // by a later fetch, under the keep bits of the stores that followed its far
  // atomic, so a byte stays open for it only until such a store writes it.
  Mask racing = 0;
  Mask racing_device = 0;
  std::vector<std::pair<Mask, uint64_t>> racing_far;
  for (const AtomicSpan& span : ls.atomic_spans)
    if (span.t_acc < t && span.t_done == kNever) {
      racing |= span.mask;
      if (span.scope == kSys && span.far_shown != kNever)
        racing_far.push_back({span.mask, span.far_shown});
      else
        racing_device |= span.mask;
    }
  auto racing_at = [&]() {
    Mask open = racing_device;
    for (const auto& far : racing_far) open |= far.first;
    return open;
  };
  auto matches = [&](const GpuImage& image, Mask open) {
    for (int i = offset; i < offset + count; ++i) {
      if (bit(open, i)) continue;
      const uint8_t seen = rsp.data.b[i];
      if (bit(image.mask, i) ? seen != image.data.b[i] : !home_legal(ls, i, seen, o.window, t)) return false;
    }
    return true;
  };
  // The last point that matches, so that an atomic that ran behind another
  // one accepted before it lands after that one. We prefer a point that
  // matches on every byte, because a racing byte matches anywhere and would
  // let the atomic pass a later store that its old value rules out.
  GpuImage image = image_before(ls, o.store_index);
  size_t position = o.store_index;
  size_t loose_position = o.store_index;
  size_t next = o.store_index;
  bool found = false;
  bool loose_found = false;
  for (;;) {
    if (matches(image, 0)) {
      found = true;
      position = next;
    }
    if (matches(image, racing_at())) {
      loose_found = true;
      loose_position = next;
    }
    if (next >= ls.stores.size() || ls.stores[next].t_acc >= t) break;
    image.add(ls.stores[next]);
    for (auto& far : racing_far)
      if (ls.stores[next].t_acc > far.second) far.first &= ~ls.stores[next].mask;
    ++next;
  }
  if (!found && loose_found) {
    found = true;
    position = loose_position;
  }
  // Stores on other bytes that had not answered by the atomic's response
  // leave the match as it is, so the atomic goes ahead of them. Placed
  // behind one, it would make every write that carries its result also
  // carry that store, and a system store would hold it behind its
  // write-through.
  const uint64_t answered = o.t_rspv == kNever ? t : o.t_rspv;
  while (found && position > o.store_index && !(ls.stores[position - 1].mask & mask) &&
         ls.stores[position - 1].t_rspv > answered)
    --position;
  if (!found) {
    const GpuImage before = image_before(ls, o.store_index);
    for (int i = offset; i < offset + count; ++i) {
      if (bit(racing, i)) continue;
      const uint8_t seen = rsp.data.b[i];
      if (bit(before.mask, i) ? seen == before.data.b[i] : home_legal(ls, i, seen, o.window, t)) continue;
      report_.error(t, what + fmt(": old byte %d is %02x, expected %s, or a value a later store left", i, seen,
                                  bit(before.mask, i) ? fmt("GPU-written %02x", before.data.b[i]).c_str()
                                                      : "a value the home held since the window start"));
      break;
    }
    position = o.store_index;
  }

  const uint64_t old_value = value_at(rsp.data, offset, count);
  const uint64_t operand = value_at(req.data, offset, count);
  const uint64_t swap = req.atom_op == 10 ? value_at(req.data, offset + count, count) : 0;
  StoreRec st;
  st.t_acc = position < ls.stores.size() ? std::min(ls.stores[position].t_acc, t) : t;
  st.t_req = o.t_acc;
  st.t_rspv = o.t_rspv == kNever ? t : o.t_rspv;
  st.scope = kDev;
  st.ctx = req.ctx;
  st.mask = mask;
  st.atomic = true;
  put_value(st.data, offset, count, atomic_result(req.atom_op, old_value, operand, swap, count));
  // A write that carried the result while the atomic was outstanding
  // already took those bytes home. When the result equals the old value the
  // write may have come before or after it.
  if ((own.written & mask) == mask && same_on(own.written_data, st.data, mask)) {
    if (old_value == value_at(st.data, offset, count))
      st.maybe = mask;
    else
      st.clean = mask;
  }
  insert_store(req.line, position, st, t);

  // A writeback that took the result home while the atomic was outstanding
  // cut the line's stores before the atomic joined them, so its place still
  // sits in front of the atomic. Move it behind, or a far atomic sent behind
  // that writeback would land under the result it was performed on.
  if (st.clean == mask)
    for (const auto& [when, data] : own.writes) {
      auto place = ls.write_cut_places.find(when);
      if (place != ls.write_cut_places.end() && place->second == position && same_on(data, st.data, mask))
        place->second = position + 1;
    }
  rebuild_gpu(ls);
}

// A line is marked poisoned from its poisoned fill until a device fetch of
// the line is answered OK, or until it leaves the cache. A load or device
// atomic refuses a marked line while it is current or dirty. Once an acquire
// has made it stale, and it is clean, the lookup fetches it again instead.
// The line counts as marked at the lookup unless an acquire came between the
// poisoned fill and the acceptance and the line stayed clean until the answer.
bool Model::poison_marked(const LineState& ls, uint64_t t_acc, uint64_t t, int requester) const {
  for (const ErrorFill& e : ls.error_fills) {
    if (e.status != kCmplPoison || e.t > t_acc) continue;
    bool fetched = false;
    for (uint64_t f : ls.fetch_times) fetched |= f > e.t && f <= t_acc;
    if (fetched) continue;
    bool stale = false;
    for (uint64_t b : bumps_) stale |= b > e.t && b < t_acc;
    if (stale && clean_during(ls, t_acc, t, requester)) continue;
    return true;
  }
  return false;
}

// A write carries poison only while the line is marked. A dirty line is
// never fetched, and the slice's requests reach the link in order, so a
// write that read the mark leaves ahead of the read that clears it.
bool Model::marked_at_write(const LineState& ls, uint64_t t) const {
  for (const ErrorFill& e : ls.error_fills) {
    if (e.status != kCmplPoison || e.t >= t) continue;
    bool fetched = false;
    for (uint64_t f : ls.fetch_times) fetched |= f > e.t && f < t;
    if (!fetched) return true;
  }
  return false;
}

// No dirty byte from the acceptance to the answer, as far as the ports show.
// A store accepted shortly before or during the load may have reached the
// tag ahead of the lookup, and a write of the line in that time means it was
// dirty when the lookup came.
// Stores accepted this many cycles ahead of a load may reach the tags after it
constexpr uint64_t kStoreAhead = 16;

bool Model::clean_during(const LineState& ls, uint64_t t_acc, uint64_t t, int requester) const {
  if (ls.committed.dirty || ls.committed.optional) return false;
  for (size_t i = ls.settled; i < ls.stores.size(); ++i)
    if (ls.stores[i].scope == kDev && ls.stores[i].t_acc < t) return false;
  const uint64_t from = t_acc > kStoreAhead ? t_acc - kStoreAhead : 0;
  for (const StoreRec& st : ls.stores)
    if (st.t_acc >= from && st.t_acc < t) return false;
  for (const AtomicSpan& span : ls.atomic_spans)
    if (span.requester != requester && span.t_done >= from && span.t_acc < t) return false;
  auto write = ls.write_cuts.lower_bound(from);
  return write == ls.write_cuts.end() || write->first > t;
}

void Model::mshrs_idle(uint64_t t) {
  if (!idle_runs_.empty() && idle_runs_.rbegin()->second + 1 == t)
    idle_runs_.rbegin()->second = t;
  else
    idle_runs_[t] = t;
}

// A cycle in (from, to) in which no MSHR was live
bool Model::mshrs_idle_between(uint64_t from, uint64_t to) const {
  auto run = idle_runs_.upper_bound(to);
  while (run != idle_runs_.begin()) {
    --run;
    if (run->second <= from) return false;
    if (run->first < to) return true;
  }
  return false;
}

// A device load is refused on a line marked poisoned, or when a fill it
// waited for was answered with an error. A link error or timeout leaves no
// mark, and is taken here as the refusal of any later load of the line.
bool Model::load_may_fail(const LineState& ls, uint64_t t_acc, uint64_t t) const {
  for (const ErrorFill& e : ls.error_fills)
    if (e.t < t && (e.t > t_acc || e.status != kCmplPoison)) return true;
  return poison_marked(ls, t_acc, t, -1);
}

// A device atomic is refused on a line marked poisoned, or when the fill it
// waited for was answered with an error. That fill is one answered while the
// atomic was outstanding, or one answered before it with no good fill of the
// line in between, whose MSHR the atomic may still have found live. The MSHR
// of a poisoned fill was gone once a cycle with no MSHR live has passed.
bool Model::atomic_may_fail(const LineState& ls, uint64_t t_acc, uint64_t t, int requester) const {
  if (poison_marked(ls, t_acc, t, requester)) return true;
  for (const ErrorFill& e : ls.error_fills) {
    if (e.t > t) continue;
    if (e.t > t_acc) return true;
    if (e.status == kCmplPoison && mshrs_idle_between(e.t + 2, t_acc)) continue;
    bool superseded = false;
    for (uint64_t f : ls.ok_fill_times) superseded |= f > e.t && f <= t_acc;
    if (!superseded) return true;
  }
  return false;
}

// A system-scope atomic returns exactly the old value the home had when it
// performed the far atomic. Its result then stands for the GPU's bytes, as
// a store that the home already holds.
void Model::check_far_atomic(uint64_t t, const Outstanding& o, const Rsp& rsp) {
  const Req& req = o.req;
  LineState& ls = line(req.line);
  const int count = req.atom_wide ? 8 : 4;
  const int offset = req.atom_offset;
  for (AtomicSpan& span : ls.atomic_spans)
    if (span.requester == req.requester() && span.t_done == kNever) {
      span.t_done = t;
      break;
    }
  far_claimed_.erase(req.requester());
  std::string what = fmt("system atomic op %d ctx %d on line %s byte %d (accepted cycle %llu)", req.atom_op, req.ctx,
                         hex_line(req.line).c_str(), offset, (unsigned long long)o.t_acc);
  // Far atomics of one place may be answered in any order, so the answer is
  // paired with the one whose operands and old value it shows, and only
  // failing that with the oldest one of its place
  const uint64_t operand = value_at(req.data, offset, count);
  const uint64_t swap = req.atom_op == 10 ? value_at(req.data, offset + count, count) : 0;
  const uint64_t seen = value_at(rsp.data, offset, count);
  auto performed = ls.far_atomics.end();
  for (auto it = ls.far_atomics.begin(); it != ls.far_atomics.end(); ++it)
    if (it->offset == offset && it->bytes == count && it->t > o.t_acc && it->op == req.atom_op &&
        it->operand == operand && it->swap == swap && (rsp.status != kRspOk || it->old_value == seen)) {
      performed = it;
      break;
    }
  for (auto it = ls.far_atomics.begin(); it != ls.far_atomics.end() && performed == ls.far_atomics.end(); ++it)
    if (it->offset == offset && it->bytes == count && it->t > o.t_acc) performed = it;
  const bool refused = rsp.status == kRspSlverr && performed != ls.far_atomics.end() && performed->failed;

  // A dirty line marked poisoned refuses it: nothing is sent and the dirty bytes stay
  bool dirty = ls.committed.dirty != 0;
  for (size_t i = ls.settled; i < ls.stores.size() && ls.stores[i].t_acc < t; ++i)
    dirty |= ls.stores[i].scope == kDev;
  // An eviction may have taken those bytes home before the answer. A dirty
  // write of the line that showed after both the mark and the acceptance
  // means the line was dirty and marked while the atomic was outstanding.
  if (ls.poison_t < t) {
    auto write = ls.write_cuts.upper_bound(std::max(ls.poison_t, o.t_acc));
    dirty |= write != ls.write_cuts.end() && write->first < t;
  }
  if (rsp.status == kRspSlverr && performed == ls.far_atomics.end() && ls.poison_t < t && dirty) return;
  if (rsp.status != kRspOk && !refused) {
    report_.error(t, what + fmt(": status %d, and its far atomic was not answered with an error", rsp.status));
    if (performed != ls.far_atomics.end()) ls.far_atomics.erase(performed);
    return;
  }
  if (performed == ls.far_atomics.end()) {
    report_.error(t, what + ": answered OK with no far atomic of that place sent to the link");
    return;
  }
  if (!refused && seen != performed->old_value)
    report_.error(t, what + fmt(": old value %#llx, the home held %#llx", (unsigned long long)seen,
                                (unsigned long long)performed->old_value));
  // Stores performed once the line had left the cache stay dirty over the
  // result. With a writeback ahead of the far atomic, those are the stores it
  // did not carry. With none, the line was clean at the atomic's lookup. The
  // atomic may have waited there behind a fill, so the requests that came
  // before the drop are those accepted ahead of it, those that a write of the
  // line took home before the far atomic left, and system stores whose
  // write-through left before it.
  uint64_t cut = performed->accepted;
  if (performed->writeback) {
    auto write = ls.write_cuts.find(performed->writeback);
    cut = write != ls.write_cuts.end() ? write->second : performed->writeback;
  } else {
    for (auto it = ls.write_cuts.upper_bound(performed->accepted);
         it != ls.write_cuts.end() && it->first < performed->shown; ++it)
      cut = std::max(cut, it->second);
    for (const StoreRec& st : ls.stores)
      if (st.scope == kSys && !st.far && st.t_acc >= cut && st.t_wt < performed->shown) cut = st.t_acc + 1;
  }
  size_t position = 0;
  while (position < ls.stores.size() && ls.stores[position].t_acc < cut) ++position;
  // Behind the writeback, the far atomic goes after exactly the stores it carried
  if (performed->writeback) {
    auto place = ls.write_cut_places.find(performed->writeback);
    if (place != ls.write_cut_places.end()) position = std::min(place->second, ls.stores.size());
  }
  // Far atomics of one line land in the order the home performed them,
  // which need not be the order they were accepted in
  for (size_t i = 0; i < position; ++i)
    if (ls.stores[i].far && ls.stores[i].t_home > performed->t) {
      position = i;
      break;
    }
  for (size_t i = position; i < ls.stores.size(); ++i)
    if (ls.stores[i].far && ls.stores[i].t_home < performed->t) position = i + 1;
  StoreRec st;
  st.t_acc = cut;
  st.t_req = o.t_acc;
  st.t_home = performed->t;
  st.t_rspv = t;
  st.scope = kSys;
  st.ctx = req.ctx;
  st.mask = byte_range(offset, count);
  st.far = true;
  st.atomic = true;
  st.wt_matched = true;
  put_value(st.data, offset, count, atomic_result(req.atom_op, performed->old_value, operand, swap, count));
  ls.far_atomics.erase(performed);
  insert_store(req.line, position, st, t);
  rebuild_gpu(ls);
}

// ---------------------------------------------------------------------------
// Link requests and fills
// ---------------------------------------------------------------------------
void Model::lreq_shown(uint64_t t, const Lreq& lreq) {
  if (lreq.kind == kLreqRead) {
    if (lreq.slice != 0 && kNumSlices == 1)
      report_.error(t, fmt("read of line %s names slice %d", hex_line(lreq.line).c_str(), lreq.slice));
    if (mshr_line_.count(lreq.mshr))
      report_.error(t, fmt("read of line %s uses MSHR %d, whose read of line %s has no fill yet",
                           hex_line(lreq.line).c_str(), lreq.mshr, hex_line(mshr_line_[lreq.mshr]).c_str()));
    // A read counts as a device load's when no system load of the line waits
    bool device = false, system = false;
    for (const auto& [id, o] : out_)
      if (o.req.line == lreq.line && o.req.op != kStore && o.t_acc < t && o.t_rspv > t)
        (o.req.scope == kDev ? device : system) = true;
    mshr_device_[lreq.mshr] = device && !system;
    if (!pending_load_on(lreq.line, t))
      report_.error(t, fmt("read of line %s with no load or atomic of that line outstanding (a store must allocate without a fetch)",
                           hex_line(lreq.line).c_str()));
    return;
  }
  if (lreq.kind == kLreqAtomic) {
    if (mshr_line_.count(lreq.mshr))
      report_.error(t, fmt("far atomic of line %s uses MSHR %d, whose request of line %s has no answer yet",
                           hex_line(lreq.line).c_str(), lreq.mshr, hex_line(mshr_line_[lreq.mshr]).c_str()));
    // Its system atomic: the oldest one of the line with no far atomic yet,
    // preferring one of the same op, width and place
    const int offset = int(lreq.raw.get(lreq_f::kAtomOffset, 6));
    const int wide = int(lreq.raw.get(lreq_f::kAtomWide, 1));
    int claim = -1;
    uint64_t accepted = kNever;
    for (int pass = 0; pass < 3 && claim < 0; ++pass)
      for (const auto& [id, o] : out_)
        if (o.req.line == lreq.line && o.req.op == kAtomic && o.req.scope == kSys && o.t_acc < t &&
            (pass == 2 || !far_claimed_.count(id)) && o.t_acc < accepted &&
            (pass > 0 || (o.req.atom_op == lreq.atom_op && o.req.atom_offset == offset && o.req.atom_wide == wide))) {
          accepted = o.t_acc;
          claim = id;
        }
    if (claim < 0) {
      report_.error(t, fmt("far atomic of line %s with no system-scope atomic of that line outstanding",
                           hex_line(lreq.line).c_str()));
      return;
    }
    far_claimed_.insert(claim);
    for (AtomicSpan& span : line(lreq.line).atomic_spans)
      if (span.requester == claim && span.t_done == kNever && span.far_shown == kNever) {
        span.far_shown = t;
        break;
      }
    // The line's dirty bytes go home first: a device store accepted before
    // the atomic and not yet written back leaves a write ahead of the far
    // atomic. A device atomic may run after a later request, so it counts
    // only once it has answered, and from its acceptance on.
    LineState& ls = line(lreq.line);
    uint64_t newest_store = 0;
    for (const StoreRec& st : ls.stores) {
      if (st.scope != kDev) continue;
      if (st.atomic ? st.t_rspv < accepted : st.t_acc < accepted)
        newest_store = std::max(newest_store, (st.atomic ? st.t_req : st.t_acc) + 1);
    }
    if (newest_store && ls.last_write_t < newest_store)
      report_.error(t, fmt("far atomic of line %s left with no write of the line since its store of cycle %llu",
                           hex_line(lreq.line).c_str(), (unsigned long long)(newest_store - 1)));
    // The line is dropped at the writeback marked as ahead of it, or at the
    // atomic's lookup when the line was clean
    const uint64_t previous = ls.far_shown.shown;
    ls.far_shown = FarAtomic();
    ls.far_shown.accepted = accepted;
    ls.far_shown.shown = t;
    if (ls.last_writeback_t >= accepted && ls.last_writeback_t > previous) ls.far_shown.writeback = ls.last_writeback_t;
    return;
  }
  if (lreq.kind != kLreqWrite) {
    report_.error(t, fmt("link request kind %d for line %s", lreq.kind, hex_line(lreq.line).c_str()));
    return;
  }
  line(lreq.line).last_write_t = t;
  if (lreq.atom_op) line(lreq.line).last_writeback_t = t;
  writes_.push_back({t, lreq});
  int index = int(writes_.size() - 1);
  if (!inc_queue_.empty()) {
    CycleRec& rec = cycles_[inc_queue_.front() - cycle_base_];
    rec.write = index;
    inc_queue_.pop_front();
  } else {
    write_queue_.push_back(index);
  }
}

Bytes Model::lreq_accepted(uint64_t t, const Lreq& lreq) {
  LineState& ls = line(lreq.line);
  if (lreq.kind == kLreqRead) {
    mshr_line_[lreq.mshr] = lreq.line;
    if (mshr_device_[lreq.mshr]) ++device_reads_;
    ++ls.reads;
    ++fig.reads;
    return ls.home.back().data;
  }
  if (lreq.kind == kLreqWrite) {
    HomeVersion v{t, ls.home.back().data};
    put_on(v.data, lreq.data, lreq.mask);
    ls.home.push_back(v);
  }
  if (lreq.kind == kLreqAtomic) {
    // The home performs the far atomic and answers the line as it was
    mshr_line_[lreq.mshr] = lreq.line;
    mshr_device_[lreq.mshr] = false;
    mshr_atomic_.insert(lreq.mshr);
    const Bytes before = ls.home.back().data;
    const int offset = int(lreq.raw.get(lreq_f::kAtomOffset, 6));
    const int count = lreq.raw.get(lreq_f::kAtomWide, 1) ? 8 : 4;
    const uint64_t old_value = value_at(before, offset, count);
    const uint64_t operand = value_at(lreq.data, offset, count);
    const uint64_t swap = offset + 2 * count <= kLineBytes ? value_at(lreq.data, offset + count, count) : 0;
    HomeVersion v{t, before};
    put_value(v.data, offset, count, atomic_result(lreq.atom_op, old_value, operand, swap, count));
    ls.home.push_back(v);
    FarAtomic performed = ls.far_shown;
    performed.offset = offset;
    performed.bytes = count;
    performed.op = lreq.atom_op;
    performed.operand = operand;
    performed.swap = lreq.atom_op == 10 ? swap : 0;
    performed.old_value = old_value;
    performed.t = t;
    performed.mshr = lreq.mshr;
    ls.far_atomics.push_back(performed);
    return before;
  }
  return ls.home.back().data;
}

Line Model::fill_accepted(uint64_t t, int mshr, int status) {
  auto it = mshr_line_.find(mshr);
  if (it == mshr_line_.end()) {
    report_.error(t, fmt("fill for MSHR %d, which has no read outstanding", mshr));
    return 0;
  }
  Line l = it->second;
  mshr_line_.erase(it);
  LineState& ls = line(l);
  if (mshr_atomic_.erase(mshr)) {
    if (status == kCmplOk) return l;
    // The testbench's home has performed it all the same, and keeps the result
    for (FarAtomic& performed : ls.far_atomics)
      if (performed.mshr == mshr && !performed.failed) {
        performed.failed = true;
        break;
      }
    return l;
  }
  ls.fill_times.push_back(t);
  if (mshr_device_[mshr]) --device_reads_;
  if (status == kCmplOk) {
    ls.ok_fill_times.push_back(t);
    if (mshr_device_[mshr]) ls.fetch_times.push_back(t);
    return l;
  }
  // A device atomic fetches again after a link error or timeout, so a fill
  // that only atomics waited for owes no load an SLVERR
  bool load_waiting = false;
  for (const auto& [id, o] : out_)
    if (o.req.line == l && o.req.op == kLoad && o.t_acc < t) load_waiting = true;
  ls.error_fills.push_back({t, status, !load_waiting && status != kCmplPoison});
  ls.taint_t = std::min(ls.taint_t, t);
  if (status == kCmplPoison) ls.poison_t = std::min(ls.poison_t, t);
  return l;
}

void Model::cpu_write(uint64_t t, Line l, int max_bytes, std::mt19937_64& rng) {
  LineState& ls = line(l);
  HomeVersion v{t, ls.home.back().data};
  int changed = 0;
  int count = 1 + int(rng() % uint64_t(max_bytes));
  for (int n = 0; n < count * 4 && changed < count; ++n) {
    int i = int(rng() % kLineBytes);
    if (bit(ls.gpu_mask, i)) continue;
    v.data.b[i] = uint8_t(v.data.b[i] + 1 + rng() % 255);
    ++changed;
  }
  if (changed) {
    if (ls.home.back().t == t)
      ls.home.back() = v;
    else
      ls.home.push_back(v);
  }
}

void Model::inv_accepted_now(uint64_t t, const InvOp& op) { inv_now_.push_back({t, op}); }

void Model::inv_finished_now(uint64_t t) {
  for (const auto& [t_op, op] : inv_now_)
    for (Line l : line_order_)
      if (op.covers(l)) {
        LineState& ls = lines_[l];
        ls.floor = std::max(ls.floor, t_op);
        ls.floor_from = t;
      }
  inv_now_.clear();
}

// ---------------------------------------------------------------------------
// Cycles and lazy processing
// ---------------------------------------------------------------------------
void Model::cycle(const CycleRec& rec) {
  cycles_.push_back(rec);
  uint64_t seq = cycle_base_ + cycles_.size() - 1;
  if (!rec.has_inc) return;
  if (!write_queue_.empty()) {
    int index = write_queue_.front();
    write_queue_.pop_front();
    cycles_.back().write = index;
    if (writes_[index].t < rec.t)
      report_.error(rec.t, fmt("write of line %s showed at cycle %llu, before its increment",
                               hex_line(writes_[index].lreq.line).c_str(), (unsigned long long)writes_[index].t));
  } else {
    inc_queue_.push_back(seq);
  }
}

// A cycle is processed only once the writes of all earlier increments have
// shown, because a write can wait behind link backpressure long after the
// cycle its dirty state was cleared.
void Model::process(uint64_t now) {
  while (!cycles_.empty()) {
    uint64_t seq = cycle_base_;
    if (!inc_queue_.empty() && seq >= inc_queue_.front()) break;
    if (cycles_.front().t > now) break;
    process_cycle(cycles_.front());
    cycles_.pop_front();
    ++cycle_base_;
  }
}

void Model::process_cycle(CycleRec& rec) {
  settle_until(rec.t - 1);
  if (rec.has_inc && !rec.lost && rec.write >= 0) process_write(rec.t, rec.inc, writes_[rec.write]);
  if (rec.check_stat) check_stat(rec.t, rec.stat);
  settle_until(rec.t);
  if (rec.pass_start) start_pass(rec);
  if (rec.pass_done) end_pass(rec.t);
  if (rec.inv_accept) {
    InvRec inv;
    inv.t = rec.t;
    inv.op = rec.inv;
    for (Line l : dirty_lines_)
      if (rec.inv.covers(l)) inv.need[l] = lines_[l].committed.dirty;
    invs_.push_back(inv);
  }
  if (rec.inv_finish) {
    for (const auto& inv : invs_)
      for (const auto& [l, mask] : inv.need)
        if (mask)
          report_.error(rec.t, fmt("range walk (accepted cycle %llu) finished, but line %s kept dirty bytes %s unwritten",
                                   (unsigned long long)inv.t, hex_line(l).c_str(), hex_mask(mask).c_str()));
    invs_.clear();
  }
}

void Model::settle_until(uint64_t t) {
  std::vector<std::pair<uint64_t, std::pair<Line, size_t>>> later;
  while (!settle_queue_.empty() && settle_queue_.front().first <= t) {
    auto [when, where] = settle_queue_.front();
    settle_queue_.pop_front();
    // An atomic put in behind a store that has not answered yet waits for it
    const LineState& ls = line(where.first);
    size_t upto = where.second;
    for (size_t i = ls.settled; i < where.second && i < ls.stores.size(); ++i)
      if (ls.stores[i].t_rspv > when) {
        upto = i;
        break;
      }
    if (upto < where.second) {
      later.push_back({t + 1, where});
      if (upto == ls.settled) continue;
      settle(where.first, upto - 1, when);
      continue;
    }
    settle(where.first, where.second, when);
  }
  for (const auto& entry : later) settle_queue_.push_back(entry);
}

void Model::apply(DirtyState& s, const StoreRec& st) const {
  // A store of another context than an optional atomic's may have shared the
  // line, and that stays true after a later store covers the atomic's bytes
  const uint32_t optional_other = s.optional ? s.optional_ctx & ~(1u << st.ctx) : 0;
  put_on(s.image, st.data, st.mask);
  s.optional &= ~st.mask;
  if (!s.optional) s.optional_ctx = 0;
  if (st.scope == kDev) {
    s.optional |= st.maybe;
    if (st.maybe) s.optional_ctx |= 1u << st.ctx;
    if (st.maybe && s.dirty && s.owner != st.ctx) s.maybe_shared = true;
    const Mask dirty = st.mask & ~st.clean & ~st.maybe;
    if (!dirty) return;
    if (optional_other) s.maybe_shared = true;
    if (!s.dirty) {
      s.owner = st.ctx;
      s.shared = false;
    } else if (s.owner != st.ctx) {
      s.shared = true;
    }
    s.dirty |= dirty;
  } else {
    s.dirty &= ~st.mask;
    if (!s.dirty) s.shared = false;
    if (!s.dirty && !s.optional) s.maybe_shared = false;
  }
}

void Model::set_committed(Line l, LineState& ls, const DirtyState& s) {
  ls.committed = s;
  if (s.dirty)
    dirty_lines_.insert(l);
  else
    dirty_lines_.erase(l);
}

Acct Model::expected_acct(const DirtyState& s) const {
  Acct a;
  a.shared = s.shared;
  a.ctx = s.owner;
  return a;
}

bool Model::acct_matches(const Acct& seen, const Acct& expected) const {
  if (seen.shared != expected.shared) return false;
  return seen.shared || seen.ctx == expected.ctx;
}

// Apply every store of the line up to and including 'upto'
void Model::settle(Line l, size_t upto, uint64_t t) {
  LineState& ls = line(l);
  if (upto >= ls.stores.size() || upto < ls.settled) return;
  DirtyState s = ls.committed;
  for (size_t i = ls.settled; i <= upto; ++i) {
    StoreRec& st = ls.stores[i];
    if (st.scope == kSys && !st.wt_matched) {
      st.wt_acct.shared = s.dirty && (s.owner != st.ctx || s.shared);
      st.wt_acct.ctx = st.ctx;
      ls.awaiting_wt.push_back(i);
      report_.error(t, fmt("system store ctx %d to line %s (accepted cycle %llu) answered before its write-through increment",
                           st.ctx, hex_line(l).c_str(), (unsigned long long)st.t_acc));
    }
    apply(s, st);
  }
  ls.settled = upto + 1;
  set_committed(l, ls, s);
}

void Model::process_write(uint64_t t, const Inc& inc, const WriteObs& w) {
  const Lreq& lreq = w.lreq;
  LineState& ls = line(lreq.line);
  ++fig.writes_matched;
  std::string where = fmt("write of line %s mask %s (increment cycle %llu)", hex_line(lreq.line).c_str(),
                          hex_mask(lreq.mask).c_str(), (unsigned long long)t);
  if (!acct_matches(lreq.acct, inc.acct) || lreq.acct.epoch != inc.acct.epoch)
    report_.error(t, where + ": write carries " + lreq.acct.str() + " but its increment " + inc.acct.str());
  if (!lreq.mask) report_.error(t, where + ": empty byte mask");
  if (lreq.poison && !marked_at_write(ls, w.t))
    report_.error(t, where + ": poison set, but the line was not marked poisoned (no poisoned fill since its last fetch)");
  if (inc.from_pass && !pass_.active) report_.error(t, where + ": increment marked from_pass outside a pass");
  if (inc.from_pass && pass_.active) check_scan_saw(t, lreq.line, where);
  if (inc.from_inv) {
    bool covered = false;
    for (const auto& inv : invs_) covered |= inv.op.covers(lreq.line);
    if (!covered) report_.error(t, where + ": increment marked from_inv, but no range-walk operation covers the line");
  }
  if (inc.acct.shared) ++fig.acct_shared;
  if (!inc.from_pass && !inc.from_inv && match_write_through(t, inc, w, ls)) return;
  match_dirty_write(t, inc, w, ls);
}

bool Model::match_write_through(uint64_t t, const Inc& inc, const WriteObs& w, LineState& ls) {
  const Lreq& lreq = w.lreq;
  std::string where = fmt("write-through of line %s mask %s (increment cycle %llu)", hex_line(lreq.line).c_str(),
                          hex_mask(lreq.mask).c_str(), (unsigned long long)t);

  // A store already applied (reported when it answered)
  if (!ls.awaiting_wt.empty()) {
    StoreRec& st = ls.stores[ls.awaiting_wt.front()];
    if (st.mask == lreq.mask && same_on(st.data, lreq.data, st.mask)) {
      if (!acct_matches(inc.acct, st.wt_acct))
        report_.error(t, where + ": charged " + inc.acct.str() + ", expected " + st.wt_acct.str());
      st.wt_matched = true;
      st.t_wt = w.t;
      ls.awaiting_wt.pop_front();
      ++fig.write_throughs;
      written(t, lreq.line, lreq.mask, false, false);
      return true;
    }
  }

  // The next system store of the line, with every store before it
  size_t j = ls.settled;
  while (j < ls.stores.size() && ls.stores[j].t_acc < t && (ls.stores[j].scope != kSys || ls.stores[j].far)) ++j;
  if (j >= ls.stores.size() || ls.stores[j].t_acc >= t) return false;
  StoreRec& st = ls.stores[j];
  if (st.mask != lreq.mask || !same_on(st.data, lreq.data, st.mask)) return false;
  DirtyState pre = ls.committed;
  for (size_t i = ls.settled; i < j; ++i) apply(pre, ls.stores[i]);
  Acct expected;
  expected.shared = pre.dirty && (pre.owner != st.ctx || pre.shared);
  expected.ctx = st.ctx;
  bool guessed = ls.atomics_between(t > 64 ? t - 64 : 0, t + 1) != 0;
  for (size_t i = ls.settled > 16 ? ls.settled - 16 : 0; i < j; ++i) guessed |= ls.stores[i].atomic;
  guessed |= pre.maybe_shared;
  if (!guessed && !acct_matches(inc.acct, expected)) {
    std::string state = pre.dirty ? fmt("line dirty %s owner %d%s", hex_mask(pre.dirty).c_str(), pre.owner,
                                        pre.shared ? " shared" : "")
                                   : std::string("line clean");
    report_.error(t, where + fmt(" by ctx %d: charged ", st.ctx) + inc.acct.str() + ", expected " + expected.str() +
                         " (" + state + ")");
  }
  st.wt_matched = true;
  st.t_wt = w.t;
  settle(lreq.line, j, t);
  ++fig.write_throughs;
  written(t, lreq.line, lreq.mask, false, false);
  return true;
}

void Model::match_dirty_write(uint64_t t, const Inc& inc, const WriteObs& w, LineState& ls) {
  const Lreq& lreq = w.lreq;
  const char* kind = inc.from_pass ? "flush" : inc.from_inv ? "range-walk writeback" : "eviction writeback";
  std::string where = fmt("%s of line %s mask %s (increment cycle %llu)", kind, hex_line(lreq.line).c_str(),
                          hex_mask(lreq.mask).c_str(), (unsigned long long)t);

  // Stores that answered by now must be in; stores accepted before now may be
  size_t k_min = ls.settled;
  size_t k_max = ls.settled;
  // A device atomic that answered by now counts as accepted, also one that
  // joined the order at the end in this cycle
  for (size_t i = ls.settled; i < ls.stores.size() && (ls.stores[i].t_acc < t || (ls.stores[i].atomic &&
                                                         ls.stores[i].scope == kDev && ls.stores[i].t_rspv <= t));
       ++i) {
    k_max = i + 1;
    if (ls.stores[i].t_rspv <= t) k_min = i + 1;
  }
  // A device atomic outstanding at the write may already have put its
  // result in. A system atomic never does, because its result is made at home.
  Mask open = 0;
  for (const AtomicSpan& span : ls.atomic_spans)
    if (span.scope == kDev && span.t_acc < t + 1 && span.t_done > t) open |= span.mask;
  for (AtomicSpan& span : ls.atomic_spans)
    if (span.t_acc <= t && span.t_done > t) {
      span.written |= lreq.mask & span.mask;
      put_on(span.written_data, lreq.data, lreq.mask & span.mask);
      if (lreq.mask & span.mask) span.writes.push_back({w.t, lreq.data});
    }
  // A cut whose stores give every written byte is taken first. The bytes of
  // an open atomic are left out of the data only when no such cut exists,
  // because otherwise a store to those bytes that the write carried would
  // match in front of the write as well as behind it.
  DirtyState s;
  size_t k = ls.settled;
  bool found = false;
  for (const Mask unknown : {Mask(0), open}) {
    s = ls.committed;
    k = ls.settled;
    for (;;) {
      const Mask loose = open | s.optional;
      if (k >= k_min && ((s.dirty ^ lreq.mask) & ~loose) == 0 && same_on(s.image, lreq.data, lreq.mask & ~unknown)) {
        found = true;
        break;
      }
      if (k >= k_max || ls.stores[k].scope == kSys) break;
      apply(s, ls.stores[k]);
      ++k;
    }
    if (found || !open) break;
  }

  if (!found) {
    // Report against the state with every answered store in
    DirtyState e = ls.committed;
    for (size_t i = ls.settled; i < k_min; ++i) apply(e, ls.stores[i]);
    std::string why;
    if (e.dirty != lreq.mask)
      why = "expected dirty bytes " + hex_mask(e.dirty) +
            fmt(" (with %zu later stores optional)", k_max - k_min);
    else
      why = "data: " + bytes_diff(e.image, lreq.data, lreq.mask);
    report_.error(t, where + ": " + why);
    // Resynchronise on the written state
    if (k_min > ls.settled) settle(lreq.line, k_min - 1, t);
    DirtyState c = ls.committed;
    c.dirty &= ~lreq.mask;
    c.optional &= ~lreq.mask;
    if (!c.optional) c.optional_ctx = 0;
    if (!c.dirty) c.shared = false;
    if (!c.dirty && !c.optional) c.maybe_shared = false;
    set_committed(lreq.line, ls, c);
    written(t, lreq.line, lreq.mask, inc.from_pass, !inc.from_pass);
    return;
  }

  // The owner is a guess while an atomic sits among the line's recent stores
  bool guessed = open != 0;
  for (size_t i = ls.settled > 16 ? ls.settled - 16 : 0; i < k; ++i) guessed |= ls.stores[i].atomic;
  ls.write_cuts[w.t] = k < ls.stores.size() ? std::min(ls.stores[k].t_acc, t) : t;
  ls.write_cut_places[w.t] = k;
  if (k > ls.settled) settle(lreq.line, k - 1, t);
  guessed |= s.maybe_shared;
  Acct expected = expected_acct(s);
  if (!guessed && !acct_matches(inc.acct, expected))
    report_.error(t, where + ": charged " + inc.acct.str() + ", expected " + expected.str() +
                         fmt(" (owner %d%s)", s.owner, s.shared ? " shared" : ""));
  if (!guessed && inc.from_pass && pass_.active && !pass_.all && !s.shared && !((pass_.ctx >> s.owner) & 1))
    report_.error(t, where + fmt(": line owned by ctx %d and not shared, outside the pass contexts 0x%04x", s.owner,
                                 pass_.ctx));
  if (inc.from_pass)
    ++fig.pass_flushes;
  else if (inc.from_inv)
    ++fig.inv_writes;
  else
    ++fig.evictions;
  DirtyState c = ls.committed;
  c.dirty = 0;
  c.optional = 0;
  c.optional_ctx = 0;
  c.shared = false;
  c.maybe_shared = false;
  set_committed(lreq.line, ls, c);
  written(t, lreq.line, lreq.mask, inc.from_pass, !inc.from_pass);
}

// The scan reads each group once in a pass, before the first flush of any of
// its frames, and a flush writes back only the line its frame held at that
// read. So the flushed line was dirty at the pass start, or a store or atomic
// to it was accepted during the pass before the group's first flush. A line
// that a store brings into a frame after the read is left to a later release.
void Model::check_scan_saw(uint64_t t, Line l, const std::string& where) {
  const uint64_t read_by = pass_.group_read_by.emplace(set_group(line_set(l)), t).first->second;
  if (pass_.dirty_at_start.count(l)) return;
  const LineState& ls = line(l);
  for (const StoreRec& st : ls.stores) {
    const uint64_t t_in = st.t_req ? std::min(st.t_req, st.t_acc) : st.t_acc;
    if (t_in < read_by && st.t_rspv >= pass_.t_start) return;
  }
  for (const AtomicSpan& span : ls.atomic_spans)
    if (span.scope == kDev && span.t_acc < read_by && span.t_done >= pass_.t_start) return;
  report_.error(t, where + fmt(": flushed by the pass started cycle %llu, but the line was clean at its start and "
                               "first stored at or after cycle %llu, when the scan had read its group",
                               (unsigned long long)pass_.t_start, (unsigned long long)read_by));
}

void Model::written(uint64_t t, Line l, Mask mask, bool from_pass, bool drops) {
  if (pass_.active && !from_pass && drops && pass_.required.count(l) &&
      !(pass_.flushed.count(l) && pass_.flushed.at(l) > 0))
    pass_.written_by_other.insert(l);
  if (pass_.active) {
    auto it = pass_.need.find(l);
    if (it != pass_.need.end()) {
      it->second &= ~mask;
      if (!it->second) pass_.need.erase(it);
    }
    if (from_pass) {
      if (pass_.flushed[l] && !pass_.dropped.count(l))
        report_.error(t, fmt("line %s flushed twice in one pass", hex_line(l).c_str()));
      ++pass_.flushed[l];
      pass_.dropped.erase(l);
      ++pass_.flushes;
      pass_.first_flush = std::min(pass_.first_flush, t);
      pass_.last_flush = std::max(pass_.last_flush, t);
    } else if (drops) {
      pass_.dropped.insert(l);
    }
  }
  for (auto& inv : invs_) {
    auto it = inv.need.find(l);
    if (it != inv.need.end()) it->second &= ~mask;
  }
}

void Model::check_stat(uint64_t t, const Stat& stat) {
  ++fig.stat_checks;
  for (Line l : dirty_lines_) {
    LineState& ls = lines_[l];
    const DirtyState& s = ls.committed;
    bool sys_pending = false, other_pending = false;
    for (size_t i = ls.settled; i < ls.stores.size() && ls.stores[i].t_acc < t; ++i) {
      if (ls.stores[i].scope == kSys)
        sys_pending = true;
      else if (ls.stores[i].ctx != s.owner)
        other_pending = true;
    }
    if (sys_pending) continue;
    // An atomic of another context is performed before its response, so it
    // may have made the line shared up to the cycle that response is taken
    for (const AtomicSpan& span : ls.atomic_spans)
      if (span.t_acc < t && span.t_done >= t && (span.scope == kSys || span.ctx != s.owner)) other_pending = true;
    // So may one whose bytes a write may or may not have taken home
    if (s.optional && (s.optional_ctx & ~(1u << s.owner))) other_pending = true;
    if (s.maybe_shared) other_pending = true;
    // An atomic is placed among the stores by its old value, and a later
    // store that covers its bytes hides whether it made the line shared, so
    // the owner is a guess while one sits among the line's recent stores
    for (size_t i = ls.settled > 16 ? ls.settled - 16 : 0; i < ls.settled && i < ls.stores.size(); ++i)
      if (ls.stores[i].atomic && ls.stores[i].ctx != s.owner) other_pending = true;
    bool own_clean = (stat.ctx_clean >> s.owner) & 1;
    bool bad = s.shared ? stat.shared_clean : other_pending ? (own_clean && stat.shared_clean) : own_clean;
    if (bad) {
      report_.error(t, fmt("line %s is dirty (owner %d%s, bytes %s) after its store answered, but %s is high",
                           hex_line(l).c_str(), s.owner, s.shared ? " shared" : "", hex_mask(s.dirty).c_str(),
                           s.shared ? "shared_clean" : fmt("ctx_clean[%d]", s.owner).c_str()));
      return;
    }
  }
}

void Model::start_pass(const CycleRec& rec) {
  if (pass_.active) report_.error(rec.t, "pass_start while a pass runs");
  pass_ = PassRec();
  pass_.active = true;
  pass_.t_start = rec.t;
  pass_.ctx = rec.pass_ctx;
  pass_.all = rec.pass_all;
  for (Line l : dirty_lines_) {
    const DirtyState& s = lines_[l].committed;
    if (rec.pass_all || s.shared || ((rec.pass_ctx >> s.owner) & 1)) {
      pass_.need[l] = s.dirty;
      pass_.required.insert(l);
    }
    pass_.dirty_at_start.insert(l);
  }
  // An atomic whose result may equal its old value leaves its bytes optional
  // though the slice holds them dirty, and an answered store or atomic may
  // still wait to be settled
  for (const auto& [l, ls] : lines_)
    if (ls.committed.optional || ls.settled < ls.stores.size()) pass_.dirty_at_start.insert(l);
}

void Model::end_pass(uint64_t t) {
  if (!pass_.active) {
    report_.error(t, "pass_done without a running pass");
    return;
  }
  int shown = 0;
  for (const auto& [l, mask] : pass_.need) {
    if (shown++ < 4)
      report_.error(t, fmt("pass started cycle %llu (ctx 0x%04x%s) done, but line %s kept bytes %s dirty from before it",
                           (unsigned long long)pass_.t_start, pass_.ctx, pass_.all ? ", all" : "",
                           hex_line(l).c_str(), hex_mask(mask).c_str()));
  }
  ++fig.passes;
  pass_.active = false;
  pass_.t_done = t;
  last_pass_ = pass_;
}

// ---------------------------------------------------------------------------
// Reset, quiet points and the end
// ---------------------------------------------------------------------------
void Model::reset(uint64_t t) {
  // Writes still inside the slice are lost with their increments
  for (uint64_t seq : inc_queue_) cycles_[seq - cycle_base_].lost = true;
  inc_queue_.clear();
  write_queue_.clear();
  process(kNever);
  pass_ = PassRec();
  invs_.clear();
  inv_now_.clear();
  for (auto& [l, ls] : lines_) {
    ls.stores.clear();
    ls.settled = 0;
    ls.gpu_mask = 0;
    ls.committed = DirtyState();
    ls.awaiting_wt.clear();
    ls.error_fills.clear();
    ls.poison_t = kNever;
    ls.taint_t = kNever;
    ls.floor_from = kNever;
    ls.fill_times.clear();
    ls.ok_fill_times.clear();
    ls.fetch_times.clear();
    ls.far_atomics.clear();
    ls.far_shown = FarAtomic();
    ls.last_write_t = 0;
    ls.last_writeback_t = 0;
    ls.atomic_spans.clear();
    ls.write_cuts.clear();
    ls.write_cut_places.clear();
  }
  mshr_atomic_.clear();
  far_claimed_.clear();
  out_.clear();
  settle_queue_.clear();
  dirty_lines_.clear();
  mshr_line_.clear();
  mshr_device_.clear();
  device_reads_ = 0;
  last_reset_ = t;
}

void Model::check_quiet(uint64_t t, const Stat& stat) {
  uint32_t want_ctx = 0;
  bool want_shared = true;
  for (int c = 0; c < kNumCtx; ++c) want_ctx |= 1u << c;
  // A line that may be shared needs its owner's flag or the shared flag low
  uint32_t either_ctx = 0;
  for (Line l : dirty_lines_) {
    const DirtyState& s = lines_[l].committed;
    if (s.shared)
      want_shared = false;
    else if (s.maybe_shared)
      either_ctx |= 1u << s.owner;
    else
      want_ctx &= ~(1u << s.owner);
  }
  // An atomic's bytes that may still be dirty leave clean flags free either way
  bool uncertain = either_ctx != 0;
  for (const auto& [l, ls] : lines_) uncertain |= ls.committed.optional != 0;
  uint32_t seen = stat.ctx_clean & ((1u << kNumCtx) - 1);
  bool wrong = uncertain ? ((seen & ~want_ctx) != 0 || (stat.shared_clean && !want_shared))
                         : (seen != want_ctx || stat.shared_clean != want_shared);
  if (uncertain && stat.shared_clean && (seen & either_ctx) != 0) wrong = true;
  if (wrong)
    report_.error(t, fmt("at rest: ctx_clean 0x%04x shared_clean %d, expected 0x%04x and %d (%zu dirty lines)", seen,
                         stat.shared_clean, want_ctx, want_shared, dirty_lines_.size()));
  if (!stat.inv_idle) report_.error(t, "at rest: inv_idle low");
  if (stat.mshr_live) report_.error(t, "at rest: mshr_live high with no read outstanding");
}

void Model::final_checks(uint64_t t) {
  if (!inc_queue_.empty())
    report_.error(t, fmt("%zu increments never got their link write", inc_queue_.size()));
  if (!write_queue_.empty()) report_.error(t, fmt("%zu link writes never got an increment", write_queue_.size()));
  if (!out_.empty()) report_.error(t, fmt("%zu requests never answered", out_.size()));
  for (const auto& [l, ls] : lines_) {
    if (!ls.awaiting_wt.empty())
      report_.error(t, fmt("line %s: a system store never showed its write-through", hex_line(l).c_str()));
    for (size_t i = ls.settled; i < ls.stores.size(); ++i)
      if (ls.stores[i].scope == kSys && !ls.stores[i].wt_matched)
        report_.error(t, fmt("line %s: a system store never showed its write-through", hex_line(l).c_str()));
    for (const auto& e : ls.error_fills)
      if (!e.answered)
        report_.error(t, fmt("line %s: fill answered with status %d at cycle %llu, but no load of the line waiting for it got SLVERR",
                             hex_line(l).c_str(), e.status, (unsigned long long)e.t));
  }
}

}  // namespace slice_tb
