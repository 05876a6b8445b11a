// GPU-memory model on the host-access master
#include "gmem_model.h"

#include <cinttypes>
#include <cstring>

#include "env.h"

namespace tb {

namespace {
constexpr int kOutstandingLimit = 64;
constexpr int kReadIdLow = 1;
constexpr int kReadIdHigh = 63;
constexpr int kLineSize = 6;  // AxSIZE of one 64-byte beat
constexpr int kLineCache = 2;  // modifiable, not bufferable
}  // namespace

GmemModel::GmemModel(Env& env) : env_(env) {}

uint8_t* GmemModel::line_bytes(uint64_t line) {
  auto found = image_.find(line);
  if (found != image_.end()) return found->second.data();
  std::vector<uint8_t>& bytes = image_[line];
  bytes.resize(kGmemBytes);
  for (int offset = 0; offset < kGmemBytes; ++offset) bytes[offset] = gmem_initial_byte(line * kGmemBytes + offset);
  return bytes.data();
}

uint8_t GmemModel::byte_at(uint64_t line, int offset) const {
  auto found = image_.find(line);
  if (found == image_.end()) return gmem_initial_byte(line * kGmemBytes + offset);
  return found->second[offset];
}

int GmemModel::answer_for(uint64_t line) const {
  auto found = config.error_lines.find(line);
  return found == config.error_lines.end() ? kRespOkay : found->second;
}

Cycle GmemModel::latency() {
  if (config.max_latency <= config.min_latency) return static_cast<Cycle>(config.min_latency);
  return static_cast<Cycle>(env_.rng.range(config.min_latency, config.max_latency));
}

// A write lands in memory when its B is first presented
void GmemModel::apply(Write& write) {
  if (write.applied) return;
  write.applied = true;
  if (answer_failed(answer_for(write.line))) return;
  uint8_t* bytes = line_bytes(write.line);
  for (int offset = 0; offset < kGmemBytes; ++offset)
    if ((write.strb >> offset) & 1) bytes[offset] = write.data[offset];
}

bool GmemModel::read_id_busy(int id) const {
  for (const Read& read : reads_)
    if (read.id == id) return true;
  return false;
}

// Oldest answer of each ID is eligible, and one of those is picked
int GmemModel::pick_read() {
  std::map<int, int> oldest;
  for (size_t index = 0; index < reads_.size(); ++index) {
    auto found = oldest.find(reads_[index].id);
    if (found == oldest.end() || reads_[found->second].order > reads_[index].order)
      oldest[reads_[index].id] = static_cast<int>(index);
  }
  std::vector<int> due;
  for (const auto& entry : oldest)
    if (reads_[entry.second].due <= env_.now) due.push_back(entry.second);
  if (due.empty()) return -1;
  if (config.reorder) return due[env_.rng.below(due.size())];
  int pick = due[0];
  for (int index : due)
    if (reads_[index].order < reads_[pick].order) pick = index;
  return pick;
}

int GmemModel::pick_write() {
  std::map<int, int> oldest;
  for (size_t index = 0; index < writes_.size(); ++index) {
    auto found = oldest.find(writes_[index].id);
    if (found == oldest.end() || writes_[found->second].order > writes_[index].order)
      oldest[writes_[index].id] = static_cast<int>(index);
  }
  std::vector<int> due;
  for (const auto& entry : oldest) {
    const Write& write = writes_[entry.second];
    if (write.have_w && write.due <= env_.now) due.push_back(entry.second);
  }
  if (due.empty()) return -1;
  if (config.reorder) return due[env_.rng.below(due.size())];
  int pick = due[0];
  for (int index : due)
    if (writes_[index].order < writes_[pick].order) pick = index;
  return pick;
}

void GmemModel::drive(Pins& pins) {
  GmemPins& gmem = pins.gmem;
  Random& rng = env_.rng;
  awready_ = rng.chance(config.aw_ready_pct);
  wready_ = rng.chance(config.w_ready_pct);
  arready_ = rng.chance(config.ar_ready_pct);
  gmem.awready = awready_;
  gmem.wready = wready_;
  gmem.arready = arready_;

  // Read answer, held until taken. Order 0 marks a stray one.
  if (!r_shown_ && !stray_rs_.empty() && !read_id_busy(stray_rs_.front())) {
    r_shown_ = true;
    r_order_ = 0;
    gmem.rid = stray_rs_.front();
    gmem.rresp = kRespOkay;
    gmem.rlast = true;
    for (uint8_t& byte : gmem.rdata) byte = rng.byte();
    stray_rs_.pop_front();
  }
  if (!r_shown_ && (!config.hold || config.hold_leak > 0) && rng.chance(config.r_valid_pct)) {
    const int pick = pick_read();
    if (pick >= 0) {
      if (config.hold) --config.hold_leak;
      Read& read = reads_[static_cast<size_t>(pick)];
      const int resp = answer_for(read.line);
      if (answer_failed(resp))
        std::memset(read.data, 0, kGmemBytes);
      else if (!read.sampled)
        for (int offset = 0; offset < kGmemBytes; ++offset) read.data[offset] = byte_at(read.line, offset);
      read.sampled = true;
      r_shown_ = true;
      r_order_ = read.order;
      gmem.rid = read.id;
      gmem.rresp = resp;
      gmem.rlast = true;
      std::memcpy(gmem.rdata, read.data, kGmemBytes);
    }
  }
  gmem.rvalid = r_shown_;
  if (!r_shown_) {
    gmem.rid = static_cast<int>(rng.below(64));
    gmem.rlast = rng.chance(50);
  }

  // Write answer
  if (!b_shown_ && !stray_bs_.empty()) {
    b_shown_ = true;
    b_order_ = 0;
    gmem.bid = stray_bs_.front();
    gmem.bresp = kRespOkay;
    stray_bs_.pop_front();
  }
  if (!b_shown_ && (!config.hold || config.hold_leak > 0) && rng.chance(config.b_valid_pct)) {
    const int pick = pick_write();
    if (pick >= 0) {
      if (config.hold) --config.hold_leak;
      Write& write = writes_[static_cast<size_t>(pick)];
      apply(write);
      b_shown_ = true;
      b_order_ = write.order;
      gmem.bid = write.id;
      gmem.bresp = answer_for(write.line);
    }
  }
  gmem.bvalid = b_shown_;
  if (!b_shown_) gmem.bid = static_cast<int>(rng.below(64));
}

void GmemModel::check_request(const GmemAxPins& ax, bool write) {
  const char* channel = write ? "AW" : "AR";
  if (write && ax.id != 0) env_.error("gmem: AW with AWID %d, host writes use ID 0", ax.id);
  if (!write && (ax.id < kReadIdLow || ax.id > kReadIdHigh))
    env_.error("gmem: AR with ARID %d, host reads use IDs 1 to 63", ax.id);
  if (ax.len != 0 || ax.size != kLineSize || ax.burst != kBurstIncr || (ax.addr & (kGmemBytes - 1)))
    env_.error("gmem: %s addr %#" PRIx64 " len %d size %d burst %d is not one whole line", channel, ax.addr, ax.len,
               ax.size, ax.burst);
  if (ax.cache != kLineCache || ax.lock || ax.prot || ax.qos)
    env_.error("gmem: %s with cache %d lock %d prot %d qos %d, expected 2, 0, 0, 0", channel, ax.cache, ax.lock,
               ax.prot, ax.qos);
}

void GmemModel::check_stable(const Pins& pins) {
  const GmemPins& gmem = pins.gmem;
  if (last_.ar.valid && !last_.arready && !(gmem.ar == last_.ar))
    env_.error("gmem: AR changed or dropped before ARREADY");
  if (last_.aw.valid && !last_.awready && !(gmem.aw == last_.aw))
    env_.error("gmem: AW changed or dropped before AWREADY");
  if (last_.wvalid && !last_.wready &&
      (!gmem.wvalid || gmem.wstrb != last_.wstrb || gmem.wlast != last_.wlast ||
       std::memcmp(gmem.wdata, last_.wdata, kGmemBytes) != 0))
    env_.error("gmem: W changed or dropped before WREADY");
}

void GmemModel::monitor(const Pins& pins) {
  const GmemPins& gmem = pins.gmem;
  const Cycle now = env_.now;

  if (env_.in_reset()) {
    if (env_.reset_settled() &&
        (gmem.ar.valid || gmem.aw.valid || gmem.wvalid || gmem.bready || gmem.rready))
      env_.error("gmem: master valid or ready raised in reset");
    last_ = GmemPins();
    return;
  }
  check_stable(pins);
  last_ = gmem;
  last_.awready = awready_;
  last_.wready = wready_;
  last_.arready = arready_;

  // Answers taken
  if (r_shown_ && gmem.rready && r_order_ == 0) {
    r_shown_ = false;
    ++strays_taken;
  } else if (r_shown_ && gmem.rready) {
    for (size_t index = 0; index < reads_.size(); ++index) {
      if (reads_[index].order != r_order_) continue;
      last_r_[reads_[index].id] = {reads_[index].line, now};
      reads_.erase(reads_.begin() + static_cast<long>(index));
      break;
    }
    r_shown_ = false;
    --outstanding_;
    ++r_count;
  }
  if (b_shown_ && gmem.bready && b_order_ == 0) {
    b_shown_ = false;
    ++strays_taken;
  } else if (b_shown_ && gmem.bready) {
    for (size_t index = 0; index < writes_.size(); ++index) {
      if (writes_[index].order != b_order_) continue;
      env_.host_model.mem_write_answered(writes_[index].ref, answer_for(writes_[index].line));
      writes_.erase(writes_.begin() + static_cast<long>(index));
      break;
    }
    b_shown_ = false;
    --outstanding_;
    ++b_count;
  }

  // Requests taken
  if (gmem.ar.valid && arready_) {
    check_request(gmem.ar, false);
    const uint64_t line = gmem.ar.addr / kGmemBytes;
    for (const Read& other : reads_)
      if (other.id == gmem.ar.id)
        env_.error("gmem: AR reuses ARID %d while the read of line %#" PRIx64 " has no R", other.id, other.line);
    auto previous = last_r_.find(gmem.ar.id);
    if (previous != last_r_.end())
      env_.host_model.read_id_reused(gmem.ar.id, previous->second.first, previous->second.second);
    Read read = {};
    read.order = ++order_;
    read.id = gmem.ar.id;
    read.line = line;
    read.due = now + latency();
    read.sampled = env_.rng.chance(config.sample_at_accept_pct);
    if (read.sampled)
      for (int offset = 0; offset < kGmemBytes; ++offset) read.data[offset] = byte_at(line, offset);
    reads_.push_back(read);
    ++outstanding_;
    ++ar_count;
    last_request = now;
    env_.host_model.mem_read_issued(line);
  }
  if (gmem.aw.valid && awready_) {
    check_request(gmem.aw, true);
    Write write = {};
    write.order = ++order_;
    write.id = gmem.aw.id;
    write.line = gmem.aw.addr / kGmemBytes;
    write.aw_time = now;
    writes_.push_back(write);
    ++outstanding_;
    ++aw_count;
    last_request = now;
  }
  if (gmem.wvalid && wready_) {
    if (!gmem.wlast) env_.error("gmem: W beat without WLAST, every write is one beat");
    WBeat beat;
    std::memcpy(beat.data, gmem.wdata, kGmemBytes);
    beat.strb = gmem.wstrb;
    w_early_.push_back(beat);
  }
  for (Write& write : writes_) {
    if (w_early_.empty()) break;
    if (write.have_w) continue;
    std::memcpy(write.data, w_early_.front().data, kGmemBytes);
    write.strb = w_early_.front().strb;
    w_early_.pop_front();
    write.have_w = true;
    write.due = now + latency();
    write.ref = env_.host_model.mem_write_issued(write.line, write.strb, write.data);
  }
  if (outstanding_ > kOutstandingLimit)
    env_.error("gmem: %d transactions outstanding on the host-access master, the limit is 64", outstanding_);
  peak_outstanding = std::max(peak_outstanding, outstanding_);
}

// The memory finishes every write whose data it holds, and drops the rest
void GmemModel::bridge_reset() {
  for (Write& write : writes_)
    if (write.have_w) apply(write);
  reads_.clear();
  writes_.clear();
  w_early_.clear();
  stray_rs_.clear();
  stray_bs_.clear();
  last_r_.clear();
  outstanding_ = 0;
  r_shown_ = false;
  b_shown_ = false;
  last_ = GmemPins();
}

}  // namespace tb
