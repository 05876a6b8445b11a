// Port adapter test: random AXI bursts against an independent model of burst
// splitting, with a fake slice that answers from a memory model after random
// latency and in random order
#include <algorithm>
#include <array>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_port.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace {

#ifdef TB_SMALL
constexpr unsigned kNumCtx = 8;
constexpr unsigned kNumSlices = 1;
#else
constexpr unsigned kNumCtx = 16;
constexpr unsigned kNumSlices = 2;
#endif
constexpr unsigned kPortId = 1;
constexpr int kLineBytes = 64;
constexpr int kBusBytes = 32;
constexpr int kSlots = 128;
constexpr unsigned kAtomIdBase = 0xF0;  // atomics use their own IDs, as AXI5 asks
// init_done rises this long after reset in the top, once the slices are initialised
constexpr unsigned kSliceInitCycles = 512;

enum Resp { kOkay = 0, kSlvErr = 2, kDecErr = 3 };
enum Burst { kFixed = 0, kIncr = 1, kWrap = 2 };
enum ReqOp { kLoad = 0, kStore = 1, kAtomic = 2 };

using Line = std::array<uint8_t, kLineBytes>;

uint64_t g_cycle = 0;
int g_errors = 0;

void fail(const char* format, ...) {
  va_list args;
  va_start(args, format);
  std::fprintf(stderr, "ERROR cycle %llu: ", static_cast<unsigned long long>(g_cycle));
  std::vfprintf(stderr, format, args);
  std::fprintf(stderr, "\n");
  va_end(args);
  if (++g_errors >= 10) {
    std::fprintf(stderr, "too many errors\n");
    std::exit(1);
  }
}

class Random {
 public:
  explicit Random(uint64_t seed) : engine_(seed) {}
  uint64_t next() { return engine_(); }
  uint32_t below(uint32_t limit) { return limit ? static_cast<uint32_t>(engine_() % limit) : 0; }
  bool chance(unsigned percent) { return below(100) < percent; }

 private:
  std::mt19937_64 engine_;
};

// ---------------------------------------------------------------------------
// Burst model, written from the AXI rules
// ---------------------------------------------------------------------------
struct Visit {
  uint64_t line = 0;
  uint64_t mask = 0;
  Line data{};
  bool sent = false;
  int status = kOkay;
  bool answered = false;
  Line rdata{};
  std::vector<int> beats;
};

struct Transfer {
  bool write = false;
  unsigned id = 0;
  uint64_t addr = 0;
  unsigned len = 0, size = 0, burst = 0, user = 0;
  bool lock = false;
  std::vector<uint64_t> beat_addr;
  std::vector<int> beat_visit;
  bool slverr = false;
  bool atomic = false;
  unsigned atom_op = 0;
  std::vector<Visit> visits;
  std::vector<std::array<uint8_t, kBusBytes>> wdata;
  std::vector<uint32_t> wstrb;
  int w_sent = 0;
  int r_seen = 0;
  bool b_seen = false;
  bool atom_r_seen = false;
  uint64_t start_cycle = 0;
};

using TransferPtr = std::shared_ptr<Transfer>;

unsigned user_ctx(unsigned user) { return user & 0xf; }
unsigned user_scope(unsigned user) { return (user >> 4) & 0x3; }
unsigned user_atom(unsigned user) { return (user >> 6) & 0xf; }

// Beat addresses as the AXI specification defines them
std::vector<uint64_t> beat_addresses(uint64_t addr, unsigned len, unsigned size, unsigned burst) {
  std::vector<uint64_t> result;
  uint64_t bytes = 1ull << size;
  uint64_t count = len + 1;
  uint64_t aligned = (addr / bytes) * bytes;
  uint64_t wrap_bytes = bytes * count;
  uint64_t boundary = (addr / wrap_bytes) * wrap_bytes;
  uint64_t current = addr;
  for (uint64_t beat = 0; beat < count; ++beat) {
    result.push_back(current);
    if (burst == kFixed) continue;
    uint64_t next = (beat == 0 ? aligned : current) + bytes;
    if (burst == kWrap && next == boundary + wrap_bytes) next = boundary;
    current = next;
  }
  return result;
}

// Bytes of the line that one beat moves
uint64_t beat_lanes(uint64_t address, unsigned size) {
  uint64_t bytes = 1ull << size;
  uint64_t low = address % kLineBytes;
  uint64_t high = ((address / bytes) * bytes + bytes) - (address / kLineBytes) * kLineBytes;
  uint64_t mask = 0;
  for (uint64_t byte = low; byte < high && byte < kLineBytes; ++byte) mask |= 1ull << byte;
  return mask;
}

bool decode_error(const Transfer& t) {
  if (t.burst == 3 || t.size > 5) return true;
  if (user_ctx(t.user) >= kNumCtx || user_scope(t.user) > 1) return true;
  uint64_t bytes = 1ull << t.size;
  if (t.burst == kWrap) {
    if (t.len != 1 && t.len != 3 && t.len != 7 && t.len != 15) return true;
    if (t.addr % bytes) return true;
  }
  if (t.burst == kIncr) {
    uint64_t last_byte = (t.addr / bytes) * bytes + (t.len + 1) * bytes - 1;
    if ((last_byte >> 12) != (t.addr >> 12)) return true;
  }
  unsigned op = user_atom(t.user);
  if (!t.write) return op != 0;
  if (op > 10) return true;
  if (op != 0) {
    if (t.len != 0 || t.burst != kIncr || t.addr % bytes) return true;
    if (op == 10) return !(t.size == 3 || t.size == 4);
    return !(t.size == 2 || t.size == 3);
  }
  return false;
}

struct Window {
  uint64_t base = 0, limit = 0;
  bool contains(uint64_t line) const {
    uint64_t page = line >> 6;
    return page >= base && page <= limit;
  }
};

// Visits: runs of beats in one line, or single beats for FIXED
void build_visits(Transfer& t, const Window& window) {
  t.beat_addr = beat_addresses(t.addr, t.len, t.size, t.burst);
  t.slverr = decode_error(t);
  t.atom_op = t.write ? user_atom(t.user) : 0;
  t.atomic = t.write && t.atom_op >= 1 && t.atom_op <= 10;
  t.beat_visit.assign(t.beat_addr.size(), 0);
  if (t.slverr) return;
  for (size_t beat = 0; beat < t.beat_addr.size(); ++beat) {
    uint64_t line = t.beat_addr[beat] / kLineBytes;
    bool fresh = t.visits.empty() || t.burst == kFixed || t.visits.back().line != line;
    if (fresh) {
      Visit visit;
      visit.line = line;
      t.visits.push_back(visit);
    }
    Visit& visit = t.visits.back();
    visit.beats.push_back(static_cast<int>(beat));
    t.beat_visit[beat] = static_cast<int>(t.visits.size() - 1);
    uint64_t lanes = beat_lanes(t.beat_addr[beat], t.size);
    if (!t.write) {
      visit.mask |= lanes;
      continue;
    }
    unsigned half = (t.beat_addr[beat] % kLineBytes) / kBusBytes;
    for (int lane = 0; lane < kBusBytes; ++lane) {
      int byte = half * kBusBytes + lane;
      if (((t.wstrb[beat] >> lane) & 1) && ((lanes >> byte) & 1)) {
        visit.mask |= 1ull << byte;
        visit.data[byte] = t.wdata[beat][lane];
      }
    }
  }
  for (Visit& visit : t.visits) {
    bool atomic_bad = false;
    if (t.atomic) {
      uint64_t lanes = beat_lanes(t.beat_addr[0], t.size);
      unsigned half = (t.beat_addr[0] % kLineBytes) / kBusBytes;
      uint64_t strobes = static_cast<uint64_t>(t.wstrb[0]) << (half * kBusBytes);
      atomic_bad = strobes != lanes;
    }
    if (atomic_bad) {
      visit.status = kSlvErr;
    } else if (!window.contains(visit.line)) {
      visit.status = kDecErr;
    } else if (t.write && visit.mask == 0 && !t.atomic) {
      visit.status = kOkay;
    } else {
      visit.sent = true;
    }
    visit.answered = !visit.sent;
  }
}

int worst_response(const Transfer& t) {
  if (t.slverr) return kSlvErr;
  int worst = kOkay;
  for (const Visit& visit : t.visits) worst = std::max(worst, visit.status);
  return worst;
}

unsigned line_slice(uint64_t line) {
  if (kNumSlices == 1) return 0;
  return ((line >> 0) ^ (line >> 13) ^ (line >> 23) ^ (line >> 33)) & 1;
}

// ---------------------------------------------------------------------------
// Wide port access
// ---------------------------------------------------------------------------
template <std::size_t Words>
void put_bytes(VlWide<Words>& port, const uint8_t* bytes, int count) {
  for (int word = 0; word < static_cast<int>(Words); ++word) {
    uint32_t value = 0;
    for (int byte = 0; byte < 4; ++byte) {
      int index = word * 4 + byte;
      if (index < count) value |= static_cast<uint32_t>(bytes[index]) << (8 * byte);
    }
    port[word] = value;
  }
}

template <std::size_t Words>
uint8_t get_byte(const VlWide<Words>& port, int index) {
  return static_cast<uint8_t>(port[index / 4] >> (8 * (index % 4)));
}

// ---------------------------------------------------------------------------
// Test bench
// ---------------------------------------------------------------------------
struct Options {
  std::string mode = "random";
  uint64_t seed = 1;
  uint64_t transfers = 3000;
  uint64_t max_cycles = 2000000;
  unsigned watchdog = 20000;
};

struct Pending {
  TransferPtr transfer;
  int visit = 0;
  int slot = 0;
  uint64_t due = 0;
  int status = kOkay;
};

class Bench {
 public:
  explicit Bench(const Options& options) : options_(options), random_(options.seed) {
    top_ = std::make_unique<Vtb_port>();
    window_.base = 0x100000;
    window_.limit = 0x1fffff;
  }

  int run();

 private:
  // Traffic shape of a phase
  struct Shape {
    unsigned id_count = 4;
    unsigned error_percent = 3;
    unsigned slice_error_percent = 4;
    unsigned ready_percent = 80;
    unsigned rready_percent = 80;
    unsigned bready_percent = 80;
    unsigned slice_ready_percent = 85;
    unsigned long_latency_percent = 3;
    unsigned issue_percent = 60;
    unsigned atomic_percent = 6;
    unsigned write_percent = 50;
    unsigned outside_percent = 3;
  };

  void reset_model();
  void new_shape();
  TransferPtr make_transfer(bool write);
  void drive();
  void sample();
  void clock();
  void check_r();
  void check_b();
  void slice_accept();
  void slice_respond();
  Line memory_line(uint64_t line);
  bool idle() const;
  void phase_random(uint64_t count);
  void check_idle();
  void phase_latency();
  void phase_throughput();
  void phase_back_to_back();
  void reset_pulse(bool mid_traffic, bool at_once);
  TransferPtr line_transfer(bool write, unsigned id, unsigned size = 5);
  void run_script(uint64_t limit);
  void phase_order();

  Options options_;
  Random random_;
  std::unique_ptr<Vtb_port> top_;
  Window window_;
  Shape shape_;
  bool init_done_ = false;
  bool generate_ = true;
  uint64_t generated_ = 0;
  uint64_t target_ = 0;
  uint64_t progress_cycle_ = 0;

  // Master side
  TransferPtr ar_current_, aw_current_;
  std::deque<TransferPtr> w_queue_;
  std::deque<TransferPtr> ar_script_, aw_script_;
  std::map<unsigned, std::deque<TransferPtr>> reads_by_id_;
  std::map<unsigned, std::deque<TransferPtr>> writes_by_id_;
  std::map<unsigned, std::deque<TransferPtr>> atomics_by_id_;
  unsigned outstanding_reads_ = 0, outstanding_writes_ = 0;
  bool w_valid_ = false;
  bool rready_ = false, bready_ = false;

  // Fake slice
  std::deque<std::pair<TransferPtr, int>> expect_read_lines_, expect_write_lines_;
  std::vector<Pending> pending_;
  bool rsp_presented_ = false;
  bool rsp_hold_ = false;
  Pending rsp_current_;
  bool req_ready_ = false;
  std::map<uint64_t, Line> memory_;
  std::vector<bool> slot_busy_ = std::vector<bool>(kSlots, false);

  // Statistics
  uint64_t stat_r_beats_ = 0, stat_b_ = 0, stat_lines_ = 0, stat_local_errors_ = 0;
  uint64_t stat_bursts_[4] = {0, 0, 0, 0};
  uint64_t stat_atomics_ = 0, stat_slverr_ = 0;
};

Line Bench::memory_line(uint64_t line) {
  auto found = memory_.find(line);
  if (found != memory_.end()) return found->second;
  Line value;
  for (int byte = 0; byte < kLineBytes; ++byte)
    value[byte] = static_cast<uint8_t>((line * 0x9e3779b97f4a7c15ull >> (byte % 56)) + byte * 37);
  return value;
}

void Bench::new_shape() {
  shape_ = Shape();
  unsigned pick = random_.below(6);
  shape_.id_count = pick == 0 ? 1 : pick == 1 ? 48 : 2 + random_.below(8);
  shape_.error_percent = random_.chance(30) ? 0 : 1 + random_.below(6);
  shape_.slice_error_percent = random_.chance(30) ? 0 : random_.below(8);
  shape_.rready_percent = random_.chance(25) ? 100 : 30 + random_.below(71);
  shape_.bready_percent = random_.chance(25) ? 100 : 30 + random_.below(71);
  shape_.slice_ready_percent = random_.chance(25) ? 100 : 40 + random_.below(61);
  shape_.long_latency_percent = random_.below(6);
  shape_.issue_percent = 20 + random_.below(81);
  shape_.write_percent = random_.below(101);
  shape_.atomic_percent = random_.below(12);
  shape_.outside_percent = random_.below(5);
  // Now and then a channel nearly stops, so that slots and ID tables fill up
  unsigned stall = random_.below(8);
  if (stall == 0) shape_.rready_percent = 3;
  if (stall == 1) shape_.bready_percent = 3;
  if (stall == 2) shape_.slice_ready_percent = 10;
}

TransferPtr Bench::make_transfer(bool write) {
  auto t = std::make_shared<Transfer>();
  t->write = write;
  t->start_cycle = g_cycle;
  bool atomic = write && random_.chance(shape_.atomic_percent);
  bool error = random_.chance(shape_.error_percent);

  // Address
  uint64_t page;
  if (random_.chance(shape_.outside_percent)) {
    page = random_.chance(50) ? window_.base - 1 - random_.below(1000) : window_.limit + 1 + random_.below(1000);
  } else {
    page = window_.base + random_.below(static_cast<uint32_t>(window_.limit - window_.base + 1));
  }
  if (random_.chance(20)) page = window_.base + random_.below(4);  // shared lines
  if (random_.chance(5)) page |= static_cast<uint64_t>(random_.below(0x1000)) << 24;
  page &= (1ull << 36) - 1;

  // Shape
  unsigned pick = random_.below(100);
  t->burst = pick < 60 ? kIncr : pick < 80 ? kWrap : kFixed;
  t->size = random_.chance(40) ? 5 : random_.below(6);
  if (t->burst == kWrap) {
    static const unsigned lengths[4] = {1, 3, 7, 15};
    t->len = lengths[random_.below(4)];
    uint64_t bytes = 1ull << t->size;
    t->addr = (page << 12) | (random_.below(4096) & ~(bytes - 1));
  } else if (t->burst == kFixed) {
    t->len = random_.chance(10) ? random_.below(256) : random_.below(8);
    t->addr = (page << 12) | random_.below(4096);
  } else {
    uint64_t bytes = 1ull << t->size;
    unsigned max_beats = random_.chance(15) ? 256 : random_.chance(50) ? 4 : 32;
    t->len = random_.below(max_beats);
    uint64_t span = (t->len + 1) * bytes;
    uint64_t offset = span >= 4096 ? 0 : random_.below(static_cast<uint32_t>(4096 - span + 1));
    if (random_.chance(30)) offset += random_.below(static_cast<uint32_t>(bytes));
    if (offset + span > 4096 && span <= 4096) offset = 4096 - span;
    if (span > 4096) {
      t->len = static_cast<unsigned>(4096 / bytes) - 1;
      offset = 0;
    }
    t->addr = (page << 12) | offset;
  }
  unsigned ctx = random_.below(kNumCtx);
  unsigned scope = random_.below(2);
  unsigned op = 0;

  if (atomic) {
    op = 1 + random_.below(10);
    bool wide = random_.chance(50);
    t->burst = kIncr;
    t->len = 0;
    t->size = op == 10 ? (wide ? 4 : 3) : (wide ? 3 : 2);
    t->addr = (page << 12) | (random_.below(4096) & ~((1ull << t->size) - 1));
  }

  // Error injection, one kind at a time
  if (error) {
    switch (random_.below(atomic ? 9 : 7)) {
      case 0:
        if (kNumCtx < 16) {
          ctx = kNumCtx + random_.below(16 - kNumCtx);
        } else {
          scope = 2 + random_.below(2);
        }
        break;
      case 1: scope = 2 + random_.below(2); break;
      case 2: t->burst = 3; break;
      case 3: t->size = 6 + random_.below(2); break;
      case 4:
        if (write) {
          op = 11 + random_.below(5);
        } else {
          op = 1 + random_.below(15);
        }
        break;
      case 5:
        if (t->burst == kWrap) t->len = 2;
        else t->addr |= 1;
        break;
      case 6:
        if (t->burst == kIncr) {
          t->addr = (t->addr & ~0xfffull) | 0xfc0;
          t->len = 4;
        }
        break;
      case 7: t->len = 1 + random_.below(3); break;
      default: t->addr |= 1; break;
    }
  }
  if (atomic && op == 0) op = 1;
  t->user = ctx | (scope << 4) | (op << 6);
  t->lock = random_.chance(5);

  // ID
  if (write && t->write && user_atom(t->user) >= 1 && user_atom(t->user) <= 10) {
    t->id = kAtomIdBase + random_.below(16);
  } else {
    t->id = random_.below(shape_.id_count);
  }

  // Write data
  if (write) {
    std::vector<uint64_t> beats = beat_addresses(t->addr, t->len, t->size, t->burst);
    for (size_t beat = 0; beat < beats.size(); ++beat) {
      std::array<uint8_t, kBusBytes> data;
      for (auto& byte : data) byte = static_cast<uint8_t>(random_.next());
      uint64_t lanes = t->size <= 5 ? beat_lanes(beats[beat], t->size) : 0;
      unsigned half = (beats[beat] % kLineBytes) / kBusBytes;
      uint32_t lanes32 = static_cast<uint32_t>(lanes >> (half * kBusBytes));
      uint32_t strobes = lanes32;
      unsigned kind = random_.below(100);
      if (kind < 15) strobes = lanes32 & static_cast<uint32_t>(random_.next());
      else if (kind < 18) strobes = 0;
      if (user_atom(t->user) >= 1 && user_atom(t->user) <= 10) {
        strobes = random_.chance(95) ? lanes32 : lanes32 & static_cast<uint32_t>(random_.next());
      }
      t->wdata.push_back(data);
      t->wstrb.push_back(strobes);
    }
  }
  build_visits(*t, window_);
  stat_bursts_[t->burst]++;
  if (t->atomic) stat_atomics_++;
  if (t->slverr) stat_slverr_++;
  return t;
}

void Bench::reset_model() {
  ar_current_.reset();
  aw_current_.reset();
  w_queue_.clear();
  ar_script_.clear();
  aw_script_.clear();
  reads_by_id_.clear();
  writes_by_id_.clear();
  atomics_by_id_.clear();
  outstanding_reads_ = outstanding_writes_ = 0;
  expect_read_lines_.clear();
  expect_write_lines_.clear();
  pending_.clear();
  rsp_presented_ = false;
  std::fill(slot_busy_.begin(), slot_busy_.end(), false);
}

bool Bench::idle() const {
  return !ar_current_ && !aw_current_ && ar_script_.empty() && aw_script_.empty() && w_queue_.empty()
      && outstanding_reads_ == 0
      && outstanding_writes_ == 0 && pending_.empty() && !rsp_presented_;
}

// Inputs for the coming edge
void Bench::drive() {
  Vtb_port* top = top_.get();
  top->init_done = init_done_;
  top->host_base = window_.base;
  top->host_limit = window_.limit;

  // New bursts
  if (generate_ && init_done_ && generated_ < target_) {
    if (!ar_current_ && outstanding_reads_ < 48 && random_.chance(shape_.issue_percent)
        && !random_.chance(shape_.write_percent)) {
      ar_current_ = make_transfer(false);
      generated_++;
    }
    if (!aw_current_ && outstanding_writes_ < 48 && w_queue_.size() < 4
        && random_.chance(shape_.issue_percent) && random_.chance(shape_.write_percent)) {
      aw_current_ = make_transfer(true);
      w_queue_.push_back(aw_current_);
      generated_++;
    }
  }

  // Directed transfers, in script order
  if (init_done_ && !ar_current_ && !ar_script_.empty()) {
    ar_current_ = ar_script_.front();
    ar_script_.pop_front();
  }
  if (init_done_ && !aw_current_ && !aw_script_.empty()) {
    aw_current_ = aw_script_.front();
    aw_script_.pop_front();
    w_queue_.push_back(aw_current_);
  }

  top->arvalid = ar_current_ != nullptr;
  if (ar_current_) {
    top->arid = ar_current_->id;
    top->araddr = ar_current_->addr;
    top->arlen = ar_current_->len;
    top->arsize = ar_current_->size;
    top->arburst = ar_current_->burst;
    top->arlock = ar_current_->lock;
    top->aruser = ar_current_->user;
  } else {
    top->arid = static_cast<uint8_t>(random_.next());
    top->araddr = random_.next() & ((1ull << 48) - 1);
  }
  top->awvalid = aw_current_ != nullptr;
  if (aw_current_) {
    top->awid = aw_current_->id;
    top->awaddr = aw_current_->addr;
    top->awlen = aw_current_->len;
    top->awsize = aw_current_->size;
    top->awburst = aw_current_->burst;
    top->awlock = aw_current_->lock;
    top->awuser = aw_current_->user;
  }

  // W beats follow AW order and may lead their AW
  if (!w_valid_ && !w_queue_.empty() && random_.chance(shape_.issue_percent + 20)) w_valid_ = true;
  top->wvalid = w_valid_;
  if (w_valid_) {
    const Transfer& t = *w_queue_.front();
    put_bytes(top->wdata, t.wdata[t.w_sent].data(), kBusBytes);
    top->wstrb = t.wstrb[t.w_sent];
    top->wlast = t.w_sent == static_cast<int>(t.len);
  }

  rready_ = random_.chance(shape_.rready_percent);
  bready_ = random_.chance(shape_.bready_percent);
  top->rready = rready_;
  top->bready = bready_;

  // Fake slice
  top->req_ready = req_ready_ = random_.chance(shape_.slice_ready_percent);
  if (!rsp_presented_ && !rsp_hold_) {
    std::vector<size_t> due;
    for (size_t index = 0; index < pending_.size(); ++index)
      if (pending_[index].due <= g_cycle) due.push_back(index);
    if (!due.empty()) {
      size_t index = due[random_.below(static_cast<uint32_t>(due.size()))];
      rsp_current_ = pending_[index];
      pending_.erase(pending_.begin() + static_cast<long>(index));
      rsp_presented_ = true;
    }
  }
  top->rsp_valid = rsp_presented_;
  if (rsp_presented_) {
    top->rsp_slot = rsp_current_.slot;
    top->rsp_status = rsp_current_.status == kOkay ? 0 : rsp_current_.status == kSlvErr ? 1 : 2;
    const Visit& visit = rsp_current_.transfer->visits[rsp_current_.visit];
    Line data = visit.rdata;
    if (rsp_current_.transfer->write && !rsp_current_.transfer->atomic) {
      for (auto& byte : data) byte = static_cast<uint8_t>(random_.next());
    }
    put_bytes(top->rsp_data, data.data(), kLineBytes);
  }
}

void Bench::check_r() {
  Vtb_port* top = top_.get();
  unsigned id = top->rid;
  TransferPtr t;
  // Atomics take the top IDs in random traffic, and the directed order cases
  // read with any ID while no atomic is outstanding
  bool atomic = id >= kAtomIdBase && reads_by_id_[id].empty();
  auto& queue = atomic ? atomics_by_id_[id] : reads_by_id_[id];
  if (queue.empty()) {
    fail("R beat for ID %02x with nothing outstanding", id);
    return;
  }
  t = queue.front();
  int beat = t->r_seen;
  int expect_resp;
  uint64_t lanes;
  const Visit* visit = nullptr;
  if (t->slverr) {
    expect_resp = kSlvErr;
    lanes = 0;
  } else {
    visit = &t->visits[atomic ? 0 : t->beat_visit[beat]];
    if (!visit->answered) {
      fail("R beat %d of ID %02x before its line was answered", beat, id);
      return;
    }
    expect_resp = visit->status;
    lanes = beat_lanes(t->beat_addr[beat], t->size);
  }
  bool last = atomic || beat == static_cast<int>(t->len);
  if (top->rresp != expect_resp)
    fail("R ID %02x beat %d resp %d, expected %d", id, beat, top->rresp, expect_resp);
  if (top->rlast != last) fail("R ID %02x beat %d rlast %d, expected %d", id, beat, top->rlast, last);
  unsigned half = atomic || t->slverr ? 0 : (t->beat_addr[beat] % kLineBytes) / kBusBytes;
  if (atomic && !t->slverr) half = (t->beat_addr[0] % kLineBytes) / kBusBytes;
  for (int lane = 0; lane < kBusBytes; ++lane) {
    uint8_t got = get_byte(top->rdata, lane);
    int byte = half * kBusBytes + lane;
    if (expect_resp != kOkay) {
      if (got != 0) {
        fail("R ID %02x beat %d error beat carries data", id, beat);
        break;
      }
    } else if ((lanes >> byte) & 1) {
      if (got != visit->rdata[byte]) {
        fail("R ID %02x beat %d addr %llx byte %d: %02x, expected %02x", id, beat,
             static_cast<unsigned long long>(t->beat_addr[beat]), byte, got, visit->rdata[byte]);
        break;
      }
    }
  }
  stat_r_beats_++;
  if (atomic) {
    t->atom_r_seen = true;
    queue.pop_front();
    if (t->b_seen) outstanding_writes_--;
  } else {
    t->r_seen++;
    if (last) {
      queue.pop_front();
      outstanding_reads_--;
    }
  }
}

void Bench::check_b() {
  Vtb_port* top = top_.get();
  unsigned id = top->bid;
  auto& queue = writes_by_id_[id];
  if (queue.empty()) {
    fail("B for ID %02x with nothing outstanding", id);
    return;
  }
  TransferPtr t = queue.front();
  queue.pop_front();
  if (t->w_sent != static_cast<int>(t->len) + 1) fail("B for ID %02x before its last W beat", id);
  for (const Visit& visit : t->visits)
    if (!visit.answered) fail("B for ID %02x before every line was answered", id);
  int expect = worst_response(*t);
  if (top->bresp != expect) fail("B ID %02x resp %d, expected %d", id, top->bresp, expect);
  t->b_seen = true;
  stat_b_++;
  if (!t->atomic || t->atom_r_seen) outstanding_writes_--;
}

void Bench::slice_accept() {
  Vtb_port* top = top_.get();
  unsigned op = top->req_op;
  auto& expect = op == kLoad ? expect_read_lines_ : expect_write_lines_;
  if (expect.empty()) {
    fail("line request op %u with none expected", op);
    return;
  }
  TransferPtr t = expect.front().first;
  int index = expect.front().second;
  expect.pop_front();
  Visit& visit = t->visits[index];
  unsigned expect_op = !t->write ? kLoad : t->atomic ? kAtomic : kStore;
  if (op != expect_op) fail("line op %u, expected %u", op, expect_op);
  if (top->req_line_addr != visit.line)
    fail("line address %llx, expected %llx", static_cast<unsigned long long>(top->req_line_addr),
         static_cast<unsigned long long>(visit.line));
  if (top->req_mask != visit.mask)
    fail("line %llx mask %016llx, expected %016llx", static_cast<unsigned long long>(visit.line),
         static_cast<unsigned long long>(top->req_mask), static_cast<unsigned long long>(visit.mask));
  if (top->req_ctx != user_ctx(t->user) || top->req_scope != user_scope(t->user))
    fail("line context or scope wrong");
  if (top->req_port != kPortId) fail("requester port %u", top->req_port);
  if (top->req_slice != line_slice(visit.line)) fail("slice %u for line %llx", top->req_slice,
                                                     static_cast<unsigned long long>(visit.line));
  if (slot_busy_[top->req_slot]) fail("slot %u reused while busy", top->req_slot);
  slot_busy_[top->req_slot] = true;
  if (t->write) {
    for (int byte = 0; byte < kLineBytes; ++byte) {
      if (((visit.mask >> byte) & 1) && get_byte(top->req_data, byte) != visit.data[byte]) {
        fail("line %llx store byte %d: %02x, expected %02x",
             static_cast<unsigned long long>(visit.line), byte, get_byte(top->req_data, byte),
             visit.data[byte]);
        break;
      }
    }
  }
  if (t->atomic) {
    bool wide = t->atom_op == 10 ? t->size == 4 : t->size == 3;
    if (top->req_atom_op != t->atom_op || top->req_atom_wide != wide
        || top->req_atom_offset != t->addr % kLineBytes)
      fail("atomic fields op %u wide %u offset %u", top->req_atom_op, top->req_atom_wide,
           top->req_atom_offset);
  } else if (top->req_atom_op != 0) {
    fail("atomic opcode on a plain line");
  }

  // Memory model
  Line current = memory_line(visit.line);
  visit.rdata = current;
  if (op == kStore) {
    for (int byte = 0; byte < kLineBytes; ++byte)
      if ((visit.mask >> byte) & 1) current[byte] = visit.data[byte];
    memory_[visit.line] = current;
  }

  Pending pending;
  pending.transfer = t;
  pending.visit = index;
  pending.slot = top->req_slot;
  unsigned latency = random_.chance(shape_.long_latency_percent) ? 100 + random_.below(300)
                                                                  : 1 + random_.below(20);
  if (options_.mode == "latency") latency = 4;
  pending.due = g_cycle + latency;
  pending.status = kOkay;
  if (random_.chance(shape_.slice_error_percent)) pending.status = random_.chance(50) ? kSlvErr : kDecErr;
  pending_.push_back(pending);
  stat_lines_++;
}

void Bench::slice_respond() {
  Visit& visit = rsp_current_.transfer->visits[rsp_current_.visit];
  visit.status = rsp_current_.status;
  visit.answered = true;
  slot_busy_[rsp_current_.slot] = false;
  rsp_presented_ = false;
}

// Handshakes of the coming edge, then the edge
void Bench::clock() {
  Vtb_port* top = top_.get();
  top->clk = 0;
  top->eval();

  bool ar_fire = top->arvalid && top->arready;
  bool aw_fire = top->awvalid && top->awready;
  bool w_fire = top->wvalid && top->wready;
  bool r_fire = top->rvalid && top->rready;
  bool b_fire = top->bvalid && top->bready;
  bool req_fire = top->req_valid && top->req_ready;
  bool rsp_fire = top->rsp_valid && top->rsp_ready;
  bool w_before_aw = w_fire && aw_current_ && aw_current_ == w_queue_.front();

  if ((!top->rst_n || !top->init_done) && (top->arready || top->awready || top->wready))
    fail("a ready is high while in reset or before init_done");
  if (!top->rst_n) {
    if (top->rvalid || top->bvalid || top->req_valid) fail("a valid is high in reset");
    top->clk = 1;
    top->eval();
    g_cycle++;
    return;
  }

  if (req_fire) slice_accept();
  if (r_fire) check_r();
  if (b_fire) check_b();
  if (ar_fire) {
    TransferPtr t = ar_current_;
    reads_by_id_[t->id].push_back(t);
    outstanding_reads_++;
    for (size_t visit = 0; visit < t->visits.size(); ++visit)
      if (t->visits[visit].sent) expect_read_lines_.push_back({t, static_cast<int>(visit)});
    ar_current_.reset();
  }
  if (aw_fire) {
    TransferPtr t = aw_current_;
    writes_by_id_[t->id].push_back(t);
    if (t->atomic) atomics_by_id_[t->id].push_back(t);
    outstanding_writes_++;
    for (size_t visit = 0; visit < t->visits.size(); ++visit)
      if (t->visits[visit].sent) expect_write_lines_.push_back({t, static_cast<int>(visit)});
    aw_current_.reset();
  }
  if (w_fire) {
    Transfer& t = *w_queue_.front();
    if (w_before_aw) fail("W beat taken before its AW");
    t.w_sent++;
    w_valid_ = false;
    if (t.w_sent == static_cast<int>(t.len) + 1) w_queue_.pop_front();
  }
  if (rsp_fire) slice_respond();
  if (ar_fire || aw_fire || w_fire || r_fire || b_fire || req_fire || rsp_fire) progress_cycle_ = g_cycle;

  top->clk = 1;
  top->eval();
  g_cycle++;
}

void Bench::reset_pulse(bool mid_traffic, bool at_once) {
  Vtb_port* top = top_.get();
  // Masters drop their valids in reset, and outstanding work is lost
  reset_model();
  w_valid_ = false;
  top->rst_n = 0;
  init_done_ = false;
  unsigned length = 1 + random_.below(4);
  for (unsigned cycle = 0; cycle < length; ++cycle) {
    drive();
    clock();
  }
  top->rst_n = 1;
  // At once means init_done rises where the top raises it, after the slices'
  // 512-cycle init walk, and the port must take an AR and an AW in that first
  // cycle. An early init_done leaves the port to hold its readies until its
  // own walk is done.
  unsigned wait = at_once ? kSliceInitCycles : mid_traffic ? random_.below(20) : 3;
  for (unsigned cycle = 0; cycle < wait; ++cycle) {
    drive();
    clock();
  }
  init_done_ = true;
  progress_cycle_ = g_cycle;

  // An AR and an AW wait from the first cycle of init_done, and both must be
  // taken in the first cycle the port is ready, which comes before the top
  // would raise init_done
  generate_ = true;
  generated_ = 0;
  target_ = 2;
  ar_current_ = make_transfer(false);
  aw_current_ = make_transfer(true);
  w_queue_.push_back(aw_current_);
  generated_ = 2;
  drive();
  top->clk = 0;
  top->eval();
  for (unsigned waited = wait; waited < kSliceInitCycles && !top->arready && !top->awready;
       ++waited) {
    clock();
    drive();
    top->clk = 0;
    top->eval();
  }
  if (!top->arready || !top->awready) fail("AR or AW not taken in the first cycle the port is ready");
  clock();
}

void Bench::phase_random(uint64_t count) {
  generated_ = 0;
  target_ = count;
  generate_ = true;
  uint64_t shape_cycle = g_cycle;
  while (generated_ < count || !idle()) {
    if (g_cycle - shape_cycle > 3000) {
      new_shape();
      shape_cycle = g_cycle;
    }
    if (generated_ >= count) {
      shape_.rready_percent = std::max(shape_.rready_percent, 50u);
      shape_.bready_percent = std::max(shape_.bready_percent, 50u);
      shape_.slice_ready_percent = std::max(shape_.slice_ready_percent, 50u);
    }
    drive();
    clock();
    if (g_cycle - progress_cycle_ > options_.watchdog) {
      fail("watchdog: no handshake for %u cycles (reads %u writes %u pending %zu)", options_.watchdog,
           outstanding_reads_, outstanding_writes_, pending_.size());
      std::exit(1);
    }
    if (g_cycle > options_.max_cycles) {
      fail("cycle limit reached");
      std::exit(1);
    }
  }
  check_idle();
}

// Once the traffic has drained, every slot is free again and no ID is active
void Bench::check_idle() {
  for (int cycle = 0; cycle < 4; ++cycle) {
    drive();
    clock();
  }
  Vtb_port* top = top_.get();
  if (top->idle_free_slots != kSlots) fail("%u slots free after the traffic drained", top->idle_free_slots);
  if (!top->idle_tables_empty) fail("ID table entries left after the traffic drained");
}

// Hit latency of an idle port: AR handshake to the first R beat, with the
// slice answering four cycles after it takes the request
void Bench::phase_latency() {
  Vtb_port* top = top_.get();
  shape_ = Shape();
  shape_.rready_percent = shape_.bready_percent = shape_.slice_ready_percent = 100;
  shape_.error_percent = shape_.slice_error_percent = 0;
  shape_.atomic_percent = 0;
  shape_.outside_percent = 0;
  generate_ = false;
  for (int trial = 0; trial < 20; ++trial) {
    ar_current_ = make_transfer(false);
    ar_current_->burst = kIncr;
    ar_current_->len = trial % 2;
    ar_current_->size = 5;
    ar_current_->addr = ((window_.base + random_.below(1 << 16)) << 12) | (ar_current_->addr & 0xfc0);
    ar_current_->user &= 0x1f;
    ar_current_->visits.clear();
    build_visits(*ar_current_, window_);
    uint64_t start = 0, request = 0, response = 0, first = 0;
    bool accepted = false;
    for (int cycle = 0; cycle < 100; ++cycle) {
      drive();
      top->clk = 0;
      top->eval();
      if (top->arvalid && top->arready) start = g_cycle;
      if (top->req_valid && top->req_ready && request == 0) request = g_cycle;
      if (top->rsp_valid && response == 0) response = g_cycle;
      if (top->rvalid && first == 0) first = g_cycle;
      accepted = accepted || (top->arvalid && top->arready);
      clock();
      if (first && idle()) break;
    }
    if (!first || !idle()) {
      fail("latency trial %d did not finish", trial);
      continue;
    }
    unsigned decode = static_cast<unsigned>(request - start);
    unsigned r_register = static_cast<unsigned>(first - response);
    std::printf("latency: AR to line request %u, response to first R beat %u, AR to R %llu\n",
                decode, r_register, static_cast<unsigned long long>(first - start));
    if (decode != 1) fail("AR to line request took %u cycles, expected 1", decode);
    if (r_register != 1) fail("response to first R beat took %u cycles, expected 1", r_register);
  }
}

// One line request per cycle for single-line reads, and one W beat per cycle
// for full-line writes
void Bench::phase_throughput() {
  Vtb_port* top = top_.get();
  shape_ = Shape();
  shape_.rready_percent = shape_.bready_percent = shape_.slice_ready_percent = 100;
  shape_.error_percent = shape_.slice_error_percent = 0;
  shape_.atomic_percent = 0;
  shape_.outside_percent = 0;
  shape_.long_latency_percent = 0;
  shape_.id_count = 8;
  shape_.issue_percent = 100;
  generate_ = false;

  for (int direction = 0; direction < 2; ++direction) {
    bool write = direction == 1;
    const int count = 200;
    int made = 0;
    uint64_t first = 0, last = 0, lines = 0;
    uint64_t limit = g_cycle + 5000;
    while ((made < count || !idle()) && g_cycle < limit) {
      if (made < count) {
        TransferPtr& current = write ? aw_current_ : ar_current_;
        if (!current) {
          current = make_transfer(write);
          current->burst = kIncr;
          current->size = 5;
          current->len = write ? 3 : 0;
          current->addr = ((window_.base + random_.below(1 << 16)) << 12) | (current->addr & 0xf80);
          current->user &= 0x1f;
          current->visits.clear();
          if (write) {
            current->wdata.resize(current->len + 1);
            current->wstrb.assign(current->len + 1, 0xffffffffu);
            w_queue_.push_back(current);
          }
          build_visits(*current, window_);
          made++;
        }
      }
      drive();
      top->clk = 0;
      top->eval();
      if (top->req_valid && top->req_ready) {
        if (!first) first = g_cycle;
        last = g_cycle;
        lines++;
      }
      clock();
    }
    double rate = lines > 1 ? static_cast<double>(lines - 1) / static_cast<double>(last - first) : 0;
    std::printf("throughput %s: %llu line requests, %.3f per cycle\n", write ? "write" : "read",
                static_cast<unsigned long long>(lines), rate);
    // Full-line writes are bound by the W channel at one line per two beats
    double target = write ? 0.49 : 0.98;
    if (rate < target) fail("%s line rate %.3f below %.2f", write ? "write" : "read", rate, target);
  }
  generate_ = true;
}

// Answered lines of one ID leave on consecutive cycles. Narrow one-beat reads,
// then one-beat writes, of one ID are all answered while RREADY or BREADY is
// low, and are then drained with it high. The AXI limit there is one beat or
// one B per cycle, so the lines must leave in exactly as many cycles as there
// are lines.
void Bench::phase_back_to_back() {
  Vtb_port* top = top_.get();
  shape_ = Shape();
  shape_.error_percent = shape_.slice_error_percent = 0;
  shape_.atomic_percent = shape_.outside_percent = 0;
  shape_.long_latency_percent = 0;
  shape_.slice_ready_percent = 100;
  generate_ = false;

  for (int round = 0; round < 4; ++round) {
    bool write = round % 2 == 1;
    const unsigned count = 32 + random_.below(64);
    unsigned id = random_.below(256);
    shape_.rready_percent = shape_.bready_percent = 0;
    for (unsigned index = 0; index < count; ++index) {
      TransferPtr t = line_transfer(write, id, random_.below(write ? 6 : 5));
      (write ? aw_script_ : ar_script_).push_back(t);
    }

    // Every line issued and answered
    uint64_t stop = g_cycle + 5000;
    while ((!ar_script_.empty() || !aw_script_.empty() || ar_current_ || aw_current_ || !w_queue_.empty()
            || !pending_.empty() || rsp_presented_) && g_cycle < stop) {
      drive();
      clock();
    }
    for (int cycle = 0; cycle < 8; ++cycle) {
      drive();
      clock();
    }

    // Drain with the ready held high
    shape_.rready_percent = shape_.bready_percent = 100;
    uint64_t first = 0, last = 0, seen = 0;
    while (!idle() && g_cycle < stop) {
      drive();
      top->clk = 0;
      top->eval();
      bool fire = write ? top->bvalid && top->bready : top->rvalid && top->rready;
      if (fire) {
        if (!seen) first = g_cycle;
        last = g_cycle;
        seen++;
      }
      clock();
    }
    uint64_t expected_cycles = count;
    uint64_t cycles = seen ? last - first + 1 : 0;
    std::printf("back to back %s: %llu lines of ID %02x in %llu cycles, expected %llu\n",
                write ? "writes" : "reads", static_cast<unsigned long long>(seen), id,
                static_cast<unsigned long long>(cycles), static_cast<unsigned long long>(expected_cycles));
    if (!idle()) fail("back-to-back round %d did not drain", round);
    if (seen != count || cycles != expected_cycles)
      fail("%s of one ID: %llu lines in %llu cycles, expected %u in %llu", write ? "B" : "R",
           static_cast<unsigned long long>(seen), static_cast<unsigned long long>(cycles), count,
           static_cast<unsigned long long>(expected_cycles));
  }
  generate_ = true;
}

// One line of one ID, inside the window and without errors: a full line in
// two beats, or one narrow beat
TransferPtr Bench::line_transfer(bool write, unsigned id, unsigned size) {
  TransferPtr t = make_transfer(write);
  stat_bursts_[t->burst]--;
  stat_bursts_[kIncr]++;
  t->id = id;
  t->burst = kIncr;
  t->size = size;
  t->len = size == 5 ? 1 : 0;
  t->atomic = false;
  t->slverr = false;
  t->lock = false;
  t->addr = ((window_.base + random_.below(1 << 16)) << 12) | (random_.below(64) << 6);
  if (size < 5) t->addr |= random_.below(kLineBytes) & ~((1u << size) - 1);
  t->user = random_.below(kNumCtx) | (random_.below(2) << 4);
  t->visits.clear();
  t->wdata.clear();
  t->wstrb.clear();
  if (write) {
    for (unsigned beat = 0; beat <= t->len; ++beat) {
      std::array<uint8_t, kBusBytes> data;
      for (auto& byte : data) byte = static_cast<uint8_t>(random_.next());
      t->wdata.push_back(data);
      t->wstrb.push_back(0xffffffffu);
    }
  }
  build_visits(*t, window_);
  return t;
}

// Run the scripted transfers until the model is idle or the limit passes
void Bench::run_script(uint64_t limit) {
  uint64_t stop = g_cycle + limit;
  while (!idle() && g_cycle < stop) {
    drive();
    clock();
  }
}

// Directed order cases, checked by the model of AXI order: reuse of an ID
// while older responses of it are outstanding, and a response buffer filled
// with lines of distinct IDs, over every value of the 8-bit ID space. Reads
// and writes share the 128 lines of the buffer, so with one line per transfer
// at most 128 transfers hold a line at once, and a few more wait at AR and AW.
void Bench::phase_order() {
  Vtb_port* top = top_.get();
  shape_ = Shape();
  shape_.error_percent = shape_.atomic_percent = shape_.outside_percent = 0;
  shape_.slice_error_percent = 5;
  shape_.rready_percent = shape_.bready_percent = 70;
  shape_.slice_ready_percent = 90;
  generate_ = false;

  // Reuse of one ID with older lines of it still unanswered
  for (int round = 0; round < 20; ++round) {
    unsigned id = random_.below(256);
    rsp_hold_ = true;
    for (int index = 0; index < 6; ++index) {
      ar_script_.push_back(line_transfer(false, index % 3 ? id : random_.below(256)));
      aw_script_.push_back(line_transfer(true, index % 3 ? id : random_.below(256)));
    }
    for (int cycle = 0; cycle < 60; ++cycle) {
      drive();
      clock();
    }
    // Part of the lines answered, then the same ID again
    rsp_hold_ = false;
    unsigned open = 3 + random_.below(12);
    for (unsigned cycle = 0; cycle < open; ++cycle) {
      drive();
      clock();
    }
    rsp_hold_ = true;
    for (int index = 0; index < 4; ++index) {
      ar_script_.push_back(line_transfer(false, id));
      aw_script_.push_back(line_transfer(true, id));
    }
    for (int cycle = 0; cycle < 40; ++cycle) {
      drive();
      clock();
    }
    rsp_hold_ = false;
    run_script(20000);
    if (!idle()) fail("ID reuse round %d did not drain", round);
  }

  // A full buffer of distinct IDs, reads then writes, every ID value once
  // in each direction
  for (int quarter = 0; quarter < 4; ++quarter) {
    bool write = quarter >= 2;
    rsp_hold_ = true;
    for (int index = 0; index < kSlots; ++index) {
      unsigned id = static_cast<unsigned>((quarter % 2) * kSlots + index);
      (write ? aw_script_ : ar_script_).push_back(line_transfer(write, id));
    }
    uint64_t stop = g_cycle + 3000;
    while (pending_.size() < static_cast<size_t>(kSlots) && g_cycle < stop) {
      drive();
      clock();
    }
    for (int cycle = 0; cycle < 8; ++cycle) {
      drive();
      clock();
    }
    if (pending_.size() != static_cast<size_t>(kSlots) || top->idle_free_slots != 0)
      fail("buffer not full: %zu lines at the slice, %u slots free", pending_.size(), top->idle_free_slots);
    rsp_hold_ = false;
    run_script(20000);
    if (!idle()) fail("full-buffer round %d did not drain", quarter);
  }

  // Every ID value in one held round: a random order of the 256 values, each
  // a read or a write, fills the buffer, and the transfers behind it wait at
  // AR and AW until lines are answered
  std::vector<unsigned> ids(256);
  for (unsigned index = 0; index < ids.size(); ++index) ids[index] = index;
  std::mt19937_64 shuffle_engine(random_.next());
  std::shuffle(ids.begin(), ids.end(), shuffle_engine);
  rsp_hold_ = true;
  for (unsigned id : ids) {
    bool write = random_.chance(50);
    (write ? aw_script_ : ar_script_).push_back(line_transfer(write, id));
  }
  uint64_t stop = g_cycle + 3000;
  while (pending_.size() < static_cast<size_t>(kSlots) && g_cycle < stop) {
    drive();
    clock();
  }
  for (int cycle = 0; cycle < 8; ++cycle) {
    drive();
    clock();
  }
  unsigned accepted = outstanding_reads_ + outstanding_writes_;
  std::printf("all IDs: %u of 256 transfers accepted with the buffer full, %zu lines at the slice\n", accepted,
              pending_.size());
  if (pending_.size() != static_cast<size_t>(kSlots) || top->idle_free_slots != 0)
    fail("all-ID round: %zu lines at the slice, %u slots free", pending_.size(), top->idle_free_slots);
  if (accepted < static_cast<unsigned>(kSlots)) fail("all-ID round: only %u transfers accepted", accepted);
  rsp_hold_ = false;
  run_script(40000);
  if (!idle()) fail("all-ID round did not drain");
  check_idle();
  generate_ = true;
}

int Bench::run() {
  Vtb_port* top = top_.get();
  // A falling reset edge applies the asynchronous reset at once
  top->clk = 0;
  top->rst_n = 1;
  init_done_ = false;
  top->eval();
  top->rst_n = 0;
  top->eval();
  for (int cycle = 0; cycle < 4; ++cycle) {
    drive();
    clock();
  }
  top->rst_n = 1;
  for (unsigned cycle = 0; cycle < kSliceInitCycles; ++cycle) {
    drive();
    clock();
  }
  init_done_ = true;
  progress_cycle_ = g_cycle;

  if (options_.mode == "latency") {
    phase_latency();
  } else if (options_.mode == "throughput") {
    phase_throughput();
    phase_back_to_back();
  } else if (options_.mode == "order") {
    phase_order();
  } else if (options_.mode == "reset") {
    for (int round = 0; round < 6; ++round) {
      new_shape();
      generated_ = 0;
      target_ = 200 + random_.below(300);
      generate_ = true;
      uint64_t stop = g_cycle + 500 + random_.below(3000);
      while (g_cycle < stop) {
        drive();
        clock();
      }
      // Every other round offers an AR and an AW in the first cycle out of reset
      reset_pulse(true, round % 2 == 0);
      new_shape();
      phase_random(100 + random_.below(200));
    }
  } else {
    uint64_t per_phase = std::max<uint64_t>(options_.transfers / 8, 1);
    uint64_t total = 0;
    while (total < options_.transfers) {
      new_shape();
      phase_random(per_phase);
      total += per_phase;
    }
  }

  std::printf("cycles %llu, lines %llu, R beats %llu, B %llu, bursts fixed %llu incr %llu wrap "
              "%llu reserved %llu, atomics %llu, decode errors %llu\n",
              static_cast<unsigned long long>(g_cycle), static_cast<unsigned long long>(stat_lines_),
              static_cast<unsigned long long>(stat_r_beats_), static_cast<unsigned long long>(stat_b_),
              static_cast<unsigned long long>(stat_bursts_[0]),
              static_cast<unsigned long long>(stat_bursts_[1]),
              static_cast<unsigned long long>(stat_bursts_[2]),
              static_cast<unsigned long long>(stat_bursts_[3]),
              static_cast<unsigned long long>(stat_atomics_),
              static_cast<unsigned long long>(stat_slverr_));
  top->final();
#if VM_COVERAGE
  Verilated::threadContextp()->coveragep()->write();
#endif
  if (g_errors) {
    std::printf("FAIL: %d errors\n", g_errors);
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Options options;
  for (int arg = 1; arg < argc; ++arg) {
    std::string text = argv[arg];
    auto value = [&](const char* key) -> const char* {
      size_t length = std::strlen(key);
      return text.compare(0, length, key) == 0 ? text.c_str() + length : nullptr;
    };
    if (const char* v = value("+seed=")) options.seed = std::strtoull(v, nullptr, 0);
    if (const char* v = value("+mode=")) options.mode = v;
    if (const char* v = value("+transfers=")) options.transfers = std::strtoull(v, nullptr, 0);
    if (const char* v = value("+max_cycles=")) options.max_cycles = std::strtoull(v, nullptr, 0);
  }
  std::printf("port test mode %s seed %llu\n", options.mode.c_str(),
              static_cast<unsigned long long>(options.seed));
  Bench bench(options);
  return bench.run();
}
